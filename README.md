# Wadowice-PKE

Wadowice-PKE is a multi-tenant public-key offload engine for a cloud data-processing unit. Up
to 64 host queues, one per PCIe function, share one engine. Each queue posts 64-byte descriptors
in host memory and rings a doorbell. The engine fetches them, schedules the jobs by deficit round
robin on estimated lane-cycles, runs them on 64 residue-number-system lanes of 32 bits and writes
each result with a 16-byte completion record. The arithmetic is Montgomery multiplication in RNS
over two bases of primes 2^32 - c with basis extension on a segmentable ring, as in the
"Computing with the Residue Number System" (CRNS) article, Appendix A.1 and A.3.

```
             AXI4-Lite                                   AXI4 (128-bit, 64-bit address)
                 |                                                   |
            +---------+   queue registers   +-----------+      +-----------+
            | wdw_csr |-------------------->| wdw_fetch |<---->|  wdw_dma  |<---- descriptors,
            +---------+                     +-----------+      +-----------+      operands, keys,
                 ^ irq                            | heads            ^  ^         results, boot table
                 |                          +-----------+            |  |
                 |                          | wdw_sched |--------+   |  |
                 |                          +-----------+        |   |  |
                 |                 contexts  |        | keys     |   |  |
                 |                     +-----------+ +----------+ |  |  |
                 |                     |  wdw_seq  | | wdw_keys |-+--+  |
                 |                     | 4 x (2 ctx, MM engine)  |      |
                 |                     +-----------+ +----------+       |
                 |                micro-ops |  transfer buses  |        |
  entropy ---> +---------+   residues  +------------------------------+ |
               | wdw_fwd |------------>|  wdw_lane x 64 on wdw_ring   | |
               +---------+             |  four 16-lane segments       | |
                    ^                  +------------------------------+ |
                    |    binary words          | weights                |
                    +--------------------- +---------+------------------+
                                           | wdw_rev |  results
                                           +---------+
```

## Features

- 64 queues with doorbell, weight, outstanding-job quota, tenant ID and requester ID each.
- Size classes of 256, 384, 1024, 1536, 2048, 3072 and 4096 bits on 9 to 129 RNS channels per
  basis, on one, two or four 16-lane ring segments, two resident jobs per segment.
- Operations that pass their top-level tests against OpenSSL and the reference model: RSA CRT
  sign at 2048, 3072 and 4096 bits with base blinding, ECDSA sign and verify on P-256 and P-384
  with scalar blinding, ECDH on P-256 and P-384 with point validation, X25519, RSA public, modular
  exponentiation, and key setup and delete of modulus, RSA public, RSA CRT and EC private keys.
- Per-tenant key isolation with owner tags on 96 key-store granules, bank zeroization between
  tenants, and per-job error containment.
- Encrypted context spill (AES-256-GCM) of resident jobs to up to eight records in host
  memory, with 16 job entries in the scheduler, enabled by SPILL_CTRL.
- Statistics registers: lane-cycles charged, jobs completed and jobs ended by error per queue,
  spills, restores and failed restores per queue, busy cycles per segment, slice swaps and DMA
  errors, as 48-bit counters.
- Build options `WDW_HAS_4096` and `WDW_HAS_X25519` (both 1 by default).

## Release

Release 1.0 is commit 0b9b5ac. Its RTL is that of commit ba2a0d3, on which
`make acceptance` passed all 120 keys, and `make test-long` ran whole on its
tests (6e5d151): 55 runs passed, none failed, and `top_fairness` seeds 2, 4
and 7 missed as known.

This tree is not a release. Its RTL is that of commit e19e2e7, which adds
encrypted context spill, a narrower scheduler boundary and fixes to the RTL
of release 1.0, and size parameters for the reduced layouts. `make acceptance` has not been run on this RTL, and of
`make test-long` only some spill tests have (`doc/results.rst`).

The known issues are listed in `dv/tests/known_issues.txt`, one line and a
reason each. The main ones are:

- The 5 % fair share: without spill it is a stated limit of two resident jobs
  per segment (`top_fairness` and `top_fairness_small` miss on seed 1). With
  spill enabled, `dv/unit/sched_fairness` misses on seeds 5, 6 and 7 and the
  top-level `top_fairness_spill` on seed 3 of seeds 1 to 3 run on this RTL.
  While a reserved bank set is spilled and restored into, the job in the
  other bank of its segments runs on overdrawn for about three slices, which
  is about the margin of a weight-1 queue (`doc/architecture.rst`, section
  Fair-share bound).
- Context spill: the scheduler synthesizes to more cells than one layout
  routes (see Results), and three scheduler proofs are undecided (UNKNOWN)
  with spill. With spilling enabled and the spill lemmas, `banks_spill` and
  `segments_spill` pass their base case and had no verdict on the induction
  step in 30 minutes, and `admit_spill` has not been run to a verdict.
