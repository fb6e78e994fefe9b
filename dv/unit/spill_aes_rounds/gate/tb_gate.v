`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer ROUNDS = 7;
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
      .UNIT      ("spill_aes_rounds"),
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

  // FIPS 197 Appendix C.3 (AES-256): round[r].k_sch for rounds 0 to 7 and round[8].start
  reg [127:0] round_key [0:ROUNDS];
  reg [127:0] plaintext;
  reg [127:0] expected;

  initial begin
    round_key[0] = block_of(128'h000102030405060708090a0b0c0d0e0f);
    round_key[1] = block_of(128'h101112131415161718191a1b1c1d1e1f);
    round_key[2] = block_of(128'ha573c29fa176c498a97fce93a572c09c);
    round_key[3] = block_of(128'h1651a8cd0244beda1a5da4c10640bade);
    round_key[4] = block_of(128'hae87dff00ff11b68a68ed5fb03fc1567);
    round_key[5] = block_of(128'h6de1f1486fa54f9275f8eb5373b8518d);
    round_key[6] = block_of(128'hc656827fc9a799176f294cec6cd5598b);
    round_key[7] = block_of(128'h3de23a75524775e727bf9eb45407cf39);
    plaintext = block_of(128'h00112233445566778899aabbccddeeff);
    expected = block_of(128'hd653a4696ca0bc0f5acaab5db96c5e7d);
  end

  integer round;
  integer cycles;

  // The reset checker ends the run 64 cycles after reset, so this check is bounded to end, or
  // stop the run, well before that.
  initial begin
    @(posedge i_rst_n);

    // idle first, so the reset check sees the pipeline as reset left it
    repeat (8) @(negedge i_clk);

    // round keys 0 to 7
    for (round = 0; round <= ROUNDS; round = round + 1) begin
      i_key_write <= 1'b1;
      i_key_round <= round;
      i_key <= round_key[round];
      @(negedge i_clk);
    end
    i_key_write <= 1'b0;
    i_key_round <= 4'd0;
    i_key <= 128'd0;

    // one block
    i_valid <= 1'b1;
    i_kind <= TAG_MASK;
    i_state <= plaintext;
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
      $display("FAIL gate spill_aes_rounds: no o_valid within %0d cycles of the block",
               WAIT_CYCLES);
      $fatal(1);
    end
    if (cycles != ROUNDS || o_kind !== TAG_MASK || o_state !== expected) begin
      $display(
          "FAIL gate spill_aes_rounds: after %0d cycles kind %b state %h, expected %0d, %b, %h",
          cycles, o_kind, block_of(o_state), ROUNDS, TAG_MASK, block_of(expected));
      $fatal(1);
    end
    $display("spill_aes_rounds: FIPS 197 C.3 state after round 7 matches in cycle %0d", cycles);
  end

endmodule
