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

    // global and queue registers
    input logic [   SLICE_W-1:0] i_slice,
    input logic [          23:0] i_quantum,
    input logic [     RID_W-1:0] i_sys_rid,
    input logic [    QUEUES-1:0] i_queue_enable,
    input logic                  i_weight_valid,
    input logic [QUEUE_BITS-1:0] i_weight_queue,
    input logic [           7:0] i_weight,
    // wdw_csr also pulses a queue's abort once when a completion write of the queue fails, and
    // the pulse is handled like a write of CTRL.ABORT
    input logic [    QUEUES-1:0] i_queue_abort,
    input logic                  i_engine_ready,

    // fetch
    input  logic                        i_head_write_valid,
    input  logic       [QUEUE_BITS-1:0] i_head_write_queue,
    input  op_e                         i_head_write_op,
    input  cls_e                        i_head_write_cls,
    input  key_type_e                   i_head_write_key_type,
    input  logic       [    QUEUES-1:0] i_head_valid,
    output logic       [QUEUE_BITS-1:0] o_head_queue,
    input  head_info_t                  i_head_info,
    input  logic       [  TENANT_W-1:0] i_head_tenant,
    input  logic       [     RID_W-1:0] i_head_rid,
    output logic                        o_admit_valid,
    output logic       [QUEUE_BITS-1:0] o_admit_queue,
    // fetch has checked the reserved and length fields
    input  logic                        i_desc_valid,
    input  logic       [           7:0] i_desc_flags,
    input  logic       [          15:0] i_desc_exp_bits,
    input  logic       [    ADDR_W-1:0] i_desc_in_addr,
    input  logic       [    ADDR_W-1:0] i_desc_out_addr,
    input  logic       [          63:0] i_desc_cookie,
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
    input logic [SLOT_BITS-1:0] i_pair_slot,

    // context spill: SPILL_CTRL, SPILL_STATUS and the records of wdw_spill
    input logic                     i_spill_enable,
    input logic [              3:0] i_spill_hold,
    input logic                     i_spill_key_ready,
    input logic                     i_spill_write_error,
    input logic [SPILL_RECORDS-1:0] i_record_free,

    // wdw_spill
    output logic                      o_spill_req_valid,
    input  logic                      i_spill_req_ready,
    output spill_req_t                o_spill_req,
    output logic                      o_restore_req_valid,
    input  logic                      i_restore_req_ready,
    output restore_req_t              o_restore_req,
    input  logic                      i_spill_done_valid,
    input  spill_done_t               i_spill_done,
    input  logic                      i_restore_done_valid,
    input  restore_done_t             i_restore_done,
    output logic                      o_record_release_valid,
    output logic [SPILL_RECORD_W-1:0] o_record_release,
    output logic [ SPILL_RECORDS-1:0] o_record_reserved,

    // contexts held for a spill or restore
    output logic [SLOTS-1:0] o_ctx_hold,
    input  logic [SLOTS-1:0] i_ctx_parked,
    input  logic [SLOTS-1:0] i_ctx_quiet,
    input  logic [SLOTS-1:0] i_ctx_last_taken
);

  localparam logic [SLOT_BITS-1:0] PEER_SLOT_BIT = SLOT_BITS'(SLOTS / 2);

  // slot records
  slot_state_e                             slot_state      [SLOTS];
  slot_job_t                               slot_entry      [SLOTS];
  key_type_e                               slot_key_type   [SLOTS];
  status_e                                 slot_status     [SLOTS];
  logic         [     SLOTS-1:0]           slot_uses_key;
  logic         [     SLOTS-1:0]           slot_lock;
  logic         [     SLOTS-1:0]           slot_started;
  logic         [     SLOTS-1:0]           slot_stop;
  logic         [     SLOTS-1:0]           slot_cmd_pend;
  logic         [     SLOTS-1:0]           slot_end_ok;
  logic         [     SLOTS-1:0]           slot_split;
  logic                                    start_valid;
  slot_desc_t                              slot_desc;
  slot_record_t                            slot_record;

  // admission
  adm_state_e                              adm_state_r;
  adm_kind_e                               adm_kind_r;
  logic         [QUEUE_BITS-1:0]           adm_queue_r;
  logic                                    adm_first_r;
  logic         [ SLOT_BITS-1:0]           adm_slot_r;
  logic         [      SEGS-1:0]           adm_mask_r;
  logic                                    adm_bankless_r;
  logic                                    adm_fail_r;
  logic         [    QUEUES-1:0]           took_r;
  logic         [    QUEUES-1:0]           held_r;
  cpl_req_t                                adm_cpl;
  logic         [     RID_W-1:0]           adm_rid;
  logic                                    adm_push;
  logic                                    unmark_pending;

  // key commands and bankless jobs
  logic                                    kc_take;
  logic         [ SLOT_BITS-1:0]           kc_take_slot;
  logic                                    kc_done;
  logic         [ SLOT_BITS-1:0]           kc_slot;
  logic                                    bl_idle;
  logic                                    bl_cpl_valid;
  cpl_req_t                                bl_cpl;
  logic                                    bl_push;

  // job numbers
  logic         [     SLOTS-1:0][JOB_W-1:0] slot_number;
  logic         [JOB_ENTRIES-1:0]           job_used;
  logic         [     JOB_W-1:0]            new_job;
  logic         [     JOB_W-1:0]            record_job;

  // spill and restore
  logic         [    QUEUES-1:0]            spilled;
  need_e        [    QUEUES-1:0]            spilled_need;
  spill_entry_t                             restore_entry;
  logic                                     restore_take;
  logic                                     restore_read;
  logic                                     restore_fit;
  logic                                     restore_busy;
  logic                                     restore_found;
  logic                                     spill_desc_read;
  logic         [ SLOT_BITS-1:0]            spill_desc_slot;
  logic                                     out_valid;
  logic         [ SLOT_BITS-1:0]            out_slot;
  logic                                     end_valid;
  logic         [ SLOT_BITS-1:0]            end_slot;
  status_e                                  end_status;
  logic         [     SLOTS-1:0]            spilling;
  logic         [     SLOTS-1:0]            transfer;
  logic         [     SLOTS-1:0]            leaving;
  logic                                     drop_valid;
  spill_entry_t                             drop;
  logic                                     drop_taken;
  logic         [     SLOTS-1:0]            slot_fixed;
  logic                                     swap_now;
  logic                                     spill_desc_grant;
  logic         [     SLOTS-1:0]            slot_stop_raw;
  logic         [     SLOTS-1:0]            slot_credit;

  // retirement and completion queue
  logic                                    retire_valid;
  logic         [ SLOT_BITS-1:0]           retire_slot;
  logic                                    record_read;
  logic                                    cpl_space;

  // drr
  logic         [    QUEUES-1:0]           positive;
  logic                                    cand_valid;
  logic         [QUEUE_BITS-1:0]           cand_queue;
  logic                                    cand_first;
  logic         [ SLOT_BITS-1:0]           cand_slot;
  logic         [      SEGS-1:0]           cand_mask;
  logic         [     CELLS-1:0]           res_cells;
  logic         [QUEUE_BITS-1:0]           res_queue;
  logic                                    refilling;
  logic                                    charge_ready;
  logic                                    charge_idle;
  logic                                    charged_valid;
  logic         [QUEUE_BITS-1:0]           charged_queue;
  logic         [  CHARGE_W-1:0]           charged_amount;

  // slices and hand-over
  logic         [     SLOTS-1:0][SEGS-1:0] slot_masks;
  logic         [     SLOTS-1:0]           swap_run;
  logic         [     SLOTS-1:0]           drain;
  logic         [     SLOTS-1:0]           holding;
  logic                                    expiry;
  logic         [     SLOTS-1:0]           eligible;
  logic                                    charge_valid;
  logic         [ SLOT_BITS-1:0]           charge_slot;
  logic         [  CHARGE_W-1:0]           charge_amount;
  logic         [     SLOTS-1:0]           charge_pend;

  // The property and coverage binds observe these, and the formal harness cuts at some of them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [     SLOTS-1:0]           slot_start_pend;
  logic         [           1:0]           slot_wait       [SLOTS];
  job_t                                    slot_job        [SLOTS];
  logic                                    desc_write_r;
  logic                                    kc_busy;
  logic                                    kc_bankless;
  logic                                    record_push;
  logic                                    cpl_push;
  cpl_req_t                                cpl_push_data;
  logic                                    cpl_open;
  logic         [     SLOTS-1:0]           resident_slot;
  logic         [     SLOTS-1:0]           live;
  /* verilator lint_on UNUSEDSIGNAL */

  // Head shapes and weights are kept here. Fetch writes the shape of a head in the cycle it
  // fills the head buffer, and wdw_csr a weight in the cycle it stores the register, so both
  // are current from the cycle their source changes.
  need_e        [    QUEUES-1:0]           need_r;
  logic         [    QUEUES-1:0][     7:0] weight_r;
  logic         [    QUEUES-1:0]           waiting;
  logic         [    QUEUES-1:0]           resident;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      need_r   <= '{default: NEED_NONE};
      weight_r <= '{default: 8'd1};
    end else begin
      if (i_head_write_valid)
        need_r[i_head_write_queue] <= head_need(
            i_head_write_op, i_head_write_cls, i_head_write_key_type
        );
      if (i_weight_valid) weight_r[i_weight_queue] <= i_weight;
    end
  end

  // A spilled job is the waiting job of its queue ahead of the head, with the shape of its own.
  need_e [QUEUES-1:0] need_now;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) need_now[q] = spilled[q] ? spilled_need[q] : need_r[q];
  end

  assign waiting = (i_head_valid & ~held_r & ~took_r) | spilled;

  // The head taken is the one its key check described, so the check request serves as its
  // summary and no second read by queue is made.
  key_chk_req_t adm_head;
  logic admit_tenant;
  logic acquire_uses;
  logic acquire_now;

  assign adm_head     = o_key_chk;
  assign admit_tenant = o_admit_valid && adm_kind_r == KIND_ADMIT && !adm_fail_r;
  assign acquire_uses = uses_key(adm_head.op, adm_head.key_in_buffer);
  // taken with the head, so an admission dropped with its head acquires nothing
  assign acquire_now  = admit_tenant && acquire_uses;

  // a restore fills its slot record through the admission's fields
  key_chk_req_t slot_head;

  always_comb begin
    slot_head = adm_head;
    if (restore_take) begin
      slot_head.op       = restore_entry.op;
      slot_head.cls      = restore_entry.cls;
      slot_head.key_type = restore_entry.key_type;
      slot_head.handle   = restore_entry.key_handle;
    end
  end

  // bank cells
  logic [CELLS-1:0] cell_busy;
  logic [CELLS-1:0][RANK_W-1:0] cell_rank;
  logic [CELLS-1:0] cell_credit;
  logic spill_open;
  logic [SLOTS-1:0][RANK_W-1:0] slot_rank;
  logic [SLOTS-1:0][CELLS-1:0] slot_cells;
  logic [SLOTS-1:0][QUEUE_BITS-1:0] slot_queue;

  // reservations prefer sets that a spill could empty
  assign spill_open = i_spill_enable && i_spill_key_ready && !i_spill_write_error
      && (i_record_free & ~o_record_reserved) != '0;

  // A finished job no longer makes its queue backlogged, so the queue earns no credit while the
  // record waits. The next job of the queue then meets the same deficit rules whatever the slice
  // phase was, which keeps constant-time jobs constant from issue to completion.
  always_comb begin
    cell_busy   = '0;
    cell_rank   = '0;
    cell_credit = '0;
    resident    = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_cells[s] = CELLS'(mask_cells(slot_entry[s].seg_mask, s[0]));
      slot_queue[s] = QUEUE_BITS'(slot_entry[s].queue_id);
      slot_credit[s] = positive[slot_queue[s]];
      if (slot_state[s] != SLOT_FREE) begin
        cell_busy |= slot_cells[s];
        for (int c = 0; c < CELLS; c++) begin
          if (slot_cells[s][c]) cell_rank[c] = slot_rank[s];
        end
        if (spill_open && slot_credit[s]) cell_credit |= slot_cells[s];
        if (!slot_entry[s].sys && slot_state[s] != SLOT_FINISH && slot_state[s] != SLOT_RETIRE)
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
      if (slot_split[s]) begin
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

  // deficits, refills and the admission pointer
  wdw_sched_drr #(
      .QUEUES      (QUEUES),
      .SEGS        (SEGS),
      .DEFICIT_BITS(DEFICIT_BITS)
  ) u_drr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_weight       (weight_r),
      .i_enable       (i_queue_enable),
      .i_quantum      (i_quantum),
      .i_waiting      (waiting),
      .i_need         (need_now),
      .i_resident     (resident),
      .i_spilled      (spilled),
      .i_cell_free    (~cell_busy),
      .i_cell_busy    (cell_busy),
      .i_cell_rank    (cell_rank),
      .i_cell_credit  (cell_credit),
      .i_charge_valid (charge_valid),
      .o_charge_ready (charge_ready),
      .o_charge_idle  (charge_idle),
      .i_charge_queue (slot_queue[charge_slot]),
      .i_charge_amount(charge_amount),
      .i_hold         (adm_state_r != ADM_IDLE || expiry),
      .i_admit_valid  ((o_admit_valid && adm_kind_r == KIND_ADMIT) || restore_take),
      .i_admit_queue  (restore_take ? adm_queue_r : o_admit_queue),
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

  // admission
  wdw_sched_admit #(
      .QUEUES(QUEUES),
      .SEGS  (SEGS)
  ) u_admit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_engine_ready  (i_engine_ready),
      .i_head_valid    (i_head_valid),
      .o_head_queue    (o_head_queue),
      .i_head_info     (i_head_info),
      .i_head_tenant   (i_head_tenant),
      .i_head_rid      (i_head_rid),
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
      .i_spilled       (spilled),
      .i_restore_fit   (restore_fit),
      .i_restore_busy  (restore_busy),
      .o_restore_read  (restore_read),
      .o_restore_take  (restore_take),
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
      .i_desc_cookie   (i_desc_cookie),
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

  // A job keeps its number from admission to retirement, and a new job takes the lowest free one.
  // A slot left by a spill keeps the number with the spilled job.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_used <= '0;
    end else begin
      if (retire_valid && !leaving[retire_slot]) job_used[slot_number[retire_slot]] <= 1'b0;
      if (drop_taken) job_used[drop.job] <= 1'b0;
      if (admit_tenant || o_sys_req_ready) job_used[new_job] <= 1'b1;
    end
  end

  always_comb begin
    new_job = '0;
    for (int j = JOB_ENTRIES - 1; j >= 0; j--) begin
      if (!job_used[j]) new_job = JOB_W'(j);
    end
  end

  assign record_job = retire_valid ? slot_number[retire_slot] : drop.job;
  assign restore_fit = restore_found && need_mask(
      restore_entry.need, SEG_W'(adm_slot_r >> 1), SEGS
  ) == NUM_SEGS'(adm_mask_r);

  // slot records and descriptor store
  wdw_sched_slots #(
      .QUEUES(QUEUES),
      .SEGS  (SEGS)
  ) u_slots (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_admit          (admit_tenant),
      .i_adm_queue      (adm_queue_r),
      .i_adm_slot       (adm_slot_r),
      .i_adm_mask       (adm_mask_r),
      .i_adm_head       (slot_head),
      .i_adm_rid        (adm_rid),
      .i_adm_uses_key   (acquire_uses),
      .i_new_job        (new_job),
      .i_restore_take   (restore_take),
      .i_restore_entry  (restore_entry),
      .i_restore_abort  (i_queue_abort[QUEUE_BITS'(restore_entry.queue_id)]),
      .i_out_valid      (out_valid),
      .i_out_slot       (out_slot),
      .i_end_valid      (end_valid),
      .i_end_slot       (end_slot),
      .i_end_status     (end_status),
      .i_transfer       (transfer),
      .i_spill_read     (spill_desc_read),
      .i_spill_read_slot(spill_desc_slot),
      .o_spill_grant    (spill_desc_grant),
      .i_sys_take       (o_sys_req_ready),
      .i_sys_handle     (i_sys_req_handle),
      .i_sys_cls        (i_sys_req_cls),
      .i_sys_rid        (i_sys_rid),
      .i_desc_write     (adm_state_r == ADM_DESC && i_desc_valid && !adm_fail_r && !adm_bankless_r),
      .i_desc_flags     (i_desc_flags),
      .i_desc_exp_bits  (i_desc_exp_bits),
      .i_desc_in_addr   (i_desc_in_addr),
      .i_desc_out_addr  (i_desc_out_addr),
      .i_desc_cookie    (i_desc_cookie),
      .i_desc_index     (i_desc_index),
      .i_kc_take        (kc_take),
      .i_kc_take_slot   (kc_take_slot),
      .i_kc_done        (kc_done),
      .i_kc_slot        (kc_slot),
      .i_kc_status      (i_key_cmd_done_status),
      .i_ctx_done       (i_ctx_done),
      .i_ctx_status     (i_ctx_status),
      .i_job_done       (ctx_done),
      .i_job_status     (ctx_status),
      .i_job_free       (ctx_free),
      .i_ctx_free       (i_ctx_free),
      .i_holding        (holding),
      .i_charge_pend    (charge_pend),
      .i_retire_valid   (retire_valid),
      .i_retire_slot    (retire_slot),
      .i_record_read    (record_read),
      .i_record_job     (record_job),
      .i_dma_err_valid  (i_dma_err_valid),
      .i_dma_err        (i_dma_err),
      .i_queue_abort    (i_queue_abort),
      .o_state          (slot_state),
      .o_job            (slot_entry),
      .o_key_type       (slot_key_type),
      .o_status         (slot_status),
      .o_uses_key       (slot_uses_key),
      .o_lock           (slot_lock),
      .o_started        (slot_started),
      .o_start_pend     (slot_start_pend),
      .o_stop           (slot_stop),
      .o_stop_raw       (slot_stop_raw),
      .o_fixed          (slot_fixed),
      .o_cmd_pend       (slot_cmd_pend),
      .o_end_ok         (slot_end_ok),
      .o_split          (slot_split),
      .o_wait           (slot_wait),
      .o_gen            (o_slot_gen),
      .o_job_number     (slot_number),
      .o_desc_write     (desc_write_r),
      .o_view           (slot_job),
      .o_start_valid    (start_valid),
      .o_job_start_valid(o_job_start_valid),
      .o_job_start      (o_job_start),
      .o_desc           (slot_desc),
      .o_record         (slot_record)
  );

  // retirement and completion queue
  wdw_sched_retire #(
      .CPL_BUFFER_DEPTH  (CPL_BUFFER_DEPTH),
      .CPL_BUFFER_RESERVE(CPL_BUFFER_RESERVE),
      .QUEUES            (QUEUES),
      .SEGS              (SEGS)
  ) u_retire (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_state         (slot_state),
      .i_job           (slot_entry),
      .i_status        (slot_status),
      .i_uses_key      (slot_uses_key),
      .i_lock          (slot_lock),
      .i_started       (slot_started),
      .i_split         (slot_split),
      .i_slot_busy     (slot_busy),
      .i_record        (slot_record),
      .i_leaving       (leaving),
      .i_drop_valid    (drop_valid),
      .i_drop          (drop),
      .o_drop_taken    (drop_taken),
      .o_retire_valid  (retire_valid),
      .o_retire_slot   (retire_slot),
      .o_record_read   (record_read),
      .o_record_push   (record_push),
      .i_acquire       (acquire_now),
      .i_acquire_lock  (adm_head.op == OP_RSA_SIGN),
      .i_acquire_handle(adm_head.handle),
      .i_fail_valid    (adm_state_r == ADM_FAIL),
      .i_fail_cpl      (adm_cpl),
      .o_fail_push     (adm_push),
      .i_bankless_valid(bl_cpl_valid),
      .i_bankless_cpl  (bl_cpl),
      .o_bankless_push (bl_push),
      .o_cpl_space     (cpl_space),
      .o_cpl_open      (cpl_open),
      .o_cpl_push      (cpl_push),
      .o_cpl_push_data (cpl_push_data),
      .i_cpl_space     (i_cpl_space),
      .o_cpl_valid     (o_cpl_valid),
      .i_cpl_ready     (i_cpl_ready),
      .o_cpl           (o_cpl),
      .o_ctx_retire    (o_ctx_retire),
      .o_flush_valid   (o_flush_valid),
      .o_flush_slot    (o_flush_slot),
      .o_sys_done_valid(o_sys_done_valid),
      .o_sys_done_ok   (o_sys_done_ok),
      .o_key_use_valid (o_key_use_valid),
      .o_key_use       (o_key_use)
  );

  // key commands
  wdw_sched_keycmd #(
      .QUEUES(QUEUES),
      .SEGS  (SEGS)
  ) u_keycmd (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cmd_pend(slot_cmd_pend),
      .i_state(slot_state),
      .i_job(slot_entry),
      .i_key_type(slot_key_type),
      .i_end_ok(slot_end_ok),
      .i_gen(o_slot_gen),
      .i_start_valid(start_valid),
      .i_desc(slot_desc),
      .o_take(kc_take),
      .o_take_slot(kc_take_slot),
      .o_done(kc_done),
      .o_slot(kc_slot),
      .o_busy(kc_busy),
      .o_bankless(kc_bankless),
      .o_key_cmd_valid(o_key_cmd_valid),
      .i_key_cmd_ready(i_key_cmd_ready),
      .o_key_cmd(o_key_cmd),
      .i_key_cmd_done_valid(i_key_cmd_done_valid),
      .i_key_cmd_done_status(i_key_cmd_done_status),
      .i_bankless_start(o_admit_valid && adm_kind_r == KIND_PROBE && adm_bankless_r && !adm_fail_r),
      .i_queue(adm_queue_r),
      .i_head(adm_head),
      .i_rid(adm_rid),
      .i_desc_valid(i_desc_valid),
      .i_desc_addr(i_desc_in_addr),
      .i_desc_index(i_desc_index),
      .i_desc_cookie(i_desc_cookie),
      .i_queue_abort(i_queue_abort),
      .o_bankless_idle(bl_idle),
      .o_bankless_cpl_valid(bl_cpl_valid),
      .o_bankless_cpl(bl_cpl),
      .i_bankless_cpl_take(bl_push)
  );

  // spill decisions, spilled jobs and restores
  logic restore_pending;
  logic restore_slots_free;

  wdw_sched_spill #(
      .QUEUES(QUEUES),
      .SEGS  (SEGS)
  ) u_spill (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_spill_enable        (i_spill_enable),
      .i_spill_hold          (i_spill_hold),
      .i_spill_key_ready     (i_spill_key_ready),
      .i_spill_write_error   (i_spill_write_error),
      .i_record_free         (i_record_free),
      .i_state               (slot_state),
      .i_job                 (slot_entry),
      .i_key_type            (slot_key_type),
      .i_uses_key            (slot_uses_key),
      .i_lock                (slot_lock),
      .i_split               (slot_split),
      .i_started             (slot_started),
      .i_stop                (slot_stop_raw),
      .i_fixed               (slot_fixed),
      .i_job_number          (slot_number),
      .i_cells               (slot_cells),
      .i_gen                 (o_slot_gen),
      .i_ctx_done            (ctx_done),
      .i_ctx_last            (ctx_last),
      .i_slot_busy           (slot_busy),
      .i_ctx_parked          (i_ctx_parked),
      .i_ctx_quiet           (i_ctx_quiet),
      .i_ctx_last_taken      (i_ctx_last_taken),
      .i_run                 (swap_run),
      .i_drain               (drain),
      .i_swap_now            (swap_now),
      .i_credit              (slot_credit),
      .i_res_cells           (res_cells),
      .i_queue_abort         (i_queue_abort),
      .i_admit               (admit_tenant),
      .i_admit_slot          (adm_slot_r),
      .o_spilled             (spilled),
      .o_spilled_need        (spilled_need),
      .i_restore_queue       (adm_queue_r),
      .o_restore_entry       (restore_entry),
      .i_restore_read        (restore_read),
      .i_restore_take        (restore_take),
      .i_restore_slot        (adm_slot_r),
      .i_restore_mask        (adm_mask_r),
      .o_restore_busy        (restore_busy),
      .o_restore_found       (restore_found),
      .o_desc_read           (spill_desc_read),
      .o_desc_slot           (spill_desc_slot),
      .i_desc_grant          (spill_desc_grant),
      .i_desc                (slot_desc),
      .o_out_valid           (out_valid),
      .o_out_slot            (out_slot),
      .o_end_valid           (end_valid),
      .o_end_slot            (end_slot),
      .o_end_status          (end_status),
      .o_spilling            (spilling),
      .o_transfer            (transfer),
      .o_leaving             (leaving),
      .o_ctx_hold            (o_ctx_hold),
      .o_drop_valid          (drop_valid),
      .o_drop                (drop),
      .i_drop_taken          (drop_taken),
      .o_spill_req_valid     (o_spill_req_valid),
      .i_spill_req_ready     (i_spill_req_ready),
      .o_spill_req           (o_spill_req),
      .o_restore_req_valid   (restore_pending),
      .i_restore_req_ready   (i_restore_req_ready && restore_slots_free),
      .o_restore_req         (o_restore_req),
      .i_spill_done_valid    (i_spill_done_valid),
      .i_spill_done          (i_spill_done),
      .i_restore_done_valid  (i_restore_done_valid),
      .i_restore_done        (i_restore_done),
      .o_record_release_valid(o_record_release_valid),
      .o_record_release      (o_record_release),
      .o_record_reserved     (o_record_reserved)
  );

  // A slot that retires without a started context is free here before the sequencer's zeroize
  // of it ends, and a restore's first load word must name a free context, so the request waits.
  assign restore_slots_free = i_ctx_free[o_restore_req.sec[0].slot]
      && (o_restore_req.sec[1].seg_mask == '0 || i_ctx_free[o_restore_req.sec[1].slot]);
  assign o_restore_req_valid = restore_pending && restore_slots_free;

  // slices, hand-over and lane-cycle accounts
  wdw_sched_slices #(
      .QUEUES     (QUEUES),
      .SEGS       (SEGS),
      .SLICE_BITS (SLICE_BITS),
      .SLICE_FLOOR(SLICE_FLOOR),
      .SLICE_START(SLICE_START)
  ) u_slices (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_slice             (i_slice),
      .i_state             (slot_state),
      .i_job               (slot_entry),
      .i_started           (slot_started),
      .i_stop              (slot_stop),
      .i_split             (slot_split),
      .i_spilling          (spilling),
      .i_cells             (slot_cells),
      .i_rank              (slot_rank),
      .i_credit            (slot_credit),
      .i_res_cells         (res_cells),
      .i_ctx_done          (ctx_done),
      .i_ctx_drained       (ctx_drained),
      .i_ctx_ready         (ctx_ready),
      .i_ctx_last          (ctx_last),
      .o_resident          (resident_slot),
      .o_live              (live),
      .o_masks             (slot_masks),
      .o_run               (swap_run),
      .o_drain             (drain),
      .o_holding           (holding),
      .o_expiry            (expiry),
      .o_swap_now          (swap_now),
      .o_eligible          (eligible),
      .o_charge_valid      (charge_valid),
      .i_charge_ready      (charge_ready),
      .i_charge_idle       (charge_idle),
      .o_charge_slot       (charge_slot),
      .o_charge_amount     (charge_amount),
      .o_charge_pend       (charge_pend),
      .i_paid_valid        (charged_valid),
      .i_paid_queue        (charged_queue),
      .i_paid_amount       (charged_amount),
      .o_ctx_run           (o_ctx_run),
      .o_ctx_stop          (o_ctx_stop),
      .o_ring_cfg          (o_ring_cfg),
      .o_stat_seg_busy     (o_stat_seg_busy),
      .o_stat_swapped      (o_stat_swapped),
      .o_stat_charge_valid (o_stat_charge_valid),
      .o_stat_charge_queue (o_stat_charge_queue),
      .o_stat_charge_amount(o_stat_charge_amount),
      .o_dbg_seg_valid     (o_dbg_seg_valid),
      .o_dbg_seg_queue     (o_dbg_seg_queue)
  );

