../wdw_csr_pkg.sv
../wdw_csr.sv
