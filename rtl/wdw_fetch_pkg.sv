package wdw_fetch_pkg;

  import wdw_pkg::*;

  // head buffer of one queue
  typedef enum logic [2:0] {
    SLOT_EMPTY   = 3'd0,
    SLOT_FETCH   = 3'd1,
    SLOT_DISCARD = 3'd2,
    SLOT_READY   = 3'd3,
    SLOT_FAILED  = 3'd4,
    SLOT_CPL     = 3'd5
  } slot_e;

  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_BEATS = DESC_BYTES / BEAT_BYTES;
  localparam int unsigned DESC_W = DESC_BYTES * 8;
  localparam int unsigned CPL_BYTES = 16;
  localparam int unsigned INDEX_W = 16;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned LEN_W = 12;
  localparam logic [COUNT_W-1:0] MAX_QUOTA = 5'd16;

  // record of a descriptor that fetch completes itself, kept until its completion ring has room
  localparam int unsigned LOCAL_SLOTS = 16;
  localparam int unsigned LOCAL_SLOT_W = 4;
  localparam int unsigned LOCAL_STATUS_W = 2;
  localparam int unsigned LOCAL_INDEX_W = 12;

  typedef struct packed {
    logic [LOCAL_STATUS_W-1:0] status;
    logic [LOCAL_INDEX_W-1:0]  index;
    logic [63:0]               cookie;
  } local_rec_t;

  function automatic logic [LEN_W-1:0] class_bytes(cls_e cls);
    case (cls)
      CLS_256:  return 12'd32;
      CLS_384:  return 12'd48;
      CLS_1024: return 12'd128;
      CLS_1536: return 12'd192;
      CLS_2048: return 12'd256;
      CLS_3072: return 12'd384;
      CLS_4096: return 12'd512;
      default:  return 12'd0;
    endcase
  endfunction

  function automatic logic rsa_class(cls_e cls);
    return cls inside {CLS_2048, CLS_3072, CLS_4096};
  endfunction

  function automatic logic curve_class(cls_e cls);
    return cls inside {CLS_256, CLS_384};
  endfunction

  // key-blob length of KEY_SETUP
  function automatic logic [LEN_W-1:0] blob_bytes(key_type_e key_type, cls_e cls);
    logic [LEN_W-1:0] bytes;
    bytes = class_bytes(cls);
    case (key_type)
      KT_MOD, KT_EC_PRIV: return bytes;
      KT_RSA_PUB:         return bytes + 12'd8;
      KT_RSA_CRT:         return 12'(bytes * 3) + (bytes >> 1) + 12'd8;
      KT_X25519_PRIV:     return 12'd32;
      default:            return 12'd0;
    endcase
  endfunction

endpackage
