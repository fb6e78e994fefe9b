module wdw_sched_cpl
  import wdw_pkg::*;
  import wdw_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_push,
    input  cpl_req_t i_push_data,
    output logic     o_space,

    output logic     o_valid,
    input  logic     i_ready,
    output cpl_req_t o_data
);

  localparam int unsigned PTR_W = $clog2(CPL_DEPTH);

  cpl_req_t             entry_r [CPL_DEPTH];
  logic     [PTR_W-1:0] rd_r;
  logic     [PTR_W-1:0] wr_r;
  logic     [  PTR_W:0] count_r;

  assign o_space = count_r < (PTR_W + 1)'(CPL_DEPTH);
  assign o_valid = count_r != '0;
  assign o_data  = entry_r[rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_r    <= '0;
      wr_r    <= '0;
      count_r <= '0;
    end else begin
      if (i_push) wr_r <= wr_r + 1'b1;
      if (o_valid && i_ready) rd_r <= rd_r + 1'b1;
      count_r <= count_r + (PTR_W + 1)'(i_push) - (PTR_W + 1)'(o_valid && i_ready);
    end
  end

  // entries are written before they become visible, so they need no reset
  always_ff @(posedge i_clk) begin
    if (i_push) entry_r[wr_r] <= i_push_data;
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_space)
  else $error("wdw_sched_cpl: completion queue overflow");

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("wdw_sched_cpl: completion request changed before it was taken");
`endif

endmodule
