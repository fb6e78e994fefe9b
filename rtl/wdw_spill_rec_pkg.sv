package wdw_spill_rec_pkg;

  import wdw_pkg::*;

  // nonzero bytes of the identity block
  localparam int unsigned IDENTITY_W = 48;

  // parts of a section, in record order
  localparam int unsigned CTX_BLOCKS = 36;
  localparam int unsigned OPERAND_BLOCKS = 32;
  localparam int unsigned HEAD_BLOCKS = CTX_BLOCKS + OPERAND_BLOCKS + 1;
  localparam int unsigned ADDRESS_W = 8;

  // operand entry port of wdw_rev
  localparam int unsigned OB_INDEX_W = $clog2(OPERAND_BLOCKS);
  localparam int unsigned OB_COUNT_W = 9;

  typedef enum logic [1:0] {
    PART_CONTEXT = 2'd0,
    PART_OPERAND = 2'd1,
    PART_STATUS  = 2'd2,
    PART_BANK    = 2'd3
  } part_e;

  // record layout
  typedef struct packed {
    logic             split;
    cls_e             cls;
    logic [VAR_W-1:0] vars;
  } layout_t;

  function automatic logic [VAR_W-1:0] program_vars(op_e op, key_type_e key_type);
    case (op)
      OP_MODEXP, OP_RSA_PUB:                   return VAR_W'(64);
      OP_RSA_SIGN:                             return VAR_W'(69);
      OP_ECDSA_SIGN, OP_ECDSA_VERIFY, OP_ECDH: return VAR_W'(122);
      OP_X25519:                               return VAR_W'(46);
      OP_KEY_SETUP:                            return VAR_W'(key_type == KT_RSA_CRT ? 32 : 28);
      default:                                 return '0;
    endcase
  endfunction

  // the halves of an RSA_CRT job run in the half class
  function automatic cls_e section_class(op_e op, cls_e cls, key_type_e key_type);
    if (op == OP_RSA_SIGN || (op == OP_KEY_SETUP && key_type == KT_RSA_CRT)) begin
      case (cls)
        CLS_2048: return CLS_1024;
        CLS_3072: return CLS_1536;
        CLS_4096: return CLS_2048;
        default:  return cls;
      endcase
    end
    return cls;
  endfunction

  function automatic layout_t record_layout(op_e op, cls_e cls, key_type_e key_type, logic split);
    layout_t layout;
    layout.split = split;
    layout.cls   = section_class(op, cls, key_type);
    layout.vars  = program_vars(op, key_type);
    return layout;
  endfunction

  // log2 of the segments of a section
  function automatic logic [1:0] seg_shift(cls_e cls);
    case (cls_segs(
        cls
    ))
      1:       return 2'd0;
      2:       return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // bank addresses V F of a section
  function automatic logic [ADDRESS_W-1:0] bank_addresses(cls_e cls, logic [VAR_W-1:0] vars);
    case (cls_slots(
        cls
    ))
      1:       return ADDRESS_W'(vars);
      2:       return ADDRESS_W'(vars) << 1;
      default: return (ADDRESS_W'(vars) << 1) + ADDRESS_W'(vars);
    endcase
  endfunction

  // a bank block holds two words, so 16 s words make 8 s blocks
  function automatic logic [DMA_BEATS_W-1:0] layout_blocks(layout_t layout);
    logic [DMA_BEATS_W-1:0] section;
    section = DMA_BEATS_W'(HEAD_BLOCKS) +
        (DMA_BEATS_W'(bank_addresses(layout.cls, layout.vars)) << (3 + seg_shift(layout.cls)));
    return layout.split ? section << 1 : section;
  endfunction

  function automatic logic [7:0] opcode_code(op_e op);
    case (op)
      OP_MODEXP:       return OPC_MODEXP;
      OP_RSA_PUB:      return OPC_RSA_PUB;
      OP_RSA_SIGN:     return OPC_RSA_SIGN;
      OP_ECDSA_SIGN:   return OPC_ECDSA_SIGN;
      OP_ECDSA_VERIFY: return OPC_ECDSA_VERIFY;
      OP_ECDH:         return OPC_ECDH;
      OP_X25519:       return OPC_X25519;
      OP_KEY_SETUP:    return OPC_KEY_SETUP;
      OP_KEY_DELETE:   return OPC_KEY_DELETE;
      default:         return 8'h00;
    endcase
  endfunction

  // identity block, byte k on bits 8k + 7 to 8k
  function automatic logic [127:0] identity_block(
      logic [SPILL_RECORD_W-1:0] record, logic [QUEUE_W-1:0] queue, logic [TENANT_W-1:0] tenant,
      cls_e cls, op_e op, logic [7:0] flags);
    logic [127:0] block;
    block = '0;
    block[7:0] = 8'(record);
    block[15:8] = 8'(queue);
    block[23:16] = tenant;
    block[31:24] = 8'(cls);
    block[39:32] = opcode_code(op);
    block[47:40] = flags;
    return block;
  endfunction

  // IV bytes 4 to 11 hold the counter, most significant byte first
  function automatic logic [95:0] counter_iv(logic [63:0] counter);
    logic [95:0] iv;
    iv = '0;
    for (int i = 0; i < 8; i++) begin
      iv[(4+i)*8+:8] = counter[(7-i)*8+:8];
    end
    return iv;
  endfunction

endpackage
