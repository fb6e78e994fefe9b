../wdw_fetch.sv
