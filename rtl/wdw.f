rtl/wdw_primes_pkg.sv
rtl/wdw_pkg.sv
rtl/wdw_dp_pkg.sv
rtl/mem/wdw_ram_sp.sv
rtl/mem/wdw_ram_1r1w.sv
rtl/wdw_csr.sv
rtl/wdw_fetch.sv
rtl/wdw_dma.sv
rtl/wdw_sched.sv
rtl/wdw_keys.sv
rtl/wdw_fwd.sv
rtl/wdw_rev.sv
rtl/wdw_mme.sv
rtl/wdw_seq.sv
rtl/wdw_lane.sv
rtl/wdw_ring.sv
rtl/wdw_top.sv
