module wdw_fwd_conv
  import wdw_pkg::*;
  import wdw_primes_pkg::*;
#(
    parameter int unsigned UNITS = 9,
    parameter int unsigned CHANNELS = MAX_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,

    // load context, taken on i_start
    input  logic              i_start,
    input  cls_e              i_cls,
    input  logic [SLOT_W-1:0] i_slot,
    input  logic [ VAR_W-1:0] i_dst,
    input  logic              i_kill,
    output logic              o_busy,
    output logic              o_done,
    output logic              o_zero_residue,

    // input words, most significant first
    input  logic              i_word_valid,
    output logic              o_word_take,
    input  logic [WORD_W-1:0] i_word,
    input  logic              i_word_last,

    // bank writes
    output logic      o_xfer_valid,
    input  logic      i_xfer_ready,
    output xfer_req_t o_xfer
);

  localparam int unsigned ROWS = (CHANNELS + UNITS - 1) / UNITS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned UNIT_W = (UNITS > 1) ? $clog2(UNITS) : 1;
  localparam int unsigned ACC_W = WORD_W + 1;
  localparam int unsigned CHANNEL_W = $clog2(MAX_CHANNELS + 1);
  localparam int unsigned JOB_LANE_W = $clog2(NUM_LANES);
  // a row may come back to a unit no sooner than this many cycles after its last step
  localparam int unsigned STEP_LATENCY = 4;
  localparam int unsigned PERIOD_W = $clog2(ROWS + 1);

  // class tables
  function automatic int unsigned rows_of(cls_e cls);
    return (cls_channels(cls) + UNITS - 1) / UNITS;
  endfunction

  function automatic int unsigned period_of(cls_e cls);
    return (rows_of(cls) > STEP_LATENCY) ? rows_of(cls) : STEP_LATENCY;
  endfunction

  localparam int unsigned CLASS_ROWS[8] = '{
      rows_of(CLS_256),
      rows_of(CLS_384),
      rows_of(CLS_1024),
      rows_of(CLS_1536),
      rows_of(CLS_2048),
      rows_of(CLS_3072),
      rows_of(CLS_4096),
      1
  };
  localparam int unsigned CLASS_PERIOD[8] = '{
      period_of(CLS_256),
      period_of(CLS_384),
      period_of(CLS_1024),
      period_of(CLS_1536),
      period_of(CLS_2048),
      period_of(CLS_3072),
      period_of(CLS_4096),
      STEP_LATENCY
  };

  typedef enum logic [2:0] {
    CV_IDLE,
    CV_WAIT,
    CV_PASS,
    CV_SETTLE,
    CV_DRAIN
  } conv_state_e;

  conv_state_e                                 state_r;
  logic        [     SLOT_W-1:0]               slot_r;
  logic        [BANK_ADDR_W-1:0]               var_base_r;
  logic        [   PERIOD_W-1:0]               rows_r;
  logic        [   PERIOD_W-1:0]               period_r;
  logic        [  CHANNEL_W-1:0]               channels_r;
  logic        [ JOB_LANE_W-1:0]               lane_limit_r;

  // horner passes
  logic        [   PERIOD_W-1:0]               pass_row_r;
  logic        [     WORD_W-1:0]               pass_word_r;
  logic                                        pass_first_r;
  logic                                        pass_last_r;
  logic                                        first_word_r;
  logic                                        pass_end;
  logic        [            2:0]               settle_r;

  logic        [      UNITS-1:0][   ACC_W-1:0] read_b1;
  logic        [      UNITS-1:0][   ACC_W-1:0] read_b2;
  logic        [      UNITS-1:0][OFFSET_W-1:0] read_c1;
  logic        [      UNITS-1:0][OFFSET_W-1:0] read_c2;

  // drain order: channel e from unit e mod UNITS, row e div UNITS
  logic        [     UNIT_W-1:0]               drain_unit_r;
  logic        [      ROW_W-1:0]               drain_row_r;
  logic        [  CHANNEL_W-1:0]               drain_left_r;
  logic        [ JOB_LANE_W-1:0]               drain_lane_r;
  logic        [            1:0]               drain_slot_r;
  logic                                        drain_issue;
  logic                                        drain_en;

  logic                                        d1_valid_r;
  logic        [      ACC_W-1:0]               d1_b1_r;
  logic        [      ACC_W-1:0]               d1_b2_r;
  logic        [   OFFSET_W-1:0]               d1_c1_r;
  logic        [   OFFSET_W-1:0]               d1_c2_r;
  logic        [ JOB_LANE_W-1:0]               d1_lane_r;
  logic        [BANK_ADDR_W-1:0]               d1_addr_r;
  logic                                        d2_valid_r;
  logic        [     WORD_W-1:0]               d2_b1_r;
  logic        [     WORD_W-1:0]               d2_b2_r;
  logic        [   OFFSET_W-1:0]               d2_c1_r;
  logic        [   OFFSET_W-1:0]               d2_c2_r;
  logic        [ JOB_LANE_W-1:0]               d2_lane_r;
  logic        [BANK_ADDR_W-1:0]               d2_addr_r;
  logic        [       WORD_W:0]               d2_up1;
  logic        [       WORD_W:0]               d2_up2;
  logic        [      SEG_W-1:0]               d2_seg;

  assign o_busy = (state_r != CV_IDLE);

  // passes
  assign pass_end = (state_r == CV_PASS) && (pass_row_r == period_r - 1'b1);
  assign o_word_take = i_word_valid && ((state_r == CV_WAIT) || (pass_end && !pass_last_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= CV_IDLE;
      slot_r       <= '0;
      var_base_r   <= '0;
      rows_r       <= '0;
      period_r     <= '0;
      channels_r   <= '0;
      lane_limit_r <= '0;
      pass_row_r   <= '0;
      pass_word_r  <= '0;
      pass_first_r <= 1'b0;
      pass_last_r  <= 1'b0;
      first_word_r <= 1'b0;
      settle_r     <= '0;
    end else if (i_kill) begin
      state_r <= CV_IDLE;
    end else begin
      case (state_r)
        CV_IDLE: begin
          if (i_start) begin
            state_r      <= CV_WAIT;
            slot_r       <= i_slot;
            rows_r       <= PERIOD_W'(CLASS_ROWS[i_cls]);
            period_r     <= PERIOD_W'(CLASS_PERIOD[i_cls]);
            channels_r   <= CHANNEL_W'(cls_channels(i_cls));
            lane_limit_r <= JOB_LANE_W'(cls_lanes(i_cls) - 1);
            first_word_r <= 1'b1;
            case (cls_slots(
                i_cls
            ))
              1: var_base_r <= BANK_ADDR_W'(i_dst);
              2: var_base_r <= BANK_ADDR_W'({i_dst, 1'b0});
              default: var_base_r <= BANK_ADDR_W'({i_dst, 1'b0}) + BANK_ADDR_W'(i_dst);
            endcase
          end
        end
        CV_WAIT: begin
          if (o_word_take) begin
            state_r      <= CV_PASS;
            pass_row_r   <= '0;
            pass_word_r  <= i_word;
            pass_first_r <= first_word_r;
            pass_last_r  <= i_word_last;
            first_word_r <= 1'b0;
          end
        end
        CV_PASS: begin
          pass_row_r <= pass_row_r + 1'b1;
          if (pass_end) begin
            pass_row_r <= '0;
            if (pass_last_r) begin
              state_r  <= CV_SETTLE;
              settle_r <= '0;
            end else if (o_word_take) begin
              pass_word_r  <= i_word;
              pass_first_r <= 1'b0;
              pass_last_r  <= i_word_last;
            end else begin
              state_r <= CV_WAIT;
            end
          end
        end
        CV_SETTLE: begin
          settle_r <= settle_r + 1'b1;
          if (settle_r == 3'(STEP_LATENCY - 1)) state_r <= CV_DRAIN;
        end
        CV_DRAIN: begin
          if (drain_left_r == '0 && !d1_valid_r && !d2_valid_r && (!o_xfer_valid || i_xfer_ready)) begin
            state_r <= CV_IDLE;
          end
        end
        default: state_r <= CV_IDLE;
      endcase
    end
  end

  assign o_done = (state_r == CV_DRAIN) && !i_kill && drain_left_r == '0 && !d1_valid_r
      && !d2_valid_r && (!o_xfer_valid || i_xfer_ready);

  // zero residue in some channel, valid with o_done
  logic zero_seen_r;
  logic zero_write;

  assign zero_write = o_xfer_valid && i_xfer_ready
      && (o_xfer.data[WORD_W-1:0] == '0 || o_xfer.data[2*WORD_W-1:WORD_W] == '0);
  assign o_zero_residue = zero_seen_r || zero_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_seen_r <= 1'b0;
    end else if (i_start && state_r == CV_IDLE) begin
      zero_seen_r <= 1'b0;
    end else if (zero_write) begin
      zero_seen_r <= 1'b1;
    end
  end

  // channel units
  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    wdw_fwd_unit #(
        .UNIT    (u),
        .UNITS   (UNITS),
        .CHANNELS(CHANNELS)
    ) u_unit (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_step_valid((state_r == CV_PASS) && (pass_row_r < rows_r)),
        .i_step_row  (ROW_W'(pass_row_r)),
        .i_step_word (pass_word_r),
        .i_step_first(pass_first_r),
        .i_read_row  (drain_row_r),
        .o_read_b1   (read_b1[u]),
        .o_read_b2   (read_b2[u]),
        .o_read_c1   (read_c1[u]),
        .o_read_c2   (read_c2[u])
    );
  end

  // drain
  assign drain_en = !o_xfer_valid || i_xfer_ready;
  assign drain_issue = (state_r == CV_DRAIN) && drain_en && (drain_left_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_unit_r <= '0;
      drain_row_r  <= '0;
      drain_left_r <= '0;
      drain_lane_r <= '0;
      drain_slot_r <= '0;
    end else if (state_r != CV_DRAIN) begin
      drain_unit_r <= '0;
      drain_row_r  <= '0;
      drain_left_r <= channels_r;
      drain_lane_r <= '0;
      drain_slot_r <= '0;
    end else if (drain_issue) begin
      drain_unit_r <= drain_unit_r + 1'b1;
      if (drain_unit_r == UNIT_W'(UNITS - 1)) begin
        drain_unit_r <= '0;
        drain_row_r  <= drain_row_r + 1'b1;
      end
      drain_left_r <= drain_left_r - 1'b1;
      drain_lane_r <= drain_lane_r + 1'b1;
      if (drain_lane_r == lane_limit_r) begin
        drain_lane_r <= '0;
        drain_slot_r <= drain_slot_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
      d2_valid_r <= 1'b0;
    end else if (i_kill) begin
      d1_valid_r <= 1'b0;
      d2_valid_r <= 1'b0;
    end else if (drain_en) begin
      d1_valid_r <= drain_issue;
      d2_valid_r <= d1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_en) begin
      d1_b1_r   <= read_b1[drain_unit_r];
      d1_b2_r   <= read_b2[drain_unit_r];
      d1_c1_r   <= read_c1[drain_unit_r];
      d1_c2_r   <= read_c2[drain_unit_r];
      d1_lane_r <= drain_lane_r;
      d1_addr_r <= var_base_r + BANK_ADDR_W'(drain_slot_r);

      // fold the top bit, which leaves a value below 2^32
      d2_b1_r   <= d1_b1_r[WORD_W-1:0] + (d1_b1_r[WORD_W] ? WORD_W'(d1_c1_r) : '0);
      d2_b2_r   <= d1_b2_r[WORD_W-1:0] + (d1_b2_r[WORD_W] ? WORD_W'(d1_c2_r) : '0);
      d2_c1_r   <= d1_c1_r;
      d2_c2_r   <= d1_c2_r;
      d2_lane_r <= d1_lane_r;
      d2_addr_r <= d1_addr_r;
    end
  end

  // x >= m exactly when x + c carries out of 32 bits
  assign d2_up1 = (WORD_W + 1)'(d2_b1_r) + (WORD_W + 1)'(d2_c1_r);
  assign d2_up2 = (WORD_W + 1)'(d2_b2_r) + (WORD_W + 1)'(d2_c2_r);
  assign d2_seg = slot_r[SLOT_W-1:1] + SEG_W'(d2_lane_r >> LANE_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_xfer_valid <= 1'b0;
      o_xfer       <= '0;
    end else if (i_kill) begin
      o_xfer_valid <= 1'b0;
    end else if (drain_en) begin
      o_xfer_valid <= d2_valid_r;
      if (d2_valid_r) begin
        o_xfer.op <= XF_WRITE;
        o_xfer.seg <= d2_seg;
        o_xfer.seg_mask <= NUM_SEGS'(1) << d2_seg;
        o_xfer.bank <= slot_r[0];
        o_xfer.lane <= LANE_W'(d2_lane_r);
        o_xfer.addr <= CONST_ADDR_W'(d2_addr_r);
        o_xfer.half_en <= 2'b11;
        o_xfer.data <= {
          d2_up2[WORD_W] ? d2_up2[WORD_W-1:0] : d2_b2_r,
          d2_up1[WORD_W] ? d2_up1[WORD_W-1:0] : d2_b1_r
        };
        o_xfer.src <= XS_FWD;
      end
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == CV_IDLE)
  else $error("wdw_fwd_conv: start while busy");

  a_xfer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xfer_valid && !i_xfer_ready && !i_kill |=> o_xfer_valid && $stable(
      o_xfer
  ))
  else $error("wdw_fwd_conv: bank write changed while stalled");

  a_class_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_cls != CLS_NONE)
  else $error("wdw_fwd_conv: load without a class");

  a_class_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> cls_channels(
      i_cls
  ) <= CHANNELS)
  else $error("wdw_fwd_conv: load of a class with more channels than the converter holds");
`endif

endmodule
