// Formal harness of one sequencer core with its program ROM. The engine is cut out, so its
// answers are free, and the scheduler is held to what it guarantees the core.
module wdw_seq_core_park
  import wdw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic    [NUM_BANKS-1:0]             i_start,
    input job_t                                i_job,
    input logic    [NUM_BANKS-1:0]             i_run,
    input logic    [NUM_BANKS-1:0]             i_stop,
    input logic    [NUM_BANKS-1:0]             i_retire,
    input logic    [NUM_BANKS-1:0]             i_peer_done,
    input logic    [NUM_BANKS-1:0]             i_ld_grant,
    input logic    [NUM_BANKS-1:0]             i_rev_grant,
    input logic    [NUM_BANKS-1:0]             i_key_grant,
    input logic    [NUM_BANKS-1:0]             i_ld_done_valid,
    input logic    [    VAR_W-1:0]             i_ld_done_dst,
    input logic                                i_ld_done_fail,
    input logic    [NUM_BANKS-1:0]             i_key_done_valid,
    input logic    [NUM_BANKS-1:0]             i_rev_done_valid,
    input logic                                i_rev_done_flag,
    input status_e                             i_rev_done_status,
    input logic    [NUM_BANKS-1:0]             i_bits_valid,
    input logic    [NUM_BANKS-1:0][WORD_W-1:0] i_bits_data,
    input logic    [NUM_BANKS-1:0]             i_bits_last
);

  localparam logic [1:0] ENG_RUN = 2'd1;
  localparam logic [1:0] ENG_DRAIN = 2'd2;

  logic [NUM_BANKS-1:0] resident;
  logic [NUM_BANKS-1:0] done;

  wdw_seq_core #(
      .SEGMENT(0)
  ) dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (i_start),
      .i_job             (i_job),
      .i_run             (i_run),
      .i_stop            (i_stop),
      .i_retire          (i_retire),
      .o_resident        (resident),
      .o_done            (done),
      .o_status          (),
      .o_drained         (),
      .o_ready           (),
      .o_last            (),
      .o_seg_mask        (),
      .i_peer_done       (i_peer_done),
      .o_ld_valid        (),
      .o_ld              (),
      .i_ld_grant        (i_ld_grant),
      .o_rev_valid       (),
      .o_rev             (),
      .i_rev_grant       (i_rev_grant),
      .o_key_valid       (),
      .o_key             (),
      .i_key_grant       (i_key_grant),
      .i_ld_done_valid   (i_ld_done_valid),
      .i_ld_done_dst     (i_ld_done_dst),
      .i_ld_done_fail    (i_ld_done_fail),
      .i_key_done_valid  (i_key_done_valid),
      .i_rev_done_valid  (i_rev_done_valid),
      .i_rev_done_flag   (i_rev_done_flag),
      .i_rev_done_status (i_rev_done_status),
      .i_bits_valid      (i_bits_valid),
      .i_bits_data       (i_bits_data),
      .i_bits_last       (i_bits_last),
      .o_uop             (),
      .o_ring_ctl        (),
      .o_active_mask     (),
      .o_active_bank     (),
      .o_bank_port_free  (),
      .i_hold            ('0),
      .o_parked          (),
      .o_regs            (),
      .o_buffer_regs     (),
      .o_parked_op       (),
      .i_load            ('0),
      .i_load_regs       ('0),
      .i_load_buffer_regs('0),
      .i_load_parked_op  ('0),
      .i_save_rd_en      ('0),
      .i_save_rd_addr    ('0),
      .o_save_rd_data    (),
      .i_load_wr_en      ('0),
      .i_load_wr_addr    ('0),
      .i_load_wr_data    ('0)
  );

  // unfinished as the context defines it, from its own registers
  logic [NUM_BANKS-1:0] unfinished;

  assign unfinished[0] = dut.g_ctx[0].u_ctx.resident_r && !dut.g_ctx[0].u_ctx.done_r &&
      !dut.g_ctx[0].u_ctx.ended_r;
  assign unfinished[1] = dut.g_ctx[1].u_ctx.resident_r && !dut.g_ctx[1].u_ctx.done_r &&
      !dut.g_ctx[1].u_ctx.ended_r;

  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) reset_seen_r <= reset_seen_r || !i_rst_n;

  // the scheduler starts a job only into a free context, retires only a done one and runs one
  // bank of a segment at a time
  always_comb begin
    if (!reset_seen_r) assume (!i_rst_n);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      assume (!i_retire[bank] || done[bank]);
      assume (!i_start[bank] || !resident[bank]);
    end
    assume (!(i_run[0] && i_run[1]));
  end

  // The macro-instruction register holds work only of an unfinished owner, so the park decision
  // equals the one that reads unfinished from the context registers.
  always_comb begin
    if (reset_seen_r && i_rst_n) begin
      assert (!dut.mac_valid_r ||
              ((dut.state_r == ENG_RUN || dut.state_r == ENG_DRAIN) && unfinished[dut.owner_r]));
      assert (dut.park == (dut.state_r == ENG_DRAIN && dut.mac_valid_r && unfinished[dut.owner_r]
          && !(dut.ctx_final[dut.owner_r] && dut.keep_final_r)));
    end
  end

endmodule
