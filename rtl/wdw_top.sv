module wdw_top
  import wdw_pkg::*;
  import wdw_dp_pkg::*;
  import wdw_csr_pkg::*;
#(
    parameter bit WDW_HAS_4096   = 1'b1,
    parameter bit WDW_HAS_X25519 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // register port
    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    input  logic [15:0] i_axil_awaddr,
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [15:0] i_axil_araddr,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    // host memory port
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [    ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [     RID_W-1:0] o_axi_awuser,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [    DATA_W-1:0] o_axi_wdata,
    output logic [BEAT_BYTES-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [    ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [     RID_W-1:0] o_axi_aruser,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [    DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // entropy source
    input  logic        i_ent_valid,
    input  logic [63:0] i_ent_data,
    output logic        o_ent_ready,

    output logic [NUM_QUEUES-1:0] o_irq,

    // running queue of each segment, for observation only
    output logic [NUM_SEGS-1:0]              o_dbg_seg_valid,
    output logic [NUM_SEGS-1:0][QUEUE_W-1:0] o_dbg_seg_queue
);

  // register file outputs
  global_cfg_t                              global_cfg;
  logic                                     boot_start;
  boot_cfg_t                                boot_cfg;
  queue_cfg_t   [NUM_QUEUES-1:0]            queue_cfg;
  logic         [NUM_QUEUES-1:0]            queue_abort;
  queue_state_t [NUM_QUEUES-1:0]            queue_state;
  logic         [NUM_QUEUES-1:0]            irq_cpl;
  logic         [NUM_QUEUES-1:0]            irq_err;
  boot_status_t                             boot_status;
  logic                                     keys_scrubbing;
  logic                                     seq_scrubbing;
  logic                                     rev_scrubbing;
  logic                                     scrubbing;
  logic                                     sys_ready;
  logic                                     sys_error;
  logic                                     engine_ready;
  logic                                     dma_rvalid;
  logic                                     dma_rready;
  logic                                     dma_bvalid;
  logic                                     dma_bready;
  logic                                     fwd_ent_valid;
  logic                                     fwd_ent_ready;
  global_cfg_t                              fetch_cfg;

  // dma clients
  logic         [    NUM_RD-1:0]            rd_req_valid;
  logic         [    NUM_RD-1:0]            rd_req_ready;
  dma_req_t     [    NUM_RD-1:0]            rd_req;
  logic         [    NUM_RD-1:0]            rd_valid;
  logic         [    NUM_RD-1:0]            rd_ready;
  dma_rdata_t   [    NUM_RD-1:0]            rd_data;
  logic         [    NUM_WR-1:0]            wr_req_valid;
  logic         [    NUM_WR-1:0]            wr_req_ready;
  dma_req_t     [    NUM_WR-1:0]            wr_req;
  logic         [    NUM_WR-1:0]            wr_valid;
  logic         [    NUM_WR-1:0]            wr_ready;
  dma_wdata_t   [    NUM_WR-1:0]            wr_data;
  logic         [    NUM_WR-1:0]            wr_rsp_valid;
  dma_wrsp_t    [    NUM_WR-1:0]            wr_rsp;
  logic         [ NUM_SLOTS-1:0][GEN_W-1:0] slot_gen;
  logic         [ NUM_SLOTS-1:0]            slot_busy;
  logic                                     dma_err_valid;
  dma_err_t                                 dma_err;

  // context spill
  spill_cfg_t                               spill_cfg;
  logic         [           1:0]            spill_status_clear;
  spill_status_t                            spill_status;
  logic                                     spill_event_valid;
  spill_event_t                             spill_event;
  logic                                     spill_ent_valid;
  logic                                     spill_ent_ready;
  logic                                     spill_ent_owned;
  logic         [SPILL_RECORDS-1:0]         record_free;
  logic         [SPILL_RECORDS-1:0]         record_reserved;
  logic                                     spill_req_valid;
  logic                                     spill_req_ready;
  spill_req_t                               spill_req;
  logic                                     restore_req_valid;
  logic                                     restore_req_ready;
  restore_req_t                             restore_req;
  logic                                     spill_done_valid;
  spill_done_t                              spill_done;
  logic                                     restore_done_valid;
  restore_done_t                            restore_done;
  job_t                                     restore_job;
  logic                                     record_release_valid;
  logic         [SPILL_RECORD_W-1:0]        record_release;
  logic                                     spill_wr_req_valid;
  logic                                     spill_wr_req_ready;
  dma_spill_req_t                           spill_wr_req;
  logic                                     spill_wr_valid;
  logic                                     spill_wr_ready;
  dma_wdata_t                               spill_wr_data;
  logic                                     spill_wr_done;
  logic                                     spill_wr_err;
  logic                                     spill_rd_req_valid;
  logic                                     spill_rd_req_ready;
  dma_spill_req_t                           spill_rd_req;
  logic                                     spill_rd_valid;
  logic                                     spill_rd_ready;
  dma_restore_t                             spill_rd_data;

  // fetch and scheduler
  logic         [NUM_QUEUES-1:0]            head_valid;
  logic                                     head_write_valid;
  logic         [   QUEUE_W-1:0]            head_write_queue;
  op_e                                      head_write_op;
  cls_e                                     head_write_cls;
  key_type_e                                head_write_key_type;
  logic         [   QUEUE_W-1:0]            head_queue;
  head_info_t                               head_info;
  logic         [  TENANT_W-1:0]            head_tenant;
  logic         [     RID_W-1:0]            head_rid;
  logic         [NUM_QUEUES-1:0]            queue_enable;
  logic                                     weight_valid;
  logic         [   QUEUE_W-1:0]            weight_queue;
  logic         [           7:0]            weight;
  logic                                     admit_valid;
  logic         [   QUEUE_W-1:0]            admit_queue;
  logic                                     desc_valid;
  // fetch has checked the reserved and length fields, and the scheduler takes the fields it keeps
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                                    desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [          15:0]            desc_index;
  logic         [NUM_QUEUES-1:0]            cpl_space;
  logic                                     cpl_valid;
  logic                                     cpl_ready;
  cpl_req_t                                 cpl;

  // scheduler and key store
  logic                                     key_chk_valid;
  key_chk_req_t                             key_chk;
  logic                                     key_chk_rsp_valid;
  key_chk_e                                 key_chk_rsp;
  logic                                     key_use_valid;
  key_use_t                                 key_use;
  logic                                     key_cmd_valid;
  logic                                     key_cmd_ready;
  key_cmd_t                                 key_cmd;
  logic                                     key_cmd_done_valid;
  status_e                                  key_cmd_done_status;
  logic                                     sys_req_valid;
  logic                                     sys_req_ready;
  logic         [ GRANULE_W-1:0]            sys_req_handle;
  cls_e                                     sys_req_cls;
  logic                                     sys_done_valid;
  logic                                     sys_done_ok;

  // scheduler and sequencers
  logic                                     job_start_valid;
  job_t                                     job_start;
  logic         [ NUM_SLOTS-1:0]            ctx_run;
  logic         [ NUM_SLOTS-1:0]            ctx_stop;
  logic         [ NUM_SLOTS-1:0]            ctx_retire;
  logic         [ NUM_SLOTS-1:0]            ctx_done;
  status_e      [ NUM_SLOTS-1:0]            ctx_status;
  logic         [ NUM_SLOTS-1:0]            ctx_drained;
  logic         [ NUM_SLOTS-1:0]            ctx_ready;
  logic         [ NUM_SLOTS-1:0]            ctx_last;
  logic         [ NUM_SLOTS-1:0]            ctx_free;
  ring_cfg_t                                ring_cfg;
  logic                                     flush_valid;
  logic         [    SLOT_W-1:0]            flush_slot;
  logic                                     pair_busy;
  logic         [    SLOT_W-1:0]            pair_slot;

  // context save and load
  logic [NUM_SLOTS-1:0] ctx_hold;
  logic [NUM_SLOTS-1:0] ctx_parked;
  logic [NUM_SLOTS-1:0] ctx_quiet;
  logic [NUM_SLOTS-1:0] ctx_last_taken;
  logic                 save_valid;
  logic                 save_ready;
  logic [   SLOT_W-1:0] save_slot;
  logic                 saved_valid;
  logic                 saved_ready;
  logic [   SLOT_W-1:0] saved_slot;
  logic                 saved_last;
  logic [   DATA_W-1:0] saved_word;
  logic                 load_valid;
  logic                 load_ready;
  logic [   SLOT_W-1:0] load_slot;
  logic [    GEN_W-1:0] load_gen;
  logic [   DATA_W-1:0] load_word;
  logic [ NUM_SEGS-1:0] spill_xfer_valid;
  logic [ NUM_SEGS-1:0] spill_xfer_ready;
  xfer_req_t [NUM_SEGS-1:0] spill_xfer;

  // sequencers and converters
  logic                                     ld_valid;
  logic                                     ld_ready;
  ld_req_t                                  ld;
  logic                                     ld_done_valid;
  ld_done_t                                 ld_done;
  logic                                     rev_valid;
  logic                                     rev_ready;
  rev_req_t                                 rev;
  logic                                     rev_done_valid;
  rev_done_t                                rev_done;
  logic                                     rev_bits_valid;
  logic                                     rev_bits_ready;
  bit_word_t                                rev_bits;
  logic                                     key_req_valid;
  logic                                     key_req_ready;
  key_req_t                                 key_req;
  logic                                     key_done_valid;
  logic         [    SLOT_W-1:0]            key_done_slot;
  logic                                     key_bits_valid;
  logic                                     key_bits_ready;
  bit_word_t                                key_bits;

  // converter cross paths
  logic                                     fwd_word_valid;
  logic                                     fwd_word_ready;
  fwd_word_t                                fwd_word;
  logic                                     chk_valid;
  ld_done_t                                 chk;
  logic                                     rev_word_valid;
  logic                                     rev_word_ready;
  rev_word_t                                rev_word;
  logic                                     rev_want_valid;
  logic         [    SLOT_W-1:0]            rev_want_slot;
  logic                                     krd_valid;
  key_rd_req_t                              krd;
  logic                                     krd_rsp_valid;
  logic         [    WORD_W-1:0]            krd_rsp_data;

  // transfer buses
  logic                                     fwd_xfer_valid;
  logic                                     fwd_xfer_ready;
  xfer_req_t                                fwd_xfer;
  logic                                     keys_xfer_valid;
  logic                                     keys_xfer_ready;
  xfer_req_t                                keys_xfer;
  logic                                     rev_xfer_valid;
  logic                                     rev_xfer_ready;
  xfer_req_t                                rev_xfer;
  logic         [  NUM_SEGS-1:0]            seg_xfer_valid;
  xfer_req_t    [  NUM_SEGS-1:0]            seg_xfer;
  logic         [  NUM_SEGS-1:0]            seg_xfer_rsp_valid;
  xfer_rsp_t    [  NUM_SEGS-1:0]            seg_xfer_rsp;

  // lanes and ring
  dp_uop_t      [  NUM_SEGS-1:0]            seg_uop;
  dp_ringctl_t  [  NUM_SEGS-1:0]            ring_ctl;
  dp_ring_t     [ NUM_LANES-1:0]            lane_ring;
  dp_bcast_t    [ NUM_LANES-1:0]            lane_bcast;
  logic         [ NUM_LANES-1:0]            lane_xfer_rsp_valid;
  xfer_rsp_t    [ NUM_LANES-1:0]            lane_xfer_rsp;

  assign scrubbing = keys_scrubbing || seq_scrubbing || rev_scrubbing;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_enable
    assign queue_enable[q] = queue_cfg[q].enable;
  end

  // descriptor fetch starts only after the scrub
  always_comb begin
    fetch_cfg        = global_cfg;
    fetch_cfg.enable = global_cfg.enable && !scrubbing;
  end

  // no response or entropy word is taken while the engine scrubs
  assign o_axi_rready = dma_rready && !scrubbing;
  assign o_axi_bready = dma_bready && !scrubbing;
  assign dma_rvalid = i_axi_rvalid && !scrubbing;
  assign dma_bvalid = i_axi_bvalid && !scrubbing;
  // the spill key takes the first four entropy words after the scrub, and wdw_fwd the rest
  assign spill_ent_valid = i_ent_valid && spill_ent_owned;
  assign fwd_ent_valid = i_ent_valid && !scrubbing && !spill_ent_owned;
  assign o_ent_ready = spill_ent_owned ? spill_ent_ready : fwd_ent_ready && !scrubbing;
  assign engine_ready = boot_status.done && sys_ready && !scrubbing;

  // statistics events
  stat_events_t                     stat_events;
  // only the queue and status of a record beat are counted
  /* verilator lint_off UNUSEDSIGNAL */
  cpl_rec_t                         record_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [      QUEUE_W-1:0] record_queue;
  logic         [   NUM_QUEUES-1:0] record_ok_r;
  logic         [  2**AXI_ID_W-1:0] burst_error_r;
  logic                             read_error;
  logic         [     NUM_SEGS-1:0] stat_seg_busy;
  logic         [    NUM_SLOTS-1:0] stat_swapped;
  logic                             stat_charge_valid;
  logic         [      QUEUE_W-1:0] stat_charge_queue;
  logic         [STAT_AMOUNT_W-1:0] stat_charge_amount;

  assign record_beat  = cpl_rec_t'(wr_data[WR_CPL].data);
  assign record_queue = {wr_rsp[WR_CPL].tag.slot[1:0], wr_rsp[WR_CPL].tag.gen};
  assign read_error   = i_axi_rvalid && o_axi_rready && i_axi_rresp[1];

  // one record of a queue is written at a time, so its status waits here for the response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_ok_r <= '0;
    end else if (wr_valid[WR_CPL] && wr_ready[WR_CPL]) begin
      record_ok_r[record_beat.queue[QUEUE_W-1:0]] <= record_beat.status == 8'(ST_OK);
    end
  end

  // a read burst with an error beat counts once, at its last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_error_r <= '0;
    end else if (i_axi_rvalid && o_axi_rready) begin
      burst_error_r[i_axi_rid] <= !i_axi_rlast && (burst_error_r[i_axi_rid] || i_axi_rresp[1]);
    end
  end

  always_comb begin
    stat_events = '0;
    stat_events.seg_busy = stat_seg_busy;
    stat_events.swapped = stat_swapped;
    stat_events.dma_errors    = 2'(i_axi_bvalid && o_axi_bready && i_axi_bresp[1])
        + 2'(i_axi_rvalid && o_axi_rready && i_axi_rlast && (burst_error_r[i_axi_rid] || read_error));
    stat_events.charge_valid = stat_charge_valid;
    stat_events.charge_queue = stat_charge_queue;
    stat_events.charge_amount = stat_charge_amount;
    stat_events.record_valid = wr_rsp_valid[WR_CPL] && !wr_rsp[WR_CPL].err;
    stat_events.record_queue = record_queue;
    stat_events.record_ok = record_ok_r[record_queue];
  end

  wdw_csr #(
      .WDW_HAS_4096  (WDW_HAS_4096),
      .WDW_HAS_X25519(WDW_HAS_X25519)
  ) u_csr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_global_cfg  (global_cfg),
      .o_boot_start  (boot_start),
      .o_boot_cfg    (boot_cfg),
      .o_queue_cfg   (queue_cfg),
      .o_queue_abort (queue_abort),
      .o_weight_valid(weight_valid),
      .o_weight_queue(weight_queue),
      .o_weight      (weight),
      .i_queue_state (queue_state),
      .i_irq_cpl     (irq_cpl),
      .i_irq_err     (irq_err),
      .i_boot_status (boot_status),
      .i_scrubbing   (scrubbing),
      .i_sys_ready   (sys_ready),
      .i_sys_error   (sys_error),
      .i_stat_events (stat_events),
      .o_spill_cfg        (spill_cfg),
      .o_spill_status_clear(spill_status_clear),
      .i_spill_status     (spill_status),
      .i_spill_reserved   (record_reserved),
      .i_spill_event_valid(spill_event_valid),
      .i_spill_event      (spill_event),
      .o_irq         (o_irq)
  );

  wdw_fetch #(
      .WDW_HAS_4096  (WDW_HAS_4096),
      .WDW_HAS_X25519(WDW_HAS_X25519)
  ) u_fetch (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_global_cfg         (fetch_cfg),
      .i_queue_cfg          (queue_cfg),
      .i_queue_abort        (queue_abort),
      .o_queue_state        (queue_state),
      .o_irq_cpl            (irq_cpl),
      .o_irq_err            (irq_err),
      .i_engine_ready       (engine_ready),
      .o_rd_req_valid       (rd_req_valid[RD_DESC]),
      .i_rd_req_ready       (rd_req_ready[RD_DESC]),
      .o_rd_req             (rd_req[RD_DESC]),
      .i_rd_valid           (rd_valid[RD_DESC]),
      .o_rd_ready           (rd_ready[RD_DESC]),
      .i_rd_data            (rd_data[RD_DESC]),
      .o_wr_req_valid       (wr_req_valid[WR_CPL]),
      .i_wr_req_ready       (wr_req_ready[WR_CPL]),
      .o_wr_req             (wr_req[WR_CPL]),
      .o_wr_valid           (wr_valid[WR_CPL]),
      .i_wr_ready           (wr_ready[WR_CPL]),
      .o_wr_data            (wr_data[WR_CPL]),
      .i_wr_rsp_valid       (wr_rsp_valid[WR_CPL]),
      .i_wr_rsp             (wr_rsp[WR_CPL]),
      .o_head_valid         (head_valid),
      .o_head_write_valid   (head_write_valid),
      .o_head_write_queue   (head_write_queue),
      .o_head_write_op      (head_write_op),
      .o_head_write_cls     (head_write_cls),
      .o_head_write_key_type(head_write_key_type),
      .i_head_queue         (head_queue),
      .o_head_info          (head_info),
      .o_head_tenant        (head_tenant),
      .o_head_rid           (head_rid),
      .i_admit_valid        (admit_valid),
      .i_admit_queue        (admit_queue),
      .o_desc_valid         (desc_valid),
      .o_desc               (desc),
      .o_desc_index         (desc_index),
      .o_cpl_space          (cpl_space),
      .i_cpl_valid          (cpl_valid),
      .o_cpl_ready          (cpl_ready),
      .i_cpl                (cpl)
  );

  wdw_dma u_dma (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_axi_awvalid      (o_axi_awvalid),
      .i_axi_awready      (i_axi_awready),
      .o_axi_awid         (o_axi_awid),
      .o_axi_awaddr       (o_axi_awaddr),
      .o_axi_awlen        (o_axi_awlen),
      .o_axi_awsize       (o_axi_awsize),
      .o_axi_awburst      (o_axi_awburst),
      .o_axi_awuser       (o_axi_awuser),
      .o_axi_wvalid       (o_axi_wvalid),
      .i_axi_wready       (i_axi_wready),
      .o_axi_wdata        (o_axi_wdata),
      .o_axi_wstrb        (o_axi_wstrb),
      .o_axi_wlast        (o_axi_wlast),
      .i_axi_bvalid       (dma_bvalid),
      .o_axi_bready       (dma_bready),
      .i_axi_bid          (i_axi_bid),
      .i_axi_bresp        (i_axi_bresp),
      .o_axi_arvalid      (o_axi_arvalid),
      .i_axi_arready      (i_axi_arready),
      .o_axi_arid         (o_axi_arid),
      .o_axi_araddr       (o_axi_araddr),
      .o_axi_arlen        (o_axi_arlen),
      .o_axi_arsize       (o_axi_arsize),
      .o_axi_arburst      (o_axi_arburst),
      .o_axi_aruser       (o_axi_aruser),
      .i_axi_rvalid       (dma_rvalid),
      .o_axi_rready       (dma_rready),
      .i_axi_rid          (i_axi_rid),
      .i_axi_rdata        (i_axi_rdata),
      .i_axi_rresp        (i_axi_rresp),
      .i_axi_rlast        (i_axi_rlast),
      .i_rd_req_valid     (rd_req_valid),
      .o_rd_req_ready     (rd_req_ready),
      .i_rd_req           (rd_req),
      .o_rd_valid         (rd_valid),
      .i_rd_ready         (rd_ready),
      .o_rd_data          (rd_data),
      .i_wr_req_valid     (wr_req_valid),
      .o_wr_req_ready     (wr_req_ready),
      .i_wr_req           (wr_req),
      .i_wr_valid         (wr_valid),
      .o_wr_ready         (wr_ready),
      .i_wr_data          (wr_data),
      .o_wr_rsp_valid     (wr_rsp_valid),
      .o_wr_rsp           (wr_rsp),
      .i_spill_req_valid  (spill_wr_req_valid),
      .o_spill_req_ready  (spill_wr_req_ready),
      .i_spill_req        (spill_wr_req),
      .i_spill_valid      (spill_wr_valid),
      .o_spill_ready      (spill_wr_ready),
      .i_spill_data       (spill_wr_data),
      .o_spill_done       (spill_wr_done),
      .o_spill_err        (spill_wr_err),
      .i_restore_req_valid(spill_rd_req_valid),
      .o_restore_req_ready(spill_rd_req_ready),
      .i_restore_req      (spill_rd_req),
      .o_restore_valid    (spill_rd_valid),
      .i_restore_ready    (spill_rd_ready),
      .o_restore_data     (spill_rd_data),
      .i_sys_rid          (global_cfg.sys_rid),
      .i_slot_gen         (slot_gen),
      .o_slot_busy        (slot_busy),
      .o_err_valid        (dma_err_valid),
      .o_err              (dma_err)
  );

  wdw_sched #(
      .WDW_HAS_4096  (WDW_HAS_4096),
      .WDW_HAS_X25519(WDW_HAS_X25519)
  ) u_sched (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_slice              (global_cfg.slice),
      .i_quantum            (global_cfg.quantum[23:0]),
      .i_sys_rid            (global_cfg.sys_rid),
      .i_queue_enable       (queue_enable),
      .i_weight_valid       (weight_valid),
      .i_weight_queue       (weight_queue),
      .i_weight             (weight),
      .i_queue_abort        (queue_abort),
      .i_engine_ready       (engine_ready),
      .i_head_write_valid   (head_write_valid),
      .i_head_write_queue   (head_write_queue),
      .i_head_write_op      (head_write_op),
      .i_head_write_cls     (head_write_cls),
      .i_head_write_key_type(head_write_key_type),
      .i_head_valid         (head_valid),
      .o_head_queue         (head_queue),
      .i_head_info          (head_info),
      .i_head_tenant        (head_tenant),
      .i_head_rid           (head_rid),
      .o_admit_valid        (admit_valid),
      .o_admit_queue        (admit_queue),
      .i_desc_valid         (desc_valid),
      .i_desc_flags         (desc.flags),
      .i_desc_exp_bits      (desc.exp_bits),
      .i_desc_in_addr       (desc.in_addr),
      .i_desc_out_addr      (desc.out_addr),
      .i_desc_cookie        (desc.cookie),
      .i_desc_index         (desc_index),
      .i_cpl_space          (cpl_space),
      .o_cpl_valid          (cpl_valid),
      .i_cpl_ready          (cpl_ready),
      .o_cpl                (cpl),
      .o_key_chk_valid      (key_chk_valid),
      .o_key_chk            (key_chk),
      .i_key_chk_valid      (key_chk_rsp_valid),
      .i_key_chk            (key_chk_rsp),
      .o_key_use_valid      (key_use_valid),
      .o_key_use            (key_use),
      .o_key_cmd_valid      (key_cmd_valid),
      .i_key_cmd_ready      (key_cmd_ready),
      .o_key_cmd            (key_cmd),
      .i_key_cmd_done_valid (key_cmd_done_valid),
      .i_key_cmd_done_status(key_cmd_done_status),
      .i_sys_req_valid      (sys_req_valid),
      .o_sys_req_ready      (sys_req_ready),
      .i_sys_req_handle     (sys_req_handle),
      .i_sys_req_cls        (sys_req_cls),
      .o_sys_done_valid     (sys_done_valid),
      .o_sys_done_ok        (sys_done_ok),
      .o_job_start_valid    (job_start_valid),
      .o_job_start          (job_start),
      .o_ctx_run            (ctx_run),
      .o_ctx_stop           (ctx_stop),
      .o_ctx_retire         (ctx_retire),
      .i_ctx_done           (ctx_done),
      .i_ctx_status         (ctx_status),
      .i_ctx_drained        (ctx_drained),
      .i_ctx_ready          (ctx_ready),
      .i_ctx_last           (ctx_last),
      .i_ctx_free           (ctx_free),
      .o_ring_cfg           (ring_cfg),
      .o_slot_gen           (slot_gen),
      .i_slot_busy          (slot_busy),
      .i_dma_err_valid      (dma_err_valid),
      .i_dma_err            (dma_err),
      .o_flush_valid        (flush_valid),
      .o_flush_slot         (flush_slot),
      .o_stat_seg_busy      (stat_seg_busy),
      .o_stat_swapped       (stat_swapped),
      .o_stat_charge_valid  (stat_charge_valid),
      .o_stat_charge_queue  (stat_charge_queue),
      .o_stat_charge_amount (stat_charge_amount),
      .o_dbg_seg_valid      (o_dbg_seg_valid),
      .o_dbg_seg_queue      (o_dbg_seg_queue),
      .i_pair_busy          (pair_busy),
      .i_pair_slot          (pair_slot),
      .i_spill_enable       (spill_cfg.enable),
      .i_spill_hold         (spill_cfg.hold),
      .i_spill_key_ready    (spill_status.key_ready),
      .i_spill_write_error  (spill_status.write_error),
      .i_record_free        (record_free),
      .o_spill_req_valid    (spill_req_valid),
      .i_spill_req_ready    (spill_req_ready),
      .o_spill_req          (spill_req),
      .o_restore_req_valid  (restore_req_valid),
      .i_restore_req_ready  (restore_req_ready),
      .o_restore_req        (restore_req),
      .i_spill_done_valid   (spill_done_valid),
      .i_spill_done         (spill_done),
      .i_restore_done_valid (restore_done_valid),
      .i_restore_done       (restore_done),
      .o_record_release_valid(record_release_valid),
      .o_record_release     (record_release),
      .o_record_reserved    (record_reserved),
      .o_ctx_hold           (ctx_hold),
      .i_ctx_parked         (ctx_parked),
      .i_ctx_quiet          (ctx_quiet),
      .i_ctx_last_taken     (ctx_last_taken)
  );

  wdw_keys #(
      .WDW_HAS_X25519(WDW_HAS_X25519)
  ) u_keys (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_global_cfg         (global_cfg),
      .i_boot_done          (boot_status.done),
      .o_scrubbing          (keys_scrubbing),
      .o_sys_ready          (sys_ready),
      .o_sys_error          (sys_error),
      .i_key_chk_valid      (key_chk_valid),
      .i_key_chk            (key_chk),
      .o_key_chk_valid      (key_chk_rsp_valid),
      .o_key_chk            (key_chk_rsp),
      .i_key_use_valid      (key_use_valid),
      .i_key_use            (key_use),
      .i_key_cmd_valid      (key_cmd_valid),
      .o_key_cmd_ready      (key_cmd_ready),
      .i_key_cmd            (key_cmd),
      .o_key_cmd_done_valid (key_cmd_done_valid),
      .o_key_cmd_done_status(key_cmd_done_status),
      .o_sys_req_valid      (sys_req_valid),
      .i_sys_req_ready      (sys_req_ready),
      .o_sys_req_handle     (sys_req_handle),
      .o_sys_req_cls        (sys_req_cls),
      .i_sys_done_valid     (sys_done_valid),
      .i_sys_done_ok        (sys_done_ok),
      .o_rd_req_valid       (rd_req_valid[RD_KEY]),
      .i_rd_req_ready       (rd_req_ready[RD_KEY]),
      .o_rd_req             (rd_req[RD_KEY]),
      .i_rd_valid           (rd_valid[RD_KEY]),
      .o_rd_ready           (rd_ready[RD_KEY]),
      .i_rd_data            (rd_data[RD_KEY]),
      .i_key_req_valid      (key_req_valid),
      .o_key_req_ready      (key_req_ready),
      .i_key_req            (key_req),
      .o_key_done_valid     (key_done_valid),
      .o_key_done_slot      (key_done_slot),
      .o_bits_valid         (key_bits_valid),
      .i_bits_ready         (key_bits_ready),
      .o_bits               (key_bits),
      .o_xfer_valid         (keys_xfer_valid),
      .i_xfer_ready         (keys_xfer_ready),
      .o_xfer               (keys_xfer),
      .i_xfer_rsp_valid     (seg_xfer_rsp_valid),
      .i_xfer_rsp           (seg_xfer_rsp),
      .i_krd_valid          (krd_valid),
      .i_krd                (krd),
      .o_krd_valid          (krd_rsp_valid),
      .o_krd_data           (krd_rsp_data),
      .i_flush_valid        (flush_valid),
      .i_flush_slot         (flush_slot),
      .o_pair_busy          (pair_busy),
      .o_pair_slot          (pair_slot)
  );


  wdw_seq #(
      .WDW_HAS_4096  (WDW_HAS_4096),
      .WDW_HAS_X25519(WDW_HAS_X25519)
  ) u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_scrubbing      (seq_scrubbing),
      .i_job_start_valid(job_start_valid),
      .i_job_start      (job_start),
      .i_ctx_run        (ctx_run),
      .i_ctx_stop       (ctx_stop),
      .i_ctx_retire     (ctx_retire),
      .o_ctx_done       (ctx_done),
      .o_ctx_status     (ctx_status),
      .o_ctx_drained    (ctx_drained),
      .o_ctx_ready      (ctx_ready),
      .o_ctx_last       (ctx_last),
      .o_ctx_last_taken (ctx_last_taken),
      .o_ctx_free       (ctx_free),
      .o_ld_valid       (ld_valid),
      .i_ld_ready       (ld_ready),
      .o_ld             (ld),
      .i_ld_done_valid  (ld_done_valid),
      .i_ld_done        (ld_done),
      .o_rev_valid      (rev_valid),
      .i_rev_ready      (rev_ready),
      .o_rev            (rev),
      .i_rev_done_valid (rev_done_valid),
      .i_rev_done       (rev_done),
      .i_rev_bits_valid (rev_bits_valid),
      .o_rev_bits_ready (rev_bits_ready),
      .i_rev_bits       (rev_bits),
      .o_key_valid      (key_req_valid),
      .i_key_ready      (key_req_ready),
      .o_key            (key_req),
      .i_key_done_valid (key_done_valid),
      .i_key_done_slot  (key_done_slot),
      .i_key_bits_valid (key_bits_valid),
      .o_key_bits_ready (key_bits_ready),
      .i_key_bits       (key_bits),
      .i_fwd_xfer_valid (fwd_xfer_valid),
      .o_fwd_xfer_ready (fwd_xfer_ready),
      .i_fwd_xfer       (fwd_xfer),
      .i_keys_xfer_valid(keys_xfer_valid),
      .o_keys_xfer_ready(keys_xfer_ready),
      .i_keys_xfer      (keys_xfer),
      .i_rev_xfer_valid (rev_xfer_valid),
      .o_rev_xfer_ready (rev_xfer_ready),
      .i_rev_xfer       (rev_xfer),
      .o_seg_xfer_valid (seg_xfer_valid),
      .o_seg_xfer       (seg_xfer),
      .o_seg_uop        (seg_uop),
      .o_ring_ctl       (ring_ctl),
      .i_ctx_hold       (ctx_hold),
      .o_ctx_parked     (ctx_parked),
      .o_ctx_quiet      (ctx_quiet),
      .i_save_valid     (save_valid),
      .o_save_ready     (save_ready),
      .i_save_slot      (save_slot),
      .o_saved_valid    (saved_valid),
      .i_saved_ready    (saved_ready),
      .o_saved_slot     (saved_slot),
      .o_saved_last     (saved_last),
      .o_saved_word     (saved_word),
      .i_load_valid     (load_valid),
      .o_load_ready     (load_ready),
      .i_load_slot      (load_slot),
      .i_load_gen       (load_gen),
      .i_load_word      (load_word),
      .i_restore_valid     (restore_req_valid && restore_req_ready),
      .i_restore_sec       (restore_req.sec),
      .i_restore_gen       (restore_req.gen),
      .i_restore_done_valid(restore_done_valid),
      .i_restore_done_ok   (restore_done.status == ST_OK),
      .i_restore_job       (restore_job),
      .i_spill_valid    (spill_xfer_valid),
      .o_spill_ready    (spill_xfer_ready),
      .i_spill          (spill_xfer)
  );

  wdw_fwd #(
      .WDW_HAS_4096(WDW_HAS_4096)
  ) u_fwd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_boot_cfg      (boot_cfg),
      .i_boot_start    (boot_start),
      .o_boot_status   (boot_status),
      .o_op_req_valid  (rd_req_valid[RD_OPERAND]),
      .i_op_req_ready  (rd_req_ready[RD_OPERAND]),
      .o_op_req        (rd_req[RD_OPERAND]),
      .i_op_valid      (rd_valid[RD_OPERAND]),
      .o_op_ready      (rd_ready[RD_OPERAND]),
      .i_op_data       (rd_data[RD_OPERAND]),
      .o_boot_req_valid(rd_req_valid[RD_BOOT]),
      .i_boot_req_ready(rd_req_ready[RD_BOOT]),
      .o_boot_req      (rd_req[RD_BOOT]),
      .i_boot_valid    (rd_valid[RD_BOOT]),
      .o_boot_ready    (rd_ready[RD_BOOT]),
      .i_boot_data     (rd_data[RD_BOOT]),
      .i_ent_valid     (fwd_ent_valid),
      .i_ent_data      (i_ent_data),
      .o_ent_ready     (fwd_ent_ready),
      .i_ld_valid      (ld_valid),
      .o_ld_ready      (ld_ready),
      .i_ld            (ld),
      .o_ld_done_valid (ld_done_valid),
      .o_ld_done       (ld_done),
      .i_rev_word_valid(rev_word_valid),
      .o_rev_word_ready(rev_word_ready),
      .i_rev_word      (rev_word),
      .o_rev_want_valid(rev_want_valid),
      .o_rev_want_slot (rev_want_slot),
      .o_fwd_word_valid(fwd_word_valid),
      .i_fwd_word_ready(fwd_word_ready),
      .o_fwd_word      (fwd_word),
      .i_chk_valid     (chk_valid),
      .i_chk           (chk),
      .o_xfer_valid    (fwd_xfer_valid),
      .i_xfer_ready    (fwd_xfer_ready),
      .o_xfer          (fwd_xfer),
      .i_flush_valid   (flush_valid),
      .i_flush_slot    (flush_slot)
  );

  // operand entry spill port
  logic                               ob_read_valid;
  logic                               ob_read_ready;
  logic [                 SLOT_W-1:0] ob_read_slot;
  logic                               ob_beat_valid;
  logic                               ob_beat_ready;
  logic [                 SLOT_W-1:0] ob_beat_slot;
  logic [wdw_rev_pkg::BEAT_IDX_W-1:0] ob_beat_index;
  logic [                 DATA_W-1:0] ob_beat_data;
  logic [   wdw_rev_pkg::OB_WORD_W:0] ob_beat_words;
  logic                               ob_beat_fresh;
  logic                               ob_load_valid;
  logic                               ob_load_ready;
  logic [                 SLOT_W-1:0] ob_load_slot;
  logic [wdw_rev_pkg::BEAT_IDX_W-1:0] ob_load_index;
  logic [                 DATA_W-1:0] ob_load_data;
  logic [   wdw_rev_pkg::OB_WORD_W:0] ob_load_words;
  logic                               ob_load_fresh;

  wdw_rev u_rev (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_scrubbing     (rev_scrubbing),
      .i_rev_valid     (rev_valid),
      .o_rev_ready     (rev_ready),
      .i_rev           (rev),
      .o_rev_done_valid(rev_done_valid),
      .o_rev_done      (rev_done),
      .o_bits_valid    (rev_bits_valid),
      .i_bits_ready    (rev_bits_ready),
      .o_bits          (rev_bits),
      .o_wr_req_valid  (wr_req_valid[WR_RESULT]),
      .i_wr_req_ready  (wr_req_ready[WR_RESULT]),
      .o_wr_req        (wr_req[WR_RESULT]),
      .o_wr_valid      (wr_valid[WR_RESULT]),
      .i_wr_ready      (wr_ready[WR_RESULT]),
      .o_wr_data       (wr_data[WR_RESULT]),
      .i_wr_rsp_valid  (wr_rsp_valid[WR_RESULT]),
      .i_wr_rsp        (wr_rsp[WR_RESULT]),
      .o_xfer_valid    (rev_xfer_valid),
      .i_xfer_ready    (rev_xfer_ready),
      .o_xfer          (rev_xfer),
      .i_xfer_rsp_valid(seg_xfer_rsp_valid),
      .i_xfer_rsp      (seg_xfer_rsp),
      .i_fwd_word_valid(fwd_word_valid),
      .o_fwd_word_ready(fwd_word_ready),
      .i_fwd_word      (fwd_word),
      .o_chk_valid     (chk_valid),
      .o_chk           (chk),
      .o_rev_word_valid(rev_word_valid),
      .i_rev_word_ready(rev_word_ready),
      .o_rev_word      (rev_word),
      .i_rev_want_valid(rev_want_valid),
      .i_rev_want_slot (rev_want_slot),
      .o_krd_valid     (krd_valid),
      .o_krd           (krd),
      .i_krd_valid     (krd_rsp_valid),
      .i_krd_data      (krd_rsp_data),
      .i_ob_read_valid (ob_read_valid),
      .o_ob_read_ready (ob_read_ready),
      .i_ob_read_slot  (ob_read_slot),
      .o_ob_beat_valid (ob_beat_valid),
      .i_ob_beat_ready (ob_beat_ready),
      .o_ob_beat_slot  (ob_beat_slot),
      .o_ob_beat_index (ob_beat_index),
      .o_ob_beat_data  (ob_beat_data),
      .o_ob_beat_words (ob_beat_words),
      .o_ob_beat_fresh (ob_beat_fresh),
      // the scheduler's flush of a spilled slot clears its operand entry
      .i_ob_load_valid (ob_load_valid),
      .o_ob_load_ready (ob_load_ready),
      .i_ob_load_slot  (ob_load_slot),
      .i_ob_load_index (ob_load_index),
      .i_ob_load_data  (ob_load_data),
      .i_ob_load_words (ob_load_words),
      .i_ob_load_fresh (ob_load_fresh),
      .i_flush_valid   (flush_valid),
      .i_flush_slot    (flush_slot)
  );

  wdw_spill u_spill (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_spill_cfg         (spill_cfg),
      .i_status_clear      (spill_status_clear),
      .o_spill_status      (spill_status),
      .o_event_valid       (spill_event_valid),
      .o_event             (spill_event),
      .o_record_free       (record_free),
      .i_spill_req_valid   (spill_req_valid),
      .o_spill_req_ready   (spill_req_ready),
      .i_spill_req         (spill_req),
      .i_restore_req_valid (restore_req_valid),
      .o_restore_req_ready (restore_req_ready),
      .i_restore_req       (restore_req),
      .o_spill_done_valid  (spill_done_valid),
      .o_spill_done        (spill_done),
      .o_restore_done_valid(restore_done_valid),
      .o_restore_done      (restore_done),
      .o_restore_job       (restore_job),
      .i_record_release_valid(record_release_valid),
      .i_record_release    (record_release),
      .i_scrubbing         (scrubbing),
      .i_ent_valid         (spill_ent_valid),
      .i_ent_data          (i_ent_data),
      .o_ent_ready         (spill_ent_ready),
      .o_ent_owned         (spill_ent_owned),
      .o_save_valid        (save_valid),
      .i_save_ready        (save_ready),
      .o_save_slot         (save_slot),
      .i_saved_valid       (saved_valid),
      .o_saved_ready       (saved_ready),
      .i_saved_slot        (saved_slot),
      .i_saved_last        (saved_last),
      .i_saved_word        (saved_word),
      .o_load_valid        (load_valid),
      .i_load_ready        (load_ready),
      .o_load_slot         (load_slot),
      .o_load_gen          (load_gen),
      .o_load_word         (load_word),
      .o_xfer_valid        (spill_xfer_valid),
      .i_xfer_ready        (spill_xfer_ready),
      .o_xfer              (spill_xfer),
      .i_xfer_rsp_valid    (seg_xfer_rsp_valid),
      .i_xfer_rsp          (seg_xfer_rsp),
      .o_ob_read_valid     (ob_read_valid),
      .i_ob_read_ready     (ob_read_ready),
      .o_ob_read_slot      (ob_read_slot),
      .i_ob_beat_valid     (ob_beat_valid),
      .o_ob_beat_ready     (ob_beat_ready),
      .i_ob_beat_slot      (ob_beat_slot),
      .i_ob_beat_index     (ob_beat_index),
      .i_ob_beat_data      (ob_beat_data),
      .i_ob_beat_words     (ob_beat_words),
      .i_ob_beat_fresh     (ob_beat_fresh),
      .o_ob_load_valid     (ob_load_valid),
      .i_ob_load_ready     (ob_load_ready),
      .o_ob_load_slot      (ob_load_slot),
      .o_ob_load_index     (ob_load_index),
      .o_ob_load_data      (ob_load_data),
      .o_ob_load_words     (ob_load_words),
      .o_ob_load_fresh     (ob_load_fresh),
      .o_wr_req_valid      (spill_wr_req_valid),
      .i_wr_req_ready      (spill_wr_req_ready),
      .o_wr_req            (spill_wr_req),
      .o_wr_valid          (spill_wr_valid),
      .i_wr_ready          (spill_wr_ready),
      .o_wr_data           (spill_wr_data),
      .i_wr_done           (spill_wr_done),
      .i_wr_err            (spill_wr_err),
      .o_rd_req_valid      (spill_rd_req_valid),
      .i_rd_req_ready      (spill_rd_req_ready),
      .o_rd_req            (spill_rd_req),
      .i_rd_valid          (spill_rd_valid),
      .o_rd_ready          (spill_rd_ready),
      .i_rd_data           (spill_rd_data)
  );

  // lanes and ring

  // the worst lane's constant slice must fit in both builds
  if (cslice_need(WDW_HAS_4096) > CONST_WORDS) begin : g_const_overflow
    $error("constant slice needs %0d words", cslice_need(WDW_HAS_4096));
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    wdw_lane u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_const         (wdw_lane_pkg::lane_constants(lane)),
        .i_uop           (seg_uop[lane/LANES_PER_SEG]),
        .i_xfer_valid    (seg_xfer_valid[lane/LANES_PER_SEG]),
        .i_xfer          (seg_xfer[lane/LANES_PER_SEG]),
        .o_xfer_rsp_valid(lane_xfer_rsp_valid[lane]),
        .o_xfer_rsp      (lane_xfer_rsp[lane]),
        .o_ring          (lane_ring[lane]),
        .i_bcast         (lane_bcast[lane])
    );
  end

  wdw_ring u_ring (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_ring_cfg           (ring_cfg),
      .i_ring_ctl           (ring_ctl),
      .i_lane_ring          (lane_ring),
      .o_lane_bcast         (lane_bcast),
      .i_lane_xfer_rsp_valid(lane_xfer_rsp_valid),
      .i_lane_xfer_rsp      (lane_xfer_rsp),
      .o_seg_xfer_rsp_valid (seg_xfer_rsp_valid),
      .o_seg_xfer_rsp       (seg_xfer_rsp)
  );

