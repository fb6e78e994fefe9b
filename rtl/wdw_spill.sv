module wdw_spill
  import wdw_pkg::*;
  import wdw_spill_pkg::*;
  import wdw_spill_rec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // registers, of which ENABLE and SPILL_HOLD go to the scheduler and SYS_RID to wdw_dma
    /* verilator lint_off UNUSEDSIGNAL */
    input  spill_cfg_t          i_spill_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [1:0] i_status_clear,
    output spill_status_t       o_spill_status,
    output logic                o_event_valid,
    output spill_event_t        o_event,

    // scheduler
    output logic          [SPILL_RECORDS-1:0] o_record_free,
    input  logic                              i_spill_req_valid,
    output logic                              o_spill_req_ready,
    input  spill_req_t                        i_spill_req,
    input  logic                              i_restore_req_valid,
    output logic                              o_restore_req_ready,
    input  restore_req_t                      i_restore_req,
    output logic                              o_spill_done_valid,
    output spill_done_t                       o_spill_done,
    output logic                              o_restore_done_valid,
    output restore_done_t                     o_restore_done,
    output job_t                              o_restore_job,
    input  logic                              i_record_release_valid,
    input  logic          [SPILL_RECORD_W-1:0] i_record_release,

    // key draw
    input  logic        i_scrubbing,
    input  logic        i_ent_valid,
    input  logic [63:0] i_ent_data,
    output logic        o_ent_ready,
    output logic        o_ent_owned,

    // sequencer context port
    output logic              o_save_valid,
    input  logic              i_save_ready,
    output logic [SLOT_W-1:0] o_save_slot,
    input  logic              i_saved_valid,
    output logic              o_saved_ready,
    input  logic [SLOT_W-1:0] i_saved_slot,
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
    input  logic [    SLOT_W-1:0] i_ob_beat_slot,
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
    output logic                  o_ob_load_fresh,

    // WR_SPILL
    output logic           o_wr_req_valid,
    input  logic           i_wr_req_ready,
    output dma_spill_req_t o_wr_req,
    output logic           o_wr_valid,
    input  logic           i_wr_ready,
    output dma_wdata_t     o_wr_data,
    input  logic           i_wr_done,
    input  logic           i_wr_err,

    // RD_RESTORE
    output logic           o_rd_req_valid,
    input  logic           i_rd_req_ready,
    output dma_spill_req_t o_rd_req,
    input  logic           i_rd_valid,
    output logic           o_rd_ready,
    input  dma_restore_t   i_rd_data
);

  logic                                       key_valid;
  logic       [         KEY_W-1:0]            key;
  logic                                       gcm_key_ready;
  logic                                       key_ready;
  logic       [              63:0]            counter;

  logic                                       start_valid;
  logic                                       start_ready;
  logic       [          IV_W-1:0]            start_iv;
  block_t                                     start_aad;
  logic                                       start_decrypt;
  logic       [  MSG_BLOCKS_W-1:0]            start_blocks;
  logic                                       in_valid;
  logic                                       in_ready;
  block_t                                     in_data;
  logic                                       out_valid;
  logic                                       out_ready;
  block_t                                     out_data;
  logic                                       tag_valid;
  logic                                       tag_ready;
  block_t                                     tag;

  logic                                       open_valid;
  logic       [SPILL_RECORD_W-1:0]            open_record;
  logic       [         JOB_W-1:0]            open_job;
  logic       [    IDENTITY_W-1:0]            open_identity;
  layout_t                                    open_layout;
  logic                                       held_valid;
  logic                                       abandon_valid;
  logic                                       write_error;
  logic                                       restore_valid;
  logic       [SPILL_RECORD_W-1:0]            restore_record;
  logic                                       free_valid;
  logic                                       free_ok;
  logic                                       integrity;
  logic       [SPILL_RECORD_W-1:0]            record;
  logic       [    IDENTITY_W-1:0]            read_identity;
  layout_t                                    read_layout;
  logic       [              63:0]            read_iv;
  block_t                                     read_tag;

  logic                                       run_valid;
  logic                                       run_restore;
  logic                                       run_split;
  logic       [               1:0]            run_seg_shift;
  logic       [     ADDRESS_W-1:0]            run_addresses;
  logic       [   DMA_BEATS_W-1:0]            run_blocks;
  spill_sec_t [               1:0]            run_sec;
  logic       [               1:0][GEN_W-1:0] run_gen;
  logic                                       busy;
  logic                                       read_error;

  block_t                                     held_tag;

  // The monitor bound in by the testbench reads these, so nothing in the unit uses them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       mon_spill_start;
  logic       [SPILL_RECORD_W-1:0]            mon_spill_record;
  logic       [              63:0]            mon_spill_iv;
  logic                                       mon_tag_store;
  logic       [SPILL_RECORD_W-1:0]            mon_tag_record;
  logic       [             127:0]            mon_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  wdw_spill_key u_key (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_scrubbing  (i_scrubbing),
      .i_ent_valid  (i_ent_valid),
      .i_ent_data   (i_ent_data),
      .o_ent_ready  (o_ent_ready),
      .o_ent_owned  (o_ent_owned),
      .o_key_valid  (key_valid),
      .o_key        (key),
      .i_key_ready  (gcm_key_ready),
      .o_key_ready  (key_ready),
      .i_spill_start(open_valid),
      .o_counter    (counter)
  );

  wdw_spill_gcm u_gcm (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_key_valid    (key_valid),
      .i_key          (key),
      .o_key_ready    (gcm_key_ready),
      .i_start_valid  (start_valid),
      .o_start_ready  (start_ready),
      .i_start_iv     (start_iv),
      .i_start_aad    (start_aad),
      .i_start_decrypt(start_decrypt),
      .i_start_blocks (start_blocks),
      .i_in_valid     (in_valid),
      .o_in_ready     (in_ready),
      .i_in_data      (in_data),
      .o_out_valid    (out_valid),
      .i_out_ready    (out_ready),
      .o_out_data     (out_data),
      .o_tag_valid    (tag_valid),
      .i_tag_ready    (tag_ready),
      .o_tag          (tag)
  );

  wdw_spill_table u_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_records       (i_spill_cfg.records),
      .i_status_clear  (i_status_clear),
      .i_key_ready     (key_ready),
      .i_open_valid    (open_valid),
      .i_open_record   (open_record),
      .i_open_job      (open_job),
      .i_open_identity (open_identity),
      .i_open_layout   (open_layout),
      .i_open_iv       (counter),
      .i_held_valid    (held_valid),
      .i_held_tag      (held_tag),
      .i_abandon_valid (abandon_valid),
      .i_write_error   (write_error),
      .i_restore_valid (restore_valid),
      .i_restore_record(restore_record),
      .i_release_valid (i_record_release_valid),
      .i_release_record(i_record_release),
      .i_free_valid    (free_valid),
      .i_free_ok       (free_ok),
      .i_integrity     (integrity),
      .i_read_record   (record),
      .o_read_identity (read_identity),
      .o_read_layout   (read_layout),
      .o_read_iv       (read_iv),
      .o_read_tag      (read_tag),
      .o_record_free   (o_record_free),
      .o_spill_status  (o_spill_status),
      .o_event_valid   (o_event_valid),
      .o_event         (o_event)
  );

  wdw_spill_ctrl u_ctrl (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_base              (i_spill_cfg.base),
      .i_key_ready         (key_ready),
      .i_spill_req_valid   (i_spill_req_valid),
      .o_spill_req_ready   (o_spill_req_ready),
      .i_spill_req         (i_spill_req),
      .i_restore_req_valid (i_restore_req_valid),
      .o_restore_req_ready (o_restore_req_ready),
      .i_restore_req       (i_restore_req),
      .o_spill_done_valid  (o_spill_done_valid),
      .o_spill_done        (o_spill_done),
      .o_restore_done_valid(o_restore_done_valid),
      .o_restore_done      (o_restore_done),
      .o_restore_job       (o_restore_job),
      .o_open_valid        (open_valid),
      .o_open_record       (open_record),
      .o_open_job          (open_job),
      .o_open_identity     (open_identity),
      .o_open_layout       (open_layout),
      .o_held_valid        (held_valid),
      .o_abandon_valid     (abandon_valid),
      .o_write_error       (write_error),
      .o_restore_valid     (restore_valid),
      .o_restore_record    (restore_record),
      .o_free_valid        (free_valid),
      .o_free_ok           (free_ok),
      .o_integrity         (integrity),
      .o_record            (record),
      .i_read_identity     (read_identity),
      .i_read_layout       (read_layout),
      .i_read_iv           (read_iv),
      .i_read_tag          (read_tag),
      .i_counter           (counter),
      .o_start_valid       (start_valid),
      .i_start_ready       (start_ready),
      .o_start_iv          (start_iv),
      .o_start_aad         (start_aad),
      .o_start_decrypt     (start_decrypt),
      .o_start_blocks      (start_blocks),
      .i_tag_valid         (tag_valid),
      .o_tag_ready         (tag_ready),
      .i_tag               (tag),
      .o_wr_req_valid      (o_wr_req_valid),
      .i_wr_req_ready      (i_wr_req_ready),
      .o_wr_req            (o_wr_req),
      .i_wr_done           (i_wr_done),
      .i_wr_err            (i_wr_err),
      .o_rd_req_valid      (o_rd_req_valid),
      .i_rd_req_ready      (i_rd_req_ready),
      .o_rd_req            (o_rd_req),
      .o_run_valid         (run_valid),
      .o_run_restore       (run_restore),
      .o_run_split         (run_split),
      .o_run_seg_shift     (run_seg_shift),
      .o_run_addresses     (run_addresses),
      .o_run_blocks        (run_blocks),
      .o_run_sec           (run_sec),
      .o_run_gen           (run_gen),
      .i_busy              (busy),
      .i_read_error        (read_error),
      .o_tag_store         (mon_tag_store),
      .o_tag               (held_tag)
  );

  wdw_spill_block u_block (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run_valid     (run_valid),
      .i_run_restore   (run_restore),
      .i_run_split     (run_split),
      .i_run_seg_shift (run_seg_shift),
      .i_run_addresses (run_addresses),
      .i_run_blocks    (run_blocks),
      .i_run_sec       (run_sec),
      .i_run_gen       (run_gen),
      .o_busy          (busy),
      .o_read_error    (read_error),
      .o_in_valid      (in_valid),
      .i_in_ready      (in_ready),
      .o_in_data       (in_data),
      .i_out_valid     (out_valid),
      .o_out_ready     (out_ready),
      .i_out_data      (out_data),
      .o_wr_valid      (o_wr_valid),
      .i_wr_ready      (i_wr_ready),
      .o_wr_data       (o_wr_data),
      .i_rd_valid      (i_rd_valid),
      .o_rd_ready      (o_rd_ready),
      .i_rd_data       (i_rd_data),
      .o_save_valid    (o_save_valid),
      .i_save_ready    (i_save_ready),
      .o_save_slot     (o_save_slot),
      .i_saved_valid   (i_saved_valid),
      .o_saved_ready   (o_saved_ready),
      .i_saved_last    (i_saved_last),
      .i_saved_word    (i_saved_word),
      .o_load_valid    (o_load_valid),
      .i_load_ready    (i_load_ready),
      .o_load_slot     (o_load_slot),
      .o_load_gen      (o_load_gen),
      .o_load_word     (o_load_word),
      .o_xfer_valid    (o_xfer_valid),
      .i_xfer_ready    (i_xfer_ready),
      .o_xfer          (o_xfer),
      .i_xfer_rsp_valid(i_xfer_rsp_valid),
      .i_xfer_rsp      (i_xfer_rsp),
      .o_ob_read_valid (o_ob_read_valid),
      .i_ob_read_ready (i_ob_read_ready),
      .o_ob_read_slot  (o_ob_read_slot),
      .i_ob_beat_valid (i_ob_beat_valid),
      .o_ob_beat_ready (o_ob_beat_ready),
      .i_ob_beat_index (i_ob_beat_index),
      .i_ob_beat_data  (i_ob_beat_data),
      .i_ob_beat_words (i_ob_beat_words),
      .i_ob_beat_fresh (i_ob_beat_fresh),
      .o_ob_load_valid (o_ob_load_valid),
      .i_ob_load_ready (i_ob_load_ready),
      .o_ob_load_slot  (o_ob_load_slot),
      .o_ob_load_index (o_ob_load_index),
      .o_ob_load_data  (o_ob_load_data),
      .o_ob_load_words (o_ob_load_words),
      .o_ob_load_fresh (o_ob_load_fresh)
  );

  assign mon_spill_start  = open_valid;
  assign mon_spill_record = open_record;
  assign mon_spill_iv     = counter;
  assign mon_tag_record   = record;
  assign mon_tag          = held_tag;

`ifndef SYNTHESIS
  a_saved_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_saved_valid && o_saved_ready |-> i_saved_slot == o_save_slot)
  else $error("wdw_spill: saved word of another slot");

  a_beat_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ob_beat_valid && o_ob_beat_ready |-> i_ob_beat_slot == o_ob_read_slot)
  else $error("wdw_spill: operand beat of another slot");

  a_event_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_spill_done_valid && o_restore_done_valid))
  else $error("wdw_spill: spill and restore ended in one cycle");
`endif

endmodule
