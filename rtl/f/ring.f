../wdw_ring_seg.sv
../wdw_ring.sv
