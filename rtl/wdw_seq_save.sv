module wdw_seq_save
  import wdw_pkg::*;
  import wdw_prog_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_SLOTS
) (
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

    // load of a saved context into the slots of a restore
    input  logic                               i_load_valid,
    output logic                               o_load_ready,
    input  logic       [SLOT_W-1:0]            i_load_slot,
    input  logic       [ GEN_W-1:0]            i_load_gen,
    input  logic       [DATA_W-1:0]            i_load_word,
    input  logic                               i_restore_valid,
    input  spill_sec_t [       1:0]            i_restore_sec,
    input  logic       [       1:0][GEN_W-1:0] i_restore_gen,
    input  logic                               i_restore_done_valid,
    input  logic                               i_restore_done_ok,
    input  job_t                               i_restore_job,
    input  logic       [ SLOTS-1:0]            i_retire,

    // contexts
    input  logic        [        SLOTS-1:0]               i_parked,
    input  logic        [        SLOTS-1:0]               i_free,
    input  ctx_regs_t   [        SLOTS-1:0]               i_regs,
    input  bits_regs_t  [        SLOTS-1:0]               i_buffer_regs,
    input  ctx_parked_t [        SLOTS-1:0]               i_parked_op,
    output logic        [        SLOTS-1:0]               o_save_rd_en,
    output logic        [BUFFER_ADDR_W-1:0]               o_save_rd_addr,
    input  logic        [        SLOTS-1:0][        63:0] i_save_rd_data,
    output logic        [        SLOTS-1:0]               o_load,
    output ctx_regs_t                                     o_load_regs,
    output bits_regs_t                                    o_load_buffer_regs,
    output ctx_parked_t                                   o_load_parked_op,
    output logic        [        SLOTS-1:0]               o_load_wr_en,
    output logic        [BUFFER_ADDR_W-1:0]               o_load_wr_addr,
    output logic        [             63:0]               o_load_wr_data,
    output logic        [        SLOTS-1:0]               o_loading,
    output logic        [        SLOTS-1:0][NUM_SEGS-1:0] o_restore_mask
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

  // Restore. The header words of each section are staged, and they reach the context only once
  // the tag of the whole record has matched, because until then they are unauthenticated
  // plaintext. The job's identity comes from the record table and its slot, generation and
  // bank set from the restore request. Buffer entries go straight into the slot's own buffer,
  // which nothing reads before the load.
  localparam int unsigned SECTIONS = 2;

  logic              [   SECTIONS-1:0]               section_r;
  logic              [   SECTIONS-1:0][  SLOT_W-1:0] section_slot_r;
  logic              [   SECTIONS-1:0]               staged_r;
  logic              [   SECTIONS-1:0]               commit_r;
  logic              [   SECTIONS-1:0][  SLOT_W-1:0] commit_slot_r;
  logic              [      SLOTS-1:0]               waiting_r;
  logic              [      SLOTS-1:0][NUM_SEGS-1:0] given_mask_r;
  logic              [      SLOTS-1:0][   GEN_W-1:0] given_gen_r;
  // the saved slot, generation, mask and reserved bits are dropped at the load, and of the
  // record table's job only the identity is used
  /* verilator lint_off UNUSEDSIGNAL */
  job_t                                              ident_r;
  ctx_word_job_t                                     unload_job;
  ctx_word_program_t                                 unload_program;
  ctx_word_bits_t                                    unload_bits;
  ctx_word_job_t     [   SECTIONS-1:0]               stage_job_r;
  ctx_word_program_t [   SECTIONS-1:0]               stage_program_r;
  ctx_word_bits_t    [   SECTIONS-1:0]               stage_bits_r;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_word_addr_t    [   SECTIONS-1:0]               stage_addr_r;

  logic                                              load_busy_r;
  logic                                              load_section_r;
  logic              [     SLOT_W-1:0]               load_slot_r;
  logic              [CTX_INDEX_W-1:0]               load_index_r;
  logic                                              load_low_r;
  logic              [           63:0]               load_low_data_r;

  logic                                              load_take;
  logic                                              load_section;
  logic                                              restore_match;
  logic                                              restore_fail;
  logic                                              unload;
  logic                                              unload_section;
  logic              [     SLOT_W-1:0]               unload_slot;
  logic              [      SLOTS-1:0]               section_hit;

  assign o_load_ready = i_rst_n && !load_low_r;
  assign load_take = i_load_valid && o_load_ready;
  assign load_section = load_busy_r ? load_section_r
                                    : section_r[1] && i_load_slot == section_slot_r[1];
  assign restore_match = i_restore_done_valid && i_restore_done_ok;
  assign restore_fail = i_restore_done_valid && !i_restore_done_ok;

  // matched sections load one a cycle, the first in the cycle after the answer
  assign unload = commit_r != '0;
  assign unload_section = !commit_r[0];
  assign unload_slot = commit_slot_r[unload_section];
  assign unload_job = stage_job_r[unload_section];
  assign unload_program = stage_program_r[unload_section];
  assign unload_bits = stage_bits_r[unload_section];

  always_comb begin
    o_load_regs                = '0;
    o_load_regs.job.slot       = unload_slot;
    o_load_regs.job.gen        = given_gen_r[unload_slot];
    o_load_regs.job.seg_mask   = given_mask_r[unload_slot];
    o_load_regs.job.cls        = ident_r.cls;
    o_load_regs.job.op         = ident_r.op;
    o_load_regs.job.queue      = ident_r.queue;
    o_load_regs.job.tenant     = ident_r.tenant;
    o_load_regs.job.flags      = ident_r.flags;
    o_load_regs.job.rid        = unload_job.rid;
    o_load_regs.job.key_handle = unload_job.key_handle;
    o_load_regs.job.exp_bits   = unload_job.exp_bits;
    o_load_regs.job.in_addr    = stage_addr_r[unload_section].in_addr;
    o_load_regs.job.out_addr   = stage_addr_r[unload_section].out_addr;
    o_load_regs.job.sys        = unload_job.sys;
    o_load_regs.status         = unload_job.status;
    o_load_regs.flow           = unload_program.flow;
    o_load_regs.bitreg         = unload_bits.bitreg;
    o_load_buffer_regs         = unload_bits.buffer;
    o_load_parked_op           = unload_program.parked;
  end

  always_comb begin
    o_load = '0;
    if (unload) o_load[unload_slot] = 1'b1;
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

  // sections of the restore under way
  always_comb begin
    section_hit = '0;
    for (int section = 0; section < SECTIONS; section++) begin
      if (i_restore_valid && i_restore_sec[section].seg_mask != '0) begin
        section_hit[i_restore_sec[section].slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      section_r      <= '0;
      section_slot_r <= '0;
      commit_r       <= '0;
      commit_slot_r  <= '0;
      ident_r        <= '0;
      waiting_r      <= '0;
      given_mask_r   <= '0;
      given_gen_r    <= '0;
    end else begin
      if (unload) commit_r[unload_section] <= 1'b0;

      if (i_restore_done_valid) begin
        section_r     <= '0;
        commit_slot_r <= section_slot_r;
        if (restore_match) begin
          commit_r <= section_r;
          ident_r  <= i_restore_job;
        end
      end

      if (i_restore_valid) begin
        for (int section = 0; section < SECTIONS; section++) begin
          section_r[section]      <= i_restore_sec[section].seg_mask != '0;
          section_slot_r[section] <= i_restore_sec[section].slot;
        end
      end

      // a slot given to a restore waits until its context is loaded or it retires
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (o_load[slot] || i_retire[slot]) waiting_r[slot] <= 1'b0;
        if (section_hit[slot]) waiting_r[slot] <= 1'b1;
      end
      for (int section = 0; section < SECTIONS; section++) begin
        if (i_restore_valid && i_restore_sec[section].seg_mask != '0) begin
          given_mask_r[i_restore_sec[section].slot] <= i_restore_sec[section].seg_mask;
          given_gen_r[i_restore_sec[section].slot]  <= i_restore_gen[section];
        end
      end
    end
  end

  // context words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_busy_r     <= 1'b0;
      load_section_r  <= 1'b0;
      load_slot_r     <= '0;
      load_index_r    <= '0;
      load_low_r      <= 1'b0;
      load_low_data_r <= '0;
    end else begin
      if (load_low_r) begin
        load_low_r   <= 1'b0;
        load_index_r <= load_index_r + 1'b1;
        if (load_index_r == LAST_WORD) load_busy_r <= 1'b0;
      end

      if (load_take) begin
        load_busy_r    <= 1'b1;
        load_section_r <= load_section;
        load_slot_r    <= load_busy_r ? load_slot_r : i_load_slot;
        if (load_busy_r && load_index_r > BITS_WORD) begin
          load_low_r      <= 1'b1;
          load_low_data_r <= i_load_word[63:0];
        end else begin
          load_index_r <= load_busy_r ? load_index_r + 1'b1 : CTX_INDEX_W'(1);
        end
      end
    end
  end

  // Staged words are cleared once loaded and at a failed tag, so a record that fails leaves
  // none of its plaintext in the staging registers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_r        <= '0;
      stage_job_r     <= '0;
      stage_addr_r    <= '0;
      stage_program_r <= '0;
      stage_bits_r    <= '0;
    end else begin
      if (load_take) begin
        case (load_busy_r ? load_index_r : '0)
          CTX_INDEX_W'(0): stage_job_r[load_section] <= i_load_word;
          CTX_INDEX_W'(1): stage_addr_r[load_section] <= i_load_word;
          CTX_INDEX_W'(2): stage_program_r[load_section] <= i_load_word;
          BITS_WORD: begin
            stage_bits_r[load_section] <= i_load_word;
            staged_r[load_section]     <= 1'b1;
          end
          default:         ;
        endcase
      end

      for (int section = 0; section < SECTIONS; section++) begin
        if (restore_fail || (unload && unload_section == section[0])) begin
          staged_r[section]        <= 1'b0;
          stage_job_r[section]     <= '0;
          stage_addr_r[section]    <= '0;
          stage_program_r[section] <= '0;
          stage_bits_r[section]    <= '0;
        end
      end
    end
  end

  assign o_loading = waiting_r;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_restore_mask[slot] = waiting_r[slot] ? given_mask_r[slot] : '0;
    end
  end

`ifndef SYNTHESIS
  a_save_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) save_take |-> i_parked[i_save_slot])
  else $error("wdw_seq_save: slot %0d saved while it is not parked", i_save_slot);

  a_save_before_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      save_take |-> !i_regs[i_save_slot].status.last && !i_regs[i_save_slot].status.failed)
  else $error("wdw_seq_save: slot %0d saved after its last macro-instruction", i_save_slot);

  a_save_stays_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) save_busy_r |-> i_parked[save_slot_r])
  else $error("wdw_seq_save: slot %0d left its parked state during its save", save_slot_r);

  a_load_given :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_take && !load_busy_r |-> waiting_r[i_load_slot] && !i_free[i_load_slot]
      && ((section_r[0] && i_load_slot == section_slot_r[0])
          || (section_r[1] && i_load_slot == section_slot_r[1])))
  else
    $error(
        "wdw_seq_save: context load into slot %0d, which the restore was not given", i_load_slot
    );

  a_load_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_take |-> i_load_gen == given_gen_r[i_load_slot]
      && (!load_busy_r || i_load_slot == load_slot_r))
  else $error("wdw_seq_save: load changed slot before its last word");

  a_stage_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_take && !load_busy_r |-> commit_r == '0 && !staged_r[load_section])
  else $error("wdw_seq_save: section staged over one that is not yet loaded");

  // nothing of a record reaches a context before the tag of the whole record has matched
  a_load_after_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_load != '0) |-> $past(
      restore_match
  ) || $past(
      restore_match, 2
  ))
  else $error("wdw_seq_save: context loaded before the tag of its record matched");

  a_match_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restore_match |-> staged_r == section_r && !load_busy_r)
  else $error("wdw_seq_save: tag matched before every section of the record was staged");

  a_fail_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restore_fail |=> staged_r == '0 && commit_r == '0 && stage_job_r == '0
      && stage_addr_r == '0 && stage_program_r == '0 && stage_bits_r == '0)
  else $error("wdw_seq_save: a record that failed its tag left staged words");

  a_retire_after_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_retire & ((section_r[0] ? (SLOTS'(1) << section_slot_r[0]) : '0)
                   | (section_r[1] ? (SLOTS'(1) << section_slot_r[1]) : '0))) == '0)
  else $error("wdw_seq_save: slot retired during its restore");

  // A record that matched was saved by this job, so its own words agree with the record table
  // and, re-based to the new lead segment, with the bank set of the restore.
  logic [SEG_W-1:0] saved_lead;
  logic [SEG_W-1:0] given_lead;

  assign saved_lead = unload_job.slot[SLOT_W-1:1];
  assign given_lead = unload_slot[SLOT_W-1:1];

  a_load_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unload |-> ((unload_job.seg_mask >> saved_lead) << given_lead) == given_mask_r[unload_slot]
      && unload_job.cls == ident_r.cls && unload_job.op == ident_r.op
      && unload_job.job_queue == ident_r.queue && unload_job.tenant == ident_r.tenant
      && unload_job.flags == ident_r.flags)
  else $error("wdw_seq_save: matched record disagrees with its record table or restore");

  a_load_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unload && (ident_r.op == OP_RSA_SIGN
       || (ident_r.op == OP_KEY_SETUP && key_type_e'(ident_r.flags[7:4]) == KT_RSA_CRT))
      |-> unload_slot[SLOT_W-1] == unload_job.slot[SLOT_W-1])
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
