../wdw_fwd.sv
