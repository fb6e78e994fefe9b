module wdw_lane_core
  import wdw_pkg::*;
  import wdw_primes_pkg::*;
  import wdw_dp_pkg::*;
  import wdw_lane_pkg::*;
(
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  logic      [LANE_CHANNELS-1:0][          1:0][OFFSET_W-1:0] i_offsets,
    input  logic      [  NUM_CLASSES-1:0][MAX_SLOTS-1:0]               i_present,
    input  logic      [  NUM_CLASSES-1:0]                              i_job_lane_zero,
    input  logic      [        SEG_W-1:0]                              i_segment,
    input  logic      [       LANE_W-1:0]                              i_seg_lane,
    input  dp_uop_t                                                    i_uop,
    input  logic                                                       i_xfer_valid,
    input  xfer_req_t                                                  i_xfer,
    output logic                                                       o_xfer_rsp_valid,
    output xfer_rsp_t                                                  o_xfer_rsp,
    output dp_ring_t                                                   o_ring,
    input  dp_bcast_t                                                  i_bcast
);

  // an operation without a class or past the last slot reads the first row
  function automatic cls_e row_class(cls_e cls);
    return (cls == CLS_NONE) ? CLS_256 : cls;
  endfunction

  function automatic logic [SLOT_IDX_W-1:0] row_slot(cls_e cls, logic [SLOT_IDX_W-1:0] slot);
    return ((cls != CLS_NONE) && (int'(slot) < MAX_SLOTS)) ? slot : '0;
  endfunction

  function automatic logic present_of(cls_e cls, logic [SLOT_IDX_W-1:0] slot);
    return i_present[row_class(cls)][row_slot(cls, slot)];
  endfunction

  // absent rows reduce by the prime of channel zero
  function automatic logic [OFFSET_W-1:0] offset_of(cls_e cls, logic [SLOT_IDX_W-1:0] slot,
                                                    logic basis);
    if (!present_of(cls, slot)) return basis ? PRIME_OFFSET[1] : PRIME_OFFSET[0];
    return i_offsets[channel_position(row_class(cls), row_slot(cls, slot))][basis];
  endfunction

  // the tag is the channel number, slot * ring lanes + lane modulo ring lanes
  function automatic logic [TAG_W-1:0] tag_of(cls_e cls, logic [SLOT_IDX_W-1:0] slot);
    logic        [SLOT_IDX_W-1:0] row;
    int unsigned                  span;
    row  = row_slot(cls, slot);
    span = cls_segs(row_class(cls));
    unique case (span)
      1:       return {2'b00, row, i_seg_lane};
      2:       return {1'b0, row, i_segment[0], i_seg_lane};
      default: return {row, i_segment, i_seg_lane};
    endcase
  endfunction

  localparam int unsigned ACC_COUNT = 4;
  localparam int unsigned ACC_W = 74;
  localparam int unsigned CORR_W = 41;

  // bit of the Fermat exponent m - 2 = ~(c + 1)
  function automatic logic exponent_bit(logic [OFFSET_W-1:0] offset,
                                        logic [BIT_IDX_W-1:0] bit_index);
    logic [WORD_W-1:0] exponent;
    exponent = ~(WORD_W'(offset) + WORD_W'(1));
    return exponent[bit_index];
  endfunction

  // each modular step computes both candidates side by side and selects on the carry
  function automatic logic [WORD_W-1:0] mod_add(logic [WORD_W-1:0] x, logic [WORD_W-1:0] y,
                                                logic [OFFSET_W-1:0] offset);
    logic [WORD_W-1:0] sum;
    logic [WORD_W+1:0] wrapped;
    sum = x + y;
    wrapped = (WORD_W + 2)'(x) + (WORD_W + 2)'(y) + (WORD_W + 2)'(offset);
    return (wrapped[WORD_W+1:WORD_W] != 2'b00) ? wrapped[WORD_W-1:0] : sum[WORD_W-1:0];
  endfunction

  function automatic logic [WORD_W-1:0] mod_sub(logic [WORD_W-1:0] x, logic [WORD_W-1:0] y,
                                                logic [OFFSET_W-1:0] offset);
    logic [  WORD_W:0] diff;
    logic [WORD_W-1:0] wrapped;
    diff = (WORD_W + 1)'(x) - (WORD_W + 1)'(y);
    wrapped = x - y - WORD_W'(offset);
    return diff[WORD_W] ? wrapped[WORD_W-1:0] : diff[WORD_W-1:0];
  endfunction

  // last fold: high * c + low, less m when that reaches m
  function automatic logic [WORD_W-1:0] fold_final(logic [7:0] high, logic [WORD_W-1:0] low,
                                                   logic [OFFSET_W-1:0] offset);
    logic [WORD_W-1:0] plain;
    logic [WORD_W+1:0] wrapped;
    logic [       8:0] high_next;
    high_next = {1'b0, high} + 9'd1;
    plain = WORD_W'(high * offset) + low;
    wrapped = (WORD_W + 2)'(high_next * offset) + (WORD_W + 2)'(low);
    return (wrapped[WORD_W+1:WORD_W] != 2'b00) ? wrapped[WORD_W-1:0] : plain[WORD_W-1:0];
  endfunction

  // zeroize of the temporaries, one cycle after the micro-operation
  logic        zero_r;

  // transfer requests and the register banks
  logic        xfer_const_write;
  logic [63:0] compute_data;
  logic [63:0] compute_wr_data;

  assign xfer_const_write = i_xfer_valid && (i_xfer.lane == i_seg_lane) &&
      (i_xfer.op == XF_CWRITE) && i_xfer.seg_mask[i_segment];

  wdw_lane_bank u_bank (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_zero          (zero_r),
      .i_seg_lane      (i_seg_lane),
      .i_rd_en         (i_uop.valid && i_uop.rd_en),
      .i_wr_en         (i_uop.valid && i_uop.wr_en),
      .i_bank          (i_uop.bank),
      .i_rd_addr       (i_uop.rd_addr),
      .i_wr_addr       (i_uop.wr_addr),
      .i_wr_data       (compute_wr_data),
      .o_rd_data       (compute_data),
      .i_xfer_valid    (i_xfer_valid),
      .i_xfer          (i_xfer),
      .o_xfer_rsp_valid(o_xfer_rsp_valid),
      .o_xfer_rsp      (o_xfer_rsp)
  );

  // constant slice
  logic                    const_en;
  logic                    const_wr;
  logic [CONST_ADDR_W-1:0] const_addr;
  logic [      WORD_W-1:0] const_data;
  logic                    inject;
  logic [       TAG_W-1:0] inject_tag;
  logic                    inject_valid;
  logic                    inject_row;
  logic [       TAG_W-1:0] next_tag;
  logic                    next_row;
  logic [CONST_ADDR_W-1:0] ring_offset;

  assign next_tag = inject ? inject_tag : i_bcast.next_tag;
  assign next_row = inject ? inject_row : i_bcast.next_row;

  // a second copy on the ring reads the next row's column
  always_comb begin
    ring_offset = CONST_ADDR_W'(next_tag);
    if (i_uop.mul_ring_row && next_row) begin
      ring_offset = ring_offset + slice_base(i_uop.cls, SLOT_IDX_W'(1)) -
          slice_base(i_uop.cls, SLOT_IDX_W'(0));
    end
  end

  always_comb begin
    const_en   = 1'b0;
    const_wr   = 1'b0;
    const_addr = i_uop.cst_addr + (i_uop.cst_ring ? ring_offset : '0);
    if (i_uop.valid && i_uop.cst_en) begin
      const_en = 1'b1;
    end else if (xfer_const_write) begin
      const_en   = 1'b1;
      const_wr   = 1'b1;
      const_addr = i_xfer.addr;
    end
  end

  wdw_ram_sp #(
      .DEPTH(CONST_WORDS),
      .WIDTH(WORD_W)
  ) u_const (
      .i_clk    (i_clk),
      .i_en     (const_en),
      .i_wr_en  (const_wr),
      .i_addr   (const_addr),
      .i_wr_data(i_xfer.data[WORD_W-1:0]),
      .o_rd_data(const_data)
  );

  // hold registers and latches
  logic [HOLD_DEPTH-1:0][WORD_W-1:0] hold_r;
  logic [          63:0]             x_r;
  logic [    WORD_W-1:0]             y_r;
  logic [          63:0]             sx_r;
  logic [          63:0]             sy_r;
  logic [          63:0]             as_r;
  logic [          63:0]             select_r;
  logic [    WORD_W-1:0]             res_r;
  logic [    CORR_W-1:0]             corr_lo_r;
  logic [    CORR_W-1:0]             corr_hi_r;

  // ring injection
  logic                              job_lane_zero;
  logic                              inject_extra;
  logic                              inject_copy;

  // job lane zero sent its second-row value in the extra position, so it never copies
  assign job_lane_zero = (i_uop.cls != CLS_NONE) && i_job_lane_zero[i_uop.cls];
  assign inject_extra = i_uop.inj_extra && job_lane_zero;
  assign inject_copy = i_uop.inj_copy && !job_lane_zero && present_of(i_uop.cls, SLOT_IDX_W'(1));
  assign inject = i_uop.valid && (i_uop.inj_en || inject_extra || inject_copy);
  assign inject_row = inject_copy && !i_uop.inj_kill;
  assign inject_tag = tag_of(i_uop.cls, i_uop.inj_slot);

  // the last slot of job lane zero already rode the extra ring position in the first wave
  logic                  inject_last_slot;

  logic [SLOT_IDX_W-1:0] last_slot;

  assign last_slot = SLOT_IDX_W'(cls_slots(i_uop.cls) - 1);
  assign inject_last_slot = (i_uop.inj_slot != 0) && (i_uop.inj_slot == last_slot);

  always_comb begin
    inject_valid = present_of(i_uop.cls, i_uop.inj_slot);
    if (inject_extra || inject_copy) begin
      inject_valid = inject_valid && !i_uop.inj_kill;
    end else if (job_lane_zero && inject_last_slot) begin
      inject_valid = 1'b0;
    end
  end

  assign o_ring.inject = inject;
  assign o_ring.valid = inject_valid;
  assign o_ring.row = inject_row;
  assign o_ring.tag = inject_tag;
  assign o_ring.value = i_uop.inj_res ? res_r : hold_r[i_uop.inj_hold];

  // compute write data
  always_comb begin
    unique case (i_uop.wr_src)
      WS_SPLIT: compute_wr_data = {hold_r[i_uop.wr_hold_hi], as_r[31:0]};
      WS_AS:    compute_wr_data = as_r;
      WS_CR:    compute_wr_data = {corr_hi_r[WORD_W-1:0], corr_lo_r[WORD_W-1:0]};
      WS_SX:    compute_wr_data = sx_r;
      WS_SEL:   compute_wr_data = (sx_r & ~{64{i_uop.wr_sel}}) | (sy_r & {64{i_uop.wr_sel}});
      WS_SELN:  compute_wr_data = (sy_r & ~{64{i_uop.wr_sel}}) | (sx_r & {64{i_uop.wr_sel}});
      WS_HOLD2: compute_wr_data = {hold_r[i_uop.wr_hold_hi], hold_r[i_uop.wr_hold_lo]};
      WS_TSEL:  compute_wr_data = select_r;
      WS_SPLIT_RES: compute_wr_data = {hold_r[i_uop.wr_hold_hi], res_r};
      WS_MERGE: begin
        compute_wr_data[63:32] = i_uop.wr_half[1] ? sx_r[63:32] : sy_r[63:32];
        compute_wr_data[31:0]  = i_uop.wr_half[0] ? sx_r[31:0] : sy_r[31:0];
      end
      default:  compute_wr_data = '0;
    endcase
  end

  // hold write
  logic [WORD_W-1:0] hold_wr_data;
  logic              hold_wr_bit;

  assign hold_wr_bit = exponent_bit(
      offset_of(i_uop.cls, i_uop.hw_slot, i_uop.hw_basis), i_uop.hw_bit
  );

  always_comb begin
    unique case (i_uop.hw_src)
      HS_ASLO:   hold_wr_data = as_r[31:0];
      HS_XLO:    hold_wr_data = x_r[31:0];
      HS_XHI:    hold_wr_data = x_r[63:32];
      HS_EXPSEL: hold_wr_data = hold_wr_bit ? res_r : hold_r[i_uop.hw_idx2];
      default:   hold_wr_data = res_r;
    endcase
  end

  // stage 1 controls
  typedef struct packed {
    logic                  valid;
    cls_e                  cls;
    rd_latch_e             rd_latch;
    logic                  mul_en;
    opa_e                  mul_opa;
    opb_e                  mul_opb;
    logic [HOLD_W-1:0]     mul_hold_a;
    logic [HOLD_W-1:0]     mul_hold_b;
    logic                  mul_basis;
    logic                  mul_ring_row;
    logic [SLOT_IDX_W-1:0] mul_slot;
    logic [BIT_IDX_W-1:0]  mul_bit;
    logic [ACC_IDX_W-1:0]  acc_idx;
    logic                  acc_clear;
    logic                  acc_keep;
    logic                  acc_emit;
    logic                  acc_addend;
    logic                  as_en;
    as_x_e                 as_x;
    as_y_e                 as_y;
    logic                  as_neg;
    logic [HOLD_W-1:0]     as_hold;
    logic [SLOT_IDX_W-1:0] as_slot;
    logic                  cu_en;
    logic                  cu_cdata;
    cu_factor_e            cu_factor;
    logic [7:0]            cu_imm;
    logic                  cu_addend;
    logic [SLOT_IDX_W-1:0] cu_slot;
    logic                  ts_en;
    logic                  ts_sel;
  } stage1_t;

  // multiply and reduce controls
  typedef struct packed {
    logic                  valid;
    cls_e                  cls;
    logic                  basis;
    logic [SLOT_IDX_W-1:0] slot;
    logic [ACC_IDX_W-1:0]  acc_idx;
    logic                  acc_clear;
    logic                  acc_keep;
    logic                  acc_emit;
    logic                  acc_addend;
  } mul_ctl_t;

  typedef struct packed {
    logic                  valid;
    logic                  addend;
    cls_e                  cls;
    logic [SLOT_IDX_W-1:0] slot;
  } cu_ctl_t;

  stage1_t s1_r;
  stage1_t s1_nxt;

  always_comb begin
    s1_nxt.valid        = i_uop.valid && !i_uop.zero;
    s1_nxt.cls          = i_uop.cls;
    s1_nxt.rd_latch     = i_uop.rd_en ? i_uop.rd_latch : RL_NONE;
    s1_nxt.mul_en       = i_uop.mul_en;
    s1_nxt.mul_opa      = i_uop.mul_opa;
    s1_nxt.mul_opb      = i_uop.mul_opb;
    s1_nxt.mul_hold_a   = i_uop.mul_hold_a;
    s1_nxt.mul_hold_b   = i_uop.mul_hold_b;
    s1_nxt.mul_basis    = i_uop.mul_basis;
    s1_nxt.mul_ring_row = i_uop.mul_ring_row;
    s1_nxt.mul_slot     = i_uop.mul_slot;
    s1_nxt.mul_bit      = i_uop.mul_bit;
    s1_nxt.acc_idx      = i_uop.acc_idx;
    s1_nxt.acc_clear    = i_uop.acc_clear;
    s1_nxt.acc_keep     = i_uop.acc_keep;
    s1_nxt.acc_emit     = i_uop.acc_emit;
    s1_nxt.acc_addend   = i_uop.acc_addend;
    s1_nxt.as_en        = i_uop.as_en;
    s1_nxt.as_x         = i_uop.as_x;
    s1_nxt.as_y         = i_uop.as_y;
    s1_nxt.as_neg       = i_uop.as_neg;
    s1_nxt.as_hold      = i_uop.as_hold;
    s1_nxt.as_slot      = i_uop.as_slot;
    s1_nxt.cu_en        = i_uop.cu_en;
    s1_nxt.cu_cdata     = i_uop.cu_cdata;
    s1_nxt.cu_factor    = i_uop.cu_factor;
    s1_nxt.cu_imm       = i_uop.cu_imm;
    s1_nxt.cu_addend    = i_uop.cu_addend;
    s1_nxt.cu_slot      = i_uop.cu_slot;
    s1_nxt.ts_en        = i_uop.ts_en;
    s1_nxt.ts_sel       = i_uop.ts_sel;
  end

  // Reset leaves the clear pending, so the temporaries below are zero before the first operation
  // after a reset even though they have no reset of their own.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r   <= '0;
      zero_r <= 1'b1;
    end else begin
      s1_r   <= s1_nxt;
      zero_r <= i_uop.valid && i_uop.zero;
    end
  end

  // operand select
  logic [WORD_W-1:0] opa;
  logic [WORD_W-1:0] opb;
  logic              opa_bit;
  logic [WORD_W-1:0] car_value;

  // a second copy counts only in lanes that own a channel of that row
  logic              second_row;
  logic              car_row;

  assign second_row = present_of(s1_r.cls, SLOT_IDX_W'(1));
  assign car_row = s1_r.mul_ring_row && i_bcast.row;
  assign car_value = (i_bcast.valid && !(car_row && !second_row)) ? i_bcast.value : '0;
  assign opa_bit = exponent_bit(offset_of(s1_r.cls, s1_r.mul_slot, s1_r.mul_basis), s1_r.mul_bit);

  always_comb begin
    unique case (s1_r.mul_opa)
      OA_ONE:    opa = WORD_W'(1);
      OA_XLO:    opa = x_r[31:0];
      OA_XHI:    opa = x_r[63:32];
      OA_RES:    opa = res_r;
      OA_CAR:    opa = car_value;
      OA_HOLD:   opa = hold_r[s1_r.mul_hold_a];
      OA_EXPSEL: opa = opa_bit ? res_r : hold_r[s1_r.mul_hold_a];
      OA_CDATA:  opa = const_data;
      default:   opa = '0;
    endcase
    unique case (s1_r.mul_opb)
      OB_RLO:   opb = compute_data[31:0];
      OB_RHI:   opb = compute_data[63:32];
      OB_YHI:   opb = y_r;
      OB_CDATA: opb = const_data;
      OB_HOLD:  opb = hold_r[s1_r.mul_hold_b];
      OB_OPA:   opb = opa;
      default:  opb = WORD_W'(1);
    endcase
  end

  // multiplier, two stages of 16 x 16 partial products
  logic     [WORD_W-1:0]       mul_a_r;
  logic     [WORD_W-1:0]       mul_b_r;
  mul_ctl_t                    m0_r;
  logic     [       3:0][31:0] partial_r;
  mul_ctl_t                    m1_r;
  logic     [      63:0]       product_r;
  mul_ctl_t                    m2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m0_r <= '0;
      m1_r <= '0;
      m2_r <= '0;
    end else begin
      m0_r.valid      <= s1_r.valid && s1_r.mul_en;
      m0_r.cls        <= s1_r.cls;
      m0_r.basis      <= s1_r.mul_basis;
      m0_r.slot       <= s1_r.mul_slot;
      m0_r.acc_idx    <= s1_r.acc_idx | ACC_IDX_W'(car_row && second_row);
      m0_r.acc_clear  <= s1_r.acc_clear;
      m0_r.acc_keep   <= s1_r.acc_keep;
      m0_r.acc_emit   <= s1_r.acc_emit;
      m0_r.acc_addend <= s1_r.acc_addend;
      m1_r            <= zero_r ? '0 : m0_r;
      m2_r            <= zero_r ? '0 : m1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (zero_r) begin
      mul_a_r   <= '0;
      mul_b_r   <= '0;
      partial_r <= '0;
      product_r <= '0;
    end else begin
      if (s1_r.valid && s1_r.mul_en) begin
        mul_a_r <= opa;
        mul_b_r <= opb;
      end
      partial_r[0] <= mul_a_r[15:0] * mul_b_r[15:0];
      partial_r[1] <= mul_a_r[15:0] * mul_b_r[31:16];
      partial_r[2] <= mul_a_r[31:16] * mul_b_r[15:0];
      partial_r[3] <= mul_a_r[31:16] * mul_b_r[31:16];
      product_r <= {partial_r[3], partial_r[0]} + {15'd0, {1'b0, partial_r[1]} +
                                                     {1'b0, partial_r[2]}, 16'd0};
    end
  end

  // accumulate
  logic [ACC_COUNT-1:0][ACC_W-1:0] acc_r;
  logic [    ACC_W-1:0]            acc_sum;
  logic [    ACC_W-1:0]            acc_extra;
  logic [    ACC_W-1:0]            reduce_in_r;
  logic                            reduce_valid_r;
  logic [ OFFSET_W-1:0]            reduce_offset_r;

  assign acc_extra = !m2_r.acc_addend ? '0 : m2_r.basis ? ACC_W'(corr_hi_r) : ACC_W'(corr_lo_r);
  assign acc_sum   = (m2_r.acc_clear ? '0 : acc_r[m2_r.acc_idx]) + ACC_W'(product_r) + acc_extra;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reduce_valid_r <= 1'b0;
    end else begin
      reduce_valid_r <= !zero_r && m2_r.valid && m2_r.acc_emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (zero_r) begin
      acc_r           <= '0;
      reduce_in_r     <= '0;
      reduce_offset_r <= '0;
    end else if (m2_r.valid) begin
      if (m2_r.acc_keep) acc_r[m2_r.acc_idx] <= acc_sum;
      if (m2_r.acc_emit) begin
        reduce_in_r     <= acc_sum;
        reduce_offset_r <= offset_of(m2_r.cls, m2_r.slot, m2_r.basis);
      end
    end
  end

  // folding reducer mod 2^32 - c, three folds and a final subtract
  logic [        55:0] fold1_r;
  logic [        37:0] fold2_r;
  logic [OFFSET_W-1:0] fold1_offset_r;
  logic [OFFSET_W-1:0] fold2_offset_r;
  logic [  WORD_W+1:0] fold3;
  logic                fold1_valid_r;
  logic                fold2_valid_r;

  assign fold3 = (WORD_W + 2)'(fold2_r[37:32] * fold2_offset_r) + (WORD_W + 2)'(fold2_r[31:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold1_valid_r <= 1'b0;
      fold2_valid_r <= 1'b0;
    end else begin
      fold1_valid_r <= reduce_valid_r && !zero_r;
      fold2_valid_r <= fold1_valid_r && !zero_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (zero_r) begin
      fold1_r        <= '0;
      fold2_r        <= '0;
      fold1_offset_r <= '0;
      fold2_offset_r <= '0;
      res_r          <= '0;
    end else begin
      if (reduce_valid_r) begin
        fold1_r <= 56'(reduce_in_r[ACC_W-1:32] * reduce_offset_r) + 56'(reduce_in_r[31:0]);
        fold1_offset_r <= reduce_offset_r;
      end
      if (fold1_valid_r) begin
        fold2_r        <= 38'(fold1_r[55:32] * fold1_offset_r) + 38'(fold1_r[31:0]);
        fold2_offset_r <= fold1_offset_r;
      end
      if (fold2_valid_r) res_r <= fold_final(8'(fold2_r[37:32]), fold2_r[31:0], fold2_offset_r);
    end
  end

  // latches and table select
  always_ff @(posedge i_clk) begin
    if (zero_r) begin
      x_r      <= '0;
      y_r      <= '0;
      sx_r     <= '0;
      sy_r     <= '0;
      select_r <= '0;
    end else if (s1_r.valid) begin
      unique case (s1_r.rd_latch)
        RL_X:    x_r <= compute_data;
        RL_Y:    y_r <= compute_data[63:32];
        RL_SX:   sx_r <= compute_data;
        RL_SY:   sy_r <= compute_data;
        default: ;
      endcase
      if (s1_r.ts_en) begin
        select_r <= (compute_data & {64{s1_r.ts_sel}}) | (select_r & ~{64{s1_r.ts_sel}});
      end
    end
  end

  // modular add and subtract, both halves
  logic [63:0] as_x;
  logic [63:0] as_y;
  logic [63:0] as_result;

  always_comb begin
    unique case (s1_r.as_x)
      AX_HOLD: as_x = {32'd0, hold_r[s1_r.as_hold]};
      AX_AS:   as_x = as_r;
      default: as_x = sx_r;
    endcase
    as_y = (s1_r.as_y == AY_CR) ? {corr_hi_r[WORD_W-1:0], corr_lo_r[WORD_W-1:0]} : compute_data;
    for (int half = 0; half < 2; half++) begin
      as_result[half*32+:32] = s1_r.as_neg ? mod_sub(as_x[half*32+:32], as_y[half*32+:32],
                                                     offset_of(s1_r.cls, s1_r.as_slot, half[0])) :
          mod_add(as_x[half*32+:32], as_y[half*32+:32], offset_of(s1_r.cls, s1_r.as_slot, half[0]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (zero_r) begin
      as_r <= '0;
    end else if (s1_r.valid && s1_r.as_en) begin
      as_r <= as_result;
    end
  end

  // small-factor multiply and its reduction or bias
  logic    [ 7:0]       cu_factor;
  logic    [63:0]       cu_in;
  logic    [ 1:0][39:0] cu_product_r;
  cu_ctl_t              cu_ctl_r;

  always_comb begin
    unique case (s1_r.cu_factor)
      CF_ALPHA:    cu_factor = i_bcast.alpha;
      CF_ALPHA_M1: cu_factor = i_bcast.alpha - 8'd1;
      default:     cu_factor = s1_r.cu_imm;
    endcase
    cu_in = s1_r.cu_cdata ? {const_data, const_data} : compute_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cu_ctl_r <= '0;
    end else begin
      cu_ctl_r.valid  <= s1_r.valid && s1_r.cu_en;
      cu_ctl_r.addend <= s1_r.cu_addend;
      cu_ctl_r.cls    <= s1_r.cls;
      cu_ctl_r.slot   <= s1_r.cu_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (zero_r) begin
      cu_product_r <= '0;
    end else if (s1_r.valid && s1_r.cu_en) begin
      cu_product_r[0] <= cu_factor * cu_in[31:0];
      cu_product_r[1] <= cu_factor * cu_in[63:32];
    end
  end

  // the addend form is m * 2^8 - f * k, which stays positive and adds a multiple of m
  logic [1:0][CORR_W-1:0] cu_result;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      logic [OFFSET_W-1:0] offset;
      offset = offset_of(cu_ctl_r.cls, cu_ctl_r.slot, half[0]);
      if (cu_ctl_r.addend) begin
        cu_result[half] = ((CORR_W'(1) << 40) - (CORR_W'(offset) << 8)) -
            CORR_W'(cu_product_r[half]);
      end else begin
        cu_result[half] =
            CORR_W'(fold_final(cu_product_r[half][39:32], cu_product_r[half][31:0], offset));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (zero_r) begin
      corr_lo_r <= '0;
      corr_hi_r <= '0;
    end else if (cu_ctl_r.valid) begin
      corr_lo_r <= cu_result[0];
      corr_hi_r <= cu_result[1];
    end
  end

  // hold registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_uop.valid && i_uop.zero)) begin
      hold_r <= '0;
    end else if (i_uop.valid && i_uop.hw_en) begin
      hold_r[i_uop.hw_idx] <= hold_wr_data;
    end
  end

`ifndef SYNTHESIS
  // temporaries as the zeroization check in wdw_top reads them; unused under any other top
  /* verilator lint_off UNUSEDSIGNAL */
  logic hold_zero;
  logic pipe_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hold_zero = hold_r == '0;
  assign pipe_zero = mul_a_r == '0 && mul_b_r == '0 && partial_r == '0 && product_r == '0
      && acc_r == '0 && reduce_in_r == '0 && reduce_offset_r == '0 && fold1_r == '0
      && fold2_r == '0 && fold1_offset_r == '0 && fold2_offset_r == '0 && res_r == '0
      && x_r == '0 && y_r == '0 && sx_r == '0 && sy_r == '0 && select_r == '0 && as_r == '0
      && cu_product_r == '0 && corr_lo_r == '0 && corr_hi_r == '0;

  a_no_const_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_uop.valid && i_uop.cst_en) |-> !xfer_const_write)
  else $error("wdw_lane_core %0d.%0d: constant write during compute", i_segment, i_seg_lane);

  a_reducer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fold2_valid_r |-> (fold3 < (WORD_W + 2)'(64'h1_0008_0000)))
  else $error("wdw_lane_core %0d.%0d: reducer input out of range", i_segment, i_seg_lane);

`endif

endmodule
