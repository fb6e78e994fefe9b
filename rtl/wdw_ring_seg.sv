module wdw_ring_seg
  import wdw_pkg::*;
  import wdw_dp_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  dp_ringctl_t                     i_ring_ctl,
    input  logic                            i_joined,
    input  ring_car_t                       i_entry,
    output ring_car_t                       o_exit,
    input  logic        [      ALPHA_W-1:0] i_lead_alpha,
    output logic        [      ALPHA_W-1:0] o_alpha,
    input  dp_ring_t    [LANES_PER_SEG-1:0] i_lane_ring,
    output dp_bcast_t   [LANES_PER_SEG-1:0] o_lane_bcast,
    input  logic        [LANES_PER_SEG-1:0] i_lane_xfer_rsp_valid,
    input  xfer_rsp_t   [LANES_PER_SEG-1:0] i_lane_xfer_rsp,
    output logic                            o_xfer_rsp_valid,
    output xfer_rsp_t                       o_xfer_rsp
);

  localparam int unsigned LAST = LANES_PER_SEG - 1;

  ring_car_t [LANES_PER_SEG-1:0] car_r;
  ring_car_t [LANES_PER_SEG-1:0] upstream;
  ring_car_t                     own_entry;

  // first lane: the joined ring, or the segment's own ring closed early for one-segment classes
  always_comb begin
    unique case (i_ring_ctl.short_ring)
      SHORT_9:  own_entry = car_r[8];
      SHORT_13: own_entry = car_r[12];
      default:  own_entry = car_r[LAST];
    endcase
  end

  always_comb begin
    upstream[0] = i_joined ? i_entry : own_entry;
    for (int lane = 1; lane < LANES_PER_SEG; lane++) begin
      upstream[lane] = car_r[lane-1];
    end
  end

  assign o_exit = car_r[LAST];

  // ring registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      car_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES_PER_SEG; lane++) begin
        if (i_ring_ctl.zero) begin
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
    end
  end

  // alpha accumulator, fed by the value at the first lane
  logic [ALPHA_SUM_W-1:0] alpha_sum_r;
  logic [    ALPHA_W-1:0] alpha_r;
  logic [    ALPHA_W-1:0] alpha_bcast_r;
  logic [ALPHA_SUM_W-1:0] truncated;
  logic [ALPHA_SUM_W-1:0] offset_sum;

  // a second copy of a value counts once
  assign truncated = (car_r[0].valid && !car_r[0].row) ?
      ALPHA_SUM_W'(car_r[0].value[WORD_W-1:WORD_W-TRUNC_BITS]) : '0;
  assign offset_sum = alpha_sum_r + (i_ring_ctl.alpha_b2_to_b1 ? OFFSET_B2_TO_B1 : OFFSET_B1_TO_B2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alpha_sum_r   <= '0;
      alpha_r       <= '0;
      alpha_bcast_r <= '0;
    end else if (i_ring_ctl.zero) begin
      alpha_sum_r   <= '0;
      alpha_r       <= '0;
      alpha_bcast_r <= '0;
    end else begin
      if (i_ring_ctl.alpha_first) begin
        alpha_sum_r <= truncated;
      end else if (i_ring_ctl.alpha_accumulate) begin
        alpha_sum_r <= alpha_sum_r + truncated;
      end
      if (i_ring_ctl.alpha_done) begin
        alpha_r <= ALPHA_W'(offset_sum >> TRUNC_BITS);
      end
      alpha_bcast_r <= i_lead_alpha;
    end
  end

  assign o_alpha = alpha_r;

  // lane view of the ring
  always_comb begin
    for (int lane = 0; lane < LANES_PER_SEG; lane++) begin
      o_lane_bcast[lane].valid    = car_r[lane].valid;
      o_lane_bcast[lane].row      = car_r[lane].row;
      o_lane_bcast[lane].value    = car_r[lane].value;
      o_lane_bcast[lane].next_row = upstream[lane].row;
      o_lane_bcast[lane].next_tag = upstream[lane].tag;
      o_lane_bcast[lane].alpha    = alpha_bcast_r;
    end
  end

  // read responses, one lane answers at a time
  logic      any_valid;
  xfer_rsp_t merged;

  always_comb begin
    any_valid = 1'b0;
    merged    = '0;
    for (int lane = 0; lane < LANES_PER_SEG; lane++) begin
      if (i_lane_xfer_rsp_valid[lane]) begin
        any_valid = 1'b1;
        merged    = merged | i_lane_xfer_rsp[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_xfer_rsp_valid <= 1'b0;
      o_xfer_rsp       <= '0;
    end else begin
      o_xfer_rsp_valid <= any_valid;
      o_xfer_rsp       <= any_valid ? merged : '0;
    end
  end

`ifndef SYNTHESIS
  // segment state, read only by the zeroization check in wdw_top
  /* verilator lint_off UNUSEDSIGNAL */
  logic clean;
  /* verilator lint_on UNUSEDSIGNAL */

  assign clean = (car_r == '0) && (alpha_sum_r == '0) && (alpha_r == '0) && (alpha_bcast_r == '0);

  a_one_responder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_lane_xfer_rsp_valid))
  else $error("wdw_ring_seg: several lanes answered");
`endif

endmodule
