bind wdw_lane wdw_gate_record #(
    .UNIT    ("lane"),
    .INSTANCE("g_lane[0].u_lane"),
    .IN_W    ($bits({i_rst_n, i_const, i_uop, i_xfer_valid, i_xfer, i_bcast})),
    .OUT_W   ($bits({o_xfer_rsp_valid, o_xfer_rsp, o_ring}))
) u_gate_record (
    .i_clk    (i_clk),
    .i_inputs ({i_rst_n, i_const, i_uop, i_xfer_valid, i_xfer, i_bcast}),
    .i_outputs({o_xfer_rsp_valid, o_xfer_rsp, o_ring})
);
