Wadowice-PKE measured results
=============================

Every figure in this document was measured on the design in this repository
by the make target and test that its table names. Cycles are cycles of
``i_clk`` unless a table states another unit. A target is the requirement's
figure and is never derived from a result, and a row without a target records
a figure that no requirement states. The commit column names the commit
whose design was measured. For a figure taken over from an earlier record it
names the commit that recorded the figure, and where the figure was measured
on an earlier design than that, its row says so.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 22 30 16 10 14 8

   * - Target
     - Result
     - Requirement
     - Verdict
     - Measured by
     - Commit
   * - RSA-2048 CRT sign, doorbell to completion record
     - 246,921 cycles, with SEG_BUSY counting 246,670 cycles on all four segments, so the two halves run together
     - at most 300,000, halves concurrent on 32-lane halves
     - met
     - ``make test``, ``top_rsa2048_sign_cycles``
     - ba2a0d3
   * - P-256 ECDSA sign on one segment, doorbell to completion record
     - 370,534 cycles
     - at most 450,000
     - met
     - ``make test``, ``top_p256_sign_cycles``
     - ba2a0d3
   * - four P-256 ECDSA signs from four queues at once, slowdown of the slowest against one sign alone
     - 0.62 % (372,820 cycles against 370,534 alone)
     - at most 5 %
     - met
     - ``make test``, ``top_p256_sign_x4``
     - ba2a0d3
   * - share of lane-cycles of four queues with weights 1:1:2:4 over 2,000,000 cycles, top level, seed 1
     - worst error 11.3 % in ``top_fairness`` and 12.9 % in ``top_fairness_small``, both on queue 51, see `Fair share`_. On 9acfd41, before the scheduler's register-file change, they were 1.8 % and 10.1 %
     - within 5 % of the weight share
     - missed, a stated limit
     - ``make test``, ``top_fairness`` and ``top_fairness_small``
     - ba2a0d3
   * - the same share, ``top_fairness`` seeds 2 to 8
     - met on seeds 3, 5, 6 and 8, missed on seeds 2, 4 and 7 by up to 15.8 % (queue 50 on seed 7), see `Fair share`_
     - within 5 % of the weight share
     - missed, a stated limit
     - ``make test-long``, ``top_fairness``
     - ba2a0d3
   * - the same share with context spill (SPILL_HOLD 1, eight records), ``top_fairness_spill`` seeds 1 to 8
     - met on seed 1 (1.29 %, .ci/run on 5f1e27b) and seed 2 (4.17 %, 7ed7e92), missed on seed 3 by 6.26 % (7ed7e92). On 26ae174, before the restore priority of the DMA read arbitration, seeds 4 to 8 met it and seeds 1, 2 and 3 missed by up to 7.0 %, see `Spill tests of make test-long`_
     - within 5 % of the weight share
     - missed, a stated limit
     - ``make test`` (seed 1), ``make test-long``, ``top_fairness_spill``
     - 5f1e27b, 7ed7e92
   * - the same share with context spill in the scheduler testbench, seeds 1 to 8
     - met on seeds 1 to 4 and 8, missed on seeds 5, 6 and 7 by up to 7.0 % (queue 1 on seed 5), see `Fair share`_
     - within 5 % of the weight share
     - missed, a stated limit
     - ``make test``, ``dv/unit/sched_fairness``
     - 2523613
   * - wait of a preempted job from leaving its segments to running again
     - worst 2,369 cycles against a bound of 2,394, none of 181 returns over the bound, see `Bounded wait`_
     - SLICE + L_MM + 40
     - met
     - ``make test``, ``top_bounded_wait``
     - ba2a0d3
   * - worst setup slack of the full design at 320 MHz, ASAP7 slow corner, before placement
     - +478 ps before context spill, see `Synthesis`_
     - 0 ps or more
     - met before context spill, not run since
     - ``make synth``
     - bf8f80f
   * - layout of the 20 blocks of ``make pnr``, every net routed, no DRC violation, no negative slack at either corner
     - on this RTL, the GHASH multiplier, key, key expansion, controller, record table and GCM mode logic of the spill unit meet every check with the routed clock arrivals in the SDC. The key store, the reverse converter, the second AES half, the spill block assembly and the reduced register unit stopped in detailed routing, the ring in clock tree synthesis, and the reduced sequencer, fetch and forward converter blocks before it. The lane, the ring segment, the DMA unit (before its current read arbitration) and the first AES half met every check on earlier commits, see `Layout`_
     - as stated
     - missed: ``make pnr`` does not pass
     - ``make pnr``, ``make pnr-<block>``
     - 5cd1ef3 for the spill blocks, earlier commits in `Layout`_
   * - 24 OpenSSL keys per signing operation and size, verified and constant in cycles
     - 120 of 120 keys passed, each kind in a fixed number of cycles, see `Acceptance`_
     - 24 keys each
     - met
     - ``make acceptance``
     - ba2a0d3

Operation latency
-----------------

The latency of an operation runs from the doorbell (the TAIL write) to the
completion record, with a memory latency of 100 cycles, unless its row states
otherwise. No requirement states these figures.

.. list-table::
   :header-rows: 1
   :widths: 32 30 24 14

   * - Operation
     - Cycles
     - Measured by
     - Commit
   * - RSA-4096 CRT sign, memory latency 20
     - 1,614,087 for both keys run. Measured before the MM engine released an MM's hazards with its last write, which made every other sign in this document 1 to 2 % faster
     - ``make test-long``, ``rsa_constant_time_4096``
     - 4cde570
   * - P-384 ECDSA sign, memory latency 20
     - 658,778, the same for every key, digest and nonce run
     - ``make test-long``, ``ecdsa_constant_time_p384``
     - 9acfd41
   * - RSA_CRT key setup at 2048 and 3072 bits, the memory model's default timing
     - 552,233 and 1,114,539
     - ``make test-long``, ``key_setup_rsa_crt``
     - 9acfd41
   * - RSA_CRT key setup at 2048 bits, before the sign of the same test
     - 552,675
     - ``make test``, ``top_rsa2048_sign_cycles``
     - ba2a0d3
   * - RSA_CRT key setup at 4096 bits, the memory model's default timing
     - 3,058,158
     - ``make test-long``, ``rsa_sign_4096``
     - 3448d14
   * - P-256 ECDH, memory latency 20, the same for a random scalar and n - 1
     - 272,762
     - ``make test-long``, ``measure_ecdh``
     - 9acfd41
   * - P-384 ECDH, memory latency 20, the same for a random scalar and n - 1
     - 510,787
     - ``make test-long``, ``measure_ecdh``
     - 9acfd41
   * - 4096-bit operand, binary to residues (plan about 2,100)
     - 2,067
     - ``make test``, ``dv/unit/fwd``
     - ba2a0d3
   * - boot-table load, full build and build without C4096
     - 87,590 for 70,005 constant words and 79,009 for 36,078
     - ``make test``, ``dv/unit/fwd``
     - ba2a0d3
   * - reverse conversion and store at 256, 2048 and 4096 bits, every input ready
     - 136, 2,594 and 9,236
     - ``make test``, ``dv/unit/rev``
     - ba2a0d3
   * - M1 mod N in wdw_rev at 256, 2048 and 4096 bits
     - 1,595, 37,938 and 145,443
     - ``make test``, ``dv/unit/rev``
     - ba2a0d3

Montgomery multiplication
-------------------------

The latency runs from acceptance of an MM by the engine to its last result
write, and the interval is the spacing of independent MMs. Both are measured
by ``dv/unit/chan`` in ``make test``, on f3b22d9 and with the same figures on
9acfd41 and ba2a0d3. The plan columns are the estimates of the architecture
document, section Budgets, from which the RSA-2048 and P-256 sign targets
were planned. Both sign targets are met at the
measured figures, so the estimates are not targets of their own.

.. list-table::
   :header-rows: 1

   * - Class
     - Latency
     - Planned latency
     - Interval
     - Planned interval
   * - C256
     - 88
     - 90
     - 27
     - 24
   * - C384
     - 112
     - 100
     - 35
     - 32
   * - C1024
     - 178
     - 185
     - 168
     - 144
   * - C1536
     - 276
     - 250
     - 266
     - 208
   * - C2048
     - 306
     - 315
     - 296
     - 272
   * - C3072
     - 500
     - 445
     - 490
     - 400
   * - C4096
     - 828
     - 835
     - 818
     - 792

With F slots, a multi-slot class repeats every two basis extensions plus
2F + 32 cycles, because the gaps that an MM's own products leave in the
multiplier's use can take neither the next MM's extension nor its first
products. C1536, C3072 and C4096 also take more than F x h cycles per
extension, because a joined ring counts its return register. In C256 and
C384 the multiplier and the alpha sums of the ring allow no interval below 27
and 35 cycles.

Fair share
----------

Four queues with weights 1, 1, 2 and 4 keep a backlog of MODEXP jobs with
64-bit exponents, each job drawn at random between C256 and C2048, and each
share is the queue's lane-cycles over the lane-cycles of all four over
2,000,000 cycles. In the variant marked small, the first weight-1 queue sends
C256 jobs only. The expected shares are 0.125, 0.125, 0.25 and 0.5, and the
requirement allows 5 % of each.

The scheduler testbench (``dv/unit/sched_fairness``, ``make test``) runs
``wdw_sched`` with context spill (SPILL_HOLD 1, eight records) and a
sequencer model in which a C2048 job runs for 25,000 to 35,000 cycles and a
C256 job for 7,000 to 11,000. It counts the lane-cycles of each running
context. Seeds 4 and 5 are the small variant. With the spill-aware
reservation it gave these shares on e28cc5c, and the same on 833c5ff and
2523613, where its checks of each queue's charges and refills held on every
seed.

.. list-table:: Scheduler testbench with context spill (``make test``, ``dv/unit/sched_fairness``, e28cc5c)
   :header-rows: 1

   * - Seed
     - Queue 0 (1)
     - Queue 1 (1)
     - Queue 2 (2)
     - Queue 3 (4)
     - Verdict
   * - 1
     - 0.1302
     - 0.1300
     - 0.2404
     - 0.4995
     - met
   * - 2
     - 0.1304
     - 0.1240
     - 0.2402
     - 0.5054
     - met
   * - 3
     - 0.1258
     - 0.1221
     - 0.2483
     - 0.5038
     - met
   * - 4 (small)
     - 0.1270
     - 0.1284
     - 0.2466
     - 0.4979
     - met
   * - 5 (small)
     - 0.1252
     - 0.1338
     - 0.2423
     - 0.4986
     - missed
   * - 6
     - 0.1330
     - 0.1281
     - 0.2468
     - 0.4921
     - missed
   * - 7
     - 0.1322
     - 0.1245
     - 0.2409
     - 0.5023
     - missed
   * - 8
     - 0.1246
     - 0.1263
     - 0.2524
     - 0.4967
     - met

