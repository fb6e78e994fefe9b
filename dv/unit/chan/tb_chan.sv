module tb_chan
  import wdw_pkg::*;
  import wdw_dp_pkg::*;
#(
    parameter bit WDW_HAS_4096 = 1'b1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic [         2:0]            i_ring_cfg,
    input  logic [NUM_SEGS-1:0]            i_op_valid,
    output logic [NUM_SEGS-1:0]            o_op_ready,
    input  logic [NUM_SEGS-1:0][      3:0] i_op_code,
    input  logic [NUM_SEGS-1:0][VAR_W-1:0] i_op_dst,
    input  logic [NUM_SEGS-1:0][VAR_W-1:0] i_op_a,
    input  logic [NUM_SEGS-1:0][VAR_W-1:0] i_op_b,
    input  logic [NUM_SEGS-1:0][     15:0] i_op_imm,
    input  logic [NUM_SEGS-1:0]            i_op_bit,
    input  logic [NUM_SEGS-1:0][      2:0] i_cls,
    input  logic [NUM_SEGS-1:0]            i_bank,
    output logic [NUM_SEGS-1:0]            o_idle,
    output logic [NUM_SEGS-1:0]            o_op_room,
    output logic [NUM_SEGS-1:0]            o_port_free,
    input  logic [NUM_SEGS-1:0]            i_zero,
    output logic [NUM_SEGS-1:0]            o_zero_done,
    input  logic [NUM_SEGS-1:0][SEG_W-1:0] i_seg_engine,
    input  logic [NUM_SEGS-1:0]            i_seg_active,
    input  logic [NUM_SEGS-1:0]            i_xf_valid,
    input  logic [NUM_SEGS-1:0][      1:0] i_xf_op,
    input  logic [NUM_SEGS-1:0][      3:0] i_xf_mask,
    input  logic [NUM_SEGS-1:0]            i_xf_bank,
    input  logic [NUM_SEGS-1:0][      3:0] i_xf_lane,
    input  logic [NUM_SEGS-1:0][     10:0] i_xf_addr,
    input  logic [NUM_SEGS-1:0][      1:0] i_xf_half,
    input  logic [NUM_SEGS-1:0][     63:0] i_xf_data,
    input  logic [NUM_SEGS-1:0][      1:0] i_xf_src,
    output logic [NUM_SEGS-1:0]            o_rsp_valid,
    output logic [NUM_SEGS-1:0][     63:0] o_rsp_data,
    output logic [NUM_SEGS-1:0][      1:0] o_rsp_src,
    output logic [NUM_SEGS-1:0]            o_alpha_valid,
    output logic [NUM_SEGS-1:0][      7:0] o_alpha,
    output logic [NUM_SEGS-1:0]            o_alpha_b2,
    output logic [NUM_SEGS-1:0]            o_lane_write
);

  ring_cfg_t ring_cfg;

  assign ring_cfg = ring_cfg_t'(i_ring_cfg);

  // one engine per segment, as in the sequencer
  dp_uop_t     [NUM_SEGS-1:0] core_uop;
  dp_ringctl_t [NUM_SEGS-1:0] core_ctl;

  for (genvar seg = 0; seg < NUM_SEGS; seg++) begin : g_engine
    mac_op_t op;

    assign op.op = mac_opcode_e'(i_op_code[seg]);
    assign op.dst = i_op_dst[seg];
    assign op.src_a = i_op_a[seg];
    assign op.src_b = i_op_b[seg];
    assign op.imm = i_op_imm[seg];
    assign op.bit_value = i_op_bit[seg];

    wdw_mme #(
        .SEGMENT(seg)
    ) u_mme (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_op_valid      (i_op_valid[seg]),
        .o_op_ready      (o_op_ready[seg]),
        .i_op            (op),
        .i_cls           (cls_e'(i_cls[seg])),
        .i_bank          (i_bank[seg]),
        .o_uop           (core_uop[seg]),
        .o_ring_ctl      (core_ctl[seg]),
        .o_idle          (o_idle[seg]),
        .o_op_room       (o_op_room[seg]),
        .o_bank_port_free(o_port_free[seg]),
        .i_zero_temps    (i_zero[seg]),
        .o_zero_done     (o_zero_done[seg])
    );
  end

  // per-segment registers of control and transfers
  dp_uop_t     [NUM_SEGS-1:0] seg_uop_r;
  dp_ringctl_t [NUM_SEGS-1:0] ring_ctl_r;
  logic        [NUM_SEGS-1:0] seg_xfer_valid_r;
  xfer_req_t   [NUM_SEGS-1:0] seg_xfer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_uop_r        <= '0;
      ring_ctl_r       <= '0;
      seg_xfer_valid_r <= '0;
    end else begin
      for (int seg = 0; seg < NUM_SEGS; seg++) begin
        seg_uop_r[seg]        <= i_seg_active[seg] ? core_uop[i_seg_engine[seg]] : '0;
        ring_ctl_r[seg]       <= i_seg_active[seg] ? core_ctl[i_seg_engine[seg]] : '0;
        seg_xfer_valid_r[seg] <= i_xf_valid[seg];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < NUM_SEGS; seg++) begin
      seg_xfer_r[seg].op       <= xfer_op_e'(i_xf_op[seg]);
      seg_xfer_r[seg].seg      <= SEG_W'(seg);
      seg_xfer_r[seg].seg_mask <= i_xf_mask[seg];
      seg_xfer_r[seg].bank     <= i_xf_bank[seg];
      seg_xfer_r[seg].lane     <= i_xf_lane[seg];
      seg_xfer_r[seg].addr     <= i_xf_addr[seg];
      seg_xfer_r[seg].half_en  <= i_xf_half[seg];
      seg_xfer_r[seg].data     <= i_xf_data[seg];
      seg_xfer_r[seg].src      <= xfer_src_e'(i_xf_src[seg]);
    end
  end

  // lanes and ring
  dp_ring_t  [NUM_LANES-1:0] lane_ring;
  dp_bcast_t [NUM_LANES-1:0] lane_bcast;
  logic      [NUM_LANES-1:0] lane_rsp_valid;
  xfer_rsp_t [NUM_LANES-1:0] lane_rsp;
  logic      [ NUM_SEGS-1:0] seg_rsp_valid;
  xfer_rsp_t [ NUM_SEGS-1:0] seg_rsp;

  // the worst lane's constant slice must fit in both builds
  if (cslice_need(WDW_HAS_4096) > CONST_WORDS) begin : g_const_overflow
    $error("constant slice needs %0d words", cslice_need(WDW_HAS_4096));
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    wdw_lane u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_const         (wdw_lane_pkg::lane_constants(lane)),
        .i_uop           (seg_uop_r[lane/LANES_PER_SEG]),
        .i_xfer_valid    (seg_xfer_valid_r[lane/LANES_PER_SEG]),
        .i_xfer          (seg_xfer_r[lane/LANES_PER_SEG]),
        .o_xfer_rsp_valid(lane_rsp_valid[lane]),
        .o_xfer_rsp      (lane_rsp[lane]),
        .o_ring          (lane_ring[lane]),
        .i_bcast         (lane_bcast[lane])
    );
  end

  wdw_ring u_ring (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_ring_cfg           (ring_cfg),
      .i_ring_ctl           (ring_ctl_r),
      .i_lane_ring          (lane_ring),
      .o_lane_bcast         (lane_bcast),
      .i_lane_xfer_rsp_valid(lane_rsp_valid),
      .i_lane_xfer_rsp      (lane_rsp),
      .o_seg_xfer_rsp_valid (seg_rsp_valid),
      .o_seg_xfer_rsp       (seg_rsp)
  );

  // observation of responses, alpha and compute writes
  logic [NUM_SEGS-1:0] alpha_done_r;
  logic [NUM_SEGS-1:0] alpha_b2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alpha_done_r <= '0;
      alpha_b2_r   <= '0;
    end else begin
      for (int seg = 0; seg < NUM_SEGS; seg++) begin
        alpha_done_r[seg] <= ring_ctl_r[seg].alpha_done;
        alpha_b2_r[seg]   <= ring_ctl_r[seg].alpha_b2_to_b1;
      end
    end
  end

  always_comb begin
    for (int seg = 0; seg < NUM_SEGS; seg++) begin
      o_rsp_valid[seg]   = seg_rsp_valid[seg];
      o_rsp_data[seg]    = seg_rsp[seg].data;
      o_rsp_src[seg]     = seg_rsp[seg].src;
      o_alpha_valid[seg] = alpha_done_r[seg];
      o_alpha[seg]       = u_ring.seg_alpha[seg];
      o_alpha_b2[seg]    = alpha_b2_r[seg];
      o_lane_write[seg]  = seg_uop_r[seg].valid && seg_uop_r[seg].wr_en;
    end
  end

endmodule
