../wdw_ring.sv
