`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer RESET_CYCLES = 16;
  localparam integer CHECK_CYCLES = 64;

  reg i_clk = 1'b0;
  reg i_rst_n = 1'b0;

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

  integer cycle;
  integer unknown;
  integer raised;

  initial begin
    unknown = 0;
    raised  = 0;

    // no valid leaves the lane once the first clock has seen the reset
    @(posedge i_clk);
    for (cycle = 1; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge i_clk);
      if (control !== 3'd0) begin
        raised = raised + 1;
        if (raised <= 8) $display("reset cycle %0d: valid outputs %b", cycle, control);
      end
    end
    @(posedge i_clk);
    i_rst_n <= 1'b1;

    // sampled mid-cycle, from the first cycle after reset ends
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge i_clk);
      if (^control === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 8) $display("cycle %0d after reset: control outputs %b", cycle, control);
      end
    end

    if (unknown == 0 && raised == 0) begin
      $display("PASS gate lane: no valid in reset, control outputs known for %0d cycles after it",
               CHECK_CYCLES);
      $finish;
    end
    $display("FAIL gate lane: valid in %0d reset cycles, control outputs unknown in %0d of %0d cycles",
             raised, unknown, CHECK_CYCLES);
    $fatal(1);
  end

endmodule
