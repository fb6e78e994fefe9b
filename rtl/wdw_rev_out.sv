module wdw_rev_out
  import wdw_pkg::*;
  import wdw_rev_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic [NUM_CTX-1:0]                i_push,
    input  logic [ WORD_W-1:0]                i_word,
    input  logic                              i_last,
    output logic [NUM_CTX-1:0][OUT_CNT_W-1:0] o_free,

    input  dest_e              i_job_dest,
    input  logic               i_job_little_endian,
    input  logic  [SLOT_W-1:0] i_job_slot,
    input  logic               i_job_discard,
    input  logic               i_wr_granted,
    output logic               o_job_idle,
    input  logic  [SLOT_W-1:0] i_setup_slot,
    input  logic               i_setup_discard,
    output logic               o_setup_idle,

    output logic       o_wr_valid,
    input  logic       i_wr_ready,
    output dma_wdata_t o_wr_data,

    output logic                   o_rev_word_valid,
    input  logic                   i_rev_word_ready,
    output rev_word_t              o_rev_word,
    input  logic                   i_want_valid,
    input  logic      [SLOT_W-1:0] i_want_slot,

    output logic      o_bits_valid,
    input  logic      i_bits_ready,
    output bit_word_t o_bits,

    output logic                o_cap_valid,
    input  logic                i_cap_ready,
    output logic [  SLOT_W-1:0] o_cap_slot,
    output logic [BEAT_IDX_W:0] o_cap_beat,
    output logic [  DATA_W-1:0] o_cap_data,
    output logic                o_cap_last
);

  typedef enum logic [1:0] {
    OWN_NONE  = 2'd0,
    OWN_JOB   = 2'd1,
    OWN_SETUP = 2'd2
  } owner_e;

  localparam int unsigned BEAT_WORDS = 4;

  logic   [   NUM_CTX-1:0]                fifo_valid;
  logic   [   NUM_CTX-1:0][     WORD_W:0] fifo_data;
  logic   [   NUM_CTX-1:0]                fifo_pop;
  logic   [   NUM_CTX-1:0][OUT_CNT_W-1:0] fifo_count;
  logic   [   NUM_CTX-1:0]                fifo_clear;
  owner_e                                 owner_r;
  owner_e                                 owner;
  logic   [BEAT_WORDS-1:0][   WORD_W-1:0] gather_r;
  logic   [           1:0]                gather_count_r;
  logic                                   beat_valid_r;
  logic   [    DATA_W-1:0]                beat_r;
  logic                                   beat_last_r;
  logic                                   gather_pop;
  logic                                   job_word_valid;
  logic   [    WORD_W-1:0]                job_word;
  logic                                   job_word_last;
  logic   [BEAT_WORDS-1:0][   WORD_W-1:0] beat_words;
  logic   [BEAT_WORDS-2:0][   WORD_W-1:0] cap_words_r;
  logic   [           1:0]                cap_count_r;
  logic   [  BEAT_IDX_W:0]                cap_beat_r;
  logic                                   cap_valid_r;
  logic                                   port_valid;
  logic                                   port_take;
  logic                                   job_wanted;
  logic                                   setup_wanted;

  assign fifo_clear[CTX_JOB]   = i_job_discard;
  assign fifo_clear[CTX_SETUP] = i_setup_discard;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_fifo
    wdw_rev_fifo #(
        .WIDTH(WORD_W + 1),
        .DEPTH(OUT_FIFO_DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(fifo_clear[ctx]),
        .i_push (i_push[ctx]),
        .i_data ({i_last, i_word}),
        .i_pop  (fifo_pop[ctx]),
        .o_valid(fifo_valid[ctx]),
        .o_data (fifo_data[ctx]),
        .o_count(fifo_count[ctx])
    );
    assign o_free[ctx] = OUT_CNT_W'(OUT_FIFO_DEPTH) - fifo_count[ctx];
  end

  assign job_word_valid = fifo_valid[CTX_JOB];
  assign job_word = fifo_data[CTX_JOB][WORD_W-1:0];
  assign job_word_last = fifo_data[CTX_JOB][WORD_W];

  // forward port, held by one stream from its first word to its last, and open only to the slot
  // whose load the forward converter is running
  assign job_wanted = i_want_valid && (i_job_slot == i_want_slot);
  assign setup_wanted = i_want_valid && (i_setup_slot == i_want_slot);

  always_comb begin
    owner = owner_r;
    if (owner_r == OWN_NONE) begin
      if (job_word_valid && i_job_dest == DEST_FWD && !i_job_discard && job_wanted) owner = OWN_JOB;
      else if (fifo_valid[CTX_SETUP] && !i_setup_discard && setup_wanted) owner = OWN_SETUP;
    end
  end

  // every forwarded stream is also kept as the slot's latest operand, four words to a beat, and
  // the port waits while a finished beat has not yet been written
  always_comb begin
    port_valid = 1'b0;
    o_rev_word = '0;
    case (owner)
      OWN_JOB: begin
        port_valid = job_word_valid;
        o_rev_word.slot = i_job_slot;
        o_rev_word.data = job_word;
        o_rev_word.last = job_word_last;
      end
      OWN_SETUP: begin
        port_valid = fifo_valid[CTX_SETUP];
        o_rev_word.slot = i_setup_slot;
        o_rev_word.data = fifo_data[CTX_SETUP][WORD_W-1:0];
        o_rev_word.last = fifo_data[CTX_SETUP][WORD_W];
      end
      default: ;
    endcase
  end

  assign o_rev_word_valid = port_valid && i_want_valid && (o_rev_word.slot == i_want_slot)
      && !(cap_valid_r && cap_count_r == 2'd3);
  assign port_take = o_rev_word_valid && i_rev_word_ready;

  assign o_bits_valid = job_word_valid && (i_job_dest == DEST_BITS);
  assign o_bits.slot = i_job_slot;
  assign o_bits.data = job_word;
  assign o_bits.last = job_word_last;

  assign gather_pop = job_word_valid && (i_job_dest == DEST_DMA) && i_wr_granted &&
      (!beat_valid_r || i_wr_ready);

  always_comb begin
    fifo_pop = '0;
    case (i_job_dest)
      DEST_DMA:  fifo_pop[CTX_JOB] = gather_pop;
      DEST_FWD:  fifo_pop[CTX_JOB] = (owner == OWN_JOB) && port_take;
      DEST_BITS: fifo_pop[CTX_JOB] = o_bits_valid && i_bits_ready;
      default:   fifo_pop[CTX_JOB] = job_word_valid;
    endcase
    fifo_pop[CTX_SETUP] = (owner == OWN_SETUP) && port_take;
  end

  always_comb begin
    for (int word = 0; word < BEAT_WORDS; word++) begin
      logic [WORD_W-1:0] source;
      source = (word == BEAT_WORDS - 1) ? job_word : gather_r[word];
      beat_words[word] = i_job_little_endian ? source : swap_bytes(source);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_r        <= OWN_NONE;
      gather_count_r <= '0;
      beat_valid_r   <= 1'b0;
      beat_last_r    <= 1'b0;
    end else begin
      owner_r <= owner;
      if (port_take && o_rev_word.last) owner_r <= OWN_NONE;
      if ((owner == OWN_JOB && i_job_discard) || (owner == OWN_SETUP && i_setup_discard)) begin
        owner_r <= OWN_NONE;
      end

      if (beat_valid_r && i_wr_ready) beat_valid_r <= 1'b0;
      if (i_job_discard) begin
        gather_count_r <= '0;
      end else if (gather_pop) begin
        gather_r[gather_count_r] <= job_word;
        gather_count_r <= gather_count_r + 1'b1;
        if (gather_count_r == 2'd3) begin
          beat_valid_r <= 1'b1;
          beat_r       <= beat_words;
          beat_last_r  <= job_word_last;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_count_r <= '0;
      cap_beat_r  <= '0;
      cap_valid_r <= 1'b0;
      o_cap_slot  <= '0;
      o_cap_beat  <= '0;
      o_cap_last  <= 1'b0;
    end else begin
      if (cap_valid_r && i_cap_ready) cap_valid_r <= 1'b0;
      if ((owner == OWN_JOB && i_job_discard) || (owner == OWN_SETUP && i_setup_discard)) begin
        cap_count_r <= '0;
        cap_beat_r  <= '0;
      end else if (port_take) begin
        if (cap_count_r == 2'd3 || o_rev_word.last) begin
          cap_valid_r <= 1'b1;
          o_cap_slot  <= o_rev_word.slot;
          o_cap_beat  <= cap_beat_r;
          o_cap_last  <= o_rev_word.last;
          cap_count_r <= '0;
          cap_beat_r  <= o_rev_word.last ? '0 : cap_beat_r + 1'b1;
        end else begin
          cap_count_r <= cap_count_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (port_take) begin
      if (cap_count_r != 2'd3) cap_words_r[cap_count_r] <= o_rev_word.data;
      if (cap_count_r == 2'd3 || o_rev_word.last) begin
        for (int word = 0; word < BEAT_WORDS; word++) begin
          if (word < int'(cap_count_r)) begin
            o_cap_data[WORD_W*(BEAT_WORDS-1-word)+:WORD_W] <= cap_words_r[word];
          end else if (word == int'(cap_count_r)) begin
            o_cap_data[WORD_W*(BEAT_WORDS-1-word)+:WORD_W] <= o_rev_word.data;
          end else begin
            o_cap_data[WORD_W*(BEAT_WORDS-1-word)+:WORD_W] <= '0;
          end
        end
      end
    end
  end

  assign o_cap_valid = cap_valid_r;

  assign o_wr_valid = beat_valid_r;
  assign o_wr_data.data = beat_r;
  assign o_wr_data.last = beat_last_r;

  assign o_job_idle = !fifo_valid[CTX_JOB] && (gather_count_r == '0) && !beat_valid_r &&
      (owner_r != OWN_JOB);
  assign o_setup_idle = !fifo_valid[CTX_SETUP] && (owner_r != OWN_SETUP);

`ifndef SYNTHESIS
  // a word is withdrawn only when the forward converter stops wanting its slot, which it does
  // in the cycle the slot is flushed
  a_rev_word_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rev_word_valid && !i_rev_word_ready |=>
      (o_rev_word_valid && $stable(
      o_rev_word
  )) || !(i_want_valid && i_want_slot == $past(
      o_rev_word.slot
  )))
  else $error("wdw_rev_out: rev_word changed while stalled");

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(
      o_wr_data
  ))
  else $error("wdw_rev_out: write beat changed while stalled");
`endif

endmodule
