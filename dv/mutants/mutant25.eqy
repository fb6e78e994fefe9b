# gold/ and gate/ are copies of the tree made by dv/mutants/prove.py, gate/ with the fault applied

# parameters of the instance in wdw_mme
[gold]
read_slang -D SYNTHESIS --top wdw_mme_mm -G FIRST_STEP=8 -G TAIL=9 gold/rtl/wdw_primes_pkg.sv gold/rtl/wdw_pkg.sv gold/rtl/wdw_dp_pkg.sv gold/rtl/wdw_mme_mm.sv
prep -top wdw_mme_mm

[gate]
read_slang -D SYNTHESIS --top wdw_mme_mm -G FIRST_STEP=8 -G TAIL=9 gate/rtl/wdw_primes_pkg.sv gate/rtl/wdw_pkg.sv gate/rtl/wdw_dp_pkg.sv gate/rtl/wdw_mme_mm.sv
prep -top wdw_mme_mm

# The class plan and the schedule landmarks are left unmatched. As cut points they would be free
# inputs, and be2_start could then meet be1_start + last_wave + ring_len + 1, which no class plan
# allows. Unmatched, they stay registers loaded from i_cls on every clock.
[match *]
gold-nomatch plan
gold-nomatch slots
gold-nomatch ring_len
gold-nomatch lap_cycles
gold-nomatch last_wave
gold-nomatch be1_start
gold-nomatch be1_end
gold-nomatch be2_start
gold-nomatch be2_end
gold-nomatch pair_base
gold-nomatch fix_base
gold-nomatch several
gold-nomatch copy
gold-nomatch copy_start
gold-nomatch copy_end
gold-nomatch last_step

# The first step is skipped because the unmatched landmarks start from arbitrary, unequal values
# in gold and gate, and the first clock loads both from the same class.
[strategy sby]
use sby
depth 4
engine smtbmc yices
option skip 1
