module wdw_sched_bankless
  import wdw_pkg::*;
  import wdw_sched_pkg::*;
#(
    parameter int unsigned QUEUES = NUM_QUEUES,
    localparam int unsigned QUEUE_BITS = $clog2(QUEUES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // a head taken by the admission unit
    input  logic                       i_start,
    input  logic      [QUEUE_BITS-1:0] i_queue,
    input  op_e                        i_op,
    input  key_type_e                  i_key_type,
    input  cls_e                       i_cls,
    input  logic      [ GRANULE_W-1:0] i_handle,
    input  logic      [  TENANT_W-1:0] i_tenant,
    input  logic      [     RID_W-1:0] i_rid,
    input  logic                       i_desc_valid,
    input  logic      [    ADDR_W-1:0] i_desc_addr,
    input  logic      [          15:0] i_desc_index,
    input  logic      [          63:0] i_desc_cookie,
    input  logic      [    QUEUES-1:0] i_queue_abort,
    output logic                       o_idle,

    // key commands
    output logic     o_cmd_pend,
    output key_cmd_t o_cmd,
    input  logic     i_cmd_take,
    input  logic     i_cmd_done,
    input  status_e  i_cmd_status,

    // completion
    output logic     o_cpl_valid,
    output cpl_req_t o_cpl,
    input  logic     i_cpl_take
);

  typedef enum logic [2:0] {
    BL_IDLE,
    BL_DESC,
    BL_CMD,
    BL_END,
    BL_CPL
  } bl_state_e;

  bl_state_e                  state_r;
  logic      [QUEUE_BITS-1:0] queue_r;
  op_e                        op_r;
  key_type_e                  key_type_r;
  cls_e                       cls_r;
  logic      [ GRANULE_W-1:0] handle_r;
  logic      [  TENANT_W-1:0] tenant_r;
  logic      [     RID_W-1:0] rid_r;
  logic      [    ADDR_W-1:0] addr_r;
  logic      [          15:0] index_r;
  logic      [          63:0] cookie_r;
  status_e                    status_r;
  logic                       abort_r;
  logic                       cmd_pend_r;

  assign o_idle = state_r == BL_IDLE;

  // the blob read of a bankless setup carries the queue in place of a slot
  logic [QUEUE_W-1:0] queue_tag;

  assign queue_tag = QUEUE_W'(queue_r);

  always_comb begin
    o_cmd = '0;
    o_cmd.cmd = (op_r == OP_KEY_DELETE) ? KCMD_DELETE
              : (state_r == BL_END) ? KCMD_SETUP_END : KCMD_SETUP_BEGIN;
    o_cmd.ok = status_r == ST_OK && !abort_r;
    o_cmd.key_type = key_type_r;
    o_cmd.cls = cls_r;
    o_cmd.handle = handle_r;
    o_cmd.tenant = tenant_r;
    o_cmd.slot = {1'b0, queue_tag[5:4]};
    o_cmd.gen = queue_tag[3:0];
    o_cmd.rid = rid_r;
    o_cmd.blob_addr = addr_r;
  end

  assign o_cmd_pend   = cmd_pend_r;

  assign o_cpl_valid  = state_r == BL_CPL;
  assign o_cpl.queue  = queue_tag;
  assign o_cpl.index  = index_r;
  assign o_cpl.cookie = cookie_r;
  assign o_cpl.status = status_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= BL_IDLE;
      queue_r    <= '0;
      op_r       <= OP_NONE;
      key_type_r <= KT_NONE;
      cls_r      <= CLS_256;
      handle_r   <= '0;
      tenant_r   <= '0;
      rid_r      <= '0;
      addr_r     <= '0;
      index_r    <= '0;
      cookie_r   <= '0;
      status_r   <= ST_OK;
      abort_r    <= 1'b0;
      cmd_pend_r <= 1'b0;
    end else begin
      if (i_cmd_take) cmd_pend_r <= 1'b0;

      // an abort cancels a setup, while a delete always completes
      if (state_r != BL_IDLE && i_queue_abort[queue_r] && op_r == OP_KEY_SETUP) abort_r <= 1'b1;

      case (state_r)
        BL_IDLE: begin
          if (i_start) begin
            state_r    <= BL_DESC;
            queue_r    <= i_queue;
            op_r       <= i_op;
            key_type_r <= i_key_type;
            cls_r      <= i_cls;
            handle_r   <= i_handle;
            tenant_r   <= i_tenant;
            rid_r      <= i_rid;
            status_r   <= ST_OK;
            abort_r    <= 1'b0;
          end
        end

        BL_DESC: begin
          if (i_desc_valid) begin
            addr_r     <= i_desc_addr;
            index_r    <= i_desc_index;
            cookie_r   <= i_desc_cookie;
            cmd_pend_r <= 1'b1;
            state_r    <= BL_CMD;
          end
        end

        BL_CMD: begin
          if (i_cmd_done) begin
            status_r <= i_cmd_status;
            if (op_r == OP_KEY_SETUP) begin
              cmd_pend_r <= 1'b1;
              state_r    <= BL_END;
            end else begin
              state_r <= BL_CPL;
            end
          end
        end

        BL_END: begin
          if (i_cmd_done) begin
            if (abort_r && status_r == ST_OK) status_r <= ST_ABORTED;
            state_r <= BL_CPL;
          end
        end

        default: begin
          if (i_cpl_take) state_r <= BL_IDLE;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == BL_IDLE)
  else $error("wdw_sched_bankless: second job while busy");

  a_done_only_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_done |-> state_r == BL_CMD || state_r == BL_END)
  else $error("wdw_sched_bankless: key command answer without a command");
`endif

endmodule
