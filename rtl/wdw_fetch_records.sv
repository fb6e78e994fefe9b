module wdw_fetch_records
  import wdw_pkg::*;
  import wdw_fetch_pkg::*;
#(
    parameter  int unsigned QUEUES        = NUM_QUEUES,
    localparam int unsigned BUILT_QUEUE_W = $clog2(QUEUES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // descriptors taken with a failed check, waiting in the head buffer
    input  logic    [QUEUES-1:0]              i_taken,
    input  status_e [QUEUES-1:0]              i_status,
    input  logic    [QUEUES-1:0][INDEX_W-1:0] i_head,
    output logic    [QUEUES-1:0]              o_moved,

    // cookie read from the head buffer
    output logic               o_ram_req,
    output logic [QUEUE_W-1:0] o_ram_queue,
    input  logic               i_ram_grant,
    input  logic [       63:0] i_ram_cookie,

    // stored records, oldest first per queue
    output logic       [ QUEUES-1:0]                 o_stored,
    output logic       [ QUEUES-1:0][LOCAL_SLOT_W:0] o_count,
    input  logic                                     i_pop_valid,
    input  logic       [QUEUE_W-1:0]                 i_pop_queue,
    output logic                                     o_pop_grant,
    output local_rec_t                               o_pop_record
);

  typedef enum logic [1:0] {
    MOVE_IDLE,
    MOVE_READ,
    MOVE_WRITE
  } move_state_e;

  // two tall 2048 x 39 macros hold a 78-bit record in 16 rows per queue
  localparam int unsigned STORE_DEPTH = 2048;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int unsigned TILE_W = 39;
  localparam int unsigned TILES = 2;

  move_state_e                                       move_state_r;
  logic        [BUILT_QUEUE_W-1:0]                   move_queue_r;
  logic                                              move_valid;
  logic        [BUILT_QUEUE_W-1:0]                   move_pick;
  local_rec_t                                        move_record;
  logic                                              push;
  logic        [BUILT_QUEUE_W-1:0]                   pop_index;
  logic        [       QUEUES-1:0][LOCAL_SLOT_W-1:0] write_slot_r;
  logic        [       QUEUES-1:0][LOCAL_SLOT_W-1:0] read_slot_r;
  logic        [       QUEUES-1:0][  LOCAL_SLOT_W:0] count_r;
  logic                                              scrub_r;
  logic        [ STORE_ADDR_W-1:0]                   scrub_row_r;
  logic                                              ram_en;
  logic                                              ram_wr_en;
  logic        [ STORE_ADDR_W-1:0]                   ram_addr;
  logic        [ TILES*TILE_W-1:0]                   ram_wr_data;
  logic        [ TILES*TILE_W-1:0]                   ram_rd_data;

  // move a taken record out of the head buffer, so the queue can fetch its next descriptor
  wdw_fetch_rr #(
      .WIDTH(QUEUES)
  ) u_move_rr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_taken),
      .i_advance(move_state_r == MOVE_IDLE && !scrub_r),
      .o_valid  (move_valid),
      .o_index  (move_pick)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_state_r <= MOVE_IDLE;
    end else begin
      case (move_state_r)
        MOVE_IDLE:  if (move_valid && !scrub_r) move_state_r <= MOVE_READ;
        MOVE_READ:  if (i_ram_grant) move_state_r <= MOVE_WRITE;
        MOVE_WRITE: move_state_r <= MOVE_IDLE;
        default:    move_state_r <= MOVE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (move_state_r == MOVE_IDLE) move_queue_r <= move_pick;
  end

  assign o_ram_req   = move_state_r == MOVE_READ;
  assign o_ram_queue = QUEUE_W'(move_queue_r);
  assign push        = move_state_r == MOVE_WRITE;

  // the head has already advanced past the taken descriptor
  always_comb begin
    move_record.status = i_status[move_queue_r][LOCAL_STATUS_W-1:0];
    move_record.index  = LOCAL_INDEX_W'(i_head[move_queue_r] - INDEX_W'(1));
    move_record.cookie = i_ram_cookie;
  end

  always_comb begin
    o_moved = '0;
    if (push) o_moved[move_queue_r] = 1'b1;
  end

  // per-queue ring of stored records, pushes go before pops
  assign o_pop_grant = i_rst_n && i_pop_valid && !push && !scrub_r;
  assign pop_index   = BUILT_QUEUE_W'(i_pop_queue);

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    logic pushed;
    logic popped;

    assign pushed = push && move_queue_r == BUILT_QUEUE_W'(q);
    assign popped = o_pop_grant && i_pop_queue == QUEUE_W'(q);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_slot_r[q] <= '0;
        read_slot_r[q]  <= '0;
        count_r[q]      <= '0;
      end else begin
        if (pushed) write_slot_r[q] <= write_slot_r[q] + LOCAL_SLOT_W'(1);
        if (popped) read_slot_r[q] <= read_slot_r[q] + LOCAL_SLOT_W'(1);
        count_r[q] <= count_r[q] + (LOCAL_SLOT_W + 1)'(pushed) - (LOCAL_SLOT_W + 1)'(popped);
      end
    end

    assign o_stored[q] = count_r[q] != '0;
    assign o_count[q]  = count_r[q];
  end

  // cookies of the last tenant must not survive a reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_r     <= 1'b1;
      scrub_row_r <= '0;
    end else if (scrub_r) begin
      scrub_row_r <= scrub_row_r + STORE_ADDR_W'(1);
      if (scrub_row_r == STORE_ADDR_W'(QUEUES * LOCAL_SLOTS - 1)) scrub_r <= 1'b0;
    end
  end

  assign ram_en = scrub_r || push || o_pop_grant;
  assign ram_wr_en = scrub_r || push;
  assign ram_wr_data = scrub_r ? '0 : (TILES * TILE_W)'(move_record);

  always_comb begin
    if (scrub_r) ram_addr = scrub_row_r;
    else if (push) ram_addr = STORE_ADDR_W'({move_queue_r, write_slot_r[move_queue_r]});
    else ram_addr = STORE_ADDR_W'({pop_index, read_slot_r[pop_index]});
  end

  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    wdw_ram_sp #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(TILE_W)
    ) u_store (
        .i_clk    (i_clk),
        .i_en     (ram_en),
        .i_wr_en  (ram_wr_en),
        .i_addr   (ram_addr),
        .i_wr_data(ram_wr_data[tile*TILE_W+:TILE_W]),
        .o_rd_data(ram_rd_data[tile*TILE_W+:TILE_W])
    );
  end

  assign o_pop_record = local_rec_t'(ram_rd_data[$bits(local_rec_t)-1:0]);

`ifndef SYNTHESIS
  a_pop_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_grant |-> {1'b0, i_pop_queue} < (QUEUE_W + 1)'(QUEUES) && o_stored[pop_index])
  else $error("wdw_fetch_records: pop of a queue with no stored record");

  a_store_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> count_r[move_queue_r] < (LOCAL_SLOT_W + 1)'(LOCAL_SLOTS))
  else $error("wdw_fetch_records: more stored records than the largest quota");

  a_move_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> i_taken[move_queue_r])
  else $error("wdw_fetch_records: move of a queue without a taken record");
`endif

endmodule