`ifndef SYNTHESIS
  // exclusive bank ownership
  logic [CELLS-1:0] cells_seen;
  logic cells_overlap;

  always_comb begin
    cells_seen    = '0;
    cells_overlap = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state[s] != SLOT_FREE) begin
        if ((cells_seen & slot_cells[s]) != '0) cells_overlap = 1'b1;
        cells_seen |= slot_cells[s];
      end
    end
  end

  // A bank copied out or in belongs to the job named by the transfer alone. Its slot record is
  // held in SLOT_RUN with the same cells, and no other record covers them.
  logic [CELLS-1:0] spill_cells;
  logic [CELLS-1:0] restore_cells;
  logic [SLOT_BITS-1:0] spill_slot;
  logic [SLOT_BITS-1:0] restore_slot;

  assign spill_slot = SLOT_BITS'(o_spill_req.sec[0].slot);
  assign restore_slot = SLOT_BITS'(o_restore_req.sec[0].slot);
  assign spill_cells = CELLS'(mask_cells(o_spill_req.sec[0].seg_mask | o_spill_req.sec[1].seg_mask,
                                         spill_slot[0]));
  assign restore_cells = CELLS'(mask_cells(
      o_restore_req.sec[0].seg_mask | o_restore_req.sec[1].seg_mask, restore_slot[0]
  ));

  a_spill_banks_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_spill_req_valid |->
      slot_state[spill_slot] == SLOT_RUN && spill_cells == slot_cells[spill_slot]
      && slot_number[spill_slot] == o_spill_req.job && (o_ctx_hold[spill_slot] && !o_ctx_run[spill_slot]))
  else $error("wdw_sched: spill of banks that its job does not hold");

  a_restore_banks_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restore_req_valid |->
      slot_state[restore_slot] == SLOT_RUN && restore_cells == slot_cells[restore_slot]
      && slot_number[restore_slot] == o_restore_req.job && o_ctx_hold[restore_slot]
      && !o_ctx_run[restore_slot])
  else $error("wdw_sched: restore into banks that its job does not hold");

  // every job in a slot holds its number
  for (genvar s = 0; s < SLOTS; s++) begin : g_number_checks
    a_number_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_state[s] != SLOT_FREE && slot_state[s] != SLOT_RETIRE |-> job_used[slot_number[s]])
    else $error("wdw_sched: slot %0d holds a job number marked free", s);
  end

  a_exclusive_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cells_overlap)
  else $error("wdw_sched: two resident jobs share a bank");

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_checks
    a_retire_quiet :
    // a context held for a spill or restore retires without being done
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctx_retire[s] |-> !$past(
        i_slot_busy[s]
    ) && ($past(
        i_ctx_done[s]
    ) || $past(
        o_ctx_hold[s]
    )))
    else $error("wdw_sched: retire with transfers outstanding");

    a_slot_lead_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_state[s] != SLOT_FREE |-> (slot_masks[s] & ((SEGS'(1) << (s >> 1)) - 1)) == '0)
    else $error("wdw_sched: bank set below its lead segment");
  end

  // admission progress: an eligible head with an open bank set is taken within a bound
  logic [7:0] stall_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !cand_valid || o_admit_valid || adm_state_r != ADM_IDLE || refilling
        || restore_busy) begin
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
    bw_slice_now = (i_slice < SLICE_FLOOR) ? 32'(SLICE_FLOOR) : 32'(i_slice);
    if (bw_first_slice_r && 32'(SLICE_START) > bw_slice_now) bw_slice_now = 32'(SLICE_START);
    for (int s = 0; s < SLOTS; s++) begin
      bw_latency_now[s] = '0;
      for (int o = 0; o < SLOTS; o++) begin
        cls_e context_cls;
        context_cls = crt_job(slot_entry[o].op, slot_key_type[o]) ?
            sign_half_cls(slot_entry[o].cls) : slot_entry[o].cls;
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
          slot_entry[s].queue_id,
          bw_count_r[s],
          bw_slice_r[s] + bw_latency_r[s] + WAIT_SWAP_CYCLES,
          holding[s],
          bw_claimed_at_r[s]
      );
  end

`endif

endmodule
