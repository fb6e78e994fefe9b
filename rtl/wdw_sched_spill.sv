module wdw_sched_spill
  import wdw_pkg::*;
  import wdw_sched_pkg::*;
#(
    parameter  int unsigned QUEUES     = NUM_QUEUES,
    parameter  int unsigned SEGS       = NUM_SEGS,
    localparam int unsigned QUEUE_BITS = $clog2(QUEUES),
    localparam int unsigned SLOTS      = 2 * SEGS,
    localparam int unsigned CELLS      = SLOTS,
    localparam int unsigned SLOT_BITS  = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // SPILL_CTRL, SPILL_STATUS and the free records of wdw_spill
    input logic                     i_spill_enable,
    input logic [              3:0] i_spill_hold,
    input logic                     i_spill_key_ready,
    input logic                     i_spill_write_error,
    input logic [SPILL_RECORDS-1:0] i_record_free,

    // slot records
    input slot_state_e                        i_state     [SLOTS],
    input slot_job_t                          i_job       [SLOTS],
    input key_type_e                          i_key_type  [SLOTS],
    input logic        [SLOTS-1:0]            i_uses_key,
    input logic        [SLOTS-1:0]            i_lock,
    input logic        [SLOTS-1:0]            i_split,
    input logic        [SLOTS-1:0]            i_started,
    input logic        [SLOTS-1:0]            i_stop,
    input logic        [SLOTS-1:0]            i_fixed,
    input logic        [SLOTS-1:0][JOB_W-1:0] i_job_number,
    input logic        [SLOTS-1:0][CELLS-1:0] i_cells,
    input logic        [SLOTS-1:0][GEN_W-1:0] i_gen,

    // contexts, the split sign's pair merged into its lead where noted
    input logic [ SLOTS-1:0] i_ctx_done,
    input logic [ SLOTS-1:0] i_ctx_last,
    input logic [ SLOTS-1:0] i_slot_busy,
    input logic [ SLOTS-1:0] i_ctx_parked,
    input logic [ SLOTS-1:0] i_run,
    input logic [ SLOTS-1:0] i_drain,
    input logic              i_swap_now,
    input logic [QUEUES-1:0] i_positive,
    input logic [ CELLS-1:0] i_res_cells,
    input logic [QUEUES-1:0] i_queue_abort,

    // admissions of tenant jobs
    input logic                 i_admit,
    input logic [SLOT_BITS-1:0] i_admit_slot,

    // spilled jobs waiting in their queues, and their restore
    output logic         [    QUEUES-1:0] o_spilled,
    output need_e        [    QUEUES-1:0] o_spilled_need,
    input  logic         [QUEUE_BITS-1:0] i_restore_queue,
    output spill_entry_t                  o_restore_entry,
    input  logic                          i_restore_take,
    input  logic         [ SLOT_BITS-1:0] i_restore_slot,
    input  logic         [      SEGS-1:0] i_restore_mask,
    output logic                          o_restore_busy,

    // identity fields of a job, read from the descriptor store
    output logic                 o_desc_read,
    output logic [SLOT_BITS-1:0] o_desc_slot,
    input  logic                 i_desc_grant,
    // the identity takes the tenant and descriptor flags only
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_desc_t           i_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    // slot events
    output logic                 o_out_valid,
    output logic [SLOT_BITS-1:0] o_out_slot,
    output logic                 o_end_valid,
    output logic [SLOT_BITS-1:0] o_end_slot,
    output status_e              o_end_status,
    output logic [    SLOTS-1:0] o_spilling,
    output logic [    SLOTS-1:0] o_transfer,
    output logic [    SLOTS-1:0] o_leaving,
    output logic [    SLOTS-1:0] o_ctx_hold,

    // spilled jobs retired by an abort
    output logic                         o_drop_valid,
    output spill_entry_t                 o_drop,
    input  logic                         i_drop_taken,
    output logic         [JOB_ENTRIES-1:0] o_jobs,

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
    // a restore is matched by its job, which holds one record
    /* verilator lint_off UNUSEDSIGNAL */
    input  restore_done_t             i_restore_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_record_release_valid,
    output logic [SPILL_RECORD_W-1:0] o_record_release
);

  localparam logic [SLOT_BITS-1:0] PEER_SLOT_BIT = SLOT_BITS'(SLOTS / 2);
  localparam logic [NUM_SEGS-1:0] LOW_PAIR = NUM_SEGS'(2'b11);
  localparam logic [NUM_SEGS-1:0] HIGH_PAIR = NUM_SEGS'(4'b1100);

  // per-slot spill state, kept in the lead slot of a split job
  logic [SLOTS-1:0] spill_r;
  logic [SLOTS-1:0] sent_r;
  logic [SLOTS-1:0] out_r;
  logic [SLOTS-1:0] restoring_r;
  logic [SLOTS-1:0] failed_r;
  logic [SLOTS-1:0] ran_r;
  logic [3:0] expiries_r[SLOTS];

  // spilled jobs, one entry per record
  logic [SPILL_RECORDS-1:0] valid_r;
  logic [SPILL_RECORDS-1:0] abort_r;
  spill_entry_t entry_r[SPILL_RECORDS];
  logic [SPILL_RECORDS-1:0][SPILL_RECORDS-1:0] older_r;

  // sections of a job in its slot
  function automatic spill_sec_t [1:0] job_sections(logic [SLOT_BITS-1:0] slot,
                                                    logic [NUM_SEGS-1:0] mask, logic split);
    spill_sec_t [1:0] sections;
    sections = '0;
    sections[0].slot = SLOT_W'(slot);
    sections[0].seg_mask = split ? LOW_PAIR : mask;
    if (split) begin
      sections[1].slot = SLOT_W'(slot ^ PEER_SLOT_BIT);
      sections[1].seg_mask = HIGH_PAIR;
    end
    return sections;
  endfunction

  // spill decision at a slice expiry
  logic [SLOTS-1:0] in_set;
  logic [SLOTS-1:0] spillable;
  logic [SLOTS-1:0] busy;
  logic decide;
  logic records_enough;

  assign busy = spill_r | sent_r | out_r | restoring_r | failed_r;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      in_set[s] = i_state[s] != SLOT_FREE && (i_cells[s] & i_res_cells) != '0;
      spillable[s] = i_state[s] == SLOT_RUN && !i_job[s].sys && i_started[s] && ran_r[s]
          && expiries_r[s] >= i_spill_hold && !i_positive[QUEUE_BITS'(i_job[s].queue_id)]
          && !i_stop[s] && !i_fixed[s] && !i_ctx_done[s] && !i_ctx_last[s] && !i_slot_busy[s]
          && !i_drain[s] && !busy[s];
    end
  end

  assign records_enough = $countones(in_set) <= $countones(i_record_free);
  assign decide = i_swap_now && i_spill_enable && i_spill_key_ready && !i_spill_write_error
      && (spill_r | sent_r) == '0 && in_set != '0 && (in_set & ~spillable) == '0 && records_enough;

  // A job decided for a spill is no longer ready from the decision on, so a running one leaves
  // its segments at this expiry. Its stop reaches the context only once no transfer needs it
  // parked.
  logic sending;
  logic [SLOT_BITS-1:0] send_slot_r;

  always_comb begin
    o_spilling = busy | (decide ? in_set : '0);
    o_transfer = sent_r | out_r | restoring_r | failed_r;
    if (sending) o_transfer[send_slot_r] = 1'b1;
    o_leaving = out_r;
    for (int s = 0; s < SLOTS; s++) begin
      logic [SLOT_BITS-1:0] peer;
      peer = SLOT_BITS'(s) ^ PEER_SLOT_BIT;
      o_ctx_hold[s] = (busy[s] && !i_run[s]) || (i_split[peer] && busy[peer] && !i_run[peer]);
    end
  end

  // parked contexts, both halves of a split job
  logic [SLOTS-1:0] parked;
  logic [SLOTS-1:0] cancel;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [SLOT_BITS-1:0] peer;
      peer = SLOT_BITS'(s) ^ PEER_SLOT_BIT;
      parked[s] = i_ctx_parked[s] && (!i_split[s] || i_ctx_parked[peer]) && !i_run[s]
          && !i_drain[s];
      cancel[s] = spill_r[s] && !sent_r[s] && !(sending && send_slot_r == SLOT_BITS'(s))
          && (i_stop[s] || i_fixed[s] || i_ctx_done[s]);
    end
  end

  // spill requests, one at a time
  typedef enum logic [1:0] {
    SEND_IDLE,
    SEND_READ,
    SEND_TAKE,
    SEND_OFFER
  } send_state_e;

  send_state_e send_state_r;
  logic pick_valid;
  logic [SLOT_BITS-1:0] pick_slot;
  logic [SPILL_RECORD_W-1:0] free_record;
  spill_req_t spill_req_r;

  always_comb begin
    pick_valid = 1'b0;
    pick_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (spill_r[s] && !sent_r[s] && !cancel[s] && parked[s]) begin
        pick_valid = 1'b1;
        pick_slot  = SLOT_BITS'(s);
      end
    end
    free_record = '0;
    for (int r = SPILL_RECORDS - 1; r >= 0; r--) begin
      if (i_record_free[r]) free_record = SPILL_RECORD_W'(r);
    end
  end

  assign sending           = send_state_r == SEND_OFFER;
  assign o_desc_read       = send_state_r == SEND_READ;
  assign o_desc_slot       = send_slot_r;
  assign o_spill_req_valid = sending;
  assign o_spill_req       = spill_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_state_r <= SEND_IDLE;
      send_slot_r  <= '0;
      spill_req_r  <= '0;
    end else begin
      case (send_state_r)
        SEND_IDLE: begin
          if (pick_valid && i_record_free != '0) begin
            send_slot_r  <= pick_slot;
            send_state_r <= SEND_READ;
          end
        end
        SEND_READ: begin
          if (cancel[send_slot_r] || !spill_r[send_slot_r]) send_state_r <= SEND_IDLE;
          else if (i_desc_grant) send_state_r <= SEND_TAKE;
        end
        SEND_TAKE: begin
          spill_req_r.job            <= i_job_number[send_slot_r];
          spill_req_r.record         <= free_record;
          spill_req_r.split          <= i_split[send_slot_r];
          spill_req_r.sec            <= job_sections(
              send_slot_r, i_job[send_slot_r].seg_mask, i_split[send_slot_r]
          );
          spill_req_r.ident.queue    <= i_job[send_slot_r].queue_id;
          spill_req_r.ident.tenant   <= i_desc.tenant;
          spill_req_r.ident.cls      <= i_job[send_slot_r].cls;
          spill_req_r.ident.op       <= i_job[send_slot_r].op;
          spill_req_r.ident.key_type <= i_key_type[send_slot_r];
          spill_req_r.ident.flags    <= i_desc.flags;
          if (cancel[send_slot_r] || !spill_r[send_slot_r] || i_record_free == '0)
            send_state_r <= SEND_IDLE;
          else send_state_r <= SEND_OFFER;
        end
        default: begin
          if (i_spill_req_ready) send_state_r <= SEND_IDLE;
        end
      endcase
    end
  end

  // answers of wdw_spill, matched by job number
  logic [SLOTS-1:0] spill_done_hit;
  logic [SLOTS-1:0] restore_done_hit;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      spill_done_hit[s] = i_spill_done_valid && sent_r[s] && i_job_number[s] == i_spill_done.job;
      restore_done_hit[s] = i_restore_done_valid && restoring_r[s]
          && i_job_number[s] == i_restore_done.job;
    end
  end

  always_comb begin
    o_out_valid  = 1'b0;
    o_out_slot   = '0;
    o_end_valid  = 1'b0;
    o_end_slot   = '0;
    o_end_status = i_restore_done.status;
    for (int s = 0; s < SLOTS; s++) begin
      if (spill_done_hit[s] && i_spill_done.ok) begin
        o_out_valid = 1'b1;
        o_out_slot  = SLOT_BITS'(s);
      end
      if (restore_done_hit[s]) begin
        o_end_valid = 1'b1;
        o_end_slot  = SLOT_BITS'(s);
      end
    end
  end

  // spilled jobs presented in the order their spills ended
  logic [SPILL_RECORDS-1:0] live;
  logic [SPILL_RECORDS-1:0] head;

  always_comb begin
    live = valid_r & ~abort_r;
    for (int e = 0; e < SPILL_RECORDS; e++) begin
      head[e] = live[e];
      for (int f = 0; f < SPILL_RECORDS; f++) begin
        if (f != e && live[f] && older_r[f][e] && entry_r[f].queue_id == entry_r[e].queue_id)
          head[e] = 1'b0;
      end
    end
    o_spilled      = '0;
    o_spilled_need = '{default: NEED_NONE};
    for (int e = 0; e < SPILL_RECORDS; e++) begin
      if (live[e]) o_spilled[QUEUE_BITS'(entry_r[e].queue_id)] = 1'b1;
      if (head[e]) o_spilled_need[QUEUE_BITS'(entry_r[e].queue_id)] = entry_r[e].need;
    end
  end

  logic [SPILL_RECORD_W-1:0] restore_record;

  always_comb begin
    restore_record = '0;
    for (int e = 0; e < SPILL_RECORDS; e++) begin
      if (head[e] && QUEUE_BITS'(entry_r[e].queue_id) == i_restore_queue)
        restore_record = SPILL_RECORD_W'(e);
    end
  end

  assign o_restore_entry = entry_r[restore_record];
  assign o_restore_busy  = o_restore_req_valid;

  // aborted spilled jobs leave through retirement, lowest record first
  logic [SPILL_RECORD_W-1:0] drop_record;

  always_comb begin
    drop_record = '0;
    for (int e = SPILL_RECORDS - 1; e >= 0; e--) begin
      if (valid_r[e] && abort_r[e]) drop_record = SPILL_RECORD_W'(e);
    end
  end

  assign o_drop_valid = (valid_r & abort_r) != '0;
  assign o_drop       = entry_r[drop_record];

  always_comb begin
    o_jobs = '0;
    for (int e = 0; e < SPILL_RECORDS; e++) begin
      if (valid_r[e]) o_jobs[entry_r[e].job] = 1'b1;
    end
  end

  // the entry of a slot whose spill has ended
  spill_entry_t out_entry;

  always_comb begin
    out_entry            = '0;
    out_entry.job        = i_job_number[o_out_slot];
    out_entry.queue_id   = i_job[o_out_slot].queue_id;
    out_entry.cls        = i_job[o_out_slot].cls;
    out_entry.op         = i_job[o_out_slot].op;
    out_entry.key_type   = i_key_type[o_out_slot];
    out_entry.key_handle = i_job[o_out_slot].key_handle;
    out_entry.uses_key   = i_uses_key[o_out_slot];
    out_entry.lock       = i_lock[o_out_slot];
    out_entry.split      = i_split[o_out_slot];
    out_entry.need       = head_need(i_job[o_out_slot].op, i_job[o_out_slot].cls, i_key_type[o_out_slot]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      abort_r <= '0;
      older_r <= '0;
    end else begin
      for (int e = 0; e < SPILL_RECORDS; e++) begin
        if (valid_r[e] && i_queue_abort[QUEUE_BITS'(entry_r[e].queue_id)]) abort_r[e] <= 1'b1;
      end
      if (i_drop_taken) valid_r[drop_record] <= 1'b0;
      if (i_restore_take) valid_r[restore_record] <= 1'b0;
      if (o_out_valid) begin
        valid_r[i_spill_done.record] <= 1'b1;
        abort_r[i_spill_done.record] <= i_stop[o_out_slot]
            || i_queue_abort[QUEUE_BITS'(i_job[o_out_slot].queue_id)];
        for (int f = 0; f < SPILL_RECORDS; f++) begin
          older_r[i_spill_done.record][f] <= 1'b0;
          if (f != int'(i_spill_done.record)) older_r[f][i_spill_done.record] <= valid_r[f];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_out_valid) entry_r[i_spill_done.record] <= out_entry;
  end

  // records of aborted spilled jobs go back to wdw_spill
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_record_release_valid <= 1'b0;
      o_record_release       <= '0;
    end else begin
      o_record_release_valid <= i_drop_taken;
      o_record_release       <= drop_record;
    end
  end

  // restore requests
  restore_req_t restore_req_r;

  assign o_restore_req = restore_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_restore_req_valid <= 1'b0;
      restore_req_r       <= '0;
    end else begin
      if (i_restore_req_ready) o_restore_req_valid <= 1'b0;
      if (i_restore_take) begin
        o_restore_req_valid  <= 1'b1;
        restore_req_r.job    <= o_restore_entry.job;
        restore_req_r.record <= restore_record;
        restore_req_r.sec    <= job_sections(
            i_restore_slot, NUM_SEGS'(i_restore_mask), o_restore_entry.split
        );
        restore_req_r.gen[0] <= i_gen[i_restore_slot] + GEN_W'(1);
        restore_req_r.gen[1] <= o_restore_entry.split ?
            i_gen[i_restore_slot^PEER_SLOT_BIT] + GEN_W'(1) : '0;
      end
    end
  end

  // slot flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spill_r     <= '0;
      sent_r      <= '0;
      out_r       <= '0;
      restoring_r <= '0;
      failed_r    <= '0;
      ran_r       <= '0;
      expiries_r  <= '{default: '0};
    end else begin
      if (decide) spill_r <= spill_r | in_set;
      for (int s = 0; s < SLOTS; s++) begin
        if (i_run[s]) ran_r[s] <= 1'b1;
        if (i_swap_now && expiries_r[s] != '1) expiries_r[s] <= expiries_r[s] + 4'd1;
        if (cancel[s]) spill_r[s] <= 1'b0;
        if (sending && send_slot_r == SLOT_BITS'(s) && i_spill_req_ready) sent_r[s] <= 1'b1;
        if (spill_done_hit[s]) begin
          spill_r[s] <= 1'b0;
          sent_r[s]  <= 1'b0;
          out_r[s]   <= i_spill_done.ok;
        end
        if (restore_done_hit[s]) begin
          restoring_r[s] <= 1'b0;
          failed_r[s]    <= i_restore_done.status != ST_OK;
        end
        if (i_state[s] == SLOT_FREE) begin
          out_r[s]    <= 1'b0;
          failed_r[s] <= 1'b0;
        end
      end
      if (i_admit) begin
        ran_r[i_admit_slot]      <= 1'b0;
        expiries_r[i_admit_slot] <= '0;
      end
      if (i_restore_take) begin
        restoring_r[i_restore_slot] <= 1'b1;
        ran_r[i_restore_slot]       <= 1'b0;
        expiries_r[i_restore_slot]  <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar s = 0; s < SLOTS; s++) begin : g_hold_checks
    a_hold_not_run :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ctx_hold[s] && i_run[s]))
    else $error("wdw_sched_spill: hold and run of slot %0d together", s);

    a_transfer_not_eligible :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sent_r[s] || restoring_r[s] |-> !i_run[s])
    else $error("wdw_sched_spill: slot %0d runs while its banks are copied", s);
  end

  a_entry_free_at_spill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid |-> !valid_r[i_spill_done.record])
  else $error("wdw_sched_spill: spill ended into a record that holds a job");

  a_restore_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restore_take |-> !o_restore_req_valid)
  else $error("wdw_sched_spill: restore taken with a request pending");

  a_spill_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_spill_done_valid |-> spill_done_hit != '0)
  else $error("wdw_sched_spill: spill done for a job not being spilled");

  a_restore_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore_done_valid |-> restore_done_hit != '0)
  else $error("wdw_sched_spill: restore done for a job not being restored");
`endif

endmodule
