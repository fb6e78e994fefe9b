module wdw_sched_swap_formal
  import wdw_pkg::*;
  import wdw_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [3:0]      i_resident,
    input logic [3:0]      i_live,
    input logic [3:0]      i_stop,
    input logic [3:0]      i_positive,
    input logic [3:0][1:0] i_seg_mask,
    input logic [3:0]      i_ctx_done,
    input logic [3:0]      i_ctx_drained,
    input logic [3:0]      i_ctx_ready,
    input logic [3:0]      i_ctx_last
);

  localparam int unsigned SLICE = 8;
  localparam int unsigned DRAIN_MAX = 3;
  localparam int unsigned LAST_MAX = 3;
  localparam int unsigned BOUND = SLICE + DRAIN_MAX + LAST_MAX + 12;

  logic [3:0] run;
  logic [3:0] drain;
  logic [3:0] holding;
  logic expiry;
  logic charge_valid;
  logic [1:0] charge_slot;
  logic [CHARGE_W-1:0] charge_amount;
  logic [3:0] charge_pend;

  wdw_sched_swap #(
      .SEGS       (2),
      .SLICE_FLOOR(SLICE_W'(SLICE)),
      .SLICE_START(SLICE_W'(SLICE))
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slice        (SLICE_W'(SLICE)),
      .i_resident     (i_resident),
      .i_live         (i_live),
      .i_stop         (i_stop),
      .i_sys          (4'b0000),
      .i_positive     (i_positive),
      .i_rank         ('0),
      .i_seg_mask     (i_seg_mask),
      .i_ctx_done     (i_ctx_done),
      .i_ctx_drained  (i_ctx_drained),
      .i_ctx_ready    (i_ctx_ready),
      .i_ctx_last     (i_ctx_last),
      .o_run          (run),
      .o_drain        (drain),
      .o_holding      (holding),
      .o_expiry       (expiry),
      .o_charge_valid (charge_valid),
      .i_charge_ready (1'b1),
      .i_charge_idle  (1'b1),
      .o_charge_slot  (charge_slot),
      .o_charge_amount(charge_amount),
      .o_charge_pend  (charge_pend)
  );

  // history for the environment and the properties
  logic            reset_seen_r = 1'b0;
  logic [3:0]      resident_r;
  logic [3:0]      done_r;
  logic [3:0]      stop_r;
  logic [3:0]      holding_r;
  logic [3:0]      last_r;
  logic [3:0]      run_r;
  logic [3:0][1:0] mask_r;
  logic [3:0][2:0] drain_wait_r;
  logic [3:0][2:0] last_wait_r;
  logic [3:0][5:0] wait_r;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
    resident_r   <= i_resident;
    done_r       <= i_ctx_done;
    stop_r       <= i_stop;
    holding_r    <= holding;
    last_r       <= i_ctx_last;
    run_r        <= run;
    mask_r       <= i_seg_mask;
    for (int s = 0; s < 4; s++) begin
      drain_wait_r[s] <= (drain[s] && !run[s] && !i_ctx_drained[s]) ? drain_wait_r[s] + 3'd1 : 3'd0;
      // once the last multiplication is in flight the job finishes
      if (!i_resident[s] || i_ctx_done[s]) last_wait_r[s] <= '0;
      else if (last_wait_r[s] != '0 || (run[s] && i_ctx_last[s]))
        last_wait_r[s] <= last_wait_r[s] + 3'd1;
      // a job past its last multiplication needs no engine, so it does not wait
      if (!i_rst_n || !i_live[s] || i_stop[s] || !i_ctx_ready[s] || !i_positive[s] || holding[s]
          || i_ctx_last[s]) begin
        wait_r[s] <= '0;
      end else if (wait_r[s] != '1) begin
        wait_r[s] <= wait_r[s] + 6'd1;
      end
    end
  end

  // the environment: legal bank sets, the scheduler's slot rules and bounded sequencer answers
  always_comb begin
    if (!reset_seen_r) assume (!i_rst_n);
    for (int s = 0; s < 4; s++) begin
      if (s < 2)
        assume (i_seg_mask[s] == 2'b01 || i_seg_mask[s] == 2'b11);
        else assume (i_seg_mask[s] == 2'b10);
      assume (!i_live[s] || (i_resident[s] && !i_ctx_done[s]));
      if (reset_seen_r && i_rst_n) begin
        if (resident_r[s] && i_resident[s]) assume (i_seg_mask[s] == mask_r[s]);
        if (resident_r[s] && i_resident[s] && done_r[s]) assume (i_ctx_done[s]);
        if (resident_r[s] && i_resident[s] && stop_r[s]) assume (i_stop[s]);
        if (resident_r[s] && !i_resident[s]) assume (!holding_r[s] && !holding[s]);
        if (drain_wait_r[s] >= 3'(DRAIN_MAX)) assume (i_ctx_drained[s]);
        if (last_wait_r[s] >= 3'(LAST_MAX)) assume (i_ctx_done[s]);
        // the last multiplication issues while the job runs, and the flag stays until the end
        if (!last_r[s] && i_ctx_last[s]) assume (run[s] || run_r[s]);
        if (resident_r[s] && i_resident[s] && last_r[s] && !i_ctx_done[s]) assume (i_ctx_last[s]);
      end
    end
    // a two-segment job and a job in the same bank of segment 1 never coexist
    assume (!(i_resident[0] && i_seg_mask[0] == 2'b11 && i_resident[2]));
    assume (!(i_resident[1] && i_seg_mask[1] == 2'b11 && i_resident[3]));
  end

  // one context per segment, run only on a resident job, and bounded wait
  logic [1:0] seen;
  logic overlap;

  always_comb begin
    seen    = '0;
    overlap = 1'b0;
    for (int s = 0; s < 4; s++) begin
      if (run[s] || drain[s]) begin
        if ((seen & i_seg_mask[s]) != '0) overlap = 1'b1;
        seen |= i_seg_mask[s];
      end
    end
    if (reset_seen_r && i_rst_n) begin
      assert (!overlap);
      for (int s = 0; s < 4; s++) begin
        assert (!run[s] || i_resident[s]);
        assert (wait_r[s] <= 6'(BOUND));
      end
    end
  end

endmodule
