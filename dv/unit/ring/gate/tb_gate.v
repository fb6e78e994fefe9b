`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer LANES = 64;
  localparam integer SEGS = 4;
  localparam integer BCAST_W = 51;
  localparam integer RSP_W = 66;

  reg i_clk = 1'b0;
  wire i_rst_n;

  wire [LANES*BCAST_W-1:0] o_lane_bcast;
  wire [SEGS-1:0] o_seg_xfer_rsp_valid;
  wire [SEGS*RSP_W-1:0] o_seg_xfer_rsp;

  // the valid flag is the top bit of each lane's broadcast word
  wire [LANES-1:0] bcast_valid;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign bcast_valid[lane] = o_lane_bcast[lane*BCAST_W+BCAST_W-1];
    end
  endgenerate

  wire [LANES+SEGS-1:0] control = {bcast_valid, o_seg_xfer_rsp_valid};

  // every input idle and known, every flop starting as X
  wdw_ring dut (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_ring_cfg           (3'd0),
      .i_ring_ctl           ({(SEGS * 7) {1'b0}}),
      .i_lane_ring          ({(LANES * 43) {1'b0}}),
      .o_lane_bcast         (o_lane_bcast),
      .i_lane_xfer_rsp_valid({LANES{1'b0}}),
      .i_lane_xfer_rsp      ({(LANES * RSP_W) {1'b0}}),
      .o_seg_xfer_rsp_valid (o_seg_xfer_rsp_valid),
      .o_seg_xfer_rsp       (o_seg_xfer_rsp)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  gate_reset_check #(
      .UNIT      ("ring"),
      .QUIET_NAME("valid"),
      .QUIET_W   (LANES + SEGS),
      .CONTROL_W (LANES + SEGS)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  (control),
      .i_control(control)
  );

endmodule
