module wdw_rev_krd
  import wdw_pkg::*;
  import wdw_rev_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic     [NUM_KEY_REQ-1:0]             i_cmd_valid,
    output logic     [NUM_KEY_REQ-1:0]             o_cmd_ready,
    input  krd_cmd_t [NUM_KEY_REQ-1:0]             i_cmd,
    input  logic     [NUM_KEY_REQ-1:0]             i_abort,
    output logic     [NUM_KEY_REQ-1:0]             o_idle,
    output logic     [NUM_KEY_REQ-1:0]             o_word_valid,
    output logic     [NUM_KEY_REQ-1:0][WORD_W-1:0] o_word,
    input  logic     [NUM_KEY_REQ-1:0]             i_word_pop,

    output logic                     o_krd_valid,
    output key_rd_req_t              o_krd,
    input  logic                     i_krd_valid,
    input  logic        [WORD_W-1:0] i_krd_data
);

  localparam int unsigned CNT_W = 4;
  localparam int unsigned REQ_W = 2;

  krd_cmd_t [NUM_KEY_REQ-1:0]            cmd_r;
  logic     [NUM_KEY_REQ-1:0][CNT_W-1:0] outstanding_r;
  logic     [NUM_KEY_REQ-1:0][CNT_W-1:0] discard_r;
  logic     [NUM_KEY_REQ-1:0][CNT_W-1:0] fifo_count;
  logic     [NUM_KEY_REQ-1:0]            credit;
  logic     [NUM_KEY_REQ-1:0]            want;
  logic     [NUM_KEY_REQ-1:0]            rsp_hit;
  logic     [NUM_KEY_REQ-1:0]            rsp_keep;
  logic     [      REQ_W-1:0]            pick;
  logic                                  pick_valid;
  logic     [      REQ_W-1:0]            last_pick_r;
  logic     [      CNT_W-1:0]            total_r;
  logic     [      REQ_W-1:0]            tag_head;
  logic                                  tag_valid;
  // the response order FIFO never fills, because issue stops at eight outstanding reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [      CNT_W-1:0]            tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // response order
  wdw_rev_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(KEY_MAX_OUTSTANDING)
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (pick_valid),
      .i_data (pick),
      .i_pop  (i_krd_valid),
      .o_valid(tag_valid),
      .o_data (tag_head),
      .o_count(tag_count)
  );

  for (genvar req = 0; req < NUM_KEY_REQ; req++) begin : g_req
    assign rsp_hit[req] = i_krd_valid && (tag_head == REQ_W'(req));
    assign rsp_keep[req] = rsp_hit[req] && (discard_r[req] == '0);
    assign credit[req] = (32'(fifo_count[req]) + 32'(outstanding_r[req])) < KEY_FIFO_DEPTH;
    assign want[req] = (cmd_r[req].count != '0) && credit[req] && !i_abort[req];
    assign o_cmd_ready[req] = (cmd_r[req].count == '0);
    assign o_idle[req] = (cmd_r[req].count == '0) && (outstanding_r[req] == '0);

    wdw_rev_fifo #(
        .WIDTH(WORD_W),
        .DEPTH(KEY_FIFO_DEPTH)
    ) u_words (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_abort[req]),
        .i_push (rsp_keep[req]),
        .i_data (i_krd_data),
        .i_pop  (i_word_pop[req]),
        .o_valid(o_word_valid[req]),
        .o_data (o_word[req]),
        .o_count(fifo_count[req])
    );
  end

  function automatic logic [REQ_W-1:0] rotate(logic [REQ_W-1:0] base, logic [REQ_W-1:0] step);
    logic [REQ_W:0] index;
    index = (REQ_W + 1)'(base) + (REQ_W + 1)'(step);
    if (index >= (REQ_W + 1)'(NUM_KEY_REQ)) index = index - (REQ_W + 1)'(NUM_KEY_REQ);
    return index[REQ_W-1:0];
  endfunction

  // round-robin issue
  always_comb begin
    pick_valid = 1'b0;
    pick = last_pick_r;
    if (32'(total_r) < KEY_MAX_OUTSTANDING) begin
      for (int step = 1; step <= NUM_KEY_REQ; step++) begin
        if (!pick_valid && want[rotate(last_pick_r, REQ_W'(step))]) begin
          pick_valid = 1'b1;
          pick = rotate(last_pick_r, REQ_W'(step));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r         <= '0;
      outstanding_r <= '0;
      discard_r     <= '0;
      last_pick_r   <= '0;
      total_r       <= '0;
      o_krd_valid   <= 1'b0;
      o_krd         <= '0;
    end else begin
      o_krd_valid <= pick_valid;
      if (pick_valid) begin
        o_krd.handle <= cmd_r[pick].handle;
        o_krd.comp   <= cmd_r[pick].comp;
        o_krd.word   <= cmd_r[pick].start;
        last_pick_r  <= pick;
      end
      total_r <= total_r + CNT_W'(pick_valid) - CNT_W'(i_krd_valid);

      for (int req = 0; req < NUM_KEY_REQ; req++) begin
        logic issued;
        logic [CNT_W-1:0] outstanding_nxt;
        issued = pick_valid && (pick == REQ_W'(req));
        outstanding_nxt = outstanding_r[req] + CNT_W'(issued) - CNT_W'(rsp_hit[req]);
        outstanding_r[req] <= outstanding_nxt;

        if (i_abort[req]) begin
          discard_r[req]   <= outstanding_nxt;
          cmd_r[req].count <= '0;
        end else begin
          if (rsp_hit[req] && (discard_r[req] != '0)) discard_r[req] <= discard_r[req] - 1'b1;
          if (issued) begin
            cmd_r[req].count <= cmd_r[req].count - 1'b1;
            cmd_r[req].start <= cmd_r[req].descending ? cmd_r[req].start - 1'b1 :
                cmd_r[req].start + 1'b1;
          end else if (i_cmd_valid[req] && o_cmd_ready[req]) begin
            cmd_r[req] <= i_cmd[req];
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_krd_valid |-> tag_valid)
  else $error("wdw_rev_krd: key-store response without a request");

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(total_r) <= KEY_MAX_OUTSTANDING)
  else $error("wdw_rev_krd: more than eight key reads outstanding");
`endif

endmodule