The same testbench with SCHED_DUMP set prints a ledger of the window for each
queue, which the table below gives for the seeds that miss. The lane-cycles
run are split by the queue's deficit and the reservation at the time, and the
rest of each row, at most 264,192 lane-cycles, ran overdrawn with no
reservation. The charges matched the lane-cycles each queue's jobs held their
segments to within 11,264, the charges pending at the ends of the window.
Every queue received each of the 218, 224 and 227 refills of the window, and
no credit was cleared. The shares therefore follow the deficits at the two
ends of the window. Between 62 and 73 % of the work of a weight-1 queue, and
30 to 35 % of that of the weight-4 queue, ran overdrawn beside a reserved set.
The 88 to 90 turnovers of a window took 9,429 to 10,976 cycles on average from
the spill decision to the first run of the new job, at most 28,918, and the
overdrawn jobs beside one ran 423,737 to 515,759 lane-cycles on average, at
most 1,037,312. The architecture document explains the term (section Fair-
share bound).

.. list-table:: Ledger of the fairness window with spill (``SCHED_DUMP=1``, ``dv/unit/sched_fairness``, bea094c)
   :header-rows: 1

   * - Seed
     - Queue (weight)
     - Lane-cycles run
     - With D > 0
     - Overdrawn in the reserved set
     - Overdrawn beside a transfer
     - Overdrawn beside otherwise
     - D at start
     - D at end
     - Lowest D
   * - 5
     - 0 (1)
     - 13,885,856
     - 3,040,416
     - 1,389,008
     - 6,322,032
     - 3,121,584
     - -246,336
     - -121,584
     - -953,888
   * - 5
     - 1 (1)
     - 14,844,192
     - 2,512,080
     - 2,238,880
     - 6,825,216
     - 3,255,456
     - -194,368
     - -1,231,008
     - -1,592,112
   * - 5
     - 2 (2)
     - 26,875,472
     - 9,500,512
     - 4,370,416
     - 8,751,184
     - 3,989,168
     - -587,200
     - 116,144
     - -1,212,928
   * - 5
     - 3 (4)
     - 55,302,400
     - 32,592,496
     - 5,724,624
     - 11,586,832
     - 5,281,648
     - 74,128
     - -539,216
     - -1,462,800
   * - 6
     - 0 (1)
     - 15,013,136
     - 2,302,160
     - 1,783,776
     - 7,298,608
     - 3,618,576
     - -44,672
     - -820,352
     - -1,872,736
   * - 6
     - 1 (1)
     - 14,461,008
     - 2,333,888
     - 3,145,712
     - 5,848,320
     - 3,124,544
     - 1,408
     - -239,648
     - -1,486,944
   * - 6
     - 2 (2)
     - 27,869,296
     - 10,080,496
     - 4,341,104
     - 8,977,456
     - 4,454,848
     - -881,440
     - -624,496
     - -1,792,944
   * - 6
     - 3 (4)
     - 55,566,944
     - 32,230,640
     - 4,047,248
     - 12,723,760
     - 6,543,312
     - -602,416
     - 201,424
     - -1,678,112
   * - 7
     - 0 (1)
     - 15,227,760
     - 3,018,400
     - 2,682,432
     - 6,116,336
     - 3,321,248
     - -182,080
     - -1,171,824
     - -1,237,360
   * - 7
     - 1 (1)
     - 14,335,760
     - 2,136,848
     - 2,213,472
     - 6,845,888
     - 3,129,136
     - -418,640
     - -293,952
     - -1,473,600
   * - 7
     - 2 (2)
     - 27,740,480
     - 9,258,784
     - 2,389,664
     - 10,116,288
     - 5,880,672
     - -929,920
     - 86,256
     - -1,639,424
   * - 7
     - 3 (4)
     - 57,843,808
     - 33,371,888
     - 4,856,624
     - 12,767,296
     - 6,824,512
     - 219,488
     - -663,760
     - -1,610,960

Reserving, among the sets without a resident on credit, the one whose most
overdrawn resident queue has the lowest D, so that the job beside the
turnover is the less overdrawn, was tried on the RTL of 833c5ff in this
testbench and not kept. Seeds 2, 5, 6 and 7 then met the figure, seed 1
missed with 0.1397, 0.1292, 0.2442 and 0.4869 and seed 3 with 0.1323,
0.1149, 0.2519 and 0.5009, and seeds 4 and 8 were not run. Comparing the
deficits scaled down by the largest power of two not above each queue's
weight gave the same shares on seeds 3 and 5 and missed on seed 1 with
0.1276, 0.1356, 0.2456 and 0.4913.

Without spill (``SCHED_SPILL=0 dv/unit/sched_fairness/run.sh``) the
testbench gave these shares on ba2a0d3, the same as on 9acfd41, and on
a85339d for the seeds recorded there.

.. list-table:: Scheduler testbench without spill (``SCHED_SPILL=0``, ba2a0d3)
   :header-rows: 1

   * - Seed
     - Queue 0 (1)
     - Queue 1 (1)
     - Queue 2 (2)
     - Queue 3 (4)
     - Verdict
   * - 1
     - 0.1253
     - 0.1276
     - 0.2411
     - 0.5061
     - met
   * - 2
     - 0.1265
     - 0.1259
     - 0.2363
     - 0.5113
     - missed
   * - 3
     - 0.1271
     - 0.1321
     - 0.2504
     - 0.4904
     - missed
   * - 4 (small)
     - 0.1242
     - 0.1235
     - 0.2464
     - 0.5059
     - met
   * - 5 (small)
     - 0.1244
     - 0.1194
     - 0.2492
     - 0.5070
     - met
   * - 6
     - 0.1256
     - 0.1214
     - 0.2519
     - 0.5010
     - met
   * - 7
     - 0.1211
     - 0.1237
     - 0.2533
     - 0.5019
     - met
   * - 8
     - 0.1328
     - 0.1182
     - 0.2547
     - 0.4943
     - missed

On 10b2432 without spill, seed 2 alone missed (0.1295, 0.1280, 0.2370 and
0.5055, queue 2 5.2 % short) and the other seeds met the figure. Two changes
of the scheduler were tried in this testbench without spill and not kept
(recorded with c88f6dc): a refill whenever every resident job was overdrawn
and no head with credit fitted a free set (seeds 1, 2, 3 and 5 missed, with a
weight-4 share of 0.33 to 0.45), and a reservation that preferred the banks
of narrower jobs (seeds 2, 4 and 5 missed, worst 7.2 %).

At the top level, ``top_fairness`` and ``top_fairness_small`` run the same mix
through descriptors, DMA and the engine, and read each share from the
Q_LANE_CYCLES registers. Seed 1 runs in ``make test`` and seeds 2 to 8 of
``top_fairness`` in ``make test-long``.

.. list-table::
   :header-rows: 1

   * - Test and seed
     - Queue 50 (1)
     - Queue 51 (1)
     - Queue 52 (2)
     - Queue 53 (4)
     - Verdict
     - Measured by
     - Commit
   * - ``top_fairness`` 1
     - 0.1290
     - 0.1109
     - 0.2412
     - 0.5190
     - missed
     - ``make test``
     - ba2a0d3
   * - ``top_fairness_small`` 1
     - 0.1243
     - 0.1089
     - 0.2513
     - 0.5155
     - missed
     - ``make test``
     - ba2a0d3
   * - ``top_fairness`` 2
     - 0.1383
     - 0.1065
     - 0.2508
     - 0.5044
     - missed
     - ``make test-long``
     - ba2a0d3
   * - ``top_fairness`` 3
     - 0.1311
     - 0.1256
     - 0.2496
     - 0.4937
     - met
     - ``make test-long``
     - ba2a0d3
   * - ``top_fairness`` 4
     - 0.1211
     - 0.1342
     - 0.2484
     - 0.4963
     - missed
     - ``make test-long``
     - ba2a0d3
   * - ``top_fairness`` 5
     - 0.1225
     - 0.1265
     - 0.2506
     - 0.5004
     - met
     - ``make test-long``
     - ba2a0d3
   * - ``top_fairness`` 6
     - 0.1229
     - 0.1254
     - 0.2494
     - 0.5023
     - met
     - ``make test-long``
     - ba2a0d3
   * - ``top_fairness`` 7
     - 0.1053
     - 0.1376
     - 0.2634
     - 0.4938
     - missed
     - ``make test-long``
     - ba2a0d3
   * - ``top_fairness`` 8
     - 0.1289
     - 0.1249
     - 0.2385
     - 0.5076
     - met
     - ``make test-long``
     - ba2a0d3

The misses are a limit of two resident jobs per segment, which the
architecture document explains in section Fair-share bound. On ba2a0d3 seed 1
of ``top_fairness`` misses by 11.3 % (queue 51) and ``top_fairness_small`` by
12.9 % (queue 51, the C2048 work of a weight-1 queue), with the shares that
both gave on 0a3ed3f, whose RTL is the same. On 9acfd41 and 5f6aa40, before
the scheduler moved its descriptor fields into register files, seed 1 of
``top_fairness`` met the figure (0.1273, 0.1253, 0.2495 and 0.4980, worst
error 1.8 %) and ``top_fairness_small`` missed it by 10.1 % (0.1234, 0.1376,
0.2571 and 0.4818). Seeds 2 to 8 ran in the whole ``make test-long`` of
ba2a0d3: seeds 3, 5, 6 and 8 met the figure and seeds 2, 4 and 7 missed it,
by 14.8 %, 7.4 % and 15.8 %. On 5f6aa40, run one by one with the binary of
``make test``, only seed 3 of them met it, by up to 10.9 % on the others.
On the design of e3f4534, before the drain, admission and fetch changes of
5f6aa40, every seed of ``top_fairness`` but seed 5 missed, by up to 13.6 %,
and ``top_fairness_small`` seed 1 met the figure on 3448d14. The table below
gives the shares of these runs and those of seed 1 on 10b2432, whose
scheduler writes its register files from flops. The runs on 10b2432 started
from the boot snapshot of ``dv/run_tests.sh``, and those on 5f6aa40 were
made one by one with its ``make test`` binary.

