module wdw_dma_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = $clog2(DEPTH)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  logic [  WIDTH-1:0] entry_r [DEPTH];
  logic [  PTR_W-1:0] head_r;
  logic [  PTR_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) tail_r <= next_ptr(tail_r);
      if (i_pop) head_r <= next_ptr(head_r);
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // storage is not reset
  always_ff @(posedge i_clk) begin
    if (i_push) entry_r[tail_r] <= i_data;
  end

  assign o_data  = entry_r[head_r];
  assign o_count = count_r;

`ifndef SYNTHESIS
  initial begin
    if (DEPTH < 2) $error("wdw_dma_fifo: DEPTH must be at least 2");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (count_r != COUNT_W'(DEPTH) || i_pop))
  else $error("wdw_dma_fifo: push into a full fifo");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> count_r != '0)
  else $error("wdw_dma_fifo: pop from an empty fifo");
`endif

endmodule
