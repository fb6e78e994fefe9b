package wdw_prog_pkg;

  import wdw_pkg::*;

  localparam int unsigned PC_W = 10;
  localparam int unsigned COUNT_W = 13;
  localparam int unsigned LOOP_DEPTH = 2;
  localparam int unsigned LOOP_DEPTH_W = 2;
  localparam int unsigned CALL_DEPTH = 2;
  localparam int unsigned CALL_DEPTH_W = 2;

  // instruction kinds
  typedef enum logic [3:0] {
    IK_MAC  = 4'd0,
    IK_LD   = 4'd1,
    IK_KEY  = 4'd2,
    IK_REV  = 4'd3,
    IK_BITS = 4'd4,
    IK_LOOP = 4'd5,
    IK_NEXT = 4'd6,
    IK_CALL = 4'd7,
    IK_RET  = 4'd8,
    IK_JUMP = 4'd9,
    IK_FAIL = 4'd10,
    IK_END  = 4'd11
  } ikind_e;

  // source of the bit that steers a swap or select
  typedef enum logic [1:0] {
    BS_NONE = 2'd0,
    BS_CUR  = 2'd1,
    BS_XOR  = 2'd2,
    BS_PREV = 2'd3
  } bitsel_e;

  // key named by a request
  typedef enum logic [1:0] {
    KS_DESC  = 2'd0,
    KS_SYS_P = 2'd1,
    KS_SYS_N = 2'd2,
    KS_OTHER = 2'd3
  } keysel_e;

  // loop counts, all public
  typedef enum logic [3:0] {
    CNT_IMM         = 4'd0,
    CNT_CLS_BITS    = 4'd1,
    CNT_CLS_B16     = 4'd2,
    CNT_EXP_BITS    = 4'd3,
    CNT_WINDOWS     = 4'd4,
    CNT_CLS_BITS_64 = 4'd5
  } count_e;

  // bit fetch lengths, in the field of a bit fetch
  typedef enum logic [2:0] {
    BC_IMM   = 3'd0,
    BC_SKIP  = 3'd1,
    BC_FIRST = 3'd2
  } bits_count_e;

  localparam int unsigned RSA_E_BITS = 64;
  localparam int unsigned WINDOW_RECIPROCAL = 52429;
  localparam int unsigned WINDOW_SHIFT = 18;

  // the sequencer numbers the engine steps of a CHINV in imm[2:0]
  localparam int unsigned CHINV_STEPS = 8;
  localparam int unsigned CHINV_STEP_W = 3;

  // where a bit fetch takes its bits
  typedef enum logic [3:0] {
    BSRC_BUFFER = 4'd0,
    BSRC_CONST  = 4'd1,
    BSRC_RESET  = 4'd2
  } bitsrc_e;

  // constant public exponents
  typedef enum logic [1:0] {
    CE_P_MINUS_2 = 2'd0,
    CE_N_MINUS_2 = 2'd1,
    CE_25519_MINUS_2 = 2'd2
  } const_exp_e;

  typedef enum logic [3:0] {
    JC_ALWAYS        = 4'd0,
    JC_KEY_IN_BUFFER = 4'd1,
    JC_CRT_Q         = 4'd2,
    JC_ZERO          = 4'd3
  } jump_cond_e;

  // bit of a load's sub field that reports its range failure as SIG_INVALID
  localparam int unsigned LD_SIG_BIT = 2;

  localparam logic [1:0] HALF_BOTH = 2'd0;
  localparam logic [1:0] HALF_B1 = 2'd1;
  localparam logic [1:0] HALF_B2 = 2'd2;

  // Fields are shared between kinds: sub holds the macro opcode, rev_op_e, key_req_op_e,
  // ld_src_e, count_e, bitsrc_e or jump_cond_e. imm holds the macro immediate, the loop count,
  // the jump or call target, the bit count and table, or the status.
  typedef struct packed {
    ikind_e           kind;
    logic [3:0]       sub;
    logic [VAR_W-1:0] dst;
    logic [VAR_W-1:0] src_a;
    logic [VAR_W-1:0] src_b;
    logic [15:0]      imm;
    bitsel_e          bitsel;
    logic             imm_window;
    logic             pred;
    logic             pingpong;
    logic             last;
    keysel_e          key;
    key_comp_e        comp;
    chk_e             check;
    logic             to_bits;
    logic [2:0]       field;
  } instr_t;

  localparam instr_t NOP = '{
      kind: IK_MAC,
      sub: MO_NOP,
      bitsel: BS_NONE,
      key: KS_DESC,
      comp: KC_N,
      check: CHK_NONE,
      default: '0
  };

  // variables shared by the programs
  localparam logic [VAR_W-1:0] V_ONE = 7'd4;
  localparam logic [VAR_W-1:0] V_ONEM = 7'd5;
  localparam logic [VAR_W-1:0] V_CW = 7'd6;
  localparam logic [VAR_W-1:0] V_ZERO = 7'd7;
  localparam logic [VAR_W-1:0] V_B = 7'd8;
  localparam logic [VAR_W-1:0] V_QX = 7'd9;
  localparam logic [VAR_W-1:0] V_QY = 7'd10;
  localparam logic [VAR_W-1:0] V_T0 = 7'd11;
  localparam logic [VAR_W-1:0] V_T1 = 7'd12;
  localparam logic [VAR_W-1:0] V_T2 = 7'd13;
  localparam logic [VAR_W-1:0] V_T3 = 7'd14;
  localparam logic [VAR_W-1:0] V_NINV = 7'd15;
  localparam logic [VAR_W-1:0] V_NONE = 7'd127;

  // ladder points, renamed by loop parity (the index bit 3 flips in 16..31)
  localparam logic [VAR_W-1:0] L_X0 = 7'd16;
  localparam logic [VAR_W-1:0] L_Y0 = 7'd17;
  localparam logic [VAR_W-1:0] L_Z0 = 7'd18;
  localparam logic [VAR_W-1:0] L_X1 = 7'd19;
  localparam logic [VAR_W-1:0] L_Y1 = 7'd20;
  localparam logic [VAR_W-1:0] L_Z1 = 7'd21;
  localparam logic [VAR_W-1:0] L_X0N = 7'd24;
  localparam logic [VAR_W-1:0] L_Y0N = 7'd25;
  localparam logic [VAR_W-1:0] L_Z0N = 7'd26;
  localparam logic [VAR_W-1:0] L_X1N = 7'd27;
  localparam logic [VAR_W-1:0] L_Y1N = 7'd28;
  localparam logic [VAR_W-1:0] L_Z1N = 7'd29;
  localparam logic [VAR_W-1:0] LADDER_TEMP = 7'd32;

  // ECDSA, above the ladder temporaries
  localparam logic [VAR_W-1:0] V_Z = 7'd104;
  localparam logic [VAR_W-1:0] V_K = 7'd105;
  localparam logic [VAR_W-1:0] V_BETA = 7'd106;
  localparam logic [VAR_W-1:0] V_D = 7'd107;
  localparam logic [VAR_W-1:0] V_R = 7'd108;
  localparam logic [VAR_W-1:0] V_RW = 7'd109;
  localparam logic [VAR_W-1:0] V_KM = 7'd110;
  localparam logic [VAR_W-1:0] V_BM = 7'd111;
  localparam logic [VAR_W-1:0] V_ZM = 7'd112;
  localparam logic [VAR_W-1:0] V_RM = 7'd113;
  localparam logic [VAR_W-1:0] V_DM = 7'd114;
  localparam logic [VAR_W-1:0] V_RD = 7'd116;
  localparam logic [VAR_W-1:0] V_KI = 7'd117;
  localparam logic [VAR_W-1:0] V_S = 7'd118;
  localparam logic [VAR_W-1:0] V_U1 = 7'd111;
  localparam logic [VAR_W-1:0] V_U2 = 7'd112;
  localparam logic [VAR_W-1:0] V_GX = 7'd113;
  localparam logic [VAR_W-1:0] V_GY = 7'd114;
  localparam logic [VAR_W-1:0] V_QXM = 7'd115;
  localparam logic [VAR_W-1:0] V_QYM = 7'd116;
  localparam logic [VAR_W-1:0] V_P1X = 7'd117;
  localparam logic [VAR_W-1:0] V_P1Y = 7'd119;
  localparam logic [VAR_W-1:0] V_P1Z = 7'd120;
  localparam logic [VAR_W-1:0] V_XV = 7'd121;

  // key setup
  localparam logic [VAR_W-1:0] V_A = 7'd9;
  localparam logic [VAR_W-1:0] V_ACC = 7'd10;
  localparam logic [VAR_W-1:0] V_MASKED = 7'd11;

  // public exponents for Fermat inversion, most significant bit first
  localparam logic [255:0] P256_P_MINUS_2 =
      256'hFFFFFFFF00000001000000000000000000000000FFFFFFFFFFFFFFFFFFFFFFFD;
  localparam logic [383:0] P384_P_MINUS_2 = {
    128'hFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFF,
    128'hFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFE,
    128'hFFFFFFFF0000000000000000FFFFFFFD
  };
  localparam logic [255:0] P256_N_MINUS_2 =
      256'hFFFFFFFF00000000FFFFFFFFFFFFFFFFBCE6FAADA7179E84F3B9CAC2FC63254F;
  localparam logic [383:0] P384_N_MINUS_2 = {
    128'hFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFF,
    128'hFFFFFFFFFFFFFFFFC7634D81F4372DDF,
    128'h581A0DB248B0A77AECEC196ACCC52971
  };

  localparam logic [254:0] P25519_MINUS_2 =
      255'h7FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFEB;

  // the 2^255 - 19 exponent is one bit shorter and starts at index 0 like the others
  function automatic logic const_exp_bit(cls_e cls, const_exp_e table_index, logic [8:0] index);
    logic exponent_bit;
    if (table_index == CE_25519_MINUS_2) exponent_bit = P25519_MINUS_2[8'd254-index[7:0]];
    else if (cls == CLS_384) begin
      if (table_index == CE_N_MINUS_2) exponent_bit = P384_N_MINUS_2[9'd383-index];
      else exponent_bit = P384_P_MINUS_2[9'd383-index];
    end else if (table_index == CE_N_MINUS_2) exponent_bit = P256_N_MINUS_2[8'd255-index[7:0]];
    else exponent_bit = P256_P_MINUS_2[8'd255-index[7:0]];
    return exponent_bit;
  endfunction

  // instruction builders
  function automatic instr_t mac(mac_opcode_e op, logic [VAR_W-1:0] dst, logic [VAR_W-1:0] a,
                                 logic [VAR_W-1:0] b, logic [15:0] imm);
    instr_t word;
    word = NOP;
    word.sub = op;
    word.dst = dst;
    word.src_a = a;
    word.src_b = b;
    word.imm = imm;
    return word;
  endfunction

  function automatic instr_t mm(logic [VAR_W-1:0] dst, logic [VAR_W-1:0] a, logic [VAR_W-1:0] b);
    return mac(MO_MM, dst, a, b, '0);
  endfunction

  function automatic instr_t add(logic [VAR_W-1:0] dst, logic [VAR_W-1:0] a, logic [VAR_W-1:0] b);
    return mac(MO_ADD, dst, a, b, '0);
  endfunction

  function automatic instr_t sub(logic [VAR_W-1:0] dst, logic [VAR_W-1:0] a, logic [VAR_W-1:0] b,
                                 logic [15:0] multiple);
    return mac(MO_SUB, dst, a, b, multiple);
  endfunction

  function automatic instr_t mulc(logic [VAR_W-1:0] dst, logic [VAR_W-1:0] a, logic [15:0] c);
    return mac(MO_MULC, dst, a, '0, c);
  endfunction

  function automatic instr_t pmul(logic [VAR_W-1:0] dst, logic [VAR_W-1:0] a, logic [VAR_W-1:0] b);
    return mac(MO_PMUL, dst, a, b, '0);
  endfunction

  function automatic instr_t chinv(logic [VAR_W-1:0] dst, logic [VAR_W-1:0] a);
    return mac(MO_CHINV, dst, a, '0, '0);
  endfunction

  function automatic instr_t ldc(logic [VAR_W-1:0] dst, logic [7:0] b2_index, logic [7:0] b1_index);
    return mac(MO_LDC, dst, '0, '0, {b2_index, b1_index});
  endfunction

  function automatic instr_t zero(logic [VAR_W-1:0] dst);
    return mac(MO_ZERO, dst, '0, '0, '0);
  endfunction

  function automatic instr_t mov(logic [VAR_W-1:0] dst, logic [VAR_W-1:0] a, logic [1:0] half);
    return mac(MO_MOV, dst, a, '0, {14'd0, half});
  endfunction

  function automatic instr_t cswap(logic [VAR_W-1:0] a, logic [VAR_W-1:0] b, bitsel_e bitsel);
    instr_t word;
    word = mac(MO_CSWAP, '0, a, b, '0);
    word.bitsel = bitsel;
    return word;
  endfunction

  // dst = bit ? b : a
  function automatic instr_t csel(logic [VAR_W-1:0] dst, logic [VAR_W-1:0] a, logic [VAR_W-1:0] b,
                                  bitsel_e bitsel);
    instr_t word;
    word = mac(MO_CSEL, dst, a, b, '0);
    word.bitsel = bitsel;
    return word;
  endfunction

  // dst = table[base + window], the window taken from the bit register
  function automatic instr_t tsel(logic [VAR_W-1:0] dst, logic [VAR_W-1:0] base);
    instr_t word;
    word = mac(MO_TSEL, dst, base, '0, '0);
    word.imm_window = 1'b1;
    return word;
  endfunction

  function automatic instr_t pp(instr_t word);
    instr_t renamed;
    renamed = word;
    renamed.pingpong = 1'b1;
    return renamed;
  endfunction

  function automatic instr_t when_bit(instr_t word);
    instr_t predicated;
    predicated = word;
    predicated.pred = 1'b1;
    return predicated;
  endfunction

  function automatic instr_t last(instr_t word);
    instr_t marked;
    marked = word;
    marked.last = 1'b1;
    return marked;
  endfunction

  function automatic instr_t ld_input(logic [VAR_W-1:0] dst, logic [2:0] field, chk_e check,
                                      keysel_e key, key_comp_e comp);
    instr_t word;
    word = NOP;
    word.kind = IK_LD;
    word.sub = {2'b00, LS_INPUT};
    word.dst = dst;
    word.field = field;
    word.check = check;
    word.key = key;
    word.comp = comp;
    return word;
  endfunction

  // a signature component, checked in [1, n - 1] with a failure reported as SIG_INVALID
  function automatic instr_t ld_signature(logic [VAR_W-1:0] dst, logic [2:0] field);
    instr_t word;
    word = ld_input(dst, field, CHK_SCALAR, KS_SYS_N, KC_N);
    word.sub[LD_SIG_BIT] = 1'b1;
    return word;
  endfunction

  function automatic instr_t ld_bits(logic [2:0] field, chk_e check, keysel_e key, key_comp_e comp);
    instr_t word;
    word = ld_input(V_NONE, field, check, key, comp);
    word.to_bits = 1'b1;
    return word;
  endfunction

  function automatic instr_t ld_rev(logic [VAR_W-1:0] dst);
    instr_t word;
    word = NOP;
    word.kind = IK_LD;
    word.sub = {2'b00, LS_REV};
    word.dst = dst;
    return word;
  endfunction

  // a modulus with a zero residue in some channel fails the load
  function automatic instr_t ld_rev_modulus(logic [VAR_W-1:0] dst);
    instr_t word;
    word = ld_rev(dst);
    word.check = CHK_RESIDUE;
    return word;
  endfunction

  function automatic instr_t ld_rev_bits();
    instr_t word;
    word = ld_rev(V_NONE);
    word.to_bits = 1'b1;
    return word;
  endfunction

  // entropy words for the reverse converter only, nbytes long
  function automatic instr_t ld_entropy_bits(logic [15:0] nbytes);
    instr_t word;
    word = ld_entropy(V_NONE);
    word.to_bits = 1'b1;
    word.imm = nbytes;
    return word;
  endfunction

  function automatic instr_t ld_entropy(logic [VAR_W-1:0] dst);
    instr_t word;
    word = NOP;
    word.kind = IK_LD;
    word.sub = {2'b00, LS_ENTROPY};
    word.dst = dst;
    return word;
  endfunction

  function automatic instr_t ld_entropy_short(logic [VAR_W-1:0] dst, logic [15:0] nbytes);
    instr_t word;
    word = ld_entropy(dst);
    word.imm = nbytes;
    return word;
  endfunction

  function automatic instr_t key_load(logic [VAR_W-1:0] dst, key_vec_e vec, keysel_e key);
    instr_t word;
    word = NOP;
    word.kind = IK_KEY;
    word.sub = {2'b00, KR_LOAD};
    word.dst = dst;
    word.imm = {13'd0, vec};
    word.key = key;
    return word;
  endfunction

  function automatic instr_t key_store(logic [VAR_W-1:0] src, key_vec_e vec);
    instr_t word;
    word = NOP;
    word.kind = IK_KEY;
    word.sub = {2'b00, KR_STORE};
    word.src_a = src;
    word.imm = {13'd0, vec};
    word.key = KS_DESC;
    return word;
  endfunction

  // a key-store request on the q half of a C4096 sign
  function automatic instr_t other_half(instr_t word);
    instr_t renamed;
    renamed = word;
    renamed.key = KS_OTHER;
    return renamed;
  endfunction

  function automatic instr_t key_bits(key_comp_e comp, keysel_e key);
    instr_t word;
    word = NOP;
    word.kind = IK_KEY;
    word.sub = {2'b00, KR_BITS};
    word.comp = comp;
    word.key = key;
    return word;
  endfunction

  function automatic instr_t rev(rev_op_e op, logic [VAR_W-1:0] src, logic [2:0] field,
                                 keysel_e key, key_comp_e comp);
    instr_t word;
    word = NOP;
    word.kind = IK_REV;
    word.sub = op;
    word.src_a = src;
    word.field = field;
    word.key = key;
    word.comp = comp;
    return word;
  endfunction

  function automatic instr_t bits(logic [2:0] count);
    instr_t word;
    word = NOP;
    word.kind = IK_BITS;
    word.sub = BSRC_BUFFER;
    word.imm = {13'd0, count};
    return word;
  endfunction

  // scalar bit with the X25519 clamp applied by stream position
  function automatic instr_t bits_clamped();
    instr_t word;
    word = bits(3'd1);
    word.imm[3] = 1'b1;
    return word;
  endfunction

  function automatic instr_t bits_by(bits_count_e count);
    instr_t word;
    word = bits(3'd0);
    word.field = count;
    return word;
  endfunction

  function automatic instr_t const_bit(const_exp_e table_index);
    instr_t word;
    word = NOP;
    word.kind = IK_BITS;
    word.sub = BSRC_CONST;
    word.imm = {11'd0, table_index, 3'd1};
    return word;
  endfunction

  // rewinds the constant exponent and clears the bit register and the previous bit
  function automatic instr_t bits_reset();
    instr_t word;
    word = NOP;
    word.kind = IK_BITS;
    word.sub = BSRC_RESET;
    return word;
  endfunction

  // A reset that also empties the bit buffer, which holds 4096 bits a job. It must come after the
  // last bit of every stream issued before it.
  function automatic instr_t bits_rewind();
    instr_t word;
    word = bits_reset();
    word.imm[0] = 1'b1;
    return word;
  endfunction

  function automatic instr_t loop(count_e count, logic [15:0] imm);
    instr_t word;
    word = NOP;
    word.kind = IK_LOOP;
    word.sub = count;
    word.imm = imm;
    return word;
  endfunction

  // a count from the job that can be zero skips to exit
  function automatic instr_t loop_or_skip(count_e count, logic [PC_W-1:0] exit);
    return loop(count, 16'(exit));
  endfunction

  function automatic instr_t next();
    instr_t word;
    word = NOP;
    word.kind = IK_NEXT;
    return word;
  endfunction

  function automatic instr_t jump(jump_cond_e cond, logic [PC_W-1:0] target);
    instr_t word;
    word = NOP;
    word.kind = IK_JUMP;
    word.sub = cond;
    word.imm = 16'(target);
    return word;
  endfunction

  // Jumps when the last zero test found zero, after the job's reverse-converter requests. Only
  // a redraw of entropy uses it, so the time it adds depends on the entropy alone.
  function automatic instr_t redraw_if_zero(logic [PC_W-1:0] target);
    instr_t word;
    word = jump(JC_ZERO, target);
    return word;
  endfunction

  function automatic instr_t call(logic [PC_W-1:0] target);
    instr_t word;
    word = NOP;
    word.kind = IK_CALL;
    word.imm = 16'(target);
    return word;
  endfunction

  function automatic instr_t ret();
    instr_t word;
    word = NOP;
    word.kind = IK_RET;
    return word;
  endfunction

  // record a status when the last rev flag equals flag, without a branch
  function automatic instr_t fail_if(logic flag, status_e status);
    instr_t word;
    word = NOP;
    word.kind = IK_FAIL;
    word.sub = {3'd0, flag};
    word.imm = {8'd0, status};
    return word;
  endfunction

  function automatic instr_t finish(status_e status);
    instr_t word;
    word = NOP;
    word.kind = IK_END;
    word.imm = {8'd0, status};
    return word;
  endfunction

  function automatic logic [VAR_W-1:0] lt(logic [VAR_W-1:0] index);
    return LADDER_TEMP + index;
  endfunction

  // verilog_format: off
  // Program layout. No table is longer than 64 instructions, because synthesis maps every table to
  // a ROM of its own and refuses one above 4,096 bits.
  localparam int unsigned SETUP_LEN = 13;
  localparam int unsigned SETUP_SUBS_LEN = 28;
  localparam int unsigned SETUP_CRT_HEAD_LEN = 14;
  localparam int unsigned SETUP_CRT_TAIL_LEN = 30;
  localparam int unsigned SETUP_CRT_LEN = SETUP_CRT_HEAD_LEN + SETUP_CRT_TAIL_LEN;
  localparam int unsigned SETUP_CRT_WHOLE_LEN = 2 * SETUP_CRT_LEN;
  localparam int unsigned ECDH_HEAD_LEN = 2;
  localparam int unsigned ECDH_SLOT_LEN = 4;
  localparam int unsigned ECDH_BUFFER_LEN = 4;
  localparam int unsigned ECDH_BODY_LEN = 15;
  localparam int unsigned LADDER_STEP_LEN = 41;
  localparam int unsigned LADDER_FINISH_LEN = 41;
  localparam int unsigned AFFINE_X_LEN = 16;
  localparam int unsigned EC_SUBS_LEN = 53;
  localparam int unsigned ECDSA_VERIFY_LEN = 28;
  localparam int unsigned VERIFY_POINTS_LEN = 46;
  localparam int unsigned LADDER_ADD_ENTRY = 4;
  localparam int unsigned ECDSA_SIGN_LEN = 53;
  localparam int unsigned MODEXP_LEN = 7;
  localparam int unsigned RSA_PUB_LEN = 6;
  localparam int unsigned EXP_BODY_LEN = 11;
  localparam int unsigned WINDOW_POWER_LEN = 44;
  localparam int unsigned X25519_HEAD_LEN = 4;
  localparam int unsigned X25519_SLOT_LEN = 3;
  localparam int unsigned X25519_BUFFER_LEN = 3;
  localparam int unsigned X25519_BODY_LEN = 52;
  localparam int unsigned REFUSE_LEN = 1;
  localparam int unsigned SIGN_HALF_LEN = 19;
  localparam int unsigned SIGN_WHOLE_LEN = 21;
  localparam int unsigned SIGN_KEYS_LEN = 8;
  localparam int unsigned SIGN_POWER_LEN = 14;

  localparam int unsigned SETUP_PC = 0;
  localparam int unsigned SETUP_SUBS_PC = SETUP_PC + SETUP_LEN;
  localparam int unsigned ECDH_PC = SETUP_SUBS_PC + SETUP_SUBS_LEN;
  localparam int unsigned ECDH_SLOT_PC = ECDH_PC + ECDH_HEAD_LEN;
  localparam int unsigned ECDH_BUFFER_PC = ECDH_SLOT_PC + ECDH_SLOT_LEN;
  localparam int unsigned ECDH_BODY_PC = ECDH_BUFFER_PC + ECDH_BUFFER_LEN;
  localparam int unsigned LADDER_STEP_PC = ECDH_BODY_PC + ECDH_BODY_LEN;
  localparam int unsigned LADDER_FINISH_PC = LADDER_STEP_PC + LADDER_STEP_LEN;
  localparam int unsigned AFFINE_X_PC = LADDER_FINISH_PC + LADDER_FINISH_LEN;
  localparam int unsigned EC_SUBS_PC = AFFINE_X_PC + AFFINE_X_LEN;
  localparam int unsigned ECDSA_SIGN_PC = EC_SUBS_PC + EC_SUBS_LEN;
  localparam int unsigned ECDSA_VERIFY_PC = ECDSA_SIGN_PC + ECDSA_SIGN_LEN;
  localparam int unsigned VERIFY_POINTS_PC = ECDSA_VERIFY_PC + ECDSA_VERIFY_LEN;
  localparam int unsigned MODEXP_PC = VERIFY_POINTS_PC + VERIFY_POINTS_LEN;
  localparam int unsigned RSA_PUB_PC = MODEXP_PC + MODEXP_LEN;
  localparam int unsigned EXP_BODY_PC = RSA_PUB_PC + RSA_PUB_LEN;
  localparam int unsigned WINDOW_POWER_PC = EXP_BODY_PC + EXP_BODY_LEN;
  localparam int unsigned X25519_PC = WINDOW_POWER_PC + WINDOW_POWER_LEN;
  localparam int unsigned X25519_SLOT_PC = X25519_PC + X25519_HEAD_LEN;
  localparam int unsigned X25519_BUFFER_PC = X25519_SLOT_PC + X25519_SLOT_LEN;
  localparam int unsigned X25519_BODY_PC = X25519_BUFFER_PC + X25519_BUFFER_LEN;
  localparam int unsigned REFUSE_PC = X25519_BODY_PC + X25519_BODY_LEN;
  localparam int unsigned SIGN_HALF_PC = REFUSE_PC + REFUSE_LEN;
  localparam int unsigned SIGN_WHOLE_PC = SIGN_HALF_PC + SIGN_HALF_LEN;
  localparam int unsigned SIGN_KEYS_PC = SIGN_WHOLE_PC + SIGN_WHOLE_LEN;
  localparam int unsigned SIGN_POWER_PC = SIGN_KEYS_PC + SIGN_KEYS_LEN;
  localparam int unsigned SIGN_END_PC = SIGN_POWER_PC + SIGN_POWER_LEN;
  localparam int unsigned SETUP_CRT_PC = SIGN_END_PC;
  localparam int unsigned SETUP_CRT_TAIL_PC = SETUP_CRT_PC + SETUP_CRT_HEAD_LEN;
  localparam int unsigned SETUP_CRT_WHOLE_PC = SETUP_CRT_PC + SETUP_CRT_LEN;
  localparam int unsigned SETUP_CRT_P_TAIL_PC = SETUP_CRT_WHOLE_PC + SETUP_CRT_HEAD_LEN;
  localparam int unsigned SETUP_CRT_Q_PC = SETUP_CRT_WHOLE_PC + SETUP_CRT_LEN;
  localparam int unsigned SETUP_CRT_Q_TAIL_PC = SETUP_CRT_Q_PC + SETUP_CRT_HEAD_LEN;
  localparam int unsigned SETUP_CRT_END_PC = SETUP_CRT_WHOLE_PC + SETUP_CRT_WHOLE_LEN;

  // key setup subroutines inside SETUP_SUBS
  localparam int unsigned MODULUS_MMK_PC = SETUP_SUBS_PC;
  localparam int unsigned SQUARE_M1_PC = SETUP_SUBS_PC + 9;
  localparam int unsigned BLIND_STEP_PC = SETUP_SUBS_PC + 23;

  // curve subroutines inside EC_SUBS
  localparam int unsigned FIELD_KEYS_PC = EC_SUBS_PC;
  localparam int unsigned ORDER_KEYS_PC = EC_SUBS_PC + 4;
  localparam int unsigned CONSTANTS_PC = EC_SUBS_PC + 8;
  localparam int unsigned CURVE_POINTS_PC = EC_SUBS_PC + 13;
  localparam int unsigned ON_CURVE_PC = EC_SUBS_PC + 20;
  localparam int unsigned LADDER_INIT_PC = EC_SUBS_PC + 32;
  localparam int unsigned FINAL_SWAP_PC = EC_SUBS_PC + 37;
  localparam int unsigned INVERT_N_PC = EC_SUBS_PC + 41;
  localparam int unsigned BLIND_NONCE_PC = EC_SUBS_PC + 49;

  // entries inside ECDSA_SIGN
  localparam int unsigned SIGN_BUFFER_PC = ECDSA_SIGN_PC + 9;
  localparam int unsigned SIGN_BODY_PC = ECDSA_SIGN_PC + 14;
  localparam int unsigned SIGN_BETA_PC = ECDSA_SIGN_PC + 30;

  // Montgomery ladder points (x2, z2) and (x3, z3), renamed by loop parity like L_X0
  localparam logic [VAR_W-1:0] M_X2 = 7'd16;
  localparam logic [VAR_W-1:0] M_Z2 = 7'd17;
  localparam logic [VAR_W-1:0] M_X3 = 7'd18;
  localparam logic [VAR_W-1:0] M_Z3 = 7'd19;
  localparam logic [VAR_W-1:0] M_X2N = 7'd24;
  localparam logic [VAR_W-1:0] M_Z2N = 7'd25;
  localparam logic [VAR_W-1:0] M_X3N = 7'd26;
  localparam logic [VAR_W-1:0] M_Z3N = 7'd27;

  // exponentiation variables, with the window table in the 32 variables from WINDOW_TABLE
  localparam logic [VAR_W-1:0] V_BASE = 7'd9;
  localparam logic [VAR_W-1:0] V_POWER = 7'd10;
  localparam logic [VAR_W-1:0] V_ENTRY = 7'd11;
  localparam logic [VAR_W-1:0] WINDOW_TABLE = 7'd32;

  function automatic logic [VAR_W-1:0] wt(logic [VAR_W-1:0] index);
    return WINDOW_TABLE + index;
  endfunction

  // RSA CRT sign, above the window table
  localparam logic [VAR_W-1:0] V_BLIND_A = 7'd64;
  localparam logic [VAR_W-1:0] V_BLIND_B = 7'd65;
  localparam logic [VAR_W-1:0] V_QINV = 7'd66;
  localparam logic [VAR_W-1:0] V_SQ = 7'd67;
  localparam logic [VAR_W-1:0] V_SIGN_HALF = 7'd68;

  // whole class of a sign from the half class its jobs run in
  function automatic cls_e crt_whole(cls_e half);
    cls_e whole;
    case (half)
      CLS_1024: whole = CLS_2048;
      CLS_1536: whole = CLS_3072;
      CLS_2048: whole = CLS_4096;
      default:  whole = CLS_NONE;
    endcase
    return whole;
  endfunction

  // key setup of an odd modulus N (MOD keys and the system keys)
  localparam instr_t SETUP[SETUP_LEN] = '{
      rev(RV_KEY_TO_FWD, V_NONE, 3'd0, KS_DESC, KC_N),
      ld_rev_modulus(VAR_N),
      call(PC_W'(MODULUS_MMK_PC)),

      // A = M1 mod N, as a value and as bits
      rev(RV_M1_MOD_N, V_NONE, 3'd0, KS_DESC, KC_N),
      ld_rev(V_A),
      rev(RV_M1_MOD_N, V_NONE, 3'd0, KS_DESC, KC_N),
      call(PC_W'(SQUARE_M1_PC)),
      last(mm(VAR_R3, VAR_R2, VAR_R2)),

      // store
      key_store(VAR_N, KV_N),
      key_store(VAR_MMK, KV_MMK),
      key_store(VAR_R2, KV_R2),
      key_store(VAR_R3, KV_R3),
      finish(ST_OK)
  };

  // Subroutines of the key setups. They name no p or q component, because the q pass of a C4096
  // RSA_CRT setup renames only the words of its own tables.
  localparam instr_t SETUP_SUBS[SETUP_SUBS_LEN] = '{
      // lambda1 in B1, N M1^-1 in B2
      chinv(V_NINV, VAR_N),
      ldc(V_T0, 8'd2, 8'd0),
      pmul(V_T1, V_NINV, V_T0),
      pmul(V_T2, VAR_N, V_T0),
      zero(V_ZERO),
      sub(V_T1, V_ZERO, V_T1, 16'd0),
      mov(VAR_MMK, V_T2, HALF_B2),
      mov(VAR_MMK, V_T1, HALF_B1),
      ret(),

      // R2 = A * A by Horner over the bits of A, masked because A is secret for a private prime
      ld_rev_bits(),
      rev(RV_BITS, V_NONE, 3'd0, KS_DESC, KC_N),
      zero(V_ACC),
      loop(CNT_CLS_B16, 16'd0),
      loop(CNT_IMM, 16'd16),
      bits(3'd1),
      add(V_ACC, V_ACC, V_ACC),
      csel(V_MASKED, V_ZERO, V_A, BS_CUR),
      add(V_ACC, V_ACC, V_MASKED),
      next(),
      mm(V_ACC, V_ACC, V_A),
      next(),
      mov(VAR_R2, V_ACC, HALF_BOTH),
      ret(),

      // ladder step of the blinding powers, inside the caller's loop
      bits(3'd1),
      pp(cswap(L_X0, L_X1, BS_XOR)),
      pp(mm(L_X1N, L_X0, L_X1)),
      pp(mm(L_X0N, L_X0, L_X0)),
      ret()
  };

  // blinding value r and r M1 mod p
  localparam logic [VAR_W-1:0] V_RAND = 7'd30;
  localparam logic [VAR_W-1:0] V_RAND_M = 7'd31;

  // Key setup of one RSA_CRT half in the half class, written for the p half. The q half runs the
  // same words with q and dq in place of p and dp. Both powers of r use a ladder, because the
  // Fermat exponent is secret and a skipped multiplication would show its bits.
  localparam instr_t SETUP_CRT_HEAD[SETUP_CRT_HEAD_LEN] = '{
      rev(RV_KEY_TO_FWD, V_NONE, 3'd0, KS_DESC, KC_P),
      ld_rev_modulus(VAR_N),
      call(PC_W'(MODULUS_MMK_PC)),

      // R2 and R3 of p
      rev(RV_M1_MOD_N, V_NONE, 3'd0, KS_DESC, KC_P),
      ld_rev(V_A),
      rev(RV_M1_MOD_N, V_NONE, 3'd0, KS_DESC, KC_P),
      call(PC_W'(SQUARE_M1_PC)),
      mm(VAR_R3, VAR_R2, VAR_R2),

      // one, the Montgomery one and the CRT weight constants
      pmul(V_ONE, VAR_N, V_NINV),
      mm(V_ONEM, VAR_R2, V_ONE),
      ldc(V_CW, 8'd3, 8'd0),

      // qinv in Montgomery form
      rev(RV_KEY_TO_FWD, V_NONE, 3'd0, KS_DESC, KC_QINV),
      ld_rev(V_T0),
      mm(V_T3, V_T0, VAR_R2)
  };

  // The redraw jump names SETUP_CRT_TAIL_PC, and the C4096 copies move it to their own tail.
  localparam instr_t SETUP_CRT_TAIL[SETUP_CRT_TAIL_LEN] = '{
      // r from the entropy port, drawn again while it is a multiple of p
      ld_entropy(V_RAND),
      mm(V_RAND_M, V_RAND, VAR_R2),
      pmul(V_T1, V_RAND_M, V_CW),
      rev(RV_ZERO_TEST, V_T1, 3'd0, KS_DESC, KC_P),
      redraw_if_zero(PC_W'(SETUP_CRT_TAIL_PC)),

      // B = r^(p-2)
      bits_rewind(),
      key_bits(KC_D, KS_DESC),
      mov(L_X0, V_ONEM, HALF_BOTH),
      mov(L_X1, V_RAND_M, HALF_BOTH),
      loop(CNT_CLS_BITS, 16'd0),
      call(PC_W'(BLIND_STEP_PC)),
      next(),
      cswap(L_X0, L_X1, BS_CUR),
      mov(V_T2, L_X0, HALF_BOTH),

      // A = r^e
      bits_rewind(),
      key_bits(KC_E, KS_DESC),
      mov(L_X0, V_ONEM, HALF_BOTH),
      mov(L_X1, V_RAND_M, HALF_BOTH),
      loop(CNT_IMM, 16'(RSA_E_BITS)),
      call(PC_W'(BLIND_STEP_PC)),
      next(),
      last(cswap(L_X0, L_X1, BS_CUR)),

      // store
      key_store(VAR_N, KV_N),
      key_store(VAR_MMK, KV_MMK),
      key_store(VAR_R2, KV_R2),
      key_store(VAR_R3, KV_R3),
      key_store(V_T3, KV_QINV),
      key_store(L_X0, KV_BLIND_A),
      key_store(V_T2, KV_BLIND_B),
      finish(ST_OK)
  };

  // C4096 key setup runs both halves in one context from the same tables: the p half without its
  // finish or last mark, a macro that waits until the p half's stores have read their variables,
  // then the q half with its key, reverse-converter and load requests under KS_OTHER.
  function automatic instr_t crt_pass(instr_t word, logic q_pass, logic [PC_W-1:0] tail_pc);
    instr_t renamed;
    logic [PC_W-1:0] target;
    renamed = word;
    if (word.kind == IK_JUMP) begin
      target = word.imm[PC_W-1:0] - PC_W'(SETUP_CRT_TAIL_PC) + tail_pc;
      renamed.imm = 16'(target);
    end
    if (!q_pass) renamed.last = 1'b0;
    if (q_pass && (word.kind == IK_KEY || word.kind == IK_REV || word.kind == IK_LD))
      renamed = other_half(word);
    return renamed;
  endfunction

  // ECDH on P-256 and P-384: curve constants, then the scalar from the key slot or the buffer
  localparam instr_t ECDH_HEAD[ECDH_HEAD_LEN] = '{
      call(PC_W'(FIELD_KEYS_PC)),
      jump(JC_KEY_IN_BUFFER, PC_W'(ECDH_BUFFER_PC))
  };

  localparam instr_t ECDH_SLOT[ECDH_SLOT_LEN] = '{
      ld_input(V_QX, 3'd0, CHK_BELOW, KS_SYS_P, KC_N),
      ld_input(V_QY, 3'd1, CHK_BELOW, KS_SYS_P, KC_N),
      key_bits(KC_D, KS_DESC),
      jump(JC_ALWAYS, PC_W'(ECDH_BODY_PC))
  };

  localparam instr_t ECDH_BUFFER[ECDH_BUFFER_LEN] = '{
      ld_bits(3'd0, CHK_SCALAR, KS_SYS_N, KC_N),
      rev(RV_BITS, V_NONE, 3'd0, KS_DESC, KC_N),
      ld_input(V_QX, 3'd1, CHK_BELOW, KS_SYS_P, KC_N),
      ld_input(V_QY, 3'd2, CHK_BELOW, KS_SYS_P, KC_N)
  };

  localparam instr_t ECDH_BODY[ECDH_BODY_LEN] = '{
      rev(RV_KEY_TO_FWD, V_NONE, 3'd0, KS_SYS_P, KC_E),
      ld_rev(V_T0),
      call(PC_W'(CONSTANTS_PC)),

      // Q and b in Montgomery form, Q on the curve
      mm(L_X1, V_QX, VAR_R2),
      mm(L_Y1, V_QY, VAR_R2),
      mm(V_B, V_T0, VAR_R2),
      call(PC_W'(ON_CURVE_PC)),

      // ladder over the scalar bits from R0 at infinity and R1 = Q
      call(PC_W'(LADDER_INIT_PC)),
      loop(CNT_CLS_BITS, 16'd0),
      call(PC_W'(LADDER_STEP_PC)),
      next(),
      call(PC_W'(AFFINE_X_PC)),
      last(pmul(V_T1, V_T1, V_CW)),
      rev(RV_STORE, V_T1, 3'd0, KS_SYS_P, KC_N),
      finish(ST_OK)
  };

  // swap on a bit change, then R1 = R0 + R1 and R0 = 2 R0 into the other set
  localparam instr_t LADDER_STEP[LADDER_STEP_LEN] = '{
      bits(3'd1),
      pp(cswap(L_X0, L_X1, BS_XOR)),
      pp(cswap(L_Y0, L_Y1, BS_XOR)),
      pp(cswap(L_Z0, L_Z1, BS_XOR)),
      pp(mm(lt(0), L_X0, L_X1)),
      pp(add(lt(1), L_X0, L_Z0)),
      pp(add(lt(2), L_X1, L_Z1)),
      pp(add(lt(3), L_X0, L_Y0)),
      pp(add(lt(4), L_X1, L_Y1)),
      pp(add(lt(5), L_Y0, L_Z0)),
      pp(add(lt(6), L_Y1, L_Z1)),
      pp(mm(lt(7), L_Z0, L_Z1)),
      pp(mm(lt(8), lt(1), lt(2))),
      pp(mm(lt(9), L_X0, L_Z0)),
      pp(add(lt(10), lt(0), lt(0))),
      pp(mm(lt(11), L_Z0, L_Z0)),
      pp(add(lt(12), lt(10), lt(0))),
      pp(add(lt(13), lt(0), lt(7))),
      pp(add(lt(14), lt(7), lt(7))),
      pp(mm(lt(15), V_B, lt(7))),
      pp(add(lt(16), lt(14), lt(7))),
      pp(sub(lt(17), lt(12), lt(16), 16'd9)),
      pp(sub(lt(18), lt(8), lt(13), 16'd6)),
      pp(mm(lt(19), L_X0, L_X0)),
      pp(add(lt(20), lt(9), lt(9))),
      pp(mm(lt(21), V_B, lt(18))),
      pp(add(lt(22), lt(11), lt(11))),
      pp(mm(lt(23), V_B, lt(11))),
      pp(add(lt(24), lt(11), lt(22))),
      pp(sub(lt(25), lt(18), lt(15), 16'd3)),
      pp(mm(lt(26), V_B, lt(20))),
      pp(add(lt(27), lt(25), lt(25))),
      pp(add(lt(28), lt(25), lt(27))),
      pp(add(lt(29), lt(19), lt(19))),
      pp(mm(lt(30), L_Y0, L_Y1)),
      pp(add(lt(31), lt(29), lt(19))),
      pp(sub(lt(32), lt(31), lt(24), 16'd9)),
      pp(sub(lt(33), lt(21), lt(16), 16'd9)),
      pp(mm(lt(34), L_Y0, L_Z0)),
      pp(sub(lt(35), lt(33), lt(0), 16'd3)),
      pp(add(lt(36), lt(35), lt(35)))
  };

  // second half of the ladder step
  localparam instr_t LADDER_FINISH[LADDER_FINISH_LEN] = '{
      pp(sub(lt(37), lt(23), lt(20), 16'd6)),
      pp(add(lt(38), lt(36), lt(35))),
      pp(mm(lt(39), lt(3), lt(4))),
      pp(add(lt(40), lt(37), lt(37))),
      pp(add(lt(41), lt(40), lt(37))),
      pp(sub(lt(42), lt(26), lt(24), 16'd9)),
      pp(mm(lt(43), lt(5), lt(6))),
      pp(sub(lt(44), lt(42), lt(19), 16'd3)),
      pp(add(lt(45), lt(44), lt(44))),
      pp(add(lt(46), lt(0), lt(30))),
      pp(add(lt(47), lt(30), lt(7))),
      pp(sub(lt(48), lt(30), lt(28), 16'd36)),
      pp(add(lt(49), lt(30), lt(28))),
      pp(mm(lt(50), L_Y0, L_Y0)),
      pp(add(lt(51), lt(44), lt(45))),
      pp(add(lt(52), lt(34), lt(34))),
      pp(mm(lt(53), L_X0, L_Y0)),
      pp(sub(lt(54), lt(39), lt(46), 16'd6)),
      pp(mm(lt(55), lt(17), lt(38))),
      pp(sub(lt(56), lt(43), lt(47), 16'd6)),
      pp(mm(lt(57), lt(49), lt(48))),
      pp(sub(lt(58), lt(50), lt(41), 16'd27)),
      pp(add(lt(59), lt(50), lt(41))),
      pp(mm(lt(60), lt(52), lt(50))),
      pp(add(lt(61), lt(53), lt(53))),
      pp(mm(lt(62), lt(56), lt(38))),
      pp(mm(lt(63), lt(54), lt(49))),
      pp(add(L_Y1N, lt(57), lt(55))),
      pp(mm(lt(64), lt(56), lt(48))),
      pp(add(lt(65), lt(60), lt(60))),
      pp(mm(lt(66), lt(54), lt(17))),
      pp(add(L_Z0N, lt(65), lt(65))),
      pp(mm(lt(67), lt(58), lt(59))),
      pp(sub(L_X1N, lt(63), lt(62), 16'd3)),
      pp(mm(lt(68), lt(58), lt(61))),
      pp(mm(lt(69), lt(32), lt(51))),
      pp(add(L_Z1N, lt(64), lt(66))),
      pp(mm(lt(70), lt(52), lt(51))),
      pp(add(L_Y0N, lt(67), lt(69))),
      pp(sub(L_X0N, lt(68), lt(70), 16'd3)),
      ret()
  };

  // x = X / Z of R0 out of Montgomery form into V_T1, failing at infinity
  localparam instr_t AFFINE_X[AFFINE_X_LEN] = '{
      cswap(L_X0, L_X1, BS_CUR),
      cswap(L_Z0, L_Z1, BS_CUR),

      // result at infinity
      mm(V_T1, L_Z0, V_ONE),
      pmul(V_T1, V_T1, V_CW),
      rev(RV_ZERO_TEST, V_T1, 3'd0, KS_SYS_P, KC_N),
      fail_if(1'b1, ST_POINT_INVALID),

      // Z^(p-2)
      mov(V_T2, V_ONEM, HALF_BOTH),
      bits_reset(),
      loop(CNT_CLS_BITS, 16'd0),
      const_bit(CE_P_MINUS_2),
      mm(V_T2, V_T2, V_T2),
      when_bit(mm(V_T2, V_T2, L_Z0)),
      next(),

      mm(V_T1, L_X0, V_T2),
      mm(V_T1, V_T1, V_ONE),
      ret()
  };

  // small subroutines of the curve programs
  localparam instr_t EC_SUBS[EC_SUBS_LEN] = '{
      // field prime
      key_load(VAR_N, KV_N, KS_SYS_P),
      key_load(VAR_MMK, KV_MMK, KS_SYS_P),
      key_load(VAR_R2, KV_R2, KS_SYS_P),
      ret(),

      // group order
      key_load(VAR_N, KV_N, KS_SYS_N),
      key_load(VAR_MMK, KV_MMK, KS_SYS_N),
      key_load(VAR_R2, KV_R2, KS_SYS_N),
      ret(),

      // integer one, CRT weight constants and the Montgomery one
      chinv(V_NINV, VAR_N),
      pmul(V_ONE, VAR_N, V_NINV),
      ldc(V_CW, 8'd3, 8'd0),
      mm(V_ONEM, VAR_R2, V_ONE),
      ret(),

      // b, Gx and Gy of the curve-prime system key
      rev(RV_KEY_TO_FWD, V_NONE, 3'd0, KS_SYS_P, KC_E),
      ld_rev(V_T0),
      rev(RV_KEY_TO_FWD, V_NONE, 3'd0, KS_SYS_P, KC_P),
      ld_rev(V_GX),
      rev(RV_KEY_TO_FWD, V_NONE, 3'd0, KS_SYS_P, KC_Q),
      ld_rev(V_GY),
      ret(),

      // y^2 + 3x - x^3 - b of (L_X1, L_Y1) must be zero
      mm(V_T1, L_Y1, L_Y1),
      mm(V_T2, L_X1, L_X1),
      mulc(V_T3, L_X1, 16'd3),
      mm(V_T2, V_T2, L_X1),
      add(V_T1, V_T1, V_T3),
      sub(V_T1, V_T1, V_T2, 16'd3),
      sub(V_T1, V_T1, V_B, 16'd3),
      mm(V_T1, V_T1, V_ONE),
      pmul(V_T1, V_T1, V_CW),
      rev(RV_ZERO_TEST, V_T1, 3'd0, KS_SYS_P, KC_N),
      fail_if(1'b0, ST_POINT_INVALID),
      ret(),

      // R0 at infinity (0 : 1 : 0), R1 = (L_X1, L_Y1, 1)
      zero(L_X0),
      mov(L_Y0, V_ONEM, HALF_BOTH),
      zero(L_Z0),
      mov(L_Z1, V_ONEM, HALF_BOTH),
      ret(),

      // undo the swap of the last ladder step
      cswap(L_X0, L_X1, BS_CUR),
      cswap(L_Y0, L_Y1, BS_CUR),
      cswap(L_Z0, L_Z1, BS_CUR),
      ret(),

      // V_T2 = V_T3^(n-2), both in Montgomery form
      mov(V_T2, V_ONEM, HALF_BOTH),
      bits_reset(),
      loop(CNT_CLS_BITS, 16'd0),
      const_bit(CE_N_MINUS_2),
      mm(V_T2, V_T2, V_T2),
      when_bit(mm(V_T2, V_T2, V_T3)),
      next(),
      ret(),

      // The blinded nonce k + rho n streams into the bit buffer. It is asked for ahead of any key
      // stream, because a stream would replace rho in the operand buffer of wdw_rev.
      ld_entropy_bits(16'd8),
      pmul(V_T1, V_K, V_CW),
      rev(RV_BLIND, V_T1, 3'd0, KS_SYS_N, KC_N),
      ret()
  };

  // ECDSA sign: R = (k + rho n) G on the field, then s = k^-1 (z + r d) mod n with the inverse
  // taken as (k beta)^-1 beta
  localparam instr_t ECDSA_SIGN[ECDSA_SIGN_LEN] = '{
      call(PC_W'(FIELD_KEYS_PC)),
      jump(JC_KEY_IN_BUFFER, PC_W'(SIGN_BUFFER_PC)),

      // d from the key slot, after the nonce
      ld_input(V_Z, 3'd0, CHK_NONE, KS_SYS_N, KC_N),
      ld_input(V_K, 3'd1, CHK_SCALAR, KS_SYS_N, KC_N),
      call(PC_W'(CONSTANTS_PC)),
      call(PC_W'(BLIND_NONCE_PC)),
      rev(RV_KEY_TO_FWD, V_NONE, 3'd0, KS_DESC, KC_D),
      ld_rev(V_D),
      jump(JC_ALWAYS, PC_W'(SIGN_BODY_PC)),

      // d from the input buffer
      ld_input(V_D, 3'd0, CHK_SCALAR, KS_SYS_N, KC_N),
      ld_input(V_Z, 3'd1, CHK_NONE, KS_SYS_N, KC_N),
      ld_input(V_K, 3'd2, CHK_SCALAR, KS_SYS_N, KC_N),
      call(PC_W'(CONSTANTS_PC)),
      call(PC_W'(BLIND_NONCE_PC)),

      // ladder over the blinded nonce from R1 = G, 64 bits longer than the class
      call(PC_W'(CURVE_POINTS_PC)),
      mm(L_X1, V_GX, VAR_R2),
      mm(L_Y1, V_GY, VAR_R2),
      mm(V_B, V_T0, VAR_R2),
      call(PC_W'(LADDER_INIT_PC)),
      loop(CNT_CLS_BITS_64, 16'd0),
      call(PC_W'(LADDER_STEP_PC)),
      next(),
      call(PC_W'(AFFINE_X_PC)),

      // x comes back reduced mod p, so below 2n
      pmul(V_T1, V_T1, V_CW),
      rev(RV_TO_FWD, V_T1, 3'd0, KS_SYS_P, KC_N),
      ld_rev(V_R),

      // arithmetic is mod n from here
      call(PC_W'(ORDER_KEYS_PC)),
      pmul(V_RW, V_R, V_CW),
      rev(RV_ZERO_TEST, V_RW, 3'd0, KS_SYS_N, KC_N),
      fail_if(1'b1, ST_RESULT_ZERO),

      // beta of the class width, drawn again while it is zero mod n
      ld_entropy(V_BETA),
      pmul(V_T1, V_BETA, V_CW),
      rev(RV_ZERO_TEST, V_T1, 3'd0, KS_SYS_N, KC_N),
      redraw_if_zero(PC_W'(SIGN_BETA_PC)),

      // Montgomery forms, k beta and r d
      mm(V_ONEM, VAR_R2, V_ONE),
      mm(V_KM, V_K, VAR_R2),
      mm(V_BM, V_BETA, VAR_R2),
      mm(V_ZM, V_Z, VAR_R2),
      mm(V_RM, V_R, VAR_R2),
      mm(V_DM, V_D, VAR_R2),
      mm(V_T3, V_KM, V_BM),
      mm(V_RD, V_RM, V_DM),

      // s = (k beta)^-1 beta (z + r d)
      call(PC_W'(INVERT_N_PC)),
      mm(V_KI, V_T2, V_BM),
      add(V_ZM, V_ZM, V_RD),
      mm(V_S, V_KI, V_ZM),
      mm(V_S, V_S, V_ONE),
      last(pmul(V_S, V_S, V_CW)),
      rev(RV_ZERO_TEST, V_S, 3'd0, KS_SYS_N, KC_N),
      fail_if(1'b1, ST_RESULT_ZERO),
      rev(RV_STORE, V_RW, 3'd0, KS_SYS_N, KC_N),
      rev(RV_STORE, V_S, 3'd1, KS_SYS_N, KC_N),
      finish(ST_OK)
  };

  // ECDSA verify: Q validated first, then r and s, u1 = z / s and u2 = r / s mod n as bits, u1 G
  // and u2 Q by two ladders, their sum by the addition half of a ladder step, then x - r tested for
  // zero mod n
  localparam instr_t ECDSA_VERIFY[ECDSA_VERIFY_LEN] = '{
      call(PC_W'(FIELD_KEYS_PC)),
      ld_input(V_QX, 3'd3, CHK_BELOW, KS_SYS_P, KC_N),
      ld_input(V_QY, 3'd4, CHK_BELOW, KS_SYS_P, KC_N),
      call(PC_W'(CONSTANTS_PC)),
      call(PC_W'(CURVE_POINTS_PC)),
      mm(V_B, V_T0, VAR_R2),
      mm(L_X1, V_QX, VAR_R2),
      mm(L_Y1, V_QY, VAR_R2),
      call(PC_W'(ON_CURVE_PC)),
      mov(V_QXM, L_X1, HALF_BOTH),
      mov(V_QYM, L_Y1, HALF_BOTH),

      // r and s outside [1, n - 1] make the signature invalid
      ld_signature(V_R, 3'd1),
      ld_signature(V_S, 3'd2),
      ld_input(V_Z, 3'd0, CHK_NONE, KS_SYS_N, KC_N),

      // w = s^(n-2), u1 = z w and u2 = r w out of Montgomery form
      call(PC_W'(ORDER_KEYS_PC)),
      mm(V_ONEM, VAR_R2, V_ONE),
      mm(V_T3, V_S, VAR_R2),
      call(PC_W'(INVERT_N_PC)),
      mm(V_U1, V_Z, V_T2),
      mm(V_U2, V_R, V_T2),
      pmul(V_U1, V_U1, V_CW),
      pmul(V_U2, V_U2, V_CW),
      rev(RV_TO_FWD, V_U1, 3'd0, KS_SYS_N, KC_N),
      ld_rev_bits(),
      rev(RV_BITS, V_NONE, 3'd0, KS_DESC, KC_N),
      rev(RV_TO_FWD, V_U2, 3'd0, KS_SYS_N, KC_N),
      ld_rev_bits(),
      rev(RV_BITS, V_NONE, 3'd0, KS_DESC, KC_N)
  };

  // the two ladders, their sum and the compare of ECDSA verify
  localparam instr_t VERIFY_POINTS[VERIFY_POINTS_LEN] = '{
      // u1 G on the field, after the constant bits of w have left the bit register
      call(PC_W'(FIELD_KEYS_PC)),
      mm(V_ONEM, VAR_R2, V_ONE),
      bits_reset(),
      mm(L_X1, V_GX, VAR_R2),
      mm(L_Y1, V_GY, VAR_R2),
      call(PC_W'(LADDER_INIT_PC)),
      loop(CNT_CLS_BITS, 16'd0),
      call(PC_W'(LADDER_STEP_PC)),
      next(),
      call(PC_W'(FINAL_SWAP_PC)),
      mov(V_P1X, L_X0, HALF_BOTH),
      mov(V_P1Y, L_Y0, HALF_BOTH),
      mov(V_P1Z, L_Z0, HALF_BOTH),

      // u2 Q, starting again from an unswapped state
      bits_reset(),
      mov(L_X1, V_QXM, HALF_BOTH),
      mov(L_Y1, V_QYM, HALF_BOTH),
      call(PC_W'(LADDER_INIT_PC)),
      loop(CNT_CLS_BITS, 16'd0),
      call(PC_W'(LADDER_STEP_PC)),
      next(),
      call(PC_W'(FINAL_SWAP_PC)),

      // sum into the second point set, since outside a loop the step renames nothing
      mov(L_X1, L_X0, HALF_BOTH),
      mov(L_Y1, L_Y0, HALF_BOTH),
      mov(L_Z1, L_Z0, HALF_BOTH),
      mov(L_X0, V_P1X, HALF_BOTH),
      mov(L_Y0, V_P1Y, HALF_BOTH),
      mov(L_Z0, V_P1Z, HALF_BOTH),
      call(PC_W'(LADDER_STEP_PC + LADDER_ADD_ENTRY)),
      mm(V_T1, L_Z1N, V_ONE),
      pmul(V_T1, V_T1, V_CW),
      rev(RV_ZERO_TEST, V_T1, 3'd0, KS_SYS_P, KC_N),
      fail_if(1'b1, ST_SIG_INVALID),

      // the sum in both points, so the swap in AFFINE_X changes nothing
      mov(L_X0, L_X1N, HALF_BOTH),
      mov(L_Z0, L_Z1N, HALF_BOTH),
      mov(L_X1, L_X1N, HALF_BOTH),
      mov(L_Z1, L_Z1N, HALF_BOTH),
      call(PC_W'(AFFINE_X_PC)),
      pmul(V_T1, V_T1, V_CW),
      rev(RV_TO_FWD, V_T1, 3'd0, KS_SYS_P, KC_N),
      ld_rev(V_XV),

      // x = r mod n, with x below p and so below 2n
      key_load(VAR_N, KV_N, KS_SYS_N),
      sub(V_T3, V_XV, V_R, 16'd2),
      last(pmul(V_T3, V_T3, V_CW)),
      rev(RV_ZERO_TEST, V_T3, 3'd0, KS_SYS_N, KC_N),
      fail_if(1'b0, ST_SIG_INVALID),
      finish(ST_OK)
  };

  // base^exponent mod N with the exponent from the input buffer
  localparam instr_t MODEXP[MODEXP_LEN] = '{
      key_load(VAR_N, KV_N, KS_DESC),
      key_load(VAR_MMK, KV_MMK, KS_DESC),
      key_load(VAR_R2, KV_R2, KS_DESC),
      ld_input(V_BASE, 3'd0, CHK_BELOW, KS_DESC, KC_N),
      ld_bits(3'd1, CHK_NONE, KS_DESC, KC_N),
      rev(RV_BITS, V_NONE, 3'd0, KS_DESC, KC_N),
      jump(JC_ALWAYS, PC_W'(EXP_BODY_PC))
  };

  // x^e mod n with the public exponent of the key
  localparam instr_t RSA_PUB[RSA_PUB_LEN] = '{
      key_load(VAR_N, KV_N, KS_DESC),
      key_load(VAR_MMK, KV_MMK, KS_DESC),
      key_load(VAR_R2, KV_R2, KS_DESC),
      ld_input(V_BASE, 3'd0, CHK_BELOW, KS_DESC, KC_N),
      key_bits(KC_E, KS_DESC),
      jump(JC_ALWAYS, PC_W'(EXP_BODY_PC))
  };

  localparam instr_t EXP_BODY[EXP_BODY_LEN] = '{
      chinv(V_NINV, VAR_N),
      pmul(V_ONE, VAR_N, V_NINV),
      ldc(V_CW, 8'd3, 8'd0),
      mm(V_ONEM, VAR_R2, V_ONE),
      mov(wt(0), V_ONEM, HALF_BOTH),
      mm(wt(1), V_BASE, VAR_R2),
      call(PC_W'(WINDOW_POWER_PC)),

      // out of Montgomery form, as CRT weights
      mm(V_POWER, V_POWER, V_ONE),
      last(pmul(V_POWER, V_POWER, V_CW)),
      rev(RV_STORE, V_POWER, 3'd0, KS_DESC, KC_N),
      finish(ST_OK)
  };

  // Fixed window of 5 bits over the exponent in the bit buffer, from the first two table entries
  // into V_POWER. Every window squares five times and multiplies by a table entry, window 0 by
  // the Montgomery one.
  localparam instr_t WINDOW_POWER[WINDOW_POWER_LEN] = '{
      // table of powers in Montgomery form
      mm(wt(2), wt(1), wt(1)),
      mm(wt(3), wt(2), wt(1)),
      mm(wt(4), wt(2), wt(2)),
      mm(wt(5), wt(4), wt(1)),
      mm(wt(6), wt(3), wt(3)),
      mm(wt(7), wt(6), wt(1)),
      mm(wt(8), wt(4), wt(4)),
      mm(wt(9), wt(8), wt(1)),
      mm(wt(10), wt(5), wt(5)),
      mm(wt(11), wt(10), wt(1)),
      mm(wt(12), wt(6), wt(6)),
      mm(wt(13), wt(12), wt(1)),
      mm(wt(14), wt(7), wt(7)),
      mm(wt(15), wt(14), wt(1)),
      mm(wt(16), wt(8), wt(8)),
      mm(wt(17), wt(16), wt(1)),
      mm(wt(18), wt(9), wt(9)),
      mm(wt(19), wt(18), wt(1)),
      mm(wt(20), wt(10), wt(10)),
      mm(wt(21), wt(20), wt(1)),
      mm(wt(22), wt(11), wt(11)),
      mm(wt(23), wt(22), wt(1)),
      mm(wt(24), wt(12), wt(12)),
      mm(wt(25), wt(24), wt(1)),
      mm(wt(26), wt(13), wt(13)),
      mm(wt(27), wt(26), wt(1)),
      mm(wt(28), wt(14), wt(14)),
      mm(wt(29), wt(28), wt(1)),
      mm(wt(30), wt(15), wt(15)),
      mm(wt(31), wt(30), wt(1)),

      // leading zero bits of the field, then the first window
      bits_by(BC_SKIP),
      bits_by(BC_FIRST),
      tsel(V_POWER, WINDOW_TABLE),

      loop_or_skip(CNT_WINDOWS, PC_W'(WINDOW_POWER_PC + WINDOW_POWER_LEN - 1)),
      mm(V_POWER, V_POWER, V_POWER),
      mm(V_POWER, V_POWER, V_POWER),
      mm(V_POWER, V_POWER, V_POWER),
      mm(V_POWER, V_POWER, V_POWER),
      mm(V_POWER, V_POWER, V_POWER),
      bits(3'd5),
      tsel(V_ENTRY, WINDOW_TABLE),
      mm(V_POWER, V_POWER, V_ENTRY),
      next(),
      ret()
  };

  // X25519 (RFC 7748): u and the scalar from the key slot or the buffer, then the curve constant
  // a24
  localparam instr_t X25519_HEAD[X25519_HEAD_LEN] = '{
      key_load(VAR_N, KV_N, KS_SYS_P),
      key_load(VAR_MMK, KV_MMK, KS_SYS_P),
      key_load(VAR_R2, KV_R2, KS_SYS_P),
      jump(JC_KEY_IN_BUFFER, PC_W'(X25519_BUFFER_PC))
  };

  localparam instr_t X25519_SLOT[X25519_SLOT_LEN] = '{
      ld_input(V_QX, 3'd0, CHK_NONE, KS_SYS_P, KC_N),
      key_bits(KC_D, KS_DESC),
      jump(JC_ALWAYS, PC_W'(X25519_BODY_PC))
  };

  localparam instr_t X25519_BUFFER[X25519_BUFFER_LEN] = '{
      ld_bits(3'd0, CHK_NONE, KS_SYS_P, KC_N),
      rev(RV_BITS, V_NONE, 3'd0, KS_DESC, KC_N),
      ld_input(V_QX, 3'd1, CHK_NONE, KS_SYS_P, KC_N)
  };

  // The a24 stream follows RV_BITS, because wdw_rev would take a stream ahead of RV_BITS in the
  // same slot as the bit operand.
  localparam instr_t X25519_BODY[X25519_BODY_LEN] = '{
      rev(RV_KEY_TO_FWD, V_NONE, 3'd0, KS_SYS_P, KC_E),
      ld_rev(V_T0),
      chinv(V_NINV, VAR_N),
      pmul(V_ONE, VAR_N, V_NINV),
      ldc(V_CW, 8'd3, 8'd0),
      mm(V_ONEM, VAR_R2, V_ONE),
      mm(V_QY, V_QX, VAR_R2),
      mm(V_B, V_T0, VAR_R2),

      // the loop runs 255 times, so it starts from the renamed set
      mov(M_X2N, V_ONEM, HALF_BOTH),
      zero(M_Z2N),
      mov(M_X3N, V_QY, HALF_BOTH),
      mov(M_Z3N, V_ONEM, HALF_BOTH),
      bits_clamped(),

      loop(CNT_IMM, 16'd255),
      bits_clamped(),
      pp(cswap(M_X2, M_X3, BS_XOR)),
      pp(cswap(M_Z2, M_Z3, BS_XOR)),
      pp(add(lt(0), M_X2, M_Z2)),
      pp(sub(lt(1), M_X2, M_Z2, 16'd3)),
      pp(add(lt(2), M_X3, M_Z3)),
      pp(sub(lt(3), M_X3, M_Z3, 16'd3)),
      pp(mm(lt(4), lt(0), lt(0))),
      pp(mm(lt(5), lt(1), lt(1))),
      pp(mm(lt(6), lt(3), lt(0))),
      pp(mm(lt(7), lt(2), lt(1))),
      pp(sub(lt(8), lt(4), lt(5), 16'd3)),
      pp(mm(M_X2N, lt(4), lt(5))),
      pp(mm(lt(11), V_B, lt(8))),
      pp(add(lt(9), lt(6), lt(7))),
      pp(sub(lt(10), lt(6), lt(7), 16'd3)),
      pp(mm(M_X3N, lt(9), lt(9))),
      pp(mm(lt(12), lt(10), lt(10))),
      pp(add(lt(13), lt(4), lt(11))),
      pp(mm(M_Z2N, lt(8), lt(13))),
      pp(mm(M_Z3N, V_QY, lt(12))),
      next(),
      cswap(M_X2, M_X3, BS_CUR),
      cswap(M_Z2, M_Z3, BS_CUR),

      // z2^(p-2)
      mov(V_T2, V_ONEM, HALF_BOTH),
      bits_reset(),
      loop(CNT_IMM, 16'd255),
      const_bit(CE_25519_MINUS_2),
      mm(V_T2, V_T2, V_T2),
      when_bit(mm(V_T2, V_T2, M_Z2)),
      next(),

      // u out of Montgomery form, an all-zero result fails
      mm(V_T1, M_X2, V_T2),
      mm(V_T1, V_T1, V_ONE),
      last(pmul(V_T1, V_T1, V_CW)),
      rev(RV_ZERO_TEST, V_T1, 3'd0, KS_SYS_P, KC_N),
      fail_if(1'b1, ST_RESULT_ZERO),
      rev(RV_STORE, V_T1, 3'd0, KS_SYS_P, KC_N),
      finish(ST_OK)
  };

  localparam instr_t REFUSE[REFUSE_LEN] = '{finish(ST_UNSUPPORTED)};

  // RSA CRT sign. C2048 and C3072 run one half in each segment pair, the p half in the lead
  // context and the q half in the context of segment 2, both from SIGN_HALF. C4096 runs both
  // halves in one context from SIGN_WHOLE, the q half first under KS_OTHER.
  localparam int unsigned SIGN_GARNER_PC = SIGN_HALF_PC + 10;
  localparam int unsigned SIGN_Q_END_PC = SIGN_HALF_PC + 17;

  localparam instr_t SIGN_HALF[SIGN_HALF_LEN] = '{
      call(PC_W'(SIGN_KEYS_PC)),
      ld_bits(3'd0, CHK_BELOW, KS_DESC, KC_N),
      ld_input(V_BASE, 3'd0, CHK_NONE, KS_DESC, KC_N),
      key_bits(KC_DP, KS_DESC),
      call(PC_W'(SIGN_POWER_PC)),
      key_store(V_BLIND_A, KV_BLIND_A),
      key_store(V_BLIND_B, KV_BLIND_B),
      jump(JC_CRT_Q, PC_W'(SIGN_Q_END_PC)),

      // s_q from the other pair, then h = qinv (s_p - s_q) mod p with both in Montgomery form
      rev(RV_PEER_TO_FWD, V_SIGN_HALF, 3'd0, KS_DESC, KC_Q),
      ld_rev(V_SQ),
      mm(V_T2, V_SQ, VAR_R2),
      sub(V_T3, V_POWER, V_T2, 16'd3),
      mm(V_T2, V_T3, V_QINV),
      mm(V_T2, V_T2, V_ONE),
      last(pmul(V_T2, V_T2, V_CW)),

      // s = s_q + q h in wdw_rev
      rev(RV_GARNER, V_T2, 3'd0, KS_DESC, KC_P),
      finish(ST_OK),

      // the q half leaves s_q as CRT weights for the p half to read
      last(pmul(V_SIGN_HALF, V_SIGN_HALF, V_CW)),
      finish(ST_OK)
  };

  localparam instr_t SIGN_WHOLE[SIGN_WHOLE_LEN] = '{
      key_load(VAR_N, KV_N, KS_OTHER),
      key_load(VAR_MMK, KV_MMK, KS_OTHER),
      key_load(VAR_R2, KV_R2, KS_OTHER),
      key_load(VAR_R3, KV_R3, KS_OTHER),
      key_load(V_BLIND_A, KV_BLIND_A, KS_OTHER),
      key_load(V_BLIND_B, KV_BLIND_B, KS_OTHER),
      ld_bits(3'd0, CHK_BELOW, KS_DESC, KC_N),
      ld_input(V_BASE, 3'd0, CHK_NONE, KS_DESC, KC_N),
      key_bits(KC_DP, KS_OTHER),
      call(PC_W'(SIGN_POWER_PC)),
      other_half(key_store(V_BLIND_A, KV_BLIND_A)),
      other_half(key_store(V_BLIND_B, KV_BLIND_B)),
      pmul(V_SIGN_HALF, V_SIGN_HALF, V_CW),

      // p half on the same m, with s_q back in the bank as the last operand of the slot
      rev(RV_TO_FWD, V_SIGN_HALF, 3'd0, KS_DESC, KC_Q),
      ld_rev(V_SQ),
      call(PC_W'(SIGN_KEYS_PC)),
      key_bits(KC_DP, KS_DESC),
      call(PC_W'(SIGN_POWER_PC)),
      key_store(V_BLIND_A, KV_BLIND_A),
      key_store(V_BLIND_B, KV_BLIND_B),
      jump(JC_ALWAYS, PC_W'(SIGN_GARNER_PC))
  };

  // the half's key vectors, qinv read as zero in the q half
  localparam instr_t SIGN_KEYS[SIGN_KEYS_LEN] = '{
      key_load(VAR_N, KV_N, KS_DESC),
      key_load(VAR_MMK, KV_MMK, KS_DESC),
      key_load(VAR_R2, KV_R2, KS_DESC),
      key_load(VAR_R3, KV_R3, KS_DESC),
      key_load(V_BLIND_A, KV_BLIND_A, KS_DESC),
      key_load(V_BLIND_B, KV_BLIND_B, KS_DESC),
      key_load(V_QINV, KV_QINV, KS_DESC),
      ret()
  };

  // m^d mod the half modulus, blinded by the key's pair, which is squared for the next job. m is
  // longer than the half class, so MM(m, 1) and an MM by R3 bring it into Montgomery form. The
  // half result is left in V_SIGN_HALF out of Montgomery form and in V_POWER in it.
  localparam instr_t SIGN_POWER[SIGN_POWER_LEN] = '{
      chinv(V_NINV, VAR_N),
      pmul(V_ONE, VAR_N, V_NINV),
      ldc(V_CW, 8'd3, 8'd0),
      mm(V_ONEM, VAR_R2, V_ONE),
      mm(V_T2, V_BASE, V_ONE),
      mm(V_T3, V_T2, VAR_R3),
      mm(wt(1), V_T3, V_BLIND_A),
      mov(wt(0), V_ONEM, HALF_BOTH),
      call(PC_W'(WINDOW_POWER_PC)),
      mm(V_POWER, V_POWER, V_BLIND_B),
      mm(V_BLIND_A, V_BLIND_A, V_BLIND_A),
      mm(V_BLIND_B, V_BLIND_B, V_BLIND_B),
      mm(V_SIGN_HALF, V_POWER, V_ONE),
      ret()
  };

  // verilog_format: on

  // operations left out of the build end with UNSUPPORTED here as well as in the fetch unit
  function automatic logic [PC_W-1:0] entry_pc(op_e op, cls_e cls, bit has_4096, bit has_x25519);
    logic [PC_W-1:0] pc;
    // a sign job arrives in the half class, so C2048 here is the whole C4096 sign
    if ((cls == CLS_4096 && !has_4096) || (op == OP_X25519 && !has_x25519)) pc = PC_W'(REFUSE_PC);
    else if (op == OP_RSA_SIGN && cls == CLS_2048)
      pc = has_4096 ? PC_W'(SIGN_WHOLE_PC) : PC_W'(REFUSE_PC);
    else if (op == OP_RSA_SIGN && (cls == CLS_1024 || cls == CLS_1536)) pc = PC_W'(SIGN_HALF_PC);
    else begin
      case (op)
        OP_KEY_SETUP, OP_SYS_SETUP: pc = PC_W'(SETUP_PC);
        OP_ECDH:                    pc = PC_W'(ECDH_PC);
        OP_ECDSA_SIGN:              pc = PC_W'(ECDSA_SIGN_PC);
        OP_ECDSA_VERIFY:            pc = PC_W'(ECDSA_VERIFY_PC);
        OP_MODEXP:                  pc = PC_W'(MODEXP_PC);
        OP_RSA_PUB:                 pc = PC_W'(RSA_PUB_PC);
        OP_X25519:                  pc = PC_W'(X25519_PC);
        default:                    pc = PC_W'(REFUSE_PC);
      endcase
    end
    return pc;
  endfunction

  // Key setup picks its program by the key type in the descriptor flags. An RSA_CRT setup arrives
  // in the half class, so C2048 here is the whole C4096 key.
  function automatic logic [PC_W-1:0] job_entry_pc(op_e op, cls_e cls, key_type_e key_type,
                                                   bit has_4096, bit has_x25519);
    logic [PC_W-1:0] pc;
    if (op == OP_KEY_SETUP && key_type == KT_RSA_CRT) begin
      if (cls == CLS_1024 || cls == CLS_1536) pc = PC_W'(SETUP_CRT_PC);
      else if (cls == CLS_2048 && has_4096) pc = PC_W'(SETUP_CRT_WHOLE_PC);
      else pc = PC_W'(REFUSE_PC);
    end else begin
      pc = entry_pc(op, cls, has_4096, has_x25519);
    end
    return pc;
  endfunction

  function automatic instr_t fetch(logic [PC_W-1:0] pc);
    int unsigned address;
    instr_t word;
    address = int'(pc);
    if (address < SETUP_SUBS_PC) word = SETUP[address-SETUP_PC];
    else if (address < ECDH_PC) word = SETUP_SUBS[address-SETUP_SUBS_PC];
    else if (address < ECDH_SLOT_PC) word = ECDH_HEAD[address-ECDH_PC];
    else if (address < ECDH_BUFFER_PC) word = ECDH_SLOT[address-ECDH_SLOT_PC];
    else if (address < ECDH_BODY_PC) word = ECDH_BUFFER[address-ECDH_BUFFER_PC];
    else if (address < LADDER_STEP_PC) word = ECDH_BODY[address-ECDH_BODY_PC];
    else if (address < LADDER_FINISH_PC) word = LADDER_STEP[address-LADDER_STEP_PC];
    else if (address < AFFINE_X_PC) word = LADDER_FINISH[address-LADDER_FINISH_PC];
    else if (address < EC_SUBS_PC) word = AFFINE_X[address-AFFINE_X_PC];
    else if (address < ECDSA_SIGN_PC) word = EC_SUBS[address-EC_SUBS_PC];
    else if (address < ECDSA_VERIFY_PC) word = ECDSA_SIGN[address-ECDSA_SIGN_PC];
    else if (address < VERIFY_POINTS_PC) word = ECDSA_VERIFY[address-ECDSA_VERIFY_PC];
    else if (address < MODEXP_PC) word = VERIFY_POINTS[address-VERIFY_POINTS_PC];
    else if (address < RSA_PUB_PC) word = MODEXP[address-MODEXP_PC];
    else if (address < EXP_BODY_PC) word = RSA_PUB[address-RSA_PUB_PC];
    else if (address < WINDOW_POWER_PC) word = EXP_BODY[address-EXP_BODY_PC];
    else if (address < X25519_PC) word = WINDOW_POWER[address-WINDOW_POWER_PC];
    else if (address < X25519_SLOT_PC) word = X25519_HEAD[address-X25519_PC];
    else if (address < X25519_BUFFER_PC) word = X25519_SLOT[address-X25519_SLOT_PC];
    else if (address < X25519_BODY_PC) word = X25519_BUFFER[address-X25519_BUFFER_PC];
    else if (address < REFUSE_PC) word = X25519_BODY[address-X25519_BODY_PC];
    else if (address < SIGN_HALF_PC) word = REFUSE[0];
    else if (address < SIGN_WHOLE_PC) word = SIGN_HALF[address-SIGN_HALF_PC];
    else if (address < SIGN_KEYS_PC) word = SIGN_WHOLE[address-SIGN_WHOLE_PC];
    else if (address < SIGN_POWER_PC) word = SIGN_KEYS[address-SIGN_KEYS_PC];
    else if (address < SIGN_END_PC) word = SIGN_POWER[address-SIGN_POWER_PC];
    else if (address < SETUP_CRT_TAIL_PC) word = SETUP_CRT_HEAD[address-SETUP_CRT_PC];
    else if (address < SETUP_CRT_WHOLE_PC) word = SETUP_CRT_TAIL[address-SETUP_CRT_TAIL_PC];
    else if (address < SETUP_CRT_P_TAIL_PC)
      word = crt_pass(SETUP_CRT_HEAD[address-SETUP_CRT_WHOLE_PC], 1'b0, PC_W'(SETUP_CRT_P_TAIL_PC));
    else if (address + 1 < SETUP_CRT_Q_PC)
      word = crt_pass(
          SETUP_CRT_TAIL[address-SETUP_CRT_P_TAIL_PC], 1'b0, PC_W'(SETUP_CRT_P_TAIL_PC)
      );
    else if (address < SETUP_CRT_Q_PC) word = zero(V_ZERO);
    else if (address < SETUP_CRT_Q_TAIL_PC)
      word = crt_pass(SETUP_CRT_HEAD[address-SETUP_CRT_Q_PC], 1'b1, PC_W'(SETUP_CRT_Q_TAIL_PC));
    else if (address < SETUP_CRT_END_PC)
      word = crt_pass(
          SETUP_CRT_TAIL[address-SETUP_CRT_Q_TAIL_PC], 1'b1, PC_W'(SETUP_CRT_Q_TAIL_PC)
      );
    else word = REFUSE[0];
    return word;
  endfunction

  // Bank variables of each program family, from the highest variable that its ROM tables name. A
  // ladder variable also names its renamed copy, and a table read names the 32 entries from its
  // base.
  typedef enum logic [2:0] {
    PF_SETUP     = 3'd0,
    PF_SETUP_CRT = 3'd1,
    PF_CURVE     = 3'd2,
    PF_EXP       = 3'd3,
    PF_X25519    = 3'd4,
    PF_SIGN      = 3'd5,
    PF_REFUSE    = 3'd6
  } program_family_e;

  localparam int unsigned NUM_FAMILIES = 7;
  localparam int unsigned TABLE_ENTRIES = 32;

  function automatic int unsigned var_end(logic [VAR_W-1:0] index, logic renamed);
    int unsigned count;
    count = int'(index) + 1;
    if (index == V_NONE) count = 0;
    else if (renamed && index[VAR_W-1:4] == 3'b001)
      count = int'({index[VAR_W-1:4], 1'b1, index[2:0]}) + 1;
    return count;
  endfunction

  function automatic int unsigned vars_in(int unsigned first, int unsigned limit);
    // only the kind and the variable fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    instr_t      word;
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned count;
    int unsigned uses  [3];
    count = int'(VAR_FIRST_FREE);
    for (int unsigned pc = first; pc < limit; pc++) begin
      word = fetch(PC_W'(pc));
      uses = '{0, 0, 0};
      case (word.kind)
        IK_MAC: begin
          uses[0] = var_end(word.dst, word.pingpong);
          uses[1] = var_end(word.src_a, word.pingpong);
          uses[2] = var_end(word.src_b, word.pingpong);
          if (mac_opcode_e'(word.sub) == MO_TSEL) uses[1] = int'(word.src_a) + TABLE_ENTRIES;
        end
        IK_LD:   uses[0] = word.to_bits ? 0 : var_end(word.dst, 1'b0);
        IK_KEY: begin
          uses[0] = var_end(word.dst, 1'b0);
          uses[1] = var_end(word.src_a, 1'b0);
        end
        IK_REV:  uses[1] = var_end(word.src_a, 1'b0);
        default: ;
      endcase
      for (int item = 0; item < 3; item++) if (uses[item] > count) count = uses[item];
    end
    return count;
  endfunction

  function automatic int unsigned larger(int unsigned first, int unsigned second);
    int unsigned count;
    count = (first > second) ? first : second;
    return count;
  endfunction

  function automatic int unsigned family_vars(program_family_e family);
    int unsigned count;
    case (family)
      PF_SETUP: count = vars_in(SETUP_PC, ECDH_PC);
      PF_SETUP_CRT:
      count = larger(vars_in(SETUP_SUBS_PC, ECDH_PC), vars_in(SETUP_CRT_PC, SETUP_CRT_END_PC));
      PF_CURVE: count = vars_in(ECDH_PC, MODEXP_PC);
      PF_EXP: count = vars_in(MODEXP_PC, X25519_PC);
      PF_X25519: count = vars_in(X25519_PC, REFUSE_PC);
      PF_SIGN:
      count = larger(
          larger(
              vars_in(MODEXP_PC, X25519_PC), vars_in(SIGN_HALF_PC, SETUP_CRT_END_PC)
          ),
          vars_in(
              SETUP_SUBS_PC, ECDH_PC)
      );
      default: count = int'(VAR_FIRST_FREE);
    endcase
    return count;
  endfunction

  localparam int unsigned FAMILY_VARS[NUM_FAMILIES] = '{
      family_vars(PF_SETUP),
      family_vars(PF_SETUP_CRT),
      family_vars(PF_CURVE),
      family_vars(PF_EXP),
      family_vars(PF_X25519),
      family_vars(PF_SIGN),
      family_vars(PF_REFUSE)
  };

  // the family follows from the entry of the job's program
  function automatic program_family_e program_family(op_e op, cls_e cls, key_type_e key_type,
                                                     bit has_4096, bit has_x25519);
    logic [PC_W-1:0] entry;
    program_family_e family;
    entry = job_entry_pc(op, cls, key_type, has_4096, has_x25519);
    if (entry < PC_W'(ECDH_PC)) family = PF_SETUP;
    else if (entry < PC_W'(MODEXP_PC)) family = PF_CURVE;
    else if (entry < PC_W'(X25519_PC)) family = PF_EXP;
    else if (entry < PC_W'(REFUSE_PC)) family = PF_X25519;
    else if (entry < PC_W'(SIGN_HALF_PC)) family = PF_REFUSE;
    else if (entry < PC_W'(SIGN_END_PC)) family = PF_SIGN;
    else family = PF_SETUP_CRT;
    return family;
  endfunction

  // bank words per lane of a job, its variables times the slots of its class
  function automatic int unsigned job_bank_words(op_e op, cls_e cls, key_type_e key_type,
                                                 bit has_4096, bit has_x25519);
    int unsigned count;
    count = FAMILY_VARS[program_family(op, cls, key_type, has_4096, has_x25519)] * cls_slots(cls);
    return count;
  endfunction

  // Saved context of a parked job: four words of registers, then the bit buffer with two entries
  // a word. The widths of the buffer fields follow wdw_seq_bits.
  localparam int unsigned BUFFER_ENTRIES = 64;
  localparam int unsigned BUFFER_ADDR_W = 6;
  localparam int unsigned CTX_HEAD_WORDS = 4;
  localparam int unsigned CTX_WORDS = CTX_HEAD_WORDS + BUFFER_ENTRIES / 2;
  localparam int unsigned CTX_INDEX_W = 6;

  typedef struct packed {
    logic    ended;
    status_e end_status;
    logic    failed;
    status_e fail_status;
    logic    last;
    logic    final_mark;
    logic    sig_check;
    logic    flag;
    logic    pair_open;
  } ctx_status_t;

  typedef struct packed {
    logic [PC_W-1:0]                    pc;
    logic [LOOP_DEPTH_W-1:0]            loop_sp;
    logic [LOOP_DEPTH-1:0][PC_W-1:0]    loop_start;
    logic [LOOP_DEPTH-1:0][COUNT_W-1:0] loop_count;
    logic [CALL_DEPTH_W-1:0]            call_sp;
    logic [CALL_DEPTH-1:0][PC_W-1:0]    call_return;
  } ctx_program_t;

  typedef struct packed {
    logic [4:0]         bitreg;
    logic               prev_bit;
    logic               bit_public;
    logic [COUNT_W-1:0] bit_step;
    logic [COUNT_W-1:0] windows;
    logic [COUNT_W-1:0] skip;
    logic [2:0]         first;
    logic [COUNT_W-1:0] const_pos;
  } ctx_bitreg_t;

  // registers of wdw_seq_ctx
  typedef struct packed {
    job_t               job;
    ctx_status_t        status;
    ctx_program_t flow;
    ctx_bitreg_t        bitreg;
  } ctx_regs_t;

  // pointers of wdw_seq_bits
  typedef struct packed {
    logic [BUFFER_ADDR_W+1:0] wr_words;
    logic [BUFFER_ADDR_W:0]   ram_words;
    logic                     half;
    logic [WORD_W-1:0]        hold;
    logic [BUFFER_ADDR_W+6:0] rd_pos;
  } bits_regs_t;

  // macro-instruction parked in the core for the bank
  typedef struct packed {
    logic    valid;
    mac_op_t op;
  } ctx_parked_t;

  typedef struct packed {
    logic [24:0]          reserved;
    ctx_status_t          status;
    logic                 sys;
    logic [15:0]          exp_bits;
    logic [GRANULE_W-1:0] key_handle;
    logic [7:0]           flags;
    logic [RID_W-1:0]     rid;
    logic [TENANT_W-1:0]  tenant;
    logic [QUEUE_W-1:0]   job_queue;
    op_e                  op;
    cls_e                 cls;
    logic [NUM_SEGS-1:0]  seg_mask;
    logic [GEN_W-1:0]     gen;
    logic [SLOT_W-1:0]    slot;
  } ctx_word_job_t;

  typedef struct packed {
    logic [ADDR_W-1:0] out_addr;
    logic [ADDR_W-1:0] in_addr;
  } ctx_word_addr_t;

  typedef struct packed {
    logic [4:0] reserved;
    ctx_parked_t parked;
    ctx_program_t flow;
  } ctx_word_program_t;

  typedef struct packed {
    logic [4:0]  reserved;
    bits_regs_t  buffer;
    ctx_bitreg_t bitreg;
  } ctx_word_bits_t;

endpackage
