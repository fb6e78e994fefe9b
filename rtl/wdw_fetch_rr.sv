module wdw_fetch_rr #(
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned INDEX_W = $clog2(WIDTH)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [  WIDTH-1:0] i_request,
    input  logic               i_advance,
    output logic               o_valid,
    output logic [INDEX_W-1:0] o_index
);

  logic [INDEX_W-1:0] last_r;
  logic [  WIDTH-1:0] above;
  logic [  WIDTH-1:0] upper;
  logic [INDEX_W-1:0] upper_index;
  logic [INDEX_W-1:0] lower_index;

  // requests strictly above the last grant go first
  always_comb begin
    for (int i = 0; i < WIDTH; i++) above[i] = INDEX_W'(i) > last_r;
  end

  assign upper = i_request & above;

  always_comb begin
    upper_index = '0;
    lower_index = '0;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (upper[i]) upper_index = INDEX_W'(i);
      if (i_request[i]) lower_index = INDEX_W'(i);
    end
  end

  assign o_valid = |i_request;
  assign o_index = (|upper) ? upper_index : lower_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_r <= INDEX_W'(WIDTH - 1);
    else if (i_advance && o_valid) last_r <= o_index;
  end

`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_request[o_index])
  else $error("wdw_fetch_rr: grant without a request");
`endif

endmodule
