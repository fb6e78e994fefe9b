module tb_fetch
  import wdw_pkg::*;
#(
    parameter bit WDW_HAS_4096   = 1'b1,
    parameter bit WDW_HAS_X25519 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // configuration, one queue written per cycle
    input logic                  i_global_enable,
    input logic                  i_cfg_write,
    input logic [   QUEUE_W-1:0] i_cfg_queue,
    input logic [    ADDR_W-1:0] i_cfg_ring_base,
    input logic [           3:0] i_cfg_ring_size,
    input logic [          15:0] i_cfg_tail,
    input logic [    ADDR_W-1:0] i_cfg_cpl_base,
    input logic [           3:0] i_cfg_cpl_size,
    input logic [          15:0] i_cfg_cpl_head,
    input logic [           4:0] i_cfg_quota,
    input logic [     RID_W-1:0] i_cfg_rid,
    input logic                  i_cfg_enable,
    input logic [NUM_QUEUES-1:0] i_queue_abort,
    input logic                  i_engine_ready,

    // queue state, selected by queue
    input  logic [   QUEUE_W-1:0] i_state_queue,
    output logic [          15:0] o_state_head,
    output logic [          15:0] o_state_cpl_tail,
    output logic                  o_state_cpl_write_fail,
    output logic                  o_state_fetch_fail,
    output logic                  o_state_busy,
    output logic [           3:0] o_state_op,
    output logic [NUM_QUEUES-1:0] o_irq_cpl,
    output logic [NUM_QUEUES-1:0] o_irq_err,

    // descriptor reads
    output logic                 o_rd_req_valid,
    input  logic                 i_rd_req_ready,
    output logic [   ADDR_W-1:0] o_rd_req_addr,
    output logic [DMA_LEN_W-1:0] o_rd_req_nbytes,
    output logic [    RID_W-1:0] o_rd_req_rid,
    output logic [DMA_TAG_W-1:0] o_rd_req_tag,
    input  logic                 i_rd_valid,
    output logic                 o_rd_ready,
    input  logic [   DATA_W-1:0] i_rd_data,
    input  logic                 i_rd_last,
    input  logic                 i_rd_err,
    input  logic [DMA_TAG_W-1:0] i_rd_tag,

    // completion writes
    output logic                 o_wr_req_valid,
    input  logic                 i_wr_req_ready,
    output logic [   ADDR_W-1:0] o_wr_req_addr,
    output logic [DMA_LEN_W-1:0] o_wr_req_nbytes,
    output logic [    RID_W-1:0] o_wr_req_rid,
    output logic [DMA_TAG_W-1:0] o_wr_req_tag,
    output logic                 o_wr_valid,
    input  logic                 i_wr_ready,
    output logic [   DATA_W-1:0] o_wr_data,
    output logic                 o_wr_last,
    input  logic                 i_wr_rsp_valid,
    input  logic                 i_wr_rsp_err,
    input  logic [DMA_TAG_W-1:0] i_wr_rsp_tag,

    // scheduler
    output logic [NUM_QUEUES-1:0] o_head_valid,
    input  logic                  i_admit_valid,
    input  logic [   QUEUE_W-1:0] i_admit_queue,
    output logic                  o_desc_valid,
    output logic [         511:0] o_desc,
    output logic [          15:0] o_desc_index,
    output logic [NUM_QUEUES-1:0] o_cpl_space,
    input  logic                  i_cpl_valid,
    output logic                  o_cpl_ready,
    input  logic [   QUEUE_W-1:0] i_cpl_queue,
    input  logic [          15:0] i_cpl_index,
    input  logic [          63:0] i_cpl_cookie,
    input  logic [           7:0] i_cpl_status
);

  global_cfg_t                   global_cfg;
  queue_cfg_t   [NUM_QUEUES-1:0] queue_cfg;
  queue_state_t [NUM_QUEUES-1:0] queue_state;
  // the scheduler's head ports, of which the bench reads only the operation
  /* verilator lint_off UNUSEDSIGNAL */
  head_info_t                    head_info;
  logic                          head_write_valid;
  logic         [   QUEUE_W-1:0] head_write_queue;
  op_e                           head_write_op;
  cls_e                          head_write_cls;
  key_type_e                     head_write_key_type;
  logic         [  TENANT_W-1:0] head_tenant;
  logic         [     RID_W-1:0] head_rid;
  /* verilator lint_on UNUSEDSIGNAL */
  dma_req_t                      rd_req;
  dma_rdata_t                    rd_data;
  dma_req_t                      wr_req;
  dma_wdata_t                    wr_data;
  dma_wrsp_t                     wr_rsp;
  desc_t                         desc;
  cpl_req_t                      cpl;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) queue_cfg[q] <= '0;
    end else if (i_cfg_write) begin
      queue_cfg[i_cfg_queue].ring_base <= i_cfg_ring_base;
      queue_cfg[i_cfg_queue].ring_size <= i_cfg_ring_size;
      queue_cfg[i_cfg_queue].tail      <= i_cfg_tail;
      queue_cfg[i_cfg_queue].cpl_base  <= i_cfg_cpl_base;
      queue_cfg[i_cfg_queue].cpl_size  <= i_cfg_cpl_size;
      queue_cfg[i_cfg_queue].cpl_head  <= i_cfg_cpl_head;
      queue_cfg[i_cfg_queue].weight    <= 8'd1;
      queue_cfg[i_cfg_queue].quota     <= i_cfg_quota;
      queue_cfg[i_cfg_queue].tenant    <= 8'(i_cfg_queue);
      queue_cfg[i_cfg_queue].rid       <= i_cfg_rid;
      queue_cfg[i_cfg_queue].enable    <= i_cfg_enable;
      queue_cfg[i_cfg_queue].irq_en    <= 1'b1;
    end
  end

  always_comb begin
    global_cfg        = '0;
    global_cfg.enable = i_global_enable;
  end

  assign o_state_head = queue_state[i_state_queue].head;
  assign o_state_cpl_tail = queue_state[i_state_queue].cpl_tail;
  assign o_state_cpl_write_fail = queue_state[i_state_queue].cpl_write_fail;
  assign o_state_fetch_fail = queue_state[i_state_queue].fetch_fail;
  assign o_state_busy = queue_state[i_state_queue].busy;
  assign o_state_op = head_info.op;

  assign o_rd_req_addr = rd_req.addr;
  assign o_rd_req_nbytes = rd_req.nbytes;
  assign o_rd_req_rid = rd_req.rid;
  assign o_rd_req_tag = rd_req.tag;
  assign rd_data = '{data: i_rd_data, last: i_rd_last, err: i_rd_err, tag: i_rd_tag};
  assign o_wr_req_addr = wr_req.addr;
  assign o_wr_req_nbytes = wr_req.nbytes;
  assign o_wr_req_rid = wr_req.rid;
  assign o_wr_req_tag = wr_req.tag;
  assign o_wr_data = wr_data.data;
  assign o_wr_last = wr_data.last;
  assign wr_rsp = '{err: i_wr_rsp_err, tag: i_wr_rsp_tag};
  assign o_desc = desc;
  assign cpl = '{
          queue: i_cpl_queue,
          index: i_cpl_index,
          cookie: i_cpl_cookie,
          status: status_e'(i_cpl_status)
      };

  wdw_fetch #(
      .WDW_HAS_4096  (WDW_HAS_4096),
      .WDW_HAS_X25519(WDW_HAS_X25519)
  ) u_fetch (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_global_cfg         (global_cfg),
      .i_queue_cfg          (queue_cfg),
      .i_queue_abort        (i_queue_abort),
      .o_queue_state        (queue_state),
      .o_irq_cpl            (o_irq_cpl),
      .o_irq_err            (o_irq_err),
      .i_engine_ready       (i_engine_ready),
      .o_rd_req_valid       (o_rd_req_valid),
      .i_rd_req_ready       (i_rd_req_ready),
      .o_rd_req             (rd_req),
      .i_rd_valid           (i_rd_valid),
      .o_rd_ready           (o_rd_ready),
      .i_rd_data            (rd_data),
      .o_wr_req_valid       (o_wr_req_valid),
      .i_wr_req_ready       (i_wr_req_ready),
      .o_wr_req             (wr_req),
      .o_wr_valid           (o_wr_valid),
      .i_wr_ready           (i_wr_ready),
      .o_wr_data            (wr_data),
      .i_wr_rsp_valid       (i_wr_rsp_valid),
      .i_wr_rsp             (wr_rsp),
      .o_head_valid         (o_head_valid),
      .o_head_write_valid   (head_write_valid),
      .o_head_write_queue   (head_write_queue),
      .o_head_write_op      (head_write_op),
      .o_head_write_cls     (head_write_cls),
      .o_head_write_key_type(head_write_key_type),
      .i_head_queue         (i_state_queue),
      .o_head_info          (head_info),
      .o_head_tenant        (head_tenant),
      .o_head_rid           (head_rid),
      .i_admit_valid        (i_admit_valid),
      .i_admit_queue        (i_admit_queue),
      .o_desc_valid         (o_desc_valid),
      .o_desc               (desc),
      .o_desc_index         (o_desc_index),
      .o_cpl_space          (o_cpl_space),
      .i_cpl_valid          (i_cpl_valid),
      .o_cpl_ready          (o_cpl_ready),
      .i_cpl                (cpl)
  );

endmodule
