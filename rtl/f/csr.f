../wdw_csr.sv
