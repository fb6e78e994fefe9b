module wdw_mme_short
  import wdw_pkg::*;
  import wdw_dp_pkg::*;
#(
    parameter int unsigned WINDOW = 6
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_start,
    input  mac_op_t              i_op,
    input  cls_e                 i_cls,
    input  logic    [WINDOW-1:0] i_rd_busy,
    input  logic    [WINDOW-1:0] i_wr_busy,
    input  logic    [WINDOW-1:0] i_as_busy,
    input  logic    [WINDOW-1:0] i_cu_busy,
    output logic                 o_insert,
    output dp_uop_t [WINDOW-1:0] o_uop,
    output logic                 o_pending,
    output logic                 o_busy,
    output mac_op_t              o_op
);

  localparam int unsigned GAP = WINDOW;
  localparam int unsigned DRAIN = WINDOW + 4;

  mac_op_t              op_r;
  logic                 pending_r;
  logic    [       1:0] slot_r;
  logic    [       3:0] gap_r;
  logic    [       3:0] drain_r;

  // resource use of one slot at window offsets 0 to 5
  logic    [WINDOW-1:0] need_rd;
  logic    [WINDOW-1:0] need_wr;
  logic    [WINDOW-1:0] need_as;
  logic    [WINDOW-1:0] need_cu;
  logic                 fits;
  logic    [       1:0] slots;

  assign slots = 2'(cls_slots(i_cls));

  always_comb begin
    need_rd = '0;
    need_wr = '0;
    need_as = '0;
    need_cu = '0;
    unique case (op_r.op)
      MO_ADD: begin
        need_rd = 6'b000110;
        need_as = 6'b000100;
        need_wr = 6'b010000;
      end
      MO_SUB: begin
        need_rd = 6'b000111;
        need_cu = 6'b000011;
        need_as = 6'b001100;
        need_wr = 6'b100000;
      end
      MO_MULC: begin
        need_rd = 6'b000001;
        need_cu = 6'b000001;
        need_wr = 6'b001000;
      end
      MO_MOV: begin
        need_rd = 6'b000110;
        need_wr = 6'b010000;
      end
      MO_ZERO: begin
        need_wr = 6'b010000;
      end
      MO_CSEL: begin
        need_rd = 6'b000110;
        need_wr = 6'b010000;
      end
      MO_CSWAP: begin
        need_rd = 6'b000110;
        need_wr = 6'b110000;
      end
      default: ;
    endcase
  end

  assign fits = pending_r && (gap_r == '0) && ((need_rd & i_rd_busy) == '0) &&
      ((need_wr & i_wr_busy) == '0) && ((need_as & i_as_busy) == '0) &&
      ((need_cu & i_cu_busy) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      slot_r    <= '0;
      gap_r     <= '0;
      drain_r   <= '0;
    end else begin
      if (gap_r != '0) gap_r <= gap_r - 1'b1;
      if (drain_r != '0) drain_r <= drain_r - 1'b1;
      if (i_start) begin
        pending_r <= 1'b1;
        slot_r    <= '0;
      end else if (fits) begin
        gap_r   <= 4'(GAP - 1);
        drain_r <= 4'(DRAIN);
        slot_r  <= slot_r + 1'b1;
        if (slot_r == slots - 1'b1) pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) op_r <= i_op;
  end

  function automatic logic [BANK_ADDR_W-1:0] var_addr(logic [VAR_W-1:0] variable,
                                                      logic [1:0] slot_count, logic [1:0] slot);
    return BANK_ADDR_W'(variable * slot_count + BANK_ADDR_W'(slot));
  endfunction

  // micro-operations of the current slot
  always_comb begin
    o_uop = '0;
    unique case (op_r.op)
      MO_ADD, MO_SUB: begin
        o_uop[1].rd_en    = 1'b1;
        o_uop[1].rd_addr  = var_addr(op_r.src_a, slots, slot_r);
        o_uop[1].rd_latch = RL_SX;
        o_uop[2].rd_en    = 1'b1;
        o_uop[2].rd_addr  = var_addr(op_r.src_b, slots, slot_r);
        o_uop[2].as_en    = 1'b1;
        o_uop[2].as_x     = AX_SX;
        o_uop[2].as_y     = AY_RDATA;
        o_uop[2].as_neg   = (op_r.op == MO_SUB);
        if (op_r.op == MO_SUB) begin
          o_uop[0].rd_en     = 1'b1;
          o_uop[0].rd_addr   = var_addr(VAR_N, slots, slot_r);
          o_uop[0].cu_en     = 1'b1;
          o_uop[0].cu_factor = CF_IMM;
          o_uop[3].as_en     = 1'b1;
          o_uop[3].as_x      = AX_AS;
          o_uop[3].as_y      = AY_CR;
          o_uop[5].wr_en     = 1'b1;
          o_uop[5].wr_addr   = var_addr(op_r.dst, slots, slot_r);
          o_uop[5].wr_src    = WS_AS;
        end else begin
          o_uop[4].wr_en   = 1'b1;
          o_uop[4].wr_addr = var_addr(op_r.dst, slots, slot_r);
          o_uop[4].wr_src  = WS_AS;
        end
      end
      MO_MULC: begin
        o_uop[0].rd_en     = 1'b1;
        o_uop[0].rd_addr   = var_addr(op_r.src_a, slots, slot_r);
        o_uop[0].cu_en     = 1'b1;
        o_uop[0].cu_factor = CF_IMM;
        o_uop[3].wr_en     = 1'b1;
        o_uop[3].wr_addr   = var_addr(op_r.dst, slots, slot_r);
        o_uop[3].wr_src    = WS_CR;
      end
      // the halves not selected keep the destination's own residues
      MO_MOV: begin
        o_uop[1].rd_en    = 1'b1;
        o_uop[1].rd_addr  = var_addr(op_r.src_a, slots, slot_r);
        o_uop[1].rd_latch = RL_SX;
        o_uop[2].rd_en    = 1'b1;
        o_uop[2].rd_addr  = var_addr(op_r.dst, slots, slot_r);
        o_uop[2].rd_latch = RL_SY;
        o_uop[4].wr_en    = 1'b1;
        o_uop[4].wr_addr  = var_addr(op_r.dst, slots, slot_r);
        o_uop[4].wr_src   = WS_MERGE;
        o_uop[4].wr_half  = (op_r.imm[1:0] == 2'd0) ? 2'b11 : op_r.imm[1:0];
      end
      MO_ZERO: begin
        o_uop[4].wr_en   = 1'b1;
        o_uop[4].wr_addr = var_addr(op_r.dst, slots, slot_r);
        o_uop[4].wr_src  = WS_ZERO;
      end
      MO_CSEL, MO_CSWAP: begin
        o_uop[1].rd_en    = 1'b1;
        o_uop[1].rd_addr  = var_addr(op_r.src_a, slots, slot_r);
        o_uop[1].rd_latch = RL_SX;
        o_uop[2].rd_en    = 1'b1;
        o_uop[2].rd_addr  = var_addr(op_r.src_b, slots, slot_r);
        o_uop[2].rd_latch = RL_SY;
        o_uop[4].wr_en    = 1'b1;
        o_uop[4].wr_src   = WS_SEL;
        if (op_r.op == MO_CSWAP) begin
          o_uop[4].wr_addr = var_addr(op_r.src_a, slots, slot_r);
          o_uop[5].wr_en   = 1'b1;
          o_uop[5].wr_addr = var_addr(op_r.src_b, slots, slot_r);
          o_uop[5].wr_src  = WS_SELN;
        end else begin
          o_uop[4].wr_addr = var_addr(op_r.dst, slots, slot_r);
        end
      end
      default: ;
    endcase
    // only the fields of a used unit are set, so the window merges by OR
    for (int offset = 0; offset < int'(WINDOW); offset++) begin
      if (o_uop[offset].as_en) o_uop[offset].as_slot = slot_r;
      if (o_uop[offset].cu_en) begin
        o_uop[offset].cu_slot = slot_r;
        o_uop[offset].cu_imm  = op_r.imm[7:0];
      end
      if (o_uop[offset].wr_en) o_uop[offset].wr_sel = op_r.bit_value;
      o_uop[offset].valid = o_uop[offset].rd_en || o_uop[offset].wr_en ||
          o_uop[offset].as_en || o_uop[offset].cu_en;
    end
  end

  assign o_insert  = fits;
  assign o_pending = pending_r;
  assign o_busy    = pending_r || (drain_r != '0);
  assign o_op      = op_r;

`ifndef SYNTHESIS
  a_short_op_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> (i_op.op inside {MO_ADD, MO_SUB, MO_MULC, MO_MOV, MO_ZERO, MO_CSEL, MO_CSWAP}))
  else $error("wdw_mme_short: not a short operation");
`endif

endmodule
