module wdw_gate_record #(
    parameter string UNIT = "unit",
    parameter string INSTANCE = "",
    parameter int    IN_W = 1,
    parameter int    OUT_W = 1
) (
    input logic             i_clk,
    input logic [ IN_W-1:0] i_inputs,
    input logic [OUT_W-1:0] i_outputs
);

  int    fd = 0;
  string folder;
  string here;
  string name;

  // the unit is bound everywhere, but only the named instance writes
  initial begin
    here = $sformatf("%m");
    name = {INSTANCE, ".u_gate_record"};
    if ($value$plusargs("wdw_gate_record=%s", folder) && here.len() >= name.len()) begin
      if (here.substr(here.len() - name.len(), here.len() - 1) == name) begin
        fd = $fopen({folder, "/", UNIT, ".rec"}, "w");
        $fwrite(fd, "%0d %0d\n", IN_W, OUT_W);
      end
    end
  end

  // sampled as the unit's own registers sample them
  always @(posedge i_clk) begin
    if (fd != 0) $fwrite(fd, "%h %h\n", i_inputs, i_outputs);
  end

  final begin
    if (fd != 0) $fclose(fd);
  end

endmodule
