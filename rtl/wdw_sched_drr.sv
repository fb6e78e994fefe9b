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

    // bank cells {segment, bank}
    input logic [CELLS-1:0]             i_cell_free,
    input logic [CELLS-1:0]             i_cell_busy,
    input logic [CELLS-1:0][RANK_W-1:0] i_cell_rank,

    // charges
    input  logic                  i_charge_valid,
    output logic                  o_charge_ready,
    output logic                  o_charge_idle,
    input  logic [QUEUE_BITS-1:0] i_charge_queue,
    input  logic [  CHARGE_W-1:0] i_charge_amount,

    input logic i_hold,

    // admission
    input  logic                              i_admit_valid,
    input  logic [QUEUE_BITS-1:0]             i_admit_queue,
    input  logic                              i_admit_first,
    output logic                              o_cand_valid,
    output logic [QUEUE_BITS-1:0]             o_cand_queue,
    output logic                              o_cand_first,
    output logic [ SLOT_BITS-1:0]             o_cand_slot,
    output logic [      SEGS-1:0]             o_cand_mask,
    output logic [     CELLS-1:0]             o_res_cells,
    output logic [    QUEUES-1:0]             o_positive,
    output logic [    QUEUES-1:0][RANK_W-1:0] o_rank,
    output logic                              o_refilling,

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

  // sums are wide enough for a deficit and a 32-bit amount at any deficit width
  localparam int unsigned SUM_BITS = (DEFICIT_BITS > CHARGE_W ? DEFICIT_BITS : CHARGE_W) + 1;

  function automatic logic signed [DEFICIT_BITS-1:0] saturate(logic signed [SUM_BITS-1:0] value);
    if (value > SUM_BITS'(DEFICIT_MAX)) return DEFICIT_MAX;
    if (value < SUM_BITS'(DEFICIT_MIN)) return DEFICIT_MIN;
    return value[DEFICIT_BITS-1:0];
  endfunction

  // coarse deficit for ordering jobs that are not eligible
  function automatic logic signed [RANK_W-1:0] deficit_rank(
      logic signed [DEFICIT_BITS-1:0] deficit);
    logic signed [DEFICIT_BITS-1:0] scaled;
    scaled = deficit >>> RANK_SHIFT;
    if (scaled > DEFICIT_BITS'(signed'({1'b0, {(RANK_W - 1) {1'b1}}})))
      return {1'b0, {(RANK_W - 1) {1'b1}}};
    if (scaled < -DEFICIT_BITS'(signed'({1'b0, {(RANK_W - 1) {1'b1}}})))
      return {1'b1, {(RANK_W - 1) {1'b0}}};
    return scaled[RANK_W-1:0];
  endfunction

  logic signed [DEFICIT_BITS-1:0] deficit_r[QUEUES];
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

  logic sweep_r;
  logic [REFILL_GROUP_W-1:0] sweep_group_r;
  logic product_valid_r;
  logic [REFILL_GROUP_W-1:0] product_group_r;
  logic [QUEUES_PER_GROUP-1:0][31:0] product_r;
  logic refill_start;
  logic charge_stage_r;
  logic [QUEUE_BITS-1:0] charge_queue_r;
  logic [CHARGE_W-1:0] charge_amount_r;
  logic signed [DEFICIT_BITS-1:0] charged;

  // deficit sign
  for (genvar q = 0; q < QUEUES; q++) begin : g_positive
    assign positive[q] = !deficit_r[q][DEFICIT_BITS-1] && (deficit_r[q] != '0);
    assign backlogged[q] = i_enable[q] && ((i_waiting[q] && i_need[q] != NEED_NONE) || i_resident[q]);
  end

  assign o_positive = positive;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) o_rank[q] = deficit_rank(deficit_r[q]);
  end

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

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      fit_open[q] = elig_r[q] && set_open(need_r[q], NUM_CELLS'(avail_open), SEGS);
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
  logic [CELLS-1:0] res_one_r;
  logic [CELLS-1:0] res_pair_r;
  logic [CELLS-1:0] res_all_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_score_r <= '{default: '0};
    end else begin
      // cells a smaller build lacks score lowest, so they never win a set
      for (int c = 0; c < NUM_CELLS; c++) begin
        if (c >= CELLS) cell_score_r[c] <= {1'b1, {RANK_W{1'b0}}};
        else if (i_cell_busy[c]) cell_score_r[c] <= (RANK_W + 1)'(signed'(i_cell_rank[c]));
        else cell_score_r[c] <= {2'b01, {(RANK_W - 1) {1'b0}}};
      end
    end
  end

  // the choice runs as a three-stage tournament, ties to the lower slot
  typedef struct packed {
    logic signed [RANK_W:0] score;
    logic [NUM_CELLS-1:0]   cells;
  } entry_t;

  function automatic entry_t higher(entry_t low, entry_t high);
    return (high.score > low.score) ? high : low;
  endfunction

  function automatic entry_t lower_of(entry_t a, entry_t b);
    entry_t result;
    result.score = (b.score < a.score) ? b.score : a.score;
    result.cells = a.cells | b.cells;
    return result;
  endfunction

  function automatic entry_t cell_entry(int c);
    entry_t result;
    result.score = cell_score_r[c];
    result.cells = NUM_CELLS'(1) << c;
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
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r   <= '0;
      res_valid_r <= 1'b0;
      res_queue_r <= '0;
      res_cells_r <= '0;
    end else begin
      if (i_admit_valid && i_admit_first) begin
        pointer_r   <= i_admit_queue + QUEUE_BITS'(1);
        res_valid_r <= 1'b0;
        res_cells_r <= '0;
      end else if (res_valid_r && !elig_r[res_queue_r]) begin
        res_valid_r <= 1'b0;
        res_cells_r <= '0;
      end else if (!res_valid_r && elig_r != '0 && !first_fits && !i_admit_valid) begin
        res_valid_r <= 1'b1;
        res_queue_r <= first_queue;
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

  // refill test
  logic [QUEUES-1:0] waiting_open;
  logic resident_positive;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      waiting_open[q] = waiting_r[q] && set_open(need_r[q], NUM_CELLS'(avail_open), SEGS);
    end
  end

  assign resident_positive = |(i_resident & positive);
  assign refill_start = !sweep_r && !i_hold && !i_charge_valid && !charge_stage_r && (|backlogged) && elig_r == '0
                     && (|waiting_open || !resident_positive);

  // refill sweep, eight queues a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r         <= 1'b0;
      sweep_group_r   <= '0;
      product_valid_r <= 1'b0;
      product_group_r <= '0;
      product_r       <= '0;
    end else begin
      product_valid_r <= sweep_r;
      product_group_r <= sweep_group_r;
      for (int i = 0; i < QUEUES_PER_GROUP; i++) begin
        product_r[i] <= i_weight[sweep_group_r*QUEUES_PER_GROUP+i] * i_quantum;
      end
      if (refill_start) begin
        sweep_r       <= 1'b1;
        sweep_group_r <= '0;
      end else if (sweep_r) begin
        sweep_group_r <= sweep_group_r + REFILL_GROUP_W'(1);
        if (sweep_group_r == REFILL_GROUP_W'(REFILL_GROUPS - 1)) sweep_r <= 1'b0;
      end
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

  assign o_paid_valid = charge_stage_r;
  assign o_paid_queue = charge_queue_r;
  assign o_paid_amount = charge_amount_r;

  assign charged = saturate(
      SUM_BITS'(deficit_r[charge_queue_r]) - SUM_BITS'({1'b0, charge_amount_r})
  );

  // one adder per queue of a group, shared by the groups of the sweep
  logic signed [QUEUES_PER_GROUP-1:0][DEFICIT_BITS-1:0] refilled;

  always_comb begin
    for (int i = 0; i < QUEUES_PER_GROUP; i++) begin
      refilled[i] = saturate(SUM_BITS'(deficit_r[product_group_r*QUEUES_PER_GROUP+i]) +
                             SUM_BITS'({1'b0, product_r[i]}));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r <= '{default: '0};
      enable_r  <= '0;
    end else begin
      enable_r <= i_enable;
      for (int q = 0; q < QUEUES; q++) begin
        if (i_enable[q] && !enable_r[q]) begin
          deficit_r[q] <= '0;
        end else if (product_valid_r && (q / QUEUES_PER_GROUP) == int'(product_group_r)) begin
          if (backlogged[q]) begin
            deficit_r[q] <= refilled[q%QUEUES_PER_GROUP];
          end else if (positive[q]) begin
            deficit_r[q] <= '0;
          end
        end else if (charge_stage_r && charge_queue_r == QUEUE_BITS'(q)) begin
          deficit_r[q] <= charged;
        end else if (!backlogged[q] && positive[q]) begin
          deficit_r[q] <= '0;
        end
      end
    end
  end

`ifndef SYNTHESIS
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
