module wdw_spill_ghash
  import wdw_spill_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_key_write,
    input block_t i_key,

    input  logic   i_valid,
    input  logic   i_first,
    input  logic   i_last,
    input  block_t i_block,
    output logic   o_valid,
    output block_t o_hash
);

  localparam int unsigned PRODUCT_W = 2 * BLOCK_W - 1;
  localparam int unsigned FOLD_W = PRODUCT_W - BLOCK_W;

  // x^128 = x^7 + x^2 + x + 1
  localparam logic [BLOCK_W-1:0] POLY_LOW = BLOCK_W'(8'b1000_0111);
  localparam int unsigned POLY_SHIFT = 7;
  localparam int unsigned FOLDED_W = FOLD_W + POLY_SHIFT;

  function automatic logic [FOLDED_W-1:0] times_low(logic [FOLD_W-1:0] high);
    logic [FOLDED_W-1:0] result;
    result = '0;
    for (int i = 0; i <= POLY_SHIFT; i++) begin
      if (POLY_LOW[i]) begin
        result = result ^ (FOLDED_W'(high) << i);
      end
    end
    return result;
  endfunction

  // Product bit m is the parity of a AND a window of b reversed, which synthesis maps to a
  // balanced XOR tree. An accumulated shift-and-add would give a chain 128 gates deep.
  function automatic block_t gf128_mul(block_t a, block_t b);
    logic [PRODUCT_W+BLOCK_W-2:0] reversed;
    logic [        PRODUCT_W-1:0] product;
    logic [         FOLDED_W-1:0] folded;
    reversed = '0;
    for (int i = 0; i < BLOCK_W; i++) begin
      reversed[PRODUCT_W-1-i] = b[i];
    end
    for (int m = 0; m < PRODUCT_W; m++) begin
      product[m] = ^(a & reversed[PRODUCT_W-1-m+:BLOCK_W]);
    end

    // two folds of the high half, the second for bits 128 to 133
    folded = FOLDED_W'(product[BLOCK_W-1:0]) ^ times_low(product[PRODUCT_W-1:BLOCK_W]);
    return folded[BLOCK_W-1:0] ^ BLOCK_W'(times_low(FOLD_W'(folded[FOLDED_W-1:BLOCK_W])));
  endfunction

  block_t hash_key_r;

  always_ff @(posedge i_clk) begin
    if (i_key_write) begin
      hash_key_r <= gcm_bit_order(i_key);
    end
  end

  // input register
  logic   in_valid_r;
  logic   in_first_r;
  logic   in_last_r;
  block_t in_block_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_first_r <= 1'b0;
      in_last_r  <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
      in_first_r <= i_first;
      in_last_r  <= i_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_block_r <= gcm_bit_order(i_block);
    end
  end

  // accumulator, one multiply per cycle
  block_t hash_r;
  block_t hash_nxt;
  logic   done_r;

  assign hash_nxt = gf128_mul(in_first_r ? in_block_r : hash_r ^ in_block_r, hash_key_r);

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      hash_r <= hash_nxt;
    end
  end

  // held until the next message starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else if (in_valid_r) begin
      done_r <= in_last_r;
    end
  end

  assign o_valid = done_r;
  assign o_hash  = gcm_bit_order(hash_r);

`ifndef SYNTHESIS
  a_first_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !(i_first && i_last))
  else $error("wdw_spill_ghash: block marked both first and last");

  a_key_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_key_write |-> !i_valid && !in_valid_r)
  else $error("wdw_spill_ghash: hash key written during a message");

  a_hash_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_valid && !in_valid_r |=> o_valid && $stable(
      o_hash
  ))
  else $error("wdw_spill_ghash: result changed without a new block");
`endif

endmodule
