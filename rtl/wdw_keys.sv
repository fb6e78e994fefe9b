module wdw_keys
  import wdw_pkg::*;
  import wdw_keys_pkg::*;
#(
    parameter bit WDW_HAS_X25519 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // the key store needs no global setting
    /* verilator lint_off UNUSEDSIGNAL */
    input  global_cfg_t i_global_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        i_boot_done,
    output logic        o_scrubbing,
    output logic        o_sys_ready,
    output logic        o_sys_error,

    // scheduler
    input  logic                         i_key_chk_valid,
    input  key_chk_req_t                 i_key_chk,
    output logic                         o_key_chk_valid,
    output key_chk_e                     o_key_chk,
    input  logic                         i_key_use_valid,
    input  key_use_t                     i_key_use,
    input  logic                         i_key_cmd_valid,
    output logic                         o_key_cmd_ready,
    input  key_cmd_t                     i_key_cmd,
    output logic                         o_key_cmd_done_valid,
    output status_e                      o_key_cmd_done_status,
    output logic                         o_sys_req_valid,
    input  logic                         i_sys_req_ready,
    output logic         [GRANULE_W-1:0] o_sys_req_handle,
    output cls_e                         o_sys_req_cls,
    input  logic                         i_sys_done_valid,
    input  logic                         i_sys_done_ok,

    // key blobs
    output logic       o_rd_req_valid,
    input  logic       i_rd_req_ready,
    output dma_req_t   o_rd_req,
    input  logic       i_rd_valid,
    output logic       o_rd_ready,
    input  dma_rdata_t i_rd_data,

    // sequencers
    input  logic                   i_key_req_valid,
    output logic                   o_key_req_ready,
    input  key_req_t               i_key_req,
    output logic                   o_key_done_valid,
    output logic      [SLOT_W-1:0] o_key_done_slot,
    output logic                   o_bits_valid,
    input  logic                   i_bits_ready,
    output bit_word_t              o_bits,

    // transfer bus
    output logic                     o_xfer_valid,
    input  logic                     i_xfer_ready,
    output xfer_req_t                o_xfer,
    input  logic      [NUM_SEGS-1:0] i_xfer_rsp_valid,
    input  xfer_rsp_t [NUM_SEGS-1:0] i_xfer_rsp,

    // binary read port of the reverse converter
    input  logic                     i_krd_valid,
    input  key_rd_req_t              i_krd,
    output logic                     o_krd_valid,
    output logic        [WORD_W-1:0] o_krd_data,

    input logic              i_flush_valid,
    input logic [SLOT_W-1:0] i_flush_slot,

    // blinding-pair store in progress, which holds the slot's retirement
    output logic              o_pair_busy,
    output logic [SLOT_W-1:0] o_pair_slot
);

  localparam int unsigned SYS_KEYS = WDW_HAS_X25519 ? 5 : 4;
  localparam int unsigned SYS_WRITES = WDW_HAS_X25519 ? SYS_WORDS : SYS_NIST_WORDS;


  // granule metadata in flops, with type, class and counts on the first granule of a key
  logic       [NUM_GRANULES-1:0]                   used_r;
  logic       [NUM_GRANULES-1:0]                   first_r;
  logic       [NUM_GRANULES-1:0]                   valid_r;
  logic       [NUM_GRANULES-1:0][    TENANT_W-1:0] owner_r;
  key_type_e  [NUM_GRANULES-1:0]                   type_r;
  cls_e       [NUM_GRANULES-1:0]                   cls_r;
  logic       [NUM_GRANULES-1:0][GRAN_COUNT_W-1:0] count_r;
  key_state_e [NUM_GRANULES-1:0]                   state_r;
  logic       [NUM_GRANULES-1:0][       USE_W-1:0] uses_r;
  logic       [NUM_GRANULES-1:0]                   lock_r;

  // key store RAM and its three clients
  logic                                            ram_en;
  logic                                            ram_we;
  logic       [  KEY_ADDR_W-1:0]                   ram_addr;
  logic       [      WORD_W-1:0]                   ram_wdata;
  logic       [      WORD_W-1:0]                   ram_rdata;

  logic                                            cmd_ram_req;
  logic                                            cmd_ram_we;
  logic       [  KEY_ADDR_W-1:0]                   cmd_ram_addr;
  logic       [      WORD_W-1:0]                   cmd_ram_wdata;
  logic                                            cmd_ram_grant;
  logic                                            seq_ram_req;
  logic                                            seq_ram_we;
  logic       [  KEY_ADDR_W-1:0]                   seq_ram_addr;
  logic       [      WORD_W-1:0]                   seq_ram_wdata;
  logic                                            seq_ram_grant;
  logic                                            krd_ram_req;
  logic       [  KEY_ADDR_W-1:0]                   krd_ram_addr;
  logic                                            krd_ram_grant;

  // the read port goes first because its answers have no back-pressure
  assign krd_ram_grant = krd_ram_req;
  assign seq_ram_grant = seq_ram_req && !krd_ram_req;
  assign cmd_ram_grant = cmd_ram_req && !krd_ram_req && !seq_ram_req;

  always_comb begin
    ram_en    = krd_ram_req || seq_ram_req || cmd_ram_req;
    ram_we    = 1'b0;
    ram_addr  = cmd_ram_addr;
    ram_wdata = cmd_ram_wdata;
    if (krd_ram_req) begin
      ram_addr = krd_ram_addr;
    end else if (seq_ram_req) begin
      ram_we    = seq_ram_we;
      ram_addr  = seq_ram_addr;
      ram_wdata = seq_ram_wdata;
    end else begin
      ram_we = cmd_ram_we;
    end
  end

  wdw_ram_sp #(
      .DEPTH(KEY_WORDS),
      .WIDTH(WORD_W)
  ) u_store (
      .i_clk    (i_clk),
      .i_en     (ram_en),
      .i_wr_en  (ram_we),
      .i_addr   (ram_addr),
      .i_wr_data(ram_wdata),
      .o_rd_data(ram_rdata)
  );

  // key check
  function automatic key_type_e needed_type(op_e op);
    key_type_e key_type;
    case (op)
      OP_MODEXP: key_type = KT_MOD;
      OP_RSA_PUB: key_type = KT_RSA_PUB;
      OP_RSA_SIGN: key_type = KT_RSA_CRT;
      OP_ECDSA_SIGN, OP_ECDH: key_type = KT_EC_PRIV;
      OP_X25519: key_type = KT_X25519_PRIV;
      default: key_type = KT_NONE;
    endcase
    return key_type;
  endfunction

  logic [GRANULE_W-1:0] chk_handle;
  logic [TENANT_W-1:0] chk_tenant;
  logic chk_handle_ok;
  logic [GRAN_COUNT_W-1:0] chk_count;
  logic [NUM_GRANULES-1:0] chk_range;
  logic chk_range_over;
  logic chk_foreign;
  logic chk_system;
  logic chk_exact;
  logic chk_used;
  key_chk_e chk_answer;
  logic chk_claim;
  logic chk_mark;
  key_state_e chk_mark_state;
  logic chk_unmark;
  key_type_e chk_type;
  cls_e chk_cls;

  assign chk_handle    = i_key_chk.handle;
  assign chk_tenant    = i_key_chk.tenant;
  assign chk_handle_ok = chk_handle < GRANULE_W'(NUM_GRANULES);

  always_comb begin
    logic [GRANULE_W-1:0] h;
    logic [NUM_GRANULES-1:0] foreign;
    foreign        = '0;
    h              = chk_handle_ok ? chk_handle : '0;
    chk_type       = needed_type(i_key_chk.op);
    chk_cls        = (i_key_chk.op == OP_X25519) ? CLS_256 : i_key_chk.cls;
    chk_count      = '0;
    chk_answer     = KCHK_OK;
    chk_claim      = 1'b0;
    chk_mark       = 1'b0;
    chk_mark_state = KS_IDLE;
    chk_unmark     = 1'b0;
    chk_range      = '0;
    chk_range_over = 1'b0;
    chk_foreign    = 1'b0;
    chk_system     = 1'b0;
    chk_exact      = 1'b0;
    chk_used       = 1'b0;

    case (i_key_chk.op)
      OP_KEY_SETUP: begin
        chk_count = GRAN_COUNT_W'(key_granules(i_key_chk.key_type, i_key_chk.cls));
        chk_range_over = 32'(chk_handle) + 32'(chk_count) > NUM_GRANULES;
        for (int g = 0; g < NUM_GRANULES; g++) begin
          chk_range[g] = GRANULE_W'(g) >= chk_handle && 32'(g) < 32'(chk_handle) + 32'(chk_count);
        end
        chk_system = (chk_range & ~((NUM_GRANULES'(1) << FIRST_SYS_GRANULE) - 1)) != '0;
        for (int g = 0; g < NUM_GRANULES; g++) begin
          foreign[g] = chk_range[g] && used_r[g] && owner_r[g] != chk_tenant;
        end
        chk_foreign = |foreign;
        chk_used = (chk_range & used_r) != '0;
        chk_exact = first_r[h] && valid_r[h] && count_r[h] == chk_count;
        if (chk_system || chk_foreign) begin
          chk_answer = KCHK_OWNER;
        end else if (!chk_handle_ok || chk_range_over) begin
          chk_answer = KCHK_INVALID;
        end else if (chk_used && !chk_exact) begin
          chk_answer = KCHK_INVALID;
        end else if (!chk_used) begin
          chk_claim = 1'b1;
        end else if (state_r[h] == KS_BUSY) begin
          chk_answer = KCHK_INVALID;
        end else begin
          chk_mark       = 1'b1;
          chk_mark_state = (uses_r[h] != '0) ? KS_PEND : KS_BUSY;
          chk_answer     = (uses_r[h] != '0) ? KCHK_WAIT : KCHK_OK;
        end
      end

      OP_KEY_DELETE: begin
        if (chk_handle_ok && (chk_handle >= GRANULE_W'(FIRST_SYS_GRANULE)
                              || (used_r[h] && owner_r[h] != chk_tenant))) begin
          chk_answer = KCHK_OWNER;
        end else if (!chk_handle_ok || !first_r[h] || !valid_r[h] || state_r[h] == KS_BUSY) begin
          chk_answer = KCHK_INVALID;
        end else begin
          chk_mark       = 1'b1;
          chk_mark_state = (uses_r[h] != '0) ? KS_PEND : KS_BUSY;
          chk_answer     = (uses_r[h] != '0) ? KCHK_WAIT : KCHK_OK;
        end
      end

      OP_NONE: begin
        chk_unmark = chk_handle_ok && first_r[h] && state_r[h] != KS_IDLE && owner_r[h] == chk_tenant;
      end

      default: begin
        if (chk_type == KT_NONE || (i_key_chk.key_in_buffer
                                    && (i_key_chk.op == OP_ECDH || i_key_chk.op == OP_X25519
                                        || i_key_chk.op == OP_ECDSA_SIGN))) begin
          chk_answer = KCHK_OK;
        end else if (chk_handle_ok && used_r[h] && owner_r[h] != chk_tenant
                     && owner_r[h] != SYSTEM_TAG) begin
          chk_answer = KCHK_OWNER;
        end else if (!chk_handle_ok || !first_r[h] || !valid_r[h] || type_r[h] != chk_type
                     || cls_r[h] != chk_cls || state_r[h] != KS_IDLE) begin
          chk_answer = KCHK_INVALID;
        end else if (lock_r[h]) begin
          chk_answer = KCHK_WAIT;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_key_chk_valid <= 1'b0;
      o_key_chk       <= KCHK_OK;
    end else begin
      o_key_chk_valid <= i_key_chk_valid && i_key_chk.op != OP_NONE;
      o_key_chk       <= chk_answer;
    end
  end

  // setup, delete, scrub and the system blobs
  logic sys_init;
  logic cmd_free;
  logic [GRANULE_W-1:0] cmd_base;
  logic [GRAN_COUNT_W-1:0] cmd_gran;
  logic [2:0] sys_req_index_r;
  logic [2:0] sys_done_count_r;
  logic sys_error_r;

  wdw_keys_cmd #(
      .SYS_WRITES(SYS_WRITES)
  ) u_cmd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_boot_done   (i_boot_done),
      .i_cmd_valid   (i_key_cmd_valid),
      .o_cmd_ready   (o_key_cmd_ready),
      .i_cmd         (i_key_cmd),
      .i_cmd_count   (count_r[i_key_cmd.handle]),
      .o_done_valid  (o_key_cmd_done_valid),
      .o_done_status (o_key_cmd_done_status),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req      (o_rd_req),
      .i_rd_valid    (i_rd_valid),
      .o_rd_ready    (o_rd_ready),
      .i_rd_data     (i_rd_data),
      .o_ram_req     (cmd_ram_req),
      .o_ram_we      (cmd_ram_we),
      .o_ram_addr    (cmd_ram_addr),
      .o_ram_wdata   (cmd_ram_wdata),
      .i_ram_grant   (cmd_ram_grant),
      .i_ram_rdata   (ram_rdata),
      .o_scrubbing   (o_scrubbing),
      .o_sys_init    (sys_init),
      .o_free        (cmd_free),
      .o_free_base   (cmd_base),
      .o_free_count  (cmd_gran)
  );

  // start-up key setups
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sys_req_valid  <= 1'b0;
      o_sys_req_handle <= '0;
      o_sys_req_cls    <= CLS_256;
      sys_req_index_r  <= '0;
      sys_done_count_r <= '0;
      sys_error_r      <= 1'b0;
    end else begin
      if (sys_init) begin
        sys_req_index_r <= '0;
        o_sys_req_valid <= 1'b1;
        o_sys_req_handle <= SYS_P256_P;
        o_sys_req_cls    <= CLS_256;
      end else if (o_sys_req_valid && i_sys_req_ready) begin
        sys_req_index_r <= sys_req_index_r + 3'd1;
        o_sys_req_valid <= 32'(sys_req_index_r) + 1 < SYS_KEYS;
        case (sys_req_index_r)
          3'd0: begin
            o_sys_req_handle <= SYS_P256_N;
            o_sys_req_cls    <= CLS_256;
          end
          3'd1: begin
            o_sys_req_handle <= SYS_P384_P;
            o_sys_req_cls    <= CLS_384;
          end
          3'd2: begin
            o_sys_req_handle <= SYS_P384_N;
            o_sys_req_cls    <= CLS_384;
          end
          default: begin
            o_sys_req_handle <= SYS_25519;
            o_sys_req_cls    <= CLS_256;
          end
        endcase
      end
      if (i_sys_done_valid) begin
        sys_done_count_r <= sys_done_count_r + 3'd1;
        if (!i_sys_done_ok) sys_error_r <= 1'b1;
      end
    end
  end

  assign o_sys_ready = 32'(sys_done_count_r) == SYS_KEYS && !sys_error_r;
  assign o_sys_error = sys_error_r;

  // metadata updates
  logic [NUM_GRANULES-1:0] free_range;

  always_comb begin
    for (int g = 0; g < NUM_GRANULES; g++) begin
      free_range[g] = cmd_free && GRANULE_W'(g) >= cmd_base
                   && 32'(g) < 32'(cmd_base) + 32'(cmd_gran);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r  <= '0;
      first_r <= '0;
      valid_r <= '0;
      owner_r <= '0;
      type_r  <= '{default: KT_NONE};
      cls_r   <= '{default: CLS_NONE};
      count_r <= '0;
      state_r <= '{default: KS_IDLE};
      uses_r  <= '0;
      lock_r  <= '0;
    end else begin
      // marks and claims from the key check
      if (i_key_chk_valid) begin
        if (chk_claim) begin
          for (int g = 0; g < NUM_GRANULES; g++) begin
            if (chk_range[g]) begin
              used_r[g]  <= 1'b1;
              owner_r[g] <= chk_tenant;
              first_r[g] <= GRANULE_W'(g) == chk_handle;
              valid_r[g] <= 1'b0;
            end
          end
          type_r[chk_handle]  <= i_key_chk.key_type;
          cls_r[chk_handle]   <= i_key_chk.cls;
          count_r[chk_handle] <= chk_count;
          state_r[chk_handle] <= KS_BUSY;
          uses_r[chk_handle]  <= '0;
          lock_r[chk_handle]  <= 1'b0;
        end
        if (chk_mark) state_r[chk_handle] <= chk_mark_state;
        if (chk_unmark) begin
          if (valid_r[chk_handle]) begin
            state_r[chk_handle] <= KS_IDLE;
          end else begin
            for (int g = 0; g < NUM_GRANULES; g++) begin
              if (GRANULE_W'(g) >= chk_handle && 32'(g) < 32'(chk_handle) + 32'(count_r[chk_handle])) begin
                used_r[g]  <= 1'b0;
                first_r[g] <= 1'b0;
                owner_r[g] <= '0;
              end
            end
            state_r[chk_handle] <= KS_IDLE;
          end
        end
      end

      // use counts and the blinding-pair lock
      if (i_key_use_valid && i_key_use.handle < GRANULE_W'(NUM_GRANULES)) begin
        if (i_key_use.acquire) begin
          if (uses_r[i_key_use.handle] != '1) begin
            uses_r[i_key_use.handle] <= uses_r[i_key_use.handle] + USE_W'(1);
          end
          if (i_key_use.lock) lock_r[i_key_use.handle] <= 1'b1;
        end else begin
          if (uses_r[i_key_use.handle] != '0) begin
            uses_r[i_key_use.handle] <= uses_r[i_key_use.handle] - USE_W'(1);
          end
          if (i_key_use.lock) lock_r[i_key_use.handle] <= 1'b0;
        end
      end

      // setup and delete
      if (o_key_cmd_ready && i_key_cmd_valid) begin
        if (i_key_cmd.cmd == KCMD_SETUP_BEGIN && i_key_cmd.tenant != SYSTEM_TAG) begin
          valid_r[i_key_cmd.handle] <= 1'b0;
          type_r[i_key_cmd.handle]  <= i_key_cmd.key_type;
          cls_r[i_key_cmd.handle]   <= i_key_cmd.cls;
          state_r[i_key_cmd.handle] <= KS_BUSY;
        end
        if (i_key_cmd.cmd == KCMD_SETUP_END && i_key_cmd.ok) begin
          valid_r[i_key_cmd.handle] <= 1'b1;
          state_r[i_key_cmd.handle] <= KS_IDLE;
        end
      end
      for (int g = 0; g < NUM_GRANULES; g++) begin
        if (free_range[g]) begin
          used_r[g]  <= 1'b0;
          first_r[g] <= 1'b0;
          valid_r[g] <= 1'b0;
          owner_r[g] <= '0;
          state_r[g] <= KS_IDLE;
          uses_r[g]  <= '0;
          lock_r[g]  <= 1'b0;
          type_r[g]  <= KT_NONE;
          count_r[g] <= '0;
        end
      end

      // system keys are under setup until their jobs finish
      if (sys_init) begin
        for (int k = 0; k < int'(SYS_KEYS); k++) begin
          logic [GRANULE_W-1:0] h;
          cls_e c;
          case (k)
            0: h = SYS_P256_P;
            1: h = SYS_P256_N;
            2: h = SYS_P384_P;
            3: h = SYS_P384_N;
            default: h = SYS_25519;
          endcase
          c = (k == 2 || k == 3) ? CLS_384 : CLS_256;
          used_r[h]  <= 1'b1;
          first_r[h] <= 1'b1;
          owner_r[h] <= SYSTEM_TAG;
          type_r[h]  <= KT_MOD;
          cls_r[h]   <= c;
          count_r[h] <= GRAN_COUNT_W'(key_granules(KT_MOD, c));
          state_r[h] <= KS_BUSY;
          if (c == CLS_384) begin
            used_r[h+1]  <= 1'b1;
            owner_r[h+1] <= SYSTEM_TAG;
          end
        end
      end
    end
  end

  // sequencer requests
  wdw_keys_seq u_seq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (!o_scrubbing),
      .i_key_req_valid (i_key_req_valid),
      .o_key_req_ready (o_key_req_ready),
      .i_key_req       (i_key_req),
      .i_type          (type_r),
      .i_cls           (cls_r),
      .o_key_done_valid(o_key_done_valid),
      .o_key_done_slot (o_key_done_slot),
      .o_bits_valid    (o_bits_valid),
      .i_bits_ready    (i_bits_ready),
      .o_bits          (o_bits),
      .o_xfer_valid    (o_xfer_valid),
      .i_xfer_ready    (i_xfer_ready),
      .o_xfer          (o_xfer),
      .i_xfer_rsp_valid(i_xfer_rsp_valid),
      .i_xfer_rsp      (i_xfer_rsp),
      .o_ram_req       (seq_ram_req),
      .o_ram_we        (seq_ram_we),
      .o_ram_addr      (seq_ram_addr),
      .o_ram_wdata     (seq_ram_wdata),
      .i_ram_grant     (seq_ram_grant),
      .i_ram_rdata     (ram_rdata),
      .i_flush_valid   (i_flush_valid),
      .i_flush_slot    (i_flush_slot),
      .o_pair_busy     (o_pair_busy),
      .o_pair_slot     (o_pair_slot)
  );

  // binary read port
  wdw_keys_krd u_krd (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_krd_valid(i_krd_valid),
      .i_krd      (i_krd),
      .i_used     (used_r),
      .i_type     (type_r),
      .i_cls      (cls_r),
      .o_ram_req  (krd_ram_req),
      .o_ram_addr (krd_ram_addr),
      .i_ram_grant(krd_ram_grant),
      .i_ram_rdata(ram_rdata),
      .o_krd_valid(o_krd_valid),
      .o_krd_data (o_krd_data)
  );

`ifndef SYNTHESIS
  a_check_answer_next_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_key_chk_valid && i_key_chk.op != OP_NONE |=> o_key_chk_valid)
  else $error("wdw_keys: key check not answered in one cycle");

  a_no_commands_while_scrubbing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_scrubbing |-> !o_key_cmd_ready && !o_key_req_ready)
  else $error("wdw_keys: request accepted during the scrub");

  a_owner_on_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r & ~used_r) == '0)
  else $error("wdw_keys: valid key on a free granule");

  a_sys_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sys_req_valid && !i_sys_req_ready |=> o_sys_req_valid && $stable(
      o_sys_req_handle
  ))
  else $error("wdw_keys: start-up request changed before it was taken");
`endif

endmodule
