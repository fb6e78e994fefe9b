`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer CHECK_CYCLES = 200;
  localparam integer WAIT_CYCLES = 160;
  localparam integer CLASS_CHANNELS = 9;

  // load request: a 256-bit entropy load into variable 5 of slot 3 (segment 1, bank 1)
  localparam [2:0] SLOT = 3'd3;
  localparam [6:0] DST = 7'd5;
  localparam [1:0] SEG = 2'd1;
  localparam [2:0] CLS_256 = 3'd0;
  localparam [1:0] LS_ENTROPY = 2'd1;
  localparam [1:0] XF_WRITE = 2'd0;
  localparam [1:0] XS_FWD = 2'd0;

  reg i_clk = 1'b0;
  wire i_rst_n;

  reg i_ld_valid = 1'b0;
  reg [132:0] i_ld = 133'd0;
  reg i_ent_valid = 1'b0;
  reg [63:0] i_ent_data = 64'd0;

  wire [4:0] o_boot_status;
  wire o_op_req_valid;
  wire [103:0] o_op_req;
  wire o_op_ready;
  wire o_boot_req_valid;
  wire [103:0] o_boot_req;
  wire o_boot_ready;
  wire o_ent_ready;
  wire o_ld_ready;
  wire o_ld_done_valid;
  wire [10:0] o_ld_done;
  wire o_rev_word_ready;
  wire o_rev_want_valid;
  wire [2:0] o_rev_want_slot;
  wire o_fwd_word_valid;
  wire [149:0] o_fwd_word;
  wire o_xfer_valid;
  wire [91:0] o_xfer;

  wire [10:0] quiet = {
    o_op_req_valid,
    o_boot_req_valid,
    o_ld_done_valid,
    o_rev_want_valid,
    o_fwd_word_valid,
    o_xfer_valid,
    o_op_ready,
    o_boot_ready,
    o_ent_ready,
    o_ld_ready,
    o_rev_word_ready
  };

  // The done record follows the queue head, which holds no request after reset, so it is
  // checked only while o_ld_done_valid is high. Bank writes are checked without their data.
  wire [43:0] control = {
    quiet,
    o_boot_status,
    o_rev_want_slot,
    {11{o_ld_done_valid}} & o_ld_done,
    o_xfer[91:66],
    o_xfer[1:0]
  };

  // every input idle and known, every flop starting as X
  wdw_fwd dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_boot_cfg      (112'd0),
      .i_boot_start    (1'b0),
      .o_boot_status   (o_boot_status),
      .o_op_req_valid  (o_op_req_valid),
      .i_op_req_ready  (1'b1),
      .o_op_req        (o_op_req),
      .i_op_valid      (1'b0),
      .o_op_ready      (o_op_ready),
      .i_op_data       (138'd0),
      .o_boot_req_valid(o_boot_req_valid),
      .i_boot_req_ready(1'b1),
      .o_boot_req      (o_boot_req),
      .i_boot_valid    (1'b0),
      .o_boot_ready    (o_boot_ready),
      .i_boot_data     (138'd0),
      .i_ent_valid     (i_ent_valid),
      .i_ent_data      (i_ent_data),
      .o_ent_ready     (o_ent_ready),
      .i_ld_valid      (i_ld_valid),
      .o_ld_ready      (o_ld_ready),
      .i_ld            (i_ld),
      .o_ld_done_valid (o_ld_done_valid),
      .o_ld_done       (o_ld_done),
      .i_rev_word_valid(1'b0),
      .o_rev_word_ready(o_rev_word_ready),
      .i_rev_word      (36'd0),
      .o_rev_want_valid(o_rev_want_valid),
      .o_rev_want_slot (o_rev_want_slot),
      .o_fwd_word_valid(o_fwd_word_valid),
      .i_fwd_word_ready(1'b1),
      .o_fwd_word      (o_fwd_word),
      .i_chk_valid     (1'b0),
      .i_chk           (11'd0),
      .o_xfer_valid    (o_xfer_valid),
      .i_xfer_ready    (1'b1),
      .o_xfer          (o_xfer),
      .i_flush_valid   (1'b0),
      .i_flush_slot    (3'd0)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  gate_reset_check #(
      .UNIT        ("fwd_reduced"),
      .QUIET_NAME  ("valid or ready"),
      .QUIET_W     (11),
      .CONTROL_W   (44),
      .CHECK_CYCLES(CHECK_CYCLES)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  (quiet),
      .i_control(control)
  );

  // The moduli are the largest primes below 2^32 in descending order, and channel e uses
  // primes 2e and 2e + 1 (Wadowice-PKE interface, Boot table). They are found here by trial
  // division.
  reg [31:0] prime[0:2*CLASS_CHANNELS-1];

  function is_prime(input [31:0] value);
    reg [31:0] divisor;
    begin
      is_prime = 1'b1;
      for (divisor = 3; divisor * divisor <= value && divisor < 32'd65536; divisor = divisor + 2)
        if (value % divisor == 0) is_prime = 1'b0;
    end
  endfunction

  // the operand, most significant word first
  reg [63:0] entropy[0:3];
  reg [63:0] expected[0:CLASS_CHANNELS-1];

  function [31:0] residue(input [31:0] modulus);
    reg [63:0] partial;
    integer word;
    begin
      partial = 64'd0;
      for (word = 0; word < 8; word = word + 1)
        partial = ((partial << 32) | (word[0] ? entropy[word/2][31:0] : entropy[word/2][63:32]))
            % modulus;
      residue = partial[31:0];
    end
  endfunction

  integer found;
  integer channel;
  reg [31:0] candidate;

  initial begin
    entropy[0] = 64'hb7e1_5162_8aed_2a6a;
    entropy[1] = 64'hbf71_5880_9cf4_f3c7;
    entropy[2] = 64'h62e7_160f_38b4_da56;
    entropy[3] = 64'ha784_d904_5190_cfef;

    found = 0;
    for (candidate = 32'hffff_ffff; found < 2 * CLASS_CHANNELS; candidate = candidate - 2) begin
      if (is_prime(candidate)) begin
        prime[found] = candidate;
        found = found + 1;
      end
    end

    for (channel = 0; channel < CLASS_CHANNELS; channel = channel + 1)
      expected[channel] = {residue(prime[2*channel+1]), residue(prime[2*channel])};
  end

  // one bank write per channel in channel order, then the done
  integer writes = 0;
  integer dones = 0;
  integer errors = 0;

  always @(negedge i_clk) begin
    if (i_rst_n === 1'b1 && o_xfer_valid === 1'b1) begin
      if (writes >= CLASS_CHANNELS) begin
        $display("FAIL gate fwd_reduced: bank write %0d after the last channel", writes);
        errors = errors + 1;
      end else if (o_xfer !== {XF_WRITE, SEG, 4'b0010, SLOT[0], 4'(writes), 11'(DST), 2'b11,
                               expected[writes], XS_FWD}) begin
        $display("FAIL gate fwd_reduced: bank write %0d is %h, expected {B2, B1} %h", writes,
                 o_xfer[65:2], expected[writes]);
        errors = errors + 1;
      end
      writes = writes + 1;
    end
    if (i_rst_n === 1'b1 && o_ld_done_valid === 1'b1) begin
      if (o_ld_done !== {SLOT, DST, 1'b0} || writes != CLASS_CHANNELS) begin
        $display("FAIL gate fwd_reduced: done %h after %0d bank writes", o_ld_done, writes);
        errors = errors + 1;
      end
      dones = dones + 1;
    end
  end

  integer draw;
  integer cycles;
  reg taking;

  // The reset checker ends the run CHECK_CYCLES cycles after reset, so the load is bounded to
  // end, or stop the run, before that. o_ld_ready and o_ent_ready do not depend on the valid
  // inputs, so each shows mid-cycle whether the next edge takes the request or the word.
  initial begin
    @(posedge i_rst_n);
    repeat (8) @(negedge i_clk);

    // request
    cycles = 0;
    taking = 1'b0;
    i_ld_valid <= 1'b1;
    i_ld <= {SLOT, 4'd0, CLS_256, 4'b0010, DST, LS_ENTROPY, 1'b0, 64'd0, 16'd32, 16'd0, 2'd0,
             7'd0, 3'd0, 1'b0};
    while (!taking && cycles < WAIT_CYCLES) begin
      taking = (o_ld_ready === 1'b1);
      @(negedge i_clk);
      cycles = cycles + 1;
    end
    i_ld_valid <= 1'b0;
    i_ld <= 133'd0;

    // four 64-bit draws
    draw = 0;
    i_ent_valid <= 1'b1;
    i_ent_data <= entropy[0];
    while (draw < 4 && cycles < WAIT_CYCLES) begin
      taking = (o_ent_ready === 1'b1);
      @(negedge i_clk);
      cycles = cycles + 1;
      if (taking) begin
        draw = draw + 1;
        i_ent_valid <= (draw < 4);
        i_ent_data <= (draw < 4) ? entropy[draw] : 64'd0;
      end
    end

    while (dones == 0 && cycles < WAIT_CYCLES) begin
      @(negedge i_clk);
      cycles = cycles + 1;
    end

    // nothing follows the done
    repeat (16) @(negedge i_clk);

    if (dones != 1 || writes != CLASS_CHANNELS || errors != 0) begin
      $display("FAIL gate fwd_reduced: %0d draws, %0d bank writes and %0d dones in %0d cycles",
               draw, writes, dones, cycles);
      $fatal(1);
    end
    $display("fwd_reduced: 256-bit entropy load converted in %0d cycles, residues match", cycles);
  end

endmodule
