`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer CHECKS = 12;

  // operations, classes, key types and answers
  localparam [3:0] OP_NONE = 4'd0;
  localparam [3:0] OP_ECDSA_SIGN = 4'd4;
  localparam [3:0] OP_KEY_SETUP = 4'd8;
  localparam [3:0] OP_KEY_DELETE = 4'd9;
  localparam [2:0] CLS_256 = 3'd0;
  localparam [2:0] CLS_384 = 3'd1;
  localparam [3:0] KT_MOD = 4'd1;
  localparam [3:0] KT_EC_PRIV = 4'd4;
  localparam [2:0] KCHK_OK = 3'd0;
  localparam [2:0] KCHK_OWNER = 3'd1;
  localparam [2:0] KCHK_INVALID = 3'd2;
  localparam [2:0] NO_ANSWER = 3'd4;

  reg i_clk = 1'b0;
  wire i_rst_n;

  reg i_key_chk_valid = 1'b0;
  reg [26:0] i_key_chk = 27'd0;
  reg i_key_cmd_valid = 1'b0;
  reg i_key_req_valid = 1'b0;

  wire o_scrubbing;
  wire o_sys_ready;
  wire o_sys_error;
  wire o_key_chk_valid;
  wire [1:0] o_key_chk;
  wire o_key_cmd_ready;
  wire o_key_cmd_done_valid;
  wire [7:0] o_key_cmd_done_status;
  wire o_sys_req_valid;
  wire [6:0] o_sys_req_handle;
  wire [2:0] o_sys_req_cls;
  wire o_rd_req_valid;
  wire [103:0] o_rd_req;
  wire o_rd_ready;
  wire o_key_req_ready;
  wire o_key_done_valid;
  wire [2:0] o_key_done_slot;
  wire o_bits_valid;
  wire [35:0] o_bits;
  wire o_xfer_valid;
  wire [91:0] o_xfer;
  wire o_krd_valid;
  wire [31:0] o_krd_data;
  wire o_pair_busy;
  wire [2:0] o_pair_slot;

  wire [2:0] ready = {o_key_cmd_ready, o_rd_ready, o_key_req_ready};

  wire [10:0] flags = {
    o_key_chk_valid,
    o_key_cmd_done_valid,
    o_sys_req_valid,
    o_rd_req_valid,
    o_key_done_valid,
    o_bits_valid,
    o_xfer_valid,
    o_krd_valid,
    o_pair_busy,
    o_sys_ready,
    o_sys_error
  };

  wire [26:0] state = {
    o_scrubbing,
    o_key_chk,
    o_key_cmd_done_status,
    o_sys_req_handle,
    o_sys_req_cls,
    o_key_done_slot,
    o_pair_slot
  };

  // every input idle and known, every flop and memory word starting as X
  wdw_keys dut (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_global_cfg         (177'd0),
      .i_boot_done          (1'b0),
      .o_scrubbing          (o_scrubbing),
      .o_sys_ready          (o_sys_ready),
      .o_sys_error          (o_sys_error),
      .i_key_chk_valid      (i_key_chk_valid),
      .i_key_chk            (i_key_chk),
      .o_key_chk_valid      (o_key_chk_valid),
      .o_key_chk            (o_key_chk),
      .i_key_use_valid      (1'b0),
      .i_key_use            (9'd0),
      .i_key_cmd_valid      (i_key_cmd_valid),
      .o_key_cmd_ready      (o_key_cmd_ready),
      .i_key_cmd            (112'd0),
      .o_key_cmd_done_valid (o_key_cmd_done_valid),
      .o_key_cmd_done_status(o_key_cmd_done_status),
      .o_sys_req_valid      (o_sys_req_valid),
      .i_sys_req_ready      (1'b1),
      .o_sys_req_handle     (o_sys_req_handle),
      .o_sys_req_cls        (o_sys_req_cls),
      .i_sys_done_valid     (1'b0),
      .i_sys_done_ok        (1'b0),
      .o_rd_req_valid       (o_rd_req_valid),
      .i_rd_req_ready       (1'b1),
      .o_rd_req             (o_rd_req),
      .i_rd_valid           (1'b0),
      .o_rd_ready           (o_rd_ready),
      .i_rd_data            (138'd0),
      .i_key_req_valid      (i_key_req_valid),
      .o_key_req_ready      (o_key_req_ready),
      .i_key_req            (37'd0),
      .o_key_done_valid     (o_key_done_valid),
      .o_key_done_slot      (o_key_done_slot),
      .o_bits_valid         (o_bits_valid),
      .i_bits_ready         (1'b1),
      .o_bits               (o_bits),
      .o_xfer_valid         (o_xfer_valid),
      .i_xfer_ready         (1'b1),
      .o_xfer               (o_xfer),
      .i_xfer_rsp_valid     (4'd0),
      .i_xfer_rsp           (264'd0),
      .i_krd_valid          (1'b0),
      .i_krd                (17'd0),
      .o_krd_valid          (o_krd_valid),
      .o_krd_data           (o_krd_data),
      .i_flush_valid        (1'b0),
      .i_flush_slot         (3'd0),
      .o_pair_busy          (o_pair_busy),
      .o_pair_slot          (o_pair_slot)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  gate_reset_check #(
      .UNIT      ("keys"),
      .QUIET_NAME("valid, ready or status"),
      .QUIET_W   (14),
      .CONTROL_W (41)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  ({flags, ready}),
      .i_control({state, flags, ready})
  );

  function [26:0] check_of(input [3:0] op, input [2:0] cls, input [3:0] key_type,
                           input [6:0] handle, input [7:0] tenant);
    check_of = {op, cls, key_type, 1'b0, handle, tenant};
  endfunction

  // Key checks of the ownership rules, taken while the RAM is scrubbed because they read only the
  // granule metadata. Granule 3 is claimed by tenant 1, released, then claimed by tenant 2.
  reg [26:0] request [0:CHECKS-1];
  reg [2:0] answer [0:CHECKS-1];

  initial begin
    request[0] = check_of(OP_ECDSA_SIGN, CLS_256, KT_EC_PRIV, 7'd3, 8'd1);
    answer[0] = KCHK_INVALID;
    request[1] = check_of(OP_KEY_SETUP, CLS_256, KT_EC_PRIV, 7'd3, 8'd1);
    answer[1] = KCHK_OK;
    request[2] = check_of(OP_KEY_SETUP, CLS_256, KT_EC_PRIV, 7'd3, 8'd2);
    answer[2] = KCHK_OWNER;
    request[3] = check_of(OP_ECDSA_SIGN, CLS_256, KT_EC_PRIV, 7'd3, 8'd2);
    answer[3] = KCHK_OWNER;
    request[4] = check_of(OP_ECDSA_SIGN, CLS_256, KT_EC_PRIV, 7'd3, 8'd1);
    answer[4] = KCHK_INVALID;
    request[5] = check_of(OP_KEY_DELETE, CLS_256, KT_EC_PRIV, 7'd3, 8'd1);
    answer[5] = KCHK_INVALID;

    // granules 88 and 89, the second a system granule, and a handle past granule 95
    request[6] = check_of(OP_KEY_SETUP, CLS_384, KT_MOD, 7'd88, 8'd1);
    answer[6] = KCHK_OWNER;
    request[7] = check_of(OP_KEY_SETUP, CLS_256, KT_MOD, 7'd96, 8'd1);
    answer[7] = KCHK_INVALID;

    request[8] = check_of(OP_NONE, CLS_256, KT_EC_PRIV, 7'd3, 8'd1);
    answer[8] = NO_ANSWER;
    request[9] = check_of(OP_KEY_SETUP, CLS_256, KT_EC_PRIV, 7'd3, 8'd2);
    answer[9] = KCHK_OK;
    request[10] = check_of(OP_ECDSA_SIGN, CLS_256, KT_EC_PRIV, 7'd3, 8'd1);
    answer[10] = KCHK_OWNER;
    request[11] = check_of(OP_KEY_SETUP, CLS_256, KT_EC_PRIV, 7'd3, 8'd2);
    answer[11] = KCHK_INVALID;
  end

  integer index;
  integer failed;

  // The scrub writes 12,288 words, one per cycle, so it outlasts the reset checker's 64 cycles
  // and the key command and sequencer requests offered in that time must stay waiting.
  initial begin
    failed = 0;
    @(posedge i_rst_n);

    // idle first, so the reset check sees the unit as reset left it
    repeat (8) @(negedge i_clk);

    i_key_cmd_valid <= 1'b1;
    i_key_req_valid <= 1'b1;

    // one check a cycle, each answered in the next
    for (index = 0; index <= CHECKS; index = index + 1) begin
      @(negedge i_clk);
      if (index > 0) begin
        if (answer[index-1] == NO_ANSWER ? o_key_chk_valid !== 1'b0
            : o_key_chk_valid !== 1'b1 || o_key_chk !== answer[index-1][1:0]) begin
          $display("FAIL gate keys: check %0d (%h) answered valid %b, %b, expected %0d", index - 1,
                   request[index-1], o_key_chk_valid, o_key_chk, answer[index-1]);
          failed = failed + 1;
        end
      end
      if (o_scrubbing !== 1'b1 || ready !== 3'd0) begin
        $display("FAIL gate keys: scrubbing %b, ready %b during the checks", o_scrubbing, ready);
        failed = failed + 1;
      end
      i_key_chk_valid <= index < CHECKS;
      i_key_chk <= index < CHECKS ? request[index] : 27'd0;
    end

    if (failed != 0) $fatal(1);
    $display("keys: %0d key checks answered, no request taken during the scrub", CHECKS);
  end

endmodule
