`timescale 1ps / 1ps

module tb_replay;

  wire i_clk;
  wire i_rst_n;
  wire [189:0] i_const;
  wire [144:0] i_uop;
  wire i_xfer_valid;
  wire [91:0] i_xfer;
  wire [50:0] i_bcast;

  wire o_xfer_rsp_valid;
  wire [65:0] o_xfer_rsp;
  wire [42:0] o_ring;

  wire [109:0] expected;

  // ring word: inject, valid, row, tag and value from the top bit down
  wire [109:0] control = {
    1'b1, {66{o_xfer_rsp_valid === 1'b1}}, {2'b11, {41{o_ring[41] === 1'b1}}}
  };

  gate_replay #(
      .UNIT  ("lane"),
      .IN_W  (480),
      .OUT_W (110),
      .WINDOW(140000)
  ) u_replay (
      .o_clk     (i_clk),
      .o_inputs  ({i_rst_n, i_const, i_uop, i_xfer_valid, i_xfer, i_bcast}),
      .o_expected(expected),
      .i_outputs ({o_xfer_rsp_valid, o_xfer_rsp, o_ring}),
      .i_control (control),
      .i_active  (o_xfer_rsp_valid === 1'b1 || o_ring[42] === 1'b1)
  );

  wdw_lane dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_const(i_const),
      .i_uop(i_uop),
      .i_xfer_valid(i_xfer_valid),
      .i_xfer(i_xfer),
      .i_bcast(i_bcast),
      .o_xfer_rsp_valid(o_xfer_rsp_valid),
      .o_xfer_rsp(o_xfer_rsp),
      .o_ring(o_ring)
  );

endmodule
