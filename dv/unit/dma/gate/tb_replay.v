`timescale 1ps / 1ps

module tb_replay;

  wire i_clk;
  wire i_rst_n;
  wire i_axi_awready;
  wire i_axi_wready;
  wire i_axi_bvalid;
  wire [3:0] i_axi_bid;
  wire [1:0] i_axi_bresp;
  wire i_axi_arready;
  wire i_axi_rvalid;
  wire [3:0] i_axi_rid;
  wire [127:0] i_axi_rdata;
  wire [1:0] i_axi_rresp;
  wire i_axi_rlast;
  wire [3:0] i_rd_req_valid;
  wire [415:0] i_rd_req;
  wire [3:0] i_rd_ready;
  wire [1:0] i_wr_req_valid;
  wire [207:0] i_wr_req;
  wire [1:0] i_wr_valid;
  wire [257:0] i_wr_data;
  wire i_spill_req_valid;
  wire [76:0] i_spill_req;
  wire i_spill_valid;
  wire [128:0] i_spill_data;
  wire i_restore_req_valid;
  wire [76:0] i_restore_req;
  wire i_restore_ready;
  wire [15:0] i_sys_rid;
  wire [31:0] i_slot_gen;

  wire o_axi_awvalid;
  wire [3:0] o_axi_awid;
  wire [63:0] o_axi_awaddr;
  wire [7:0] o_axi_awlen;
  wire [2:0] o_axi_awsize;
  wire [1:0] o_axi_awburst;
  wire [15:0] o_axi_awuser;
  wire o_axi_wvalid;
  wire [127:0] o_axi_wdata;
  wire [15:0] o_axi_wstrb;
  wire o_axi_wlast;
  wire o_axi_bready;
  wire o_axi_arvalid;
  wire [3:0] o_axi_arid;
  wire [63:0] o_axi_araddr;
  wire [7:0] o_axi_arlen;
  wire [2:0] o_axi_arsize;
  wire [1:0] o_axi_arburst;
  wire [15:0] o_axi_aruser;
  wire o_axi_rready;
  wire [3:0] o_rd_req_ready;
  wire [3:0] o_rd_valid;
  wire [551:0] o_rd_data;
  wire [1:0] o_wr_req_ready;
  wire [1:0] o_wr_ready;
  wire [1:0] o_wr_rsp_valid;
  wire [17:0] o_wr_rsp;
  wire o_spill_req_ready;
  wire o_spill_ready;
  wire o_spill_done;
  wire o_spill_err;
  wire o_restore_req_ready;
  wire o_restore_valid;
  wire [129:0] o_restore_data;
  wire [7:0] o_slot_busy;
  wire o_err_valid;
  wire [8:0] o_err;

  wire [1081:0] expected;

  // a payload may be unknown only while its valid is low
  wire [1081:0] control = {
    1'b1,
    {4{o_axi_awvalid === 1'b1}},
    {64{o_axi_awvalid === 1'b1}},
    {8{o_axi_awvalid === 1'b1}},
    {3{o_axi_awvalid === 1'b1}},
    {2{o_axi_awvalid === 1'b1}},
    {16{o_axi_awvalid === 1'b1}},
    1'b1,
    {128{o_axi_wvalid === 1'b1}},
    {16{o_axi_wvalid === 1'b1}},
    o_axi_wvalid === 1'b1,
    1'b1,
    1'b1,
    {4{o_axi_arvalid === 1'b1}},
    {64{o_axi_arvalid === 1'b1}},
    {8{o_axi_arvalid === 1'b1}},
    {3{o_axi_arvalid === 1'b1}},
    {2{o_axi_arvalid === 1'b1}},
    {16{o_axi_arvalid === 1'b1}},
    1'b1,
    {4{1'b1}},
    {4{1'b1}},
    {
      {138{o_rd_valid[3] === 1'b1}},
      {138{o_rd_valid[2] === 1'b1}},
      {138{o_rd_valid[1] === 1'b1}},
      {138{o_rd_valid[0] === 1'b1}}
    },
    {2{1'b1}},
    {2{1'b1}},
    {2{1'b1}},
    {{9{o_wr_rsp_valid[1] === 1'b1}}, {9{o_wr_rsp_valid[0] === 1'b1}}},
    1'b1,
    1'b1,
    1'b1,
    o_spill_done === 1'b1,
    1'b1,
    1'b1,
    {130{o_restore_valid === 1'b1}},
    {8{1'b1}},
    1'b1,
    {9{o_err_valid === 1'b1}}
  };

  gate_replay #(
      .UNIT  ("dma"),
      .IN_W  (1376),
      .OUT_W (1082),
      .WINDOW(140000)
  ) u_replay (
      .o_clk(i_clk),
      .o_inputs({
        i_rst_n,
        i_axi_awready,
        i_axi_wready,
        i_axi_bvalid,
        i_axi_bid,
        i_axi_bresp,
        i_axi_arready,
        i_axi_rvalid,
        i_axi_rid,
        i_axi_rdata,
        i_axi_rresp,
        i_axi_rlast,
        i_rd_req_valid,
        i_rd_req,
        i_rd_ready,
        i_wr_req_valid,
        i_wr_req,
        i_wr_valid,
        i_wr_data,
        i_spill_req_valid,
        i_spill_req,
        i_spill_valid,
        i_spill_data,
        i_restore_req_valid,
        i_restore_req,
        i_restore_ready,
        i_sys_rid,
        i_slot_gen
      }),
      .o_expected(expected),
      .i_outputs({
        o_axi_awvalid,
        o_axi_awid,
        o_axi_awaddr,
        o_axi_awlen,
        o_axi_awsize,
        o_axi_awburst,
        o_axi_awuser,
        o_axi_wvalid,
        o_axi_wdata,
        o_axi_wstrb,
        o_axi_wlast,
        o_axi_bready,
        o_axi_arvalid,
        o_axi_arid,
        o_axi_araddr,
        o_axi_arlen,
        o_axi_arsize,
        o_axi_arburst,
        o_axi_aruser,
        o_axi_rready,
        o_rd_req_ready,
        o_rd_valid,
        o_rd_data,
        o_wr_req_ready,
        o_wr_ready,
        o_wr_rsp_valid,
        o_wr_rsp,
        o_spill_req_ready,
        o_spill_ready,
        o_spill_done,
        o_spill_err,
        o_restore_req_ready,
        o_restore_valid,
        o_restore_data,
        o_slot_busy,
        o_err_valid,
        o_err
      }),
      .i_control(control),
      .i_active(|o_rd_valid === 1'b1 || |o_wr_rsp_valid === 1'b1)
  );

  wdw_dma dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_axi_awready(i_axi_awready),
      .i_axi_wready(i_axi_wready),
      .i_axi_bvalid(i_axi_bvalid),
      .i_axi_bid(i_axi_bid),
      .i_axi_bresp(i_axi_bresp),
      .i_axi_arready(i_axi_arready),
      .i_axi_rvalid(i_axi_rvalid),
      .i_axi_rid(i_axi_rid),
      .i_axi_rdata(i_axi_rdata),
      .i_axi_rresp(i_axi_rresp),
      .i_axi_rlast(i_axi_rlast),
      .i_rd_req_valid(i_rd_req_valid),
      .i_rd_req(i_rd_req),
      .i_rd_ready(i_rd_ready),
      .i_wr_req_valid(i_wr_req_valid),
      .i_wr_req(i_wr_req),
      .i_wr_valid(i_wr_valid),
      .i_wr_data(i_wr_data),
      .i_spill_req_valid(i_spill_req_valid),
      .i_spill_req(i_spill_req),
      .i_spill_valid(i_spill_valid),
      .i_spill_data(i_spill_data),
      .i_restore_req_valid(i_restore_req_valid),
      .i_restore_req(i_restore_req),
      .i_restore_ready(i_restore_ready),
      .i_sys_rid(i_sys_rid),
      .i_slot_gen(i_slot_gen),
      .o_axi_awvalid(o_axi_awvalid),
      .o_axi_awid(o_axi_awid),
      .o_axi_awaddr(o_axi_awaddr),
      .o_axi_awlen(o_axi_awlen),
      .o_axi_awsize(o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awuser(o_axi_awuser),
      .o_axi_wvalid(o_axi_wvalid),
      .o_axi_wdata(o_axi_wdata),
      .o_axi_wstrb(o_axi_wstrb),
      .o_axi_wlast(o_axi_wlast),
      .o_axi_bready(o_axi_bready),
      .o_axi_arvalid(o_axi_arvalid),
      .o_axi_arid(o_axi_arid),
      .o_axi_araddr(o_axi_araddr),
      .o_axi_arlen(o_axi_arlen),
      .o_axi_arsize(o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_aruser(o_axi_aruser),
      .o_axi_rready(o_axi_rready),
      .o_rd_req_ready(o_rd_req_ready),
      .o_rd_valid(o_rd_valid),
      .o_rd_data(o_rd_data),
      .o_wr_req_ready(o_wr_req_ready),
      .o_wr_ready(o_wr_ready),
      .o_wr_rsp_valid(o_wr_rsp_valid),
      .o_wr_rsp(o_wr_rsp),
      .o_spill_req_ready(o_spill_req_ready),
      .o_spill_ready(o_spill_ready),
      .o_spill_done(o_spill_done),
      .o_spill_err(o_spill_err),
      .o_restore_req_ready(o_restore_req_ready),
      .o_restore_valid(o_restore_valid),
      .o_restore_data(o_restore_data),
      .o_slot_busy(o_slot_busy),
      .o_err_valid(o_err_valid),
      .o_err(o_err)
  );

endmodule
