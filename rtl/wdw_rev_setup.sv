module wdw_rev_setup
  import wdw_pkg::*;
  import wdw_rev_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_start,
    input  rev_req_t  i_req,
    output logic      o_busy,
    output logic      o_done_valid,
    output rev_done_t o_done,

    input logic              i_flush_valid,
    input logic [SLOT_W-1:0] i_flush_slot,

    output logic  o_pass_valid,
    output pass_t o_pass,
    input  logic  i_pass_accept,
    input  logic  i_ctx_idle,
    output logic  o_discard,

    output logic     o_kcmd_valid,
    output krd_cmd_t o_kcmd,
    input  logic     i_kcmd_ready,
    output logic     o_kabort,
    input  logic     i_kidle,

    output logic [SLOT_W-1:0] o_slot,
    input  logic              i_sink_idle
);

  typedef enum logic [3:0] {
    S_IDLE       = 4'd0,
    S_PRODUCT    = 4'd1,
    S_COPY_BITS  = 4'd2,
    S_LOAD       = 4'd3,
    S_FETCH      = 4'd4,
    S_STEP       = 4'd5,
    S_FIX        = 4'd6,
    S_OUT        = 4'd7,
    S_CLEAR_AREA = 4'd8,
    S_CLEAR_BITS = 4'd9,
    S_SETTLE     = 4'd10,
    S_WAIT       = 4'd11,
    S_ABORT      = 4'd12
  } setup_state_e;

  setup_state_e       state_r;
  // M1 mod N needs only the slot, class and key fields of a request
  /* verilator lint_off UNUSEDSIGNAL */
  rev_req_t           req_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [7:0] step_r;
  logic         [5:0] word_r;
  logic         [4:0] bit_r;
  logic               kcmd_sent_r;
  logic               aborted_r;
  logic         [7:0] channels;
  logic         [7:0] words;
  logic         [5:0] shift;
  logic               needs_key;
  logic               flush_hit;
  pass_t              pass;

  assign channels = class_channels(req_r.cls);
  assign words = class_words(req_r.cls);
  assign shift = m1_shift_words(req_r.cls);
  assign flush_hit = i_flush_valid && (i_flush_slot == req_r.slot) && (state_r != S_IDLE);

  always_comb begin
    pass = '0;
    pass.op = PS_MAC;
    pass.rd_base = SETUP_BASE;
    pass.wr_base = SETUP_BASE;
    pass.len = LEN_W'(channels);
    pass.mask_lo = '1;
    pass.mask_hi = '1;
    pass.xa = SC_ZERO;
    pass.xb = SC_ZERO;
    pass.xc = SC_ZERO;
    pass.c1 = SC_ZERO;
    pass.c2 = SC_ZERO;
    pass.bsel = BS_HI;
    pass.vsel = VS_LO;
    pass.stream = SR_NONE;
    pass.write = 1'b1;
    needs_key = 1'b0;
    case (state_r)
      // M1 as the product of the B1 primes
      S_PRODUCT: begin
        pass.len = LEN_W'(step_r) + 1'b1;
        pass.mask_lo = LEN_W'(step_r);
        pass.mask_hi = '0;
        pass.xa = SC_PRIME;
        pass.c1 = (step_r == '0) ? SC_PRIME : SC_ZERO;
        pass.prime = b1_prime(step_r);
      end
      S_COPY_BITS: begin
        pass.wr_base = BITS_BASE;
        pass.len = LEN_W'(shift);
        pass.mask_hi = '0;
        pass.xa = SC_ONE;
      end
      // A = M1 >> 32 shift beside N, the low words of M1 stay in the bit area
      S_LOAD: begin
        pass.op = PS_LOAD;
        pass.rd_base = SETUP_BASE + RAM_ADDR_W'(shift);
        pass.mask_lo = LEN_W'(channels) - LEN_W'(shift);
        pass.stream = SR_KEY;
        pass.key_count = words;
        needs_key = 1'b1;
      end
      S_FETCH: begin
        pass.op = PS_FETCH;
        pass.rd_base = BITS_BASE + RAM_ADDR_W'(word_r);
        pass.len = LEN_W'(1);
        pass.write = 1'b0;
      end
      // A = 2A + bit - N while A >= 0, and + N while A < 0. A stays in [-N, N), so every step is
      // one add or subtract picked by the sign of the last one and never waits for a compare.
      S_STEP: begin
        pass.op = PS_NR;
        pass.bit_index = bit_r;
      end
      S_FIX:   pass.op = PS_NRFIX;
      S_OUT: begin
        pass.op = PS_OUT;
        pass.len = LEN_W'(words);
        pass.descending = 1'b1;
        pass.out_last = 1'b1;
        pass.write = 1'b0;
      end
      S_CLEAR_AREA, S_ABORT: begin
        pass.mask_lo = '0;
        pass.mask_hi = '0;
      end
      S_CLEAR_BITS: begin
        pass.rd_base = BITS_BASE;
        pass.wr_base = BITS_BASE;
        pass.len = LEN_W'(shift);
        pass.mask_lo = '0;
        pass.mask_hi = '0;
      end
      default: ;
    endcase
  end

  always_comb begin
    o_kcmd = '0;
    o_kcmd.handle = req_r.key;
    o_kcmd.comp = req_r.comp;
    o_kcmd.count = words;
  end

  assign o_kcmd_valid = needs_key && !kcmd_sent_r;
  assign o_pass_valid = (state_r inside {S_PRODUCT, S_COPY_BITS, S_LOAD, S_FETCH, S_STEP, S_FIX,
                                         S_OUT, S_CLEAR_AREA, S_CLEAR_BITS}) &&
      (!needs_key || kcmd_sent_r || i_kcmd_ready);
  assign o_pass = pass;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      req_r        <= '0;
      step_r       <= '0;
      word_r       <= '0;
      bit_r        <= '0;
      kcmd_sent_r  <= 1'b0;
      aborted_r    <= 1'b0;
      o_done_valid <= 1'b0;
      o_done       <= '0;
    end else begin
      o_done_valid <= 1'b0;
      if (o_kcmd_valid && i_kcmd_ready) kcmd_sent_r <= 1'b1;
      if (o_pass_valid && i_pass_accept) kcmd_sent_r <= 1'b0;

      case (state_r)
        S_IDLE: begin
          if (i_start) begin
            req_r     <= i_req;
            step_r    <= '0;
            aborted_r <= 1'b0;
            state_r   <= S_PRODUCT;
          end
        end
        S_PRODUCT: begin
          if (i_pass_accept) begin
            step_r <= step_r + 1'b1;
            if (step_r == channels - 1'b1) state_r <= S_COPY_BITS;
          end
        end
        S_COPY_BITS:  if (i_pass_accept) state_r <= S_LOAD;
        S_LOAD: begin
          if (i_pass_accept) begin
            word_r  <= shift - 1'b1;
            state_r <= S_FETCH;
          end
        end
        S_FETCH: begin
          if (i_pass_accept) begin
            bit_r   <= 5'd31;
            state_r <= S_STEP;
          end
        end
        S_STEP: begin
          if (i_pass_accept) begin
            bit_r <= bit_r - 1'b1;
            if (bit_r == '0) begin
              word_r  <= word_r - 1'b1;
              state_r <= (word_r == '0) ? S_FIX : S_FETCH;
            end
          end
        end
        S_FIX:        if (i_pass_accept) state_r <= S_OUT;
        S_OUT:        if (i_pass_accept) state_r <= S_CLEAR_AREA;
        S_CLEAR_AREA: if (i_pass_accept) state_r <= S_CLEAR_BITS;
        S_CLEAR_BITS: if (i_pass_accept) state_r <= S_SETTLE;
        S_SETTLE:     state_r <= S_WAIT;
        S_WAIT: begin
          if (i_ctx_idle && i_sink_idle) begin
            o_done_valid  <= !aborted_r;
            o_done.slot   <= req_r.slot;
            o_done.flag   <= 1'b0;
            o_done.status <= ST_OK;
            state_r       <= S_IDLE;
          end
        end
        S_ABORT:      if (i_ctx_idle && i_kidle) state_r <= S_CLEAR_AREA;
        default:      state_r <= S_IDLE;
      endcase

      if (flush_hit) begin
        aborted_r   <= 1'b1;
        kcmd_sent_r <= 1'b0;
        if (!(state_r inside {S_CLEAR_AREA, S_CLEAR_BITS, S_SETTLE, S_WAIT})) state_r <= S_ABORT;
      end
    end
  end

  assign o_busy = (state_r != S_IDLE);
  assign o_discard = aborted_r;
  assign o_kabort = flush_hit;
  assign o_slot = req_r.slot;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == S_IDLE)
  else $error("wdw_rev_setup: request started while busy");

  a_class_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_req.cls != CLS_NONE)
  else $error("wdw_rev_setup: request without a class");
`endif

endmodule
