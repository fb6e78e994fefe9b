bind wdw_ring_seg wdw_gate_record #(
    .UNIT("ring_seg"),
    .INSTANCE("g_seg[0].u_seg"),
    .IN_W($bits(
        {
          i_rst_n,
          i_ring_ctl,
          i_joined,
          i_entry,
          i_lead_alpha,
          i_lane_ring,
          i_lane_xfer_rsp_valid,
          i_lane_xfer_rsp
        }
    )),
    .OUT_W($bits({o_exit, o_alpha, o_lane_bcast, o_xfer_rsp_valid, o_xfer_rsp}))
) u_gate_record (
    .i_clk(i_clk),
    .i_inputs({
      i_rst_n,
      i_ring_ctl,
      i_joined,
      i_entry,
      i_lead_alpha,
      i_lane_ring,
      i_lane_xfer_rsp_valid,
      i_lane_xfer_rsp
    }),
    .i_outputs({o_exit, o_alpha, o_lane_bcast, o_xfer_rsp_valid, o_xfer_rsp})
);
