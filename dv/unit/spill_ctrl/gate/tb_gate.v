`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer WAIT_CYCLES = 8;
  localparam [3:0] JOB = 4'd9;
  localparam [2:0] RECORD = 3'd3;
  localparam [63:0] BASE = 64'h0000_0001_0000_0000;
  localparam [63:0] COUNTER = 64'h0102_0304_0506_0708;
  localparam [127:0] TAG = 128'h5bc94fbc_3221a5db_94fae95a_e7121a47;

  reg i_clk = 1'b0;
  wire i_rst_n;

  reg i_spill_req_valid = 1'b0;
  reg [54:0] i_spill_req = 55'd0;
  reg i_tag_valid = 1'b0;
  reg [127:0] i_tag = 128'd0;
  reg i_wr_done = 1'b0;

  wire o_spill_req_ready;
  wire o_restore_req_ready;
  wire o_spill_done_valid;
  wire [7:0] o_spill_done;
  wire o_restore_done_valid;
  wire [14:0] o_restore_done;
  wire [207:0] o_restore_job;
  wire o_open_valid;
  wire [2:0] o_open_record;
  wire [3:0] o_open_job;
  wire [47:0] o_open_identity;
  wire [10:0] o_open_layout;
  wire o_held_valid;
  wire o_abandon_valid;
  wire o_write_error;
  wire o_restore_valid;
  wire [2:0] o_restore_record;
  wire o_free_valid;
  wire o_free_ok;
  wire o_integrity;
  wire [2:0] o_record;
  wire o_start_valid;
  wire [95:0] o_start_iv;
  wire [127:0] o_start_aad;
  wire o_start_decrypt;
  wire [15:0] o_start_blocks;
  wire o_tag_ready;
  wire o_wr_req_valid;
  wire [76:0] o_wr_req;
  wire o_rd_req_valid;
  wire [76:0] o_rd_req;
  wire o_run_valid;
  wire o_run_restore;
  wire o_run_split;
  wire [1:0] o_run_seg_shift;
  wire [7:0] o_run_addresses;
  wire [12:0] o_run_blocks;
  wire [13:0] o_run_sec;
  wire [7:0] o_run_gen;
  wire o_tag_store;
  wire [127:0] o_tag;

  wire [16:0] quiet = {
    o_spill_req_ready,
    o_restore_req_ready,
    o_spill_done_valid,
    o_restore_done_valid,
    o_open_valid,
    o_held_valid,
    o_abandon_valid,
    o_write_error,
    o_restore_valid,
    o_free_valid,
    o_integrity,
    o_start_valid,
    o_tag_ready,
    o_wr_req_valid,
    o_rd_req_valid,
    o_run_valid,
    o_tag_store
  };

  wire [45:0] control = {
    quiet, o_free_ok, o_run_restore, o_start_decrypt, o_spill_done, o_restore_done, o_record
  };

  // every input idle and known, every flop starting as X
  wdw_spill_ctrl dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_base              (BASE),
      .i_key_ready         (1'b1),
      .i_spill_req_valid   (i_spill_req_valid),
      .o_spill_req_ready   (o_spill_req_ready),
      .i_spill_req         (i_spill_req),
      .i_restore_req_valid (1'b0),
      .o_restore_req_ready (o_restore_req_ready),
      .i_restore_req       (29'd0),
      .o_spill_done_valid  (o_spill_done_valid),
      .o_spill_done        (o_spill_done),
      .o_restore_done_valid(o_restore_done_valid),
      .o_restore_done      (o_restore_done),
      .o_restore_job       (o_restore_job),
      .o_open_valid        (o_open_valid),
      .o_open_record       (o_open_record),
      .o_open_job          (o_open_job),
      .o_open_identity     (o_open_identity),
      .o_open_layout       (o_open_layout),
      .o_held_valid        (o_held_valid),
      .o_abandon_valid     (o_abandon_valid),
      .o_write_error       (o_write_error),
      .o_restore_valid     (o_restore_valid),
      .o_restore_record    (o_restore_record),
      .o_free_valid        (o_free_valid),
      .o_free_ok           (o_free_ok),
      .o_integrity         (o_integrity),
      .o_record            (o_record),
      .i_read_identity     (48'd0),
      .i_read_layout       (11'd0),
      .i_read_iv           (64'd0),
      .i_read_tag          (128'd0),
      .i_counter           (COUNTER),
      .o_start_valid       (o_start_valid),
      .i_start_ready       (1'b1),
      .o_start_iv          (o_start_iv),
      .o_start_aad         (o_start_aad),
      .o_start_decrypt     (o_start_decrypt),
      .o_start_blocks      (o_start_blocks),
      .i_tag_valid         (i_tag_valid),
      .o_tag_ready         (o_tag_ready),
      .i_tag               (i_tag),
      .o_wr_req_valid      (o_wr_req_valid),
      .i_wr_req_ready      (1'b1),
      .o_wr_req            (o_wr_req),
      .i_wr_done           (i_wr_done),
      .i_wr_err            (1'b0),
      .o_rd_req_valid      (o_rd_req_valid),
      .i_rd_req_ready      (1'b1),
      .o_rd_req            (o_rd_req),
      .o_run_valid         (o_run_valid),
      .o_run_restore       (o_run_restore),
      .o_run_split         (o_run_split),
      .o_run_seg_shift     (o_run_seg_shift),
      .o_run_addresses     (o_run_addresses),
      .o_run_blocks        (o_run_blocks),
      .o_run_sec           (o_run_sec),
      .o_run_gen           (o_run_gen),
      .i_busy              (1'b0),
      .i_read_error        (1'b0),
      .o_tag_store         (o_tag_store),
      .o_tag               (o_tag)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  gate_reset_check #(
      .UNIT      ("spill_ctrl"),
      .QUIET_NAME("valid or ready"),
      .QUIET_W   (17),
      .CONTROL_W (46)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  (quiet),
      .i_control(control)
  );

  task fail(input [8*64-1:0] what);
    begin
      $display("FAIL gate spill_ctrl: %0s", what);
      $fatal(1);
    end
  endtask

  integer cycles;

  // The reset checker ends the run 64 cycles after reset, so this check is bounded to end, or
  // stop the run, well before that.
  initial begin
    @(posedge i_rst_n);
    repeat (4) @(negedge i_clk);

    // spill request taken and its record opened
    i_spill_req_valid <= 1'b1;
    i_spill_req <= {JOB, RECORD, 48'd0};
    #1;
    if (o_spill_req_ready !== 1'b1 || o_open_valid !== 1'b1 || o_open_record !== RECORD ||
        o_open_job !== JOB) begin
      fail("spill request not taken");
    end
    @(negedge i_clk);
    i_spill_req_valid <= 1'b0;
    i_spill_req <= 55'd0;

    // message and write issued together, at the record's address
    cycles = 0;
    while (o_start_valid !== 1'b1 && cycles < WAIT_CYCLES) begin
      @(negedge i_clk);
      cycles = cycles + 1;
    end
    if (o_start_valid !== 1'b1 || o_wr_req_valid !== 1'b1 || o_run_valid !== 1'b1 ||
        o_rd_req_valid !== 1'b0) begin
      fail("message, write or block run not issued");
    end
    if (o_wr_req[76:13] !== BASE + (RECORD << 17)) fail("record address");
    if (o_start_iv !== 96'h0807060504030201_00000000 || o_start_decrypt !== 1'b0) fail("IV");
    @(negedge i_clk);
    if (o_start_valid !== 1'b0 || o_wr_req_valid !== 1'b0) fail("message or write issued twice");

    // tag, then the end of the write
    if (o_tag_ready !== 1'b1) fail("tag not taken");
    i_tag_valid <= 1'b1;
    i_tag <= TAG;
    @(negedge i_clk);
    i_tag_valid <= 1'b0;
    i_tag <= 128'd0;
    if (o_held_valid !== 1'b0) fail("spill ended before its write");
    i_wr_done <= 1'b1;
    @(negedge i_clk);
    i_wr_done <= 1'b0;

    cycles = 0;
    while (o_held_valid !== 1'b1 && cycles < WAIT_CYCLES) begin
      @(negedge i_clk);
      cycles = cycles + 1;
    end
    if (o_held_valid !== 1'b1 || o_tag_store !== 1'b1 || o_abandon_valid !== 1'b0 ||
        o_record !== RECORD || o_tag !== TAG) begin
      fail("record not held with its tag");
    end
    @(negedge i_clk);
    if (o_spill_done_valid !== 1'b1 || o_spill_done !== {JOB, RECORD, 1'b1}) fail("spill done");
    @(negedge i_clk);
    if (o_spill_done_valid !== 1'b0) fail("spill done twice");

    $display("spill_ctrl: spill of job %0d into record %0d issued, held and done", JOB, RECORD);
  end

endmodule
