rtl/wdw_primes_pkg.sv
rtl/wdw_pkg.sv
rtl/wdw_dp_pkg.sv
rtl/mem/wdw_ram_sp.sv
rtl/mem/wdw_ram_1r1w.sv
-F rtl/f/csr.f
-F rtl/f/fetch.f
-F rtl/f/dma.f
-F rtl/f/sched.f
-F rtl/f/keys.f
-F rtl/f/fwd.f
-F rtl/f/rev.f
-F rtl/f/lane.f
-F rtl/f/seq.f
-F rtl/f/ring.f
-F rtl/f/spill.f
rtl/wdw_top.sv
