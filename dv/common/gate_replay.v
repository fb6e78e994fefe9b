`timescale 1ps / 1ps

module gate_replay #(
    parameter UNIT = "unit",
    parameter integer IN_W = 1,
    parameter integer OUT_W = 1,
    parameter integer WINDOW = 0,
    parameter integer PERIOD = 3125,
    parameter integer SKEW = 100
) (
    output reg             o_clk = 1'b0,
    output reg [ IN_W-1:0] o_inputs,
    output reg [OUT_W-1:0] o_expected,
    input      [OUT_W-1:0] i_outputs,
    input      [OUT_W-1:0] i_control,
    input                  i_active
);

  // i_rst_n leads every recorded input vector
  wire rst_n = o_inputs[IN_W-1];

  reg [1023:0] path;
  integer fd;
  integer limit;
  integer cycle;
  integer count;
  integer compared;
  integer active;
  integer differ;
  integer payload_unknown;
  integer record_in_w;
  integer record_out_w;
  reg started;
  reg bad;

  // event-driven, so that only the bits that change are looked at
  wire [OUT_W-1:0] known;
  genvar position;
  for (position = 0; position < OUT_W; position = position + 1) begin : g_known
    assign known[position] = i_outputs[position] !== 1'bx && i_outputs[position] !== 1'bz;
  end

  initial begin
    if (!$value$plusargs("record=%s", path)) begin
      $display("FAIL replay %0s: no +record=<file>", UNIT);
      $fatal(1);
    end
    if (!$value$plusargs("cycles=%d", limit)) limit = WINDOW;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL replay %0s: cannot open %0s", UNIT, path);
      $fatal(1);
    end
    count = $fscanf(fd, "%d %d\n", record_in_w, record_out_w);
    if (count != 2 || record_in_w != IN_W || record_out_w != OUT_W) begin
      $display("FAIL replay %0s: record has %0d inputs and %0d outputs, the netlist %0d and %0d",
               UNIT, record_in_w, record_out_w, IN_W, OUT_W);
      $fatal(1);
    end

    cycle = 0;
    compared = 0;
    active = 0;
    differ = 0;
    payload_unknown = 0;
    started = 1'b0;

    while ((limit == 0 || cycle < limit) && $fscanf(
        fd, "%h %h\n", o_inputs, o_expected
    ) == 2) begin
      if (rst_n === 1'b0) started = 1'b1;

      // inputs change mid-cycle, outputs are taken just before the edge
      #(PERIOD / 2 - SKEW);
      if (started && rst_n === 1'b1) begin
        compared = compared + 1;
        if (i_active) active = active + 1;

        // a known bit must match, an unknown one is allowed only outside the control outputs
        bad = |(~known & i_control) || |((i_outputs ^ o_expected) & known);
        payload_unknown = payload_unknown + $countones(~known);
        if (bad) begin
          differ = differ + 1;
          if (differ <= 5) begin
            $display("cycle %0d: outputs differ from the recording", cycle);
            $display("  expected %h", o_expected);
            $display("  seen     %h", i_outputs);
            $display("  bits     %h", (i_outputs ^ o_expected) | ~known);
          end
        end
      end
      #SKEW o_clk = 1'b1;
      #(PERIOD / 2) o_clk = 1'b0;
      cycle = cycle + 1;
    end
    $fclose(fd);

    if (compared > 0 && active > 0 && differ == 0) begin
      $display(
          "PASS replay %0s: %0d cycles, %0d compared, %0d with a transfer, %0d unknown payload bits",
          UNIT, cycle, compared, active, payload_unknown);
      $finish;
    end
    $display(
        "FAIL replay %0s: %0d cycles, %0d compared, %0d with a transfer, %0d differ, %0d unknown payload bits",
        UNIT, cycle, compared, active, differ, payload_unknown);
    $fatal(1);
  end

endmodule
