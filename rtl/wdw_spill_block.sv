module wdw_spill_block
  import wdw_pkg::*;
  import wdw_spill_pkg::block_t;
  import wdw_spill_rec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // one record moved each way
    input  logic                                    i_run_valid,
    input  logic                                    i_run_restore,
    input  logic                                    i_run_split,
    input  logic       [            1:0]            i_run_seg_shift,
    input  logic       [  ADDRESS_W-1:0]            i_run_addresses,
    input  logic       [DMA_BEATS_W-1:0]            i_run_blocks,
    input  spill_sec_t [            1:0]            i_run_sec,
    input  logic       [            1:0][GEN_W-1:0] i_run_gen,
    output logic                                    o_busy,
    output logic                                    o_read_error,

    // GCM data
    output logic   o_in_valid,
    input  logic   i_in_ready,
    output block_t o_in_data,
    input  logic   i_out_valid,
    output logic   o_out_ready,
    input  block_t i_out_data,

    // WR_SPILL data and RD_RESTORE beats
    output logic         o_wr_valid,
    input  logic         i_wr_ready,
    output dma_wdata_t   o_wr_data,
    input  logic         i_rd_valid,
    output logic         o_rd_ready,
    input  dma_restore_t i_rd_data,

    // sequencer context port
    output logic              o_save_valid,
    input  logic              i_save_ready,
    output logic [SLOT_W-1:0] o_save_slot,
    input  logic              i_saved_valid,
    output logic              o_saved_ready,
    input  logic              i_saved_last,
    input  logic [DATA_W-1:0] i_saved_word,
    output logic              o_load_valid,
    input  logic              i_load_ready,
    output logic [SLOT_W-1:0] o_load_slot,
    output logic [ GEN_W-1:0] o_load_gen,
    output logic [DATA_W-1:0] o_load_word,

    // spill transfer client and segment responses
    output logic                     o_xfer_valid,
    input  logic                     i_xfer_ready,
    output xfer_req_t                o_xfer,
    input  logic      [NUM_SEGS-1:0] i_xfer_rsp_valid,
    input  xfer_rsp_t [NUM_SEGS-1:0] i_xfer_rsp,

    // operand entry port
    output logic                  o_ob_read_valid,
    input  logic                  i_ob_read_ready,
    output logic [    SLOT_W-1:0] o_ob_read_slot,
    input  logic                  i_ob_beat_valid,
    output logic                  o_ob_beat_ready,
    input  logic [OB_INDEX_W-1:0] i_ob_beat_index,
    input  logic [    DATA_W-1:0] i_ob_beat_data,
    input  logic [OB_COUNT_W-1:0] i_ob_beat_words,
    input  logic                  i_ob_beat_fresh,
    output logic                  o_ob_load_valid,
    input  logic                  i_ob_load_ready,
    output logic [    SLOT_W-1:0] o_ob_load_slot,
    output logic [OB_INDEX_W-1:0] o_ob_load_index,
    output logic [    DATA_W-1:0] o_ob_load_data,
    output logic [OB_COUNT_W-1:0] o_ob_load_words,
    output logic                  o_ob_load_fresh
);

  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned BUFFER_DEPTH = 8;
  localparam int unsigned BUFFER_PTR_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned BUFFER_COUNT_W = BUFFER_PTR_W + 1;
  localparam logic [LANE_W-1:0] LAST_LANE = '1;

  // bank word j = (16 a + n) s + k
  typedef struct packed {
    logic [ADDRESS_W-1:0] address;
    logic [LANE_W-1:0]    lane;
    logic [SEG_W-1:0]     offset;
  } bank_pos_t;

  // run parameters
  logic                                                            run_r;
  logic                                                            restore_r;
  logic                                                            split_r;
  logic       [            1:0]                                    seg_shift_r;
  logic       [  ADDRESS_W-1:0]                                    last_address_r;
  spill_sec_t [            1:0]                                    sec_r;
  logic       [            1:0][         GEN_W-1:0]                gen_r;
  logic       [            1:0][         SEG_W-1:0]                lead_r;
  logic       [      SEG_W-1:0]                                    last_offset;
  logic                                                            read_error_r;

  // spill sources
  logic                                                            section_r;
  part_e                                                           part_r;
  logic                                                            request_sent_r;
  logic       [   OB_INDEX_W:0]                                    part_index_r;
  logic                                                            in_valid_r;
  block_t                                                          in_data_r;
  logic                                                            in_free;
  logic                                                            in_load;
  block_t                                                          in_next;

  // bank reads on a spill
  logic                                                            issue_active_r;
  logic                                                            issue_section_r;
  bank_pos_t                                                       issue_pos_r;
  logic       [      SEG_W-1:0]                                    issue_seg;
  logic                                                            issue_fire;
  logic                                                            read_fire;
  logic       [   NUM_SEGS-1:0][BUFFER_COUNT_W-1:0]                credit_r;

  // response buffers, one per segment
  logic       [   NUM_SEGS-1:0][  BUFFER_DEPTH-1:0][WORD_BITS-1:0] buffer_r;
  logic       [   NUM_SEGS-1:0][  BUFFER_PTR_W-1:0]                head_r;
  logic       [   NUM_SEGS-1:0][  BUFFER_PTR_W-1:0]                tail_r;
  logic       [   NUM_SEGS-1:0][BUFFER_COUNT_W-1:0]                fill_r;
  logic       [   NUM_SEGS-1:0]                                    push;
  logic       [   NUM_SEGS-1:0]                                    pop;

  // bank words taken from the buffers
  bank_pos_t                                                       take_pos_r;
  logic                                                            take_high_r;
  logic       [  WORD_BITS-1:0]                                    take_low_r;
  logic       [      SEG_W-1:0]                                    take_seg;
  logic                                                            take_fire;
  logic                                                            take_end;

  // restore write-back
  logic                                                            dist_valid_r;
  block_t                                                          dist_data_r;
  logic                                                            dist_section_r;
  part_e                                                           dist_part_r;
  logic       [   OB_INDEX_W:0]                                    dist_index_r;
  bank_pos_t                                                       dist_pos_r;
  logic                                                            dist_high_r;
  logic       [     DATA_W-1:0]                                    operand_last_r;
  logic                                                            dist_done;
  logic                                                            write_fire;
  logic                                                            dist_end;

  // spill output
  logic       [DMA_BEATS_W-1:0]                                    out_left_r;
  logic                                                            out_fire;

  // operand status
  logic       [ OB_COUNT_W-1:0]                                    ob_words_r;
  logic                                                            ob_fresh_r;

  function automatic bank_pos_t next_pos(bank_pos_t pos, logic [SEG_W-1:0] final_offset);
    bank_pos_t next;
    next = pos;
    if (pos.offset != final_offset) begin
      next.offset = pos.offset + 1'b1;
    end else begin
      next.offset = '0;
      next.lane   = pos.lane + 1'b1;
      if (pos.lane == LAST_LANE) next.address = pos.address + 1'b1;
    end
    return next;
  endfunction

  function automatic logic last_pos(bank_pos_t pos, logic [ADDRESS_W-1:0] final_address,
                                    logic [SEG_W-1:0] final_offset);
    return pos.address == final_address && pos.lane == LAST_LANE && pos.offset == final_offset;
  endfunction

  function automatic logic [SEG_W-1:0] lowest_seg(logic [NUM_SEGS-1:0] mask);
    logic [SEG_W-1:0] lowest;
    lowest = '0;
    for (int seg = NUM_SEGS - 1; seg >= 0; seg--) begin
      if (mask[seg]) lowest = SEG_W'(seg);
    end
    return lowest;
  endfunction

  assign last_offset = SEG_W'((1 << seg_shift_r) - 1);

  // run
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r          <= 1'b0;
      restore_r      <= 1'b0;
      split_r        <= 1'b0;
      seg_shift_r    <= '0;
      last_address_r <= '0;
      sec_r          <= '0;
      gen_r          <= '0;
      lead_r         <= '0;
    end else if (i_run_valid) begin
      run_r          <= 1'b1;
      restore_r      <= i_run_restore;
      split_r        <= i_run_split;
      seg_shift_r    <= i_run_seg_shift;
      last_address_r <= i_run_addresses - 1'b1;
      sec_r          <= i_run_sec;
      gen_r          <= i_run_gen;
      for (int s = 0; s < 2; s++) lead_r[s] <= lowest_seg(i_run_sec[s].seg_mask);
    end else if ((!restore_r && out_fire && out_left_r == DMA_BEATS_W'(1)) ||
                 (restore_r && dist_end)) begin
      run_r <= 1'b0;
    end
  end

  assign o_busy  = run_r;

  // GCM input register
  assign in_free = !in_valid_r || i_in_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (in_load) begin
      in_valid_r <= 1'b1;
    end else if (i_in_ready) begin
      in_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_load) in_data_r <= in_next;
  end

  assign o_in_valid = in_valid_r;
  assign o_in_data  = in_data_r;

  // spill parts in record order
  logic spill_run;
  logic saved_fire;
  logic beat_fire;
  logic status_fire;

  assign spill_run       = run_r && !restore_r;
  assign o_save_valid    = spill_run && part_r == PART_CONTEXT && !request_sent_r;
  assign o_save_slot     = sec_r[section_r].slot;
  assign o_saved_ready   = spill_run && part_r == PART_CONTEXT && in_free;
  assign o_ob_read_valid = spill_run && part_r == PART_OPERAND && !request_sent_r;
  assign o_ob_read_slot  = sec_r[section_r].slot;
  assign o_ob_beat_ready = spill_run && part_r == PART_OPERAND && in_free;
  assign saved_fire      = i_saved_valid && o_saved_ready;
  assign beat_fire       = i_ob_beat_valid && o_ob_beat_ready;
  assign status_fire     = spill_run && part_r == PART_STATUS && in_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_run_valid) begin
      section_r      <= 1'b0;
      part_r         <= PART_CONTEXT;
      request_sent_r <= 1'b0;
      part_index_r   <= '0;
      ob_words_r     <= '0;
      ob_fresh_r     <= 1'b0;
    end else begin
      if (saved_fire || beat_fire) part_index_r <= part_index_r + 1'b1;
      if ((o_save_valid && i_save_ready) || (o_ob_read_valid && i_ob_read_ready)) begin
        request_sent_r <= 1'b1;
      end
      if (saved_fire && i_saved_last) begin
        part_r         <= PART_OPERAND;
        request_sent_r <= 1'b0;
        part_index_r   <= '0;
      end
      if (beat_fire) begin
        ob_words_r <= i_ob_beat_words;
        ob_fresh_r <= i_ob_beat_fresh;
        if (i_ob_beat_index == '1) part_r <= PART_STATUS;
      end
      if (status_fire) part_r <= PART_BANK;
      if (take_end) begin
        section_r      <= 1'b1;
        part_r         <= PART_CONTEXT;
        request_sent_r <= 1'b0;
        part_index_r   <= '0;
      end
    end
  end

  // Bank reads run ahead of the context and operand parts, as far as the buffers have room.
  assign issue_seg = lead_r[issue_section_r] + issue_pos_r.offset;
  assign read_fire  = spill_run && issue_active_r && credit_r[issue_seg] != BUFFER_COUNT_W'(BUFFER_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_active_r  <= 1'b0;
      issue_section_r <= 1'b0;
      issue_pos_r     <= '0;
    end else if (i_run_valid) begin
      issue_active_r  <= !i_run_restore;
      issue_section_r <= 1'b0;
      issue_pos_r     <= '0;
    end else if (issue_fire && !restore_r) begin
      issue_pos_r <= next_pos(issue_pos_r, last_offset);
      if (last_pos(issue_pos_r, last_address_r, last_offset)) begin
        issue_pos_r     <= '0;
        issue_section_r <= 1'b1;
        if (issue_section_r || !split_r) issue_active_r <= 1'b0;
      end
    end
  end

  // response buffers
  assign take_seg = lead_r[section_r] + take_pos_r.offset;
  assign take_fire = spill_run && part_r == PART_BANK && fill_r[take_seg] != '0 &&
      (!take_high_r || in_free);
  assign take_end = take_fire && last_pos(
      take_pos_r, last_address_r, last_offset
  ) && split_r && !section_r;

  always_comb begin
    for (int seg = 0; seg < NUM_SEGS; seg++) begin
      push[seg] = i_xfer_rsp_valid[seg] && i_xfer_rsp[seg].src == XS_SEQ;
      pop[seg]  = take_fire && take_seg == SEG_W'(seg);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r   <= '0;
      tail_r   <= '0;
      fill_r   <= '0;
      credit_r <= '0;
    end else begin
      for (int seg = 0; seg < NUM_SEGS; seg++) begin
        if (push[seg]) tail_r[seg] <= tail_r[seg] + 1'b1;
        if (pop[seg]) head_r[seg] <= head_r[seg] + 1'b1;
        fill_r[seg] <= fill_r[seg] + BUFFER_COUNT_W'(push[seg]) - BUFFER_COUNT_W'(pop[seg]);
        credit_r[seg] <= credit_r[seg] +
            BUFFER_COUNT_W'(read_fire && i_xfer_ready && issue_seg == SEG_W'(seg)) -
            BUFFER_COUNT_W'(pop[seg]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < NUM_SEGS; seg++) begin
      if (push[seg]) buffer_r[seg][tail_r[seg]] <= i_xfer_rsp[seg].data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_run_valid) begin
      take_pos_r  <= '0;
      take_high_r <= 1'b0;
    end else if (take_fire) begin
      take_pos_r <= last_pos(
          take_pos_r, last_address_r, last_offset
      ) ? '0 : next_pos(
          take_pos_r, last_offset
      );
      take_high_r <= !take_high_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_fire && !take_high_r) take_low_r <= buffer_r[take_seg][head_r[take_seg]];
  end

  // what enters the GCM
  always_comb begin
    in_load = 1'b0;
    in_next = i_rd_data.data;
    if (restore_r) begin
      in_load = i_rd_valid && o_rd_ready;
    end else begin
      case (part_r)
        PART_CONTEXT: begin
          in_load = saved_fire;
          in_next = i_saved_word;
        end
        PART_OPERAND: begin
          in_load = beat_fire;
          in_next = i_ob_beat_data;
        end
        PART_STATUS: begin
          in_load = status_fire;
          in_next = block_t'({ob_fresh_r, ob_words_r});
        end
        default: begin
          in_load = take_fire && take_high_r;
          in_next = {buffer_r[take_seg][head_r[take_seg]], take_low_r};
        end
      endcase
    end
  end

  // restore ciphertext
  assign o_rd_ready = run_r && restore_r && in_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_run_valid) begin
      read_error_r <= 1'b0;
    end else if (i_rd_valid && o_rd_ready && i_rd_data.err) begin
      read_error_r <= 1'b1;
    end
  end

  assign o_read_error = read_error_r;

  // spill ciphertext
  assign o_wr_valid = spill_run && i_out_valid;
  assign o_wr_data = '{data: i_out_data, last: out_left_r == DMA_BEATS_W'(1)};
  assign out_fire = o_wr_valid && i_wr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_left_r <= '0;
    end else if (i_run_valid) begin
      out_left_r <= i_run_blocks;
    end else if (out_fire) begin
      out_left_r <= out_left_r - 1'b1;
    end
  end

  // restore plaintext
  logic load_fire;
  logic ob_load_fire;
  logic dist_take;

  assign o_out_ready  = restore_r ? (!dist_valid_r || dist_done) : i_wr_ready;
  assign dist_take    = run_r && restore_r && i_out_valid && o_out_ready;

  assign o_load_valid = dist_valid_r && dist_part_r == PART_CONTEXT;
  assign o_load_slot  = sec_r[dist_section_r].slot;
  assign o_load_gen   = gen_r[dist_section_r];
  assign o_load_word  = dist_data_r;
  assign load_fire    = o_load_valid && i_load_ready;

  // Operand beats 0 to 30 go out as they come, and beat 31 waits for the status block because
  // the port takes the word count and fresh flag with it.
  logic operand_beat;
  logic operand_fire;
  logic operand_final;
  logic status_load;

  assign operand_beat    = dist_valid_r && dist_part_r == PART_OPERAND;
  assign operand_final   = dist_index_r == 6'(OPERAND_BLOCKS - 1);
  assign status_load     = dist_valid_r && dist_part_r == PART_STATUS;
  assign operand_fire    = operand_beat && (operand_final || i_ob_load_ready);

  assign o_ob_load_valid = status_load || (operand_beat && !operand_final);
  assign o_ob_load_slot  = sec_r[dist_section_r].slot;
  assign o_ob_load_index = status_load ? '1 : dist_index_r[OB_INDEX_W-1:0];
  assign o_ob_load_data  = status_load ? operand_last_r : dist_data_r;
  assign o_ob_load_words = status_load ? dist_data_r[OB_COUNT_W-1:0] : '0;
  assign o_ob_load_fresh = status_load && dist_data_r[OB_COUNT_W];
  assign ob_load_fire    = status_load && i_ob_load_ready;

  assign write_fire      = dist_valid_r && dist_part_r == PART_BANK && i_xfer_ready;

  always_comb begin
    dist_done = 1'b0;
    case (dist_part_r)
      PART_CONTEXT: dist_done = load_fire;
      PART_OPERAND: dist_done = operand_fire;
      PART_STATUS:  dist_done = ob_load_fire;
      default:      dist_done = write_fire && dist_high_r;
    endcase
  end

  assign dist_end = write_fire && dist_high_r && last_pos(
      dist_pos_r, last_address_r, last_offset
  ) && (dist_section_r || !split_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_run_valid) begin
      dist_valid_r   <= 1'b0;
      dist_section_r <= 1'b0;
      dist_part_r    <= PART_CONTEXT;
      dist_index_r   <= '0;
      dist_pos_r     <= '0;
      dist_high_r    <= 1'b0;
    end else begin
      if (dist_take) dist_valid_r <= 1'b1;
      else if (dist_done) dist_valid_r <= 1'b0;

      if (dist_done) dist_index_r <= dist_index_r + 1'b1;
      if (dist_done && dist_part_r == PART_CONTEXT && dist_index_r == 6'(CTX_BLOCKS - 1)) begin
        dist_part_r  <= PART_OPERAND;
        dist_index_r <= '0;
      end
      if (operand_fire && operand_final) dist_part_r <= PART_STATUS;
      if (ob_load_fire) dist_part_r <= PART_BANK;

      if (write_fire) begin
        dist_high_r <= !dist_high_r;
        dist_pos_r  <= next_pos(dist_pos_r, last_offset);
        if (last_pos(dist_pos_r, last_address_r, last_offset)) begin
          dist_pos_r     <= '0;
          dist_section_r <= 1'b1;
          dist_part_r    <= PART_CONTEXT;
          dist_index_r   <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dist_take) dist_data_r <= i_out_data;
    if (operand_fire && operand_final) operand_last_r <= dist_data_r;
  end

  // bank writes
  logic [SEG_W-1:0] write_seg;

  assign write_seg = lead_r[dist_section_r] + dist_pos_r.offset;

  always_comb begin
    o_xfer_valid   = 1'b0;
    o_xfer         = '0;
    o_xfer.src     = XS_SEQ;
    o_xfer.half_en = 2'b11;
    if (restore_r) begin
      o_xfer_valid = run_r && dist_valid_r && dist_part_r == PART_BANK;
      o_xfer.op    = XF_WRITE;
      o_xfer.seg   = write_seg;
      o_xfer.bank  = sec_r[dist_section_r].slot[0];
      o_xfer.lane  = dist_pos_r.lane;
      o_xfer.addr  = CONST_ADDR_W'(dist_pos_r.address);
      o_xfer.data  = dist_high_r ? dist_data_r[DATA_W-1-:WORD_BITS] : dist_data_r[WORD_BITS-1:0];
    end else begin
      o_xfer_valid = read_fire;
      o_xfer.op    = XF_READ;
      o_xfer.seg   = issue_seg;
      o_xfer.bank  = sec_r[issue_section_r].slot[0];
      o_xfer.lane  = issue_pos_r.lane;
      o_xfer.addr  = CONST_ADDR_W'(issue_pos_r.address);
    end
    o_xfer.seg_mask = NUM_SEGS'(1) << o_xfer.seg;
  end

  assign issue_fire = o_xfer_valid && i_xfer_ready;

