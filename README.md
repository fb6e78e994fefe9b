# Wadowice-PKE

Wadowice-PKE is a multi-tenant public-key offload engine for a cloud data-processing unit. Up
to 64 host queues, one per PCIe function, share one engine. Each queue posts 64-byte descriptors
in host memory and rings a doorbell; the engine fetches them, schedules the jobs by deficit round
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
- Statistics registers: lane-cycles charged, jobs completed and jobs ended by error per queue,
  busy cycles per segment, slice swaps and DMA errors, as 48-bit counters.
- Build options `WDW_HAS_4096` and `WDW_HAS_X25519` (both 1 by default).

The specification of everything visible at the ports and registers is in `doc/interface.rst`,
the design in `doc/architecture.rst`, and the review of the plan in `doc/design_review.rst`.
Software sees the block through `include/wdw_regs.h`.

## Building and testing

The tools are Verilator 5, slang, Yosys with read_slang, g++ and OpenSSL's libcrypto
(`libssl-dev`). CI runs `.ci/run`, which installs the packages and then calls:

```
make ci
```

`make ci` runs `make lint` and `make elab` beside `make test`, because each of them keeps only
one core busy, and then `make mutants`. It fails when any of the four fails.

On a clean clone pinned to two cores (`taskset -c 0,1`, an empty HOME, with the other six cores
running a layout), `.ci/run` of commit fc7f23b ran lint, elab and `make test` in 69.5 minutes and
135 user CPU minutes. Both top-level builds were ready after 20 minutes, the unit testbenches took
2,348 CPU seconds and the 77 top-level runs 3,707 CPU seconds for 38.9 million cycles. One test,
`stats_mixed`, failed on the bounded-wait assertion and is now listed, so that run stopped before
`make mutants`, which then ran alone in the same clone, pinned the same way, in 32.6 minutes.
The two together, 102.1 minutes, miss the 90-minute aim and stay within the 120-minute limit of CI (`target:ci_time`).

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full build and on the build without the 4096 class and X25519 |
| `make elab` | Yosys elaboration of both builds, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | the unit testbenches in `dv/unit/` and the top-level tests of `dv/tests/list.txt`, each on the builds and seeds that its line names (`dv/harness/README.rst`) |
| `make test-long` | the top-level runs of `dv/tests/list_long.txt`, which CI leaves out |
| `make ci` | lint, elab, test and mutants, as CI runs them |
| `make acceptance` | the customer's acceptance: 24 OpenSSL keys for each of RSA CRT sign at 2048, 3072 and 4096 bits and ECDSA sign on P-256 and P-384, one run per key, outside CI |
| `make mutants` | the deliberate one-line RTL faults of `dv/mutants.tsv`, each applied to a copy of the tree and run against its unit testbench, except that a waived or proved-equivalent fault is only checked to apply |
| `make synth`, `make synth-<unit>` | ASAP7 synthesis and slow-corner timing of the full design or of one unit (lane, ring, sched, dma, seq, rev, fwd, keys, fetch, csr); `FLOW_HOME` names the OpenROAD flow |
| `make pnr`, `make pnr-<unit>` | unit-by-unit layout of the lane, the ring, the scheduler and the DMA unit from one config and SDC, with the gate-level check on each routed netlist |
| `make gate-<unit>` | the synthesized netlist of a unit in Icarus from X through reset, checking that no ready is raised in reset and that every control output is known afterwards (DMA unit only) |
| `make mutant-proofs` | the eqy proofs that surviving mutants are equivalent, one `dv/mutants/mutant<id>.eqy` each |
| `make formal` | SymbiYosys proofs of wdw_sched at two segments and four queues (`formal/README.rst`), outside CI |
| `make coverage` | line, branch and toggle coverage of the testbenches of `make test` and the functional covergroups of the top level, per unit against 90 percent of lines (`doc/verification.rst`), outside CI |

`make test` ends with a line `N passed, N failed`. Tests listed in `dv/tests/known_issues.txt`
report as known failures and do not fail the run.

The top-level list of `make test` holds one run of every operation, size class, error and reset
case, and every requirement target that is measured in cycles (`top_rsa2048_sign_cycles`,
`top_p256_sign_cycles`, `top_p256_sign_x4`, `top_fairness` on seed 1, `top_fairness_small` and
`top_bounded_wait`). Repeats of these runs are kept for `make test-long` only, and a survivor of
`make mutants` that the known-issues list names as `mutant:<id>` is reported as known, like a
listed test:

