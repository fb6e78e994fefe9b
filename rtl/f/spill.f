../wdw_spill_pkg.sv
../wdw_spill_rec_pkg.sv
../wdw_spill_keyexp.sv
../wdw_spill_aes_rounds.sv
../wdw_spill_aes.sv
../wdw_spill_ghash.sv
../wdw_spill_gcm_mode.sv
../wdw_spill_gcm.sv
../wdw_spill_key.sv
../wdw_spill_table.sv
../wdw_spill_ctrl.sv
../wdw_spill_block.sv
../wdw_spill.sv
