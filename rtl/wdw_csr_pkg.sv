package wdw_csr_pkg;

  import wdw_pkg::*;

  // global register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_BUILD = 12'h008;
  localparam logic [11:0] REG_CTRL = 12'h00c;
  localparam logic [11:0] REG_STATUS = 12'h010;
  localparam logic [11:0] REG_BOOT_BASE_LO = 12'h020;
  localparam logic [11:0] REG_BOOT_BASE_HI = 12'h024;
  localparam logic [11:0] REG_BOOT_LEN = 12'h028;
  localparam logic [11:0] REG_BOOT_CTRL = 12'h02c;
  localparam logic [11:0] REG_BOOT_STATUS = 12'h030;
  localparam logic [11:0] REG_SYS_RID = 12'h034;
  localparam logic [11:0] REG_SLICE = 12'h040;
  localparam logic [11:0] REG_QUANTUM = 12'h044;
  localparam logic [11:0] REG_SPILL_BASE_LO = 12'h050;
  localparam logic [11:0] REG_SPILL_BASE_HI = 12'h054;
  localparam logic [11:0] REG_SPILL_CTRL = 12'h058;
  localparam logic [11:0] REG_SPILL_STATUS = 12'h05c;
  localparam logic [11:0] REG_STATS_CTRL = 12'h100;
  localparam logic [11:0] REG_STATS_ENGINE = 12'h200;

  // statistics counters
  localparam int unsigned STAT_W = 48;
  localparam int unsigned STAT_AMOUNT_W = 32;
  localparam int unsigned STAT_SEG_BUSY = 0;
  localparam int unsigned STAT_SWAPS = 4;
  localparam int unsigned STAT_DMA_ERRORS = 5;
  localparam int unsigned NUM_ENGINE_STATS = 6;

  typedef struct packed {
    logic [NUM_SEGS-1:0]      seg_busy;
    logic [NUM_SLOTS-1:0]     swapped;
    logic [1:0]               dma_errors;
    logic                     charge_valid;
    logic [QUEUE_W-1:0]       charge_queue;
    logic [STAT_AMOUNT_W-1:0] charge_amount;
    logic                     record_valid;
    logic [QUEUE_W-1:0]       record_queue;
    logic                     record_ok;
  } stat_events_t;

  // queue register offsets within a 64-byte block, as word indices
  typedef enum logic [3:0] {
    QR_RING_BASE_LO = 4'h0,
    QR_RING_BASE_HI = 4'h1,
    QR_RING_SIZE    = 4'h2,
    QR_TAIL         = 4'h3,
    QR_HEAD         = 4'h4,
    QR_CPL_BASE_LO  = 4'h5,
    QR_CPL_BASE_HI  = 4'h6,
    QR_CPL_SIZE     = 4'h7,
    QR_CPL_TAIL     = 4'h8,
    QR_CPL_HEAD     = 4'h9,
    QR_WEIGHT       = 4'ha,
    QR_QUOTA        = 4'hb,
    QR_TENANT       = 4'hc,
    QR_CTRL         = 4'hd,
    QR_IRQ_STATUS   = 4'he,
    QR_ERROR        = 4'hf
  } queue_reg_e;

  // address regions
  typedef enum logic [1:0] {
    AREA_GLOBAL = 2'd0,
    AREA_STATS  = 2'd1,
    AREA_QUEUE  = 2'd2,
    AREA_NONE   = 2'd3
  } area_e;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [3:0] RING_SIZE_MIN = 4'd2;
  localparam logic [3:0] RING_SIZE_MAX = 4'd12;
  localparam logic [4:0] QUOTA_MAX = 5'd16;
  localparam logic [23:0] SLICE_FLOOR = 24'd256;
  localparam logic [3:0] SPILL_HOLD_RESET = 4'd1;
  localparam logic [3:0] SPILL_RECORDS_MAX = 4'(SPILL_RECORDS);

  function automatic area_e decode_area(logic [15:8] page);
    if (page[15:12] == 4'h1) return AREA_QUEUE;
    if (page[15:12] != 4'h0) return AREA_NONE;
    if (page[11:8] != 4'h0) return AREA_STATS;
    return AREA_GLOBAL;
  endfunction

  function automatic logic global_mapped(logic [11:2] word);
    case ({
      word, 2'b00
    })
      REG_ID, REG_VERSION, REG_BUILD, REG_CTRL, REG_STATUS, REG_BOOT_BASE_LO, REG_BOOT_BASE_HI,
      REG_BOOT_LEN, REG_BOOT_CTRL, REG_BOOT_STATUS, REG_SYS_RID, REG_SLICE, REG_QUANTUM,
      REG_SPILL_BASE_LO, REG_SPILL_BASE_HI, REG_SPILL_CTRL, REG_SPILL_STATUS:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic spill_ctrl_legal(logic [3:0] hold, logic [3:0] records);
    return hold != 4'd0 && records != 4'd0 && records <= SPILL_RECORDS_MAX;
  endfunction

endpackage
