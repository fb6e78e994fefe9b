module wdw_seq_xfer
  import wdw_pkg::*;
#(
    parameter  int unsigned SEGS  = NUM_SEGS,
    localparam int unsigned SLOTS = SEGS * NUM_BANKS
) (
    input logic i_clk,
    input logic i_rst_n,

    // sources
    input  logic                 i_fwd_valid,
    output logic                 o_fwd_ready,
    input  xfer_req_t            i_fwd,
    input  logic                 i_keys_valid,
    output logic                 o_keys_ready,
    input  xfer_req_t            i_keys,
    input  logic                 i_rev_valid,
    output logic                 o_rev_ready,
    input  xfer_req_t            i_rev,
    input  logic      [SEGS-1:0] i_spill_valid,
    output logic      [SEGS-1:0] o_spill_ready,
    input  xfer_req_t [SEGS-1:0] i_spill,

    // bank zeroize after retirement
    input logic [SLOTS-1:0]               i_zero_start,
    input logic [SLOTS-1:0][NUM_SEGS-1:0] i_zero_mask,

    // running bank of each segment
    input logic [SEGS-1:0] i_active,
    input logic [SEGS-1:0] i_active_bank,
    input logic [SEGS-1:0] i_port_free,

    output logic      [SEGS-1:0]                o_seg_xfer_valid,
    output xfer_req_t [SEGS-1:0]                o_seg_xfer,
    output logic      [SEGS-1:0][NUM_BANKS-1:0] o_zero_pending,
    output logic                                o_scrubbing
);

  localparam int unsigned SOURCES = 4;
  localparam int unsigned SRC_FWD = 0;
  localparam int unsigned SRC_KEYS = 1;
  localparam int unsigned SRC_REV = 2;
  localparam int unsigned SRC_SEQ = 3;

  logic      [    SEGS-1:0][NUM_BANKS-1:0]                  pending_r;
  logic      [    SEGS-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] zero_addr_r;
  logic                                                     scrubbing_r;
  logic      [    SEGS-1:0][          1:0]                  pointer_r;
  logic      [    SEGS-1:0]                                 out_valid_r;
  xfer_req_t [    SEGS-1:0]                                 out_r;

  logic      [ SOURCES-1:0]                                 src_valid;
  xfer_req_t [ SOURCES-1:0]                                 src_req;
  logic      [    SEGS-1:0][  SOURCES-1:0]                  wants;
  logic      [NUM_SEGS-1:0]                                 seg_ok;
  logic      [    SEGS-1:0][  SOURCES-1:0]                  seg_grant;
  logic      [NUM_SEGS-1:0]                                 cwrite_owned;
  logic      [ SOURCES-1:0]                                 cwrite_grant;
  logic      [ SOURCES-1:0]                                 granted;
  logic      [    SEGS-1:0]                                 zero_bank;
  xfer_req_t [    SEGS-1:0]                                 zero_req;
  logic      [    SEGS-1:0]                                 zero_take;
  logic      [    SEGS-1:0]                                 zero_wants;
  logic      [    SEGS-1:0]                                 spill_wants;
  logic      [    SEGS-1:0]                                 spill_pick;
  logic      [    SEGS-1:0]                                 spill_turn_r;
  xfer_req_t [    SEGS-1:0]                                 spill_req;

  // own zeroize request of each segment, bank 0 first
  for (genvar seg = 0; seg < SEGS; seg++) begin : g_zero
    assign zero_bank[seg] = !pending_r[seg][0];

    always_comb begin
      zero_req[seg]         = '0;
      zero_req[seg].op      = XF_ZERO;
      zero_req[seg].seg     = SEG_W'(seg);
      zero_req[seg].bank    = zero_bank[seg];
      zero_req[seg].addr    = CONST_ADDR_W'(zero_addr_r[seg][zero_bank[seg]]);
      zero_req[seg].half_en = 2'b11;
      zero_req[seg].src     = XS_SEQ;
    end
  end

  assign src_valid[SRC_FWD]  = i_fwd_valid;
  assign src_valid[SRC_KEYS] = i_keys_valid;
  assign src_valid[SRC_REV]  = i_rev_valid;
  assign src_valid[SRC_SEQ]  = 1'b0;
  assign src_req[SRC_FWD]    = i_fwd;
  assign src_req[SRC_KEYS]   = i_keys;
  assign src_req[SRC_REV]    = i_rev;
  assign src_req[SRC_SEQ]    = '0;

  // a transfer to the running bank waits for a free bank port
  always_comb begin
    seg_ok = '1;
    for (int seg = 0; seg < SEGS; seg++) begin
      seg_ok[seg] = !i_active[seg] || i_port_free[seg];
      zero_wants[seg] = (pending_r[seg] != '0)
          && (!i_active[seg] || i_active_bank[seg] != zero_bank[seg] || i_port_free[seg]);
      spill_wants[seg] = i_spill_valid[seg]
          && (!i_active[seg] || i_active_bank[seg] != i_spill[seg].bank || i_port_free[seg]);
      for (int src = 0; src < SOURCES; src++) begin
        wants[seg][src] = 1'b0;
        if (src == SRC_SEQ) begin
          wants[seg][src] = zero_wants[seg] || spill_wants[seg];
        end else if (src_valid[src] && src_req[src].op != XF_CWRITE
                     && int'(src_req[src].seg) == seg) begin
          wants[seg][src] = !i_active[seg] || i_active_bank[seg] != src_req[src].bank
              || i_port_free[seg];
        end
      end
    end
  end

  // constant-slice writes need every segment of their mask in the same cycle, so they go first
  always_comb begin
    cwrite_grant = '0;
    cwrite_owned = '0;
    for (int src = 0; src < SOURCES; src++) begin
      if (src_valid[src] && src_req[src].op == XF_CWRITE && (cwrite_owned == '0)
          && ((src_req[src].seg_mask & ~seg_ok) == '0)) begin
        cwrite_grant[src] = 1'b1;
        cwrite_owned      = src_req[src].seg_mask;
      end
    end
  end

  always_comb begin
    for (int seg = 0; seg < SEGS; seg++) begin
      seg_grant[seg] = '0;
      if (!cwrite_owned[seg]) begin
        for (int offset = SOURCES - 1; offset >= 0; offset--) begin
          if (wants[seg][pointer_r[seg] + 2'(offset)]) begin
            seg_grant[seg] = '0;
            seg_grant[seg][pointer_r[seg] + 2'(offset)] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    granted = cwrite_grant;
    for (int seg = 0; seg < SEGS; seg++) granted |= seg_grant[seg];
  end

  assign o_fwd_ready  = granted[SRC_FWD];
  assign o_keys_ready = granted[SRC_KEYS];
  assign o_rev_ready  = granted[SRC_REV];

  // Each segment has its own spill port, which shares the sequencer's turn of that bus with the
  // zeroize, and the two alternate when both wait. Spill reads answer with src XS_SEQ, which no
  // zeroize uses.
  for (genvar seg = 0; seg < SEGS; seg++) begin : g_take
    always_comb begin
      spill_req[seg]     = i_spill[seg];
      spill_req[seg].src = XS_SEQ;
    end

    assign spill_pick[seg]    = spill_wants[seg] && (!zero_wants[seg] || spill_turn_r[seg]);
    assign zero_take[seg]     = seg_grant[seg][SRC_SEQ] && !spill_pick[seg];
    assign o_spill_ready[seg] = seg_grant[seg][SRC_SEQ] && spill_pick[seg] && i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spill_turn_r <= '0;
    end else begin
      for (int seg = 0; seg < SEGS; seg++) begin
        if (seg_grant[seg][SRC_SEQ]) spill_turn_r[seg] <= !spill_pick[seg];
      end
    end
  end

  // segment buses, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
      out_r       <= '0;
      pointer_r   <= '0;
    end else begin
      for (int seg = 0; seg < SEGS; seg++) begin
        out_valid_r[seg] <= 1'b0;
        if (cwrite_owned[seg]) begin
          out_valid_r[seg] <= 1'b1;
          for (int src = 0; src < SOURCES; src++) begin
            if (cwrite_grant[src]) out_r[seg] <= src_req[src];
          end
        end else begin
          for (int src = 0; src < SOURCES; src++) begin
            if (seg_grant[seg][src]) begin
              out_valid_r[seg] <= 1'b1;
              if (src != SRC_SEQ) out_r[seg] <= src_req[src];
              else if (spill_pick[seg]) out_r[seg] <= spill_req[seg];
              else out_r[seg] <= zero_req[seg];
              pointer_r[seg] <= 2'(src + 1);
            end
          end
        end
      end
    end
  end

  // zeroize progress, every bank after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r   <= '1;
      zero_addr_r <= '0;
      scrubbing_r <= 1'b1;
    end else begin
      for (int seg = 0; seg < SEGS; seg++) begin
        if (zero_take[seg]) begin
          zero_addr_r[seg][zero_bank[seg]] <= zero_addr_r[seg][zero_bank[seg]] + 1'b1;
          if (zero_addr_r[seg][zero_bank[seg]] == '1) pending_r[seg][zero_bank[seg]] <= 1'b0;
        end
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (i_zero_start[slot] && i_zero_mask[slot][seg]) pending_r[seg][slot%NUM_BANKS] <= 1'b1;
        end
      end
      if (pending_r == '0) scrubbing_r <= 1'b0;
    end
  end

  assign o_seg_xfer_valid = out_valid_r;
  assign o_seg_xfer       = out_r;
  assign o_zero_pending   = pending_r;
  assign o_scrubbing      = scrubbing_r;

`ifndef SYNTHESIS
  a_zero_restart_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_zero_start != '0) |-> !scrubbing_r)
  else $error("wdw_seq_xfer: retirement during the scrub");

  a_fwd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fwd_valid && !o_fwd_ready |=> i_fwd_valid && $stable(
      i_fwd
  ))
  else $error("wdw_seq_xfer: fwd request changed before it was taken");

  a_keys_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_keys_valid && !o_keys_ready |=> i_keys_valid && $stable(
      i_keys
  ))
  else $error("wdw_seq_xfer: keys request changed before it was taken");

  a_rev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rev_valid && !o_rev_ready |=> i_rev_valid && $stable(
      i_rev
  ))
  else $error("wdw_seq_xfer: rev request changed before it was taken");

  for (genvar seg = 0; seg < SEGS; seg++) begin : g_spill_checks
    a_spill_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_spill_valid[seg] && !o_spill_ready[seg] |=> i_spill_valid[seg] && $stable(
        i_spill[seg]
    ))
    else $error("wdw_seq_xfer: spill request of segment %0d changed before it was taken", seg);

    a_spill_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_spill_valid[seg] |-> i_spill[seg].op == XF_READ || i_spill[seg].op == XF_WRITE)
    else $error("wdw_seq_xfer: spill request that is neither a read nor a write");

    a_spill_port_seg :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_spill_valid[seg] |-> int'(i_spill[seg].seg) == seg
        && i_spill[seg].seg_mask == NUM_SEGS'(1) << seg)
    else $error("wdw_seq_xfer: spill request on the port of segment %0d names another", seg);
  end

  a_running_bank_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_fwd_valid && o_fwd_ready && i_fwd.op != XF_CWRITE && i_active[i_fwd.seg]
       && i_active_bank[i_fwd.seg] == i_fwd.bank) |-> i_port_free[i_fwd.seg])
  else $error("wdw_seq_xfer: transfer to the running bank without a free port");
`endif

endmodule
