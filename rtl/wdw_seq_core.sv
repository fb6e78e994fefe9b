module wdw_seq_core
  import wdw_pkg::*;
  import wdw_dp_pkg::*;
  import wdw_prog_pkg::*;
#(
    parameter int unsigned SEGMENT        = 0,
    parameter bit          WDW_HAS_4096   = 1'b1,
    parameter bit          WDW_HAS_X25519 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // scheduler, one entry per bank
    input  logic    [NUM_BANKS-1:0]               i_start,
    input  job_t                                  i_job,
    input  logic    [NUM_BANKS-1:0]               i_run,
    input  logic    [NUM_BANKS-1:0]               i_stop,
    input  logic    [NUM_BANKS-1:0]               i_retire,
    output logic    [NUM_BANKS-1:0]               o_resident,
    output logic    [NUM_BANKS-1:0]               o_done,
    output status_e [NUM_BANKS-1:0]               o_status,
    output logic    [NUM_BANKS-1:0]               o_drained,
    output logic    [NUM_BANKS-1:0]               o_ready,
    output logic    [NUM_BANKS-1:0]               o_last,
    output logic    [NUM_BANKS-1:0]               o_last_taken,
    output logic    [NUM_BANKS-1:0][NUM_SEGS-1:0] o_seg_mask,
    input  logic    [NUM_BANKS-1:0]               i_peer_done,

    // request ports
    output logic     [NUM_BANKS-1:0] o_ld_valid,
    output ld_req_t  [NUM_BANKS-1:0] o_ld,
    input  logic     [NUM_BANKS-1:0] i_ld_grant,
    output logic     [NUM_BANKS-1:0] o_rev_valid,
    output rev_req_t [NUM_BANKS-1:0] o_rev,
    input  logic     [NUM_BANKS-1:0] i_rev_grant,
    output logic     [NUM_BANKS-1:0] o_key_valid,
    output key_req_t [NUM_BANKS-1:0] o_key,
    input  logic     [NUM_BANKS-1:0] i_key_grant,

    // completions
    input logic    [NUM_BANKS-1:0]             i_ld_done_valid,
    input logic    [    VAR_W-1:0]             i_ld_done_dst,
    input logic                                i_ld_done_fail,
    input logic    [NUM_BANKS-1:0]             i_key_done_valid,
    input logic    [NUM_BANKS-1:0]             i_rev_done_valid,
    input logic                                i_rev_done_flag,
    input status_e                             i_rev_done_status,
    input logic    [NUM_BANKS-1:0]             i_bits_valid,
    input logic    [NUM_BANKS-1:0][WORD_W-1:0] i_bits_data,
    input logic    [NUM_BANKS-1:0]             i_bits_last,

    // engine outputs for the segments of the active job
    output dp_uop_t                    o_uop,
    output dp_ringctl_t                o_ring_ctl,
    output logic        [NUM_SEGS-1:0] o_active_mask,
    output logic                       o_active_bank,
    output logic                       o_bank_port_free,

    // context save and load, one entry per bank
    input  logic        [    NUM_BANKS-1:0]       i_hold,
    output logic        [    NUM_BANKS-1:0]       o_parked,
    output logic        [    NUM_BANKS-1:0]       o_quiet,
    output ctx_regs_t   [    NUM_BANKS-1:0]       o_regs,
    output bits_regs_t  [    NUM_BANKS-1:0]       o_buffer_regs,
    output ctx_parked_t [    NUM_BANKS-1:0]       o_parked_op,
    input  logic        [    NUM_BANKS-1:0]       i_load,
    input  ctx_regs_t                             i_load_regs,
    input  bits_regs_t                            i_load_buffer_regs,
    input  ctx_parked_t                           i_load_parked_op,
    input  logic        [    NUM_BANKS-1:0]       i_save_rd_en,
    input  logic        [BUFFER_ADDR_W-1:0]       i_save_rd_addr,
    output logic        [    NUM_BANKS-1:0][63:0] o_save_rd_data,
    input  logic        [    NUM_BANKS-1:0]       i_load_wr_en,
    input  logic        [BUFFER_ADDR_W-1:0]       i_load_wr_addr,
    input  logic        [             63:0]       i_load_wr_data
);

  typedef enum logic [1:0] {
    ENG_IDLE  = 2'd0,
    ENG_RUN   = 2'd1,
    ENG_DRAIN = 2'd2,
    ENG_ZERO  = 2'd3
  } engine_state_e;

  engine_state_e                           state_r;
  logic                                    owner_r;
  logic                                    mac_valid_r;
  mac_op_t                                 mac_op_r;
  logic                                    zero_temps_r;
  logic                                    accepted_r;
  logic                                    engine_empty;
  logic                                    fetch_turn_r;

  logic          [NUM_BANKS-1:0]           wants_run;
  logic          [NUM_BANKS-1:0]           owner_run;
  logic          [NUM_BANKS-1:0]           engine_quiet;
  logic          [NUM_BANKS-1:0]           mac_valid;
  mac_op_t       [NUM_BANKS-1:0]           mac_op;
  logic          [NUM_BANKS-1:0]           fetch_req;
  logic          [NUM_BANKS-1:0][PC_W-1:0] fetch_pc;
  logic          [NUM_BANKS-1:0]           fetch_grant;
  cls_e          [NUM_BANKS-1:0]           cls;
  instr_t                                  fetch_word;
  logic                                    fetch_sel;
  logic                                    mac_take;
  logic                                    mme_ready;
  logic                                    mme_idle;
  logic                                    mme_room;
  logic                                    zero_done;
  logic          [NUM_BANKS-1:0]           unfinished;
  logic          [NUM_BANKS-1:0]           ctx_last;
  logic          [NUM_BANKS-1:0]           ctx_final;
  logic          [NUM_BANKS-1:0]           parked_r;
  mac_op_t       [NUM_BANKS-1:0]           parked_op_r;
  logic          [NUM_BANKS-1:0]           parked;
  logic                                    park;
  logic                                    restore;
  logic                                    pick;
  logic                                    pick_bank;
  logic                                    chinv_more;
  logic          [NUM_BANKS-1:0]           last_seen_r;
  logic                                    final_room;
  logic                                    keep_final_r;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_ctx
    wdw_seq_ctx #(
        .SLOT          (SLOT_W'(SEGMENT * NUM_BANKS + bank)),
        .WDW_HAS_4096  (WDW_HAS_4096),
        .WDW_HAS_X25519(WDW_HAS_X25519)
    ) u_ctx (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_start           (i_start[bank]),
        .i_job             (i_job),
        .i_run             (i_run[bank]),
        .i_stop            (i_stop[bank]),
        .i_retire          (i_retire[bank]),
        .o_resident        (o_resident[bank]),
        .o_done            (o_done[bank]),
        .o_status          (o_status[bank]),
        .o_ready           (o_ready[bank]),
        .o_last            (ctx_last[bank]),
        .o_final           (ctx_final[bank]),
        .o_wants_run       (wants_run[bank]),
        .o_unfinished      (unfinished[bank]),
        .i_parked          (parked[bank]),
        .i_mac_pending     (mac_valid_r && owner_r == bank[0]),
        .i_peer_done       (i_peer_done[bank]),
        .o_seg_mask        (o_seg_mask[bank]),
        .o_cls             (cls[bank]),
        .o_fetch_req       (fetch_req[bank]),
        .o_fetch_pc        (fetch_pc[bank]),
        .i_fetch_grant     (fetch_grant[bank]),
        .i_fetch_word      (fetch_word),
        .i_owner_run       (owner_run[bank]),
        .i_engine_quiet    (engine_quiet[bank]),
        .i_drained         (o_drained[bank]),
        .i_mac_take        (mac_take),
        .o_mac_valid       (mac_valid[bank]),
        .o_mac_op          (mac_op[bank]),
        .o_ld_valid        (o_ld_valid[bank]),
        .o_ld              (o_ld[bank]),
        .i_ld_grant        (i_ld_grant[bank]),
        .o_rev_valid       (o_rev_valid[bank]),
        .o_rev             (o_rev[bank]),
        .i_rev_grant       (i_rev_grant[bank]),
        .o_key_valid       (o_key_valid[bank]),
        .o_key             (o_key[bank]),
        .i_key_grant       (i_key_grant[bank]),
        .i_ld_done_valid   (i_ld_done_valid[bank]),
        .i_ld_done_dst     (i_ld_done_dst),
        .i_ld_done_fail    (i_ld_done_fail),
        .i_key_done_valid  (i_key_done_valid[bank]),
        .i_rev_done_valid  (i_rev_done_valid[bank]),
        .i_rev_done_flag   (i_rev_done_flag),
        .i_rev_done_status (i_rev_done_status),
        .i_bits_valid      (i_bits_valid[bank]),
        .i_bits_data       (i_bits_data[bank]),
        .i_bits_last       (i_bits_last[bank]),
        .i_hold            (i_hold[bank]),
        .o_parked          (o_parked[bank]),
        .o_quiet           (o_quiet[bank]),
        .o_regs            (o_regs[bank]),
        .o_buffer_regs     (o_buffer_regs[bank]),
        .i_load            (i_load[bank]),
        .i_load_regs       (i_load_regs),
        .i_load_buffer_regs(i_load_buffer_regs),
        .i_save_rd_en      (i_save_rd_en[bank]),
        .i_save_rd_addr    (i_save_rd_addr),
        .o_save_rd_data    (o_save_rd_data[bank]),
        .i_load_wr_en      (i_load_wr_en[bank]),
        .i_load_wr_addr    (i_load_wr_addr),
        .i_load_wr_data    (i_load_wr_data)
    );

    assign o_parked_op[bank].valid = parked_r[bank];
    assign o_parked_op[bank].op = parked_op_r[bank];

    assign owner_run[bank] = (state_r == ENG_RUN) && (owner_r == bank[0]);
    assign o_drained[bank] = (state_r == ENG_IDLE) || (owner_r != bank[0]);
    assign parked[bank] = parked_r[bank] || (park && owner_r == bank[0]);
    assign engine_quiet[bank] = (o_drained[bank] || engine_empty) && !parked[bank];

    assign o_last_taken[bank] = ctx_last[bank];

    // The last macro-instruction counts as in flight once the macro-instruction register holds
    // it and a drain starting now would issue it.
    assign o_last[bank] = ctx_last[bank] && !parked[bank] &&
        !(state_r == ENG_RUN && owner_r == bank[0] && mac_valid_r && !final_room);
  end

  // The scheduler decides a departure on the last flags of the cycle before the run falls, so the
  // drain keeps the answer of that cycle.
  assign final_room = wants_run[owner_r] ? mme_room : last_seen_r[owner_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_seen_r <= '0;
    else last_seen_r <= o_last;
  end

  // instruction fetch, the running context first
  always_comb begin
    if (fetch_req[0] && fetch_req[1]) begin
      if (state_r == ENG_RUN) fetch_sel = owner_r;
      else fetch_sel = fetch_turn_r;
    end else begin
      fetch_sel = fetch_req[1];
    end
  end

  assign fetch_word = fetch(fetch_pc[fetch_sel]);
  assign fetch_grant = fetch_req & (fetch_sel ? 2'b10 : 2'b01);

  // The engine reports idle one cycle late, so the cycle after a hand-over does not count as empty.
  assign engine_empty = !mac_valid_r && !accepted_r && mme_idle;

  // macro-instruction register
  assign mac_take = (state_r == ENG_RUN) && (!mac_valid_r || (mme_ready && !chinv_more));

  // CHINV goes to the engine one step at a time, and a drain parks the steps not yet accepted
  assign chinv_more = (mac_op_r.op == MO_CHINV) &&
      (mac_op_r.imm[CHINV_STEP_W-1:0] != CHINV_STEP_W'(CHINV_STEPS - 1));

  // A displaced job takes back the macro-instruction that the engine has not accepted, or the CHINV
  // steps left, and issues it first when it runs again. A drain then waits only for work that is
  // no longer than an MM. The last macro-instruction is issued in the drain instead when the
  // engine would still finish it within one MM, so a job that leaves after it ends from its bank
  // and never runs again.
  assign park = (state_r == ENG_DRAIN) && mac_valid_r && unfinished[owner_r] &&
      !(ctx_final[owner_r] && keep_final_r);

  assign pick = (state_r == ENG_IDLE) && (wants_run != '0);
  assign pick_bank = !wants_run[0];
  assign restore = pick && parked_r[pick_bank];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mac_valid_r <= 1'b0;
      mac_op_r    <= '0;
      accepted_r  <= 1'b0;
    end else begin
      accepted_r <= mac_valid_r && mme_ready;
      if (restore) begin
        mac_valid_r <= 1'b1;
        mac_op_r    <= parked_op_r[pick_bank];
      end else if (mac_take && mac_valid[owner_r]) begin
        mac_valid_r <= 1'b1;
        mac_op_r    <= mac_op[owner_r];
      end else if (mme_ready && chinv_more) begin
        mac_op_r.imm <= mac_op_r.imm + 1'b1;
      end else if (mme_ready || park) begin
        mac_valid_r <= 1'b0;
      end
    end
  end

  // parked macro-instruction per bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r    <= '0;
      parked_op_r <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (i_start[bank] || i_retire[bank] || (restore && pick_bank == bank[0])) begin
          parked_r[bank] <= 1'b0;
        end else if (i_load[bank]) begin
          parked_r[bank]    <= i_load_parked_op.valid;
          parked_op_r[bank] <= i_load_parked_op.op;
        end else if (park && owner_r == bank[0]) begin
          parked_r[bank]    <= 1'b1;
          parked_op_r[bank] <= mac_op_r;
        end
      end
    end
  end

  // engine ownership and drain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ENG_IDLE;
      owner_r      <= 1'b0;
      zero_temps_r <= 1'b0;
      fetch_turn_r <= 1'b0;
      keep_final_r <= 1'b0;
    end else begin
      fetch_turn_r <= !fetch_turn_r;
      case (state_r)
        ENG_IDLE: begin
          if (pick) begin
            state_r <= ENG_RUN;
            owner_r <= pick_bank;
          end
        end
        ENG_RUN: begin
          if (!wants_run[owner_r]) begin
            state_r      <= ENG_DRAIN;
            keep_final_r <= final_room;
          end
        end
        ENG_DRAIN: begin
          if (engine_empty) begin
            state_r      <= ENG_ZERO;
            zero_temps_r <= 1'b1;
          end
        end
        default: begin
          if (zero_done) begin
            state_r      <= ENG_IDLE;
            zero_temps_r <= 1'b0;
          end
        end
      endcase
    end
  end

  wdw_mme #(
      .SEGMENT(SEGMENT)
  ) u_mme (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_op_valid      (mac_valid_r && !park),
      .o_op_ready      (mme_ready),
      .i_op            (mac_op_r),
      .i_cls           (cls[owner_r]),
      .i_bank          (owner_r),
      .o_uop           (o_uop),
      .o_ring_ctl      (o_ring_ctl),
      .o_idle          (mme_idle),
      .o_op_room       (mme_room),
      .o_bank_port_free(o_bank_port_free),
      .i_zero_temps    (zero_temps_r),
      .o_zero_done     (zero_done)
  );

  assign o_active_mask = (state_r == ENG_IDLE) ? '0 : o_seg_mask[owner_r];
  assign o_active_bank = owner_r;

`ifndef SYNTHESIS
  a_one_run_per_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_run[0] && i_run[1]))
  else $error("wdw_seq_core: both banks of segment %0d told to run", SEGMENT);

  a_zero_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zero_temps_r |-> !mac_valid_r)
  else $error("wdw_seq_core: lane temporaries zeroized with work waiting");

  a_mac_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mac_valid_r && !mme_ready && !park |=> mac_valid_r && $stable(
      mac_op_r
  ))
  else $error("wdw_seq_core: macro-instruction changed before it was taken");

  a_drain_issues_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ENG_DRAIN && unfinished[owner_r] && !(ctx_final[owner_r] && keep_final_r)
      |-> !(mac_valid_r && mme_ready))
  else $error("wdw_seq_core: macro-instruction of a displaced job issued during the drain");

  // A drain lasts no longer than one that waits for an MM accepted as the run falls, whether it
  // issues the final macro-instruction or parks it. The engine reports empty 12 cycles after the
  // latency of such an MM.
  localparam int unsigned DRAIN_SLACK = 13;
  localparam int unsigned DRAIN_COUNT_W = 11;

  logic [DRAIN_COUNT_W-1:0] drain_cycles_r;
  logic [DRAIN_COUNT_W-1:0] drain_limit;

  assign drain_limit = DRAIN_COUNT_W'(mm_plan(cls[owner_r]).latency) + DRAIN_COUNT_W'(DRAIN_SLACK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != ENG_DRAIN) drain_cycles_r <= '0;
    else if (drain_cycles_r != '1) drain_cycles_r <= drain_cycles_r + 1'b1;
  end

  a_drain_within_mm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ENG_DRAIN |-> drain_cycles_r <= drain_limit)
  else
    $error(
        "wdw_seq_core: drain of segment %0d past %0d cycles, the MM latency of its class and %0d",
        SEGMENT,
        drain_limit,
        DRAIN_SLACK
    );

  a_parked_off_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ENG_RUN |-> !parked_r[owner_r])
  else $error("wdw_seq_core: running job still has a parked macro-instruction");

  a_lead_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ENG_IDLE |-> o_seg_mask[owner_r][SEGMENT])
  else $error("wdw_seq_core: active job does not hold its own segment");
`endif

endmodule
