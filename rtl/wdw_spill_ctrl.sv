module wdw_spill_ctrl
  import wdw_pkg::*;
  import wdw_spill_pkg::*;
  import wdw_spill_rec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [ADDR_W-1:0] i_base,
    input logic              i_key_ready,

    // scheduler
    input  logic          i_spill_req_valid,
    output logic          o_spill_req_ready,
    input  spill_req_t    i_spill_req,
    input  logic          i_restore_req_valid,
    output logic          o_restore_req_ready,
    input  restore_req_t  i_restore_req,
    output logic          o_spill_done_valid,
    output spill_done_t   o_spill_done,
    output logic          o_restore_done_valid,
    output restore_done_t o_restore_done,
    output job_t          o_restore_job,

    // record table
    output logic                         o_open_valid,
    output logic    [SPILL_RECORD_W-1:0] o_open_record,
    output logic    [         JOB_W-1:0] o_open_job,
    output logic    [    IDENTITY_W-1:0] o_open_identity,
    output layout_t                      o_open_layout,
    output logic                         o_held_valid,
    output logic                         o_abandon_valid,
    output logic                         o_write_error,
    output logic                         o_restore_valid,
    output logic    [SPILL_RECORD_W-1:0] o_restore_record,
    output logic                         o_free_valid,
    output logic                         o_free_ok,
    output logic                         o_integrity,
    output logic    [SPILL_RECORD_W-1:0] o_record,
    input  logic    [    IDENTITY_W-1:0] i_read_identity,
    input  layout_t                      i_read_layout,
    input  logic    [              63:0] i_read_iv,
    input  block_t                       i_read_tag,
    input  logic    [              63:0] i_counter,

    // GCM message
    output logic                      o_start_valid,
    input  logic                      i_start_ready,
    output logic   [        IV_W-1:0] o_start_iv,
    output block_t                    o_start_aad,
    output logic                      o_start_decrypt,
    output logic   [MSG_BLOCKS_W-1:0] o_start_blocks,
    input  logic                      i_tag_valid,
    output logic                      o_tag_ready,
    input  block_t                    i_tag,

    // DMA requests and the end of a spill write
    output logic           o_wr_req_valid,
    input  logic           i_wr_req_ready,
    output dma_spill_req_t o_wr_req,
    input  logic           i_wr_done,
    input  logic           i_wr_err,
    output logic           o_rd_req_valid,
    input  logic           i_rd_req_ready,
    output dma_spill_req_t o_rd_req,

    // block assembly
    output logic                                    o_run_valid,
    output logic                                    o_run_restore,
    output logic                                    o_run_split,
    output logic       [            1:0]            o_run_seg_shift,
    output logic       [  ADDRESS_W-1:0]            o_run_addresses,
    output logic       [DMA_BEATS_W-1:0]            o_run_blocks,
    output spill_sec_t [            1:0]            o_run_sec,
    output logic       [            1:0][GEN_W-1:0] o_run_gen,
    input  logic                                    i_busy,
    input  logic                                    i_read_error,

    // monitor
    output logic   o_tag_store,
    output block_t o_tag
);

  typedef enum logic [2:0] {
    CT_IDLE,
    CT_SETUP,
    CT_START,
    CT_DATA,
    CT_COMPARE,
    CT_END
  } ctrl_state_e;

  ctrl_state_e                                 state_r;
  logic                                        restore_r;
  logic                                        prefer_restore_r;
  logic        [         JOB_W-1:0]            job_r;
  logic        [SPILL_RECORD_W-1:0]            record_r;
  spill_sec_t  [               1:0]            sec_r;
  logic        [               1:0][GEN_W-1:0] gen_r;
  block_t                                      aad_r;
  layout_t                                     layout_r;
  logic        [              63:0]            iv_r;
  logic        [   DMA_BEATS_W-1:0]            blocks_r;
  logic        [        ADDR_W-1:0]            addr_r;
  logic                                        start_sent_r;
  logic                                        dma_sent_r;
  logic                                        tag_full_r;
  block_t                                      tag_r;
  block_t                                      stored_tag_r;
  logic                                        wr_done_r;
  logic                                        wr_err_r;
  logic                                        mismatch_r;
  logic                                        take_spill;
  logic                                        take_restore;
  logic                                        idle;

  // Of two waiting requests, the one that was valid alone first is taken first.
  assign idle = i_rst_n && state_r == CT_IDLE && i_key_ready;
  assign take_spill = idle && i_spill_req_valid && (!i_restore_req_valid || !prefer_restore_r);
  assign take_restore = idle && i_restore_req_valid && (!i_spill_req_valid || prefer_restore_r);
  assign o_spill_req_ready = take_spill;
  assign o_restore_req_ready = take_restore;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_restore_r <= 1'b0;
    end else if (i_spill_req_valid != i_restore_req_valid) begin
      prefer_restore_r <= i_restore_req_valid;
    end
  end

  // sequence of one transfer
  logic start_fire;
  logic dma_fire;
  logic data_done;

  assign start_fire = o_start_valid && i_start_ready;
  assign dma_fire   = (o_wr_req_valid && i_wr_req_ready) || (o_rd_req_valid && i_rd_req_ready);
  assign data_done  = tag_full_r && !i_busy && (restore_r || wr_done_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CT_IDLE;
    end else begin
      case (state_r)
        CT_IDLE: if (take_spill || take_restore) state_r <= CT_SETUP;
        CT_SETUP: state_r <= CT_START;
        CT_START: if ((start_sent_r || start_fire) && (dma_sent_r || dma_fire)) state_r <= CT_DATA;
        CT_DATA: if (data_done) state_r <= restore_r ? CT_COMPARE : CT_END;
        CT_COMPARE: state_r <= CT_END;
        default: state_r <= CT_IDLE;
      endcase
    end
  end

  // request fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restore_r <= 1'b0;
      job_r     <= '0;
      record_r  <= '0;
      sec_r     <= '0;
      gen_r     <= '0;
      aad_r     <= '0;
      layout_r  <= '0;
      iv_r      <= '0;
    end else if (take_spill) begin
      restore_r <= 1'b0;
      job_r <= i_spill_req.job;
      record_r <= i_spill_req.record;
      sec_r <= i_spill_req.sec;
      gen_r <= '0;
      aad_r <= block_t'(o_open_identity);
      layout_r <= record_layout(
          i_spill_req.ident.op, i_spill_req.ident.cls, i_spill_req.ident.key_type, i_spill_req.split
      );
      iv_r <= i_counter;
    end else if (take_restore) begin
      restore_r <= 1'b1;
      job_r     <= i_restore_req.job;
      record_r  <= i_restore_req.record;
      sec_r     <= i_restore_req.sec;
      gen_r     <= i_restore_req.gen;
    end else if (state_r == CT_SETUP && restore_r) begin
      aad_r    <= block_t'(i_read_identity);
      layout_r <= i_read_layout;
      iv_r     <= i_read_iv;
    end
  end

  // record length and address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocks_r     <= '0;
      addr_r       <= '0;
      stored_tag_r <= '0;
    end else if (state_r == CT_SETUP) begin
      addr_r <= i_base + (ADDR_W'(record_r) << SPILL_STRIDE_W);
      if (restore_r) stored_tag_r <= i_read_tag;
    end else if (state_r == CT_START && !start_sent_r) begin
      blocks_r <= layout_blocks(layout_r);
    end
  end

  // table updates
  assign o_open_valid = take_spill;
  assign o_open_record = i_spill_req.record;
  assign o_open_job = i_spill_req.job;
  assign o_open_identity = IDENTITY_W'(identity_block(
      i_spill_req.record,
      i_spill_req.ident.queue,
      i_spill_req.ident.tenant,
      i_spill_req.ident.cls,
      i_spill_req.ident.op,
      i_spill_req.ident.flags
  ));
  assign o_open_layout = record_layout(
      i_spill_req.ident.op, i_spill_req.ident.cls, i_spill_req.ident.key_type, i_spill_req.split
  );
  assign o_restore_valid = take_restore;
  assign o_restore_record = i_restore_req.record;
  assign o_record = record_r;

  // The layout of a restore is read from the table in CT_SETUP, so the block count is formed in
  // the first cycle of CT_START and the message and DMA requests wait one cycle for it.
  logic start_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_wait_r <= 1'b0;
      start_sent_r <= 1'b0;
      dma_sent_r   <= 1'b0;
    end else begin
      start_wait_r <= state_r == CT_SETUP;
      if (state_r == CT_IDLE) begin
        start_sent_r <= 1'b0;
        dma_sent_r   <= 1'b0;
      end else begin
        if (start_fire) start_sent_r <= 1'b1;
        if (dma_fire) dma_sent_r <= 1'b1;
      end
    end
  end

  logic issue_open;

  assign issue_open      = state_r == CT_START && !start_wait_r;

  assign o_start_valid   = issue_open && !start_sent_r;
  assign o_start_iv      = counter_iv(iv_r);
  assign o_start_aad     = aad_r;
  assign o_start_decrypt = restore_r;
  assign o_start_blocks  = MSG_BLOCKS_W'(blocks_r);

  assign o_wr_req_valid  = issue_open && !restore_r && !dma_sent_r;
  assign o_wr_req        = '{addr: addr_r, beats: blocks_r};
  assign o_rd_req_valid  = issue_open && restore_r && !dma_sent_r;
  assign o_rd_req        = '{addr: addr_r, beats: blocks_r};

  // block assembly starts with the message
  assign o_run_valid     = start_fire;
  assign o_run_restore   = restore_r;
  assign o_run_split     = layout_r.split;
  assign o_run_seg_shift = seg_shift(layout_r.cls);
  assign o_run_addresses = bank_addresses(layout_r.cls, layout_r.vars);
  assign o_run_blocks    = blocks_r;
  assign o_run_sec       = sec_r;
  assign o_run_gen       = gen_r;

  // tag and write end
  assign o_tag_ready     = state_r == CT_DATA && !tag_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_full_r <= 1'b0;
      tag_r      <= '0;
      wr_done_r  <= 1'b0;
      wr_err_r   <= 1'b0;
    end else if (state_r == CT_IDLE) begin
      tag_full_r <= 1'b0;
      wr_done_r  <= 1'b0;
      wr_err_r   <= 1'b0;
    end else begin
      if (i_tag_valid && o_tag_ready) begin
        tag_full_r <= 1'b1;
        tag_r      <= i_tag;
      end
      if (i_wr_done) begin
        wr_done_r <= 1'b1;
        wr_err_r  <= i_wr_err;
      end
    end
  end

  // Every bit of the tags is compared in one cycle, so the time does not show where they differ.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mismatch_r <= 1'b0;
    end else if (state_r == CT_COMPARE) begin
      mismatch_r <= |(tag_r ^ stored_tag_r);
    end
  end

  // end of the transfer
  logic spill_end;
  logic restore_end;
  status_e restore_status;

  assign spill_end      = state_r == CT_END && !restore_r;
  assign restore_end    = state_r == CT_END && restore_r;
  assign restore_status = i_read_error ? ST_DMA_READ : mismatch_r ? ST_CONTEXT_INVALID : ST_OK;

  // identity of the restored job as the record table holds it, in the class its contexts run in
  job_t restore_job;

  always_comb begin
    restore_job        = '0;
    restore_job.cls    = layout_r.cls;
    restore_job.op     = decode_opcode(aad_r[39:32]);
    restore_job.queue  = aad_r[8+:QUEUE_W];
    restore_job.tenant = aad_r[16+:TENANT_W];
    restore_job.flags  = aad_r[47:40];
  end

  assign o_held_valid    = spill_end && !wr_err_r;
  assign o_abandon_valid = spill_end && wr_err_r;
  assign o_write_error   = spill_end && wr_err_r;
  assign o_free_valid    = restore_end;
  assign o_free_ok       = restore_status == ST_OK;
  assign o_integrity     = restore_end && !i_read_error && mismatch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_spill_done_valid   <= 1'b0;
      o_spill_done         <= '0;
      o_restore_done_valid <= 1'b0;
      o_restore_done       <= '0;
      o_restore_job        <= '0;
    end else begin
      o_spill_done_valid   <= spill_end;
      o_spill_done         <= '{job: job_r, record: record_r, ok: !wr_err_r};
      o_restore_done_valid <= restore_end;
      o_restore_done       <= '{job: job_r, record: record_r, status: restore_status};
      o_restore_job        <= restore_end ? restore_job : '0;
    end
  end

  assign o_tag_store = o_held_valid;
  assign o_tag       = tag_r;

`ifndef SYNTHESIS
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_spill && take_restore))
  else $error("wdw_spill_ctrl: spill and restore taken in one cycle");

  a_spill_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_spill_req_valid && !o_spill_req_ready |=> i_spill_req_valid && $stable(
      i_spill_req
  ))
  else $error("wdw_spill_ctrl: spill request changed while waiting");

  a_restore_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore_req_valid && !o_restore_req_ready |=> i_restore_req_valid && $stable(
      i_restore_req
  ))
  else $error("wdw_spill_ctrl: restore request changed while waiting");

  a_dma_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wr_req_valid && !i_wr_req_ready) || (o_rd_req_valid && !i_rd_req_ready) |=>
      (o_wr_req_valid || o_rd_req_valid) && $stable(
      {o_wr_req, o_rd_req}
  ))
  else $error("wdw_spill_ctrl: DMA request changed before it was taken");

  a_write_end_in_spill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_done |-> state_r == CT_DATA && !restore_r && !wr_done_r)
  else $error("wdw_spill_ctrl: spill write ended outside its spill");

  a_split_sections :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_run_valid |-> layout_r.vars != '0)
  else $error("wdw_spill_ctrl: record of a program that is never spilled");
`endif

endmodule