- Layout: `make pnr` does not pass. Of its 20 blocks, six of the spill unit
  (its GHASH multiplier, key, key expansion, controller, record table and GCM
  mode logic) were laid out on this RTL and meet every check with the clock
  arrivals that the SDC now holds. The key store, the reverse converter, the
  second AES half, the spill block assembly and the reduced register unit
  stopped in detailed routing, for memory or time on the build machine (24
  GB), the whole ring stopped in clock tree synthesis at the buffer limit of
  its hold repair, and the reduced sequencer, fetch and forward converter
  blocks were stopped before it. The lane, the ring segment, the scheduler,
  the DMA unit and the first half of the spill AES pipeline were not laid out
  again, and the scheduler with context spill and the DMA unit with its
  current read arbitration have no finished layout.
- `make coverage` has not run whole since context spill. A partial run
  (`doc/verification.rst`) met 90 % of lines and branches in every unit it
  reached, wdw_spill included.
- While a restore is busy, the job read clients hold one read in flight
  between them and get about 2 bytes per cycle together (`dv/unit/dma`),
  also during a one-segment restore that takes only 8 bytes per cycle.
- CI takes 110.5 minutes on two cores against an aim of half an hour.

## Building and testing

The tools are Verilator 5, slang, Yosys with read_slang, SymbiYosys with
Yices, g++, Python 3 and OpenSSL's libcrypto (`libssl-dev`).
`make mutant-proofs` also needs eqy, and the gate-level checks need Icarus
Verilog. Layout and synthesis use the OpenROAD flow scripts with the ASAP7
PDK, named by `FLOW_HOME`. Lint, elab and test each cover two builds, the
full default and the build without the 4096 class and X25519.

| target | what it runs | in CI |
| --- | --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds | yes |
| `make elab` | Yosys elaboration of both builds, failing on any latch, combinational loop, undriven or multiply driven net | yes |
| `make test` | the unit testbenches in `dv/unit/` and the top-level runs of `dv/tests/list.txt` | yes |
| `make mutants` | the one-line RTL faults of `dv/mutants.tsv`, each on a copy of the tree against its test | yes |
| `make ci` | lint, elab and the proofs beside test, then mutants | yes |
| `make test-long` | the top-level runs of `dv/tests/list_long.txt` | no |
| `make acceptance` | 24 OpenSSL keys for each signing operation and size, one run per key | no |
| `make coverage` | line, branch and toggle coverage against 90 percent of lines and branches per unit (`doc/verification.rst`) | no |
| `make formal` | SymbiYosys proofs of wdw_sched at two segments and four queues (`formal/README.rst`) | yes |
| `make mutant-proofs` | the proofs of surviving mutants that are equivalent (eqy, and SymbiYosys for mutant 35) | no |
| `make synth`, `make synth-<unit>` | ASAP7 synthesis and slow-corner timing of the full design or of one unit | no |
| `make pnr`, `make pnr-<block>` | layout of every unit, whole, at a reduced size or in parts (below), with the gate-level check of each routed netlist | no |
| `make gate-<block>` | a synthesized netlist of a block of `make pnr` in Icarus from X through reset, and for the lane, the ring segment, the scheduler and the DMA unit a replay of `modexp_basic` with every output compared | no |

CI runs `.ci/run`, which installs the packages and calls `make ci`. It fails
when lint, elab, test, a proof or mutants fails. `make test` ends with a line
`N passed, N failed`. A failure is reported as known and does not fail the
run only where the known-issues list names the test and quotes the parts of
its FAIL line that it excuses, so any other failure of that test fails the
run, and a listed proof is excused only while it ends UNKNOWN. The bounded
proof (`formal/bmc`, depth 30) runs in CI beside the four k-induction proofs.

`make test` runs the unit testbenches and the top-level tests of
`dv/tests/list.txt`, every target measured in cycles among them.
`make test-long` holds `top_fairness` and `stats_mixed` on seeds 2 to 8,
second keys, sizes and edge moduli of an operation, further error and abort
placements, the constant-time comparisons other than `x25519_constant_time`,
the figures that no target states and the reduced build of every operation.
It also holds the context spill cases that take too long for CI
(`top_spill_abort`, `top_spill_reset`, `top_spill_sys_rid`,
`top_spill_disabled`, `top_spill_disabled_queue`, `top_spill_quota_one`,
`top_spill_rsa4096_halves` and the spill variants of the sign-cycle,
fairness and isolation tests).

