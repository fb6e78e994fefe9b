// kinds of event, as in dv/tests/watch.h
package wdw_watch_pkg;
  localparam int EV_START = 0;
  localparam int EV_RUN_RISE = 1;
  localparam int EV_RUN_FALL = 2;
  localparam int EV_CHINV_TAKE = 3;
  localparam int EV_CHINV_END = 4;
  localparam int EV_RETIRE = 5;
  localparam int EV_EXPIRY = 6;
  localparam int EV_DMA_ERROR = 7;
  localparam int EV_ADMIT = 8;
  localparam int EV_UNFINISHED_FALL = 9;
  localparam int EV_LAST_RISE = 10;
  localparam int EV_DONE_RISE = 11;
  localparam int EV_ALIVE = 12;
  localparam int EV_FAULT = 13;
  localparam int EV_STORE = 14;
  localparam int EV_PAIR_TAKE = 15;
  localparam int EV_PAIR_END = 16;
  localparam int EV_STOP_RISE = 17;
  localparam int EV_FINAL_DRAIN = 20;
  localparam int EV_FINAL_PARK = 21;
  localparam int EV_DRAIN_END = 22;
  localparam int EV_WAIT_END = 23;
  localparam int EV_WAIT_BOUND = 24;

  // where EV_FAULT was found
  localparam int FS_DMA = 0;
  localparam int FS_LOAD = 1;
  localparam int FS_REV = 2;
  localparam int FS_DONE = 3;

  import "DPI-C" function void wdw_watch_event(input int kind, input int slot, input int value);
endpackage

module wdw_cover_watch_ctx
  import wdw_pkg::*;
  import wdw_watch_pkg::*;
