module wdw_rev
  import wdw_pkg::*;
  import wdw_rev_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    output logic o_scrubbing,

    input  logic      i_rev_valid,
    output logic      o_rev_ready,
    input  rev_req_t  i_rev,
    output logic      o_rev_done_valid,
    output rev_done_t o_rev_done,
    output logic      o_bits_valid,
    input  logic      i_bits_ready,
    output bit_word_t o_bits,

    output logic       o_wr_req_valid,
    input  logic       i_wr_req_ready,
    output dma_req_t   o_wr_req,
    output logic       o_wr_valid,
    input  logic       i_wr_ready,
    output dma_wdata_t o_wr_data,
    input  logic       i_wr_rsp_valid,
    input  dma_wrsp_t  i_wr_rsp,

    output logic                     o_xfer_valid,
    input  logic                     i_xfer_ready,
    output xfer_req_t                o_xfer,
    input  logic      [NUM_SEGS-1:0] i_xfer_rsp_valid,
    input  xfer_rsp_t [NUM_SEGS-1:0] i_xfer_rsp,

    input  logic      i_fwd_word_valid,
    output logic      o_fwd_word_ready,
    input  fwd_word_t i_fwd_word,
    output logic      o_chk_valid,
    output ld_done_t  o_chk,

    output logic                   o_rev_word_valid,
    input  logic                   i_rev_word_ready,
    output rev_word_t              o_rev_word,
    input  logic                   i_rev_want_valid,
    input  logic      [SLOT_W-1:0] i_rev_want_slot,

    output logic                     o_krd_valid,
    output key_rd_req_t              o_krd,
    input  logic                     i_krd_valid,
    input  logic        [WORD_W-1:0] i_krd_data,

    input  logic                  i_ob_read_valid,
    output logic                  o_ob_read_ready,
    input  logic [    SLOT_W-1:0] i_ob_read_slot,
    output logic                  o_ob_beat_valid,
    input  logic                  i_ob_beat_ready,
    output logic [    SLOT_W-1:0] o_ob_beat_slot,
    output logic [BEAT_IDX_W-1:0] o_ob_beat_index,
    output logic [    DATA_W-1:0] o_ob_beat_data,
    output logic [   OB_WORD_W:0] o_ob_beat_words,
    output logic                  o_ob_beat_fresh,
    input  logic                  i_ob_load_valid,
    output logic                  o_ob_load_ready,
    input  logic [    SLOT_W-1:0] i_ob_load_slot,
    input  logic [BEAT_IDX_W-1:0] i_ob_load_index,
    input  logic [    DATA_W-1:0] i_ob_load_data,
    input  logic [   OB_WORD_W:0] i_ob_load_words,
    input  logic                  i_ob_load_fresh,

    input logic              i_flush_valid,
    input logic [SLOT_W-1:0] i_flush_slot
);

  // scrub
  logic                                          scrub_r;
  logic      [  RAM_ADDR_W-1:0]                  scrub_addr_r;

  // request table
  logic      [ REQ_ENTRIES-1:0]                  valid_r;
  logic      [ REQ_ENTRIES-1:0]                  started_r;
  logic      [     ENTRY_W-1:0]                  job_entry_r;
  logic      [     ENTRY_W-1:0]                  setup_entry_r;
  logic                                          free_valid;
  logic      [     ENTRY_W-1:0]                  free_entry;
  logic      [   NUM_SLOTS-1:0]                  bits_waiting;
  rev_req_t  [ REQ_ENTRIES-1:0]                  table_r;
  logic      [ REQ_ENTRIES-1:0][REQ_ENTRIES-1:0] older_r;
  logic      [ REQ_ENTRIES-1:0]                  job_ready;
  logic      [ REQ_ENTRIES-1:0]                  setup_ready;
  logic                                          job_pick_valid;
  logic      [     ENTRY_W-1:0]                  job_pick;
  logic                                          setup_pick_valid;
  logic      [     ENTRY_W-1:0]                  setup_pick;
  logic                                          job_start;
  logic                                          setup_start;
  logic                                          accept;

  // contexts
  logic                                          job_busy;
  logic                                          job_done_valid;
  rev_done_t                                     job_done;
  logic                                          setup_busy;
  logic                                          setup_done_valid;
  rev_done_t                                     setup_done;
  logic                                          setup_done_hold_r;
  rev_done_t                                     setup_done_r;
  logic      [     NUM_CTX-1:0]                  pass_valid;
  pass_t     [     NUM_CTX-1:0]                  pass;
  logic      [     NUM_CTX-1:0]                  pass_accept;
  logic      [     NUM_CTX-1:0]                  ctx_idle;
  logic      [     NUM_CTX-1:0]                  discard;
  logic      [     NUM_CTX-1:0]                  zero;
  logic      [     NUM_CTX-1:0]                  equal;
  logic                                          xi_valid;
  logic      [      WORD_W-1:0]                  xi;
  logic                                          xi_pop;
  dest_e                                         job_dest;
  logic                                          job_little_endian;
  logic      [      SLOT_W-1:0]                  job_slot;
  logic      [      SLOT_W-1:0]                  setup_slot;
  logic                                          job_sink_idle;
  logic                                          setup_sink_idle;
  logic                                          wr_granted;

  // key reads
  logic      [ NUM_KEY_REQ-1:0]                  kcmd_valid;
  logic      [ NUM_KEY_REQ-1:0]                  kcmd_ready;
  krd_cmd_t  [ NUM_KEY_REQ-1:0]                  kcmd;
  logic      [ NUM_KEY_REQ-1:0]                  kabort;
  logic      [ NUM_KEY_REQ-1:0]                  kidle;
  logic      [ NUM_KEY_REQ-1:0]                  key_valid;
  logic      [ NUM_KEY_REQ-1:0][     WORD_W-1:0] key_word;
  logic      [ NUM_KEY_REQ-1:0]                  key_pop;
  logic      [     NUM_CTX-1:0]                  ctx_key_pop;

  // memories
  logic                                          alu_rd_en;
  logic      [  RAM_ADDR_W-1:0]                  alu_rd_addr;
  logic      [            63:0]                  ram_rd_data;
  logic                                          alu_wr_en;
  logic      [  RAM_ADDR_W-1:0]                  alu_wr_addr;
  logic      [            63:0]                  alu_wr_data;
  logic                                          ob_rd_en;
  logic      [OPBUF_ADDR_W-1:0]                  ob_rd_addr;
  logic      [      DATA_W-1:0]                  ob_rd_data;
  logic                                          chk_ob_wr_en;
  logic      [OPBUF_ADDR_W-1:0]                  chk_ob_wr_addr;
  logic      [      DATA_W-1:0]                  chk_ob_wr_data;
  logic                                          ob_wr_en;
  logic      [OPBUF_ADDR_W-1:0]                  ob_wr_addr;
  logic      [      DATA_W-1:0]                  ob_wr_data;
  logic      [   NUM_SLOTS-1:0][    OB_WORD_W:0] ob_words;
  logic      [   NUM_SLOTS-1:0]                  ob_fresh;
  logic      [   NUM_SLOTS-1:0]                  ob_hold;
  logic      [   NUM_SLOTS-1:0]                  consume;
  logic                                          stream_ahead;
  logic                                          job_reading;
  logic                                          cap_valid;
  logic                                          cap_ready;
  logic      [      SLOT_W-1:0]                  cap_slot;
  logic      [    BEAT_IDX_W:0]                  cap_beat;
  logic      [      DATA_W-1:0]                  cap_data;
  logic                                          cap_last;
  logic                                          alu_ob_rd_en;
  logic      [OPBUF_ADDR_W-1:0]                  alu_ob_rd_addr;
  logic                                          alu_ob_want;
  logic                                          alu_ob_stall;
  logic                                          spill_rd_en;
  logic      [OPBUF_ADDR_W-1:0]                  spill_rd_addr;
  logic      [   NUM_SLOTS-1:0]                  loading;

  // output words
  logic      [     NUM_CTX-1:0]                  out_push;
  logic      [      WORD_W-1:0]                  out_word;
  logic                                          out_last;
  logic      [     NUM_CTX-1:0][  OUT_CNT_W-1:0] out_free;

  // scrub after reset, because RAM contents survive it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_r      <= 1'b1;
      scrub_addr_r <= '0;
    end else if (scrub_r) begin
      scrub_addr_r <= scrub_addr_r + 1'b1;
      if (scrub_addr_r == RAM_ADDR_W'(RAM_DEPTH - 1)) scrub_r <= 1'b0;
    end
  end

  assign o_scrubbing = scrub_r;

  // Requests wait in a shared table of entries. A slot's requests run in order, and each context
  // takes the oldest request it can run whose slot has no older request waiting.
  always_comb begin
    free_valid = 1'b0;
    free_entry = '0;
    for (int entry = REQ_ENTRIES - 1; entry >= 0; entry--) begin
      if (!valid_r[entry]) begin
        free_valid = 1'b1;
        free_entry = ENTRY_W'(entry);
      end
    end
  end

  assign o_rev_ready = i_rst_n && !scrub_r && free_valid;
  assign accept = i_rev_valid && o_rev_ready;

  // An RV_BITS queued behind a forwarding request of its slot waits for that stream, so it drops
  // the slot's earlier operand.
  always_comb begin
    stream_ahead = 1'b0;
    for (int entry = 0; entry < REQ_ENTRIES; entry++) begin
      if (valid_r[entry] && table_r[entry].slot == i_rev.slot &&
          (table_r[entry].op inside {RV_M1_MOD_N, RV_TO_FWD, RV_KEY_TO_FWD, RV_MOD_N,
                                   RV_PEER_TO_FWD})) begin
        stream_ahead = 1'b1;
      end
    end
  end

  // A bit operand is also used up when the RV_BITS or RV_BLIND that read it finishes. Otherwise it
  // would stay fresh and be held against the next stream of the slot, which a second RV_BITS then
  // never sees.
  always_comb begin
    consume = '0;
    if (accept && (i_rev.op == RV_BITS) && stream_ahead) consume[i_rev.slot] = 1'b1;
    if (job_done_valid && (table_r[job_entry_r].op inside {RV_BITS, RV_BLIND})) begin
      consume[table_r[job_entry_r].slot] = 1'b1;
    end
  end

  always_comb begin
    for (int entry = 0; entry < REQ_ENTRIES; entry++) begin
      logic head;
      head = valid_r[entry] && !started_r[entry];
      for (int other = 0; other < REQ_ENTRIES; other++) begin
        if (valid_r[other] && older_r[other][entry] && table_r[other].slot == table_r[entry].slot) begin
          head = 1'b0;
        end
      end
      // a stream starts only for a slot whose load waits in the forward converter, and RV_BITS or
      // RV_BLIND only once its bit operand is in, so neither context can wait on a load stuck
      // behind it
      if (table_r[entry].op inside {RV_M1_MOD_N, RV_TO_FWD, RV_KEY_TO_FWD, RV_MOD_N,
                                   RV_PEER_TO_FWD}) begin
        head = head && i_rev_want_valid && (i_rev_want_slot == table_r[entry].slot);
      end
      if (table_r[entry].op inside {RV_BITS, RV_BLIND}) begin
        head = head && ob_fresh[table_r[entry].slot];
      end
      job_ready[entry]   = head && (table_r[entry].op != RV_M1_MOD_N);
      setup_ready[entry] = head && (table_r[entry].op == RV_M1_MOD_N);
    end
    job_pick_valid = 1'b0;
    job_pick = '0;
    setup_pick_valid = 1'b0;
    setup_pick = '0;
    for (int entry = 0; entry < REQ_ENTRIES; entry++) begin
      if (job_ready[entry] &&
          ((older_r[entry] & job_ready) == (job_ready & ~(REQ_ENTRIES'(1) << entry)))) begin
        job_pick_valid = 1'b1;
        job_pick = ENTRY_W'(entry);
      end
      if (setup_ready[entry] &&
          ((older_r[entry] & setup_ready) == (setup_ready & ~(REQ_ENTRIES'(1) << entry)))) begin
        setup_pick_valid = 1'b1;
        setup_pick = ENTRY_W'(entry);
      end
    end
  end

  // a request flushed in this cycle does not start
  assign job_start = job_pick_valid && !job_busy && !scrub_r &&
      !(i_flush_valid && table_r[job_pick].slot == i_flush_slot);
  assign setup_start = setup_pick_valid && !setup_busy && !scrub_r &&
      !(i_flush_valid && table_r[setup_pick].slot == i_flush_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= '0;
      started_r     <= '0;
      older_r       <= '0;
      table_r       <= '0;
      job_entry_r   <= '0;
      setup_entry_r <= '0;
    end else begin
      if (job_start) begin
        started_r[job_pick] <= 1'b1;
        job_entry_r <= job_pick;
      end
      if (setup_start) begin
        started_r[setup_pick] <= 1'b1;
        setup_entry_r <= setup_pick;
      end
      if (job_done_valid) valid_r[job_entry_r] <= 1'b0;
      if (setup_done_valid) valid_r[setup_entry_r] <= 1'b0;
      if (i_flush_valid) begin
        for (int entry = 0; entry < REQ_ENTRIES; entry++) begin
          if (table_r[entry].slot == i_flush_slot) valid_r[entry] <= 1'b0;
        end
      end
      if (accept) begin
        valid_r[free_entry]   <= 1'b1;
        started_r[free_entry] <= 1'b0;
        table_r[free_entry]   <= i_rev;
        for (int entry = 0; entry < REQ_ENTRIES; entry++) begin
          older_r[free_entry][entry] <= 1'b0;
          older_r[entry][free_entry] <= valid_r[entry] && (entry != int'(free_entry));
        end
      end
    end
  end

  // slots with an RV_BITS or RV_BLIND waiting
  always_comb begin
    bits_waiting = '0;
    for (int entry = 0; entry < REQ_ENTRIES; entry++) begin
      if (valid_r[entry] && (table_r[entry].op inside {RV_BITS, RV_BLIND})) begin
        bits_waiting[table_r[entry].slot] = 1'b1;
      end
    end
  end

  // completions, one per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_done_hold_r <= 1'b0;
      setup_done_r      <= '0;
      o_rev_done_valid  <= 1'b0;
      o_rev_done        <= '0;
    end else begin
      o_rev_done_valid <= 1'b0;
      if (job_done_valid) begin
        o_rev_done_valid <= 1'b1;
        o_rev_done       <= job_done;
      end else if (setup_done_hold_r) begin
        o_rev_done_valid <= 1'b1;
        o_rev_done       <= setup_done_r;
      end else if (setup_done_valid) begin
        o_rev_done_valid <= 1'b1;
        o_rev_done       <= setup_done;
      end
      if (setup_done_valid && (job_done_valid || setup_done_hold_r)) begin
        setup_done_hold_r <= 1'b1;
        setup_done_r      <= setup_done;
      end else if (!job_done_valid) begin
        setup_done_hold_r <= 1'b0;
      end
    end
  end

  wdw_rev_job u_job (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (job_start),
      .i_req           (table_r[job_pick]),
      .o_busy          (job_busy),
      .o_done_valid    (job_done_valid),
      .o_done          (job_done),
      .i_flush_valid   (i_flush_valid),
      .i_flush_slot    (i_flush_slot),
      .o_pass_valid    (pass_valid[CTX_JOB]),
      .o_pass          (pass[CTX_JOB]),
      .i_pass_accept   (pass_accept[CTX_JOB]),
      .i_ctx_idle      (ctx_idle[CTX_JOB]),
      .o_discard       (discard[CTX_JOB]),
      .i_zero          (zero[CTX_JOB]),
      .i_equal         (equal[CTX_JOB]),
      .o_kcmd_valid    (kcmd_valid[KREQ_JOB]),
      .o_kcmd          (kcmd[KREQ_JOB]),
      .i_kcmd_ready    (kcmd_ready[KREQ_JOB]),
      .o_kabort        (kabort[KREQ_JOB]),
      .i_kidle         (kidle[KREQ_JOB]),
      .o_xfer_valid    (o_xfer_valid),
      .i_xfer_ready    (i_xfer_ready),
      .o_xfer          (o_xfer),
      .i_xfer_rsp_valid(i_xfer_rsp_valid),
      .i_xfer_rsp      (i_xfer_rsp),
      .o_xi_valid      (xi_valid),
      .o_xi            (xi),
      .i_xi_pop        (xi_pop),
      .i_ob_words      (ob_words),
      .i_ob_fresh      (ob_fresh),
      .o_reading       (job_reading),
      .o_dest          (job_dest),
      .o_little_endian (job_little_endian),
      .o_slot          (job_slot),
      .i_sink_idle     (job_sink_idle),
      .o_wr_req_valid  (o_wr_req_valid),
      .i_wr_req_ready  (i_wr_req_ready),
      .o_wr_req        (o_wr_req),
      .o_wr_granted    (wr_granted),
      .i_wr_rsp_valid  (i_wr_rsp_valid),
      .i_wr_rsp        (i_wr_rsp)
  );

  wdw_rev_setup u_setup (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (setup_start),
      .i_req        (table_r[setup_pick]),
      .o_busy       (setup_busy),
      .o_done_valid (setup_done_valid),
      .o_done       (setup_done),
      .i_flush_valid(i_flush_valid),
      .i_flush_slot (i_flush_slot),
      .o_pass_valid (pass_valid[CTX_SETUP]),
      .o_pass       (pass[CTX_SETUP]),
      .i_pass_accept(pass_accept[CTX_SETUP]),
      .i_ctx_idle   (ctx_idle[CTX_SETUP]),
      .o_discard    (discard[CTX_SETUP]),
      .o_kcmd_valid (kcmd_valid[KREQ_SETUP]),
      .o_kcmd       (kcmd[KREQ_SETUP]),
      .i_kcmd_ready (kcmd_ready[KREQ_SETUP]),
      .o_kabort     (kabort[KREQ_SETUP]),
      .i_kidle      (kidle[KREQ_SETUP]),
      .o_slot       (setup_slot),
      .i_sink_idle  (setup_sink_idle)
  );

  assign key_pop[KREQ_JOB]   = ctx_key_pop[CTX_JOB];
  assign key_pop[KREQ_SETUP] = ctx_key_pop[CTX_SETUP];

  wdw_rev_alu u_alu (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pass_valid (pass_valid),
      .o_pass_accept(pass_accept),
      .i_pass       (pass),
      .o_ctx_idle   (ctx_idle),
      .i_discard    (discard),
      .i_key_valid  ({key_valid[KREQ_SETUP], key_valid[KREQ_JOB]}),
      .i_key_word   ({key_word[KREQ_SETUP], key_word[KREQ_JOB]}),
      .o_key_pop    (ctx_key_pop),
      .i_xi_valid   (xi_valid),
      .i_xi         (xi),
      .o_xi_pop     (xi_pop),
      .o_ob_rd_en   (alu_ob_rd_en),
      .o_ob_rd_addr (alu_ob_rd_addr),
      .i_ob_rd_data (ob_rd_data),
      .o_ob_want    (alu_ob_want),
      .i_ob_stall   (alu_ob_stall),
      .o_rd_en      (alu_rd_en),
      .o_rd_addr    (alu_rd_addr),
      .i_rd_data    (ram_rd_data),
      .o_wr_en      (alu_wr_en),
      .o_wr_addr    (alu_wr_addr),
      .o_wr_data    (alu_wr_data),
      .i_out_free   (out_free),
      .o_out_valid  (out_push),
      .o_out_word   (out_word),
      .o_out_last   (out_last),
      .o_zero       (zero),
      .o_equal      (equal)
  );

  wdw_rev_chk u_chk (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (i_rst_n && !scrub_r),
      .i_fwd_word_valid(i_fwd_word_valid),
      .o_fwd_word_ready(o_fwd_word_ready),
      .i_fwd_word      (i_fwd_word),
      .o_chk_valid     (o_chk_valid),
      .o_chk           (o_chk),
      .o_kcmd_valid    (kcmd_valid[KREQ_CHK]),
      .o_kcmd          (kcmd[KREQ_CHK]),
      .i_kcmd_ready    (kcmd_ready[KREQ_CHK]),
      .o_kabort        (kabort[KREQ_CHK]),
      .i_key_valid     (key_valid[KREQ_CHK]),
      .i_key_word      (key_word[KREQ_CHK]),
      .o_key_pop       (key_pop[KREQ_CHK]),
      .o_ob_wr_en      (chk_ob_wr_en),
      .o_ob_wr_addr    (chk_ob_wr_addr),
      .o_ob_wr_data    (chk_ob_wr_data),
      .o_ob_words      (ob_words),
      .i_cap_valid     (cap_valid),
      .o_cap_ready     (cap_ready),
      .i_cap_slot      (cap_slot),
      .i_cap_beat      (cap_beat),
      .i_cap_data      (cap_data),
      .i_cap_last      (cap_last),
      .i_hold          (ob_hold),
      .o_fresh         (ob_fresh),
      .i_consume       (consume),
      .i_put_valid     (i_ob_load_valid),
      .o_put_ready     (o_ob_load_ready),
      .i_put_slot      (i_ob_load_slot),
      .i_put_beat      (i_ob_load_index),
      .i_put_data      (i_ob_load_data),
      .i_put_words     (i_ob_load_words),
      .i_put_fresh     (i_ob_load_fresh),
      .o_loading       (loading),
      .i_flush_valid   (i_flush_valid),
      .i_flush_slot    (i_flush_slot)
  );

  wdw_rev_spill u_spill (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (i_rst_n && !scrub_r),
      .i_read_valid (i_ob_read_valid),
      .o_read_ready (o_ob_read_ready),
      .i_read_slot  (i_ob_read_slot),
      .o_beat_valid (o_ob_beat_valid),
      .i_beat_ready (i_ob_beat_ready),
      .o_beat_slot  (o_ob_beat_slot),
      .o_beat_index (o_ob_beat_index),
      .o_beat_data  (o_ob_beat_data),
      .o_beat_words (o_ob_beat_words),
      .o_beat_fresh (o_ob_beat_fresh),
      .i_ob_words   (ob_words),
      .i_ob_fresh   (ob_fresh),
      .i_alu_want   (alu_ob_want),
      .o_alu_stall  (alu_ob_stall),
      .o_rd_en      (spill_rd_en),
      .o_rd_addr    (spill_rd_addr),
      .i_rd_data    (ob_rd_data),
      .i_load_valid (i_ob_load_valid),
      .i_load_ready (o_ob_load_ready),
      .i_load_slot  (i_ob_load_slot),
      .i_load_index (i_ob_load_index),
      .i_rev_valid  (i_rev_valid),
      .i_rev        (i_rev),
      .i_table_valid(valid_r),
      .i_table      (table_r),
      .i_loading    (loading),
      .i_flush_valid(i_flush_valid),
      .i_flush_slot (i_flush_slot)
  );

  wdw_rev_krd u_krd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_valid (kcmd_valid),
      .o_cmd_ready (kcmd_ready),
      .i_cmd       (kcmd),
      .i_abort     (kabort),
      .o_idle      (kidle),
      .o_word_valid(key_valid),
      .o_word      (key_word),
      .i_word_pop  (key_pop),
      .o_krd_valid (o_krd_valid),
      .o_krd       (o_krd),
      .i_krd_valid (i_krd_valid),
      .i_krd_data  (i_krd_data)
  );

  wdw_rev_out u_out (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_push             (out_push),
      .i_word             (out_word),
      .i_last             (out_last),
      .o_free             (out_free),
      .i_job_dest         (job_dest),
      .i_job_little_endian(job_little_endian),
      .i_job_slot         (job_slot),
      .i_job_discard      (discard[CTX_JOB]),
      .i_wr_granted       (wr_granted),
      .o_job_idle         (job_sink_idle),
      .i_setup_slot       (setup_slot),
      .i_setup_discard    (discard[CTX_SETUP]),
      .o_setup_idle       (setup_sink_idle),
      .o_wr_valid         (o_wr_valid),
      .i_wr_ready         (i_wr_ready),
      .o_wr_data          (o_wr_data),
      .o_rev_word_valid   (o_rev_word_valid),
      .i_rev_word_ready   (i_rev_word_ready),
      .o_rev_word         (o_rev_word),
      .i_want_valid       (i_rev_want_valid),
      .i_want_slot        (i_rev_want_slot),
      .o_bits_valid       (o_bits_valid),
      .i_bits_ready       (i_bits_ready),
      .o_bits             (o_bits),
      .o_cap_valid        (cap_valid),
      .i_cap_ready        (cap_ready),
      .o_cap_slot         (cap_slot),
      .o_cap_beat         (cap_beat),
      .o_cap_data         (cap_data),
      .o_cap_last         (cap_last)
  );

  // working RAM
  wdw_rev_ram #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(64)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (scrub_r || alu_wr_en),
      .i_wr_addr(scrub_r ? scrub_addr_r : alu_wr_addr),
      .i_wr_data(scrub_r ? '0 : alu_wr_data),
      .i_rd_en  (alu_rd_en),
      .i_rd_addr(alu_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // An operand that a waiting RV_BITS or RV_BLIND will read is held, so later loads of the slot
  // do not replace it before the request runs.
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      ob_hold[slot] = bits_waiting[slot] &&
          (ob_fresh[slot] || (job_reading && job_slot == SLOT_W'(slot)));
    end
  end

  // operand buffer, low and high halves of each beat
  assign ob_rd_en   = alu_ob_rd_en || spill_rd_en;
  assign ob_rd_addr = spill_rd_en ? spill_rd_addr : alu_ob_rd_addr;
  assign ob_wr_en   = scrub_r || chk_ob_wr_en;
  assign ob_wr_addr = scrub_r ? scrub_addr_r[OPBUF_ADDR_W-1:0] : chk_ob_wr_addr;
  assign ob_wr_data = scrub_r ? '0 : chk_ob_wr_data;

  for (genvar half = 0; half < 2; half++) begin : g_opbuf
    wdw_rev_ram #(
        .DEPTH(OPBUF_DEPTH),
        .WIDTH(64)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (ob_wr_en),
        .i_wr_addr(ob_wr_addr),
        .i_wr_data(ob_wr_data[64*half+:64]),
        .i_rd_en  (ob_rd_en),
        .i_rd_addr(ob_rd_addr),
        .o_rd_data(ob_rd_data[64*half+:64])
    );
  end

`ifndef SYNTHESIS
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rev_valid && !o_rev_ready |=> i_rev_valid && $stable(
      i_rev
  ))
  else $error("wdw_rev: request changed while waiting");

  // A stalled word may be withdrawn only in the cycle its slot is flushed. The forward converter
  // drops its want for the slot in that cycle, so the old job's stream never reaches a later load.
  a_rev_word_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rev_word_valid && !i_rev_word_ready |=>
      (o_rev_word_valid && $stable(
      o_rev_word
  )) || (i_flush_valid && i_flush_slot == $past(
      o_rev_word.slot
  )))
  else $error("wdw_rev: rev_word withdrawn outside a flush of its slot");

  a_want_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rev_word_valid && !i_rev_word_ready |=>
      (i_rev_want_valid && i_rev_want_slot == $past(
      i_rev_want_slot
  )) || (i_flush_valid && i_flush_slot == $past(
      i_rev_want_slot
  )))
  else $error("wdw_rev: wanted slot changed under an offered word");

  a_word_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rev_word_valid |-> i_rev_want_valid && o_rev_word.slot == i_rev_want_slot)
  else $error("wdw_rev: word offered for a slot the forward converter does not want");

  a_quiet_in_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_r |-> !o_rev_ready && !o_fwd_word_ready && !o_xfer_valid && !o_krd_valid &&
      !o_wr_req_valid && !o_rev_word_valid && !o_bits_valid)
  else $error("wdw_rev: transfer during the scrub");

`endif

endmodule
