# gate/ is a copy of the tree made by dv/mutants/prove.py with the fault applied. The engine's
# outputs are cut, so the proof holds for any engine.
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top wdw_seq_core_park wdw_primes_pkg.sv wdw_pkg.sv wdw_dp_pkg.sv wdw_prog_pkg.sv wdw_ram_1r1w.sv wdw_seq_bits.sv wdw_seq_ctx.sv wdw_mme_mm.sv wdw_mme_short.sv wdw_mme_prog.sv wdw_mme.sv wdw_seq_core.sv mutant35_core.sv
prep -top wdw_seq_core_park
flatten
cutpoint w:dut.mme_ready w:dut.mme_idle w:dut.mme_room w:dut.zero_done w:dut.o_uop w:dut.o_ring_ctl w:dut.o_bank_port_free
opt_clean

[files]
gate/rtl/wdw_primes_pkg.sv
gate/rtl/wdw_pkg.sv
gate/rtl/wdw_dp_pkg.sv
gate/rtl/wdw_prog_pkg.sv
gate/rtl/mem/wdw_ram_1r1w.sv
gate/rtl/wdw_seq_bits.sv
gate/rtl/wdw_seq_ctx.sv
gate/rtl/wdw_mme_mm.sv
gate/rtl/wdw_mme_short.sv
gate/rtl/wdw_mme_prog.sv
gate/rtl/wdw_mme.sv
gate/rtl/wdw_seq_core.sv
mutant35_core.sv
