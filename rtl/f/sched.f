../wdw_sched.sv
