module wdw_sched_retire
  import wdw_pkg::*;
  import wdw_sched_pkg::*;
#(
    parameter  int unsigned CPL_BUFFER_DEPTH   = CPL_DEPTH,
    parameter  int unsigned CPL_BUFFER_RESERVE = CPL_RESERVE,
    parameter  int unsigned QUEUES             = NUM_QUEUES,
    parameter  int unsigned SEGS               = NUM_SEGS,
    localparam int unsigned QUEUE_BITS         = $clog2(QUEUES),
    localparam int unsigned SLOTS              = 2 * SEGS,
    localparam int unsigned SLOT_BITS          = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // slot records
    input slot_state_e              i_state    [SLOTS],
    input slot_job_t                i_job      [SLOTS],
    input status_e                  i_status   [SLOTS],
    input logic         [SLOTS-1:0] i_uses_key,
    input logic         [SLOTS-1:0] i_lock,
    input logic         [SLOTS-1:0] i_started,
    input logic         [SLOTS-1:0] i_split,
    input logic         [SLOTS-1:0] i_slot_busy,
    input slot_record_t             i_record,
    // spilled jobs: slots left by a spill, and aborted jobs that wait in a record
    input logic         [SLOTS-1:0] i_leaving,
    input logic                     i_drop_valid,
    // only the completion and key use of a dropped job are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input spill_entry_t             i_drop,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    o_drop_taken,

    // retirement, one slot a cycle
    output logic                 o_retire_valid,
    output logic [SLOT_BITS-1:0] o_retire_slot,
    output logic                 o_record_read,
    output logic                 o_record_push,

    // a key use taken at admission
    input logic                 i_acquire,
    input logic                 i_acquire_lock,
    input logic [GRANULE_W-1:0] i_acquire_handle,

    // records of failed heads and bankless jobs
    input  logic     i_fail_valid,
    input  cpl_req_t i_fail_cpl,
    output logic     o_fail_push,
    input  logic     i_bankless_valid,
    input  cpl_req_t i_bankless_cpl,
    output logic     o_bankless_push,

    // completion queue
    output logic                  o_cpl_space,
    output logic                  o_cpl_open,
    output logic                  o_cpl_push,
    output cpl_req_t              o_cpl_push_data,
    input  logic     [QUEUES-1:0] i_cpl_space,
    output logic                  o_cpl_valid,
    input  logic                  i_cpl_ready,
    output cpl_req_t              o_cpl,

    // contexts, dma and key store
    output logic     [    SLOTS-1:0] o_ctx_retire,
    output logic                     o_flush_valid,
    output logic     [SLOT_BITS-1:0] o_flush_slot,
    output logic                     o_sys_done_valid,
    output logic                     o_sys_done_ok,
    output logic                     o_key_use_valid,
    output key_use_t                 o_key_use
);

  localparam logic [SLOT_BITS-1:0] PEER_SLOT_BIT = SLOT_BITS'(SLOTS / 2);

  logic retire_valid;
  logic [SLOT_BITS-1:0] retire_slot;
  logic retire_key_free;
  logic cpl_space;
  logic cpl_open;
  logic cpl_push;
  cpl_req_t cpl_push_data;
  logic record_push_r;

  assign o_retire_valid = retire_valid;
  assign o_retire_slot  = retire_slot;
  assign o_record_push  = record_push_r;
  assign o_cpl_space    = cpl_space;
  assign o_cpl_open     = cpl_open;

  // the q half of a split sign is flushed in the cycle after its lead
  logic flush_peer_r;
  logic [SLOT_BITS-1:0] flush_peer_slot_r;

  // a job whose ring cannot take its record now stays in its slot once the buffer is down to
  // its reserve
  logic [SLOTS-1:0] retire_room;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      retire_room[s] = i_job[s].sys || i_leaving[s]
          || (cpl_space && (cpl_open || i_cpl_space[QUEUE_BITS'(i_job[s].queue_id)]));
    end
  end

  // a key use taken in this cycle goes out first, so a release waits a cycle behind it
  assign retire_key_free = !i_acquire;

  always_comb begin
    retire_valid = 1'b0;
    retire_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (i_state[s] == SLOT_FINISH && !i_slot_busy[s] && retire_room[s]
          && (!i_uses_key[s] || i_leaving[s] || retire_key_free) && !flush_peer_r) begin
        retire_valid = 1'b1;
        retire_slot  = SLOT_BITS'(s);
      end
    end
  end

  // An aborted spilled job retires without a slot when no slot retires.
  assign o_drop_taken = i_drop_valid && !retire_valid && !flush_peer_r && cpl_space
      && (cpl_open || i_cpl_space[QUEUE_BITS'(i_drop.queue_id)])
      && (!i_drop.uses_key || retire_key_free);

  // The record of a retired job is pushed in the next cycle, when the store has answered. The
  // buffer counts it as held from the retirement on.
  logic [QUEUE_W-1:0] record_queue_r;
  status_e record_status_r;

  assign o_record_read = (retire_valid && !i_job[retire_slot].sys && !i_leaving[retire_slot])
      || o_drop_taken;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_push_r   <= 1'b0;
      record_queue_r  <= '0;
      record_status_r <= ST_OK;
    end else begin
      record_push_r   <= o_record_read;
      record_queue_r  <= retire_valid ? i_job[retire_slot].queue_id : i_drop.queue_id;
      record_status_r <= retire_valid ? i_status[retire_slot] : ST_ABORTED;
    end
  end

  // bankless and failed heads share the completion queue behind retirement
  assign o_bankless_push = i_bankless_valid && !retire_valid && !record_push_r && cpl_space;
  assign o_fail_push = i_fail_valid && !retire_valid && !record_push_r && !o_bankless_push
      && cpl_space;
  assign cpl_push = record_push_r || o_bankless_push || o_fail_push;

  always_comb begin
    if (record_push_r) begin
      cpl_push_data.queue  = record_queue_r;
      cpl_push_data.index  = i_record.index;
      cpl_push_data.cookie = i_record.cookie;
      cpl_push_data.status = record_status_r;
    end else if (o_bankless_push) begin
      cpl_push_data = i_bankless_cpl;
    end else begin
      cpl_push_data = i_fail_cpl;
    end
  end

  assign o_cpl_push      = cpl_push;
  assign o_cpl_push_data = cpl_push_data;

  wdw_sched_cpl #(
      .DEPTH  (CPL_BUFFER_DEPTH),
      .RESERVE(CPL_BUFFER_RESERVE),
      .QUEUES (QUEUES)
  ) u_cpl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (cpl_push),
      .i_pending    (record_push_r),
      .i_push_data  (cpl_push_data),
      .o_space      (cpl_space),
      .o_open       (cpl_open),
      .i_queue_space(i_cpl_space),
      .o_valid      (o_cpl_valid),
      .i_ready      (i_cpl_ready),
      .o_data       (o_cpl)
  );

  // contexts, transfers and start-up setups of the retired slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctx_retire      <= '0;
      o_flush_valid     <= 1'b0;
      o_flush_slot      <= '0;
      o_sys_done_valid  <= 1'b0;
      o_sys_done_ok     <= 1'b0;
      flush_peer_r      <= 1'b0;
      flush_peer_slot_r <= '0;
    end else begin
      o_ctx_retire      <= '0;
      o_flush_valid     <= retire_valid || flush_peer_r;
      o_flush_slot      <= flush_peer_r ? flush_peer_slot_r : retire_slot;
      o_sys_done_valid  <= retire_valid && i_job[retire_slot].sys;
      o_sys_done_ok     <= i_status[retire_slot] == ST_OK;
      flush_peer_r      <= retire_valid && i_split[retire_slot];
      flush_peer_slot_r <= retire_slot ^ PEER_SLOT_BIT;
      if (retire_valid && i_started[retire_slot]) o_ctx_retire[retire_slot] <= 1'b1;
      if (retire_valid && i_split[retire_slot] && i_started[retire_slot^PEER_SLOT_BIT])
        o_ctx_retire[retire_slot^PEER_SLOT_BIT] <= 1'b1;
    end
  end

  // key uses: acquire at admission, release at retirement
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_key_use_valid <= 1'b0;
      o_key_use       <= '0;
    end else if (i_acquire) begin
      o_key_use_valid   <= 1'b1;
      o_key_use.acquire <= 1'b1;
      o_key_use.lock    <= i_acquire_lock;
      o_key_use.handle  <= i_acquire_handle;
    end else if (retire_valid && i_uses_key[retire_slot] && !i_leaving[retire_slot]) begin
      o_key_use_valid   <= 1'b1;
      o_key_use.acquire <= 1'b0;
      o_key_use.lock    <= i_lock[retire_slot];
      o_key_use.handle  <= i_job[retire_slot].key_handle;
    end else if (o_drop_taken && i_drop.uses_key) begin
      o_key_use_valid   <= 1'b1;
      o_key_use.acquire <= 1'b0;
      o_key_use.lock    <= i_drop.lock;
      o_key_use.handle  <= i_drop.key_handle;
    end else begin
      o_key_use_valid <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {record_push_r, o_bankless_push, o_fail_push}
  ))
  else $error("wdw_sched_retire: two completion records pushed together");
`endif

endmodule
