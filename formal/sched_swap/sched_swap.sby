[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 40
prove: mode prove

[engines]
bmc: smtbmc yices
prove: abc pdr

[script]
read_slang --top wdw_sched_swap_formal wdw_primes_pkg.sv wdw_pkg.sv wdw_sched_pkg.sv wdw_sched_swap.sv wdw_sched_swap_formal.sv
prep -top wdw_sched_swap_formal

[files]
../../rtl/wdw_primes_pkg.sv
../../rtl/wdw_pkg.sv
../../rtl/wdw_sched_pkg.sv
../../rtl/wdw_sched_swap.sv
wdw_sched_swap_formal.sv
