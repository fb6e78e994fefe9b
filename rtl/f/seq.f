../wdw_prog_pkg.sv
../wdw_seq_arb.sv
../wdw_seq_bits.sv
../wdw_seq_ctx.sv
../wdw_seq_core.sv
../wdw_seq_save.sv
../wdw_seq_xfer.sv
../wdw_seq.sv
