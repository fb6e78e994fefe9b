`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer ROUND_KEYS = 15;
  localparam integer WAIT_CYCLES = 24;

  reg i_clk = 1'b0;
  wire i_rst_n;

  reg i_key_valid = 1'b0;
  reg [255:0] i_key = 256'd0;
  reg i_hash_ready = 1'b0;
  reg i_hash_done = 1'b0;

  wire o_round_key_write;
  wire [3:0] o_round_key_index;
  wire [127:0] o_round_key;
  wire o_hash_valid;
  wire o_ready;

  wire [2:0] quiet = {o_round_key_write, o_hash_valid, o_ready};
  wire [6:0] control = {o_round_key_write, o_round_key_index, o_hash_valid, o_ready};

  // every input idle and known, every flop starting as X
  wdw_spill_keyexp dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_key_valid      (i_key_valid),
      .i_key            (i_key),
      .o_round_key_write(o_round_key_write),
      .o_round_key_index(o_round_key_index),
      .o_round_key      (o_round_key),
      .o_hash_valid     (o_hash_valid),
      .i_hash_ready     (i_hash_ready),
      .i_hash_done      (i_hash_done),
      .o_ready          (o_ready)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  gate_reset_check #(
      .UNIT      ("spill_keyexp"),
      .QUIET_NAME("valid"),
      .QUIET_W   (3),
      .CONTROL_W (7)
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

  // FIPS 197 Appendix C.3 (AES-256): round[r].k_sch for rounds 0 to 14
  reg [127:0] round_key[0:ROUND_KEYS-1];

  initial begin
    round_key[0]  = block_of(128'h000102030405060708090a0b0c0d0e0f);
    round_key[1]  = block_of(128'h101112131415161718191a1b1c1d1e1f);
    round_key[2]  = block_of(128'ha573c29fa176c498a97fce93a572c09c);
    round_key[3]  = block_of(128'h1651a8cd0244beda1a5da4c10640bade);
    round_key[4]  = block_of(128'hae87dff00ff11b68a68ed5fb03fc1567);
    round_key[5]  = block_of(128'h6de1f1486fa54f9275f8eb5373b8518d);
    round_key[6]  = block_of(128'hc656827fc9a799176f294cec6cd5598b);
    round_key[7]  = block_of(128'h3de23a75524775e727bf9eb45407cf39);
    round_key[8]  = block_of(128'h0bdc905fc27b0948ad5245a4c1871c2f);
    round_key[9]  = block_of(128'h45f5a66017b2d387300d4d33640a820a);
    round_key[10] = block_of(128'h7ccff71cbeb4fe5413e6bbf0d261a7df);
    round_key[11] = block_of(128'hf01afafee7a82979d7a5644ab3afe640);
    round_key[12] = block_of(128'h2541fe719bf500258813bbd55a721c0a);
    round_key[13] = block_of(128'h4e5a6699a9f24fe07e572baacdf8cdea);
    round_key[14] = block_of(128'h24fc79ccbf0979e9371ac23c6d68de36);
  end

  task fail(input [8*64-1:0] what);
    begin
      $display("FAIL gate spill_keyexp: %0s", what);
      $fatal(1);
    end
  endtask

  integer written;
  integer cycles;

  // The reset checker ends the run 64 cycles after reset, so this check is bounded to end, or
  // stop the run, well before that.
  initial begin
    @(posedge i_rst_n);
    repeat (4) @(negedge i_clk);

    i_key_valid <= 1'b1;
    i_key <= {
      block_of(128'h101112131415161718191a1b1c1d1e1f),
      block_of(128'h000102030405060708090a0b0c0d0e0f)
    };
    @(negedge i_clk);
    i_key_valid <= 1'b0;
    i_key <= 256'd0;

    // one round key a cycle, in order
    written = 0;
    cycles  = 0;
    while (!o_hash_valid && cycles < WAIT_CYCLES) begin
      if (o_round_key_write === 1'b1) begin
        if (o_round_key_index !== written || o_round_key !== round_key[written]) begin
          $display("round key %0d: %h, expected %0d: %h", o_round_key_index, block_of(o_round_key),
                   written, block_of(round_key[written]));
          fail("round key");
        end
        written = written + 1;
      end
      @(negedge i_clk);
      cycles = cycles + 1;
    end
    if (written != ROUND_KEYS || o_hash_valid !== 1'b1) fail("round keys or hash key request");

    // hash key request held, then taken and answered
    repeat (2) @(negedge i_clk);
    if (o_hash_valid !== 1'b1 || o_ready !== 1'b0) fail("hash key request dropped");
    i_hash_ready <= 1'b1;
    @(negedge i_clk);
    i_hash_ready <= 1'b0;
    if (o_hash_valid !== 1'b0) fail("hash key request after it was taken");
    i_hash_done <= 1'b1;
    @(negedge i_clk);
    i_hash_done <= 1'b0;
    if (o_ready !== 1'b1 || o_round_key_write !== 1'b0) fail("ready after the hash key");

    $display("spill_keyexp: FIPS 197 C.3 round keys 0 to 14 match, hash key handshake done");
  end

endmodule
