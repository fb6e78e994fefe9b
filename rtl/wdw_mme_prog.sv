module wdw_mme_prog
  import wdw_pkg::*;
  import wdw_dp_pkg::*;
#(
    parameter  int unsigned TAIL   = 10,
    localparam int unsigned STEP_W = 11
) (
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_start,
    input  mac_op_t i_op,
    input  cls_e    i_cls,
    output logic    o_busy,
    output dp_uop_t o_uop,
    // cycles an operation offered on i_op now would keep the engine busy
    output logic    [STEP_W-1:0] o_span
);

  localparam int unsigned CHAIN_PERIOD = 14;
  localparam int unsigned EXP_STEPS = 4;
  localparam int unsigned CHINV_STEP_W = 3;
  localparam int unsigned TABLE_SIZE = 32;
  localparam int unsigned TABLE_STRIDE = TABLE_SIZE + 2;
  localparam logic [7:0] CONST_ONE = 8'd5;

  mac_op_t                 op_r;
  logic                    run_r;
  logic                    busy_r;
  logic    [   STEP_W-1:0] step_r;
  logic    [   STEP_W-1:0] length;
  logic    [          3:0] phase_r;
  logic    [          4:0] iter_r;
  logic    [          1:0] slots;
  logic    [   STEP_W-1:0] chain_start;
  logic    [   STEP_W-1:0] chain_end;
  logic                    in_chain;
  logic    [BIT_IDX_W-1:0] iteration;
  logic    [BIT_IDX_W-1:0] end_bit;

  assign slots = 2'(cls_slots(i_cls));
  assign chain_start = STEP_W'(4 * slots + 2);
  assign chain_end = chain_start + STEP_W'(CHAIN_PERIOD * EXP_STEPS);
  assign in_chain = (step_r >= chain_start) && (step_r < chain_end);

  // CHINV arrives as eight steps (imm[2:0]) of four iterations over the 32 bits of m - 2, starting
  // from an accumulator of one. A step leaves in dst the accumulator that its next bit selects, so a
  // drain waits for one step, which is shorter than an MM.
  assign iteration = BIT_IDX_W'(EXP_STEPS * op_r.imm[CHINV_STEP_W-1:0]) + BIT_IDX_W'(iter_r);
  assign end_bit = BIT_IDX_W'(32 - EXP_STEPS) - BIT_IDX_W'(EXP_STEPS * op_r.imm[CHINV_STEP_W-1:0]);

  // table entry of the step: the step counts 0 to 33 within each slot of a table read
  logic [4:0] table_entry;

  always_comb begin
    table_entry = step_r[4:0];
    if (step_r >= STEP_W'(2 * TABLE_STRIDE)) table_entry = 5'(step_r - STEP_W'(2 * TABLE_STRIDE));
    else if (step_r >= STEP_W'(TABLE_STRIDE)) table_entry = 5'(step_r - STEP_W'(TABLE_STRIDE));
  end

  function automatic logic [STEP_W-1:0] op_length(mac_opcode_e op, logic [1:0] slot_count,
                                                  logic [STEP_W-1:0] chain_last);
    logic [STEP_W-1:0] steps;
    case (op)
      MO_PMUL:  steps = STEP_W'(4 * slot_count + 8);
      MO_LDC:   steps = STEP_W'(4 * slot_count + 7);
      MO_TSEL:  steps = STEP_W'(TABLE_STRIDE * slot_count);
      MO_CHINV: steps = chain_last + STEP_W'(1 + 3 * slot_count);
      default:  steps = STEP_W'(1);
    endcase
    return steps;
  endfunction

  assign length = op_length(op_r.op, slots, chain_end);

  // busy from the cycle after the start to step length + TAIL, then the registered idle flags
  assign o_span = op_length(i_op.op, slots, chain_end) + STEP_W'(TAIL + 4);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r   <= 1'b0;
      busy_r  <= 1'b0;
      step_r  <= '0;
      phase_r <= '0;
      iter_r  <= '0;
    end else if (i_start) begin
      run_r   <= 1'b1;
      busy_r  <= 1'b1;
      step_r  <= '0;
      phase_r <= '0;
      iter_r  <= '0;
    end else if (busy_r) begin
      step_r <= step_r + 1'b1;
      if (step_r == length - 1'b1) run_r <= 1'b0;
      if (step_r == length + STEP_W'(TAIL)) busy_r <= 1'b0;
      if (in_chain) begin
        if (phase_r == 4'(CHAIN_PERIOD - 1)) begin
          phase_r <= '0;
          iter_r  <= iter_r + 1'b1;
        end else begin
          phase_r <= phase_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) op_r <= i_op;
  end

  // the secret-bit field has no use in these programs
  /* verilator lint_off UNUSEDSIGNAL */
  logic bit_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bit_unused = op_r.bit_value;

  assign o_busy = busy_r;

  function automatic logic [BANK_ADDR_W-1:0] var_addr(logic [VAR_W-1:0] variable,
                                                      logic [1:0] slot_count, logic [1:0] slot);
    return BANK_ADDR_W'(variable * slot_count + BANK_ADDR_W'(slot));
  endfunction

  // constant number k of a slot: the five channel constants, then the value one
  function automatic dp_uop_t constant_uop(cls_e cls, logic [1:0] slot, logic [7:0] number,
                                           logic basis);
    dp_uop_t uop;
    opa_e    source;
    uop    = '0;
    source = (number == CONST_ONE) ? OA_ONE : OA_ZERO;
    if (number < CONST_ONE) begin
      uop.cst_en = 1'b1;
      uop.cst_addr = slice_base(cls, slot) + CONST_ADDR_W'(2 * cls_channels(cls)) +
          CONST_ADDR_W'(number);
      source = OA_CDATA;
    end
    return uop_product(uop, source, OB_ONE, basis, slot);
  endfunction

  // the two halves of a slot land in its hold pair on consecutive steps, then go to the bank
  function automatic dp_uop_t store_pair(dp_uop_t uop, logic [STEP_W-1:0] step,
                                         logic [STEP_W-1:0] first, logic [BANK_ADDR_W-1:0] addr,
                                         logic [1:0] slot);
    if ((step == first) || (step == first + 1'b1)) begin
      uop = uop_hold_write(uop, HOLD_W'(2 * slot) + HOLD_W'(step != first), HS_RES);
    end
    if (step == first + STEP_W'(2)) uop = uop_pair_write(uop, addr, slot);
    return uop;
  endfunction

  always_comb begin
    o_uop = '0;
    if (run_r) begin
      unique case (op_r.op)
        MO_PMUL: begin
          for (int slot = 0; slot < MAX_SLOTS; slot++) begin
            if (slot < int'(slots)) begin
              if (step_r == STEP_W'(4 * slot)) begin
                o_uop = uop_read(o_uop, var_addr(op_r.src_a, slots, 2'(slot)), RL_X);
              end
              if (step_r == STEP_W'(4 * slot + 1)) begin
                o_uop = uop_read(o_uop, var_addr(op_r.src_b, slots, 2'(slot)), RL_Y);
                o_uop = uop_product(o_uop, OA_XLO, OB_RLO, 1'b0, 2'(slot));
              end
              if (step_r == STEP_W'(4 * slot + 2)) begin
                o_uop = uop_product(o_uop, OA_XHI, OB_YHI, 1'b1, 2'(slot));
              end
              o_uop = store_pair(o_uop, step_r, STEP_W'(4 * slot + 9),
                                 var_addr(op_r.dst, slots, 2'(slot)), 2'(slot));
            end
          end
        end

        MO_LDC: begin
          for (int slot = 0; slot < MAX_SLOTS; slot++) begin
            if (slot < int'(slots)) begin
              if (step_r == STEP_W'(4 * slot)) begin
                o_uop = dp_uop_t'(o_uop | constant_uop(i_cls, 2'(slot), op_r.imm[7:0], 1'b0));
              end
              if (step_r == STEP_W'(4 * slot + 1)) begin
                o_uop = dp_uop_t'(o_uop | constant_uop(i_cls, 2'(slot), op_r.imm[15:8], 1'b1));
              end
              o_uop = store_pair(o_uop, step_r, STEP_W'(4 * slot + 8),
                                 var_addr(op_r.dst, slots, 2'(slot)), 2'(slot));
            end
          end
        end

        // every entry is read and the secret index only steers the masked select
        MO_TSEL: begin
          for (int slot = 0; slot < MAX_SLOTS; slot++) begin
            if (slot < int'(slots)) begin
              if ((step_r >= STEP_W'(TABLE_STRIDE * slot)) &&
                  (step_r < STEP_W'(TABLE_STRIDE * slot + TABLE_SIZE))) begin
                o_uop.rd_en   = 1'b1;
                o_uop.rd_addr = var_addr(op_r.src_a + VAR_W'(table_entry), slots, 2'(slot));
                o_uop.ts_en   = 1'b1;
                o_uop.ts_sel  = (op_r.imm[4:0] == table_entry);
              end
              if (step_r == STEP_W'(TABLE_STRIDE * slot + TABLE_SIZE + 1)) begin
                o_uop.wr_en   = 1'b1;
                o_uop.wr_addr = var_addr(op_r.dst, slots, 2'(slot));
                o_uop.wr_src  = WS_TSEL;
              end
            end
          end
        end

        // left-to-right square and multiply over m - 2, all chains of both bases interleaved
        MO_CHINV: begin
          for (int slot = 0; slot < MAX_SLOTS; slot++) begin
            if (slot < int'(slots)) begin
              if (step_r == STEP_W'(4 * slot)) begin
                o_uop = uop_read(o_uop, var_addr(op_r.src_a, slots, 2'(slot)), RL_X);
              end
              if (step_r == STEP_W'(4 * slot + 2)) begin
                o_uop = uop_read(o_uop, var_addr(op_r.dst, slots, 2'(slot)), RL_X);
              end
              if (step_r == STEP_W'(4 * slot + 2) || step_r == STEP_W'(4 * slot + 3)) begin
                o_uop.hw_en  = 1'b1;
                o_uop.hw_idx = HOLD_W'(2 * slot) + HOLD_W'(step_r == STEP_W'(4 * slot + 3));
                o_uop.hw_src = (step_r == STEP_W'(4 * slot + 3)) ? HS_XHI : HS_XLO;
              end
              if (step_r == STEP_W'(4 * slot + 4) || step_r == STEP_W'(4 * slot + 5)) begin
                o_uop.hw_en  = 1'b1;
                o_uop.hw_idx = HOLD_W'(8 + 2 * slot) + HOLD_W'(step_r == STEP_W'(4 * slot + 5));
                o_uop.hw_src = (step_r == STEP_W'(4 * slot + 5)) ? HS_XHI : HS_XLO;
              end
              if (step_r == chain_end + STEP_W'(1 + 2 * slots + slot)) begin
                o_uop = uop_pair_write(o_uop, var_addr(op_r.dst, slots, 2'(slot)), 2'(slot));
              end
            end
          end
          for (int chain = 0; chain < 2 * MAX_SLOTS; chain++) begin
            if (chain < 2 * int'(slots)) begin
              if (in_chain && (phase_r == 4'(chain))) begin
                if (iter_r != '0) begin
                  o_uop = uop_product(o_uop, OA_EXPSEL, OB_OPA, chain[0], 2'(chain / 2));
                end else if (op_r.imm[CHINV_STEP_W-1:0] == '0) begin
                  o_uop = uop_product(o_uop, OA_ONE, OB_OPA, chain[0], 2'(chain / 2));
                end else begin
                  o_uop = uop_product(o_uop, OA_HOLD, OB_OPA, chain[0], 2'(chain / 2));
                end
                o_uop.mul_hold_a = HOLD_W'(8 + chain);
                o_uop.mul_bit = BIT_IDX_W'(0) - iteration;
              end
              if (in_chain && (phase_r == 4'(chain + 7))) begin
                o_uop = uop_product(o_uop, OA_RES, OB_HOLD, chain[0], 2'(chain / 2));
                o_uop.mul_hold_b = HOLD_W'(chain);
              end
              if (in_chain && (phase_r == 4'(chain + 8))) begin
                o_uop = uop_hold_write(o_uop, HOLD_W'(8 + chain), HS_RES);
              end
              if (step_r == chain_end + STEP_W'(1 + chain)) begin
                o_uop          = uop_hold_write(o_uop, HOLD_W'(chain), HS_EXPSEL);
                o_uop.hw_idx2  = HOLD_W'(8 + chain);
                o_uop.hw_basis = chain[0];
                o_uop.hw_slot  = 2'(chain / 2);
                o_uop.hw_bit   = end_bit;
              end
            end
          end
        end

        default: ;
      endcase
      o_uop.valid = 1'b1;
    end
  end

endmodule
