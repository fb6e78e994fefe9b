`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer WAIT_CYCLES = 8;

  // QUEUES of WDW_PART_csr_reduced in syn/config.mk
  localparam integer QUEUES = 12;
  localparam integer CFG_W = 207;
  localparam integer STATE_W = 35;

  localparam [15:0] QUEUE_BASE = 16'h1000;
  localparam [15:0] QR_WEIGHT = 16'h0028;
  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

  reg i_clk = 1'b0;
  wire i_rst_n;

  reg i_axil_awvalid = 1'b0;
  reg [15:0] i_axil_awaddr = 16'd0;
  reg i_axil_wvalid = 1'b0;
  reg [31:0] i_axil_wdata = 32'd0;
  reg i_axil_bready = 1'b0;
  reg i_axil_arvalid = 1'b0;
  reg [15:0] i_axil_araddr = 16'd0;
  reg i_axil_rready = 1'b0;

  // outputs that steer a handshake or report state
  wire o_axil_awready;
  wire o_axil_wready;
  wire o_axil_bvalid;
  wire [1:0] o_axil_bresp;
  wire o_axil_arready;
  wire o_axil_rvalid;
  wire o_boot_start;
  wire o_weight_valid;
  wire [QUEUES-1:0] o_queue_abort;
  wire [QUEUES-1:0] o_irq;
  wire [1:0] o_spill_status_clear;
  wire [176:0] o_global_cfg;
  wire [111:0] o_boot_cfg;
  wire [CFG_W*QUEUES-1:0] o_queue_cfg;
  wire [88:0] o_spill_cfg;

  // payload outputs
  wire [31:0] o_axil_rdata;
  wire [1:0] o_axil_rresp;
  wire [5:0] o_weight_queue;
  wire [7:0] o_weight;

  // every input idle and known, every flop and memory word starting as X
  wdw_csr dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_axil_awvalid      (i_axil_awvalid),
      .o_axil_awready      (o_axil_awready),
      .i_axil_awaddr       (i_axil_awaddr),
      .i_axil_wvalid       (i_axil_wvalid),
      .o_axil_wready       (o_axil_wready),
      .i_axil_wdata        (i_axil_wdata),
      .i_axil_wstrb        (4'hf),
      .o_axil_bvalid       (o_axil_bvalid),
      .i_axil_bready       (i_axil_bready),
      .o_axil_bresp        (o_axil_bresp),
      .i_axil_arvalid      (i_axil_arvalid),
      .o_axil_arready      (o_axil_arready),
      .i_axil_araddr       (i_axil_araddr),
      .o_axil_rvalid       (o_axil_rvalid),
      .i_axil_rready       (i_axil_rready),
      .o_axil_rdata        (o_axil_rdata),
      .o_axil_rresp        (o_axil_rresp),
      .o_global_cfg        (o_global_cfg),
      .o_boot_start        (o_boot_start),
      .o_boot_cfg          (o_boot_cfg),
      .o_queue_cfg         (o_queue_cfg),
      .o_queue_abort       (o_queue_abort),
      .o_weight_valid      (o_weight_valid),
      .o_weight_queue      (o_weight_queue),
      .o_weight            (o_weight),
      .i_queue_state       ({(STATE_W * QUEUES) {1'b0}}),
      .i_irq_cpl           ({QUEUES{1'b0}}),
      .i_irq_err           ({QUEUES{1'b0}}),
      .i_boot_status       (5'd0),
      .i_scrubbing         (1'b0),
      .i_sys_ready         (1'b0),
      .i_sys_error         (1'b0),
      .i_stat_events       (61'd0),
      .o_spill_cfg         (o_spill_cfg),
      .o_spill_status_clear(o_spill_status_clear),
      .i_spill_status      (11'd0),
      .i_spill_reserved    (8'd0),
      .i_spill_event_valid (1'b0),
      .i_spill_event       (8'd0),
      .o_irq               (o_irq)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  wire [2*QUEUES+9:0] quiet = {
    o_axil_awready,
    o_axil_wready,
    o_axil_arready,
    o_axil_bvalid,
    o_axil_rvalid,
    o_boot_start,
    o_weight_valid,
    o_queue_abort,
    o_irq,
    o_spill_status_clear
  };

  // The read response and the weight update carry no reset value and are defined only with
  // their valid, so they are left out.
  gate_reset_check #(
      .UNIT      ("csr_reduced"),
      .QUIET_NAME("valid or ready"),
      .QUIET_W   (2 * QUEUES + 10),
      .CONTROL_W (2 * QUEUES + 12 + 177 + 112 + CFG_W * QUEUES + 89)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  (quiet),
      .i_control({quiet, o_axil_bresp, o_global_cfg, o_boot_cfg, o_queue_cfg, o_spill_cfg})
  );

  // weight updates sent to the scheduler
  integer weight_updates = 0;
  reg [5:0] weight_queue;
  reg [7:0] weight_value;

  always @(posedge i_clk) begin
    if (i_rst_n && o_weight_valid === 1'b1) begin
      weight_updates <= weight_updates + 1;
      weight_queue   <= o_weight_queue;
      weight_value   <= o_weight;
    end
  end

  integer cycles;

  task fail(input [8*64-1:0] what);
    begin
      $display("FAIL gate csr_reduced: %0s", what);
      $fatal(1);
    end
  endtask

  task write_word(input [15:0] address, input [31:0] data, input [1:0] resp);
    begin
      if (o_axil_awready !== 1'b1 || o_axil_wready !== 1'b1) fail("write not accepted");
      i_axil_awvalid <= 1'b1;
      i_axil_awaddr  <= address;
      i_axil_wvalid  <= 1'b1;
      i_axil_wdata   <= data;
      i_axil_bready  <= 1'b1;
      @(negedge i_clk);
      i_axil_awvalid <= 1'b0;
      i_axil_wvalid  <= 1'b0;
      cycles = 0;
      while (o_axil_bvalid !== 1'b1 && cycles < WAIT_CYCLES) begin
        @(negedge i_clk);
        cycles = cycles + 1;
      end
      if (o_axil_bvalid !== 1'b1) fail("no write response");
      if (o_axil_bresp !== resp) begin
        $display("write of %h: response %b, expected %b", address, o_axil_bresp, resp);
        fail("write response");
      end
      @(negedge i_clk);
      i_axil_bready <= 1'b0;
    end
  endtask

  task read_word(input [15:0] address, input [31:0] data, input [1:0] resp);
    begin
      if (o_axil_arready !== 1'b1) fail("read not accepted");
      i_axil_arvalid <= 1'b1;
      i_axil_araddr  <= address;
      i_axil_rready  <= 1'b1;
      @(negedge i_clk);
      i_axil_arvalid <= 1'b0;
      cycles = 0;
      while (o_axil_rvalid !== 1'b1 && cycles < WAIT_CYCLES) begin
        @(negedge i_clk);
        cycles = cycles + 1;
      end
      if (o_axil_rvalid !== 1'b1) fail("no read response");
      if (o_axil_rresp !== resp || o_axil_rdata !== data) begin
        $display("read of %h: %h with response %b, expected %h with %b", address, o_axil_rdata,
                 o_axil_rresp, data, resp);
        fail("read data");
      end
      @(negedge i_clk);
      i_axil_rready <= 1'b0;
    end
  endtask

  // Six accesses of at most 10 cycles each end before the reset checker stops the run, 64 cycles
  // after reset.
  initial begin
    @(posedge i_rst_n);
    @(negedge i_clk);

    // ID, and BUILD with the queue count of this netlist
    read_word(16'h0000, 32'h5744_504b, OKAY);
    read_word(16'h0008, {16'd0, 8'(QUEUES - 1), 8'h03}, OKAY);

    // WEIGHT of the last queue that is built
    write_word(QUEUE_BASE + 16'h40 * (QUEUES - 1) + QR_WEIGHT, 32'd5, OKAY);
    read_word(QUEUE_BASE + 16'h40 * (QUEUES - 1) + QR_WEIGHT, 32'd5, OKAY);
    if (weight_updates !== 1 || weight_queue !== 6'(QUEUES - 1) || weight_value !== 8'd5)
      fail("weight update of the last queue");

    // the first queue that is not built has no registers
    write_word(QUEUE_BASE + 16'h40 * QUEUES + QR_WEIGHT, 32'd7, SLVERR);
    read_word(QUEUE_BASE + 16'h40 * QUEUES + QR_WEIGHT, 32'd0, SLVERR);
    if (weight_updates !== 1) fail("weight update of a queue that is not built");

    $display("csr_reduced: ID, BUILD and WEIGHT accesses match");
  end

endmodule
