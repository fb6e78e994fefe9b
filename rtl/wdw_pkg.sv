package wdw_pkg;

  import wdw_primes_pkg::*;

  // engine geometry
  localparam int unsigned NUM_QUEUES = 64;
  localparam int unsigned QUEUE_W = 6;
  localparam int unsigned NUM_SEGS = 4;
  localparam int unsigned SEG_W = 2;
  localparam int unsigned LANES_PER_SEG = 16;
  localparam int unsigned LANE_W = 4;
  localparam int unsigned NUM_LANES = 64;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned NUM_SLOTS = NUM_SEGS * NUM_BANKS;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned TENANT_W = 8;
  localparam int unsigned RID_W = 16;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned BANK_WORDS = 256;
  localparam int unsigned BANK_ADDR_W = 8;
  localparam int unsigned CONST_WORDS = 2048;
  localparam int unsigned CONST_ADDR_W = 11;
  localparam int unsigned VAR_W = 7;
  localparam int unsigned MAX_CHANNELS = 129;

  // host memory transfers
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned DATA_W = 128;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned DMA_LEN_W = 16;
  localparam int unsigned DMA_TAG_W = 8;

  // key store
  localparam int unsigned NUM_GRANULES = 96;
  localparam int unsigned GRANULE_W = 7;
  localparam int unsigned GRANULE_WORDS = 128;
  localparam int unsigned KEY_WORDS = NUM_GRANULES * GRANULE_WORDS;
  localparam int unsigned KEY_ADDR_W = 14;
  localparam int unsigned FIRST_SYS_GRANULE = 89;
  localparam logic [TENANT_W-1:0] SYSTEM_TAG = 8'hff;

  // basis extension offsets, in units of 2^-TRUNC_BITS
  localparam int unsigned TRUNC_BITS = 10;
  localparam int unsigned ALPHA_SUM_W = 18;
  localparam int unsigned ALPHA_W = 8;
  localparam logic [ALPHA_SUM_W-1:0] OFFSET_B1_TO_B2 = 18'd1024;
  localparam logic [ALPHA_SUM_W-1:0] OFFSET_B2_TO_B1 = 18'd512;

  // register file identity
  localparam logic [31:0] ENGINE_ID = 32'h5744_504b;
  localparam logic [31:0] ENGINE_VERSION = 32'h0001_0000;
  localparam logic [31:0] DEFAULT_SLICE = 32'd4096;
  localparam logic [31:0] MIN_SLICE = 32'd256;
  localparam logic [31:0] DEFAULT_QUANTUM = 32'd65536;
  localparam int unsigned SLICE_W = 32;
  localparam int unsigned DEFICIT_W = 40;

  // boot table
  localparam int unsigned BOOT_WORDS = 70012;
  localparam int unsigned BOOT_BYTES = BOOT_WORDS * 4;
  localparam int unsigned CHANNEL_CONSTS = 5;

  // size classes
  typedef enum logic [2:0] {
    CLS_256  = 3'd0,
    CLS_384  = 3'd1,
    CLS_1024 = 3'd2,
    CLS_1536 = 3'd3,
    CLS_2048 = 3'd4,
    CLS_3072 = 3'd5,
    CLS_4096 = 3'd6,
    CLS_NONE = 3'd7
  } cls_e;

  localparam int unsigned NUM_CLASSES = 7;

  // host operation codes, as in the descriptor
  localparam logic [7:0] OPC_MODEXP = 8'h01;
  localparam logic [7:0] OPC_RSA_PUB = 8'h02;
  localparam logic [7:0] OPC_RSA_SIGN = 8'h03;
  localparam logic [7:0] OPC_ECDSA_SIGN = 8'h10;
  localparam logic [7:0] OPC_ECDSA_VERIFY = 8'h11;
  localparam logic [7:0] OPC_ECDH = 8'h12;
  localparam logic [7:0] OPC_X25519 = 8'h20;
  localparam logic [7:0] OPC_KEY_SETUP = 8'h30;
  localparam logic [7:0] OPC_KEY_DELETE = 8'h31;

  // internal operations
  typedef enum logic [3:0] {
    OP_NONE         = 4'd0,
    OP_MODEXP       = 4'd1,
    OP_RSA_PUB      = 4'd2,
    OP_RSA_SIGN     = 4'd3,
    OP_ECDSA_SIGN   = 4'd4,
    OP_ECDSA_VERIFY = 4'd5,
    OP_ECDH         = 4'd6,
    OP_X25519       = 4'd7,
    OP_KEY_SETUP    = 4'd8,
    OP_KEY_DELETE   = 4'd9,
    OP_SYS_SETUP    = 4'd10
  } op_e;

  typedef enum logic [7:0] {
    ST_OK            = 8'd0,
    ST_MALFORMED     = 8'd1,
    ST_UNSUPPORTED   = 8'd2,
    ST_NOT_READY     = 8'd3,
    ST_KEY_OWNER     = 8'd4,
    ST_KEY_INVALID   = 8'd5,
    ST_RANGE         = 8'd6,
    ST_POINT_INVALID = 8'd7,
    ST_SIG_INVALID   = 8'd8,
    ST_RESULT_ZERO   = 8'd9,
    ST_DMA_READ      = 8'd10,
    ST_DMA_WRITE     = 8'd11,
    ST_ABORTED       = 8'd12,
    ST_CONTEXT_INVALID = 8'd13
  } status_e;

  typedef enum logic [3:0] {
    KT_NONE        = 4'd0,
    KT_MOD         = 4'd1,
    KT_RSA_PUB     = 4'd2,
    KT_RSA_CRT     = 4'd3,
    KT_EC_PRIV     = 4'd4,
    KT_X25519_PRIV = 4'd5
  } key_type_e;

  // binary key components held in the key store
  typedef enum logic [2:0] {
    KC_N    = 3'd0,
    KC_E    = 3'd1,
    KC_P    = 3'd2,
    KC_Q    = 3'd3,
    KC_DP   = 3'd4,
    KC_DQ   = 3'd5,
    KC_QINV = 3'd6,
    KC_D    = 3'd7
  } key_comp_e;

  // residue vectors held in the key store, per modulus (the CRT half selects p or q)
  typedef enum logic [2:0] {
    KV_N       = 3'd0,
    KV_MMK     = 3'd1,
    KV_R2      = 3'd2,
    KV_R3      = 3'd3,
    KV_QINV    = 3'd4,
    KV_BLIND_A = 3'd5,
    KV_BLIND_B = 3'd6,
    KV_CURVE_B = 3'd7
  } key_vec_e;

  // reserved bank variables of every job
  localparam logic [VAR_W-1:0] VAR_N = 7'd0;
  localparam logic [VAR_W-1:0] VAR_MMK = 7'd1;
  localparam logic [VAR_W-1:0] VAR_R2 = 7'd2;
  localparam logic [VAR_W-1:0] VAR_R3 = 7'd3;
  localparam logic [VAR_W-1:0] VAR_FIRST_FREE = 7'd4;

  // descriptor, little-endian as seen in a 512-bit beat pair
  typedef struct packed {
    logic [191:0] reserved_hi;
    logic [63:0]  cookie;
    logic [31:0]  out_len;
    logic [31:0]  in_len;
    logic [63:0]  out_addr;
    logic [63:0]  in_addr;
    logic [15:0]  exp_bits;
    logic [15:0]  key_handle;
    logic [7:0]   reserved_3;
    logic [7:0]   flags;
    logic [7:0]   cls;
    logic [7:0]   opcode;
  } desc_t;

  localparam int unsigned FLAG_KEY_IN_BUFFER = 0;

  // completion record, little-endian
  typedef struct packed {
    logic [23:0] reserved;
    logic [7:0]  phase;
    logic [15:0] index;
    logic [7:0]  queue;
    logic [7:0]  status;
    logic [63:0] cookie;
  } cpl_rec_t;

  // per-queue configuration from the register file
  typedef struct packed {
    logic [ADDR_W-1:0]   ring_base;
    logic [3:0]          ring_size;
    logic [15:0]         tail;
    logic [ADDR_W-1:0]   cpl_base;
    logic [3:0]          cpl_size;
    logic [15:0]         cpl_head;
    logic [7:0]          weight;
    logic [4:0]          quota;
    logic [TENANT_W-1:0] tenant;
    logic [RID_W-1:0]    rid;
    logic                enable;
    logic                irq_en;
  } queue_cfg_t;

  // per-queue state reported to the register file
  typedef struct packed {
    logic [15:0] head;
    logic [15:0] cpl_tail;
    logic        cpl_write_fail;
    logic        fetch_fail;
    logic        busy;
  } queue_state_t;

  // global configuration from the register file
  typedef struct packed {
    logic                enable;
    logic [ADDR_W-1:0]   boot_base;
    logic [31:0]         boot_len;
    logic [RID_W-1:0]    sys_rid;
    logic [SLICE_W-1:0]  slice;
    logic [31:0]         quantum;
  } global_cfg_t;

  // boot-table parameters as captured by the BOOT_CTRL.START write
  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic [31:0]       len;
    logic [RID_W-1:0]  rid;
  } boot_cfg_t;

  typedef struct packed {
    logic param_error;
    logic busy;
    logic done;
    logic dma_error;
    logic len_error;
  } boot_status_t;

  // dma clients
  typedef enum logic [1:0] {
    RD_DESC    = 2'd0,
    RD_OPERAND = 2'd1,
    RD_KEY     = 2'd2,
    RD_BOOT    = 2'd3
  } rd_client_e;

  localparam int unsigned NUM_RD = 4;

  typedef enum logic [0:0] {
    WR_CPL    = 1'd0,
    WR_RESULT = 1'd1
  } wr_client_e;

  localparam int unsigned NUM_WR = 2;

  // job tag {1, slot, gen}; queue tag {0, queue} for descriptors and completions
  typedef struct packed {
    logic              is_job;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
  } job_tag_t;

  typedef struct packed {
    logic [ADDR_W-1:0]    addr;
    logic [DMA_LEN_W-1:0] nbytes;
    logic [RID_W-1:0]     rid;
    job_tag_t             tag;
  } dma_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
    logic              err;
    job_tag_t          tag;
  } dma_rdata_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
  } dma_wdata_t;

  typedef struct packed {
    logic     err;
    job_tag_t tag;
  } dma_wrsp_t;

  // spill and restore transfers, in beats up to the largest record, always under SYS_RID
  localparam int unsigned DMA_BEATS_W = 13;

  typedef struct packed {
    logic [ADDR_W-1:0]      addr;
    logic [DMA_BEATS_W-1:0] beats;
  } dma_spill_req_t;

  // err is set from the first failed beat of a restore to its last
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
    logic              err;
  } dma_restore_t;

  // a request of any client as wdw_dma splits it into bursts
  typedef struct packed {
    logic [ADDR_W-1:0]      addr;
    logic [DMA_BEATS_W-1:0] beats;
    logic [RID_W-1:0]       rid;
    job_tag_t               tag;
  } dma_burst_req_t;

  // error report to the scheduler, one per failed request
  typedef struct packed {
    logic     write;
    job_tag_t tag;
  } dma_err_t;

  // segment transfer bus
  typedef enum logic [1:0] {
    XF_WRITE  = 2'd0,
    XF_READ   = 2'd1,
    XF_ZERO   = 2'd2,
    XF_CWRITE = 2'd3
  } xfer_op_e;

  typedef enum logic [1:0] {
    XS_FWD  = 2'd0,
    XS_KEYS = 2'd1,
    XS_REV  = 2'd2,
    XS_SEQ  = 2'd3
  } xfer_src_e;

  // XF_ZERO clears addr in every lane of the segment; XF_CWRITE writes the constant slice of
  // lane `lane` in every segment of seg_mask
  typedef struct packed {
    xfer_op_e              op;
    logic [SEG_W-1:0]      seg;
    logic [NUM_SEGS-1:0]   seg_mask;
    logic                  bank;
    logic [LANE_W-1:0]     lane;
    logic [CONST_ADDR_W-1:0] addr;
    logic [1:0]            half_en;
    logic [63:0]           data;
    xfer_src_e             src;
  } xfer_req_t;

  typedef struct packed {
    logic [63:0] data;
    xfer_src_e   src;
  } xfer_rsp_t;

  // ring configuration: segment pairs joined into 32-lane rings, or all four into one
  typedef struct packed {
    logic join_all;
    logic join_high;
    logic join_low;
  } ring_cfg_t;

  // job context handed to a sequencer at admission
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [GEN_W-1:0]      gen;
    logic [NUM_SEGS-1:0]   seg_mask;
    cls_e                  cls;
    op_e                   op;
    logic [QUEUE_W-1:0]    queue;
    logic [TENANT_W-1:0]   tenant;
    logic [RID_W-1:0]      rid;
    logic [7:0]            flags;
    logic [GRANULE_W-1:0]  key_handle;
    logic [15:0]           exp_bits;
    logic [ADDR_W-1:0]     in_addr;
    logic [ADDR_W-1:0]     out_addr;
    logic                  sys;
  } job_t;

  // completion request to the fetch unit
  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [15:0]        index;
    logic [63:0]        cookie;
    status_e            status;
  } cpl_req_t;

  // per-queue head summary for admission
  typedef struct packed {
    op_e                  op;
    cls_e                 cls;
    key_type_e            key_type;
    logic                 key_in_buffer;
    logic [GRANULE_W-1:0] key_handle;
  } head_info_t;

  // key checks and use counts
  typedef struct packed {
    op_e                  op;
    cls_e                 cls;
    key_type_e            key_type;
    logic                 key_in_buffer;
    logic [GRANULE_W-1:0] handle;
    logic [TENANT_W-1:0]  tenant;
  } key_chk_req_t;

  typedef enum logic [1:0] {
    KCHK_OK      = 2'd0,
    KCHK_OWNER   = 2'd1,
    KCHK_INVALID = 2'd2,
    KCHK_WAIT    = 2'd3
  } key_chk_e;

  typedef struct packed {
    logic                 acquire;
    logic                 lock;
    logic [GRANULE_W-1:0] handle;
  } key_use_t;

  typedef enum logic [1:0] {
    KCMD_SETUP_BEGIN = 2'd0,
    KCMD_SETUP_END   = 2'd1,
    KCMD_DELETE      = 2'd2
  } key_cmd_e;

  // key-store management from the scheduler (delete, setup bracket)
  typedef struct packed {
    key_cmd_e             cmd;
    logic                 ok;
    key_type_e            key_type;
    cls_e                 cls;
    logic [GRANULE_W-1:0] handle;
    logic [TENANT_W-1:0]  tenant;
    logic [SLOT_W-1:0]    slot;
    logic [GEN_W-1:0]     gen;
    logic [RID_W-1:0]     rid;
    logic [ADDR_W-1:0]    blob_addr;
  } key_cmd_t;

  // macro-instructions issued by a sequencer to its multiplication engine
  typedef enum logic [3:0] {
    MO_MM    = 4'd0,
    MO_ADD   = 4'd1,
    MO_SUB   = 4'd2,
    MO_MULC  = 4'd3,
    MO_CSWAP = 4'd4,
    MO_CSEL  = 4'd5,
    MO_MOV   = 4'd6,
    MO_ZERO  = 4'd7,
    MO_CHINV = 4'd8,
    MO_TSEL  = 4'd9,
    MO_LDC   = 4'd10,
    MO_PMUL  = 4'd11,
    MO_NOP   = 4'd15
  } mac_opcode_e;

  // MO_MM dst = MM(a, b); MO_ADD/SUB dst = a +/- b (SUB adds imm * N);
  // MO_MULC dst = a * imm; MO_CSWAP swaps a and b when bit; MO_CSEL dst = bit ? b : a;
  // MO_MOV dst = a, imm[1:0] selects the halves written (1 B1, 2 B2, 0 or 3 both);
  // MO_TSEL dst = table[a + imm] with imm secret; MO_CHINV dst = a^-1 per channel;
  // MO_LDC dst = channel constants {imm[15:8] in B2, imm[7:0] in B1} from the constant slice;
  // MO_PMUL dst = a * b per channel in both bases, without reduction mod N
  typedef struct packed {
    mac_opcode_e      op;
    logic [VAR_W-1:0] dst;
    logic [VAR_W-1:0] src_a;
    logic [VAR_W-1:0] src_b;
    logic [15:0]      imm;
    logic             bit_value;
  } mac_op_t;

  // operand loads into a bank through the forward converter
  typedef enum logic [1:0] {
    LS_INPUT   = 2'd0,
    LS_ENTROPY = 2'd1,
    LS_REV     = 2'd2
  } ld_src_e;

  typedef enum logic [1:0] {
    CHK_NONE    = 2'd0,
    CHK_BELOW   = 2'd1,
    CHK_SCALAR  = 2'd2,
    CHK_RESIDUE = 2'd3
  } chk_e;

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [GEN_W-1:0]      gen;
    cls_e                  cls;
    logic [NUM_SEGS-1:0]   seg_mask;
    logic [VAR_W-1:0]      dst;
    ld_src_e               src;
    logic                  little_endian;
    logic [ADDR_W-1:0]     addr;
    logic [DMA_LEN_W-1:0]  nbytes;
    logic [RID_W-1:0]      rid;
    chk_e                  check;
    logic [GRANULE_W-1:0]  check_key;
    key_comp_e             check_comp;
    logic                  to_bits;
  } ld_req_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [VAR_W-1:0]  dst;
    logic              range_fail;
  } ld_done_t;

  // reverse-converter requests
  typedef enum logic [3:0] {
    RV_STORE     = 4'd0,
    RV_TO_FWD    = 4'd1,
    RV_ZERO_TEST = 4'd2,
    RV_COMPARE   = 4'd3,
    RV_M1_MOD_N  = 4'd4,
    RV_KEY_TO_FWD = 4'd5,
    RV_MOD_N     = 4'd6,
    RV_BLIND     = 4'd7,
    RV_GARNER    = 4'd8,
    RV_BITS      = 4'd9,
    RV_PEER_TO_FWD = 4'd10
  } rev_op_e;

  typedef struct packed {
    rev_op_e              op;
    logic [SLOT_W-1:0]    slot;
    logic [GEN_W-1:0]     gen;
    cls_e                 cls;
    logic [NUM_SEGS-1:0]  seg_mask;
    logic [VAR_W-1:0]     src;
    logic [ADDR_W-1:0]    addr;
    logic [RID_W-1:0]     rid;
    logic                 little_endian;
    logic [GRANULE_W-1:0] key;
    key_comp_e            comp;
  } rev_req_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              flag;
    status_e           status;
  } rev_done_t;

  // binary words from the reverse converter to the forward converter
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [WORD_W-1:0] data;
    logic              last;
  } rev_word_t;

  // operand words copied from the forward converter to the reverse converter
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [DATA_W-1:0] data;
    logic              first;
    logic              last;
    chk_e              check;
    cls_e              cls;
    logic [GRANULE_W-1:0] key;
    key_comp_e         comp;
    logic              to_bits;
    logic              little_endian;
  } fwd_word_t;

  // key-store requests from a sequencer
  typedef enum logic [1:0] {
    KR_LOAD  = 2'd0,
    KR_STORE = 2'd1,
    KR_BITS  = 2'd2
  } key_req_op_e;

  typedef struct packed {
    key_req_op_e          op;
    logic [SLOT_W-1:0]    slot;
    logic [GEN_W-1:0]     gen;
    cls_e                 cls;
    logic [NUM_SEGS-1:0]  seg_mask;
    logic [GRANULE_W-1:0] handle;
    logic                 half;
    key_vec_e             vec;
    key_comp_e            comp;
    logic [VAR_W-1:0]     var_index;
  } key_req_t;

  // exponent and scalar words into a sequencer bit buffer, most significant word first
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [WORD_W-1:0] data;
    logic              last;
  } bit_word_t;

  // binary key-store read port of the reverse converter
  typedef struct packed {
    logic [GRANULE_W-1:0] handle;
    key_comp_e            comp;
    logic [6:0]           word;
  } key_rd_req_t;

  // class table
  function automatic int unsigned cls_channels(cls_e cls);
    case (cls)
      CLS_256:  return 9;
      CLS_384:  return 13;
      CLS_1024: return 33;
      CLS_1536: return 49;
      CLS_2048: return 65;
      CLS_3072: return 97;
      CLS_4096: return 129;
      default:  return 0;
    endcase
  endfunction

  function automatic int unsigned cls_segs(cls_e cls);
    case (cls)
      CLS_256, CLS_384:   return 1;
      CLS_1024, CLS_1536: return 2;
      default:            return 4;
    endcase
  endfunction

  function automatic int unsigned cls_lanes(cls_e cls);
    return cls_segs(cls) * LANES_PER_SEG;
  endfunction

  function automatic int unsigned cls_slots(cls_e cls);
    case (cls)
      CLS_256, CLS_384: return 1;
      CLS_4096:         return 3;
      default:          return 2;
    endcase
  endfunction

  function automatic int unsigned cls_bytes(cls_e cls);
    case (cls)
      CLS_256:  return 32;
      CLS_384:  return 48;
      CLS_1024: return 128;
      CLS_1536: return 192;
      CLS_2048: return 256;
      CLS_3072: return 384;
      CLS_4096: return 512;
      default:  return 0;
    endcase
  endfunction

  // constant slice: per class, per slot, the matrix-A row, the matrix-B row and the five channel
  // constants of the lane's channel at that slot
  function automatic int unsigned cslice_region(cls_e cls);
    return 2 * cls_channels(cls) + CHANNEL_CONSTS;
  endfunction

  function automatic int unsigned cslice_base(cls_e cls, int unsigned slot);
    int unsigned base;
    base = 0;
    for (int c = 0; c < int'(cls); c++) begin
      base += cls_slots(cls_e'(c)) * cslice_region(cls_e'(c));
    end
    return base + slot * cslice_region(cls);
  endfunction

  function automatic int unsigned cslice_need(bit has_4096);
    return cslice_base(has_4096 ? CLS_NONE : CLS_4096, 0);
  endfunction

  // boot-table word offset of each class section
  function automatic int unsigned boot_class_base(cls_e cls);
    int unsigned base;
    int unsigned h;
    base = 0;
    for (int c = 0; c < int'(cls); c++) begin
      h = cls_channels(cls_e'(c));
      base += 2 * h * h + CHANNEL_CONSTS * h + 1;
    end
    return base;
  endfunction

  // prime offsets c of channel e in each basis
  function automatic logic [OFFSET_W-1:0] b1_offset(int unsigned channel);
    return PRIME_OFFSET[2*channel];
  endfunction

  function automatic logic [OFFSET_W-1:0] b2_offset(int unsigned channel);
    return PRIME_OFFSET[2*channel+1];
  endfunction

  function automatic op_e decode_opcode(logic [7:0] opcode);
    case (opcode)
      OPC_MODEXP:       return OP_MODEXP;
      OPC_RSA_PUB:      return OP_RSA_PUB;
      OPC_RSA_SIGN:     return OP_RSA_SIGN;
      OPC_ECDSA_SIGN:   return OP_ECDSA_SIGN;
      OPC_ECDSA_VERIFY: return OP_ECDSA_VERIFY;
      OPC_ECDH:         return OP_ECDH;
      OPC_X25519:       return OP_X25519;
      OPC_KEY_SETUP:    return OP_KEY_SETUP;
      OPC_KEY_DELETE:   return OP_KEY_DELETE;
      default:          return OP_NONE;
    endcase
  endfunction

  // segments a job of this operation and class holds
  function automatic int unsigned job_segs(op_e op, cls_e cls);
    if (op == OP_RSA_SIGN) return 4;
    return cls_segs(cls);
  endfunction


  // context spill (interface specification, section Context spill)
  localparam int unsigned SPILL_RECORDS = 8;
  localparam int unsigned SPILL_RECORD_W = 3;
  localparam int unsigned SPILL_STRIDE_W = 17;
  localparam int unsigned JOB_ENTRIES = 16;
  localparam int unsigned JOB_W = 4;

  // SPILL_BASE, SPILL_CTRL and SYS_RID as wdw_csr holds them; base bits 16:0 are zero
  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic              enable;
    logic [3:0]        hold;
    logic [3:0]        records;
    logic [RID_W-1:0]  sys_rid;
  } spill_cfg_t;

  typedef struct packed {
    logic                     key_ready;
    logic                     write_error;
    logic                     integrity;
    logic [SPILL_RECORDS-1:0] in_use;
  } spill_status_t;

  // one count of Q_SPILLS, Q_RESTORES or Q_RESTORE_FAILS, at most one a cycle
  typedef enum logic [1:0] {
    SPE_SPILL        = 2'd0,
    SPE_RESTORE      = 2'd1,
    SPE_RESTORE_FAIL = 2'd2
  } spill_event_e;

  typedef struct packed {
    spill_event_e       kind;
    logic [QUEUE_W-1:0] queue;
  } spill_event_t;

  // one section of a record: the sequencer slot of a context and the segments of its banks
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [NUM_SEGS-1:0] seg_mask;
  } spill_sec_t;

  // what the record's identity block and layout are formed from; flags is descriptor byte 2
  typedef struct packed {
    logic [QUEUE_W-1:0]  queue;
    logic [TENANT_W-1:0] tenant;
    cls_e                cls;
    op_e                 op;
    key_type_e           key_type;
    logic [7:0]          flags;
  } spill_ident_t;

  // spill of a job whose contexts are parked; sec[1] is used when split is set (the q half)
  typedef struct packed {
    logic [JOB_W-1:0]          job;
    logic [SPILL_RECORD_W-1:0] record;
    logic                      split;
    spill_sec_t [1:0]          sec;
    spill_ident_t              ident;
  } spill_req_t;

  // restore of a held record into free slots of the job's shape, with their new generations
  typedef struct packed {
    logic [JOB_W-1:0]          job;
    logic [SPILL_RECORD_W-1:0] record;
    spill_sec_t [1:0]          sec;
    logic [1:0][GEN_W-1:0]     gen;
  } restore_req_t;

  typedef struct packed {
    logic [JOB_W-1:0]          job;
    logic [SPILL_RECORD_W-1:0] record;
    logic                      ok;
  } spill_done_t;

  // status is ST_OK, ST_DMA_READ or ST_CONTEXT_INVALID
  typedef struct packed {
    logic [JOB_W-1:0]          job;
    logic [SPILL_RECORD_W-1:0] record;
    status_e                   status;
  } restore_done_t;

endpackage
