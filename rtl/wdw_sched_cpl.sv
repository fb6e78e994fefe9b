module wdw_sched_cpl
  import wdw_pkg::*;
#(
    parameter int unsigned DEPTH   = wdw_sched_pkg::CPL_DEPTH,
    parameter int unsigned RESERVE = wdw_sched_pkg::CPL_RESERVE
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_push,
    input  cpl_req_t i_push_data,
    output logic     o_space,
    output logic     o_open,

    input  logic     [NUM_QUEUES-1:0] i_queue_space,
    output logic                      o_valid,
    input  logic                      i_ready,
    output cpl_req_t                  o_data
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  // entries are kept oldest first and close up behind the one that leaves
  cpl_req_t [DEPTH-1:0] entry_r;
  logic     [  PTR_W:0] count_r;
  logic     [DEPTH-1:0] ready_entry;
  logic                 pick_valid;
  logic     [PTR_W-1:0] pick_index;
  logic     [DEPTH-1:0] older_than_pick;
  logic                 pop;
  logic     [  PTR_W:0] count_after_pop;
  logic                 out_valid_r;
  cpl_req_t             out_r;

  assign o_space = count_r < (PTR_W + 1)'(DEPTH);
  assign o_open  = count_r < (PTR_W + 1)'(DEPTH - RESERVE);

  // The oldest record whose queue has space is chosen a cycle ahead, and it leaves only if its
  // queue still shows space. Records are appended behind it and no pop moves it in between, so
  // the index stays valid, and a queue that gains space meanwhile waits one cycle.
  logic               next_valid_r;
  logic [  PTR_W-1:0] next_index_r;
  logic [QUEUE_W-1:0] next_queue_r;
  logic [  DEPTH-1:0] next_older_r;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      ready_entry[i] = (PTR_W + 1)'(i) < count_r && i_queue_space[entry_r[i].queue];
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick_index = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (ready_entry[i]) begin
        pick_valid = 1'b1;
        pick_index = PTR_W'(i);
      end
    end
  end

  // the queue is read through a decoded index, because an entry read addressed by entry
  // contents forms a false loop in the formal flow
  logic [QUEUE_W-1:0] pick_queue;

  always_comb begin
    pick_queue = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (pick_index == PTR_W'(i)) pick_queue |= entry_r[i].queue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      next_index_r <= '0;
      next_queue_r <= '0;
      next_older_r <= '0;
    end else begin
      next_valid_r <= pick_valid && !pop;
      next_index_r <= pick_index;
      next_queue_r <= pick_queue;
      next_older_r <= (DEPTH'(1) << pick_index) - DEPTH'(1);
    end
  end

  // the request register is filled only while empty, so the queue of a record just taken has
  // already dropped its space when the choice is confirmed
  assign pop             = !out_valid_r && next_valid_r && i_queue_space[next_queue_r];
  assign older_than_pick = next_older_r;
  assign count_after_pop = count_r - (PTR_W + 1)'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r     <= '0;
      out_valid_r <= 1'b0;
    end else begin
      count_r <= count_after_pop + (PTR_W + 1)'(i_push);
      if (pop) out_valid_r <= 1'b1;
      else if (i_ready) out_valid_r <= 1'b0;
    end
  end

  // entries are written before they become visible, so they need no reset
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    cpl_req_t behind;

    if (i == DEPTH - 1) begin : g_last
      assign behind = entry_r[i];
    end else begin : g_inner
      assign behind = entry_r[i+1];
    end

    always_ff @(posedge i_clk) begin
      if (i_push && (PTR_W + 1)'(i) == count_after_pop) entry_r[i] <= i_push_data;
      else if (pop && !older_than_pick[i]) entry_r[i] <= behind;
    end
  end

  cpl_req_t next_entry;

  always_comb begin
    next_entry = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (next_index_r == PTR_W'(i)) next_entry |= entry_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) out_r <= next_entry;
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_space)
  else $error("wdw_sched_cpl: completion buffer overflow");

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("wdw_sched_cpl: completion request changed before it was taken");

  logic [NUM_QUEUES-1:0] queue_space_r;

  always_ff @(posedge i_clk) queue_space_r <= i_queue_space;

  a_request_had_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !$past(
      o_valid
  ) |-> queue_space_r[o_data.queue])
  else $error("wdw_sched_cpl: completion presented for a queue without space");

  // a record passes no older record of its own queue
  for (genvar i = 0; i < DEPTH; i++) begin : g_order
    a_queue_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pop && older_than_pick[i] |-> entry_r[i].queue != next_entry.queue)
    else $error("wdw_sched_cpl: completion overtook an older one of its queue");
  end
`endif

endmodule