.. list-table:: Top-level shares on earlier designs
   :header-rows: 1

   * - Test and seed
     - Queue 50 (1)
     - Queue 51 (1)
     - Queue 52 (2)
     - Queue 53 (4)
     - Verdict
     - Commit
   * - ``top_fairness`` 1
     - 0.1295
     - 0.1095
     - 0.2371
     - 0.5239
     - missed
     - 10b2432
   * - ``top_fairness_small`` 1
     - 0.1278
     - 0.1132
     - 0.2423
     - 0.5167
     - missed
     - 10b2432
   * - ``top_fairness_small`` 1
     - 0.1234
     - 0.1376
     - 0.2571
     - 0.4818
     - missed
     - 9acfd41
   * - ``top_fairness`` 1
     - 0.1273
     - 0.1253
     - 0.2495
     - 0.4980
     - met
     - 5f6aa40
   * - ``top_fairness`` 2
     - 0.1213
     - 0.1114
     - 0.2492
     - 0.5181
     - missed
     - 5f6aa40
   * - ``top_fairness`` 3
     - 0.1201
     - 0.1197
     - 0.2404
     - 0.5198
     - met
     - 5f6aa40
   * - ``top_fairness`` 4
     - 0.1345
     - 0.1236
     - 0.2421
     - 0.4998
     - missed
     - 5f6aa40
   * - ``top_fairness`` 5
     - 0.1206
     - 0.1335
     - 0.2471
     - 0.4989
     - missed
     - 5f6aa40
   * - ``top_fairness`` 6
     - 0.1238
     - 0.1145
     - 0.2544
     - 0.5073
     - missed
     - 5f6aa40
   * - ``top_fairness`` 7
     - 0.1257
     - 0.1169
     - 0.2444
     - 0.5130
     - missed
     - 5f6aa40
   * - ``top_fairness`` 8
     - 0.1379
     - 0.1196
     - 0.2438
     - 0.4987
     - missed
     - 5f6aa40
   * - ``top_fairness`` 1
     - 0.1286
     - 0.1119
     - 0.2409
     - 0.5187
     - missed
     - e3f4534
   * - ``top_fairness`` 2
     - 0.1103
     - 0.1341
     - 0.2441
     - 0.5115
     - missed
     - e3f4534
   * - ``top_fairness`` 3
     - 0.1110
     - 0.1223
     - 0.2449
     - 0.5218
     - missed
     - e3f4534
   * - ``top_fairness`` 4
     - 0.1148
     - 0.1308
     - 0.2408
     - 0.5136
     - missed
     - e3f4534
   * - ``top_fairness`` 5
     - 0.1206
     - 0.1242
     - 0.2539
     - 0.5013
     - met
     - e3f4534
   * - ``top_fairness`` 6
     - 0.1080
     - 0.1292
     - 0.2569
     - 0.5059
     - missed
     - e3f4534
   * - ``top_fairness`` 7
     - 0.1176
     - 0.1218
     - 0.2380
     - 0.5227
     - missed
     - e3f4534
   * - ``top_fairness`` 8
     - 0.1338
     - 0.1345
     - 0.2348
     - 0.4969
     - missed
     - e3f4534

The top level misses by more than the scheduler testbench for two reasons,
which a copy of the test that sampled the scheduler in every cycle showed on
the design of e3f4534. That copy is not in this tree, so the figures of this
paragraph cannot be reproduced from it. A C2048 job at the top level is
charged about 2.35 million lane-cycles (36,700 active cycles on seed 1),
against a mean of 1.92 million in the testbench, so one job is 15 % of a
weight-1 share instead of 12 %. The deficit of the weight-4 queue also rises
far above WEIGHT * QUANTUM, because it gathers refills while it holds its
QUOTA of 4 and so has no waiting head. The deficits therefore spread over
about twice the range that they take in the testbench. The jobs of a queue
count against QUOTA while they load their operands over DMA and while they
finish their reverse conversion, result writes and completion record, which
take far longer at the top level than in the testbench.

Bounded wait
------------

``top_bounded_wait`` (``make test``, seed 1, full build, SLICE 2,048) follows
every preempted job on the observation outputs from the cycle it leaves its
segments to the cycle it runs again, and compares the wait with
SLICE + L_MM + 40, where L_MM is that of the largest class run on its segments
in between. On ba2a0d3 the worst return took 2,369 cycles (queue 57) against a
bound of 2,394, none of 181 returns was over its bound, and the SWAPS counter
counted the same 181 preemptions. On 5f6aa40 and 9acfd41 the worst return was
the same, of 182. On e3f4534 the worst return took 2,396 cycles against 2,266,
because a drain waited for a whole MO_CHINV of a displaced job. The sequencer
now issues CHINV in eight steps that are each shorter than an MM. The
assertion ``a_bounded_wait`` checks every eligible or claimed slot against the
same bound in every top-level test. No test of ``make test`` stopped on it in
``.ci/run`` of 223c60e.

Acceptance
----------

``make acceptance`` runs 24 OpenSSL keys for each of RSA CRT sign at 2048,
3072 and 4096 bits and ECDSA sign on P-256 and P-384, one run per key,
outside CI. It ran whole on ba2a0d3, whose RTL is that of the release, four
keys at a time, in 2 hours 3 minutes. Every key passed, and every key of a
kind took the same number of cycles from issue to completion.

.. list-table::
   :header-rows: 1

   * - Operation
     - Keys
     - Cycles per key
     - CPU seconds per key
     - Commit
   * - RSA-2048 CRT sign
     - 24 of 24 passed
     - 246,727
     - 131
     - ba2a0d3
   * - RSA-3072 CRT sign
     - 24 of 24 passed
     - 553,207
     - 253
     - ba2a0d3
   * - RSA-4096 CRT sign
     - 24 of 24 passed
     - 1,601,997
     - 640
     - ba2a0d3
   * - P-256 ECDSA sign
     - 24 of 24 passed
     - 370,214
     - 67
     - ba2a0d3
   * - P-384 ECDSA sign
     - 24 of 24 passed
     - 658,779
     - 107
     - ba2a0d3

CI time and simulation speed
----------------------------

``.ci/run`` of commit 26ae174 (the RTL of 223c60e) ran on a clean clone
with an empty HOME and an empty environment apart from PATH, FLOW_HOME and
CI=true, pinned to two cores (``taskset -c 0,1``), while layouts ran on other
cores. It passed in 110.5 minutes (6,627 seconds). Lint, elab and the
proofs ended 19 minutes after the start beside the test builds (``formal/wait`` at depth
40 and ``formal/bmc`` at depth 30 PASS, ``formal/banks``, ``formal/segments``
and ``formal/admit`` UNKNOWN as listed). Both top-level builds were ready
after 21 minutes, the profile-guided full build last. ``make test`` ended
86 minutes after the start with 143 passed, 0 failed and 7 known (seeds 5, 6 and 7
of ``unit/sched_fairness``, ``top_fairness``, ``top_fairness_small``,
``top_fairness_spill`` and ``top_spill_records``). The 120 runs of the full
build took 5,989 CPU seconds for 60.7 million simulated cycles (10,140 cycles
per CPU second), the 10 runs of the reduced build 193 and the 13 unit
testbenches 1,659. ``make mutants`` then took 24 minutes and gave
53 passed and 0 failed: 49 killed, and the 4 proved equivalent,
whose lines it checks without a run. The run misses the requirement's aim
of half an hour (``target:ci_time``).

An earlier ``.ci/run`` of 223c60e, the same RTL, ran ``make test`` with the
same verdicts in 115 minutes while six other cores were loaded, and its
``make mutants`` was cut off. ``.ci/run`` of ccd17b9, with the spill record,
error, tamper and expiry tests in ``make test-long``, passed in 67.7 minutes
(4,063 seconds), with ``make test`` at 125 passed, 0 failed and 3 known and
``make mutants`` at 53 passed.

Before that, ``.ci/run`` of commit f914c03 ran on a clean clone with an empty HOME, an
empty environment apart from PATH, FLOW_HOME and CI=true, pinned to two cores
(``taskset -c 0,1``) while the other cores ran the scheduler's layout and
``top_isolation`` seeds. It passed in 60.7 minutes (3,641 seconds), with the
four proofs PASS, ``make test`` at 118 passed, 0 failed and 3 known
(``unit/sched_fairness``, ``top_fairness`` and ``top_fairness_small``) and
``make mutants`` at 49 passed, 0 failed. The commits after it change
documents, the known-issues text, the SDC and the gate-level macro models,
none of which ``make ci`` reads but the known-issues list, whose named tests
are the same. It misses the aim of half an hour.

Before that, ``.ci/run`` of commit 0a3ed3f ran on a clean clone with an empty HOME, an
empty environment apart from PATH and CI=true, pinned to two cores
(``taskset -c 0,1``) while the other six cores ran two layouts, a coverage
run and test reruns. It passed in 62.8 minutes (3,766 seconds): about 48.8
for lint, elab, the four proofs and ``make test`` (104 passed, 0 failed,
4 known; formal banks, wait, segments and admit PASS), and about 14 for
``make mutants`` (45 passed, 0 failed). The 97 top-level runs took 2,996 CPU
seconds. It misses the requirement's aim of half an hour.

Before that, ``.ci/run`` of commit fa3feb6 ran on a clean clone with an empty HOME, an
empty environment apart from PATH and CI=true, pinned to two cores
(``taskset -c 0,1``) while the other six cores ran other builds. It took 49.5
minutes: 32.8 for lint, elab, the four proofs and ``make test`` (94 passed,
0 failed, 2 known, with lint, elab and the proofs done after 6.5 minutes beside
the test builds), and 16.7 for ``make mutants`` (44 passed and 1 failed,
mutant 35, which dv/mutants.tsv now waives with its reason). The 86 top-level
runs took 1,953 CPU seconds. ``.ci/run`` calls ``make ci``, and the run misses
the requirement's aim of half an hour.

Earlier, ``.ci/run`` was run on a clean clone of commit fc7f23b, pinned to two cores
(``taskset -c 0,1``) with an empty HOME while a layout ran on the other six
cores, and timed with the shell's ``time``. The figures were recorded in
e3f4534.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Figure
   * - lint, elab and ``make test``
     - 69.5 minutes, 135 user CPU minutes
   * - both top-level builds ready
     - after 20 minutes
   * - unit testbenches
     - 2,348 CPU seconds
   * - 77 top-level runs
     - 3,707 CPU seconds for 38.9 million cycles
   * - ``make mutants``, run alone in the same clone
     - 32.6 minutes, 61 CPU minutes for 44 mutants
   * - total
     - 102.1 minutes, against the requirement's aim of half an hour
   * - top-level simulation speed, full build with the profile-guided compile, after the restored boot
     - 8,740 cycles per CPU second

One test, ``stats_mixed``, failed on the bounded-wait assertion and is now
listed as known, so that run stopped before ``make mutants``, which was then
run alone. The speed is taken from the ``cycles`` line of every full-build
run's log and its ``.time`` file.

Synthesis
---------

