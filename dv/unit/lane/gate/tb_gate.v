`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;

  reg i_clk = 1'b0;
  wire i_rst_n;

  wire o_xfer_rsp_valid;
  wire [65:0] o_xfer_rsp;
  wire [42:0] o_ring;

  // ring word: inject, valid, row, tag and value from the top bit down
  wire ring_inject = o_ring[42];
  wire ring_valid = o_ring[41];

  wire [2:0] control = {o_xfer_rsp_valid, ring_inject, ring_valid};

  // every input idle and known, the lane constants held at zero, every flop and memory word
  // starting as X
  wdw_lane dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_const         (190'd0),
      .i_uop           (145'd0),
      .i_xfer_valid    (1'b0),
      .i_xfer          (92'd0),
      .o_xfer_rsp_valid(o_xfer_rsp_valid),
      .o_xfer_rsp      (o_xfer_rsp),
      .o_ring          (o_ring),
      .i_bcast         (51'd0)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  gate_reset_check #(
      .UNIT      ("lane"),
      .QUIET_NAME("valid"),
      .QUIET_W   (3),
      .CONTROL_W (3)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  (control),
      .i_control(control)
  );

endmodule
