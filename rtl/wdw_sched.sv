// the build options only shape the take checks in fetch
/* verilator lint_off UNUSEDPARAM */
module wdw_sched
  import wdw_pkg::*;
  import wdw_sched_pkg::*;
#(
    parameter  bit                        WDW_HAS_4096       = 1'b1,
    parameter  bit                        WDW_HAS_X25519     = 1'b1,
    // smaller in the formal harness only
    parameter  int unsigned               CPL_BUFFER_DEPTH   = CPL_DEPTH,
    parameter  int unsigned               CPL_BUFFER_RESERVE = CPL_RESERVE,
    parameter  int unsigned               QUEUES             = NUM_QUEUES,
    parameter  int unsigned               SEGS               = NUM_SEGS,
    parameter  int unsigned               DEFICIT_BITS       = DEFICIT_W,
    parameter  int unsigned               SLICE_BITS         = SLICE_W,
    parameter  logic        [SLICE_W-1:0] SLICE_FLOOR        = MIN_SLICE,
    parameter  logic        [SLICE_W-1:0] SLICE_START        = DEFAULT_SLICE,
    // swap allowance of the bounded-wait check, larger for a testbench with a slower sequencer model
    parameter  int unsigned               WAIT_SWAP_CYCLES   = 40,
    localparam int unsigned               QUEUE_BITS         = $clog2(QUEUES),
    localparam int unsigned               SLOTS              = 2 * SEGS,
    localparam int unsigned               CELLS              = SLOTS,
    localparam int unsigned               SLOT_BITS          = $clog2(SLOTS)
) (
    /* verilator lint_on UNUSEDPARAM */
    input logic i_clk,
    input logic i_rst_n,

    // the boot fields and global enable belong to fetch and fwd
    /* verilator lint_off UNUSEDSIGNAL */
    input global_cfg_t              i_global_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input queue_cfg_t  [QUEUES-1:0] i_queue_cfg,
    // wdw_csr also pulses a queue's abort once when a completion write of the queue fails, and
    // the pulse is handled like a write of CTRL.ABORT
    input logic        [QUEUES-1:0] i_queue_abort,
    input logic                     i_engine_ready,

    // fetch
    input  logic       [    QUEUES-1:0] i_head_valid,
    input  head_info_t [    QUEUES-1:0] i_head_info,
    output logic                        o_admit_valid,
    output logic       [QUEUE_BITS-1:0] o_admit_queue,
    input  logic                        i_desc_valid,
    // fetch has checked the reserved and length fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t                       i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [          15:0] i_desc_index,
    input  logic       [    QUEUES-1:0] i_cpl_space,
    output logic                        o_cpl_valid,
    input  logic                        i_cpl_ready,
    output cpl_req_t                    o_cpl,

    // key store
    output logic                         o_key_chk_valid,
    output key_chk_req_t                 o_key_chk,
    input  logic                         i_key_chk_valid,
    input  key_chk_e                     i_key_chk,
    output logic                         o_key_use_valid,
    output key_use_t                     o_key_use,
    output logic                         o_key_cmd_valid,
    input  logic                         i_key_cmd_ready,
    output key_cmd_t                     o_key_cmd,
    input  logic                         i_key_cmd_done_valid,
    input  status_e                      i_key_cmd_done_status,
    input  logic                         i_sys_req_valid,
    output logic                         o_sys_req_ready,
    input  logic         [GRANULE_W-1:0] i_sys_req_handle,
    input  cls_e                         i_sys_req_cls,
    output logic                         o_sys_done_valid,
    output logic                         o_sys_done_ok,

    // sequencers
    output logic                  o_job_start_valid,
    output job_t                  o_job_start,
    output logic      [SLOTS-1:0] o_ctx_run,
    output logic      [SLOTS-1:0] o_ctx_stop,
    output logic      [SLOTS-1:0] o_ctx_retire,
    input  logic      [SLOTS-1:0] i_ctx_done,
    input  status_e   [SLOTS-1:0] i_ctx_status,
    input  logic      [SLOTS-1:0] i_ctx_drained,
    input  logic      [SLOTS-1:0] i_ctx_ready,
    input  logic      [SLOTS-1:0] i_ctx_last,
    input  logic      [SLOTS-1:0] i_ctx_free,
    output ring_cfg_t             o_ring_cfg,

    // dma
    output logic     [    SLOTS-1:0][GEN_W-1:0] o_slot_gen,
    input  logic     [    SLOTS-1:0]            i_slot_busy,
    input  logic                                i_dma_err_valid,
    input  dma_err_t                            i_dma_err,
    output logic                                o_flush_valid,
    output logic     [SLOT_BITS-1:0]            o_flush_slot,

    // statistics events
    output logic [      SEGS-1:0] o_stat_seg_busy,
    output logic [     SLOTS-1:0] o_stat_swapped,
    output logic                  o_stat_charge_valid,
    output logic [QUEUE_BITS-1:0] o_stat_charge_queue,
    output logic [  CHARGE_W-1:0] o_stat_charge_amount,

    // running tenant job of each segment, for observation only
    output logic [SEGS-1:0]                 o_dbg_seg_valid,
    output logic [SEGS-1:0][QUEUE_BITS-1:0] o_dbg_seg_queue,

    // a blinding pair being written back from a slot's bank holds the slot like a transfer
    input logic                 i_pair_busy,
    input logic [SLOT_BITS-1:0] i_pair_slot
);



  localparam logic [SLOT_BITS-1:0] PEER_SLOT_BIT = SLOT_BITS'(SLOTS / 2);

  // slot records
  slot_state_e                             slot_state_r      [SLOTS];
  slot_job_t                               slot_job_r        [SLOTS];
  key_type_e                               slot_key_type_r   [SLOTS];
  logic        [     SLOTS-1:0]            slot_uses_key_r;
  logic        [     SLOTS-1:0]            slot_lock_r;
  logic        [     SLOTS-1:0]            slot_setup_r;
  logic        [     SLOTS-1:0]            slot_started_r;
  logic        [     SLOTS-1:0]            slot_start_pend_r;
  logic        [     SLOTS-1:0]            slot_stop_r;
  logic        [     SLOTS-1:0]            slot_fixed_r;
  status_e                                 slot_status_r     [SLOTS];
  logic        [     SLOTS-1:0]            slot_cmd_pend_r;
  logic        [     SLOTS-1:0]            slot_end_ok_r;
  logic        [     SLOTS-1:0][GEN_W-1:0] slot_gen_r;
  logic        [           1:0]            slot_wait_r       [SLOTS];
  logic        [     SLOTS-1:0]            slot_split_r;


  // admission
  adm_state_e                              adm_state_r;
  adm_kind_e                               adm_kind_r;
  logic        [QUEUE_BITS-1:0]            adm_queue_r;
  logic                                    adm_first_r;
  logic        [ SLOT_BITS-1:0]            adm_slot_r;
  logic        [      SEGS-1:0]            adm_mask_r;
  logic                                    adm_bankless_r;
  logic                                    adm_fail_r;
  logic        [    QUEUES-1:0]            took_r;
  logic        [    QUEUES-1:0]            held_r;
  cpl_req_t                                adm_cpl;

  // bankless jobs
  logic                                    bl_idle;
  logic                                    bl_cmd_pend;
  key_cmd_t                                bl_cmd;
  logic                                    bl_cpl_valid;
  cpl_req_t                                bl_cpl;

  // key command port
  logic                                    kc_busy_r;
  logic                                    kc_bankless_r;
  logic        [ SLOT_BITS-1:0]            kc_slot_r;
  logic                                    kc_valid_r;
  key_cmd_t                                kc_cmd_r;
  logic                                    kc_pick_valid;
  logic                                    kc_pick_bankless;
  logic        [ SLOT_BITS-1:0]            kc_pick_slot;

  // retirement
  logic                                    retire_valid;
  logic        [ SLOT_BITS-1:0]            retire_slot;

  // completion queue
  logic                                    cpl_push;
  cpl_req_t                                cpl_push_data;
  logic                                    cpl_space;
  logic                                    cpl_open;
  logic                                    record_push_r;

  // drr
  logic                                    expiry;
  logic        [    QUEUES-1:0]            positive;
  logic                                    cand_valid;
  logic        [QUEUE_BITS-1:0]            cand_queue;
  logic                                    cand_first;
  logic        [ SLOT_BITS-1:0]            cand_slot;
  logic        [      SEGS-1:0]            cand_mask;
  logic        [     CELLS-1:0]            res_cells;
  logic        [QUEUE_BITS-1:0]            res_queue;
  logic                                    refilling;
  logic                                    charge_valid;
  logic                                    charge_ready;
  logic        [ SLOT_BITS-1:0]            charge_slot;

  // head summaries
  need_e       [    QUEUES-1:0]            need;
  logic        [    QUEUES-1:0]            waiting;
  logic        [    QUEUES-1:0]            resident;
  logic        [    QUEUES-1:0][      7:0] weight;
  logic        [    QUEUES-1:0]            enable;

  for (genvar q = 0; q < QUEUES; q++) begin : g_head
    assign need[q] = head_need(i_head_info[q].op, i_head_info[q].cls, i_head_info[q].key_type);
    assign waiting[q] = i_head_valid[q] && !held_r[q] && !took_r[q];
    assign weight[q] = i_queue_cfg[q].weight;
    assign enable[q] = i_queue_cfg[q].enable;
  end

  // The head taken is the one its key check described, so the check request serves as its
  // summary and no second read by queue is made.
  key_chk_req_t adm_head;
  logic [RID_W-1:0] adm_rid;

  assign adm_head = o_key_chk;

  // the jobs of the slots as the sequencers take them, without the fields kept in the stores
  job_t slot_job[SLOTS];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_job[s]            = '0;
      slot_job[s].slot       = SLOT_W'(s);
      slot_job[s].gen        = slot_job_r[s].gen;
      slot_job[s].seg_mask   = slot_job_r[s].seg_mask;
      slot_job[s].cls        = slot_job_r[s].cls;
      slot_job[s].op         = slot_job_r[s].op;
      slot_job[s].queue      = slot_job_r[s].queue_id;
      slot_job[s].key_handle = slot_job_r[s].key_handle;
      slot_job[s].sys        = slot_job_r[s].sys;
    end
  end

  // bank cells
  logic [CELLS-1:0] cell_busy;
  logic [CELLS-1:0][RANK_W-1:0] cell_rank;
  logic [SLOTS-1:0][RANK_W-1:0] slot_rank;
  logic [SLOTS-1:0][CELLS-1:0] slot_cells;
  logic [SLOTS-1:0][QUEUE_BITS-1:0] slot_queue;

  // A finished job no longer makes its queue backlogged, so the queue earns no credit while the
  // record waits. The next job of the queue then meets the same deficit rules whatever the slice
  // phase was, which keeps constant-time jobs constant from issue to completion.
  always_comb begin
    cell_busy = '0;
    cell_rank = '0;
    resident  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_cells[s] = CELLS'(mask_cells(slot_job_r[s].seg_mask, s[0]));
      slot_queue[s] = QUEUE_BITS'(slot_job_r[s].queue_id);
      if (slot_state_r[s] != SLOT_FREE) begin
        cell_busy |= slot_cells[s];
        for (int c = 0; c < CELLS; c++) begin
          if (slot_cells[s][c]) cell_rank[c] = slot_rank[s];
        end
        if (!slot_job_r[s].sys && slot_state_r[s] != SLOT_FINISH && slot_state_r[s] != SLOT_RETIRE)
          resident[slot_queue[s]] = 1'b1;
      end
    end
  end

  // A split sign answers for its lead slot with both of its contexts. Its q half only ever runs
  // beside the lead, so the peer slot stays free in the slot records.
  logic    [SLOTS-1:0] ctx_done;
  logic    [SLOTS-1:0] ctx_drained;
  logic    [SLOTS-1:0] ctx_ready;
  logic    [SLOTS-1:0] ctx_last;
  logic    [SLOTS-1:0] ctx_free;
  logic    [SLOTS-1:0] slot_busy;
  status_e [SLOTS-1:0] ctx_status;
  logic    [SLOTS-1:0] swap_run;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [SLOT_BITS-1:0] peer;
      peer           = SLOT_BITS'(s) ^ PEER_SLOT_BIT;
      ctx_done[s]    = i_ctx_done[s];
      ctx_drained[s] = i_ctx_drained[s];
      ctx_ready[s]   = i_ctx_ready[s];
      ctx_last[s]    = i_ctx_last[s];
      ctx_free[s]    = i_ctx_free[s];
      slot_busy[s]   = i_slot_busy[s] || (i_pair_busy && i_pair_slot == SLOT_BITS'(s));
      ctx_status[s]  = i_ctx_status[s];
      if (slot_split_r[s]) begin
        ctx_done[s] = i_ctx_done[s] && i_ctx_done[peer];
        ctx_drained[s] = i_ctx_drained[s] && i_ctx_drained[peer];
        ctx_ready[s] = i_ctx_ready[s] || i_ctx_ready[peer];
        ctx_last[s] = (i_ctx_last[s] || i_ctx_done[s]) && (i_ctx_last[peer] || i_ctx_done[peer]);
        ctx_free[s] = i_ctx_free[s] && i_ctx_free[peer];
        slot_busy[s]   = i_slot_busy[s] || i_slot_busy[peer]
            || (i_pair_busy && (i_pair_slot == SLOT_BITS'(s) || i_pair_slot == peer));
        // a half stopped for the other's failure reports that failure
        if (i_ctx_status[s] == ST_OK || (i_ctx_status[s] == ST_ABORTED && i_ctx_status[peer] != ST_OK))
          ctx_status[s] = i_ctx_status[peer];
      end
    end
  end

  // slot summaries for the hand-over
  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] resident_slot;
  logic [SLOTS-1:0] slot_positive;
  logic [SLOTS-1:0] slot_sys;
  logic [SLOTS-1:0][SEGS-1:0] slot_masks;
  logic [SLOTS-1:0] holding;
  logic [CHARGE_W-1:0] charge_amount;
  logic [SLOTS-1:0] charge_pend;
  logic [SLOTS-1:0] drain;
  logic charge_idle;
  logic [SLOTS-1:0] swapped;
  logic [SLOTS-1:0] eligible;
  logic charged_valid;
  logic [QUEUE_BITS-1:0] charged_queue;
  logic [CHARGE_W-1:0] charged_amount;

  wdw_sched_drr #(
      .QUEUES      (QUEUES),
      .SEGS        (SEGS),
      .DEFICIT_BITS(DEFICIT_BITS)
  ) u_drr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_weight       (weight),
      .i_enable       (enable),
      .i_quantum      (i_global_cfg.quantum[23:0]),
      .i_waiting      (waiting),
      .i_need         (need),
      .i_resident     (resident),
      .i_cell_free    (~cell_busy),
      .i_cell_busy    (cell_busy),
      .i_cell_rank    (cell_rank),
      .i_charge_valid (charge_valid),
      .o_charge_ready (charge_ready),
      .o_charge_idle  (charge_idle),
      .i_charge_queue (QUEUE_BITS'(slot_job_r[charge_slot].queue_id)),
      .i_charge_amount(charge_amount),
      .i_hold         (adm_state_r != ADM_IDLE || expiry),
      .i_admit_valid  (o_admit_valid && adm_kind_r == KIND_ADMIT),
      .i_admit_queue  (o_admit_queue),
      .i_admit_first  (adm_first_r),
      .o_cand_valid   (cand_valid),
      .o_cand_queue   (cand_queue),
      .o_cand_first   (cand_first),
      .o_cand_slot    (cand_slot),
      .o_cand_mask    (cand_mask),
      .o_res_cells    (res_cells),
      .o_res_queue    (res_queue),
      .o_positive     (positive),
      .i_slot_queue   (slot_queue),
      .o_rank         (slot_rank),
      .o_refilling    (refilling),
      .o_paid_valid   (charged_valid),
      .o_paid_queue   (charged_queue),
      .o_paid_amount  (charged_amount)
  );

  // slices, hand-over and lane-cycle accounts
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      resident_slot[s] = slot_state_r[s] == SLOT_RUN;
      live[s] = resident_slot[s] && slot_started_r[s] && !ctx_done[s];
      slot_sys[s] = slot_job_r[s].sys;
      slot_positive[s] = slot_job_r[s].sys || positive[slot_queue[s]]
          || (slot_cells[s] & res_cells) != '0;
      slot_masks[s] = SEGS'(slot_job_r[s].seg_mask);
    end
  end

  wdw_sched_swap #(
      .SEGS       (SEGS),
      .SLICE_FLOOR(SLICE_FLOOR),
      .SLICE_START(SLICE_START),
      .SLICE_BITS (SLICE_BITS)
  ) u_swap (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slice        (i_global_cfg.slice),
      .i_resident     (resident_slot),
      .i_live         (live),
      .i_stop         (slot_stop_r),
      .i_sys          (slot_sys),
      .i_positive     (slot_positive),
      .i_rank         (slot_rank),
      .i_seg_mask     (slot_masks),
      .i_ctx_done     (ctx_done),
      .i_ctx_drained  (ctx_drained),
      .i_ctx_ready    (ctx_ready),
      .i_ctx_last     (ctx_last),
      .o_run          (swap_run),
      .o_drain        (drain),
      .o_holding      (holding),
      .o_expiry       (expiry),
      .o_charge_valid (charge_valid),
      .i_charge_ready (charge_ready),
      .i_charge_idle  (charge_idle),
      .o_charge_slot  (charge_slot),
      .o_charge_amount(charge_amount),
      .o_charge_pend  (charge_pend),
      .o_swapped      (swapped),
      .o_eligible     (eligible)
  );

  // ring joins follow the jobs that hold their segments
  always_comb begin
    o_ring_cfg = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (swap_run[s] || drain[s]) begin
        case (slot_job_r[s].seg_mask)
          4'b0011: o_ring_cfg.join_low = 1'b1;
          4'b1100: o_ring_cfg.join_high = 1'b1;
          4'b1111: begin
            if (slot_split_r[s]) begin
              o_ring_cfg.join_low  = 1'b1;
              o_ring_cfg.join_high = 1'b1;
            end else begin
              o_ring_cfg.join_all = 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // the q half of a split sign follows its lead
  always_comb begin
    o_ctx_run  = swap_run;
    o_ctx_stop = slot_stop_r;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_split_r[s]) begin
        o_ctx_run[SLOT_BITS'(s)^PEER_SLOT_BIT]  = swap_run[s];
        o_ctx_stop[SLOT_BITS'(s)^PEER_SLOT_BIT] = slot_stop_r[s];
      end
    end
  end

  // job starts, one a cycle
  logic start_valid;
  logic [SLOT_BITS-1:0] start_slot;

  always_comb begin
    start_valid = 1'b0;
    start_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_start_pend_r[s]) begin
        start_valid = 1'b1;
        start_slot  = SLOT_BITS'(s);
      end
    end
  end

  // an RSA_CRT context works in the half class, and each half of a split job on its own pair
  job_t start_job;
  job_t start_job_r;
  logic [SLOT_BITS-1:0] start_lead;
  logic [SLOT_BITS-1:0] start_source;

  always_comb begin
    start_lead   = start_slot & ~PEER_SLOT_BIT;
    start_source = start_slot;
    start_job    = slot_job[start_slot];
    if (slot_split_r[start_lead]) begin
      start_source       = start_lead;
      start_job          = slot_job[start_lead];
      start_job.slot     = SLOT_W'(start_slot);
      start_job.gen      = slot_gen_r[start_slot];
      start_job.seg_mask = start_slot[SLOT_BITS-1] ? 4'b1100 : 4'b0011;
    end
    if (crt_job(start_job.op, slot_key_type_r[start_lead]))
      start_job.cls = sign_half_cls(start_job.cls);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_job_start_valid <= 1'b0;
      start_job_r       <= '0;
    end else begin
      o_job_start_valid <= start_valid;
      start_job_r       <= start_job;
    end
  end

  // Descriptor fields, tenant and requester ID of the slots. A tenant job writes them with its
  // descriptor and a start-up setup at its admission.
  localparam int unsigned STORE_DEPTH = 64;
  localparam int unsigned STORE_WORD = 64;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int unsigned DESC_WORDS = ($bits(slot_desc_t) + STORE_WORD - 1) / STORE_WORD;
  localparam int unsigned RECORD_WORDS = ($bits(slot_record_t) + STORE_WORD - 1) / STORE_WORD;

  logic desc_write;
  logic store_write;
  logic desc_read;
  logic [SLOT_BITS-1:0] desc_read_slot;
  slot_desc_t desc_in;
  slot_record_t record_in;
  logic [DESC_WORDS*STORE_WORD-1:0] desc_wr_data;
  logic [RECORD_WORDS*STORE_WORD-1:0] record_wr_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DESC_WORDS*STORE_WORD-1:0] desc_rd_data;
  logic [RECORD_WORDS*STORE_WORD-1:0] record_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_desc_t slot_desc;
  slot_record_t slot_record;
  logic record_read;
  logic kc_take;

  assign desc_write  = adm_state_r == ADM_DESC && i_desc_valid && !adm_fail_r && !adm_bankless_r;
  assign store_write = desc_write || o_sys_req_ready;

  always_comb begin
    desc_in = '0;
    if (o_sys_req_ready) begin
      desc_in.tenant = SYSTEM_TAG;
      desc_in.rid    = i_global_cfg.sys_rid;
    end else begin
      desc_in.tenant   = adm_head.tenant;
      desc_in.rid      = adm_rid;
      desc_in.flags    = i_desc.flags;
      desc_in.exp_bits = i_desc.exp_bits;
      desc_in.in_addr  = i_desc.in_addr;
      desc_in.out_addr = i_desc.out_addr;
    end
    record_in.index  = i_desc_index;
    record_in.cookie = i_desc.cookie;
  end

  assign desc_wr_data   = (DESC_WORDS * STORE_WORD)'(desc_in);
  assign record_wr_data = (RECORD_WORDS * STORE_WORD)'(record_in);

  // a context start reads the fields and a key command its own, a start first
  assign desc_read      = start_valid || (kc_take && !kc_pick_bankless);
  assign desc_read_slot = start_valid ? start_source : kc_pick_slot;

  for (genvar word = 0; word < DESC_WORDS; word++) begin : g_desc_store
    wdw_ram_1r1w #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(STORE_WORD)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (store_write),
        .i_wr_addr(STORE_ADDR_W'(adm_slot_r)),
        .i_wr_data(desc_wr_data[word*STORE_WORD+:STORE_WORD]),
        .i_rd_en  (desc_read),
        .i_rd_addr(STORE_ADDR_W'(desc_read_slot)),
        .o_rd_data(desc_rd_data[word*STORE_WORD+:STORE_WORD])
    );
  end

  for (genvar word = 0; word < RECORD_WORDS; word++) begin : g_record_store
    wdw_ram_1r1w #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(STORE_WORD)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (desc_write),
        .i_wr_addr(STORE_ADDR_W'(adm_slot_r)),
        .i_wr_data(record_wr_data[word*STORE_WORD+:STORE_WORD]),
        .i_rd_en  (record_read),
        .i_rd_addr(STORE_ADDR_W'(retire_slot)),
        .o_rd_data(record_rd_data[word*STORE_WORD+:STORE_WORD])
    );
  end

  assign slot_desc   = slot_desc_t'(desc_rd_data[$bits(slot_desc_t)-1:0]);
  assign slot_record = slot_record_t'(record_rd_data[$bits(slot_record_t)-1:0]);

  // the store answers in the cycle after the start
  always_comb begin
    o_job_start          = start_job_r;
    o_job_start.tenant   = slot_desc.tenant;
    o_job_start.rid      = slot_desc.rid;
    o_job_start.flags    = slot_desc.flags;
    o_job_start.exp_bits = slot_desc.exp_bits;
    o_job_start.in_addr  = slot_desc.in_addr;
    o_job_start.out_addr = slot_desc.out_addr;
  end

  // completion queue
  wdw_sched_cpl #(
      .DEPTH  (CPL_BUFFER_DEPTH),
      .RESERVE(CPL_BUFFER_RESERVE),
      .QUEUES (QUEUES)
  ) u_cpl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (cpl_push),
      .i_pending    (record_push_r),
      .i_push_data  (cpl_push_data),
      .o_space      (cpl_space),
      .o_open       (cpl_open),
      .i_queue_space(i_cpl_space),
      .o_valid      (o_cpl_valid),
      .i_ready      (i_cpl_ready),
      .o_data       (o_cpl)
  );

  // retirement, one slot a cycle
  logic acquire_now;
  logic retire_key_free;
  // the q half of a split sign is flushed in the cycle after its lead
  logic flush_peer_r;
  logic [SLOT_BITS-1:0] flush_peer_slot_r;

  // a job whose ring cannot take its record now stays in its slot once the buffer is down to
  // its reserve
  logic [SLOTS-1:0] retire_room;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      retire_room[s] = slot_job_r[s].sys || (cpl_space && (cpl_open || i_cpl_space[slot_queue[s]]));
    end
  end

  always_comb begin
    retire_valid = 1'b0;
    retire_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_state_r[s] == SLOT_FINISH && !slot_busy[s] && retire_room[s]
          && (!slot_uses_key_r[s] || retire_key_free) && !flush_peer_r) begin
        retire_valid = 1'b1;
        retire_slot  = SLOT_BITS'(s);
      end
    end
  end

  // The record of a retired job is pushed in the next cycle, when the store has answered. The
  // buffer counts it as held from the retirement on.
  logic [QUEUE_W-1:0] record_queue_r;
  status_e record_status_r;

  assign record_read = retire_valid && !slot_job_r[retire_slot].sys;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_push_r   <= 1'b0;
      record_queue_r  <= '0;
      record_status_r <= ST_OK;
    end else begin
      record_push_r   <= record_read;
      record_queue_r  <= slot_job_r[retire_slot].queue_id;
      record_status_r <= slot_status_r[retire_slot];
    end
  end

  // bankless and failed heads share the completion queue behind retirement
  logic bl_push;
  logic adm_push;

  assign bl_push = bl_cpl_valid && !retire_valid && !record_push_r && cpl_space;
  assign adm_push = adm_state_r == ADM_FAIL && !retire_valid && !record_push_r && !bl_push
      && cpl_space;
  assign cpl_push = record_push_r || bl_push || adm_push;

  always_comb begin
    if (record_push_r) begin
      cpl_push_data.queue  = record_queue_r;
      cpl_push_data.index  = slot_record.index;
      cpl_push_data.cookie = slot_record.cookie;
      cpl_push_data.status = record_status_r;
    end else if (bl_push) begin
      cpl_push_data = bl_cpl;
    end else begin
      cpl_push_data = adm_cpl;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctx_retire      <= '0;
      o_flush_valid     <= 1'b0;
      o_flush_slot      <= '0;
      o_sys_done_valid  <= 1'b0;
      o_sys_done_ok     <= 1'b0;
      flush_peer_r      <= 1'b0;
      flush_peer_slot_r <= '0;
    end else begin
      o_ctx_retire      <= '0;
      o_flush_valid     <= retire_valid || flush_peer_r;
      o_flush_slot      <= flush_peer_r ? flush_peer_slot_r : retire_slot;
      o_sys_done_valid  <= retire_valid && slot_job_r[retire_slot].sys;
      o_sys_done_ok     <= slot_status_r[retire_slot] == ST_OK;
      flush_peer_r      <= retire_valid && slot_split_r[retire_slot];
      flush_peer_slot_r <= retire_slot ^ PEER_SLOT_BIT;
      if (retire_valid && slot_started_r[retire_slot]) o_ctx_retire[retire_slot] <= 1'b1;
      if (retire_valid && slot_split_r[retire_slot] && slot_started_r[retire_slot^PEER_SLOT_BIT])
        o_ctx_retire[retire_slot^PEER_SLOT_BIT] <= 1'b1;
    end
  end

  // key uses: acquire at admission, release at retirement
  logic acquire_uses;

  assign acquire_uses = uses_key(adm_head.op, adm_head.key_in_buffer);
  // taken with the head, so an admission dropped with its head acquires nothing
  assign acquire_now = o_admit_valid && adm_kind_r == KIND_ADMIT && !adm_fail_r && acquire_uses;
  assign retire_key_free = !acquire_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_key_use_valid <= 1'b0;
      o_key_use       <= '0;
    end else if (acquire_now) begin
      o_key_use_valid <= 1'b1;
      o_key_use.acquire <= 1'b1;
      o_key_use.lock <= adm_head.op == OP_RSA_SIGN;
      o_key_use.handle <= adm_head.handle;
    end else if (retire_valid && slot_uses_key_r[retire_slot]) begin
      o_key_use_valid <= 1'b1;
      o_key_use.acquire <= 1'b0;
      o_key_use.lock <= slot_lock_r[retire_slot];
      o_key_use.handle <= slot_job_r[retire_slot].key_handle;
    end else begin
      o_key_use_valid <= 1'b0;
    end
  end

  // key commands, one in flight
  key_cmd_t kc_pick;

  always_comb begin
    kc_pick_valid    = 1'b0;
    kc_pick_bankless = 1'b0;
    kc_pick_slot     = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_cmd_pend_r[s]) begin
        kc_pick_valid = 1'b1;
        kc_pick_slot  = SLOT_BITS'(s);
      end
    end
    if (!kc_pick_valid && bl_cmd_pend) begin
      kc_pick_valid    = 1'b1;
      kc_pick_bankless = 1'b1;
    end
    kc_pick = '0;
    if (kc_pick_bankless) begin
      kc_pick = bl_cmd;
    end else begin
      kc_pick.cmd = (slot_state_r[kc_pick_slot] == SLOT_END) ? KCMD_SETUP_END : KCMD_SETUP_BEGIN;
      kc_pick.ok = slot_end_ok_r[kc_pick_slot];
      kc_pick.key_type = slot_key_type_r[kc_pick_slot];
      kc_pick.cls = slot_job_r[kc_pick_slot].cls;
      kc_pick.handle = slot_job_r[kc_pick_slot].key_handle;
      kc_pick.slot = SLOT_W'(kc_pick_slot);
      kc_pick.gen = slot_gen_r[kc_pick_slot];
    end
  end

  // A slot command shares the read of the descriptor store with the context starts and waits a
  // cycle behind a start. Its tenant, requester ID and blob address arrive from the store in the
  // cycle after the take.
  logic kc_fill_r;

  assign kc_take = !kc_busy_r && kc_pick_valid && (kc_pick_bankless || !start_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kc_busy_r     <= 1'b0;
      kc_bankless_r <= 1'b0;
      kc_slot_r     <= '0;
      kc_valid_r    <= 1'b0;
      kc_cmd_r      <= '0;
      kc_fill_r     <= 1'b0;
    end else begin
      kc_fill_r <= kc_take && !kc_pick_bankless;
      if (kc_take) begin
        kc_busy_r     <= 1'b1;
        kc_bankless_r <= kc_pick_bankless;
        kc_slot_r     <= kc_pick_slot;
        kc_valid_r    <= 1'b1;
        kc_cmd_r      <= kc_pick;
      end else begin
        if (kc_fill_r) begin
          kc_cmd_r.tenant    <= slot_desc.tenant;
          kc_cmd_r.rid       <= slot_desc.rid;
          kc_cmd_r.blob_addr <= slot_desc.in_addr;
        end
        if (kc_valid_r && i_key_cmd_ready) kc_valid_r <= 1'b0;
        if (i_key_cmd_done_valid) kc_busy_r <= 1'b0;
      end
    end
  end

  assign o_key_cmd_valid = kc_valid_r;

  always_comb begin
    o_key_cmd = kc_cmd_r;
    if (kc_fill_r) begin
      o_key_cmd.tenant    = slot_desc.tenant;
      o_key_cmd.rid       = slot_desc.rid;
      o_key_cmd.blob_addr = slot_desc.in_addr;
    end
  end

  logic kc_done_slot;
  logic kc_done_bankless;

  assign kc_done_slot     = i_key_cmd_done_valid && kc_busy_r && !kc_bankless_r;
  assign kc_done_bankless = i_key_cmd_done_valid && kc_busy_r && kc_bankless_r;

  wdw_sched_bankless #(
      .QUEUES(QUEUES)
  ) u_bankless (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (o_admit_valid && adm_kind_r == KIND_PROBE && adm_bankless_r && !adm_fail_r),
      .i_queue      (adm_queue_r),
      .i_op         (adm_head.op),
      .i_key_type   (adm_head.key_type),
      .i_cls        (adm_head.cls),
      .i_handle     (adm_head.handle),
      .i_tenant     (adm_head.tenant),
      .i_rid        (adm_rid),
      .i_desc_valid (i_desc_valid),
      .i_desc_addr  (i_desc.in_addr),
      .i_desc_index (i_desc_index),
      .i_desc_cookie(i_desc.cookie),
      .i_queue_abort(i_queue_abort),
      .o_idle       (bl_idle),
      .o_cmd_pend   (bl_cmd_pend),
      .o_cmd        (bl_cmd),
      .i_cmd_take   (kc_take && kc_pick_bankless),
      .i_cmd_done   (kc_done_bankless),
      .i_cmd_status (i_key_cmd_done_status),
      .o_cpl_valid  (bl_cpl_valid),
      .o_cpl        (bl_cpl),
      .i_cpl_take   (bl_push)
  );

  // admission
  logic unmark_pending;
  logic [QUEUES-1:0][TENANT_W-1:0] tenant;
  logic [QUEUES-1:0][RID_W-1:0] rid;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      tenant[q] = i_queue_cfg[q].tenant;
      rid[q]    = i_queue_cfg[q].rid;
    end
  end

  wdw_sched_admit #(
      .QUEUES(QUEUES),
      .SEGS  (SEGS)
  ) u_admit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_engine_ready  (i_engine_ready),
      .i_tenant        (tenant),
      .i_rid           (rid),
      .i_head_valid    (i_head_valid),
      .i_head_info     (i_head_info),
      .i_cand_valid    (cand_valid),
      .i_cand_queue    (cand_queue),
      .i_cand_first    (cand_first),
      .i_cand_slot     (cand_slot),
      .i_cand_mask     (cand_mask),
      .i_refilling     (refilling),
      .i_cell_busy     (cell_busy),
      .i_res_cells     (res_cells),
      .i_res_queue     (res_queue),
      .i_bankless_idle (bl_idle),
      .i_cpl_space     (cpl_space),
      .i_sys_req_valid (i_sys_req_valid),
      .i_sys_req_cls   (i_sys_req_cls),
      .o_sys_req_ready (o_sys_req_ready),
      .o_key_chk_valid (o_key_chk_valid),
      .o_key_chk       (o_key_chk),
      .i_key_chk_valid (i_key_chk_valid),
      .i_key_chk       (i_key_chk),
      .i_key_event     ((o_key_use_valid && !o_key_use.acquire) || i_key_cmd_done_valid),
      .o_admit_valid   (o_admit_valid),
      .o_admit_queue   (o_admit_queue),
      .i_desc_valid    (i_desc_valid),
      .i_desc_cookie   (i_desc.cookie),
      .i_desc_index    (i_desc_index),
      .o_state         (adm_state_r),
      .o_kind          (adm_kind_r),
      .o_queue         (adm_queue_r),
      .o_first         (adm_first_r),
      .o_slot          (adm_slot_r),
      .o_mask          (adm_mask_r),
      .o_bankless      (adm_bankless_r),
      .o_fail          (adm_fail_r),
      .o_fail_cpl      (adm_cpl),
      .o_rid           (adm_rid),
      .i_fail_taken    (adm_push),
      .o_took          (took_r),
      .o_held          (held_r),
      .o_unmark_pending(unmark_pending)
  );

  // slot records
  logic [SLOT_BITS-1:0] sys_slot;
  logic adm_split;

  assign adm_split = crt_split(adm_head.op, adm_head.cls, adm_head.key_type);

  assign sys_slot  = adm_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_state_r      <= '{default: SLOT_FREE};
      slot_job_r        <= '{default: slot_job_t'(0)};
      slot_key_type_r   <= '{default: KT_NONE};
      slot_uses_key_r   <= '0;
      slot_lock_r       <= '0;
      slot_setup_r      <= '0;
      slot_started_r    <= '0;
      slot_start_pend_r <= '0;
      slot_stop_r       <= '0;
      slot_fixed_r      <= '0;
      slot_status_r     <= '{default: ST_OK};
      slot_cmd_pend_r   <= '0;
      slot_end_ok_r     <= '0;
      slot_gen_r        <= '0;
      slot_wait_r       <= '{default: '0};
      slot_split_r      <= '0;
    end else begin
      // admission of a tenant job
      if (o_admit_valid && adm_kind_r == KIND_ADMIT && !adm_fail_r) begin
        slot_state_r[adm_slot_r]          <= SLOT_DESC;
        slot_gen_r[adm_slot_r]            <= slot_gen_r[adm_slot_r] + GEN_W'(1);
        slot_job_r[adm_slot_r]            <= '0;
        slot_job_r[adm_slot_r].gen        <= slot_gen_r[adm_slot_r] + GEN_W'(1);
        slot_job_r[adm_slot_r].seg_mask   <= NUM_SEGS'(adm_mask_r);
        slot_job_r[adm_slot_r].cls        <= adm_head.cls;
        slot_job_r[adm_slot_r].op         <= adm_head.op;
        slot_job_r[adm_slot_r].queue_id   <= QUEUE_W'(adm_queue_r);
        slot_job_r[adm_slot_r].key_handle <= adm_head.handle;
        slot_key_type_r[adm_slot_r]       <= adm_head.key_type;
        slot_uses_key_r[adm_slot_r]       <= acquire_uses;
        slot_lock_r[adm_slot_r]           <= adm_head.op == OP_RSA_SIGN;
        slot_setup_r[adm_slot_r]          <= adm_head.op == OP_KEY_SETUP;
        slot_started_r[adm_slot_r]        <= 1'b0;
        slot_stop_r[adm_slot_r]           <= 1'b0;
        slot_fixed_r[adm_slot_r]          <= 1'b0;
        slot_status_r[adm_slot_r]         <= ST_OK;
        slot_end_ok_r[adm_slot_r]         <= 1'b0;
        slot_split_r[adm_slot_r]          <= adm_split;

        if (adm_split) begin
          slot_gen_r[adm_slot_r^PEER_SLOT_BIT] <= slot_gen_r[adm_slot_r^PEER_SLOT_BIT] + GEN_W'(1);
          slot_started_r[adm_slot_r^PEER_SLOT_BIT] <= 1'b0;
        end
      end

      // admission of a start-up key setup
      if (o_sys_req_ready) begin
        slot_state_r[sys_slot]          <= SLOT_BEGIN;
        slot_cmd_pend_r[sys_slot]       <= 1'b1;
        slot_gen_r[sys_slot]            <= slot_gen_r[sys_slot] + GEN_W'(1);
        slot_job_r[sys_slot]            <= '0;
        slot_job_r[sys_slot].gen        <= slot_gen_r[sys_slot] + GEN_W'(1);
        slot_job_r[sys_slot].seg_mask   <= NUM_SEGS'(adm_mask_r);
        slot_job_r[sys_slot].cls        <= i_sys_req_cls;
        slot_job_r[sys_slot].op         <= OP_SYS_SETUP;
        slot_job_r[sys_slot].key_handle <= i_sys_req_handle;
        slot_job_r[sys_slot].sys        <= 1'b1;
        slot_key_type_r[sys_slot]       <= KT_MOD;
        slot_uses_key_r[sys_slot]       <= 1'b0;
        slot_lock_r[sys_slot]           <= 1'b0;
        slot_setup_r[sys_slot]          <= 1'b1;
        slot_started_r[sys_slot]        <= 1'b0;
        slot_stop_r[sys_slot]           <= 1'b0;
        slot_fixed_r[sys_slot]          <= 1'b0;
        slot_status_r[sys_slot]         <= ST_OK;
        slot_end_ok_r[sys_slot]         <= 1'b0;
        slot_split_r[sys_slot]          <= 1'b0;
      end

      // descriptor of an admitted job
      if (desc_write) begin
        if (slot_setup_r[adm_slot_r]) begin
          slot_state_r[adm_slot_r]    <= SLOT_BEGIN;
          slot_cmd_pend_r[adm_slot_r] <= 1'b1;
        end else begin
          slot_state_r[adm_slot_r]      <= SLOT_RUN;
          slot_start_pend_r[adm_slot_r] <= !slot_stop_r[adm_slot_r];
          if (slot_split_r[adm_slot_r])
            slot_start_pend_r[adm_slot_r^PEER_SLOT_BIT] <= !slot_stop_r[adm_slot_r];
        end
      end

      for (int s = 0; s < SLOTS; s++) begin
        // key command results
        if (kc_take && !kc_pick_bankless && kc_pick_slot == SLOT_BITS'(s))
          slot_cmd_pend_r[s] <= 1'b0;
        if (kc_done_slot && kc_slot_r == SLOT_BITS'(s)) begin
          if (slot_state_r[s] == SLOT_BEGIN) begin
            if (i_key_cmd_done_status == ST_OK && !slot_stop_r[s]) begin
              slot_state_r[s]      <= SLOT_RUN;
              slot_start_pend_r[s] <= 1'b1;
              if (slot_split_r[s]) slot_start_pend_r[SLOT_BITS'(s)^PEER_SLOT_BIT] <= 1'b1;
            end else begin
              slot_state_r[s]    <= SLOT_END;
              slot_end_ok_r[s]   <= 1'b0;
              slot_cmd_pend_r[s] <= 1'b1;
              if (!slot_fixed_r[s]) begin
                slot_fixed_r[s] <= 1'b1;
                slot_status_r[s] <= slot_stop_r[s] && i_key_cmd_done_status == ST_OK
                                  ? ST_ABORTED : i_key_cmd_done_status;
              end
            end
          end else if (slot_state_r[s] == SLOT_END) begin
            slot_state_r[s] <= SLOT_FINISH;
          end
        end

        // context start
        if (start_valid && start_slot == SLOT_BITS'(s)) begin
          slot_start_pend_r[s] <= 1'b0;
          slot_started_r[s]    <= 1'b1;
        end

        // finished program
        if (slot_state_r[s] == SLOT_RUN && slot_started_r[s] && !slot_start_pend_r[s]
            && ctx_done[s] && !holding[s]) begin
          if (!slot_fixed_r[s]) begin
            slot_fixed_r[s]  <= 1'b1;
            slot_status_r[s] <= slot_setup_r[s] ? setup_status(ctx_status[s]) : ctx_status[s];
          end
          if (slot_setup_r[s]) begin
            slot_state_r[s]    <= SLOT_END;
            slot_end_ok_r[s]   <= !slot_fixed_r[s] && i_ctx_status[s] == ST_OK;
            slot_cmd_pend_r[s] <= 1'b1;
          end else begin
            slot_state_r[s] <= SLOT_FINISH;
          end
        end

        // stopped before the context was loaded
        if (slot_state_r[s] == SLOT_RUN && !slot_started_r[s] && !slot_start_pend_r[s]
            && slot_stop_r[s]) begin
          slot_state_r[s] <= SLOT_FINISH;
        end

        // retirement
        if (retire_valid && retire_slot == SLOT_BITS'(s)) begin
          slot_state_r[s] <= SLOT_RETIRE;
          slot_wait_r[s]  <= '0;
        end
        if (slot_state_r[s] == SLOT_RETIRE) begin
          if (slot_wait_r[s] != 2'd3) slot_wait_r[s] <= slot_wait_r[s] + 2'd1;
          // the last charge names its queue through the slot, so the slot stays until it is taken
          if (((slot_wait_r[s] >= 2'(DRAIN_GUARD) && ctx_free[s]) || !slot_started_r[s])
              && !charge_pend[s]) begin
            slot_state_r[s]   <= SLOT_FREE;
            slot_started_r[s] <= 1'b0;
            slot_stop_r[s]    <= 1'b0;
            slot_split_r[s]   <= 1'b0;
            if (slot_split_r[s]) slot_started_r[SLOT_BITS'(s)^PEER_SLOT_BIT] <= 1'b0;
          end
        end

        // a half that fails stops the other, so no output is written
        if (slot_state_r[s] == SLOT_RUN && slot_split_r[s] && ((i_ctx_done[s] && i_ctx_status[s] != ST_OK)
            || (i_ctx_done[SLOT_BITS'(s)^PEER_SLOT_BIT] && i_ctx_status[SLOT_BITS'(s)^PEER_SLOT_BIT] != ST_OK))) begin
          slot_stop_r[s] <= 1'b1;
        end

        // dma errors and aborts
        if (slot_state_r[s] != SLOT_FREE && slot_state_r[s] != SLOT_RETIRE) begin
          if (i_dma_err_valid && i_dma_err.tag.is_job && ((i_dma_err.tag.slot == SLOT_W'(s)
              && i_dma_err.tag.gen == slot_gen_r[s]) || (slot_split_r[s]
              && i_dma_err.tag.slot == SLOT_W'(SLOT_BITS'(s) ^ PEER_SLOT_BIT)
              && i_dma_err.tag.gen == slot_gen_r[SLOT_BITS'(s)^PEER_SLOT_BIT]))) begin
            slot_stop_r[s] <= 1'b1;
            if (!slot_fixed_r[s]) begin
              slot_fixed_r[s]  <= 1'b1;
              slot_status_r[s] <= i_dma_err.write ? ST_DMA_WRITE : ST_DMA_READ;
            end
          end
          if (!slot_job_r[s].sys && i_queue_abort[slot_queue[s]]
              && slot_state_r[s] != SLOT_FINISH) begin
            slot_stop_r[s] <= 1'b1;
            if (!slot_started_r[s] && !slot_fixed_r[s]) begin
              slot_fixed_r[s]  <= 1'b1;
              slot_status_r[s] <= ST_ABORTED;
            end
          end
        end
      end
    end
  end

  assign o_slot_gen = slot_gen_r;

  // statistics events, a cycle late
  logic [SEGS-1:0] seg_busy;

  always_comb begin
    seg_busy = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (o_ctx_run[s] || drain[s]) seg_busy |= slot_masks[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat_seg_busy     <= '0;
      o_stat_swapped      <= '0;
      o_stat_charge_valid <= 1'b0;
    end else begin
      o_stat_seg_busy     <= seg_busy;
      o_stat_swapped      <= swapped;
      o_stat_charge_valid <= charged_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_stat_charge_queue  <= charged_queue;
    o_stat_charge_amount <= charged_amount;
  end

  // running queue of each segment
  logic [SEGS-1:0] dbg_valid;
  logic [SEGS-1:0][QUEUE_BITS-1:0] dbg_queue;

  always_comb begin
    dbg_valid = '0;
    dbg_queue = '0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int seg = 0; seg < SEGS; seg++) begin
        if (swap_run[s] && !slot_job_r[s].sys && slot_job_r[s].seg_mask[seg]) begin
          dbg_valid[seg] = 1'b1;
          dbg_queue[seg] = QUEUE_BITS'(slot_job_r[s].queue_id);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dbg_seg_valid <= '0;
      o_dbg_seg_queue <= '0;
    end else begin
      o_dbg_seg_valid <= dbg_valid;
      o_dbg_seg_queue <= dbg_queue;
    end
  end

`ifndef SYNTHESIS
  // exclusive bank ownership
  logic [CELLS-1:0] cells_seen;
  logic cells_overlap;

  always_comb begin
    cells_seen    = '0;
    cells_overlap = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state_r[s] != SLOT_FREE) begin
        if ((cells_seen & slot_cells[s]) != '0) cells_overlap = 1'b1;
        cells_seen |= slot_cells[s];
      end
    end
  end

  a_exclusive_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cells_overlap)
  else $error("wdw_sched: two resident jobs share a bank");

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_checks
    a_retire_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctx_retire[s] |-> !$past(
        i_slot_busy[s]
    ) && $past(
        i_ctx_done[s]
    ))
    else $error("wdw_sched: retire with transfers outstanding");

    a_slot_lead_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_state_r[s] != SLOT_FREE |-> (slot_masks[s] & ((SEGS'(1) << (s >> 1)) - 1)) == '0)
    else $error("wdw_sched: bank set below its lead segment");
  end

  // admission progress: an eligible head with an open bank set is taken within a bound
  logic [7:0] stall_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !cand_valid || o_admit_valid || adm_state_r != ADM_IDLE || refilling) begin
      stall_count_r <= '0;
    end else if (stall_count_r != 8'hff) begin
      stall_count_r <= stall_count_r + 8'd1;
    end
  end

  a_admission_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stall_count_r < 8'd64 || !i_engine_ready || !cpl_space || unmark_pending || i_sys_req_valid)
  else $error("wdw_sched: admission stalled with an open bank set");

  // Bounded wait of every eligible slot. The wait runs while the job is eligible or claimed and
  // ends when it becomes active. Its bound is the slice plus the MM latency of the largest class
  // active on its segments in between plus the swap.
  logic [SLOTS-1:0] bw_waiting_r;
  logic [31:0] bw_count_r[SLOTS];
  logic [31:0] bw_latency_r[SLOTS];
  logic [31:0] bw_slice_r[SLOTS];
  logic [31:0] bw_latency_now[SLOTS];
  logic [31:0] bw_slice_now;
  logic bw_first_slice_r;
  logic [31:0] bw_claimed_at_r[SLOTS];

  function automatic logic [31:0] mm_latency(cls_e cls);
    return 32'(wdw_dp_pkg::mm_plan(cls).latency) + 32'd1;
  endfunction

  always_comb begin
    bw_slice_now = (i_global_cfg.slice < SLICE_FLOOR) ? 32'(SLICE_FLOOR) : 32'(i_global_cfg.slice);
    if (bw_first_slice_r && 32'(SLICE_START) > bw_slice_now) bw_slice_now = 32'(SLICE_START);
    for (int s = 0; s < SLOTS; s++) begin
      bw_latency_now[s] = '0;
      for (int o = 0; o < SLOTS; o++) begin
        cls_e context_cls;
        context_cls = crt_job(slot_job_r[o].op, slot_key_type_r[o]) ?
            sign_half_cls(slot_job_r[o].cls) : slot_job_r[o].cls;
        if ((swap_run[o] || drain[o]) && (slot_masks[o] & slot_masks[s]) != '0 && mm_latency(
                context_cls
            ) > bw_latency_now[s])
          bw_latency_now[s] = mm_latency(context_cls);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bw_waiting_r     <= '0;
      bw_count_r       <= '{default: '0};
      bw_latency_r     <= '{default: '0};
      bw_slice_r       <= '{default: '0};
      bw_first_slice_r <= 1'b1;
      bw_claimed_at_r  <= '{default: '0};
    end else begin
      if (expiry) bw_first_slice_r <= 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (swap_run[s] || !(eligible[s] || (bw_waiting_r[s] && holding[s]))) begin
          bw_waiting_r[s] <= 1'b0;
          bw_count_r[s]   <= '0;
        end else begin
          bw_waiting_r[s] <= 1'b1;
          bw_count_r[s]   <= bw_count_r[s] + 32'd1;
          if (!holding[s]) bw_claimed_at_r[s] <= bw_count_r[s] + 32'd1;
          if (!bw_waiting_r[s] || bw_latency_now[s] > bw_latency_r[s])
            bw_latency_r[s] <= bw_latency_now[s];
          if (!bw_waiting_r[s] || bw_slice_now > bw_slice_r[s]) bw_slice_r[s] <= bw_slice_now;
        end
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_bounded_wait
    a_bounded_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !bw_waiting_r[s] || bw_count_r[s] <= bw_slice_r[s] + bw_latency_r[s] + WAIT_SWAP_CYCLES)
    else
      $error(
          "wdw_sched: slot %0d of queue %0d waited %0d cycles against %0d (claimed %0d after %0d)",
          s,
          slot_job_r[s].queue_id,
          bw_count_r[s],
          bw_slice_r[s] + bw_latency_r[s] + WAIT_SWAP_CYCLES,
          holding[s],
          bw_claimed_at_r[s]
      );
  end

`endif

endmodule
