module wdw_dma_rbuf
  import wdw_pkg::*;
#(
    parameter int unsigned CLIENTS = NUM_RD,
    parameter int unsigned BEATS = 16,
    localparam int unsigned CLIENT_W = $clog2(CLIENTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                      i_push,
    input logic       [CLIENT_W-1:0] i_push_client,
    input dma_rdata_t                i_push_beat,

    // a beat left the shared memory for its client's output queue
    output logic [CLIENTS-1:0] o_free,

    output logic       [CLIENTS-1:0] o_valid,
    input  logic       [CLIENTS-1:0] i_ready,
    output dma_rdata_t [CLIENTS-1:0] o_data
);

  localparam int unsigned DEPTH = CLIENTS * BEATS;
  localparam int unsigned PTR_W = $clog2(BEATS);
  localparam int unsigned RAM_ADDR_W = $clog2(DEPTH);
  localparam int unsigned STORED_W = $clog2(BEATS + 1);
  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic     last;
    logic     err;
    job_tag_t tag;
  } side_t;

  logic       [   CLIENTS-1:0][      PTR_W-1:0] wr_ptr_r;
  logic       [   CLIENTS-1:0][      PTR_W-1:0] rd_ptr_r;
  logic       [   CLIENTS-1:0][   STORED_W-1:0] stored_r;
  side_t                                        side_r        [DEPTH];

  logic       [RAM_ADDR_W-1:0]                  wr_addr;
  logic       [RAM_ADDR_W-1:0]                  rd_addr;
  logic       [   CLIENTS-1:0]                  eligible;
  logic       [   CLIENTS-1:0]                  pick;
  logic       [  CLIENT_W-1:0]                  pick_index;
  logic       [  CLIENT_W-1:0]                  rr_last_r;
  logic                                         read_valid_r;
  logic       [  CLIENT_W-1:0]                  read_client_r;
  side_t                                        read_side_r;
  logic       [    DATA_W-1:0]                  read_data;
  dma_rdata_t                                   out_in;
  logic       [   CLIENTS-1:0][OUT_COUNT_W-1:0] out_count;

  // shared memory, one region per client
  assign wr_addr = {i_push_client, wr_ptr_r[i_push_client]};
  assign rd_addr = {pick_index, rd_ptr_r[pick_index]};

  for (genvar half = 0; half < 2; half++) begin : g_ram
    wdw_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(HALF_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (i_push),
        .i_wr_addr(wr_addr),
        .i_wr_data(i_push_beat.data[half*HALF_W+:HALF_W]),
        .i_rd_en  (pick != '0),
        .i_rd_addr(rd_addr),
        .o_rd_data(read_data[half*HALF_W+:HALF_W])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_push)
      side_r[wr_addr] <= '{last: i_push_beat.last, err: i_push_beat.err, tag: i_push_beat.tag};
  end

  // a region is read only into an output queue with room for the beat in flight
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      eligible[c] = (stored_r[c] != '0)
          && (32'(out_count[c]) + 32'(read_valid_r && read_client_r == CLIENT_W'(c)) < OUT_DEPTH);
    end
    pick = '0;
    pick_index = '0;
    for (int step = 1; step <= CLIENTS; step++) begin
      logic [CLIENT_W-1:0] c;
      c = rr_last_r + CLIENT_W'(step);
      if (eligible[c] && pick == '0) begin
        pick[c] = 1'b1;
        pick_index = c;
      end
    end
  end

  assign o_free = pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      stored_r      <= '0;
      rr_last_r     <= '0;
      read_valid_r  <= 1'b0;
      read_client_r <= '0;
    end else begin
      if (i_push) wr_ptr_r[i_push_client] <= wr_ptr_r[i_push_client] + 1'b1;
      if (pick != '0) begin
        rd_ptr_r[pick_index] <= rd_ptr_r[pick_index] + 1'b1;
        rr_last_r <= pick_index;
      end
      for (int c = 0; c < CLIENTS; c++) begin
        stored_r[c] <= stored_r[c] + STORED_W'(i_push && i_push_client == CLIENT_W'(c))
            - STORED_W'(pick[c]);
      end
      read_valid_r  <= (pick != '0);
      read_client_r <= pick_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick != '0) read_side_r <= side_r[rd_addr];
  end

  // output queues
  assign out_in = '{
          data: read_data,
          last: read_side_r.last,
          err: read_side_r.err,
          tag: read_side_r.tag
      };

  for (genvar c = 0; c < CLIENTS; c++) begin : g_out
    wdw_dma_fifo #(
        .WIDTH($bits(dma_rdata_t)),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (read_valid_r && read_client_r == CLIENT_W'(c)),
        .i_data (out_in),
        .i_pop  (o_valid[c] && i_ready[c]),
        .o_data (o_data[c]),
        .o_count(out_count[c])
    );

    assign o_valid[c] = (out_count[c] != '0);

`ifndef SYNTHESIS
    a_region_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_push && i_push_client == CLIENT_W'(c) |-> stored_r[c] != STORED_W'(BEATS))
    else $error("wdw_dma_rbuf: client %0d region overflow", c);
`endif
  end

`ifndef SYNTHESIS
  initial begin
    if (BEATS != (1 << PTR_W) || CLIENTS != (1 << CLIENT_W)) begin
      $error("wdw_dma_rbuf: CLIENTS and BEATS must be powers of two");
    end
  end
`endif

endmodule
