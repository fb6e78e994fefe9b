module wdw_dma
  import wdw_pkg::*;
#(
    parameter int unsigned MAX_BURST = 16,
    parameter int unsigned MAX_READS = 16,
    parameter int unsigned MAX_WRITES = 8,
    parameter int unsigned RD_BUF_BEATS = 16,
    parameter int unsigned WR_BUF_BEATS = 32,
    parameter int unsigned RESTORE_READS = 8,
    parameter int unsigned RESTORE_BEATS = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 manager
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
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [    ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [     RID_W-1:0] o_axi_aruser,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [    DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // read clients
    input  logic       [NUM_RD-1:0] i_rd_req_valid,
    output logic       [NUM_RD-1:0] o_rd_req_ready,
    input  dma_req_t   [NUM_RD-1:0] i_rd_req,
    output logic       [NUM_RD-1:0] o_rd_valid,
    input  logic       [NUM_RD-1:0] i_rd_ready,
    output dma_rdata_t [NUM_RD-1:0] o_rd_data,

    // write clients
    input  logic       [NUM_WR-1:0] i_wr_req_valid,
    output logic       [NUM_WR-1:0] o_wr_req_ready,
    input  dma_req_t   [NUM_WR-1:0] i_wr_req,
    input  logic       [NUM_WR-1:0] i_wr_valid,
    output logic       [NUM_WR-1:0] o_wr_ready,
    input  dma_wdata_t [NUM_WR-1:0] i_wr_data,
    output logic       [NUM_WR-1:0] o_wr_rsp_valid,
    output dma_wrsp_t  [NUM_WR-1:0] o_wr_rsp,

    // spill write client
    input  logic           i_spill_req_valid,
    output logic           o_spill_req_ready,
    input  dma_spill_req_t i_spill_req,
    input  logic           i_spill_valid,
    output logic           o_spill_ready,
    input  dma_wdata_t     i_spill_data,
    output logic           o_spill_done,
    output logic           o_spill_err,

    // restore read client
    input  logic           i_restore_req_valid,
    output logic           o_restore_req_ready,
    input  dma_spill_req_t i_restore_req,
    output logic           o_restore_valid,
    input  logic           i_restore_ready,
    output dma_restore_t   o_restore_data,

    // requester ID of spill and restore transfers
    input logic [RID_W-1:0] i_sys_rid,

    // job tracking
    input  logic     [NUM_SLOTS-1:0][GEN_W-1:0] i_slot_gen,
    output logic     [NUM_SLOTS-1:0]            o_slot_busy,
    output logic                                o_err_valid,
    output dma_err_t                            o_err
);

  localparam int unsigned ERR_DEPTH = 4;
  localparam int unsigned ERR_COUNT_W = $clog2(ERR_DEPTH + 1);
  localparam int unsigned OPEN_W = 7;
  localparam int unsigned RD_CLIENTS = NUM_RD + 1;
  localparam int unsigned WR_CLIENTS = NUM_WR + 1;
  localparam int unsigned SPILL = NUM_WR;
  localparam int unsigned RESTORE = NUM_RD;

  // every client's request in beats, the spill and restore clients last with SYS_RID and no job
  logic           [ RD_CLIENTS-1:0]             rd_req_valid;
  logic           [ RD_CLIENTS-1:0]             rd_req_ready;
  dma_burst_req_t [ RD_CLIENTS-1:0]             rd_req;
  logic           [ WR_CLIENTS-1:0]             wr_req_valid;
  logic           [ WR_CLIENTS-1:0]             wr_req_ready;
  dma_burst_req_t [ WR_CLIENTS-1:0]             wr_req;
  logic           [ WR_CLIENTS-1:0]             wr_valid;
  logic           [ WR_CLIENTS-1:0]             wr_ready;
  dma_wdata_t     [ WR_CLIENTS-1:0]             wr_data;
  logic           [ WR_CLIENTS-1:0]             wr_rsp_valid;
  dma_wrsp_t      [ WR_CLIENTS-1:0]             wr_rsp;

  logic                                         rd_hold;
  logic                                         wr_hold;
  logic                                         rd_drop_valid;
  logic           [     SLOT_W-1:0]             rd_drop_slot;
  logic                                         rd_err_valid;
  job_tag_t                                     rd_err_tag;
  logic                                         wr_err_valid;
  job_tag_t                                     wr_err_tag;

  logic                                         rd_errq_pop;
  logic                                         rd_errq_empty;
  job_tag_t                                     rd_errq_head;
  logic           [ERR_COUNT_W-1:0]             rd_errq_count;
  logic                                         wr_errq_pop;
  logic                                         wr_errq_empty;
  job_tag_t                                     wr_errq_head;
  logic           [ERR_COUNT_W-1:0]             wr_errq_count;
  logic                                         err_pick_write_r;

  logic           [  NUM_SLOTS-1:0][OPEN_W-1:0] open_r;
  logic           [     NUM_RD-1:0]             rd_open;
  logic           [     NUM_RD-1:0]             rd_close;
  logic           [     NUM_WR-1:0]             wr_open;
  logic           [     NUM_WR-1:0]             wr_close;

  always_comb begin
    for (int c = 0; c < NUM_RD; c++) begin
      rd_req_valid[c] = i_rd_req_valid[c];
      rd_req[c] = '{
          addr: i_rd_req[c].addr,
          beats: DMA_BEATS_W'(i_rd_req[c].nbytes >> 4),
          rid: i_rd_req[c].rid,
          tag: i_rd_req[c].tag
      };
    end
    rd_req_valid[RESTORE] = i_restore_req_valid;
    rd_req[RESTORE] = '{
        addr: i_restore_req.addr,
        beats: i_restore_req.beats,
        rid: i_sys_rid,
        tag: '0
    };

    for (int c = 0; c < NUM_WR; c++) begin
      wr_req_valid[c] = i_wr_req_valid[c];
      wr_req[c] = '{
          addr: i_wr_req[c].addr,
          beats: DMA_BEATS_W'(i_wr_req[c].nbytes >> 4),
          rid: i_wr_req[c].rid,
          tag: i_wr_req[c].tag
      };
      wr_valid[c] = i_wr_valid[c];
      wr_data[c] = i_wr_data[c];
    end
    wr_req_valid[SPILL] = i_spill_req_valid;
    wr_req[SPILL] = '{
        addr: i_spill_req.addr,
        beats: i_spill_req.beats,
        rid: i_sys_rid,
        tag: '0
    };
    wr_valid[SPILL] = i_spill_valid;
    wr_data[SPILL] = i_spill_data;
  end

  assign o_rd_req_ready      = rd_req_ready[NUM_RD-1:0];
  assign o_restore_req_ready = rd_req_ready[RESTORE];
  assign o_wr_req_ready      = wr_req_ready[NUM_WR-1:0];
  assign o_spill_req_ready   = wr_req_ready[SPILL];
  assign o_wr_ready          = wr_ready[NUM_WR-1:0];
  assign o_spill_ready       = wr_ready[SPILL];
  assign o_wr_rsp_valid      = wr_rsp_valid[NUM_WR-1:0];
  assign o_wr_rsp            = wr_rsp[NUM_WR-1:0];
  assign o_spill_done        = wr_rsp_valid[SPILL];
  assign o_spill_err         = wr_rsp[SPILL].err;

  wdw_dma_rd #(
      .MAX_BURST    (MAX_BURST),
      .MAX_READS    (MAX_READS),
      .BUF_BEATS    (RD_BUF_BEATS),
      .RESTORE_READS(RESTORE_READS),
      .RESTORE_BEATS(RESTORE_BEATS)
  ) u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_axi_arvalid  (o_axi_arvalid),
      .i_axi_arready  (i_axi_arready),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .o_axi_arsize   (o_axi_arsize),
      .o_axi_arburst  (o_axi_arburst),
      .o_axi_aruser   (o_axi_aruser),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (o_axi_rready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (i_axi_rlast),
      .i_req_valid    (rd_req_valid),
      .o_req_ready    (rd_req_ready),
      .i_req          (rd_req),
      .o_valid        (o_rd_valid),
      .i_ready        (i_rd_ready),
      .o_data         (o_rd_data),
      .o_restore_valid(o_restore_valid),
      .i_restore_ready(i_restore_ready),
      .o_restore_data (o_restore_data),
      .i_slot_gen     (i_slot_gen),
      .i_hold         (rd_hold),
      .o_drop_valid   (rd_drop_valid),
      .o_drop_slot    (rd_drop_slot),
      .o_err_valid    (rd_err_valid),
      .o_err_tag      (rd_err_tag)
  );

  wdw_dma_wr #(
      .CLIENTS   (WR_CLIENTS),
      .MAX_BURST (MAX_BURST),
      .MAX_WRITES(MAX_WRITES),
      .BUF_BEATS (WR_BUF_BEATS)
  ) u_wr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awuser (o_axi_awuser),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .i_req_valid  (wr_req_valid),
      .o_req_ready  (wr_req_ready),
      .i_req        (wr_req),
      .i_valid      (wr_valid),
      .o_ready      (wr_ready),
      .i_data       (wr_data),
      .o_rsp_valid  (wr_rsp_valid),
      .o_rsp        (wr_rsp),
      .i_hold       (wr_hold),
      .o_err_valid  (wr_err_valid),
      .o_err_tag    (wr_err_tag)
  );

  // error events
  // R and B each run two stages ahead of their error queue, so they stop while fewer than two
  // entries are free
  assign rd_hold = (rd_errq_count > ERR_COUNT_W'(ERR_DEPTH - 2));
  assign wr_hold = (wr_errq_count > ERR_COUNT_W'(ERR_DEPTH - 2));

  wdw_dma_fifo #(
      .WIDTH($bits(job_tag_t)),
      .DEPTH(ERR_DEPTH)
  ) u_rd_errq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rd_err_valid),
      .i_data (rd_err_tag),
      .i_pop  (rd_errq_pop),
      .o_data (rd_errq_head),
      .o_count(rd_errq_count)
  );

  wdw_dma_fifo #(
      .WIDTH($bits(job_tag_t)),
      .DEPTH(ERR_DEPTH)
  ) u_wr_errq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wr_err_valid),
      .i_data (wr_err_tag),
      .i_pop  (wr_errq_pop),
      .o_data (wr_errq_head),
      .o_count(wr_errq_count)
  );

  assign rd_errq_empty = (rd_errq_count == '0);
  assign wr_errq_empty = (wr_errq_count == '0);

  always_comb begin
    rd_errq_pop = 1'b0;
    wr_errq_pop = 1'b0;
    if (!wr_errq_empty && (rd_errq_empty || !err_pick_write_r)) wr_errq_pop = 1'b1;
    else if (!rd_errq_empty) rd_errq_pop = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid      <= 1'b0;
      o_err            <= '0;
      err_pick_write_r <= 1'b0;
    end else begin
      o_err_valid <= rd_errq_pop || wr_errq_pop;
      if (wr_errq_pop) begin
        o_err.write <= 1'b1;
        o_err.tag   <= wr_errq_head;
      end else if (rd_errq_pop) begin
        o_err.write <= 1'b0;
        o_err.tag   <= rd_errq_head;
      end
      if (rd_errq_pop || wr_errq_pop) err_pick_write_r <= wr_errq_pop;
    end
  end

  // requests open per slot, from acceptance to the last beat or the write response
  always_comb begin
    for (int c = 0; c < NUM_RD; c++) begin
      rd_open[c]  = i_rd_req_valid[c] && o_rd_req_ready[c] && i_rd_req[c].tag.is_job;
      rd_close[c] = o_rd_valid[c] && i_rd_ready[c] && o_rd_data[c].last && o_rd_data[c].tag.is_job;
    end
    for (int c = 0; c < NUM_WR; c++) begin
      wr_open[c]  = i_wr_req_valid[c] && o_wr_req_ready[c] && i_wr_req[c].tag.is_job;
      wr_close[c] = o_wr_rsp_valid[c] && o_wr_rsp[c].tag.is_job;
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic [OPEN_W-1:0] opened;
    logic [OPEN_W-1:0] closed;

    always_comb begin
      opened = '0;
      closed = OPEN_W'(rd_drop_valid && rd_drop_slot == SLOT_W'(s));
      for (int c = 0; c < NUM_RD; c++) begin
        opened += OPEN_W'(rd_open[c] && i_rd_req[c].tag.slot == SLOT_W'(s));
        closed += OPEN_W'(rd_close[c] && o_rd_data[c].tag.slot == SLOT_W'(s));
      end
      for (int c = 0; c < NUM_WR; c++) begin
        opened += OPEN_W'(wr_open[c] && i_wr_req[c].tag.slot == SLOT_W'(s));
        closed += OPEN_W'(wr_close[c] && o_wr_rsp[c].tag.slot == SLOT_W'(s));
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) open_r[s] <= '0;
      else open_r[s] <= open_r[s] + opened - closed;
    end

    assign o_slot_busy[s] = (open_r[s] != '0);

`ifndef SYNTHESIS
    a_open_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(open_r[s]) + 32'(opened) >= 32'(closed))
    else $error("wdw_dma: slot %0d closed more requests than it opened", s);
`endif
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_RD; c++) begin : g_rd_check
    a_rd_request_bytes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_req_valid[c] && o_rd_req_ready[c] |-> i_rd_req[c].nbytes[3:0] == 4'd0)
    else $error("wdw_dma: read client %0d request not in whole beats", c);

    a_rd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rd_valid[c] && !i_rd_ready[c] |=> o_rd_valid[c] && $stable(
        o_rd_data[c]
    ))
    else $error("wdw_dma: read client %0d beat changed while stalled", c);
  end

  for (genvar c = 0; c < NUM_WR; c++) begin : g_wr_check
    a_wr_request_bytes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_req_valid[c] && o_wr_req_ready[c] |-> i_wr_req[c].nbytes[3:0] == 4'd0)
    else $error("wdw_dma: write client %0d request not in whole beats", c);
  end

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> o_rd_req_ready == '0 && o_wr_req_ready == '0 && o_wr_ready == '0
      && !o_spill_req_ready && !o_spill_ready && !o_restore_req_ready
      && !o_axi_rready && !o_axi_bready)
  else $error("wdw_dma: transfer accepted in reset");

  // spill and restore traffic never reaches the job paths
  a_spill_not_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_spill_done |-> !wr_rsp[SPILL].tag.is_job)
  else $error("wdw_dma: spill response with a job tag");

  a_err_job_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid |-> o_err.tag.is_job)
  else $error("wdw_dma: error event without a job tag");

`endif

endmodule