| runs of `make test-long` only | what `make test` keeps |
| --- | --- |
| `top_fairness` on seeds 2 to 8, `stats_mixed` on seeds 2 to 8 | seed 1 of each |
| the second key or size of an operation, edge moduli and further error placements: `rsa_sign_2048`, `rsa_sign_3072`, `rsa_sign_4096` (full build), `rsa_sign_edges_2048`, `rsa_sign_edges_3072`, `rsa_sign_edges_4096`, `rsa_sign_dma_errors`, `top_rsa_sign_abort_pair`, `top_rsa_sign_same_key`, `top_key_setup_concurrent`, `ecdh_p256_slot`, `ecdh_p384_buffer`, `ecdh_multi_tenant`, `ecdsa_sign_edges_p384`, `ecdsa_sign_entropy_p256`, `ecdsa_verify_sums_p256`, `ecdsa_verify_sums_p384`, `top_abort_loading_abort`, `top_range_reuse_exponent`, `top_modexp_edges_large` | `top_rsa2048_sign_cycles` (an RSA-2048 CRT key setup and sign checked by OpenSSL), `rsa_sign_key_checks`, `rsa_sign_preempted`, `ecdh_p256_buffer`, `ecdh_p384_slot`, `ecdh_dma_errors`, `ecdsa_sign_edges_p256`, `ecdsa_verify_p256`, `ecdsa_dma_errors`, `top_abort_loading`, `top_range_reuse`, `top_modexp_edges`, `top_modexp_c3072` and `top_modexp_edges_c4096` for the classes, `top_isolation` |
| the constant-time comparisons `rsa_constant_time_2048`, `rsa_constant_time_3072`, `rsa_constant_time_4096`, `ecdsa_constant_time_p256`, `ecdsa_constant_time_p384`, `ecdsa_constant_time_p384_buffer`, `ecdh_constant_time_no_slice` and `ecdh_constant_time_p384_slot` | `x25519_constant_time` |
| the measurements `measure_ecdh` and `key_setup_rsa_crt` | none, because no target states them |
| the reduced build of `every_operation`, `x25519_rfc7748`, `x25519_u_edges`, `x25519_low_order`, `rsa_sign_3072`, `rsa_sign_edges_4096`, `rsa_constant_time_4096` and `top_isolation` | the refused operations of the reduced build (`x25519`, `rsa_sign_4096`, `top_modexp_edges_c4096`, `desc_unsupported`) and a C3072 job in its constant slices (`top_modexp_c3072`) |

`make test-long` has not been run as a whole on the current RTL. Its two full-build C4096 runs
passed, run one by one with the `make test` binary (9.51 million cycles each).

## Measured results

Figures are cycles of `i_clk` unless stated. Each row names the make target and test that
measured it.

