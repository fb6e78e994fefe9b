package wdw_keys_pkg;

  import wdw_pkg::*;

  localparam int unsigned GRANULE_SHIFT = 7;
  localparam int unsigned KEY_OFFSET_W = 12;
  localparam int unsigned GRAN_COUNT_W = 5;
  localparam int unsigned USE_W = 4;
  localparam int unsigned KRD_DEPTH = 8;
  localparam int unsigned STORE_CREDITS = 4;
  localparam int unsigned CRT_VECTORS = 7;

  // lifecycle of a key
  typedef enum logic [1:0] {
    KS_IDLE = 2'd0,
    KS_PEND = 2'd1,
    KS_BUSY = 2'd2
  } key_state_e;

  // system keys
  localparam logic [GRANULE_W-1:0] SYS_P256_P = 7'd89;
  localparam logic [GRANULE_W-1:0] SYS_P256_N = 7'd90;
  localparam logic [GRANULE_W-1:0] SYS_P384_P = 7'd91;
  localparam logic [GRANULE_W-1:0] SYS_P384_N = 7'd93;
  localparam logic [GRANULE_W-1:0] SYS_25519 = 7'd95;

  function automatic cls_e half_cls(cls_e cls);
    cls_e half;
    case (cls)
      CLS_2048: half = CLS_1024;
      CLS_3072: half = CLS_1536;
      CLS_4096: half = CLS_2048;
      default:  half = CLS_NONE;
    endcase
    return half;
  endfunction

  function automatic int unsigned cls_words(cls_e cls);
    return cls_bytes(cls) / 4;
  endfunction

  function automatic int unsigned key_granules(key_type_e key_type, cls_e cls);
    int unsigned granules;
    case (key_type)
      KT_MOD, KT_RSA_PUB:
      case (cls)
        CLS_256:  granules = 1;
        CLS_384:  granules = 2;
        CLS_1024: granules = 4;
        CLS_1536: granules = 5;
        CLS_2048: granules = 7;
        CLS_3072: granules = 10;
        CLS_4096: granules = 14;
        default:  granules = 0;
      endcase
      KT_RSA_CRT:
      case (cls)
        CLS_2048: granules = 11;
        CLS_3072: granules = 15;
        CLS_4096: granules = 20;
        default:  granules = 0;
      endcase
      KT_EC_PRIV, KT_X25519_PRIV: granules = 1;
      default: granules = 0;
    endcase
    return granules;
  endfunction

  // words of a binary component
  function automatic int unsigned comp_words(key_type_e key_type, cls_e cls, key_comp_e comp);
    int unsigned words;
    case (key_type)
      KT_MOD: words = (comp == KC_N || comp == KC_E) ? cls_words(cls) : 0;
      KT_RSA_PUB:
      case (comp)
        KC_N: words = cls_words(cls);
        KC_E: words = 2;
        default: words = 0;
      endcase
      KT_RSA_CRT:
      case (comp)
        KC_N: words = cls_words(cls);
        KC_E: words = 2;
        default: words = cls_words(cls) / 2;
      endcase
      KT_EC_PRIV: words = (comp == KC_D) ? cls_words(cls) : 0;
      KT_X25519_PRIV: words = (comp == KC_D) ? 8 : 0;
      default: words = 0;
    endcase
    return words;
  endfunction

  // An RSA_CRT key keeps the Fermat exponents p - 2 and q - 2 after its fourteen vectors, at
  // 7W/2 + 2 + 28c words with the half adding W/2. They are read as component D, with the half
  // selecting p - 2 or q - 2. The offsets are listed per class, because Yosys loses the drivers of
  // the nested class functions when this is called from a case default.
  function automatic int unsigned fermat_base(cls_e cls, logic half);
    int unsigned base;
    case (cls)
      CLS_2048: base = half ? 1182 : 1150;
      CLS_3072: base = half ? 1758 : 1710;
      CLS_4096: base = half ? 2334 : 2270;
      default:  base = 0;
    endcase
    return base;
  endfunction

  // word offset of a binary component inside the key
  function automatic int unsigned comp_base(key_type_e key_type, cls_e cls, key_comp_e comp);
    int unsigned words;
    int unsigned base;
    words = cls_words(cls);
    case (key_type)
      KT_MOD, KT_RSA_PUB: base = (comp == KC_E) ? words : 0;
      KT_RSA_CRT:
      case (comp)
        KC_N: base = 0;
        KC_E: base = words;
        KC_P: base = words + 2;
        KC_Q: base = words + 2 + words / 2;
        KC_DP: base = words + 2 + words;
        KC_DQ: base = words + 2 + 3 * words / 2;
        KC_QINV: base = words + 2 + 2 * words;
        default: base = fermat_base(cls, 1'b0);
      endcase
      default: base = 0;
    endcase
    return base;
  endfunction

  // residue vectors follow the binary components, two words per channel
  function automatic int unsigned vec_base(key_type_e key_type, cls_e cls, logic half,
                                           key_vec_e vec);
    int unsigned words;
    int unsigned index;
    int unsigned base;
    words = cls_words(cls);
    if (key_type == KT_RSA_CRT) begin
      index = (half ? CRT_VECTORS : 0) + int'(vec);
      base  = words + 2 + 5 * words / 2 + index * 2 * cls_channels(half_cls(cls));
    end else begin
      index = (vec == KV_CURVE_B) ? 4 : int'(vec);
      base  = 2 * words + index * 2 * cls_channels(cls);
    end
    return base;
  endfunction

  function automatic key_comp_e field_comp(key_type_e key_type, logic [2:0] field);
    key_comp_e comp;
    if (key_type == KT_EC_PRIV || key_type == KT_X25519_PRIV) begin
      comp = KC_D;
    end else begin
      case (field)
        3'd0: comp = KC_N;
        3'd1: comp = KC_E;
        3'd2: comp = KC_P;
        3'd3: comp = KC_Q;
        3'd4: comp = KC_DP;
        3'd5: comp = KC_DQ;
        default: comp = KC_QINV;
      endcase
    end
    return comp;
  endfunction

  function automatic int unsigned blob_bytes(key_type_e key_type, cls_e cls);
    int unsigned bytes;
    case (key_type)
      KT_MOD, KT_EC_PRIV: bytes = cls_bytes(cls);
      KT_RSA_PUB: bytes = cls_bytes(cls) + 8;
      KT_RSA_CRT: bytes = 7 * cls_bytes(cls) / 2 + 8;
      KT_X25519_PRIV: bytes = 32;
      default: bytes = 0;
    endcase
    return bytes;
  endfunction

  // a modulus of the class has a set bit at or above word (lower bound - 1) / 32
  function automatic int unsigned low_words(cls_e cls);
    int unsigned words;
    case (cls)
      CLS_256:  words = 4;
      CLS_384:  words = 8;
      CLS_1024: words = 12;
      CLS_1536: words = 32;
      CLS_2048: words = 48;
      CLS_3072: words = 64;
      CLS_4096: words = 96;
      default:  words = 0;
    endcase
    return words;
  endfunction

  // generator of the curve-prime system keys, placed after the five residue vectors
  function automatic int unsigned gen_base(cls_e cls, key_comp_e comp);
    return 2 * cls_words(cls) + 10 * cls_channels(cls) + (comp == KC_Q ? cls_words(cls) : 0);
  endfunction

  function automatic logic gen_comp(logic [GRANULE_W-1:0] handle, key_type_e key_type,
                                    key_comp_e comp);
    return (handle == SYS_P256_P || handle == SYS_P384_P) && key_type == KT_MOD &&
        (comp == KC_P || comp == KC_Q);
  endfunction

  // component layout as seen through the read port
  function automatic int unsigned read_words(logic [GRANULE_W-1:0] handle, key_type_e key_type,
                                             cls_e cls, key_comp_e comp);
    return gen_comp(handle, key_type, comp) ? cls_words(cls) : comp_words(key_type, cls, comp);
  endfunction

  function automatic int unsigned read_base(logic [GRANULE_W-1:0] handle, key_type_e key_type,
                                            cls_e cls, key_comp_e comp);
    return gen_comp(handle, key_type, comp) ? gen_base(cls, comp) : comp_base(key_type, cls, comp);
  endfunction

  // system constants: {granule, word offset, value}, least significant word first
  localparam int unsigned SYS_WORDS = 109;
  localparam int unsigned SYS_NIST_WORDS = 100;

  function automatic logic [GRANULE_W+KEY_OFFSET_W+WORD_W-1:0] sys_word(int unsigned index);
    logic [255:0] p256_p;
    logic [255:0] p256_n;
    logic [255:0] p256_b;
    logic [255:0] p256_gx;
    logic [255:0] p256_gy;
    logic [383:0] p384_p;
    logic [383:0] p384_n;
    logic [383:0] p384_b;
    logic [383:0] p384_gx;
    logic [383:0] p384_gy;
    logic [255:0] c25519;
    int unsigned p256_g;
    int unsigned p384_g;
    logic [GRANULE_W+KEY_OFFSET_W+WORD_W-1:0] word;
    p256_p = 256'hffffffff_00000001_00000000_00000000_00000000_ffffffff_ffffffff_ffffffff;
    p256_n = 256'hffffffff_00000000_ffffffff_ffffffff_bce6faad_a7179e84_f3b9cac2_fc632551;
    p256_b = 256'h5ac635d8_aa3a93e7_b3ebbd55_769886bc_651d06b0_cc53b0f6_3bce3c3e_27d2604b;
    p256_gx = 256'h6b17d1f2_e12c4247_f8bce6e5_63a440f2_77037d81_2deb33a0_f4a13945_d898c296;
    p256_gy = 256'h4fe342e2_fe1a7f9b_8ee7eb4a_7c0f9e16_2bce3357_6b315ece_cbb64068_37bf51f5;
    p384_p = {
      128'hffffffff_ffffffff_ffffffff_ffffffff,
      128'hffffffff_ffffffff_ffffffff_fffffffe,
      128'hffffffff_00000000_00000000_ffffffff
    };
    p384_n = {
      128'hffffffff_ffffffff_ffffffff_ffffffff,
      128'hffffffff_ffffffff_c7634d81_f4372ddf,
      128'h581a0db2_48b0a77a_ecec196a_ccc52973
    };
    p384_b = {
      128'hb3312fa7_e23ee7e4_988e056b_e3f82d19,
      128'h181d9c6e_fe814112_0314088f_5013875a,
      128'hc656398d_8a2ed19d_2a85c8ed_d3ec2aef
    };
    p384_gx = {
      128'haa87ca22_be8b0537_8eb1c71e_f320ad74,
      128'h6e1d3b62_8ba79b98_59f741e0_82542a38,
      128'h5502f25d_bf55296c_3a545e38_72760ab7
    };
    p384_gy = {
      128'h3617de4a_96262c6f_5d9e98bf_9292dc29,
      128'hf8f41dbd_289a147c_e9da3113_b5f0b8c0,
      128'h0a60b1ce_1d7e819d_7a431d7c_90ea0e5f
    };
    c25519 = {1'b0, {250{1'b1}}, 5'b01101};
    p256_g = gen_base(CLS_256, KC_P);
    p384_g = gen_base(CLS_384, KC_P);

    // moduli, b and orders
    if (index < 8) word = {SYS_P256_P, KEY_OFFSET_W'(index), p256_p[32*index+:32]};
    else if (index < 16) word = {SYS_P256_P, KEY_OFFSET_W'(index), p256_b[32*(index-8)+:32]};
    else if (index < 24) word = {SYS_P256_N, KEY_OFFSET_W'(index - 16), p256_n[32*(index-16)+:32]};
    else if (index < 36) word = {SYS_P384_P, KEY_OFFSET_W'(index - 24), p384_p[32*(index-24)+:32]};
    else if (index < 48) word = {SYS_P384_P, KEY_OFFSET_W'(index - 24), p384_b[32*(index-36)+:32]};
    else if (index < 60) word = {SYS_P384_N, KEY_OFFSET_W'(index - 48), p384_n[32*(index-48)+:32]};

    // generators
    else if (index < 68)
      word = {SYS_P256_P, KEY_OFFSET_W'(p256_g + index - 60), p256_gx[32*(index-60)+:32]};
    else if (index < 76)
      word = {SYS_P256_P, KEY_OFFSET_W'(p256_g + index - 60), p256_gy[32*(index-68)+:32]};
    else if (index < 88)
      word = {SYS_P384_P, KEY_OFFSET_W'(p384_g + index - 76), p384_gx[32*(index-76)+:32]};
    else if (index < 100)
      word = {SYS_P384_P, KEY_OFFSET_W'(p384_g + index - 76), p384_gy[32*(index-88)+:32]};

    // 2^255 - 19 and a24, left out without X25519
    else if (index < 108)
      word = {SYS_25519, KEY_OFFSET_W'(index - 100), c25519[32*(index-100)+:32]};
    else word = {SYS_25519, KEY_OFFSET_W'(8), 32'd121665};
    return word;
  endfunction

endpackage
