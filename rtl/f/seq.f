../wdw_seq.sv
