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
    output logic      [NUM_SEGS-1:0] o_xfer_valid,
    input  logic      [NUM_SEGS-1:0] i_xfer_ready,
    output xfer_req_t [NUM_SEGS-1:0] o_xfer,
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
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam logic [LANE_W-1:0] LAST_LANE = '1;

  // bank word j = (16 a + n) s + k
  typedef struct packed {
    logic [ADDRESS_W-1:0] address;
    logic [LANE_W-1:0]    lane;
    logic [SEG_W-1:0]     offset;
  } bank_pos_t;

  typedef struct packed {
    logic [ADDRESS_W-1:0] address;
    logic [LANE_W-1:0]    lane;
  } lane_pos_t;

  typedef struct packed {
    logic [ADDRESS_W-1:0] address;
    logic [LANE_W-1:0]    lane;
    logic                 bank;
    logic [WORD_BITS-1:0] data;
  } bank_write_t;

  // run parameters
  logic                                                             run_r;
  logic                                                             restore_r;
  logic                                                             split_r;
  logic                                                             pair_r;
  logic        [            1:0]                                    seg_shift_r;
  logic        [  ADDRESS_W-1:0]                                    last_address_r;
  spill_sec_t  [            1:0]                                    sec_r;
  logic        [            1:0][         GEN_W-1:0]                gen_r;
  logic        [            1:0][         SEG_W-1:0]                lead_r;
  logic        [      SEG_W-1:0]                                    last_offset;
  logic                                                             read_error_r;

  // spill sources
  logic                                                             section_r;
  part_e                                                            part_r;
  logic                                                             request_sent_r;
  logic        [   OB_INDEX_W:0]                                    part_index_r;
  logic                                                             in_valid_r;
  block_t                                                           in_data_r;
  logic                                                             in_free;
  logic                                                             in_load;
  block_t                                                           in_next;

  // bank reads on a spill, one stream per segment
  logic        [   NUM_SEGS-1:0]                                    issue_active_r;
  logic        [   NUM_SEGS-1:0]                                    issue_section_r;
  lane_pos_t   [   NUM_SEGS-1:0]                                    issue_pos_r;
  logic        [   NUM_SEGS-1:0]                                    read_fire;
  logic        [   NUM_SEGS-1:0][BUFFER_COUNT_W-1:0]                credit_r;

  // response buffers, one per segment
  logic        [   NUM_SEGS-1:0][  BUFFER_DEPTH-1:0][WORD_BITS-1:0] buffer_r;
  logic        [   NUM_SEGS-1:0][  BUFFER_PTR_W-1:0]                head_r;
  logic        [   NUM_SEGS-1:0][  BUFFER_PTR_W-1:0]                tail_r;
  logic        [   NUM_SEGS-1:0][BUFFER_COUNT_W-1:0]                fill_r;
  logic        [   NUM_SEGS-1:0]                                    push;
  logic        [   NUM_SEGS-1:0][               1:0]                pop;

  // bank word pairs taken from the buffers
  bank_pos_t                                                        take_pos_r;
  logic        [      SEG_W-1:0]                                    take_low_seg;
  logic        [      SEG_W-1:0]                                    take_high_seg;
  logic                                                             take_ready;
  logic        [  WORD_BITS-1:0]                                    take_low;
  logic        [  WORD_BITS-1:0]                                    take_high;
  logic                                                             take_fire;
  logic                                                             take_end;

  // restore write-back
  logic                                                             dist_valid_r;
  block_t                                                           dist_data_r;
  logic                                                             dist_section_r;
  part_e                                                            dist_part_r;
  logic        [   OB_INDEX_W:0]                                    dist_index_r;
  bank_pos_t                                                        dist_pos_r;
  logic        [     DATA_W-1:0]                                    operand_last_r;
  logic                                                             dist_done;
  logic                                                             dist_room;
  logic                                                             bank_fire;
  logic                                                             dist_end;
  logic                                                             dist_finished_r;
  logic        [      SEG_W-1:0]                                    dist_low_seg;
  logic        [      SEG_W-1:0]                                    dist_high_seg;

  // bank write queues, one per segment
  bank_write_t [   NUM_SEGS-1:0][   QUEUE_DEPTH-1:0]                queue_r;
  logic        [   NUM_SEGS-1:0][   QUEUE_PTR_W-1:0]                queue_head_r;
  logic        [   NUM_SEGS-1:0][   QUEUE_PTR_W-1:0]                queue_tail_r;
  logic        [   NUM_SEGS-1:0][ QUEUE_COUNT_W-1:0]                queue_fill_r;
  logic        [   NUM_SEGS-1:0]                                    queue_low;
  logic        [   NUM_SEGS-1:0]                                    queue_high;
  logic        [   NUM_SEGS-1:0]                                    write_fire;

  // spill output
  logic        [DMA_BEATS_W-1:0]                                    out_left_r;
  logic                                                             out_fire;

  // operand status
  logic        [ OB_COUNT_W-1:0]                                    ob_words_r;
  logic                                                             ob_fresh_r;

  // A block holds bank words j and j + 1. They sit on segments k and k + 1 of one lane in a
  // section of two or four segments, and on lanes n and n + 1 of one segment otherwise.
  function automatic bank_pos_t next_block(bank_pos_t pos, logic [SEG_W-1:0] final_offset,
                                           logic pair);
    bank_pos_t next;
    next = pos;
    if (pair && (pos.offset | SEG_W'(1)) != final_offset) begin
      next.offset = pos.offset + SEG_W'(2);
    end else begin
      next.offset = '0;
      next.lane   = pos.lane + (pair ? LANE_W'(1) : LANE_W'(2));
      if ((pos.lane | LANE_W'(!pair)) == LAST_LANE) next.address = pos.address + 1'b1;
    end
    return next;
  endfunction

  function automatic logic last_block(bank_pos_t pos, logic [ADDRESS_W-1:0] final_address,
                                      logic [SEG_W-1:0] final_offset, logic pair);
    return pos.address == final_address && (pos.lane | LANE_W'(!pair)) == LAST_LANE &&
        (pos.offset | SEG_W'(pair)) == final_offset;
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
      pair_r         <= 1'b0;
      seg_shift_r    <= '0;
      last_address_r <= '0;
      sec_r          <= '0;
      gen_r          <= '0;
      lead_r         <= '0;
    end else if (i_run_valid) begin
      run_r          <= 1'b1;
      restore_r      <= i_run_restore;
      split_r        <= i_run_split;
      pair_r         <= i_run_seg_shift != '0;
      seg_shift_r    <= i_run_seg_shift;
      last_address_r <= i_run_addresses - 1'b1;
      sec_r          <= i_run_sec;
      gen_r          <= i_run_gen;
      for (int s = 0; s < 2; s++) lead_r[s] <= lowest_seg(i_run_sec[s].seg_mask);
    end else if ((!restore_r && out_fire && out_left_r == DMA_BEATS_W'(1)) ||
                 (restore_r && dist_finished_r && queue_fill_r == '0)) begin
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

  // Each segment reads its own words of the record in order, those of the second section after
  // those of the first, and runs ahead of the context and operand parts as far as its buffer has
  // room.
  for (genvar seg = 0; seg < NUM_SEGS; seg++) begin : g_issue
    logic second;
    logic last_read;

    assign second = i_run_split && !i_run_sec[0].seg_mask[seg] && i_run_sec[1].seg_mask[seg];
    assign last_read = issue_pos_r[seg].address == last_address_r &&
        issue_pos_r[seg].lane == LAST_LANE;
    assign read_fire[seg] = o_xfer_valid[seg] && i_xfer_ready[seg] && !restore_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        issue_active_r[seg]  <= 1'b0;
        issue_section_r[seg] <= 1'b0;
        issue_pos_r[seg]     <= '0;
      end else if (i_run_valid) begin
        issue_active_r[seg]  <= !i_run_restore && (i_run_sec[0].seg_mask[seg] || second);
        issue_section_r[seg] <= second;
        issue_pos_r[seg]     <= '0;
      end else if (read_fire[seg]) begin
        issue_pos_r[seg] <= issue_pos_r[seg] + 1'b1;
        if (last_read) begin
          issue_pos_r[seg]     <= '0;
          issue_section_r[seg] <= 1'b1;
          if (issue_section_r[seg] || !split_r || !sec_r[1].seg_mask[seg]) begin
            issue_active_r[seg] <= 1'b0;
          end
        end
      end
    end
  end

  // response buffers
  assign take_low_seg = lead_r[section_r] + take_pos_r.offset;
  assign take_high_seg = take_low_seg + SEG_W'(pair_r);
  assign take_ready    = pair_r ? fill_r[take_low_seg] != '0 && fill_r[take_high_seg] != '0 :
      fill_r[take_low_seg] > BUFFER_COUNT_W'(1);
  assign take_low = buffer_r[take_low_seg][head_r[take_low_seg]];
  assign take_high     = pair_r ? buffer_r[take_high_seg][head_r[take_high_seg]] :
      buffer_r[take_low_seg][head_r[take_low_seg]+1'b1];
  assign take_fire = spill_run && part_r == PART_BANK && take_ready && in_free;
  assign take_end = take_fire && last_block(
      take_pos_r, last_address_r, last_offset, pair_r
  ) && split_r && !section_r;

  always_comb begin
    for (int seg = 0; seg < NUM_SEGS; seg++) begin
      push[seg] = i_xfer_rsp_valid[seg] && i_xfer_rsp[seg].src == XS_SEQ;
      pop[seg]  = '0;
      if (take_fire && take_low_seg == SEG_W'(seg)) pop[seg] = pair_r ? 2'd1 : 2'd2;
      if (take_fire && pair_r && take_high_seg == SEG_W'(seg)) pop[seg] = 2'd1;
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
        head_r[seg] <= head_r[seg] + BUFFER_PTR_W'(pop[seg]);
        fill_r[seg] <= fill_r[seg] + BUFFER_COUNT_W'(push[seg]) - BUFFER_COUNT_W'(pop[seg]);
        credit_r[seg] <= credit_r[seg] + BUFFER_COUNT_W'(read_fire[seg]) -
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
      take_pos_r <= '0;
    end else if (take_fire) begin
      take_pos_r <= last_block(take_pos_r, last_address_r, last_offset, pair_r) ? '0 :
          next_block(take_pos_r, last_offset, pair_r);
    end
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
          in_load = take_fire;
          in_next = {take_high, take_low};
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

  assign operand_beat = dist_valid_r && dist_part_r == PART_OPERAND;
  assign operand_final = dist_index_r == 6'(OPERAND_BLOCKS - 1);
  assign status_load = dist_valid_r && dist_part_r == PART_STATUS;
  assign operand_fire = operand_beat && (operand_final || i_ob_load_ready);

  assign o_ob_load_valid = status_load || (operand_beat && !operand_final);
  assign o_ob_load_slot = sec_r[dist_section_r].slot;
  assign o_ob_load_index = status_load ? '1 : dist_index_r[OB_INDEX_W-1:0];
  assign o_ob_load_data = status_load ? operand_last_r : dist_data_r;
  assign o_ob_load_words = status_load ? dist_data_r[OB_COUNT_W-1:0] : '0;
  assign o_ob_load_fresh = status_load && dist_data_r[OB_COUNT_W];
  assign ob_load_fire = status_load && i_ob_load_ready;

  // A bank block goes into the write queues only on registered room, so the buses' grants reach
  // no further back than the queues.
  assign dist_low_seg = lead_r[dist_section_r] + dist_pos_r.offset;
  assign dist_high_seg = dist_low_seg + SEG_W'(pair_r);
  assign dist_room     = pair_r ?
      queue_fill_r[dist_low_seg] < QUEUE_COUNT_W'(QUEUE_DEPTH) &&
      queue_fill_r[dist_high_seg] < QUEUE_COUNT_W'(QUEUE_DEPTH) :
      queue_fill_r[dist_low_seg] < QUEUE_COUNT_W'(QUEUE_DEPTH - 1);
  assign bank_fire = dist_valid_r && dist_part_r == PART_BANK && dist_room;

  always_comb begin
    dist_done = 1'b0;
    case (dist_part_r)
      PART_CONTEXT: dist_done = load_fire;
      PART_OPERAND: dist_done = operand_fire;
      PART_STATUS:  dist_done = ob_load_fire;
      default:      dist_done = bank_fire;
    endcase
  end

  assign dist_end = bank_fire && last_block(
      dist_pos_r, last_address_r, last_offset, pair_r
  ) && (dist_section_r || !split_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_run_valid) begin
      dist_valid_r    <= 1'b0;
      dist_section_r  <= 1'b0;
      dist_part_r     <= PART_CONTEXT;
      dist_index_r    <= '0;
      dist_pos_r      <= '0;
      dist_finished_r <= 1'b0;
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
      if (dist_end) dist_finished_r <= 1'b1;

      if (bank_fire) begin
        dist_pos_r <= next_block(dist_pos_r, last_offset, pair_r);
        if (last_block(dist_pos_r, last_address_r, last_offset, pair_r)) begin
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

  // bank write queues
  bank_write_t write_low;
  bank_write_t write_high;

  always_comb begin
    write_low.address = dist_pos_r.address;
    write_low.lane    = dist_pos_r.lane;
    write_low.bank    = sec_r[dist_section_r].slot[0];
    write_low.data    = dist_data_r[WORD_BITS-1:0];
    write_high        = write_low;
    write_high.lane   = dist_pos_r.lane | LANE_W'(!pair_r);
    write_high.data   = dist_data_r[DATA_W-1-:WORD_BITS];
  end

  always_comb begin
    for (int seg = 0; seg < NUM_SEGS; seg++) begin
      queue_low[seg]  = bank_fire && dist_low_seg == SEG_W'(seg);
      queue_high[seg] = bank_fire && dist_high_seg == SEG_W'(seg);
      write_fire[seg] = o_xfer_valid[seg] && i_xfer_ready[seg] && restore_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_head_r <= '0;
      queue_tail_r <= '0;
      queue_fill_r <= '0;
    end else begin
      for (int seg = 0; seg < NUM_SEGS; seg++) begin
        queue_tail_r[seg] <= queue_tail_r[seg] + QUEUE_PTR_W'(queue_low[seg]) +
            QUEUE_PTR_W'(queue_high[seg]);
        if (write_fire[seg]) queue_head_r[seg] <= queue_head_r[seg] + 1'b1;
        queue_fill_r[seg] <= queue_fill_r[seg] + QUEUE_COUNT_W'(queue_low[seg]) +
            QUEUE_COUNT_W'(queue_high[seg]) - QUEUE_COUNT_W'(write_fire[seg]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < NUM_SEGS; seg++) begin
      if (queue_low[seg]) queue_r[seg][queue_tail_r[seg]] <= write_low;
      if (queue_high[seg]) begin
        queue_r[seg][queue_tail_r[seg]+QUEUE_PTR_W'(queue_low[seg])] <= write_high;
      end
    end
  end

  // transfer ports, one per segment bus
  always_comb begin
    for (int seg = 0; seg < NUM_SEGS; seg++) begin
      o_xfer[seg]          = '0;
      o_xfer[seg].src      = XS_SEQ;
      o_xfer[seg].half_en  = 2'b11;
      o_xfer[seg].seg      = SEG_W'(seg);
      o_xfer[seg].seg_mask = NUM_SEGS'(1) << seg;
      if (restore_r) begin
        o_xfer_valid[seg] = run_r && queue_fill_r[seg] != '0;
        o_xfer[seg].op    = XF_WRITE;
        o_xfer[seg].bank  = queue_r[seg][queue_head_r[seg]].bank;
        o_xfer[seg].lane  = queue_r[seg][queue_head_r[seg]].lane;
        o_xfer[seg].addr  = CONST_ADDR_W'(queue_r[seg][queue_head_r[seg]].address);
        o_xfer[seg].data  = queue_r[seg][queue_head_r[seg]].data;
      end else begin
        o_xfer_valid[seg] = spill_run && issue_active_r[seg] &&
            credit_r[seg] != BUFFER_COUNT_W'(BUFFER_DEPTH);
        o_xfer[seg].op = XF_READ;
        o_xfer[seg].bank = sec_r[issue_section_r[seg]].slot[0];
        o_xfer[seg].lane = issue_pos_r[seg].lane;
        o_xfer[seg].addr = CONST_ADDR_W'(issue_pos_r[seg].address);
      end
    end
  end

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

  for (genvar seg = 0; seg < NUM_SEGS; seg++) begin : g_xfer_checks
    a_xfer_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_xfer_valid[seg] && !i_xfer_ready[seg] |=> o_xfer_valid[seg] && $stable(
        o_xfer[seg]
    ))
    else $error("wdw_spill_block: spill transfer on segment %0d changed before it was taken", seg);

    a_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queue_fill_r[seg] <= QUEUE_COUNT_W'(QUEUE_DEPTH))
    else $error("wdw_spill_block: bank write queue of segment %0d overfilled", seg);

    a_xfer_in_section :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_xfer_valid[seg] |-> sec_r[0].seg_mask[seg] || (split_r && sec_r[1].seg_mask[seg]))
    else $error("wdw_spill_block: transfer on segment %0d outside the record's sections", seg);
  end
`endif

endmodule
