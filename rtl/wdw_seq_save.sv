module wdw_seq_save
  import wdw_pkg::*;
  import wdw_prog_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // read-out of a parked context
    input  logic              i_save_valid,
    output logic              o_save_ready,
    input  logic [SLOT_W-1:0] i_save_slot,
    output logic              o_save_word_valid,
    input  logic              i_save_word_ready,
    output logic [SLOT_W-1:0] o_save_word_slot,
    output logic              o_save_word_last,
    output logic [DATA_W-1:0] o_save_word,

    // load of a saved context into a free slot
    input  logic              i_load_valid,
    output logic              o_load_ready,
    input  logic [SLOT_W-1:0] i_load_slot,
    input  logic [ GEN_W-1:0] i_load_gen,
    input  logic [DATA_W-1:0] i_load_word,

    // contexts
    input  logic        [    NUM_SLOTS-1:0]       i_parked,
    input  logic        [    NUM_SLOTS-1:0]       i_free,
    input  ctx_regs_t   [    NUM_SLOTS-1:0]       i_regs,
    input  bits_regs_t  [    NUM_SLOTS-1:0]       i_buffer_regs,
    input  ctx_parked_t [    NUM_SLOTS-1:0]       i_parked_op,
    output logic        [    NUM_SLOTS-1:0]       o_save_rd_en,
    output logic        [BUFFER_ADDR_W-1:0]       o_save_rd_addr,
    input  logic        [    NUM_SLOTS-1:0][63:0] i_save_rd_data,
    output logic        [    NUM_SLOTS-1:0]       o_load,
    output ctx_regs_t                             o_load_regs,
    output bits_regs_t                            o_load_buffer_regs,
    output ctx_parked_t                           o_load_parked_op,
    output logic        [    NUM_SLOTS-1:0]       o_load_wr_en,
    output logic        [BUFFER_ADDR_W-1:0]       o_load_wr_addr,
    output logic        [             63:0]       o_load_wr_data,
    output logic        [    NUM_SLOTS-1:0]       o_loading
);

  localparam logic [CTX_INDEX_W-1:0] LAST_WORD = CTX_INDEX_W'(CTX_WORDS - 1);
  localparam logic [CTX_INDEX_W-1:0] BITS_WORD = CTX_INDEX_W'(CTX_HEAD_WORDS - 1);

  // buffer words take four steps each: read the high entry, read the low one, take it, send
  typedef enum logic [1:0] {
    SV_READ_HIGH = 2'd0,
    SV_READ_LOW  = 2'd1,
    SV_TAKE_LOW  = 2'd2,
    SV_SEND      = 2'd3
  } save_step_e;

  logic                                  save_busy_r;
  logic              [       SLOT_W-1:0] save_slot_r;
  logic              [  CTX_INDEX_W-1:0] save_index_r;
  save_step_e                            save_step_r;
  logic              [             63:0] high_r;
  logic              [             63:0] low_r;
  logic                                  out_valid_r;
  logic                                  out_last_r;
  logic              [       SLOT_W-1:0] out_slot_r;
  logic              [       DATA_W-1:0] out_r;

  logic                                  out_free;
  logic                                  save_take;
  logic                                  head_send;
  logic                                  buffer_send;
  logic              [       DATA_W-1:0] head_word;
  logic              [BUFFER_ADDR_W-1:0] entry;
  logic              [             63:0] entry_data;
  logic                                  entry_used;
  ctx_regs_t                             regs;
  bits_regs_t                            buffer_regs;
  ctx_word_job_t                         job_word;
  ctx_word_addr_t                        addr_word;
  ctx_word_program_t                     program_word;
  ctx_word_bits_t                        bits_word;

  assign o_save_ready = i_rst_n && !save_busy_r;
  assign save_take    = i_save_valid && o_save_ready;
  assign out_free     = !out_valid_r || i_save_word_ready;

  // header words of the slot being saved
  assign regs         = i_regs[save_slot_r];
  assign buffer_regs  = i_buffer_regs[save_slot_r];

  always_comb begin
    job_word            = '0;
    job_word.status     = regs.status;
    job_word.sys        = regs.job.sys;
    job_word.exp_bits   = regs.job.exp_bits;
    job_word.key_handle = regs.job.key_handle;
    job_word.flags      = regs.job.flags;
    job_word.rid        = regs.job.rid;
    job_word.tenant     = regs.job.tenant;
    job_word.job_queue  = regs.job.queue;
    job_word.op         = regs.job.op;
    job_word.cls        = regs.job.cls;
    job_word.seg_mask   = regs.job.seg_mask;
    job_word.gen        = regs.job.gen;
    job_word.slot       = regs.job.slot;

    addr_word.out_addr  = regs.job.out_addr;
    addr_word.in_addr   = regs.job.in_addr;

    program_word        = '0;
    program_word.parked = i_parked_op[save_slot_r];
    program_word.flow   = regs.flow;

    bits_word           = '0;
    bits_word.buffer    = buffer_regs;
    bits_word.bitreg    = regs.bitreg;

    case (save_index_r[1:0])
      2'd0:    head_word = job_word;
      2'd1:    head_word = addr_word;
      2'd2:    head_word = program_word;
      default: head_word = bits_word;
    endcase
  end

  // The data of an entry arrives in the step after its read. Entries that no stream wrote may
  // hold an earlier job's bits, so they are sent as zero.
  assign entry = {
    save_index_r[BUFFER_ADDR_W-2:0] - (BUFFER_ADDR_W - 1)'(CTX_HEAD_WORDS),
    save_step_r != SV_READ_HIGH
  };
  assign entry_used = {1'b0, entry[BUFFER_ADDR_W-1:1], save_step_r == SV_TAKE_LOW}
      < buffer_regs.ram_words;
  assign entry_data = entry_used ? i_save_rd_data[save_slot_r] : '0;

  assign head_send = save_busy_r && save_index_r <= BITS_WORD && out_free;
  assign buffer_send = save_busy_r && save_index_r > BITS_WORD && save_step_r == SV_SEND
      && out_free;

  always_comb begin
    o_save_rd_en   = '0;
    o_save_rd_addr = entry;
    if (save_busy_r && save_index_r > BITS_WORD
        && (save_step_r == SV_READ_HIGH || save_step_r == SV_READ_LOW)) begin
      o_save_rd_en[save_slot_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      save_busy_r  <= 1'b0;
      save_slot_r  <= '0;
      save_index_r <= '0;
      save_step_r  <= SV_READ_HIGH;
      high_r       <= '0;
      low_r        <= '0;
      out_valid_r  <= 1'b0;
      out_last_r   <= 1'b0;
      out_slot_r   <= '0;
      out_r        <= '0;
    end else begin
      if (out_valid_r && i_save_word_ready) out_valid_r <= 1'b0;

      if (save_take) begin
        save_busy_r  <= 1'b1;
        save_slot_r  <= i_save_slot;
        save_index_r <= '0;
        save_step_r  <= SV_READ_HIGH;
      end

      if (head_send) begin
        out_valid_r  <= 1'b1;
        out_last_r   <= 1'b0;
        out_slot_r   <= save_slot_r;
        out_r        <= head_word;
        save_index_r <= save_index_r + 1'b1;
      end

      // buffer entries are read one cycle before their data is taken
      if (save_busy_r && save_index_r > BITS_WORD) begin
        case (save_step_r)
          SV_READ_HIGH: save_step_r <= SV_READ_LOW;
          SV_READ_LOW: begin
            high_r      <= entry_data;
            save_step_r <= SV_TAKE_LOW;
          end
          SV_TAKE_LOW: begin
            low_r       <= entry_data;
            save_step_r <= SV_SEND;
          end
          default: begin
            if (buffer_send) begin
              out_valid_r  <= 1'b1;
              out_last_r   <= save_index_r == LAST_WORD;
              out_slot_r   <= save_slot_r;
              out_r        <= {high_r, low_r};
              save_index_r <= save_index_r + 1'b1;
              save_step_r  <= SV_READ_HIGH;
              if (save_index_r == LAST_WORD) save_busy_r <= 1'b0;
            end
          end
        endcase
      end
    end
  end

  assign o_save_word_valid = out_valid_r;
  assign o_save_word_slot  = out_slot_r;
  assign o_save_word_last  = out_last_r;
  assign o_save_word       = out_r;

  // load: three header words are staged, the fourth loads the context, then the buffer entries
  // are written two a word
  logic                                load_busy_r;
  logic              [     SLOT_W-1:0] load_slot_r;
  logic              [      GEN_W-1:0] load_gen_r;
  logic              [CTX_INDEX_W-1:0] load_index_r;
  logic                                load_low_r;
  // the old generation and the reserved bits are dropped at the load
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_word_job_t                       load_job_r;
  ctx_word_program_t                   load_program_r;
  ctx_word_bits_t                      load_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_word_addr_t                      load_addr_r;
  logic              [           63:0] load_low_data_r;

  logic                                load_take;
  logic              [     SLOT_W-1:0] load_slot;
  logic              [      GEN_W-1:0] load_gen;
  logic              [      SEG_W-1:0] old_lead;
  logic              [      SEG_W-1:0] new_lead;
  logic              [   NUM_SEGS-1:0] shape;

  assign o_load_ready = i_rst_n && !load_low_r;
  assign load_take = i_load_valid && o_load_ready;
  assign load_slot = load_busy_r ? load_slot_r : i_load_slot;
  assign load_gen = load_busy_r ? load_gen_r : i_load_gen;
  assign load_bits = i_load_word;

  // The job is re-based to its new slot: the slot and generation come with the load, and the
  // segment mask keeps its shape from the new lead segment.
  assign old_lead = load_job_r.slot[SLOT_W-1:1];
  assign new_lead = load_slot[SLOT_W-1:1];
  assign shape = load_job_r.seg_mask >> old_lead;

  always_comb begin
    o_load_regs                = '0;
    o_load_regs.job.slot       = load_slot;
    o_load_regs.job.gen        = load_gen;
    o_load_regs.job.seg_mask   = shape << new_lead;
    o_load_regs.job.cls        = load_job_r.cls;
    o_load_regs.job.op         = load_job_r.op;
    o_load_regs.job.queue      = load_job_r.job_queue;
    o_load_regs.job.tenant     = load_job_r.tenant;
    o_load_regs.job.rid        = load_job_r.rid;
    o_load_regs.job.flags      = load_job_r.flags;
    o_load_regs.job.key_handle = load_job_r.key_handle;
    o_load_regs.job.exp_bits   = load_job_r.exp_bits;
    o_load_regs.job.in_addr    = load_addr_r.in_addr;
    o_load_regs.job.out_addr   = load_addr_r.out_addr;
    o_load_regs.job.sys        = load_job_r.sys;
    o_load_regs.status         = load_job_r.status;
    o_load_regs.flow           = load_program_r.flow;
    o_load_regs.bitreg         = load_bits.bitreg;
    o_load_buffer_regs         = load_bits.buffer;
    o_load_parked_op           = load_program_r.parked;
  end

  always_comb begin
    o_load = '0;
    if (load_take && load_busy_r && load_index_r == BITS_WORD) o_load[load_slot_r] = 1'b1;
  end

  // a buffer word writes its high entry as it is taken and its low entry in the next cycle
  always_comb begin
    o_load_wr_en = '0;
    o_load_wr_addr = {
      load_index_r[BUFFER_ADDR_W-2:0] - (BUFFER_ADDR_W - 1)'(CTX_HEAD_WORDS), load_low_r
    };
    o_load_wr_data = load_low_r ? load_low_data_r : i_load_word[DATA_W-1:64];
    if (load_low_r || (load_take && load_busy_r && load_index_r > BITS_WORD)) begin
      o_load_wr_en[load_slot_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_busy_r     <= 1'b0;
      load_slot_r     <= '0;
      load_gen_r      <= '0;
      load_index_r    <= '0;
      load_low_r      <= 1'b0;
      load_job_r      <= '0;
      load_addr_r     <= '0;
      load_program_r  <= '0;
      load_low_data_r <= '0;
    end else begin
      if (load_low_r) begin
        load_low_r   <= 1'b0;
        load_index_r <= load_index_r + 1'b1;
        if (load_index_r == LAST_WORD) load_busy_r <= 1'b0;
      end

      if (load_take) begin
        load_busy_r <= 1'b1;
        load_slot_r <= load_slot;
        load_gen_r  <= load_gen;
        case (load_busy_r ? load_index_r : '0)
          CTX_INDEX_W'(0): load_job_r <= i_load_word;
          CTX_INDEX_W'(1): load_addr_r <= i_load_word;
          CTX_INDEX_W'(2): load_program_r <= i_load_word;
          default: ;
        endcase
        if (load_busy_r && load_index_r > BITS_WORD) begin
          load_low_r      <= 1'b1;
          load_low_data_r <= i_load_word[63:0];
        end else begin
          load_index_r <= load_busy_r ? load_index_r + 1'b1 : CTX_INDEX_W'(1);
        end
      end
    end
  end

  always_comb begin
    o_loading = '0;
    if (load_busy_r) o_loading[load_slot_r] = 1'b1;
  end

`ifndef SYNTHESIS
  a_save_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) save_take |-> i_parked[i_save_slot])
  else $error("wdw_seq_save: slot %0d saved while it is not parked", i_save_slot);

  a_save_stays_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) save_busy_r |-> i_parked[save_slot_r])
  else $error("wdw_seq_save: slot %0d left its parked state during its save", save_slot_r);

  a_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_take && !load_busy_r |-> i_free[i_load_slot])
  else $error("wdw_seq_save: context loaded into slot %0d, which is not free", i_load_slot);

  a_load_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_take && load_busy_r |-> i_load_slot == load_slot_r && i_load_gen == load_gen_r)
  else $error("wdw_seq_save: load changed slot before its last word");

  a_load_not_saved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_busy_r && save_busy_r |-> load_slot_r != save_slot_r)
  else $error("wdw_seq_save: one slot saved and loaded at once");

  // the saved job keeps its shape, and the half of a split sign is named by its pair
  a_load_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_load != '0) |-> $countones(
      shape << new_lead
  ) == $countones(
      load_job_r.seg_mask
  ) && (load_job_r.seg_mask == (shape << old_lead)))
  else $error("wdw_seq_save: context loaded into a slot of another shape");

  a_load_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_load != '0) && (load_job_r.op == OP_RSA_SIGN
       || (load_job_r.op == OP_KEY_SETUP && key_type_e'(load_job_r.flags[7:4]) == KT_RSA_CRT))
      |-> load_slot_r[SLOT_W-1] == load_job_r.slot[SLOT_W-1])
  else $error("wdw_seq_save: half of a split RSA_CRT job loaded into the other pair");

  a_save_word_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_save_word_valid && !i_save_word_ready |=> o_save_word_valid && $stable(
      o_save_word
  ) && $stable(
      o_save_word_slot
  ))
  else $error("wdw_seq_save: saved word changed before it was taken");
`endif

endmodule