| quantity | result | target | measured by |
| --- | --- | --- | --- |
| RSA-2048 CRT sign, doorbell to completion record | 246,706, with SEG_BUSY counting 246,456 cycles on all four segments, so the two halves run together | at most 300,000 | `make test`, top-level `top_rsa2048_sign_cycles` |
| P-256 ECDSA sign on one segment, doorbell to completion record | 370,370 | at most 450,000 | `make test`, top-level `top_p256_sign_cycles` |
| four P-256 ECDSA signs from four queues at once, slowdown of the slowest against one sign alone | 0.62 % | at most 5 % | `make test`, top-level `top_p256_sign_x4` |
| RSA-4096 CRT sign, doorbell to completion record | 1,614,087 for both keys run, measured before the MM engine released an MM's hazards with its last write (every other sign in this table became 1 to 2 percent faster with that change) | none stated | `make test-long`, top-level `rsa_constant_time_4096` |
| P-384 ECDSA sign, issue to completion with fixed memory latency | 658,615, the same for every key, digest and nonce run | none stated | `make test-long`, top-level `ecdsa_constant_time_p384` |
| RSA_CRT key setup at 2048 / 3072 / 4096 bits, doorbell to completion record | 552,024 / 1,114,341 / 3,058,158 | none stated | `make test-long`, top-level `key_setup_rsa_crt` (2048 and 3072) and `rsa_sign_4096` (4096) |
| P-256 ECDH, doorbell to completion record | 272,599 | none stated | `make test-long`, top-level `measure_ecdh` |
| P-384 ECDH, doorbell to completion record | 510,624 | none stated | `make test-long`, top-level `measure_ecdh` |
| 4096-bit operand, binary to residues | 2,070 | about 2,100 | `make test`, `dv/unit/fwd` |
| reverse conversion and store, 256 / 2048 / 4096 bits | 135 / 2,590 / 9,239 | none stated | `make test`, `dv/unit/rev` |
| fair shares of four queues with weights 1:1:2:4 over 2 million cycles, scheduler testbench | seed 1: 0.1253 / 0.1276 / 0.2411 / 0.5061; seed 2: 0.1265 / 0.1259 / 0.2363 / 0.5113 (misses); seed 3: 0.1271 / 0.1321 / 0.2504 / 0.4904 (misses); seed 6: 0.1256 / 0.1214 / 0.2519 / 0.5010; seed 7: 0.1211 / 0.1237 / 0.2533 / 0.5019; seed 8: 0.1328 / 0.1182 / 0.2547 / 0.4943 (misses); seeds 4 and 5, with one weight-1 queue sending C256 jobs only, meet | within 5 % of 0.125 / 0.125 / 0.25 / 0.5 | `make test`, `dv/unit/sched_fairness`; the top-level `top_fairness` fails (known issues) |
| fair shares of the same four queues at the top level over 2 million cycles, read from the statistics registers | seed 1: 0.1286 / 0.1119 / 0.2409 / 0.5187, seed 2: 0.1103 / 0.1341 / 0.2441 / 0.5115, seed 3: 0.1110 / 0.1223 / 0.2449 / 0.5218 (all miss); with the first weight-1 queue sending C256 jobs only, seed 1: 0.1252 / 0.1257 / 0.2423 / 0.5067 (meets) | within 5 % of 0.125 / 0.125 / 0.25 / 0.5 | `make test`, top-level `top_fairness` (seed 1; seeds 2 and 3 from earlier runs, now in `make test-long`) and `top_fairness_small` |
| wait of a preempted job from leaving its segments to running again, on the observation outputs | worst 2,396 cycles (C2048 queue 56, seed 1) against a bound of 2,266 for the classes run in between, 1 of 201 returns over the bound (misses) | at most SLICE + one MM of the largest class run in between + the 40-cycle swap (2,394 for C2048 at SLICE 2,048) | `make test`, top-level `top_bounded_wait` |
| `.ci/run` on two cores | 102.1 minutes: 69.5 for lint, elab and `make test`, then 32.6 for `make mutants` run alone in the same clone | within 120 minutes, aim 90 | `.ci/run` and `make mutants` on a clean clone pinned to two cores, bash `time` |
| top-level simulation speed | 8,740 cycles per CPU second over the full-build runs of `make test` after their restored boot, with the profile-guided compile | none stated | `.ci/run` on two cores, the `cycles` line of every run's log and its `.time` file |

Montgomery multiplication in the lanes, from acceptance by the engine to the last result write,
and the interval between independent multiplications (`make test`, `dv/unit/chan`):

| class | latency | plan | interval | plan |
| --- | --- | --- | --- | --- |
| 256 | 88 | 90 | 27 | 24 |
| 384 | 112 | 100 | 35 | 32 |
| 1024 | 178 | 185 | 168 | 144 |
| 1536 | 276 | 250 | 266 | 208 |
| 2048 | 306 | 315 | 296 | 272 |
| 3072 | 500 | 445 | 490 | 400 |
| 4096 | 828 | 835 | 818 | 792 |

The plan columns are the architecture's estimates, from which the RSA-2048 and P-256 sign targets
were planned. Both sign targets are met at the measured figures, so the estimates are not a target
of their own. With F slots, a multi-slot class repeats every two basis extensions plus 2F + 32
cycles, because the gaps that an MM's own products leave in the multiplier's use can take neither
the next MM's extension nor its first products. C1536, C3072 and C4096 also take more than F x h
cycles per extension, because a joined ring counts its return register. In C256 and C384 the
multiplier and the alpha sums of the ring allow no interval below 27 and 35 cycles.

Synthesis in the OpenROAD flow with the ASAP7 PDK at 320 MHz (3.125 ns), slow corner, before
placement (`make synth-<unit>`):

