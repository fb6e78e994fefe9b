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

    input logic                       i_engine_ready,
    input logic       [   QUEUES-1:0] i_head_valid,
    input head_info_t [   QUEUES-1:0] i_head_info,
    input logic       [   QUEUES-1:0] i_queue_abort,
    input logic       [   QUEUES-1:0] i_cpl_space,
    input logic                       i_cpl_ready,
    input key_chk_e                   i_key_chk,
    input logic                       i_key_cmd_ready,
    input logic                       i_key_cmd_done,
    input status_e                    i_key_cmd_status,
    input logic                       i_sys_req_valid,
    input logic       [GRANULE_W-1:0] i_sys_req_handle,
    input cls_e                       i_sys_req_cls,
    input logic       [    SLOTS-1:0] i_ctx_done,
    input status_e    [    SLOTS-1:0] i_ctx_status,
    input logic       [    SLOTS-1:0] i_ctx_drained,
    input logic       [    SLOTS-1:0] i_ctx_ready,
    input logic       [    SLOTS-1:0] i_ctx_last,
    input logic       [    SLOTS-1:0] i_ctx_zeroed,
    input logic       [    SLOTS-1:0] i_slot_busy,
    input logic                       i_dma_err_valid,
    input dma_err_t                   i_dma_err,
    input logic                       i_pair_busy,
    input logic       [SLOT_BITS-1:0] i_pair_slot
);

  // four queues with the weights of the fairness mix
  global_cfg_t global_cfg;
  queue_cfg_t [QUEUES-1:0] queue_cfg;

  always_comb begin
    global_cfg = '0;
    global_cfg.slice = SLICE_W'(SLICE);
    global_cfg.quantum = 32'd64;
    queue_cfg = '0;
    for (int q = 0; q < QUEUES; q++) begin
      queue_cfg[q].enable = 1'b1;
      queue_cfg[q].weight = (q < 2) ? 8'd1 : 8'(2 * (q - 1));
      queue_cfg[q].quota  = 5'd4;
      queue_cfg[q].tenant = 8'(q);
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
      .i_global_cfg         (global_cfg),
      .i_queue_cfg          (queue_cfg),
      .i_queue_abort        (i_queue_abort),
      .i_engine_ready       (i_engine_ready),
      .i_head_valid         (i_head_valid),
      .i_head_info          (i_head_info),
      .o_admit_valid        (admit_valid),
      .o_admit_queue        (admit_queue),
      .i_desc_valid         (desc_pipe_r[1]),
      .i_desc               ('0),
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
      .i_pair_slot          (i_pair_slot)
  );

  // history for the protocol rules
  logic reset_seen_r = 1'b0;
  logic [QUEUES-1:0] taken_r;
  logic [QUEUES-1:0] head_valid_r;
  head_info_t [QUEUES-1:0] head_info_r;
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
    head_valid_r   <= i_head_valid;
    head_info_r    <= i_head_info;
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
    // and a taken head falls in the next cycle. The contents of a head change only while it is
    // not valid. The key handle is left free, which only adds behaviour and saves its history
    // flops.
    for (int q = 0; q < QUEUES; q++) begin
      assume (i_head_info[q].op inside {[OP_MODEXP : OP_KEY_DELETE]});
      assume (i_head_info[q].cls != CLS_NONE);
      assume (i_head_info[q].key_type inside {[KT_NONE : KT_X25519_PRIV]});
      if (taken_r[q]) assume (!i_head_valid[q]);
      if (reset_seen_r && head_valid_r[q] && i_head_valid[q]) begin
        assume (i_head_info[q].op == head_info_r[q].op && i_head_info[q].cls == head_info_r[q].cls);
        assume (i_head_info[q].key_type == head_info_r[q].key_type);
        assume (i_head_info[q].key_in_buffer == head_info_r[q].key_in_buffer);
      end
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
