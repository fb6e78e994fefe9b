module spill_monitor (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         mon_spill_start,
    input logic [  2:0] mon_spill_record,
    input logic [ 63:0] mon_spill_iv,
    input logic         mon_tag_store,
    input logic [  2:0] mon_tag_record,
    input logic [127:0] mon_tag
);

  import "DPI-C" function void tb_spill_start(
    input int     record,
    input longint iv
  );
  import "DPI-C" function void tb_tag_store(
    input int         record,
    input bit [127:0] tag
  );

  always @(posedge i_clk) begin
    if (i_rst_n && mon_spill_start) tb_spill_start(int'(mon_spill_record), longint'(mon_spill_iv));
    if (i_rst_n && mon_tag_store) tb_tag_store(int'(mon_tag_record), mon_tag);
  end

endmodule

bind wdw_spill spill_monitor u_monitor (.*);
