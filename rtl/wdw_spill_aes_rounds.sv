module wdw_spill_aes_rounds
  import wdw_spill_pkg::*;
#(
    parameter int unsigned FIRST_ROUND = 1,
    parameter int unsigned LAST_ROUND  = AES_ROUNDS / 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_key_write,
    input logic   [ROUND_W-1:0] i_key_round,
    input block_t               i_key,

    input  logic      i_advance,
    input  logic      i_valid,
    input  aes_kind_e i_kind,
    input  block_t    i_state,
    output logic      o_valid,
    output aes_kind_e o_kind,
    output block_t    o_state
);

  localparam int unsigned BLOCK_BYTES = BLOCK_W / BYTE_W;
  localparam int unsigned COLUMNS = 4;

  function automatic block_t sub_bytes(block_t state);
    block_t result;
    for (int i = 0; i < BLOCK_BYTES; i++) begin
      result[i*BYTE_W+:BYTE_W] = sbox(state[i*BYTE_W+:BYTE_W]);
    end
    return result;
  endfunction

  // byte 4c + r is row r of column c, and row r moves r columns to the left
  function automatic block_t shift_rows(block_t state);
    block_t result;
    for (int c = 0; c < COLUMNS; c++) begin
      for (int r = 0; r < 4; r++) begin
        result[(4*c+r)*BYTE_W+:BYTE_W] = state[(4*((c+r)%COLUMNS)+r)*BYTE_W+:BYTE_W];
      end
    end
    return result;
  endfunction

  function automatic logic [7:0] xtime(logic [7:0] x);
    return {x[6:0], 1'b0} ^ (x[7] ? 8'h1b : 8'h00);
  endfunction

  function automatic block_t mix_columns(block_t state);
    block_t       result;
    logic   [7:0] s      [4];
    logic   [7:0] sum;
    for (int c = 0; c < COLUMNS; c++) begin
      for (int r = 0; r < 4; r++) begin
        s[r] = state[(4*c+r)*BYTE_W+:BYTE_W];
      end
      sum = s[0] ^ s[1] ^ s[2] ^ s[3];
      for (int r = 0; r < 4; r++) begin
        result[(4*c+r)*BYTE_W+:BYTE_W] = s[r] ^ sum ^ xtime(s[r] ^ s[(r+1)%4]);
      end
    end
    return result;
  endfunction

  // the first round also adds round key 0
  localparam int unsigned FIRST_KEY = (FIRST_ROUND == 1) ? 0 : FIRST_ROUND;

  block_t [LAST_ROUND:FIRST_KEY] round_key_r;

  for (genvar round = FIRST_KEY; round <= LAST_ROUND; round++) begin : g_key
    always_ff @(posedge i_clk) begin
      if (i_key_write && i_key_round == ROUND_W'(round)) begin
        round_key_r[round] <= i_key;
      end
    end
  end

  // round stages
  logic      [LAST_ROUND:FIRST_ROUND] valid_r;
  aes_kind_e [LAST_ROUND:FIRST_ROUND] kind_r;
  block_t    [LAST_ROUND:FIRST_ROUND] state_r;
  block_t    [LAST_ROUND:FIRST_ROUND] state_nxt;

  for (genvar round = FIRST_ROUND; round <= LAST_ROUND; round++) begin : g_round
    logic      valid_in;
    aes_kind_e kind_in;
    block_t    round_in;
    block_t    shifted;

    if (round == FIRST_ROUND) begin : g_entry
      assign valid_in = i_valid;
      assign kind_in  = i_kind;
    end else begin : g_chain
      assign valid_in = valid_r[round-1];
      assign kind_in  = kind_r[round-1];
    end

    if (round == 1) begin : g_whiten
      assign round_in = i_state ^ round_key_r[0];
    end else if (round == FIRST_ROUND) begin : g_input
      assign round_in = i_state;
    end else begin : g_inner
      assign round_in = state_r[round-1];
    end

    assign shifted = shift_rows(sub_bytes(round_in));

    if (round == AES_ROUNDS) begin : g_last
      assign state_nxt[round] = shifted ^ round_key_r[round];
    end else begin : g_mix
      assign state_nxt[round] = mix_columns(shifted) ^ round_key_r[round];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[round] <= 1'b0;
        kind_r[round]  <= AES_KEYSTREAM;
      end else if (i_advance) begin
        valid_r[round] <= valid_in;
        kind_r[round]  <= kind_in;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        state_r[round] <= state_nxt[round];
      end
    end
  end

  assign o_valid = valid_r[LAST_ROUND];
  assign o_kind  = kind_r[LAST_ROUND];
  assign o_state = state_r[LAST_ROUND];

`ifndef SYNTHESIS
  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_advance |=> o_valid && $stable(
      o_kind
  ) && $stable(
      o_state
  ))
  else $error("wdw_spill_aes_rounds: output changed while stalled");

  a_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_advance |-> i_kind inside {AES_KEYSTREAM, AES_TAG_MASK, AES_HASH_KEY})
  else $error("wdw_spill_aes_rounds: block of unknown kind");
`endif

endmodule