| unit | cells | RAM macros | area (um2) | worst setup slack | measured by |
| --- | --- | --- | --- | --- | --- |
| wdw_lane (one lane) | 42,803 | 5 | 9,568 | +667 ps | `make synth-lane` |
| wdw_ring (four segments) | 21,570 | 0 | 2,813 | +1,241 ps | `make synth-ring` |
| wdw_sched | 75,056 | 10 | 11,497 | +829 ps | `make synth-sched` |
| wdw_dma | 27,791 | 4 | 4,789 | +1,252 ps | `make synth-dma` |
| wdw_fetch | 108,576 | 4 | 22,236 | +685 ps | `make synth-fetch` |
| wdw_csr | 98,249 | 2 | 12,829 | +1,441 ps | `make synth-csr` |
| wdw_fwd | 146,464 | 0 | 18,812 | +756 ps | `make synth-fwd` |
| wdw_keys | 36,469 | 6 | 24,879 | +1,119 ps | `make synth-keys` |
| wdw_seq | 138,299 | 8 | 18,924 | +831 ps | `make synth-seq` |
| wdw_rev | 52,006 | 4 | 7,945 | +1,032 ps | `make synth-rev` |

Every port has a maximum delay of a quarter period and a minimum delay of 50 ps (inputs) or
-20 ps (outputs), referenced to a virtual clock whose 250 ps source latency stands for the
insertion delay of the flops on the other side. The reset input is not timed before placement,
because its net has no buffer tree until then.

The lane takes its position on a constant port (the prime offsets of the six channels it can
own, their presence per class, its segment and its place in the segment), so the 64 lanes are
one module and are mapped once. The offsets are therefore logic rather than folded constants,
which makes one lane 3,681 cells larger than a lane built for a single position (39,122 cells,
9,190 um2 in that form).

`make synth` maps the full design bottom-up and times it hierarchically. Each unit is
synthesized on its own and the top level is synthesized with the units as black boxes, so the
lane is mapped once for all 64 lanes. The lane is then timed alone, and OpenSTA writes the timing
of its ports as a liberty model (`write_timing_model`). The top level is timed with the model in
place of each lane and with the netlists of the other units, so every path into or out of a
lane is timed through the real logic behind its ports. The worst slack of the full design is
the lower of that top-level slack and the slack of the paths inside the lane.

| full design | value | measured by |
| --- | --- | --- |
| cells | 3,468,692 | `make synth` |
| RAM macros | 350 | `make synth` |
| cell area | 738,208 um2 | `make synth` |
| worst setup slack, top level with the lane models | +478 ps | `make synth` |
| worst setup slack inside the lane | +1,214 ps | `make synth` |
| worst setup slack of the full design | +478 ps | `make synth` |

Only the lane is modelled. The nine other units are timed from their netlists together with the
top-level glue (602 cells). The lane netlist is the current one, with the offsets of its six
channels on its constant port (42,803 cells). The DMA unit in this run is the one before its
read and write sides shared `wdw_dma_burst` (28,001 cells), 210 cells more than the current
unit. Cells, macros and area are the sums of the unit reports over every instance, plus the
glue. The clock is ideal, with 250 ps of estimated insertion delay at every flop, and the reset
input is not timed. The worst path starts and ends in wdw_fwd and passes through logic of
wdw_rev and wdw_seq on the way.

The layout (`make pnr`) runs the stock OpenROAD flow on the lane, the ring, the scheduler and the
DMA unit one at a time, from the config and SDC of synthesis, because the full design is far past
40,000 cells. The ring unit is `wdw_ring`, which holds all four segments. `make pnr-<unit>` places
and routes one unit, times it at both corners with the parasitics extracted from its routing,
reads the resulting report with `syn/report.py` and runs the gate-level check on the routed
netlist. `syn/report.py` prints cells, macros, area, utilization, the worst and total negative
setup and hold slack per corner, whether every net is routed and the number of DRC violations
left by the router. It fails when a report or a line of one is missing or not a number, when a
slack is negative, when a net is unrouted or when a DRC violation remains. `make pnr` ends by
reading the reports of all four units in the same way.

