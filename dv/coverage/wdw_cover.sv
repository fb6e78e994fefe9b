`include "wdw_cover_bins.svh"

module wdw_cover
  import wdw_pkg::*;
  import wdw_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // scheduler
    input logic                            i_cpl_push,
    input cpl_req_t                        i_cpl_push_data,
    input logic                            i_retire_valid,
    input logic       [      SLOT_W-1:0]   i_retire_slot,
    input logic                            i_record_push,
    input logic                            i_bankless_push,
    input op_e                             i_bankless_op,
    input cls_e                            i_bankless_cls,
    input logic                            i_admit_push,
    input logic       [     QUEUE_W-1:0]   i_admit_queue,
    input head_info_t [  NUM_QUEUES-1:0]   i_head_info,
    input job_t                            i_slot_job    [NUM_SLOTS],
    input slot_state_e                     i_slot_state  [NUM_SLOTS],
    input logic                            i_key_done_valid,
    input logic       [      SLOT_W-1:0]   i_key_done_slot,
    input status_e                         i_key_done_status,
    input logic       [  NUM_QUEUES-1:0]   i_queue_abort,

    // fetch
    input logic       [  NUM_QUEUES-1:0]   i_local_taken,
    input status_e    [  NUM_QUEUES-1:0]   i_local_status,

    // contexts
    input logic                            i_job_start_valid,
    input job_t                            i_job_start,
    input logic       [   NUM_SLOTS-1:0]   i_ctx_loaded,
    input logic       [   NUM_SLOTS-1:0]   i_ctx_running,
    input logic       [   NUM_SLOTS-1:0]   i_ctx_retire,
    input logic       [   NUM_SLOTS-1:0]   i_ctx_done,
    input status_e    [   NUM_SLOTS-1:0]   i_ctx_status,

    // converters and dma
    input logic                            i_ld_done_valid,
    input ld_done_t                        i_ld_done,
    input logic                            i_rev_take,
    input rev_req_t                        i_rev,
    input logic                            i_rev_done_valid,
    input rev_done_t                       i_rev_done,
    input logic                            i_dma_err_valid,
    input dma_err_t                        i_dma_err
);

  typedef enum logic [3:0] {
    FK_DMA_READ,
    FK_DMA_WRITE,
    FK_MALFORMED,
    FK_UNSUPPORTED,
    FK_KEY_OWNER,
    FK_KEY_INVALID,
    FK_RANGE,
    FK_POINT_INVALID,
    FK_ABORT,
    FK_OTHER
  } fault_kind_e;

  // admission covers a job that holds no bank yet, bankless jobs included
  typedef enum logic [2:0] {
    JS_ADMISSION,
    JS_LOADING,
    JS_RUNNING,
    JS_STANDBY,
    JS_WRITING_BACK
  } job_state_e;

  function automatic fault_kind_e fault_kind(status_e status);
    case (status)
      ST_DMA_READ:      return FK_DMA_READ;
      ST_DMA_WRITE:     return FK_DMA_WRITE;
      ST_MALFORMED:     return FK_MALFORMED;
      ST_UNSUPPORTED:   return FK_UNSUPPORTED;
      ST_KEY_OWNER:     return FK_KEY_OWNER;
      ST_KEY_INVALID:   return FK_KEY_INVALID;
      ST_RANGE:         return FK_RANGE;
      ST_POINT_INVALID: return FK_POINT_INVALID;
      ST_ABORTED:       return FK_ABORT;
      default:          return FK_OTHER;
    endcase
  endfunction

  covergroup cg_completion with function sample (op_e op, cls_e cls, status_e status);
    cp_op: coverpoint op {
      bins none = {OP_NONE};
      `WDW_OP_BINS
      bins key_delete = {OP_KEY_DELETE};
    }
    cp_cls: coverpoint cls {
      `WDW_CLASS_BINS
      bins none = {CLS_NONE};
    }
    cp_status: coverpoint status {
      bins ok = {ST_OK};
      bins malformed = {ST_MALFORMED};
      bins unsupported = {ST_UNSUPPORTED};
      bins not_ready = {ST_NOT_READY};
      bins key_owner = {ST_KEY_OWNER};
      bins key_invalid = {ST_KEY_INVALID};
      bins range = {ST_RANGE};
      bins point_invalid = {ST_POINT_INVALID};
      bins sig_invalid = {ST_SIG_INVALID};
      bins result_zero = {ST_RESULT_ZERO};
      bins dma_read = {ST_DMA_READ};
      bins dma_write = {ST_DMA_WRITE};
      bins aborted = {ST_ABORTED};
    }
    x_op_cls_status: cross cp_op, cp_cls, cp_status;
  endgroup

  covergroup cg_fault with function sample (fault_kind_e kind, job_state_e state);
    cp_kind: coverpoint kind {
      bins dma_read = {FK_DMA_READ};
      bins dma_write = {FK_DMA_WRITE};
      bins malformed = {FK_MALFORMED};
      bins unsupported = {FK_UNSUPPORTED};
      bins key_owner = {FK_KEY_OWNER};
      bins key_invalid = {FK_KEY_INVALID};
      bins range = {FK_RANGE};
      bins point_invalid = {FK_POINT_INVALID};
      bins abort = {FK_ABORT};
    }
    cp_state: coverpoint state {
      bins admission = {JS_ADMISSION};
      bins loading = {JS_LOADING};
      bins running = {JS_RUNNING};
      bins standby = {JS_STANDBY};
      bins writing_back = {JS_WRITING_BACK};
    }
    x_kind_state: cross cp_kind, cp_state;
  endgroup

  cg_completion completion_cov = new;
  cg_fault fault_cov = new;

  // A job is loading from its start until it first runs, and in standby whenever it has run and
  // waits again. Writing back starts with its first store of a result.
  logic [NUM_SLOTS-1:0] ran_r;
  logic [NUM_SLOTS-1:0] storing_r;
  job_state_e slot_state[NUM_SLOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ran_r     <= '0;
      storing_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if ((i_job_start_valid && i_job_start.slot == SLOT_W'(s)) || i_ctx_retire[s]) begin
          ran_r[s]     <= 1'b0;
          storing_r[s] <= 1'b0;
        end else begin
          if (i_ctx_running[s]) ran_r[s] <= 1'b1;
          if (i_rev_take && i_rev.slot == SLOT_W'(s) && i_rev.op == RV_STORE) storing_r[s] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (!i_ctx_loaded[s]) slot_state[s] = JS_ADMISSION;
      else if (storing_r[s]) slot_state[s] = JS_WRITING_BACK;
      else if (i_ctx_running[s]) slot_state[s] = JS_RUNNING;
      else if (ran_r[s]) slot_state[s] = JS_STANDBY;
      else slot_state[s] = JS_LOADING;
    end
  end

  // The scheduler reads a retiring job's record in the retire cycle and pushes it in the next,
  // so the job's operation and class are held for that push.
  op_e  retire_op_r;
  cls_e retire_cls_r;

  always_ff @(posedge i_clk) begin
    if (i_retire_valid) begin
      retire_op_r  <= i_slot_job[i_retire_slot].op;
      retire_cls_r <= i_slot_job[i_retire_slot].cls;
    end
  end

  // completions, of fetch first
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (i_local_taken[q]) begin
          completion_cov.sample(i_head_info[q].op, i_head_info[q].cls, i_local_status[q]);
          if (fault_kind(i_local_status[q]) != FK_OTHER)
            fault_cov.sample(fault_kind(i_local_status[q]), JS_ADMISSION);
        end
      end
    end
    if (i_rst_n && i_cpl_push) begin
      if (i_record_push)
        completion_cov.sample(retire_op_r, retire_cls_r, i_cpl_push_data.status);
      else if (i_bankless_push)
        completion_cov.sample(i_bankless_op, i_bankless_cls, i_cpl_push_data.status);
      else if (i_admit_push)
        completion_cov.sample(i_head_info[i_admit_queue].op, i_head_info[i_admit_queue].cls,
                              i_cpl_push_data.status);
    end
  end

  // faults where they are found
  logic [NUM_SLOTS-1:0] ctx_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_done_r <= '0;
    end else begin
      ctx_done_r <= i_ctx_done;

      if (i_dma_err_valid && i_dma_err.tag.is_job)
        fault_cov.sample(i_dma_err.write ? FK_DMA_WRITE : FK_DMA_READ,
                         slot_state[i_dma_err.tag.slot]);

      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (i_slot_state[s] != SLOT_FREE && i_slot_state[s] != SLOT_RETIRE && !i_slot_job[s].sys
            && i_queue_abort[i_slot_job[s].queue])
          fault_cov.sample(FK_ABORT, slot_state[s]);
        if (i_ctx_done[s] && !ctx_done_r[s] && fault_kind(i_ctx_status[s]) inside
            {FK_KEY_OWNER, FK_KEY_INVALID, FK_RANGE, FK_POINT_INVALID})
          fault_cov.sample(fault_kind(i_ctx_status[s]), slot_state[s]);
      end

      if (i_key_done_valid && i_slot_state[i_key_done_slot] == SLOT_BEGIN
          && i_key_done_status != ST_OK)
        fault_cov.sample(fault_kind(i_key_done_status), JS_ADMISSION);

      if (i_ld_done_valid && i_ld_done.range_fail)
        fault_cov.sample(FK_RANGE, slot_state[i_ld_done.slot]);
      if (i_rev_done_valid && i_rev_done.status != ST_OK)
        fault_cov.sample(fault_kind(i_rev_done.status), slot_state[i_rev_done.slot]);
      if (i_cpl_push && (i_admit_push || i_bankless_push) && !i_record_push
          && i_cpl_push_data.status != ST_OK)
        fault_cov.sample(fault_kind(i_cpl_push_data.status), JS_ADMISSION);
    end
  end

endmodule
