module wdw_fetch_cpl
  import wdw_pkg::*;
  import wdw_fetch_pkg::*;
#(
    parameter  int unsigned QUEUES        = NUM_QUEUES,
    localparam int unsigned BUILT_QUEUE_W = $clog2(QUEUES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input queue_cfg_t [QUEUES-1:0] i_queue_cfg,
    input logic       [QUEUES-1:0] i_enable_rise,
    input logic       [QUEUES-1:0] i_drop,

    // records of descriptors that fetch completes itself
    input  logic       [ QUEUES-1:0][LOCAL_SLOT_W:0] i_local_count,
    input  logic       [ QUEUES-1:0]                 i_local_stored,
    input  logic       [ QUEUES-1:0][   INDEX_W-1:0] i_head,
    output logic                                     o_pop_valid,
    output logic       [QUEUE_W-1:0]                 o_pop_queue,
    input  logic                                     i_pop_grant,
    input  local_rec_t                               i_pop_record,

    // records from the scheduler
    output logic     [QUEUES-1:0] o_cpl_space,
    input  logic                  i_cpl_valid,
    output logic                  o_cpl_ready,
    input  cpl_req_t              i_cpl,

    // completion writes
    output logic       o_wr_req_valid,
    input  logic       i_wr_req_ready,
    output dma_req_t   o_wr_req,
    output logic       o_wr_valid,
    input  logic       i_wr_ready,
    output dma_wdata_t o_wr_data,
    input  logic       i_wr_rsp_valid,
    input  dma_wrsp_t  i_wr_rsp,

    output logic [QUEUES-1:0][INDEX_W-1:0] o_cpl_tail,
    output logic [QUEUES-1:0][COUNT_W-1:0] o_ring_free,
    output logic [QUEUES-1:0]              o_record_done,
    output logic [QUEUES-1:0]              o_write_fail,
    output logic [QUEUES-1:0]              o_irq_cpl
);

  typedef enum logic [2:0] {
    CPL_IDLE,
    CPL_POP,
    CPL_RECORD,
    CPL_INDEX,
    CPL_ADDR,
    CPL_REQ,
    CPL_DATA
  } cpl_state_e;

  cpl_state_e                                  state_r;
  logic       [       QUEUES-1:0]              busy_r;
  logic       [       QUEUES-1:0]              full_r;
  logic       [       QUEUES-1:0][COUNT_W-1:0] free_r;
  logic       [       QUEUES-1:0][INDEX_W-1:0] tail_r;
  logic       [       QUEUES-1:0][INDEX_W-1:0] tail_nxt;
  logic       [       QUEUES-1:0]              local_go;
  logic                                        local_valid;
  logic       [BUILT_QUEUE_W-1:0]              local_index;
  logic       [      QUEUE_W-1:0]              local_queue;
  logic                                        cpl_built;
  logic       [BUILT_QUEUE_W-1:0]              cpl_index;
  logic                                        cpl_drop;
  logic                                        sched_go;
  logic                                        take_sched;
  logic                                        take_local;
  logic                                        prefer_local_r;
  logic       [      QUEUE_W-1:0]              rsp_queue;
  logic                                        rsp_fail;

  // record under way
  logic       [      QUEUE_W-1:0]              queue_r;
  logic       [BUILT_QUEUE_W-1:0]              queue_index;
  logic       [      INDEX_W-1:0]              index_r;
  logic       [             63:0]              cookie_r;
  logic       [LOCAL_INDEX_W-1:0]              stored_index_r;
  status_e                                     status_r;
  logic       [       ADDR_W-1:0]              addr_r;
  logic                                        phase_r;
  logic       [       QUEUES-1:0]              taken;
  logic       [       QUEUES-1:0]              dropped;
  logic       [       QUEUES-1:0]              answered;
  cpl_rec_t                                    record;

  assign rsp_queue = {i_wr_rsp.tag.slot[1:0], i_wr_rsp.tag.gen};
  assign rsp_fail  = i_wr_rsp_valid && i_wr_rsp.err;

  // ring occupancy against the tail it will have next cycle
  for (genvar q = 0; q < QUEUES; q++) begin : g_ring
    logic [INDEX_W-1:0] used;
    logic [  INDEX_W:0] entries;
    logic               full;
    logic [INDEX_W-1:0] spare;

    assign answered[q] = i_wr_rsp_valid && rsp_queue == QUEUE_W'(q);
    assign tail_nxt[q] = i_enable_rise[q] ? '0 : tail_r[q] + INDEX_W'(answered[q] && !i_wr_rsp.err);
    assign used = tail_nxt[q] - i_queue_cfg[q].cpl_head;
    assign entries = (INDEX_W + 1)'(1) << i_queue_cfg[q].cpl_size;
    assign full = {1'b0, used} >= entries;

    // free entries less one, which in a ring that is not full needs no subtract
    assign spare = ~used & ~(INDEX_W'({INDEX_W{1'b1}}) << i_queue_cfg[q].cpl_size);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tail_r[q] <= '0;
        full_r[q] <= 1'b0;
        free_r[q] <= '0;
        busy_r[q] <= 1'b0;
      end else begin
        tail_r[q] <= tail_nxt[q];
        full_r[q] <= full;
        // counted up to the largest quota and beyond
        if (full) free_r[q] <= '0;
        else if (spare >= INDEX_W'({COUNT_W{1'b1}})) free_r[q] <= '1;
        else free_r[q] <= COUNT_W'(spare) + COUNT_W'(1);
        if (answered[q] || dropped[q]) busy_r[q] <= 1'b0;
        else if (taken[q]) busy_r[q] <= 1'b1;
      end
    end

    assign local_go[q] = i_local_stored[q] && !busy_r[q] && (!full_r[q] || i_drop[q]) &&
        !(i_cpl_valid && i_cpl.queue == QUEUE_W'(q));

    // the scheduler picks its next record from the queues with space
    assign o_cpl_space[q] = i_rst_n && !busy_r[q] &&
        (i_drop[q] || (!full_r[q] && i_local_count[q] == '0));
  end

  assign o_cpl_tail  = tail_r;
  assign o_ring_free = free_r;

  // pick between the scheduler and the queues' own records
  wdw_fetch_rr #(
      .WIDTH(QUEUES)
  ) u_local_rr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(local_go),
      .i_advance(take_local),
      .o_valid  (local_valid),
      .o_index  (local_index)
  );

  assign local_queue = QUEUE_W'(local_index);

  // a record for a queue that is not built is taken and dropped
  assign cpl_built = {1'b0, i_cpl.queue} < (QUEUE_W + 1)'(QUEUES);
  assign cpl_index = BUILT_QUEUE_W'(i_cpl.queue);
  assign cpl_drop = !cpl_built || i_drop[cpl_index];

  // The scheduler presents a record only for a queue that showed space the cycle before, so the
  // ring had room and no own record of the queue was owed. Own records that arrive later wait
  // behind it. The ring is not checked again, because a record held here would stall every queue.
  assign sched_go = i_cpl_valid && (!cpl_built || !busy_r[cpl_index]);
  assign take_sched = i_rst_n && state_r == CPL_IDLE && sched_go && (!local_valid || !prefer_local_r);
  assign take_local = i_rst_n && state_r == CPL_IDLE && local_valid && !take_sched;
  assign o_cpl_ready = take_sched;

  always_comb begin
    taken = '0;
    if (take_sched && !cpl_drop) taken[cpl_index] = 1'b1;
    if (take_local) taken[local_index] = 1'b1;
  end

  // record sequencing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= CPL_IDLE;
      prefer_local_r <= 1'b0;
    end else begin
      case (state_r)
        CPL_IDLE: begin
          if (take_sched) begin
            prefer_local_r <= 1'b1;
            if (!cpl_drop) state_r <= CPL_ADDR;
          end else if (take_local) begin
            prefer_local_r <= 1'b0;
            state_r        <= CPL_POP;
          end
        end
        CPL_POP:    if (i_pop_grant) state_r <= CPL_RECORD;
        CPL_RECORD: state_r <= i_drop[queue_index] ? CPL_IDLE : CPL_INDEX;
        CPL_INDEX:  state_r <= CPL_ADDR;
        CPL_ADDR:   state_r <= CPL_REQ;
        CPL_REQ:    if (i_wr_req_ready) state_r <= CPL_DATA;
        CPL_DATA:   if (i_wr_ready) state_r <= CPL_IDLE;
        default:    state_r <= CPL_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_sched) begin
      queue_r  <= i_cpl.queue;
      index_r  <= i_cpl.index;
      cookie_r <= i_cpl.cookie;
      status_r <= i_cpl.status;
    end else if (take_local) begin
      queue_r <= local_queue;
    end
    if (state_r == CPL_RECORD) begin
      cookie_r       <= i_pop_record.cookie;
      status_r       <= status_e'(8'(i_pop_record.status));
      stored_index_r <= i_pop_record.index;
    end

    // the stored index keeps only low bits, the head is never that far ahead of a stored record
    if (state_r == CPL_INDEX) begin
      index_r <= i_head[queue_index] -
          INDEX_W'(LOCAL_INDEX_W'(i_head[queue_index][LOCAL_INDEX_W-1:0] - stored_index_r));
    end
    if (state_r == CPL_ADDR) begin
      addr_r <= i_queue_cfg[queue_index].cpl_base + ADDR_W'(
          {tail_r[queue_index] & ~(INDEX_W'(16'hffff) << i_queue_cfg[queue_index].cpl_size), 4'd0});
      phase_r <= !tail_r[queue_index][i_queue_cfg[queue_index].cpl_size];
    end
  end

  assign queue_index = BUILT_QUEUE_W'(queue_r);
  assign o_pop_valid = state_r == CPL_POP;
  assign o_pop_queue = queue_r;

  // a record for a queue halted by a failed completion write is dropped
  always_comb begin
    dropped = '0;
    if (take_sched && cpl_built && i_drop[cpl_index]) dropped[cpl_index] = 1'b1;
    if (state_r == CPL_RECORD && i_drop[queue_index]) dropped[queue_index] = 1'b1;
  end

  assign o_record_done = dropped | answered;
  assign o_write_fail  = rsp_fail ? answered : '0;
  assign o_irq_cpl     = (i_wr_rsp_valid && !i_wr_rsp.err) ? answered : '0;

  // completion write
  always_comb begin
    record          = '0;
    record.cookie   = cookie_r;
    record.status   = status_r;
    record.queue    = 8'(queue_r);
    record.index    = index_r;
    record.phase    = {7'd0, phase_r};

    o_wr_req.addr   = addr_r;
    o_wr_req.nbytes = DMA_LEN_W'(CPL_BYTES);
    o_wr_req.rid    = i_queue_cfg[queue_index].rid;
    o_wr_req.tag    = '{is_job: 1'b0, slot: {1'b0, queue_r[5:4]}, gen: queue_r[3:0]};

    o_wr_data.data  = record;
    o_wr_data.last  = 1'b1;
  end

  assign o_wr_req_valid = state_r == CPL_REQ;
  assign o_wr_valid     = state_r == CPL_DATA;

`ifndef SYNTHESIS
  logic [QUEUES-1:0] cpl_space_r;

  always_ff @(posedge i_clk) cpl_space_r <= o_cpl_space;

  a_sched_had_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_valid && !$past(
      i_cpl_valid && !o_cpl_ready
  ) |-> cpl_built && cpl_space_r[cpl_index])
  else $error("wdw_fetch_cpl: scheduler record for a queue that showed no space");

  a_sched_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_valid && !$past(
      i_cpl_valid && !o_cpl_ready
  ) |-> !cpl_built || !busy_r[cpl_index])
  else $error("wdw_fetch_cpl: scheduler record behind a record of its queue in flight");

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_rsp_valid |-> {1'b0, rsp_queue} < (QUEUE_W + 1)'(QUEUES) &&
      busy_r[BUILT_QUEUE_W'(rsp_queue)] && !i_wr_rsp.tag.is_job)
  else $error("wdw_fetch_cpl: completion write response without a record in flight");

  a_no_write_to_full_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == CPL_POP |-> !full_r[queue_index] || i_drop[queue_index])
  else $error("wdw_fetch_cpl: own record written into a full completion ring");

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ))
  else $error("wdw_fetch_cpl: write request changed before its handshake");

  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(
      o_wr_data
  ))
  else $error("wdw_fetch_cpl: record beat changed before its handshake");
`endif

endmodule
