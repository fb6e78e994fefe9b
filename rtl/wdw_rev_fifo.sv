module wdw_rev_fifo #(
    parameter  int unsigned WIDTH = 33,
    parameter  int unsigned DEPTH = 16,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    output logic [CNT_W-1:0] o_count
);

  logic [WIDTH-1:0] entry_r [DEPTH];
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [CNT_W-1:0] count_r;
  logic             do_push;
  logic             do_pop;

  assign do_pop  = i_pop && (count_r != '0);
  assign do_push = i_push && ((count_r != CNT_W'(DEPTH)) || do_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (do_push) tail_r <= (tail_r == PTR_W'(DEPTH - 1)) ? '0 : tail_r + 1'b1;
      if (do_pop) head_r <= (head_r == PTR_W'(DEPTH - 1)) ? '0 : head_r + 1'b1;
      count_r <= count_r + CNT_W'(do_push) - CNT_W'(do_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (do_push) entry_r[tail_r] <= i_data;
  end

  assign o_valid = (count_r != '0);
  assign o_data  = entry_r[head_r];
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && !i_clear |-> do_push)
  else $error("wdw_rev_fifo: push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop && !i_clear |-> count_r != '0)
  else $error("wdw_rev_fifo: pop from an empty FIFO");
`endif

endmodule
