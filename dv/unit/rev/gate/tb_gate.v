`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;

  reg i_clk = 1'b0;
  wire i_rst_n;

  // request ports, idle until the scrub check offers them a request
  reg i_rev_valid = 1'b0;
  reg i_fwd_word_valid = 1'b0;
  reg i_ob_read_valid = 1'b0;
  reg i_ob_load_valid = 1'b0;

  wire o_scrubbing;
  wire o_rev_ready;
  wire o_rev_done_valid;
  wire [11:0] o_rev_done;
  wire o_bits_valid;
  wire [35:0] o_bits;
  wire o_wr_req_valid;
  wire [103:0] o_wr_req;
  wire o_wr_valid;
  wire [128:0] o_wr_data;
  wire o_xfer_valid;
  wire [91:0] o_xfer;
  wire o_fwd_word_ready;
  wire o_chk_valid;
  wire [10:0] o_chk;
  wire o_rev_word_valid;
  wire [35:0] o_rev_word;
  wire o_krd_valid;
  wire [16:0] o_krd;
  wire o_ob_read_ready;
  wire o_ob_beat_valid;
  wire [2:0] o_ob_beat_slot;
  wire [4:0] o_ob_beat_index;
  wire [127:0] o_ob_beat_data;
  wire [8:0] o_ob_beat_words;
  wire o_ob_beat_fresh;
  wire o_ob_load_ready;

  wire [3:0] ready = {o_rev_ready, o_fwd_word_ready, o_ob_read_ready, o_ob_load_ready};

  wire [8:0] valid = {
    o_rev_done_valid,
    o_bits_valid,
    o_wr_req_valid,
    o_wr_valid,
    o_xfer_valid,
    o_chk_valid,
    o_rev_word_valid,
    o_krd_valid,
    o_ob_beat_valid
  };

  // every input idle and known, every flop and memory word starting as X
  wdw_rev dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_scrubbing     (o_scrubbing),
      .i_rev_valid     (i_rev_valid),
      .o_rev_ready     (o_rev_ready),
      .i_rev           (116'd0),
      .o_rev_done_valid(o_rev_done_valid),
      .o_rev_done      (o_rev_done),
      .o_bits_valid    (o_bits_valid),
      .i_bits_ready    (1'b1),
      .o_bits          (o_bits),
      .o_wr_req_valid  (o_wr_req_valid),
      .i_wr_req_ready  (1'b1),
      .o_wr_req        (o_wr_req),
      .o_wr_valid      (o_wr_valid),
      .i_wr_ready      (1'b1),
      .o_wr_data       (o_wr_data),
      .i_wr_rsp_valid  (1'b0),
      .i_wr_rsp        (9'd0),
      .o_xfer_valid    (o_xfer_valid),
      .i_xfer_ready    (1'b1),
      .o_xfer          (o_xfer),
      .i_xfer_rsp_valid(4'd0),
      .i_xfer_rsp      (264'd0),
      .i_fwd_word_valid(i_fwd_word_valid),
      .o_fwd_word_ready(o_fwd_word_ready),
      .i_fwd_word      (150'd0),
      .o_chk_valid     (o_chk_valid),
      .o_chk           (o_chk),
      .o_rev_word_valid(o_rev_word_valid),
      .i_rev_word_ready(1'b1),
      .o_rev_word      (o_rev_word),
      .i_rev_want_valid(1'b0),
      .i_rev_want_slot (3'd0),
      .o_krd_valid     (o_krd_valid),
      .o_krd           (o_krd),
      .i_krd_valid     (1'b0),
      .i_krd_data      (32'd0),
      .i_ob_read_valid (i_ob_read_valid),
      .o_ob_read_ready (o_ob_read_ready),
      .i_ob_read_slot  (3'd0),
      .o_ob_beat_valid (o_ob_beat_valid),
      .i_ob_beat_ready (1'b1),
      .o_ob_beat_slot  (o_ob_beat_slot),
      .o_ob_beat_index (o_ob_beat_index),
      .o_ob_beat_data  (o_ob_beat_data),
      .o_ob_beat_words (o_ob_beat_words),
      .o_ob_beat_fresh (o_ob_beat_fresh),
      .i_ob_load_valid (i_ob_load_valid),
      .o_ob_load_ready (o_ob_load_ready),
      .i_ob_load_slot  (3'd0),
      .i_ob_load_index (5'd0),
      .i_ob_load_data  (128'd0),
      .i_ob_load_words (9'd0),
      .i_ob_load_fresh (1'b0),
      .i_flush_valid   (1'b0),
      .i_flush_slot    (3'd0)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  gate_reset_check #(
      .UNIT      ("rev"),
      .QUIET_NAME("valid or ready"),
      .QUIET_W   (13),
      .CONTROL_W (26)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  ({valid, ready}),
      .i_control({o_scrubbing, o_rev_done, valid, ready})
  );

  integer cycle;

  // The scrub clears 512 words, one per cycle, so it outlasts the reset checker's 64 cycles and
  // every request offered in that time must stay waiting.
  initial begin
    @(posedge i_rst_n);

    // idle first, so the reset check sees the unit as reset left it
    repeat (8) @(negedge i_clk);

    i_rev_valid <= 1'b1;
    i_fwd_word_valid <= 1'b1;
    i_ob_read_valid <= 1'b1;
    i_ob_load_valid <= 1'b1;

    for (cycle = 0; cycle < 40; cycle = cycle + 1) begin
      @(negedge i_clk);
      if (o_scrubbing !== 1'b1 || ready !== 4'd0) begin
        $display("FAIL gate rev: cycle %0d of the offer, scrubbing %b, ready %b", cycle,
                 o_scrubbing, ready);
        $fatal(1);
      end
    end
    $display("rev: no request taken in 40 cycles of the scrub");
  end

endmodule