`ifndef SYNTHESIS
  // a restore starts a job's contexts without a job start, with the tenant and shape of its spill
  logic [JOB_ENTRIES-1:0][TENANT_W-1:0] job_tenant_r;
  logic [JOB_ENTRIES-1:0]               job_split_r;
  logic                                 restore_take;
  logic [1:0]                           restore_section;

  assign restore_take = restore_req_valid && restore_req_ready;
  assign restore_section = {job_split_r[restore_req.job], 1'b1};

  always_ff @(posedge i_clk) begin
    if (spill_req_valid && spill_req_ready) begin
      job_tenant_r[spill_req.job] <= spill_req.ident.tenant;
      job_split_r[spill_req.job]  <= spill_req.split;
    end
  end

  // a job finds its bank zeroized when the bank last served another tenant
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] bank_clean;
  logic [NUM_SEGS-1:0][NUM_BANKS-1:0][TENANT_W-1:0] bank_tenant_r;
  logic [NUM_SEGS-1:0][NUM_BANKS-1:0] bank_used_r;
  logic [NUM_SEGS-1:0] bank_stale;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_bank_clean
    assign bank_clean[lane] = g_lane[lane].u_lane.u_core.u_bank.clean;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_used_r <= '0;
    end else begin
      for (int seg = 0; seg < NUM_SEGS; seg++) begin
        if (job_start_valid && job_start.seg_mask[seg]) begin
          bank_used_r[seg][job_start.slot[0]]   <= 1'b1;
          bank_tenant_r[seg][job_start.slot[0]] <= job_start.tenant;
        end
        for (int section = 0; section < 2; section++) begin
          if (restore_take && restore_section[section] && restore_req.sec[section].seg_mask[seg]) begin
            bank_used_r[seg][restore_req.sec[section].slot[0]]   <= 1'b1;
            bank_tenant_r[seg][restore_req.sec[section].slot[0]] <= job_tenant_r[restore_req.job];
          end
        end
      end
    end
  end

  always_comb begin
    for (int seg = 0; seg < NUM_SEGS; seg++) begin
      bank_stale[seg] = 1'b0;
      for (int lane = seg * LANES_PER_SEG; lane < (seg + 1) * LANES_PER_SEG; lane++) begin
        if (!bank_clean[lane][job_start.slot[0]]) bank_stale[seg] = 1'b1;
      end
    end
  end

  for (genvar seg = 0; seg < NUM_SEGS; seg++) begin : g_zeroized
    a_bank_zeroized :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        job_start_valid && job_start.seg_mask[seg]
        && (!bank_used_r[seg][job_start.slot[0]]
            || bank_tenant_r[seg][job_start.slot[0]] != job_start.tenant)
        |-> !bank_stale[seg])
    else
      $error(
          "wdw_top: job of tenant %0d started on a bank of segment %0d holding data",
          job_start.tenant,
          seg
      );
  end

  // The lane temporaries and the ring state of a segment hold zeros when the first
  // micro-operation of the first job after a reset, or of a job of another tenant, reaches the
  // segment. The hold registers and the ring are read in that cycle and the pipeline registers in
  // the next, before the operation has loaded any of them.
  logic [NUM_LANES-1:0] hold_zero;
  logic [NUM_LANES-1:0] pipe_zero;
  logic [NUM_SEGS-1:0][TENANT_W-1:0] seg_tenant_r;
  logic [NUM_SEGS-1:0] seg_used_r;
  logic [NUM_SEGS-1:0] seg_fresh_r;
  logic [NUM_SLOTS-1:0] ctx_run_r;

  // The scheduler keeps one record for both halves of a split sign and raises the run flag of
  // the q half before that half may be loaded. Each context's tenant and segments are therefore
  // taken from its own job start, and its run counts from the first cycle it is loaded.
  logic [NUM_SLOTS-1:0][TENANT_W-1:0] ctx_tenant_r;
  logic [NUM_SLOTS-1:0][NUM_SEGS-1:0] ctx_seg_mask_r;
  logic [NUM_SLOTS-1:0] ctx_loaded_r;
  logic [NUM_SLOTS-1:0] ctx_running;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_tenant_r   <= '0;
      ctx_seg_mask_r <= '0;
      ctx_loaded_r   <= '0;
    end else begin
      ctx_loaded_r <= ctx_loaded_r & ~ctx_retire;
      if (job_start_valid) begin
        ctx_tenant_r[job_start.slot]   <= job_start.tenant;
        ctx_seg_mask_r[job_start.slot] <= job_start.seg_mask;
        ctx_loaded_r[job_start.slot]   <= 1'b1;
      end
      for (int section = 0; section < 2; section++) begin
        if (restore_take && restore_section[section]) begin
          ctx_tenant_r[restore_req.sec[section].slot]   <= job_tenant_r[restore_req.job];
          ctx_seg_mask_r[restore_req.sec[section].slot] <= restore_req.sec[section].seg_mask;
          ctx_loaded_r[restore_req.sec[section].slot]   <= 1'b1;
        end
      end
    end
  end

  assign ctx_running = ctx_run & ctx_loaded_r;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_temps_zero
    assign hold_zero[lane] = g_lane[lane].u_lane.u_core.hold_zero;
    assign pipe_zero[lane] = g_lane[lane].u_lane.u_core.pipe_zero;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_run_r   <= '0;
      seg_used_r  <= '0;
      seg_fresh_r <= '0;
    end else begin
      ctx_run_r <= ctx_running;
      for (int seg = 0; seg < NUM_SEGS; seg++) begin
        if (seg_uop[seg].valid && !seg_uop[seg].zero) seg_fresh_r[seg] <= 1'b0;
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (ctx_running[slot] && !ctx_run_r[slot]) begin
          for (int seg = 0; seg < NUM_SEGS; seg++) begin
            if (ctx_seg_mask_r[slot][seg]) begin
              seg_fresh_r[seg]  <= !seg_used_r[seg] || seg_tenant_r[seg] != ctx_tenant_r[slot];
              seg_used_r[seg]   <= 1'b1;
              seg_tenant_r[seg] <= ctx_tenant_r[slot];
            end
          end
        end
      end
    end
  end

  for (genvar seg = 0; seg < NUM_SEGS; seg++) begin : g_temps_zeroized
    a_temps_zeroized :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        seg_fresh_r[seg] && seg_uop[seg].valid && !seg_uop[seg].zero
        |-> &hold_zero[seg*LANES_PER_SEG+:LANES_PER_SEG] && u_ring.seg_clean[seg]
        ##1 &pipe_zero[seg*LANES_PER_SEG+:LANES_PER_SEG])
    else
      $error(
          "wdw_top: lane temporaries of segment %0d not zeroized for tenant %0d",
          seg,
          seg_tenant_r[seg]
      );
  end

  // a held head waits for a key in use, whose release is the event that frees it
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_held_key
    a_held_key_in_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        u_sched.u_admit.held_r[q] && u_sched.u_admit.i_head_valid[q]
        && u_fetch.info_r[q].key_handle < GRANULE_W'(NUM_GRANULES)
        |-> u_keys.uses_r[u_fetch.info_r[q].key_handle] != '0)
    else $error("wdw_top: head of queue %0d held on a key nobody uses", q);
  end

  a_no_irq_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> o_irq == '0)
  else $error("wdw_top: interrupt raised out of reset");

  // context last started on each bank
  localparam int unsigned PEER_SLOT = 2 * NUM_BANKS;

  logic [NUM_SEGS-1:0][NUM_BANKS-1:0][SLOT_W-1:0] bank_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_slot_r <= '0;
    end else begin
      for (int seg = 0; seg < NUM_SEGS; seg++) begin
        if (job_start_valid && job_start.seg_mask[seg]) bank_slot_r[seg][job_start.slot[0]] <= job_start.slot;
        for (int section = 0; section < 2; section++) begin
          if (restore_take && restore_section[section] && restore_req.sec[section].seg_mask[seg]) begin
            bank_slot_r[seg][restore_req.sec[section].slot[0]] <= restore_req.sec[section].slot;
          end
        end
      end
    end
  end

  // The two halves of a split sign are started from one record, so a half may read the bank of
  // its peer context, which holds the same tenant.
  function automatic logic bank_of_context(logic [SEG_W-1:0] seg, logic bank,
                                           logic [SLOT_W-1:0] slot, logic peer_allowed);
    logic [SLOT_W-1:0] holder;
    holder = bank_slot_r[seg][bank];
    if (ctx_loaded_r[slot] && ctx_seg_mask_r[slot][seg] && holder == slot) return 1'b1;
    return peer_allowed && holder == (slot ^ SLOT_W'(PEER_SLOT)) && ctx_loaded_r[holder]
        && ctx_seg_mask_r[holder][seg] && ctx_tenant_r[holder] == ctx_tenant_r[slot];
  endfunction

  // micro-operations read the bank of the context that owns the engine
  logic [NUM_SEGS-1:0][SEG_W-1:0] uop_core_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      uop_core_r <= '0;
    end else begin
      for (int seg = 0; seg < NUM_SEGS; seg++) begin
        for (int core = 0; core < NUM_SEGS; core++) begin
          if (u_seq.active_mask[core][seg]) uop_core_r[seg] <= SEG_W'(core);
        end
      end
    end
  end

  for (genvar seg = 0; seg < NUM_SEGS; seg++) begin : g_uop_bank
    a_uop_own_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        seg_uop[seg].valid && seg_uop[seg].rd_en
        |-> bank_of_context(
        SEG_W'(seg), seg_uop[seg].bank, {uop_core_r[seg], seg_uop[seg].bank}, 1'b0
    ))
    else $error("wdw_top: micro-operation on segment %0d read a bank of another context", seg);
  end

  // transfer reads of the key store and the reverse converter
  a_keys_xfer_own_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      keys_xfer_valid && keys_xfer_ready && keys_xfer.op == XF_READ
      |-> bank_of_context(
      keys_xfer.seg, keys_xfer.bank, u_keys.u_seq.req_slot_r, 1'b1
  ))
  else
    $error("wdw_top: key-store transfer of slot %0d read a foreign bank", u_keys.u_seq.req_slot_r);

  a_rev_xfer_own_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rev_xfer_valid && rev_xfer_ready && rev_xfer.op == XF_READ
      |-> bank_of_context(
      rev_xfer.seg, rev_xfer.bank, u_rev.job_slot, 1'b1
  ))
  else $error("wdw_top: reverse transfer of slot %0d read a foreign bank", u_rev.job_slot);

  // A context reads granules of its own tenant or of the system keys and writes those of its own
  // tenant only.
  function automatic logic granule_of_tenant(logic [KEY_ADDR_W-1:0] addr,
                                             logic [TENANT_W-1:0] tenant, logic system_allowed);
    logic [GRANULE_W-1:0] granule;
    granule = GRANULE_W'(addr >> wdw_keys_pkg::GRANULE_SHIFT);
    if (granule >= GRANULE_W'(NUM_GRANULES) || !u_keys.used_r[granule]) return 1'b0;
    return u_keys.owner_r[granule] == tenant
        || (system_allowed && u_keys.owner_r[granule] == SYSTEM_TAG);
  endfunction

  logic [TENANT_W-1:0] key_req_tenant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_req_tenant_r <= '0;
    end else if (key_req_valid && key_req_ready) begin
      key_req_tenant_r <= ctx_tenant_r[key_req.slot];
    end
  end

  a_key_access_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_keys.seq_ram_grant
      |-> granule_of_tenant(
      u_keys.seq_ram_addr, key_req_tenant_r, !u_keys.seq_ram_we
  ))
  else
    $error(
        "wdw_top: slot %0d of tenant %0d accessed key word %0d of another tenant",
        u_keys.u_seq.req_slot_r,
        key_req_tenant_r,
        u_keys.seq_ram_addr
    );

  // The binary read port answers the reverse converter in order, so the tenant of each read
  // follows it through a copy of the port's queue, indexed by the queue's own pointers.
  localparam int unsigned NUM_KEY_REQ = wdw_rev_pkg::NUM_KEY_REQ;

  logic [NUM_KEY_REQ-1:0][SLOT_W-1:0] krd_slot;
  logic [NUM_KEY_REQ-1:0][TENANT_W-1:0] krd_tenant_r;
  logic [wdw_keys_pkg::KRD_DEPTH-1:0][TENANT_W-1:0] krd_queue_tenant_r;

  always_comb begin
    krd_slot = '0;
    krd_slot[wdw_rev_pkg::KREQ_CHK] = fwd_word.slot;
    krd_slot[wdw_rev_pkg::KREQ_JOB] = u_rev.job_slot;
    krd_slot[wdw_rev_pkg::KREQ_SETUP] = u_rev.setup_slot;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      krd_tenant_r       <= '0;
      krd_queue_tenant_r <= '0;
    end else begin
      for (int req = 0; req < NUM_KEY_REQ; req++) begin
        if (u_rev.kcmd_valid[req] && u_rev.kcmd_ready[req]) begin
          krd_tenant_r[req] <= ctx_tenant_r[krd_slot[req]];
        end
      end
      if (krd_valid) begin
        krd_queue_tenant_r[u_keys.u_krd.wr_r] <= krd_tenant_r[u_rev.u_krd.last_pick_r];
      end
    end
  end

  a_key_port_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_keys.krd_ram_req |-> granule_of_tenant(
      u_keys.krd_ram_addr, krd_queue_tenant_r[u_keys.u_krd.rd_r], 1'b1
  ))
  else
    $error(
        "wdw_top: binary key read of tenant %0d at word %0d of another tenant",
        krd_queue_tenant_r[u_keys.u_krd.rd_r],
        u_keys.krd_ram_addr
    );
`endif

endmodule
