module wdw_seq_bits
  import wdw_pkg::*;
  import wdw_prog_pkg::*;
#(
    parameter  int unsigned BIT_WORDS  = 64,
    localparam int unsigned BIT_ADDR_W = $clog2(BIT_WORDS),
    localparam int unsigned BIT_POS_W  = BIT_ADDR_W + 6
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // words of a stream, most significant first
    input logic              i_valid,
    input logic [WORD_W-1:0] i_data,
    input logic              i_last,

    // one bit per advance, from the most significant bit of the first word
    input  logic               i_enable,
    input  logic               i_advance,
    output logic               o_available,
    output logic               o_bit,
    output logic [BIT_POS_W:0] o_position,

    // context save and load, while the context is held or free
    output bits_regs_t                  o_regs,
    input  logic                        i_load,
    input  bits_regs_t                  i_load_regs,
    input  logic                        i_save_rd_en,
    input  logic       [BIT_ADDR_W-1:0] i_save_rd_addr,
    output logic       [          63:0] o_save_rd_data,
    input  logic                        i_load_wr_en,
    input  logic       [BIT_ADDR_W-1:0] i_load_wr_addr,
    input  logic       [          63:0] i_load_wr_data
);

  logic [BIT_ADDR_W+1:0] wr_words_r;
  logic [  BIT_ADDR_W:0] ram_words_r;
  logic                  half_r;
  logic [    WORD_W-1:0] hold_r;
  logic [   BIT_POS_W:0] rd_pos_r;
  logic [          63:0] cur_r;
  logic                  cur_valid_r;
  logic                  rd_pending_r;
  logic                  ram_wr_en;
  logic [BIT_ADDR_W-1:0] ram_wr_addr;
  logic [          63:0] ram_wr_data;
  logic                  ram_rd_en;
  logic                  fetch_rd_en;
  logic [BIT_ADDR_W-1:0] ram_rd_addr;
  logic [          63:0] ram_rd_data;

  // two words per entry
  always_comb begin
    ram_wr_en   = i_valid && (half_r || i_last);
    ram_wr_addr = wr_words_r[BIT_ADDR_W:1];
    ram_wr_data = half_r ? {hold_r, i_data} : {i_data, {WORD_W{1'b0}}};
    if (i_load_wr_en) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = i_load_wr_addr;
      ram_wr_data = i_load_wr_data;
    end
  end

  assign fetch_rd_en = i_enable && !cur_valid_r && !rd_pending_r
      && (rd_pos_r[BIT_POS_W:6] < ram_words_r);
  assign ram_rd_en = fetch_rd_en || i_save_rd_en;
  assign ram_rd_addr = i_save_rd_en ? i_save_rd_addr : rd_pos_r[BIT_POS_W-1:6];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_words_r   <= '0;
      ram_words_r  <= '0;
      half_r       <= 1'b0;
      hold_r       <= '0;
      rd_pos_r     <= '0;
      cur_r        <= '0;
      cur_valid_r  <= 1'b0;
      rd_pending_r <= 1'b0;
    end else if (i_load) begin
      wr_words_r   <= i_load_regs.wr_words;
      ram_words_r  <= i_load_regs.ram_words;
      half_r       <= i_load_regs.half;
      hold_r       <= i_load_regs.hold;
      rd_pos_r     <= i_load_regs.rd_pos;
      cur_r        <= '0;
      cur_valid_r  <= 1'b0;
      rd_pending_r <= 1'b0;
    end else begin
      if (i_valid) begin
        wr_words_r <= wr_words_r + 1'b1;
        half_r     <= !half_r && !i_last;
        if (!half_r) hold_r <= i_data;
      end
      if (ram_wr_en) ram_words_r <= ram_words_r + 1'b1;

      rd_pending_r <= fetch_rd_en;
      if (rd_pending_r) begin
        cur_r       <= ram_rd_data;
        cur_valid_r <= 1'b1;
      end
      if (i_advance) begin
        rd_pos_r <= rd_pos_r + 1'b1;
        if (rd_pos_r[5:0] == 6'd63) cur_valid_r <= 1'b0;
      end
    end
  end

  wdw_ram_1r1w #(
      .DEPTH(BIT_WORDS),
      .WIDTH(64)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  assign o_available = cur_valid_r;
  assign o_bit = cur_r[6'd63-rd_pos_r[5:0]];
  assign o_position = rd_pos_r;
  assign o_save_rd_data = ram_rd_data;

  // the current entry is read again after a load
  always_comb begin
    o_regs           = '0;
    o_regs.wr_words  = wr_words_r;
    o_regs.ram_words = ram_words_r;
    o_regs.half      = half_r;
    o_regs.hold      = hold_r;
    o_regs.rd_pos    = rd_pos_r;
  end

`ifndef SYNTHESIS
  a_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> wr_words_r != (BIT_ADDR_W + 2)'(2 * BIT_WORDS))
  else $error("wdw_seq_bits: bit buffer overflow");

  // a stream that ends inside an entry would leave the next stream misaligned
  a_stream_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_last |-> half_r)
  else $error("wdw_seq_bits: bit stream of an odd number of words");

  a_save_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_save_rd_en |-> !fetch_rd_en)
  else $error("wdw_seq_bits: buffer saved while the context reads it");

  a_load_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_wr_en |-> !i_valid)
  else $error("wdw_seq_bits: buffer loaded while a bit stream arrives");

  a_advance_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> cur_valid_r)
  else $error("wdw_seq_bits: bit taken before it arrived");
`endif

endmodule