``make synth-<unit>`` synthesizes one unit in the OpenROAD flow with the ASAP7
PDK and times it at the slow corner before placement, at 320 MHz
(3.125 ns).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - RAM macros
     - Area (um2)
     - Worst setup slack
     - Measured by
     - Commit
   * - wdw_lane (one lane)
     - 42,803
     - 5
     - 9,568
     - +667 ps
     - ``make synth-lane``
     - 37b5293
   * - wdw_ring (four segments)
     - 21,570
     - 0
     - 2,813
     - +1,241 ps
     - ``make synth-ring``
     - f3b22d9
   * - wdw_sched
     - 63,377
     - 17
     - not recorded
     - +99.6 ps
     - ``make synth-sched``
     - 9236319
   * - wdw_dma
     - 27,791
     - 4
     - 4,789
     - +1,252 ps
     - ``make synth-dma``
     - d4fe610
   * - wdw_fetch
     - 108,576
     - 4
     - 22,236
     - +685 ps
     - ``make synth-fetch``
     - 7cf0eb9
   * - wdw_csr
     - 98,249
     - 2
     - 12,829
     - +1,441 ps
     - ``make synth-csr``
     - 7cf0eb9
   * - wdw_fwd
     - 146,464
     - 0
     - 18,812
     - +756 ps
     - ``make synth-fwd``
     - 7cf0eb9
   * - wdw_keys
     - 36,469
     - 6
     - 24,879
     - +1,119 ps
     - ``make synth-keys``
     - 7cf0eb9
   * - wdw_seq
     - 138,299
     - 8
     - 18,924
     - +831 ps
     - ``make synth-seq``
     - 9f37ef4
   * - wdw_rev
     - 52,006
     - 4
     - 7,945
     - +1,032 ps
     - ``make synth-rev``
     - 7cf0eb9
   * - wdw_spill
     - 134,889
     - not recorded
     - not recorded
     - +1,250 ps
     - ``make synth-spill``
     - 500f632
   * - wdw_spill_aes (AES pipeline)
     - 68,509
     - not recorded
     - not recorded
     - +1,327 ps
     - ``make synth-spill_aes``
     - f979e1c
   * - wdw_spill_aes_rounds (rounds 1 to 7)
     - 31,461
     - not recorded
     - not recorded
     - +1,315 ps
     - ``make synth-spill_aes_rounds``
     - f979e1c
   * - wdw_spill_ghash
     - 40,145
     - not recorded
     - not recorded
     - +2,172 ps
     - ``make synth-spill_ghash``
     - f979e1c

The scheduler gave 55,574 cells, 16 RAM macros and +963.6 ps before context
spill (10b2432). The wdw_dma row is of the unit before its spill write and
restore clients. With them it synthesizes to 33,964 cells (``make synth-dma``
on 79a2d7a), and the macros, area and slack of that run are not recorded.
The spill blocks are mapped for area.

Every port has a maximum delay of a quarter period and a minimum delay of
50 ps (inputs) or -50 ps (outputs), referenced to a virtual clock whose 250 ps
source latency stands for the insertion delay of the flops on the other side.
The reset input is not timed before placement, because its net has no buffer
tree until then.

The lane takes its position on a constant port (the prime offsets of the six
channels it can own, their presence per class, its segment and its place in
the segment), so the 64 lanes are one module and are mapped once. The offsets
are therefore logic rather than folded constants, which makes one lane 3,681
cells larger than a lane built for a single position (39,122 cells and
9,190 um2 in that form, f3b22d9).

``make synth`` maps the full design bottom-up and times it hierarchically.
Each unit is synthesized on its own, and the top level is synthesized with the
units as black boxes, so the lane is mapped once for all 64 lanes. The lane is
then timed alone, and OpenSTA writes the timing of its ports as a liberty
model (``write_timing_model``). The top level is timed with that model in
place of each lane and with the netlists of the other units, so every path
into or out of a lane is timed through the real logic behind its ports. The
worst slack of the full design is the lower of that top-level slack and the
slack of the paths inside the lane.

.. list-table:: Full design (``make synth``, bf8f80f)
   :header-rows: 1

   * - Quantity
     - Value
   * - cells
     - 3,468,692
   * - RAM macros
     - 350
   * - cell area
     - 738,208 um2
   * - worst setup slack, top level with the lane models
     - +478 ps
   * - worst setup slack inside the lane
     - +1,214 ps
   * - worst setup slack of the full design
     - +478 ps

The run predates context spill, and ``make synth`` has not been run since
wdw_spill joined the full design (fba58f2). Only the lane is modelled. The
nine other units of bf8f80f are timed from their netlists together with the
top-level glue (602 cells). The lane netlist has the offsets of its six
channels on its constant port (42,803 cells). The DMA unit in this run is
the one before its read and write sides shared ``wdw_dma_burst`` (28,001
cells against 27,791 on d4fe610). Cells, macros and area are the sums of the
unit reports over every instance, plus the glue. The clock is ideal, with
250 ps of estimated insertion delay at every flop, and the reset input is
not timed. The worst path starts and ends in wdw_fwd and passes through
logic of wdw_rev and wdw_seq on the way.

Layout
------

``make pnr`` runs the stock OpenROAD flow on 20 blocks one at a time, from
the config and SDC of synthesis, because the full design is far past 40,000
cells. The lane, the ring, a ring segment, the scheduler, the DMA unit, the
key store and the reverse converter are laid out whole. Four units are laid
out at a reduced size that their parameters set (``WDW_PART_<block>`` in
``syn/config.mk``): the sequencer unit with one of its four segment cores
(``seq_reduced``, ``SEGS=1``, 46,714 cells), the descriptor fetch unit with 8
of its 64 queues (``fetch_reduced``, ``QUEUES=8``, 26,283 cells), the forward
converter with one conversion unit of 15 rows (``fwd_reduced``, ``UNITS=1``
and ``CHANNELS=15``, 28,158 cells) and the register unit with 12 of its 64
queues (``csr_reduced``, ``QUEUES=12``, 25,462 cells). Every queue, core and
unit that is left out has the same logic as one that is built. The context
spill unit is laid out in parts: the two seven-round halves of its AES
pipeline (``spill_aes_rounds`` and ``spill_aes_back``), its GHASH multiplier,
key expansion, key, record table, controller, block assembly and GCM mode
logic. wdw_spill, wdw_spill_gcm and wdw_spill_aes hold only instances.

The whole ring has 10,605 ports, so its core is sized at 3 % utilization to
give its die edge room for the pins, and a ring segment is also laid out on
its own at 12 %. ``make pnr-<block>`` places and routes one block, times it
at both corners with the parasitics extracted from its routing, reads the
resulting report with ``syn/report.py`` and runs the gate-level check on the
routed netlist. ``syn/report.py`` prints cells, macros, area, utilization, the
worst and total negative setup and hold slack per corner, whether every net is
routed and the number of DRC violations left by the router. It fails when a
report or a line of one is missing or not a number, when a slack is negative,
when a net is unrouted or when a DRC violation remains. ``make pnr`` ends by
reading the reports of all 20 blocks in the same way.

The port delays are referenced to the virtual clock ``io_clock``, whose
source latency stands for the insertion delay of the capturing flops in the
neighbouring units. ``syn/io_latency.tcl`` gives it, per block and corner,
the mean clock arrival at the block's own flops and macros in its routed
layout. A block with no finished layout carries the mean arrival after clock
tree synthesis where that step has run, and 250 ps otherwise. With 250 ps, the
hold repair of clock tree synthesis stopped at its buffer limit (RSZ-0060) in
the spill controller, the record table and the GCM mode logic, whose trees
are far shorter than that, so that every output path needed repair. The ring
stopped there with 250 ps and with 200 and 110 ps, with 3,176 endpoints in
violation, and its tree has not been measured. Every input has a minimum
delay of 50 ps and every output one of -50 ps, both set from ``port_hold``
in ``syn/constraint.sdc``, so an output holds its data for as long as the
inputs of the next unit assume.

Every flow step times the slow and the fast corner in two modes of their own
(``syn/corners.tcl``, which the flow loads as its layer parasitics file), so
that clock tree synthesis and the repair of setup and hold after it and after
global routing see each corner's own ``io_clock`` latency. ``syn/sta.tcl``
reads ``syn/constraint.sdc`` into the same two modes, times the routed layout
with the extracted parasitics and writes the minimum, mean and maximum clock
arrival of each corner into the report, from which the figures are taken. The
flow's metrics report (``report_metrics``) is skipped, because it stops on the
first command that needs a ``-scene`` argument once there are two modes.

Blocks laid out on this tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the blocks whose layouts were made on the RTL of this tree.
Each was routed by a flow that carried, as ``io_clock`` latency, the mean
clock arrival of its own tree after clock tree synthesis, with placement
parasitics, except ``spill_keyexp``, which carried an estimate of 140 and
65 ps. The routed tree is faster than that estimate at the fast corner
(by 6 to 32 ps in these blocks), so an output launched by the block then
reaches its port earlier than the estimate lets it, and four of the blocks
missed fast-corner hold on output ports at the flow's own sign-off (second
column). The routed arrivals, which the model of ``syn/io_latency.tcl``
calls for, were entered in the SDC and the sign-off step was run again on
the same routed layout (remaining columns). With them every block in the
table meets every check, and the gate-level check passes on every routed
netlist. None has been laid out again from the start with the committed
figures. The GHASH multiplier's hold repair aims 15 ps above zero
(``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), which its first run on this
tree already used. The peak memory is that of detailed routing.

.. list-table:: Layouts of this tree (``make pnr-<block>``, ``syn/report.py``)
   :header-rows: 1

   * - Block
     - Hold, fast corner, at the flow's sign-off
     - Cells and utilization
     - Setup slack, slow and fast corner
     - Hold slack, slow and fast corner
     - Routed tree mean, slow and fast corner
     - Peak memory
   * - ``spill_ghash``
     - -0.8 ps
     - 36,748, 38.8 %
     - +1,639.8 and +2,059.2 ps
     - +91.5 and +31.1 ps
     - 160.2 and 88.7 ps
     - 12.0 GB
   * - ``spill_table``
     - -17.2 ps
     - 12,521, 41.4 %
     - +691.4 and +1,109.5 ps
     - +12.5 and +6.0 ps
     - 170.9 and 88.5 ps
     - 4.3 GB
   * - ``spill_gcm_mode``
     - -0.2 ps
     - 4,569, 46.4 %
     - +921.2 and +1,229.2 ps
     - +68.7 and +13.5 ps
     - 151.4 and 69.8 ps
     - 1.6 GB
   * - ``spill_ctrl``
     - -8.8 ps
     - 4,157, 22.4 %
     - +1,111.9 and +1,344.6 ps
     - +63.2 and +12.6 ps
     - 121.7 and 62.2 ps
     - 2.1 GB
   * - ``spill_keyexp``
     - +13.0 ps (with 140 and 65 ps estimated)
     - 3,510, 42.7 %
     - +1,156.0 and +1,784.4 ps
     - +75.9 and +15.3 ps
     - 130.4 and 62.7 ps
     - 1.5 GB
   * - ``spill_key``
     - +7.3 ps
     - 2,070, 44.7 %
     - +1,409.8 and +1,491.8 ps
     - +72.1 and +13.5 ps
     - 129.6 and 61.3 ps
     - 1.2 GB

Every net is routed and no DRC violation is left in any of them.

