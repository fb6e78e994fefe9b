module wdw_sched_slices
  import wdw_pkg::*;
  import wdw_sched_pkg::*;
#(
    parameter  int unsigned               QUEUES      = NUM_QUEUES,
    parameter  int unsigned               SEGS        = NUM_SEGS,
    parameter  int unsigned               SLICE_BITS  = SLICE_W,
    parameter  logic        [SLICE_W-1:0] SLICE_FLOOR = MIN_SLICE,
    parameter  logic        [SLICE_W-1:0] SLICE_START = DEFAULT_SLICE,
    localparam int unsigned               QUEUE_BITS  = $clog2(QUEUES),
    localparam int unsigned               SLOTS       = 2 * SEGS,
    localparam int unsigned               CELLS       = SLOTS,
    localparam int unsigned               SLOT_BITS   = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [SLICE_W-1:0] i_slice,

    // slot records and deficits
    input slot_state_e                          i_state    [SLOTS],
    input slot_job_t                            i_job      [SLOTS],
    input logic        [ SLOTS-1:0]             i_started,
    input logic        [ SLOTS-1:0]             i_stop,
    input logic        [ SLOTS-1:0]             i_split,
    input logic        [ SLOTS-1:0]             i_spilling,
    input logic        [ SLOTS-1:0][ CELLS-1:0] i_cells,
    input logic        [ SLOTS-1:0][RANK_W-1:0] i_rank,
    // D > 0 of the queue of each slot
    input logic        [ SLOTS-1:0]             i_credit,
    input logic        [ CELLS-1:0]             i_res_cells,

    // contexts, the split sign's pair merged into its lead
    input logic [SLOTS-1:0] i_ctx_done,
    input logic [SLOTS-1:0] i_ctx_drained,
    input logic [SLOTS-1:0] i_ctx_ready,
    input logic [SLOTS-1:0] i_ctx_last,

    // hand-over
    output logic [SLOTS-1:0]           o_resident,
    output logic [SLOTS-1:0]           o_live,
    output logic [SLOTS-1:0][SEGS-1:0] o_masks,
    output logic [SLOTS-1:0]           o_run,
    output logic [SLOTS-1:0]           o_drain,
    output logic [SLOTS-1:0]           o_holding,
    output logic                       o_expiry,
    output logic                       o_swap_now,
    output logic [SLOTS-1:0]           o_eligible,

    // lane-cycle charges
    output logic                  o_charge_valid,
    input  logic                  i_charge_ready,
    input  logic                  i_charge_idle,
    output logic [ SLOT_BITS-1:0] o_charge_slot,
    output logic [  CHARGE_W-1:0] o_charge_amount,
    output logic [     SLOTS-1:0] o_charge_pend,
    input  logic                  i_paid_valid,
    input  logic [QUEUE_BITS-1:0] i_paid_queue,
    input  logic [  CHARGE_W-1:0] i_paid_amount,

    // sequencers and ring
    output logic      [SLOTS-1:0] o_ctx_run,
    output logic      [SLOTS-1:0] o_ctx_stop,
    output ring_cfg_t             o_ring_cfg,

    // statistics events and observation
    output logic [      SEGS-1:0]                 o_stat_seg_busy,
    output logic [     SLOTS-1:0]                 o_stat_swapped,
    output logic                                  o_stat_charge_valid,
    output logic [QUEUE_BITS-1:0]                 o_stat_charge_queue,
    output logic [  CHARGE_W-1:0]                 o_stat_charge_amount,
    output logic [      SEGS-1:0]                 o_dbg_seg_valid,
    output logic [      SEGS-1:0][QUEUE_BITS-1:0] o_dbg_seg_queue
);

  localparam logic [SLOT_BITS-1:0] PEER_SLOT_BIT = SLOT_BITS'(SLOTS / 2);

  // slot summaries for the hand-over
  logic [SLOTS-1:0] slot_positive;
  logic [SLOTS-1:0] slot_sys;
  logic [SLOTS-1:0] swapped;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      o_resident[s] = i_state[s] == SLOT_RUN;
      o_live[s] = o_resident[s] && i_started[s] && !i_ctx_done[s];
      slot_sys[s] = i_job[s].sys;
      slot_positive[s] = i_job[s].sys || i_credit[s]
          || (i_cells[s] & i_res_cells) != '0;
      o_masks[s] = SEGS'(i_job[s].seg_mask);
    end
  end

  wdw_sched_swap #(
      .SEGS       (SEGS),
      .SLICE_FLOOR(SLICE_FLOOR),
      .SLICE_START(SLICE_START),
      .SLICE_BITS (SLICE_BITS)
  ) u_swap (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slice        (i_slice),
      .i_resident     (o_resident),
      .i_live         (o_live),
      .i_stop         (i_stop),
      .i_sys          (slot_sys),
      .i_spilling     (i_spilling),
      .i_positive     (slot_positive),
      .i_rank         (i_rank),
      .i_seg_mask     (o_masks),
      .i_ctx_done     (i_ctx_done),
      .i_ctx_drained  (i_ctx_drained),
      .i_ctx_ready    (i_ctx_ready),
      .i_ctx_last     (i_ctx_last),
      .o_run          (o_run),
      .o_drain        (o_drain),
      .o_holding      (o_holding),
      .o_expiry       (o_expiry),
      .o_swap_now     (o_swap_now),
      .o_charge_valid (o_charge_valid),
      .i_charge_ready (i_charge_ready),
      .i_charge_idle  (i_charge_idle),
      .o_charge_slot  (o_charge_slot),
      .o_charge_amount(o_charge_amount),
      .o_charge_pend  (o_charge_pend),
      .o_swapped      (swapped),
      .o_eligible     (o_eligible)
  );

  // ring joins follow the jobs that hold their segments
  always_comb begin
    o_ring_cfg = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (o_run[s] || o_drain[s]) begin
        case (i_job[s].seg_mask)
          4'b0011: o_ring_cfg.join_low = 1'b1;
          4'b1100: o_ring_cfg.join_high = 1'b1;
          4'b1111: begin
            if (i_split[s]) begin
              o_ring_cfg.join_low  = 1'b1;
              o_ring_cfg.join_high = 1'b1;
            end else begin
              o_ring_cfg.join_all = 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // the q half of a split sign follows its lead
  always_comb begin
    o_ctx_run  = o_run;
    o_ctx_stop = i_stop;
    for (int s = 0; s < SLOTS; s++) begin
      if (i_split[s]) begin
        o_ctx_run[SLOT_BITS'(s)^PEER_SLOT_BIT]  = o_run[s];
        o_ctx_stop[SLOT_BITS'(s)^PEER_SLOT_BIT] = i_stop[s];
      end
    end
  end

  // statistics events, a cycle late
  logic [SEGS-1:0] seg_busy;

  always_comb begin
    seg_busy = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (o_ctx_run[s] || o_drain[s]) seg_busy |= o_masks[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat_seg_busy     <= '0;
      o_stat_swapped      <= '0;
      o_stat_charge_valid <= 1'b0;
    end else begin
      o_stat_seg_busy     <= seg_busy;
      o_stat_swapped      <= swapped;
      o_stat_charge_valid <= i_paid_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_stat_charge_queue  <= i_paid_queue;
    o_stat_charge_amount <= i_paid_amount;
  end

  // running queue of each segment
  logic [SEGS-1:0] dbg_valid;
  logic [SEGS-1:0][QUEUE_BITS-1:0] dbg_queue;

  always_comb begin
    dbg_valid = '0;
    dbg_queue = '0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int seg = 0; seg < SEGS; seg++) begin
        if (o_run[s] && !i_job[s].sys && i_job[s].seg_mask[seg]) begin
          dbg_valid[seg] = 1'b1;
          dbg_queue[seg] = QUEUE_BITS'(i_job[s].queue_id);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dbg_seg_valid <= '0;
      o_dbg_seg_queue <= '0;
    end else begin
      o_dbg_seg_valid <= dbg_valid;
      o_dbg_seg_queue <= dbg_queue;
    end
  end

`ifndef SYNTHESIS
  a_run_resident :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_run & ~o_resident) == '0)
  else $error("wdw_sched_slices: a slot runs without a resident job");
`endif

endmodule
