package wdw_lane_pkg;

  import wdw_pkg::*;
  import wdw_primes_pkg::*;
  import wdw_dp_pkg::*;

  // channels a lane can own: one for one-segment classes, two for two-segment classes and three
  // for four-segment classes
  localparam int unsigned LANE_CHANNELS = 6;
  localparam int unsigned POSITION_W = 3;

  typedef struct packed {
    logic [LANE_CHANNELS-1:0][1:0][OFFSET_W-1:0] offsets;
    logic [NUM_CLASSES-1:0][MAX_SLOTS-1:0]       present;
    logic [NUM_CLASSES-1:0]                      job_lane_zero;
    logic [SEG_W-1:0]                            segment;
    logic [LANE_W-1:0]                           seg_lane;
  } lane_const_t;

  function automatic logic [POSITION_W-1:0] channel_position(cls_e cls,
                                                             logic [SLOT_IDX_W-1:0] slot);
    unique case (cls_segs(
        cls
    ))
      1:       return POSITION_W'(0);
      2:       return POSITION_W'(1) + POSITION_W'(slot[0]);
      default: return POSITION_W'(3) + POSITION_W'(slot);
    endcase
  endfunction

  function automatic int unsigned lane_channel(int unsigned lane, cls_e cls, int unsigned slot);
    return slot * cls_lanes(cls) + lane % cls_lanes(cls);
  endfunction

  function automatic lane_const_t lane_constants(int unsigned lane);
    lane_const_t constants;
    int unsigned channel;
    int unsigned position;
    constants = '0;

    // a position past the last channel takes channel zero, as every absent row does
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
        channel = lane_channel(lane, cls_e'(cls), slot);
        constants.present[cls][slot] = channel < cls_channels(cls_e'(cls));
        if (slot < cls_slots(cls_e'(cls))) begin
          position = int'(channel_position(cls_e'(cls), SLOT_IDX_W'(slot)));
          if (2 * channel + 1 >= NUM_PRIMES) channel = 0;
          for (int unsigned basis = 0; basis < 2; basis++) begin
            constants.offsets[position][basis] = PRIME_OFFSET[2*channel+basis];
          end
        end
      end
      constants.job_lane_zero[cls] = (lane % cls_lanes(cls_e'(cls))) == 0;
    end

    constants.segment  = SEG_W'(lane / LANES_PER_SEG);
    constants.seg_lane = LANE_W'(lane % LANES_PER_SEG);
    return constants;
  endfunction

endpackage
