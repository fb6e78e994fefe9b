module wdw_sched_formal
  import wdw_pkg::*;
  import wdw_sched_pkg::*;
#(
    parameter int unsigned QUEUES = 4,
    parameter int unsigned SEGS = 2,
    parameter int unsigned SLICE = 16,
    parameter int unsigned DRAIN_MAX = 3,
    parameter int unsigned ZERO_MAX = 3,
    localparam int unsigned SLOTS = 2 * SEGS,
    localparam int unsigned SLOT_BITS = $clog2(SLOTS),
    localparam int unsigned QUEUE_BITS = $clog2(QUEUES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                        i_engine_ready,
    input logic                        i_head_write_valid,
    input logic       [QUEUE_BITS-1:0] i_head_write_queue,
    input head_info_t                  i_head_write_info,
    input logic       [    QUEUES-1:0] i_head_valid,
    input logic                        i_weight_valid,
    input logic       [QUEUE_BITS-1:0] i_weight_queue,
    input logic       [           7:0] i_weight,
    input logic       [    QUEUES-1:0] i_queue_abort,
    input logic       [    QUEUES-1:0] i_cpl_space,
    input logic                        i_cpl_ready,
    input key_chk_e                    i_key_chk,
    input logic                        i_key_cmd_ready,
    input logic                        i_key_cmd_done,
    input status_e                     i_key_cmd_status,
    input logic                        i_sys_req_valid,
    input logic       [ GRANULE_W-1:0] i_sys_req_handle,
    input cls_e                        i_sys_req_cls,
    input logic       [     SLOTS-1:0] i_ctx_done,
    input status_e    [     SLOTS-1:0] i_ctx_status,
    input logic       [     SLOTS-1:0] i_ctx_drained,
    input logic       [     SLOTS-1:0] i_ctx_ready,
    input logic       [     SLOTS-1:0] i_ctx_last,
    input logic       [     SLOTS-1:0] i_ctx_zeroed,
    input logic       [     SLOTS-1:0] i_slot_busy,
    input logic                        i_dma_err_valid,
    input dma_err_t                    i_dma_err,
    input logic                        i_pair_busy,
    input logic       [ SLOT_BITS-1:0] i_pair_slot,

    // SPILL_CTRL and SPILL_STATUS, wdw_spill and the sequencers' save and load
    input logic                        i_spill_enable,
    input logic       [           3:0] i_spill_hold,
    input logic                        i_spill_key_ready,
    input logic                        i_spill_write_error,
    input logic                        i_spill_take,
    input logic                        i_restore_take,
    input logic                        i_transfer_end,
    input logic                        i_spill_ok,
    input status_e                     i_restore_status,
    input logic       [     SLOTS-1:0] i_ctx_parked,
    input logic       [     SLOTS-1:0] i_ctx_quiet,
    input logic       [     SLOTS-1:0] i_ctx_last_taken
);

  // Head summaries as fetch holds them, written one a cycle through its port. The scheduler reads
  // them by queue, with the queue number as tenant ID.
  head_info_t [QUEUES-1:0] head_store_r;
  logic [QUEUES-1:0] head_written_r;
  logic [QUEUE_BITS-1:0] head_queue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_store_r   <= '0;
      head_written_r <= '0;
    end else if (i_head_write_valid) begin
      head_store_r[i_head_write_queue]   <= i_head_write_info;
      head_written_r[i_head_write_queue] <= 1'b1;
    end
  end

  // outputs
  logic admit_valid;
  logic [QUEUE_BITS-1:0] admit_queue;
  logic key_chk_valid;
  key_chk_req_t key_chk;
  logic key_cmd_valid;
  logic sys_req_ready;
  logic job_start_valid;
  job_t job_start;
  logic [SLOTS-1:0] ctx_run;
  logic [SLOTS-1:0] ctx_stop;
  logic [SLOTS-1:0] ctx_retire;

  // fetch answers a take with its descriptor two cycles later, keys answer a check one cycle later
  logic [1:0] desc_pipe_r;
  logic key_chk_r;
  logic cmd_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_pipe_r <= '0;
      key_chk_r   <= 1'b0;
      cmd_busy_r  <= 1'b0;
    end else begin
      desc_pipe_r <= {desc_pipe_r[0], admit_valid};
      key_chk_r   <= key_chk_valid && key_chk.op != OP_NONE;
      if (key_cmd_valid && i_key_cmd_ready) cmd_busy_r <= 1'b1;
      else if (i_key_cmd_done) cmd_busy_r <= 1'b0;
    end
  end

  // wdw_spill takes one request at a time when idle and answers it after any number of cycles. It
  // shows the free records below RECORDS, which the driver sets to 2 here.
  localparam int unsigned RECORDS = 2;

  typedef enum logic [1:0] {
    REC_FREE,
    REC_SPILL,
    REC_HELD,
    REC_RESTORE
  } rec_state_e;

  logic spill_req_valid;
  spill_req_t spill_req;
  logic restore_req_valid;
  restore_req_t restore_req;
  logic record_release_valid;
  logic [SPILL_RECORD_W-1:0] record_release;
  logic [SLOTS-1:0] ctx_hold;
  logic [SPILL_RECORDS-1:0] record_reserved;

  rec_state_e rec_state_r[RECORDS];
  logic [RECORDS-1:0][JOB_W-1:0] rec_job_r;
  logic xfer_r;
  logic xfer_spill_r;
  logic [SPILL_RECORD_W-1:0] xfer_record_r;
  spill_sec_t [1:0] xfer_sec_r;
  logic spill_taken;
  logic restore_taken;
  logic spill_end;
  logic restore_end;
  logic [SPILL_RECORDS-1:0] record_free;
  spill_done_t spill_done;
  restore_done_t restore_done;

  assign spill_taken = spill_req_valid && i_spill_take && !xfer_r;
  assign restore_taken = restore_req_valid && i_restore_take && !xfer_r && !spill_taken;
  assign spill_end = xfer_r && xfer_spill_r && i_transfer_end;
  assign restore_end = xfer_r && !xfer_spill_r && i_transfer_end;
  assign spill_done = '{job: rec_job_r[1'(xfer_record_r)], record: xfer_record_r, ok: i_spill_ok};
  assign restore_done = '{
          job: rec_job_r[1'(xfer_record_r)],
          record: xfer_record_r,
          status: i_restore_status
      };

  always_comb begin
    record_free = '0;
    for (int r = 0; r < RECORDS; r++) record_free[r] = rec_state_r[r] == REC_FREE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_state_r   <= '{default: REC_FREE};
      rec_job_r     <= '0;
      xfer_r        <= 1'b0;
      xfer_spill_r  <= 1'b0;
      xfer_record_r <= '0;
      xfer_sec_r    <= '0;
    end else begin
      if (spill_taken) begin
        rec_state_r[1'(spill_req.record)] <= REC_SPILL;
        rec_job_r[1'(spill_req.record)]   <= spill_req.job;
        xfer_r                            <= 1'b1;
        xfer_spill_r                      <= 1'b1;
        xfer_record_r                     <= spill_req.record;
        xfer_sec_r                        <= spill_req.sec;
      end
      if (restore_taken) begin
        rec_state_r[1'(restore_req.record)] <= REC_RESTORE;
        xfer_r                              <= 1'b1;
        xfer_spill_r                        <= 1'b0;
        xfer_record_r                       <= restore_req.record;
        xfer_sec_r                          <= restore_req.sec;
      end
      if (spill_end) begin
        rec_state_r[1'(xfer_record_r)] <= i_spill_ok ? REC_HELD : REC_FREE;
        xfer_r                         <= 1'b0;
      end
      if (restore_end) begin
        rec_state_r[1'(xfer_record_r)] <= REC_FREE;
        xfer_r                         <= 1'b0;
      end
      if (record_release_valid) rec_state_r[1'(record_release)] <= REC_FREE;
    end
  end

  // Sequencer contexts. A restore holds its slots with no context from its request until its
  // answer, which loads them or leaves them empty until they are retired.
  logic [SLOTS-1:0] resident_r;
  logic [SLOTS-1:0] zeroing_r;
  logic [SLOTS-1:0] loading_r;
  logic [SLOTS-1:0] empty_r;
  logic [SLOTS-1:0] ctx_free;
  logic [SLOTS-1:0] restore_slots;
  logic [SLOTS-1:0] xfer_slots;

  always_comb begin
    restore_slots = '0;
    xfer_slots    = '0;
    for (int i = 0; i < 2; i++) begin
      if (restore_req.sec[i].seg_mask != '0) restore_slots[SLOT_BITS'(restore_req.sec[i].slot)] = 1'b1;
      if (xfer_sec_r[i].seg_mask != '0) xfer_slots[SLOT_BITS'(xfer_sec_r[i].slot)] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resident_r <= '0;
      zeroing_r  <= '0;
      loading_r  <= '0;
      empty_r    <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (ctx_retire[s]) begin
          resident_r[s] <= 1'b0;
          empty_r[s]    <= 1'b0;
          zeroing_r[s]  <= 1'b1;
        end else if (zeroing_r[s] && i_ctx_zeroed[s]) begin
          zeroing_r[s] <= 1'b0;
        end
      end
      if (job_start_valid) resident_r[job_start.slot] <= 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        if (restore_taken && restore_slots[s]) loading_r[s] <= 1'b1;
        if (restore_end && xfer_slots[s]) begin
          loading_r[s] <= 1'b0;
          if (i_restore_status == ST_OK) resident_r[s] <= 1'b1;
          else empty_r[s] <= 1'b1;
        end
      end
    end
  end

  assign ctx_free = ~resident_r & ~zeroing_r & ~loading_r & ~empty_r;

  // a short completion buffer keeps the model small, and one entry outside the reserve still lets
  // a queue without space retire
  wdw_sched #(
      .CPL_BUFFER_DEPTH  (4),
      .CPL_BUFFER_RESERVE(2),
      .QUEUES            (QUEUES),
      .SEGS              (SEGS),
      .DEFICIT_BITS      (12),
      .SLICE_BITS        (6),
      .SLICE_FLOOR       (SLICE_W'(SLICE)),
      .SLICE_START       (SLICE_W'(SLICE))
  ) dut (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_slice              (SLICE_W'(SLICE)),
      .i_quantum            (24'd64),
      .i_sys_rid            ('0),
      .i_queue_enable       ('1),
      .i_weight_valid       (i_weight_valid),
      .i_weight_queue       (i_weight_queue),
      .i_weight             (i_weight),
      .i_queue_abort        (i_queue_abort),
      .i_engine_ready       (i_engine_ready),
      .i_head_write_valid   (i_head_write_valid),
      .i_head_write_queue   (i_head_write_queue),
      .i_head_write_op      (i_head_write_info.op),
      .i_head_write_cls     (i_head_write_info.cls),
      .i_head_write_key_type(i_head_write_info.key_type),
      .i_head_valid         (i_head_valid),
      .o_head_queue         (head_queue),
      .i_head_info          (head_store_r[head_queue]),
      .i_head_tenant        (TENANT_W'(head_queue)),
      .i_head_rid           ('0),
      .o_admit_valid        (admit_valid),
      .o_admit_queue        (admit_queue),
      .i_desc_valid         (desc_pipe_r[1]),
      .i_desc_flags         ('0),
      .i_desc_exp_bits      ('0),
      .i_desc_in_addr       ('0),
      .i_desc_out_addr      ('0),
      .i_desc_cookie        ('0),
      .i_desc_index         ('0),
      .i_cpl_space          (i_cpl_space),
      .o_cpl_valid          (),
      .i_cpl_ready          (i_cpl_ready),
      .o_cpl                (),
      .o_key_chk_valid      (key_chk_valid),
      .o_key_chk            (key_chk),
      .i_key_chk_valid      (key_chk_r),
      .i_key_chk            (i_key_chk),
      .o_key_use_valid      (),
      .o_key_use            (),
      .o_key_cmd_valid      (key_cmd_valid),
      .i_key_cmd_ready      (i_key_cmd_ready),
      .o_key_cmd            (),
      .i_key_cmd_done_valid (i_key_cmd_done && cmd_busy_r),
      .i_key_cmd_done_status(i_key_cmd_status),
      .i_sys_req_valid      (i_sys_req_valid),
      .o_sys_req_ready      (sys_req_ready),
      .i_sys_req_handle     (i_sys_req_handle),
      .i_sys_req_cls        (i_sys_req_cls),
      .o_sys_done_valid     (),
      .o_sys_done_ok        (),
      .o_job_start_valid    (job_start_valid),
      .o_job_start          (job_start),
      .o_ctx_run            (ctx_run),
      .o_ctx_stop           (ctx_stop),
      .o_ctx_retire         (ctx_retire),
      .i_ctx_done           (i_ctx_done & resident_r),
      .i_ctx_status         (i_ctx_status),
      .i_ctx_drained        (i_ctx_drained),
      .i_ctx_ready          (i_ctx_ready & resident_r),
      .i_ctx_last           (i_ctx_last & resident_r),
      .i_ctx_free           (ctx_free),
      .o_ring_cfg           (),
      .o_slot_gen           (),
      .i_slot_busy          (i_slot_busy & resident_r),
      .i_dma_err_valid      (i_dma_err_valid),
      .i_dma_err            (i_dma_err),
      .o_flush_valid        (),
      .o_flush_slot         (),
      .o_stat_seg_busy      (),
      .o_stat_swapped       (),
      .o_stat_charge_valid  (),
      .o_stat_charge_queue  (),
      .o_stat_charge_amount (),
      .o_dbg_seg_valid      (),
      .o_dbg_seg_queue      (),
      .i_pair_busy          (i_pair_busy),
      .i_pair_slot          (i_pair_slot),
`ifdef SPILL_OFF
      .i_spill_enable       (1'b0),
`else
      .i_spill_enable       (i_spill_enable),
`endif
      .i_spill_hold         (i_spill_hold),
      .i_spill_key_ready    (i_spill_key_ready),
      .i_spill_write_error  (i_spill_write_error),
      .i_record_free        (record_free),
      .o_spill_req_valid    (spill_req_valid),
      .i_spill_req_ready    (spill_taken),
      .o_spill_req          (spill_req),
      .o_restore_req_valid  (restore_req_valid),
      .i_restore_req_ready  (restore_taken),
      .o_restore_req        (restore_req),
      .i_spill_done_valid   (spill_end),
      .i_spill_done         (spill_done),
      .i_restore_done_valid (restore_end),
      .i_restore_done       (restore_done),
      .o_record_release_valid(record_release_valid),
      .o_record_release     (record_release),
      .o_record_reserved    (record_reserved),
      .o_ctx_hold           (ctx_hold),
      .i_ctx_parked         (i_ctx_parked),
      .i_ctx_quiet          (i_ctx_quiet),
      .i_ctx_last_taken     (i_ctx_last_taken)
  );

  // history for the protocol rules
  logic reset_seen_r = 1'b0;
  logic [QUEUES-1:0] taken_r;
  logic [SLOTS-1:0] done_r;
  logic [SLOTS-1:0] last_r;
  logic [SLOTS-1:0] run_r;
  logic sys_pend_r;
  cls_e sys_cls_r;
  logic engine_ready_r;
  logic [SLOTS-1:0][2:0] stop_age_r;
  logic [SLOTS-1:0][2:0] zero_age_r;
  logic [SLOTS-1:0] hold_r;
  logic [SLOTS-1:0] held_stop_r;
  logic [SLOTS-1:0] parked_r;
  logic [SLOTS-1:0] last_taken_r;
  logic [SLOTS-1:0] last_in_r;

  always_ff @(posedge i_clk) begin
    reset_seen_r   <= reset_seen_r || !i_rst_n;
    done_r         <= i_ctx_done & resident_r;
    last_r         <= i_ctx_last & resident_r;
    run_r          <= ctx_run;
    sys_pend_r     <= i_rst_n && i_sys_req_valid && !sys_req_ready;
    sys_cls_r      <= i_sys_req_cls;
    engine_ready_r <= i_rst_n && i_engine_ready;
    hold_r         <= ctx_hold & resident_r & ~ctx_retire;
    held_stop_r    <= ctx_stop;
    parked_r       <= i_ctx_parked;
    last_taken_r   <= i_ctx_last_taken & resident_r & ~ctx_retire;
    last_in_r      <= i_ctx_last;
    for (int q = 0; q < QUEUES; q++)
    taken_r[q] <= i_rst_n && admit_valid && admit_queue == QUEUE_BITS'(q);
    for (int s = 0; s < SLOTS; s++) begin
      if (!i_rst_n || ctx_run[s]) stop_age_r[s] <= '0;
      else if (stop_age_r[s] != '1) stop_age_r[s] <= stop_age_r[s] + 3'd1;
      if (!i_rst_n || !zeroing_r[s]) zero_age_r[s] <= '0;
      else if (zero_age_r[s] != '1) zero_age_r[s] <= zero_age_r[s] + 3'd1;
    end
  end

  always_comb begin
    assert (reset_seen_r == dut.u_props.reset_seen_r);
    if (reset_seen_r && i_rst_n) begin
      assert ((resident_r | empty_r) == dut.u_props.ctx_loaded_r);
      assert (loading_r == dut.u_props.ctx_restoring_r);
      // the shapes the scheduler keeps and the request of a head under check follow the summaries
      for (int q = 0; q < QUEUES; q++) begin
        if (head_written_r[q]) begin
          assert (head_store_r[q].op inside {[OP_MODEXP : OP_KEY_DELETE]});
          assert (head_store_r[q].cls != CLS_NONE);
          assert (head_store_r[q].key_type inside {[KT_NONE : KT_X25519_PRIV]});
        end else begin
          assert (head_store_r[q] == '0);
        end
        assert (dut.need_r[q] == head_need(
            head_store_r[q].op, head_store_r[q].cls, head_store_r[q].key_type
        ));
      end
      if (dut.adm_kind_r == KIND_ADMIT && !dut.u_admit.adm_lost_r
          && (dut.adm_state_r == ADM_CHECK || (dut.adm_state_r == ADM_DESC && dut.u_admit.take_r)))
      begin
        assert (key_chk.op == head_store_r[dut.adm_queue_r].op);
        assert (key_chk.cls == head_store_r[dut.adm_queue_r].cls);
        assert (key_chk.key_type == head_store_r[dut.adm_queue_r].key_type);
      end
`ifdef CHECK_SPILL
      // the record table and transfer against the scheduler's spill state
      assert ((xfer_r && xfer_spill_r) == (dut.u_spill.send_state_r == 3'd4));
      if (xfer_r && xfer_spill_r) begin
        assert (xfer_record_r == dut.u_spill.spill_req_r.record);
        assert (rec_job_r[1'(xfer_record_r)] == dut.u_spill.spill_req_r.job);
        assert (xfer_sec_r == dut.u_spill.spill_req_r.sec);
      end
      if (xfer_r && !xfer_spill_r) begin
        assert (dut.u_spill.restoring_r[SLOT_BITS'(xfer_sec_r[0].slot)]);
        assert (dut.slot_number[SLOT_BITS'(xfer_sec_r[0].slot)] == rec_job_r[1'(xfer_record_r)]);
        assert (xfer_sec_r[0].slot < SLOT_W'(SLOTS) && xfer_sec_r[0].seg_mask != '0);
        assert (dut.u_props.sections_fit(xfer_sec_r, SLOT_BITS'(xfer_sec_r[0].slot)));
        assert (loading_r == xfer_slots);
        assert (!dut.u_spill.o_restore_req_valid
            || dut.u_spill.restore_req_r.sec[0].slot != xfer_sec_r[0].slot);
      end else begin
        assert (loading_r == '0);
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (dut.u_spill.restoring_r[s])
          assert ((dut.u_spill.o_restore_req_valid
              && SLOT_BITS'(dut.u_spill.restore_req_r.sec[0].slot) == SLOT_BITS'(s))
              || (xfer_r && !xfer_spill_r && SLOT_BITS'(xfer_sec_r[0].slot) == SLOT_BITS'(s)));
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (empty_r[s])
          assert (dut.u_spill.failed_r[s] || (s >= SLOTS / 2 && dut.slot_split[s-SLOTS/2]
              && dut.u_spill.failed_r[s-SLOTS/2]));
      end
      assert (dut.u_spill.valid_r[SPILL_RECORDS-1:RECORDS] == '0);
      assert (!xfer_r || xfer_record_r < SPILL_RECORD_W'(RECORDS));
      assert (!dut.u_spill.o_restore_req_valid
          || dut.u_spill.restore_req_r.record < SPILL_RECORD_W'(RECORDS));
      assert (dut.u_spill.send_state_r != 3'd4 || dut.u_spill.spill_req_r.record < SPILL_RECORD_W'(RECORDS));
      for (int r = 0; r < RECORDS; r++) begin
        logic pend;
        logic release_now;
        pend = dut.u_spill.o_restore_req_valid && dut.u_spill.restore_req_r.record == SPILL_RECORD_W'(r);
        release_now = record_release_valid && record_release == SPILL_RECORD_W'(r);
        assert ((rec_state_r[r] == REC_HELD)
            == (dut.u_spill.valid_r[r] || pend || release_now));
        assert ($countones({dut.u_spill.valid_r[r], pend, release_now}) <= 1);
        assert ((rec_state_r[r] == REC_SPILL)
            == (xfer_r && xfer_spill_r && xfer_record_r == SPILL_RECORD_W'(r)));
        assert ((rec_state_r[r] == REC_RESTORE)
            == (xfer_r && !xfer_spill_r && xfer_record_r == SPILL_RECORD_W'(r)));
        if (dut.u_spill.valid_r[r]) assert (rec_job_r[r] == dut.u_spill.job_r[r]);
        if (pend) assert (rec_job_r[r] == dut.u_spill.restore_req_r.job);
        if (dut.u_spill.reserved_r[r])
          assert (rec_state_r[r] == REC_FREE || (xfer_r && xfer_spill_r
              && xfer_record_r == SPILL_RECORD_W'(r)));
      end

      // the spill and restore handshakes as wdw_spill and the sequencers expect them
`ifdef CHECK_SEGMENTS
      assert ((ctx_hold & ctx_run) == '0);
      for (int s = 0; s < SLOTS; s++) begin
        logic [SLOT_BITS-1:0] lead;
        lead = SLOT_BITS'(s) & ~SLOT_BITS'(SLOTS / 2);
        if (dut.u_spill.send_state_r != 3'd0 && (SLOT_BITS'(s) == dut.u_spill.send_slot_r
            || (dut.slot_split[lead] && lead == dut.u_spill.send_slot_r)))
          assert (parked_r[s] && hold_r[s] && !held_stop_r[s]);
      end
      if (xfer_r) assert ((xfer_slots & ~ctx_hold) == '0);
      assert (((loading_r | empty_r) & ~ctx_hold) == '0);
`endif
      assert ((record_reserved & ~SPILL_RECORDS'((1 << RECORDS) - 1)) == '0);
      if (spill_req_valid) begin
        assert (spill_req.record < SPILL_RECORD_W'(RECORDS));
        assert (rec_state_r[1'(spill_req.record)] == REC_FREE);
        for (int i = 0; i < 2; i++) begin
          if (i == 0 || spill_req.split) begin
            assert (spill_req.sec[i].seg_mask != '0);
            assert (spill_req.sec[i].slot < SLOT_W'(SLOTS));
`ifdef CHECK_SEGMENTS
            assert (i_ctx_parked[SLOT_BITS'(spill_req.sec[i].slot)]);
`endif
          end
        end
      end
      if (restore_req_valid) begin
        assert (restore_req.record < SPILL_RECORD_W'(RECORDS));
        assert (rec_state_r[1'(restore_req.record)] == REC_HELD);
        assert (rec_job_r[1'(restore_req.record)] == restore_req.job);
        assert (restore_req.sec[0].seg_mask != '0);
        for (int i = 0; i < 2; i++) begin
          if (restore_req.sec[i].seg_mask != '0) begin
            assert (restore_req.sec[i].slot < SLOT_W'(SLOTS));
            assert (ctx_free[SLOT_BITS'(restore_req.sec[i].slot)]);
          end
        end
      end
      if (record_release_valid) begin
        assert (record_release < SPILL_RECORD_W'(RECORDS));
        assert (rec_state_r[1'(record_release)] == REC_HELD);
      end
      if (xfer_r) assert ((xfer_slots & ctx_retire) == '0);
`endif
`ifdef CHECK_ADMIT
      assert (dut.adm_state_r != ADM_DESC || dut.u_admit.take_r || desc_pipe_r != '0);
      assert (dut.adm_state_r != ADM_CHECK || (dut.adm_kind_r != KIND_UNMARK
          && ((key_chk_valid && key_chk.op != OP_NONE) || key_chk_r
              || (dut.adm_kind_r == KIND_ADMIT && dut.u_admit.committed_r[dut.adm_queue_r]))));
`endif
    end
  end

  always_comb begin
    if (!reset_seen_r) assume (!i_rst_n);

    // A head can fall in any cycle, because fetch drops it when its queue is disabled or halted,
    // and a taken head falls in the next cycle. Fetch writes a summary only into a queue whose
    // head is not valid, and offers a head only after its summary is written.
    if (i_head_write_valid) begin
      assume (i_head_write_info.op inside {[OP_MODEXP : OP_KEY_DELETE]});
      assume (i_head_write_info.cls != CLS_NONE);
      assume (i_head_write_info.key_type inside {[KT_NONE : KT_X25519_PRIV]});
      assume (!i_head_valid[i_head_write_queue]);
    end
    for (int q = 0; q < QUEUES; q++) begin
      if (taken_r[q]) assume (!i_head_valid[q]);
      if (i_head_valid[q]) assume (head_written_r[q]);
    end

    // start-up setups are requested until accepted, and the engine stays ready once it is
    if (sys_pend_r) assume (i_sys_req_valid && i_sys_req_cls == sys_cls_r);
    if (engine_ready_r) assume (i_engine_ready);

    // contexts report done until retired, drain within DRAIN_MAX cycles of losing the run and
    // zeroize a retired bank within ZERO_MAX cycles
    for (int s = 0; s < SLOTS; s++) begin
      if (reset_seen_r && done_r[s] && resident_r[s]) assume (i_ctx_done[s]);
      if (reset_seen_r && last_r[s] && resident_r[s] && !i_ctx_done[s]) assume (i_ctx_last[s]);
      if (reset_seen_r && !last_r[s] && i_ctx_last[s] && resident_r[s])
        assume (ctx_run[s] || run_r[s]);
      if (stop_age_r[s] >= 3'(DRAIN_MAX)) assume (i_ctx_drained[s]);
      if (zero_age_r[s] >= 3'(ZERO_MAX)) assume (i_ctx_zeroed[s]);

      // A context is quiet only while resident and unfinished, and parked only while quiet, held,
      // drained and short of its last macro-instruction. A held context takes no step, so only a
      // stop changes its state, and its last macro-instruction once taken stays taken.
      if (i_ctx_quiet[s]) assume (resident_r[s] && !i_ctx_done[s]);
      if (i_ctx_parked[s])
        assume (i_ctx_quiet[s] && ctx_hold[s] && !ctx_run[s] && !ctx_stop[s] && i_ctx_drained[s]
            && !i_ctx_last_taken[s] && !i_ctx_last[s]);
      if (i_ctx_last_taken[s]) assume (resident_r[s]);
      if (reset_seen_r && last_taken_r[s] && resident_r[s]) assume (i_ctx_last_taken[s]);
      if (reset_seen_r && hold_r[s] && !held_stop_r[s] && resident_r[s]) begin
        assume (i_ctx_done[s] == done_r[s] && i_ctx_last_taken[s] == last_taken_r[s]
            && i_ctx_last[s] == last_in_r[s]);
        if (parked_r[s] && ctx_hold[s]) assume (i_ctx_parked[s]);
      end
    end

    // wdw_spill answers a restore with OK, DMA_READ or CONTEXT_INVALID
    assume (i_restore_status inside {ST_OK, ST_DMA_READ, ST_CONTEXT_INVALID});
  end

endmodule
