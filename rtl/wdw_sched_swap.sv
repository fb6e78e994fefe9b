module wdw_sched_swap
  import wdw_pkg::*;
  import wdw_sched_pkg::*;
#(
    parameter int unsigned SEGS = NUM_SEGS,
    parameter logic [SLICE_W-1:0] SLICE_FLOOR = MIN_SLICE,
    parameter logic [SLICE_W-1:0] SLICE_START = DEFAULT_SLICE,
    parameter int unsigned SLICE_BITS = SLICE_W,
    localparam int unsigned SLOTS = 2 * SEGS,
    localparam int unsigned INDEX_W = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [SLICE_W-1:0] i_slice,

    // resident jobs
    input logic [SLOTS-1:0]             i_resident,
    input logic [SLOTS-1:0]             i_live,
    input logic [SLOTS-1:0]             i_stop,
    input logic [SLOTS-1:0]             i_sys,
    input logic [SLOTS-1:0]             i_spilling,
    input logic [SLOTS-1:0]             i_positive,
    input logic [SLOTS-1:0][RANK_W-1:0] i_rank,
    input logic [SLOTS-1:0][  SEGS-1:0] i_seg_mask,

    // contexts
    input logic [SLOTS-1:0] i_ctx_done,
    input logic [SLOTS-1:0] i_ctx_drained,
    input logic [SLOTS-1:0] i_ctx_ready,
    input logic [SLOTS-1:0] i_ctx_last,

    output logic [SLOTS-1:0] o_run,
    output logic [SLOTS-1:0] o_drain,
    output logic [SLOTS-1:0] o_holding,
    output logic             o_expiry,
    output logic             o_swap_now,

    // lane-cycle charges
    output logic                o_charge_valid,
    input  logic                i_charge_ready,
    input  logic                i_charge_idle,
    output logic [ INDEX_W-1:0] o_charge_slot,
    output logic [CHARGE_W-1:0] o_charge_amount,
    output logic [   SLOTS-1:0] o_charge_pend,

    output logic [SLOTS-1:0] o_swapped,
    output logic [SLOTS-1:0] o_eligible
);

  logic [SLOTS-1:0] run_r;
  logic [SLOTS-1:0] drain_r;
  logic [SLOTS-1:0] claim_r;
  logic [1:0] drain_count_r[SLOTS];
  logic [CHARGE_W-1:0] charge_r[SLOTS];
  logic [SLOTS-1:0] charge_pend_r;
  logic [SLOTS-1:0] expiry_pend_r;
  logic [SLICE_BITS-1:0] slice_count_r;
  logic expiry_r;
  logic expiry_now;
  logic [INDEX_W-1:0] turn_r;
  logic [SLOTS-1:0] eligible_r;
  logic swap_now;
  logic [SLOTS-1:0] holding;
  logic [CHARGE_TICK_W-1:0] tick_count_r;
  logic tick;

  // slice timer
  logic [SLICE_BITS-1:0] slice_value;

  assign expiry_now  = slice_count_r <= SLICE_BITS'(1);

  // a shorter SLICE also cuts the slice under way, so the bounded wait holds from the write on
  assign slice_value = SLICE_BITS'((i_slice < SLICE_FLOOR) ? SLICE_FLOOR : i_slice);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slice_count_r <= SLICE_BITS'(SLICE_START);
      expiry_r      <= 1'b0;
      turn_r        <= '0;
    end else begin
      if (swap_now) turn_r <= turn_r + INDEX_W'(1);
      if (expiry_now || slice_count_r > slice_value) slice_count_r <= slice_value;
      else slice_count_r <= slice_count_r - SLICE_BITS'(1);
      if (expiry_now) expiry_r <= 1'b1;
      else if (swap_now) expiry_r <= 1'b0;
    end
  end

  assign o_expiry = expiry_r;

  // charges also reach the deficits between expiries, so admission sees current deficits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tick_count_r <= '0;
    else tick_count_r <= tick_count_r + CHARGE_TICK_W'(1);
  end

  assign tick = tick_count_r == '1;

  // swaps are decided once every charge of the expiry has reached the deficits
  assign swap_now = expiry_r && expiry_pend_r == '0 && !expiry_now && i_charge_idle;
  assign o_swap_now = swap_now;

  // job states
  logic [SLOTS-1:0] ready;
  logic [SLOTS-1:0] eligible;
  logic [ SEGS-1:0] seg_held;

  // The start decision reads the context answers a cycle late and gates its result with the
  // current ones, so a late done flag never lets a finished job start. A job past its last
  // multiplication needs no engine and is never started again.
  logic [SLOTS-1:0] live_r;
  logic [SLOTS-1:0] ctx_ready_r;
  logic [SLOTS-1:0] startable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r      <= '0;
      ctx_ready_r <= '0;
    end else begin
      live_r      <= i_live & ~i_ctx_last;
      ctx_ready_r <= i_ctx_ready;
    end
  end

  always_comb begin
    seg_held = '0;
    for (int s = 0; s < SLOTS; s++) begin
      holding[s]   = run_r[s] || drain_r[s] || claim_r[s];
      ready[s]     = live_r[s] && ctx_ready_r[s] && i_resident[s] && !holding[s] && !i_stop[s]
          && !i_spilling[s];
      eligible[s]  = ready[s] && i_positive[s];
      startable[s] = i_live[s] && i_ctx_ready[s];
      if (holding[s]) seg_held |= i_seg_mask[s];
    end
  end

  // rank order of every pair of slots, ties to the lower slot, compared once per pair
  logic [SLOTS-1:0][SLOTS-1:0] ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        ahead_r[s][s] <= 1'b0;
        for (int o = s + 1; o < SLOTS; o++) begin
          ahead_r[s][o] <= $signed(i_rank[s]) >= $signed(i_rank[o]);
          ahead_r[o][s] <= $signed(i_rank[s]) < $signed(i_rank[o]);
        end
      end
    end
  end

  assign o_holding  = holding;
  assign o_eligible = eligible;
  assign o_run      = run_r;
  assign o_drain    = drain_r;

  // segment hand-over
  logic [SLOTS-1:0] run_nxt;
  logic [SLOTS-1:0] drain_nxt;
  logic [SLOTS-1:0] claim_nxt;
  logic [SLOTS-1:0] leave;
  logic [SLOTS-1:0] best;
  logic [SLOTS-1:0] swapped;

  assign o_swapped = swapped;

  always_comb begin
    logic [SEGS-1:0] taken;
    logic [SEGS-1:0] others;
    logic [SLOTS-1:0] started;
    logic [SLOTS-1:0] spare;
    logic [INDEX_W-1:0] pick;
    pick      = '0;
    taken     = '0;
    others    = '0;
    started   = '0;
    spare     = '0;
    best      = '0;
    run_nxt   = run_r;
    drain_nxt = drain_r;
    claim_nxt = claim_r;
    leave     = '0;
    swapped   = '0;

    // finished contexts give their segments back
    for (int s = 0; s < SLOTS; s++) begin
      if (run_r[s] && (i_ctx_done[s] || !i_resident[s])) begin
        run_nxt[s]   = 1'b0;
        drain_nxt[s] = 1'b1;
      end
      if (drain_r[s] && drain_count_r[s] >= 2'(DRAIN_GUARD) && i_ctx_drained[s]) begin
        drain_nxt[s] = 1'b0;
        leave[s]     = 1'b1;
      end
      if (claim_r[s] && (i_ctx_done[s] || i_stop[s] || !i_resident[s] || i_spilling[s]))
        claim_nxt[s] = 1'b0;
      // a job decided for a spill leaves as at a swap
      if (run_r[s] && run_nxt[s] && i_spilling[s]) begin
        run_nxt[s]   = 1'b0;
        drain_nxt[s] = 1'b1;
        swapped[s]   = !i_ctx_last[s];
      end
    end

    // claimed jobs start once every segment is drained
    for (int s = 0; s < SLOTS; s++) begin
      others = '0;
      for (int o = 0; o < SLOTS; o++) begin
        if (o != s && (run_r[o] || drain_r[o])) others |= i_seg_mask[o];
      end
      if (claim_nxt[s] && (others & i_seg_mask[s]) == '0) begin
        claim_nxt[s] = 1'b0;
        run_nxt[s]   = 1'b1;
      end
    end

    if (swap_now) begin
      // eligible standby jobs take all of their segments at once
      for (int s = 0; s < SLOTS; s++) begin
        if (claim_r[s]) taken |= i_seg_mask[s];
      end
      // jobs that were already waiting go first, and the first pick rotates between expiries
      for (int pass = 0; pass < 2; pass++) begin
        for (int k = 0; k < SLOTS; k++) begin
          pick = INDEX_W'(k) + turn_r;
          if (eligible[pick] && (eligible_r[pick] == (pass == 0)) && (taken & i_seg_mask[pick]) == '0) begin
            started[pick] = 1'b1;
            taken |= i_seg_mask[pick];
          end
        end
      end
      claim_nxt |= started & startable;

      // A job that loses one segment leaves all. One whose last multiplication is in flight
      // leaves as well and ends from its bank, because its remaining requests need no engine,
      // so that departure is no swap.
      for (int s = 0; s < SLOTS; s++) begin
        if (run_r[s] && run_nxt[s] && (taken & i_seg_mask[s]) != '0) begin
          run_nxt[s]   = 1'b0;
          drain_nxt[s] = 1'b1;
          swapped[s]   = !i_ctx_last[s];
        end
      end
    end else begin
      // idle segments start a ready job at once, an eligible one first
      taken = seg_held;
      for (int s = 0; s < SLOTS; s++) begin
        if (eligible[s] && (taken & i_seg_mask[s]) == '0) begin
          started[s] = 1'b1;
          taken |= i_seg_mask[s];
        end
      end

      // otherwise the least overdrawn ready job, one a cycle, to keep debts even
      for (int s = 0; s < SLOTS; s++) begin
        spare[s] = ready[s] && !started[s] && (taken & i_seg_mask[s]) == '0;
      end
      for (int s = 0; s < SLOTS; s++) begin
        best[s] = spare[s] && (~spare | ahead_r[s] | (SLOTS'(1) << s)) == '1;
      end
      run_nxt |= (started | best) & startable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r         <= '0;
      drain_r       <= '0;
      claim_r       <= '0;
      eligible_r    <= '0;
      drain_count_r <= '{default: '0};
    end else begin
      run_r      <= run_nxt;
      drain_r    <= drain_nxt;
      claim_r    <= claim_nxt;
      eligible_r <= eligible;
      for (int s = 0; s < SLOTS; s++) begin
        if (!drain_r[s]) drain_count_r[s] <= '0;
        else if (drain_count_r[s] != 2'd3) drain_count_r[s] <= drain_count_r[s] + 2'd1;
      end
    end
  end

  // lane-cycle accounts, handed to the deficits one slot a cycle
  always_comb begin
    o_charge_valid = 1'b0;
    o_charge_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (charge_pend_r[s]) begin
        o_charge_valid = 1'b1;
        o_charge_slot  = INDEX_W'(s);
      end
    end
  end

  assign o_charge_amount = charge_r[o_charge_slot];
  assign o_charge_pend   = charge_pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_r      <= '{default: '0};
      charge_pend_r <= '0;
      expiry_pend_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        logic taken_now;
        logic [CHARGE_W-1:0] base;
        logic [CHARGE_W-1:0] lanes;
        taken_now = o_charge_valid && i_charge_ready && o_charge_slot == INDEX_W'(s);
        base = taken_now ? '0 : charge_r[s];
        // a start-up setup gathers nothing, or the next job in its slot would pay for it
        lanes = i_sys[s] ? '0 : CHARGE_W'(LANES_PER_SEG * $countones(i_seg_mask[s]));
        if (!holding[s] || base <= ~lanes) charge_r[s] <= holding[s] ? base + lanes : base;
        if (taken_now) begin
          charge_pend_r[s] <= 1'b0;
          expiry_pend_r[s] <= 1'b0;
        end
        if ((((expiry_now || tick) && holding[s]) || leave[s]) && !i_sys[s])
          charge_pend_r[s] <= 1'b1;
        if (expiry_now && holding[s] && !i_sys[s]) expiry_pend_r[s] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // one context on a segment at a time
  logic [SEGS-1:0] segs_seen;
  logic segs_overlap;

  always_comb begin
    segs_seen    = '0;
    segs_overlap = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (run_r[s] || drain_r[s]) begin
        if ((segs_seen & i_seg_mask[s]) != '0) segs_overlap = 1'b1;
        segs_seen |= i_seg_mask[s];
      end
    end
  end

  // start-up setups are never charged
  for (genvar s = 0; s < SLOTS; s++) begin : g_sys_charge
    a_sys_gathers_nothing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_sys[s] && i_resident[s] |-> charge_r[s] == '0 && !charge_pend_r[s])
    else $error("wdw_sched_swap: start-up setup in slot %0d gathered a charge", s);
  end

  a_one_context_per_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !segs_overlap)
  else $error("wdw_sched_swap: two contexts hold one segment");

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_checks
    // one run flag drives every segment of the job, so it is active on all of them or on none
    a_run_on_resident :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r[s] |-> i_resident[s])
    else $error("wdw_sched_swap: run raised on a slot without a job");

    a_claim_resolves :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_r[s] |-> !run_r[s])
    else $error("wdw_sched_swap: claimed job already running");
  end
`endif

endmodule
