../wdw_spill_pkg.sv
../wdw_spill_keyexp.sv
../wdw_spill_aes_rounds.sv
../wdw_spill_aes.sv
../wdw_spill_ghash.sv
../wdw_spill_gcm.sv
