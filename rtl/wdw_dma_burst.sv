module wdw_dma_burst
  import wdw_pkg::*;
#(
    parameter  int unsigned CLIENTS    = 4,
    parameter  int unsigned MAX_BURST  = 16,
    parameter  int unsigned MAX_BURSTS = 16,
    parameter  bit          ALTERNATE  = 1'b0,
    localparam int unsigned CLIENT_W   = (CLIENTS > 1) ? $clog2(CLIENTS) : 1,
    localparam int unsigned BURST_W    = $clog2(MAX_BURST + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic           [CLIENTS-1:0] i_req_valid,
    output logic           [CLIENTS-1:0] o_req_ready,
    input  dma_burst_req_t [CLIENTS-1:0] i_req,

    input  logic [ CLIENTS-1:0]              i_room,
    input  logic                             i_issue_en,
    output logic [ CLIENTS-1:0]              o_grant,
    output logic [CLIENT_W-1:0]              o_grant_index,
    output logic [ CLIENTS-1:0][BURST_W-1:0] o_burst_beats,

    output logic                o_axi_axvalid,
    input  logic                i_axi_axready,
    output logic [AXI_ID_W-1:0] o_axi_axid,
    output logic [  ADDR_W-1:0] o_axi_axaddr,
    output logic [         7:0] o_axi_axlen,
    output logic [         2:0] o_axi_axsize,
    output logic [         1:0] o_axi_axburst,
    output logic [   RID_W-1:0] o_axi_axuser,

    input  logic     [CLIENTS-1:0] i_info_pop,
    output job_tag_t [CLIENTS-1:0] o_info_tag,
    output logic     [CLIENTS-1:0] o_info_last,
    output logic     [CLIENTS-1:0] o_info_empty
);

  localparam int unsigned BEATS_W = DMA_BEATS_W;
  // with ALTERNATE the last client takes turns with the round robin of the others
  localparam int unsigned OTHERS = ALTERNATE ? CLIENTS - 1 : CLIENTS;
  localparam int unsigned STEP_W = CLIENT_W + 1;
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned INFO_W = $bits(job_tag_t) + 1;
  localparam int unsigned INFO_COUNT_W = $clog2(MAX_BURSTS + 1);

  // request splitting
  logic     [ CLIENTS-1:0]              active_r;
  logic     [ CLIENTS-1:0][ ADDR_W-1:0] addr_r;
  logic     [ CLIENTS-1:0][BEATS_W-1:0] beats_left_r;
  job_tag_t [ CLIENTS-1:0]              tag_r;
  logic     [ CLIENTS-1:0][  RID_W-1:0] rid_r;
  logic     [ CLIENTS-1:0][BURST_W-1:0] burst_beats;
  logic     [ CLIENTS-1:0]              burst_fresh_r;
  logic     [ CLIENTS-1:0]              burst_last_r;
  logic     [ CLIENTS-1:0]              eligible;
  logic     [ CLIENTS-1:0]              grant;
  logic     [CLIENT_W-1:0]              grant_index;
  logic     [CLIENT_W-1:0]              rr_last_r;
  logic                                 alternate_grant;
  logic                                 alternate_last_r;
  logic     [ CLIENTS-1:0]              pick;
  logic     [CLIENT_W-1:0]              pick_index;
  logic                                 ax_load;
  logic     [ CLIENTS-1:0]              info_full;

  // burst length: remaining beats, the 4 KB page and the burst limit
  for (genvar c = 0; c < CLIENTS; c++) begin : g_split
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
    assign eligible[c] = active_r[c] && burst_fresh_r[c] && !info_full[c] && i_room[c];
  end

  // round-robin issue
  assign ax_load = !o_axi_axvalid || i_axi_axready;

  always_comb begin
    pick = '0;
    pick_index = '0;
    for (int step = 1; step <= OTHERS; step++) begin
      logic [STEP_W-1:0] c;
      c = STEP_W'(rr_last_r) + STEP_W'(step);
      if (c >= STEP_W'(OTHERS)) c = c - STEP_W'(OTHERS);
      if (eligible[c[CLIENT_W-1:0]] && pick == '0) begin
        pick[c[CLIENT_W-1:0]] = 1'b1;
        pick_index = c[CLIENT_W-1:0];
      end
    end

    grant = '0;
    grant_index = '0;
    if (ax_load && i_issue_en) begin
      if (ALTERNATE && eligible[CLIENTS-1] && (pick == '0 || !alternate_last_r)) begin
        grant[CLIENTS-1] = 1'b1;
        grant_index = CLIENT_W'(CLIENTS - 1);
      end else begin
        grant = pick;
        grant_index = pick_index;
      end
    end
  end

  assign o_grant = grant;
  assign o_grant_index = grant_index;
  assign o_burst_beats = burst_beats;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_request
    logic [INFO_COUNT_W-1:0] info_count;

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
        beats_left_r[c] <= i_req[c].beats;
        tag_r[c]        <= i_req[c].tag;
        rid_r[c]        <= i_req[c].rid;
      end else if (grant[c]) begin
        active_r[c]     <= !burst_last_r[c];
        addr_r[c]       <= addr_r[c] + (ADDR_W'(burst_beats[c]) << 4);
        beats_left_r[c] <= beats_left_r[c] - BEATS_W'(burst_beats[c]);
      end
    end

    // burst bookkeeping until the response
    wdw_dma_fifo #(
        .WIDTH(INFO_W),
        .DEPTH(MAX_BURSTS)
    ) u_info (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (grant[c]),
        .i_data ({tag_r[c], burst_last_r[c]}),
        .i_pop  (i_info_pop[c]),
        .o_data ({o_info_tag[c], o_info_last[c]}),
        .o_count(info_count)
    );

    assign o_info_empty[c] = (info_count == '0);
    assign info_full[c] = (info_count == INFO_COUNT_W'(MAX_BURSTS));

`ifndef SYNTHESIS
    a_request_shape :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[c] && o_req_ready[c] |-> i_req[c].addr[3:0] == 4'd0 && i_req[c].beats != '0)
    else $error("wdw_dma_burst: client %0d request not in whole beats", c);
`endif
  end

  // address channel register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_axi_axvalid <= 1'b0;
      o_axi_axid    <= '0;
      o_axi_axaddr  <= '0;
      o_axi_axlen   <= '0;
      o_axi_axuser  <= '0;
    end else if (ax_load) begin
      o_axi_axvalid <= (grant != '0);
      if (grant != '0) begin
        o_axi_axid   <= AXI_ID_W'(grant_index);
        o_axi_axaddr <= addr_r[grant_index];
        o_axi_axlen  <= 8'(burst_beats[grant_index] - 1'b1);
        o_axi_axuser <= rid_r[grant_index];
      end
    end
  end

  // turns
  assign alternate_grant = ALTERNATE && grant[CLIENTS-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_last_r        <= '0;
      alternate_last_r <= 1'b0;
    end else if (grant != '0) begin
      alternate_last_r <= alternate_grant;
      if (!alternate_grant) rr_last_r <= grant_index;
    end
  end

  assign o_axi_axsize  = 3'd4;
  assign o_axi_axburst = 2'b01;

`ifndef SYNTHESIS
  a_ax_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_axvalid && !i_axi_axready |=> o_axi_axvalid && $stable(
      o_axi_axaddr
  ) && $stable(
      o_axi_axlen
  ) && $stable(
      o_axi_axid
  ))
  else $error("wdw_dma_burst: address changed while stalled");

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant))
  else $error("wdw_dma_burst: more than one burst granted");

  if (ALTERNATE) begin : g_alternate_check
    // the last client never takes two bursts in a row while another client has one ready
    a_alternate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grant[CLIENTS-1] && pick != '0 |-> !alternate_last_r)
    else $error("wdw_dma_burst: client %0d took two turns in a row", CLIENTS - 1);

    a_others_turn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pick != '0 && ax_load && i_issue_en && alternate_last_r |-> grant == pick)
    else $error("wdw_dma_burst: the other clients lost their turn");
  end

  a_ax_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_axvalid |-> 13'(o_axi_axaddr[11:0]) + ((13'(o_axi_axlen) + 13'd1) << 4) <= 13'd4096)
  else $error("wdw_dma_burst: burst crosses a 4 KB boundary");
`endif

endmodule
