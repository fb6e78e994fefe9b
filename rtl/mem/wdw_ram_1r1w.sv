module wdw_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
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

`ifdef WDW_ASAP7_MACROS

  if (DEPTH == 128 && WIDTH == 64) begin : g_regfile
    fakeregfile_128x64 u_macro (
        .wclk     (i_clk),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in ({WIDTH{1'b1}}),
        .rclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(o_rd_data)
    );
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_regfile_small
    fakeregfile_64x64 u_macro (
        .wclk     (i_clk),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in ({WIDTH{1'b1}}),
        .rclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(o_rd_data)
    );
  end else begin : g_unmapped
    $error("wdw_ram_1r1w: no ASAP7 macro for %0d x %0d", DEPTH, WIDTH);
  end

`else

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
  end

  // a read of the address being written returns the old word
  always_ff @(posedge i_clk) begin
    if (i_rd_en) o_rd_data <= mem[i_rd_addr];
  end

`endif

`ifndef SYNTHESIS
  a_write_addr_known :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_addr))
  else $error("wdw_ram_1r1w: unknown write address");

  a_read_addr_known :
  assert property (@(posedge i_clk) i_rd_en |-> !$isunknown(i_rd_addr))
  else $error("wdw_ram_1r1w: unknown read address");
`endif

endmodule