The blocks below have no finished layout on this tree. The known-issues list
(``target:pnr``) gives what stopped each run. Runs of the key store
(36,684 cells and six RAM macros after synthesis) and the reverse converter
(55,951 cells and eight RAM macros) were stopped in detailed routing, where
the key store had grown to 16.2 GB at 30 % of the first pass, because the
build machine's 24 GB could not hold them beside the other runs.
The detailed routing of the second AES half (``spill_aes_back``, 36,877
cells) was ended twice by the kernel's out-of-memory killer, the first time
at 60 % of the first pass with 998 violations, and a third run was stopped
for memory. The first pass of detailed routing of the spill
block assembly (``spill_block``, 31,195 cells) ended with 4,277 violations
after 44 minutes on one thread at 8.2 GB, and that of the register unit at
its reduced size (``csr_reduced``, 25,462 cells and 3,561 ports) with 7,588
after 32 minutes on two threads at 8.8 GB. Both runs were then stopped for
time.
The whole ring stopped in clock tree synthesis at the buffer limit of the
hold repair, with hold violations down to -396 ps on 3,176 endpoints,
because its clock tree on a 3 % core is far from the ``io_clock``
latency the flow carried. The runs of ``seq_reduced``, ``fwd_reduced`` and
``fetch_reduced`` were stopped for memory before clock tree synthesis. The
lane, the ring segment, the scheduler, the DMA unit and the first half of the
AES pipeline were not laid out again on this tree, whose changes leave their
RTL as it was on 2569a2c. The scheduler with context spill has no finished
layout, and the DMA unit has none since its read arbitration changed. The
scheduler's layout below predates context spill and was made with an output
minimum delay of -20 ps and with the slow corner's ``io_clock`` latency in
every flow step.


Two runs of ``make pnr-sched`` were made on the scheduler RTL of 833c5ff
(62,899 cells after synthesis). The first stopped in the power grid step
(PDN-0179), because the macro placer left a channel of 1.1 um between RAM
macros with a 2 um halo that no strap fits. The second, with the 4 um halo
that ``syn/config.mk`` now sets for the scheduler, placed the 17 macros and
the cells, built the clock tree and routed globally, and the repair after
global routing found no setup or hold violation. Detailed routing left
22,803 violations after its first pass, which took 34 minutes on four threads
and peaked at 20.7 GB, and the run was then stopped for time. The scheduler
RTL has changed since (63,377 cells and +99.6 ps in ``make synth-sched`` on
9236319).

The lane of this tree (its RTL is unchanged since 1e90c11) was laid out with
the current budgets by ``make pnr-lane`` on the tree of d48768e. The flow
steps ran with the latencies of the former layout (280.5 and 160.8 ps) and
gave +286.3 and +1,088.6 ps of setup and +73.8 and +34.5 ps of hold. The
routed tree reached the flops and macros at a mean of 312.5 ps (slow) and
179.9 ps (fast), which ``syn/io_latency.tcl`` now holds, and the sign-off
step run again with them on the same routed layout gives the figures below.
The gate-level check and the replay of ``modexp_basic`` (140,000 cycles) pass
on the routed netlist. The layout took about 95
minutes on two cores beside other work, of which detailed routing took 68
minutes and peaked at 14.3 GB.

.. list-table:: Lane with the current port budgets (``make pnr-lane`` on d48768e, ``syn/report.py``, lane RTL of 1e90c11)
   :header-rows: 1

   * - Quantity
     - Value
   * - standard cells, with tap, tie, hold and buffer cells, and RAM macros
     - 42,702 and 5
   * - cell area and utilization
     - 9,676.4 um2 and 40.5 %
   * - worst setup slack, slow and fast corner
     - +254.3 ps and +1,088.6 ps
   * - worst hold slack, slow and fast corner
     - +73.8 ps and +19.3 ps
   * - total negative setup and hold slack
     - 0
   * - clock arrival at flops and macros, slow corner (minimum, mean, maximum)
     - 189.1, 312.5 and 332.5 ps
   * - clock arrival at flops and macros, fast corner (minimum, mean, maximum)
     - 137.9, 179.9 and 211.9 ps
   * - nets routed
     - all
   * - DRC violations after detailed routing
     - 0
   * - gate-level check and replay of the routed netlist
     - passed

The earlier layouts of the lane follow.
The lane was laid out with 250 ps at both corners (``make pnr-lane``). Its
layout routes every net with no DRC violation left and meets setup at both
corners and hold at the slow corner, and missed hold at the fast corner by
41.9 ps (total -2,416.7 ps) on output ports, for the reason the DMA unit's
first layout had. The path ran from the flop of ``o_xfer_rsp[11]`` to its
port, with the clock at the flop at 156.9 ps, the data at the port at
228.1 ps and 270 ps required. Its measured tree arrivals, 280.5 ps (slow) and
160.8 ps (fast), were then entered in the SDC and the sign-off step was run
again on the same routed layout. With them the lane meets every check. A
second ``make pnr-lane`` on the lane RTL of 1e90c11 (the same lane RTL), now
with those arrivals in the committed SDC from the start, routes every net
with no DRC violation and meets every check at both corners, and the
gate-level check passes on its routed netlist (third column). The lane
(42,755 cells and five RAM macros) is placed on a core of aspect ratio 1.4,
because its 167 um constant ROM macro is taller than the side of a square
core at 40 % utilization. The first layout's detailed routing took about 75
minutes on five threads and peaked at 14.8 GB. The second took 2 hours 15
minutes on two threads of a machine shared with other runs and peaked at
14.7 GB.

.. list-table:: Lane after routing (``make pnr-lane``, ``syn/report.py``, lane RTL of e3f4534 and of 1e90c11)
   :header-rows: 1

   * - Quantity
     - With 250 ps at both corners
     - With the measured tree arrivals
     - Laid out again with the committed SDC
   * - standard cells, with tap, tie, hold and buffer cells
     - 42,755
     - 42,755
     - 42,780
   * - RAM macros
     - 5
     - 5
     - 5
   * - cell area
     - 9,648.6 um2
     - 9,648.6 um2
     - 9,653.0 um2
   * - utilization
     - 40.4 %
     - 40.4 %
     - 40.4 %
   * - worst setup slack, slow and fast corner
     - +345.6 ps and +1,190.7 ps
     - +315.1 ps and +1,190.7 ps
     - +338.7 ps and +1,213.7 ps
   * - worst hold slack, slow and fast corner
     - +87.1 ps and -41.9 ps (missed)
     - +87.1 ps and +24.1 ps
     - +90.7 ps and +4.8 ps
   * - total negative setup and hold slack
     - 0 setup, -2,416.7 ps hold at the fast corner
     - 0
     - 0
   * - clock arrival at flops and macros, slow corner (minimum, mean, maximum)
     - 187.0, 280.5 and 290.9 ps
     - the same layout
     - 186.7, 279.5 and 290.3 ps
   * - clock arrival at flops and macros, fast corner (minimum, mean, maximum)
     - 135.5, 160.8 and 203.7 ps
     - the same layout
     - 135.4, 160.1 and 209.4 ps
   * - nets routed
     - all
     - all
     - all
   * - DRC violations after detailed routing
     - 0
     - 0
     - 0
   * - gate-level check of the routed netlist
     - not run
     - not run
     - passed

The first layout of the DMA unit (e3f4534) routes every net with no DRC
violation left and meets setup at both corners and hold at the slow corner,
but missed hold at the fast corner on its output ports, with 250 ps at both
corners. The unit (27,791 cells and four fakeregfile_64x64 macros) is placed
at 40 % core utilization on a die of 111 by 111 um, with its 2,020 ports on
M4 and M5 along the edges and the macros against the left and right edges
with their pins facing the core. After global routing no layer overflowed
(M2 29.9 %, M3 26.2 %, M4 8.5 % used), and the placed cell density was even
(0.55 to 0.59 in 5 um bins, with one bin at 0.74 beside the pin edge of a
read-buffer macro). Detailed routing took 35 minutes on five threads.

.. list-table:: DMA unit after routing (``make pnr-dma``, ``syn/report.py``, e3f4534)
   :header-rows: 1

   * - Quantity
     - Value
   * - standard cells, with tap, tie, hold and buffer cells
     - 29,287
   * - RAM macros
     - 4
   * - cell area
     - 5,040.4 um2
   * - utilization
     - 42.3 %
   * - worst setup slack, slow and fast corner
     - +1,135.5 ps and +1,348.5 ps
   * - worst hold slack, slow and fast corner
     - +76.6 ps and -40.0 ps (missed)
   * - total negative hold slack, fast corner
     - -21,528.3 ps
   * - nets routed
     - all
   * - DRC violations after detailed routing
     - 0

Its worst fast-corner hold path ran from a flop of the write side
(``o_axi_awuser[4]``) through a hold buffer and the output buffer to its
port, where it arrived at 230 ps against a required 270 ps, while the unit's
own clock tree reached its flops in about 147 ps at that corner. The second
layout was made with 147 ps at the fast corner. Its flow steps, which time
the slow corner's figure, are those of the first layout, and it gives the
same cells, area and setup slack. At sign-off every output port meets hold
at both corners (the path above has +63.0 ps), and its routed tree reached
its flops at a mean of 262.2 ps (slow) and 146.7 ps (fast), with which the
sign-off step was run again. It gives the same result. The unit misses
fast-corner hold by 7.8 ps (total -122.9 ps) on the write-data pins of a
read-buffer register file: the data leaves a flop clocked at 145.0 ps and
reaches the macro at 214.0 ps, while the macro's clock pin, on its own
branch of the tree with a 93 ps wire, arrives at 171.8 ps and the macro
model asks 50 ps of hold. The flow repairs hold with the parasitics
estimated before detailed routing, and the routed wires moved this path by
the 7.8 ps. The next layout would repair hold with a margin
(``HOLD_SLACK_MARGIN``) that covers that difference. Detailed routing took
about two hours on two threads beside other runs.

.. list-table:: DMA unit, second layout (``make pnr-dma``, ``syn/report.py``, DMA RTL of 9acfd41)
   :header-rows: 1

   * - Quantity
     - Value
   * - standard cells and RAM macros
     - 29,287 and 4
   * - worst setup slack, slow and fast corner
     - +1,135.5 ps and +1,348.5 ps
   * - worst hold slack, slow and fast corner
     - +88.8 ps and -7.8 ps (missed)
   * - total negative hold slack, fast corner
     - -122.9 ps
   * - clock arrival at flops and macros, slow corner (minimum, mean, maximum)
     - 224.3, 262.2 and 272.4 ps
   * - clock arrival at flops and macros, fast corner (minimum, mean, maximum)
     - 142.5, 146.7 and 180.8 ps
   * - nets routed
     - all
   * - DRC violations after detailed routing
     - 0

