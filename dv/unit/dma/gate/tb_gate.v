`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;

  reg i_clk = 1'b0;
  wire i_rst_n;

  // outputs that steer a handshake or report state
  wire o_axi_awvalid;
  wire o_axi_wvalid;
  wire o_axi_bready;
  wire o_axi_arvalid;
  wire o_axi_rready;
  wire [3:0] o_rd_req_ready;
  wire [3:0] o_rd_valid;
  wire [1:0] o_wr_req_ready;
  wire [1:0] o_wr_ready;
  wire [1:0] o_wr_rsp_valid;
  wire [7:0] o_slot_busy;
  wire o_err_valid;
  wire o_spill_req_ready;
  wire o_spill_ready;
  wire o_spill_done;
  wire o_restore_req_ready;
  wire o_restore_valid;

  // payload outputs
  wire o_axi_wlast;
  wire [3:0] o_axi_awid;
  wire [63:0] o_axi_awaddr;
  wire [7:0] o_axi_awlen;
  wire [2:0] o_axi_awsize;
  wire [1:0] o_axi_awburst;
  wire [15:0] o_axi_awuser;
  wire [127:0] o_axi_wdata;
  wire [15:0] o_axi_wstrb;
  wire [3:0] o_axi_arid;
  wire [63:0] o_axi_araddr;
  wire [7:0] o_axi_arlen;
  wire [2:0] o_axi_arsize;
  wire [1:0] o_axi_arburst;
  wire [15:0] o_axi_aruser;
  wire [551:0] o_rd_data;
  wire [17:0] o_wr_rsp;
  wire [8:0] o_err;
  wire o_spill_err;
  wire [129:0] o_restore_data;

  wire [29:0] control = {
    o_axi_awvalid,
    o_axi_wvalid,
    o_axi_bready,
    o_axi_arvalid,
    o_axi_rready,
    o_rd_req_ready,
    o_rd_valid,
    o_wr_req_ready,
    o_wr_ready,
    o_wr_rsp_valid,
    o_slot_busy,
    o_err_valid,
    o_spill_done,
    o_restore_valid
  };

  // every input idle and known, every flop and memory word starting as X
  wdw_dma dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (1'b1),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_awuser  (o_axi_awuser),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (1'b1),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .i_axi_bvalid  (1'b0),
      .o_axi_bready  (o_axi_bready),
      .i_axi_bid     (4'd0),
      .i_axi_bresp   (2'd0),
      .o_axi_arvalid (o_axi_arvalid),
      .i_axi_arready (1'b1),
      .o_axi_arid    (o_axi_arid),
      .o_axi_araddr  (o_axi_araddr),
      .o_axi_arlen   (o_axi_arlen),
      .o_axi_arsize  (o_axi_arsize),
      .o_axi_arburst (o_axi_arburst),
      .o_axi_aruser  (o_axi_aruser),
      .i_axi_rvalid  (1'b0),
      .o_axi_rready  (o_axi_rready),
      .i_axi_rid     (4'd0),
      .i_axi_rdata   (128'd0),
      .i_axi_rresp   (2'd0),
      .i_axi_rlast   (1'b0),
      .i_rd_req_valid(4'd0),
      .o_rd_req_ready(o_rd_req_ready),
      .i_rd_req      (416'd0),
      .o_rd_valid    (o_rd_valid),
      .i_rd_ready    (4'hf),
      .o_rd_data     (o_rd_data),
      .i_wr_req_valid(2'd0),
      .o_wr_req_ready(o_wr_req_ready),
      .i_wr_req      (208'd0),
      .i_wr_valid    (2'd0),
      .o_wr_ready    (o_wr_ready),
      .i_wr_data     (258'd0),
      .o_wr_rsp_valid(o_wr_rsp_valid),
      .o_wr_rsp      (o_wr_rsp),
      .i_spill_req_valid  (1'b0),
      .o_spill_req_ready  (o_spill_req_ready),
      .i_spill_req        (77'd0),
      .i_spill_valid      (1'b0),
      .o_spill_ready      (o_spill_ready),
      .i_spill_data       (129'd0),
      .o_spill_done       (o_spill_done),
      .o_spill_err        (o_spill_err),
      .i_restore_req_valid(1'b0),
      .o_restore_req_ready(o_restore_req_ready),
      .i_restore_req      (77'd0),
      .o_restore_valid    (o_restore_valid),
      .i_restore_ready    (1'b1),
      .o_restore_data     (o_restore_data),
      .i_sys_rid          (16'd0),
      .i_slot_gen    (32'd0),
      .o_slot_busy   (o_slot_busy),
      .o_err_valid   (o_err_valid),
      .o_err         (o_err)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  wire [13:0] ready = {
    o_axi_bready,
    o_axi_rready,
    o_rd_req_ready,
    o_wr_req_ready,
    o_wr_ready,
    o_spill_req_ready,
    o_spill_ready,
    o_restore_req_ready
  };

  // WLAST leaves the head of the W queue, which is X while the queue is empty, and AXI defines
  // it only while WVALID is high, so it is checked only then
  gate_reset_check #(
      .UNIT      ("dma"),
      .QUIET_NAME("ready"),
      .QUIET_W   (14),
      .CONTROL_W (31)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  (ready),
      .i_control({control, o_axi_wvalid & o_axi_wlast})
  );

endmodule
