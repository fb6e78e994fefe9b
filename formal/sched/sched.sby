[tasks]
banks fixedres whole proof
segments fixedres whole proof
wait swap proof
admit whole proof
bmc whole
waitcover swap
banks_spill whole proof
segments_spill fixedres whole proof
admit_spill whole proof

[options]
proof: mode prove
proof: timeout 1800
banks: depth 4
segments: depth 4
wait: depth 40
admit: depth 18
banks_spill: depth 4
segments_spill: depth 4
admit_spill: depth 18
bmc: mode bmc
bmc: depth 30
bmc: timeout 1800
waitcover: mode cover
waitcover: depth 30

[engines]
~bmc: smtbmc yices
bmc: abc bmc3

[script]
banks: read_slang -D FORMAL -D SPILL_OFF -D CHECK_BANKS -D SYNTHESIS -D WDW_PROPS_MM_LATENCY=3 -D WDW_PROPS_WAIT_BITS=7 --top wdw_sched_formal wdw_primes_pkg.sv wdw_pkg.sv wdw_dp_pkg.sv wdw_ram_1r1w.sv wdw_sched_pkg.sv wdw_sched_drr.sv wdw_sched_swap.sv wdw_sched_admit.sv wdw_sched_bankless.sv wdw_sched_cpl.sv wdw_sched_slots.sv wdw_sched_retire.sv wdw_sched_keycmd.sv wdw_sched_slices.sv wdw_sched_spill.sv wdw_sched.sv wdw_sched_props.sv wdw_sched_formal.sv
banks_spill: read_slang -D FORMAL -D CHECK_BANKS -D CHECK_SEGMENTS -D CHECK_SPILL -D SYNTHESIS -D WDW_PROPS_MM_LATENCY=3 -D WDW_PROPS_WAIT_BITS=7 --top wdw_sched_formal wdw_primes_pkg.sv wdw_pkg.sv wdw_dp_pkg.sv wdw_ram_1r1w.sv wdw_sched_pkg.sv wdw_sched_drr.sv wdw_sched_swap.sv wdw_sched_admit.sv wdw_sched_bankless.sv wdw_sched_cpl.sv wdw_sched_slots.sv wdw_sched_retire.sv wdw_sched_keycmd.sv wdw_sched_slices.sv wdw_sched_spill.sv wdw_sched.sv wdw_sched_props.sv wdw_sched_formal.sv
segments: read_slang -D FORMAL -D SPILL_OFF -D CHECK_BANKS -D CHECK_SEGMENTS -D SYNTHESIS -D WDW_PROPS_MM_LATENCY=3 -D WDW_PROPS_WAIT_BITS=7 --top wdw_sched_formal wdw_primes_pkg.sv wdw_pkg.sv wdw_dp_pkg.sv wdw_ram_1r1w.sv wdw_sched_pkg.sv wdw_sched_drr.sv wdw_sched_swap.sv wdw_sched_admit.sv wdw_sched_bankless.sv wdw_sched_cpl.sv wdw_sched_slots.sv wdw_sched_retire.sv wdw_sched_keycmd.sv wdw_sched_slices.sv wdw_sched_spill.sv wdw_sched.sv wdw_sched_props.sv wdw_sched_formal.sv
segments_spill: read_slang -D FORMAL -D CHECK_BANKS -D CHECK_SEGMENTS -D CHECK_SPILL -D SYNTHESIS -D WDW_PROPS_MM_LATENCY=3 -D WDW_PROPS_WAIT_BITS=7 --top wdw_sched_formal wdw_primes_pkg.sv wdw_pkg.sv wdw_dp_pkg.sv wdw_ram_1r1w.sv wdw_sched_pkg.sv wdw_sched_drr.sv wdw_sched_swap.sv wdw_sched_admit.sv wdw_sched_bankless.sv wdw_sched_cpl.sv wdw_sched_slots.sv wdw_sched_retire.sv wdw_sched_keycmd.sv wdw_sched_slices.sv wdw_sched_spill.sv wdw_sched.sv wdw_sched_props.sv wdw_sched_formal.sv
wait: read_slang -D FORMAL -D SYNTHESIS --top wdw_sched_swap_formal wdw_primes_pkg.sv wdw_pkg.sv wdw_dp_pkg.sv wdw_sched_pkg.sv wdw_sched_swap.sv wdw_sched_swap_formal.sv
waitcover: read_slang -D FORMAL -D COVER_WAIT -D SYNTHESIS --top wdw_sched_swap_formal wdw_primes_pkg.sv wdw_pkg.sv wdw_dp_pkg.sv wdw_sched_pkg.sv wdw_sched_swap.sv wdw_sched_swap_formal.sv
admit: read_slang -D FORMAL -D SPILL_OFF -D CHECK_BANKS -D CHECK_SEGMENTS -D CHECK_ADMIT -D SYNTHESIS -D WDW_PROPS_MM_LATENCY=3 -D WDW_PROPS_WAIT_BITS=7 --top wdw_sched_formal wdw_primes_pkg.sv wdw_pkg.sv wdw_dp_pkg.sv wdw_ram_1r1w.sv wdw_sched_pkg.sv wdw_sched_drr.sv wdw_sched_swap.sv wdw_sched_admit.sv wdw_sched_bankless.sv wdw_sched_cpl.sv wdw_sched_slots.sv wdw_sched_retire.sv wdw_sched_keycmd.sv wdw_sched_slices.sv wdw_sched_spill.sv wdw_sched.sv wdw_sched_props.sv wdw_sched_formal.sv
admit_spill: read_slang -D FORMAL -D CHECK_BANKS -D CHECK_SEGMENTS -D CHECK_ADMIT -D CHECK_SPILL -D SYNTHESIS -D WDW_PROPS_MM_LATENCY=3 -D WDW_PROPS_WAIT_BITS=7 --top wdw_sched_formal wdw_primes_pkg.sv wdw_pkg.sv wdw_dp_pkg.sv wdw_ram_1r1w.sv wdw_sched_pkg.sv wdw_sched_drr.sv wdw_sched_swap.sv wdw_sched_admit.sv wdw_sched_bankless.sv wdw_sched_cpl.sv wdw_sched_slots.sv wdw_sched_retire.sv wdw_sched_keycmd.sv wdw_sched_slices.sv wdw_sched_spill.sv wdw_sched.sv wdw_sched_props.sv wdw_sched_formal.sv
bmc: read_slang -D FORMAL -D CHECK_BANKS -D CHECK_SEGMENTS -D CHECK_WAIT -D CHECK_ADMIT -D CHECK_SPILL -D SYNTHESIS -D WDW_PROPS_MM_LATENCY=3 -D WDW_PROPS_WAIT_BITS=7 --top wdw_sched_formal wdw_primes_pkg.sv wdw_pkg.sv wdw_dp_pkg.sv wdw_ram_1r1w.sv wdw_sched_pkg.sv wdw_sched_drr.sv wdw_sched_swap.sv wdw_sched_admit.sv wdw_sched_bankless.sv wdw_sched_cpl.sv wdw_sched_slots.sv wdw_sched_retire.sv wdw_sched_keycmd.sv wdw_sched_slices.sv wdw_sched_spill.sv wdw_sched.sv wdw_sched_props.sv wdw_sched_formal.sv
whole: prep -top wdw_sched_formal
swap: prep -top wdw_sched_swap_formal
whole: cutpoint w:dut.u_drr.positive w:dut.u_drr.o_rank w:dut.slot_rank_r
fixedres: cutpoint w:dut.u_drr.res_one_r w:dut.u_drr.res_pair_r w:dut.u_drr.res_all_r
banks: cutpoint w:dut.swap_run w:dut.drain w:dut.holding w:dut.expiry w:dut.charge_valid w:dut.charge_slot w:dut.charge_pend w:dut.cpl_space w:dut.cpl_open

[files]
rtl/wdw_primes_pkg.sv
rtl/wdw_pkg.sv
rtl/wdw_dp_pkg.sv
rtl/mem/wdw_ram_1r1w.sv
rtl/wdw_sched_pkg.sv
rtl/wdw_sched_drr.sv
rtl/wdw_sched_swap.sv
rtl/wdw_sched_admit.sv
rtl/wdw_sched_bankless.sv
rtl/wdw_sched_cpl.sv
rtl/wdw_sched_slots.sv
rtl/wdw_sched_retire.sv
rtl/wdw_sched_keycmd.sv
rtl/wdw_sched_slices.sv
rtl/wdw_sched_spill.sv
rtl/wdw_sched.sv
formal/wdw_sched_props.sv
formal/sched/wdw_sched_formal.sv
formal/sched/wdw_sched_swap_formal.sv
