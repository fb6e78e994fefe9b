module wdw_dma_wr
  import wdw_pkg::*;
#(
    parameter int unsigned CLIENTS    = NUM_WR + 1,
    parameter int unsigned MAX_BURST  = 16,
    parameter int unsigned MAX_WRITES = 8,
    parameter int unsigned BUF_BEATS  = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [    ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [     RID_W-1:0] o_axi_awuser,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [    DATA_W-1:0] o_axi_wdata,
    output logic [BEAT_BYTES-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,

    input  logic           [CLIENTS-1:0] i_req_valid,
    output logic           [CLIENTS-1:0] o_req_ready,
    input  dma_burst_req_t [CLIENTS-1:0] i_req,
    input  logic           [CLIENTS-1:0] i_valid,
    output logic           [CLIENTS-1:0] o_ready,
    input  dma_wdata_t     [CLIENTS-1:0] i_data,
    output logic           [CLIENTS-1:0] o_rsp_valid,
    output dma_wrsp_t      [CLIENTS-1:0] o_rsp,

    input  logic     i_hold,
    output logic     o_err_valid,
    output job_tag_t o_err_tag
);

  localparam int unsigned BEATS_W = DMA_BEATS_W;
  localparam int unsigned BURST_W = $clog2(MAX_BURST + 1);
  localparam int unsigned STORE_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;
  localparam int unsigned STEP_W = CLIENT_W + 1;
  localparam int unsigned ORDER_W = CLIENT_W + BURST_W;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(BUF_BEATS);
  localparam int unsigned RAM_DEPTH = (1 << CLIENT_W) * BUF_BEATS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned WQ_DEPTH = 3;
  localparam int unsigned WQ_COUNT_W = $clog2(WQ_DEPTH + 1);

  typedef struct packed {
    job_tag_t tag;
    logic     req_last;
  } burst_info_t;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [BURST_W-1:0]  beats;
  } order_t;

  // request splitting
  logic        [      CLIENTS-1:0][BEATS_W-1:0] collect_left_r;
  logic        [      CLIENTS-1:0][STORE_W-1:0] loose_r;
  logic        [      CLIENTS-1:0]              room;
  logic        [      CLIENTS-1:0][BURST_W-1:0] burst_beats;
  logic        [      CLIENTS-1:0]              grant;
  logic        [     CLIENT_W-1:0]              grant_index;

  // write data memory, one region per client
  logic        [      CLIENTS-1:0]              data_want;
  logic        [      CLIENTS-1:0]              data_turn;
  logic        [      CLIENTS-1:0]              data_push;
  logic        [     CLIENT_W-1:0]              push_client;
  logic        [     CLIENT_W-1:0]              push_last_r;
  logic        [      CLIENTS-1:0][  PTR_W-1:0] wr_ptr_r;
  logic        [      CLIENTS-1:0][  PTR_W-1:0] rd_ptr_r;
  logic        [      CLIENTS-1:0][STORE_W-1:0] stored_r;
  logic        [   RAM_ADDR_W-1:0]              wr_addr;
  logic        [   RAM_ADDR_W-1:0]              rd_addr;
  logic        [       DATA_W-1:0]              read_data;
  logic                                         read_issue;
  logic                                         read_valid_r;
  logic                                         read_last_r;
  logic        [   WQ_COUNT_W-1:0]              wq_count;

  // W order follows AW order
  logic                                         order_push;
  logic                                         order_pop;
  order_t                                       order_head;
  logic                                         order_empty;
  logic                                         order_full;
  logic        [ORDER_COUNT_W-1:0]              order_count;
  logic        [      BURST_W-1:0]              w_beat_r;

  // responses
  logic        [      CLIENTS-1:0]              info_pop;
  job_tag_t    [      CLIENTS-1:0]              info_tag;
  logic        [      CLIENTS-1:0]              info_last;
  logic        [      CLIENTS-1:0]              info_empty;
  logic                                         b_valid_r;
  logic        [     CLIENT_W-1:0]              b_client_r;
  logic                                         b_err_r;
  burst_info_t                                  b_info;
  logic        [      CLIENTS-1:0]              req_err_r;

  // requests split into bursts and issued on AW
  wdw_dma_burst #(
      .CLIENTS   (CLIENTS),
      .MAX_BURST (MAX_BURST),
      .MAX_BURSTS(MAX_WRITES)
  ) u_burst (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_req_valid),
      .o_req_ready  (o_req_ready),
      .i_req        (i_req),
      .i_room       (room),
      .i_issue_en   (!order_full),
      .o_grant      (grant),
      .o_grant_index(grant_index),
      .o_burst_beats(burst_beats),
      .o_axi_axvalid(o_axi_awvalid),
      .i_axi_axready(i_axi_awready),
      .o_axi_axid   (o_axi_awid),
      .o_axi_axaddr (o_axi_awaddr),
      .o_axi_axlen  (o_axi_awlen),
      .o_axi_axsize (o_axi_awsize),
      .o_axi_axburst(o_axi_awburst),
      .o_axi_axuser (o_axi_awuser),
      .i_info_pop   (info_pop),
      .o_info_tag   (info_tag),
      .o_info_last  (info_last),
      .o_info_empty (info_empty)
  );

  // one client writes the data memory per cycle, in turn
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      data_want[c] = i_valid[c] && (collect_left_r[c] != '0)
          && (stored_r[c] != STORE_W'(BUF_BEATS)) && i_rst_n;
    end
    data_turn   = '0;
    push_client = '0;
    for (int step = 1; step <= CLIENTS; step++) begin
      logic [STEP_W-1:0] c;
      c = STEP_W'(push_last_r) + STEP_W'(step);
      if (c >= STEP_W'(CLIENTS)) c = c - STEP_W'(CLIENTS);
      if (data_want[c[CLIENT_W-1:0]] && data_turn == '0) begin
        data_turn[c[CLIENT_W-1:0]] = 1'b1;
        push_client = c[CLIENT_W-1:0];
      end
    end
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_request
    // an AW goes out only once its whole burst is buffered, so a slow client never holds W
    assign room[c] = (loose_r[c] >= STORE_W'(burst_beats[c]));

    assign o_ready[c] = data_turn[c];
    assign data_push[c] = i_valid[c] && o_ready[c];

    // beats still owed by the client, and buffered beats not yet given to a burst
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        collect_left_r[c] <= '0;
        loose_r[c] <= '0;
      end else begin
        if (i_req_valid[c] && o_req_ready[c]) begin
          collect_left_r[c] <= i_req[c].beats;
        end else if (data_push[c]) begin
          collect_left_r[c] <= collect_left_r[c] - 1'b1;
        end
        loose_r[c] <= loose_r[c] + STORE_W'(data_push[c])
            - (grant[c] ? STORE_W'(burst_beats[c]) : '0);
      end
    end

`ifndef SYNTHESIS
    a_last_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        data_push[c] |-> i_data[c].last == (collect_left_r[c] == BEATS_W'(1)))
    else $error("wdw_dma_wr: client %0d last flag does not match the request length", c);

    a_data_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[c] && !o_ready[c] |=> i_valid[c] && $stable(
        i_data[c]
    ))
    else $error("wdw_dma_wr: client %0d data changed while stalled", c);
`endif
  end

  assign order_push = (grant != '0);

  wdw_dma_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (order_push),
      .i_data ({grant_index, burst_beats[grant_index]}),
      .i_pop  (order_pop),
      .o_data (order_head),
      .o_count(order_count)
  );

  assign order_empty = (order_count == '0);
  assign order_full = (order_count == ORDER_COUNT_W'(ORDER_DEPTH));

  // data memory
  assign wr_addr = {push_client, wr_ptr_r[push_client]};
  assign rd_addr = {order_head.client, rd_ptr_r[order_head.client]};

  for (genvar half = 0; half < 2; half++) begin : g_ram
    wdw_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(HALF_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (data_push != '0),
        .i_wr_addr(wr_addr),
        .i_wr_data(i_data[push_client].data[half*HALF_W+:HALF_W]),
        .i_rd_en  (read_issue),
        .i_rd_addr(rd_addr),
        .o_rd_data(read_data[half*HALF_W+:HALF_W])
    );
  end

  // bursts leave the memory in AW order, into a short queue in front of W
  assign read_issue = !order_empty && (32'(wq_count) + 32'(read_valid_r) < WQ_DEPTH);
  assign order_pop  = read_issue && (w_beat_r == order_head.beats - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      stored_r     <= '0;
      push_last_r  <= '0;
      w_beat_r     <= '0;
      read_valid_r <= 1'b0;
      read_last_r  <= 1'b0;
    end else begin
      if (data_push != '0) begin
        wr_ptr_r[push_client] <= wr_ptr_r[push_client] + 1'b1;
        push_last_r <= push_client;
      end
      if (read_issue) begin
        rd_ptr_r[order_head.client] <= rd_ptr_r[order_head.client] + 1'b1;
        w_beat_r <= order_pop ? '0 : w_beat_r + 1'b1;
      end
      for (int c = 0; c < CLIENTS; c++) begin
        stored_r[c] <= stored_r[c] + STORE_W'(data_push[c])
            - STORE_W'(read_issue && order_head.client == CLIENT_W'(c));
      end
      read_valid_r <= read_issue;
      read_last_r  <= order_pop;
    end
  end

  wdw_dma_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (read_valid_r),
      .i_data ({read_data, read_last_r}),
      .i_pop  (o_axi_wvalid && i_axi_wready),
      .o_data ({o_axi_wdata, o_axi_wlast}),
      .o_count(wq_count)
  );

  assign o_axi_wvalid = (wq_count != '0);
  assign o_axi_wstrb  = '1;

  // write responses
  assign o_axi_bready = !i_hold && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_axi_bvalid && o_axi_bready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_bvalid && o_axi_bready) begin
      b_client_r <= CLIENT_W'(i_axi_bid);
      b_err_r    <= i_axi_bresp[1];
    end
  end

  assign b_info = '{tag: info_tag[b_client_r], req_last: info_last[b_client_r]};

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      info_pop[c] = b_valid_r && (b_client_r == CLIENT_W'(c));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_err_r   <= '0;
      o_rsp_valid <= '0;
      o_rsp       <= '0;
      o_err_valid <= 1'b0;
      o_err_tag   <= '0;
    end else begin
      o_rsp_valid <= '0;
      o_err_valid <= 1'b0;
      if (b_valid_r) begin
        if (b_info.req_last) begin
          req_err_r[b_client_r] <= 1'b0;
          o_rsp_valid[b_client_r] <= 1'b1;
          o_rsp[b_client_r].err <= req_err_r[b_client_r] || b_err_r;
          o_rsp[b_client_r].tag <= b_info.tag;
          o_err_valid <= (req_err_r[b_client_r] || b_err_r) && b_info.tag.is_job;
          o_err_tag <= b_info.tag;
        end else if (b_err_r) begin
          req_err_r[b_client_r] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_bid_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_bvalid |-> i_axi_bid < AXI_ID_W'(CLIENTS) && i_axi_bresp != 2'b01)
  else $error("wdw_dma_wr: write response with an unused ID or EXOKAY");

  a_b_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> !info_empty[b_client_r])
  else $error("wdw_dma_wr: write response for an ID with no burst outstanding");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ))
  else $error("wdw_dma_wr: W changed while stalled");
`endif

endmodule
