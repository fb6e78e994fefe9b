`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer WAIT_CYCLES = 8;
  localparam integer SPILLS = 3;

  reg i_clk = 1'b0;
  wire i_rst_n;

  reg i_scrubbing = 1'b0;
  reg i_ent_valid = 1'b0;
  reg [63:0] i_ent_data = 64'd0;
  reg i_key_ready = 1'b0;
  reg i_spill_start = 1'b0;

  wire o_ent_ready;
  wire o_ent_owned;
  wire o_key_valid;
  wire [255:0] o_key;
  wire o_key_ready;
  wire [63:0] o_counter;

  wire [2:0] quiet = {o_ent_ready, o_key_valid, o_key_ready};
  wire [3:0] control = {o_ent_ready, o_ent_owned, o_key_valid, o_key_ready};

  // every input idle and known, every flop starting as X
  wdw_spill_key dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_scrubbing  (i_scrubbing),
      .i_ent_valid  (i_ent_valid),
      .i_ent_data   (i_ent_data),
      .o_ent_ready  (o_ent_ready),
      .o_ent_owned  (o_ent_owned),
      .o_key_valid  (o_key_valid),
      .o_key        (o_key),
      .i_key_ready  (i_key_ready),
      .o_key_ready  (o_key_ready),
      .i_spill_start(i_spill_start),
      .o_counter    (o_counter)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  gate_reset_check #(
      .UNIT      ("spill_key"),
      .QUIET_NAME("valid or ready"),
      .QUIET_W   (3),
      .CONTROL_W (4)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  (quiet),
      .i_control(control)
  );

  // the FIPS 197 C.3 key, bytes 00 to 1f, with key byte k in bits 8k+7:8k
  reg [63:0] word[0:3];
  reg [255:0] expected;

  initial begin
    word[0]  = 64'h0001020304050607;
    word[1]  = 64'h08090a0b0c0d0e0f;
    word[2]  = 64'h1011121314151617;
    word[3]  = 64'h18191a1b1c1d1e1f;
    expected = 256'h1f1e1d1c1b1a191817161514131211100f0e0d0c0b0a09080706050403020100;
  end

  task fail(input [8*64-1:0] what);
    begin
      $display("FAIL gate spill_key: %0s", what);
      $fatal(1);
    end
  endtask

  integer taken;
  integer cycles;

  // The reset checker ends the run 64 cycles after reset, so this check is bounded to end, or
  // stop the run, well before that.
  initial begin
    @(posedge i_rst_n);
    repeat (4) @(negedge i_clk);

    // no word is taken before the scrub has been seen to end
    i_ent_valid <= 1'b1;
    i_ent_data  <= word[0];
    @(negedge i_clk);
    if (o_ent_ready !== 1'b0 || o_ent_owned !== 1'b1) fail("entropy taken before the scrub");
    i_scrubbing <= 1'b1;
    repeat (2) @(negedge i_clk);
    i_scrubbing <= 1'b0;

    // four words
    taken  = 0;
    cycles = 0;
    while (taken < 4 && cycles < WAIT_CYCLES) begin
      i_ent_data <= word[taken];
      #1;
      if (o_ent_ready === 1'b1) taken = taken + 1;
      @(negedge i_clk);
      cycles = cycles + 1;
    end
    i_ent_valid <= 1'b0;
    i_ent_data  <= 64'd0;
    if (taken != 4) fail("fewer than four entropy words taken");

    if (o_key_valid !== 1'b1 || o_key !== expected) begin
      $display("key valid %b, key %h, expected %h", o_key_valid, o_key, expected);
      fail("key after the fourth word");
    end
    @(negedge i_clk);
    if (o_key_valid !== 1'b0 || o_ent_owned !== 1'b0 || o_ent_ready !== 1'b0) begin
      fail("port still held after the key");
    end

    // expansion done, words wiped
    i_key_ready <= 1'b1;
    @(negedge i_clk);
    i_key_ready <= 1'b0;
    @(negedge i_clk);
    if (o_key_ready !== 1'b1 || o_key !== 256'd0) fail("key ready or key words after expansion");

    // spill counter
    if (o_counter !== 64'd0) fail("spill counter not 0 at the key");
    i_spill_start <= 1'b1;
    repeat (SPILLS) @(negedge i_clk);
    i_spill_start <= 1'b0;
    if (o_counter !== SPILLS) fail("spill counter after three spills");

    $display("spill_key: key drawn, wiped after expansion, counter %0d after %0d spills",
             o_counter, SPILLS);
  end

endmodule
