../wdw_rev.sv
