module wdw_dma_rd
  import wdw_pkg::*;
#(
    parameter int unsigned MAX_BURST = 16,
    parameter int unsigned MAX_READS = 16,
    parameter int unsigned BUF_BEATS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic                o_axi_arvalid,
    input  logic                i_axi_arready,
    output logic [AXI_ID_W-1:0] o_axi_arid,
    output logic [  ADDR_W-1:0] o_axi_araddr,
    output logic [         7:0] o_axi_arlen,
    output logic [         2:0] o_axi_arsize,
    output logic [         1:0] o_axi_arburst,
    output logic [   RID_W-1:0] o_axi_aruser,
    input  logic                i_axi_rvalid,
    output logic                o_axi_rready,
    input  logic [AXI_ID_W-1:0] i_axi_rid,
    input  logic [  DATA_W-1:0] i_axi_rdata,
    input  logic [         1:0] i_axi_rresp,
    input  logic                i_axi_rlast,

    input  logic       [NUM_RD-1:0] i_req_valid,
    output logic       [NUM_RD-1:0] o_req_ready,
    input  dma_req_t   [NUM_RD-1:0] i_req,
    output logic       [NUM_RD-1:0] o_valid,
    input  logic       [NUM_RD-1:0] i_ready,
    output dma_rdata_t [NUM_RD-1:0] o_data,

    input logic [NUM_SLOTS-1:0][GEN_W-1:0] i_slot_gen,
    input logic                            i_hold,

    output logic                  o_drop_valid,
    output logic     [SLOT_W-1:0] o_drop_slot,
    output logic                  o_err_valid,
    output job_tag_t              o_err_tag
);

  localparam int unsigned BEATS_W = DMA_LEN_W - 4 + 1;
  localparam int unsigned BURST_W = $clog2(MAX_BURST + 1);
  localparam int unsigned SPACE_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned READS_W = $clog2(MAX_READS + 1);
  localparam int unsigned CLIENT_W = $clog2(NUM_RD);
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned INFO_W = $bits(job_tag_t) + 1;
  localparam int unsigned INFO_COUNT_W = $clog2(MAX_READS + 1);

  typedef struct packed {
    job_tag_t tag;
    logic     req_last;
  } burst_info_t;

  // request splitting
  logic        [  NUM_RD-1:0]              active_r;
  logic        [  NUM_RD-1:0][ ADDR_W-1:0] addr_r;
  logic        [  NUM_RD-1:0][BEATS_W-1:0] beats_left_r;
  job_tag_t    [  NUM_RD-1:0]              tag_r;
  logic        [  NUM_RD-1:0][  RID_W-1:0] rid_r;
  logic        [  NUM_RD-1:0][SPACE_W-1:0] space_r;
  logic        [  NUM_RD-1:0][BURST_W-1:0] burst_beats;
  logic        [  NUM_RD-1:0]              burst_fresh_r;
  logic        [  NUM_RD-1:0]              burst_last_r;
  logic        [  NUM_RD-1:0]              eligible;
  logic        [  NUM_RD-1:0]              grant;
  logic        [CLIENT_W-1:0]              grant_index;
  logic        [CLIENT_W-1:0]              rr_last_r;
  logic                                    ar_load;
  logic        [ READS_W-1:0]              reads_r;

  // burst bookkeeping per ID
  logic        [  NUM_RD-1:0]              info_push;
  logic        [  NUM_RD-1:0]              info_pop;
  burst_info_t [  NUM_RD-1:0]              info_head;
  logic        [  NUM_RD-1:0]              info_empty;
  logic        [  NUM_RD-1:0]              info_full;

  // registered R beat
  logic                                    r_valid_r;
  logic        [CLIENT_W-1:0]              r_client_r;
  logic        [  DATA_W-1:0]              r_data_r;
  logic                                    r_err_r;
  logic                                    r_last_r;
  burst_info_t                             r_info;
  logic                                    r_dead;
  logic                                    r_req_end;
  logic        [  NUM_RD-1:0]              req_err_r;

  // client beat buffers
  dma_rdata_t                              beat_in;
  logic        [  NUM_RD-1:0]              beat_free;
  logic        [  NUM_RD-1:0]              beat_drop;

  // burst length: remaining beats, the 4 KB page and the burst limit
  for (genvar c = 0; c < NUM_RD; c++) begin : g_split
    logic [BEATS_W-1:0] to_page;
    logic [BEATS_W-1:0] limit;
    logic [BURST_W-1:0] burst_next;

    assign to_page = BEATS_W'(PAGE_BEATS) - BEATS_W'(addr_r[c][11:4]);
    assign limit = (to_page < BEATS_W'(MAX_BURST)) ? to_page : BEATS_W'(MAX_BURST);
    assign burst_next = (beats_left_r[c] < limit) ? BURST_W'(beats_left_r[c]) : BURST_W'(limit);

    // the length is registered to keep the page arithmetic off the issue path, so a client is
    // eligible again two cycles after each change of its request
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        burst_fresh_r[c] <= 1'b0;
        burst_beats[c]   <= '0;
        burst_last_r[c]  <= 1'b0;
      end else begin
        burst_fresh_r[c] <= active_r[c] && !grant[c] && !(i_req_valid[c] && o_req_ready[c]);
        burst_beats[c]   <= burst_next;
        burst_last_r[c]  <= (beats_left_r[c] == BEATS_W'(burst_next));
      end
    end
    assign eligible[c] = active_r[c] && burst_fresh_r[c] && !info_full[c] && (space_r[c] >= SPACE_W'(burst_beats[c]));
  end

  // round-robin issue
  assign ar_load = !o_axi_arvalid || i_axi_arready;

  always_comb begin
    grant = '0;
    grant_index = '0;
    for (int step = 1; step <= NUM_RD; step++) begin
      logic [CLIENT_W-1:0] c;
      c = rr_last_r + CLIENT_W'(step);
      if (ar_load && reads_r < READS_W'(MAX_READS) && eligible[c] && grant == '0) begin
        grant[c] = 1'b1;
        grant_index = CLIENT_W'(c);
      end
    end
  end

  for (genvar c = 0; c < NUM_RD; c++) begin : g_request
    // nothing is accepted while the unit is held in reset
    assign o_req_ready[c] = !active_r[c] && i_rst_n;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r[c]     <= 1'b0;
        addr_r[c]       <= '0;
        beats_left_r[c] <= '0;
        tag_r[c]        <= '0;
        rid_r[c]        <= '0;
      end else if (i_req_valid[c] && o_req_ready[c]) begin
        active_r[c]     <= 1'b1;
        addr_r[c]       <= i_req[c].addr;
        beats_left_r[c] <= BEATS_W'(i_req[c].nbytes >> 4);
        tag_r[c]        <= i_req[c].tag;
        rid_r[c]        <= i_req[c].rid;
      end else if (grant[c]) begin
        active_r[c]     <= !burst_last_r[c];
        addr_r[c]       <= addr_r[c] + (ADDR_W'(burst_beats[c]) << 4);
        beats_left_r[c] <= beats_left_r[c] - BEATS_W'(burst_beats[c]);
      end
    end

    // beats reserved in the client buffer at issue and freed when delivered or dropped
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        space_r[c] <= SPACE_W'(BUF_BEATS);
      end else begin
        space_r[c] <= space_r[c] - (grant[c] ? SPACE_W'(burst_beats[c]) : '0)
            + SPACE_W'(beat_free[c]) + SPACE_W'(beat_drop[c]);
      end
    end

    logic [INFO_COUNT_W-1:0] info_count;

    assign info_push[c] = grant[c];

    wdw_dma_fifo #(
        .WIDTH(INFO_W),
        .DEPTH(MAX_READS)
    ) u_info (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (info_push[c]),
        .i_data ({tag_r[c], burst_last_r[c]}),
        .i_pop  (info_pop[c]),
        .o_data (info_head[c]),
        .o_count(info_count)
    );

    assign info_empty[c] = (info_count == '0);
    assign info_full[c]  = (info_count == INFO_COUNT_W'(MAX_READS));

`ifndef SYNTHESIS
    a_request_shape :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[c] && o_req_ready[c] |-> i_req[c].addr[3:0] == 4'd0
        && i_req[c].nbytes[3:0] == 4'd0 && i_req[c].nbytes != '0)
    else $error("wdw_dma_rd: client %0d request not in whole beats", c);

    a_request_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[c] && !o_req_ready[c] |=> i_req_valid[c] && $stable(
        i_req[c]
    ))
    else $error("wdw_dma_rd: client %0d request changed while stalled", c);
`endif
  end

  // address channel register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_axi_arvalid <= 1'b0;
      o_axi_arid    <= '0;
      o_axi_araddr  <= '0;
      o_axi_arlen   <= '0;
      o_axi_aruser  <= '0;
      rr_last_r     <= '0;
    end else if (ar_load) begin
      o_axi_arvalid <= (grant != '0);
      if (grant != '0) begin
        o_axi_arid   <= AXI_ID_W'(grant_index);
        o_axi_araddr <= addr_r[grant_index];
        o_axi_arlen  <= 8'(burst_beats[grant_index] - 1'b1);
        o_axi_aruser <= rid_r[grant_index];
        rr_last_r    <= grant_index;
      end
    end
  end

  assign o_axi_arsize  = 3'd4;
  assign o_axi_arburst = 2'b01;

  // reads in flight, counted from issue to the last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r <= '0;
    end else begin
      reads_r <= reads_r + READS_W'(grant != '0) - READS_W'(r_valid_r && r_last_r);
    end
  end

  // read data register
  assign o_axi_rready = !i_hold && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_axi_rvalid && o_axi_rready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid && o_axi_rready) begin
      r_client_r <= CLIENT_W'(i_axi_rid);
      r_data_r   <= i_axi_rdata;
      r_err_r    <= i_axi_rresp[1];
      r_last_r   <= i_axi_rlast;
    end
  end

  // dispatch to the client of the ID
  assign r_info = info_head[r_client_r];
  assign r_dead = r_info.tag.is_job && (i_slot_gen[r_info.tag.slot] != r_info.tag.gen);
  assign r_req_end = r_last_r && r_info.req_last;

  always_comb begin
    beat_in.data = r_err_r ? '0 : r_data_r;
    beat_in.last = r_req_end;
    beat_in.err  = r_err_r;
    beat_in.tag  = r_info.tag;
    for (int c = 0; c < NUM_RD; c++) begin
      info_pop[c]  = r_valid_r && r_last_r && (r_client_r == CLIENT_W'(c));
      beat_drop[c] = r_valid_r && r_dead && (r_client_r == CLIENT_W'(c));
    end
  end

  // one error per failed request, none for a dead generation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_err_r    <= '0;
      o_err_valid  <= 1'b0;
      o_err_tag    <= '0;
      o_drop_valid <= 1'b0;
      o_drop_slot  <= '0;
    end else begin
      o_err_valid  <= 1'b0;
      o_drop_valid <= 1'b0;
      if (r_valid_r) begin
        if (r_req_end) begin
          req_err_r[r_client_r] <= 1'b0;
          o_err_valid <= (req_err_r[r_client_r] || r_err_r) && r_info.tag.is_job && !r_dead;
          o_err_tag <= r_info.tag;
          o_drop_valid <= r_dead;
          o_drop_slot <= r_info.tag.slot;
        end else if (r_err_r) begin
          req_err_r[r_client_r] <= 1'b1;
        end
      end
    end
  end

  // client beat buffers
  wdw_dma_rbuf #(
      .CLIENTS(NUM_RD),
      .BEATS  (BUF_BEATS)
  ) u_rbuf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (r_valid_r && !r_dead),
      .i_push_client(r_client_r),
      .i_push_beat  (beat_in),
      .o_free       (beat_free),
      .o_valid      (o_valid),
      .i_ready      (i_ready),
      .o_data       (o_data)
  );

`ifndef SYNTHESIS
  a_reads_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reads_r <= READS_W'(MAX_READS))
  else $error("wdw_dma_rd: more than %0d reads in flight", MAX_READS);

  a_rid_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid |-> i_axi_rid < AXI_ID_W'(NUM_RD) && i_axi_rresp != 2'b01)
  else $error("wdw_dma_rd: read response with an unused ID or EXOKAY");

  a_r_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> !info_empty[r_client_r])
  else $error("wdw_dma_rd: read data for an ID with no burst outstanding");

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arlen
  ) && $stable(
      o_axi_arid
  ))
  else $error("wdw_dma_rd: AR changed while stalled");

  a_ar_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> 13'(o_axi_araddr[11:0]) + ((13'(o_axi_arlen) + 13'd1) << 4) <= 13'd4096)
  else $error("wdw_dma_rd: burst crosses a 4 KB boundary");

`endif

endmodule
