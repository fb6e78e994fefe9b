module wdw_sched_swap_formal
  import wdw_pkg::*;
  import wdw_sched_pkg::*;
#(
    parameter int unsigned SEGS = 2,
    parameter int unsigned SLICE = 16,
    parameter int unsigned DRAIN_MAX = 3,
    parameter int unsigned REFILL_CYCLES = 5,
    parameter int unsigned MM_LATENCY = 3,
    parameter int unsigned SWAP_CYCLES = 40,
    parameter int unsigned WAIT_BITS = 7,
    localparam int unsigned SLOTS = 2 * SEGS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [SLOTS-1:0]             i_resident,
    input logic [SLOTS-1:0]             i_live,
    input logic [SLOTS-1:0]             i_stop,
    input logic [SLOTS-1:0]             i_sys,
    input logic [SLOTS-1:0]             i_positive,
    input logic [SLOTS-1:0][RANK_W-1:0] i_rank,
    input logic [SLOTS-1:0][  SEGS-1:0] i_seg_mask,
    input logic [SLOTS-1:0]             i_ctx_done,
    input logic [SLOTS-1:0]             i_ctx_drained,
    input logic [SLOTS-1:0]             i_ctx_ready,
    input logic [SLOTS-1:0]             i_ctx_last,
    input logic                         i_charge_ready
);

  logic [SLOTS-1:0] run;
  logic [SLOTS-1:0] drain;
  logic [SLOTS-1:0] holding;
  logic charge_valid;
  logic charge_idle;

  wdw_sched_swap #(
      .SEGS       (SEGS),
      .SLICE_FLOOR(SLICE_W'(SLICE)),
      .SLICE_START(SLICE_W'(SLICE)),
      .SLICE_BITS (6)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slice        (SLICE_W'(SLICE)),
      .i_resident     (i_resident),
      .i_live         (i_live),
      .i_stop         (i_stop),
      .i_sys          (i_sys),
      .i_spilling     ('0),
      .i_positive     (i_positive),
      .i_rank         (i_rank),
      .i_seg_mask     (i_seg_mask),
      .i_ctx_done     (i_ctx_done),
      .i_ctx_drained  (i_ctx_drained),
      .i_ctx_ready    (i_ctx_ready),
      .i_ctx_last     (i_ctx_last),
      .o_run          (run),
      .o_drain        (drain),
      .o_holding      (holding),
      .o_expiry       (),
      .o_swap_now     (),
      .o_charge_valid (charge_valid),
      .i_charge_ready (i_charge_ready),
      .i_charge_idle  (charge_idle),
      .o_charge_slot  (),
      .o_charge_amount(),
      .o_charge_pend  (),
      .o_swapped      (),
      .o_eligible     ()
  );

  // the deficit stage of wdw_sched_drr, a_charge_stage in the scheduler's properties
  logic reset_seen_r = 1'b0;
  logic stage_r;
  logic ready_r;
  logic valid_r;
  logic [2:0] ready_low_r;
  logic [SLOTS-1:0] resident_r;
  logic [SLOTS-1:0][SEGS-1:0] mask_r;
  logic [SLOTS-1:0] stop_r;
  logic [SLOTS-1:0] done_r;
  logic [SLOTS-1:0][2:0] stop_age_r;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
    ready_r      <= i_charge_ready;
    valid_r      <= charge_valid;
    resident_r   <= i_resident;
    mask_r       <= i_seg_mask;
    stop_r       <= i_stop;
    done_r       <= i_ctx_done;
    if (!i_rst_n) begin
      stage_r     <= 1'b0;
      ready_low_r <= '0;
    end else begin
      stage_r     <= charge_valid && i_charge_ready;
      ready_low_r <= (i_charge_ready || !charge_valid) ? '0 : ready_low_r + 3'd1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (!i_rst_n || run[s]) stop_age_r[s] <= '0;
      else if (stop_age_r[s] != '1) stop_age_r[s] <= stop_age_r[s] + 3'd1;
    end
  end

  assign charge_idle = !stage_r;

  // bank cells {segment, bank} of each slot
  function automatic logic [2*SEGS-1:0] cells_of(logic [SEGS-1:0] mask, int s);
    logic [2*SEGS-1:0] cells;
    for (int seg = 0; seg < SEGS; seg++) begin
      cells[2*seg]   = mask[seg] && s % 2 == 0;
      cells[2*seg+1] = mask[seg] && s % 2 == 1;
    end
    return cells;
  endfunction

  function automatic logic mask_legal(logic [SEGS-1:0] mask, int s);
    return mask == SEGS'(1) << (s / 2) || (s / 2 == 0 && mask == '1);
  endfunction

  always_comb begin
    if (!reset_seen_r) assume (!i_rst_n);
    if (reset_seen_r) begin
      // a refill holds the charge stage for at most REFILL_CYCLES and starts only while no charge
      // waits (a_charge_stage)
      assume (ready_low_r < 3'(REFILL_CYCLES) || i_charge_ready || !charge_valid);
      if (ready_r && !i_charge_ready) assume (!valid_r && !stage_r);
      for (int s = 0; s < SLOTS; s++) begin
        // slot records (a_slot_encoding, a_banks_exclusive, a_record_stable, a_hold_flags)
        if (i_resident[s]) assume (mask_legal(i_seg_mask[s], s));
        if (resident_r[s] && i_resident[s]) assume (i_seg_mask[s] == mask_r[s]);
        if (holding[s]) assume (i_resident[s]);
        // stop and done flags hold while the job stays (a_swap_inputs)
        if (resident_r[s] && i_resident[s] && stop_r[s]) assume (i_stop[s]);
        if (resident_r[s] && i_resident[s] && done_r[s]) assume (i_ctx_done[s]);
        if (i_live[s]) assume (i_resident[s] && !i_ctx_done[s]);
        for (int o = 0; o < SLOTS; o++) begin
          if (o != s && i_resident[s] && i_resident[o])
            assume ((cells_of(i_seg_mask[s], s) & cells_of(i_seg_mask[o], o)) == '0);
        end
        // contexts drain within DRAIN_MAX cycles of losing the run
        if (drain[s] && stop_age_r[s] >= 3'(DRAIN_MAX)) assume (i_ctx_drained[s]);
      end
    end
  end

  // bounded wait, counted as a_wait_bound counts it
  logic [SLOTS-1:0][WAIT_BITS-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!i_rst_n || run[s] || !(dut.eligible[s] || (dut.claim_r[s] && wait_r[s] != '0))) begin
        wait_r[s] <= '0;
      end else if (wait_r[s] != '1) begin
        wait_r[s] <= wait_r[s] + WAIT_BITS'(1);
      end
    end
  end

  // hand-over lemmas
  logic [SLOTS-1:0] hold_flags;
  logic [SEGS-1:0] seg_seen;
  logic seg_clash;

  always_comb begin
    seg_seen  = '0;
    seg_clash = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      hold_flags[s] = $countones({run[s], drain[s], dut.claim_r[s]}) <= 1 &&
          (!dut.expiry_pend_r[s] || dut.charge_pend_r[s]);
      if (run[s] || drain[s]) begin
        if ((seg_seen & i_seg_mask[s]) != '0) seg_clash = 1'b1;
        seg_seen |= i_seg_mask[s];
      end
      for (int o = 0; o < SLOTS; o++) begin
        if (o != s && dut.claim_r[s] && (dut.claim_r[o] || run[o])
            && (i_seg_mask[o] & i_seg_mask[s]) != '0)
          seg_clash = 1'b1;
      end
    end
  end

  logic [SLOTS-1:0] waited;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      waited[s] = wait_r[s] > WAIT_BITS'(SLICE + MM_LATENCY + SWAP_CYCLES);
    end
  end

  always_comb begin
    if (reset_seen_r && i_rst_n) begin
      assert (hold_flags == '1 && !seg_clash && (dut.expiry_pend_r == '0 || dut.expiry_r));
      assert (waited == '0);
`ifdef COVER_WAIT
      // the rules leave room for swaps and long waits
      cover (dut.swap_now && dut.claim_r == '0 && run[0] && dut.eligible[1]);
      cover (wait_r[1] > WAIT_BITS'(24));
`endif
    end
  end

endmodule
