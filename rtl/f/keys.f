../wdw_keys_pkg.sv
../wdw_keys_cmd.sv
../wdw_keys_seq.sv
../wdw_keys_krd.sv
../wdw_keys.sv
