module wdw_spill_aes
  import wdw_spill_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_key_write,
    input logic   [ROUND_W-1:0] i_key_round,
    input block_t               i_key,

    input  logic      i_advance,
    input  logic      i_valid,
    input  aes_kind_e i_kind,
    input  block_t    i_block,
    output logic      o_valid,
    output aes_kind_e o_kind,
    output block_t    o_block
);

  // The 14 rounds map to about 68,500 cells, more than one layout run takes, so they are built
  // as two halves and a layout takes one half.
  localparam int unsigned HALF = AES_ROUNDS / 2;

  logic      middle_valid;
  aes_kind_e middle_kind;
  block_t    middle_state;

  wdw_spill_aes_rounds #(
      .FIRST_ROUND(1),
      .LAST_ROUND (HALF)
  ) u_front (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_key_write(i_key_write),
      .i_key_round(i_key_round),
      .i_key      (i_key),
      .i_advance  (i_advance),
      .i_valid    (i_valid),
      .i_kind     (i_kind),
      .i_state    (i_block),
      .o_valid    (middle_valid),
      .o_kind     (middle_kind),
      .o_state    (middle_state)
  );

  wdw_spill_aes_rounds #(
      .FIRST_ROUND(HALF + 1),
      .LAST_ROUND (AES_ROUNDS)
  ) u_back (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_key_write(i_key_write),
      .i_key_round(i_key_round),
      .i_key      (i_key),
      .i_advance  (i_advance),
      .i_valid    (middle_valid),
      .i_kind     (middle_kind),
      .i_state    (middle_state),
      .o_valid    (o_valid),
      .o_kind     (o_kind),
      .o_state    (o_block)
  );

`ifndef SYNTHESIS
  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_advance |=> o_valid && $stable(
      o_kind
  ) && $stable(
      o_block
  ))
  else $error("wdw_spill_aes: output changed while stalled");

  a_key_round :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_key_write |-> i_key_round < ROUND_W'(ROUND_KEYS))
  else $error("wdw_spill_aes: round key %0d written", i_key_round);
`endif

endmodule
