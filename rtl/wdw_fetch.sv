module wdw_fetch
  import wdw_pkg::*;
  import wdw_fetch_pkg::*;
#(
    parameter bit WDW_HAS_4096 = 1'b1,
    parameter bit WDW_HAS_X25519 = 1'b1,
    // queues built, fewer only for a layout at reduced size
    parameter int unsigned QUEUES = NUM_QUEUES,
    localparam int unsigned BUILT_QUEUE_W = $clog2(QUEUES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // only the global enable matters to fetch
    /* verilator lint_off UNUSEDSIGNAL */
    input global_cfg_t i_global_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input queue_cfg_t [NUM_QUEUES-1:0] i_queue_cfg,
    // an abort reaches only jobs already taken, which the scheduler owns
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NUM_QUEUES-1:0] i_queue_abort,
    /* verilator lint_on UNUSEDSIGNAL */
    output queue_state_t [NUM_QUEUES-1:0] o_queue_state,
    output logic [NUM_QUEUES-1:0] o_irq_cpl,
    output logic [NUM_QUEUES-1:0] o_irq_err,
    input logic i_engine_ready,

    // descriptor reads
    output logic       o_rd_req_valid,
    input  logic       i_rd_req_ready,
    output dma_req_t   o_rd_req,
    input  logic       i_rd_valid,
    output logic       o_rd_ready,
    input  dma_rdata_t i_rd_data,

    // completion writes
    output logic       o_wr_req_valid,
    input  logic       i_wr_req_ready,
    output dma_req_t   o_wr_req,
    output logic       o_wr_valid,
    input  logic       i_wr_ready,
    output dma_wdata_t o_wr_data,
    input  logic       i_wr_rsp_valid,
    input  dma_wrsp_t  i_wr_rsp,

    // scheduler
    output logic       [NUM_QUEUES-1:0] o_head_valid,
    output logic                        o_head_write_valid,
    output logic       [   QUEUE_W-1:0] o_head_write_queue,
    output op_e                         o_head_write_op,
    output cls_e                        o_head_write_cls,
    output key_type_e                   o_head_write_key_type,
    input  logic       [   QUEUE_W-1:0] i_head_queue,
    output head_info_t                  o_head_info,
    output logic       [  TENANT_W-1:0] o_head_tenant,
    output logic       [     RID_W-1:0] o_head_rid,
    input  logic                        i_admit_valid,
    input  logic       [   QUEUE_W-1:0] i_admit_queue,
    output logic                        o_desc_valid,
    output desc_t                       o_desc,
    output logic       [   INDEX_W-1:0] o_desc_index,
    output logic       [NUM_QUEUES-1:0] o_cpl_space,
    input  logic                        i_cpl_valid,
    output logic                        o_cpl_ready,
    input  cpl_req_t                    i_cpl
);

  // per-queue state
  slot_e      [       QUEUES-1:0]                 slot_r;
  status_e    [       QUEUES-1:0]                 status_r;
  head_info_t [       QUEUES-1:0]                 info_r;
  logic       [       QUEUES-1:0][   INDEX_W-1:0] head_r;
  logic       [       QUEUES-1:0][   COUNT_W-1:0] outstanding_r;
  logic       [       QUEUES-1:0]                 enable_r;
  logic       [       QUEUES-1:0]                 fetch_fail_r;
  logic       [       QUEUES-1:0]                 cpl_fail_r;
  logic       [       QUEUES-1:0]                 in_range_r;
  logic       [       QUEUES-1:0]                 enable_rise;
  logic       [       QUEUES-1:0]                 eligible;
  logic       [       QUEUES-1:0]                 local_taken;
  logic       [       QUEUES-1:0][LOCAL_SLOT_W:0] local_count;
  logic       [       QUEUES-1:0][LOCAL_SLOT_W:0] stored_count;
  logic       [       QUEUES-1:0]                 fetch_error;

  // issue
  logic                                           pick_valid;
  logic       [BUILT_QUEUE_W-1:0]                 pick_index;
  logic       [      QUEUE_W-1:0]                 pick_queue;
  logic                                           pick_fire;
  logic                                           issue_r;
  logic                                           issue_cancel;
  logic       [       QUEUES-1:0]                 issue_stop;
  logic       [      QUEUE_W-1:0]                 issue_queue_r;
  logic       [BUILT_QUEUE_W-1:0]                 issue_index;
  logic                                           req_valid_r;
  dma_req_t                                       req_r;

  // return and check pipeline
  logic       [              1:0]                 beat_r;
  logic       [   DESC_BEATS-2:0][    DATA_W-1:0] beats_r;
  logic                                           beat_err_r;
  logic                                           rd_fire;
  logic       [      QUEUE_W-1:0]                 rd_queue;
  logic                                           check_valid_r;
  logic       [      QUEUE_W-1:0]                 check_queue_r;
  logic                                           check_err_r;
  desc_t                                          check_desc_r;
  status_e                                        check_status;
  head_info_t                                     check_info;
  logic                                           write_valid_r;
  logic       [      QUEUE_W-1:0]                 write_queue_r;
  logic                                           write_err_r;
  status_e                                        write_status_r;
  head_info_t                                     write_info_r;
  desc_t                                          write_desc_r;
  logic                                           write_fire;
  logic                                           write_free;
  logic                                           check_free;

  // head buffer RAM
  logic                                           scrub_r;
  logic       [      QUEUE_W-1:0]                 scrub_row_r;
  logic                                           ram_en;
  logic                                           ram_wr_en;
  logic       [      QUEUE_W-1:0]                 ram_addr;
  logic       [       DESC_W-1:0]                 ram_rd_data;
  desc_t                                          ram_desc;
  logic                                           cpl_ram_req;
  logic       [      QUEUE_W-1:0]                 cpl_ram_queue;
  logic                                           cpl_ram_grant;

  // admission
  logic                                           admit_r;
  logic       [      INDEX_W-1:0]                 admit_index_r;
  logic                                           desc_valid_r;
  desc_t                                          desc_r;
  logic       [      INDEX_W-1:0]                 desc_index_r;
  logic                                           head_built;
  logic       [BUILT_QUEUE_W-1:0]                 head_index;

  // completion writer
  logic       [       QUEUES-1:0][   INDEX_W-1:0] cpl_tail;
  logic       [       QUEUES-1:0][   COUNT_W-1:0] ring_free;
  logic       [       QUEUES-1:0]                 local_moved;
  logic       [       QUEUES-1:0]                 local_stored;
  logic                                           pop_valid;
  logic       [      QUEUE_W-1:0]                 pop_queue;
  logic                                           pop_grant;
  local_rec_t                                     pop_record;
  logic       [       QUEUES-1:0]                 record_done;
  logic       [       QUEUES-1:0]                 write_fail;

  // per-queue control
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    logic                  halted;
    logic                  stop_fetch;
    logic                  drop_head;
    logic                  quota_ok;
    logic                  take_ok;
    logic                  picked;
    logic                  returned;
    logic                  admitted;
    logic                  cancelled;
    logic                  take;
    slot_e                 slot_nxt;
    status_e               status_nxt;
    logic    [INDEX_W-1:0] head_nxt;
    logic    [INDEX_W-1:0] pending;
    logic    [INDEX_W-1:0] pending_after_take;
    logic    [  INDEX_W:0] entries;
    logic                  range_now;
    logic                  range_after_take;
    logic                  range_nxt;

    assign enable_rise[q] = i_queue_cfg[q].enable && !enable_r[q];
    assign halted         = fetch_fail_r[q] || cpl_fail_r[q];
    assign stop_fetch     = !i_queue_cfg[q].enable || halted;
    assign drop_head      = !i_queue_cfg[q].enable || halted || !in_range_r[q];
    assign quota_ok       = outstanding_r[q] < i_queue_cfg[q].quota;
    // every taken descriptor has an entry of the completion ring kept for its record
    assign take_ok        = quota_ok && outstanding_r[q] < ring_free[q];
    assign picked         = pick_fire && pick_queue == QUEUE_W'(q);
    assign returned       = write_fire && write_queue_r == QUEUE_W'(q);
    assign admitted       = i_admit_valid && i_admit_queue == QUEUE_W'(q);
    assign cancelled      = issue_cancel && issue_queue_r == QUEUE_W'(q);
    assign issue_stop[q]  = stop_fetch || write_fail[q];

    // head buffer
    always_comb begin
      slot_nxt       = slot_r[q];
      status_nxt     = status_r[q];
      take           = 1'b0;
      fetch_error[q] = 1'b0;
      case (slot_r[q])
        SLOT_EMPTY:   if (picked) slot_nxt = SLOT_FETCH;
        SLOT_FETCH: begin
          if (cancelled) begin
            slot_nxt = SLOT_EMPTY;
          end else if (returned) begin
            if (stop_fetch) begin
              slot_nxt = SLOT_EMPTY;
            end else if (write_err_r) begin
              slot_nxt       = SLOT_EMPTY;
              fetch_error[q] = 1'b1;
            end else begin
              slot_nxt   = (write_status_r == ST_OK) ? SLOT_READY : SLOT_FAILED;
              status_nxt = write_status_r;
            end
          end else if (stop_fetch) begin
            slot_nxt = SLOT_DISCARD;
          end
        end
        SLOT_DISCARD: if (returned || cancelled) slot_nxt = SLOT_EMPTY;
        SLOT_READY: begin
          if (admitted) begin
            slot_nxt = SLOT_EMPTY;
            take     = 1'b1;
          end else if (drop_head) begin
            slot_nxt = SLOT_EMPTY;
          end else if (!i_engine_ready && take_ok) begin
            slot_nxt   = SLOT_CPL;
            status_nxt = ST_NOT_READY;
            take       = 1'b1;
          end
        end
        SLOT_FAILED: begin
          if (drop_head) begin
            slot_nxt = SLOT_EMPTY;
          end else if (take_ok) begin
            slot_nxt = SLOT_CPL;
            take     = 1'b1;
          end
        end
        SLOT_CPL:     if (local_moved[q]) slot_nxt = SLOT_EMPTY;
        default:      slot_nxt = SLOT_EMPTY;
      endcase
    end

    assign head_nxt = enable_rise[q] ? '0 : head_r[q] + INDEX_W'(take);

    // descriptors waiting in the ring against the head of the next cycle, with the take
    // selecting between two precomputed differences to keep it off the subtract path
    assign pending = i_queue_cfg[q].tail - head_r[q];
    assign pending_after_take = pending - INDEX_W'(1);
    assign entries = (INDEX_W + 1)'(1) << i_queue_cfg[q].ring_size;
    assign range_now = pending != '0 && {1'b0, pending} <= entries;
    assign range_after_take = pending_after_take != '0 && {1'b0, pending_after_take} <= entries;

    always_comb begin
      if (enable_rise[q]) range_nxt = 1'b0;
      else if (take) range_nxt = range_after_take;
      else range_nxt = range_now;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_r[q]        <= SLOT_EMPTY;
        status_r[q]      <= ST_OK;
        head_r[q]        <= '0;
        outstanding_r[q] <= '0;
        enable_r[q]      <= 1'b0;
        fetch_fail_r[q]  <= 1'b0;
        cpl_fail_r[q]    <= 1'b0;
        in_range_r[q]    <= 1'b0;
      end else begin
        slot_r[q]        <= slot_nxt;
        status_r[q]      <= status_nxt;
        head_r[q]        <= head_nxt;
        outstanding_r[q] <= outstanding_r[q] + COUNT_W'(take) - COUNT_W'(record_done[q]);
        enable_r[q]      <= i_queue_cfg[q].enable;
        fetch_fail_r[q]  <= (fetch_fail_r[q] && !enable_rise[q]) || fetch_error[q];
        // wdw_csr sees the rise through the queue state and pulses the queue's abort once, which
        // stops its admitted jobs in the scheduler
        cpl_fail_r[q]    <= (cpl_fail_r[q] && !enable_rise[q]) || write_fail[q];
        in_range_r[q]    <= range_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) info_r[q] <= '0;
      else if (returned) info_r[q] <= write_info_r;
    end

    assign eligible[q] = i_global_cfg.enable && i_queue_cfg[q].enable && enable_r[q] && !halted &&
        !scrub_r && slot_r[q] == SLOT_EMPTY && in_range_r[q];
    assign local_taken[q] = slot_r[q] == SLOT_CPL;
    assign local_count[q] = stored_count[q] + (LOCAL_SLOT_W + 1)'(local_taken[q]);
    assign o_head_valid[q] = slot_r[q] == SLOT_READY && i_engine_ready && take_ok && !drop_head;

    assign o_queue_state[q] = '{
            head: head_r[q],
            cpl_tail: cpl_tail[q],
            cpl_write_fail: cpl_fail_r[q],
            fetch_fail: fetch_fail_r[q],
            busy: slot_r[q] != SLOT_EMPTY || outstanding_r[q] != '0
        };
    assign o_irq_err[q] = fetch_error[q] || write_fail[q];

