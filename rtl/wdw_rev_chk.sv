module wdw_rev_chk
  import wdw_pkg::*;
  import wdw_rev_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    input  logic      i_fwd_word_valid,
    output logic      o_fwd_word_ready,
    // operands arrive in numeric order whatever their byte order, so the flag is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  fwd_word_t i_fwd_word,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_chk_valid,
    output ld_done_t  o_chk,

    output logic                  o_kcmd_valid,
    output krd_cmd_t              o_kcmd,
    input  logic                  i_kcmd_ready,
    output logic                  o_kabort,
    input  logic                  i_key_valid,
    input  logic     [WORD_W-1:0] i_key_word,
    output logic                  o_key_pop,

    output logic                                 o_ob_wr_en,
    output logic [OPBUF_ADDR_W-1:0]              o_ob_wr_addr,
    output logic [      DATA_W-1:0]              o_ob_wr_data,
    output logic [   NUM_SLOTS-1:0][OB_WORD_W:0] o_ob_words,

    input  logic                 i_cap_valid,
    output logic                 o_cap_ready,
    input  logic [   SLOT_W-1:0] i_cap_slot,
    input  logic [ BEAT_IDX_W:0] i_cap_beat,
    input  logic [   DATA_W-1:0] i_cap_data,
    input  logic                 i_cap_last,
    input  logic [NUM_SLOTS-1:0] i_hold,
    output logic [NUM_SLOTS-1:0] o_fresh,
    input  logic [NUM_SLOTS-1:0] i_consume,

    input  logic                  i_put_valid,
    output logic                  o_put_ready,
    input  logic [    SLOT_W-1:0] i_put_slot,
    input  logic [BEAT_IDX_W-1:0] i_put_beat,
    input  logic [    DATA_W-1:0] i_put_data,
    input  logic [   OB_WORD_W:0] i_put_words,
    input  logic                  i_put_fresh,
    output logic [ NUM_SLOTS-1:0] o_loading,

    input logic              i_flush_valid,
    input logic [SLOT_W-1:0] i_flush_slot
);

  localparam int unsigned BEAT_WORDS = 4;

  logic                               in_load_r;
  logic [    SLOT_W-1:0]              load_slot_r;
  logic [  BEAT_IDX_W:0]              beat_r;
  logic                               armed_r;
  logic                               decided_r;
  logic                               below_r;
  logic                               zero_r;
  logic [BEAT_WORDS-1:0][ WORD_W-1:0] key_r;
  logic [           2:0]              key_count_r;
  logic [ NUM_SLOTS-1:0][OB_WORD_W:0] ob_words_r;
  logic [ NUM_SLOTS-1:0]              clear_pending_r;
  logic                               clearing_r;
  logic [    SLOT_W-1:0]              clear_slot_r;
  logic [BEAT_IDX_W-1:0]              clear_beat_r;

  logic                               checked;
  logic                               new_load;
  logic                               stray;
  logic                               accept;
  logic                               flush_load;
  logic [  BEAT_IDX_W:0]              beat_index;
  logic [BEAT_WORDS-1:0][ WORD_W-1:0] value;
  logic                               beat_decided;
  logic                               beat_below;
  logic                               final_below;
  logic                               final_zero;
  logic [    SLOT_W-1:0]              next_clear;
  logic                               cap_take;
  logic                               cap_store;
  logic                               beat_store;
  logic [ NUM_SLOTS-1:0]              fresh_r;
  logic                               any_clear;
  logic [ NUM_SLOTS-1:0]              clear_hit;
  logic                               put_turn_r;
  logic                               put_open;
  logic                               put_take;
  logic                               cap_open;
  logic                               fwd_open;

  assign checked = i_fwd_word.check != CHK_NONE;
  assign new_load = i_fwd_word.first;
  assign stray = !new_load && !in_load_r;
  assign flush_load = i_flush_valid && in_load_r && (i_flush_slot == load_slot_r);
  assign beat_index = new_load ? '0 : beat_r;

  // key words for the range check, most significant first
  always_comb begin
    o_kcmd = '0;
    o_kcmd.handle = i_fwd_word.key;
    o_kcmd.comp = i_fwd_word.comp;
    o_kcmd.start = 7'(class_words(i_fwd_word.cls) - 1'b1);
    o_kcmd.count = class_words(i_fwd_word.cls);
    o_kcmd.descending = 1'b1;
  end

  assign o_kcmd_valid = i_enable && i_fwd_word_valid && new_load && checked && !armed_r &&
      !clearing_r;
  assign o_key_pop = armed_r && i_key_valid && (key_count_r != 3'd4);
  assign o_kabort = flush_load && armed_r;

  // A restore write and the converter's own writes take turns on the write port, so neither
  // waits more than one cycle for a beat while the other streams.
  assign put_open = i_enable && i_put_valid && !clearing_r && !clear_pending_r[i_put_slot];
  assign cap_open = i_enable && !clearing_r && !clear_pending_r[i_cap_slot];
  assign fwd_open = i_enable && i_fwd_word_valid && !clearing_r &&
      !clear_pending_r[i_fwd_word.slot] &&
      (stray || !checked || (armed_r && key_count_r == 3'd4));
  assign put_take = put_open && (put_turn_r || !((i_cap_valid && cap_open) || fwd_open));
  assign o_put_ready = put_take;

  assign o_cap_ready = cap_open && !put_take;
  assign cap_take = i_cap_valid && o_cap_ready;
  assign cap_store = cap_take && !i_hold[i_cap_slot] && !i_cap_beat[BEAT_IDX_W];
  assign beat_store = accept && !stray && !beat_index[BEAT_IDX_W] && !i_hold[i_fwd_word.slot];

  assign accept = fwd_open && !cap_take && !put_take;
  assign o_fwd_word_ready = accept;

  // beat compare
  always_comb begin
    for (int word = 0; word < BEAT_WORDS; word++) begin
      value[word] = i_fwd_word.data[WORD_W*(BEAT_WORDS-1-word)+:WORD_W];
    end
    beat_decided = 1'b0;
    beat_below   = 1'b0;
    for (int word = 0; word < BEAT_WORDS; word++) begin
      if (!beat_decided && value[word] != key_r[word]) begin
        beat_decided = 1'b1;
        beat_below   = value[word] < key_r[word];
      end
    end
    final_below = (decided_r && !new_load) ? below_r : beat_below;
    final_zero  = (new_load || zero_r) && (i_fwd_word.data == '0);
  end

  // operand buffer write
  always_comb begin
    o_ob_wr_en   = clearing_r || put_take || cap_store || beat_store;
    o_ob_wr_addr = {i_fwd_word.slot, beat_index[BEAT_IDX_W-1:0]};
    o_ob_wr_data = i_fwd_word.data;
    if (clearing_r) begin
      o_ob_wr_addr = {clear_slot_r, clear_beat_r};
      o_ob_wr_data = '0;
    end else if (put_take) begin
      o_ob_wr_addr = {i_put_slot, i_put_beat};
      o_ob_wr_data = i_put_data;
    end else if (cap_take) begin
      o_ob_wr_addr = {i_cap_slot, i_cap_beat[BEAT_IDX_W-1:0]};
      o_ob_wr_data = i_cap_data;
    end
  end

  assign o_ob_words = ob_words_r;
  assign o_fresh = fresh_r;

  // slots with a load or capture under way, for the spill port's checks
  always_comb begin
    o_loading = '0;
    if (in_load_r) o_loading[load_slot_r] = 1'b1;
    if (i_fwd_word_valid) o_loading[i_fwd_word.slot] = 1'b1;
    if (i_cap_valid) o_loading[i_cap_slot] = 1'b1;
  end

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      clear_hit[slot] = i_flush_valid && i_flush_slot == SLOT_W'(slot);
    end
  end

  always_comb begin
    any_clear  = |clear_pending_r;
    next_clear = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (clear_pending_r[slot]) next_clear = SLOT_W'(slot);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_load_r       <= 1'b0;
      load_slot_r     <= '0;
      beat_r          <= '0;
      armed_r         <= 1'b0;
      decided_r       <= 1'b0;
      below_r         <= 1'b0;
      zero_r          <= 1'b0;
      key_count_r     <= '0;
      ob_words_r      <= '0;
      fresh_r         <= '0;
      clear_pending_r <= '0;
      clearing_r      <= 1'b0;
      clear_slot_r    <= '0;
      clear_beat_r    <= '0;
      put_turn_r      <= 1'b0;
      o_chk_valid     <= 1'b0;
      o_chk           <= '0;
    end else begin
      o_chk_valid <= 1'b0;
      if (o_kcmd_valid && i_kcmd_ready) armed_r <= 1'b1;
      if (o_key_pop) begin
        key_r[key_count_r[1:0]] <= i_key_word;
        key_count_r <= key_count_r + 1'b1;
      end

      if (accept && !stray) begin
        in_load_r   <= !i_fwd_word.last;
        load_slot_r <= i_fwd_word.slot;
        beat_r      <= beat_index + 1'b1;
        if (beat_store) begin
          ob_words_r[i_fwd_word.slot] <= (OB_WORD_W + 1)'({beat_index, 2'b00}) + (OB_WORD_W + 1)'(4);
          if (i_fwd_word.last && i_fwd_word.to_bits) fresh_r[i_fwd_word.slot] <= 1'b1;
        end
        if (checked) begin
          key_count_r <= '0;
          decided_r   <= (decided_r && !new_load) || beat_decided;
          below_r     <= final_below;
          zero_r      <= final_zero;
        end
        if (i_fwd_word.last) begin
          armed_r <= 1'b0;
          o_chk_valid <= checked;
          o_chk.slot <= i_fwd_word.slot;
          o_chk.dst <= '0;
          o_chk.range_fail  <= (i_fwd_word.check == CHK_SCALAR) ? (!final_below || final_zero) :
                                                                  !final_below;
        end
      end

      if (cap_store) begin
        ob_words_r[i_cap_slot] <= (OB_WORD_W + 1)'({i_cap_beat, 2'b00}) + (OB_WORD_W + 1)'(4);
        if (i_cap_last) fresh_r[i_cap_slot] <= 1'b1;
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (i_consume[slot]) fresh_r[slot] <= 1'b0;
      end

      // restored entry
      put_turn_r <= put_open && !put_take;
      if (put_take && i_put_beat == BEAT_IDX_W'(OPBUF_BEATS - 1)) begin
        ob_words_r[i_put_slot] <= i_put_words;
        fresh_r[i_put_slot] <= i_put_fresh;
      end

      // flush or clear drops the slot's operand, and a flush also a load of it in progress
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (clear_hit[slot]) begin
          fresh_r[slot] <= 1'b0;
          ob_words_r[slot] <= '0;
          clear_pending_r[slot] <= 1'b1;
        end
      end
      if (flush_load) begin
        in_load_r   <= 1'b0;
        armed_r     <= 1'b0;
        key_count_r <= '0;
      end

      if (clearing_r) begin
        clear_beat_r <= clear_beat_r + 1'b1;
        if (clear_beat_r == BEAT_IDX_W'(OPBUF_BEATS - 1)) clearing_r <= 1'b0;
      end else if (any_clear) begin
        clearing_r <= 1'b1;
        clear_slot_r <= next_clear;
        clear_beat_r <= '0;
        clear_pending_r[next_clear] <= clear_hit[next_clear];
      end
    end
  end

`ifndef SYNTHESIS
  a_one_load_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fwd_word_valid && in_load_r && !i_fwd_word.first |-> i_fwd_word.slot == load_slot_r)
  else $error("wdw_rev_chk: beats of two loads interleaved");

  a_load_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fwd_word_valid && i_fwd_word.first && !flush_load |-> !in_load_r)
  else $error("wdw_rev_chk: new load before the last beat of the previous one");
`endif

endmodule
