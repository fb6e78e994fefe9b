`timescale 1ps / 1ps

module gate_reset_check #(
    parameter UNIT = "unit",
    parameter QUIET_NAME = "valid",
    parameter integer QUIET_W = 1,
    parameter integer CONTROL_W = 1,
    parameter integer RESET_CYCLES = 16,
    parameter integer CHECK_CYCLES = 64
) (
    input                      i_clk,
    output reg                 o_rst_n = 1'b0,
    input      [  QUIET_W-1:0] i_quiet,
    input      [CONTROL_W-1:0] i_control
);

  integer cycle;
  integer unknown;
  integer raised;

  initial begin
    unknown = 0;
    raised  = 0;

    // no port raises its flag once the first clock has seen the reset
    @(posedge i_clk);
    for (cycle = 1; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge i_clk);
      if (i_quiet !== {QUIET_W{1'b0}}) begin
        raised = raised + 1;
        if (raised <= 8) $display("reset cycle %0d: %0s outputs %b", cycle, QUIET_NAME, i_quiet);
      end
    end
    @(posedge i_clk);
    o_rst_n <= 1'b1;

    // sampled mid-cycle, from the first cycle after reset ends
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge i_clk);
      if (^i_control === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 8) $display("cycle %0d after reset: control outputs %b", cycle, i_control);
      end
    end

    if (unknown == 0 && raised == 0) begin
      $display("PASS gate %0s: no %0s in reset, control outputs known for %0d cycles after it",
               UNIT, QUIET_NAME, CHECK_CYCLES);
      $finish;
    end
    $display("FAIL gate %0s: %0s in %0d reset cycles, control outputs unknown in %0d of %0d cycles",
             UNIT, QUIET_NAME, raised, unknown, CHECK_CYCLES);
    $fatal(1);
  end

endmodule
