module wdw_rev_spill
  import wdw_pkg::*;
  import wdw_rev_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    input  logic                  i_read_valid,
    output logic                  o_read_ready,
    input  logic [    SLOT_W-1:0] i_read_slot,
    output logic                  o_beat_valid,
    input  logic                  i_beat_ready,
    output logic [    SLOT_W-1:0] o_beat_slot,
    output logic [BEAT_IDX_W-1:0] o_beat_index,
    output logic [    DATA_W-1:0] o_beat_data,
    output logic [   OB_WORD_W:0] o_beat_words,
    output logic                  o_beat_fresh,

    input logic [NUM_SLOTS-1:0][OB_WORD_W:0] i_ob_words,
    input logic [NUM_SLOTS-1:0]              i_ob_fresh,

    input  logic                    i_alu_want,
    output logic                    o_alu_stall,
    output logic                    o_rd_en,
    output logic [OPBUF_ADDR_W-1:0] o_rd_addr,
    input  logic [      DATA_W-1:0] i_rd_data,

    // seen only by the checks of the port's precondition
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       i_load_valid,
    input logic                       i_load_ready,
    input logic     [     SLOT_W-1:0] i_load_slot,
    input logic     [ BEAT_IDX_W-1:0] i_load_index,
    input logic                       i_rev_valid,
    input rev_req_t                   i_rev,
    input logic     [REQ_ENTRIES-1:0] i_table_valid,
    input rev_req_t [REQ_ENTRIES-1:0] i_table,
    input logic     [  NUM_SLOTS-1:0] i_loading,
    input logic                       i_flush_valid,
    input logic     [     SLOT_W-1:0] i_flush_slot
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned BEATS_DEPTH = 3;
  localparam int unsigned BEATS_CNT_W = 2;

  logic                         active_r;
  logic [           SLOT_W-1:0] slot_r;
  logic [          OB_WORD_W:0] words_r;
  logic                         fresh_r;
  logic [         BEAT_IDX_W:0] next_r;
  logic                         turn_r;
  logic                         stage_valid_r;
  logic                         stage_read_r;
  logic [       BEAT_IDX_W-1:0] stage_index_r;

  logic                         take_read;
  logic                         room;
  logic                         beats_left;
  logic                         in_operand;
  logic                         want;
  logic                         grant;
  logic                         issue;
  logic                         beat_take;
  logic [BEAT_IDX_W+DATA_W-1:0] fifo_data;
  logic [      BEATS_CNT_W-1:0] fifo_count;

  assign o_read_ready = i_enable && !active_r;
  assign take_read = i_read_valid && o_read_ready;

  // Beats past the operand are sent as zero without a read. The others take the read port in
  // turn with the arithmetic unit when both want it.
  assign beats_left = active_r && !next_r[BEAT_IDX_W];
  assign in_operand = (OB_WORD_W + 1)'({next_r[BEAT_IDX_W-1:0], 2'b00}) < words_r;
  assign room = (32'(fifo_count) + 32'(stage_valid_r)) < BEATS_DEPTH;
  assign want = beats_left && room && in_operand;
  assign grant = want && (!i_alu_want || turn_r);
  assign issue = beats_left && room && (!in_operand || grant);

  assign o_rd_en = grant;
  assign o_rd_addr = {slot_r, next_r[BEAT_IDX_W-1:0]};
  assign o_alu_stall = grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r      <= 1'b0;
      slot_r        <= '0;
      words_r       <= '0;
      fresh_r       <= 1'b0;
      next_r        <= '0;
      turn_r        <= 1'b0;
      stage_valid_r <= 1'b0;
      stage_read_r  <= 1'b0;
      stage_index_r <= '0;
    end else begin
      turn_r        <= want && !grant;
      stage_valid_r <= issue;
      stage_read_r  <= grant;
      stage_index_r <= next_r[BEAT_IDX_W-1:0];
      if (take_read) begin
        active_r <= 1'b1;
        slot_r   <= i_read_slot;
        words_r  <= i_ob_words[i_read_slot];
        fresh_r  <= i_ob_fresh[i_read_slot];
        next_r   <= '0;
      end else if (issue) begin
        next_r <= next_r + 1'b1;
      end
      if (beat_take && o_beat_index == BEAT_IDX_W'(OPBUF_BEATS - 1)) active_r <= 1'b0;
    end
  end

  // beats wait here for the spill unit
  wdw_rev_fifo #(
      .WIDTH(BEAT_IDX_W + DATA_W),
      .DEPTH(BEATS_DEPTH)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (stage_valid_r),
      .i_data ({stage_index_r, stage_read_r ? i_rd_data : DATA_W'(0)}),
      .i_pop  (beat_take),
      .o_valid(o_beat_valid),
      .o_data (fifo_data),
      .o_count(fifo_count)
  );

  assign beat_take = o_beat_valid && i_beat_ready;
  assign o_beat_slot = slot_r;
  assign o_beat_index = fifo_data[DATA_W+:BEAT_IDX_W];
  assign o_beat_data = fifo_data[DATA_W-1:0];
  assign o_beat_words = words_r;
  assign o_beat_fresh = fresh_r;

`ifndef SYNTHESIS
  logic                  load_open_r;
  logic [    SLOT_W-1:0] load_slot_r;
  logic [BEAT_IDX_W-1:0] load_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_open_r <= 1'b0;
      load_slot_r <= '0;
      load_next_r <= '0;
    end else if (i_load_valid && i_load_ready) begin
      load_open_r <= (i_load_index != BEAT_IDX_W'(OPBUF_BEATS - 1));
      load_slot_r <= i_load_slot;
      load_next_r <= i_load_index + 1'b1;
    end
  end

  // A slot whose entry is read or loaded has no request, load, flush or clear under way.
  function automatic logic drained(logic [SLOT_W-1:0] slot);
    logic quiet;
    quiet = !i_loading[slot] && !(i_rev_valid && i_rev.slot == slot) &&
        !(i_flush_valid && i_flush_slot == slot);
    for (int entry = 0; entry < REQ_ENTRIES; entry++) begin
      if (i_table_valid[entry] && i_table[entry].slot == slot) quiet = 1'b0;
    end
    return quiet;
  endfunction

  a_read_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> drained(slot_r))
  else $error("wdw_rev_spill: slot %0d in use while its entry is read out", slot_r);

  a_load_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_load_valid || load_open_r) |-> drained(
      load_open_r ? load_slot_r : i_load_slot
  ))
  else $error("wdw_rev_spill: slot in use while its entry is loaded");

  a_load_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && (i_load_valid || load_open_r) |->
      slot_r != (load_open_r ? load_slot_r : i_load_slot))
  else $error("wdw_rev_spill: entry loaded while it is read out");

  a_load_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid |-> (load_open_r ? (i_load_slot == load_slot_r && i_load_index == load_next_r) :
                                      i_load_index == '0))
  else $error("wdw_rev_spill: load beats out of order");

  a_read_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid && !o_read_ready |=> i_read_valid && $stable(
      i_read_slot
  ))
  else $error("wdw_rev_spill: read request changed while waiting");

  a_load_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid && !i_load_ready |=> i_load_valid && $stable(
      {i_load_slot, i_load_index}
  ))
  else $error("wdw_rev_spill: load beat changed while waiting");

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      {o_beat_slot, o_beat_index, o_beat_data, o_beat_words, o_beat_fresh}
  ))
  else $error("wdw_rev_spill: beat changed while stalled");

  a_beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r |-> stage_index_r == BEAT_IDX_W'(next_r - 1'b1))
  else $error("wdw_rev_spill: beat issued out of order");

  a_quiet_in_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_enable |-> !o_read_ready && !o_beat_valid && !o_rd_en)
  else $error("wdw_rev_spill: transfer during the scrub");
`endif

endmodule
