`timescale 1ps / 1ps

module tb_replay;

  wire i_clk;
  wire i_rst_n;
  wire [31:0] i_slice;
  wire [23:0] i_quantum;
  wire [15:0] i_sys_rid;
  wire [63:0] i_queue_enable;
  wire i_weight_valid;
  wire [5:0] i_weight_queue;
  wire [7:0] i_weight;
  wire [63:0] i_queue_abort;
  wire i_engine_ready;
  wire i_head_write_valid;
  wire [5:0] i_head_write_queue;
  wire [3:0] i_head_write_op;
  wire [2:0] i_head_write_cls;
  wire [3:0] i_head_write_key_type;
  wire [63:0] i_head_valid;
  wire [18:0] i_head_info;
  wire [7:0] i_head_tenant;
  wire [15:0] i_head_rid;
  wire i_desc_valid;
  wire [7:0] i_desc_flags;
  wire [15:0] i_desc_exp_bits;
  wire [63:0] i_desc_in_addr;
  wire [63:0] i_desc_out_addr;
  wire [63:0] i_desc_cookie;
  wire [15:0] i_desc_index;
  wire [63:0] i_cpl_space;
  wire i_cpl_ready;
  wire i_key_chk_valid;
  wire [1:0] i_key_chk;
  wire i_key_cmd_ready;
  wire i_key_cmd_done_valid;
  wire [7:0] i_key_cmd_done_status;
  wire i_sys_req_valid;
  wire [6:0] i_sys_req_handle;
  wire [2:0] i_sys_req_cls;
  wire [7:0] i_ctx_done;
  wire [63:0] i_ctx_status;
  wire [7:0] i_ctx_drained;
  wire [7:0] i_ctx_ready;
  wire [7:0] i_ctx_last;
  wire [7:0] i_ctx_free;
  wire [7:0] i_slot_busy;
  wire i_dma_err_valid;
  wire [8:0] i_dma_err;
  wire i_pair_busy;
  wire [2:0] i_pair_slot;
  wire i_spill_enable;
  wire [3:0] i_spill_hold;
  wire i_spill_key_ready;
  wire i_spill_write_error;
  wire [7:0] i_record_free;
  wire i_spill_req_ready;
  wire i_restore_req_ready;
  wire i_spill_done_valid;
  wire [7:0] i_spill_done;
  wire i_restore_done_valid;
  wire [14:0] i_restore_done;
  wire [7:0] i_ctx_parked;
  wire [7:0] i_ctx_quiet;
  wire [7:0] i_ctx_last_taken;

  wire [5:0] o_head_queue;
  wire o_admit_valid;
  wire [5:0] o_admit_queue;
  wire o_cpl_valid;
  wire [93:0] o_cpl;
  wire o_key_chk_valid;
  wire [26:0] o_key_chk;
  wire o_key_use_valid;
  wire [8:0] o_key_use;
  wire o_key_cmd_valid;
  wire [111:0] o_key_cmd;
  wire o_sys_req_ready;
  wire o_sys_done_valid;
  wire o_sys_done_ok;
  wire o_job_start_valid;
  wire [207:0] o_job_start;
  wire [7:0] o_ctx_run;
  wire [7:0] o_ctx_stop;
  wire [7:0] o_ctx_retire;
  wire [2:0] o_ring_cfg;
  wire [31:0] o_slot_gen;
  wire o_flush_valid;
  wire [2:0] o_flush_slot;
  wire [3:0] o_stat_seg_busy;
  wire [7:0] o_stat_swapped;
  wire o_stat_charge_valid;
  wire [5:0] o_stat_charge_queue;
  wire [31:0] o_stat_charge_amount;
  wire [3:0] o_dbg_seg_valid;
  wire [23:0] o_dbg_seg_queue;
  wire o_spill_req_valid;
  wire [54:0] o_spill_req;
  wire o_restore_req_valid;
  wire [28:0] o_restore_req;
  wire o_record_release_valid;
  wire [2:0] o_record_release;
  wire [7:0] o_record_reserved;
  wire [7:0] o_ctx_hold;

  wire [718:0] expected;

  // a payload may be unknown only while its valid is low
  wire [718:0] control = {
    {6{1'b1}},
    1'b1,
    {6{o_admit_valid === 1'b1}},
    1'b1,
    {94{o_cpl_valid === 1'b1}},
    1'b1,
    {27{o_key_chk_valid === 1'b1}},
    1'b1,
    {9{o_key_use_valid === 1'b1}},
    1'b1,
    {112{o_key_cmd_valid === 1'b1}},
    1'b1,
    1'b1,
    o_sys_done_valid === 1'b1,
    1'b1,
    {208{o_job_start_valid === 1'b1}},
    {8{1'b1}},
    {8{1'b1}},
    {8{1'b1}},
    {3{1'b1}},
    {32{1'b1}},
    1'b1,
    {3{o_flush_valid === 1'b1}},
    {4{1'b1}},
    {8{1'b1}},
    1'b1,
    {6{o_stat_charge_valid === 1'b1}},
    {32{o_stat_charge_valid === 1'b1}},
    {4{1'b1}},
    {
      {6{o_dbg_seg_valid[3] === 1'b1}},
      {6{o_dbg_seg_valid[2] === 1'b1}},
      {6{o_dbg_seg_valid[1] === 1'b1}},
      {6{o_dbg_seg_valid[0] === 1'b1}}
    },
    1'b1,
    {55{o_spill_req_valid === 1'b1}},
    1'b1,
    {29{o_restore_req_valid === 1'b1}},
    1'b1,
    {3{o_record_release_valid === 1'b1}},
    {8{1'b1}},
    {8{1'b1}}
  };

  gate_replay #(
      .UNIT  ("sched"),
      .IN_W  (856),
      .OUT_W (719),
      .WINDOW(140000)
  ) u_replay (
      .o_clk(i_clk),
      .o_inputs({
        i_rst_n,
        i_slice,
        i_quantum,
        i_sys_rid,
        i_queue_enable,
        i_weight_valid,
        i_weight_queue,
        i_weight,
        i_queue_abort,
        i_engine_ready,
        i_head_write_valid,
        i_head_write_queue,
        i_head_write_op,
        i_head_write_cls,
        i_head_write_key_type,
        i_head_valid,
        i_head_info,
        i_head_tenant,
        i_head_rid,
        i_desc_valid,
        i_desc_flags,
        i_desc_exp_bits,
        i_desc_in_addr,
        i_desc_out_addr,
        i_desc_cookie,
        i_desc_index,
        i_cpl_space,
        i_cpl_ready,
        i_key_chk_valid,
        i_key_chk,
        i_key_cmd_ready,
        i_key_cmd_done_valid,
        i_key_cmd_done_status,
        i_sys_req_valid,
        i_sys_req_handle,
        i_sys_req_cls,
        i_ctx_done,
        i_ctx_status,
        i_ctx_drained,
        i_ctx_ready,
        i_ctx_last,
        i_ctx_free,
        i_slot_busy,
        i_dma_err_valid,
        i_dma_err,
        i_pair_busy,
        i_pair_slot,
        i_spill_enable,
        i_spill_hold,
        i_spill_key_ready,
        i_spill_write_error,
        i_record_free,
        i_spill_req_ready,
        i_restore_req_ready,
        i_spill_done_valid,
        i_spill_done,
        i_restore_done_valid,
        i_restore_done,
        i_ctx_parked,
        i_ctx_quiet,
        i_ctx_last_taken
      }),
      .o_expected(expected),
      .i_outputs({
        o_head_queue,
        o_admit_valid,
        o_admit_queue,
        o_cpl_valid,
        o_cpl,
        o_key_chk_valid,
        o_key_chk,
        o_key_use_valid,
        o_key_use,
        o_key_cmd_valid,
        o_key_cmd,
        o_sys_req_ready,
        o_sys_done_valid,
        o_sys_done_ok,
        o_job_start_valid,
        o_job_start,
        o_ctx_run,
        o_ctx_stop,
        o_ctx_retire,
        o_ring_cfg,
        o_slot_gen,
        o_flush_valid,
        o_flush_slot,
        o_stat_seg_busy,
        o_stat_swapped,
        o_stat_charge_valid,
        o_stat_charge_queue,
        o_stat_charge_amount,
        o_dbg_seg_valid,
        o_dbg_seg_queue,
        o_spill_req_valid,
        o_spill_req,
        o_restore_req_valid,
        o_restore_req,
        o_record_release_valid,
        o_record_release,
        o_record_reserved,
        o_ctx_hold
      }),
      .i_control(control),
      .i_active(o_job_start_valid === 1'b1 || o_cpl_valid === 1'b1 || o_admit_valid === 1'b1)
  );

  wdw_sched dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_slice(i_slice),
      .i_quantum(i_quantum),
      .i_sys_rid(i_sys_rid),
      .i_queue_enable(i_queue_enable),
      .i_weight_valid(i_weight_valid),
      .i_weight_queue(i_weight_queue),
      .i_weight(i_weight),
      .i_queue_abort(i_queue_abort),
      .i_engine_ready(i_engine_ready),
      .i_head_write_valid(i_head_write_valid),
      .i_head_write_queue(i_head_write_queue),
      .i_head_write_op(i_head_write_op),
      .i_head_write_cls(i_head_write_cls),
      .i_head_write_key_type(i_head_write_key_type),
      .i_head_valid(i_head_valid),
      .i_head_info(i_head_info),
      .i_head_tenant(i_head_tenant),
      .i_head_rid(i_head_rid),
      .i_desc_valid(i_desc_valid),
      .i_desc_flags(i_desc_flags),
      .i_desc_exp_bits(i_desc_exp_bits),
      .i_desc_in_addr(i_desc_in_addr),
      .i_desc_out_addr(i_desc_out_addr),
      .i_desc_cookie(i_desc_cookie),
      .i_desc_index(i_desc_index),
      .i_cpl_space(i_cpl_space),
      .i_cpl_ready(i_cpl_ready),
      .i_key_chk_valid(i_key_chk_valid),
      .i_key_chk(i_key_chk),
      .i_key_cmd_ready(i_key_cmd_ready),
      .i_key_cmd_done_valid(i_key_cmd_done_valid),
      .i_key_cmd_done_status(i_key_cmd_done_status),
      .i_sys_req_valid(i_sys_req_valid),
      .i_sys_req_handle(i_sys_req_handle),
      .i_sys_req_cls(i_sys_req_cls),
      .i_ctx_done(i_ctx_done),
      .i_ctx_status(i_ctx_status),
      .i_ctx_drained(i_ctx_drained),
      .i_ctx_ready(i_ctx_ready),
      .i_ctx_last(i_ctx_last),
      .i_ctx_free(i_ctx_free),
      .i_slot_busy(i_slot_busy),
      .i_dma_err_valid(i_dma_err_valid),
      .i_dma_err(i_dma_err),
      .i_pair_busy(i_pair_busy),
      .i_pair_slot(i_pair_slot),
      .i_spill_enable(i_spill_enable),
      .i_spill_hold(i_spill_hold),
      .i_spill_key_ready(i_spill_key_ready),
      .i_spill_write_error(i_spill_write_error),
      .i_record_free(i_record_free),
      .i_spill_req_ready(i_spill_req_ready),
      .i_restore_req_ready(i_restore_req_ready),
      .i_spill_done_valid(i_spill_done_valid),
      .i_spill_done(i_spill_done),
      .i_restore_done_valid(i_restore_done_valid),
      .i_restore_done(i_restore_done),
      .i_ctx_parked(i_ctx_parked),
      .i_ctx_quiet(i_ctx_quiet),
      .i_ctx_last_taken(i_ctx_last_taken),
      .o_head_queue(o_head_queue),
      .o_admit_valid(o_admit_valid),
      .o_admit_queue(o_admit_queue),
      .o_cpl_valid(o_cpl_valid),
      .o_cpl(o_cpl),
      .o_key_chk_valid(o_key_chk_valid),
      .o_key_chk(o_key_chk),
      .o_key_use_valid(o_key_use_valid),
      .o_key_use(o_key_use),
      .o_key_cmd_valid(o_key_cmd_valid),
      .o_key_cmd(o_key_cmd),
      .o_sys_req_ready(o_sys_req_ready),
      .o_sys_done_valid(o_sys_done_valid),
      .o_sys_done_ok(o_sys_done_ok),
      .o_job_start_valid(o_job_start_valid),
      .o_job_start(o_job_start),
      .o_ctx_run(o_ctx_run),
      .o_ctx_stop(o_ctx_stop),
      .o_ctx_retire(o_ctx_retire),
      .o_ring_cfg(o_ring_cfg),
      .o_slot_gen(o_slot_gen),
      .o_flush_valid(o_flush_valid),
      .o_flush_slot(o_flush_slot),
      .o_stat_seg_busy(o_stat_seg_busy),
      .o_stat_swapped(o_stat_swapped),
      .o_stat_charge_valid(o_stat_charge_valid),
      .o_stat_charge_queue(o_stat_charge_queue),
      .o_stat_charge_amount(o_stat_charge_amount),
      .o_dbg_seg_valid(o_dbg_seg_valid),
      .o_dbg_seg_queue(o_dbg_seg_queue),
      .o_spill_req_valid(o_spill_req_valid),
      .o_spill_req(o_spill_req),
      .o_restore_req_valid(o_restore_req_valid),
      .o_restore_req(o_restore_req),
      .o_record_release_valid(o_record_release_valid),
      .o_record_release(o_record_release),
      .o_record_reserved(o_record_reserved),
      .o_ctx_hold(o_ctx_hold)
  );

endmodule
