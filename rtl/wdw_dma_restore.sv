module wdw_dma_restore
  import wdw_pkg::*;
#(
    parameter  int unsigned BEATS     = 128,
    parameter  int unsigned MAX_BURST = 16,
    localparam int unsigned BURST_W   = $clog2(MAX_BURST + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // room is reserved for a whole burst when it is issued
    input  logic [BURST_W-1:0] i_burst_beats,
    output logic               o_room,
    input  logic               i_reserve,

    input logic         i_push,
    input dma_restore_t i_push_beat,

    output logic         o_valid,
    input  logic         i_ready,
    output dma_restore_t o_data
);

  localparam int unsigned PTR_W = $clog2(BEATS);
  localparam int unsigned COUNT_W = $clog2(BEATS + 1);
  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic last;
    logic err;
  } side_t;

  logic         [      PTR_W-1:0] wr_ptr_r;
  logic         [      PTR_W-1:0] rd_ptr_r;
  logic         [    COUNT_W-1:0] stored_r;
  logic         [    COUNT_W-1:0] space_r;
  logic         [    COUNT_W-1:0] awaited_r;
  side_t                          side_r       [BEATS];
  logic                           read;
  logic                           read_valid_r;
  side_t                          read_side_r;
  logic         [     DATA_W-1:0] read_data;
  dma_restore_t                   out_in;
  logic         [OUT_COUNT_W-1:0] out_count;

  // reservation: space_r is free, awaited_r requested and not yet arrived, stored_r in the RAM
  assign o_room = (space_r >= COUNT_W'(i_burst_beats));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      space_r   <= COUNT_W'(BEATS);
      awaited_r <= '0;
    end else begin
      space_r <= space_r - (i_reserve ? COUNT_W'(i_burst_beats) : '0) + COUNT_W'(read);
      awaited_r <= awaited_r + (i_reserve ? COUNT_W'(i_burst_beats) : '0) - COUNT_W'(i_push);
    end
  end

  // beat memory
  for (genvar half = 0; half < 2; half++) begin : g_ram
    wdw_ram_1r1w #(
        .DEPTH(BEATS),
        .WIDTH(HALF_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (i_push),
        .i_wr_addr(wr_ptr_r),
        .i_wr_data(i_push_beat.data[half*HALF_W+:HALF_W]),
        .i_rd_en  (read),
        .i_rd_addr(rd_ptr_r),
        .o_rd_data(read_data[half*HALF_W+:HALF_W])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_push) side_r[wr_ptr_r] <= '{last: i_push_beat.last, err: i_push_beat.err};
  end

  // a beat is read only into an output queue with room for it and the beat in flight
  assign read = (stored_r != '0) && (32'(out_count) + 32'(read_valid_r) < OUT_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      stored_r     <= '0;
      read_valid_r <= 1'b0;
    end else begin
      if (i_push) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (read) rd_ptr_r <= rd_ptr_r + 1'b1;
      stored_r     <= stored_r + COUNT_W'(i_push) - COUNT_W'(read);
      read_valid_r <= read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) read_side_r <= side_r[rd_ptr_r];
  end

  // output queue
  assign out_in = '{data: read_data, last: read_side_r.last, err: read_side_r.err};

  wdw_dma_fifo #(
      .WIDTH($bits(dma_restore_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (read_valid_r),
      .i_data (out_in),
      .i_pop  (o_valid && i_ready),
      .o_data (o_data),
      .o_count(out_count)
  );

  assign o_valid = (out_count != '0);

`ifndef SYNTHESIS
  initial begin
    if (BEATS != (1 << PTR_W)) $error("wdw_dma_restore: BEATS must be a power of two");
  end

  a_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(space_r) + 32'(awaited_r) + 32'(stored_r) == BEATS)
  else $error("wdw_dma_restore: buffer beats not accounted for");

  a_reserve_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> o_room)
  else $error("wdw_dma_restore: burst issued without room reserved");

  a_push_awaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> awaited_r != '0)
  else $error("wdw_dma_restore: beat arrived that was not requested");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> stored_r != COUNT_W'(BEATS))
  else $error("wdw_dma_restore: buffer overflow");

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("wdw_dma_restore: beat changed while stalled");
`endif

endmodule
