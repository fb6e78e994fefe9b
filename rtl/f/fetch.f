../wdw_fetch_pkg.sv
../wdw_fetch_rr.sv
../wdw_fetch_check.sv
../wdw_fetch_records.sv
../wdw_fetch_cpl.sv
../wdw_fetch.sv
