module wdw_rev_alu
  import wdw_pkg::*;
  import wdw_rev_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic  [NUM_CTX-1:0] i_pass_valid,
    output logic  [NUM_CTX-1:0] o_pass_accept,
    input  pass_t [NUM_CTX-1:0] i_pass,
    output logic  [NUM_CTX-1:0] o_ctx_idle,
    input  logic  [NUM_CTX-1:0] i_discard,

    input  logic [NUM_CTX-1:0]             i_key_valid,
    input  logic [NUM_CTX-1:0][WORD_W-1:0] i_key_word,
    output logic [NUM_CTX-1:0]             o_key_pop,

    input  logic              i_xi_valid,
    input  logic [WORD_W-1:0] i_xi,
    output logic              o_xi_pop,

    output logic                    o_ob_rd_en,
    output logic [OPBUF_ADDR_W-1:0] o_ob_rd_addr,
    input  logic [      DATA_W-1:0] i_ob_rd_data,
    output logic                    o_ob_want,
    input  logic                    i_ob_stall,

    output logic                  o_rd_en,
    output logic [RAM_ADDR_W-1:0] o_rd_addr,
    input  logic [          63:0] i_rd_data,
    output logic                  o_wr_en,
    output logic [RAM_ADDR_W-1:0] o_wr_addr,
    output logic [          63:0] o_wr_data,

    input  logic [NUM_CTX-1:0][OUT_CNT_W-1:0] i_out_free,
    output logic [NUM_CTX-1:0]                o_out_valid,
    output logic [ WORD_W-1:0]                o_out_word,
    output logic                              o_out_last,

    output logic [NUM_CTX-1:0] o_zero,
    output logic [NUM_CTX-1:0] o_equal
);

  localparam int unsigned CTX_W = 1;
  localparam int unsigned SINCE_W = 3;
  localparam int unsigned OB_IDX_W = 12;

  typedef struct packed {
    logic                  valid;
    logic [CTX_W-1:0]      ctx;
    pass_op_e              op;
    logic                  first;
    logic                  last;
    logic                  write;
    logic [RAM_ADDR_W-1:0] wr_addr;
    vsel_e                 vsel;
    logic                  double_n;
    logic                  bit_value;
    logic                  out_stream;
    logic                  fetch_stream;
    logic                  out_last;
    logic                  discard;
    logic [WORD_W-1:0]     carry1_init;
    logic [WORD_W-1:0]     carry2_init;
  } ctl_t;

  // issue state
  logic                                         active_r;
  logic        [      CTX_W-1:0]                active_ctx_r;
  // alpha_start is taken from the offered pass at acceptance, never from the held copy
  /* verilator lint_off UNUSEDSIGNAL */
  pass_t                                        pass_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      LEN_W-1:0]                word_r;
  logic        [     WORD_W-1:0]                xi_r;
  logic        [ALPHA_SUM_W-1:0]                alpha_sum_r;
  logic        [    ALPHA_W-1:0]                alpha;
  logic        [      CTX_W-1:0]                last_ctx_r;
  logic        [    NUM_CTX-1:0][  SINCE_W-1:0] since_r;
  logic        [    NUM_CTX-1:0][OUT_CNT_W-1:0] out_inflight_r;

  // per-context flags and scalar
  logic        [    NUM_CTX-1:0]                sel_r;
  logic        [    NUM_CTX-1:0]                neg_r;
  logic        [    NUM_CTX-1:0]                zero_r;
  logic        [    NUM_CTX-1:0]                equal_r;
  logic        [    NUM_CTX-1:0][   WORD_W-1:0] scalar_r;

  // pipeline
  ctl_t                                         read_ctl_r;
  ctl_t                                         mul_ctl_r;
  ctl_t                                         sum_ctl_r;
  ctl_t                                         carry_ctl_r;
  logic        [     WORD_W-1:0]                read_key_r;
  logic                                         read_mask_lo_r;
  logic                                         read_mask_hi_r;
  stream_e                                      read_stream_r;
  logic                                         read_ob_valid_r;
  logic        [            1:0]                read_ob_sel_r;
  bsel_e                                        read_bsel_r;
  logic        [     WORD_W-1:0]                read_xa_r;
  logic        [     WORD_W-1:0]                read_xb_r;
  logic        [     WORD_W-1:0]                read_xc_r;
  logic        [     WORD_W-1:0]                mul_hi_r;
  logic        [     WORD_W-1:0]                mul_lo_r;
  logic        [     WORD_W-1:0]                mul_z_r;
  logic        [     WORD_W-1:0]                sum_hi_r;
  logic        [     WORD_W-1:0]                sum_lo_r;
  logic        [     WORD_W-1:0]                sum_z_r;
  logic        [     WORD_W-1:0]                carry_hi_r;
  logic        [     WORD_W-1:0]                carry_lo_r;
  logic        [     WORD_W-1:0]                carry_z_r;
  logic        [   2*WORD_W-1:0]                product_a;
  logic        [   2*WORD_W-1:0]                product_b;
  logic        [   2*WORD_W-1:0]                product_c;
  logic        [     2*WORD_W:0]                sum_s_r;
  logic        [   2*WORD_W-1:0]                sum_p_r;
  logic        [       WORD_W:0]                carry1_r;
  logic        [     WORD_W-1:0]                carry2_r;
  logic                                         shift_in_r;

  // selection and issue
  logic        [    NUM_CTX-1:0]                eligible;
  logic        [    NUM_CTX-1:0]                drained;
  logic        [      CTX_W-1:0]                write_ctx_r;
  logic                                         accept;
  logic        [      CTX_W-1:0]                accept_ctx;
  logic                                         issue;
  logic                                         issue_last;
  logic                                         need_key;
  logic                                         key_ok;
  logic                                         out_ok;
  logic                                         ob_ok;
  logic        [      LEN_W-1:0]                word_index;
  logic signed [   OB_IDX_W-1:0]                ob_index;
  logic                                         ob_valid;

  // read stage values
  logic        [     WORD_W-1:0]                read_hi;
  logic        [     WORD_W-1:0]                read_lo;
  logic        [     WORD_W-1:0]                read_z;
  logic        [     WORD_W-1:0]                read_b;
  logic        [     WORD_W-1:0]                ob_word;

  // carry stage values
  logic        [     WORD_W-1:0]                value;
  logic        [   2*WORD_W+1:0]                mac_lo;
  logic        [   2*WORD_W-1:0]                mac_hi;
  logic        [       WORD_W:0]                add_word;
  logic        [     WORD_W-1:0]                subtrahend;
  logic        [     WORD_W-1:0]                nr_word;
  logic        [     WORD_W-1:0]                out_value;

  assign alpha = ALPHA_W'((alpha_sum_r + OFFSET_B2_TO_B1) >> TRUNC_BITS);

  function automatic logic [WORD_W-1:0] resolve(
      scalar_e select, logic [WORD_W-1:0] prime, logic [WORD_W-1:0] xi,
      logic [ALPHA_W-1:0] alpha_value, logic [WORD_W-1:0] scalar);
    case (select)
      SC_ONE:    return WORD_W'(1);
      SC_PRIME:  return prime;
      SC_XI:     return xi;
      SC_ALPHA:  return WORD_W'(alpha_value);
      SC_SCALAR: return scalar;
      default:   return '0;
    endcase
  endfunction

  // pass selection
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      // a descending pass reads the last words of the previous pass first, so it waits for every
      // write of its context to land
      eligible[ctx] = i_pass_valid[ctx] && (32'(since_r[ctx]) >= PASS_SPACING - 1) &&
          !(issue && (word_r == '0) && (active_ctx_r == CTX_W'(ctx))) &&
          (!i_pass[ctx].descending || drained[ctx]) &&
          (!(i_pass[ctx].xb == SC_XI || i_pass[ctx].c1 == SC_XI) || i_xi_valid);
    end
    accept_ctx = last_ctx_r;
    if (eligible[~last_ctx_r]) accept_ctx = ~last_ctx_r;
    else if (eligible[last_ctx_r]) accept_ctx = last_ctx_r;
    accept = (|eligible) && (!active_r || issue_last);
  end

  always_comb begin
    o_pass_accept = '0;
    if (accept) o_pass_accept[accept_ctx] = 1'b1;
  end

  assign o_xi_pop = accept && (i_pass[accept_ctx].xb == SC_XI || i_pass[accept_ctx].c1 == SC_XI);

  // word issue
  always_comb begin
    word_index = pass_r.descending ? (pass_r.len - 1'b1 - word_r) : word_r;
    need_key = (pass_r.stream == SR_KEY) && (32'(word_r) < 32'(pass_r.key_count));
    key_ok = !need_key || i_key_valid[active_ctx_r];
    out_ok = (pass_r.op != PS_OUT) || i_discard[active_ctx_r] ||
        (out_inflight_r[active_ctx_r] < i_out_free[active_ctx_r]);
    ob_ok = (pass_r.stream != SR_OPBUF) || !i_ob_stall;
    issue = active_r && key_ok && out_ok && ob_ok;
    issue_last = issue && (word_r == pass_r.len - 1'b1);
    if (pass_r.ob_descending) ob_index = OB_IDX_W'(pass_r.ob_start) - OB_IDX_W'(word_r);
    else ob_index = OB_IDX_W'(pass_r.ob_start) + OB_IDX_W'(word_r);
    ob_valid = !ob_index[OB_IDX_W-1] && (ob_index < OB_IDX_W'(pass_r.ob_count));
  end

  always_comb begin
    o_key_pop = '0;
    if (issue && need_key) o_key_pop[active_ctx_r] = 1'b1;
  end

  assign o_rd_en = issue;
  assign o_rd_addr = pass_r.rd_base + RAM_ADDR_W'(word_index);
  assign o_ob_rd_en = issue && (pass_r.stream == SR_OPBUF);
  assign o_ob_want = active_r && key_ok && out_ok && (pass_r.stream == SR_OPBUF);
  assign o_ob_rd_addr = {pass_r.ob_slot, ob_index[6:2]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= 1'b0;
      active_ctx_r   <= '0;
      pass_r         <= '0;
      word_r         <= '0;
      xi_r           <= '0;
      alpha_sum_r    <= '0;
      last_ctx_r     <= '0;
      since_r        <= '1;
      out_inflight_r <= '0;
    end else begin
      if (accept) begin
        active_r     <= 1'b1;
        active_ctx_r <= accept_ctx;
        pass_r       <= i_pass[accept_ctx];
        word_r       <= '0;
        last_ctx_r   <= accept_ctx;
        if (o_xi_pop) begin
          xi_r <= i_xi;
          alpha_sum_r <= (i_pass[accept_ctx].alpha_start ? '0 : alpha_sum_r) +
              ALPHA_SUM_W'(i_xi >> ALPHA_SHIFT);
        end
      end else if (issue_last) begin
        active_r <= 1'b0;
      end else if (issue) begin
        word_r <= word_r + 1'b1;
      end

      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        logic started;
        logic out_issued;
        started = issue && (word_r == '0) && (active_ctx_r == CTX_W'(ctx));
        out_issued = issue && (pass_r.op == PS_OUT) && !i_discard[ctx] &&
            (active_ctx_r == CTX_W'(ctx));
        if (started) since_r[ctx] <= SINCE_W'(1);
        else if (since_r[ctx] != '1) since_r[ctx] <= since_r[ctx] + 1'b1;
        if (i_discard[ctx]) out_inflight_r[ctx] <= '0;
        else
          out_inflight_r[ctx] <= out_inflight_r[ctx] + OUT_CNT_W'(out_issued) -
            OUT_CNT_W'(o_out_valid[ctx]);
      end
    end
  end

  // read stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ctl_r.valid <= 1'b0;
    end else begin
      read_ctl_r.valid <= issue;
    end
    read_ctl_r.ctx <= active_ctx_r;
    read_ctl_r.op <= pass_r.op;
    read_ctl_r.first <= (word_r == '0);
    read_ctl_r.last <= (word_r == pass_r.len - 1'b1);
    read_ctl_r.write <= pass_r.write;
    read_ctl_r.wr_addr <= pass_r.wr_base + RAM_ADDR_W'(word_index);
    read_ctl_r.vsel <= pass_r.vsel;
    read_ctl_r.double_n <= pass_r.double_n;
    read_ctl_r.bit_value <= scalar_r[active_ctx_r][pass_r.bit_index];
    read_ctl_r.out_stream <= pass_r.out_stream;
    read_ctl_r.fetch_stream <= pass_r.fetch_stream;
    read_ctl_r.out_last <= pass_r.out_last;
    read_ctl_r.discard <= i_discard[active_ctx_r];
    read_ctl_r.carry1_init <= resolve(pass_r.c1, pass_r.prime, xi_r, alpha, scalar_r[active_ctx_r]);
    read_ctl_r.carry2_init <= resolve(pass_r.c2, pass_r.prime, xi_r, alpha, scalar_r[active_ctx_r]);
    read_key_r <= need_key ? i_key_word[active_ctx_r] : '0;
    read_mask_lo_r <= (word_index >= pass_r.mask_lo);
    read_mask_hi_r <= (word_index >= pass_r.mask_hi);
    read_stream_r <= pass_r.stream;
    read_ob_valid_r <= ob_valid;
    read_ob_sel_r <= ob_index[1:0];
    read_bsel_r <= pass_r.bsel;
    read_xa_r <= resolve(pass_r.xa, pass_r.prime, xi_r, alpha, scalar_r[active_ctx_r]);
    read_xb_r <= resolve(pass_r.xb, pass_r.prime, xi_r, alpha, scalar_r[active_ctx_r]);
    read_xc_r <= resolve(pass_r.xc, pass_r.prime, xi_r, alpha, scalar_r[active_ctx_r]);
  end

  always_comb begin
    read_lo = read_mask_lo_r ? '0 : i_rd_data[WORD_W-1:0];
    read_hi = read_mask_hi_r ? '0 : i_rd_data[2*WORD_W-1:WORD_W];
    ob_word = i_ob_rd_data[WORD_W*32'(~read_ob_sel_r)+:WORD_W];
    case (read_stream_r)
      SR_KEY:   read_z = read_key_r;
      SR_OPBUF: read_z = read_ob_valid_r ? ob_word : '0;
      default:  read_z = '0;
    endcase
    case (read_bsel_r)
      BS_NOT_HI: read_b = ~read_hi;
      BS_STREAM: read_b = read_z;
      default:   read_b = read_hi;
    endcase
  end

  wdw_rev_mul u_mul_a (
      .i_clk    (i_clk),
      .i_a      (read_lo),
      .i_b      (read_xa_r),
      .o_product(product_a)
  );

  wdw_rev_mul u_mul_b (
      .i_clk    (i_clk),
      .i_a      (read_b),
      .i_b      (read_xb_r),
      .o_product(product_b)
  );

  wdw_rev_mul u_mul_c (
      .i_clk    (i_clk),
      .i_a      (read_hi),
      .i_b      (read_xc_r),
      .o_product(product_c)
  );

  // multiply stages, in step with the multipliers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_ctl_r.valid <= 1'b0;
      sum_ctl_r.valid <= 1'b0;
    end else begin
      mul_ctl_r.valid <= read_ctl_r.valid;
      sum_ctl_r.valid <= mul_ctl_r.valid;
    end
    mul_ctl_r[$bits(ctl_t)-2:0] <= read_ctl_r[$bits(ctl_t)-2:0];
    sum_ctl_r[$bits(ctl_t)-2:0] <= mul_ctl_r[$bits(ctl_t)-2:0];
    mul_hi_r <= read_hi;
    mul_lo_r <= read_lo;
    mul_z_r <= read_z;
    sum_hi_r <= mul_hi_r;
    sum_lo_r <= mul_lo_r;
    sum_z_r <= mul_z_r;
  end

  // product sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_ctl_r.valid <= 1'b0;
    end else begin
      carry_ctl_r.valid <= sum_ctl_r.valid;
    end
    carry_ctl_r[$bits(ctl_t)-2:0] <= sum_ctl_r[$bits(ctl_t)-2:0];
    carry_hi_r <= sum_hi_r;
    carry_lo_r <= sum_lo_r;
    carry_z_r  <= sum_z_r;
    sum_s_r    <= {1'b0, product_a} + {1'b0, product_b};
    sum_p_r    <= product_c;
  end

  // carry stage
  always_comb begin
    logic [WORD_W:0] carry_in;
    case (carry_ctl_r.vsel)
      VS_HI:   value = carry_hi_r;
      VS_LO:   value = carry_lo_r;
      default: value = sel_r[carry_ctl_r.ctx] ? carry_hi_r : carry_lo_r;
    endcase

    carry_in = carry_ctl_r.first ? (WORD_W + 1)'(carry_ctl_r.carry1_init) : carry1_r;
    mac_lo = {1'b0, sum_s_r} + (2 * WORD_W + 2)'(carry_in);
    mac_hi = sum_p_r + (2 * WORD_W)'(carry_ctl_r.first ? carry_ctl_r.carry2_init : carry2_r);

    subtrahend = carry_ctl_r.double_n ? {carry_z_r[WORD_W-2:0], carry_ctl_r.first ? 1'b0 :
                                           shift_in_r} : carry_z_r;
    nr_word = {carry_lo_r[WORD_W-2:0], carry_ctl_r.first ? carry_ctl_r.bit_value : shift_in_r};

    case (carry_ctl_r.op)
      PS_SUB: begin
        add_word = {1'b0, value} + {1'b0, ~subtrahend} +
            (WORD_W + 1)'(carry_ctl_r.first ? 1'b1 : carry1_r[0]);
      end
      PS_NR: begin
        add_word = {1'b0, nr_word} + {1'b0, neg_r[carry_ctl_r.ctx] ? carry_hi_r : ~carry_hi_r} +
            (WORD_W + 1)'(carry_ctl_r.first ? !neg_r[carry_ctl_r.ctx] : carry1_r[0]);
      end
      PS_NRFIX: begin
        add_word = {1'b0, carry_lo_r} + {1'b0, neg_r[carry_ctl_r.ctx] ? carry_hi_r : '0} +
            (WORD_W + 1)'(carry_ctl_r.first ? 1'b0 : carry1_r[0]);
      end
      default: add_word = '0;
    endcase

    out_value = carry_ctl_r.out_stream ? carry_z_r : value;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_en     <= 1'b0;
      o_out_valid <= '0;
      sel_r       <= '0;
      neg_r       <= '0;
      zero_r      <= '0;
      equal_r     <= '0;
      scalar_r    <= '0;
      carry1_r    <= '0;
      carry2_r    <= '0;
      shift_in_r  <= 1'b0;
    end else begin
      o_wr_en     <= carry_ctl_r.valid && carry_ctl_r.write;
      o_out_valid <= '0;
      if (carry_ctl_r.valid) begin
        case (carry_ctl_r.op)
          PS_MAC: begin
            carry1_r <= mac_lo[2*WORD_W:WORD_W];
            carry2_r <= mac_hi[2*WORD_W-1:WORD_W];
          end
          PS_SUB: begin
            carry1_r   <= (WORD_W + 1)'(add_word[WORD_W]);
            shift_in_r <= carry_z_r[WORD_W-1];
            if (carry_ctl_r.last) sel_r[carry_ctl_r.ctx] <= add_word[WORD_W];
          end
          PS_NR: begin
            carry1_r   <= (WORD_W + 1)'(add_word[WORD_W]);
            shift_in_r <= carry_lo_r[WORD_W-1];
            if (carry_ctl_r.last) neg_r[carry_ctl_r.ctx] <= add_word[WORD_W-1];
          end
          PS_NRFIX: carry1_r <= (WORD_W + 1)'(add_word[WORD_W]);
          PS_LOAD:  if (carry_ctl_r.last) neg_r[carry_ctl_r.ctx] <= 1'b0;
          PS_OUT: begin
            o_out_valid[carry_ctl_r.ctx] <= !carry_ctl_r.discard;
            zero_r[carry_ctl_r.ctx] <= (value == '0) && (carry_ctl_r.first || zero_r[carry_ctl_r.ctx]);
            equal_r[carry_ctl_r.ctx] <= (value == carry_z_r) &&
                (carry_ctl_r.first || equal_r[carry_ctl_r.ctx]);
          end
          PS_FETCH: scalar_r[carry_ctl_r.ctx] <= carry_ctl_r.fetch_stream ? carry_z_r : value;
          default:  ;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    write_ctx_r <= carry_ctl_r.ctx;
    o_wr_addr   <= carry_ctl_r.wr_addr;
    o_out_word  <= out_value;
    o_out_last  <= carry_ctl_r.last && carry_ctl_r.out_last;
    case (carry_ctl_r.op)
      PS_MAC:          o_wr_data <= {mac_hi[WORD_W-1:0], mac_lo[WORD_W-1:0]};
      PS_SUB:          o_wr_data <= {add_word[WORD_W-1:0], value};
      PS_NR, PS_NRFIX: o_wr_data <= {carry_hi_r, add_word[WORD_W-1:0]};
      PS_COPY:         o_wr_data <= {value, value};
      PS_LOAD:         o_wr_data <= {carry_z_r, value};
      default:         o_wr_data <= '0;
    endcase
  end

  // context occupancy
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      o_ctx_idle[ctx] = !(active_r && (active_ctx_r == CTX_W'(ctx))) &&
          !(read_ctl_r.valid && (read_ctl_r.ctx == CTX_W'(ctx))) &&
          !(mul_ctl_r.valid && (mul_ctl_r.ctx == CTX_W'(ctx))) &&
          !(sum_ctl_r.valid && (sum_ctl_r.ctx == CTX_W'(ctx))) &&
          !(carry_ctl_r.valid && (carry_ctl_r.ctx == CTX_W'(ctx))) && !o_out_valid[ctx];
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      drained[ctx] = o_ctx_idle[ctx] && !(o_wr_en && (write_ctx_r == CTX_W'(ctx)));
    end
  end

  assign o_zero  = zero_r;
  assign o_equal = equal_r;

`ifndef SYNTHESIS
  a_pass_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_pass[accept_ctx].len != '0)
  else $error("wdw_rev_alu: empty pass");

  a_mac_carry_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      carry_ctl_r.valid && carry_ctl_r.op == PS_MAC |-> mac_lo[2*WORD_W+1] == 1'b0)
  else $error("wdw_rev_alu: accumulator overflow");

`endif

endmodule
