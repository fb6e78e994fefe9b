module wdw_rev_ram #(
    parameter  int unsigned DEPTH  = 512,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam int unsigned TILE_DEPTH = 128;
  localparam int unsigned TILE_ADDR_W = 7;
  localparam int unsigned TILES = DEPTH / TILE_DEPTH;
  localparam int unsigned TILE_W = (TILES > 1) ? $clog2(TILES) : 1;

  logic [ WIDTH-1:0] tile_rd_data[TILES];
  logic [TILE_W-1:0] rd_tile_r;

  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    wdw_ram_1r1w #(
        .DEPTH(TILE_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (i_wr_en && (TILE_W'(i_wr_addr >> TILE_ADDR_W) == TILE_W'(tile))),
        .i_wr_addr(i_wr_addr[TILE_ADDR_W-1:0]),
        .i_wr_data(i_wr_data),
        .i_rd_en  (i_rd_en && (TILE_W'(i_rd_addr >> TILE_ADDR_W) == TILE_W'(tile))),
        .i_rd_addr(i_rd_addr[TILE_ADDR_W-1:0]),
        .o_rd_data(tile_rd_data[tile])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) rd_tile_r <= TILE_W'(i_rd_addr >> TILE_ADDR_W);
  end

  assign o_rd_data = tile_rd_data[rd_tile_r];

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH % TILE_DEPTH == 0)
    else $error("wdw_rev_ram: depth %0d is not a multiple of %0d", DEPTH, TILE_DEPTH);
  end
`endif

endmodule
