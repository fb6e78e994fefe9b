`include "wdw_cover_bins.svh"

module wdw_cover_spill
  import wdw_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // registers
    input spill_cfg_t    i_spill_cfg,
    input spill_status_t i_spill_status,

    // requests and answers at the ports of wdw_spill
    input logic                      i_spill_take,
    input spill_req_t                i_spill_req,
    input logic                      i_restore_take,
    input restore_req_t              i_restore_req,
    input logic                      i_spill_done_valid,
    input spill_done_t               i_spill_done,
    input logic                      i_restore_done_valid,
    input restore_done_t             i_restore_done,
    input logic                      i_release_valid,
    input logic [ SPILL_RECORDS-1:0] i_reserved,
    input logic [    NUM_QUEUES-1:0] i_queue_abort,

    // decision of wdw_sched_spill at a slice expiry
    input logic                 i_swap_now,
    input logic                 i_decide,
    input logic [    SLOTS-1:0] i_in_set,
    input logic [    SLOTS-1:0] i_spillable,
    input logic                 i_records_enough,
    input logic [    SLOTS-1:0] i_decided,
    input logic [    SLOTS-1:0] i_cancel,
    input logic [    SLOTS-1:0] i_run,
    input logic [    SLOTS-1:0] i_split
);

  typedef enum logic [2:0] {
    RS_RESERVED,
    RS_WRITING,
    RS_HELD,
    RS_READING,
    RS_FREED
  } record_stage_e;

  typedef enum logic [0:0] {
    WAY_SPILL,
    WAY_RESTORE
  } way_e;

  typedef enum logic [2:0] {
    EX_DECIDED,
    EX_DISABLED,
    EX_NO_KEY,
    EX_WRITE_ERROR,
    EX_BUSY,
    EX_NOT_SPILLABLE,
    EX_RECORDS_SHORT
  } expiry_e;

  typedef enum logic [2:0] {
    SE_WRITE_ERROR,
    SE_READ_ERROR,
    SE_TAG_FAILURE,
    SE_CANCELLED,
    SE_ABORT_SPILLED,
    SE_ABORT_SPILLING,
    SE_ABORT_RESTORING
  } spill_error_e;

  // what runs on the spill area when a change meets it
  typedef enum logic [1:0] {
    AC_IDLE,
    AC_HELD,
    AC_SPILLING,
    AC_RESTORING
  } activity_e;

  typedef enum logic [1:0] {
    KS_NONE,
    KS_READY,
    KS_REDRAWN
  } key_stage_e;

  covergroup cg_spill_record with function sample (int record, record_stage_e stage);
    cp_record: coverpoint record {
      bins r0 = {0};
      bins r1 = {1};
      bins r2 = {2};
      bins r3 = {3};
      bins r4 = {4};
      bins r5 = {5};
      bins r6 = {6};
      bins r7 = {7};
    }
    cp_stage: coverpoint stage {
      bins reserved = {RS_RESERVED};
      bins writing = {RS_WRITING};
      bins held = {RS_HELD};
      bins reading = {RS_READING};
      bins freed = {RS_FREED};
    }
    x_record_stage: cross cp_record, cp_stage;
  endgroup

  covergroup cg_spill_job with function sample (op_e op, cls_e cls, way_e way);
    cp_spill_op: coverpoint op {
      `WDW_OP_BINS
    }
    cp_spill_cls: coverpoint cls {
      `WDW_CLASS_BINS
    }
    cp_way: coverpoint way {
      bins spill = {WAY_SPILL};
      bins restore = {WAY_RESTORE};
    }
    x_op_cls_way: cross cp_spill_op, cp_spill_cls, cp_way;
  endgroup

  covergroup cg_spill_error with function sample (spill_error_e kind);
    cp_error: coverpoint kind {
      bins write_error = {SE_WRITE_ERROR};
      bins read_error = {SE_READ_ERROR};
      bins tag_failure = {SE_TAG_FAILURE};
      bins cancelled = {SE_CANCELLED};
      bins abort_spilled = {SE_ABORT_SPILLED};
      bins abort_spilling = {SE_ABORT_SPILLING};
      bins abort_restoring = {SE_ABORT_RESTORING};
    }
  endgroup

  covergroup cg_spill_expiry with function sample (expiry_e outcome);
    cp_expiry: coverpoint outcome {
      bins decided = {EX_DECIDED};
      bins disabled = {EX_DISABLED};
      bins no_key = {EX_NO_KEY};
      bins write_error = {EX_WRITE_ERROR};
      bins busy = {EX_BUSY};
      bins not_spillable = {EX_NOT_SPILLABLE};
      bins records_short = {EX_RECORDS_SHORT};
    }
  endgroup

  covergroup cg_spill_decided with function sample (logic active, logic split, int slots);
    cp_active: coverpoint active {
      bins standby = {1'b0};
      bins leaving = {1'b1};
    }
    cp_split: coverpoint split {
      bins whole = {1'b0};
      bins split = {1'b1};
    }
    cp_set_slots: coverpoint slots {
      bins one = {1};
      bins two = {2};
      bins more = {[3 : SLOTS]};
    }
  endgroup

  covergroup cg_spill_enable with function sample (logic enable, activity_e activity);
    cp_enable: coverpoint enable {
      bins cleared = {1'b0};
      bins set = {1'b1};
    }
    cp_activity: coverpoint activity {
      bins idle = {AC_IDLE};
      bins held = {AC_HELD};
      bins spilling = {AC_SPILLING};
      bins restoring = {AC_RESTORING};
    }
    x_enable_activity: cross cp_enable, cp_activity;
  endgroup

  covergroup cg_spill_in_use with function sample (int count, logic full);
    cp_in_use: coverpoint count {
      bins none = {0};
      bins one = {1};
      bins two = {2};
      bins some = {[3 : SPILL_RECORDS - 1]};
      bins every = {SPILL_RECORDS};
    }
    cp_full: coverpoint full {
      bins below_records = {1'b0};
      bins at_records = {1'b1};
    }
  endgroup

  covergroup cg_spill_reset with function sample (key_stage_e key, activity_e activity, logic sticky);
    cp_key: coverpoint key {
      bins none = {KS_NONE};
      bins ready = {KS_READY};
      bins redrawn = {KS_REDRAWN};
    }
    cp_reset_activity: coverpoint activity {
      bins idle = {AC_IDLE};
      bins held = {AC_HELD};
      bins spilling = {AC_SPILLING};
      bins restoring = {AC_RESTORING};
    }
    cp_sticky: coverpoint sticky {
      bins clear = {1'b0};
      bins set = {1'b1};
    }
  endgroup

  cg_spill_record record_cov = new;
  cg_spill_job job_cov = new;
  cg_spill_error error_cov = new;
  cg_spill_expiry expiry_cov = new;
  cg_spill_decided decided_cov = new;
  cg_spill_enable enable_cov = new;
  cg_spill_in_use in_use_cov = new;
  cg_spill_reset reset_cov = new;

  // job of each record, from its spill request
  op_e                  record_op_r   [SPILL_RECORDS];
  cls_e                 record_cls_r  [SPILL_RECORDS];
  logic [QUEUE_W-1:0]   record_queue_r[SPILL_RECORDS];
  logic                 spilling_r;
  logic                 restoring_r;
  logic [QUEUE_W-1:0]   spill_queue_r;
  logic [QUEUE_W-1:0]   restore_queue_r;
  logic [SPILL_RECORDS-1:0] reserved_r;
  logic [SPILL_RECORDS-1:0] in_use_r;
  logic                 enable_r;
  logic                 key_ready_r;
  logic                 key_redrawn_r;
  logic                 running_r;

  // IN_USE as SPILL_STATUS shows it, decided spills included
  logic [SPILL_RECORDS-1:0] in_use;
  activity_e activity;

  assign in_use = i_spill_status.in_use | i_reserved;

  always_comb begin
    if (restoring_r) activity = AC_RESTORING;
    else if (spilling_r) activity = AC_SPILLING;
    else if (in_use != '0) activity = AC_HELD;
    else activity = AC_IDLE;
  end

  // These three start known, because the engine's registers start random and the first cycles of
  // the testbench's reset must not be taken for a reset of a running engine.
  logic reset_seen_r;
  logic key_seen_r;

  initial begin
    reset_seen_r = 1'b0;
    running_r    = 1'b0;
    key_seen_r   = 1'b0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
    running_r <= i_rst_n && reset_seen_r;
    if (running_r && i_spill_status.key_ready) key_seen_r <= 1'b1;
  end

  // Reset is sampled in its first cycle, while every register still holds its value from before.
  always @(posedge i_clk) begin
    if (!i_rst_n && running_r)
      reset_cov.sample(!i_spill_status.key_ready ? KS_NONE : key_redrawn_r ? KS_REDRAWN : KS_READY,
                       activity, i_spill_status.write_error || i_spill_status.integrity);
  end

  // a key that rises after an earlier key was ready has been drawn again after a reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_ready_r   <= 1'b0;
      key_redrawn_r <= 1'b0;
    end else begin
      key_ready_r <= i_spill_status.key_ready;
      if (i_spill_status.key_ready && !key_ready_r) key_redrawn_r <= key_seen_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spilling_r      <= 1'b0;
      restoring_r     <= 1'b0;
      spill_queue_r   <= '0;
      restore_queue_r <= '0;
      reserved_r      <= '0;
      in_use_r        <= '0;
      enable_r        <= i_spill_cfg.enable;
    end else begin
      reserved_r <= i_reserved;
      in_use_r   <= in_use;
      enable_r   <= i_spill_cfg.enable;

      // record stages
      for (int r = 0; r < SPILL_RECORDS; r++) begin
        if (i_reserved[r] && !reserved_r[r]) record_cov.sample(r, RS_RESERVED);
        if (!in_use[r] && in_use_r[r]) record_cov.sample(r, RS_FREED);
      end
      if (i_spill_take) begin
        record_cov.sample(int'(i_spill_req.record), RS_WRITING);
        record_op_r[i_spill_req.record]    <= i_spill_req.ident.op;
        record_cls_r[i_spill_req.record]   <= i_spill_req.ident.cls;
        record_queue_r[i_spill_req.record] <= i_spill_req.ident.queue;
        spill_queue_r                      <= i_spill_req.ident.queue;
        spilling_r                         <= 1'b1;
      end
      if (i_restore_take) begin
        record_cov.sample(int'(i_restore_req.record), RS_READING);
        restore_queue_r <= record_queue_r[i_restore_req.record];
        restoring_r     <= 1'b1;
      end

      // ends of spills and restores
      if (i_spill_done_valid) begin
        spilling_r <= 1'b0;
        if (i_spill_done.ok) begin
          record_cov.sample(int'(i_spill_done.record), RS_HELD);
          job_cov.sample(record_op_r[i_spill_done.record], record_cls_r[i_spill_done.record],
                         WAY_SPILL);
        end else begin
          error_cov.sample(SE_WRITE_ERROR);
        end
      end
      if (i_restore_done_valid) begin
        restoring_r <= 1'b0;
        if (i_restore_done.status == ST_OK)
          job_cov.sample(record_op_r[i_restore_done.record], record_cls_r[i_restore_done.record],
                         WAY_RESTORE);
        else if (i_restore_done.status == ST_CONTEXT_INVALID) error_cov.sample(SE_TAG_FAILURE);
        else error_cov.sample(SE_READ_ERROR);
      end

      // aborts and cancelled spills
      if (i_release_valid) error_cov.sample(SE_ABORT_SPILLED);
      if (spilling_r && i_queue_abort[spill_queue_r]) error_cov.sample(SE_ABORT_SPILLING);
      if (restoring_r && i_queue_abort[restore_queue_r]) error_cov.sample(SE_ABORT_RESTORING);
      if ((i_cancel & i_decided) != '0) error_cov.sample(SE_CANCELLED);

      // expiries that find a reservation with residents
      if (i_swap_now && i_in_set != '0) begin
        if (i_decide) expiry_cov.sample(EX_DECIDED);
        else if (!i_spill_cfg.enable) expiry_cov.sample(EX_DISABLED);
        else if (!i_spill_status.key_ready) expiry_cov.sample(EX_NO_KEY);
        else if (i_spill_status.write_error) expiry_cov.sample(EX_WRITE_ERROR);
        else if (i_decided != '0) expiry_cov.sample(EX_BUSY);
        else if ((i_in_set & ~i_spillable) != '0) expiry_cov.sample(EX_NOT_SPILLABLE);
        else if (!i_records_enough) expiry_cov.sample(EX_RECORDS_SHORT);
      end
      if (i_decide) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (i_in_set[s])
            decided_cov.sample(i_run[s], i_split[s], $countones(i_in_set));
        end
      end

      // ENABLE and IN_USE changes
      if (i_spill_cfg.enable != enable_r) enable_cov.sample(i_spill_cfg.enable, activity);
      if (in_use != in_use_r)
        in_use_cov.sample($countones(in_use), $countones(in_use) == int'(i_spill_cfg.records));
    end
  end

endmodule
