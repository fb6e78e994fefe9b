../wdw_rev_pkg.sv
../wdw_rev_ram.sv
../wdw_rev_fifo.sv
../wdw_rev_mul.sv
../wdw_rev_krd.sv
../wdw_rev_alu.sv
../wdw_rev_job.sv
../wdw_rev_setup.sv
../wdw_rev_chk.sv
../wdw_rev_out.sv
../wdw_rev_spill.sv
../wdw_rev.sv
