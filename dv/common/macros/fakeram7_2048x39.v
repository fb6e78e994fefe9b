// The platform's own model ORs a write into the stored word and returns X while the macro is not
// enabled, so the RAM is modelled here as the RTL reads it.
module fakeram7_2048x39 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [10:0] addr_in,
    input      [38:0] wd_in,
    output reg [38:0] rd_out
);

  reg [38:0] mem[0:2047];

  // an unknown enable leaves unknown read data
  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && we_in === 1'bx)) rd_out <= 39'bx;
    else if (ce_in && we_in) mem[addr_in] <= wd_in;
    else if (ce_in) rd_out <= mem[addr_in];
  end

endmodule
