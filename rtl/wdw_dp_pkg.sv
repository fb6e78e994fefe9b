package wdw_dp_pkg;

  import wdw_pkg::*;

  // lane datapath sizes
  localparam int unsigned HOLD_DEPTH = 16;
  localparam int unsigned HOLD_W = 4;
  localparam int unsigned ACC_IDX_W = 2;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned SLOT_IDX_W = 2;
  localparam int unsigned MAX_SLOTS = 3;
  localparam int unsigned BIT_IDX_W = 5;

  typedef enum logic [2:0] {
    RL_NONE = 3'd0,
    RL_X    = 3'd1,
    RL_Y    = 3'd2,
    RL_SX   = 3'd3,
    RL_SY   = 3'd4
  } rd_latch_e;

  typedef enum logic [3:0] {
    OA_ZERO   = 4'd0,
    OA_ONE    = 4'd1,
    OA_XLO    = 4'd2,
    OA_XHI    = 4'd3,
    OA_RES    = 4'd4,
    OA_CAR    = 4'd5,
    OA_HOLD   = 4'd6,
    OA_EXPSEL = 4'd7,
    OA_CDATA  = 4'd8
  } opa_e;

  typedef enum logic [2:0] {
    OB_ONE   = 3'd0,
    OB_RLO   = 3'd1,
    OB_RHI   = 3'd2,
    OB_YHI   = 3'd3,
    OB_CDATA = 3'd4,
    OB_HOLD  = 3'd5,
    OB_OPA   = 3'd6
  } opb_e;

  typedef enum logic [2:0] {
    HS_RES    = 3'd0,
    HS_ASLO   = 3'd1,
    HS_XLO    = 3'd2,
    HS_XHI    = 3'd3,
    HS_EXPSEL = 3'd4
  } hold_src_e;

  typedef enum logic [1:0] {
    AX_SX   = 2'd0,
    AX_HOLD = 2'd1,
    AX_AS   = 2'd2
  } as_x_e;

  typedef enum logic [0:0] {
    AY_RDATA = 1'd0,
    AY_CR    = 1'd1
  } as_y_e;

  typedef enum logic [1:0] {
    CF_ALPHA    = 2'd0,
    CF_ALPHA_M1 = 2'd1,
    CF_IMM      = 2'd2
  } cu_factor_e;

  typedef enum logic [3:0] {
    WS_ZERO  = 4'd0,
    WS_SPLIT = 4'd1,
    WS_AS    = 4'd2,
    WS_CR    = 4'd3,
    WS_SX    = 4'd4,
    WS_SEL   = 4'd5,
    WS_SELN  = 4'd6,
    WS_HOLD2 = 4'd7,
    WS_TSEL  = 4'd8,
    WS_SPLIT_RES = 4'd9,
    WS_MERGE = 4'd10
  } wr_src_e;

  // lane micro-operation, one per cycle, broadcast to every lane of the job
  typedef struct packed {
    logic valid;
    cls_e cls;
    logic bank;
    logic zero;

    // bank read on the compute port
    logic                   rd_en;
    logic [BANK_ADDR_W-1:0] rd_addr;
    rd_latch_e              rd_latch;

    // constant slice read, optionally offset by the tag of the arriving ring value
    logic                    cst_en;
    logic [CONST_ADDR_W-1:0] cst_addr;
    logic                    cst_ring;

    // multiply, accumulate and reduce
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

    // hold register write
    logic                  hw_en;
    logic [HOLD_W-1:0]     hw_idx;
    hold_src_e             hw_src;
    logic [HOLD_W-1:0]     hw_idx2;
    logic                  hw_basis;
    logic [SLOT_IDX_W-1:0] hw_slot;
    logic [BIT_IDX_W-1:0]  hw_bit;

    // ring injection
    logic                  inj_en;
    logic                  inj_extra;
    logic                  inj_kill;
    logic                  inj_res;
    logic                  inj_copy;
    logic [HOLD_W-1:0]     inj_hold;
    logic [SLOT_IDX_W-1:0] inj_slot;

    // modular add and subtract
    logic                  as_en;
    as_x_e                 as_x;
    as_y_e                 as_y;
    logic                  as_neg;
    logic [HOLD_W-1:0]     as_hold;
    logic [SLOT_IDX_W-1:0] as_slot;

    // small-factor multiply (alpha corrections, immediates)
    logic                  cu_en;
    logic                  cu_cdata;
    cu_factor_e            cu_factor;
    logic [7:0]            cu_imm;
    logic                  cu_addend;
    logic [SLOT_IDX_W-1:0] cu_slot;

    // bank write on the compute port
    logic                   wr_en;
    logic [BANK_ADDR_W-1:0] wr_addr;
    wr_src_e                wr_src;
    logic [HOLD_W-1:0]      wr_hold_hi;
    logic [HOLD_W-1:0]      wr_hold_lo;
    logic                   wr_sel;
    logic [1:0]             wr_half;

    // masked table select
    logic ts_en;
    logic ts_sel;
  } dp_uop_t;

  // value a lane puts on the ring
  typedef struct packed {
    logic              inject;
    logic              valid;
    logic              row;
    logic [TAG_W-1:0]  tag;
    logic [WORD_W-1:0] value;
  } dp_ring_t;

  // value held in one ring register
  typedef struct packed {
    logic              valid;
    logic              row;
    logic [TAG_W-1:0]  tag;
    logic [WORD_W-1:0] value;
  } ring_car_t;

  // what the ring returns to a lane
  typedef struct packed {
    logic               valid;
    logic               row;
    logic [WORD_W-1:0]  value;
    logic               next_row;
    logic [TAG_W-1:0]   next_tag;
    logic [ALPHA_W-1:0] alpha;
  } dp_bcast_t;

  // ring of a one-segment class closed after its last channel
  typedef enum logic [1:0] {
    SHORT_NONE = 2'd0,
    SHORT_9    = 2'd1,
    SHORT_13   = 2'd2
  } short_ring_e;

  // per-segment ring control, in step with the micro-operation
  typedef struct packed {
    logic        zero;
    short_ring_e short_ring;
    logic        alpha_first;
    logic        alpha_accumulate;
    logic        alpha_done;
    logic        alpha_b2_to_b1;
  } dp_ringctl_t;

  // field groups the engines set together
  function automatic dp_uop_t uop_read(dp_uop_t uop, logic [BANK_ADDR_W-1:0] addr,
                                       rd_latch_e latch);
    uop.rd_en    = 1'b1;
    uop.rd_addr  = addr;
    uop.rd_latch = latch;
    return uop;
  endfunction

  // a product reduced on its own, outside the accumulators kept for the ring
  function automatic dp_uop_t uop_product(dp_uop_t uop, opa_e opa, opb_e opb, logic basis,
                                          logic [SLOT_IDX_W-1:0] slot);
    uop.mul_en    = 1'b1;
    uop.mul_opa   = opa;
    uop.mul_opb   = opb;
    uop.mul_basis = basis;
    uop.mul_slot  = slot;
    uop.acc_idx   = 2'd3;
    uop.acc_clear = 1'b1;
    uop.acc_emit  = 1'b1;
    return uop;
  endfunction

  function automatic dp_uop_t uop_hold_write(dp_uop_t uop, logic [HOLD_W-1:0] index,
                                             hold_src_e source);
    uop.hw_en  = 1'b1;
    uop.hw_idx = index;
    uop.hw_src = source;
    return uop;
  endfunction

  // both halves of a slot from the hold pair 2 * slot and 2 * slot + 1
  function automatic dp_uop_t uop_pair_write(dp_uop_t uop, logic [BANK_ADDR_W-1:0] addr,
                                             logic [SLOT_IDX_W-1:0] slot);
    uop.wr_en      = 1'b1;
    uop.wr_addr    = addr;
    uop.wr_src     = WS_HOLD2;
    uop.wr_hold_hi = HOLD_W'(2 * slot + 1);
    uop.wr_hold_lo = HOLD_W'(2 * slot);
    return uop;
  endfunction



  // constant-slice base of each class and slot
  function automatic logic [NUM_CLASSES*MAX_SLOTS*CONST_ADDR_W-1:0] build_slice_bases();
    logic [NUM_CLASSES*MAX_SLOTS*CONST_ADDR_W-1:0] bases;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      for (int slot = 0; slot < MAX_SLOTS; slot++) begin
        bases[(cls*MAX_SLOTS+slot)*CONST_ADDR_W+:CONST_ADDR_W] =
            CONST_ADDR_W'(cslice_base(cls_e'(cls), slot));
      end
    end
    return bases;
  endfunction

  localparam logic [NUM_CLASSES*MAX_SLOTS*CONST_ADDR_W-1:0] SLICE_BASES = build_slice_bases();

  function automatic logic [CONST_ADDR_W-1:0] slice_base(cls_e cls, logic [SLOT_IDX_W-1:0] slot);
    if ((cls == CLS_NONE) || (slot >= SLOT_IDX_W'(MAX_SLOTS))) return '0;
    return SLICE_BASES[(int'(cls)*MAX_SLOTS+int'(slot))*CONST_ADDR_W+:CONST_ADDR_W];
  endfunction

  // multiplication schedule of a class
  typedef struct packed {
    logic [7:0] h;
    logic [1:0] slots;
    logic [6:0] ring_len;
    logic [1:0] waves;
    logic       copy;
    logic [9:0] be_len;
    logic [9:0] be1_start;
    logic [4:0] pair_delay;
    logic [4:0] u_delay;
    logic       corr_early;
    logic [9:0] be2_gap;
    logic [4:0] fix_delay;
    logic [9:0] ii;
    logic [9:0] latency;
    logic [2:0] inflight;
  } mm_plan_t;

  // the ring of a one-segment class is closed after its last channel and a joined ring counts its
  // return register, so a basis extension takes waves * slots laps of ring_len cycles; the delays
  // place the steps of an MM so that MMs started ii apart never share a multiplier, port, ring or
  // alpha cycle
  // A short second wave of a two-row class fills at most half of the ring. Its lanes put every value
  // on the ring a second time once the first copies have moved on, and both rows share one lap that
  // ends when the second copies have gone round.
  function automatic mm_plan_t mm_plan(cls_e cls);
    mm_plan_t          plan;
    int unsigned       h;
    int unsigned       slots;
    int unsigned       ring_len;
    int unsigned       waves;
    bit                copy;
    int unsigned       be_len;
    int unsigned       delay1;
    int unsigned       pair_delay;
    int unsigned       u_delay;
    int unsigned       delay2;
    int unsigned       fix_delay;
    bit                corr_early;
    logic        [9:0] ii;
    h = cls_channels(cls);
    slots = cls_slots(cls);
    ring_len = (cls_segs(cls) == 1) ? h : cls_lanes(cls) + 1;
    waves = (h > ring_len) ? 2 : 1;
    copy = (waves == 2) && (slots == 2) && (2 * (h - ring_len) <= cls_lanes(cls));
    be_len = copy ? 3 * ring_len + h - ring_len : waves * slots * ring_len;
    delay1 = 0;
    pair_delay = 0;
    u_delay = 0;
    delay2 = 0;
    fix_delay = 0;
    corr_early = 1'b0;
    case (cls)
      CLS_256: begin
        delay1 = 2;
        u_delay = 4;
        delay2 = 9;
        fix_delay = 5;
        corr_early = 1'b1;
        ii = 10'd27;
      end
      CLS_384: begin
        delay1 = 6;
        u_delay = 8;
        delay2 = 13;
        fix_delay = 9;
        corr_early = 1'b1;
        ii = 10'd35;
      end
      default: ii = 10'(2 * be_len + 2 * slots + 32);
    endcase
    plan.h = 8'(h);
    plan.slots = 2'(slots);
    plan.ring_len = 7'(ring_len);
    plan.waves = 2'(waves);
    plan.copy = copy;
    plan.be_len = 10'(be_len);
    plan.pair_delay = 5'(pair_delay);
    plan.u_delay = 5'(u_delay);
    plan.corr_early = corr_early;
    plan.fix_delay = 5'(fix_delay);
    plan.ii = ii;
    plan.inflight = 3'((HOLD_DEPTH / (2 * slots) > 4) ? 4 : HOLD_DEPTH / (2 * slots));
    // with several slots the extra ring position takes the last slot straight from the reducer
    // and the last row of the B1 result takes its alpha correction in the accumulator
    if (slots > 1) begin
      plan.be1_start = 10'(2 * slots + 13);
      plan.be2_gap   = 10'd20;
      plan.latency   = 10'(2 * slots + 13 + 2 * be_len + 20 + 8);
    end else begin
      plan.be1_start = 10'(2 * slots + 15 + delay1);
      plan.be2_gap = 10'(22 + pair_delay + u_delay + delay2);
      plan.latency = 10'(2 * slots + 15 + delay1 + 2 * be_len + 22 + pair_delay + u_delay + delay2 +
                         10 + fix_delay);
    end
    return plan;
  endfunction

endpackage
