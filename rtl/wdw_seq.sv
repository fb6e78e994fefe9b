module wdw_seq
  import wdw_pkg::*;
  import wdw_dp_pkg::*;
#(
    parameter bit          WDW_HAS_4096   = 1'b1,
    parameter bit          WDW_HAS_X25519 = 1'b1,
    parameter int unsigned SEGS           = NUM_SEGS
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic o_scrubbing,

    // scheduler
    input  logic                    i_job_start_valid,
    input  job_t                    i_job_start,
    input  logic    [NUM_SLOTS-1:0] i_ctx_run,
    input  logic    [NUM_SLOTS-1:0] i_ctx_stop,
    input  logic    [NUM_SLOTS-1:0] i_ctx_retire,
    output logic    [NUM_SLOTS-1:0] o_ctx_done,
    output status_e [NUM_SLOTS-1:0] o_ctx_status,
    output logic    [NUM_SLOTS-1:0] o_ctx_drained,
    output logic    [NUM_SLOTS-1:0] o_ctx_ready,
    output logic    [NUM_SLOTS-1:0] o_ctx_last,
    output logic    [NUM_SLOTS-1:0] o_ctx_last_taken,
    output logic    [NUM_SLOTS-1:0] o_ctx_free,

    // forward converter
    output logic     o_ld_valid,
    input  logic     i_ld_ready,
    output ld_req_t  o_ld,
    input  logic     i_ld_done_valid,
    input  ld_done_t i_ld_done,

    // reverse converter
    output logic      o_rev_valid,
    input  logic      i_rev_ready,
    output rev_req_t  o_rev,
    input  logic      i_rev_done_valid,
    input  rev_done_t i_rev_done,
    input  logic      i_rev_bits_valid,
    output logic      o_rev_bits_ready,
    input  bit_word_t i_rev_bits,

    // key store
    output logic                   o_key_valid,
    input  logic                   i_key_ready,
    output key_req_t               o_key,
    input  logic                   i_key_done_valid,
    input  logic      [SLOT_W-1:0] i_key_done_slot,
    input  logic                   i_key_bits_valid,
    output logic                   o_key_bits_ready,
    input  bit_word_t              i_key_bits,

    // transfer buses
    input  logic                     i_fwd_xfer_valid,
    output logic                     o_fwd_xfer_ready,
    input  xfer_req_t                i_fwd_xfer,
    input  logic                     i_keys_xfer_valid,
    output logic                     o_keys_xfer_ready,
    input  xfer_req_t                i_keys_xfer,
    input  logic                     i_rev_xfer_valid,
    output logic                     o_rev_xfer_ready,
    input  xfer_req_t                i_rev_xfer,
    output logic      [NUM_SEGS-1:0] o_seg_xfer_valid,
    output xfer_req_t [NUM_SEGS-1:0] o_seg_xfer,

    // lanes
    output dp_uop_t     [NUM_SEGS-1:0] o_seg_uop,
    output dp_ringctl_t [NUM_SEGS-1:0] o_ring_ctl,

    // context save and load
    input  logic [NUM_SLOTS-1:0] i_ctx_hold,
    output logic [NUM_SLOTS-1:0] o_ctx_parked,
    output logic [NUM_SLOTS-1:0] o_ctx_quiet,
    input  logic                 i_save_valid,
    output logic                 o_save_ready,
    input  logic [   SLOT_W-1:0] i_save_slot,
    output logic                 o_saved_valid,
    input  logic                 i_saved_ready,
    output logic [   SLOT_W-1:0] o_saved_slot,
    output logic                 o_saved_last,
    output logic [   DATA_W-1:0] o_saved_word,
    input  logic                 i_load_valid,
    output logic                 o_load_ready,
    input  logic [   SLOT_W-1:0] i_load_slot,
    input  logic [    GEN_W-1:0] i_load_gen,
    input  logic [   DATA_W-1:0] i_load_word,

    // restore request and its answer
    input logic                        i_restore_valid,
    input spill_sec_t [1:0]            i_restore_sec,
    input logic       [1:0][GEN_W-1:0] i_restore_gen,
    input logic                        i_restore_done_valid,
    input logic                        i_restore_done_ok,
    input job_t                        i_restore_job,

    // bank words of a parked or free slot for the spill unit
    input  logic      [NUM_SEGS-1:0] i_spill_valid,
    output logic      [NUM_SEGS-1:0] o_spill_ready,
    input  xfer_req_t [NUM_SEGS-1:0] i_spill
);

  // A build of fewer segments keeps the ports of all four and ties off those it leaves out.
  localparam int unsigned SLOTS = SEGS * NUM_BANKS;

  if (SEGS != 1 && SEGS != 2 && SEGS != NUM_SEGS) begin : g_segs_check
    $error("wdw_seq: SEGS must be 1, 2 or %0d", NUM_SEGS);
  end

  logic                      [                  NUM_SLOTS-1:0]                start;
  logic                      [                      SLOTS-1:0]                resident;
  logic                      [                      SLOTS-1:0][ NUM_SEGS-1:0] seg_mask;
  logic                      [                      SLOTS-1:0][ NUM_SEGS-1:0] zero_mask_r;
  logic                      [                       SEGS-1:0][NUM_BANKS-1:0] zero_pending;
  logic                                                                       scrubbing;

  logic                      [                      SLOTS-1:0]                ld_valid;
  ld_req_t                   [                      SLOTS-1:0]                ld;
  logic                      [                      SLOTS-1:0]                ld_grant;
  logic                      [                      SLOTS-1:0]                rev_valid;
  rev_req_t                  [                      SLOTS-1:0]                rev;
  logic                      [                      SLOTS-1:0]                rev_grant;
  logic                      [                      SLOTS-1:0]                key_valid;
  key_req_t                  [                      SLOTS-1:0]                key;
  logic                      [                      SLOTS-1:0]                key_grant;

  logic                      [                  NUM_SLOTS-1:0]                ld_done_valid;
  logic                      [                  NUM_SLOTS-1:0]                key_done_valid;
  logic                      [                  NUM_SLOTS-1:0]                rev_done_valid;
  logic                      [                  NUM_SLOTS-1:0]                bits_valid;
  logic                      [                  NUM_SLOTS-1:0][   WORD_W-1:0] bits_data;
  logic                      [                  NUM_SLOTS-1:0]                bits_last;
  logic                                                                       key_bits_take;
  logic                                                                       rev_bits_take;

  dp_uop_t                   [                       SEGS-1:0]                core_uop;
  dp_ringctl_t               [                       SEGS-1:0]                core_ring_ctl;
  logic                      [                       SEGS-1:0][ NUM_SEGS-1:0] active_mask;
  logic                      [                       SEGS-1:0]                active_bank;
  logic                      [                       SEGS-1:0]                core_port_free;
  logic                      [                       SEGS-1:0]                seg_active;
  logic                      [                       SEGS-1:0]                seg_bank;
  logic                      [                       SEGS-1:0]                seg_port_free;
  dp_uop_t                   [                       SEGS-1:0]                seg_uop_r;
  dp_ringctl_t               [                       SEGS-1:0]                ring_ctl_r;

  logic                      [                      SLOTS-1:0]                hold;
  logic                      [                      SLOTS-1:0]                parked;
  logic                      [                      SLOTS-1:0]                quiet;
  logic                      [                      SLOTS-1:0]                loading;
  logic                      [                      SLOTS-1:0][ NUM_SEGS-1:0] restore_mask;
  logic                      [                      SLOTS-1:0][ NUM_SEGS-1:0] retire_mask;
  wdw_prog_pkg::ctx_regs_t   [                      SLOTS-1:0]                ctx_regs;
  wdw_prog_pkg::bits_regs_t  [                      SLOTS-1:0]                buffer_regs;
  wdw_prog_pkg::ctx_parked_t [                      SLOTS-1:0]                parked_op;
  logic                      [                      SLOTS-1:0]                save_rd_en;
  logic                      [wdw_prog_pkg::BUFFER_ADDR_W-1:0]                save_rd_addr;
  logic                      [                      SLOTS-1:0][         63:0] save_rd_data;
  logic                      [                      SLOTS-1:0]                load;
  wdw_prog_pkg::ctx_regs_t                                                    load_regs;
  wdw_prog_pkg::bits_regs_t                                                   load_buffer_regs;
  wdw_prog_pkg::ctx_parked_t                                                  load_parked_op;
  logic                      [                      SLOTS-1:0]                load_wr_en;
  logic                      [wdw_prog_pkg::BUFFER_ADDR_W-1:0]                load_wr_addr;
  logic                      [                           63:0]                load_wr_data;

  // a context being loaded is held until its bit buffer is written
  assign hold = i_ctx_hold[SLOTS-1:0] | loading;

  // job start and completions by slot
  always_comb begin
    start = '0;
    if (i_job_start_valid) start[i_job_start.slot] = 1'b1;
  end

  always_comb begin
    ld_done_valid  = '0;
    key_done_valid = '0;
    rev_done_valid = '0;
    if (i_ld_done_valid) ld_done_valid[i_ld_done.slot] = 1'b1;
    if (i_key_done_valid) key_done_valid[i_key_done_slot] = 1'b1;
    if (i_rev_done_valid) rev_done_valid[i_rev_done.slot] = 1'b1;
  end

  // key-store bits go first when both streams name the same slot
  assign o_key_bits_ready = 1'b1;
  assign o_rev_bits_ready = !(i_key_bits_valid && i_key_bits.slot == i_rev_bits.slot);
  assign key_bits_take = i_key_bits_valid;
  assign rev_bits_take = i_rev_bits_valid && o_rev_bits_ready;

  always_comb begin
    bits_valid = '0;
    bits_data  = '0;
    bits_last  = '0;
    if (rev_bits_take) begin
      bits_valid[i_rev_bits.slot] = 1'b1;
      bits_data[i_rev_bits.slot]  = i_rev_bits.data;
      bits_last[i_rev_bits.slot]  = i_rev_bits.last;
    end
    if (key_bits_take) begin
      bits_valid[i_key_bits.slot] = 1'b1;
      bits_data[i_key_bits.slot]  = i_key_bits.data;
      bits_last[i_key_bits.slot]  = i_key_bits.last;
    end
  end

  // The two halves of a split sign sit in the same bank of segments 0 and 2. A half that failed
  // never counts as done for the other, which the scheduler then stops.
  localparam int unsigned PEER_SLOTS = 2 * NUM_BANKS;

  logic [SLOTS-1:0] peer_done;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      peer_done[slot] = o_ctx_done[slot^PEER_SLOTS] && o_ctx_status[slot^PEER_SLOTS] == ST_OK;
    end
  end

  for (genvar seg = 0; seg < SEGS; seg++) begin : g_core
    localparam int unsigned BASE = seg * NUM_BANKS;

    wdw_seq_core #(
        .SEGMENT       (seg),
        .WDW_HAS_4096  (WDW_HAS_4096),
        .WDW_HAS_X25519(WDW_HAS_X25519)
    ) u_core (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_start           (start[BASE+:NUM_BANKS]),
        .i_job             (i_job_start),
        .i_run             (i_ctx_run[BASE+:NUM_BANKS]),
        .i_stop            (i_ctx_stop[BASE+:NUM_BANKS]),
        .i_retire          (i_ctx_retire[BASE+:NUM_BANKS]),
        .o_resident        (resident[BASE+:NUM_BANKS]),
        .o_done            (o_ctx_done[BASE+:NUM_BANKS]),
        .o_status          (o_ctx_status[BASE+:NUM_BANKS]),
        .o_drained         (o_ctx_drained[BASE+:NUM_BANKS]),
        .o_ready           (o_ctx_ready[BASE+:NUM_BANKS]),
        .o_last            (o_ctx_last[BASE+:NUM_BANKS]),
        .o_last_taken      (o_ctx_last_taken[BASE+:NUM_BANKS]),
        .o_seg_mask        (seg_mask[BASE+:NUM_BANKS]),
        .i_peer_done       (peer_done[BASE+:NUM_BANKS]),
        .o_ld_valid        (ld_valid[BASE+:NUM_BANKS]),
        .o_ld              (ld[BASE+:NUM_BANKS]),
        .i_ld_grant        (ld_grant[BASE+:NUM_BANKS]),
        .o_rev_valid       (rev_valid[BASE+:NUM_BANKS]),
        .o_rev             (rev[BASE+:NUM_BANKS]),
        .i_rev_grant       (rev_grant[BASE+:NUM_BANKS]),
        .o_key_valid       (key_valid[BASE+:NUM_BANKS]),
        .o_key             (key[BASE+:NUM_BANKS]),
        .i_key_grant       (key_grant[BASE+:NUM_BANKS]),
        .i_ld_done_valid   (ld_done_valid[BASE+:NUM_BANKS]),
        .i_ld_done_dst     (i_ld_done.dst),
        .i_ld_done_fail    (i_ld_done.range_fail),
        .i_key_done_valid  (key_done_valid[BASE+:NUM_BANKS]),
        .i_rev_done_valid  (rev_done_valid[BASE+:NUM_BANKS]),
        .i_rev_done_flag   (i_rev_done.flag),
        .i_rev_done_status (i_rev_done.status),
        .i_bits_valid      (bits_valid[BASE+:NUM_BANKS]),
        .i_bits_data       (bits_data[BASE+:NUM_BANKS]),
        .i_bits_last       (bits_last[BASE+:NUM_BANKS]),
        .o_uop             (core_uop[seg]),
        .o_ring_ctl        (core_ring_ctl[seg]),
        .o_active_mask     (active_mask[seg]),
        .o_active_bank     (active_bank[seg]),
        .o_bank_port_free  (core_port_free[seg]),
        .i_hold            (hold[BASE+:NUM_BANKS]),
        .o_parked          (parked[BASE+:NUM_BANKS]),
        .o_quiet           (quiet[BASE+:NUM_BANKS]),
        .o_regs            (ctx_regs[BASE+:NUM_BANKS]),
        .o_buffer_regs     (buffer_regs[BASE+:NUM_BANKS]),
        .o_parked_op       (parked_op[BASE+:NUM_BANKS]),
        .i_load            (load[BASE+:NUM_BANKS]),
        .i_load_regs       (load_regs),
        .i_load_buffer_regs(load_buffer_regs),
        .i_load_parked_op  (load_parked_op),
        .i_save_rd_en      (save_rd_en[BASE+:NUM_BANKS]),
        .i_save_rd_addr    (save_rd_addr),
        .o_save_rd_data    (save_rd_data[BASE+:NUM_BANKS]),
        .i_load_wr_en      (load_wr_en[BASE+:NUM_BANKS]),
        .i_load_wr_addr    (load_wr_addr),
        .i_load_wr_data    (load_wr_data)
    );
  end

  // context save and load
  wdw_seq_save #(
      .SLOTS(SLOTS)
  ) u_save (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_save_valid        (i_save_valid),
      .o_save_ready        (o_save_ready),
      .i_save_slot         (i_save_slot),
      .o_save_word_valid   (o_saved_valid),
      .i_save_word_ready   (i_saved_ready),
      .o_save_word_slot    (o_saved_slot),
      .o_save_word_last    (o_saved_last),
      .o_save_word         (o_saved_word),
      .i_load_valid        (i_load_valid),
      .o_load_ready        (o_load_ready),
      .i_load_slot         (i_load_slot),
      .i_load_gen          (i_load_gen),
      .i_load_word         (i_load_word),
      .i_restore_valid     (i_restore_valid),
      .i_restore_sec       (i_restore_sec),
      .i_restore_gen       (i_restore_gen),
      .i_restore_done_valid(i_restore_done_valid),
      .i_restore_done_ok   (i_restore_done_ok),
      .i_restore_job       (i_restore_job),
      .i_retire            (i_ctx_retire[SLOTS-1:0]),
      .i_parked            (o_ctx_parked[SLOTS-1:0]),
      .i_free              (o_ctx_free[SLOTS-1:0]),
      .i_regs              (ctx_regs),
      .i_buffer_regs       (buffer_regs),
      .i_parked_op         (parked_op),
      .o_save_rd_en        (save_rd_en),
      .o_save_rd_addr      (save_rd_addr),
      .i_save_rd_data      (save_rd_data),
      .o_load              (load),
      .o_load_regs         (load_regs),
      .o_load_buffer_regs  (load_buffer_regs),
      .o_load_parked_op    (load_parked_op),
      .o_load_wr_en        (load_wr_en),
      .o_load_wr_addr      (load_wr_addr),
      .o_load_wr_data      (load_wr_data),
      .o_loading           (loading),
      .o_restore_mask      (restore_mask)
  );

  assign o_ctx_parked[SLOTS-1:0] = parked & ~loading;
  assign o_ctx_quiet[SLOTS-1:0]  = quiet & ~loading;

  // request ports
  wdw_seq_arb #(
      .PAYLOAD_T (ld_req_t),
      .REQUESTERS(SLOTS)
  ) u_ld_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (ld_valid),
      .i_payload(ld),
      .o_grant  (ld_grant),
      .o_valid  (o_ld_valid),
      .i_ready  (i_ld_ready),
      .o_payload(o_ld)
  );

  wdw_seq_arb #(
      .PAYLOAD_T (rev_req_t),
      .REQUESTERS(SLOTS)
  ) u_rev_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (rev_valid),
      .i_payload(rev),
      .o_grant  (rev_grant),
      .o_valid  (o_rev_valid),
      .i_ready  (i_rev_ready),
      .o_payload(o_rev)
  );

  wdw_seq_arb #(
      .PAYLOAD_T (key_req_t),
      .REQUESTERS(SLOTS)
  ) u_key_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (key_valid),
      .i_payload(key),
      .o_grant  (key_grant),
      .o_valid  (o_key_valid),
      .i_ready  (i_key_ready),
      .o_payload(o_key)
  );

  // each segment takes the engine of the job active on it
  always_comb begin
    seg_active    = '0;
    seg_bank      = '0;
    seg_port_free = '1;
    for (int seg = 0; seg < SEGS; seg++) begin
      for (int core = 0; core < SEGS; core++) begin
        if (active_mask[core][seg]) begin
          seg_active[seg]    = 1'b1;
          seg_bank[seg]      = active_bank[core];
          seg_port_free[seg] = core_port_free[core];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_uop_r  <= '0;
      ring_ctl_r <= '0;
    end else begin
      for (int seg = 0; seg < SEGS; seg++) begin
        seg_uop_r[seg]  <= '0;
        ring_ctl_r[seg] <= '0;
        for (int core = 0; core < SEGS; core++) begin
          if (active_mask[core][seg]) begin
            seg_uop_r[seg]  <= core_uop[core];
            ring_ctl_r[seg] <= core_ring_ctl[core];
          end
        end
      end
    end
  end

  assign o_seg_uop[SEGS-1:0]  = seg_uop_r;
  assign o_ring_ctl[SEGS-1:0] = ring_ctl_r;

  // a slot still waiting for its restore has no context and is cleared by the restore's bank set
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      retire_mask[slot] = loading[slot] ? restore_mask[slot] : seg_mask[slot];
    end
  end

  // bank zeroize at retirement and after reset
  wdw_seq_xfer #(
      .SEGS(SEGS)
  ) u_xfer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fwd_valid     (i_fwd_xfer_valid),
      .o_fwd_ready     (o_fwd_xfer_ready),
      .i_fwd           (i_fwd_xfer),
      .i_keys_valid    (i_keys_xfer_valid),
      .o_keys_ready    (o_keys_xfer_ready),
      .i_keys          (i_keys_xfer),
      .i_rev_valid     (i_rev_xfer_valid),
      .o_rev_ready     (o_rev_xfer_ready),
      .i_rev           (i_rev_xfer),
      .i_spill_valid   (i_spill_valid[SEGS-1:0]),
      .o_spill_ready   (o_spill_ready[SEGS-1:0]),
      .i_spill         (i_spill[SEGS-1:0]),
      .i_zero_start    (i_ctx_retire[SLOTS-1:0]),
      .i_zero_mask     (retire_mask),
      .i_active        (seg_active),
      .i_active_bank   (seg_bank),
      .i_port_free     (seg_port_free),
      .o_seg_xfer_valid(o_seg_xfer_valid[SEGS-1:0]),
      .o_seg_xfer      (o_seg_xfer[SEGS-1:0]),
      .o_zero_pending  (zero_pending),
      .o_scrubbing     (scrubbing)
  );

  // a slot is free once its bank is clean on every segment it held
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_mask_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_ctx_retire[slot]) zero_mask_r[slot] <= retire_mask[slot];
      end
    end
  end

  always_comb begin
    o_ctx_free = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_ctx_free[slot] = !resident[slot] && !scrubbing && !loading[slot];
      for (int seg = 0; seg < SEGS; seg++) begin
        if ((zero_mask_r[slot][seg] || seg == slot / NUM_BANKS)
            && zero_pending[seg][slot%NUM_BANKS])
          o_ctx_free[slot] = 1'b0;
      end
    end
  end

  assign o_scrubbing = scrubbing;

  // slots and segments left out
  if (SEGS < NUM_SEGS) begin : g_unbuilt
    assign o_ctx_done[NUM_SLOTS-1:SLOTS]       = '0;
    assign o_ctx_status[NUM_SLOTS-1:SLOTS]     = {(NUM_SLOTS - SLOTS) {ST_OK}};
    assign o_ctx_drained[NUM_SLOTS-1:SLOTS]    = '0;
    assign o_ctx_ready[NUM_SLOTS-1:SLOTS]      = '0;
    assign o_ctx_last[NUM_SLOTS-1:SLOTS]       = '0;
    assign o_ctx_last_taken[NUM_SLOTS-1:SLOTS] = '0;
    assign o_ctx_parked[NUM_SLOTS-1:SLOTS]     = '0;
    assign o_ctx_quiet[NUM_SLOTS-1:SLOTS]      = '0;
    assign o_seg_xfer_valid[NUM_SEGS-1:SEGS]   = '0;
    assign o_seg_xfer[NUM_SEGS-1:SEGS]         = '0;
    assign o_seg_uop[NUM_SEGS-1:SEGS]          = '0;
    assign o_ring_ctl[NUM_SEGS-1:SEGS]         = '0;
    assign o_spill_ready[NUM_SEGS-1:SEGS]      = '0;
  end