The DMA unit is the only unit laid out so far. Its layout routes every net with no DRC violation
left and meets setup at both corners and hold at the slow corner, but misses hold at the fast
corner on its output ports, so `make pnr-dma` fails at its report check. The DMA unit (27,791
cells and four fakeregfile_64x64 macros) is placed at 40 percent core utilization on a die of
111 by 111 um, with its 2,020 ports on M4 and M5 along the edges and the macros against the left
and right edges with their pins facing the core. After global routing no layer overflowed (M2
29.9 %, M3 26.2 %, M4 8.5 % used), and the placed cell density was even (0.55 to 0.59 in 5 um
bins, with one bin at 0.74 beside the pin edge of a read-buffer macro), so the config was left
as it was. Detailed routing took 35 minutes on five threads.

| DMA unit after routing (`make pnr-dma`, `syn/report.py`) | value |
| --- | --- |
| standard cells, with tap, tie, hold and buffer cells | 29,287 |
| RAM macros | 4 |
| cell area | 5,040.4 um2 |
| utilization | 42.3 % |
| worst setup slack, slow / fast corner | +1,135.5 ps / +1,348.5 ps |
| worst hold slack, slow / fast corner | +76.6 ps / -40.0 ps (misses) |
| total negative hold slack, fast corner | -21,528.3 ps |
| nets routed | all |
| DRC violations after detailed routing | 0 |

The worst fast-corner hold path runs from a flop of the write side (`o_axi_awuser[4]`) through a
hold buffer and the output buffer to its port, where it arrives at 230 ps against a required
270 ps. The port's minimum output delay is referenced to the virtual clock `io_clock`, whose
250 ps source latency stands for the insertion delay of the capturing flops, while the unit's
own clock tree reaches its flops in about 147 ps at the fast corner. The constraint therefore
assumes a slow capturing clock beside a fast launching one, and the fix, a per-corner latency of
the virtual clock or more hold buffering on the outputs, needs a second layout that has not been
run. The layout was made from the DMA RTL before its read side left the burst module's grant
index open, a change that removes only an unread wire.

`make gate-dma` passes on the routed netlist (`6_final.v`), run by hand after the report check
stopped `make pnr-dma`: no ready output is asserted after the first clock of reset, and every
control output is known in each of the 64 cycles after it. The lane and the ring have not been
laid out, and the scheduler (75,056 cells) is not yet below the 60,000 cells that one layout
run can route.

`make gate-<unit>` runs the synthesized netlist of a unit, or the netlist named by
`GATE_NETLIST`, in Icarus with the ASAP7 cell models, from X through 16 reset cycles with every
input idle. The testbench is `dv/unit/<unit>/gate/tb_gate.v`, with models of the unit's RAM
macros beside it. Only the DMA unit has one, so `make pnr-lane` and `make pnr-ring` fail at that
step. `make gate-dma` passes on the synthesized netlist: no ready output is asserted after the
first clock of reset, and every valid, ready, busy and error output is known in each of the 64
cycles after reset. WLAST is left out of that set, because it is the head of the W queue and is
X while the queue is empty, which AXI allows while WVALID is low.

## Acceptance

`make acceptance` runs the customer's acceptance, one run per key, outside CI. Its last runs used
the RTL of commit 3d5a359. The sequencer, scheduler and MM-engine changes made since then shorten
every sign by 1 to 2 percent, so the cycle counts below are of that RTL, and the acceptance has not
been run on the RTL of this tree. The P-256, P-384 and first eight RSA-2048 keys ran in one
`make acceptance`. The other RSA keys ran afterwards with the same binary, three at a time, and
RSA-4096 was stopped after 14 keys for machine time. Every key that ran passed, and every key of
a kind took the same number of cycles from issue to completion.

| kind | keys passed | cycles per key | commit |
| --- | --- | --- | --- |
| RSA-2048 CRT sign | 24 of 24 passed | 249,649 | 3d5a359 |
| RSA-3072 CRT sign | 24 of 24 passed | 557,767 | 3d5a359 |
| RSA-4096 CRT sign | 14 of 24 run, 14 passed (keys 00 to 13) | 1,614,087 | 3d5a359 |
| P-256 ECDSA sign | 24 of 24 passed | 373,446 | 3d5a359 |
| P-384 ECDSA sign | 24 of 24 passed | 664,090 | 3d5a359 |

## Known issues

The known-issues list is `dv/tests/known_issues.txt`: one line per failing test, missed target or
feature not yet built, each with its reason.