#(
    parameter logic [SLOT_W-1:0] SLOT = '0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input job_t i_job,
    input logic i_run,
    input logic i_stop,
    input logic i_retire,
    input logic i_done,
    input logic i_last,
    input logic i_unfinished,
    input logic i_chinv_issue,
    input logic i_mac_take
);

  logic run_r;
  logic done_r;
  logic last_r;
  logic unfinished_r;
  logic chinv_r;
  logic [15:0] chinv_age_r;

  // run fall flags: unfinished, stop, done, last multiplication accepted, MO_CHINV the latest taken
  function automatic int fall_flags();
    return int'({chinv_r, i_last, i_done, i_stop, i_unfinished});
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r        <= 1'b0;
      done_r       <= 1'b0;
      last_r       <= 1'b0;
      unfinished_r <= 1'b0;
      chinv_r      <= 1'b0;
      chinv_age_r  <= '0;
    end else begin
      run_r        <= i_run;
      done_r       <= i_done;
      last_r       <= i_last;
      unfinished_r <= i_unfinished;

      if (i_start)
        wdw_watch_event(EV_START, int'(SLOT),
                        int'({i_job.sys, 4'(i_job.op), 4'(i_job.cls), 8'(i_job.queue)}));
      if (i_run && !run_r) wdw_watch_event(EV_RUN_RISE, int'(SLOT), 0);
      if (!i_run && run_r) wdw_watch_event(EV_RUN_FALL, int'(SLOT), fall_flags());
      if (i_retire) wdw_watch_event(EV_RETIRE, int'(SLOT), 0);
      if (!i_unfinished && unfinished_r) wdw_watch_event(EV_UNFINISHED_FALL, int'(SLOT), 0);
      if (i_last && !last_r) wdw_watch_event(EV_LAST_RISE, int'(SLOT), 0);
      if (i_done && !done_r) wdw_watch_event(EV_DONE_RISE, int'(SLOT), 0);

      // age of an MO_CHINV when the next macro-instruction of the context is taken
      if (i_chinv_issue) begin
        chinv_r     <= 1'b1;
        chinv_age_r <= '0;
        wdw_watch_event(EV_CHINV_TAKE, int'(SLOT), 0);
      end else if (chinv_r) begin
        chinv_age_r <= chinv_age_r + 1'b1;
        if (i_mac_take) begin
          chinv_r <= 1'b0;
          wdw_watch_event(EV_CHINV_END, int'(SLOT), int'(chinv_age_r));
        end
      end
    end
  end

endmodule

module wdw_cover_watch_sched
  import wdw_pkg::*;
  import wdw_watch_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_dma_err_valid,
    input dma_err_t           i_dma_err,
    input logic               i_admit_valid,
    input logic [QUEUE_W-1:0] i_admit_queue
);

  logic alive_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r <= 1'b0;
    end else begin
      alive_r <= 1'b1;
      if (!alive_r) wdw_watch_event(EV_ALIVE, -1, 0);
      if (i_dma_err_valid)
        wdw_watch_event(EV_DMA_ERROR, int'(i_dma_err.tag.slot),
                        int'({i_dma_err.tag.is_job, i_dma_err.tag.gen, i_dma_err.write}));
      if (i_admit_valid) wdw_watch_event(EV_ADMIT, -1, int'(i_admit_queue));
    end
  end

endmodule

module wdw_cover_watch_swap
  import wdw_watch_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_expiry
);

  // the expiry output stays high while the charges of the expiry are taken
  logic expiry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expiry_r <= 1'b0;
    end else begin
      expiry_r <= i_expiry;
      if (i_expiry && !expiry_r) wdw_watch_event(EV_EXPIRY, -1, 0);
    end
  end

endmodule

// Faults with the job state of their slot, as cg_fault of wdw_cover samples them. The state is
// admission before the context is loaded, writing back from the first RV_STORE, then running,
// standby once it has run, and loading before that.
module wdw_cover_watch_fault
  import wdw_pkg::*;
  import wdw_watch_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_job_start_valid,
    input job_t                      i_job_start,
    input logic      [NUM_SLOTS-1:0] i_ctx_loaded,
    input logic      [NUM_SLOTS-1:0] i_ctx_running,
    input logic      [NUM_SLOTS-1:0] i_ctx_retire,
    input logic      [NUM_SLOTS-1:0] i_ctx_done,
    input status_e   [NUM_SLOTS-1:0] i_ctx_status,
    input logic                      i_ld_done_valid,
    input ld_done_t                  i_ld_done,
    input logic                      i_rev_take,
    input rev_req_t                  i_rev,
    input logic                      i_rev_done_valid,
    input rev_done_t                 i_rev_done,
    input logic                      i_dma_err_valid,
    input dma_err_t                  i_dma_err
);

  localparam int JS_ADMISSION = 0;
  localparam int JS_LOADING = 1;
  localparam int JS_RUNNING = 2;
  localparam int JS_STANDBY = 3;
  localparam int JS_WRITING_BACK = 4;

  logic [NUM_SLOTS-1:0] ran_r;
  logic [NUM_SLOTS-1:0] storing_r;
  logic [NUM_SLOTS-1:0] ctx_done_r;

  function automatic int slot_state(int slot);
    if (!i_ctx_loaded[slot]) return JS_ADMISSION;
    if (storing_r[slot]) return JS_WRITING_BACK;
    if (i_ctx_running[slot]) return JS_RUNNING;
    if (ran_r[slot]) return JS_STANDBY;
    return JS_LOADING;
  endfunction

  // value: source in bits 14:12, job state in 10:8, status (write flag for FS_DMA) in 7:0
  function automatic int fault_value(int source, int slot, int status);
    return (source << 12) | (slot_state(slot) << 8) | (status & 32'hFF);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ran_r      <= '0;
      storing_r  <= '0;
      ctx_done_r <= '0;
    end else begin
      ctx_done_r <= i_ctx_done;

      if (i_dma_err_valid && i_dma_err.tag.is_job)
        wdw_watch_event(EV_FAULT, int'(i_dma_err.tag.slot),
                        fault_value(FS_DMA, int'(i_dma_err.tag.slot), int'(i_dma_err.write)));
      if (i_ld_done_valid && i_ld_done.range_fail)
        wdw_watch_event(EV_FAULT, int'(i_ld_done.slot),
                        fault_value(FS_LOAD, int'(i_ld_done.slot), int'(ST_RANGE)));
      if (i_rev_done_valid && i_rev_done.status != ST_OK)
        wdw_watch_event(EV_FAULT, int'(i_rev_done.slot),
                        fault_value(FS_REV, int'(i_rev_done.slot), int'(i_rev_done.status)));
      if (i_rev_take && i_rev.op == RV_STORE) wdw_watch_event(EV_STORE, int'(i_rev.slot), 0);

      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (i_ctx_done[s] && !ctx_done_r[s])
          wdw_watch_event(EV_FAULT, s, fault_value(FS_DONE, s, int'(i_ctx_status[s])));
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

endmodule

bind wdw_seq_ctx wdw_cover_watch_ctx #(
    .SLOT(SLOT)
) u_cover_watch (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_start       (i_start),
    .i_job         (i_job),
    .i_run         (i_run),
    .i_stop        (i_stop),
    .i_retire      (i_retire),
    .i_done        (o_done),
    .i_last        (o_last),
    .i_unfinished  (o_unfinished),
    .i_chinv_issue (o_mac_valid && i_mac_take && o_mac_op.op == MO_CHINV && !pred_skip),
    .i_mac_take    (o_mac_valid && i_mac_take)
);

bind wdw_sched wdw_cover_watch_sched u_cover_watch (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_dma_err_valid(i_dma_err_valid),
    .i_dma_err      (i_dma_err),
    .i_admit_valid  (o_admit_valid),
    .i_admit_queue  (o_admit_queue)
);

bind wdw_sched_swap wdw_cover_watch_swap u_cover_watch (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_expiry(o_expiry)
);

// drains of one sequencer core: the final macro-instruction issued or parked, with its opcode, and
// the drain length
module wdw_cover_watch_core
  import wdw_watch_pkg::*;
#(
    parameter int SEGMENT = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_drain,
    input logic i_owner,
    input logic i_final,
    input logic [3:0] i_op,
    input logic i_issue,
    input logic i_park,
    input logic i_empty
);

  logic [15:0] drain_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_cycles_r <= '0;
    end else begin
      drain_cycles_r <= i_drain ? drain_cycles_r + 1'b1 : '0;
      if (i_drain && i_final && i_issue)
        wdw_watch_event(EV_FINAL_DRAIN, SEGMENT * 2 + int'(i_owner), int'({i_op, drain_cycles_r}));
      if (i_drain && i_final && i_park)
        wdw_watch_event(EV_FINAL_PARK, SEGMENT * 2 + int'(i_owner), int'({i_op, drain_cycles_r}));
      if (i_drain && i_empty)
        wdw_watch_event(EV_DRAIN_END, SEGMENT * 2 + int'(i_owner), int'(drain_cycles_r) + 1);
    end
  end

endmodule

// a bounded wait that ends with the job running, with its count and its bound
module wdw_cover_watch_wait
  import wdw_watch_pkg::*;
#(
    parameter int SLOTS = 8,
    parameter int SWAP  = 40
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [SLOTS-1:0] i_waiting,
    input logic [SLOTS-1:0] i_run,
    input logic [     31:0] i_count  [SLOTS],
    input logic [     31:0] i_slice  [SLOTS],
    input logic [     31:0] i_latency[SLOTS]
);

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (i_waiting[s] && i_run[s]) begin
          wdw_watch_event(EV_WAIT_END, s, int'(i_count[s]));
          wdw_watch_event(EV_WAIT_BOUND, s, int'(i_slice[s] + i_latency[s]) + SWAP);
        end
      end
    end
  end

endmodule

bind wdw_seq_core wdw_cover_watch_core #(
    .SEGMENT(SEGMENT)
) u_cover_watch_core (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_drain(state_r == ENG_DRAIN),
    .i_owner(owner_r),
    .i_final(ctx_final[owner_r]),
    .i_op   (mac_op_r.op),
    .i_issue(mac_valid_r && mme_ready),
    .i_park (park),
    .i_empty(engine_empty)
);

bind wdw_sched wdw_cover_watch_wait #(
    .SLOTS(SLOTS),
    .SWAP (WAIT_SWAP_CYCLES)
) u_cover_watch_wait (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_waiting(bw_waiting_r),
    .i_run    (swap_run),
    .i_count  (bw_count_r),
    .i_slice  (bw_slice_r),
    .i_latency(bw_latency_r)
);

bind wdw_top wdw_cover_watch_fault u_cover_watch_fault (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_job_start_valid(job_start_valid),
    .i_job_start      (job_start),
    .i_ctx_loaded     (ctx_loaded_r),
    .i_ctx_running    (ctx_running),
    .i_ctx_retire     (ctx_retire),
    .i_ctx_done       (ctx_done),
    .i_ctx_status     (ctx_status),
    .i_ld_done_valid  (ld_done_valid),
    .i_ld_done        (ld_done),
    .i_rev_take       (rev_valid && rev_ready),
    .i_rev            (rev),
    .i_rev_done_valid (rev_done_valid),
    .i_rev_done       (rev_done),
    .i_dma_err_valid  (dma_err_valid),
    .i_dma_err        (dma_err)
);

// stores of a blinding vector of an RSA_CRT key, from the key store taking the request to its last
// word written
module wdw_cover_watch_pair
  import wdw_pkg::*;
  import wdw_watch_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_take,
    input key_req_t          i_req,
    input logic              i_crt,
    input logic              i_done,
    input logic              i_pair,
    input logic [SLOT_W-1:0] i_slot
);

  logic [15:0] cycles_r;
  key_vec_e vec_r;
  logic half_r;
  logic [GRANULE_W-1:0] handle_r;

  // value: vector in bits 14:12, half in bit 8, key handle in 6:0, and for the end the cycles
  // since the take in 31:16
  function automatic int pair_value(key_vec_e vec, logic half, logic [GRANULE_W-1:0] handle);
    return int'({3'(vec), 3'b000, half, 1'b0, handle});
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycles_r <= '0;
      vec_r    <= KV_N;
      half_r   <= 1'b0;
      handle_r <= '0;
    end else begin
      cycles_r <= cycles_r + 1'b1;
      if (i_take && i_crt && i_req.op == KR_STORE
          && (i_req.vec == KV_BLIND_A || i_req.vec == KV_BLIND_B)) begin
        cycles_r <= '0;
        vec_r    <= i_req.vec;
        half_r   <= i_req.half;
        handle_r <= i_req.handle;
        wdw_watch_event(EV_PAIR_TAKE, int'(i_req.slot),
                        pair_value(i_req.vec, i_req.half, i_req.handle));
      end
      if (i_done && i_pair)
        wdw_watch_event(EV_PAIR_END, int'(i_slot),
                        int'({cycles_r, 16'(pair_value(vec_r, half_r, handle_r))}));
    end
  end

endmodule

// a stop from the scheduler reaching a context, with the context's blinding pair open (bit 0)
// and its program ended (bit 1)
module wdw_cover_watch_stop
  import wdw_pkg::*;
  import wdw_watch_pkg::*;
#(
    parameter logic [SLOT_W-1:0] SLOT = '0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,
    input logic i_pair_open,
    input logic i_ended
);

  logic stop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r <= 1'b0;
    end else begin
      stop_r <= i_stop;
      if (i_stop && !stop_r)
        wdw_watch_event(EV_STOP_RISE, int'(SLOT), int'({i_ended, i_pair_open}));
    end
  end

endmodule

bind wdw_keys_seq wdw_cover_watch_pair u_cover_watch_pair (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_take (state_r == SQ_IDLE && i_key_req_valid && i_enable),
    .i_req  (i_key_req),
    .i_crt  (request_type == KT_RSA_CRT),
    .i_done (state_r == SQ_DONE),
    .i_pair (req_pair_r),
    .i_slot (req_slot_r)
);

bind wdw_seq_ctx wdw_cover_watch_stop #(
    .SLOT(SLOT)
) u_cover_watch_stop (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_stop     (i_stop),
    .i_pair_open(pair_open_r),
    .i_ended    (ended_r)
);
