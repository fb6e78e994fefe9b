module wdw_sched_drr
  import wdw_pkg::*;
  import wdw_sched_pkg::*;
#(
    parameter int unsigned QUEUES = NUM_QUEUES,
    parameter int unsigned SEGS = NUM_SEGS,
    parameter int unsigned DEFICIT_BITS = DEFICIT_W,
    localparam int unsigned QUEUE_BITS = $clog2(QUEUES),
    localparam int unsigned CELLS = 2 * SEGS,
    localparam int unsigned SLOT_BITS = $clog2(CELLS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [QUEUES-1:0][7:0] i_weight,
    input logic [QUEUES-1:0]      i_enable,
    input logic [      23:0]      i_quantum,

    // heads and residents
    input logic  [QUEUES-1:0] i_waiting,
    input need_e [QUEUES-1:0] i_need,
    input logic  [QUEUES-1:0] i_resident,
    // queues with a spilled job, backlogged while disabled
    input logic  [QUEUES-1:0] i_spilled,

    // bank cells {segment, bank}
    input logic [CELLS-1:0]             i_cell_free,
    input logic [CELLS-1:0]             i_cell_busy,
    input logic [CELLS-1:0][RANK_W-1:0] i_cell_rank,
    // cells whose job has credit, marked only while a spill can be decided
    input logic [CELLS-1:0]             i_cell_credit,

    // charges
    input  logic                  i_charge_valid,
    output logic                  o_charge_ready,
    output logic                  o_charge_idle,
    input  logic [QUEUE_BITS-1:0] i_charge_queue,
    input  logic [  CHARGE_W-1:0] i_charge_amount,

    input logic i_hold,

    // admission
    input  logic                  i_admit_valid,
    input  logic [QUEUE_BITS-1:0] i_admit_queue,
    input  logic                  i_admit_first,
    output logic                  o_cand_valid,
    output logic [QUEUE_BITS-1:0] o_cand_queue,
    output logic                  o_cand_first,
    output logic [ SLOT_BITS-1:0] o_cand_slot,
    output logic [      SEGS-1:0] o_cand_mask,
    output logic [     CELLS-1:0] o_res_cells,
    output logic [QUEUE_BITS-1:0] o_res_queue,
    output logic [    QUEUES-1:0] o_positive,

    // coarse deficit of the queue of each slot
    input  logic [CELLS-1:0][QUEUE_BITS-1:0] i_slot_queue,
    output logic [CELLS-1:0][    RANK_W-1:0] o_rank,

    output logic o_refilling,

    // charges as they reach the deficits
    output logic                  o_paid_valid,
    output logic [QUEUE_BITS-1:0] o_paid_queue,
    output logic [  CHARGE_W-1:0] o_paid_amount
);

  localparam int unsigned REFILL_GROUPS = (QUEUES < 8) ? QUEUES : 8;
  localparam int unsigned REFILL_GROUP_W = $clog2(REFILL_GROUPS);
  localparam int unsigned QUEUES_PER_GROUP = QUEUES / REFILL_GROUPS;
  localparam logic signed [DEFICIT_BITS-1:0] DEFICIT_MAX = {1'b0, {(DEFICIT_BITS - 1) {1'b1}}};
  localparam logic signed [DEFICIT_BITS-1:0] DEFICIT_MIN = {1'b1, {(DEFICIT_BITS - 1) {1'b0}}};

  localparam int unsigned PRODUCT_W = 32;

  // sums are wide enough for a deficit and a 32-bit amount at any deficit width
  localparam int unsigned SUM_BITS = (DEFICIT_BITS > CHARGE_W ? DEFICIT_BITS : CHARGE_W) + 1;

  // a sum fits when its bits above the deficit's sign all equal that sign
  function automatic logic signed [DEFICIT_BITS-1:0] saturate(logic signed [SUM_BITS-1:0] value);
    logic [SUM_BITS-DEFICIT_BITS:0] upper;
    upper = value[SUM_BITS-1:DEFICIT_BITS-1];
    if (upper == '0 || upper == '1) return value[DEFICIT_BITS-1:0];
    return value[SUM_BITS-1] ? DEFICIT_MIN : DEFICIT_MAX;
  endfunction

  // coarse deficit for ordering jobs that are not eligible
  function automatic logic signed [RANK_W-1:0] deficit_rank(
      logic signed [DEFICIT_BITS-1:0] deficit);
    logic signed [DEFICIT_BITS-1:0] scaled;
    logic [DEFICIT_BITS-RANK_W:0] upper;
    scaled = deficit >>> RANK_SHIFT;
    upper  = scaled[DEFICIT_BITS-1:RANK_W-1];
    if (upper == '0 || upper == '1) return scaled[RANK_W-1:0];
    return scaled[DEFICIT_BITS-1] ? {1'b1, {(RANK_W - 1) {1'b0}}} : {1'b0, {(RANK_W - 1) {1'b1}}};
  endfunction

  logic [QUEUES-1:0] positive;
  logic [QUEUES-1:0] backlogged;
  logic [QUEUES-1:0] enable_r;

  logic [QUEUES-1:0] elig_r;
  need_e [QUEUES-1:0] need_r;
  logic [QUEUES-1:0] waiting_r;
  logic [CELLS-1:0] cell_free_r;

  logic [QUEUE_BITS-1:0] pointer_r;
  logic res_valid_r;
  logic [QUEUE_BITS-1:0] res_queue_r;
  logic [CELLS-1:0] res_cells_r;
  need_e res_need_r;

  logic sweep_r;
  logic [REFILL_GROUP_W-1:0] sweep_group_r;
  logic product_valid_r;
  logic [REFILL_GROUP_W-1:0] product_group_r;
  logic [QUEUES_PER_GROUP-1:0][PRODUCT_W-1:0] product_r;
  logic quantum_settled;
  logic refill_start;
  logic charge_stage_r;
  logic [QUEUE_BITS-1:0] charge_queue_r;
  logic [CHARGE_W-1:0] charge_amount_r;

  for (genvar q = 0; q < QUEUES; q++) begin : g_backlogged
    assign backlogged[q] = (i_enable[q] && ((i_waiting[q] && i_need[q] != NEED_NONE) || i_resident[q]))
        || i_spilled[q];
  end

  assign o_positive = positive;

  // eligibility in flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elig_r      <= '0;
      need_r      <= '{default: NEED_NONE};
      waiting_r   <= '0;
      cell_free_r <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        elig_r[q] <= i_waiting[q] && positive[q] && (i_need[q] != NEED_NONE);
      end
      need_r      <= i_need;
      waiting_r   <= i_waiting;
      cell_free_r <= i_cell_free;
    end
  end

  // candidate selection
  logic [CELLS-1:0] avail_open;
  logic [QUEUES-1:0] fit_open;
  logic [QUEUE_BITS-1:0] first_queue;
  logic first_fits;
  logic [QUEUE_BITS-1:0] other_queue;
  logic [SLOT_W+NUM_SEGS-1:0] first_set;
  logic [SLOT_W+NUM_SEGS-1:0] other_set;

  assign avail_open = cell_free_r & ~res_cells_r;

  // the open test depends only on the shape, so it is made once per shape
  logic [(1<<$bits(need_e))-1:0] shape_open;

  always_comb begin
    for (int need = 0; need < (1 << $bits(need_e)); need++) begin
      shape_open[need] = set_open(need_e'(need), NUM_CELLS'(avail_open), SEGS);
    end
    for (int q = 0; q < QUEUES; q++) begin
      fit_open[q] = elig_r[q] && shape_open[need_r[q]];
    end
  end

  assign first_queue = QUEUE_BITS'(rotate_pick(NUM_QUEUES'(elig_r), QUEUE_W'(pointer_r)));
  assign first_fits  = set_open(need_r[first_queue], NUM_CELLS'(cell_free_r), SEGS);
  assign first_set   = set_place(need_r[first_queue], NUM_CELLS'(cell_free_r), SEGS);
  assign other_queue = QUEUE_BITS'(rotate_pick(NUM_QUEUES'(fit_open), QUEUE_W'(pointer_r)));
  assign other_set   = set_place(need_r[other_queue], NUM_CELLS'(avail_open), SEGS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cand_valid <= 1'b0;
      o_cand_queue <= '0;
      o_cand_first <= 1'b0;
      o_cand_slot  <= '0;
      o_cand_mask  <= '0;
    end else if (elig_r != '0 && first_fits) begin
      o_cand_valid <= 1'b1;
      o_cand_queue <= first_queue;
      o_cand_first <= 1'b1;
      o_cand_slot  <= SLOT_BITS'(first_set[SLOT_W+NUM_SEGS-1:NUM_SEGS]);
      o_cand_mask  <= SEGS'(first_set[NUM_SEGS-1:0]);
    end else begin
      o_cand_valid <= fit_open != '0 && res_valid_r;
      o_cand_queue <= other_queue;
      o_cand_first <= 1'b0;
      o_cand_slot  <= SLOT_BITS'(other_set[SLOT_W+NUM_SEGS-1:NUM_SEGS]);
      o_cand_mask  <= SEGS'(other_set[NUM_SEGS-1:0]);
    end
  end

  // least overdrawn bank set for a reservation, compared on coarse deficits
  logic signed [RANK_W:0] cell_score_r[NUM_CELLS];
  logic [NUM_CELLS-1:0] cell_credit_r;
  logic [CELLS-1:0] res_one_r;
  logic [CELLS-1:0] res_pair_r;
  logic [CELLS-1:0] res_all_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_score_r  <= '{default: '0};
      cell_credit_r <= '0;
    end else begin
      // cells a smaller build lacks score lowest and count as holding credit, so they never win
      for (int c = 0; c < NUM_CELLS; c++) begin
        if (c >= CELLS) cell_score_r[c] <= {1'b1, {RANK_W{1'b0}}};
        else if (i_cell_busy[c]) cell_score_r[c] <= (RANK_W + 1)'(signed'(i_cell_rank[c]));
        else cell_score_r[c] <= {2'b01, {(RANK_W - 1) {1'b0}}};
      end
      cell_credit_r <= NUM_CELLS'(i_cell_busy & i_cell_credit) | ~NUM_CELLS'({CELLS{1'b1}});
    end
  end

  // The choice runs as a three-stage tournament, ties to the lower slot. A set with a job that
  // has credit loses to one without, and the scores decide between sets of the same kind.
  typedef struct packed {
    logic                   credit;
    logic signed [RANK_W:0] score;
    logic [NUM_CELLS-1:0]   cells;
  } entry_t;

  function automatic entry_t higher(entry_t low, entry_t high);
    if (high.credit != low.credit) return high.credit ? low : high;
    return (high.score > low.score) ? high : low;
  endfunction

  function automatic entry_t lower_of(entry_t a, entry_t b);
    entry_t result;
    result.credit = a.credit | b.credit;
    result.score  = (b.score < a.score) ? b.score : a.score;
    result.cells  = a.cells | b.cells;
    return result;
  endfunction

  function automatic entry_t cell_entry(int c);
    entry_t result;
    result.credit = cell_credit_r[c];
    result.score  = cell_score_r[c];
    result.cells  = NUM_CELLS'(1) << c;
    return result;
  endfunction

  entry_t one_a_r [4];
  entry_t pair_a_r[4];
  entry_t all_a_r [4];
  entry_t one_b_r [2];
  entry_t pair_b_r[2];
  entry_t all_b_r [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      one_a_r    <= '{default: '0};
      pair_a_r   <= '{default: '0};
      all_a_r    <= '{default: '0};
      one_b_r    <= '{default: '0};
      pair_b_r   <= '{default: '0};
      all_b_r    <= '{default: '0};
      res_one_r  <= '0;
      res_pair_r <= '0;
      res_all_r  <= '0;
    end else begin
      // single cells, pairs {0,1} and {2,3} of one bank, and the four cells of a bank
      for (int i = 0; i < 4; i++) begin
        one_a_r[i] <= higher(cell_entry(2 * i), cell_entry(2 * i + 1));
        pair_a_r[i] <= lower_of(
            cell_entry(4 * (i / 2) + i % 2), cell_entry(4 * (i / 2) + i % 2 + 2)
        );
        all_a_r[i] <= lower_of(
            cell_entry(i % 2 + 4 * (i / 2)), cell_entry(i % 2 + 4 * (i / 2) + 2)
        );
      end
      for (int i = 0; i < 2; i++) begin
        one_b_r[i]  <= higher(one_a_r[2*i], one_a_r[2*i+1]);
        pair_b_r[i] <= higher(pair_a_r[2*i], pair_a_r[2*i+1]);
        all_b_r[i]  <= lower_of(all_a_r[i], all_a_r[i+2]);
      end
      res_one_r  <= CELLS'(higher(one_b_r[0], one_b_r[1]).cells);
      res_pair_r <= CELLS'(higher(pair_b_r[0], pair_b_r[1]).cells);
      // with two segments every set of all is a pair
      if (SEGS == NUM_SEGS) res_all_r <= CELLS'(higher(all_b_r[0], all_b_r[1]).cells);
      else res_all_r <= CELLS'(higher(pair_b_r[0], pair_b_r[1]).cells);
    end
  end

  // pointer and reservation
  // A spilled job that comes ahead of the head can need another shape, and the reservation is
  // then dropped so that the next cycle reserves a set of that shape.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r   <= '0;
      res_valid_r <= 1'b0;
      res_queue_r <= '0;
      res_cells_r <= '0;
      res_need_r  <= NEED_NONE;
    end else begin
      if (i_admit_valid && i_admit_first) begin
        pointer_r   <= i_admit_queue + QUEUE_BITS'(1);
        res_valid_r <= 1'b0;
        res_cells_r <= '0;
      end else if (res_valid_r && (!elig_r[res_queue_r] || need_r[res_queue_r] != res_need_r)) begin
        res_valid_r <= 1'b0;
        res_cells_r <= '0;
      end else if (!res_valid_r && elig_r != '0 && !first_fits && !i_admit_valid) begin
        res_valid_r <= 1'b1;
        res_queue_r <= first_queue;
        res_need_r  <= need_r[first_queue];
        pointer_r   <= first_queue;
        case (need_r[first_queue])
          NEED_ONE:  res_cells_r <= res_one_r;
          NEED_PAIR: res_cells_r <= res_pair_r;
          default:   res_cells_r <= res_all_r;
        endcase
      end
    end
  end

  assign o_res_cells = res_cells_r;
  assign o_res_queue = res_queue_r;

  // refill test
  logic [QUEUES-1:0] waiting_open;
  logic resident_positive;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      waiting_open[q] = waiting_r[q] && shape_open[need_r[q]];
    end
  end

  assign resident_positive = |(i_resident & positive);
  assign refill_start = !sweep_r && !i_hold && !i_charge_valid && !charge_stage_r && (|backlogged) && elig_r == '0
                     && (|waiting_open || !resident_positive) && quantum_settled;

  // refill sweep, eight queues a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r         <= 1'b0;
      sweep_group_r   <= '0;
      product_valid_r <= 1'b0;
      product_group_r <= '0;
    end else begin
      product_valid_r <= sweep_r;
      product_group_r <= sweep_group_r;
      if (refill_start) begin
        sweep_r       <= 1'b1;
        sweep_group_r <= '0;
      end else if (sweep_r) begin
        sweep_group_r <= sweep_group_r + REFILL_GROUP_W'(1);
        if (sweep_group_r == REFILL_GROUP_W'(REFILL_GROUPS - 1)) sweep_r <= 1'b0;
      end
    end
  end

  // WEIGHT x QUANTUM is the sum of four partial products of two weight bits each, chosen from
  // 0, 1, 2 and 3 times the quantum. The quantum and its triple are registered, and a refill
  // waits for them after a write to QUANTUM.
  logic [23:0] quantum_r;
  logic [25:0] quantum_triple_r;

  always_ff @(posedge i_clk) begin
    quantum_r        <= i_quantum;
    quantum_triple_r <= 26'(i_quantum) + {1'b0, i_quantum, 1'b0};
  end

  assign quantum_settled = quantum_r == i_quantum;

  function automatic logic [PRODUCT_W-1:0] weight_product(logic [7:0] weight);
    logic [PRODUCT_W-1:0] sum;
    sum = '0;
    for (int digit = 0; digit < 4; digit++) begin
      logic [25:0] part;
      case (weight[2*digit+:2])
        2'd0:    part = '0;
        2'd1:    part = 26'(quantum_r);
        2'd2:    part = {1'b0, quantum_r, 1'b0};
        default: part = quantum_triple_r;
      endcase
      sum = sum + (PRODUCT_W'(part) << (2 * digit));
    end
    return sum;
  endfunction

  // products are used only in the cycle after their sweep step, so they need no reset
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < QUEUES_PER_GROUP; i++) begin
      product_r[i] <= weight_product(i_weight[sweep_group_r*QUEUES_PER_GROUP+i]);
    end
  end

  assign o_refilling    = sweep_r || product_valid_r;
  // charges pass one register before they reach the deficits

  assign o_charge_ready = !sweep_r && !product_valid_r;
  assign o_charge_idle  = !charge_stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_stage_r  <= 1'b0;
      charge_queue_r  <= '0;
      charge_amount_r <= '0;
    end else begin
      charge_stage_r  <= i_charge_valid && o_charge_ready;
      charge_queue_r  <= i_charge_queue;
      charge_amount_r <= i_charge_amount;
    end
  end

  assign o_paid_valid  = charge_stage_r;
  assign o_paid_queue  = charge_queue_r;
  assign o_paid_amount = charge_amount_r;

  // Deficits are kept in register files, one bank for each queue of a refill group, so that a
  // refill step reads and writes its whole group. Queue q is word q / BANKS of bank q % BANKS.
  // Only the sign is kept in flops, because eligibility needs it for every queue each cycle.
  localparam int unsigned BANKS = QUEUES_PER_GROUP;
  localparam int unsigned BANK_SHIFT = $clog2(BANKS);
  localparam int unsigned STORE_W = 64;

  function automatic int unsigned bank_of(logic [QUEUE_BITS-1:0] queue);
    return int'(queue) % BANKS;
  endfunction

  function automatic logic [REFILL_GROUP_W-1:0] group_of(logic [QUEUE_BITS-1:0] queue);
    return REFILL_GROUP_W'(queue >> BANK_SHIFT);
  endfunction

  function automatic logic [RANK_W-1:0] rank_of(logic [DEFICIT_BITS-1:0] deficit);
    return deficit_rank(signed'(deficit));
  endfunction

  // the sign rule of every stored value
  function automatic logic is_positive(logic [DEFICIT_BITS-1:0] deficit);
    return !deficit[DEFICIT_BITS-1] && deficit != '0;
  endfunction

  logic [QUEUES-1:0] positive_r;
  logic [QUEUES-1:0] cleared_r;
  logic charge_read;
  logic refresh_read;
  logic read_en;
  logic [REFILL_GROUP_W-1:0] read_group;
  logic [REFILL_GROUP_W-1:0] read_group_r;
  logic [BANKS-1:0][STORE_W-1:0] read_word;
  logic [BANKS-1:0] write_en;
  logic [REFILL_GROUP_W-1:0] write_group;
  logic [BANKS-1:0][DEFICIT_BITS-1:0] write_value;
  logic [BANKS-1:0] written_r;
  logic [REFILL_GROUP_W-1:0] written_group_r;
  logic [BANKS-1:0][DEFICIT_BITS-1:0] written_value_r;
  logic [BANKS-1:0][DEFICIT_BITS-1:0] stored;

  assign positive = positive_r;

  // slot ranks fetched after a slot changes queue
  logic [CELLS-1:0][QUEUE_BITS-1:0] slot_queue_r;
  logic [CELLS-1:0] refresh_pend_r;
  logic [CELLS-1:0] refresh_want;
  logic [SLOT_BITS-1:0] refresh_slot;
  logic [QUEUE_BITS-1:0] refresh_queue;
  logic refresh_valid_r;
  logic [SLOT_BITS-1:0] refresh_slot_r;
  logic [QUEUE_BITS-1:0] refresh_queue_r;

  always_comb begin
    refresh_slot = '0;
    for (int s = 0; s < CELLS; s++) begin
      refresh_want[s] = refresh_pend_r[s] || i_slot_queue[s] != slot_queue_r[s];
    end
    for (int s = CELLS - 1; s >= 0; s--) begin
      if (refresh_want[s]) refresh_slot = SLOT_BITS'(s);
    end
  end

  assign refresh_queue = i_slot_queue[refresh_slot];

  // one read a cycle, for a refill step, a charge or a slot rank, with every bank on one word
  assign charge_read = i_charge_valid && o_charge_ready;
  assign refresh_read = !sweep_r && !charge_read && refresh_want != '0;
  assign read_en = sweep_r || charge_read || refresh_read;

  always_comb begin
    if (sweep_r) read_group = sweep_group_r;
    else if (charge_read) read_group = group_of(i_charge_queue);
    else read_group = group_of(refresh_queue);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    wdw_ram_1r1w #(
        .DEPTH(QUEUES),
        .WIDTH(STORE_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (write_en[b]),
        .i_wr_addr(QUEUE_BITS'(write_group)),
        .i_wr_data(STORE_W'(write_value[b])),
        .i_rd_en  (read_en),
        .i_rd_addr(QUEUE_BITS'(read_group)),
        .o_rd_data(read_word[b])
    );

    // a read misses the write of its own cycle, which is taken from the last write instead
    assign stored[b] = (written_r[b] && written_group_r == read_group_r) ?
        written_value_r[b] : read_word[b][DEFICIT_BITS-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_group_r <= '0;
      written_r    <= '0;
    end else begin
      if (read_en) read_group_r <= read_group;
      written_r <= write_en;
    end
  end

  // the written value counts only with its flag, so it needs no reset
  always_ff @(posedge i_clk) begin
    written_group_r <= write_group;
    written_value_r <= write_value;
  end

  // Charges and refill steps share one adder per bank. The flags of a refill step come from its
  // group, and those of a charge from its one queue. A step takes the backlog of the cycle
  // before, so that no input port reaches the write data of the banks.
  logic [QUEUES-1:0] backlogged_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) backlogged_r <= '0;
    else backlogged_r <= backlogged;
  end

  logic [REFILL_GROUPS-1:0][BANKS-1:0] cleared_groups;
  logic [REFILL_GROUPS-1:0][BANKS-1:0] backlogged_groups;
  logic [REFILL_GROUPS-1:0][BANKS-1:0] positive_groups;
  logic [BANKS-1:0] step_cleared;
  logic [BANKS-1:0] step_backlogged;
  logic [BANKS-1:0] step_positive;
  logic charge_cleared;

  assign cleared_groups    = cleared_r;
  assign backlogged_groups = backlogged_r;
  assign positive_groups   = positive_r;
  assign step_cleared      = cleared_groups[product_group_r];
  assign step_backlogged   = backlogged_groups[product_group_r];
  assign step_positive     = positive_groups[product_group_r];
  assign charge_cleared    = cleared_r[charge_queue_r];

  always_comb begin
    write_group = product_valid_r ? product_group_r : group_of(charge_queue_r);
    for (int b = 0; b < BANKS; b++) begin
      logic signed [DEFICIT_BITS-1:0] current;
      logic signed [SUM_BITS-1:0] addend;
      current = (product_valid_r ? step_cleared[b] : charge_cleared) ? '0 : signed'(stored[b]);
      addend = product_valid_r ? SUM_BITS'(signed'({1'b0, product_r[b]}))
                               : -SUM_BITS'(signed'({1'b0, charge_amount_r}));
      write_en[b] = product_valid_r || (charge_stage_r && bank_of(charge_queue_r) == b);
      if (product_valid_r && !step_backlogged[b]) write_value[b] = step_positive[b] ? '0 : current;
      else write_value[b] = saturate(SUM_BITS'(current) + addend);
    end
  end

  // queues written this cycle
  logic [QUEUES-1:0] queue_written;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      queue_written[q] = write_en[bank_of(QUEUE_BITS'(q))] &&
          write_group == group_of(QUEUE_BITS'(q));
    end
  end

  // An enable edge or a queue that stops being backlogged on credit clears its deficit in the
  // flags alone, and the stored word counts as zero until the queue is written again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      positive_r <= '0;
      cleared_r  <= '1;
      enable_r   <= '0;
    end else begin
      enable_r <= i_enable;
      for (int q = 0; q < QUEUES; q++) begin
        if (i_enable[q] && !enable_r[q]) begin
          cleared_r[q]  <= 1'b1;
          positive_r[q] <= 1'b0;
        end else if (queue_written[q]) begin
          cleared_r[q]  <= 1'b0;
          positive_r[q] <= is_positive(write_value[bank_of(QUEUE_BITS'(q))]);
        end else if (!backlogged[q] && positive_r[q]) begin
          cleared_r[q]  <= 1'b1;
          positive_r[q] <= 1'b0;
        end
      end
    end
  end

  // Slot ranks follow the writes of their queue a cycle late, as a rank taken from a deficit
  // register would. A slot that changes queue reads its rank from the banks, one cycle later
  // than that.
  logic [RANK_W-1:0] refresh_rank;
  logic [BANKS-1:0][RANK_W-1:0] written_rank;

  assign refresh_rank = cleared_r[refresh_queue_r] ? '0 : rank_of(stored[bank_of(refresh_queue_r)]);

  // slots whose queue was written in the cycle before
  logic [CELLS-1:0] slot_written;

  always_comb begin
    for (int b = 0; b < BANKS; b++) written_rank[b] = rank_of(written_value_r[b]);
    for (int s = 0; s < CELLS; s++) begin
      slot_written[s] = written_r[bank_of(i_slot_queue[s])] &&
          written_group_r == group_of(i_slot_queue[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_queue_r    <= '0;
      refresh_pend_r  <= '0;
      refresh_valid_r <= 1'b0;
      refresh_slot_r  <= '0;
      refresh_queue_r <= '0;
      o_rank          <= '0;
    end else begin
      slot_queue_r    <= i_slot_queue;
      refresh_pend_r  <= refresh_want;
      refresh_valid_r <= refresh_read;
      refresh_slot_r  <= refresh_slot;
      refresh_queue_r <= refresh_queue;
      if (refresh_read) refresh_pend_r[refresh_slot] <= 1'b0;
      for (int s = 0; s < CELLS; s++) begin
        if (cleared_r[i_slot_queue[s]]) begin
          o_rank[s] <= '0;
        end else if (slot_written[s]) begin
          o_rank[s] <= written_rank[bank_of(i_slot_queue[s])];
        end else if (refresh_valid_r && refresh_slot_r == SLOT_BITS'(s)
                     && refresh_queue_r == i_slot_queue[s]) begin
          o_rank[s] <= refresh_rank;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // deficits as one array, for the checks below and for testbenches
  logic signed [DEFICIT_BITS-1:0] deficit_r[QUEUES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r <= '{default: '0};
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        if (i_enable[q] && !enable_r[q]) begin
          deficit_r[q] <= '0;
        end else if (queue_written[q]) begin
          deficit_r[q] <= signed'(write_value[bank_of(QUEUE_BITS'(q))]);
        end else if (!backlogged[q] && positive_r[q]) begin
          deficit_r[q] <= '0;
        end
      end
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_deficit_checks
    a_sign_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) positive_r[q] == (deficit_r[q] > 0))
    else $error("wdw_sched_drr: sign flag of queue %0d differs from its deficit", q);
  end

  logic signed [DEFICIT_BITS-1:0] charge_current;
  logic signed [DEFICIT_BITS-1:0] slot_deficit_r[CELLS];
  logic [CELLS-1:0] rank_settled;

  assign charge_current = cleared_r[charge_queue_r] ? '0 : signed'(stored[bank_of(charge_queue_r)]);

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < CELLS; s++) slot_deficit_r[s] <= deficit_r[i_slot_queue[s]];
  end

  always_comb begin
    for (int s = 0; s < CELLS; s++) begin
      rank_settled[s] = !refresh_pend_r[s] && i_slot_queue[s] == slot_queue_r[s]
          && !(refresh_valid_r && refresh_slot_r == SLOT_BITS'(s));
    end
  end

  a_charge_reads_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      charge_stage_r |-> charge_current == deficit_r[charge_queue_r])
  else $error("wdw_sched_drr: charge read a stale deficit");

  for (genvar s = 0; s < CELLS; s++) begin : g_rank_checks
    a_rank_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rank_settled[s] |-> o_rank[s] == deficit_rank(
        slot_deficit_r[s]
    ))
    else $error("wdw_sched_drr: rank of slot %0d is stale", s);
  end

  a_reservation_is_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_valid_r |=> !res_valid_r || $past(
      res_queue_r
  ) == res_queue_r || !$past(
      res_valid_r
  ))
  else $error("wdw_sched_drr: reservation changed owner");

  a_reserved_cells_form_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_valid_r |-> res_cells_r != '0)
  else $error("wdw_sched_drr: empty reservation");
`endif

endmodule
