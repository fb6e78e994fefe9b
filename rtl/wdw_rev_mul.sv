module wdw_rev_mul
  import wdw_pkg::*;
(
    input  logic                i_clk,
    input  logic [  WORD_W-1:0] i_a,
    input  logic [  WORD_W-1:0] i_b,
    output logic [2*WORD_W-1:0] o_product
);

  localparam int unsigned HALF_W = WORD_W / 2;

  logic [WORD_W-1:0] low_low_r;
  logic [WORD_W-1:0] low_high_r;
  logic [WORD_W-1:0] high_low_r;
  logic [WORD_W-1:0] high_high_r;

  // 16x16 partial products
  always_ff @(posedge i_clk) begin
    low_low_r   <= i_a[HALF_W-1:0] * i_b[HALF_W-1:0];
    low_high_r  <= i_a[HALF_W-1:0] * i_b[WORD_W-1:HALF_W];
    high_low_r  <= i_a[WORD_W-1:HALF_W] * i_b[HALF_W-1:0];
    high_high_r <= i_a[WORD_W-1:HALF_W] * i_b[WORD_W-1:HALF_W];
  end

  // combine
  always_ff @(posedge i_clk) begin
    o_product <= {high_high_r, low_low_r} + ((2 * WORD_W)'(low_high_r) << HALF_W) +
        ((2 * WORD_W)'(high_low_r) << HALF_W);
  end

endmodule
