`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer LANES = 16;
  localparam integer CAR_W = 42;
  localparam integer BCAST_W = 51;
  localparam integer RSP_W = 66;
  localparam integer ALPHA_W = 8;

  reg i_clk = 1'b0;
  wire i_rst_n;

  wire [CAR_W-1:0] o_exit;
  wire [ALPHA_W-1:0] o_alpha;
  wire [LANES*BCAST_W-1:0] o_lane_bcast;
  wire o_xfer_rsp_valid;
  wire [RSP_W-1:0] o_xfer_rsp;

  // the valid flag is the top bit of each lane's broadcast word and of the exit car
  wire [LANES-1:0] bcast_valid;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign bcast_valid[lane] = o_lane_bcast[lane*BCAST_W+BCAST_W-1];
    end
  endgenerate

  wire [LANES+1:0] control = {bcast_valid, o_exit[CAR_W-1], o_xfer_rsp_valid};

  // every input idle and known, every flop starting as X
  wdw_ring_seg dut (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_ring_ctl           (7'd0),
      .i_joined             (1'b0),
      .i_entry              ({CAR_W{1'b0}}),
      .o_exit               (o_exit),
      .i_lead_alpha         ({ALPHA_W{1'b0}}),
      .o_alpha              (o_alpha),
      .i_lane_ring          ({(LANES * 43) {1'b0}}),
      .o_lane_bcast         (o_lane_bcast),
      .i_lane_xfer_rsp_valid({LANES{1'b0}}),
      .i_lane_xfer_rsp      ({(LANES * RSP_W) {1'b0}}),
      .o_xfer_rsp_valid     (o_xfer_rsp_valid),
      .o_xfer_rsp           (o_xfer_rsp)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  gate_reset_check #(
      .UNIT      ("ring_seg"),
      .QUIET_NAME("valid"),
      .QUIET_W   (LANES + 2),
      .CONTROL_W (LANES + 2)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  (control),
      .i_control(control)
  );

endmodule
