module wdw_spill_keyexp
  import wdw_spill_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_key_valid,
    input logic [KEY_W-1:0] i_key,

    output logic                 o_round_key_write,
    output logic   [ROUND_W-1:0] o_round_key_index,
    output block_t               o_round_key,

    output logic o_hash_valid,
    input  logic i_hash_ready,
    input  logic i_hash_done,
    output logic o_ready
);

  localparam int unsigned WORDS = BLOCK_W / WORD_W;
  localparam logic [ROUND_W-1:0] LAST_ROUND = ROUND_W'(AES_ROUNDS);

  key_state_e               state_r;
  key_state_e               state_nxt;
  logic       [ROUND_W-1:0] round_r;

  // last eight words of the schedule, older half first
  block_t                   older_r;
  block_t                   newer_r;
  block_t                   next_words;

  // next four words, from RotWord, SubWord and Rcon for an even round key and SubWord alone for
  // an odd one
  always_comb begin
    logic [WORD_W-1:0] last;
    logic [WORD_W-1:0] word;
    logic [BYTE_W-1:0] rcon;

    last = newer_r[BLOCK_W-1-:WORD_W];
    rcon = BYTE_W'(1) << (round_r[ROUND_W-1:1] - 1'b1);
    if (round_r[0]) begin
      word = sub_word(last);
    end else begin
      word = sub_word({last[BYTE_W-1:0], last[WORD_W-1:BYTE_W]}) ^ WORD_W'(rcon);
    end

    for (int i = 0; i < WORDS; i++) begin
      word = word ^ older_r[i*WORD_W+:WORD_W];
      next_words[i*WORD_W+:WORD_W] = word;
    end
  end

  // round keys 0 and 1 are the key itself
  assign o_round_key_write = (state_r == KEY_EXPAND);
  assign o_round_key_index = round_r;
  assign o_round_key = (round_r == '0) ? older_r : (round_r == ROUND_W'(1)) ? newer_r : next_words;

  always_ff @(posedge i_clk) begin
    if (i_key_valid) begin
      older_r <= i_key[BLOCK_W-1:0];
      newer_r <= i_key[KEY_W-1:BLOCK_W];
    end else if (state_r == KEY_EXPAND && round_r > ROUND_W'(1)) begin
      older_r <= newer_r;
      newer_r <= next_words;
    end
  end

  // The hash key is E_K(0), taken through the cipher pipeline once every round key is written. A
  // new key can arrive while the zero block of the old one is in flight. That block leaves the
  // 14 stages before the 15 round keys of the new key are written, so its result lands in GHASH
  // before the new hash key overwrites it and is not taken as done.
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      KEY_EXPAND: begin
        if (round_r == LAST_ROUND) begin
          state_nxt = KEY_HASH_ISSUE;
        end
      end
      KEY_HASH_ISSUE: begin
        if (i_hash_ready) begin
          state_nxt = KEY_HASH_WAIT;
        end
      end
      KEY_HASH_WAIT: begin
        if (i_hash_done) begin
          state_nxt = KEY_READY;
        end
      end
      default: ;
    endcase
    if (i_key_valid) begin
      state_nxt = KEY_EXPAND;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= KEY_NONE;
      round_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (i_key_valid) begin
        round_r <= '0;
      end else if (state_r == KEY_EXPAND) begin
        round_r <= round_r + 1'b1;
      end
    end
  end

  assign o_hash_valid = (state_r == KEY_HASH_ISSUE);
  assign o_ready = (state_r == KEY_READY);

`ifndef SYNTHESIS
  a_round_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == KEY_EXPAND |-> round_r <= LAST_ROUND)
  else $error("wdw_spill_keyexp: round %0d past the last round key", round_r);

  a_hash_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hash_valid && !i_hash_ready && !i_key_valid |=> o_hash_valid)
  else $error("wdw_spill_keyexp: hash key request dropped");

  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {KEY_NONE, KEY_EXPAND, KEY_HASH_ISSUE, KEY_HASH_WAIT, KEY_READY})
  else $error("wdw_spill_keyexp: unknown state");
`endif

endmodule