The third layout (the same DMA RTL, make pnr-dma on commit 419f6b4) repaired
hold with a margin of 25 ps (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``),
which covers the shift that the routed wires gave the second layout's worst
path. It routes every net with no DRC violation left and meets setup and
hold at both corners, and the gate-level check passes on its routed netlist.
Its routed tree reached the flops and macros at a mean of 265.5 ps (slow)
and 149.6 ps (fast), which ``syn/io_latency.tcl`` holds. The sign-off step
run again with them gives the same figures. The layout took 77 minutes on
three cores beside other work.

.. list-table:: DMA unit, third layout (``make pnr-dma``, ``syn/report.py``, DMA RTL of 419f6b4)
   :header-rows: 1

   * - Quantity
     - Value
   * - standard cells, with tap, tie, hold and buffer cells, and RAM macros
     - 33,164 and 4
   * - cell area and utilization
     - 5,323.0 um2 and 44.6 %
   * - worst setup slack, slow and fast corner
     - +1,078.4 ps and +1,302.6 ps
   * - worst hold slack, slow and fast corner
     - +97.5 ps and +14.2 ps
   * - total negative setup and hold slack
     - 0
   * - clock arrival at flops and macros, slow corner (minimum, mean, maximum)
     - 218.8, 265.5 and 274.1 ps
   * - clock arrival at flops and macros, fast corner (minimum, mean, maximum)
     - 145.0, 149.6 and 170.6 ps
   * - nets routed
     - all
   * - DRC violations after detailed routing
     - 0

The DMA unit with its spill write and restore read clients (DMA RTL of
223c60e) was first laid out at 40 % utilization (``make pnr-dma`` on
eeb6cb8) and stopped in detailed routing with about 333 DRC violations left
after the third pass. Its core is now sized at 35 % (``syn/config.mk``), and
``make pnr-dma`` on the tree of d48768e routes every net with no DRC
violation left. The flow steps ran with the latencies of the former layout
(265.5 and 149.6 ps) and gave +79.0 and +21.9 ps of hold. The routed tree
reached the flops and macros at a mean of 280.1 ps (slow) and 158.6 ps
(fast), which ``syn/io_latency.tcl`` now holds, and the sign-off step run
again with them on the same routed layout gives the figures below. The
gate-level check and the replay of ``modexp_basic`` pass on the routed
netlist. The layout took about 80 minutes on three cores beside other work,
and detailed routing peaked at 13.7 GB.

.. list-table:: DMA unit with its spill clients (``make pnr-dma`` on d48768e, ``syn/report.py``, DMA RTL of 223c60e)
   :header-rows: 1

   * - Quantity
     - Value
   * - standard cells, with tap, tie, hold and buffer cells, and RAM macros
     - 41,209 and 6
   * - cell area and utilization
     - 6,987.8 um2 and 39.1 %
   * - worst setup slack, slow and fast corner
     - +678.8 ps and +1,107.9 ps
   * - worst hold slack, slow and fast corner
     - +64.4 ps and +12.9 ps
   * - total negative setup and hold slack
     - 0
   * - clock arrival at flops and macros, slow corner (minimum, mean, maximum)
     - 267.8, 280.1 and 294.1 ps
   * - clock arrival at flops and macros, fast corner (minimum, mean, maximum)
     - 150.9, 158.6 and 178.4 ps
   * - nets routed
     - all
   * - DRC violations after detailed routing
     - 0
   * - gate-level check and replay of the routed netlist
     - passed

One seven-round half of the spill AES pipeline (``wdw_spill_aes_rounds``,
RTL of 223c60e) was laid out by ``make pnr-spill_aes_rounds`` on the tree of
d48768e, with 250 ps of ``io_clock`` latency at both corners because the block
had no measured figure. It routes every net with no DRC violation left and
meets setup at both corners, and missed fast-corner hold by 37.0 ps (total
-2,661.4 ps) on output ports such as ``o_state[126]``, whose flops the
block's own tree reached at about 108 ps. Its routed tree reached the flops
at a mean of 193.3 ps (slow) and 108.1 ps (fast), which
``syn/io_latency.tcl`` now holds, and the sign-off step run again with them
on the same routed layout gives the figures below. The gate-level check of
the routed netlist passes, with the state after round 7 of Appendix C.3 of
FIPS 197 in cycle 7. The layout took about 35 minutes on three cores beside
other work, and detailed routing peaked at 9.5 GB.

.. list-table:: Spill AES half pipeline (``make pnr-spill_aes_rounds`` on d48768e, ``syn/report.py``, RTL of 223c60e)
   :header-rows: 1

   * - Quantity
     - Value
   * - standard cells, with tap, tie, hold and buffer cells
     - 32,755
   * - cell area and utilization
     - 4,340.7 um2 and 41.6 %
   * - worst setup slack, slow and fast corner
     - +1,200.7 ps and +1,809.7 ps
   * - worst hold slack, slow and fast corner
     - +100.2 ps and +47.8 ps
   * - total negative setup and hold slack
     - 0
   * - clock arrival at flops, slow corner (minimum, mean, maximum)
     - 185.3, 193.3 and 200.6 ps
   * - clock arrival at flops, fast corner (minimum, mean, maximum)
     - 102.8, 108.1 and 113.0 ps
   * - nets routed
     - all
   * - DRC violations after detailed routing
     - 0
   * - gate-level check of the routed netlist
     - passed

A ring segment has about 2,750 ports and is placed at 12 % core utilization,
so that its die edge holds its pins at the default pitch on M4 and M5. It was
laid out with the current port budgets and the two corner modes (``make
pnr-ring_seg`` on 6e804c1). The flow steps of that commit timed the outputs
without their 4 fF load, which the copy into the two modes dropped, so the
sign-off step was run again on the same routed layout with the scripts of
eeb6cb8. These read the source SDC into both modes and carry the segment's
measured clock arrivals. Clock tree synthesis and the repair after global
routing found no hold violation, so no hold buffer was placed. The whole run
took 44 minutes on three cores beside other work, of which detailed routing
took 33 minutes and peaked at 5.1 GB. The gate-level check passes on the
routed netlist.

.. list-table:: Ring segment after routing (``make pnr-ring_seg`` on 6e804c1, sign-off step of eeb6cb8)
   :header-rows: 1

   * - Quantity
     - Value
   * - standard cells, with tap, tie and buffer cells
     - 6,969
   * - cell area and utilization
     - 841.4 um2 and 14.7 %
   * - worst setup slack, slow and fast corner
     - +1,056.0 ps and +1,335.4 ps
   * - worst hold slack, slow and fast corner
     - +69.6 ps and +11.4 ps
   * - total negative setup and hold slack
     - 0
   * - clock arrival at flops, slow corner (minimum, mean, maximum)
     - 138.2, 148.0 and 158.3 ps
   * - clock arrival at flops, fast corner (minimum, mean, maximum)
     - 73.3, 81.0 and 88.8 ps
   * - nets routed
     - all
   * - DRC violations after detailed routing
     - 0
   * - gate-level check of the routed netlist
     - passed

The scheduler of commit 10b2432 reads head summaries and queue registers by
queue (1,404 ports), writes its register files only from flops inside the
unit and sizes its core at 40 % utilization. Its first layout (make
pnr-sched on the scheduler RTL of 1de2cb9, before context spill) routes
every net with no DRC violation left. With 250 ps of port clock latency it met
setup at both corners and hold at the slow corner, and missed fast-corner
hold by 19.2 ps (total -1,624.2 ps) on output ports, for the reason the lane
and the DMA unit did: the path from the flop of ``o_cpl[88]``, clocked at
185.7 ps, reached the port at 250.8 ps against 270 ps required. Its measured
tree arrivals, 335.9 ps (slow) and 193.1 ps (fast), were then entered in the
SDC and the sign-off step was run again on the same routed layout. With them
the scheduler meets every check, and the gate-level check passes on its
routed netlist. Clock tree synthesis placed 3,140 hold buffers and the
repair after global routing found no hold violation. The clock arrival at
the flops and macros spans 258.6 to 356.7 ps at the slow corner, against
about 450 ps at the flops and 715 ps at the macros in the layouts of the
former unit below, and the arrivals of macros and flops were not reported
apart. The layout took 87 minutes on four cores beside other work and peaked
at 19.3 GB in detailed routing.

.. list-table:: Scheduler after routing (``make pnr-sched``, ``syn/report.py``, scheduler RTL of 1de2cb9)
   :header-rows: 1

   * - Quantity
     - With 250 ps at both corners
     - With the measured tree arrivals
   * - standard cells, with tap, tie, hold and buffer cells, and RAM macros
     - 58,814 and 16
     - the same layout
   * - cell area and utilization
     - 10,969.2 um2 and 41.5 %
     - the same layout
   * - worst setup slack, slow and fast corner
     - +523.6 ps and +1,265.1 ps
     - +437.7 ps and +1,265.1 ps
   * - worst hold slack, slow and fast corner
     - +65.4 ps and -19.2 ps (missed)
     - +65.4 ps and +26.3 ps
   * - total negative setup and hold slack
     - 0 setup, -1,624.2 ps hold at the fast corner
     - 0
   * - clock arrival at flops and macros, slow corner (minimum, mean, maximum)
     - 258.6, 335.9 and 356.7 ps
     - the same layout
   * - clock arrival at flops and macros, fast corner (minimum, mean, maximum)
     - 156.7, 193.1 and 205.8 ps
     - the same layout
   * - nets routed
     - all
     - all
   * - DRC violations after detailed routing
     - 0
     - 0

The two layouts below are of the scheduler before commit 10b2432.

The scheduler (58,218 cells and 16 RAM macros after synthesis on the RTL of
ba2a0d3)
had 16,123 ports, so its core is sized for the pins at 7 % utilization, a
die of about 387 by 387 um. Neither of its two layouts was routed. Clock tree
synthesis builds one tree for the 32 clock pins of the RAM macros and one for
the 4,661 flops, and across this die the macro tree arrives at about 715 ps
at the slow corner against about 450 ps at the flops. After it, 2,422
endpoints miss hold, the worst by 375.8 ps on the write data of a
completion-record register file, which input port ``i_desc[275]`` drives
through its input buffer alone, against the 250 ps source latency of the
ports. The first layout (RTL of 8c5de7a) repaired hold after clock tree
synthesis with 12,825 buffers, and detailed placement then failed on two of
them (DPL-0036). The second (RTL of ba2a0d3) differed only in leaving the
repair to the step after global routing (``SKIP_CTS_REPAIR_TIMING=1``). Its
worst setup slack after clock tree synthesis was +243.6 ps at the slow corner
on placement parasitics, and global routing failed with congestion: 241
overflowing edges, 147 of them on M6, at a mean usage of 6.9 %. The
scheduler had no gate-level testbench then.

