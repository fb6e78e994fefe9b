../wdw_sched_pkg.sv
../wdw_sched_drr.sv
../wdw_sched_swap.sv
../wdw_sched_admit.sv
../wdw_sched_bankless.sv
../wdw_sched_cpl.sv
../wdw_sched_slots.sv
../wdw_sched_retire.sv
../wdw_sched_keycmd.sv
../wdw_sched_slices.sv
../wdw_sched_spill.sv
../wdw_sched.sv
