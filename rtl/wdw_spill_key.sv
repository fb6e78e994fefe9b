module wdw_spill_key
  import wdw_spill_pkg::KEY_W;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_scrubbing,
    input  logic        i_ent_valid,
    input  logic [63:0] i_ent_data,
    output logic        o_ent_ready,
    output logic        o_ent_owned,

    output logic             o_key_valid,
    output logic [KEY_W-1:0] o_key,
    input  logic             i_key_ready,
    output logic             o_key_ready,

    input  logic        i_spill_start,
    output logic [63:0] o_counter
);

  localparam int unsigned KEY_WORDS = 4;
  localparam int unsigned WORD_BYTES = 8;

  logic                               scrub_seen_r;
  logic                               owned_r;
  logic [        KEY_WORDS-1:0][63:0] word_r;
  logic [$clog2(KEY_WORDS)-1:0]       taken_r;
  logic                               expanding_r;
  logic                               key_ready_r;
  logic [                 63:0]       counter_r;
  logic                               word_take;
  logic                               last_word;

  // the port is held until the scrub has been seen to end
  assign o_ent_ready = i_rst_n && owned_r && scrub_seen_r && !i_scrubbing;
  assign o_ent_owned = !i_rst_n || owned_r;
  assign word_take   = i_ent_valid && o_ent_ready;
  assign last_word   = word_take && taken_r == 2'(KEY_WORDS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_seen_r <= 1'b0;
      owned_r      <= 1'b1;
      taken_r      <= '0;
      o_key_valid  <= 1'b0;
      expanding_r  <= 1'b0;
      key_ready_r  <= 1'b0;
    end else begin
      if (i_scrubbing) scrub_seen_r <= 1'b1;
      if (word_take) taken_r <= taken_r + 1'b1;
      if (last_word) owned_r <= 1'b0;
      o_key_valid <= last_word;
      if (o_key_valid) expanding_r <= 1'b1;
      else if (expanding_r && i_key_ready) expanding_r <= 1'b0;
      if (expanding_r && i_key_ready) key_ready_r <= 1'b1;
    end
  end

  // The words are wiped once the round keys exist, so the key is held nowhere else.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= '0;
    end else if (word_take) begin
      word_r[taken_r] <= i_ent_data;
    end else if (expanding_r && i_key_ready) begin
      word_r <= '0;
    end
  end

  // key byte 8i + j is byte 7 - j of word i
  always_comb begin
    for (int i = 0; i < KEY_WORDS; i++) begin
      for (int j = 0; j < WORD_BYTES; j++) begin
        o_key[(WORD_BYTES*i+j)*8+:8] = word_r[i][(WORD_BYTES-1-j)*8+:8];
      end
    end
  end

  assign o_key_ready = key_ready_r;

  // spill counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_key_valid) begin
      counter_r <= '0;
    end else if (i_spill_start) begin
      counter_r <= counter_r + 1'b1;
    end
  end

  assign o_counter = counter_r;

`ifndef SYNTHESIS
  a_one_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_key_valid |-> !key_ready_r && !expanding_r)
  else $error("wdw_spill_key: second key drawn after reset");

  a_start_after_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_spill_start |-> key_ready_r)
  else $error("wdw_spill_key: spill started before the key was ready");
`endif

endmodule