`make pnr` runs the stock OpenROAD flow on 20 blocks one at a time, from one
config and SDC, because the full design is far past 40,000 cells. The lane,
the ring, a ring segment, the scheduler, the DMA unit, the key store and the
reverse converter are laid out whole. The sequencer unit, the descriptor
fetch unit, the forward converter and the register unit are laid out at a
reduced size set by their parameters in `syn/config.mk`: one of four segment
cores (`seq_reduced`), 8 of 64 queues (`fetch_reduced`), one conversion unit
of 15 rows (`fwd_reduced`) and 12 of 64 queues (`csr_reduced`). The context
spill unit is laid out in parts: the two halves of its AES pipeline, its
GHASH multiplier, key expansion, key, record table, controller, block
assembly and GCM mode logic. The full design, wdw_spill included,
is synthesized and timed by `make synth`.

## Results

Figures are cycles of `i_clk` unless stated, and each names the make target
and test that measured it and the commit. The rows of 5f1e27b were
measured by `.ci/run` on that commit. The RTL of this tree differs from it in
size parameters that build the same logic at their defaults, in the GCM mode
logic moved into a module of its own and in three round-robin indices that
Verilator already computed as the fix does, and `.ci/run` on 5cd1ef3 gave the
same verdicts (`make test` 145 passed, 0 failed, 5 known). Rows of
26ae174 give the RTL of 223c60e, before the restore priority of the DMA read
arbitration and the scheduler's reservation fix, and rows of ba2a0d3 the RTL
of release 1.0. The measurement details and the figures
that no target states are in `doc/results.rst`.

