`timescale 1ps / 1ps

module tb_replay;

  wire i_clk;
  wire i_rst_n;
  wire [6:0] i_ring_ctl;
  wire i_joined;
  wire [41:0] i_entry;
  wire [7:0] i_lead_alpha;
  wire [687:0] i_lane_ring;
  wire [15:0] i_lane_xfer_rsp_valid;
  wire [1055:0] i_lane_xfer_rsp;

  wire [41:0] o_exit;
  wire [7:0] o_alpha;
  wire [815:0] o_lane_bcast;
  wire o_xfer_rsp_valid;
  wire [65:0] o_xfer_rsp;

  wire [932:0] expected;

  // a payload may be unknown only while its valid is low
  wire [932:0] control = {
    {1'b1, {41{o_exit[41] === 1'b1}}},
    {8{1'b1}},
    {
      1'b1,
      {50{o_lane_bcast[815] === 1'b1}},
      1'b1,
      {50{o_lane_bcast[764] === 1'b1}},
      1'b1,
      {50{o_lane_bcast[713] === 1'b1}},
      1'b1,
      {50{o_lane_bcast[662] === 1'b1}},
      1'b1,
      {50{o_lane_bcast[611] === 1'b1}},
      1'b1,
      {50{o_lane_bcast[560] === 1'b1}},
      1'b1,
      {50{o_lane_bcast[509] === 1'b1}},
      1'b1,
      {50{o_lane_bcast[458] === 1'b1}},
      1'b1,
      {50{o_lane_bcast[407] === 1'b1}},
      1'b1,
      {50{o_lane_bcast[356] === 1'b1}},
      1'b1,
      {50{o_lane_bcast[305] === 1'b1}},
      1'b1,
      {50{o_lane_bcast[254] === 1'b1}},
      1'b1,
      {50{o_lane_bcast[203] === 1'b1}},
      1'b1,
      {50{o_lane_bcast[152] === 1'b1}},
      1'b1,
      {50{o_lane_bcast[101] === 1'b1}},
      1'b1,
      {50{o_lane_bcast[50] === 1'b1}}
    },
    1'b1,
    {66{o_xfer_rsp_valid === 1'b1}}
  };

  gate_replay #(
      .UNIT  ("ring_seg"),
      .IN_W  (1819),
      .OUT_W (933),
      .WINDOW(0)
  ) u_replay (
      .o_clk(i_clk),
      .o_inputs({
        i_rst_n,
        i_ring_ctl,
        i_joined,
        i_entry,
        i_lead_alpha,
        i_lane_ring,
        i_lane_xfer_rsp_valid,
        i_lane_xfer_rsp
      }),
      .o_expected(expected),
      .i_outputs({o_exit, o_alpha, o_lane_bcast, o_xfer_rsp_valid, o_xfer_rsp}),
      .i_control(control),
      .i_active(o_lane_bcast[50] === 1'b1 || o_exit[41] === 1'b1 || o_xfer_rsp_valid === 1'b1)
  );

  wdw_ring_seg dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ring_ctl(i_ring_ctl),
      .i_joined(i_joined),
      .i_entry(i_entry),
      .i_lead_alpha(i_lead_alpha),
      .i_lane_ring(i_lane_ring),
      .i_lane_xfer_rsp_valid(i_lane_xfer_rsp_valid),
      .i_lane_xfer_rsp(i_lane_xfer_rsp),
      .o_exit(o_exit),
      .o_alpha(o_alpha),
      .o_lane_bcast(o_lane_bcast),
      .o_xfer_rsp_valid(o_xfer_rsp_valid),
      .o_xfer_rsp(o_xfer_rsp)
  );

endmodule
