module wdw_fwd_unit
  import wdw_pkg::*;
  import wdw_primes_pkg::*;
#(
    parameter int unsigned UNIT = 0,
    parameter int unsigned UNITS = 9,
    parameter int unsigned CHANNELS = MAX_CHANNELS,
    localparam int unsigned ROWS = (CHANNELS + UNITS - 1) / UNITS,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned ACC_W = WORD_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // one Horner step on row i_step_row (channel i_step_row * UNITS + UNIT)
    input logic              i_step_valid,
    input logic [ ROW_W-1:0] i_step_row,
    input logic [WORD_W-1:0] i_step_word,
    input logic              i_step_first,

    // accumulator read-out for the drain
    input  logic [   ROW_W-1:0] i_read_row,
    output logic [   ACC_W-1:0] o_read_b1,
    output logic [   ACC_W-1:0] o_read_b2,
    output logic [OFFSET_W-1:0] o_read_c1,
    output logic [OFFSET_W-1:0] o_read_c2
);

  localparam int unsigned PROD_W = ACC_W + OFFSET_W;
  localparam int unsigned HIGH_W = PROD_W - WORD_W;
  localparam int unsigned FOLD_W = HIGH_W + OFFSET_W;

  // prime offsets of the unit's channels, zero past the last prime
  function automatic logic [OFFSET_W-1:0] offset_of(int unsigned prime);
    return (prime < NUM_PRIMES) ? PRIME_OFFSET[prime] : '0;
  endfunction

  logic [OFFSET_W-1:0] c1_table[ROWS];
  logic [OFFSET_W-1:0] c2_table[ROWS];

  for (genvar row = 0; row < ROWS; row++) begin : g_table
    assign c1_table[row] = offset_of(2 * (row * UNITS + UNIT));
    assign c2_table[row] = offset_of(2 * (row * UNITS + UNIT) + 1);
  end

  // lazy accumulators, kept below 2^33
  logic [ACC_W-1:0] acc1_r[ROWS];
  logic [ACC_W-1:0] acc2_r[ROWS];

  // read
  logic s1_valid_r;
  logic [ROW_W-1:0] s1_row_r;
  logic [WORD_W-1:0] s1_word_r;
  logic [ACC_W-1:0] s1_acc1_r;
  logic [ACC_W-1:0] s1_acc2_r;
  logic [OFFSET_W-1:0] s1_c1_r;
  logic [OFFSET_W-1:0] s1_c2_r;

  // acc * c
  logic s2_valid_r;
  logic [ROW_W-1:0] s2_row_r;
  logic [WORD_W-1:0] s2_word_r;
  logic [PROD_W-1:0] s2_prod1_r;
  logic [PROD_W-1:0] s2_prod2_r;
  logic [OFFSET_W-1:0] s2_c1_r;
  logic [OFFSET_W-1:0] s2_c2_r;

  // high part times c beside low part plus word
  logic s3_valid_r;
  logic [ROW_W-1:0] s3_row_r;
  logic [FOLD_W-1:0] s3_fold1_r;
  logic [FOLD_W-1:0] s3_fold2_r;
  logic [WORD_W:0] s3_low1_r;
  logic [WORD_W:0] s3_low2_r;
  logic [OFFSET_W-1:0] s3_c1_r;
  logic [OFFSET_W-1:0] s3_c2_r;

  logic [ACC_W-1:0] next1;
  logic [ACC_W-1:0] next2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_step_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_row_r   <= i_step_row;
    s1_word_r  <= i_step_word;
    s1_acc1_r  <= i_step_first ? '0 : acc1_r[i_step_row];
    s1_acc2_r  <= i_step_first ? '0 : acc2_r[i_step_row];
    s1_c1_r    <= c1_table[i_step_row];
    s1_c2_r    <= c2_table[i_step_row];

    s2_row_r   <= s1_row_r;
    s2_word_r  <= s1_word_r;
    s2_prod1_r <= PROD_W'(s1_acc1_r) * PROD_W'(s1_c1_r);
    s2_prod2_r <= PROD_W'(s1_acc2_r) * PROD_W'(s1_c2_r);
    s2_c1_r    <= s1_c1_r;
    s2_c2_r    <= s1_c2_r;

    s3_row_r   <= s2_row_r;
    s3_fold1_r <= FOLD_W'(s2_prod1_r[PROD_W-1:WORD_W]) * FOLD_W'(s2_c1_r);
    s3_fold2_r <= FOLD_W'(s2_prod2_r[PROD_W-1:WORD_W]) * FOLD_W'(s2_c2_r);
    s3_low1_r  <= (WORD_W + 1)'(s2_prod1_r[WORD_W-1:0]) + (WORD_W + 1)'(s2_word_r);
    s3_low2_r  <= (WORD_W + 1)'(s2_prod2_r[WORD_W-1:0]) + (WORD_W + 1)'(s2_word_r);
    s3_c1_r    <= s2_c1_r;
    s3_c2_r    <= s2_c2_r;
  end

  // 2^32 is c mod m, so the carry out of the low half folds back in as c
  assign next1 = ACC_W'(s3_low1_r[WORD_W-1:0]) + ACC_W'(s3_fold1_r)
      + (s3_low1_r[WORD_W] ? ACC_W'(s3_c1_r) : '0);
  assign next2 = ACC_W'(s3_low2_r[WORD_W-1:0]) + ACC_W'(s3_fold2_r)
      + (s3_low2_r[WORD_W] ? ACC_W'(s3_c2_r) : '0);

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      acc1_r[s3_row_r] <= next1;
      acc2_r[s3_row_r] <= next2;
    end
  end

  assign o_read_b1 = acc1_r[i_read_row];
  assign o_read_b2 = acc2_r[i_read_row];
  assign o_read_c1 = c1_table[i_read_row];
  assign o_read_c2 = c2_table[i_read_row];

`ifndef SYNTHESIS
  a_row_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step_valid |-> 32'(i_step_row) < ROWS)
  else $error("wdw_fwd_unit: step row out of range");

  // the accumulator bound that keeps one fold per step exact
  a_acc_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r |-> !(next1[WORD_W] && next1[WORD_W-1:28] != '0)
      && !(next2[WORD_W] && next2[WORD_W-1:28] != '0))
  else $error("wdw_fwd_unit: accumulator left its bound");
`endif

endmodule
