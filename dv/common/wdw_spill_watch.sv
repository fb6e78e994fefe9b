package wdw_spill_watch_pkg;
  localparam int EV_SPILL_TAKE = 40;
  localparam int EV_SPILL_END = 41;
  localparam int EV_RESTORE_TAKE = 42;
  localparam int EV_RESTORE_END = 43;
  localparam int EV_CTX_FREE_RISE = 44;
  localparam int EV_OB_CLEAR = 45;
  localparam int EV_SEG_QUEUE = 46;
endpackage

module wdw_spill_watch_unit
  import wdw_pkg::*;
  import wdw_watch_pkg::wdw_watch_event;
  import wdw_spill_watch_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_spill_take,
    input spill_req_t    i_spill_req,
    input logic          i_restore_take,
    input restore_req_t  i_restore_req,
    input logic          i_spill_done_valid,
    input spill_done_t   i_spill_done,
    input logic          i_restore_done_valid,
    input restore_done_t i_restore_done
);

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (i_spill_take)
        wdw_watch_event(EV_SPILL_TAKE, int'(i_spill_req.sec[0].slot), int'({
                        i_spill_req.sec[1].slot,
                        i_spill_req.split,
                        i_spill_req.record,
                        i_spill_req.job,
                        8'(i_spill_req.ident.queue)
                        }));
      if (i_spill_done_valid)
        wdw_watch_event(EV_SPILL_END, -1, int'({
                        i_spill_done.ok, 1'b0, i_spill_done.record, i_spill_done.job}));
      if (i_restore_take)
        wdw_watch_event(EV_RESTORE_TAKE, int'(i_restore_req.sec[0].slot), int'({
                        i_restore_req.sec[1].slot, 1'b0, i_restore_req.record, i_restore_req.job}));
      if (i_restore_done_valid)
        wdw_watch_event(EV_RESTORE_END, -1, int'({
                        8'(i_restore_done.status), 1'b0, i_restore_done.record, i_restore_done.job
                        }));
    end
  end

endmodule

module wdw_spill_watch_free
  import wdw_pkg::*;
  import wdw_watch_pkg::wdw_watch_event;
  import wdw_spill_watch_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [NUM_SLOTS-1:0] i_free
);

  logic [NUM_SLOTS-1:0] free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
    end else begin
      free_r <= i_free;
      for (int slot = 0; slot < NUM_SLOTS; slot++)
      if (i_free[slot] && !free_r[slot]) wdw_watch_event(EV_CTX_FREE_RISE, slot, 0);
    end
  end

endmodule

module wdw_spill_watch_clear
  import wdw_pkg::*;
  import wdw_watch_pkg::wdw_watch_event;
  import wdw_spill_watch_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_flush_valid,
    input logic [SLOT_W-1:0] i_flush_slot
);

  // the scheduler clears a spilled slot's operand entry by a flush
  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_flush_valid) wdw_watch_event(EV_OB_CLEAR, int'(i_flush_slot), 1);
  end

endmodule

module wdw_spill_watch_segments
  import wdw_pkg::*;
  import wdw_watch_pkg::wdw_watch_event;
  import wdw_spill_watch_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic [NUM_SEGS-1:0]              i_valid,
    input logic [NUM_SEGS-1:0][QUEUE_W-1:0] i_queue
);

  logic [NUM_SEGS-1:0]              valid_r;
  logic [NUM_SEGS-1:0][QUEUE_W-1:0] queue_r;

  // the first sample after reset is reported whatever it shows
  logic                             known_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= 1'b0;
      valid_r <= '0;
      queue_r <= '0;
    end else begin
      known_r <= 1'b1;
      valid_r <= i_valid;
      queue_r <= i_queue;
      for (int seg = 0; seg < NUM_SEGS; seg++)
      if (!known_r || i_valid[seg] != valid_r[seg] || (i_valid[seg] && i_queue[seg] != queue_r[seg]))
        wdw_watch_event(EV_SEG_QUEUE, seg, int'({i_valid[seg], 8'(i_queue[seg])}));
    end
  end

endmodule

// a bind to wdw_spill is left out of the model while no instance of it exists
bind wdw_spill wdw_spill_watch_unit u_spill_watch (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_spill_take        (i_spill_req_valid && o_spill_req_ready),
    .i_spill_req         (i_spill_req),
    .i_restore_take      (i_restore_req_valid && o_restore_req_ready),
    .i_restore_req       (i_restore_req),
    .i_spill_done_valid  (o_spill_done_valid),
    .i_spill_done        (o_spill_done),
    .i_restore_done_valid(o_restore_done_valid),
    .i_restore_done      (o_restore_done)
);

bind wdw_seq wdw_spill_watch_free u_spill_watch_free (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_free (o_ctx_free)
);

bind wdw_rev wdw_spill_watch_clear u_spill_watch_clear (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush_valid(i_flush_valid),
    .i_flush_slot (i_flush_slot)
);

bind wdw_top wdw_spill_watch_segments u_spill_watch_segments (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(o_dbg_seg_valid),
    .i_queue(o_dbg_seg_queue)
);