| quantity | result | target | measured by |
| --- | --- | --- | --- |
| RSA-2048 CRT sign, doorbell to completion record | 246,924 cycles, halves concurrent (5f1e27b) | at most 300,000, halves concurrent | `make test`, `top_rsa2048_sign_cycles` |
| P-256 ECDSA sign on one segment | 370,540 cycles (5f1e27b) | at most 450,000 | `make test`, `top_p256_sign_cycles` |
| four P-256 ECDSA signs at once, slowdown of the slowest | 0.62 % (5f1e27b) | at most 5 % | `make test`, `top_p256_sign_x4` |
| fair share of four queues (1:1:2:4) over 2 million cycles, top level, seed 1 | worst error 12.1 % (shares 0.1323, 0.1099, 0.2481 and 0.5097, 5f1e27b), missed, a stated limit | within 5 % | `make test`, `top_fairness` |
| the same, seeds 2 to 8 | met on seeds 3, 5, 6 and 8, missed on seeds 2, 4 and 7 by up to 15.8 %, a stated limit (ba2a0d3) | within 5 % | `make test-long`, `top_fairness` |
| the same with one weight-1 queue of C256 jobs only, seed 1 | worst error 5.5 % (shares 0.1263, 0.1221, 0.2363 and 0.5153, 5f1e27b), missed, a case of the same limit | within 5 % | `make test`, `top_fairness_small` |
| the same mix with context spill enabled, top level, seed 1 | worst error 1.29 % (shares 0.1246, 0.1241, 0.2532 and 0.4980, 5f1e27b), met | within 5 % | `make test`, `top_fairness_spill` |
| the same, seeds 2 to 8 | met on seed 2 (4.17 %), missed on seed 3 (6.26 %), a stated limit (7ed7e92, the DMA read arbitration of this RTL). Seeds 4 to 8 met it on 26ae174 and have not been run on this RTL | within 5 % | `make test-long`, `top_fairness_spill` |
| the same mix with spill in the scheduler testbench, seeds 1 to 8 | met on seeds 1 to 4 and 8, missed on seeds 5, 6 and 7 by up to 7.0 % (5f1e27b) | within 5 % | `make test`, `dv/unit/sched_fairness` |
| restore at a memory latency of 100 cycles beside four job read clients that read back to back, DMA testbench | 14.10 bytes per cycle, 13.49 when the memory answers job beats first (7ed7e92) | at least 12 bytes per cycle | `make test`, `dv/unit/dma` |
| restore of a C2048 record at a memory latency of 100 cycles, top level | 15.47 bytes per cycle (66,640 bytes in 4,308 cycles, 5f1e27b) | at least 12 bytes per cycle | `make test`, `top_restore_rate` |
| wait of a preempted job | worst 2,371 cycles against 2,394, 0 of 182 returns over the bound, met (5f1e27b) | SLICE + L_MM + 40 | `make test`, `top_bounded_wait` |
| acceptance, 24 keys per signing operation and size | 120 of 120 keys passed, each kind in a fixed number of cycles (ba2a0d3), not run on this RTL | all 120 pass | `make acceptance` |
| worst setup slack of the full design at 320 MHz, slow corner | +478 ps (bf8f80f, before context spill), not run with wdw_spill | 0 or more | `make synth` |
| scheduler synthesis | 63,377 cells, 17 RAM macros and +99.6 ps setup slack with context spill (9236319), above the 60,000 cells that one layout routes on the build machine | no target stated | `make synth-sched` |
| layout of the DMA unit | all nets routed, 0 DRC, setup +678.8 and +1,107.9 ps, hold +64.4 and +12.9 ps at the slow and fast corner with the current port budgets and its routed clock arrivals in the SDC, gate-level check and replay passed on the routed netlist (DMA RTL of 223c60e, d48768e), not laid out since the change of its read arbitration | no negative slack | `make pnr-dma` |
| layout of a ring segment | all nets routed, 0 DRC, setup +1,056.0 and +1,335.4 ps, hold +69.6 and +11.4 ps at the slow and fast corner with the current port budgets and its routed clock arrivals in the SDC, gate-level check passed (6e804c1, sign-off step of eeb6cb8) | no negative slack | `make pnr-ring_seg` |
| layout of the lane | all nets routed, 0 DRC, setup +254.3 and +1,088.6 ps, hold +73.8 and +19.3 ps at the slow and fast corner with the current port budgets and its routed clock arrivals in the SDC, gate-level check and replay passed on the routed netlist (lane RTL of 1e90c11, d48768e) | no negative slack | `make pnr-lane` |
| layout of six blocks of the spill unit (GHASH multiplier, key, key expansion, controller, record table and GCM mode logic) | all nets routed, 0 DRC, worst setup +691.4 ps and worst hold +6.0 ps (record table, slow and fast corner) with the routed clock arrivals in the SDC (5cd1ef3), gate-level check passed on every routed netlist. Routed with the arrivals of clock tree synthesis, four of them missed fast-corner hold on outputs by up to 17.2 ps, see `doc/results.rst` | no negative slack | `make pnr-spill_ghash` and the other five |
| layout of the other new blocks of `make pnr` (key store, reverse converter, ring, reduced sequencer, fetch, forward converter and register units, second AES half, spill block assembly) | not finished, see `target:pnr` in the known-issues list | no negative slack | `make pnr` |
| layout of one half of the spill AES pipeline | all nets routed, 0 DRC, setup +1,200.7 and +1,809.7 ps, hold +100.2 and +47.8 ps at the slow and fast corner with the current port budgets and its routed clock arrivals in the SDC, gate-level check passed on the routed netlist (RTL of 223c60e, d48768e) | no negative slack | `make pnr-spill_aes_rounds` |
| layout of the scheduler | all nets routed, 0 DRC, setup +437.7 and +1,265.1 ps, hold +65.4 and +26.3 ps at the slow and fast corner, gate-level check passed (scheduler RTL of 1de2cb9 before context spill), with the former output minimum delay of -20 ps. With context spill (833c5ff) a run stopped in the power grid step and a second had 22,803 violations after the first pass of detailed routing when it was stopped for time | no negative slack | `make pnr-sched` |
| line and branch coverage per unit | every unit at 90 % of lines and branches or more, lowest wdw_rev at 93.0 % of lines and wdw_sched at 94.5 % of branches; 363 of 1,134 covergroup bins hit and every other bin given its reason (1e90c11, before context spill). A partial run with context spill (77fb74a) met 90 % in every unit it reached, wdw_spill at 100.0 % of lines and 99.2 % of branches, and hit 153 of 233 spill bins | 90 % | `make coverage` |
| scheduler proofs at two segments and four queues | bounded wait proved by k-induction at depth 40 and the bounded check (abc, depth 30, spilling enabled) passed; exclusive bank ownership, all-or-none segments and admission progress undecided (UNKNOWN) with the spill module (5f1e27b) | proved | `make formal`, in `.ci/run` |
| one-line RTL faults | 53 faults: 49 killed, 4 proved equivalent (three by eqy, mutant 35 by a SymbiYosys induction), none waived; all 49 that must be killed were killed in `.ci/run` on 5f1e27b, where the lines of the 4 equivalent ones were checked and not run | every fault killed or proved equivalent, at most two waived | `make mutants`, `make mutant-proofs` |
| CI time on two cores | 110.5 minutes (6,627 s), passed, missed (26ae174): `make test` 143 passed, 0 failed and 7 known, with lint, elab and the proofs beside it, then `make mutants`, measured while other cores ran layouts. On all eight cores of the build machine `.ci/run` passed on 5cd1ef3 in 50.3 minutes (3,019 s) beside `make synth` on two cores, `make test` 145 passed, 0 failed and 5 known, `make mutants` 53 passed; not measured on two cores on this RTL | an aim of half an hour | `make ci` through `.ci/run`, on a clean clone pinned to two cores |

## Documents

The ports and registers are specified in `doc/interface.rst`. The design is
described in `doc/architecture.rst`, `doc/units.rst` and `doc/programs.rst`,
the review of the plan in `doc/design_review.rst`, coverage in
`doc/verification.rst` and the measured results in `doc/results.rst`. Software
sees the block through `include/wdw_regs.h`.
