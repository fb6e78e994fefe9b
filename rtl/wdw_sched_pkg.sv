package wdw_sched_pkg;

  import wdw_pkg::*;

  localparam int unsigned NUM_CELLS = NUM_SEGS * NUM_BANKS;
  localparam int unsigned CHARGE_W = 32;
  localparam int unsigned CHARGE_TICK_W = 8;
  // A queue owes at most 16 records (the largest quota), so records of two rings that are never
  // drained fit outside the reserve, which keeps room for every slot whose queue can take its record.
  localparam int unsigned CPL_DEPTH = 40;
  localparam int unsigned CPL_RESERVE = NUM_CELLS;
  localparam int unsigned DRAIN_GUARD = 2;
  localparam int unsigned SETTLE_CYCLES = 3;

  localparam int unsigned RANK_W = 12;
  localparam int unsigned RANK_SHIFT = 12;

  // fields of a job kept in flops in the slot records
  typedef struct packed {
    logic [GEN_W-1:0]     gen;
    logic [NUM_SEGS-1:0]  seg_mask;
    cls_e                 cls;
    op_e                  op;
    logic [QUEUE_W-1:0]   queue_id;
    logic [GRANULE_W-1:0] key_handle;
    logic                 sys;
  } slot_job_t;

  // descriptor fields of a slot, kept in register files
  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [RID_W-1:0]    rid;
    logic [7:0]          flags;
    logic [15:0]         exp_bits;
    logic [ADDR_W-1:0]   in_addr;
    logic [ADDR_W-1:0]   out_addr;
  } slot_desc_t;

  typedef struct packed {
    logic [15:0] index;
    logic [63:0] cookie;
  } slot_record_t;

  // life of a slot
  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_DESC,
    SLOT_BEGIN,
    SLOT_RUN,
    SLOT_END,
    SLOT_FINISH,
    SLOT_RETIRE
  } slot_state_e;

  // admission steps
  typedef enum logic [2:0] {
    ADM_IDLE,
    ADM_CHECK,
    ADM_DESC,
    ADM_FAIL,
    ADM_SETTLE,
    ADM_READ
  } adm_state_e;

  typedef enum logic [1:0] {
    KIND_ADMIT,
    KIND_PROBE,
    KIND_UNMARK,
    KIND_RESTORE
  } adm_kind_e;

  // bank-set shapes
  typedef enum logic [1:0] {
    NEED_NONE = 2'd0,
    NEED_ONE  = 2'd1,
    NEED_PAIR = 2'd2,
    NEED_ALL  = 2'd3
  } need_e;

  // a spilled job, with the fields its slot record takes back at the restore
  typedef struct packed {
    logic [JOB_W-1:0]     job;
    logic [QUEUE_W-1:0]   queue_id;
    cls_e                 cls;
    op_e                  op;
    key_type_e            key_type;
    logic [GRANULE_W-1:0] key_handle;
    logic                 uses_key;
    logic                 lock;
    logic                 split;
    need_e                need;
  } spill_entry_t;

  // operations that run in the key store alone
  function automatic logic is_bankless(op_e op, key_type_e key_type);
    if (op == OP_KEY_DELETE) return 1'b1;
    if (op == OP_KEY_SETUP && (key_type == KT_EC_PRIV || key_type == KT_X25519_PRIV)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic need_e head_need(op_e op, cls_e cls, key_type_e key_type);
    if (op == OP_NONE || is_bankless(op, key_type)) return NEED_NONE;
    case (job_segs(
        op, cls
    ))
      1: return NEED_ONE;
      2: return NEED_PAIR;
      default: return NEED_ALL;
    endcase
  endfunction

  // A C2048 or C3072 job on an RSA_CRT key (sign or key setup) runs its halves as two sub-jobs
  // in one bank, the p half in the lead slot on segments 0 and 1 and the q half in the slot of
  // segment 2. A C4096 one runs both halves in one context. Either way its contexts work in the
  // half class.

  function automatic logic crt_job(op_e op, key_type_e key_type);
    return op == OP_RSA_SIGN || (op == OP_KEY_SETUP && key_type == KT_RSA_CRT);
  endfunction

  function automatic logic crt_split(op_e op, cls_e cls, key_type_e key_type);
    return crt_job(op, key_type) && (cls == CLS_2048 || cls == CLS_3072);
  endfunction

  function automatic cls_e sign_half_cls(cls_e cls);
    case (cls)
      CLS_2048: return CLS_1024;
      CLS_3072: return CLS_1536;
      CLS_4096: return CLS_2048;
      default:  return CLS_NONE;
    endcase
  endfunction

  // operations that hold a use count on a tenant key
  function automatic logic uses_key(op_e op, logic key_in_buffer);
    case (op)
      OP_MODEXP, OP_RSA_PUB, OP_RSA_SIGN: return 1'b1;
      OP_ECDH, OP_X25519, OP_ECDSA_SIGN: return !key_in_buffer;
      default: return 1'b0;
    endcase
  endfunction

  // The set functions work on vectors of the product's size. A build with fewer segments
  // passes its own count and leaves the upper cells clear.
  function automatic logic [NUM_SEGS-1:0] need_mask(need_e need, logic [SEG_W-1:0] lead,
                                                    int unsigned segs);
    case (need)
      NEED_ONE:  return NUM_SEGS'(1) << lead;
      NEED_PAIR: return NUM_SEGS'(2'b11) << {lead[SEG_W-1:1], 1'b0};
      NEED_ALL:  return NUM_SEGS'((1 << segs) - 1);
      default:   return '0;
    endcase
  endfunction

  // a set of two segments starts on an even one, and a set of all on segment 0
  function automatic logic lead_fits(need_e need, logic [SEG_W-1:0] lead);
    case (need)
      NEED_ONE:  return 1'b1;
      NEED_PAIR: return !lead[0];
      NEED_ALL:  return lead == '0;
      default:   return 1'b0;
    endcase
  endfunction

  // cells {segment, bank} covered by a bank set
  function automatic logic [NUM_CELLS-1:0] mask_cells(logic [NUM_SEGS-1:0] seg_mask, logic bank);
    logic [NUM_CELLS-1:0] cells;
    for (int seg = 0; seg < NUM_SEGS; seg++) begin
      cells[2*seg]   = seg_mask[seg] && !bank;
      cells[2*seg+1] = seg_mask[seg] && bank;
    end
    return cells;
  endfunction

  // lowest set bit as a binary tree, six levels deep
  function automatic logic [QUEUE_W-1:0] lowest_set(logic [NUM_QUEUES-1:0] vector);
    logic [NUM_QUEUES-1:0] found;
    logic [NUM_QUEUES-1:0][QUEUE_W-1:0] index;
    found = vector;
    index = '0;
    for (int level = 0; level < QUEUE_W; level++) begin
      for (int node = 0; node < (NUM_QUEUES >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : (index[2*node+1] | QUEUE_W'(1 << level));
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return index[0];
  endfunction

  // first set bit at or after start, wrapping
  function automatic logic [QUEUE_W-1:0] rotate_pick(logic [NUM_QUEUES-1:0] vector,
                                                     logic [QUEUE_W-1:0] start);
    logic [NUM_QUEUES-1:0] upper;
    upper = vector & ~((NUM_QUEUES'(1) << start) - NUM_QUEUES'(1));
    return (upper != '0) ? lowest_set(upper) : lowest_set(vector);
  endfunction

  // bank set of a need led by cell c, or none where it cannot start there
  function automatic logic [NUM_SEGS-1:0] lead_set(need_e need, int c, logic [NUM_CELLS-1:0] avail,
                                                   int unsigned segs);
    logic [SEG_W-1:0] lead;
    logic [NUM_SEGS-1:0] candidate;
    lead = SEG_W'(c >> 1);
    candidate = need_mask(need, lead, segs);
    if (c >= 2 * segs || !lead_fits(need, lead)) return '0;
    if ((mask_cells(candidate, c[0]) & ~avail) != '0) return '0;
    return candidate;
  endfunction

  // bank sets open to a need
  function automatic logic set_open(need_e need, logic [NUM_CELLS-1:0] avail, int unsigned segs);
    logic open;
    open = 1'b0;
    for (int c = 0; c < NUM_CELLS; c++) open |= lead_set(need, c, avail, segs) != '0;
    return open;
  endfunction

  // lowest free bank set of a need, as {slot, segment mask}
  function automatic logic [SLOT_W+NUM_SEGS-1:0] set_pick(need_e need, logic [NUM_CELLS-1:0] avail,
                                                          int unsigned segs);
    logic [  SLOT_W-1:0] slot;
    logic [NUM_SEGS-1:0] mask;
    slot = '0;
    mask = '0;
    for (int c = NUM_CELLS - 1; c >= 0; c--) begin
      if (lead_set(need, c, avail, segs) != '0) begin
        slot = SLOT_W'(c);
        mask = lead_set(need, c, avail, segs);
      end
    end
    return {slot, mask};
  endfunction

  // free bank set for a new job, on segments with no job if it fits there so that jobs do not
  // share lanes while other segments stand idle
  function automatic logic [SLOT_W+NUM_SEGS-1:0] set_place(need_e need, logic [NUM_CELLS-1:0] avail,
                                                           int unsigned segs);
    logic [NUM_CELLS-1:0] idle;
    for (int seg = 0; seg < NUM_SEGS; seg++) begin
      idle[2*seg]   = avail[2*seg] && avail[2*seg+1];
      idle[2*seg+1] = avail[2*seg] && avail[2*seg+1];
    end
    return set_open(need, idle, segs) ? set_pick(need, idle, segs) : set_pick(need, avail, segs);
  endfunction

  // status reported by a key-setup program, mapped to the host's view
  function automatic status_e setup_status(status_e program_status);
    case (program_status)
      ST_OK, ST_ABORTED, ST_DMA_READ, ST_DMA_WRITE: return program_status;
      default: return ST_KEY_INVALID;
    endcase
  endfunction

endpackage
