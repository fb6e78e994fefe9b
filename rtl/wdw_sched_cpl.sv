module wdw_sched_cpl
  import wdw_pkg::*;
#(
    parameter int unsigned DEPTH = wdw_sched_pkg::CPL_DEPTH,
    parameter int unsigned RESERVE = wdw_sched_pkg::CPL_RESERVE,
    parameter int unsigned QUEUES = NUM_QUEUES,
    localparam int unsigned QUEUE_BITS = $clog2(QUEUES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_push,
    // a record decided in the cycle before and pushed in this one
    input  logic     i_pending,
    input  cpl_req_t i_push_data,
    output logic     o_space,
    output logic     o_open,

    input  logic     [QUEUES-1:0] i_queue_space,
    output logic                  o_valid,
    input  logic                  i_ready,
    output cpl_req_t              o_data
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned STORE_DEPTH = 64;
  localparam int unsigned STORE_W = $clog2(STORE_DEPTH);
  localparam int unsigned PAYLOAD_W = $bits(cpl_req_t) - QUEUE_W;

  // The order of the records is kept oldest first and closes up behind the one that leaves.
  // Only the queue and a store index move, and the rest of a record stays in a register file.
  typedef struct packed {
    logic [QUEUE_BITS-1:0] queue_id;
    logic [STORE_W-1:0] store;
  } order_t;

  order_t   [     DEPTH-1:0] entry_r;
  logic     [       PTR_W:0] count_r;
  logic     [     DEPTH-1:0] ready_entry;
  logic                      pick_valid;
  logic     [     PTR_W-1:0] pick_index;
  logic     [     DEPTH-1:0] older_than_pick;
  logic                      pop;
  logic     [       PTR_W:0] count_after_pop;
  logic                      out_valid_r;
  logic     [QUEUE_BITS-1:0] out_queue_r;

  logic     [       PTR_W:0] count_held;

  // A push is staged in flops and lands in the store and the order a cycle later, so no input
  // port reaches the store's write port. The staged record counts as held.
  logic                      push_r;
  cpl_req_t                  push_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) push_r <= 1'b0;
    else push_r <= i_push;
  end

  always_ff @(posedge i_clk) begin
    push_data_r <= i_push_data;
  end

  assign count_held = count_r + (PTR_W + 1)'(i_pending) + (PTR_W + 1)'(push_r);
  assign o_space    = count_held < (PTR_W + 1)'(DEPTH);
  assign o_open     = count_held < (PTR_W + 1)'(DEPTH - RESERVE);

  // The oldest record whose queue has space is chosen a cycle ahead, and it leaves only if its
  // queue still shows space. Records are appended behind it and no pop moves it in between, so
  // the index stays valid, and a queue that gains space meanwhile waits one cycle.
  logic                  next_valid_r;
  logic [QUEUE_BITS-1:0] next_queue;
  // the store is wider than a record
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      2*64-1:0] store_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      2*64-1:0] store_wr_data;
  logic [   STORE_W-1:0] next_store_r;
  logic [     DEPTH-1:0] next_older_r;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      ready_entry[i] = (PTR_W + 1)'(i) < count_r && i_queue_space[entry_r[i].queue_id];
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

  // The store index is read through a decoded index, because an entry read addressed by entry
  // contents forms a false loop in the formal flow. The queue of the choice comes from the store
  // with the rest of its record.
  logic [STORE_W-1:0] pick_store;

  always_comb begin
    pick_store = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (pick_index == PTR_W'(i)) pick_store |= entry_r[i].store;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      next_store_r <= '0;
      next_older_r <= '0;
    end else begin
      next_valid_r <= pick_valid && !pop;
      next_store_r <= pick_store;
      next_older_r <= (DEPTH'(1) << pick_index) - DEPTH'(1);
    end
  end

  // the request register is filled only while empty, so the queue of a record just taken has
  // already dropped its space when the choice is confirmed
  assign pop             = !out_valid_r && next_valid_r && i_queue_space[next_queue];
  assign older_than_pick = next_older_r;
  assign count_after_pop = count_r - (PTR_W + 1)'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r     <= '0;
      out_valid_r <= 1'b0;
    end else begin
      count_r <= count_after_pop + (PTR_W + 1)'(push_r);
      if (pop) out_valid_r <= 1'b1;
      else if (i_ready) out_valid_r <= 1'b0;
    end
  end

  // free places in the store
  logic [STORE_DEPTH-1:0] stored_r;
  logic [    STORE_W-1:0] free_index;

  always_comb begin
    free_index = '0;
    for (int i = STORE_DEPTH - 1; i >= 0; i--) begin
      if (!stored_r[i] && i < DEPTH) free_index = STORE_W'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_r <= '0;
    end else begin
      if (pop) stored_r[next_store_r] <= 1'b0;
      if (push_r) stored_r[free_index] <= 1'b1;
    end
  end

  assign store_wr_data = (2 * 64)'(push_data_r);
  assign next_queue    = QUEUE_BITS'(store_rd_data[PAYLOAD_W+:QUEUE_W]);

  for (genvar half = 0; half < 2; half++) begin : g_store
    wdw_ram_1r1w #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(64)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (push_r),
        .i_wr_addr(free_index),
        .i_wr_data(store_wr_data[half*64+:64]),
        .i_rd_en  (pick_valid),
        .i_rd_addr(pick_store),
        .o_rd_data(store_rd_data[half*64+:64])
    );
  end

  // entries are written before they become visible, so they need no reset
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    order_t behind;

    if (i == DEPTH - 1) begin : g_last
      assign behind = entry_r[i];
    end else begin : g_inner
      assign behind = entry_r[i+1];
    end

    always_ff @(posedge i_clk) begin
      if (push_r && (PTR_W + 1)'(i) == count_after_pop)
        entry_r[i] <= '{QUEUE_BITS'(push_data_r.queue), free_index};
      else if (pop && !older_than_pick[i]) entry_r[i] <= behind;
    end
  end

  // the store answers the choice of the cycle before, which is the one a pop confirms
  always_ff @(posedge i_clk) begin
    if (pop) out_queue_r <= next_queue;
  end

  logic [PAYLOAD_W-1:0] out_payload_r;

  always_ff @(posedge i_clk) begin
    if (pop) out_payload_r <= store_rd_data[PAYLOAD_W-1:0];
  end

  assign o_valid = out_valid_r;
  assign o_data  = {QUEUE_W'(out_queue_r), out_payload_r};

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_r |-> count_r < (PTR_W + 1)'(DEPTH))
  else $error("wdw_sched_cpl: completion buffer overflow");

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("wdw_sched_cpl: completion request changed before it was taken");

  logic [QUEUES-1:0] queue_space_r;

  always_ff @(posedge i_clk) queue_space_r <= i_queue_space;

  a_request_had_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !$past(
      o_valid
  ) |-> queue_space_r[out_queue_r])
  else $error("wdw_sched_cpl: completion presented for a queue without space");

  // a record passes no older record of its own queue
  for (genvar i = 0; i < DEPTH; i++) begin : g_order
    a_queue_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pop && older_than_pick[i] |-> entry_r[i].queue_id != next_queue)
    else $error("wdw_sched_cpl: completion overtook an older one of its queue");
  end
`endif

endmodule
