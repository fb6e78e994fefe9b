`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;
  localparam integer QUEUES = 64;
  localparam integer BUILT = 8;
  localparam integer CFG_W = 207;
  localparam integer STATE_W = 35;

  // queue 5 is built and fetches, queue 13 is enabled as well but is not built
  localparam integer QUEUE = 5;
  localparam integer ABSENT = 13;
  localparam [63:0] RING_BASE = 64'h0000_0000_0001_2000;
  localparam [63:0] ABSENT_BASE = 64'h0000_0000_0003_4000;
  localparam [15:0] RID = 16'h0105;

  // the reset checker ends the run 64 cycles after reset, so the operation must end before this
  localparam integer DEADLINE = 56;

  reg i_clk = 1'b0;
  wire i_rst_n;

  reg [176:0] i_global_cfg = 177'd0;
  reg [QUEUES*CFG_W-1:0] i_queue_cfg = {QUEUES * CFG_W{1'b0}};
  reg i_rd_valid = 1'b0;
  reg [137:0] i_rd_data = 138'd0;
  reg [5:0] i_head_queue = 6'd0;
  reg i_admit_valid = 1'b0;
  reg [5:0] i_admit_queue = 6'd0;

  wire [QUEUES*STATE_W-1:0] o_queue_state;
  wire [QUEUES-1:0] o_irq_cpl;
  wire [QUEUES-1:0] o_irq_err;
  wire o_rd_req_valid;
  wire [103:0] o_rd_req;
  wire o_rd_ready;
  wire o_wr_req_valid;
  wire [103:0] o_wr_req;
  wire o_wr_valid;
  wire [128:0] o_wr_data;
  wire [QUEUES-1:0] o_head_valid;
  wire o_head_write_valid;
  wire [5:0] o_head_write_queue;
  wire [3:0] o_head_write_op;
  wire [2:0] o_head_write_cls;
  wire [3:0] o_head_write_key_type;
  wire [18:0] o_head_info;
  wire [7:0] o_head_tenant;
  wire [15:0] o_head_rid;
  wire o_desc_valid;
  wire [511:0] o_desc;
  wire [15:0] o_desc_index;
  wire [QUEUES-1:0] o_cpl_space;
  wire o_cpl_ready;

  // every input idle and known, every flop and memory word starting as X
  wdw_fetch dut (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_global_cfg         (i_global_cfg),
      .i_queue_cfg          (i_queue_cfg),
      .i_queue_abort        (64'd0),
      .o_queue_state        (o_queue_state),
      .o_irq_cpl            (o_irq_cpl),
      .o_irq_err            (o_irq_err),
      .i_engine_ready       (1'b1),
      .o_rd_req_valid       (o_rd_req_valid),
      .i_rd_req_ready       (1'b1),
      .o_rd_req             (o_rd_req),
      .i_rd_valid           (i_rd_valid),
      .o_rd_ready           (o_rd_ready),
      .i_rd_data            (i_rd_data),
      .o_wr_req_valid       (o_wr_req_valid),
      .i_wr_req_ready       (1'b1),
      .o_wr_req             (o_wr_req),
      .o_wr_valid           (o_wr_valid),
      .i_wr_ready           (1'b1),
      .o_wr_data            (o_wr_data),
      .i_wr_rsp_valid       (1'b0),
      .i_wr_rsp             (9'd0),
      .o_head_valid         (o_head_valid),
      .o_head_write_valid   (o_head_write_valid),
      .o_head_write_queue   (o_head_write_queue),
      .o_head_write_op      (o_head_write_op),
      .o_head_write_cls     (o_head_write_cls),
      .o_head_write_key_type(o_head_write_key_type),
      .i_head_queue         (i_head_queue),
      .o_head_info          (o_head_info),
      .o_head_tenant        (o_head_tenant),
      .o_head_rid           (o_head_rid),
      .i_admit_valid        (i_admit_valid),
      .i_admit_queue        (i_admit_queue),
      .o_desc_valid         (o_desc_valid),
      .o_desc               (o_desc),
      .o_desc_index         (o_desc_index),
      .o_cpl_space          (o_cpl_space),
      .i_cpl_valid          (1'b0),
      .o_cpl_ready          (o_cpl_ready),
      .i_cpl                (94'd0)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  wire [3*QUEUES+5:0] valid = {
    o_rd_req_valid,
    o_wr_req_valid,
    o_wr_valid,
    o_head_valid,
    o_head_write_valid,
    o_desc_valid,
    o_irq_cpl,
    o_irq_err
  };

  wire [QUEUES+1:0] ready = {o_rd_ready, o_cpl_ready, o_cpl_space};

  gate_reset_check #(
      .UNIT      ("fetch_reduced"),
      .QUIET_NAME("valid or ready"),
      .QUIET_W   (4 * QUEUES + 8),
      .CONTROL_W (4 * QUEUES + 8 + QUEUES * STATE_W + 19)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  ({valid, ready}),
      .i_control({valid, ready, o_queue_state, o_head_info})
  );

  // queue configuration fields
  task configure(input integer queue, input [63:0] base);
    reg [CFG_W-1:0] cfg;
    begin
      cfg = {CFG_W{1'b0}};
      cfg[206:143] = base;
      cfg[142:139] = 4'd4;
      cfg[138:123] = 16'd1;
      cfg[122:59] = 64'h0000_0000_0005_0000;
      cfg[58:55] = 4'd4;
      cfg[30:26] = 5'd4;
      cfg[25:18] = 8'h21;
      cfg[17:2] = RID;
      cfg[1] = 1'b1;
      i_queue_cfg[queue*CFG_W+:CFG_W] = cfg;
    end
  endtask

  // a 256-bit MODEXP with a 17-bit exponent and key handle 3
  reg [511:0] descriptor;

  initial begin
    descriptor = 512'd0;
    descriptor[7:0] = 8'h01;
    descriptor[15:8] = 8'd0;
    descriptor[47:32] = 16'd3;
    descriptor[63:48] = 16'd17;
    descriptor[127:64] = 64'h0000_0000_0002_0000;
    descriptor[191:128] = 64'h0000_0000_0002_0100;
    descriptor[223:192] = 32'd64;
    descriptor[255:224] = 32'd32;
    descriptor[319:256] = 64'h0123_4567_89ab_cdef;
  end

  integer cycle;
  integer beat;

  task next_cycle;
    begin
      @(negedge i_clk);
      cycle = cycle + 1;
      if (cycle >= DEADLINE) begin
        $display("FAIL gate fetch_reduced: descriptor of queue %0d not handed over by cycle %0d",
                 QUEUE, DEADLINE);
        $fatal(1);
      end
    end
  endtask

  task fail(input [8*64-1:0] what);
    begin
      $display("FAIL gate fetch_reduced: %0s in cycle %0d", what, cycle);
      $fatal(1);
    end
  endtask

  // no read and no head may come from a queue that is not built
  always @(negedge i_clk) begin
    if (i_rst_n === 1'b1 && o_rd_req_valid === 1'b1 && o_rd_req[103:40] !== RING_BASE)
      fail("descriptor read outside the ring of the built queue");
    if (i_rst_n === 1'b1 && o_head_valid[QUEUES-1:BUILT] !== {QUEUES - BUILT{1'b0}})
      fail("head valid for a queue that is not built");
  end

  initial begin
    cycle = 0;
    @(posedge i_rst_n);

    // idle first, so the reset check sees the outputs as reset left them
    repeat (4) next_cycle;

    i_global_cfg[176] = 1'b1;
    configure(QUEUE, RING_BASE);
    configure(ABSENT, ABSENT_BASE);

    while (o_rd_req_valid !== 1'b1) next_cycle;
    if (o_rd_req !== {RING_BASE, 16'd64, RID, 8'h05}) fail("wrong descriptor read request");
    next_cycle;

    // four beats, with the tag of queue 5
    for (beat = 0; beat < 4; beat = beat + 1) begin
      while (o_rd_ready !== 1'b1) next_cycle;
      i_rd_valid <= 1'b1;
      i_rd_data  <= {descriptor[128*beat+:128], beat == 3, 1'b0, 8'h05};
      next_cycle;
    end
    i_rd_valid <= 1'b0;
    i_rd_data  <= 138'd0;

    while (o_head_valid[QUEUE] !== 1'b1) next_cycle;
    i_head_queue <= QUEUE;
    next_cycle;
    if (o_head_info !== {4'd1, 3'd0, 4'd1, 1'b0, 7'd3} || o_head_tenant !== 8'h21 ||
        o_head_rid !== RID)
      fail("wrong head summary");

    i_head_queue <= ABSENT;
    next_cycle;
    if (o_head_info !== 19'd0 || o_head_tenant !== 8'd0 || o_head_rid !== 16'd0)
      fail("head summary for a queue that is not built");

    i_admit_valid <= 1'b1;
    i_admit_queue <= QUEUE;
    next_cycle;
    i_admit_valid <= 1'b0;
    next_cycle;
    if (o_desc_valid !== 1'b1) fail("no descriptor two cycles after its admission");
    if (o_desc !== descriptor || o_desc_index !== 16'd0) fail("wrong descriptor handed over");
    if (o_queue_state[QUEUE*STATE_W+:STATE_W] !== {16'd1, 16'd0, 3'b001})
      fail("wrong queue state after the admission");
    $display("fetch_reduced: descriptor of queue %0d read, checked and admitted by cycle %0d",
             QUEUE, cycle);
  end

endmodule
