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

  typedef struct packed {
    logic              valid;
    logic              row;
    logic [TAG_W-1:0]  tag;
    logic [WORD_W-1:0] value;
  } car_t;

  localparam int unsigned LAST = LANES_PER_SEG - 1;

  car_t [NUM_LANES-1:0] car_r;
  car_t [NUM_LANES-1:0] upstream;
  car_t                 return_low_r;
  car_t                 return_high_r;
  car_t                 wrap_r;

  // segment inputs: own ring, closed early for one-segment classes, partner or previous segment
  function automatic car_t own_input(int unsigned seg, short_ring_e short_ring,
                                     car_t [NUM_LANES-1:0] cars);
    unique case (short_ring)
      SHORT_9:  return cars[seg*LANES_PER_SEG+8];
      SHORT_13: return cars[seg*LANES_PER_SEG+12];
      default:  return cars[seg*LANES_PER_SEG+LAST];
    endcase
  endfunction

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      upstream[lane] = car_r[(lane+NUM_LANES-1)%NUM_LANES];
    end
    upstream[0] = i_ring_cfg.join_all ? wrap_r :
        i_ring_cfg.join_low ? return_low_r : own_input(0, i_ring_ctl[0].short_ring, car_r);
    upstream[LANES_PER_SEG] = (i_ring_cfg.join_all || i_ring_cfg.join_low) ? car_r[LAST] :
        own_input(1, i_ring_ctl[1].short_ring, car_r);
    upstream[2*LANES_PER_SEG] = i_ring_cfg.join_all ? car_r[LANES_PER_SEG+LAST] :
        i_ring_cfg.join_high ? return_high_r : own_input(2, i_ring_ctl[2].short_ring, car_r);
    upstream[3*LANES_PER_SEG] = (i_ring_cfg.join_all || i_ring_cfg.join_high) ?
        car_r[2*LANES_PER_SEG+LAST] : own_input(3, i_ring_ctl[3].short_ring, car_r);
  end

  // ring registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      car_r         <= '0;
      return_low_r  <= '0;
      return_high_r <= '0;
      wrap_r        <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (i_ring_ctl[lane/LANES_PER_SEG].zero) begin
          car_r[lane] <= '0;
        end else if (i_lane_ring[lane].inject) begin
          car_r[lane] <= '{
              valid: i_lane_ring[lane].valid,
              row: i_lane_ring[lane].row,
              tag: i_lane_ring[lane].tag,
              value: i_lane_ring[lane].value
          };
        end else begin
          car_r[lane] <= upstream[lane];
        end
      end
      return_low_r  <= i_ring_ctl[1].zero ? '0 : car_r[LANES_PER_SEG+LAST];
      return_high_r <= i_ring_ctl[3].zero ? '0 : car_r[3*LANES_PER_SEG+LAST];
      wrap_r        <= i_ring_ctl[3].zero ? '0 : car_r[3*LANES_PER_SEG+LAST];
    end
  end

  // alpha accumulators, one per segment, fed by the value at the segment's first lane
  logic [NUM_SEGS-1:0][ALPHA_SUM_W-1:0] alpha_sum_r;
  logic [NUM_SEGS-1:0][    ALPHA_W-1:0] alpha_r;
  logic [NUM_SEGS-1:0][    ALPHA_W-1:0] alpha_bcast_r;
  logic [NUM_SEGS-1:0][      SEG_W-1:0] lead;

  always_comb begin
    lead[0] = 2'd0;
    lead[1] = (i_ring_cfg.join_all || i_ring_cfg.join_low) ? 2'd0 : 2'd1;
    lead[2] = i_ring_cfg.join_all ? 2'd0 : 2'd2;
    lead[3] = i_ring_cfg.join_all ? 2'd0 : i_ring_cfg.join_high ? 2'd2 : 2'd3;
  end

  for (genvar seg = 0; seg < NUM_SEGS; seg++) begin : g_alpha
    logic [ALPHA_SUM_W-1:0] truncated;
    logic [ALPHA_SUM_W-1:0] offset_sum;

    // a second copy of a value counts once
    assign truncated = (car_r[seg*LANES_PER_SEG].valid && !car_r[seg*LANES_PER_SEG].row) ?
        ALPHA_SUM_W'(car_r[seg*LANES_PER_SEG].value[WORD_W-1:WORD_W-TRUNC_BITS]) : '0;
    assign offset_sum = alpha_sum_r[seg] +
        (i_ring_ctl[seg].alpha_b2_to_b1 ? OFFSET_B2_TO_B1 : OFFSET_B1_TO_B2);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        alpha_sum_r[seg]   <= '0;
        alpha_r[seg]       <= '0;
        alpha_bcast_r[seg] <= '0;
      end else if (i_ring_ctl[seg].zero) begin
        alpha_sum_r[seg]   <= '0;
        alpha_r[seg]       <= '0;
        alpha_bcast_r[seg] <= '0;
      end else begin
        if (i_ring_ctl[seg].alpha_first) begin
          alpha_sum_r[seg] <= truncated;
        end else if (i_ring_ctl[seg].alpha_accumulate) begin
          alpha_sum_r[seg] <= alpha_sum_r[seg] + truncated;
        end
        if (i_ring_ctl[seg].alpha_done) begin
          alpha_r[seg] <= ALPHA_W'(offset_sum >> TRUNC_BITS);
        end
        alpha_bcast_r[seg] <= alpha_r[lead[seg]];
      end
    end
  end

  // lane view of the ring
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      o_lane_bcast[lane].valid    = car_r[lane].valid;
      o_lane_bcast[lane].row      = car_r[lane].row;
      o_lane_bcast[lane].value    = car_r[lane].value;
      o_lane_bcast[lane].next_row = upstream[lane].row;
      o_lane_bcast[lane].next_tag = upstream[lane].tag;
      o_lane_bcast[lane].alpha    = alpha_bcast_r[lane/LANES_PER_SEG];
    end
  end

  // read responses, one lane of a segment answers at a time
  for (genvar seg = 0; seg < NUM_SEGS; seg++) begin : g_rsp
    logic      any_valid;
    xfer_rsp_t merged;

    always_comb begin
      any_valid = 1'b0;
      merged    = '0;
      for (int lane = 0; lane < LANES_PER_SEG; lane++) begin
        if (i_lane_xfer_rsp_valid[seg*LANES_PER_SEG+lane]) begin
          any_valid = 1'b1;
          merged    = merged | i_lane_xfer_rsp[seg*LANES_PER_SEG+lane];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_seg_xfer_rsp_valid[seg] <= 1'b0;
        o_seg_xfer_rsp[seg]       <= '0;
      end else begin
        o_seg_xfer_rsp_valid[seg] <= any_valid;
        o_seg_xfer_rsp[seg]       <= any_valid ? merged : '0;
      end
    end

`ifndef SYNTHESIS
    a_one_responder :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        i_lane_xfer_rsp_valid[seg*LANES_PER_SEG+:LANES_PER_SEG]
    ))
    else $error("wdw_ring: several lanes of segment %0d answered", seg);
`endif
  end

`ifndef SYNTHESIS
  // ring state of each segment, read only by the zeroization check in wdw_top
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SEGS-1:0] seg_clean;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int seg = 0; seg < NUM_SEGS; seg++) begin
      seg_clean[seg] = (car_r[seg*LANES_PER_SEG+:LANES_PER_SEG] == '0) &&
          (alpha_sum_r[seg] == '0) && (alpha_r[seg] == '0) && (alpha_bcast_r[seg] == '0);
    end
    seg_clean[1] = seg_clean[1] && (return_low_r == '0);
    seg_clean[3] = seg_clean[3] && (return_high_r == '0) && (wrap_r == '0);
  end

  a_ring_cfg_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ring_cfg.join_all |-> !(i_ring_cfg.join_low || i_ring_cfg.join_high))
  else $error("wdw_ring: join_all with a pair join");
`endif

endmodule
