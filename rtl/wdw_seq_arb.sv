module wdw_seq_arb #(
    parameter type PAYLOAD_T = logic,
    parameter int unsigned REQUESTERS = 8,
    localparam int unsigned INDEX_W = $clog2(REQUESTERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic     [REQUESTERS-1:0] i_valid,
    input  PAYLOAD_T [REQUESTERS-1:0] i_payload,
    output logic     [REQUESTERS-1:0] o_grant,

    output logic     o_valid,
    input  logic     i_ready,
    output PAYLOAD_T o_payload
);

  logic                   valid_r;
  PAYLOAD_T               payload_r;
  logic     [INDEX_W-1:0] pointer_r;
  logic                   load;
  logic                   found;
  logic     [INDEX_W-1:0] winner;

  assign load = !valid_r || i_ready;

  // round robin from the requester after the last winner
  always_comb begin
    found  = 1'b0;
    winner = pointer_r;
    for (int offset = 0; offset < REQUESTERS; offset++) begin
      if (!found && i_valid[pointer_r+INDEX_W'(offset)]) begin
        found  = 1'b1;
        winner = pointer_r + INDEX_W'(offset);
      end
    end
  end

  always_comb begin
    o_grant = '0;
    if (load && found) o_grant[winner] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= 1'b0;
      payload_r <= '0;
      pointer_r <= '0;
    end else if (load) begin
      valid_r <= found;
      if (found) begin
        payload_r <= i_payload[winner];
        pointer_r <= winner + 1'b1;
      end
    end
  end

  assign o_valid   = valid_r;
  assign o_payload = payload_r;

`ifndef SYNTHESIS
  a_stable_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_payload
  ))
  else $error("wdw_seq_arb: request changed before it was taken");

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("wdw_seq_arb: more than one grant");
`endif

endmodule
