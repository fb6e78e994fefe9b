module wdw_csr_stats
  import wdw_pkg::*;
  import wdw_csr_pkg::*;
#(
    parameter int unsigned QUEUES = NUM_QUEUES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_scrubbing,

    input stat_events_t i_events,
    input logic         i_spill_valid,
    input spill_event_t i_spill_event,

    // reads of the statistics window
    input  logic        i_read_valid,
    input  logic [11:2] i_read_word,
    output logic        o_read_done,
    output logic [31:0] o_read_data
);

  typedef enum logic [2:0] {
    SR_NONE,
    SR_CTRL,
    SR_HIGH,
    SR_ENGINE,
    SR_QUEUE
  } stat_read_e;

  typedef enum logic [1:0] {
    SC_LANES,
    SC_JOBS,
    SC_SPILLS,
    SC_FAILS
  } stat_counter_e;

  logic                                    count_en;
  logic [NUM_ENGINE_STATS-1:0][STAT_W-1:0] engine_r;
  logic [NUM_ENGINE_STATS-1:0][       2:0] engine_add;
  logic [                15:0]             snapshot_r;
  logic                                    lanes_clearing;
  logic                                    jobs_clearing;
  logic                                    spills_clearing;
  logic                                    fails_clearing;
  logic                                    clearing;

  // The counter RAMs keep the depth of every queue, because these are the shapes that have
  // macros. Events of a queue that is not built are dropped, so its counters read as 0.
  function automatic logic built(logic [QUEUE_W-1:0] queue);
    return int'(queue) < QUEUES;
  endfunction

  assign clearing = lanes_clearing || jobs_clearing || spills_clearing || fails_clearing;
  assign count_en = !i_scrubbing && !clearing;

  // segment, swap and transfer-error counters
  always_comb begin
    for (int s = 0; s < NUM_SEGS; s++) engine_add[STAT_SEG_BUSY+s] = 3'(i_events.seg_busy[s]);
    engine_add[STAT_SWAPS]      = 3'($countones(i_events.swapped));
    engine_add[STAT_DMA_ERRORS] = 3'(i_events.dma_errors);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      engine_r <= '0;
    end else if (count_en) begin
      for (int c = 0; c < NUM_ENGINE_STATS; c++)
      engine_r[c] <= engine_r[c] + STAT_W'(engine_add[c]);
    end
  end

  // per-queue counters
  logic          [      3:0]             counter_read;
  logic          [      3:0]             counter_ready;
  logic          [      3:0]             counter_valid;
  logic          [      3:0][STAT_W-1:0] counter_value;
  logic                                  spill_kept;
  logic                                  spill_add;
  logic                                  fail_add;
  logic                                  pend_r;
  stat_counter_e                         pend_counter_r;
  logic          [QUEUE_W:0]             pend_addr_r;
  logic                                  wait_r;

  for (genvar c = 0; c < 4; c++) begin : g_read
    assign counter_read[c] = pend_r && pend_counter_r == stat_counter_e'(c);
  end

  wdw_csr_count #(
      .DEPTH(NUM_QUEUES)
  ) u_lanes (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .o_clearing   (lanes_clearing),
      .i_add_valid  (i_events.charge_valid && count_en && built(i_events.charge_queue)),
      .i_add_addr   (i_events.charge_queue),
      .i_add_amount (i_events.charge_amount),
      .i_read_valid (counter_read[SC_LANES]),
      .i_read_addr  (pend_addr_r[QUEUE_W:1]),
      .o_read_ready (counter_ready[SC_LANES]),
      .o_value_valid(counter_valid[SC_LANES]),
      .o_value      (counter_value[SC_LANES])
  );

  wdw_csr_count #(
      .DEPTH(2 * NUM_QUEUES)
  ) u_jobs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .o_clearing   (jobs_clearing),
      .i_add_valid  (i_events.record_valid && count_en && built(i_events.record_queue)),
      .i_add_addr   ({i_events.record_queue, !i_events.record_ok}),
      .i_add_amount (STAT_AMOUNT_W'(1)),
      .i_read_valid (counter_read[SC_JOBS]),
      .i_read_addr  (pend_addr_r),
      .o_read_ready (counter_ready[SC_JOBS]),
      .o_value_valid(counter_valid[SC_JOBS]),
      .o_value      (counter_value[SC_JOBS])
  );

  // spills and restores share one RAM, the restore failures have their own
  assign spill_kept = i_spill_valid && count_en && built(i_spill_event.queue);
  assign spill_add = spill_kept &&
      (i_spill_event.kind == SPE_SPILL || i_spill_event.kind == SPE_RESTORE);
  assign fail_add = spill_kept && i_spill_event.kind == SPE_RESTORE_FAIL;

  wdw_csr_count #(
      .DEPTH(2 * NUM_QUEUES)
  ) u_spills (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .o_clearing   (spills_clearing),
      .i_add_valid  (spill_add),
      .i_add_addr   ({i_spill_event.queue, i_spill_event.kind == SPE_RESTORE}),
      .i_add_amount (STAT_AMOUNT_W'(1)),
      .i_read_valid (counter_read[SC_SPILLS]),
      .i_read_addr  (pend_addr_r),
      .o_read_ready (counter_ready[SC_SPILLS]),
      .o_value_valid(counter_valid[SC_SPILLS]),
      .o_value      (counter_value[SC_SPILLS])
  );

  wdw_csr_count #(
      .DEPTH(NUM_QUEUES)
  ) u_fails (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .o_clearing   (fails_clearing),
      .i_add_valid  (fail_add),
      .i_add_addr   (i_spill_event.queue),
      .i_add_amount (STAT_AMOUNT_W'(1)),
      .i_read_valid (counter_read[SC_FAILS]),
      .i_read_addr  (pend_addr_r[QUEUE_W:1]),
      .o_read_ready (counter_ready[SC_FAILS]),
      .o_value_valid(counter_valid[SC_FAILS]),
      .o_value      (counter_value[SC_FAILS])
  );

  // read decode
  stat_read_e                  read_kind;
  stat_counter_e               read_counter;
  logic          [        2:0] engine_index;
  logic                        spill_page;
  logic          [QUEUE_W-1:0] read_queue;
  logic          [        1:0] queue_field;
  logic                        read_half;
  logic          [ STAT_W-1:0] answer;

  assign engine_index = i_read_word[5:3];
  assign spill_page   = i_read_word[11:10] == 2'b11;
  assign read_queue   = spill_page ? i_read_word[9:4] : {i_read_word[11], i_read_word[9:5]};
  assign queue_field  = i_read_word[4:3];
  assign read_half    = spill_page ? i_read_word[3] : queue_field[1];

  always_comb begin
    read_kind = SR_NONE;
    if ({i_read_word, 2'b00} == REG_STATS_CTRL) begin
      read_kind = SR_CTRL;
    end else if (i_read_word[11:6] == REG_STATS_ENGINE[11:6]
                 && engine_index < 3'(NUM_ENGINE_STATS)) begin
      read_kind = i_read_word[2] ? SR_HIGH : SR_ENGINE;
    end else if (i_read_word[11:10] != 2'b00) begin
      read_kind = i_read_word[2] ? SR_HIGH : SR_QUEUE;
    end
  end

  always_comb begin
    if (spill_page) read_counter = SC_SPILLS;
    else if (queue_field == 2'd0) read_counter = SC_LANES;
    else if (queue_field == 2'd3) read_counter = SC_FAILS;
    else read_counter = SC_JOBS;
  end

  assign answer = counter_value[pend_counter_r];

  // read answers, a queue counter through its RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r      <= 1'b0;
      wait_r      <= 1'b0;
      o_read_done <= 1'b0;
      snapshot_r  <= '0;
    end else begin
      o_read_done <= 1'b0;
      if (i_clear) snapshot_r <= '0;
      if (i_read_valid) begin
        case (read_kind)
          SR_CTRL, SR_HIGH, SR_NONE: o_read_done <= 1'b1;
          SR_ENGINE: begin
            o_read_done <= 1'b1;
            snapshot_r  <= engine_r[engine_index][STAT_W-1:32];
          end
          default: begin
            if (clearing) begin
              o_read_done <= 1'b1;
              snapshot_r  <= '0;
            end else begin
              pend_r <= 1'b1;
            end
          end
        endcase
      end
      if (|(counter_read & counter_ready)) begin
        pend_r <= 1'b0;
        wait_r <= 1'b1;
      end
      if (wait_r && |counter_valid) begin
        wait_r      <= 1'b0;
        o_read_done <= 1'b1;
        snapshot_r  <= answer[STAT_W-1:32];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_valid) begin
      pend_counter_r <= read_counter;
      pend_addr_r    <= {read_queue, read_half};
      case (read_kind)
        SR_CTRL:   o_read_data <= {30'd0, clearing, 1'b0};
        SR_HIGH:   o_read_data <= {16'd0, snapshot_r};
        SR_ENGINE: o_read_data <= engine_r[engine_index][31:0];
        default:   o_read_data <= '0;
      endcase
    end
    if (wait_r && |counter_valid) o_read_data <= answer[31:0];
  end

`ifndef SYNTHESIS
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_valid |-> !pend_r && !wait_r)
  else $error("wdw_csr_stats: read while another is open");

  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    counter_valid != '0 |-> wait_r && counter_valid[pend_counter_r])
  else $error("wdw_csr_stats: counter value without a read");

  a_spill_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_spill_valid |-> i_spill_event.kind inside {SPE_SPILL, SPE_RESTORE, SPE_RESTORE_FAIL})
  else $error("wdw_csr_stats: spill event of no known kind");
`endif

endmodule