`ifndef SYNTHESIS
  a_start_into_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_start_valid |-> o_ctx_free[i_job_start.slot])
  else $error("wdw_seq: job started into a slot that is not free");

  a_start_lead_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_start_valid |-> i_job_start.seg_mask[i_job_start.slot[SLOT_W-1:1]])
  else $error("wdw_seq: job does not hold its lead segment");

  for (genvar seg = 0; seg < SEGS; seg++) begin : g_engine_checks
    logic [SEGS-1:0] engines;

    for (genvar core = 0; core < SEGS; core++) begin : g_engine
      assign engines[core] = active_mask[core][seg];
    end

    a_one_engine_per_segment :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(engines))
    else $error("wdw_seq: two engines drive segment %0d", seg);
  end

  a_class_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_start_valid |-> (WDW_HAS_4096 || i_job_start.cls != CLS_4096)
      && (WDW_HAS_X25519 || i_job_start.op != OP_X25519))
  else $error("wdw_seq: job of a class or operation left out of the build");

  a_no_start_while_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_start_valid |-> !loading[i_job_start.slot])
  else $error("wdw_seq: job started into a slot whose context is being loaded");

  // a spill moves the bank of a held slot, or of a free slot whose zeroize has ended
  logic        [SEGS-1:0] spill_bank_owned;
  int unsigned            spill_limit      [SEGS];

  always_comb begin
    for (int seg = 0; seg < SEGS; seg++) begin
      spill_bank_owned[seg] = zero_pending[seg][i_spill[seg].bank];
      spill_limit[seg]      = BANK_WORDS;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (resident[slot] && seg_mask[slot][seg] && slot % NUM_BANKS == int'(i_spill[seg].bank))
        begin
          if (!hold[slot]) spill_bank_owned[seg] = 1'b1;
          spill_limit[seg] = wdw_prog_pkg::job_bank_words(
            ctx_regs[slot].job.op,
            ctx_regs[slot].job.cls,
            key_type_e'(ctx_regs[slot].job.flags[7:4]),
            WDW_HAS_4096,
            WDW_HAS_X25519
          );
        end
      end
    end
  end

  // a spill of a held slot stays inside the bank words of its job's program and class
  for (genvar seg = 0; seg < SEGS; seg++) begin : g_spill_checks
    a_spill_within_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_spill_valid[seg] |-> int'(i_spill[seg].addr) < spill_limit[seg])
    else $error("wdw_seq: spill address %0d past the bank words of its job", i_spill[seg].addr);

    a_spill_parked_or_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_spill_valid[seg] |-> !spill_bank_owned[seg])
    else
      $error(
          "wdw_seq: spill of segment %0d bank %0d, which a job holds or a zeroize clears",
          seg,
          i_spill[seg].bank
      );
  end

  // a slot given to a restore has no job and issues nothing until the matched record loads it,
  // and if it retires first it is cleared by exactly the bank set of the restore
  logic [SLOTS-1:0]               given_r;
  logic [SLOTS-1:0][NUM_SEGS-1:0] given_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      given_r      <= '0;
      given_mask_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (load[slot] || i_ctx_retire[slot]) given_r[slot] <= 1'b0;
      end
      for (int section = 0; section < 2; section++) begin
        if (i_restore_valid && i_restore_sec[section].seg_mask != '0) begin
          given_r[i_restore_sec[section].slot]      <= 1'b1;
          given_mask_r[i_restore_sec[section].slot] <= i_restore_sec[section].seg_mask;
        end
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_restore_checks
    a_restore_slot_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        given_r[slot] |-> !resident[slot] && !ld_valid[slot] && !rev_valid[slot]
        && !key_valid[slot] && !o_ctx_done[slot] && !o_ctx_free[slot])
    else $error("wdw_seq: slot %0d acts before the record of its restore matched", slot);

    a_restore_zero_mask :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ctx_retire[slot] && given_r[slot] |-> retire_mask[slot] == given_mask_r[slot])
    else $error("wdw_seq: slot %0d retired from a restore clears another bank set", slot);

    a_restore_load_mask :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        load[slot] |-> given_r[slot] && load_regs.job.seg_mask == given_mask_r[slot])
    else $error("wdw_seq: restored context of slot %0d takes a shape it was not given", slot);
  end

  a_no_start_while_scrubbing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scrubbing |-> !i_job_start_valid)
  else $error("wdw_seq: job started during the scrub");
`endif

endmodule
