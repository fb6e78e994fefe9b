module wdw_lane
  import wdw_pkg::*;
  import wdw_primes_pkg::*;
  import wdw_dp_pkg::*;
#(
    parameter int unsigned LANE_INDEX   = 0,
    parameter bit          WDW_HAS_4096 = 1'b1
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  dp_uop_t   i_uop,
    input  logic      i_xfer_valid,
    input  xfer_req_t i_xfer,
    output logic      o_xfer_rsp_valid,
    output xfer_rsp_t o_xfer_rsp,
    output dp_ring_t  o_ring,
    input  dp_bcast_t i_bcast
);

  localparam int unsigned TABLE_ROWS = NUM_CLASSES * MAX_SLOTS;
  localparam int unsigned SEGMENT = LANE_INDEX / LANES_PER_SEG;
  localparam int unsigned SEG_LANE = LANE_INDEX % LANES_PER_SEG;

  // per-lane channel tables, indexed by class and slot

  function automatic int unsigned channel_of(cls_e cls, int unsigned slot);
    return slot * cls_lanes(cls) + LANE_INDEX % cls_lanes(cls);
  endfunction

  function automatic logic [2*TABLE_ROWS*OFFSET_W-1:0] build_offsets();
    logic [2*TABLE_ROWS*OFFSET_W-1:0] table_bits;
    int unsigned channel;
    table_bits = '0;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
        channel = channel_of(cls_e'(cls), slot);
        if (channel >= cls_channels(cls_e'(cls))) channel = 0;
        for (int unsigned basis = 0; basis < 2; basis++) begin
          table_bits[((cls*MAX_SLOTS+slot)*2+basis)*OFFSET_W+:OFFSET_W] =
              PRIME_OFFSET[2*channel+basis];
        end
      end
    end
    return table_bits;
  endfunction

  function automatic logic [TABLE_ROWS*TAG_W-1:0] build_tags();
    logic [TABLE_ROWS*TAG_W-1:0] table_bits;
    table_bits = '0;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
        table_bits[(cls*MAX_SLOTS+slot)*TAG_W+:TAG_W] = TAG_W'(channel_of(cls_e'(cls), slot));
      end
    end
    return table_bits;
  endfunction

  function automatic logic [TABLE_ROWS-1:0] build_present();
    logic [TABLE_ROWS-1:0] table_bits;
    table_bits = '0;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
        table_bits[cls*MAX_SLOTS+slot] = channel_of(cls_e'(cls), slot) < cls_channels(cls_e'(cls));
      end
    end
    return table_bits;
  endfunction

  function automatic logic [NUM_CLASSES-1:0] build_lead();
    logic [NUM_CLASSES-1:0] table_bits;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      table_bits[cls] = (LANE_INDEX % cls_lanes(cls_e'(cls))) == 0;
    end
    return table_bits;
  endfunction

  localparam logic [2*TABLE_ROWS*OFFSET_W-1:0] OFFSETS = build_offsets();
  localparam logic [TABLE_ROWS*TAG_W-1:0] TAGS = build_tags();
  localparam logic [TABLE_ROWS-1:0] PRESENT = build_present();
  localparam logic [NUM_CLASSES-1:0] JOB_LANE_ZERO = build_lead();

  // the lane-specific constants are wired into one shared datapath
  wdw_lane_core u_core (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_offsets       (OFFSETS),
      .i_tags          (TAGS),
      .i_present       (PRESENT),
      .i_job_lane_zero (JOB_LANE_ZERO),
      .i_segment       (SEG_W'(SEGMENT)),
      .i_seg_lane      (LANE_W'(SEG_LANE)),
      .i_uop           (i_uop),
      .i_xfer_valid    (i_xfer_valid),
      .i_xfer          (i_xfer),
      .o_xfer_rsp_valid(o_xfer_rsp_valid),
      .o_xfer_rsp      (o_xfer_rsp),
      .o_ring          (o_ring),
      .i_bcast         (i_bcast)
  );

  // the worst lane's constant slice must fit in both builds
  if (cslice_need(WDW_HAS_4096) > CONST_WORDS) begin : g_const_overflow
    $error("wdw_lane: constant slice needs %0d words", cslice_need(WDW_HAS_4096));
  end

endmodule

