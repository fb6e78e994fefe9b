module wdw_fwd
  import wdw_pkg::*;
#(
    parameter bit WDW_HAS_4096 = 1'b1,
    parameter int unsigned UNITS = 9,
    // A converter that holds fewer channels than the largest class converts only the classes
    // that fit. Such a build is laid out in place of the full unit.
    parameter int unsigned CHANNELS = MAX_CHANNELS,
    parameter int unsigned LD_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // boot table
    input  boot_cfg_t    i_boot_cfg,
    input  logic         i_boot_start,
    output boot_status_t o_boot_status,

    // dma read clients
    output logic       o_op_req_valid,
    input  logic       i_op_req_ready,
    output dma_req_t   o_op_req,
    input  logic       i_op_valid,
    output logic       o_op_ready,
    input  dma_rdata_t i_op_data,
    output logic       o_boot_req_valid,
    input  logic       i_boot_req_ready,
    output dma_req_t   o_boot_req,
    input  logic       i_boot_valid,
    output logic       o_boot_ready,
    input  dma_rdata_t i_boot_data,

    // entropy source
    input  logic        i_ent_valid,
    input  logic [63:0] i_ent_data,
    output logic        o_ent_ready,

    // loads from the sequencers
    input  logic     i_ld_valid,
    output logic     o_ld_ready,
    input  ld_req_t  i_ld,
    output logic     o_ld_done_valid,
    output ld_done_t o_ld_done,

    // reverse converter
    input  logic                   i_rev_word_valid,
    output logic                   o_rev_word_ready,
    input  rev_word_t              i_rev_word,
    output logic                   o_rev_want_valid,
    output logic      [SLOT_W-1:0] o_rev_want_slot,
    output logic                   o_fwd_word_valid,
    input  logic                   i_fwd_word_ready,
    output fwd_word_t              o_fwd_word,
    input  logic                   i_chk_valid,
    // the reverse converter does not know the destination, so only slot and result are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ld_done_t               i_chk,
    /* verilator lint_on UNUSEDSIGNAL */

    // transfer bus
    output logic      o_xfer_valid,
    input  logic      i_xfer_ready,
    output xfer_req_t o_xfer,

    input logic              i_flush_valid,
    input logic [SLOT_W-1:0] i_flush_slot
);

  localparam int unsigned PTR_W = $clog2(LD_DEPTH);
  localparam int unsigned COUNT_W = $clog2(LD_DEPTH + 1);
  localparam int unsigned BEATS_W = DMA_LEN_W - 4;

  typedef enum logic [1:0] {
    LD_IDLE,
    LD_RUN,
    LD_CHECK
  } load_state_e;

  // load queue
  ld_req_t                     entry_r         [ LD_DEPTH];
  logic        [ LD_DEPTH-1:0] dead_r;
  logic        [ LD_DEPTH-1:0] fetched_r;
  logic        [    PTR_W-1:0] head_r;
  logic        [    PTR_W-1:0] issue_r;
  logic        [    PTR_W-1:0] tail_r;
  logic        [  COUNT_W-1:0] count_r;
  logic        [  COUNT_W-1:0] unissued_r;
  logic                        push;
  logic                        pop;
  // the issue stage and the converter each read their own fields of a queued request
  /* verilator lint_off UNUSEDSIGNAL */
  ld_req_t                     head;
  ld_req_t                     next_issue;
  /* verilator lint_on UNUSEDSIGNAL */

  // operand requests
  logic                        issuing_r;
  logic        [  BEATS_W-1:0] issue_left_r;
  logic        [   ADDR_W-1:0] issue_addr_r;
  logic                        issue_step;
  logic                        issue_skip;
  logic                        issue_finish;

  // load in progress
  load_state_e                 state_r;
  logic                        head_dead;
  logic                        kill;
  logic                        start;
  logic                        feed_busy;
  logic                        feed_done;
  logic                        conv_busy;
  logic                        conv_done;
  logic                        feed_finished_r;
  logic                        conv_finished_r;
  logic                        chk_seen_r;
  logic                        range_fail_r;
  logic                        needs_chk;
  logic                        check_done;
  logic                        redraw;
  logic                        ent_nonzero;
  logic                        conv_zero;
  logic                        conv_zero_r;
  logic                        start_head;
  logic                        start_park;
  logic                        head_ready;
  logic                        retire;

  // parked LS_REV loads, one per slot
  ld_req_t                     park_r          [NUM_SLOTS];
  logic        [NUM_SLOTS-1:0] park_valid_r;
  logic        [NUM_SLOTS-1:0] park_old_r;
  logic                        head_parked;
  logic                        to_park;
  logic                        running_park_r;
  logic        [   SLOT_W-1:0] want_slot_r;
  logic        [   SLOT_W-1:0] next_want;
  logic                        stream_ended_r;
  logic                        cur_park;
  logic                        cur_dead;
  // the converter and the feed read their own fields of the running load
  /* verilator lint_off UNUSEDSIGNAL */
  ld_req_t                     cur;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                        word_valid;
  logic                        word_take;
  logic        [   WORD_W-1:0] word;
  logic                        word_last;
  logic                        conv_xfer_valid;
  logic                        conv_xfer_ready;
  xfer_req_t                   conv_xfer;
  logic                        conv_flushed;
  logic                        boot_xfer_valid;
  logic                        boot_xfer_ready;
  xfer_req_t                   boot_xfer;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(LD_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // queue
  // nothing is accepted while the unit is held in reset
  assign o_ld_ready = (count_r != COUNT_W'(LD_DEPTH)) && i_rst_n;
  assign push = i_ld_valid && o_ld_ready;
  assign head = entry_r[head_r];
  assign next_issue = entry_r[issue_r];
  assign head_dead = dead_r[head_r];

  always_ff @(posedge i_clk) begin
    if (push) entry_r[tail_r] <= i_ld;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
      dead_r  <= '0;
    end else begin
      if (push) tail_r <= next_ptr(tail_r);
      if (pop) head_r <= next_ptr(head_r);
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);

      // a flush kills every queued load of the slot
      for (int i = 0; i < LD_DEPTH; i++) begin
        if (i_flush_valid && entry_r[i].slot == i_flush_slot) dead_r[i] <= 1'b1;
      end
      if (push) dead_r[tail_r] <= 1'b0;
    end
  end

  // operand requests
  // a little-endian operand is read one beat at a time from its top, so its words still arrive
  // most significant first
  assign issue_step = o_op_req_valid && i_op_req_ready;

  assign issue_skip = !issuing_r && (unissued_r != '0)
      && (next_issue.src != LS_INPUT || dead_r[issue_r]);
  assign issue_finish = issuing_r && (!o_op_req_valid || issue_step) && (issue_left_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r        <= '0;
      unissued_r     <= '0;
      issuing_r      <= 1'b0;
      issue_left_r   <= '0;
      issue_addr_r   <= '0;
      fetched_r      <= '0;
      o_op_req_valid <= 1'b0;
      o_op_req       <= '0;
    end else begin
      unissued_r <= unissued_r + COUNT_W'(push) - COUNT_W'(issue_skip || issue_finish);
      if (issue_step) o_op_req_valid <= 1'b0;

      if (issue_skip) begin
        fetched_r[issue_r] <= 1'b0;
        issue_r            <= next_ptr(issue_r);
      end else if (!issuing_r && unissued_r != '0) begin
        issuing_r <= 1'b1;
        fetched_r[issue_r] <= 1'b1;
        issue_addr_r <= next_issue.addr;
        issue_left_r <= next_issue.little_endian ? BEATS_W'(next_issue.nbytes >> 4) : BEATS_W'(1);
      end else if (issue_finish) begin
        issuing_r <= 1'b0;
        issue_r   <= next_ptr(issue_r);
      end else if (issuing_r && (!o_op_req_valid || issue_step)) begin
        o_op_req_valid <= 1'b1;
        o_op_req.rid   <= next_issue.rid;
        o_op_req.tag   <= '{is_job: 1'b1, slot: next_issue.slot, gen: next_issue.gen};
        if (next_issue.little_endian) begin
          o_op_req.addr   <= issue_addr_r + ADDR_W'(next_issue.nbytes) - ADDR_W'(BEAT_BYTES);
          o_op_req.nbytes <= DMA_LEN_W'(BEAT_BYTES);
          issue_addr_r    <= issue_addr_r - ADDR_W'(BEAT_BYTES);
        end else begin
          o_op_req.addr   <= issue_addr_r;
          o_op_req.nbytes <= next_issue.nbytes;
        end
        issue_left_r <= issue_left_r - 1'b1;
      end
    end
  end

  // Every LS_REV load waits in its slot's park until the reverse converter offers its stream, so
  // a long key-setup stream holds back only the later loads of its own slot.
  assign head_parked = park_valid_r[head.slot];
  assign head_ready = (count_r != '0) && (head_r != issue_r || unissued_r == '0 || issuing_r);
  assign to_park = (state_r == LD_IDLE) && head_ready && (head.src == LS_REV) && !head_dead
      && !head_parked && !(i_flush_valid && head.slot == i_flush_slot);
  assign start_park = (state_r == LD_IDLE) && park_valid_r[want_slot_r] && i_rev_word_valid
      && !(i_flush_valid && want_slot_r == i_flush_slot);

  // one load at a time through feed, conversion and check
  // the head starts once its requests are under way, because a little-endian operand can have more
  // beats than the dma buffers and only drains through the converter
  assign start_head = (state_r == LD_IDLE) && !start_park && head_ready
      && (head_dead || (head.src != LS_REV && !head_parked))
      && !(i_flush_valid && head.slot == i_flush_slot && !head_dead);
  assign start = start_park || start_head || redraw;

  // the load in the pipeline, from the park or the queue head
  assign cur_park = (state_r == LD_IDLE) ? start_park : running_park_r;
  assign cur = cur_park ? park_r[want_slot_r] : head;
  assign cur_dead = cur_park ? !park_valid_r[want_slot_r] : head_dead;
  assign needs_chk = (cur.src != LS_REV) && (cur.check inside {CHK_BELOW, CHK_SCALAR});
  assign kill = i_flush_valid && (cur.slot == i_flush_slot) && (state_r != LD_IDLE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= LD_IDLE;
      running_park_r  <= 1'b0;
      feed_finished_r <= 1'b0;
      conv_finished_r <= 1'b0;
      chk_seen_r      <= 1'b0;
      range_fail_r    <= 1'b0;
      conv_zero_r     <= 1'b0;
    end else begin
      case (state_r)
        LD_IDLE: begin
          if (start) begin
            state_r         <= LD_RUN;
            running_park_r  <= start_park;
            feed_finished_r <= 1'b0;
            conv_finished_r <= cur.to_bits || cur_dead;
            chk_seen_r      <= 1'b0;
            range_fail_r    <= 1'b0;
            conv_zero_r     <= 1'b0;
          end
        end
        LD_RUN: begin
          if (feed_done) feed_finished_r <= 1'b1;
          if (conv_done || kill) conv_finished_r <= 1'b1;
          if (conv_done) conv_zero_r <= conv_zero;
          if ((feed_finished_r || feed_done) && (conv_finished_r || conv_done || kill)) begin
            state_r <= LD_CHECK;
          end
        end
        LD_CHECK: begin
          if (redraw) begin
            state_r         <= LD_RUN;
            feed_finished_r <= 1'b0;
            conv_finished_r <= 1'b0;
            chk_seen_r      <= 1'b0;
            range_fail_r    <= 1'b0;
            conv_zero_r     <= 1'b0;
          end else if (check_done) begin
            state_r        <= LD_IDLE;
            running_park_r <= 1'b0;
          end
        end
        default: state_r <= LD_IDLE;
      endcase

      if (i_chk_valid && state_r != LD_IDLE && i_chk.slot == cur.slot) begin
        chk_seen_r   <= 1'b1;
        range_fail_r <= i_chk.range_fail;
      end
    end
  end

  // parks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r <= '0;
    end else begin
      if (to_park) park_valid_r[head.slot] <= 1'b1;
      if (retire && running_park_r) park_valid_r[want_slot_r] <= 1'b0;
      if (i_flush_valid) park_valid_r[i_flush_slot] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (to_park) park_r[head.slot] <= head;
  end

  // A park is wanted from its second cycle on, whether or not the wanted slot has to move to it,
  // so the time to a stream does not depend on the slot that was wanted last.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) park_old_r <= '0;
    else park_old_r <= park_valid_r;
  end

  // The wanted slot rotates over the parks while no word is offered, and holds from the first
  // offered word to the end of the load. It is withdrawn after the last word, so the next stream
  // of the slot waits for the next load, and in the cycle the slot is flushed.
  always_comb begin
    next_want = want_slot_r;
    for (int step = NUM_SLOTS - 1; step >= 1; step--) begin
      if (park_valid_r[want_slot_r+SLOT_W'(step)])
        next_want = want_slot_r + SLOT_W'(step);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      want_slot_r    <= '0;
      stream_ended_r <= 1'b0;
    end else begin
      if (!running_park_r && !i_rev_word_valid && !start_park) want_slot_r <= next_want;
      if (start_park) stream_ended_r <= 1'b0;
      else if (i_rev_word_valid && o_rev_word_ready && i_rev_word.last) stream_ended_r <= 1'b1;
    end
  end

  assign o_rev_want_valid = park_valid_r[want_slot_r] && park_old_r[want_slot_r]
      && !(running_park_r && stream_ended_r)
      && !(i_flush_valid && i_flush_slot == want_slot_r);
  assign o_rev_want_slot = want_slot_r;

  // retire the load
  // An entropy draw that is zero, or that fails its range check, is drawn again. The load stays
  // at the head of the queue and starts over at once, overwriting its variable, so no parked
  // load runs between two draws.
  assign check_done = (state_r == LD_CHECK) && (cur_dead || !needs_chk || chk_seen_r);
  assign redraw = check_done && !cur_dead && !kill && (cur.src == LS_ENTROPY) && !cur.to_bits
      && (!ent_nonzero || range_fail_r);
  assign retire = check_done && !redraw;
  assign pop = (retire && !running_park_r) || to_park;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ld_done_valid <= 1'b0;
      o_ld_done       <= '0;
    end else begin
      o_ld_done_valid <= retire && !cur_dead && !kill;
      o_ld_done.slot <= cur.slot;
      o_ld_done.dst <= cur.dst;
      o_ld_done.range_fail <= range_fail_r || (cur.check == CHK_RESIDUE && conv_zero_r);
    end
  end

  wdw_fwd_feed u_feed (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (start),
      .i_src           ((cur_dead && !cur_park && !fetched_r[head_r]) ? LS_ENTROPY : cur.src),
      .i_little_endian (cur.little_endian),
      .i_to_bits       (cur.to_bits),
      .i_nbytes        (cur.nbytes),
      .i_slot          (cur.slot),
      .i_cls           (cur.cls),
      .i_check         (cur.check),
      .i_check_key     (cur.check_key),
      .i_check_comp    (cur.check_comp),
      .i_kill          (kill || (start && cur_dead)),
      .o_busy          (feed_busy),
      .o_done          (feed_done),
      .i_op_valid      (i_op_valid),
      .o_op_ready      (o_op_ready),
      .i_op_data       (i_op_data),
      .i_ent_valid     (i_ent_valid),
      .o_ent_ready     (o_ent_ready),
      .i_ent_data      (i_ent_data),
      .i_rev_word_valid(i_rev_word_valid),
      .o_rev_word_ready(o_rev_word_ready),
      .i_rev_word      (i_rev_word),
      .o_fwd_word_valid(o_fwd_word_valid),
      .i_fwd_word_ready(i_fwd_word_ready),
      .o_fwd_word      (o_fwd_word),
      .o_word_valid    (word_valid),
      .i_word_take     (word_take),
      .o_word          (word),
      .o_word_last     (word_last),
      .o_ent_nonzero   (ent_nonzero)
  );

  wdw_fwd_conv #(
      .UNITS   (UNITS),
      .CHANNELS(CHANNELS)
  ) u_conv (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (start && !cur.to_bits && !cur_dead),
      .i_cls         (cur.cls),
      .i_slot        (cur.slot),
      .i_dst         (cur.dst),
      .i_kill        (kill),
      .o_busy        (conv_busy),
      .o_done        (conv_done),
      .o_zero_residue(conv_zero),
      .i_word_valid  (word_valid),
      .o_word_take   (word_take),
      .i_word        (word),
      .i_word_last   (word_last),
      .o_xfer_valid  (conv_xfer_valid),
      .i_xfer_ready  (conv_xfer_ready),
      .o_xfer        (conv_xfer)
  );

  wdw_fwd_boot #(
      .WDW_HAS_4096(WDW_HAS_4096)
  ) u_boot (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_boot_cfg  (i_boot_cfg),
      .i_start     (i_boot_start),
      .o_status    (o_boot_status),
      .o_req_valid (o_boot_req_valid),
      .i_req_ready (i_boot_req_ready),
      .o_req       (o_boot_req),
      .i_valid     (i_boot_valid),
      .o_ready     (o_boot_ready),
      .i_data      (i_boot_data),
      .o_xfer_valid(boot_xfer_valid),
      .i_xfer_ready(boot_xfer_ready),
      .o_xfer      (boot_xfer)
  );

  // transfer bus
  // a bank write of a slot being flushed is withdrawn in the flush cycle, so nothing of the old job
  // lands after the sequencer starts zeroizing the bank
  assign conv_flushed = kill;
  assign o_xfer_valid = boot_xfer_valid || (conv_xfer_valid && !conv_flushed);
  assign o_xfer = boot_xfer_valid ? boot_xfer : conv_xfer;
  assign boot_xfer_ready = i_xfer_ready;
  assign conv_xfer_ready = i_xfer_ready && !boot_xfer_valid && !conv_flushed;

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_ld_ready && !o_op_ready && !o_boot_ready && !o_ent_ready && !o_rev_word_ready)
  else $error("wdw_fwd: load accepted in reset");

  a_boot_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(boot_xfer_valid && conv_xfer_valid))
  else $error("wdw_fwd: boot-table write during a load");

  a_ld_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> (i_ld.src != LS_INPUT || (i_ld.nbytes[3:0] == 4'd0 && i_ld.nbytes != '0))
      && (i_ld.src != LS_ENTROPY || (i_ld.nbytes[1:0] == 2'd0 && i_ld.nbytes != '0))
      && (i_ld.to_bits || i_ld.cls != CLS_NONE))
  else $error("wdw_fwd: load request of an unsupported shape");

  a_ld_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ld_valid && !o_ld_ready |=> i_ld_valid && $stable(
      i_ld
  ))
  else $error("wdw_fwd: load request changed while stalled");

  a_op_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_req_valid && !i_op_req_ready |=> o_op_req_valid && $stable(
      o_op_req
  ))
  else $error("wdw_fwd: operand request changed while stalled");

  // A bank write or an operand copy may be withdrawn without ready only in the cycle its slot is
  // flushed, so nothing of the old job lands after the bank zeroize starts. Boot-table writes
  // are never withdrawn.
  a_xfer_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xfer_valid && !i_xfer_ready |=>
      (o_xfer_valid && $stable(
      o_xfer
  )) || (!$past(
      boot_xfer_valid
  ) && kill))
  else $error("wdw_fwd: bank write withdrawn outside a flush of its slot");

  a_fwd_word_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fwd_word_valid && !i_fwd_word_ready |=>
      (o_fwd_word_valid && $stable(
      o_fwd_word
  )) || (i_flush_valid && i_flush_slot == $past(
      o_fwd_word.slot
  )))
  else $error("wdw_fwd: operand copy withdrawn outside a flush of its slot");

  a_rev_word_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rev_word_valid && o_rev_word_ready |-> o_rev_want_valid && i_rev_word.slot == o_rev_want_slot)
  else $error("wdw_fwd: rev_word taken for a slot that is not wanted");

  a_park_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_park |-> i_rev_word.slot == want_slot_r && park_r[want_slot_r].src == LS_REV)
  else $error("wdw_fwd: parked load started on another slot's word");

  a_want_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rev_word_valid && !o_rev_word_ready |=> $stable(
      want_slot_r
  ))
  else $error("wdw_fwd: wanted slot moved under an offered word");

  a_idle_units :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == LD_IDLE |-> !feed_busy && !conv_busy)
  else $error("wdw_fwd: converter busy without a load");
`endif

endmodule
