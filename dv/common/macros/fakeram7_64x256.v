
// the platform ships only a black box of this macro, so it is modelled as the RTL reads it
module fakeram7_64x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  5:0] addr_in,
    input      [255:0] wd_in,
    output reg [255:0] rd_out
);

  reg [255:0] mem[0:63];

  // an unknown enable leaves unknown read data
  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && we_in === 1'bx)) rd_out <= 256'bx;
    else if (ce_in && we_in) mem[addr_in] <= wd_in;
    else if (ce_in) rd_out <= mem[addr_in];
  end

endmodule
