module wdw_spill_gcm
  import wdw_spill_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_key_valid,
    input  logic [KEY_W-1:0] i_key,
    output logic             o_key_ready,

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
    output block_t o_tag
);


  logic                    key_ready;
  logic                    round_key_write;
  logic      [ROUND_W-1:0] round_key_index;
  block_t                  round_key;
  logic                    hash_request;
  logic                    hash_ready;
  logic                    hash_done;

  logic                    aes_advance;
  logic                    aes_in_valid;
  aes_kind_e               aes_in_kind;
  block_t                  aes_in_block;
  logic                    aes_valid;
  aes_kind_e               aes_kind;
  block_t                  aes_block;

  logic                    ghash_valid;
  logic                    ghash_first;
  logic                    ghash_last;
  block_t                  ghash_block;
  logic                    ghash_done;
  block_t                  ghash_hash;

  wdw_spill_keyexp u_keyexp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_key_valid      (i_key_valid),
      .i_key            (i_key),
      .o_round_key_write(round_key_write),
      .o_round_key_index(round_key_index),
      .o_round_key      (round_key),
      .o_hash_valid     (hash_request),
      .i_hash_ready     (hash_ready),
      .i_hash_done      (hash_done),
      .o_ready          (key_ready)
  );

  wdw_spill_aes u_aes (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_key_write(round_key_write),
      .i_key_round(round_key_index),
      .i_key      (round_key),
      .i_advance  (aes_advance),
      .i_valid    (aes_in_valid),
      .i_kind     (aes_in_kind),
      .i_block    (aes_in_block),
      .o_valid    (aes_valid),
      .o_kind     (aes_kind),
      .o_block    (aes_block)
  );

  wdw_spill_ghash u_ghash (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_key_write(hash_done),
      .i_key      (aes_block),
      .i_valid    (ghash_valid),
      .i_first    (ghash_first),
      .i_last     (ghash_last),
      .i_block    (ghash_block),
      .o_valid    (ghash_done),
      .o_hash     (ghash_hash)
  );

  wdw_spill_gcm_mode u_mode (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_key_done     (key_ready),
      .i_hash_valid   (hash_request),
      .o_hash_ready   (hash_ready),
      .o_hash_done    (hash_done),
      .o_key_ready    (o_key_ready),
      .i_start_valid  (i_start_valid),
      .o_start_ready  (o_start_ready),
      .i_start_iv     (i_start_iv),
      .i_start_aad    (i_start_aad),
      .i_start_decrypt(i_start_decrypt),
      .i_start_blocks (i_start_blocks),
      .i_in_valid     (i_in_valid),
      .o_in_ready     (o_in_ready),
      .i_in_data      (i_in_data),
      .o_out_valid    (o_out_valid),
      .i_out_ready    (i_out_ready),
      .o_out_data     (o_out_data),
      .o_tag_valid    (o_tag_valid),
      .i_tag_ready    (i_tag_ready),
      .o_tag          (o_tag),
      .o_aes_advance  (aes_advance),
      .o_aes_valid    (aes_in_valid),
      .o_aes_kind     (aes_in_kind),
      .o_aes_block    (aes_in_block),
      .i_aes_valid    (aes_valid),
      .i_aes_kind     (aes_kind),
      .i_aes_block    (aes_block),
      .o_ghash_valid  (ghash_valid),
      .o_ghash_first  (ghash_first),
      .o_ghash_last   (ghash_last),
      .o_ghash_block  (ghash_block),
      .i_ghash_done   (ghash_done),
      .i_ghash_hash   (ghash_hash)
  );

endmodule
