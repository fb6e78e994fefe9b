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
    input logic       [ SLOT_BITS-1:0] i_pair_slot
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

  // sequencer contexts
  logic [SLOTS-1:0] resident_r;
  logic [SLOTS-1:0] zeroing_r;
  logic [SLOTS-1:0] ctx_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resident_r <= '0;
      zeroing_r  <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (ctx_retire[s]) begin
          resident_r[s] <= 1'b0;
          zeroing_r[s]  <= 1'b1;
        end else if (zeroing_r[s] && i_ctx_zeroed[s]) begin
          zeroing_r[s] <= 1'b0;
        end
      end
      if (job_start_valid) resident_r[job_start.slot] <= 1'b1;
    end
  end

  assign ctx_free = ~resident_r & ~zeroing_r;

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
      .o_ctx_stop           (),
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
      // spilling stays disabled in these proofs
      .i_spill_enable       (1'b0),
      .i_spill_hold         (4'd1),
      .i_spill_key_ready    (1'b0),
      .i_spill_write_error  (1'b0),
      .i_record_free        ('0),
      .o_spill_req_valid    (),
      .i_spill_req_ready    (1'b0),
      .o_spill_req          (),
      .o_restore_req_valid  (),
      .i_restore_req_ready  (1'b0),
      .o_restore_req        (),
      .i_spill_done_valid   (1'b0),
      .i_spill_done         ('0),
      .i_restore_done_valid (1'b0),
      .i_restore_done       ('0),
      .o_record_release_valid(),
      .o_record_release     (),
      .o_ctx_hold           (),
      .i_ctx_parked         ('0),
      .i_ctx_quiet          ('0),
      .i_ctx_last_taken     ('0)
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

  always_ff @(posedge i_clk) begin
    reset_seen_r   <= reset_seen_r || !i_rst_n;
    done_r         <= i_ctx_done & resident_r;
    last_r         <= i_ctx_last & resident_r;
    run_r          <= ctx_run;
    sys_pend_r     <= i_rst_n && i_sys_req_valid && !sys_req_ready;
    sys_cls_r      <= i_sys_req_cls;
    engine_ready_r <= i_rst_n && i_engine_ready;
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
      assert (resident_r == dut.u_props.ctx_loaded_r);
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
    end
  end

endmodule
