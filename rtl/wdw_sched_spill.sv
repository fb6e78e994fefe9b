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
    input logic [ SLOTS-1:0] i_ctx_quiet,
    input logic [ SLOTS-1:0] i_ctx_last_taken,
    input logic [ SLOTS-1:0] i_run,
    input logic [ SLOTS-1:0] i_drain,
    input logic              i_swap_now,
    input logic [ SLOTS-1:0] i_credit,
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
    input  logic                          i_restore_read,
    input  logic                          i_restore_take,
    input  logic         [ SLOT_BITS-1:0] i_restore_slot,
    input  logic         [      SEGS-1:0] i_restore_mask,
    output logic                          o_restore_busy,
    output logic                          o_restore_found,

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
    output logic [SPILL_RECORD_W-1:0] o_record_release,

    // records of decided spills, shown in SPILL_STATUS.IN_USE
    output logic [SPILL_RECORDS-1:0] o_record_reserved
);

  localparam logic [SLOT_BITS-1:0] PEER_SLOT_BIT = SLOT_BITS'(SLOTS / 2);
  localparam logic [NUM_SEGS-1:0] LOW_PAIR = NUM_SEGS'(2'b11);
  localparam logic [NUM_SEGS-1:0] HIGH_PAIR = NUM_SEGS'(4'b1100);
  localparam int unsigned STORE_DEPTH = 64;
  localparam int unsigned STORE_WORD = 64;

  // per-slot spill state, kept in the lead slot of a split job
  logic [SLOTS-1:0] spill_r;
  logic [SLOTS-1:0] out_r;
  logic [SLOTS-1:0] restoring_r;
  logic [SLOTS-1:0] failed_r;
  logic [SLOTS-1:0] ran_r;
  logic [3:0] expiries_r[SLOTS];

  // Spilled jobs, one entry per record. What admission and the queue flags read is in flops, and
  // the fields that a restore or a dropped job takes back are in a register file.
  logic [SPILL_RECORDS-1:0] valid_r;
  logic [SPILL_RECORDS-1:0] abort_r;
  logic [SPILL_RECORDS-1:0][JOB_W-1:0] job_r;
  logic [SPILL_RECORDS-1:0][QUEUE_W-1:0] queue_r;
  need_e [SPILL_RECORDS-1:0] need_r;
  logic [SPILL_RECORDS-1:0][SPILL_RECORDS-1:0] older_r;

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
  typedef enum logic [2:0] {
    SEND_IDLE,
    SEND_READ,
    SEND_TAKE,
    SEND_OFFER,
    SEND_WAIT
  } send_state_e;

  send_state_e send_state_r;
  logic [SLOT_BITS-1:0] send_slot_r;
  logic [SLOTS-1:0] sent;
  logic [SLOTS-1:0] in_set;
  logic [SLOTS-1:0] spillable;
  logic [SLOTS-1:0] last_taken;
  logic [SLOTS-1:0] busy;
  logic decide;
  logic records_enough;

  always_comb begin
    sent = '0;
    if (send_state_r == SEND_WAIT) sent[send_slot_r] = 1'b1;
  end

  assign busy = spill_r | out_r | restoring_r | failed_r;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [SLOT_BITS-1:0] peer;
      logic quiet;
      peer = SLOT_BITS'(s) ^ PEER_SLOT_BIT;
      quiet = i_ctx_quiet[s] && (!i_split[s] || i_ctx_quiet[peer]);
      last_taken[s] = i_ctx_last_taken[s] || (i_split[s] && i_ctx_last_taken[peer]);
      in_set[s] = i_state[s] != SLOT_FREE && (i_cells[s] & i_res_cells) != '0;
      spillable[s] = i_state[s] == SLOT_RUN && !i_job[s].sys && i_started[s] && ran_r[s] && quiet
          && !last_taken[s]
          && expiries_r[s] >= i_spill_hold && !i_credit[s]
          && !i_stop[s] && !i_fixed[s] && !i_ctx_done[s] && !i_ctx_last[s] && !i_slot_busy[s]
          && !i_drain[s] && !busy[s];
    end
  end

  assign records_enough = $countones(in_set) <= $countones(i_record_free);
  assign decide = i_swap_now && i_spill_enable && i_spill_key_ready && !i_spill_write_error
      && spill_r == '0 && in_set != '0 && (in_set & ~spillable) == '0 && records_enough;

  // The decision reserves the lowest free records, one for each of its jobs, so that IN_USE counts
  // a spill before its request and the idle check of the spill registers cannot pass while the
  // job waits to park. A request takes the lowest reserved record.
  logic [SPILL_RECORDS-1:0] reserved_r;
  logic [SPILL_RECORDS-1:0] reserved_low;
  logic [SPILL_RECORD_W-1:0] reserved_first;
  logic [SPILL_RECORDS-1:0] reserve_pool;
  logic [SPILL_RECORD_W:0] reserve_count;
  logic [SPILL_RECORDS-1:0] reserved_nxt;

  assign reserved_low = reserved_r & (~reserved_r + SPILL_RECORDS'(1));

  always_comb begin
    logic [SPILL_RECORD_W:0] below;
    reserved_first = '0;
    for (int r = SPILL_RECORDS - 1; r >= 0; r--) begin
      if (reserved_r[r]) reserved_first = SPILL_RECORD_W'(r);
    end
    below = '0;
    for (int r = 0; r < SPILL_RECORDS; r++) begin
      reserved_nxt[r] = reserve_pool[r] && below < reserve_count;
      below += (SPILL_RECORD_W + 1)'(reserve_pool[r]);
    end
  end

  // A job decided for a spill is no longer ready from the decision on, so a running one leaves
  // its segments at this expiry. Its stop reaches the context only once no transfer needs it
  // parked.
  logic offering;

  assign offering = send_state_r == SEND_OFFER || send_state_r == SEND_WAIT;

  always_comb begin
    o_spilling = busy | (decide ? in_set : '0);
    o_transfer = out_r | restoring_r | failed_r;
    if (offering) o_transfer[send_slot_r] = 1'b1;
    o_leaving = out_r;
    for (int s = 0; s < SLOTS; s++) begin
      logic [SLOT_BITS-1:0] peer;
      peer = SLOT_BITS'(s) ^ PEER_SLOT_BIT;
      o_ctx_hold[s] = (busy[s] && !i_run[s]) || (i_split[peer] && busy[peer] && !i_run[peer]);
    end
  end

  // parked contexts, both halves of a split job
  // A running job can take its last macro-instruction in the cycle of the decision, and the drain
  // then parks it. Such a job is never saved, so its spill is dropped and it runs again for it.
  logic [SLOTS-1:0] parked;
  logic [SLOTS-1:0] cancel;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [SLOT_BITS-1:0] peer;
      peer = SLOT_BITS'(s) ^ PEER_SLOT_BIT;
      parked[s] = i_ctx_parked[s] && (!i_split[s] || i_ctx_parked[peer]) && !i_run[s]
          && !i_drain[s];
      cancel[s] = spill_r[s] && !(offering && send_slot_r == SLOT_BITS'(s))
          && (i_stop[s] || i_fixed[s] || i_ctx_done[s] || last_taken[s]);
    end
  end

  // One spill is requested at a time, and the next job is picked once its answer has come.
  logic pick_valid;
  logic [SLOT_BITS-1:0] pick_slot;
  spill_req_t spill_req_r;
  logic [GRANULE_W-1:0] send_handle_r;
  logic send_uses_key_r;
  logic send_lock_r;

  always_comb begin
    pick_valid = 1'b0;
    pick_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (spill_r[s] && !cancel[s] && parked[s]) begin
        pick_valid = 1'b1;
        pick_slot  = SLOT_BITS'(s);
      end
    end
  end

  assign o_desc_read       = send_state_r == SEND_READ;
  assign o_desc_slot       = send_slot_r;
  assign o_spill_req_valid = send_state_r == SEND_OFFER;
  assign o_spill_req       = spill_req_r;

  logic spill_done;

  assign spill_done = i_spill_done_valid && send_state_r == SEND_WAIT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_state_r    <= SEND_IDLE;
      send_slot_r     <= '0;
      spill_req_r     <= '0;
      send_handle_r   <= '0;
      send_uses_key_r <= 1'b0;
      send_lock_r     <= 1'b0;
    end else begin
      case (send_state_r)
        SEND_IDLE: begin
          if (pick_valid) begin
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
          spill_req_r.record         <= reserved_first;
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
          send_handle_r              <= i_job[send_slot_r].key_handle;
          send_uses_key_r            <= i_uses_key[send_slot_r];
          send_lock_r                <= i_lock[send_slot_r];
          if (cancel[send_slot_r] || !spill_r[send_slot_r]) send_state_r <= SEND_IDLE;
          else send_state_r <= SEND_OFFER;
        end
        SEND_OFFER: begin
          if (i_spill_req_ready) send_state_r <= SEND_WAIT;
        end
        default: begin
          if (spill_done) send_state_r <= SEND_IDLE;
        end
      endcase
    end
  end

  // answers of wdw_spill, a restore matched by its job number
  logic [SLOTS-1:0] restore_done_hit;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      restore_done_hit[s] = i_restore_done_valid && restoring_r[s]
          && i_job_number[s] == i_restore_done.job;
    end
    o_out_valid  = spill_done && i_spill_done.ok;
    o_out_slot   = send_slot_r;
    o_end_valid  = restore_done_hit != '0;
    o_end_slot   = '0;
    o_end_status = i_restore_done.status;
    for (int s = 0; s < SLOTS; s++) begin
      if (restore_done_hit[s]) o_end_slot = SLOT_BITS'(s);
    end
  end

  // the entry of a job whose spill has ended, from its request
  spill_entry_t out_entry;
  logic [QUEUE_BITS-1:0] out_queue;
  logic out_live;

  always_comb begin
    out_entry            = '0;
    out_entry.job        = spill_req_r.job;
    out_entry.queue_id   = spill_req_r.ident.queue;
    out_entry.cls        = spill_req_r.ident.cls;
    out_entry.op         = spill_req_r.ident.op;
    out_entry.key_type   = spill_req_r.ident.key_type;
    out_entry.key_handle = send_handle_r;
    out_entry.uses_key   = send_uses_key_r;
    out_entry.lock       = send_lock_r;
    out_entry.split      = spill_req_r.split;
    out_entry.need       = head_need(out_entry.op, out_entry.cls, out_entry.key_type);
  end

  assign out_queue = QUEUE_BITS'(spill_req_r.ident.queue);
  assign out_live  = o_out_valid && !i_stop[send_slot_r] && !i_queue_abort[out_queue];

  // The oldest live entry of the restoring queue is its next spilled job, and the oldest of the
  // others is the one after it. older_r[e][f] is set when entry f ended its spill before entry e.
  logic [SPILL_RECORDS-1:0] live;
  logic [SPILL_RECORDS-1:0] queue_match;
  logic [SPILL_RECORDS-1:0] later_match;
  logic [SPILL_RECORD_W-1:0] restore_record;
  logic [SPILL_RECORD_W-1:0] later_record;
  logic restore_found;
  logic later_found;

  function automatic logic [SPILL_RECORDS-1:0] oldest(
      logic [SPILL_RECORDS-1:0] match, logic [SPILL_RECORDS-1:0][SPILL_RECORDS-1:0] older);
    logic [SPILL_RECORDS-1:0] first;
    for (int e = 0; e < SPILL_RECORDS; e++) first[e] = match[e] && (match & older[e]) == '0;
    return first;
  endfunction

  always_comb begin
    logic [SPILL_RECORDS-1:0] first;
    logic [SPILL_RECORDS-1:0] second;
    live = valid_r & ~abort_r;
    for (int e = 0; e < SPILL_RECORDS; e++) begin
      queue_match[e] = live[e] && QUEUE_BITS'(queue_r[e]) == i_restore_queue;
    end
    first = oldest(queue_match, older_r);
    later_match = queue_match & ~first;
    second = oldest(later_match, older_r);
    restore_found = queue_match != '0;
    later_found = later_match != '0;
    restore_record = '0;
    later_record = '0;
    for (int e = 0; e < SPILL_RECORDS; e++) begin
      if (first[e]) restore_record = SPILL_RECORD_W'(e);
      if (second[e]) later_record = SPILL_RECORD_W'(e);
    end
  end

  // The shape of each queue's next spilled job is kept in flops, NEED_NONE for none, because a
  // job with no bank is never spilled. A spill that ends sets it and a restore moves it on, and a
  // restore waits while a spill ends, so one queue is written a cycle.
  need_e [QUEUES-1:0] spilled_need_r;
  logic [QUEUES-1:0] spilled_r;
  logic flag_write;
  logic [QUEUE_BITS-1:0] flag_queue;
  need_e flag_need;

  for (genvar q = 0; q < QUEUES; q++) begin : g_spilled
    assign spilled_r[q] = spilled_need_r[q] != NEED_NONE;
  end

  always_comb begin
    flag_write = i_restore_take || (out_live && !spilled_r[out_queue]);
    flag_queue = i_restore_take ? i_restore_queue : out_queue;
    flag_need  = !i_restore_take ? out_entry.need : later_found ? need_r[later_record] : NEED_NONE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spilled_need_r <= '{default: NEED_NONE};
    end else begin
      if (flag_write) spilled_need_r[flag_queue] <= flag_need;
      for (int q = 0; q < QUEUES; q++) begin
        if (i_queue_abort[q]) spilled_need_r[q] <= NEED_NONE;
      end
    end
  end

  assign o_spilled      = spilled_r;
  assign o_spilled_need = spilled_need_r;
  assign o_restore_busy = o_restore_req_valid;

  // A queue aborted while it holds spilled jobs shows none from the abort on, and its entries are
  // marked by a scan of one entry a cycle. The flag is cleared by the next spill of the queue that
  // ends unstopped, which is many slices after the scan has passed every entry.
  logic [QUEUES-1:0] aborted_r;
  logic [SPILL_RECORD_W-1:0] scan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aborted_r <= '0;
      scan_r    <= '0;
    end else begin
      scan_r    <= scan_r + SPILL_RECORD_W'(1);
      aborted_r <= aborted_r | (i_queue_abort & spilled_r);
      if (out_live) aborted_r[out_queue] <= 1'b0;
    end
  end

  // aborted spilled jobs leave through retirement, lowest record first
  logic [SPILL_RECORD_W-1:0] drop_record;

  always_comb begin
    drop_record = '0;
    for (int e = SPILL_RECORDS - 1; e >= 0; e--) begin
      if (valid_r[e] && abort_r[e]) drop_record = SPILL_RECORD_W'(e);
    end
  end

  // Register file of the entries. A restore reads its entry in its read step, and otherwise the
  // entry of the next dropped job is read. A word read in the cycle it is written is read again.
  logic store_read_valid_r;
  logic [SPILL_RECORD_W-1:0] store_read_record_r;
  logic [SPILL_RECORD_W-1:0] store_read_record;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STORE_WORD-1:0] store_word;
  /* verilator lint_on UNUSEDSIGNAL */
  spill_entry_t stored;

  assign store_read_record = i_restore_read ? restore_record : drop_record;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_read_valid_r  <= 1'b0;
      store_read_record_r <= '0;
    end else begin
      store_read_valid_r  <= !(o_out_valid && i_spill_done.record == store_read_record);
      store_read_record_r <= store_read_record;
    end
  end

  wdw_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(STORE_WORD)
  ) u_entries (
      .i_clk    (i_clk),
      .i_wr_en  (o_out_valid),
      .i_wr_addr($clog2(STORE_DEPTH)'(i_spill_done.record)),
      .i_wr_data(STORE_WORD'(out_entry)),
      .i_rd_en  (1'b1),
      .i_rd_addr($clog2(STORE_DEPTH)'(store_read_record)),
      .o_rd_data(store_word)
  );

  assign stored = spill_entry_t'(store_word[$bits(spill_entry_t)-1:0]);

  always_comb begin
    o_restore_entry          = stored;
    o_restore_entry.job      = job_r[restore_record];
    o_restore_entry.queue_id = queue_r[restore_record];
    o_restore_entry.need     = need_r[restore_record];
    o_drop                   = stored;
    o_drop.job               = job_r[drop_record];
    o_drop.queue_id          = queue_r[drop_record];
  end

  // a restore waits while a spill ends, which writes the queue flags
  assign o_restore_found = restore_found && store_read_valid_r && store_read_record_r == restore_record
      && !o_out_valid;
  assign o_drop_valid = (valid_r & abort_r) != '0 && store_read_valid_r
      && store_read_record_r == drop_record && !i_restore_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      abort_r <= '0;
      older_r <= '0;
      job_r   <= '0;
      queue_r <= '0;
      need_r  <= '{default: NEED_NONE};
    end else begin
      if (aborted_r[QUEUE_BITS'(queue_r[scan_r])]) abort_r[scan_r] <= 1'b1;
      if (i_drop_taken) valid_r[drop_record] <= 1'b0;
      if (i_restore_take) valid_r[restore_record] <= 1'b0;
      // A spill of the queue can end before the scan reaches every entry of an abort, and the
      // queue's abort flag is cleared then, so the entries it has not marked yet are marked here.
      if (out_live && aborted_r[out_queue]) begin
        for (int f = 0; f < SPILL_RECORDS; f++) begin
          if (valid_r[f] && QUEUE_BITS'(queue_r[f]) == out_queue) abort_r[f] <= 1'b1;
        end
      end
      if (o_out_valid) begin
        valid_r[i_spill_done.record] <= 1'b1;
        abort_r[i_spill_done.record] <= !out_live;
        job_r[i_spill_done.record]   <= out_entry.job;
        queue_r[i_spill_done.record] <= out_entry.queue_id;
        need_r[i_spill_done.record]  <= out_entry.need;
        for (int f = 0; f < SPILL_RECORDS; f++) begin
          older_r[i_spill_done.record][f] <= valid_r[f] && f != int'(i_spill_done.record);
          older_r[f][i_spill_done.record] <= 1'b0;
        end
      end
    end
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

  // A dropped spill gives up the highest reserved record and an answered one the lowest, which
  // is the record of its request.
  always_comb begin
    logic [SLOTS-1:0] remaining;
    remaining = spill_r & ~cancel & ~(spill_done ? sent : '0);
    if (decide) begin
      reserve_pool  = i_record_free;
      reserve_count = (SPILL_RECORD_W + 1)'($countones(in_set));
    end else begin
      reserve_pool  = reserved_r & ~(spill_done ? reserved_low : '0);
      reserve_count = (SPILL_RECORD_W + 1)'($countones(remaining));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reserved_r <= '0;
    else reserved_r <= reserved_nxt;
  end

  assign o_record_reserved = reserved_r;

  // slot flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spill_r     <= '0;
      out_r       <= '0;
      restoring_r <= '0;
      failed_r    <= '0;
      ran_r       <= '0;
      expiries_r  <= '{default: '0};
    end else begin
      if (decide) spill_r <= in_set;
      if (spill_done) begin
        spill_r[send_slot_r] <= 1'b0;
        out_r[send_slot_r]   <= i_spill_done.ok;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (i_run[s]) ran_r[s] <= 1'b1;
        if (i_swap_now && expiries_r[s] != '1) expiries_r[s] <= expiries_r[s] + 4'd1;
        if (cancel[s]) spill_r[s] <= 1'b0;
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

    a_transfer_not_running :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sent[s] || restoring_r[s] |-> !i_run[s])
    else $error("wdw_sched_spill: slot %0d runs while its banks are copied", s);
  end

  // the flags in flops agree with the entries
  logic [QUEUES-1:0] spilled_check;
  logic flags_differ;

  always_comb begin
    spilled_check = '0;
    flags_differ  = 1'b0;
    for (int e = 0; e < SPILL_RECORDS; e++) begin
      logic first;
      first = live[e] && !aborted_r[QUEUE_BITS'(queue_r[e])];
      if (first) spilled_check[QUEUE_BITS'(queue_r[e])] = 1'b1;
      for (int f = 0; f < SPILL_RECORDS; f++) begin
        if (live[f] && older_r[e][f] && queue_r[f] == queue_r[e]) first = 1'b0;
      end
      if (first && spilled_need_r[QUEUE_BITS'(queue_r[e])] != need_r[e]) flags_differ = 1'b1;
    end
  end

  a_spilled_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spilled_r == spilled_check && !flags_differ)
  else $error("wdw_sched_spill: queue flags differ from the spilled jobs");

  a_entry_free_at_spill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid |-> !valid_r[i_spill_done.record] && i_spill_done.record == spill_req_r.record)
  else $error("wdw_sched_spill: spill ended into a record that holds a job");

  a_restore_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restore_take |-> !o_restore_req_valid)
  else $error("wdw_sched_spill: restore taken with a request pending");

  a_spill_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_spill_done_valid |-> send_state_r == SEND_WAIT && i_spill_done.job == spill_req_r.job)
  else $error("wdw_sched_spill: spill done for a job not being spilled");

  // every decided spill holds a record of its own until its answer or cancel
  logic [SPILL_RECORDS-1:0] in_flight;

  always_comb begin
    in_flight = '0;
    if (offering) in_flight[spill_req_r.record] = 1'b1;
  end

  a_reserved_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $countones(reserved_r) == $countones(spill_r))
  else $error("wdw_sched_spill: reserved records %b differ from the decided spills", reserved_r);

  a_reserved_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (reserved_r & ~in_flight & ~i_record_free) == '0)
  else $error("wdw_sched_spill: a reserved record is no longer free before its request");

  a_requested_before_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_spill_req_valid |-> !last_taken[send_slot_r])
  else $error("wdw_sched_spill: spill of slot %0d after its last macro-instruction", send_slot_r);

  a_reserved_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offering |-> in_flight == reserved_low)
  else $error("wdw_sched_spill: spill request for a record other than the lowest reserved");

  for (genvar s = 0; s < SLOTS; s++) begin : g_decided_checks
    a_decided_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) spill_r[s] |-> i_state[s] != SLOT_FREE)
    else $error("wdw_sched_spill: slot %0d freed with its spill still decided", s);
  end

  a_restore_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore_done_valid |-> restore_done_hit != '0)
  else $error("wdw_sched_spill: restore done for a job not being restored");
`endif

endmodule
