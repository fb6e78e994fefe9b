module wdw_ring
  import wdw_pkg::*;
  import wdw_dp_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  ring_cfg_t                   i_ring_cfg,
    input  dp_ringctl_t [ NUM_SEGS-1:0] i_ring_ctl,
    input  dp_ring_t    [NUM_LANES-1:0] i_lane_ring,
    output dp_bcast_t   [NUM_LANES-1:0] o_lane_bcast,
    input  logic        [NUM_LANES-1:0] i_lane_xfer_rsp_valid,
    input  xfer_rsp_t   [NUM_LANES-1:0] i_lane_xfer_rsp,
    output logic        [ NUM_SEGS-1:0] o_seg_xfer_rsp_valid,
    output xfer_rsp_t   [ NUM_SEGS-1:0] o_seg_xfer_rsp
);

  ring_car_t [NUM_SEGS-1:0]              seg_exit;
  ring_car_t [NUM_SEGS-1:0]              seg_entry;
  logic      [NUM_SEGS-1:0]              seg_joined;
  ring_car_t                             return_low_r;
  ring_car_t                             return_high_r;
  ring_car_t                             wrap_r;

  logic      [NUM_SEGS-1:0][ALPHA_W-1:0] seg_alpha;
  logic      [NUM_SEGS-1:0][ALPHA_W-1:0] lead_alpha;
  logic      [NUM_SEGS-1:0][  SEG_W-1:0] lead;

  // joins: a pair or all four segments form one ring, closed through a return register
  always_comb begin
    seg_joined[0] = i_ring_cfg.join_all || i_ring_cfg.join_low;
    seg_joined[1] = i_ring_cfg.join_all || i_ring_cfg.join_low;
    seg_joined[2] = i_ring_cfg.join_all || i_ring_cfg.join_high;
    seg_joined[3] = i_ring_cfg.join_all || i_ring_cfg.join_high;

    seg_entry[0]  = i_ring_cfg.join_all ? wrap_r : return_low_r;
    seg_entry[1]  = seg_exit[0];
    seg_entry[2]  = i_ring_cfg.join_all ? seg_exit[1] : return_high_r;
    seg_entry[3]  = seg_exit[2];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      return_low_r  <= '0;
      return_high_r <= '0;
      wrap_r        <= '0;
    end else begin
      return_low_r  <= i_ring_ctl[1].zero ? '0 : seg_exit[1];
      return_high_r <= i_ring_ctl[3].zero ? '0 : seg_exit[3];
      wrap_r        <= i_ring_ctl[3].zero ? '0 : seg_exit[3];
    end
  end

  // a joined ring broadcasts the alpha of its first segment
  always_comb begin
    lead[0] = 2'd0;
    lead[1] = (i_ring_cfg.join_all || i_ring_cfg.join_low) ? 2'd0 : 2'd1;
    lead[2] = i_ring_cfg.join_all ? 2'd0 : 2'd2;
    lead[3] = i_ring_cfg.join_all ? 2'd0 : i_ring_cfg.join_high ? 2'd2 : 2'd3;
    for (int seg = 0; seg < NUM_SEGS; seg++) begin
      lead_alpha[seg] = seg_alpha[lead[seg]];
    end
  end

  for (genvar seg = 0; seg < NUM_SEGS; seg++) begin : g_seg
    wdw_ring_seg u_seg (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_ring_ctl           (i_ring_ctl[seg]),
        .i_joined             (seg_joined[seg]),
        .i_entry              (seg_entry[seg]),
        .o_exit               (seg_exit[seg]),
        .i_lead_alpha         (lead_alpha[seg]),
        .o_alpha              (seg_alpha[seg]),
        .i_lane_ring          (i_lane_ring[seg*LANES_PER_SEG+:LANES_PER_SEG]),
        .o_lane_bcast         (o_lane_bcast[seg*LANES_PER_SEG+:LANES_PER_SEG]),
        .i_lane_xfer_rsp_valid(i_lane_xfer_rsp_valid[seg*LANES_PER_SEG+:LANES_PER_SEG]),
        .i_lane_xfer_rsp      (i_lane_xfer_rsp[seg*LANES_PER_SEG+:LANES_PER_SEG]),
        .o_xfer_rsp_valid     (o_seg_xfer_rsp_valid[seg]),
        .o_xfer_rsp           (o_seg_xfer_rsp[seg])
    );
  end

`ifndef SYNTHESIS
  // ring state of each segment, read only by the zeroization check in wdw_top
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SEGS-1:0] seg_clean;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    seg_clean[0] = g_seg[0].u_seg.clean;
    seg_clean[1] = g_seg[1].u_seg.clean && (return_low_r == '0);
    seg_clean[2] = g_seg[2].u_seg.clean;
    seg_clean[3] = g_seg[3].u_seg.clean && (return_high_r == '0) && (wrap_r == '0);
  end

  a_ring_cfg_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ring_cfg.join_all |-> !(i_ring_cfg.join_low || i_ring_cfg.join_high))
  else $error("wdw_ring: join_all with a pair join");
`endif

endmodule