`ifndef SYNTHESIS
  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push != '0 |-> (fill_r[0] != BUFFER_COUNT_W'(BUFFER_DEPTH) || !push[0]) &&
      (fill_r[1] != BUFFER_COUNT_W'(BUFFER_DEPTH) || !push[1]) &&
      (fill_r[2] != BUFFER_COUNT_W'(BUFFER_DEPTH) || !push[2]) &&
      (fill_r[3] != BUFFER_COUNT_W'(BUFFER_DEPTH) || !push[3]))
  else $error("wdw_spill_block: bank word answered without a read in flight");

  a_saved_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      saved_fire |-> i_saved_last == (part_index_r == 6'(CTX_BLOCKS - 1)))
  else $error("wdw_spill_block: saved context is not 36 words");

  a_beat_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_fire |-> 6'(i_ob_beat_index) == part_index_r)
  else $error("wdw_spill_block: operand beat out of order");

  logic [DMA_BEATS_W-1:0] rd_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_left_r <= '0;
    else if (i_run_valid) rd_left_r <= i_run_blocks;
    else if (i_rd_valid && o_rd_ready) rd_left_r <= rd_left_r - 1'b1;
  end

  a_rd_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && o_rd_ready |-> rd_left_r != '0 && i_rd_data.last == (rd_left_r == DMA_BEATS_W'(1)))
  else $error("wdw_spill_block: restore beats do not end with the record");

  a_load_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid && !i_load_ready |=> o_load_valid && $stable(
      {o_load_slot, o_load_gen, o_load_word}
  ))
  else $error("wdw_spill_block: context load word changed before it was taken");

  a_ob_load_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ob_load_valid && !i_ob_load_ready |=> o_ob_load_valid && $stable(
      {o_ob_load_slot, o_ob_load_index, o_ob_load_data, o_ob_load_words, o_ob_load_fresh}
  ))
  else $error("wdw_spill_block: operand load beat changed before it was taken");

  a_wr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(
      o_wr_data
  ))
  else $error("wdw_spill_block: spill beat changed before it was taken");

  a_xfer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xfer_valid && !i_xfer_ready |=> o_xfer_valid && $stable(
      o_xfer
  ))
  else $error("wdw_spill_block: spill transfer changed before it was taken");
`endif

endmodule