.. list-table:: Scheduler, second layout after clock tree synthesis (``make pnr-sched``, RTL of ba2a0d3)
   :header-rows: 1

   * - Quantity
     - Value
   * - cells after placement, with tap and buffer cells, and RAM macros
     - 62,647 and 16
   * - worst setup slack, slow corner, placement parasitics
     - +243.6 ps
   * - worst hold slack, slow corner, before repair
     - -375.8 ps, 2,422 endpoints
   * - clock arrival at the macros and at the flops, slow corner
     - about 715 ps and 450 ps
   * - global routing
     - failed, 241 overflowing edges (M6 147, M4 35, M5 21, M7 21, M2 11, M3 6)

Gate-level check
----------------

``make gate-<unit>`` runs the synthesized netlist of a unit, or the netlist
named by ``GATE_NETLIST``, in Icarus with the ASAP7 cell models, from X
through 16 reset cycles with every input idle. The testbench is
``dv/unit/<unit>/gate/tb_gate.v``, with models of the unit's RAM macros
beside it. The DMA unit, the lane, the ring, the ring segment, the scheduler
and the two spill cipher blocks have one, and each drives the reset checker
of ``dv/common/gate_reset_check.v``. It checks that no ready or valid output
is asserted after the first clock of reset and that every control output is
known in each of the 64 cycles after reset. For the DMA unit WLAST is
checked only while WVALID is high, because it is the head of the W queue and
is X while the queue is empty, which AXI allows while WVALID is low. The
testbenches of ``wdw_spill_aes_rounds`` and ``wdw_spill_ghash`` also load
the keys after eight idle cycles and compare one block with the state that
starts round 8 in Appendix C.3 of FIPS 197 (Advanced Encryption Standard)
and with the GHASH value of test case 2 of The Galois/Counter Mode of
Operation (GCM), and both synthesized netlists pass (RTL of 747d95d).

This reset check moves no data. The lane, the ring segment, the scheduler and
the DMA unit also replay ``modexp_basic`` into their netlists, with every
output compared in every cycle (verification document, Gate-level replay).
On the synthesized netlists of the RTL of 79a2d7a all four replays passed,
over 140,000 cycles for the lane, the scheduler and the DMA unit and over the
whole 166,711-cycle test for the ring segment. On the RTL of 223c60e the
replay passes on the synthesized scheduler (``make gate-sched`` on 26ae174
with the bench of a22b47d, 140,000 cycles) and on the routed DMA unit of its
layout above (140,000 cycles, 67,095 of them with a transfer), and on the
routed lane of d48768e (140,000 cycles). The routed ring segment and
scheduler netlists and the spill cipher blocks have not been replayed.

.. list-table:: Reset check
   :header-rows: 1

   * - Netlist
     - Result
     - Commit
   * - DMA unit, routed (``make pnr-dma``)
     - passed
     - DMA RTL of 223c60e (d48768e)
   * - lane, synthesized (``make gate-lane``) and routed (``make pnr-lane``)
     - passed
     - lane RTL of 1e90c11 (d48768e)
   * - ring, synthesized (``make gate-ring``)
     - passed
     - ring RTL of e3f4534
   * - ring segment, routed (``make pnr-ring_seg``)
     - passed
     - ring RTL of 73c1984
   * - scheduler, synthesized (``make gate-sched``)
     - passed
     - 26ae174
   * - spill AES half pipeline, routed (``make pnr-spill_aes_rounds``)
     - passed
     - RTL of 223c60e (d48768e)

Runs on ba2a0d3
---------------

The runs below were made on the RTL of commit ba2a0d3, the RTL of release 1.0
and of 0a3ed3f. The top-level tests ran with seed 1, two at a
time, with the full build that ``make test-long`` makes with the
profile-guided compile, run from a folder of its own with ``WDW_CASES`` naming
``dv/tests/cases``. The first six tests below, which measure the figures of
`Targets`_, booted the engine themselves. The others started from a boot
snapshot of the same binary where the state at ``World::start`` allowed it,
which ``reset_mid_traffic`` and ``completion_ring_full`` did not. A restored
run follows the cycles of a booted one, and ``top_p256_sign_cycles`` gave the
same cycles and end state both ways. Cycles are those of the whole run, the
boot included. No run stopped on an assertion. The unit testbenches ran with
their own scripts. ``make test-long`` ran whole on ba2a0d3 (49 runs passed,
none failed, ``top_fairness`` seeds 2, 4 and 7 known). ``make test`` was not
run whole on ba2a0d3 itself, but ``.ci/run`` ran it on 0a3ed3f, whose RTL is
the same. Not run here were the top-level tests of ``make test`` that are not listed, the
build without the 4096 class and X25519, or the unit testbenches of the DMA
unit, the scheduler's other cases, the sequencer, the lane, the ring and its
segment, the CSR block, the fetch unit and the key store.

.. list-table::
   :header-rows: 1

   * - Top-level test, seed 1
     - Make target
     - Verdict
     - Cycles
   * - ``top_bounded_wait``
     - ``make test``
     - passed
     - 781,767
   * - ``top_fairness``
     - ``make test``
     - failed, known (``top_fairness``)
     - 2,890,236
   * - ``top_fairness_small``
     - ``make test``
     - failed, known (``top_fairness_small``)
     - 2,809,038
   * - ``top_p256_sign_cycles``
     - ``make test``
     - passed
     - 506,573
   * - ``top_p256_sign_x4``
     - ``make test``
     - passed
     - 881,011
   * - ``top_rsa2048_sign_cycles``
     - ``make test``
     - passed
     - 935,445
   * - ``top_admission_large``
     - ``make test``
     - passed
     - 479,844
   * - ``top_abort_loading``
     - ``make test``
     - passed
     - 865,629
   * - ``top_range_reuse``
     - ``make test``
     - passed
     - 865,605
   * - ``ecdsa_p256``
     - ``make test``
     - passed
     - 507,935
   * - ``ecdsa_p384``
     - ``make test``
     - passed
     - 796,615
   * - ``modexp_keys``
     - ``make test``
     - passed
     - 627,990
   * - ``reset_mid_traffic``
     - ``make test``
     - passed
     - 42,949
   * - ``axuser_requester``
     - ``make test``
     - passed
     - 147,814
   * - ``top_refill_idle_bank``
     - ``make test``
     - passed
     - 478,186
   * - ``rsa_sign_preempted``
     - ``make test``
     - passed
     - 1,291,566
   * - ``top_expiry_chinv``
     - ``make test``
     - passed
     - 426,350
   * - ``top_preempt_last_mm_aimed``
     - ``make test``
     - passed
     - 607,156
   * - ``top_stuck_queue``
     - ``make test``
     - passed
     - 926,586
   * - ``completion_ring_full``
     - ``make test``
     - passed
     - 22,863
   * - ``quota_limits_outstanding``
     - ``make test``
     - passed
     - 208,384
   * - ``top_disable_admission``
     - ``make test``
     - passed
     - 917,504
   * - ``top_halt_admission``
     - ``make test``
     - passed
     - 709,070
   * - ``top_modexp_c3072``
     - ``make test``
     - passed
     - 870,572

.. list-table::
   :header-rows: 1

   * - Unit testbench
     - Make target
     - Verdict
   * - dv/unit/chan
     - ``make test``
     - passed
   * - dv/unit/fwd
     - ``make test``
     - passed, with and without C4096
   * - dv/unit/rev
     - ``make test``
     - passed
   * - dv/unit/sched_fairness
     - ``make test``
     - failed on seeds 2, 3 and 8, known (``unit/sched_fairness``)

Runs on 9acfd41
---------------

The runs below were made on the RTL of commit 9acfd41, before the scheduler's
register-file change, the split of the ring into segment modules and the
drain and admission fixes of ba2a0d3.
The top-level tests ran with seed 1 one by one from a full build made by
``dv/run_tests.sh`` without the profile-guided compile, each from the boot
snapshot where its list line allows it. Their cycles are those of the whole
run, the boot included. No run stopped on an assertion. The unit testbenches
ran with their own scripts and the proofs with ``make formal-<proof>``.
``make test`` and ``make test-long`` were not run whole, and the build
without the 4096 class and X25519 was not built at the top level.

.. list-table::
   :header-rows: 1

   * - Top-level test, seed 1
     - Make target
     - Verdict
     - Cycles
   * - ``top_bounded_wait``
     - ``make test``
     - passed
     - 783,832
   * - ``top_fairness``
     - ``make test``
     - passed
     - 2,882,257
   * - ``top_fairness_small``
     - ``make test``
     - failed, known (``top_fairness_small``)
     - 2,710,889
   * - ``top_p256_sign_cycles``
     - ``make test``
     - passed
     - 506,572
   * - ``top_p256_sign_x4``
     - ``make test``
     - passed
     - 881,009
   * - ``top_rsa2048_sign_cycles``
     - ``make test``
     - passed
     - 935,443
   * - ``top_admission_large``
     - ``make test``
     - passed
     - 490,097
   * - ``top_abort_loading``
     - ``make test``
     - passed
     - 864,736
   * - ``top_range_reuse``
     - ``make test``
     - passed
     - 864,736
   * - ``ecdsa_p256``
     - ``make test``
     - passed
     - 507,915
   * - ``ecdsa_p384``
     - ``make test``
     - passed
     - 796,698
   * - ``modexp_keys``
     - ``make test``
     - passed
     - 603,101
   * - ``reset_mid_traffic``
     - ``make test``
     - passed
     - 42,949
   * - ``axuser_requester``
     - ``make test``
     - passed
     - 148,714
   * - ``top_refill_idle_bank``
     - ``make test``
     - passed
     - 478,158
   * - ``rsa_sign_preempted``
     - ``make test``
     - passed
     - 1,291,507
   * - ``top_expiry_chinv``
     - ``make test``
     - passed
     - 426,349
   * - ``top_preempt_last_mm_aimed``
     - ``make test``
     - passed
     - 607,153
   * - ``top_stuck_queue``
     - ``make test``
     - passed
     - 916,584
   * - ``completion_ring_full``
     - ``make test``
     - passed
     - 22,863
   * - ``quota_limits_outstanding``
     - ``make test``
     - passed
     - 208,401
   * - ``top_disable_admission``
     - ``make test``
     - passed
     - 917,503
   * - ``top_halt_admission``
     - ``make test``
     - passed
     - 709,069
   * - ``top_modexp_c3072``
     - ``make test``
     - passed
     - 870,570
   * - ``measure_ecdh``
     - ``make test-long``
     - passed
     - 1,702,976
   * - ``key_setup_rsa_crt``
     - ``make test-long``
     - passed
     - 2,356,136
   * - ``ecdsa_constant_time_p384``
     - ``make test-long``
     - passed
     - 1,454,027
   * - ``top_abort_loading_abort``
     - ``make test-long``
     - passed
     - 866,045
   * - ``top_range_reuse_exponent``
     - ``make test-long``
     - passed
     - 885,468
   * - ``top_rsa_sign_same_key``
     - ``make test-long``
     - passed
     - 1,728,132
   * - ``top_key_setup_concurrent``
     - ``make test-long``
     - passed
     - 2,242,816
   * - ``rsa_sign_edges_2048``
     - ``make test-long``
     - passed
     - 1,736,025
   * - ``top_rsa_sign_abort_pair``, before the pair-store monitor
     - ``make test-long``
     - passed
     - 1,672,556
   * - ``rsa_sign_2048``
     - ``make test-long``
     - passed
     - 1,985,188

