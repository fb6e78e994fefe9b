module wdw_spill_table
  import wdw_pkg::*;
  import wdw_spill_pkg::block_t;
  import wdw_spill_rec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [3:0] i_records,
    input logic [1:0] i_status_clear,
    input logic       i_key_ready,

    // spill events
    input logic                         i_open_valid,
    input logic    [SPILL_RECORD_W-1:0] i_open_record,
    input logic    [         JOB_W-1:0] i_open_job,
    input logic    [    IDENTITY_W-1:0] i_open_identity,
    input layout_t                      i_open_layout,
    input logic    [              63:0] i_open_iv,
    input logic                         i_held_valid,
    input block_t                       i_held_tag,
    input logic                         i_abandon_valid,
    input logic                         i_write_error,

    // restore events
    input logic                      i_restore_valid,
    input logic [SPILL_RECORD_W-1:0] i_restore_record,
    input logic                      i_release_valid,
    input logic [SPILL_RECORD_W-1:0] i_release_record,
    input logic                      i_free_valid,
    input logic                      i_free_ok,
    input logic                      i_integrity,

    // record under way
    input  logic    [SPILL_RECORD_W-1:0] i_read_record,
    output logic    [    IDENTITY_W-1:0] o_read_identity,
    output layout_t                      o_read_layout,
    output logic    [              63:0] o_read_iv,
    output block_t                       o_read_tag,

    output logic          [SPILL_RECORDS-1:0] o_record_free,
    output spill_status_t                     o_spill_status,
    output logic                              o_event_valid,
    output spill_event_t                      o_event
);

  typedef enum logic [2:0] {
    SP_FREE    = 3'd0,
    SP_SPILL   = 3'd1,
    SP_ABANDON = 3'd2,
    SP_HELD    = 3'd3,
    SP_RESTORE = 3'd4
  } record_state_e;

  typedef struct packed {
    record_state_e         state;
    logic [JOB_W-1:0]      job;
    logic [IDENTITY_W-1:0] identity;
    layout_t               layout;
    logic [63:0]           iv;
    block_t                tag;
  } record_t;

  record_t [SPILL_RECORDS-1:0] record_r;
  logic                        write_error_r;
  logic                        integrity_r;

  // entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_r <= '0;
    end else begin
      if (i_open_valid) begin
        record_r[i_open_record].state    <= SP_SPILL;
        record_r[i_open_record].job      <= i_open_job;
        record_r[i_open_record].identity <= i_open_identity;
        record_r[i_open_record].layout   <= i_open_layout;
        record_r[i_open_record].iv       <= i_open_iv;
        record_r[i_open_record].tag      <= '0;
      end
      if (i_held_valid) begin
        record_r[i_read_record].state <= SP_HELD;
        record_r[i_read_record].tag   <= i_held_tag;
      end
      if (i_abandon_valid) begin
        record_r[i_read_record].state <= SP_ABANDON;
      end
      for (int r = 0; r < SPILL_RECORDS; r++) begin
        if (record_r[r].state == SP_ABANDON) record_r[r] <= '0;
      end
      if (i_restore_valid) begin
        record_r[i_restore_record].state <= SP_RESTORE;
      end
      if (i_free_valid) begin
        record_r[i_read_record] <= '0;
      end
      if (i_release_valid) begin
        record_r[i_release_record] <= '0;
      end
    end
  end

  assign o_read_identity = record_r[i_read_record].identity;
  assign o_read_layout   = record_r[i_read_record].layout;
  assign o_read_iv       = record_r[i_read_record].iv;
  assign o_read_tag      = record_r[i_read_record].tag;

  // free records below RECORDS
  always_comb begin
    for (int r = 0; r < SPILL_RECORDS; r++) begin
      o_record_free[r] = record_r[r].state == SP_FREE && 4'(r) < i_records;
      o_spill_status.in_use[r] = record_r[r].state != SP_FREE;
    end
  end

  // Sticky bits clear on a written 1, and a set in the same cycle wins.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_error_r <= 1'b0;
      integrity_r   <= 1'b0;
    end else begin
      write_error_r <= i_write_error || (write_error_r && !i_status_clear[0]);
      integrity_r   <= i_integrity || (integrity_r && !i_status_clear[1]);
    end
  end

  assign o_spill_status.key_ready   = i_key_ready;
  assign o_spill_status.write_error = write_error_r;
  assign o_spill_status.integrity   = integrity_r;

  // queue counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_event_valid <= 1'b0;
      o_event       <= '0;
    end else begin
      o_event_valid <= i_held_valid || i_free_valid;
      o_event.kind  <= i_held_valid ? SPE_SPILL : i_free_ok ? SPE_RESTORE : SPE_RESTORE_FAIL;
      o_event.queue <= record_r[i_read_record].identity[8+:QUEUE_W];
    end
  end

`ifndef SYNTHESIS
  a_open_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open_valid |-> record_r[i_open_record].state == SP_FREE)
  else $error("wdw_spill_table: spill into a record in use");

  a_open_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open_valid |-> 4'(i_open_record) < i_records)
  else $error("wdw_spill_table: spill into a record at or above RECORDS");

  a_restore_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore_valid |-> record_r[i_restore_record].state == SP_HELD)
  else $error("wdw_spill_table: restore of a record that holds no spill");

  a_end_spilling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_held_valid || i_abandon_valid |-> record_r[i_read_record].state == SP_SPILL)
  else $error("wdw_spill_table: spill ended on a record that is not being written");

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> record_r[i_release_record].state == SP_HELD)
  else $error("wdw_spill_table: release of record %0d, which holds no spilled job", i_release_record);

  a_free_restoring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> record_r[i_read_record].state == SP_RESTORE)
  else $error("wdw_spill_table: restore ended on a record that is not being read");

  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_held_valid, i_abandon_valid, i_free_valid}
  ))
  else $error("wdw_spill_table: two transfers ended in one cycle");
`endif

endmodule