`ifndef SYNTHESIS
    a_outstanding_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r[q] <= MAX_QUOTA)
    else $error("wdw_fetch: outstanding count of a queue above the largest quota");

    a_taken_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_r[q] == SLOT_CPL |-> outstanding_r[q] != '0)
    else $error("wdw_fetch: record owed for a queue with no outstanding job");

    a_record_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) record_done[q] |-> outstanding_r[q] != '0)
    else $error("wdw_fetch: completion for a queue with no outstanding job");
`endif
  end

  // descriptor read issue
  wdw_fetch_rr #(
      .WIDTH(QUEUES)
  ) u_fetch_rr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(eligible),
      .i_advance(pick_fire),
      .o_valid  (pick_valid),
      .o_index  (pick_index)
  );

  assign pick_queue = QUEUE_W'(pick_index);
  assign pick_fire = pick_valid && !issue_r && !req_valid_r;
  assign issue_index = BUILT_QUEUE_W'(issue_queue_r);

  // a queue that stopped since its pick sends no read, and its head buffer is freed again
  assign issue_cancel = issue_r && issue_stop[issue_index];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r     <= 1'b0;
      req_valid_r <= 1'b0;
    end else begin
      issue_r <= pick_fire;
      if (issue_r && !issue_cancel) req_valid_r <= 1'b1;
      else if (i_rd_req_ready) req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_fire) issue_queue_r <= pick_queue;
    if (issue_r) begin
      req_r.addr <= i_queue_cfg[issue_index].ring_base + ADDR_W'(
          {head_r[issue_index] & ~(INDEX_W'(16'hffff) << i_queue_cfg[issue_index].ring_size),
           6'd0});
      req_r.nbytes <= DMA_LEN_W'(DESC_BYTES);
      req_r.rid <= i_queue_cfg[issue_index].rid;
      req_r.tag <= '{is_job: 1'b0, slot: {1'b0, issue_queue_r[5:4]}, gen: issue_queue_r[3:0]};
    end
  end

  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req       = req_r;

  // descriptor beats
  assign o_rd_ready     = i_rst_n && (beat_r != 2'(DESC_BEATS - 1) || check_free);
  assign rd_fire        = i_rd_valid && o_rd_ready;
  assign rd_queue       = {i_rd_data.tag.slot[1:0], i_rd_data.tag.gen};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r     <= '0;
      beat_err_r <= 1'b0;
    end else if (rd_fire) begin
      beat_r     <= beat_r + 2'd1;
      beat_err_r <= !i_rd_data.last && (beat_err_r || i_rd_data.err);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_fire && !i_rd_data.last) beats_r[beat_r] <= i_rd_data.data;
  end

  // check stage
  assign write_fire = write_valid_r && !i_admit_valid;
  assign write_free = !write_valid_r || write_fire;
  assign check_free = !check_valid_r || write_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
      write_valid_r <= 1'b0;
    end else begin
      if (rd_fire && i_rd_data.last) check_valid_r <= 1'b1;
      else if (write_free) check_valid_r <= 1'b0;
      if (check_valid_r && write_free) write_valid_r <= 1'b1;
      else if (write_fire) write_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_fire && i_rd_data.last) begin
      check_desc_r  <= desc_t'({i_rd_data.data, beats_r});
      check_queue_r <= rd_queue;
      check_err_r   <= beat_err_r || i_rd_data.err;
    end
    if (check_valid_r && write_free) begin
      write_desc_r   <= check_desc_r;
      write_queue_r  <= check_queue_r;
      write_err_r    <= check_err_r;
      write_status_r <= check_status;
      write_info_r   <= check_info;
    end
  end

  wdw_fetch_check #(
      .WDW_HAS_4096  (WDW_HAS_4096),
      .WDW_HAS_X25519(WDW_HAS_X25519)
  ) u_check (
      .i_desc  (check_desc_r),
      .o_status(check_status),
      .o_info  (check_info)
  );

  // descriptors of the last tenant must not survive a reset in the head buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_r     <= 1'b1;
      scrub_row_r <= '0;
    end else if (scrub_r) begin
      scrub_row_r <= scrub_row_r + QUEUE_W'(1);
      if (scrub_row_r == QUEUE_W'(QUEUES - 1)) scrub_r <= 1'b0;
    end
  end

  // head buffer, admission reads first, then descriptor writes, then cookie reads
  assign cpl_ram_grant = cpl_ram_req && !i_admit_valid && !write_valid_r;
  assign ram_en = scrub_r || i_admit_valid || write_fire || cpl_ram_grant;
  assign ram_wr_en = scrub_r || write_fire;
  assign ram_addr      = scrub_r ? scrub_row_r : i_admit_valid ? i_admit_queue :
      write_fire ? write_queue_r : cpl_ram_queue;

  // The buffer keeps the depth of its macro when fewer queues are built. Only the rows of built
  // queues are addressed, and only those are scrubbed.
  wdw_ram_sp #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(DESC_W)
  ) u_head_ram (
      .i_clk    (i_clk),
      .i_en     (ram_en),
      .i_wr_en  (ram_wr_en),
      .i_addr   (ram_addr),
      .i_wr_data(scrub_r ? '0 : write_desc_r),
      .o_rd_data(ram_rd_data)
  );

  assign ram_desc = desc_t'(ram_rd_data);

  // admission
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_r      <= 1'b0;
      desc_valid_r <= 1'b0;
    end else begin
      admit_r      <= i_admit_valid;
      desc_valid_r <= admit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_admit_valid) admit_index_r <= head_r[BUILT_QUEUE_W'(i_admit_queue)];
    if (admit_r) begin
      desc_r       <= ram_desc;
      desc_index_r <= admit_index_r;
    end
  end

  // The scheduler keeps the shape of every head from the write of its summary, and reads the
  // summary and the queue's tenant and requester ID by queue.
  assign o_head_write_valid    = write_fire;
  assign o_head_write_queue    = write_queue_r;
  assign o_head_write_op       = write_info_r.op;
  assign o_head_write_cls      = write_info_r.cls;
  assign o_head_write_key_type = write_info_r.key_type;
  assign head_built            = {1'b0, i_head_queue} < (QUEUE_W + 1)'(QUEUES);
  assign head_index            = BUILT_QUEUE_W'(i_head_queue);
  assign o_head_info           = head_built ? info_r[head_index] : '0;
  assign o_head_tenant         = head_built ? i_queue_cfg[head_index].tenant : '0;
  assign o_head_rid            = head_built ? i_queue_cfg[head_index].rid : '0;

  assign o_desc_valid          = desc_valid_r;
  assign o_desc                = desc_r;
  assign o_desc_index          = desc_index_r;

  // records of descriptors that fetch completes itself
  wdw_fetch_records #(
      .QUEUES(QUEUES)
  ) u_records (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_taken     (local_taken),
      .i_status    (status_r),
      .i_head      (head_r),
      .o_moved     (local_moved),
      .o_ram_req   (cpl_ram_req),
      .o_ram_queue (cpl_ram_queue),
      .i_ram_grant (cpl_ram_grant),
      .i_ram_cookie(ram_desc.cookie),
      .o_stored    (local_stored),
      .o_count     (stored_count),
      .i_pop_valid (pop_valid),
      .i_pop_queue (pop_queue),
      .o_pop_grant (pop_grant),
      .o_pop_record(pop_record)
  );

  // completion records
  wdw_fetch_cpl #(
      .QUEUES(QUEUES)
  ) u_cpl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_queue_cfg   (i_queue_cfg[QUEUES-1:0]),
      .i_enable_rise (enable_rise),
      .i_drop        (cpl_fail_r),
      .i_local_count (local_count),
      .i_local_stored(local_stored),
      .i_head        (head_r),
      .o_pop_valid   (pop_valid),
      .o_pop_queue   (pop_queue),
      .i_pop_grant   (pop_grant),
      .i_pop_record  (pop_record),
      .o_cpl_space   (o_cpl_space[QUEUES-1:0]),
      .i_cpl_valid   (i_cpl_valid),
      .o_cpl_ready   (o_cpl_ready),
      .i_cpl         (i_cpl),
      .o_wr_req_valid(o_wr_req_valid),
      .i_wr_req_ready(i_wr_req_ready),
      .o_wr_req      (o_wr_req),
      .o_wr_valid    (o_wr_valid),
      .i_wr_ready    (i_wr_ready),
      .o_wr_data     (o_wr_data),
      .i_wr_rsp_valid(i_wr_rsp_valid),
      .i_wr_rsp      (i_wr_rsp),
      .o_cpl_tail    (cpl_tail),
      .o_ring_free   (ring_free),
      .o_record_done (record_done),
      .o_write_fail  (write_fail),
      .o_irq_cpl     (o_irq_cpl[QUEUES-1:0])
  );

  // queues that are not built never have a head, a completion or an interrupt
  for (genvar q = QUEUES; q < NUM_QUEUES; q++) begin : g_absent
    assign o_queue_state[q] = '0;
    assign o_head_valid[q]  = 1'b0;
    assign o_cpl_space[q]   = 1'b0;
    assign o_irq_cpl[q]     = 1'b0;
    assign o_irq_err[q]     = 1'b0;
  end

  if (QUEUES < 2 || QUEUES > NUM_QUEUES || (QUEUES & (QUEUES - 1)) != 0) begin : g_bad_queues
    $error("wdw_fetch: QUEUES must be a power of two from 2 to %0d", NUM_QUEUES);
  end

`ifndef SYNTHESIS
  a_scrub_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scrub_r |-> !i_admit_valid && !write_valid_r && !cpl_ram_req)
  else $error("wdw_fetch: head buffer used during its scrub");

  a_desc_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_valid == $past(i_admit_valid, 2))
  else $error("wdw_fetch: descriptor not handed over two cycles after its admission");

  a_admit_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_admit_valid |-> o_head_valid[i_admit_queue])
  else $error("wdw_fetch: admission of a queue without a valid head");

  a_beats_per_descriptor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_fire |-> i_rd_data.last == (beat_r == 2'(DESC_BEATS - 1)))
  else $error("wdw_fetch: descriptor read not four beats long");

  a_beat_is_descriptor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_fire |-> !i_rd_data.tag.is_job && {1'b0, rd_queue} < (QUEUE_W + 1)'(QUEUES) &&
      slot_r[BUILT_QUEUE_W'(rd_queue)] inside {SLOT_FETCH, SLOT_DISCARD})
  else $error("wdw_fetch: read beat for a queue without a fetch in flight");

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ))
  else $error("wdw_fetch: read request changed before its handshake");

`endif

endmodule
