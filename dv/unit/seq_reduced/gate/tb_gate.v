`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer SCRUB_CHECKS = 48;
  localparam integer BANK_WORDS = 256;
  localparam [1:0] XF_ZERO = 2'd2;
  localparam [1:0] XS_SEQ = 2'd3;

  reg i_clk = 1'b0;
  wire i_rst_n;

  // outputs that steer a handshake or report state
  wire o_scrubbing;
  wire [7:0] o_ctx_done;
  wire [63:0] o_ctx_status;
  wire [7:0] o_ctx_drained;
  wire [7:0] o_ctx_ready;
  wire [7:0] o_ctx_last;
  wire [7:0] o_ctx_last_taken;
  wire [7:0] o_ctx_free;
  wire o_ld_valid;
  wire o_rev_valid;
  wire o_rev_bits_ready;
  wire o_key_valid;
  wire o_key_bits_ready;
  wire o_fwd_xfer_ready;
  wire o_keys_xfer_ready;
  wire o_rev_xfer_ready;
  wire [3:0] o_seg_xfer_valid;
  wire [579:0] o_seg_uop;
  wire [27:0] o_ring_ctl;
  wire [7:0] o_ctx_parked;
  wire [7:0] o_ctx_quiet;
  wire o_save_ready;
  wire o_saved_valid;
  wire o_load_ready;
  wire [3:0] o_spill_ready;

  // payload outputs
  wire [132:0] o_ld;
  wire [115:0] o_rev;
  wire [36:0] o_key;
  wire [367:0] o_seg_xfer;
  wire [2:0] o_saved_slot;
  wire o_saved_last;
  wire [127:0] o_saved_word;

  // every input idle and known, every flop and memory word starting as X
  wdw_seq dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .o_scrubbing         (o_scrubbing),
      .i_job_start_valid   (1'b0),
      .i_job_start         (208'd0),
      .i_ctx_run           (8'd0),
      .i_ctx_stop          (8'd0),
      .i_ctx_retire        (8'd0),
      .o_ctx_done          (o_ctx_done),
      .o_ctx_status        (o_ctx_status),
      .o_ctx_drained       (o_ctx_drained),
      .o_ctx_ready         (o_ctx_ready),
      .o_ctx_last          (o_ctx_last),
      .o_ctx_last_taken    (o_ctx_last_taken),
      .o_ctx_free          (o_ctx_free),
      .o_ld_valid          (o_ld_valid),
      .i_ld_ready          (1'b1),
      .o_ld                (o_ld),
      .i_ld_done_valid     (1'b0),
      .i_ld_done           (11'd0),
      .o_rev_valid         (o_rev_valid),
      .i_rev_ready         (1'b1),
      .o_rev               (o_rev),
      .i_rev_done_valid    (1'b0),
      .i_rev_done          (12'd0),
      .i_rev_bits_valid    (1'b0),
      .o_rev_bits_ready    (o_rev_bits_ready),
      .i_rev_bits          (36'd0),
      .o_key_valid         (o_key_valid),
      .i_key_ready         (1'b1),
      .o_key               (o_key),
      .i_key_done_valid    (1'b0),
      .i_key_done_slot     (3'd0),
      .i_key_bits_valid    (1'b0),
      .o_key_bits_ready    (o_key_bits_ready),
      .i_key_bits          (36'd0),
      .i_fwd_xfer_valid    (1'b0),
      .o_fwd_xfer_ready    (o_fwd_xfer_ready),
      .i_fwd_xfer          (92'd0),
      .i_keys_xfer_valid   (1'b0),
      .o_keys_xfer_ready   (o_keys_xfer_ready),
      .i_keys_xfer         (92'd0),
      .i_rev_xfer_valid    (1'b0),
      .o_rev_xfer_ready    (o_rev_xfer_ready),
      .i_rev_xfer          (92'd0),
      .o_seg_xfer_valid    (o_seg_xfer_valid),
      .o_seg_xfer          (o_seg_xfer),
      .o_seg_uop           (o_seg_uop),
      .o_ring_ctl          (o_ring_ctl),
      .i_ctx_hold          (8'd0),
      .o_ctx_parked        (o_ctx_parked),
      .o_ctx_quiet         (o_ctx_quiet),
      .i_save_valid        (1'b0),
      .o_save_ready        (o_save_ready),
      .i_save_slot         (3'd0),
      .o_saved_valid       (o_saved_valid),
      .i_saved_ready       (1'b1),
      .o_saved_slot        (o_saved_slot),
      .o_saved_last        (o_saved_last),
      .o_saved_word        (o_saved_word),
      .i_load_valid        (1'b0),
      .o_load_ready        (o_load_ready),
      .i_load_slot         (3'd0),
      .i_load_gen          (4'd0),
      .i_load_word         (128'd0),
      .i_restore_valid     (1'b0),
      .i_restore_sec       (14'd0),
      .i_restore_gen       (8'd0),
      .i_restore_done_valid(1'b0),
      .i_restore_done_ok   (1'b0),
      .i_restore_job       (208'd0),
      .i_spill_valid       (4'd0),
      .o_spill_ready       (o_spill_ready),
      .i_spill             (368'd0)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  // the micro-operations and ring control are all enables and fields of them, zero when idle
  wire [680:0] quiet = {
    o_ctx_done,
    o_ctx_ready,
    o_ctx_last,
    o_ctx_last_taken,
    o_ctx_free,
    o_ctx_parked,
    o_ctx_quiet,
    o_ld_valid,
    o_rev_valid,
    o_key_valid,
    o_seg_xfer_valid,
    o_saved_valid,
    o_fwd_xfer_ready,
    o_keys_xfer_ready,
    o_rev_xfer_ready,
    o_save_ready,
    o_load_ready,
    o_spill_ready,
    o_seg_uop,
    o_ring_ctl
  };

  // The two bit-stream readies stay high in reset, because the sequencer takes every bit word
  // whatever its state, so they are checked for known values only.
  wire [74:0] state = {
    o_scrubbing,
    o_ctx_status,
    o_ctx_drained,
    o_rev_bits_ready,
    o_key_bits_ready
  };

  gate_reset_check #(
      .UNIT      ("seq_reduced"),
      .QUIET_NAME("valid, ready or micro-operation"),
      .QUIET_W   (681),
      .CONTROL_W (757)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  (quiet),
      .i_control({state, quiet, o_saved_valid & o_saved_last})
  );

  // segment 0 transfer fields
  wire [91:0] transfer = o_seg_xfer[91:0];
  wire [1:0] transfer_op = transfer[91:90];
  wire [1:0] transfer_seg = transfer[89:88];
  wire transfer_bank = transfer[83];
  wire [10:0] transfer_addr = transfer[78:68];
  wire [1:0] transfer_half = transfer[67:66];
  wire [1:0] transfer_src = transfer[1:0];

  reg cleared [0:2*BANK_WORDS-1];
  integer index;
  integer word;
  integer failed;
  integer zeroized;

  // The scrub of both banks takes 512 cycles, longer than the reset checker runs, so only its
  // first words are checked. It must clear one new bank word of segment 0 in every cycle.
  initial begin
    failed   = 0;
    zeroized = 0;
    for (index = 0; index < 2 * BANK_WORDS; index = index + 1) cleared[index] = 1'b0;
    @(posedge i_rst_n);

    // the first bus word is registered one cycle after reset ends
    repeat (2) @(negedge i_clk);

    for (index = 0; index < SCRUB_CHECKS; index = index + 1) begin
      if (o_scrubbing !== 1'b1 || o_ctx_free !== 8'd0) begin
        if (failed < 8)
          $display("FAIL gate seq_reduced: cycle %0d of the scrub, scrubbing %b, free %b", index,
                   o_scrubbing, o_ctx_free);
        failed = failed + 1;
      end
      word = {transfer_bank, transfer_addr[7:0]};
      if (o_seg_xfer_valid !== 4'b0001 || transfer_op !== XF_ZERO || transfer_seg !== 2'd0
          || transfer_half !== 2'b11 || transfer_src !== XS_SEQ || transfer_addr[10:8] !== 3'd0
          || ^word === 1'bx || cleared[word] === 1'b1) begin
        if (failed < 8)
          $display("FAIL gate seq_reduced: cycle %0d of the scrub, valid %b, transfer %h", index,
                   o_seg_xfer_valid, transfer);
        failed = failed + 1;
      end else begin
        cleared[word] = 1'b1;
        zeroized = zeroized + 1;
      end
      @(negedge i_clk);
    end

    if (failed != 0) begin
      $display("FAIL gate seq_reduced: %0d of %0d cycles of the scrub wrong", failed, SCRUB_CHECKS);
      $fatal(1);
    end
    $display("seq_reduced: %0d distinct bank words of segment 0 zeroized in %0d cycles of the scrub",
             zeroized, SCRUB_CHECKS);
  end

endmodule
