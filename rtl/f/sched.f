../wdw_sched_pkg.sv
../wdw_sched_drr.sv
../wdw_sched_swap.sv
../wdw_sched.sv
