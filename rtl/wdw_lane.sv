module wdw_lane
  import wdw_pkg::*;
  import wdw_dp_pkg::*;
  import wdw_lane_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  lane_const_t i_const,
    input  dp_uop_t     i_uop,
    input  logic        i_xfer_valid,
    input  xfer_req_t   i_xfer,
    output logic        o_xfer_rsp_valid,
    output xfer_rsp_t   o_xfer_rsp,
    output dp_ring_t    o_ring,
    input  dp_bcast_t   i_bcast
);

  // the lane position arrives as constant ports, so every lane is one module in synthesis
  wdw_lane_core u_core (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_offsets       (i_const.offsets),
      .i_present       (i_const.present),
      .i_job_lane_zero (i_const.job_lane_zero),
      .i_segment       (i_const.segment),
      .i_seg_lane      (i_const.seg_lane),
      .i_uop           (i_uop),
      .i_xfer_valid    (i_xfer_valid),
      .i_xfer          (i_xfer),
      .o_xfer_rsp_valid(o_xfer_rsp_valid),
      .o_xfer_rsp      (o_xfer_rsp),
      .o_ring          (o_ring),
      .i_bcast         (i_bcast)
  );

`ifndef SYNTHESIS
  logic            xfer_read;
  xfer_src_e [1:0] read_src_r;

  assign xfer_read = i_xfer_valid && (i_xfer.op == XF_READ) && (i_xfer.lane == i_const.seg_lane);

  always_ff @(posedge i_clk) begin
    read_src_r <= {read_src_r[0], i_xfer.src};
  end

  a_const_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_const))
  else $error("wdw_lane %0d.%0d: constants changed", i_const.segment, i_const.seg_lane);

  a_read_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(xfer_read, 2) |-> o_xfer_rsp_valid)
  else $error("wdw_lane %0d.%0d: read not answered", i_const.segment, i_const.seg_lane);

  a_answer_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_xfer_rsp_valid |-> $past(xfer_read, 2))
  else $error("wdw_lane %0d.%0d: answer without a read", i_const.segment, i_const.seg_lane);

  a_answer_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xfer_rsp_valid |-> (o_xfer_rsp.src == read_src_r[1]))
  else $error("wdw_lane %0d.%0d: answer to another source", i_const.segment, i_const.seg_lane);

  a_uop_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_uop.valid && (i_uop.rd_en || i_uop.wr_en || i_uop.mul_en || i_uop.cst_en)) |->
      (i_uop.cls != CLS_NONE))
  else $error("wdw_lane %0d.%0d: operation without a class", i_const.segment, i_const.seg_lane);
`endif

endmodule
