`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer RESET_CYCLES = 16;
  localparam integer CHECK_CYCLES = 64;
  localparam integer LANES = 64;
  localparam integer SEGS = 4;
  localparam integer BCAST_W = 51;
  localparam integer RSP_W = 66;

  reg i_clk = 1'b0;
  reg i_rst_n = 1'b0;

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

  integer cycle;
  integer unknown;
  integer raised;

  initial begin
    unknown = 0;
    raised  = 0;

    // no valid leaves the ring once the first clock has seen the reset
    @(posedge i_clk);
    for (cycle = 1; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge i_clk);
      if (control !== {(LANES + SEGS) {1'b0}}) begin
        raised = raised + 1;
        if (raised <= 8) $display("reset cycle %0d: valid outputs %h", cycle, control);
      end
    end
    @(posedge i_clk);
    i_rst_n <= 1'b1;

    // sampled mid-cycle, from the first cycle after reset ends
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge i_clk);
      if (^control === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 8) $display("cycle %0d after reset: control outputs %h", cycle, control);
      end
    end

    if (unknown == 0 && raised == 0) begin
      $display("PASS gate ring: no valid in reset, control outputs known for %0d cycles after it",
               CHECK_CYCLES);
      $finish;
    end
    $display("FAIL gate ring: valid in %0d reset cycles, control outputs unknown in %0d of %0d cycles",
             raised, unknown, CHECK_CYCLES);
    $fatal(1);
  end

endmodule
