module wdw_fwd_boot
  import wdw_pkg::*;
#(
    parameter bit WDW_HAS_4096 = 1'b1,
    parameter int unsigned CHUNK_BYTES = 16384
) (
    input logic i_clk,
    input logic i_rst_n,

    input  boot_cfg_t    i_boot_cfg,
    input  logic         i_start,
    output boot_status_t o_status,

    // table reads
    output logic       o_req_valid,
    input  logic       i_req_ready,
    output dma_req_t   o_req,
    input  logic       i_valid,
    output logic       o_ready,
    input  dma_rdata_t i_data,

    // constant-slice writes
    output logic      o_xfer_valid,
    input  logic      i_xfer_ready,
    output xfer_req_t o_xfer
);

  localparam int unsigned BYTES_W = $clog2(BOOT_BYTES + 1);
  localparam int unsigned BEATS_W = BYTES_W - 4;
  localparam int unsigned CHANNEL_W = 8;
  localparam int unsigned JOB_LANE_W = $clog2(NUM_LANES);
  localparam logic [WORD_W-1:0] PARAM_WORD = {16'(OFFSET_B2_TO_B1), 16'(TRUNC_BITS)};

  typedef enum logic [1:0] {
    PT_MATRIX_A,
    PT_MATRIX_B,
    PT_CONSTS,
    PT_PARAM
  } part_e;

  function automatic logic [CONST_ADDR_W-1:0] base_of(cls_e cls);
    case (cls)
      CLS_256:  return CONST_ADDR_W'(cslice_base(CLS_256, 0));
      CLS_384:  return CONST_ADDR_W'(cslice_base(CLS_384, 0));
      CLS_1024: return CONST_ADDR_W'(cslice_base(CLS_1024, 0));
      CLS_1536: return CONST_ADDR_W'(cslice_base(CLS_1536, 0));
      CLS_2048: return CONST_ADDR_W'(cslice_base(CLS_2048, 0));
      CLS_3072: return CONST_ADDR_W'(cslice_base(CLS_3072, 0));
      CLS_4096: return CONST_ADDR_W'(cslice_base(CLS_4096, 0));
      default:  return '0;
    endcase
  endfunction

  // status
  logic                     busy_r;
  logic                     done_r;
  logic                     dma_error_r;
  logic                     len_error_r;
  logic                     param_error_r;
  logic                     dma_fault_r;
  logic                     param_fault_r;
  logic                     stop_r;
  logic  [      ADDR_W-1:0] addr_r;
  logic  [       RID_W-1:0] rid_r;
  logic  [     BYTES_W-1:0] bytes_left_r;
  logic  [     BEATS_W-1:0] beats_owed_r;
  logic  [   DMA_LEN_W-1:0] chunk;

  // beat buffer
  logic  [      DATA_W-1:0] beat_r;
  logic  [             2:0] beat_words_r;
  logic  [             1:0] beat_index_r;
  logic                     take_beat;
  logic                     take_word;
  logic  [      WORD_W-1:0] word;

  // table position
  cls_e                     cls_r;
  part_e                    part_r;
  logic  [   CHANNEL_W-1:0] channel_r;
  logic  [   CHANNEL_W-1:0] column_r;
  logic  [  JOB_LANE_W-1:0] lane_r;
  logic  [CONST_ADDR_W-1:0] row_base_r;
  logic  [   CHANNEL_W-1:0] last_channel;
  logic  [   CHANNEL_W-1:0] last_column;
  logic  [  JOB_LANE_W-1:0] last_lane;
  logic                     table_end_r;
  logic                     skip_class;
  logic                     xfer_load;
  logic  [    NUM_SEGS-1:0] seg_mask;
  logic  [       SEG_W-1:0] seg;

  assign o_status = '{
          busy: busy_r,
          done: done_r,
          dma_error: dma_error_r,
          len_error: len_error_r,
          param_error: param_error_r
      };

  // requests
  assign chunk = (bytes_left_r < BYTES_W'(CHUNK_BYTES)) ? DMA_LEN_W'(bytes_left_r)
      : DMA_LEN_W'(CHUNK_BYTES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      done_r        <= 1'b0;
      dma_error_r   <= 1'b0;
      len_error_r   <= 1'b0;
      param_error_r <= 1'b0;
      dma_fault_r   <= 1'b0;
      param_fault_r <= 1'b0;
      stop_r        <= 1'b0;
      addr_r        <= '0;
      rid_r         <= '0;
      bytes_left_r  <= '0;
      beats_owed_r  <= '0;
      o_req_valid   <= 1'b0;
      o_req         <= '0;
    end else if (!busy_r) begin
      if (i_start && !done_r) begin
        dma_error_r   <= 1'b0;
        param_error_r <= 1'b0;
        dma_fault_r   <= 1'b0;
        param_fault_r <= 1'b0;
        stop_r        <= 1'b0;
        addr_r        <= {i_boot_cfg.base[ADDR_W-1:4], 4'd0};
        rid_r         <= i_boot_cfg.rid;
        bytes_left_r  <= BYTES_W'(BOOT_BYTES);
        beats_owed_r  <= '0;
        if (i_boot_cfg.len == 32'(BOOT_BYTES)) begin
          busy_r      <= 1'b1;
          len_error_r <= 1'b0;
        end else begin
          len_error_r <= 1'b1;
        end
      end
    end else begin
      if (o_req_valid && i_req_ready) o_req_valid <= 1'b0;
      if (!o_req_valid && bytes_left_r != '0 && !stop_r) begin
        o_req_valid  <= 1'b1;
        o_req.addr   <= addr_r;
        o_req.nbytes <= chunk;
        o_req.rid    <= rid_r;
        o_req.tag    <= '0;
        addr_r       <= addr_r + ADDR_W'(chunk);
        bytes_left_r <= bytes_left_r - BYTES_W'(chunk);
      end

      beats_owed_r <= beats_owed_r
          + ((o_req_valid && i_req_ready) ? BEATS_W'(o_req.nbytes >> 4) : '0)
          - BEATS_W'(i_valid && o_ready);

      // An error stops the requests, and the load ends once every issued beat is back. The
      // error bits are set only then, because the driver restarts the load as soon as it sees
      // one and a START is ignored while BUSY is 1.
      if (i_valid && o_ready && i_data.err) begin
        dma_fault_r <= 1'b1;
        stop_r      <= 1'b1;
      end
      if (take_word && part_r == PT_PARAM && !skip_class && word != PARAM_WORD) begin
        param_fault_r <= 1'b1;
        stop_r        <= 1'b1;
      end

      if ((bytes_left_r == '0 || stop_r) && !o_req_valid && beats_owed_r == '0
          && !(i_valid && o_ready) && beat_words_r == '0 && !o_xfer_valid) begin
        busy_r        <= 1'b0;
        done_r        <= !stop_r && table_end_r;
        dma_error_r   <= dma_fault_r;
        param_error_r <= param_fault_r;
      end
    end
  end

  // beats: four words each, lowest address first
  assign take_word = busy_r && !stop_r && (beat_words_r != '0) && xfer_load;
  assign o_ready = i_rst_n && busy_r && ((beat_words_r == '0) || stop_r
      || (beat_words_r == 3'd1 && take_word));
  assign take_beat = i_valid && o_ready;
  assign word = beat_r[WORD_W*beat_index_r+:WORD_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_words_r <= '0;
      beat_index_r <= '0;
    end else if (take_beat && !stop_r && !i_data.err) begin
      beat_words_r <= 3'd4;
      beat_index_r <= '0;
    end else if (stop_r) begin
      beat_words_r <= '0;
    end else if (take_word) begin
      beat_words_r <= beat_words_r - 1'b1;
      beat_index_r <= beat_index_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_beat) beat_r <= i_data.data;
  end

  // table walk
  assign last_channel = CHANNEL_W'(cls_channels(cls_r) - 1);
  assign last_column = (part_r == PT_CONSTS) ? CHANNEL_W'(CHANNEL_CONSTS - 1) : last_channel;
  assign last_lane = JOB_LANE_W'(cls_lanes(cls_r) - 1);
  assign skip_class = (cls_r == CLS_4096) && !WDW_HAS_4096;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cls_r       <= CLS_256;
      part_r      <= PT_MATRIX_A;
      channel_r   <= '0;
      column_r    <= '0;
      lane_r      <= '0;
      row_base_r  <= '0;
      table_end_r <= 1'b0;
    end else if (!busy_r) begin
      cls_r       <= CLS_256;
      part_r      <= PT_MATRIX_A;
      channel_r   <= '0;
      column_r    <= '0;
      lane_r      <= '0;
      row_base_r  <= base_of(CLS_256);
      table_end_r <= 1'b0;
    end else if (take_word) begin
      if (part_r == PT_PARAM) begin
        part_r <= PT_MATRIX_A;
        if (cls_r == CLS_4096) table_end_r <= 1'b1;
        cls_r      <= cls_e'(cls_r + 1'b1);
        row_base_r <= base_of(cls_e'(cls_r + 1'b1));
      end else if (column_r != last_column) begin
        column_r <= column_r + 1'b1;
      end else begin
        column_r <= '0;
        if (channel_r != last_channel) begin
          channel_r <= channel_r + 1'b1;
          lane_r    <= lane_r + 1'b1;
          if (lane_r == last_lane) begin
            lane_r     <= '0;
            row_base_r <= row_base_r + CONST_ADDR_W'(cslice_region(cls_r));
          end
        end else begin
          channel_r <= '0;
          lane_r    <= '0;
          case (part_r)
            PT_MATRIX_A: begin
              part_r     <= PT_MATRIX_B;
              row_base_r <= base_of(cls_r) + CONST_ADDR_W'(cls_channels(cls_r));
            end
            PT_MATRIX_B: begin
              part_r     <= PT_CONSTS;
              row_base_r <= base_of(cls_r) + CONST_ADDR_W'(2 * cls_channels(cls_r));
            end
            default: part_r <= PT_PARAM;
          endcase
        end
      end
    end
  end

  // one-segment classes go to all four segments and two-segment classes to both pairs
  always_comb begin
    case (cls_segs(
        cls_r
    ))
      1: begin
        seg_mask = 4'b1111;
        seg = '0;
      end
      2: begin
        seg_mask = lane_r[LANE_W] ? 4'b1010 : 4'b0101;
        seg = SEG_W'(lane_r[LANE_W]);
      end
      default: begin
        seg_mask = NUM_SEGS'(1) << lane_r[LANE_W+:SEG_W];
        seg = lane_r[LANE_W+:SEG_W];
      end
    endcase
  end

  assign xfer_load = !o_xfer_valid || i_xfer_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_xfer_valid <= 1'b0;
      o_xfer       <= '0;
    end else if (xfer_load) begin
      o_xfer_valid <= take_word && (part_r != PT_PARAM) && !skip_class;
      if (take_word) begin
        o_xfer.op       <= XF_CWRITE;
        o_xfer.seg      <= seg;
        o_xfer.seg_mask <= seg_mask;
        o_xfer.bank     <= 1'b0;
        o_xfer.lane     <= lane_r[LANE_W-1:0];
        o_xfer.addr     <= row_base_r + CONST_ADDR_W'(column_r);
        o_xfer.half_en  <= 2'b01;
        o_xfer.data     <= {32'd0, word};
        o_xfer.src      <= XS_FWD;
      end
    end
  end

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ))
  else $error("wdw_fwd_boot: request changed while stalled");

  a_xfer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xfer_valid && !i_xfer_ready |=> o_xfer_valid && $stable(
      o_xfer
  ))
  else $error("wdw_fwd_boot: constant write changed while stalled");

  a_beats_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_beat |-> beats_owed_r != '0 && i_data.tag == '0
      && (i_data.last || beats_owed_r != BEATS_W'(1)))
  else $error("wdw_fwd_boot: table beat that was not requested");

  a_error_when_ended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> !dma_error_r && !param_error_r && !len_error_r && !done_r)
  else $error("wdw_fwd_boot: load status shows an end while the load is busy");

  a_slice_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xfer_valid |-> 32'(o_xfer.addr) < cslice_need(
      WDW_HAS_4096
  ))
  else $error("wdw_fwd_boot: constant write beyond the slice");
`endif

endmodule
