`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer WAIT_CYCLES = 16;

  reg i_clk = 1'b0;
  wire i_rst_n;

  reg i_key_write = 1'b0;
  reg [127:0] i_key = 128'd0;
  reg i_valid = 1'b0;
  reg i_first = 1'b0;
  reg i_last = 1'b0;
  reg [127:0] i_block = 128'd0;

  wire o_valid;
  wire [127:0] o_hash;

  // every input idle and known, every flop starting as X
  wdw_spill_ghash dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_key_write(i_key_write),
      .i_key      (i_key),
      .i_valid    (i_valid),
      .i_first    (i_first),
      .i_last     (i_last),
      .i_block    (i_block),
      .o_valid    (o_valid),
      .o_hash     (o_hash)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  gate_reset_check #(
      .UNIT      ("spill_ghash"),
      .QUIET_NAME("valid"),
      .QUIET_W   (1),
      .CONTROL_W (1)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  (o_valid),
      .i_control(o_valid)
  );

  // byte k of the standard's hex string goes to bits 8k+7:8k
  function [127:0] block_of(input [127:0] text);
    integer k;
    for (k = 0; k < 16; k = k + 1) block_of[8*k+:8] = text[120-8*k+:8];
  endfunction

  // test case 2 of the GCM specification (The Galois/Counter Mode of Operation, Appendix B):
  // H, the one ciphertext block, len(A) || len(C) and GHASH(H, A, C)
  reg [127:0] hash_key;
  reg [127:0] ciphertext;
  reg [127:0] lengths;
  reg [127:0] expected;

  initial begin
    hash_key = block_of(128'h66e94bd4ef8a2c3b884cfa59ca342b2e);
    ciphertext = block_of(128'h0388dace60b6a392f328c2b971b2fe78);
    lengths = block_of(128'h00000000000000000000000000000080);
    expected = block_of(128'hf38cbb1ad69223dcc3457ae5b6b0f885);
  end

  integer cycles;

  // The reset checker ends the run 64 cycles after reset, so this check is bounded to end, or
  // stop the run, well before that.
  initial begin
    @(posedge i_rst_n);

    // idle first, so the reset check sees the accumulator as reset left it
    repeat (8) @(negedge i_clk);

    i_key_write <= 1'b1;
    i_key <= hash_key;
    @(negedge i_clk);
    i_key_write <= 1'b0;
    i_key <= 128'd0;

    // the length block closes the message
    i_valid <= 1'b1;
    i_first <= 1'b1;
    i_block <= ciphertext;
    @(negedge i_clk);
    i_first <= 1'b0;
    i_last  <= 1'b1;
    i_block <= lengths;
    @(negedge i_clk);
    i_valid <= 1'b0;
    i_last  <= 1'b0;
    i_block <= 128'd0;

    cycles = 1;
    while (o_valid !== 1'b1 && cycles < WAIT_CYCLES) begin
      @(negedge i_clk);
      cycles = cycles + 1;
    end

    if (o_valid !== 1'b1) begin
      $display("FAIL gate spill_ghash: no o_valid within %0d cycles of the last block",
               WAIT_CYCLES);
      $fatal(1);
    end
    if (o_hash !== expected) begin
      $display("FAIL gate spill_ghash: hash %h, expected %h", block_of(o_hash), block_of(expected));
      $fatal(1);
    end
    $display("spill_ghash: GHASH of GCM test case 2 matches in cycle %0d", cycles);
  end

endmodule
