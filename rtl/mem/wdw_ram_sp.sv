module wdw_ram_sp #(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

`ifdef WDW_ASAP7_MACROS

  localparam int unsigned TALL_DEPTH = 2048;
  localparam int unsigned TALL_WIDTH = 39;
  localparam int unsigned WIDE_DEPTH = 64;
  localparam int unsigned WIDE_WIDTH = 256;

  if (WIDTH <= TALL_WIDTH && DEPTH % TALL_DEPTH == 0) begin : g_tall
    localparam int unsigned TILES = DEPTH / TALL_DEPTH;
    localparam int unsigned TILE_W = (TILES > 1) ? $clog2(TILES) : 1;

    logic [TALL_WIDTH-1:0] tile_rd_data[TILES];
    logic [    TILE_W-1:0] tile_sel_r;
    logic [TALL_WIDTH-1:0] tile_wr_data;

    assign tile_wr_data = TALL_WIDTH'(i_wr_data);

    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      logic tile_hit;

      if (TILES > 1) begin : g_decode
        assign tile_hit = (i_addr[ADDR_W-1:11] == tile);
      end else begin : g_single
        assign tile_hit = 1'b1;
      end

      fakeram7_2048x39 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en && tile_hit),
          .we_in  (i_wr_en),
          .addr_in(i_addr[10:0]),
          .wd_in  (tile_wr_data),
          .rd_out (tile_rd_data[tile])
      );
    end

    // read data follows the tile addressed one cycle earlier
    always_ff @(posedge i_clk) begin
      if (i_en) tile_sel_r <= (TILES > 1) ? TILE_W'(i_addr >> 11) : '0;
    end

    assign o_rd_data = WIDTH'(tile_rd_data[tile_sel_r]);

  end else if (DEPTH == WIDE_DEPTH && WIDTH % WIDE_WIDTH == 0) begin : g_wide
    for (genvar column = 0; column < WIDTH / WIDE_WIDTH; column++) begin : g_column
      fakeram7_64x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_wr_en),
          .addr_in(i_addr),
          .wd_in  (i_wr_data[column*WIDE_WIDTH+:WIDE_WIDTH]),
          .rd_out (o_rd_data[column*WIDE_WIDTH+:WIDE_WIDTH])
      );
    end

  end else begin : g_unmapped
    $error("wdw_ram_sp: no ASAP7 macro for %0d x %0d", DEPTH, WIDTH);
  end

`else

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_wr_en) mem[i_addr] <= i_wr_data;
      else o_rd_data <= mem[i_addr];
    end
  end

`endif

`ifndef SYNTHESIS
  a_addr_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown(i_addr))
  else $error("wdw_ram_sp: unknown address");
`endif

endmodule
