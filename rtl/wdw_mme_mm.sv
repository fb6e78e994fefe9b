module wdw_mme_mm
  import wdw_pkg::*;
  import wdw_dp_pkg::*;
#(
    parameter int unsigned FIRST_STEP = 2 * MAX_SLOTS + 2,
    parameter int unsigned TAIL       = 10
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_start,
    input  cls_e                     i_cls,
    input  logic        [ VAR_W-1:0] i_src_a,
    input  logic        [ VAR_W-1:0] i_src_b,
    input  logic        [ VAR_W-1:0] i_dst,
    input  logic        [HOLD_W-1:0] i_hold_base,
    output logic                     o_run,
    output logic                     o_busy,
    output logic                     o_pending,
    output logic        [ VAR_W-1:0] o_src_a,
    output logic        [ VAR_W-1:0] o_src_b,
    output logic        [ VAR_W-1:0] o_dst,
    output dp_uop_t                  o_uop,
    output dp_ringctl_t              o_ring_ctl
);

  localparam int unsigned STEP_W = 11;

  // The operand reads and the first products, steps 0 to 2 * MAX_SLOTS, are issued by wdw_mme
  // from its start timeline, so they are not repeated here.
  if (FIRST_STEP <= 2 * MAX_SLOTS) begin : g_first_step
    $error("wdw_mme_mm: FIRST_STEP %0d would drop operand steps", FIRST_STEP);
  end

  // only some fields of the class plan are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  mm_plan_t plan;
  /* verilator lint_on UNUSEDSIGNAL */

  assign plan = mm_plan(i_cls);

  logic              run_r;
  logic              busy_r;
  logic              pending_r;
  logic [STEP_W-1:0] step_r;
  logic [ VAR_W-1:0] src_a_r;
  logic [ VAR_W-1:0] src_b_r;
  logic [ VAR_W-1:0] dst_r;
  logic [HOLD_W-1:0] hold_base_r;
  logic [       6:0] pos_r;
  logic [       2:0] lap_r;

  // schedule landmarks
  logic [STEP_W-1:0] slots;
  logic [STEP_W-1:0] ring_len;
  logic [STEP_W-1:0] lap_cycles;
  logic [STEP_W-1:0] be1_start;
  logic [STEP_W-1:0] be1_end;
  logic [STEP_W-1:0] be2_start;
  logic [STEP_W-1:0] be2_end;
  logic [STEP_W-1:0] last_wave;
  logic [STEP_W-1:0] pair_base;
  logic [STEP_W-1:0] fix_base;
  logic              in_be1;
  logic              in_be2;
  logic              in_be;
  logic              extra_ring;
  logic              several;
  logic              copy;
  logic [       6:0] copy_start;
  logic [       6:0] copy_end;
  logic [STEP_W-1:0] last_step;

  // landmarks depend on the class alone, so they are registered to keep the adders off the
  // event decode
  always_ff @(posedge i_clk) begin
    logic [STEP_W-1:0] slot_count;
    logic [STEP_W-1:0] laps;
    logic [STEP_W-1:0] first_end;
    logic [STEP_W-1:0] second_start;
    logic [STEP_W-1:0] second_end;
    if (!i_rst_n) begin
      slots      <= '0;
      ring_len   <= '0;
      lap_cycles <= '0;
      last_wave  <= '0;
      be1_start  <= '0;
      be1_end    <= '0;
      be2_start  <= '0;
      be2_end    <= '0;
      pair_base  <= '0;
      fix_base   <= '0;
      several    <= 1'b0;
      copy       <= 1'b0;
      copy_start <= '0;
      copy_end   <= '0;
      last_step  <= '0;
    end else begin
      slot_count = STEP_W'(plan.slots);
      laps = slot_count * STEP_W'(plan.ring_len);
      first_end = STEP_W'(plan.be1_start) + STEP_W'(plan.be_len);
      second_start = first_end + STEP_W'(plan.be2_gap);
      second_end = second_start + STEP_W'(plan.be_len);
      slots <= slot_count;
      ring_len <= STEP_W'(plan.ring_len);
      lap_cycles <= laps;
      last_wave <= (plan.waves == 2'd2) ? laps : '0;
      be1_start <= STEP_W'(plan.be1_start);
      be1_end <= first_end;
      be2_start <= second_start;
      be2_end <= second_end;
      pair_base <= first_end + STEP_W'(7) - 2 * slot_count + STEP_W'(plan.pair_delay);
      several <= plan.slots > 2'd1;
      copy <= plan.copy;
      copy_start <= 7'(plan.h - 8'(plan.ring_len));
      copy_end <= 7'(plan.h - 1'b1);
      fix_base <= (plan.slots > 2'd1) ? second_end + STEP_W'(1) :
          second_end + STEP_W'(6) - slot_count + STEP_W'(plan.fix_delay);
      last_step <= STEP_W'(plan.latency) - 1'b1;
    end
  end

  assign in_be1 = (step_r >= be1_start) && (step_r < be1_end);
  assign in_be2 = (step_r >= be2_start) && (step_r < be2_end);
  assign in_be = in_be1 || in_be2;
  assign extra_ring = cls_segs(i_cls) > 1;

  // the shortened last wave of a copying class runs as one long lap
  logic copy_lap;

  assign copy_lap = copy && (lap_r == 3'd2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r     <= 1'b0;
      busy_r    <= 1'b0;
      pending_r <= 1'b0;
      step_r    <= '0;
      pos_r     <= '0;
      lap_r     <= '0;
    end else if (i_start) begin
      run_r     <= 1'b1;
      busy_r    <= 1'b1;
      pending_r <= 1'b1;
      step_r    <= STEP_W'(FIRST_STEP);
      pos_r     <= '0;
      lap_r     <= '0;
    end else if (busy_r) begin
      step_r <= step_r + 1'b1;
      if (step_r == last_step) run_r <= 1'b0;
      // step s leaves the engine when step_r reaches s + FIRST_STEP, so every read and write of
      // the MM has left once its last write does, and a later read or write leaves after it
      if (step_r == last_step + STEP_W'(FIRST_STEP - 1)) pending_r <= 1'b0;
      if (step_r == last_step + STEP_W'(TAIL + 1)) busy_r <= 1'b0;
      if (in_be) begin
        if ((pos_r == 7'(ring_len - 1'b1)) && !copy_lap) begin
          pos_r <= '0;
          lap_r <= lap_r + 1'b1;
        end else begin
          pos_r <= pos_r + 1'b1;
        end
      end else begin
        pos_r <= '0;
        lap_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      src_a_r     <= i_src_a;
      src_b_r     <= i_src_b;
      dst_r       <= i_dst;
      hold_base_r <= i_hold_base;
    end
  end

  assign o_run     = run_r;
  assign o_busy    = busy_r;
  assign o_pending = pending_r;
  assign o_src_a   = src_a_r;
  assign o_src_b   = src_b_r;
  assign o_dst     = dst_r;

  function automatic logic [BANK_ADDR_W-1:0] var_addr(
      logic [VAR_W-1:0] variable, logic [STEP_W-1:0] slot_count, logic [1:0] slot);
    return BANK_ADDR_W'(variable * slot_count + STEP_W'(slot));
  endfunction

  function automatic logic [CONST_ADDR_W-1:0] const_addr(cls_e cls, logic [1:0] slot,
                                                         logic [8:0] offset);
    return slice_base(cls, slot) + CONST_ADDR_W'(offset);
  endfunction

  // hold registers of a slot's low and high halves
  logic [MAX_SLOTS-1:0][HOLD_W-1:0] low_hold;
  logic [MAX_SLOTS-1:0][HOLD_W-1:0] high_hold;

  always_comb begin
    for (int slot = 0; slot < MAX_SLOTS; slot++) begin
      low_hold[slot]  = hold_base_r + HOLD_W'(slot);
      high_hold[slot] = hold_base_r + HOLD_W'(plan.slots) + HOLD_W'(slot);
    end
  end

  // events of the schedule at the current step
  logic [1:0] wave;
  logic [1:0] row;
  logic       wave_last;

  always_comb begin
    wave = (lap_r >= 3'(plan.slots)) ? 2'd1 : 2'd0;
    row = 2'(lap_r - ((wave != 0) ? 3'(plan.slots) : 3'd0));
    wave_last = (wave == plan.waves - 1'b1);
  end

  always_comb begin
    o_uop      = '0;
    o_ring_ctl = '0;

    if (run_r) begin
      for (int slot = 0; slot < MAX_SLOTS; slot++) begin
        if (slot < int'(plan.slots)) begin
          // B1 half of the product
          if (step_r == STEP_W'(2 * slot + 8)) begin
            o_uop = uop_read(o_uop, var_addr(VAR_MMK, slots, 2'(slot)), RL_NONE);
            o_uop = uop_product(o_uop, OA_RES, OB_RLO, 1'b0, 2'(slot));
          end
          if (step_r == STEP_W'(2 * slot + 10)) begin
            o_uop = uop_hold_write(o_uop, high_hold[slot], HS_RES);
          end
          if (step_r == STEP_W'(2 * slot + 16)) begin
            o_uop = uop_hold_write(o_uop, low_hold[slot], HS_RES);
          end

          // B2 step: u = r2 |M1^-1| + q |N M1^-1| + (1 - alpha1) |N|, sigma = u |(M2/m)^-1|
          if (step_r == pair_base + STEP_W'(2 * slot)) begin
            o_uop.cst_en     = 1'b1;
            o_uop.cst_addr   = const_addr(i_cls, 2'(slot), 9'(2 * plan.h + 2));
            o_uop.mul_en     = 1'b1;
            o_uop.mul_opa    = OA_HOLD;
            o_uop.mul_hold_a = high_hold[slot];
            o_uop.mul_opb    = OB_CDATA;
            o_uop.mul_basis  = 1'b1;
            o_uop.mul_slot   = 2'(slot);
            o_uop.acc_idx    = 2'd3;
            o_uop.acc_clear  = 1'b1;
            o_uop.acc_keep   = 1'b1;
          end
          if (step_r == pair_base + STEP_W'(2 * slot + 1)) begin
            o_uop = uop_read(o_uop, var_addr(VAR_MMK, slots, 2'(slot)), RL_NONE);
            o_uop.mul_en = 1'b1;
            o_uop.mul_opa    = ((slot == int'(plan.slots) - 1) && (plan.pair_delay == '0)) ?
                OA_RES : OA_HOLD;
            o_uop.mul_hold_a = low_hold[slot];
            o_uop.mul_opb = OB_RHI;
            o_uop.mul_basis = 1'b1;
            o_uop.mul_slot = 2'(slot);
            o_uop.acc_idx = 2'd3;
            o_uop.acc_emit = 1'b1;
            o_uop.acc_addend = 1'b1;
          end
          // one-segment classes read N beside the first pair product, which leaves the read port
          // free two cycles later for the next MM's xi read
          if (step_r == pair_base + STEP_W'(2 * slot) + (plan.corr_early ? STEP_W'(0) : STEP_W'(2)))
          begin
            o_uop           = uop_read(o_uop, var_addr(VAR_N, slots, 2'(slot)), RL_NONE);
            o_uop.cu_en     = 1'b1;
            o_uop.cu_factor = CF_ALPHA_M1;
            o_uop.cu_addend = 1'b1;
            o_uop.cu_slot   = 2'(slot);
          end
          if (step_r == pair_base + STEP_W'(2 * slot + 8) + STEP_W'(plan.u_delay)) begin
            o_uop.cst_en = 1'b1;
            o_uop.cst_addr = const_addr(i_cls, 2'(slot), 9'(2 * plan.h + 3));
            o_uop = uop_product(o_uop, (plan.u_delay == '0) ? OA_RES : OA_HOLD, OB_CDATA, 1'b1,
                                2'(slot));
            o_uop.mul_hold_a = high_hold[slot];
          end
          if (step_r == pair_base + STEP_W'(2 * slot + 9)) begin
            o_uop = uop_hold_write(o_uop, high_hold[slot], HS_RES);
          end
          if (step_r == pair_base + STEP_W'(2 * slot + 16) + STEP_W'(plan.u_delay)) begin
            o_uop = uop_hold_write(o_uop, low_hold[slot], HS_RES);
          end

          // row results of both extensions land in the row's hold register
          if ((slot == int'(plan.slots) - 1) ?
              ((step_r == be1_end + STEP_W'(7)) || (step_r == be2_end + STEP_W'(7))) :
              ((step_r == be1_start + last_wave + STEP_W'(slot + 1) * ring_len + STEP_W'(7)) ||
               (step_r == be2_start + last_wave + STEP_W'(slot + 1) * ring_len + STEP_W'(7)))) begin
            o_uop = uop_hold_write(o_uop, low_hold[slot], HS_RES);
          end

          // B1 result: u1 = sum - alpha2 |M2|, written with u
          if (several && (slot == int'(plan.slots) - 1)) begin
            if (step_r == be2_end) begin
              o_uop.cst_en    = 1'b1;
              o_uop.cst_addr  = const_addr(i_cls, 2'(slot), 9'(2 * plan.h + 1));
              o_uop.cu_en     = 1'b1;
              o_uop.cu_cdata  = 1'b1;
              o_uop.cu_factor = CF_ALPHA;
              o_uop.cu_addend = 1'b1;
              o_uop.cu_slot   = 2'(slot);
            end
            if (step_r == be2_end + STEP_W'(7)) begin
              o_uop.wr_en      = 1'b1;
              o_uop.wr_addr    = var_addr(dst_r, slots, 2'(slot));
              o_uop.wr_src     = WS_SPLIT_RES;
              o_uop.wr_hold_hi = high_hold[slot];
            end
          end else if (step_r == fix_base + STEP_W'(slot)) begin
            o_uop.cst_en    = 1'b1;
            o_uop.cst_addr  = const_addr(i_cls, 2'(slot), 9'(2 * plan.h + 1));
            o_uop.cu_en     = 1'b1;
            o_uop.cu_cdata  = 1'b1;
            o_uop.cu_factor = CF_ALPHA;
            o_uop.cu_slot   = 2'(slot);
          end
          if ((step_r == fix_base + STEP_W'(slot + 2)) && !(several && (slot == int'(plan.slots) - 1))) begin
            o_uop.as_en   = 1'b1;
            o_uop.as_x    = AX_HOLD;
            o_uop.as_hold = low_hold[slot];
            o_uop.as_y    = AY_CR;
            o_uop.as_neg  = 1'b1;
            o_uop.as_slot = 2'(slot);
          end
          if ((step_r == fix_base + STEP_W'(slot + 4)) && !(several && (slot == int'(plan.slots) - 1))) begin
            o_uop.wr_en      = 1'b1;
            o_uop.wr_addr    = var_addr(dst_r, slots, 2'(slot));
            o_uop.wr_src     = WS_SPLIT;
            o_uop.wr_hold_hi = high_hold[slot];
          end
        end
      end

      // basis extensions: one lap per row and wave, the ring moving one lane per cycle
      if (in_be) begin
        o_uop.cst_en    = 1'b1;
        o_uop.cst_ring  = 1'b1;
        o_uop.cst_addr  = const_addr(i_cls, row, in_be2 ? 9'(plan.h) : 9'd0);
        o_uop.mul_en    = 1'b1;
        o_uop.mul_opa   = OA_CAR;
        o_uop.mul_opb   = OB_CDATA;
        o_uop.mul_basis = in_be1;
        o_uop.mul_slot  = row;
        o_uop.acc_idx   = row;
        o_uop.acc_clear = (wave == 2'd0) && (pos_r == '0);
        o_uop.acc_emit  = wave_last && (pos_r == 7'(ring_len - 1'b1));
        o_uop.acc_keep  = !o_uop.acc_emit;
        o_uop.acc_addend = in_be2 && several && o_uop.acc_emit && (row == 2'(plan.slots - 1'b1));
        if ((row == 2'd0) && (pos_r == '0)) begin
          o_uop.inj_en   = 1'b1;
          o_uop.inj_hold = hold_base_r + HOLD_W'(wave);
          o_uop.inj_slot = wave;
        end
        if ((row == 2'd0) && (pos_r == 7'd1) && extra_ring) begin
          o_uop.inj_extra = 1'b1;
          o_uop.inj_kill  = (wave != 2'd0);
          o_uop.inj_res   = (wave == 2'd0);
          o_uop.inj_hold  = hold_base_r + HOLD_W'(plan.slots) - 1'b1;
          o_uop.inj_slot  = 2'(plan.slots - 1'b1);
        end

        // second copies follow the first ones round, and the first ones leave after one turn
        if (copy_lap) begin
          o_uop.mul_ring_row = 1'b1;
          o_uop.acc_emit     = (pos_r == 7'(ring_len - 1'b1)) || (pos_r == copy_end);
          o_uop.acc_keep     = !o_uop.acc_emit;
          o_uop.acc_idx      = (pos_r == copy_end) ? 2'd1 : 2'd0;
          o_uop.mul_slot     = o_uop.acc_idx;
          o_uop.acc_addend   = in_be2 && (pos_r == copy_end);
          if ((pos_r == copy_start) || (pos_r == 7'(ring_len))) begin
            o_uop.inj_copy = 1'b1;
            o_uop.inj_kill = pos_r == 7'(ring_len);
            o_uop.inj_hold = hold_base_r + 1'b1;
            o_uop.inj_slot = 2'd1;
          end
        end
      end

      // alpha sums over the first lap of each wave, taken at the lead segment
      if ((in_be && (row == 2'd0) && (pos_r != '0) && (pos_r < 7'(ring_len))) ||
          ((step_r == be1_start + ring_len) || (step_r == be2_start + ring_len) ||
           (step_r == be1_start + lap_cycles + ring_len && plan.waves == 2'd2) ||
           (step_r == be2_start + lap_cycles + ring_len && plan.waves == 2'd2))) begin
        o_ring_ctl.alpha_accumulate = 1'b1;
        o_ring_ctl.alpha_first = (step_r == be1_start + 1'b1) || (step_r == be2_start + 1'b1);
      end
      if ((step_r == be1_start + last_wave + ring_len + 1'b1) ||
          (step_r == be2_start + last_wave + ring_len + 1'b1)) begin
        o_ring_ctl.alpha_done     = 1'b1;
        o_ring_ctl.alpha_b2_to_b1 = step_r >= be2_start;
      end

      o_uop.valid = 1'b1;
    end
  end

endmodule
