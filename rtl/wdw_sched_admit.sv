module wdw_sched_admit
  import wdw_pkg::*;
  import wdw_sched_pkg::*;
#(
    parameter int unsigned QUEUES = NUM_QUEUES,
    parameter int unsigned SEGS = NUM_SEGS,
    localparam int unsigned QUEUE_BITS = $clog2(QUEUES),
    localparam int unsigned CELLS = 2 * SEGS,
    localparam int unsigned SLOT_BITS = $clog2(CELLS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_engine_ready,
    input logic [QUEUES-1:0] i_head_valid,

    // head summary and queue identity, read by queue from fetch
    output logic [QUEUE_BITS-1:0] o_head_queue,
    input head_info_t i_head_info,
    input logic [TENANT_W-1:0] i_head_tenant,
    input logic [RID_W-1:0] i_head_rid,

    // candidates and bank state
    input logic                  i_cand_valid,
    input logic [QUEUE_BITS-1:0] i_cand_queue,
    input logic                  i_cand_first,
    input logic [ SLOT_BITS-1:0] i_cand_slot,
    input logic [      SEGS-1:0] i_cand_mask,
    input logic                  i_refilling,
    input logic [     CELLS-1:0] i_cell_busy,
    input logic [     CELLS-1:0] i_res_cells,
    input logic [QUEUE_BITS-1:0] i_res_queue,
    input logic                  i_bankless_idle,
    input logic                  i_cpl_space,

    // spilled jobs, which come before the head of their queue
    input  logic [QUEUES-1:0] i_spilled,
    input  logic              i_restore_fit,
    input  logic              i_restore_busy,
    output logic              o_restore_read,
    output logic              o_restore_take,

    // start-up key setups
    input  logic i_sys_req_valid,
    input  cls_e i_sys_req_cls,
    output logic o_sys_req_ready,

    // key checks
    output logic         o_key_chk_valid,
    output key_chk_req_t o_key_chk,
    input  logic         i_key_chk_valid,
    input  key_chk_e     i_key_chk,
    input  logic         i_key_event,

    // fetch
    output logic                  o_admit_valid,
    output logic [QUEUE_BITS-1:0] o_admit_queue,
    input  logic                  i_desc_valid,
    input  logic [          63:0] i_desc_cookie,
    input  logic [          15:0] i_desc_index,

    // the admission in progress
    output adm_state_e                  o_state,
    output adm_kind_e                   o_kind,
    output logic       [QUEUE_BITS-1:0] o_queue,
    output logic                        o_first,
    output logic       [ SLOT_BITS-1:0] o_slot,
    output logic       [      SEGS-1:0] o_mask,
    output logic                        o_bankless,
    output logic                        o_fail,
    output cpl_req_t                    o_fail_cpl,
    output logic       [     RID_W-1:0] o_rid,
    input  logic                        i_fail_taken,
    output logic       [    QUEUES-1:0] o_took,
    output logic       [    QUEUES-1:0] o_held,
    output logic                        o_unmark_pending
);

  // per-queue head flags
  logic       [    QUEUES-1:0] head_valid_r;
  logic       [    QUEUES-1:0] took_r;
  logic       [    QUEUES-1:0] held_r;
  logic       [    QUEUES-1:0] retry_r;
  logic       [    QUEUES-1:0] probed_r;
  logic       [    QUEUES-1:0] committed_r;
  logic       [    QUEUES-1:0] marked_r;
  logic       [    QUEUES-1:0] unmark_r;
  logic       [QUEUE_BITS-1:0] probe_pointer_r;
  logic       [QUEUE_BITS-1:0] unmark_pointer_r;

  // admission
  adm_state_e                  adm_state_r;
  adm_kind_e                   adm_kind_r;
  logic       [QUEUE_BITS-1:0] adm_queue_r;
  logic                        adm_first_r;
  logic       [ SLOT_BITS-1:0] adm_slot_r;
  logic       [      SEGS-1:0] adm_mask_r;
  logic                        adm_bankless_r;
  logic                        adm_fail_r;
  status_e                     adm_status_r;
  logic       [          63:0] adm_cookie_r;
  logic       [          15:0] adm_index_r;
  logic       [           1:0] adm_settle_r;
  logic                        adm_lost_r;
  logic                        take_r;

  assign o_state           = adm_state_r;
  assign o_kind            = adm_kind_r;
  assign o_queue           = adm_queue_r;
  assign o_first           = adm_first_r;
  assign o_slot            = adm_slot_r;
  assign o_mask            = adm_mask_r;
  assign o_bankless        = adm_bankless_r;
  assign o_fail            = adm_fail_r;
  assign o_fail_cpl.queue  = QUEUE_W'(adm_queue_r);
  assign o_fail_cpl.index  = adm_index_r;
  assign o_fail_cpl.cookie = adm_cookie_r;
  assign o_fail_cpl.status = adm_status_r;
  assign o_took            = took_r;
  assign o_held            = held_r | retry_r;
  assign o_unmark_pending  = unmark_r != '0;
  assign o_head_queue      = adm_queue_r;

  // the check request, whose handle a release takes from the key marks
  key_chk_req_t key_chk_r;

  // admission decisions
  logic adm_probe_valid;
  logic [QUEUE_BITS-1:0] adm_probe_queue;
  logic [QUEUES-1:0] probe_vector;
  logic sys_open;
  logic [SLOT_W+NUM_SEGS-1:0] sys_set;
  logic [QUEUE_BITS-1:0] unmark_queue;
  logic [CELLS-1:0] sys_avail;
  need_e sys_need;
  logic cand_ok;
  logic check_answered;
  logic [CELLS-1:0] adm_cells;
  logic set_reserved;
  logic head_here;
  logic marking;

  assign probe_vector = i_head_valid & ~held_r & (~probed_r | retry_r) & ~committed_r & ~took_r
                      & {QUEUES{i_bankless_idle}};
  assign adm_probe_valid = probe_vector != '0;
  assign adm_probe_queue = QUEUE_BITS'(rotate_pick(
      NUM_QUEUES'(probe_vector), QUEUE_W'(probe_pointer_r)
  ));
  assign unmark_queue = QUEUE_BITS'(rotate_pick(NUM_QUEUES'(unmark_r), QUEUE_W'(unmark_pointer_r)));
  assign sys_need = (i_sys_req_cls == CLS_384) ? NEED_ONE : head_need(
      OP_SYS_SETUP, i_sys_req_cls, KT_MOD
  );
  assign sys_avail = ~i_cell_busy & ~i_res_cells;
  assign sys_open = set_open(sys_need, NUM_CELLS'(sys_avail), SEGS);
  assign sys_set = set_pick(sys_need, NUM_CELLS'(sys_avail), SEGS);
  // The candidate was chosen from the head of two cycles before, and fetch can put another head
  // in its place once it has fallen, so the head must also have been valid in the last cycle.
  assign cand_ok = i_cand_valid && i_head_valid[i_cand_queue] && head_valid_r[i_cand_queue]
                && !took_r[i_cand_queue] && !held_r[i_cand_queue] && !i_refilling && i_engine_ready
                && !i_spilled[i_cand_queue];
  assign check_answered = adm_state_r == ADM_CHECK && i_key_chk_valid;

  // The candidate and the probe read the head of their queue in ADM_READ, where the summary
  // arrives from fetch in the cycle of the read.
  logic cand_take;
  logic restore_cand;
  key_chk_req_t check_req;

  assign cand_take = cand_ok && i_cpl_space && adm_settle_r == '0;
  assign restore_cand = i_cand_valid && i_spilled[i_cand_queue] && !i_refilling && i_engine_ready
      && !i_restore_busy && adm_settle_r == '0;
  assign check_req = '{
          op: i_head_info.op,
          cls: i_head_info.cls,
          key_type: i_head_info.key_type,
          key_in_buffer: i_head_info.key_in_buffer,
          handle: i_head_info.key_handle,
          tenant: i_head_tenant
      };

  // A head can fall while it is checked or in the cycle it is taken, when its queue is disabled
  // or halted. The admission is then dropped with its bank set, and a mark its check left on the
  // key is released like that of any dropped head.
  // A reservation can also land on the set while it is checked, because the reservation is chosen
  // from the busy cells alone. The admission is dropped the same way and its head tried again.
  assign adm_cells = CELLS'(mask_cells(NUM_SEGS'(adm_mask_r), adm_slot_r[0]));
  assign set_reserved = (adm_kind_r == KIND_ADMIT || adm_kind_r == KIND_RESTORE)
      && adm_queue_r != i_res_queue && (adm_cells & i_res_cells) != '0;
  assign head_here = i_head_valid[adm_queue_r] && !adm_lost_r && !set_reserved;
  assign o_admit_valid = take_r && head_here;
  // a restore is an admission without a head, check or descriptor
  assign o_restore_read = adm_state_r == ADM_READ && adm_kind_r == KIND_RESTORE;
  assign o_restore_take = adm_state_r == ADM_CHECK && adm_kind_r == KIND_RESTORE && !set_reserved
      && i_spilled[adm_queue_r] && i_restore_fit;
  assign marking = check_answered && adm_kind_r != KIND_UNMARK
      && (o_key_chk.op == OP_KEY_SETUP || o_key_chk.op == OP_KEY_DELETE)
      && (i_key_chk == KCHK_OK || i_key_chk == KCHK_WAIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_state_r      <= ADM_IDLE;
      adm_kind_r       <= KIND_ADMIT;
      adm_queue_r      <= '0;
      adm_first_r      <= 1'b0;
      adm_slot_r       <= '0;
      adm_mask_r       <= '0;
      adm_bankless_r   <= 1'b0;
      adm_fail_r       <= 1'b0;
      adm_status_r     <= ST_OK;
      adm_cookie_r     <= '0;
      adm_index_r      <= '0;
      adm_settle_r     <= '0;
      adm_lost_r       <= 1'b0;
      take_r           <= 1'b0;
      o_admit_queue    <= '0;
      o_key_chk_valid  <= 1'b0;
      key_chk_r        <= '0;
      o_rid            <= '0;
      o_sys_req_ready  <= 1'b0;
      probe_pointer_r  <= '0;
      unmark_pointer_r <= '0;
    end else begin
      take_r          <= 1'b0;
      o_key_chk_valid <= 1'b0;
      o_sys_req_ready <= 1'b0;
      case (adm_state_r)
        ADM_IDLE: begin
          adm_lost_r <= 1'b0;
          if (unmark_r != '0) begin
            // a dropped head releases the mark its check left on the key, with a check of
            // OP_NONE that the key store takes as the release and never answers
            adm_kind_r       <= KIND_UNMARK;
            adm_queue_r      <= unmark_queue;
            unmark_pointer_r <= unmark_queue + QUEUE_BITS'(1);
            o_key_chk_valid  <= 1'b1;
            key_chk_r        <= '0;
            key_chk_r.op     <= OP_NONE;
            adm_state_r      <= ADM_SETTLE;
          end else if (i_sys_req_valid && !o_sys_req_ready && sys_open) begin
            o_sys_req_ready <= 1'b1;
            adm_slot_r      <= SLOT_BITS'(sys_set[SLOT_W+NUM_SEGS-1:NUM_SEGS]);
            adm_mask_r      <= SEGS'(sys_set[NUM_SEGS-1:0]);
            adm_state_r     <= ADM_SETTLE;
          end else if (restore_cand) begin
            adm_kind_r     <= KIND_RESTORE;
            adm_queue_r    <= i_cand_queue;
            adm_first_r    <= i_cand_first;
            adm_slot_r     <= i_cand_slot;
            adm_mask_r     <= i_cand_mask;
            adm_bankless_r <= 1'b0;
            adm_fail_r     <= 1'b0;
            adm_state_r    <= ADM_READ;
          end else if (cand_take) begin
            adm_kind_r     <= KIND_ADMIT;
            adm_queue_r    <= i_cand_queue;
            adm_first_r    <= i_cand_first;
            adm_slot_r     <= i_cand_slot;
            adm_mask_r     <= i_cand_mask;
            adm_bankless_r <= 1'b0;
            adm_fail_r     <= 1'b0;
            adm_state_r    <= ADM_READ;
          end else if (adm_probe_valid && i_cpl_space && adm_settle_r == '0 && i_engine_ready) begin
            adm_kind_r      <= KIND_PROBE;
            adm_queue_r     <= adm_probe_queue;
            adm_bankless_r  <= 1'b0;
            adm_fail_r      <= 1'b0;
            probe_pointer_r <= adm_probe_queue + QUEUE_BITS'(1);
            adm_state_r     <= ADM_READ;
          end
          if (i_refilling) adm_settle_r <= 2'(SETTLE_CYCLES);
          else if (adm_settle_r != '0) adm_settle_r <= adm_settle_r - 2'd1;
        end

        // a head that fell or a set reserved meanwhile ends the admission before any check
        ADM_READ: begin
          if (adm_kind_r == KIND_RESTORE) begin
            adm_state_r <= ADM_CHECK;
          end else if (adm_kind_r == KIND_ADMIT && i_spilled[adm_queue_r]) begin
            adm_state_r <= ADM_SETTLE;
          end else if (!i_head_valid[adm_queue_r] || set_reserved) begin
            adm_state_r <= ADM_SETTLE;
          end else begin
            o_key_chk_valid <= adm_kind_r != KIND_ADMIT || !committed_r[adm_queue_r];
            key_chk_r       <= check_req;
            o_rid           <= i_head_rid;
            if (adm_kind_r == KIND_PROBE)
              adm_bankless_r <= is_bankless(i_head_info.op, i_head_info.key_type);
            adm_state_r <= ADM_CHECK;
          end
        end

        ADM_CHECK: begin
          if (adm_kind_r == KIND_RESTORE) adm_state_r <= ADM_SETTLE;
          if (!i_head_valid[adm_queue_r] || set_reserved) adm_lost_r <= 1'b1;
          // committed key changes skip the check, their key is already marked
          if (i_key_chk_valid || (adm_kind_r == KIND_ADMIT && committed_r[adm_queue_r]
                                  && !o_key_chk_valid)) begin
            if (!head_here) begin
              adm_state_r <= ADM_SETTLE;
            end else if (!i_key_chk_valid || i_key_chk == KCHK_OK) begin
              if (adm_kind_r == KIND_ADMIT || adm_bankless_r) begin
                take_r        <= 1'b1;
                o_admit_queue <= adm_queue_r;
                adm_fail_r    <= 1'b0;
                adm_state_r   <= ADM_DESC;
              end else begin
                adm_state_r <= ADM_SETTLE;
              end
            end else if (i_key_chk == KCHK_WAIT) begin
              adm_state_r <= ADM_SETTLE;
            end else begin
              take_r        <= 1'b1;
              o_admit_queue <= adm_queue_r;
              adm_fail_r    <= 1'b1;
              adm_status_r  <= (i_key_chk == KCHK_OWNER) ? ST_KEY_OWNER : ST_KEY_INVALID;
              adm_state_r   <= ADM_DESC;
            end
          end
        end

        ADM_DESC: begin
          if (take_r && !head_here) begin
            adm_state_r <= ADM_SETTLE;
          end else if (i_desc_valid) begin
            adm_cookie_r <= i_desc_cookie;
            adm_index_r  <= i_desc_index;
            adm_state_r  <= adm_fail_r ? ADM_FAIL : ADM_SETTLE;
          end
        end

        ADM_FAIL: begin
          if (i_fail_taken) adm_state_r <= ADM_SETTLE;
        end

        default: begin
          adm_settle_r <= 2'(SETTLE_CYCLES);
          adm_state_r  <= ADM_IDLE;
        end
      endcase
    end
  end

  // per-queue head flags
  logic [QUEUES-1:0] head_dropped;
  logic              key_event_seen_r;
  logic              wait_stale;

  assign head_dropped = head_valid_r & ~i_head_valid & ~took_r;

  // The key store reads the key in the cycle the check is sent, before a release of that cycle
  // lands. A release between that cycle and the answer would clear the held flags before this
  // head is held, so a WAIT answer then leaves the head unheld to be probed again. It stays out
  // of the pointer and the reservation until a fresh answer, because releases can go on making
  // every answer stale.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_event_seen_r <= 1'b0;
    end else begin
      key_event_seen_r <= adm_state_r == ADM_CHECK && !check_answered
          && (i_key_event || key_event_seen_r);
    end
  end

  assign wait_stale = i_key_event || key_event_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
      took_r       <= '0;
      held_r       <= '0;
      retry_r      <= '0;
      probed_r     <= '0;
      committed_r  <= '0;
      marked_r     <= '0;
      unmark_r     <= '0;
    end else begin
      head_valid_r <= i_head_valid;
      if (i_key_event) held_r <= '0;
      for (int q = 0; q < QUEUES; q++) begin
        if (!i_head_valid[q]) begin
          took_r[q]      <= 1'b0;
          held_r[q]      <= 1'b0;
          retry_r[q]     <= 1'b0;
          probed_r[q]    <= 1'b0;
          committed_r[q] <= 1'b0;
          marked_r[q]    <= 1'b0;
        end
        if (head_dropped[q] && marked_r[q]) unmark_r[q] <= 1'b1;
      end
      if (adm_state_r == ADM_IDLE && unmark_r != '0) begin
        unmark_r[unmark_queue] <= 1'b0;
      end
      if (o_admit_valid) begin
        took_r[o_admit_queue]      <= 1'b1;
        committed_r[o_admit_queue] <= 1'b0;
        marked_r[o_admit_queue]    <= 1'b0;
      end
      if (check_answered && adm_kind_r != KIND_UNMARK && head_here) begin
        if (i_key_chk == KCHK_WAIT && !wait_stale) held_r[adm_queue_r] <= 1'b1;
        retry_r[adm_queue_r] <= i_key_chk == KCHK_WAIT && wait_stale;
        if (i_key_chk == KCHK_OK && adm_kind_r == KIND_PROBE) probed_r[adm_queue_r] <= 1'b1;
        if (marking) begin
          marked_r[adm_queue_r] <= 1'b1;
          if (i_key_chk == KCHK_OK) committed_r[adm_queue_r] <= 1'b1;
        end
      end
      if (marking && !head_here) unmark_r[adm_queue_r] <= 1'b1;
    end
  end

  // The handle and tenant a check marked are kept in a register file and read when the mark is
  // released. The store answers in the cycle the release goes out. The write is staged a cycle
  // behind the answer, which the step after a check always leaves before the next release.
  localparam int unsigned MARK_DEPTH = 64;
  localparam int unsigned MARK_WIDTH = 64;
  localparam int unsigned MARK_USED = TENANT_W + GRANULE_W;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [MARK_WIDTH-1:0] mark_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic mark_write_r;
  logic [QUEUE_BITS-1:0] mark_queue_r;
  logic [MARK_USED-1:0] mark_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mark_write_r <= 1'b0;
    else mark_write_r <= marking;
  end

  always_ff @(posedge i_clk) begin
    mark_queue_r <= adm_queue_r;
    mark_data_r  <= {key_chk_r.tenant, key_chk_r.handle};
  end

  wdw_ram_1r1w #(
      .DEPTH(MARK_DEPTH),
      .WIDTH(MARK_WIDTH)
  ) u_marks (
      .i_clk    (i_clk),
      .i_wr_en  (mark_write_r),
      .i_wr_addr($clog2(MARK_DEPTH)'(mark_queue_r)),
      .i_wr_data(MARK_WIDTH'(mark_data_r)),
      .i_rd_en  (adm_state_r == ADM_IDLE && unmark_r != '0),
      .i_rd_addr($clog2(MARK_DEPTH)'(unmark_queue)),
      .o_rd_data(mark_word)
  );

  always_comb begin
    o_key_chk = key_chk_r;
    if (adm_kind_r == KIND_UNMARK) begin
      o_key_chk.handle = mark_word[GRANULE_W-1:0];
      o_key_chk.tenant = mark_word[MARK_USED-1:GRANULE_W];
    end
  end

`ifndef SYNTHESIS
  a_check_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_key_chk_valid |-> adm_state_r == ADM_CHECK || adm_state_r == ADM_SETTLE)
  else $error("wdw_sched_admit: key check outside an admission step");

  a_unmark_unanswered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_key_chk_valid && o_key_chk.op == OP_NONE |=> !i_key_chk_valid)
  else $error("wdw_sched_admit: key store answered the release of a key mark");

  a_mark_written_before_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark_write_r |-> adm_state_r != ADM_IDLE)
  else $error("wdw_sched_admit: key mark released before it was stored");

  a_admit_taken_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_admit_valid |-> i_head_valid[o_admit_queue])
  else $error("wdw_sched_admit: admission of a queue without a head");
`endif

endmodule
