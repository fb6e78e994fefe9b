`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam [2:0] SLOT = 3'd5;
  localparam [3:0] GEN = 4'd3;
  localparam [127:0] CIPHERTEXT = 128'h0388dace_60b6a392_f328c2b9_71b2fe78;
  localparam [127:0] PLAINTEXT = 128'h66e94bd4_ef8a2c3b_884cfa59_ca342b2e;

  reg i_clk = 1'b0;
  wire i_rst_n;

  reg i_run_valid = 1'b0;
  reg i_run_restore = 1'b0;
  reg [7:0] i_run_addresses = 8'd0;
  reg [12:0] i_run_blocks = 13'd0;
  reg [13:0] i_run_sec = 14'd0;
  reg [7:0] i_run_gen = 8'd0;
  reg i_out_valid = 1'b0;
  reg [127:0] i_out_data = 128'd0;
  reg i_rd_valid = 1'b0;
  reg [129:0] i_rd_data = 130'd0;

  wire o_busy;
  wire o_read_error;
  wire o_in_valid;
  wire [127:0] o_in_data;
  wire o_out_ready;
  wire o_wr_valid;
  wire [128:0] o_wr_data;
  wire o_rd_ready;
  wire o_save_valid;
  wire [2:0] o_save_slot;
  wire o_saved_ready;
  wire o_load_valid;
  wire [2:0] o_load_slot;
  wire [3:0] o_load_gen;
  wire [127:0] o_load_word;
  wire [3:0] o_xfer_valid;
  wire [367:0] o_xfer;
  wire o_ob_read_valid;
  wire [2:0] o_ob_read_slot;
  wire o_ob_beat_ready;
  wire o_ob_load_valid;
  wire [2:0] o_ob_load_slot;
  wire [4:0] o_ob_load_index;
  wire [127:0] o_ob_load_data;
  wire [8:0] o_ob_load_words;
  wire o_ob_load_fresh;

  wire [14:0] quiet = {
    o_in_valid,
    o_out_ready,
    o_wr_valid,
    o_rd_ready,
    o_save_valid,
    o_saved_ready,
    o_load_valid,
    o_xfer_valid,
    o_ob_read_valid,
    o_ob_beat_ready,
    o_ob_load_valid
  };

  // Only the op, segment, mask, half enables and source of a transfer are checked, because during
  // a restore its bank, lane, address and data come from a write queue entry not yet written.
  wire [47:0] xfer_control;

  genvar seg;
  generate
    for (seg = 0; seg < 4; seg = seg + 1) begin : g_xfer
      assign xfer_control[12*seg+:12] = {
        o_xfer[92*seg+84+:8], o_xfer[92*seg+66+:2], o_xfer[92*seg+:2]
      };
    end
  endgenerate

  wire [100:0] control = {
    quiet,
    o_busy,
    o_read_error,
    o_wr_data[0],
    o_save_slot,
    o_load_slot,
    o_load_gen,
    xfer_control,
    o_ob_read_slot,
    o_ob_load_slot,
    o_ob_load_index,
    o_ob_load_words,
    o_ob_load_fresh
  };

  // every input idle and known, every flop starting as X
  wdw_spill_block dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run_valid     (i_run_valid),
      .i_run_restore   (i_run_restore),
      .i_run_split     (1'b0),
      .i_run_seg_shift (2'd0),
      .i_run_addresses (i_run_addresses),
      .i_run_blocks    (i_run_blocks),
      .i_run_sec       (i_run_sec),
      .i_run_gen       (i_run_gen),
      .o_busy          (o_busy),
      .o_read_error    (o_read_error),
      .o_in_valid      (o_in_valid),
      .i_in_ready      (1'b1),
      .o_in_data       (o_in_data),
      .i_out_valid     (i_out_valid),
      .o_out_ready     (o_out_ready),
      .i_out_data      (i_out_data),
      .o_wr_valid      (o_wr_valid),
      .i_wr_ready      (1'b0),
      .o_wr_data       (o_wr_data),
      .i_rd_valid      (i_rd_valid),
      .o_rd_ready      (o_rd_ready),
      .i_rd_data       (i_rd_data),
      .o_save_valid    (o_save_valid),
      .i_save_ready    (1'b1),
      .o_save_slot     (o_save_slot),
      .i_saved_valid   (1'b0),
      .o_saved_ready   (o_saved_ready),
      .i_saved_last    (1'b0),
      .i_saved_word    (128'd0),
      .o_load_valid    (o_load_valid),
      .i_load_ready    (1'b1),
      .o_load_slot     (o_load_slot),
      .o_load_gen      (o_load_gen),
      .o_load_word     (o_load_word),
      .o_xfer_valid    (o_xfer_valid),
      .i_xfer_ready    (4'hf),
      .o_xfer          (o_xfer),
      .i_xfer_rsp_valid(4'd0),
      .i_xfer_rsp      (264'd0),
      .o_ob_read_valid (o_ob_read_valid),
      .i_ob_read_ready (1'b1),
      .o_ob_read_slot  (o_ob_read_slot),
      .i_ob_beat_valid (1'b0),
      .o_ob_beat_ready (o_ob_beat_ready),
      .i_ob_beat_index (5'd0),
      .i_ob_beat_data  (128'd0),
      .i_ob_beat_words (9'd0),
      .i_ob_beat_fresh (1'b0),
      .o_ob_load_valid (o_ob_load_valid),
      .i_ob_load_ready (1'b1),
      .o_ob_load_slot  (o_ob_load_slot),
      .o_ob_load_index (o_ob_load_index),
      .o_ob_load_data  (o_ob_load_data),
      .o_ob_load_words (o_ob_load_words),
      .o_ob_load_fresh (o_ob_load_fresh)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  gate_reset_check #(
      .UNIT      ("spill_block"),
      .QUIET_NAME("valid or ready"),
      .QUIET_W   (15),
      .CONTROL_W (101)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  (quiet),
      .i_control(control)
  );

  task fail(input [8*64-1:0] what);
    begin
      $display("FAIL gate spill_block: %0s", what);
      $fatal(1);
    end
  endtask

  // The reset checker ends the run 64 cycles after reset, so this check is bounded to end, or
  // stop the run, well before that.
  initial begin
    @(posedge i_rst_n);
    repeat (4) @(negedge i_clk);

    // restore of a record on segment 1 into slot 5
    i_run_valid <= 1'b1;
    i_run_restore <= 1'b1;
    i_run_addresses <= 8'd1;
    i_run_blocks <= 13'd100;
    i_run_sec <= {7'd0, SLOT, 4'b0010};
    i_run_gen <= {4'd0, GEN};
    @(negedge i_clk);
    i_run_valid <= 1'b0;
    if (o_busy !== 1'b1 || o_rd_ready !== 1'b1 || o_xfer_valid !== 4'd0) fail("restore run");

    // first ciphertext beat to the cipher
    i_rd_valid <= 1'b1;
    i_rd_data  <= {CIPHERTEXT, 2'b00};
    @(negedge i_clk);
    i_rd_valid <= 1'b0;
    i_rd_data  <= 130'd0;
    if (o_in_valid !== 1'b1 || o_in_data !== CIPHERTEXT || o_read_error !== 1'b0) begin
      fail("ciphertext beat");
    end

    // first plaintext block to the slot's context, with the slot's new generation
    if (o_out_ready !== 1'b1) fail("plaintext not taken");
    i_out_valid <= 1'b1;
    i_out_data  <= PLAINTEXT;
    @(negedge i_clk);
    i_out_valid <= 1'b0;
    i_out_data  <= 128'd0;
    if (o_load_valid !== 1'b1 || o_load_slot !== SLOT || o_load_gen !== GEN ||
        o_load_word !== PLAINTEXT || o_wr_valid !== 1'b0) begin
      fail("context load");
    end
    @(negedge i_clk);
    if (o_load_valid !== 1'b0 || o_in_valid !== 1'b0) fail("load or cipher input held");

    // a failed beat marks the run
    i_rd_valid <= 1'b1;
    i_rd_data  <= {CIPHERTEXT, 2'b01};
    @(negedge i_clk);
    i_rd_valid <= 1'b0;
    i_rd_data  <= 130'd0;
    if (o_read_error !== 1'b1 || o_busy !== 1'b1) fail("read error");

    $display("spill_block: restore beats reach the cipher and slot %0d, read error kept", SLOT);
  end

endmodule
