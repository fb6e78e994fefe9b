module wdw_sched_keycmd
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

    // slot records
    input logic        [SLOTS-1:0]            i_cmd_pend,
    input slot_state_e                        i_state      [SLOTS],
    input slot_job_t                          i_job        [SLOTS],
    input key_type_e                          i_key_type   [SLOTS],
    input logic        [SLOTS-1:0]            i_end_ok,
    input logic        [SLOTS-1:0][GEN_W-1:0] i_gen,
    input logic                               i_start_valid,
    // a command takes the tenant, requester ID and blob address of its slot
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_desc_t                         i_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    // commands of the slots
    output logic                 o_take,
    output logic [SLOT_BITS-1:0] o_take_slot,
    output logic                 o_done,
    output logic [SLOT_BITS-1:0] o_slot,
    output logic                 o_busy,
    output logic                 o_bankless,

    // key store
    output logic     o_key_cmd_valid,
    input  logic     i_key_cmd_ready,
    output key_cmd_t o_key_cmd,
    input  logic     i_key_cmd_done_valid,
    input  status_e  i_key_cmd_done_status,

    // bankless jobs
    input  logic                          i_bankless_start,
    input  logic         [QUEUE_BITS-1:0] i_queue,
    /* verilator lint_off UNUSEDSIGNAL */
    input  key_chk_req_t                  i_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [     RID_W-1:0] i_rid,
    input  logic                          i_desc_valid,
    input  logic         [    ADDR_W-1:0] i_desc_addr,
    input  logic         [          15:0] i_desc_index,
    input  logic         [          63:0] i_desc_cookie,
    input  logic         [    QUEUES-1:0] i_queue_abort,
    output logic                          o_bankless_idle,
    output logic                          o_bankless_cpl_valid,
    output cpl_req_t                      o_bankless_cpl,
    input  logic                          i_bankless_cpl_take
);

  logic kc_busy_r;
  logic kc_bankless_r;
  logic [SLOT_BITS-1:0] kc_slot_r;
  logic kc_valid_r;
  key_cmd_t kc_cmd_r;
  logic kc_pick_valid;
  logic kc_pick_bankless;
  logic [SLOT_BITS-1:0] kc_pick_slot;
  logic kc_take;
  logic bl_cmd_pend;
  key_cmd_t bl_cmd;

  // key commands, one in flight
  key_cmd_t kc_pick;

  always_comb begin
    kc_pick_valid    = 1'b0;
    kc_pick_bankless = 1'b0;
    kc_pick_slot     = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (i_cmd_pend[s]) begin
        kc_pick_valid = 1'b1;
        kc_pick_slot  = SLOT_BITS'(s);
      end
    end
    if (!kc_pick_valid && bl_cmd_pend) begin
      kc_pick_valid    = 1'b1;
      kc_pick_bankless = 1'b1;
    end
    kc_pick = '0;
    if (kc_pick_bankless) begin
      kc_pick = bl_cmd;
    end else begin
      kc_pick.cmd = (i_state[kc_pick_slot] == SLOT_END) ? KCMD_SETUP_END : KCMD_SETUP_BEGIN;
      kc_pick.ok = i_end_ok[kc_pick_slot];
      kc_pick.key_type = i_key_type[kc_pick_slot];
      kc_pick.cls = i_job[kc_pick_slot].cls;
      kc_pick.handle = i_job[kc_pick_slot].key_handle;
      kc_pick.slot = SLOT_W'(kc_pick_slot);
      kc_pick.gen = i_gen[kc_pick_slot];
    end
  end

  // A slot command shares the read of the descriptor store with the context starts and waits a
  // cycle behind a start. Its tenant, requester ID and blob address arrive from the store in the
  // cycle after the take.
  logic kc_fill_r;

  assign kc_take     = !kc_busy_r && kc_pick_valid && (kc_pick_bankless || !i_start_valid);
  assign o_take      = kc_take && !kc_pick_bankless;
  assign o_take_slot = kc_pick_slot;
  assign o_slot      = kc_slot_r;
  assign o_busy      = kc_busy_r;
  assign o_bankless  = kc_bankless_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kc_busy_r     <= 1'b0;
      kc_bankless_r <= 1'b0;
      kc_slot_r     <= '0;
      kc_valid_r    <= 1'b0;
      kc_cmd_r      <= '0;
      kc_fill_r     <= 1'b0;
    end else begin
      kc_fill_r <= kc_take && !kc_pick_bankless;
      if (kc_take) begin
        kc_busy_r     <= 1'b1;
        kc_bankless_r <= kc_pick_bankless;
        kc_slot_r     <= kc_pick_slot;
        kc_valid_r    <= 1'b1;
        kc_cmd_r      <= kc_pick;
      end else begin
        if (kc_fill_r) begin
          kc_cmd_r.tenant    <= i_desc.tenant;
          kc_cmd_r.rid       <= i_desc.rid;
          kc_cmd_r.blob_addr <= i_desc.in_addr;
        end
        if (kc_valid_r && i_key_cmd_ready) kc_valid_r <= 1'b0;
        if (i_key_cmd_done_valid) kc_busy_r <= 1'b0;
      end
    end
  end

  assign o_key_cmd_valid = kc_valid_r;

  always_comb begin
    o_key_cmd = kc_cmd_r;
    if (kc_fill_r) begin
      o_key_cmd.tenant    = i_desc.tenant;
      o_key_cmd.rid       = i_desc.rid;
      o_key_cmd.blob_addr = i_desc.in_addr;
    end
  end

  logic kc_done_bankless;

  assign o_done           = i_key_cmd_done_valid && kc_busy_r && !kc_bankless_r;
  assign kc_done_bankless = i_key_cmd_done_valid && kc_busy_r && kc_bankless_r;

  wdw_sched_bankless #(
      .QUEUES(QUEUES)
  ) u_bankless (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_bankless_start),
      .i_queue      (i_queue),
      .i_op         (i_head.op),
      .i_key_type   (i_head.key_type),
      .i_cls        (i_head.cls),
      .i_handle     (i_head.handle),
      .i_tenant     (i_head.tenant),
      .i_rid        (i_rid),
      .i_desc_valid (i_desc_valid),
      .i_desc_addr  (i_desc_addr),
      .i_desc_index (i_desc_index),
      .i_desc_cookie(i_desc_cookie),
      .i_queue_abort(i_queue_abort),
      .o_idle       (o_bankless_idle),
      .o_cmd_pend   (bl_cmd_pend),
      .o_cmd        (bl_cmd),
      .i_cmd_take   (kc_take && kc_pick_bankless),
      .i_cmd_done   (kc_done_bankless),
      .i_cmd_status (i_key_cmd_done_status),
      .o_cpl_valid  (o_bankless_cpl_valid),
      .o_cpl        (o_bankless_cpl),
      .i_cpl_take   (i_bankless_cpl_take)
  );

`ifndef SYNTHESIS
  a_command_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_key_cmd_valid && !i_key_cmd_ready |=> o_key_cmd_valid)
  else $error("wdw_sched_keycmd: key command withdrawn before it was taken");
`endif

endmodule
