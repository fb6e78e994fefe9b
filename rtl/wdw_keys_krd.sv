module wdw_keys_krd
  import wdw_pkg::*;
  import wdw_keys_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                           i_krd_valid,
    input key_rd_req_t                    i_krd,
    input logic        [NUM_GRANULES-1:0] i_used,
    input key_type_e   [NUM_GRANULES-1:0] i_type,
    input cls_e        [NUM_GRANULES-1:0] i_cls,

    output logic                  o_ram_req,
    output logic [KEY_ADDR_W-1:0] o_ram_addr,
    input  logic                  i_ram_grant,
    input  logic [    WORD_W-1:0] i_ram_rdata,

    output logic              o_krd_valid,
    output logic [WORD_W-1:0] o_krd_data
);

  localparam int unsigned PTR_W = $clog2(KRD_DEPTH);

  key_rd_req_t [KRD_DEPTH-1:0] fifo_r;
  logic [PTR_W-1:0] rd_r;
  logic [PTR_W-1:0] wr_r;
  logic [PTR_W:0] count_r;
  logic answer_r;
  logic zero_r;

  key_rd_req_t head;
  logic head_valid;
  logic head_zero;
  logic pop;
  key_type_e head_type;
  cls_e head_cls;

  assign head = fifo_r[rd_r];
  assign head_valid = count_r != '0;
  assign head_type = i_type[head.handle];
  assign head_cls = i_cls[head.handle];

  // words past the component, or of a free granule, read as zero without the RAM
  assign head_zero = head.handle >= GRANULE_W'(NUM_GRANULES) || !i_used[head.handle]
                  || 32'(head.word) >= read_words(
      head.handle, head_type, head_cls, head.comp
  );

  assign o_ram_req = head_valid && !head_zero;
  assign o_ram_addr = (KEY_ADDR_W'(head.handle) << GRANULE_SHIFT) + KEY_ADDR_W'(read_base(
      head.handle, head_type, head_cls, head.comp
  )) + KEY_ADDR_W'(head.word);
  assign pop = head_valid && (head_zero || i_ram_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_r   <= '0;
      rd_r     <= '0;
      wr_r     <= '0;
      count_r  <= '0;
      answer_r <= 1'b0;
      zero_r   <= 1'b0;
    end else begin
      if (i_krd_valid) begin
        fifo_r[wr_r] <= i_krd;
        wr_r         <= wr_r + 1'b1;
      end
      if (pop) rd_r <= rd_r + 1'b1;
      count_r  <= count_r + (PTR_W + 1)'(i_krd_valid) - (PTR_W + 1)'(pop);
      answer_r <= pop;
      zero_r   <= head_zero;
    end
  end

  assign o_krd_valid = answer_r;
  assign o_krd_data  = zero_r ? '0 : i_ram_rdata;

`ifndef SYNTHESIS
  a_krd_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_krd_valid && count_r == (PTR_W + 1)'(KRD_DEPTH) && !pop))
  else $error("wdw_keys_krd: more than eight reads outstanding");

  initial begin
    a_gen_p256_fits : assert (gen_base(CLS_256, KC_Q) + cls_words(CLS_256) <= GRANULE_WORDS);
    a_gen_p384_fits : assert (gen_base(CLS_384, KC_Q) + cls_words(CLS_384) <= 2 * GRANULE_WORDS);
  end
`endif

endmodule
