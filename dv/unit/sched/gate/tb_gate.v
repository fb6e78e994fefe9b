`timescale 1ps / 1ps

module tb_gate;

  localparam integer PERIOD = 3125;

  reg i_clk = 1'b0;
  wire i_rst_n;

  // outputs that steer a handshake or report state
  wire o_admit_valid;
  wire [5:0] o_admit_queue;
  wire [5:0] o_head_queue;
  wire o_cpl_valid;
  wire o_key_chk_valid;
  wire o_key_use_valid;
  wire o_key_cmd_valid;
  wire o_sys_req_ready;
  wire o_sys_done_valid;
  wire o_sys_done_ok;
  wire o_job_start_valid;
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
  wire [3:0] o_dbg_seg_valid;
  wire o_spill_req_valid;
  wire o_restore_req_valid;
  wire o_record_release_valid;
  wire [7:0] o_record_reserved;
  wire [7:0] o_ctx_hold;

  // payload outputs
  wire [93:0] o_cpl;
  wire [26:0] o_key_chk;
  wire [8:0] o_key_use;
  wire [111:0] o_key_cmd;
  wire [207:0] o_job_start;
  wire [5:0] o_stat_charge_queue;
  wire [31:0] o_stat_charge_amount;
  wire [23:0] o_dbg_seg_queue;
  wire [54:0] o_spill_req;
  wire [28:0] o_restore_req;
  wire [2:0] o_record_release;

  wire [119:0] control = {
    o_admit_valid,
    o_admit_queue,
    o_head_queue,
    o_cpl_valid,
    o_key_chk_valid,
    o_key_use_valid,
    o_key_cmd_valid,
    o_sys_req_ready,
    o_sys_done_valid,
    o_sys_done_ok,
    o_job_start_valid,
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
    o_dbg_seg_valid,
    o_spill_req_valid,
    o_restore_req_valid,
    o_record_release_valid,
    o_record_reserved,
    o_ctx_hold
  };

  // every input idle and known, every context free, the default SLICE and QUANTUM, and every flop
  // and memory word starting as X
  wdw_sched dut (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_slice              (32'd4096),
      .i_quantum            (24'h01_0000),
      .i_sys_rid            (16'd0),
      .i_queue_enable       (64'd0),
      .i_weight_valid       (1'b0),
      .i_weight_queue       (6'd0),
      .i_weight             (8'd1),
      .i_queue_abort        (64'd0),
      .i_engine_ready       (1'b0),
      .i_head_write_valid   (1'b0),
      .i_head_write_queue   (6'd0),
      .i_head_write_op      (4'd0),
      .i_head_write_cls     (3'd0),
      .i_head_write_key_type(4'd0),
      .i_head_valid         (64'd0),
      .o_head_queue         (o_head_queue),
      .i_head_info          (19'd0),
      .i_head_tenant        (8'd0),
      .i_head_rid           (16'd0),
      .o_admit_valid        (o_admit_valid),
      .o_admit_queue        (o_admit_queue),
      .i_desc_valid         (1'b0),
      .i_desc_flags         (8'd0),
      .i_desc_exp_bits      (16'd0),
      .i_desc_in_addr       (64'd0),
      .i_desc_out_addr      (64'd0),
      .i_desc_cookie        (64'd0),
      .i_desc_index         (16'd0),
      .i_cpl_space          (64'd0),
      .o_cpl_valid          (o_cpl_valid),
      .i_cpl_ready          (1'b1),
      .o_cpl                (o_cpl),
      .o_key_chk_valid      (o_key_chk_valid),
      .o_key_chk            (o_key_chk),
      .i_key_chk_valid      (1'b0),
      .i_key_chk            (2'd0),
      .o_key_use_valid      (o_key_use_valid),
      .o_key_use            (o_key_use),
      .o_key_cmd_valid      (o_key_cmd_valid),
      .i_key_cmd_ready      (1'b1),
      .o_key_cmd            (o_key_cmd),
      .i_key_cmd_done_valid (1'b0),
      .i_key_cmd_done_status(8'd0),
      .i_sys_req_valid      (1'b0),
      .o_sys_req_ready      (o_sys_req_ready),
      .i_sys_req_handle     (7'd0),
      .i_sys_req_cls        (3'd0),
      .o_sys_done_valid     (o_sys_done_valid),
      .o_sys_done_ok        (o_sys_done_ok),
      .o_job_start_valid    (o_job_start_valid),
      .o_job_start          (o_job_start),
      .o_ctx_run            (o_ctx_run),
      .o_ctx_stop           (o_ctx_stop),
      .o_ctx_retire         (o_ctx_retire),
      .i_ctx_done           (8'd0),
      .i_ctx_status         (64'd0),
      .i_ctx_drained        (8'hff),
      .i_ctx_ready          (8'd0),
      .i_ctx_last           (8'd0),
      .i_ctx_free           (8'hff),
      .o_ring_cfg           (o_ring_cfg),
      .o_slot_gen           (o_slot_gen),
      .i_slot_busy          (8'd0),
      .i_dma_err_valid      (1'b0),
      .i_dma_err            (9'd0),
      .o_flush_valid        (o_flush_valid),
      .o_flush_slot         (o_flush_slot),
      .o_stat_seg_busy      (o_stat_seg_busy),
      .o_stat_swapped       (o_stat_swapped),
      .o_stat_charge_valid  (o_stat_charge_valid),
      .o_stat_charge_queue  (o_stat_charge_queue),
      .o_stat_charge_amount (o_stat_charge_amount),
      .o_dbg_seg_valid      (o_dbg_seg_valid),
      .o_dbg_seg_queue      (o_dbg_seg_queue),
      .i_pair_busy          (1'b0),
      .i_pair_slot          (3'd0),
      .i_spill_enable       (1'b0),
      .i_spill_hold         (4'd1),
      .i_spill_key_ready    (1'b0),
      .i_spill_write_error  (1'b0),
      .i_record_free        (8'd0),
      .o_spill_req_valid    (o_spill_req_valid),
      .i_spill_req_ready    (1'b1),
      .o_spill_req          (o_spill_req),
      .o_restore_req_valid  (o_restore_req_valid),
      .i_restore_req_ready  (1'b1),
      .o_restore_req        (o_restore_req),
      .i_spill_done_valid   (1'b0),
      .i_spill_done         (8'd0),
      .i_restore_done_valid (1'b0),
      .i_restore_done       (15'd0),
      .o_record_release_valid(o_record_release_valid),
      .o_record_release     (o_record_release),
      .o_record_reserved    (o_record_reserved),
      .o_ctx_hold           (o_ctx_hold),
      .i_ctx_parked         (8'd0),
      .i_ctx_quiet          (8'd0),
      .i_ctx_last_taken     (8'd0)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  wire [56:0] valid = {
    o_admit_valid,
    o_cpl_valid,
    o_key_chk_valid,
    o_key_use_valid,
    o_key_cmd_valid,
    o_sys_req_ready,
    o_sys_done_valid,
    o_job_start_valid,
    o_ctx_run,
    o_ctx_retire,
    o_flush_valid,
    o_stat_charge_valid,
    o_stat_swapped,
    o_dbg_seg_valid,
    o_spill_req_valid,
    o_restore_req_valid,
    o_record_release_valid,
    o_record_reserved,
    o_ctx_hold
  };

  gate_reset_check #(
      .UNIT      ("sched"),
      .QUIET_NAME("valid"),
      .QUIET_W   (57),
      .CONTROL_W (120)
  ) u_check (
      .i_clk    (i_clk),
      .o_rst_n  (i_rst_n),
      .i_quiet  (valid),
      .i_control(control)
  );

endmodule
