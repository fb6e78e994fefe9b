`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer FIRST_ROUND = 8;
  localparam integer LAST_ROUND = 14;
  localparam integer WAIT_CYCLES = 16;
  localparam [1:0] TAG_MASK = 2'd1;

  reg i_clk = 1'b0;
  wire i_rst_n;

  reg i_key_write = 1'b0;
  reg [3:0] i_key_round = 4'd0;
  reg [127:0] i_key = 128'd0;
  reg i_valid = 1'b0;
  reg [1:0] i_kind = 2'd0;
  reg [127:0] i_state = 128'd0;

  wire o_valid;
  wire [1:0] o_kind;
  wire [127:0] o_state;

  wire [2:0] control = {o_valid, o_kind};

  // every input idle and known, every flop starting as X
  wdw_spill_aes_rounds dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_key_write(i_key_write),
      .i_key_round(i_key_round),
      .i_key      (i_key),
      .i_advance  (1'b1),
      .i_valid    (i_valid),
      .i_kind     (i_kind),
      .i_state    (i_state),
      .o_valid    (o_valid),
      .o_kind     (o_kind),
      .o_state    (o_state)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  gate_reset_check #(
      .UNIT      ("spill_aes_back"),
      .QUIET_NAME("valid"),
      .QUIET_W   (1),
      .CONTROL_W (3)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  (o_valid),
      .i_control(control)
  );

  // byte k of the standard's hex string goes to bits 8k+7:8k
  function [127:0] block_of(input [127:0] text);
    integer k;
    for (k = 0; k < 16; k = k + 1) block_of[8*k+:8] = text[120-8*k+:8];
  endfunction

  // FIPS 197 Appendix C.3 (AES-256): round[r].k_sch for rounds 8 to 14, round[8].start and the
  // output
  reg [127:0] round_key [FIRST_ROUND:LAST_ROUND];
  reg [127:0] middle;
  reg [127:0] expected;

  initial begin
    round_key[8] = block_of(128'h0bdc905fc27b0948ad5245a4c1871c2f);
    round_key[9] = block_of(128'h45f5a66017b2d387300d4d33640a820a);
    round_key[10] = block_of(128'h7ccff71cbeb4fe5413e6bbf0d261a7df);
    round_key[11] = block_of(128'hf01afafee7a82979d7a5644ab3afe640);
    round_key[12] = block_of(128'h2541fe719bf500258813bbd55a721c0a);
    round_key[13] = block_of(128'h4e5a6699a9f24fe07e572baacdf8cdea);
    round_key[14] = block_of(128'h24fc79ccbf0979e9371ac23c6d68de36);
    middle = block_of(128'hd653a4696ca0bc0f5acaab5db96c5e7d);
    expected = block_of(128'h8ea2b7ca516745bfeafc49904b496089);
  end

  integer round;
  integer cycles;

  // The reset checker ends the run 64 cycles after reset, so this check is bounded to end, or
  // stop the run, well before that.
  initial begin
    @(posedge i_rst_n);

    // idle first, so the reset check sees the pipeline as reset left it
    repeat (8) @(negedge i_clk);

    // round keys 8 to 14
    for (round = FIRST_ROUND; round <= LAST_ROUND; round = round + 1) begin
      i_key_write <= 1'b1;
      i_key_round <= round;
      i_key <= round_key[round];
      @(negedge i_clk);
    end
    i_key_write <= 1'b0;
    i_key_round <= 4'd0;
    i_key <= 128'd0;

    // one block, as the first half hands it over
    i_valid <= 1'b1;
    i_kind <= TAG_MASK;
    i_state <= middle;
    @(negedge i_clk);
    i_valid <= 1'b0;
    i_kind  <= 2'd0;
    i_state <= 128'd0;

    cycles = 1;
    while (o_valid !== 1'b1 && cycles < WAIT_CYCLES) begin
      @(negedge i_clk);
      cycles = cycles + 1;
    end

    if (o_valid !== 1'b1) begin
      $display("FAIL gate spill_aes_back: no o_valid within %0d cycles of the block", WAIT_CYCLES);
      $fatal(1);
    end
    if (cycles != LAST_ROUND - FIRST_ROUND + 1 || o_kind !== TAG_MASK || o_state !== expected) begin
      $display("FAIL gate spill_aes_back: after %0d cycles kind %b state %h, expected %0d, %b, %h",
               cycles, o_kind, block_of(o_state), LAST_ROUND - FIRST_ROUND + 1, TAG_MASK,
               block_of(expected));
      $fatal(1);
    end
    $display("spill_aes_back: FIPS 197 C.3 ciphertext after rounds 8 to 14 matches in cycle %0d",
             cycles);
  end

endmodule
