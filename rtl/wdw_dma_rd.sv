module wdw_dma_rd
  import wdw_pkg::*;
#(
    parameter int unsigned MAX_BURST = 16,
    parameter int unsigned MAX_READS = 16,
    parameter int unsigned BUF_BEATS = 16,
    parameter int unsigned RESTORE_READS = 8,
    parameter int unsigned RESTORE_BEATS = 128,
    parameter int unsigned RESTORE_OTHER_READS = 1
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

    // the job clients, then the restore client
    input  logic           [NUM_RD:0] i_req_valid,
    output logic           [NUM_RD:0] o_req_ready,
    input  dma_burst_req_t [NUM_RD:0] i_req,

    output logic       [NUM_RD-1:0] o_valid,
    input  logic       [NUM_RD-1:0] i_ready,
    output dma_rdata_t [NUM_RD-1:0] o_data,

    output logic         o_restore_valid,
    input  logic         i_restore_ready,
    output dma_restore_t o_restore_data,

    input logic [NUM_SLOTS-1:0][GEN_W-1:0] i_slot_gen,
    input logic                            i_hold,

    output logic                  o_drop_valid,
    output logic     [SLOT_W-1:0] o_drop_slot,
    output logic                  o_err_valid,
    output job_tag_t              o_err_tag
);

  localparam int unsigned BURST_W = $clog2(MAX_BURST + 1);
  localparam int unsigned SPACE_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned READS_W = $clog2(MAX_READS + 1);
  localparam int unsigned CLIENTS = NUM_RD + 1;
  localparam int unsigned CLIENT_W = $clog2(CLIENTS);
  localparam int unsigned JOB_CLIENT_W = $clog2(NUM_RD);
  localparam int unsigned RESTORE = NUM_RD;
  localparam int unsigned RESTORE_READS_W = $clog2(RESTORE_READS + 1);

  typedef struct packed {
    job_tag_t tag;
    logic     req_last;
  } burst_info_t;

  // request splitting
  logic         [        CLIENTS-1:0]              room;
  logic         [        CLIENTS-1:0]              grant;
  logic         [        CLIENTS-1:0][BURST_W-1:0] burst_beats;
  logic         [         NUM_RD-1:0][SPACE_W-1:0] space_r;
  logic         [        READS_W-1:0]              reads_r;
  logic         [RESTORE_READS_W-1:0]              restore_reads_r;
  logic                                            restore_room;
  logic                                            restore_busy;
  logic         [        READS_W-1:0]              other_reads;
  logic                                            other_room;

  // burst bookkeeping per ID
  logic         [        CLIENTS-1:0]              info_pop;
  job_tag_t     [        CLIENTS-1:0]              info_tag;
  logic         [        CLIENTS-1:0]              info_last;
  logic         [        CLIENTS-1:0]              info_empty;

  // registered R beat
  logic                                            r_valid_r;
  logic         [       CLIENT_W-1:0]              r_client_r;
  logic         [         DATA_W-1:0]              r_data_r;
  logic                                            r_err_r;
  logic                                            r_last_r;
  burst_info_t                                     r_info;
  logic                                            r_restore;
  logic                                            r_dead;
  logic                                            r_req_end;
  logic         [        CLIENTS-1:0]              req_err_r;

  // client beat buffers
  dma_rdata_t                                      beat_in;
  logic         [         NUM_RD-1:0]              beat_free;
  logic         [         NUM_RD-1:0]              beat_drop;
  dma_restore_t                                    restore_in;

  // requests split into bursts and issued on AR, the restore client taking turns with the others
  wdw_dma_burst #(
      .CLIENTS   (CLIENTS),
      .MAX_BURST (MAX_BURST),
      .MAX_BURSTS(MAX_READS),
      .ALTERNATE (1'b1)
  ) u_burst (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_req_valid),
      .o_req_ready  (o_req_ready),
      .i_req        (i_req),
      .i_room       (room),
      .i_issue_en   (reads_r < READS_W'(MAX_READS)),
      .o_grant      (grant),
      // reads are told apart by their AXI ID, so the grant index is left open
      /* verilator lint_off PINCONNECTEMPTY */
      .o_grant_index(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_burst_beats(burst_beats),
      .o_axi_axvalid(o_axi_arvalid),
      .i_axi_axready(i_axi_arready),
      .o_axi_axid   (o_axi_arid),
      .o_axi_axaddr (o_axi_araddr),
      .o_axi_axlen  (o_axi_arlen),
      .o_axi_axsize (o_axi_arsize),
      .o_axi_axburst(o_axi_arburst),
      .o_axi_axuser (o_axi_aruser),
      .i_info_pop   (info_pop),
      .o_info_tag   (info_tag),
      .o_info_last  (info_last),
      .o_info_empty (info_empty)
  );

  for (genvar c = 0; c < NUM_RD; c++) begin : g_request
    // beats reserved in the client buffer at issue and freed when delivered or dropped
    assign room[c] = (space_r[c] >= SPACE_W'(burst_beats[c])) && other_room;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        space_r[c] <= SPACE_W'(BUF_BEATS);
      end else begin
        space_r[c] <= space_r[c] - (grant[c] ? SPACE_W'(burst_beats[c]) : '0)
            + SPACE_W'(beat_free[c]) + SPACE_W'(beat_drop[c]);
      end
    end

`ifndef SYNTHESIS
    a_request_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[c] && !o_req_ready[c] |=> i_req_valid[c] && $stable(
        i_req[c]
    ))
    else $error("wdw_dma_rd: client %0d request changed while stalled", c);
`endif
  end

  // reads in flight, counted from issue to the last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r <= '0;
    end else begin
      reads_r <= reads_r + READS_W'(grant != '0) - READS_W'(r_valid_r && r_last_r);
    end
  end

  // restore reads, a share of the reads in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restore_reads_r <= '0;
    end else begin
      restore_reads_r <= restore_reads_r + RESTORE_READS_W'(grant[RESTORE])
          - RESTORE_READS_W'(r_valid_r && r_last_r && r_restore);
    end
  end

  assign room[RESTORE] = restore_room && (restore_reads_r < RESTORE_READS_W'(RESTORE_READS));

  // R is shared in proportion to the beats in flight, so alternating turns on AR alone leaves
  // the restore below 12 bytes per cycle beside busy job clients. The others are held to
  // RESTORE_OTHER_READS reads in flight from the restore's acceptance until its last beat.
  assign restore_busy = !o_req_ready[RESTORE] || (restore_reads_r != '0);
  assign other_reads = reads_r - READS_W'(restore_reads_r);
  assign other_room = !restore_busy || (other_reads < READS_W'(RESTORE_OTHER_READS));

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
  assign r_info = '{tag: info_tag[r_client_r], req_last: info_last[r_client_r]};
  assign r_restore = (r_client_r == CLIENT_W'(RESTORE));
  assign r_dead = !r_restore && r_info.tag.is_job && (i_slot_gen[r_info.tag.slot] != r_info.tag.gen);
  assign r_req_end = r_last_r && r_info.req_last;

  always_comb begin
    beat_in.data = r_err_r ? '0 : r_data_r;
    beat_in.last = r_req_end;
    beat_in.err  = r_err_r;
    beat_in.tag  = r_info.tag;
    for (int c = 0; c < CLIENTS; c++) begin
      info_pop[c] = r_valid_r && r_last_r && (r_client_r == CLIENT_W'(c));
    end
    for (int c = 0; c < NUM_RD; c++) begin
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
      .i_push       (r_valid_r && !r_dead && !r_restore),
      .i_push_client(r_client_r[JOB_CLIENT_W-1:0]),
      .i_push_beat  (beat_in),
      .o_free       (beat_free),
      .o_valid      (o_valid),
      .i_ready      (i_ready),
      .o_data       (o_data)
  );

  // restore buffer, with every requested beat reserved at issue
  assign restore_in = '{
          data: r_err_r ? '0 : r_data_r,
          last: r_req_end,
          err: r_err_r || req_err_r[RESTORE]
      };

  wdw_dma_restore #(
      .BEATS    (RESTORE_BEATS),
      .MAX_BURST(MAX_BURST)
  ) u_restore (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_burst_beats(burst_beats[RESTORE]),
      .o_room       (restore_room),
      .i_reserve    (grant[RESTORE]),
      .i_push       (r_valid_r && r_restore),
      .i_push_beat  (restore_in),
      .o_valid      (o_restore_valid),
      .i_ready      (i_restore_ready),
      .o_data       (o_restore_data)
  );

`ifndef SYNTHESIS
  a_restore_reads_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restore_reads_r <= RESTORE_READS_W'(RESTORE_READS))
  else $error("wdw_dma_rd: more than %0d restore reads in flight", RESTORE_READS);

  a_restore_reads_within :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) READS_W'(restore_reads_r) <= reads_r)
  else $error("wdw_dma_rd: restore reads not counted among the reads in flight");

  a_restore_not_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_valid_r && r_restore |-> !r_info.tag.is_job)
  else $error("wdw_dma_rd: restore beat with a job tag");

  a_restore_others :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restore_busy && (grant[NUM_RD-1:0] != '0) |-> other_reads < READS_W'(RESTORE_OTHER_READS))
  else $error("wdw_dma_rd: more than %0d other reads issued during a restore", RESTORE_OTHER_READS);

  a_reads_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reads_r <= READS_W'(MAX_READS))
  else $error("wdw_dma_rd: more than %0d reads in flight", MAX_READS);

  a_rid_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid |-> i_axi_rid < AXI_ID_W'(CLIENTS) && i_axi_rresp != 2'b01)
  else $error("wdw_dma_rd: read response with an unused ID or EXOKAY");

  a_r_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> !info_empty[r_client_r])
  else $error("wdw_dma_rd: read data for an ID with no burst outstanding");
`endif

endmodule
