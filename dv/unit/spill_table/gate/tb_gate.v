`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam [3:0] RECORDS = 4'd6;
  localparam [2:0] RECORD = 3'd2;
  localparam [1:0] SPILL_EVENT = 2'd0;

  reg i_clk = 1'b0;
  wire i_rst_n;

  reg i_open_valid = 1'b0;
  reg [2:0] i_open_record = 3'd0;
  reg [3:0] i_open_job = 4'd0;
  reg [47:0] i_open_identity = 48'd0;
  reg [10:0] i_open_layout = 11'd0;
  reg [63:0] i_open_iv = 64'd0;
  reg i_held_valid = 1'b0;
  reg [127:0] i_held_tag = 128'd0;
  reg i_release_valid = 1'b0;
  reg [2:0] i_release_record = 3'd0;
  reg [2:0] i_read_record = 3'd0;

  wire [47:0] o_read_identity;
  wire [10:0] o_read_layout;
  wire [63:0] o_read_iv;
  wire [127:0] o_read_tag;
  wire [7:0] o_record_free;
  wire [10:0] o_spill_status;
  wire o_event_valid;
  wire [7:0] o_event;

  wire [27:0] control = {o_record_free, o_spill_status, o_event_valid, o_event};

  // every input idle and known, every flop starting as X
  wdw_spill_table dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_records       (RECORDS),
      .i_status_clear  (2'd0),
      .i_key_ready     (1'b0),
      .i_open_valid    (i_open_valid),
      .i_open_record   (i_open_record),
      .i_open_job      (i_open_job),
      .i_open_identity (i_open_identity),
      .i_open_layout   (i_open_layout),
      .i_open_iv       (i_open_iv),
      .i_held_valid    (i_held_valid),
      .i_held_tag      (i_held_tag),
      .i_abandon_valid (1'b0),
      .i_write_error   (1'b0),
      .i_restore_valid (1'b0),
      .i_restore_record(3'd0),
      .i_release_valid (i_release_valid),
      .i_release_record(i_release_record),
      .i_free_valid    (1'b0),
      .i_free_ok       (1'b0),
      .i_integrity     (1'b0),
      .i_read_record   (i_read_record),
      .o_read_identity (o_read_identity),
      .o_read_layout   (o_read_layout),
      .o_read_iv       (o_read_iv),
      .o_read_tag      (o_read_tag),
      .o_record_free   (o_record_free),
      .o_spill_status  (o_spill_status),
      .o_event_valid   (o_event_valid),
      .o_event         (o_event)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  gate_reset_check #(
      .UNIT      ("spill_table"),
      .QUIET_NAME("event valid"),
      .QUIET_W   (1),
      .CONTROL_W (28)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  (o_event_valid),
      .i_control(control)
  );

  // identity bytes 0 to 5: record, queue 0x2a, tenant, class, opcode, descriptor byte 2
  localparam [47:0] IDENTITY = 48'h1c_05_03_7e_2a_02;
  localparam [10:0] LAYOUT = 11'h4a5;
  localparam [63:0] IV = 64'h0000_0000_0000_0011;
  localparam [127:0] TAG = 128'hc3457ae5_b6b0f885_f38cbb1a_d69223dc;

  task fail(input [8*64-1:0] what);
    begin
      $display("FAIL gate spill_table: %0s", what);
      $fatal(1);
    end
  endtask

  // The reset checker ends the run 64 cycles after reset, so this check is bounded to end, or
  // stop the run, well before that.
  initial begin
    @(posedge i_rst_n);
    repeat (4) @(negedge i_clk);
    if (o_record_free !== 8'h3f || o_spill_status !== 11'd0) fail("records after reset");

    // spill opened
    i_open_valid <= 1'b1;
    i_open_record <= RECORD;
    i_open_job <= 4'd5;
    i_open_identity <= IDENTITY;
    i_open_layout <= LAYOUT;
    i_open_iv <= IV;
    @(negedge i_clk);
    i_open_valid <= 1'b0;
    i_open_identity <= 48'd0;
    i_open_layout <= 11'd0;
    i_open_iv <= 64'd0;
    i_read_record <= RECORD;
    #1;
    if (o_record_free !== 8'h3b || o_spill_status[7:0] !== 8'h04) fail("record in use after open");
    if (o_read_identity !== IDENTITY || o_read_layout !== LAYOUT || o_read_iv !== IV ||
        o_read_tag !== 128'd0) begin
      fail("record fields after open");
    end

    // spill written, tag stored and counted
    i_held_valid <= 1'b1;
    i_held_tag   <= TAG;
    @(negedge i_clk);
    i_held_valid <= 1'b0;
    i_held_tag   <= 128'd0;
    if (o_read_tag !== TAG) fail("stored tag");
    if (o_event_valid !== 1'b1 || o_event !== {SPILL_EVENT, 6'h2a}) fail("spill event");
    @(negedge i_clk);
    if (o_event_valid !== 1'b0 || o_record_free !== 8'h3b) fail("held record");

    // released by the scheduler
    i_release_valid  <= 1'b1;
    i_release_record <= RECORD;
    @(negedge i_clk);
    i_release_valid <= 1'b0;
    if (o_record_free !== 8'h3f || o_spill_status !== 11'd0 || o_read_tag !== 128'd0) begin
      fail("record after release");
    end

    $display("spill_table: record %0d opened, held with its tag, counted and released", RECORD);
  end

endmodule
