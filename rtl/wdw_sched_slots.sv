module wdw_sched_slots
  import wdw_pkg::*;
  import wdw_sched_pkg::*;
#(
    parameter  int unsigned QUEUES     = NUM_QUEUES,
    parameter  int unsigned SEGS       = NUM_SEGS,
    localparam int unsigned QUEUE_BITS = $clog2(QUEUES),
    localparam int unsigned SLOTS      = 2 * SEGS,
    localparam int unsigned SLOT_BITS  = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // admission
    input logic                          i_admit,
    input logic         [QUEUE_BITS-1:0] i_adm_queue,
    input logic         [ SLOT_BITS-1:0] i_adm_slot,
    input logic         [      SEGS-1:0] i_adm_mask,
    // KEY_IN_BUFFER only decides the key use, which is taken outside
    /* verilator lint_off UNUSEDSIGNAL */
    input key_chk_req_t                  i_adm_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [     RID_W-1:0] i_adm_rid,
    input logic                          i_adm_uses_key,
    input logic         [     JOB_W-1:0] i_new_job,

    // spills and restores
    input logic                          i_restore_take,
    // the shape of a restored job is that of its admission
    /* verilator lint_off UNUSEDSIGNAL */
    input spill_entry_t                  i_restore_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          i_restore_abort,
    input logic                          i_out_valid,
    input logic         [ SLOT_BITS-1:0] i_out_slot,
    input logic                          i_end_valid,
    input logic         [ SLOT_BITS-1:0] i_end_slot,
    input status_e                       i_end_status,
    input logic         [     SLOTS-1:0] i_transfer,
    input logic                          i_spill_read,
    input logic         [ SLOT_BITS-1:0] i_spill_read_slot,
    output logic                         o_spill_grant,
    input logic                          i_sys_take,
    input logic         [ GRANULE_W-1:0] i_sys_handle,
    input cls_e                          i_sys_cls,
    input logic         [     RID_W-1:0] i_sys_rid,

    // descriptor of the admitted job
    input logic              i_desc_write,
    input logic [       7:0] i_desc_flags,
    input logic [      15:0] i_desc_exp_bits,
    input logic [ADDR_W-1:0] i_desc_in_addr,
    input logic [ADDR_W-1:0] i_desc_out_addr,
    input logic [      63:0] i_desc_cookie,
    input logic [      15:0] i_desc_index,

    // key commands
    input logic                    i_kc_take,
    input logic    [SLOT_BITS-1:0] i_kc_take_slot,
    input logic                    i_kc_done,
    input logic    [SLOT_BITS-1:0] i_kc_slot,
    input status_e                 i_kc_status,

    // contexts, the split sign's pair merged into its lead in the job flags
    input logic    [SLOTS-1:0] i_ctx_done,
    input status_e [SLOTS-1:0] i_ctx_status,
    input logic    [SLOTS-1:0] i_job_done,
    input status_e [SLOTS-1:0] i_job_status,
    input logic    [SLOTS-1:0] i_job_free,
    input logic    [SLOTS-1:0] i_ctx_free,
    input logic    [SLOTS-1:0] i_holding,
    input logic    [SLOTS-1:0] i_charge_pend,

    // retirement, errors and aborts
    input logic                     i_retire_valid,
    input logic     [SLOT_BITS-1:0] i_retire_slot,
    input logic                     i_record_read,
    input logic     [    JOB_W-1:0] i_record_job,
    input logic                     i_dma_err_valid,
    input dma_err_t                 i_dma_err,
    input logic     [   QUEUES-1:0] i_queue_abort,

    // slot records
    output slot_state_e                        o_state     [SLOTS],
    output slot_job_t                          o_job       [SLOTS],
    output key_type_e                          o_key_type  [SLOTS],
    output status_e                            o_status    [SLOTS],
    output logic        [SLOTS-1:0]            o_uses_key,
    output logic        [SLOTS-1:0]            o_lock,
    output logic        [SLOTS-1:0]            o_started,
    output logic        [SLOTS-1:0]            o_start_pend,
    output logic        [SLOTS-1:0]            o_stop,
    output logic        [SLOTS-1:0]            o_stop_raw,
    output logic        [SLOTS-1:0]            o_fixed,
    output logic        [SLOTS-1:0]            o_cmd_pend,
    output logic        [SLOTS-1:0]            o_end_ok,
    output logic        [SLOTS-1:0]            o_split,
    output logic        [      1:0]            o_wait      [SLOTS],
    output logic        [SLOTS-1:0][GEN_W-1:0] o_gen,
    output logic        [SLOTS-1:0][JOB_W-1:0] o_job_number,
    output logic                               o_desc_write,
    output job_t                               o_view      [SLOTS],

    // context starts and the stores
    output logic         o_start_valid,
    output logic         o_job_start_valid,
    output job_t         o_job_start,
    output slot_desc_t   o_desc,
    output slot_record_t o_record
);

  localparam logic [SLOT_BITS-1:0] PEER_SLOT_BIT = SLOT_BITS'(SLOTS / 2);

  slot_state_e                        slot_state_r      [SLOTS];
  slot_job_t                          slot_job_r        [SLOTS];
  key_type_e                          slot_key_type_r   [SLOTS];
  logic        [SLOTS-1:0]            slot_uses_key_r;
  logic        [SLOTS-1:0]            slot_lock_r;
  logic        [SLOTS-1:0]            slot_setup_r;
  logic        [SLOTS-1:0]            slot_started_r;
  logic        [SLOTS-1:0]            slot_start_pend_r;
  logic        [SLOTS-1:0]            slot_stop_r;
  logic        [SLOTS-1:0]            slot_fixed_r;
  status_e                            slot_status_r     [SLOTS];
  logic        [SLOTS-1:0]            slot_cmd_pend_r;
  logic        [SLOTS-1:0]            slot_end_ok_r;
  logic        [SLOTS-1:0][GEN_W-1:0] slot_gen_r;
  logic        [      1:0]            slot_wait_r       [SLOTS];
  logic        [SLOTS-1:0]            slot_split_r;
  logic        [SLOTS-1:0][JOB_W-1:0] slot_number_r;

  assign o_state      = slot_state_r;
  assign o_job        = slot_job_r;
  assign o_key_type   = slot_key_type_r;
  assign o_status     = slot_status_r;
  assign o_uses_key   = slot_uses_key_r;
  assign o_lock       = slot_lock_r;
  assign o_started    = slot_started_r;
  assign o_start_pend = slot_start_pend_r;
  // a stop reaches a job whose banks are copied out or in once the transfer has ended
  assign o_stop       = slot_stop_r & ~i_transfer;
  assign o_fixed      = slot_fixed_r;
  assign o_stop_raw   = slot_stop_r;
  assign o_cmd_pend   = slot_cmd_pend_r;
  assign o_end_ok     = slot_end_ok_r;
  assign o_split      = slot_split_r;
  assign o_wait       = slot_wait_r;
  assign o_gen        = slot_gen_r;
  assign o_job_number = slot_number_r;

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

  assign o_start_valid = start_valid;

  // The descriptor is staged in flops and written a cycle after it arrives, with its slot record
  // moving on in the same cycle, so no input port reaches the stores and a start or key command
  // reads the slot only once it is written.
  logic desc_write_r;
  logic store_write;
  slot_desc_t desc_in;
  slot_desc_t desc_in_r;
  slot_record_t record_in_r;
  logic [RID_W-1:0] sys_rid_r;

  assign store_write  = desc_write_r || i_sys_take;
  assign o_desc_write = desc_write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) desc_write_r <= 1'b0;
    else desc_write_r <= i_desc_write;
  end

  always_ff @(posedge i_clk) begin
    sys_rid_r <= i_sys_rid;
    desc_in_r <= '{
        tenant: i_adm_head.tenant,
        rid: i_adm_rid,
        flags: i_desc_flags,
        exp_bits: i_desc_exp_bits,
        in_addr: i_desc_in_addr,
        out_addr: i_desc_out_addr
    };
    record_in_r <= '{index: i_desc_index, cookie: i_desc_cookie};
  end

  always_comb begin
    desc_in = desc_in_r;
    if (i_sys_take) begin
      desc_in        = '0;
      desc_in.tenant = SYSTEM_TAG;
      desc_in.rid    = sys_rid_r;
    end
  end

  // slot records
  logic adm_split;
  logic [SLOT_BITS-1:0] sys_slot;

  assign adm_split = crt_split(i_adm_head.op, i_adm_head.cls, i_adm_head.key_type);
  assign sys_slot  = i_adm_slot;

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
      slot_number_r     <= '0;
    end else begin
      // admission of a tenant job, or restore of a spilled one, whose context wdw_spill loads
      if (i_admit || i_restore_take) begin
        slot_state_r[i_adm_slot]          <= i_restore_take ? SLOT_RUN : SLOT_DESC;
        slot_gen_r[i_adm_slot]            <= slot_gen_r[i_adm_slot] + GEN_W'(1);
        slot_job_r[i_adm_slot]            <= '0;
        slot_job_r[i_adm_slot].gen        <= slot_gen_r[i_adm_slot] + GEN_W'(1);
        slot_job_r[i_adm_slot].seg_mask   <= NUM_SEGS'(i_adm_mask);
        slot_job_r[i_adm_slot].cls        <= i_adm_head.cls;
        slot_job_r[i_adm_slot].op         <= i_adm_head.op;
        slot_job_r[i_adm_slot].queue_id   <= QUEUE_W'(i_adm_queue);
        slot_job_r[i_adm_slot].key_handle <= i_adm_head.handle;
        slot_key_type_r[i_adm_slot]       <= i_adm_head.key_type;
        slot_uses_key_r[i_adm_slot]       <= i_restore_take ? i_restore_entry.uses_key : i_adm_uses_key;
        slot_lock_r[i_adm_slot]           <= i_adm_head.op == OP_RSA_SIGN;
        slot_setup_r[i_adm_slot]          <= i_adm_head.op == OP_KEY_SETUP;
        slot_started_r[i_adm_slot]        <= 1'b0;
        slot_start_pend_r[i_adm_slot]     <= 1'b0;
        slot_stop_r[i_adm_slot]           <= i_restore_take && i_restore_abort;
        slot_fixed_r[i_adm_slot]          <= i_restore_take && i_restore_abort;
        slot_status_r[i_adm_slot]         <= i_restore_take && i_restore_abort ? ST_ABORTED : ST_OK;
        slot_end_ok_r[i_adm_slot]         <= 1'b0;
        slot_split_r[i_adm_slot]          <= adm_split;
        slot_number_r[i_adm_slot]         <= i_restore_take ? i_restore_entry.job : i_new_job;

        if (adm_split) begin
          slot_gen_r[i_adm_slot^PEER_SLOT_BIT] <= slot_gen_r[i_adm_slot^PEER_SLOT_BIT] + GEN_W'(1);
          slot_started_r[i_adm_slot^PEER_SLOT_BIT] <= 1'b0;
        end
      end

      // admission of a start-up key setup
      if (i_sys_take) begin
        slot_state_r[sys_slot]          <= SLOT_BEGIN;
        slot_cmd_pend_r[sys_slot]       <= 1'b1;
        slot_gen_r[sys_slot]            <= slot_gen_r[sys_slot] + GEN_W'(1);
        slot_job_r[sys_slot]            <= '0;
        slot_job_r[sys_slot].gen        <= slot_gen_r[sys_slot] + GEN_W'(1);
        slot_job_r[sys_slot].seg_mask   <= NUM_SEGS'(i_adm_mask);
        slot_job_r[sys_slot].cls        <= i_sys_cls;
        slot_job_r[sys_slot].op         <= OP_SYS_SETUP;
        slot_job_r[sys_slot].key_handle <= i_sys_handle;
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
        slot_number_r[sys_slot]         <= i_new_job;
      end

      // A spilled job leaves its slot like a finished one. A restore that fails ends the job with
      // its status, and the contexts it loaded are retired.
      if (i_out_valid) slot_state_r[i_out_slot] <= SLOT_FINISH;
      if (i_end_valid) begin
        if (i_end_status == ST_OK) begin
          slot_started_r[i_end_slot] <= 1'b1;
          if (slot_split_r[i_end_slot]) slot_started_r[i_end_slot^PEER_SLOT_BIT] <= 1'b1;
        end else begin
          slot_state_r[i_end_slot]   <= SLOT_FINISH;
          slot_started_r[i_end_slot] <= !i_ctx_free[i_end_slot];
          if (slot_split_r[i_end_slot])
            slot_started_r[i_end_slot^PEER_SLOT_BIT] <= !i_ctx_free[i_end_slot^PEER_SLOT_BIT];
          if (!slot_fixed_r[i_end_slot]) begin
            slot_fixed_r[i_end_slot]  <= 1'b1;
            slot_status_r[i_end_slot] <= i_end_status;
          end
        end
      end

      // descriptor of an admitted job
      if (desc_write_r) begin
        if (slot_setup_r[i_adm_slot]) begin
          slot_state_r[i_adm_slot]    <= SLOT_BEGIN;
          slot_cmd_pend_r[i_adm_slot] <= 1'b1;
        end else begin
          slot_state_r[i_adm_slot]      <= SLOT_RUN;
          slot_start_pend_r[i_adm_slot] <= !slot_stop_r[i_adm_slot];
          if (slot_split_r[i_adm_slot])
            slot_start_pend_r[i_adm_slot^PEER_SLOT_BIT] <= !slot_stop_r[i_adm_slot];
        end
      end

      for (int s = 0; s < SLOTS; s++) begin
        logic [SLOT_BITS-1:0] peer;
        peer = SLOT_BITS'(s) ^ PEER_SLOT_BIT;

        // key command results
        if (i_kc_take && i_kc_take_slot == SLOT_BITS'(s)) slot_cmd_pend_r[s] <= 1'b0;
        if (i_kc_done && i_kc_slot == SLOT_BITS'(s)) begin
          if (slot_state_r[s] == SLOT_BEGIN) begin
            if (i_kc_status == ST_OK && !slot_stop_r[s]) begin
              slot_state_r[s]      <= SLOT_RUN;
              slot_start_pend_r[s] <= 1'b1;
              if (slot_split_r[s]) slot_start_pend_r[peer] <= 1'b1;
            end else begin
              slot_state_r[s]    <= SLOT_END;
              slot_end_ok_r[s]   <= 1'b0;
              slot_cmd_pend_r[s] <= 1'b1;
              if (!slot_fixed_r[s]) begin
                slot_fixed_r[s] <= 1'b1;
                slot_status_r[s] <= slot_stop_r[s] && i_kc_status == ST_OK ? ST_ABORTED : i_kc_status;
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
            && i_job_done[s] && !i_holding[s]) begin
          if (!slot_fixed_r[s]) begin
            slot_fixed_r[s]  <= 1'b1;
            slot_status_r[s] <= slot_setup_r[s] ? setup_status(i_job_status[s]) : i_job_status[s];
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
            && slot_stop_r[s] && !i_transfer[s]) begin
          slot_state_r[s] <= SLOT_FINISH;
        end

        // retirement
        if (i_retire_valid && i_retire_slot == SLOT_BITS'(s)) begin
          slot_state_r[s] <= SLOT_RETIRE;
          slot_wait_r[s]  <= '0;
        end
        if (slot_state_r[s] == SLOT_RETIRE) begin
          if (slot_wait_r[s] != 2'd3) slot_wait_r[s] <= slot_wait_r[s] + 2'd1;
          // the last charge names its queue through the slot, so the slot stays until it is taken
          if (((slot_wait_r[s] >= 2'(DRAIN_GUARD) && i_job_free[s]) || !slot_started_r[s])
              && !i_charge_pend[s]) begin
            slot_state_r[s]   <= SLOT_FREE;
            slot_started_r[s] <= 1'b0;
            slot_stop_r[s]    <= 1'b0;
            slot_split_r[s]   <= 1'b0;
            if (slot_split_r[s]) slot_started_r[peer] <= 1'b0;
          end
        end

        // a half that fails stops the other, so no output is written
        if (slot_state_r[s] == SLOT_RUN && slot_split_r[s]
            && ((i_ctx_done[s] && i_ctx_status[s] != ST_OK)
            || (i_ctx_done[peer] && i_ctx_status[peer] != ST_OK))) begin
          slot_stop_r[s] <= 1'b1;
        end

        // dma errors and aborts
        if (slot_state_r[s] != SLOT_FREE && slot_state_r[s] != SLOT_RETIRE) begin
          if (i_dma_err_valid && i_dma_err.tag.is_job && ((i_dma_err.tag.slot == SLOT_W'(s)
              && i_dma_err.tag.gen == slot_gen_r[s]) || (slot_split_r[s]
              && i_dma_err.tag.slot == SLOT_W'(peer) && i_dma_err.tag.gen == slot_gen_r[peer])))
          begin
            slot_stop_r[s] <= 1'b1;
            if (!slot_fixed_r[s]) begin
              slot_fixed_r[s]  <= 1'b1;
              slot_status_r[s] <= i_dma_err.write ? ST_DMA_WRITE : ST_DMA_READ;
            end
          end
          if (!slot_job_r[s].sys && i_queue_abort[QUEUE_BITS'(slot_job_r[s].queue_id)]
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

  assign o_view = slot_job;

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

  // Descriptor fields, tenant and requester ID of the jobs. A tenant job writes them with its
  // descriptor and a start-up setup at its admission.
  // Descriptor fields and records are kept by job number, so they stay with a job that leaves
  // its slot.
  localparam int unsigned STORE_DEPTH = 64;
  localparam int unsigned STORE_WORD = 64;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int unsigned DESC_WORDS = ($bits(slot_desc_t) + STORE_WORD - 1) / STORE_WORD;
  localparam int unsigned RECORD_WORDS = ($bits(slot_record_t) + STORE_WORD - 1) / STORE_WORD;

  logic desc_read;
  logic [SLOT_BITS-1:0] desc_read_slot;
  logic [JOB_W-1:0] store_write_job;
  logic [DESC_WORDS*STORE_WORD-1:0] desc_wr_data;
  logic [RECORD_WORDS*STORE_WORD-1:0] record_wr_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DESC_WORDS*STORE_WORD-1:0] desc_rd_data;
  logic [RECORD_WORDS*STORE_WORD-1:0] record_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  assign desc_wr_data   = (DESC_WORDS * STORE_WORD)'(desc_in);
  assign record_wr_data = (RECORD_WORDS * STORE_WORD)'(record_in_r);

  // a context start reads the fields and a key command its own, a start first, and a spill
  // request its identity when neither does
  assign o_spill_grant  = i_spill_read && !start_valid && !i_kc_take;
  assign desc_read      = start_valid || i_kc_take || i_spill_read;
  assign desc_read_slot = start_valid ? start_source : i_kc_take ? i_kc_take_slot : i_spill_read_slot;
  assign store_write_job = i_sys_take ? i_new_job : slot_number_r[i_adm_slot];

  for (genvar word = 0; word < DESC_WORDS; word++) begin : g_desc_store
    wdw_ram_1r1w #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(STORE_WORD)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (store_write),
        .i_wr_addr(STORE_ADDR_W'(store_write_job)),
        .i_wr_data(desc_wr_data[word*STORE_WORD+:STORE_WORD]),
        .i_rd_en  (desc_read),
        .i_rd_addr(STORE_ADDR_W'(slot_number_r[desc_read_slot])),
        .o_rd_data(desc_rd_data[word*STORE_WORD+:STORE_WORD])
    );
  end

  for (genvar word = 0; word < RECORD_WORDS; word++) begin : g_record_store
    wdw_ram_1r1w #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(STORE_WORD)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (desc_write_r),
        .i_wr_addr(STORE_ADDR_W'(slot_number_r[i_adm_slot])),
        .i_wr_data(record_wr_data[word*STORE_WORD+:STORE_WORD]),
        .i_rd_en  (i_record_read),
        .i_rd_addr(STORE_ADDR_W'(i_record_job)),
        .o_rd_data(record_rd_data[word*STORE_WORD+:STORE_WORD])
    );
  end

  assign o_desc   = slot_desc_t'(desc_rd_data[$bits(slot_desc_t)-1:0]);
  assign o_record = slot_record_t'(record_rd_data[$bits(slot_record_t)-1:0]);

  // the store answers in the cycle after the start
  always_comb begin
    o_job_start          = start_job_r;
    o_job_start.tenant   = o_desc.tenant;
    o_job_start.rid      = o_desc.rid;
    o_job_start.flags    = o_desc.flags;
    o_job_start.exp_bits = o_desc.exp_bits;
    o_job_start.in_addr  = o_desc.in_addr;
    o_job_start.out_addr = o_desc.out_addr;
  end

`ifndef SYNTHESIS
  a_store_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(desc_write_r && i_sys_take))
  else $error("wdw_sched_slots: descriptor and start-up setup written together");
`endif

endmodule
