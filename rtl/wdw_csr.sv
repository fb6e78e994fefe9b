module wdw_csr
  import wdw_pkg::*;
  import wdw_csr_pkg::*;
#(
    parameter  bit          WDW_HAS_4096   = 1'b1,
    parameter  bit          WDW_HAS_X25519 = 1'b1,
    // fewer only in the block that is laid out at a reduced size
    parameter  int unsigned QUEUES         = NUM_QUEUES,
    localparam int unsigned INDEX_W        = $clog2(QUEUES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // register port
    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    input  logic [15:0] i_axil_awaddr,
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [15:0] i_axil_araddr,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    // configuration
    output global_cfg_t               o_global_cfg,
    output logic                      o_boot_start,
    output boot_cfg_t                 o_boot_cfg,
    output queue_cfg_t  [ QUEUES-1:0] o_queue_cfg,
    output logic        [ QUEUES-1:0] o_queue_abort,
    output logic                      o_weight_valid,
    output logic        [QUEUE_W-1:0] o_weight_queue,
    output logic        [        7:0] o_weight,

    // status
    input queue_state_t [QUEUES-1:0] i_queue_state,
    input logic         [QUEUES-1:0] i_irq_cpl,
    input logic         [QUEUES-1:0] i_irq_err,
    input boot_status_t              i_boot_status,
    input logic                      i_scrubbing,
    input logic                      i_sys_ready,
    input logic                      i_sys_error,
    input stat_events_t              i_stat_events,

    // context spill
    output spill_cfg_t                        o_spill_cfg,
    output logic          [              1:0] o_spill_status_clear,
    input  spill_status_t                     i_spill_status,
    input  logic          [SPILL_RECORDS-1:0] i_spill_reserved,
    input  logic                              i_spill_event_valid,
    input  spill_event_t                      i_spill_event,

    output logic [QUEUES-1:0] o_irq
);

  localparam logic [31:0] BUILD_VALUE = {
    16'h0000, 8'(QUEUES - 1), 6'b000000, WDW_HAS_X25519, WDW_HAS_4096
  };

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_DECODE,
    WR_APPLY,
    WR_RESP
  } wr_state_e;

  typedef enum logic [2:0] {
    RD_IDLE,
    RD_SELECT,
    RD_FORMAT,
    RD_STATS,
    RD_RESP
  } rd_state_e;

  // register state
  global_cfg_t                     global_r;
  queue_cfg_t   [ QUEUES-1:0]      queue_r;
  logic         [ QUEUES-1:0][1:0] irq_status_r;
  logic         [ QUEUES-1:0]      abort_r;
  logic         [ QUEUES-1:0]      cpl_fail_r;
  logic                            boot_start_r;
  logic                            boot_pending_r;
  logic                            boot_accept;
  boot_cfg_t                       boot_cfg_r;
  logic                            boot_busy;
  logic         [ QUEUES-1:0]      queue_busy;

  // write channel
  wr_state_e                       wr_state_r;
  logic                            aw_held_r;
  // byte-lane bits 1:0 of both addresses are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [       15:0]      aw_addr_r;
  logic         [       15:0]      ar_addr_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            w_held_r;
  logic         [       31:0]      w_data_r;
  logic         [        3:0]      w_strb_r;
  area_e                           wr_area;
  logic         [QUEUE_W-1:0]      wr_queue;
  logic         [INDEX_W-1:0]      wr_index;
  queue_reg_e                      wr_reg;
  logic                            wr_legal;
  logic                            wr_store;
  logic                            wr_store_r;
  logic                            wr_spill_guard;
  logic                            wr_spill_guard_r;
  area_e                           wr_area_r;
  logic         [QUEUE_W-1:0]      wr_queue_r;
  queue_reg_e                      wr_reg_r;
  logic         [       11:0]      wr_offset_r;
  logic         [        1:0]      bresp_r;
  logic                            bvalid_r;

  // read channel
  rd_state_e                       rd_state_r;
  logic                            ar_held_r;
  queue_cfg_t                      sel_cfg_r;
  queue_state_t                    sel_state_r;
  logic         [        1:0]      sel_irq_r;
  logic         [       31:0]      rdata_r;
  logic         [        1:0]      rresp_r;
  logic                            rvalid_r;
  logic         [       31:0]      global_rdata;
  logic         [       31:0]      queue_rdata;
  area_e                           rd_area;
  logic         [INDEX_W-1:0]      rd_index;
  logic         [       31:0]      status_value;
  logic         [       31:0]      boot_status_value;

  // statistics
  logic                            stats_clear_r;
  logic                            stats_read_done;
  logic         [       31:0]      stats_read_data;

  for (genvar q = 0; q < QUEUES; q++) begin : g_busy
    assign queue_busy[q] = i_queue_state[q].busy;
  end

  // write address and data capture
  assign o_axil_awready = i_rst_n && !aw_held_r;
  assign o_axil_wready  = i_rst_n && !w_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
    end else begin
      if (i_axil_awvalid && o_axil_awready) aw_held_r <= 1'b1;
      else if (wr_state_r == WR_RESP && i_axil_bready) aw_held_r <= 1'b0;
      if (i_axil_wvalid && o_axil_wready) w_held_r <= 1'b1;
      else if (wr_state_r == WR_RESP && i_axil_bready) w_held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axil_awvalid && o_axil_awready) aw_addr_r <= i_axil_awaddr;
    if (i_axil_wvalid && o_axil_wready) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
  end

  // spill registers
  logic [ADDR_W-1:SPILL_STRIDE_W] spill_base_r;
  logic                           spill_enable_r;
  logic [                    3:0] spill_hold_r;
  logic [                    3:0] spill_records_r;
  logic                           spill_idle;
  logic                           spill_refused;
  logic [      SPILL_RECORDS-1:0] spill_in_use;

  // The block of a queue that is not built decodes as no register. Its queue id can then
  // alias a built queue in the index, which is harmless because nothing is stored or read.
  function automatic area_e area_of(logic [15:6] address);
    return (address[15:12] == 4'h1 && int'(address[11:6]) >= QUEUES) ? AREA_NONE :
        decode_area(address[15:8]);
  endfunction

  // write decode
  assign wr_area  = area_of(aw_addr_r[15:6]);
  assign wr_queue = aw_addr_r[11:6];
  assign wr_index = wr_queue[INDEX_W-1:0];
  assign wr_reg   = queue_reg_e'(aw_addr_r[5:2]);

  always_comb begin
    wr_legal = 1'b1;
    wr_store = 1'b0;
    case (wr_area)
      AREA_GLOBAL: begin
        wr_legal = global_mapped(aw_addr_r[11:2]);
        if ({aw_addr_r[11:2], 2'b00} == REG_SPILL_CTRL)
          wr_legal = spill_ctrl_legal(w_data_r[11:8], w_data_r[19:16]);
        wr_store = wr_legal;
      end
      AREA_STATS: wr_store = {aw_addr_r[11:2], 2'b00} == REG_STATS_CTRL;
      AREA_QUEUE: begin
        wr_store = 1'b1;
        case (wr_reg)
          QR_RING_BASE_LO, QR_RING_BASE_HI, QR_CPL_BASE_LO, QR_CPL_BASE_HI:
          wr_legal = !queue_r[wr_index].enable && !queue_busy[wr_index];
          QR_RING_SIZE, QR_CPL_SIZE:
          wr_legal = !queue_r[wr_index].enable && !queue_busy[wr_index] &&
              w_data_r[3:0] >= RING_SIZE_MIN && w_data_r[3:0] <= RING_SIZE_MAX;
          QR_TENANT:
          wr_legal = !queue_r[wr_index].enable && !queue_busy[wr_index] &&
              w_data_r[7:0] != SYSTEM_TAG;
          QR_WEIGHT: wr_legal = w_data_r[7:0] != 8'd0;
          QR_QUOTA: wr_legal = w_data_r[4:0] != 5'd0 && w_data_r[4:0] <= QUOTA_MAX;
          QR_CTRL: wr_legal = !(w_data_r[0] && !queue_r[wr_index].enable && queue_busy[wr_index]);
          default: wr_legal = 1'b1;
        endcase
      end
      default: wr_legal = 1'b0;
    endcase
    if (w_strb_r != 4'hf) wr_legal = 1'b0;
    if (!wr_legal) wr_store = 1'b0;
  end

  // base and record count writes that depend on the spill being idle
  always_comb begin
    wr_spill_guard = 1'b0;
    if (wr_area == AREA_GLOBAL) begin
      case ({
        aw_addr_r[11:2], 2'b00
      })
        REG_SPILL_BASE_LO, REG_SPILL_BASE_HI: wr_spill_guard = 1'b1;
        REG_SPILL_CTRL: wr_spill_guard = w_data_r[19:16] != spill_records_r;
        default: wr_spill_guard = 1'b0;
      endcase
    end
  end

  // write sequencing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_state_r <= WR_IDLE;
      wr_store_r <= 1'b0;
      bvalid_r   <= 1'b0;
      bresp_r    <= RESP_OKAY;
    end else begin
      wr_store_r <= 1'b0;
      case (wr_state_r)
        WR_IDLE: if (aw_held_r && w_held_r) wr_state_r <= WR_DECODE;
        WR_DECODE: begin
          wr_store_r <= wr_store;
          bresp_r    <= wr_legal ? RESP_OKAY : RESP_SLVERR;
          wr_state_r <= WR_APPLY;
        end
        WR_APPLY: begin
          if (spill_refused) bresp_r <= RESP_SLVERR;
          bvalid_r   <= 1'b1;
          wr_state_r <= WR_RESP;
        end
        WR_RESP: begin
          if (i_axil_bready) begin
            bvalid_r   <= 1'b0;
            wr_state_r <= WR_IDLE;
          end
        end
        default: wr_state_r <= WR_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_state_r == WR_DECODE) begin
      wr_area_r   <= wr_area;
      wr_queue_r  <= wr_queue;
      wr_reg_r    <= wr_reg;
      wr_offset_r <= {aw_addr_r[11:2], 2'b00};
      wr_spill_guard_r <= wr_spill_guard;
    end
  end

  assign o_axil_bvalid = bvalid_r;
  assign o_axil_bresp  = bresp_r;

  // global registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      global_r.enable    <= 1'b0;
      global_r.boot_base <= '0;
      global_r.boot_len  <= '0;
      global_r.sys_rid   <= '0;
      global_r.slice     <= DEFAULT_SLICE;
      global_r.quantum   <= DEFAULT_QUANTUM;
      boot_start_r       <= 1'b0;
      boot_cfg_r         <= '0;
    end else begin
      boot_start_r <= 1'b0;
      if (wr_store_r && wr_area_r == AREA_GLOBAL) begin
        case (wr_offset_r)
          REG_CTRL: global_r.enable <= w_data_r[0];
          REG_BOOT_BASE_LO: global_r.boot_base[31:0] <= {w_data_r[31:4], 4'h0};
          REG_BOOT_BASE_HI: global_r.boot_base[63:32] <= w_data_r;
          REG_BOOT_LEN: global_r.boot_len <= w_data_r;
          // START takes the boot registers as they are at its write, also during the scrub
          REG_BOOT_CTRL: begin
            boot_start_r <= boot_accept;
            if (boot_accept) begin
              boot_cfg_r.base <= global_r.boot_base;
              boot_cfg_r.len  <= global_r.boot_len;
              boot_cfg_r.rid  <= global_r.sys_rid;
            end
          end
          REG_SYS_RID: global_r.sys_rid <= w_data_r[15:0];
          REG_SLICE:
          global_r.slice <= SLICE_W'((w_data_r[23:0] < SLICE_FLOOR) ? SLICE_FLOOR : w_data_r[23:0]);
          REG_QUANTUM:
          global_r.quantum <= 32'((w_data_r[23:0] < SLICE_FLOOR) ? SLICE_FLOOR : w_data_r[23:0]);
          default: ;
        endcase
      end
    end
  end

  assign boot_accept = w_data_r[0] && !boot_busy && !i_boot_status.done;

  assign o_boot_cfg = boot_cfg_r;

  // a boot start written during the scrub is held until the scrub ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) boot_pending_r <= 1'b0;
    else boot_pending_r <= (boot_pending_r || boot_start_r) && i_scrubbing;
  end

  assign boot_busy    = i_boot_status.busy || boot_pending_r;
  assign o_global_cfg = global_r;
  assign o_boot_start = (boot_pending_r || boot_start_r) && !i_scrubbing;

  // A record is in use from the spill decision that reserves it until wdw_spill frees it. It can
  // come into use between the decode and the apply cycle of a write, so the idle state is taken in
  // the apply cycle.
  assign spill_in_use  = i_spill_status.in_use | i_spill_reserved;
  assign spill_idle    = !spill_enable_r && spill_in_use == '0;
  assign spill_refused = wr_store_r && wr_spill_guard_r && !spill_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spill_base_r    <= '0;
      spill_enable_r  <= 1'b0;
      spill_hold_r    <= SPILL_HOLD_RESET;
      spill_records_r <= SPILL_RECORDS_MAX;
    end else if (wr_store_r && wr_area_r == AREA_GLOBAL && !spill_refused) begin
      case (wr_offset_r)
        REG_SPILL_BASE_LO: spill_base_r[31:SPILL_STRIDE_W] <= w_data_r[31:SPILL_STRIDE_W];
        REG_SPILL_BASE_HI: spill_base_r[ADDR_W-1:32] <= w_data_r;
        REG_SPILL_CTRL: begin
          spill_enable_r  <= w_data_r[0];
          spill_hold_r    <= w_data_r[11:8];
          spill_records_r <= w_data_r[19:16];
        end
        default: ;
      endcase
    end
  end

  assign o_spill_cfg = '{
          base: {spill_base_r, SPILL_STRIDE_W'(0)},
          enable: spill_enable_r,
          hold: spill_hold_r,
          records: spill_records_r,
          sys_rid: global_r.sys_rid
      };

  // WRITE_ERROR and INTEGRITY are held in wdw_spill, which lets a set win over these clears
  assign o_spill_status_clear =
      (wr_store_r && wr_area_r == AREA_GLOBAL && wr_offset_r == REG_SPILL_STATUS) ?
      {w_data_r[2], w_data_r[1]} : 2'b00;

  // queue registers
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    logic hit;
    logic enable_write;

    assign hit = wr_store_r && wr_area_r == AREA_QUEUE && wr_queue_r == QUEUE_W'(q);
    assign enable_write = hit && wr_reg_r == QR_CTRL;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        queue_r[q].ring_base <= '0;
        queue_r[q].ring_size <= RING_SIZE_MIN;
        queue_r[q].tail      <= '0;
        queue_r[q].cpl_base  <= '0;
        queue_r[q].cpl_size  <= RING_SIZE_MIN;
        queue_r[q].cpl_head  <= '0;
        queue_r[q].weight    <= 8'd1;
        queue_r[q].quota     <= QUOTA_MAX;
        queue_r[q].tenant    <= '0;
        queue_r[q].rid       <= '0;
        queue_r[q].enable    <= 1'b0;
        queue_r[q].irq_en    <= 1'b0;
        abort_r[q]           <= 1'b0;
        cpl_fail_r[q]        <= 1'b0;
      end else begin
        cpl_fail_r[q] <= i_queue_state[q].cpl_write_fail;
        // a failed completion write stops the queue's other jobs as an abort does
        abort_r[q] <= (enable_write && w_data_r[1]) ||
            (i_queue_state[q].cpl_write_fail && !cpl_fail_r[q]);
        if (hit) begin
          case (wr_reg_r)
            QR_RING_BASE_LO: queue_r[q].ring_base[31:0] <= {w_data_r[31:6], 6'h00};
            QR_RING_BASE_HI: queue_r[q].ring_base[63:32] <= w_data_r;
            QR_RING_SIZE:    queue_r[q].ring_size <= w_data_r[3:0];
            QR_TAIL:         queue_r[q].tail <= w_data_r[15:0];
            QR_CPL_BASE_LO:  queue_r[q].cpl_base[31:0] <= {w_data_r[31:4], 4'h0};
            QR_CPL_BASE_HI:  queue_r[q].cpl_base[63:32] <= w_data_r;
            QR_CPL_SIZE:     queue_r[q].cpl_size <= w_data_r[3:0];
            QR_CPL_HEAD:     queue_r[q].cpl_head <= w_data_r[15:0];
            QR_WEIGHT:       queue_r[q].weight <= w_data_r[7:0];
            QR_QUOTA:        queue_r[q].quota <= w_data_r[4:0];
            QR_TENANT: begin
              queue_r[q].tenant <= w_data_r[7:0];
              queue_r[q].rid    <= w_data_r[31:16];
            end
            QR_CTRL: begin
              queue_r[q].enable <= w_data_r[0];
              queue_r[q].irq_en <= w_data_r[2];
              // enabling restarts both rings from index 0
              if (w_data_r[0] && !queue_r[q].enable) begin
                queue_r[q].tail     <= '0;
                queue_r[q].cpl_head <= '0;
              end
            end
            default:         ;
          endcase
        end
      end
    end

    // interrupt status, a hardware set wins over a clear
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        irq_status_r[q] <= '0;
      end else begin
        irq_status_r[q] <= (irq_status_r[q] & ~((hit && wr_reg_r == QR_IRQ_STATUS) ?
            w_data_r[1:0] : 2'b00)) | {i_irq_err[q], i_irq_cpl[q]};
      end
    end

    assign o_irq[q] = queue_r[q].irq_en && |irq_status_r[q];
  end

  assign o_queue_cfg = queue_r;
  assign o_queue_abort = abort_r;

  // the scheduler's copy of WEIGHT is written in the cycle the register is
  assign o_weight_valid = wr_store_r && wr_area_r == AREA_QUEUE && wr_reg_r == QR_WEIGHT;
  assign o_weight_queue = wr_queue_r;
  assign o_weight = w_data_r[7:0];

  // read address capture
  assign o_axil_arready = i_rst_n && !ar_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_held_r <= 1'b0;
    end else begin
      if (i_axil_arvalid && o_axil_arready) ar_held_r <= 1'b1;
      else if (rd_state_r == RD_RESP && i_axil_rready) ar_held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axil_arvalid && o_axil_arready) ar_addr_r <= i_axil_araddr;
  end

  // read sequencing, the queue row is selected a cycle ahead of the field
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_state_r <= RD_IDLE;
      rvalid_r   <= 1'b0;
    end else begin
      case (rd_state_r)
        RD_IDLE:   if (ar_held_r) rd_state_r <= RD_SELECT;
        RD_SELECT: rd_state_r <= (rd_area == AREA_STATS) ? RD_STATS : RD_FORMAT;
        RD_FORMAT: begin
          rvalid_r   <= 1'b1;
          rd_state_r <= RD_RESP;
        end
        RD_STATS: begin
          if (stats_read_done) begin
            rvalid_r   <= 1'b1;
            rd_state_r <= RD_RESP;
          end
        end
        RD_RESP: begin
          if (i_axil_rready) begin
            rvalid_r   <= 1'b0;
            rd_state_r <= RD_IDLE;
          end
        end
        default:   rd_state_r <= RD_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_state_r == RD_SELECT) begin
      sel_cfg_r   <= queue_r[rd_index];
      sel_state_r <= i_queue_state[rd_index];
      sel_irq_r   <= irq_status_r[rd_index];
    end
  end

  // read data
  assign rd_area = area_of(ar_addr_r[15:6]);
  assign rd_index = ar_addr_r[6+:INDEX_W];
  assign status_value = {
    26'd0,
    i_sys_error,
    i_boot_status.dma_error || i_boot_status.len_error || i_boot_status.param_error,
    i_sys_ready && i_boot_status.done && !i_scrubbing,
    i_sys_ready,
    i_boot_status.done,
    i_scrubbing
  };
  assign boot_status_value = {
    27'd0,
    i_boot_status.param_error,
    i_boot_status.len_error,
    i_boot_status.dma_error,
    i_boot_status.done,
    boot_busy
  };

  always_comb begin
    case ({
      ar_addr_r[11:2], 2'b00
    })
      REG_ID: global_rdata = ENGINE_ID;
      REG_VERSION: global_rdata = ENGINE_VERSION;
      REG_BUILD: global_rdata = BUILD_VALUE;
      REG_CTRL: global_rdata = {31'd0, global_r.enable};
      REG_STATUS: global_rdata = status_value;
      REG_BOOT_BASE_LO: global_rdata = global_r.boot_base[31:0];
      REG_BOOT_BASE_HI: global_rdata = global_r.boot_base[63:32];
      REG_BOOT_LEN: global_rdata = global_r.boot_len;
      REG_BOOT_STATUS: global_rdata = boot_status_value;
      REG_SYS_RID: global_rdata = {16'd0, global_r.sys_rid};
      REG_SLICE: global_rdata = global_r.slice;
      REG_QUANTUM: global_rdata = global_r.quantum;
      REG_SPILL_BASE_LO: global_rdata = {spill_base_r[31:SPILL_STRIDE_W], SPILL_STRIDE_W'(0)};
      REG_SPILL_BASE_HI: global_rdata = spill_base_r[ADDR_W-1:32];
      REG_SPILL_CTRL:
      global_rdata = {12'd0, spill_records_r, 4'd0, spill_hold_r, 7'd0, spill_enable_r};
      REG_SPILL_STATUS:
      global_rdata = {
        16'd0,
        spill_in_use,
        5'd0,
        i_spill_status.integrity,
        i_spill_status.write_error,
        i_spill_status.key_ready
      };
      default: global_rdata = '0;
    endcase
  end

  always_comb begin
    case (queue_reg_e'(ar_addr_r[5:2]))
      QR_RING_BASE_LO: queue_rdata = sel_cfg_r.ring_base[31:0];
      QR_RING_BASE_HI: queue_rdata = sel_cfg_r.ring_base[63:32];
      QR_RING_SIZE: queue_rdata = {28'd0, sel_cfg_r.ring_size};
      QR_TAIL: queue_rdata = {16'd0, sel_cfg_r.tail};
      QR_HEAD: queue_rdata = {16'd0, sel_state_r.head};
      QR_CPL_BASE_LO: queue_rdata = sel_cfg_r.cpl_base[31:0];
      QR_CPL_BASE_HI: queue_rdata = sel_cfg_r.cpl_base[63:32];
      QR_CPL_SIZE: queue_rdata = {28'd0, sel_cfg_r.cpl_size};
      QR_CPL_TAIL: queue_rdata = {16'd0, sel_state_r.cpl_tail};
      QR_CPL_HEAD: queue_rdata = {16'd0, sel_cfg_r.cpl_head};
      QR_WEIGHT: queue_rdata = {24'd0, sel_cfg_r.weight};
      QR_QUOTA: queue_rdata = {27'd0, sel_cfg_r.quota};
      QR_TENANT: queue_rdata = {sel_cfg_r.rid, 8'd0, sel_cfg_r.tenant};
      QR_CTRL: queue_rdata = {28'd0, sel_state_r.busy, sel_cfg_r.irq_en, 1'b0, sel_cfg_r.enable};
      QR_IRQ_STATUS: queue_rdata = {30'd0, sel_irq_r};
      QR_ERROR: queue_rdata = {30'd0, sel_state_r.fetch_fail, sel_state_r.cpl_write_fail};
      default: queue_rdata = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (rd_state_r == RD_FORMAT) begin
      case (rd_area)
        AREA_GLOBAL: begin
          rdata_r <= global_mapped(ar_addr_r[11:2]) ? global_rdata : '0;
          rresp_r <= global_mapped(ar_addr_r[11:2]) ? RESP_OKAY : RESP_SLVERR;
        end
        AREA_QUEUE: begin
          rdata_r <= queue_rdata;
          rresp_r <= RESP_OKAY;
        end
        default: begin
          rdata_r <= '0;
          rresp_r <= RESP_SLVERR;
        end
      endcase
    end
    if (rd_state_r == RD_STATS) begin
      rdata_r <= stats_read_data;
      rresp_r <= RESP_OKAY;
    end
  end

  assign o_axil_rvalid = rvalid_r;
  assign o_axil_rdata  = rdata_r;
  assign o_axil_rresp  = rresp_r;

  // statistics counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stats_clear_r <= 1'b0;
    else stats_clear_r <= wr_store_r && wr_area_r == AREA_STATS && w_data_r[0];
  end

  wdw_csr_stats #(
      .QUEUES(QUEUES)
  ) u_stats (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (stats_clear_r),
      .i_scrubbing  (i_scrubbing),
      .i_events     (i_stat_events),
      .i_spill_valid(i_spill_event_valid),
      .i_spill_event(i_spill_event),
      .i_read_valid (rd_state_r == RD_SELECT && rd_area == AREA_STATS),
      .i_read_word  (ar_addr_r[11:2]),
      .o_read_done  (stats_read_done),
      .o_read_data  (stats_read_data)
  );

  if (QUEUES < 2 || QUEUES > NUM_QUEUES) begin : g_queues_legal
    $error("wdw_csr: QUEUES must be 2 to %0d", NUM_QUEUES);
  end

`ifndef SYNTHESIS
  a_bvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ))
  else $error("wdw_csr: write response dropped before its handshake");

  a_rvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ))
  else $error("wdw_csr: read data changed before its handshake");

  a_no_response_without_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_bvalid |-> aw_held_r && w_held_r)
  else $error("wdw_csr: write response without a held request");

  a_slice_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) global_r.slice >= SLICE_W'(MIN_SLICE))
  else $error("wdw_csr: time slice below its floor");

  a_spill_ranges :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    spill_hold_r != 4'd0 && spill_records_r inside {[4'd1 : SPILL_RECORDS_MAX]})
  else $error("wdw_csr: spill register out of range");

  a_spill_area_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !spill_idle |=> $stable(
      spill_base_r
  ) && $stable(
      spill_records_r
  ))
  else $error("wdw_csr: spill area changed while a record may be in use");

  a_queue_ranges :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_r[wr_queue_r[INDEX_W-1:0]].quota inside {[5'd1 : QUOTA_MAX]} &&
    queue_r[wr_queue_r[INDEX_W-1:0]].weight != 8'd0 &&
    queue_r[wr_queue_r[INDEX_W-1:0]].ring_size inside {[RING_SIZE_MIN : RING_SIZE_MAX]})
  else $error("wdw_csr: queue register out of range");

`endif

endmodule
