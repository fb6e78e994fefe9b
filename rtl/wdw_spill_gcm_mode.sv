module wdw_spill_gcm_mode
  import wdw_spill_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // key expansion
    input  logic i_key_done,
    input  logic i_hash_valid,
    output logic o_hash_ready,
    output logic o_hash_done,
    output logic o_key_ready,

    input  logic                      i_start_valid,
    output logic                      o_start_ready,
    input  logic   [        IV_W-1:0] i_start_iv,
    input  block_t                    i_start_aad,
    input  logic                      i_start_decrypt,
    input  logic   [MSG_BLOCKS_W-1:0] i_start_blocks,

    input  logic   i_in_valid,
    output logic   o_in_ready,
    input  block_t i_in_data,

    output logic   o_out_valid,
    input  logic   i_out_ready,
    output block_t o_out_data,

    output logic   o_tag_valid,
    input  logic   i_tag_ready,
    output block_t o_tag,

    // cipher pipeline
    output logic      o_aes_advance,
    output logic      o_aes_valid,
    output aes_kind_e o_aes_kind,
    output block_t    o_aes_block,
    input  logic      i_aes_valid,
    input  aes_kind_e i_aes_kind,
    input  block_t    i_aes_block,

    // GHASH
    output logic   o_ghash_valid,
    output logic   o_ghash_first,
    output logic   o_ghash_last,
    output block_t o_ghash_block,
    input  logic   i_ghash_done,
    input  block_t i_ghash_hash
);

  // the counter runs from 2 to the block count + 1, at most 65,536
  localparam int unsigned COUNT_W = MSG_BLOCKS_W + 1;
  localparam int unsigned LENGTH_W = 64;
  localparam logic [LENGTH_W-1:0] AAD_BITS = LENGTH_W'(BLOCK_W);
  localparam int unsigned BLOCK_BITS_SHIFT = $clog2(BLOCK_W);

  // GCM numbers are big-endian in the block, byte 0 first
  function automatic logic [WORD_W-1:0] big_endian_word(logic [WORD_W-1:0] value);
    logic [WORD_W-1:0] result;
    for (int i = 0; i < WORD_W / BYTE_W; i++) begin
      result[i*BYTE_W+:BYTE_W] = value[(WORD_W/BYTE_W-1-i)*BYTE_W+:BYTE_W];
    end
    return result;
  endfunction

  function automatic logic [LENGTH_W-1:0] big_endian_length(logic [LENGTH_W-1:0] value);
    logic [LENGTH_W-1:0] result;
    for (int i = 0; i < LENGTH_W / BYTE_W; i++) begin
      result[i*BYTE_W+:BYTE_W] = value[(LENGTH_W/BYTE_W-1-i)*BYTE_W+:BYTE_W];
    end
    return result;
  endfunction

  // key expansion
  logic                         key_ready;
  logic                         hash_request;
  logic                         hash_issue;
  logic                         hash_done;

  // cipher pipeline
  logic                         aes_advance;
  logic                         aes_in_valid;
  aes_kind_e                    aes_in_kind;
  block_t                       aes_in_block;
  logic                         aes_valid;
  aes_kind_e                    aes_kind;
  block_t                       aes_block;

  // GHASH
  logic                         ghash_valid;
  logic                         ghash_first;
  logic                         ghash_last;
  block_t                       ghash_block;
  logic                         ghash_done;
  block_t                       ghash_hash;

  // message state
  logic                         msg_active_r;
  logic                         decrypt_r;
  logic      [        IV_W-1:0] iv_r;
  logic      [MSG_BLOCKS_W-1:0] blocks_r;
  logic      [     COUNT_W-1:0] counter_r;
  logic      [     COUNT_W-1:0] issue_left_r;
  logic      [MSG_BLOCKS_W-1:0] in_left_r;
  logic                         length_pending_r;
  logic                         start_fire;

  // output register and skid entry
  logic                         out_valid_r;
  block_t                       out_data_r;
  logic                         skid_valid_r;
  block_t                       skid_data_r;
  logic                         in_fire;
  logic                         out_fire;
  block_t                       in_result;

  // tag
  logic                         tag_full_r;
  block_t                       tag_r;
  logic                         tag_capture;
  logic                         tag_fire;

  assign start_fire = i_start_valid && o_start_ready;
  assign in_fire = i_in_valid && o_in_ready;
  assign out_fire = o_out_valid && i_out_ready;
  assign tag_fire = o_tag_valid && i_tag_ready;

  // Counter blocks 2 to n + 1 enter the pipeline, then J0 for the tag. The zero block of a hash
  // key waits for the end of a message if the key is taken during one.
  logic              issue_message;
  logic              issue_j0;
  logic [WORD_W-1:0] counter_word;

  assign issue_message = msg_active_r && (issue_left_r != '0);
  assign issue_j0 = (issue_left_r == COUNT_W'(1));
  assign hash_issue = hash_request && !msg_active_r;
  assign counter_word = issue_j0 ? WORD_W'(1) : WORD_W'(counter_r);

  assign aes_in_valid = issue_message || hash_issue;

  always_comb begin
    if (issue_message) begin
      aes_in_kind  = issue_j0 ? AES_TAG_MASK : AES_KEYSTREAM;
      aes_in_block = {big_endian_word(counter_word), iv_r};
    end else begin
      aes_in_kind  = AES_HASH_KEY;
      aes_in_block = '0;
    end
  end

  // the pipeline moves whenever its last stage is empty or taken
  assign hash_done   = aes_valid && (aes_kind == AES_HASH_KEY);
  assign tag_capture = aes_valid && (aes_kind == AES_TAG_MASK) && ghash_done && !tag_full_r;
  assign aes_advance = !aes_valid || in_fire || hash_done || tag_capture;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_active_r     <= 1'b0;
      decrypt_r        <= 1'b0;
      blocks_r         <= '0;
      counter_r        <= '0;
      issue_left_r     <= '0;
      in_left_r        <= '0;
      length_pending_r <= 1'b0;
    end else begin
      if (start_fire) begin
        msg_active_r <= 1'b1;
        decrypt_r    <= i_start_decrypt;
        blocks_r     <= i_start_blocks;
        counter_r    <= COUNT_W'(2);
        issue_left_r <= COUNT_W'(i_start_blocks) + 1'b1;
        in_left_r    <= i_start_blocks;
      end else if (tag_fire) begin
        msg_active_r <= 1'b0;
      end

      if (issue_message && aes_advance) begin
        counter_r    <= counter_r + 1'b1;
        issue_left_r <= issue_left_r - 1'b1;
      end

      if (in_fire) begin
        in_left_r <= in_left_r - 1'b1;
      end

      length_pending_r <= start_fire ? (i_start_blocks == '0) :
          (in_fire && in_left_r == MSG_BLOCKS_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_fire) begin
      iv_r <= i_start_iv;
    end
  end

  // data path
  assign o_in_ready = i_rst_n && aes_valid && (aes_kind == AES_KEYSTREAM) && !skid_valid_r;
  assign in_result  = i_in_data ^ aes_block;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      out_valid_r  <= in_fire || skid_valid_r || (out_valid_r && !out_fire);
      skid_valid_r <= (in_fire && out_valid_r && !out_fire) || (skid_valid_r && !out_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_fire && skid_valid_r) begin
      out_data_r <= skid_data_r;
    end else if (in_fire && (!out_valid_r || out_fire)) begin
      out_data_r <= in_result;
    end
    if (in_fire && out_valid_r && !out_fire) begin
      skid_data_r <= in_result;
    end
  end

  assign o_out_valid = i_rst_n && out_valid_r;
  assign o_out_data  = out_data_r;

  // GHASH over the AAD, the ciphertext and the length block
  logic [LENGTH_W-1:0] data_bits;

  assign data_bits   = LENGTH_W'(blocks_r) << BLOCK_BITS_SHIFT;
  assign ghash_valid = start_fire || in_fire || length_pending_r;
  assign ghash_first = start_fire;
  assign ghash_last  = length_pending_r;

  always_comb begin
    if (start_fire) begin
      ghash_block = i_start_aad;
    end else if (length_pending_r) begin
      ghash_block = {big_endian_length(data_bits), big_endian_length(AAD_BITS)};
    end else begin
      ghash_block = decrypt_r ? i_in_data : in_result;
    end
  end

  // tag, given once the last output block has left
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_full_r <= 1'b0;
    end else if (tag_capture) begin
      tag_full_r <= 1'b1;
    end else if (tag_fire) begin
      tag_full_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_capture) begin
      tag_r <= ghash_hash ^ aes_block;
    end
  end

  assign o_tag_valid   = i_rst_n && tag_full_r && !out_valid_r;
  assign o_tag         = tag_r;

  assign o_key_ready   = i_rst_n && key_ready;
  assign o_start_ready = i_rst_n && key_ready && !msg_active_r;

  // key expansion and pipeline ports
  assign key_ready     = i_key_done;
  assign hash_request  = i_hash_valid;
  assign o_hash_ready  = hash_issue && aes_advance;
  assign o_hash_done   = hash_done;
  assign o_aes_advance = aes_advance;
  assign o_aes_valid   = aes_in_valid;
  assign o_aes_kind    = aes_in_kind;
  assign o_aes_block   = aes_in_block;
  assign aes_valid     = i_aes_valid;
  assign aes_kind      = i_aes_kind;
  assign aes_block     = i_aes_block;
  assign o_ghash_valid = ghash_valid;
  assign o_ghash_first = ghash_first;
  assign o_ghash_last  = ghash_last;
  assign o_ghash_block = ghash_block;
  assign ghash_done    = i_ghash_done;
  assign ghash_hash    = i_ghash_hash;

`ifndef SYNTHESIS
  // handshakes at the ports
  a_start_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && !o_start_ready |=> i_start_valid && $stable(
      {i_start_iv, i_start_aad, i_start_decrypt, i_start_blocks}
  ))
  else $error("wdw_spill_gcm_mode: start request changed while stalled");

  a_in_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_valid && !o_in_ready |=> i_in_valid && $stable(
      i_in_data
  ))
  else $error("wdw_spill_gcm_mode: input block changed while stalled");

  a_in_ready_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_in_ready && !i_in_valid |=> o_in_ready)
  else $error("wdw_spill_gcm_mode: input ready dropped without a transfer");

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out_data
  ))
  else $error("wdw_spill_gcm_mode: output block changed while stalled");

  a_tag_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tag_valid && !i_tag_ready |=> o_tag_valid && $stable(
      o_tag
  ))
  else $error("wdw_spill_gcm_mode: tag changed while stalled");

  a_tag_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag_valid |-> !o_out_valid && !skid_valid_r)
  else $error("wdw_spill_gcm_mode: tag offered before the last output block");

  // message bookkeeping
  a_in_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_fire |-> msg_active_r && in_left_r != '0)
  else $error("wdw_spill_gcm_mode: input block beyond the message length");

  a_mask_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aes_valid && aes_kind == AES_TAG_MASK |-> in_left_r == '0)
  else $error("wdw_spill_gcm_mode: J0 reached the end of the pipeline before the last data block");

  a_ghash_idle_at_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hash_done |-> !msg_active_r)
  else $error("wdw_spill_gcm_mode: hash key produced during a message");
`endif

endmodule