.. list-table::
   :header-rows: 1

   * - Unit testbench or proof
     - Make target
     - Verdict
   * - dv/unit/chan
     - ``make test``
     - passed
   * - dv/unit/dma
     - ``make test``
     - passed
   * - dv/unit/fwd
     - ``make test``
     - passed, with and without C4096
   * - dv/unit/rev
     - ``make test``
     - passed
   * - dv/unit/sched
     - ``make test``
     - passed, every case but fairness
   * - dv/unit/sched_fairness
     - ``make test``
     - failed on seeds 2, 3 and 8, known (``unit/sched_fairness``)
   * - dv/unit/seq
     - ``make test``
     - passed
   * - ``banks``
     - ``make formal``
     - passed, k-induction at length 4
   * - ``segments``
     - ``make formal``
     - passed, k-induction at length 4

Spill tests of make test and their rebuilt loads
------------------------------------------------

The loads of ``top_spill_records``, ``top_spill_abort``, ``top_spill_reset``
and ``top_spill_rsa4096_halves`` are built from the rules of Admission and
Spill scheduling in the interface specification, so that each test reaches
its case and fails with the case it missed otherwise. Every spill test of
``make test`` and the three rebuilt tests of ``make test-long`` ran with
seed 1 in one ``dv/run_tests.sh`` run with two jobs, the full build
profile-guided, on the tree of 81cda9a (RTL of 833c5ff), while other work
loaded the machine. Cycles are those of the whole run, the boot included.

.. list-table:: Spill tests on 81cda9a
   :header-rows: 1
   :widths: 30 10 12 10 10 28

   * - Test
     - List
     - Verdict
     - Cycles
     - CPU seconds
     - Figures
   * - ``top_spill_records``
     - ``make test``
     - passed
     - 1,664,195
     - 153
     - 11 records checked: 2 C256 MODEXP, 2 ECDH, 4 X25519, 2 C2048 MODEXP and 1 RSA_SIGN
   * - ``top_spill_write_error``
     - ``make test``
     - passed
     - 806,105
     - 75
     -
   * - ``top_spill_restore_error``
     - ``make test``
     - passed
     - 788,582
     - 67
     -
   * - ``top_spill_tamper_flip``
     - ``make test``
     - passed
     - 794,699
     - 76
     -
   * - ``top_spill_across_expiries``
     - ``make test``
     - passed
     - 832,090
     - 68
     -
   * - ``top_fairness_spill``
     - ``make test``
     - failed, known
     - 2,730,800
     - 289
     - queue 50 0.1337, 7.0 % over
   * - ``spill_reg_reset_values``, ``spill_reg_slverr``, ``spill_status_w1c``
     - ``make test``
     - passed
     - 3,731, 297 and 12,392
     - under 2 each
     - ``spill_reg_reset_values`` in both builds
   * - ``top_restore_rate``
     - ``make test``
     - passed
     - 822,872
     - 68
     -
   * - ``top_spill_tamper_swap``
     - ``make test``
     - passed
     - 306,933
     - 31
     -
   * - ``top_spill_tamper_swap_shapes``
     - ``make test``
     - passed
     - 545,468
     - 46
     -
   * - ``top_spill_tamper_replay``
     - ``make test``
     - passed
     - 516,639
     - 45
     -
   * - ``top_spill_enable_clear``
     - ``make test``
     - passed
     - 336,830
     - 34
     -
   * - ``top_spill_abort``
     - ``make test-long``
     - passed
     - 579,440
     - 51
     - queue 41 aborted at the tag store of its spill and queue 42 at its spill request, both jobs ABORTED, 2 records
   * - ``top_spill_reset``
     - ``make test-long``
     - passed
     - 757,210
     - 59
     - the first record before and after the reset (queue 61, IV 0) has the same plaintext and another ciphertext
   * - ``top_spill_rsa4096_halves``
     - ``make test-long``
     - passed
     - 6,138,724
     - 727
     - 5 spills of the sign in its second half. After the first a new job of the other tenant started in the slot, and after the other four the other tenant's spilled job was restored into it. Signature verified

Spill tests of make test-long
-----------------------------

The spill tests of ``make test-long`` ran on 26ae174 (the RTL of 223c60e) with
the profile-guided full build of its ``.ci/run``, four at a time, each alone
from the boot snapshot of seed 1 or, where its list line says ``boot``, from
reset. Seeds 2 to 8 of ``top_fairness_spill`` booted themselves. Cycles are
those of the whole run, the boot included.

.. list-table:: Spill tests of make test-long on 26ae174
   :header-rows: 1

   * - Test
     - Verdict
     - Cycles
     - Figures
   * - ``top_spill_disabled``
     - passed
     - 890,816
     -
   * - ``top_spill_sys_rid``
     - passed
     - 894,387
     -
   * - ``top_spill_disabled_queue``
     - passed
     - 832,676
     -
   * - ``top_spill_quota_one``
     - passed
     - 941,975
     -
   * - ``top_rsa2048_sign_cycles_spill``
     - passed
     - 1,982,124
     - 246,924 cycles with ENABLE clear and with it set
   * - ``top_p256_sign_cycles_spill``
     - passed
     - 1,248,352
     - 370,540 cycles with ENABLE clear and with it set
   * - ``top_fairness_small_spill``
     - passed
     - 2,775,576
     -
   * - ``top_isolation_spill``
     - passed
     - 1,682,284
     -
   * - ``top_fairness_spill``, seeds 4 to 8
     - passed
     - 2,776,431 to 2,881,816
     - worst error 4.0 % (seed 8, queue 51 0.1200)
   * - ``top_fairness_spill``, seed 2
     - failed, known
     - 2,723,153
     - queue 50 0.1178, 5.8 % short
   * - ``top_fairness_spill``, seed 3
     - failed, known
     - 2,750,290
     - queue 50 0.1334 and queue 51 0.1171, 6.7 % over and 6.3 % short

Spill test runs on earlier RTL
------------------------------

The runs below were made with seed 1 in the full build without the
profile-guided compile. A test that boots the engine itself (``boot`` in its
list line) ran from reset, and the others ran alone from the boot snapshot
of ``dv/run_tests.sh``. Cycles are those of the whole run, the boot
included.

On cc26239, the first tree with the spill unit wired into wdw_top, every run
that spilled a job was stopped by the assertion ``a_uop_own_bank`` of wdw_top
on all four segments ("micro-operation on segment N read a bank of another
context") before it reached its checks. That version of the assertion did
not yet allow for a restore. The two tests of a job that runs alone spilled
nothing and passed.

.. list-table:: Spill test runs on cc26239
   :header-rows: 1
   :widths: 34 10 56

   * - Test
     - Seed
     - Outcome
   * - ``top_rsa2048_sign_cycles_spill``
     - 1
     - passed. 246,924 cycles with ENABLE clear and with it set for both keys, Q_SPILLS 0
   * - ``top_p256_sign_cycles_spill``
     - 1
     - passed. 370,537 cycles with ENABLE clear and with it set for both keys, Q_SPILLS 0
   * - ``top_spill_across_expiries``
     - 1
     - stopped at cycle 745,733. Queue 40 was spilled from slot 0 (cycles 714,984 to 723,415) and restored into slot 0 (737,138 to 745,467, OK), its run flag rose at cycle 745,730, and the assertion fired at its first micro-operation
   * - ``top_spill_disabled_queue``
     - 1
     - stopped at cycle 745,733, after a spill of queue 40 ended at cycle 723,415 and the queue was disabled
   * - ``top_spill_quota_one``
     - 1
     - stopped at cycle 747,959, after a spill of queue 40 ended at cycle 724,614
   * - ``top_restore_rate``
     - 1
     - stopped at cycle 746,881, before any restore ended
   * - ``top_spill_rsa4096_halves``
     - 1
     - stopped at cycle 3,444,935, about 30,000 cycles into the sign
   * - ``top_fairness_spill``
     - 1 to 8
     - stopped at cycles 409,328, 438,836, 430,373, 389,363, 447,164, 434,674, 430,372 and 434,883, before the measured window ended, so no share was measured
   * - ``top_fairness_small_spill``
     - 1
     - stopped at cycle 409,705
   * - ``top_isolation_spill``
     - 1
     - stopped at cycle 1,081,490

On 829c8e3 the record, error and security tests were run with the testbench
of that commit.

.. list-table:: Spill test runs on 829c8e3
   :header-rows: 1
   :widths: 30 12 14 44

   * - Test
     - Verdict
     - Cycles
     - Records checked and outcome
   * - ``top_spill_disabled``
     - PASS
     - 890,816
     - no spill transfer and no record in use
   * - ``top_spill_tamper_flip``
     - PASS
     - 799,703
     - 5 records, 5 restores, one of them CONTEXT_INVALID
   * - ``top_spill_enable_clear``
     - PASS
     - 911,213
     - 5 records, each restored after the clear
   * - ``top_spill_restore_error``
     - PASS
     - 793,660
     - 3 records, one restore DMA_READ
   * - ``top_spill_write_error``
     - PASS
     - 812,566
     - one spill abandoned, spills again after the W1C
   * - ``top_spill_records``
     - FAIL
     - 1,112,652
     - 4 records passed, the fifth (P-256 ECDH) reports 68 bit-buffer entries written
   * - ``top_spill_sys_rid``
     - FAIL
     - 403,157
     - a record reports 96 bit-buffer entries written
   * - ``top_spill_tamper_swap``
     - FAIL
     - 406,188
     - ``a_load_shape`` fires in the restore of the exchanged record
   * - ``top_spill_abort``
     - FAIL
     - 779,843
     - the spilled job ended ABORTED and was not restored, but no second spill request came for the abort in mid-spill
   * - ``top_spill_tamper_replay``
     - FAIL
     - 806,615
     - one spill with RECORDS 1, so no replay was made
   * - ``top_spill_reset``
     - FAIL
     - 765,280
     - the same job was spilled first after the reset with another plaintext

On f4872b1, ``top_spill_across_expiries`` passed in 832,090 cycles, and
``top_restore_rate`` passed with three C2048 restores of 66,640 bytes in
4,308 cycles each (15.47 bytes per cycle at a memory latency of 100
cycles). ``top_fairness_spill`` reached the end of its window with shares
0.1317, 0.1169, 0.2485 and 0.5028 (queue 51 6.5 % short).
``top_spill_write_error``, ``top_spill_restore_error`` and
``top_spill_tamper_flip`` passed, ``top_spill_records`` failed at cycle
1,109,371 on a bit-buffer count of 68, and ``top_spill_tamper_swap`` stopped
on ``a_load_shape`` at cycle 391,818.
