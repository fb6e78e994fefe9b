`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer WAIT_CYCLES = 8;
  localparam [1:0] KEYSTREAM = 2'd0;
  localparam [1:0] TAG_MASK = 2'd1;

  reg i_clk = 1'b0;
  wire i_rst_n;

  reg i_key_done = 1'b0;
  reg i_start_valid = 1'b0;
  reg [127:0] i_start_aad = 128'd0;
  reg [15:0] i_start_blocks = 16'd0;
  reg i_in_valid = 1'b0;
  reg i_aes_valid = 1'b0;
  reg [1:0] i_aes_kind = 2'd0;
  reg [127:0] i_aes_block = 128'd0;
  reg i_ghash_done = 1'b0;
  reg [127:0] i_ghash_hash = 128'd0;

  wire o_hash_ready;
  wire o_hash_done;
  wire o_key_ready;
  wire o_start_ready;
  wire o_in_ready;
  wire o_out_valid;
  wire [127:0] o_out_data;
  wire o_tag_valid;
  wire [127:0] o_tag;
  wire o_aes_advance;
  wire o_aes_valid;
  wire [1:0] o_aes_kind;
  wire [127:0] o_aes_block;
  wire o_ghash_valid;
  wire o_ghash_first;
  wire o_ghash_last;
  wire [127:0] o_ghash_block;

  wire [8:0] quiet = {
    o_hash_ready,
    o_hash_done,
    o_key_ready,
    o_start_ready,
    o_in_ready,
    o_out_valid,
    o_tag_valid,
    o_aes_valid,
    o_ghash_valid
  };

  wire [13:0] control = {quiet, o_aes_advance, o_aes_kind, o_ghash_first, o_ghash_last};

  // every input idle and known, every flop starting as X
  wdw_spill_gcm_mode dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_key_done     (i_key_done),
      .i_hash_valid   (1'b0),
      .o_hash_ready   (o_hash_ready),
      .o_hash_done    (o_hash_done),
      .o_key_ready    (o_key_ready),
      .i_start_valid  (i_start_valid),
      .o_start_ready  (o_start_ready),
      .i_start_iv     (96'd0),
      .i_start_aad    (i_start_aad),
      .i_start_decrypt(1'b0),
      .i_start_blocks (i_start_blocks),
      .i_in_valid     (i_in_valid),
      .o_in_ready     (o_in_ready),
      .i_in_data      (128'd0),
      .o_out_valid    (o_out_valid),
      .i_out_ready    (1'b1),
      .o_out_data     (o_out_data),
      .o_tag_valid    (o_tag_valid),
      .i_tag_ready    (1'b1),
      .o_tag          (o_tag),
      .o_aes_advance  (o_aes_advance),
      .o_aes_valid    (o_aes_valid),
      .o_aes_kind     (o_aes_kind),
      .o_aes_block    (o_aes_block),
      .i_aes_valid    (i_aes_valid),
      .i_aes_kind     (i_aes_kind),
      .i_aes_block    (i_aes_block),
      .o_ghash_valid  (o_ghash_valid),
      .o_ghash_first  (o_ghash_first),
      .o_ghash_last   (o_ghash_last),
      .o_ghash_block  (o_ghash_block),
      .i_ghash_done   (i_ghash_done),
      .i_ghash_hash   (i_ghash_hash)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  gate_reset_check #(
      .UNIT      ("spill_gcm_mode"),
      .QUIET_NAME("valid or ready"),
      .QUIET_W   (9),
      .CONTROL_W (14)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  (quiet),
      .i_control(control)
  );

  // byte k of the standard's hex string goes to bits 8k+7:8k
  function [127:0] block_of(input [127:0] text);
    integer k;
    for (k = 0; k < 16; k = k + 1) block_of[8*k+:8] = text[120-8*k+:8];
  endfunction

  // The cipher and GHASH answer with the values of test case 2 of the GCM specification (The
  // Galois/Counter Mode of Operation, Appendix B): E(K, Y1), E(K, Y0) and GHASH(H, A, C). Its
  // plaintext is one zero block, so the ciphertext is E(K, Y1) and the tag is T.
  reg [127:0] keystream;
  reg [127:0] mask;
  reg [127:0] hash;
  reg [127:0] tag;

  initial begin
    keystream = block_of(128'h0388dace60b6a392f328c2b971b2fe78);
    mask = block_of(128'h58e2fccefa7e3061367f1d57a4e7455a);
    hash = block_of(128'hf38cbb1ad69223dcc3457ae5b6b0f885);
    tag = block_of(128'hab6e47d42cec13bdf53a67b21257bddf);
  end

  task fail(input [8*64-1:0] what);
    begin
      $display("FAIL gate spill_gcm_mode: %0s", what);
      $fatal(1);
    end
  endtask

  integer cycles;

  // The reset checker ends the run 64 cycles after reset, so this check is bounded to end, or
  // stop the run, well before that.
  initial begin
    @(posedge i_rst_n);
    repeat (4) @(negedge i_clk);
    if (o_start_ready !== 1'b0) fail("start taken before the key");
    i_key_done <= 1'b1;
    @(negedge i_clk);

    // a one-block message, whose AAD goes first to GHASH
    i_start_valid <= 1'b1;
    i_start_aad <= block_of(128'h000102030405060708090a0b0c0d0e0f);
    i_start_blocks <= 16'd1;
    #1;
    if (o_key_ready !== 1'b1 || o_start_ready !== 1'b1 || o_ghash_valid !== 1'b1 ||
        o_ghash_first !== 1'b1 || o_ghash_block !== i_start_aad) begin
      fail("start and AAD");
    end
    @(negedge i_clk);
    i_start_valid <= 1'b0;
    i_start_aad <= 128'd0;
    i_start_blocks <= 16'd0;

    // counter blocks Y1, then Y0 for the tag
    if (o_aes_valid !== 1'b1 || o_aes_kind !== KEYSTREAM || o_aes_block !== block_of(
            128'h00000000000000000000000000000002
        )) begin
      fail("counter block 2");
    end
    @(negedge i_clk);
    if (o_aes_valid !== 1'b1 || o_aes_kind !== TAG_MASK || o_aes_block !== block_of(
            128'h00000000000000000000000000000001
        )) begin
      fail("J0");
    end
    @(negedge i_clk);
    if (o_aes_valid !== 1'b0) fail("block issued past J0");

    // keystream and data, the ciphertext to GHASH
    i_aes_valid <= 1'b1;
    i_aes_kind  <= KEYSTREAM;
    i_aes_block <= keystream;
    i_in_valid  <= 1'b1;
    #1;
    if (o_in_ready !== 1'b1 || o_ghash_valid !== 1'b1 || o_ghash_block !== keystream) begin
      fail("data block");
    end
    @(negedge i_clk);
    i_in_valid  <= 1'b0;
    i_aes_kind  <= TAG_MASK;
    i_aes_block <= mask;
    if (o_out_valid !== 1'b1 || o_out_data !== keystream) fail("ciphertext");
    if (o_ghash_valid !== 1'b1 || o_ghash_last !== 1'b1 || o_ghash_block !== block_of(
            128'h00000000000000800000000000000080
        )) begin
      fail("length block");
    end

    // tag from the mask and the hash
    i_ghash_done <= 1'b1;
    i_ghash_hash <= hash;
    cycles = 0;
    while (o_tag_valid !== 1'b1 && cycles < WAIT_CYCLES) begin
      @(negedge i_clk);
      i_aes_valid  <= 1'b0;
      i_ghash_done <= 1'b0;
      cycles = cycles + 1;
    end
    if (o_tag_valid !== 1'b1 || o_tag !== tag) begin
      $display("tag %h, expected %h", block_of(o_tag), block_of(tag));
      fail("tag");
    end
    @(negedge i_clk);
    if (o_tag_valid !== 1'b0 || o_start_ready !== 1'b1) fail("message not closed");

    $display("spill_gcm_mode: GCM test case 2 ciphertext, length block and tag match");
  end

endmodule
