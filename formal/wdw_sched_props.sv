module wdw_sched_props
  import wdw_pkg::*;
  import wdw_sched_pkg::*;
#(
    parameter int unsigned SEGS = NUM_SEGS,
    parameter int unsigned QUEUE_BITS = QUEUE_W,
    // largest L_MM of the interface table, and the bank swap allowance
    parameter int unsigned MM_LATENCY_MAX = 828,
    parameter int unsigned SWAP_CYCLES = 40,
    parameter int unsigned WAIT_BITS = 16,
    parameter int unsigned ADMIT_BOUND = 512,
    parameter int unsigned ADMIT_TURN = 24,
    // cycles from a take to its descriptor in the harness and the testbench
    parameter int unsigned DESC_CYCLES = 2,
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned DRAIN_MAX = 3,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned QUEUES = 1 << QUEUE_BITS,
    localparam int unsigned SLOTS = 2 * SEGS,
    localparam int unsigned CELLS = SLOTS,
    localparam int unsigned SLOT_BITS = $clog2(SLOTS),
    localparam int unsigned REFILL_CYCLES = (QUEUES < 8 ? QUEUES : 8) + 1,
    localparam int unsigned STORE_WORD = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [SLICE_W-1:0] i_slice_count,

    // slot records
    input logic                                   i_desc_write,
    input logic                                   i_kc_busy,
    input logic                                   i_kc_bankless,
    input logic        [SLOT_BITS-1:0]            i_kc_slot,
    input logic        [    SLOTS-1:0]            i_cmd_pend,
    input logic        [          1:0]            i_slot_wait  [SLOTS],
    input job_t                                   i_slot_job   [SLOTS],
    input slot_state_e                            i_slot_state [SLOTS],
    input logic        [    SLOTS-1:0][CELLS-1:0] i_slot_cells,
    input logic        [    SLOTS-1:0][ SEGS-1:0] i_slot_masks,
    input logic        [    SLOTS-1:0]            i_slot_split,

    // contexts, loaded by a start or a restore
    input logic                     i_restore_take,
    input spill_sec_t [1:0]         i_restore_sec,
    input logic                     i_restore_done,
    input logic                     i_job_start_valid,
    input logic      [  SLOT_W-1:0] i_start_slot,
    input logic      [NUM_SEGS-1:0] i_start_mask,
    input logic      [   SLOTS-1:0] i_ctx_retire,
    input logic      [   SLOTS-1:0] i_swap_run,
    input logic      [   SLOTS-1:0] i_drain,
    input logic      [   SLOTS-1:0] i_claim,
    input logic      [   SLOTS-1:0] i_eligible,
    input ring_cfg_t                i_ring_cfg,

    // admission
    input adm_state_e                  i_adm_state,
    input logic       [           1:0] i_adm_settle,
    input logic                        i_sys_ready,
    input logic       [     CELLS-1:0] i_cell_free_r,
    input logic                        i_cand_valid,
    input logic       [ SLOT_BITS-1:0] i_cand_slot,
    input logic       [      SEGS-1:0] i_cand_mask,
    input logic       [     SLOTS-1:0] i_slot_started,
    input logic       [     SLOTS-1:0] i_start_pend,
    input logic                        i_admit_valid,
    input logic       [QUEUE_BITS-1:0] i_admit_queue,
    input adm_kind_e                   i_adm_kind,
    input logic                        i_adm_fail,
    input logic                        i_adm_bankless,
    input logic       [ SLOT_BITS-1:0] i_adm_slot,
    input logic       [      SEGS-1:0] i_adm_mask,
    input logic                        i_res_valid,
    input logic       [QUEUE_BITS-1:0] i_res_queue,
    input logic       [QUEUE_BITS-1:0] i_res_pointer,
    input logic       [     CELLS-1:0] i_res_cells,
    input logic       [     CELLS-1:0] i_cell_busy,
    input logic                        i_res_eligible,
    input need_e                       i_res_need,
    input logic                        i_cpl_space,
    input logic                        i_engine_ready,
    input logic                        i_sys_req_valid,
    input logic                        i_unmark_pending,
    input logic                        i_bankless_idle,

    // heads
    input logic  [    QUEUES-1:0]            i_head_valid,
    input need_e [    QUEUES-1:0]            i_need,
    input need_e [    QUEUES-1:0]            i_head_need,
    // queues that presented a spilled job in this cycle or one of the two before
    input logic  [    QUEUES-1:0]            i_spilled_recent,
    input logic  [    QUEUES-1:0]            i_took,
    input logic  [QUEUE_BITS-1:0]            i_adm_queue,
    input logic                              i_adm_lost,
    input logic                              i_adm_take,
    input logic  [    QUEUES-1:0]            i_head_valid_r,
    input logic  [QUEUE_BITS-1:0]            i_cand_queue,
    input logic  [     SLOTS-1:0][SLOTS-1:0] i_ahead,

    // swap unit inputs
    input logic [SLOTS-1:0] i_swap_resident,
    input logic [SLOTS-1:0] i_swap_live,
    input logic [SLOTS-1:0] i_swap_stop,
    input logic [SLOTS-1:0] i_swap_done,
    // verilator lint_off UNUSEDSIGNAL
    input logic [SLOTS-1:0] i_swap_drained,
    // verilator lint_on UNUSEDSIGNAL

    input logic [SLOTS-1:0] i_expiry_pend,
    input logic [SLOTS-1:0] i_charge_pend,
    input logic             i_expiry,

    // spill module state
    input logic [SLOTS-1:0]                                    i_spill_decided,
    input logic [SLOTS-1:0]                                    i_spill_out,
    input logic [SLOTS-1:0]                                    i_spill_restoring,
    input logic [SLOTS-1:0]                                    i_spill_failed,
    input logic [2:0]                                          i_send_state,
    input logic [SLOT_BITS-1:0]                                i_send_slot,
    input spill_req_t                                          i_spill_req,
    input logic                                                i_restore_pend,
    input restore_req_t                                        i_restore_req,
    input logic [SPILL_RECORDS-1:0]                            i_record_reserved,
    input logic [SPILL_RECORDS-1:0]                            i_entry_valid,
    input logic [SPILL_RECORDS-1:0]                            i_entry_abort,
    input logic [SPILL_RECORDS-1:0][QUEUE_W-1:0]               i_entry_queue,
    input need_e [SPILL_RECORDS-1:0]                           i_entry_need,
    input logic [SPILL_RECORDS-1:0][SPILL_RECORDS-1:0]         i_entry_older,
    input logic [STORE_WORD-1:0]                               i_entry_word[SPILL_RECORDS],
    input logic                                                i_store_read_valid,
    input logic [SPILL_RECORD_W-1:0]                           i_store_read_record,
    input logic [STORE_WORD-1:0]                               i_store_word,
    input need_e [QUEUES-1:0]                                  i_spilled_need,
    input logic [QUEUES-1:0]                                   i_spill_aborted,
    input logic [SLOTS-1:0][JOB_W-1:0]                         i_slot_number,
    input key_type_e                                           i_slot_key_type[SLOTS],
    input logic [JOB_ENTRIES-1:0]                              i_job_used,
    input logic [SPILL_RECORDS-1:0][JOB_W-1:0]                 i_entry_job,

    // deficit stage and refill sweep
    input logic       i_sweep,
    input logic [2:0] i_sweep_group,
    input logic       i_product,
    input logic       i_charge_valid,
    input logic       i_charge_ready,
    input logic       i_charge_idle
);

  // exclusive bank ownership
  logic [SLOTS-1:0][CELLS-1:0] ctx_cells_r;
  logic [SLOTS-1:0] ctx_loaded_r;
  logic [CELLS-1:0] slot_seen;
  logic [CELLS-1:0] ctx_held;
  logic [CELLS-1:0] start_cells;
  logic [SLOT_BITS-1:0] start_slot;
  logic slot_overlap;
  logic ctx_overlap;
  logic start_clash;

  assign start_slot  = SLOT_BITS'(i_start_slot);
  assign start_cells = CELLS'(mask_cells(i_start_mask, start_slot[0]));

  // A restore writes the banks of its slots from its request on, and the sequencer holds them from
  // its answer on, with a context or, after a failed restore, empty until they retire.
  logic [SLOTS-1:0] ctx_restoring_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_cells_r     <= '0;
      ctx_loaded_r    <= '0;
      ctx_restoring_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (i_ctx_retire[s]) begin
          ctx_cells_r[s]  <= '0;
          ctx_loaded_r[s] <= 1'b0;
        end
      end
      if (i_job_start_valid) begin
        ctx_cells_r[start_slot]  <= start_cells;
        ctx_loaded_r[start_slot] <= 1'b1;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (i_restore_done && ctx_restoring_r[s]) begin
          ctx_loaded_r[s]    <= 1'b1;
          ctx_restoring_r[s] <= 1'b0;
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (i_restore_take && i_restore_sec[i].seg_mask != '0) begin
          ctx_cells_r[SLOT_BITS'(i_restore_sec[i].slot)] <= CELLS'(mask_cells(
              i_restore_sec[i].seg_mask, i_restore_sec[i].slot[0]
          ));
          ctx_restoring_r[SLOT_BITS'(i_restore_sec[i].slot)] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    slot_seen    = '0;
    slot_overlap = 1'b0;
    ctx_held     = '0;
    ctx_overlap  = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (i_slot_state[s] != SLOT_FREE) begin
        if ((slot_seen & i_slot_cells[s]) != '0) slot_overlap = 1'b1;
        slot_seen |= i_slot_cells[s];
      end
      if ((ctx_held & ctx_cells_r[s]) != '0) ctx_overlap = 1'b1;
      ctx_held |= ctx_cells_r[s];
    end
    start_clash = i_job_start_valid && ((ctx_held & start_cells) != '0 || ctx_cells_r[start_slot] != '0);
  end

  // Lemmas that make exclusive ownership inductive. A set taken by an admission or a start-up
  // setup is free and led by a free slot, the candidate and the registered free cells are current
  // once the admission has settled, and a loaded context covers the cells of its slot record.
  localparam logic [SLOT_BITS-1:0] PEER = SLOT_BITS'(SLOTS / 2);

  logic [CELLS-1:0] cand_cells;
  logic [CELLS-1:0] adm_cells;
  logic [SLOTS-1:0] lead_cell;
  logic [SLOTS-1:0] ctx_record;
  logic [CELLS-1:0] start_record;
  logic adm_taking;
  logic adm_set_free;
  logic desc_slot;
  logic key_cmd_slot;
  logic [SLOTS-1:0] cmd_slots;
  logic free_cells_current;
  logic cand_current;
  logic start_in_record;
  logic [SLOTS-1:0] split_lead;
  logic [SLOTS-1:0] peer_of;
  logic [SLOTS-1:0] own_slot;
  logic [SLOTS-1:0] retired;
  logic [SLOTS-1:0] start_flags;
  logic [SLOTS-1:0] loaded_flags;
  logic [SLOTS-1:0] peer_free;
  slot_state_e owner_state[SLOTS];
  logic [1:0] owner_wait[SLOTS];

  assign adm_cells = CELLS'(mask_cells(NUM_SEGS'(i_adm_mask), i_adm_slot[0]));
  assign cand_cells = CELLS'(mask_cells(NUM_SEGS'(i_cand_mask), i_cand_slot[0]));
  assign adm_taking = ((i_adm_state == ADM_READ || i_adm_state == ADM_CHECK || i_admit_valid)
      && (i_adm_kind == KIND_ADMIT || i_adm_kind == KIND_RESTORE)
      && !i_adm_fail && !i_adm_bankless) || i_sys_ready;
  assign adm_set_free = (adm_cells & i_cell_busy) == '0 && adm_cells[i_adm_slot]
      && i_slot_state[i_adm_slot] == SLOT_FREE;
  assign desc_slot = (i_adm_state != ADM_DESC || i_adm_kind != KIND_ADMIT || i_adm_fail
      || i_adm_bankless || i_adm_take || i_slot_state[i_adm_slot] == SLOT_DESC)
      && (!i_desc_write || (i_adm_state == ADM_SETTLE && i_adm_kind == KIND_ADMIT
      && i_slot_state[i_adm_slot] == SLOT_DESC));
  assign key_cmd_slot = (!i_kc_busy || i_kc_bankless || i_slot_state[i_kc_slot] == SLOT_END
      || (i_slot_state[i_kc_slot] == SLOT_BEGIN && !i_slot_started[i_kc_slot])) && cmd_slots == '1
      && !(i_kc_busy && !i_kc_bankless && i_cmd_pend[i_kc_slot]);
  assign free_cells_current = (i_cell_free_r & i_cell_busy) == '0;
  assign cand_current = !i_cand_valid || ((cand_cells & i_cell_busy) == '0 && cand_cells[i_cand_slot]);
  assign start_record = i_slot_cells[start_slot] | (start_slot >= PEER && i_slot_split[start_slot^PEER] ? i_slot_cells[start_slot^PEER] : '0);
  assign start_in_record = (start_cells & ~start_record) == '0 && {1'b0, i_start_slot} < (SLOT_W + 1)'(SLOTS);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      peer_of[s] = s >= SLOTS / 2 && i_slot_split[SLOT_BITS'(s)^PEER];
      retired[s] = i_slot_state[s] != SLOT_RETIRE || (i_slot_wait[s] == '0
          ? i_ctx_retire[s] == i_slot_started[s] : ctx_cells_r[s] == '0);
      cmd_slots[s] = !i_cmd_pend[s] || i_slot_state[s] == SLOT_END
          || (i_slot_state[s] == SLOT_BEGIN && !i_slot_started[s]);
      own_slot[s] = (i_slot_state[s] == SLOT_FREE && (!i_start_pend[s] || peer_of[s]))
          || i_slot_job[s].slot == SLOT_W'(s);
      split_lead[s] = !i_slot_split[s] || (s < SLOTS / 2 && i_slot_state[s] != SLOT_FREE
          && i_slot_masks[s] == '1);
      owner_state[s] = peer_of[s] ? i_slot_state[SLOT_BITS'(s)^PEER] : i_slot_state[s];
      owner_wait[s] = peer_of[s] ? i_slot_wait[SLOT_BITS'(s)^PEER] : i_slot_wait[s];
      start_flags[s] = !(i_start_pend[s] && i_slot_started[s])
          && (!i_start_pend[s] || owner_state[s] == SLOT_RUN)
          && (!i_slot_started[s]
              || owner_state[s] inside {SLOT_RUN, SLOT_END, SLOT_FINISH, SLOT_RETIRE});
      loaded_flags[s] = (ctx_cells_r[s] == '0 || ctx_loaded_r[s] || ctx_restoring_r[s])
          && !(ctx_loaded_r[s] && ctx_restoring_r[s])
          && ctx_loaded_r[s] == (i_slot_started[s]
              && !(i_job_start_valid && i_start_slot == SLOT_W'(s))
              && !(owner_state[s] == SLOT_RETIRE && owner_wait[s] != '0));
      peer_free[s] = !i_slot_split[s] || i_slot_state[SLOT_BITS'(s)^PEER] == SLOT_FREE;
      lead_cell[s] = i_slot_state[s] == SLOT_FREE || i_slot_cells[s][s];
      ctx_record[s] = ctx_cells_r[s] == '0 || ((i_slot_started[s] || ctx_restoring_r[s])
          && (((ctx_cells_r[s] & ~i_slot_cells[s]) == '0 && i_slot_state[s] != SLOT_FREE)
          || (s >= SLOTS / 2 && i_slot_split[SLOT_BITS'(s)^PEER]
          && (ctx_cells_r[s] & ~i_slot_cells[SLOT_BITS'(s)^PEER]) == '0)));
    end
  end

  // encodings, bank sets and the admission's view of its head
  function automatic logic set_fits(need_e need, logic [NUM_SEGS-1:0] mask,
                                    logic [SLOT_BITS-1:0] slot);
    return need != NEED_NONE && lead_fits(need, SEG_W'(slot >> 1)) &&
        mask == need_mask(need, SEG_W'(slot >> 1), SEGS);
  endfunction

  function automatic logic set_legal(logic [NUM_SEGS-1:0] mask, logic [SLOT_BITS-1:0] slot);
    return set_fits(NEED_ONE, mask, slot) || set_fits(NEED_PAIR, mask, slot) ||
        set_fits(NEED_ALL, mask, slot);
  endfunction

  need_e adm_need;
  need_e cand_need;
  logic [SLOTS-1:0] slot_legal;
  logic encodings_valid;
  logic adm_matches_head;
  logic cand_matches_head;

  assign adm_need = i_head_need[i_adm_queue];
  assign cand_need = i_need[i_cand_queue];
  assign encodings_valid = i_adm_state <= ADM_READ
      && (i_adm_kind != KIND_ADMIT || !i_adm_bankless)
      && (!(i_adm_state inside {ADM_READ, ADM_CHECK}) || !i_adm_fail);
  assign adm_matches_head = !((i_adm_state == ADM_CHECK || i_adm_state == ADM_READ)
      && i_adm_kind == KIND_ADMIT)
      || i_adm_lost || !i_head_valid[i_adm_queue] || (!i_took[i_adm_queue]
          && set_fits(
      adm_need, NUM_SEGS'(i_adm_mask), i_adm_slot
  ));
  assign cand_matches_head = !(i_adm_state == ADM_IDLE && i_adm_settle == '0 && i_cand_valid)
      || !i_head_valid[i_cand_queue] || !i_head_valid_r[i_cand_queue] || i_took[i_cand_queue]
      || i_spilled_recent[i_cand_queue]
      || set_fits(
      cand_need, NUM_SEGS'(i_cand_mask), i_cand_slot
  );

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_legal[s] = i_slot_state[s] <= SLOT_RETIRE &&
          (i_slot_state[s] == SLOT_FREE || set_legal(i_slot_job[s].seg_mask, SLOT_BITS'(s)));
    end
  end

  // all-or-none segment use
  function automatic logic joined(logic [SEGS-1:0] mask, logic split);
    case ($countones(
        mask
    ))
      1: return 1'b1;
      2: return mask[0] ? i_ring_cfg.join_low : i_ring_cfg.join_high;
      default: return split ? i_ring_cfg.join_low && i_ring_cfg.join_high : i_ring_cfg.join_all;
    endcase
  endfunction

  logic [SLOTS-1:0] partial;
  logic [SLOTS-1:0] hold_flags;
  logic [SLOTS-1:0] claim_clear;

  // A claimed job waits only for jobs that drain, and two claims never share a segment, so
  // claims turn into runs without a clash. A held slot keeps its record until it lets go.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      hold_flags[s] = $countones({i_swap_run[s], i_drain[s], i_claim[s]}) <= 1 &&
          (!(i_swap_run[s] || i_drain[s] || i_claim[s]) ||
           (i_slot_state[s] == SLOT_RUN && i_slot_started[s]));
      claim_clear[s] = 1'b1;
      for (int o = 0; o < SLOTS; o++) begin
        if (o != s && i_ahead != '0 && i_ahead[s][o] == i_ahead[o][s]) claim_clear[s] = 1'b0;
        if (o != s && i_claim[s] && (i_claim[o] || i_swap_run[o])
            && (i_slot_masks[o] & i_slot_masks[s]) != '0)
          claim_clear[s] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [SEGS-1:0] others;
      others = '0;
      for (int o = 0; o < SLOTS; o++) begin
        if (o != s && (i_swap_run[o] || i_drain[o])) others |= i_slot_masks[o];
      end
      partial[s] = i_swap_run[s] &&
          ((others & i_slot_masks[s]) != '0 || !joined(i_slot_masks[s], i_slot_split[s]));
    end
  end

  // What the swap unit sees of the slot records and of the deficit stage. The wait proof runs
  // on wdw_sched_swap alone and assumes exactly these.
  logic [SLOTS-1:0][NUM_SEGS-1:0] mask_r;
  logic [SLOTS-1:0] recorded_r;
  logic [SLOTS-1:0] record_stable;
  logic [SLOTS-1:0] swap_resident_r;
  logic [SLOTS-1:0] swap_stop_r;
  logic [SLOTS-1:0] swap_done_r;
  logic [SLOTS-1:0] swap_inputs;
  logic charge_taken_r;
  logic charge_ready_r;
  logic charge_free_r;
  logic [3:0] ready_low_r;
  logic charge_stage_ok;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      mask_r[s]     <= i_slot_job[s].seg_mask;
      recorded_r[s] <= i_rst_n && i_slot_state[s] != SLOT_FREE;
    end
    swap_resident_r <= i_rst_n ? i_swap_resident : '0;
    swap_stop_r     <= i_swap_stop;
    swap_done_r     <= i_swap_done;
    charge_taken_r  <= i_rst_n && i_charge_valid && i_charge_ready;
    charge_ready_r  <= !i_rst_n || i_charge_ready;
    charge_free_r   <= !i_charge_valid && i_charge_idle;
    if (!i_rst_n || i_charge_ready || !i_charge_valid) ready_low_r <= '0;
    else if (ready_low_r != '1) ready_low_r <= ready_low_r + 4'd1;
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      record_stable[s] = !recorded_r[s] || i_slot_state[s] == SLOT_FREE
          || i_slot_job[s].seg_mask == mask_r[s];
      swap_inputs[s] = (!i_swap_live[s] || (i_swap_resident[s] && !i_swap_done[s]))
          && (!(swap_resident_r[s] && i_swap_resident[s])
              || ((i_swap_stop[s] || !swap_stop_r[s]) && (i_swap_done[s] || !swap_done_r[s])));
    end
  end

  // an expiry charge stays requested and its swap undecided until it is taken
  logic expiry_charges_ok;

  assign expiry_charges_ok = (i_expiry_pend & ~i_charge_pend) == '0
      && (i_expiry_pend == '0 || i_expiry);

  // A charge waits at most for the refill under way, because a refill starts only while no charge
  // is requested or in the stage.
  assign charge_stage_ok = i_charge_idle == !charge_taken_r
      && (i_charge_ready || !i_charge_valid || ready_low_r < 4'(REFILL_CYCLES))
      && (i_charge_ready || !charge_ready_r || charge_free_r)
      && (!i_sweep || (ready_low_r <= 4'(i_sweep_group) && (i_sweep_group != '0 || !i_product)
          && i_charge_idle));

  // bounded wait, counted from the first eligible cycle to the run
  logic [SLOTS-1:0][WAIT_BITS-1:0] wait_r;
  logic [WAIT_BITS-1:0] wait_bound;

  // The slice that bounds a wait is the one loaded at the last expiry or the one before, because
  // a new SLICE value only takes effect at an expiry and the first slice after reset is the
  // timer's start value.
  logic [WAIT_BITS-1:0] period_r;
  logic [WAIT_BITS-1:0] period_prev_r;
  logic load_r;

  always_ff @(posedge i_clk) begin
    load_r <= !i_rst_n || i_slice_count <= SLICE_W'(1);
    if (load_r && i_rst_n) begin
      period_r      <= WAIT_BITS'(i_slice_count);
      period_prev_r <= period_r;
    end
    if (!i_rst_n) begin
      period_r      <= '0;
      period_prev_r <= '0;
    end
  end

  assign wait_bound = (period_r > period_prev_r ? period_r : period_prev_r)
      + WAIT_BITS'(MM_LATENCY_MAX + SWAP_CYCLES);

  logic [SLOTS-1:0] waited;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) waited[s] = wait_r[s] > wait_bound;
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!i_rst_n || i_swap_run[s] || !(i_eligible[s] || (i_claim[s] && wait_r[s] != '0))) begin
        wait_r[s] <= '0;
      end else if (wait_r[s] != '1) begin
        wait_r[s] <= wait_r[s] + WAIT_BITS'(1);
      end
    end
  end

  // admission of the reserving head
  logic res_shape;
  logic reserved_taken;
  logic [9:0] admit_wait_r;
  logic admit_blocked;

  assign reserved_taken = i_admit_valid && i_adm_kind == KIND_ADMIT && !i_adm_fail && !i_adm_bankless
      && i_res_valid && (adm_cells & i_res_cells) != '0 && i_admit_queue != i_res_queue;
  assign admit_blocked = !i_cpl_space || !i_engine_ready || i_sys_req_valid || i_unmark_pending;

  always_comb begin
    res_shape = !i_res_valid;
    for (int c = 0; c < CELLS; c++) begin
      logic [SEG_W-1:0] lead;
      logic [NUM_SEGS-1:0] segs;
      lead = SEG_W'(c >> 1);
      segs = need_mask(i_res_need, lead, SEGS);
      if (lead_fits(i_res_need, lead) && i_res_cells == CELLS'(mask_cells(segs, c[0])))
        res_shape = 1'b1;
    end
  end

  // A failed head waits in ADM_FAIL behind the completion pushes of retirement and of the bankless
  // unit. Each retirement holds the push for two cycles, its own and that of its record, and
  // leaves its slot retiring or free, while the bankless unit pushes once and is then idle.
  logic [$clog2(SLOTS+1)-1:0] slots_retired;
  logic fail_wait_ok;

  always_comb begin
    slots_retired = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (i_slot_state[s] == SLOT_RETIRE || i_slot_state[s] == SLOT_FREE) slots_retired++;
    end
    fail_wait_ok = (i_adm_state != ADM_DESC || i_adm_take || admit_wait_r < 10'(DESC_CYCLES))
        && (i_adm_state != ADM_FAIL || admit_wait_r <= 10'(DESC_CYCLES) + 10'(2 * slots_retired)
            + 10'(i_bankless_idle));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_res_valid || !i_res_eligible || (i_res_cells & i_cell_busy) != '0
        || i_admit_valid || admit_blocked) begin
      admit_wait_r <= '0;
    end else if (admit_wait_r != '1) begin
      admit_wait_r <= admit_wait_r + 10'd1;
    end
  end

  // Spill state. A decided slot runs its started job until it is spilled, a spilled or failed one
  // waits to retire, and a restoring one holds a job that has not started. The request names the
  // job of its slot, the reserved records match the decided jobs, and every queue flag shows the
  // shape of the oldest live entry of its queue, whose stored fields give that shape.
  logic [SLOTS-1:0] spill_slot_ok;
  logic spill_send_ok;
  logic spill_send_idle;
  logic spill_records_ok;
  logic spill_entries_ok;
  logic [SPILL_RECORDS-1:0] entry_live;
  logic [QUEUES-1:0] queue_flag_ok;

  // the sections of a transfer are those of the job in its lead slot
  function automatic logic sections_fit(spill_sec_t [1:0] sec, logic [SLOT_BITS-1:0] lead);
    if (i_slot_split[lead])
      return sec[0].seg_mask == NUM_SEGS'(2'b11) && sec[1].seg_mask == NUM_SEGS'(4'b1100)
          && sec[1].slot == SLOT_W'(lead ^ PEER);
    return sec[0].seg_mask == i_slot_job[lead].seg_mask && sec[1].seg_mask == '0;
  endfunction

  function automatic spill_entry_t entry_fields(logic [STORE_WORD-1:0] word);
    return spill_entry_t'(word[$bits(spill_entry_t)-1:0]);
  endfunction

  // Every job in a slot that is neither free nor retiring nor left by its spill, and every spilled
  // job, holds a job number of its own, and the used numbers are exactly those.
  logic numbers_ok;

  always_comb begin
    logic [SLOTS+SPILL_RECORDS-1:0] held;
    logic [SLOTS+SPILL_RECORDS-1:0][JOB_W-1:0] number;
    numbers_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      held[s]   = !(i_slot_state[s] inside {SLOT_FREE, SLOT_RETIRE}) && !i_spill_out[s];
      number[s] = i_slot_number[s];
    end
    for (int e = 0; e < SPILL_RECORDS; e++) begin
      held[SLOTS+e]   = i_entry_valid[e];
      number[SLOTS+e] = i_entry_job[e];
    end
    for (int j = 0; j < JOB_ENTRIES; j++) begin
      logic holder;
      holder = 1'b0;
      for (int h = 0; h < SLOTS + SPILL_RECORDS; h++) begin
        if (held[h] && number[h] == JOB_W'(j)) holder = 1'b1;
      end
      if (i_job_used[j] != holder) numbers_ok = 1'b0;
    end
    for (int h = 0; h < SLOTS + SPILL_RECORDS; h++) begin
      for (int g = 0; g < h; g++) begin
        if (held[h] && held[g] && number[h] == number[g]) numbers_ok = 1'b0;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      spill_slot_ok[s] = $countones({i_spill_decided[s], i_spill_out[s], i_spill_restoring[s],
                                     i_spill_failed[s]}) <= 1
          && {1'b0, i_slot_job[s].queue} < (QUEUE_W + 1)'(QUEUES)
          && (i_slot_state[s] == SLOT_FREE || i_slot_job[s].sys || set_fits(
              head_need(i_slot_job[s].op, i_slot_job[s].cls, i_slot_key_type[s]),
              i_slot_job[s].seg_mask, SLOT_BITS'(s)
          ))
          && (i_slot_state[s] == SLOT_FREE || i_slot_split[s] == crt_split(
              i_slot_job[s].op, i_slot_job[s].cls, i_slot_key_type[s]
          ))
          && (!i_spill_decided[s] || (i_slot_state[s] == SLOT_RUN && i_slot_started[s]
              && !i_slot_job[s].sys))
          && (!(i_spill_out[s] || i_spill_failed[s])
              || i_slot_state[s] inside {SLOT_FINISH, SLOT_RETIRE, SLOT_FREE})
          && (!i_spill_restoring[s] || (i_slot_state[s] == SLOT_RUN && !i_slot_started[s]
              && !i_start_pend[s] && (!i_slot_split[s] || (!i_start_pend[SLOT_BITS'(s)^PEER]
              && !i_slot_started[SLOT_BITS'(s)^PEER]))));
    end
    spill_send_idle = i_send_state == 3'd0 || (!i_swap_run[i_send_slot] && !i_drain[i_send_slot]);
    spill_send_ok = i_send_state <= 3'd4 && (!(i_send_state inside {3'd3, 3'd4})
        || (i_spill_decided[i_send_slot] && i_spill_req.job == i_slot_number[i_send_slot]
            && i_spill_req.split == i_slot_split[i_send_slot]
            && SLOT_BITS'(i_spill_req.sec[0].slot) == i_send_slot
            && {1'b0, i_spill_req.sec[0].slot} < (SLOT_W + 1)'(SLOTS)
            && sections_fit(i_spill_req.sec, i_send_slot)
            && i_spill_req.split == crt_split(
                i_spill_req.ident.op, i_spill_req.ident.cls, i_spill_req.ident.key_type)
            && i_spill_req.ident.queue == i_slot_job[i_send_slot].queue
            && i_spill_req.ident.op == i_slot_job[i_send_slot].op
            && i_spill_req.ident.cls == i_slot_job[i_send_slot].cls
            && i_spill_req.ident.key_type == i_slot_key_type[i_send_slot]
            && i_record_reserved[i_spill_req.record]
            && (i_record_reserved & ((SPILL_RECORDS'(1) << i_spill_req.record) - 1)) == '0))
        && (!i_restore_pend || (i_spill_restoring[SLOT_BITS'(i_restore_req.sec[0].slot)]
            && {1'b0, i_restore_req.sec[0].slot} < (SLOT_W + 1)'(SLOTS)
            && i_slot_number[SLOT_BITS'(i_restore_req.sec[0].slot)] == i_restore_req.job
            && sections_fit(i_restore_req.sec, SLOT_BITS'(i_restore_req.sec[0].slot))));
    spill_records_ok = $countones(i_record_reserved) == $countones(i_spill_decided)
        && (i_record_reserved & i_entry_valid) == '0;
    spill_entries_ok = !i_store_read_valid
        || i_store_word == i_entry_word[i_store_read_record];
    for (int e = 0; e < SPILL_RECORDS; e++) begin
      spill_entry_t word;
      word = entry_fields(i_entry_word[e]);
      entry_live[e] = i_entry_valid[e] && !i_entry_abort[e];
      if (i_entry_valid[e] && (i_entry_need[e] == NEED_NONE || {1'b0, i_entry_queue[e]} >= (QUEUE_W + 1)'(QUEUES)
          || head_need(word.op, word.cls, word.key_type) != i_entry_need[e]
          || word.split != crt_split(word.op, word.cls, word.key_type)
          || i_entry_older[e][e]))
        spill_entries_ok = 1'b0;
      for (int f = 0; f < SPILL_RECORDS; f++) begin
        if (e != f && i_entry_valid[e] && i_entry_valid[f]
            && i_entry_older[e][f] == i_entry_older[f][e])
          spill_entries_ok = 1'b0;
      end
    end
    for (int q = 0; q < QUEUES; q++) begin
      logic found;
      found = 1'b0;
      queue_flag_ok[q] = 1'b1;
      for (int e = 0; e < SPILL_RECORDS; e++) begin
        logic first;
        first = entry_live[e] && QUEUE_BITS'(i_entry_queue[e]) == QUEUE_BITS'(q)
            && {1'b0, i_entry_queue[e]} < (QUEUE_W + 1)'(QUEUES);
        for (int f = 0; f < SPILL_RECORDS; f++) begin
          if (entry_live[f] && i_entry_older[e][f] && i_entry_queue[f] == i_entry_queue[e])
            first = 1'b0;
        end
        if (first && !i_spill_aborted[q]) begin
          found = 1'b1;
          if (i_spilled_need[q] != i_entry_need[e]) queue_flag_ok[q] = 1'b0;
        end
      end
      if (!found && i_spilled_need[q] != NEED_NONE) queue_flag_ok[q] = 1'b0;
    end
  end

`ifdef FORMAL
  // the harness's sequencer rule as the swap unit sees it, which the testbench's slower sequencer
  // model does not follow
  logic [SLOTS-1:0][1:0] stop_age_r;
  logic [SLOTS-1:0] drain_bound;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!i_rst_n || i_swap_run[s]) stop_age_r[s] <= '0;
      else if (stop_age_r[s] != '1) stop_age_r[s] <= stop_age_r[s] + 2'd1;
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      drain_bound[s] = !i_drain[s] || stop_age_r[s] < 2'(DRAIN_MAX) || i_swap_drained[s];
    end
  end

  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) reset_seen_r <= reset_seen_r || !i_rst_n;

  always_comb begin
    if (reset_seen_r && i_rst_n) begin
`ifdef CHECK_BANKS
      assert (!slot_overlap && !ctx_overlap && !start_clash);
      assert ((!adm_taking || adm_set_free) && desc_slot && key_cmd_slot);
      assert (i_adm_state != ADM_IDLE || i_adm_settle == 2'd3 || free_cells_current);
      assert (i_adm_state != ADM_IDLE || i_adm_settle >= 2'd2 || cand_current);
      assert (lead_cell == '1);
      assert (ctx_record == '1);
      assert (split_lead == '1);
      assert (start_flags == '1);
      assert (loaded_flags == '1);
      assert (peer_free == '1);
      assert (own_slot == '1);
      assert (retired == '1);
      assert (!i_job_start_valid || start_in_record);
      assert (slot_legal == '1 && encodings_valid);
      assert (adm_matches_head && cand_matches_head);
`endif
`ifdef CHECK_SEGMENTS
      assert (record_stable == '1 && swap_inputs == '1 && drain_bound == '1);
      assert (charge_stage_ok && expiry_charges_ok);
      assert (partial == '0);
      assert (hold_flags == '1);
      assert (claim_clear == '1);
`endif
`ifdef CHECK_SPILL
      assert (spill_slot_ok == '1);
      assert (spill_send_ok && spill_send_idle);
      assert (spill_records_ok);
      assert (spill_entries_ok);
      assert (queue_flag_ok == '1);
      assert (numbers_ok);
`endif
`ifdef CHECK_WAIT
      assert (waited == '0);
`endif
`ifdef CHECK_ADMIT
      assert (!i_res_valid || (i_res_cells != '0 && i_res_pointer == i_res_queue));
      assert (res_shape);
      assert (!reserved_taken);
      assert (fail_wait_ok);
      assert (admit_wait_r < 10'(ADMIT_TURN));
      assert (admit_wait_r < 10'(ADMIT_BOUND));
`endif
    end
  end
`else
  a_banks_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !slot_overlap && !ctx_overlap)
  else $error("wdw_sched_props: two jobs hold one bank");

  a_admission_set_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!adm_taking || adm_set_free) && desc_slot && key_cmd_slot)
  else $error("wdw_sched_props: admission into a held bank set");

  a_admission_view_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adm_state == ADM_IDLE |->
      (i_adm_settle == 2'd3 || free_cells_current) && (i_adm_settle >= 2'd2 || cand_current))
  else $error("wdw_sched_props: settled admission sees a stale bank state");

  a_context_in_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_record == '1 && retired == '1)
  else $error("wdw_sched_props: loaded context outside its slot record");

  a_slot_record_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lead_cell == '1 && split_lead == '1 && own_slot == '1)
  else $error("wdw_sched_props: slot record without its lead cell or slot number");

  a_start_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_flags == '1 && (!i_job_start_valid || start_in_record))
  else $error("wdw_sched_props: context start outside its slot record");

  a_slot_encoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_legal == '1 && encodings_valid)
  else $error("wdw_sched_props: slot record with an illegal state or bank set");

  a_admission_fits_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_matches_head && cand_matches_head)
  else $error("wdw_sched_props: admission set does not fit its head");

  a_loaded_contexts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loaded_flags == '1 && peer_free == '1)
  else $error("wdw_sched_props: loaded context without a started slot");

  a_start_free_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !start_clash)
  else $error("wdw_sched_props: context loaded onto a held bank");

  a_spill_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spill_slot_ok == '1 && spill_send_ok && spill_send_idle && spill_records_ok && spill_entries_ok
      && queue_flag_ok == '1 && numbers_ok)
  else $error("wdw_sched_props: spill flags, requests or entries out of step with the slots");

  a_record_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_stable == '1)
  else $error("wdw_sched_props: bank set of a held slot record changed");

  a_swap_inputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_inputs == '1)
  else $error("wdw_sched_props: stop or done flag of a resident job fell");

  a_charge_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) charge_stage_ok && expiry_charges_ok)
  else $error("wdw_sched_props: deficit stage out of step with the charges");

  a_hold_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_flags == '1 && claim_clear == '1)
  else $error("wdw_sched_props: claim, run and drain of slots out of step");

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_all_or_none :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_run[s] |-> !partial[s])
    else $error("wdw_sched_props: slot %0d runs without all of its segments", s);

    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !waited[s])
    else $error("wdw_sched_props: slot %0d waited %0d cycles", s, wait_r[s]);
  end

  a_reservation_at_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid |-> i_res_cells != '0 && i_res_pointer == i_res_queue && res_shape)
  else $error("wdw_sched_props: reservation without a set or away from the pointer");

  a_reservation_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !reserved_taken)
  else $error("wdw_sched_props: admission into a set reserved by another queue");

  a_failed_head_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fail_wait_ok)
  else $error("wdw_sched_props: failed head waited past its completion pushes");

  a_reserved_taken_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit_wait_r < 10'(ADMIT_TURN))
  else $error("wdw_sched_props: reserved set free and its head not taken");

  a_reserved_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit_wait_r < 10'(ADMIT_BOUND))
  else $error("wdw_sched_props: reserved set free and its head not admitted");
`endif

endmodule

`ifndef WDW_PROPS_MM_LATENCY
`define WDW_PROPS_MM_LATENCY 828
`endif
`ifndef WDW_PROPS_WAIT_BITS
`define WDW_PROPS_WAIT_BITS 16
`endif

bind wdw_sched wdw_sched_props #(
    .SEGS          (SEGS),
    .QUEUE_BITS    (QUEUE_BITS),
    .MM_LATENCY_MAX(`WDW_PROPS_MM_LATENCY),
    .WAIT_BITS     (`WDW_PROPS_WAIT_BITS)
) u_props (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_slice_count    (SLICE_W'(u_slices.u_swap.slice_count_r)),
    .i_desc_write     (desc_write_r),
    .i_slot_wait      (slot_wait),
    .i_slot_job       (slot_job),
    .i_kc_busy        (kc_busy),
    .i_kc_bankless    (kc_bankless),
    .i_kc_slot        (kc_slot),
    .i_cmd_pend       (slot_cmd_pend),
    .i_slot_state     (slot_state),
    .i_slot_cells     (slot_cells),
    .i_slot_masks     (slot_masks),
    .i_slot_split     (slot_split),
    .i_restore_take   (o_restore_req_valid && i_restore_req_ready),
    .i_restore_sec    (o_restore_req.sec),
    .i_restore_done   (i_restore_done_valid),
    .i_job_start_valid(o_job_start_valid),
    .i_start_slot     (o_job_start.slot),
    .i_start_mask     (o_job_start.seg_mask),
    .i_ctx_retire     (o_ctx_retire),
    .i_swap_run       (swap_run),
    .i_drain          (drain),
    .i_claim          (u_slices.u_swap.claim_r),
    .i_eligible       (u_slices.u_swap.eligible),
    .i_ring_cfg       (o_ring_cfg),
    .i_adm_state      (adm_state_r),
    .i_adm_settle     (u_admit.adm_settle_r),
    .i_sys_ready      (o_sys_req_ready),
    .i_cell_free_r    (CELLS'(u_drr.cell_free_r)),
    .i_cand_valid     (cand_valid),
    .i_cand_slot      (cand_slot),
    .i_cand_mask      (cand_mask),
    .i_slot_started   (slot_started),
    .i_start_pend     (slot_start_pend),
    .i_admit_valid    (o_admit_valid),
    .i_admit_queue    (o_admit_queue),
    .i_adm_kind       (adm_kind_r),
    .i_adm_fail       (adm_fail_r),
    .i_adm_bankless   (adm_bankless_r),
    .i_adm_slot       (adm_slot_r),
    .i_adm_mask       (adm_mask_r),
    .i_res_valid      (u_drr.res_valid_r),
    .i_res_queue      (u_drr.res_queue_r),
    .i_res_pointer    (u_drr.pointer_r),
    .i_res_cells      (res_cells),
    .i_cell_busy      (cell_busy),
    .i_res_eligible   (u_drr.elig_r[u_drr.res_queue_r]),
    .i_res_need       (u_drr.res_need_r),
    .i_cpl_space      (cpl_space),
    .i_engine_ready   (i_engine_ready),
    .i_sys_req_valid  (i_sys_req_valid),
    .i_unmark_pending (unmark_pending),
    .i_bankless_idle  (bl_idle),
    .i_head_valid     (i_head_valid),
    .i_need           (need_now),
    .i_head_need      (need_r),
    .i_spilled_recent (spilled | u_admit.spilled_r | u_admit.spilled_rr),
    .i_took           (took_r),
    .i_adm_queue      (adm_queue_r),
    .i_adm_lost       (u_admit.adm_lost_r),
    .i_adm_take       (u_admit.take_r),
    .i_head_valid_r   (u_admit.head_valid_r),
    .i_cand_queue     (cand_queue),
    .i_ahead          (u_slices.u_swap.ahead_r),
    .i_swap_resident  (resident_slot),
    .i_swap_live      (live),
    .i_swap_stop      (slot_stop),
    .i_swap_done      (ctx_done),
    .i_swap_drained   (ctx_drained),
    .i_expiry_pend    (u_slices.u_swap.expiry_pend_r),
    .i_charge_pend    (charge_pend),
    .i_expiry         (expiry),
    .i_spill_decided  (u_spill.spill_r),
    .i_spill_out      (u_spill.out_r),
    .i_spill_restoring(u_spill.restoring_r),
    .i_spill_failed   (u_spill.failed_r),
    .i_send_state     (3'(u_spill.send_state_r)),
    .i_send_slot      (u_spill.send_slot_r),
    .i_spill_req      (u_spill.spill_req_r),
    .i_restore_pend   (u_spill.o_restore_req_valid),
    .i_restore_req    (u_spill.restore_req_r),
    .i_record_reserved(u_spill.reserved_r),
    .i_entry_valid    (u_spill.valid_r),
    .i_entry_abort    (u_spill.abort_r),
    .i_entry_queue    (u_spill.queue_r),
    .i_entry_need     (u_spill.need_r),
    .i_entry_older    (u_spill.older_r),
    .i_entry_word     (u_spill.u_entries.mem[0:SPILL_RECORDS-1]),
    .i_store_read_valid(u_spill.store_read_valid_r),
    .i_store_read_record(u_spill.store_read_record_r),
    .i_store_word     (u_spill.store_word),
    .i_spilled_need   (u_spill.spilled_need_r),
    .i_spill_aborted  (u_spill.aborted_r),
    .i_slot_number    (slot_number),
    .i_slot_key_type  (slot_key_type),
    .i_job_used       (job_used),
    .i_entry_job      (u_spill.job_r),
    .i_sweep          (u_drr.sweep_r),
    .i_sweep_group    (3'(u_drr.sweep_group_r)),
    .i_product        (u_drr.product_valid_r),
    .i_charge_valid   (charge_valid),
    .i_charge_ready   (charge_ready),
    .i_charge_idle    (charge_idle)
);
