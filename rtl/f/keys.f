../wdw_keys.sv
