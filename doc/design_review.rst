Wadowice-PKE design review
==========================

Each row below is a fault that a worked case through the plan showed, with
its severity, the fix taken into the architecture and the interface
specification, the tests, assertions and proofs meant to cover it, and their
verdict on this RTL. The cases were operations that meet on the same state,
full queues, and errors and resets in mid-operation, and the budgets were
recomputed. Rows DR-24 to DR-28 come from the same review of the context
spill, before its RTL.

Each verdict is that of the RTL of 223c60e, the RTL of this tree. Tests of
``make test`` and the proofs take their verdict from ``.ci/run`` on 223c60e
(results document, section CI time and simulation speed). That run passed
with the failures that the known-issues list names, and the proofs
``banks``, ``segments`` and ``admit`` ended UNKNOWN. ``make test-long`` has
not been run on this RTL, so a row that names one of its tests gives the
commit of its last run. The whole ``make test-long`` last ran on the RTL of
ba2a0d3, the RTL of release 1.0.

.. list-table::
   :header-rows: 1
   :widths: 5 25 7 23 20 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Verdict
   * - DR-1
     - P-256 signs keep every bank busy while an RSA-2048 sign and a 2048-bit exponentiation wait. Each freed bank is refilled at once, so four banks are never free together and the large jobs starve. If the waiting head blocks the refill instead, the residents run out of deficit, never free a bank, and the engine deadlocks
     - high
     - admission follows the DRR pointer and reserves the bank set the head needs. Residents of a reserved set run even with a non-positive deficit. RSA-4096 halves run one after the other in one bank set. Admission bound stated
     - dv/unit/sched ``reservation`` (a reserved set that stays empty for 512 cycles fails the run), ``top_admission_large`` (a C2048 job beside four queues of C256 jobs that keep every bank busy) and the assertion ``a_admission_progress`` of wdw_sched in every simulation, ``top_fairness`` (see DR-9), and the admission proof ``admit`` of ``make formal`` at two segments and four queues, also as SVA
     - ``reservation`` and ``top_admission_large`` pass in ``make test``, and ``a_admission_progress`` stopped no run of it. ``top_fairness`` seed 1 is a known failure (see DR-9). ``admit`` is undecided (UNKNOWN) on this RTL, because the harness has no lemma for the state of wdw_sched_spill (``formal/admit``). It was proved by k-induction at depth 18 on 6bb61ed, before context spill

   * - DR-2
     - a C1024 job on segments 0 and 1 with a ready C256 job in segment 0's other bank and a loading job in segment 1's. Per-segment swaps put the two segments out of phase, and the C1024 job never holds both
     - high
     - swaps are decided per job. A standby job takes all its segments at one expiry, a job losing one segment leaves all of them, and an idle segment starts any ready standby job
     - dv/unit/sched ``mixed``, ``top_bounded_wait`` (every job of one, two and four segments runs on all of its segments or on none, seen on the observation outputs), the assertion ``a_bounded_wait`` of wdw_sched, which checks every eligible or claimed slot against SLICE + L_MM + 40 in every top-level test, and the all-or-none proof ``segments`` of ``make formal`` at two segments and four queues, also as SVA in ``formal/wdw_sched_props.sv``
     - ``mixed`` and ``top_bounded_wait`` pass in ``make test``, and ``a_bounded_wait`` stopped no run of it. The bounded-wait proof ``wait`` on the swap unit passes by k-induction at depth 40. ``segments`` is undecided (UNKNOWN) on this RTL for the same reason as ``admit`` (``formal/segments``). It was proved by k-induction at length 4 on 6bb61ed, before context spill

   * - DR-3
     - a preempted RSA public job has four operand bursts in flight and the first returns SLVERR. The job retires, another tenant's job takes the bank, and the three late bursts land in its operand. The same follows an abort or a RANGE failure during loading
     - high
     - every request carries slot and generation, a job retires only with nothing outstanding, beats of a dead generation are dropped, and fwd and rev state is flushed
     - dv/unit/dma ``dead generation``, ``top_abort_loading`` (SLVERR on the first operand burst of a C2048 job that loads beside another tenant's running job, with 300 to 700 cycles of read latency, then a third tenant's job in its bank), ``top_abort_loading_abort`` (the same with a queue abort while loading), ``top_range_reuse`` and ``top_range_reuse_exponent`` (a RANGE failure of the base or the exponent while loading)
     - ``dead generation``, ``top_abort_loading`` and ``top_range_reuse`` pass in ``make test``. ``top_abort_loading_abort`` and ``top_range_reuse_exponent`` (``make test-long``) passed in the whole ``make test-long`` of ba2a0d3 and have not been run on this RTL

   * - DR-4
     - a C1024 job on segments 0 and 1 needs segment 0's input to take segment 1's last lane, which the ring could not do, so no 32-lane ring existed and the C2048 and C3072 CRT halves could not run
     - high
     - the inputs of segments 0 and 2 get a three-way multiplexer (own, partner through a registered return path, previous)
     - dv/unit/chan, in all four configurations
     - dv/unit/chan passes in all four configurations in ``make test``

   * - DR-5
     - lane 0 holds two channels in C1024 to C3072, so its rows and constants take 1,070 words, above the 1,024 words planned for the build without C4096
     - high
     - 2,048-word constant slices in both builds and an elaboration-time assertion of the worst lane's need
     - ``make elab`` of both builds, which runs the elaboration-time check of the slice size, and ``top_modexp_c3072`` in both builds
     - ``make elab`` passes in both builds, and ``top_modexp_c3072`` passes in both builds in ``make test``

   * - DR-6
     - Garner's step needs s_q on the p half, ECDSA needs r = x mod n, and key setup needs A = M1 mod N in a bank, but wdw_rev could only send to DMA and to the bit buffers, and could not read binary n, p and q
     - high
     - wdw_rev output enters wdw_fwd tagged with its job, a load-from-rev instruction takes it, and wdw_rev reads binary key components from wdw_keys
     - dv/unit/rev and dv/unit/fwd (binary streams into wdw_fwd, key-store reads), ``rsa_sign_2048`` and ``top_rsa2048_sign_cycles`` (Garner's step, after an RSA_CRT key setup on the engine), ``ecdsa_p256`` and ``ecdsa_p384`` (r = x mod n), ``key_setup_rsa_crt`` and ``modexp_keys`` (constants derived on the engine), all checked against OpenSSL
     - dv/unit/rev, dv/unit/fwd, ``top_rsa2048_sign_cycles``, ``ecdsa_p256``, ``ecdsa_p384`` and ``modexp_keys`` pass in ``make test``. ``rsa_sign_2048`` and ``key_setup_rsa_crt`` (``make test-long``) passed in the whole ``make test-long`` of ba2a0d3 and have not been run on this RTL

   * - DR-7
     - the p half of RSA-2048 computes MM(m, R2) with m near 2^2048. The product exceeds M1 M2, U leaves the range of B2 and the signature is wrong
     - high
     - input rule a b < M1 N. The program takes m with MM(m, 1) and then an MM by R3 = M1^3 mod N, which key setup stores
     - dv/unit/chan (products at and just inside a b < M1 N), ``rsa_sign_2048`` (m = n - 1 and 0) and ``rsa_sign_edges_2048`` (m = n - 1 with the largest 2048-bit modulus)
     - dv/unit/chan passes in ``make test``. ``rsa_sign_2048`` and ``rsa_sign_edges_2048`` (``make test-long``) passed in the whole ``make test-long`` of ba2a0d3 and have not been run on this RTL

   * - DR-8
     - with no offset the truncated B1-to-B2 sum gives alpha - 1 or alpha, about one MM in four, and adding 1 alone makes U negative for small products
     - high
     - offset of exactly 1 on the B1-to-B2 sum, so alpha1 is alpha or alpha + 1, and N is added in B2, so U is in [0, 3N)
     - dv/unit/chan, with Q = 1, Q = M1 - 1 and adversarial xi vectors against BIGNUM
     - dv/unit/chan passes in ``make test``

   * - DR-9
     - with overlapped MMs a P-256 ladder uses about 27 cycles per MM and a 2048-bit exponentiation about 309, so a fixed per-MM charge overcharges ECDSA 3.4 times and a weight-1 queue of 256-bit jobs gets 11.6% instead of 12.5%
     - medium
     - the charge is lanes times the cycles the job is active
     - dv/unit/sched_fairness (shares to 5 percent on seeds 1 to 8, seeds 4 and 5 with a weight-1 queue of C256 jobs only), ``top_fairness`` (seed 1 in ``make test``, seeds 2 to 8 in ``make test-long``) and ``top_fairness_small`` (the weight-1 queue sends only C256 jobs)
     - dv/unit/sched_fairness runs with context spill and misses on seeds 5, 6 and 7 (``unit/sched_fairness/seed5`` to ``seed7``), which are known failures of ``make test`` on this RTL. ``top_fairness`` and ``top_fairness_small`` seed 1 are known failures on this RTL. Of the ``top_fairness`` seeds 2 to 8, seeds 2, 4 and 7 missed by up to 15.8 % in the whole ``make test-long`` of ba2a0d3. The misses without spill are cases of the stated limit of two resident jobs per segment (architecture document, section Fair-share bound), and the misses with spill come from the overdrawn job that runs beside a reserved set while it is spilled and restored into, which the same section bounds (``target:fair_share``)

   * - DR-10
     - every target was measured outside CI, although the measurements fit in about 3.3 million simulated cycles
     - medium
     - make test measures the RSA-2048 sign, one and four P-256 signs, fairness and the bounded wait in parallel runs. The 24-key acceptance is a separate target
     - ``top_rsa2048_sign_cycles``, ``top_p256_sign_cycles`` and ``top_p256_sign_x4``, which print their figures beside the targets, ``top_bounded_wait`` and ``top_fairness``
     - ``top_rsa2048_sign_cycles``, ``top_p256_sign_cycles``, ``top_p256_sign_x4`` and ``top_bounded_wait`` pass in ``make test``, and each fails when its figure misses its target. ``top_fairness`` is a known failure (see DR-9)

   * - DR-11
     - the engine alone is reset in mid-traffic while the interconnect still holds read data and write responses, which then meet the first new transfers
     - low
     - the interconnect and memory must be reset with the engine (integration rule)
     - ``reset_mid_traffic``, with the memory model reset too and an access in the first cycle after reset
     - ``reset_mid_traffic`` passes in ``make test``

   * - DR-12
     - an abort or a DMA_WRITE error during the blinding-pair write-back of an RSA CRT sign leaves A updated and B stale, so later signatures are wrong mod p and leak q
     - high
     - once a half starts writing its pair back, both members are stored before an abort or error takes effect, and the key lock is released only after that
     - ``top_rsa_sign_abort_window`` and ``top_rsa_sign_abort_pair`` (a queue abort aimed by the pair-store monitor into the first half's store of A and B, a DMA_WRITE error near the end of a sign, then further signs with the key, which verify)
     - ``top_rsa_sign_abort_window`` passes in ``make test``. Run alone with seed 1 on ba2a0d3, it and ``top_rsa_sign_abort_pair`` (``make test-long``) showed the abort reaching the half inside its pair store, the sign ending ABORTED with no output, the half storing A and then B, and the later signatures verifying. Both also passed in the whole ``make test-long`` and ``.ci/run`` of 6e5d151, and ``top_rsa_sign_abort_pair`` has not been run on this RTL. A stop of the context between its issue of A and of B is not aimed at (``weakness:rsa_abort_window``)

   * - DR-13
     - DMA requests carried no tenant identity, so a tenant could point its buffers at another tenant's memory
     - high
     - AxUSER carries the queue's requester ID (TENANT bits 31:16, written only while the queue is idle) on every descriptor, operand, result, key-blob and completion transfer, and SYS_RID on boot-table reads. The IOMMU translates by it
     - ``axuser_requester``
     - ``axuser_requester`` passes in ``make test``

   * - DR-14
     - one running job with a positive deficit blocked the refill, so a new tenant waited while a bank was idle
     - medium
     - when a waiting head fits into free banks and no waiting head has a positive deficit, every backlogged queue is refilled, whatever the deficits of resident jobs, and a new job is placed on segments that hold no job when it fits there
     - dv/unit/sched ``late_joiners``, ``top_refill_idle_bank``
     - ``late_joiners`` and ``top_refill_idle_bank`` pass in ``make test``

   * - DR-15
     - a second sign on a locked RSA_CRT key stopped the admission pointer and shut other queues out
     - medium
     - a head whose key is locked, or a key setup or delete waiting for the use count, is left out of the pointer, the reservation and the refill test until the key is released
     - dv/unit/sched ``lock``, ``top_rsa_sign_same_key``
     - ``lock`` passes in ``make test``. ``top_rsa_sign_same_key`` (``make test-long``) passed in the whole ``make test-long`` of ba2a0d3 and has not been run on this RTL

   * - DR-16
     - one tenant's key setup held the shared reverse converter for over 100,000 cycles
     - medium
     - key-setup reduction has its own working area in wdw_rev, which serves other jobs between word passes by round robin
     - dv/unit/rev ``overlap_and_write_error`` (M1 mod N beside conversions of other slots), ``top_key_setup_concurrent``
     - ``overlap_and_write_error`` passes in ``make test``. ``top_key_setup_concurrent`` (``make test-long``) passed in the whole ``make test-long`` of ba2a0d3 and has not been run on this RTL

   * - DR-17
     - charging only at departure let a long-running job overrun its share
     - medium
     - every active job is charged at each slice expiry before eligibility and refill are evaluated, and a reservation picks the bank set whose queue is least overdrawn
     - dv/unit/sched_fairness, ``top_fairness``
     - dv/unit/sched_fairness seeds 5 to 7 and ``top_fairness`` seed 1 are known failures of ``make test`` (see DR-9)

   * - DR-18
     - a drain waited for every macro-instruction the MM engine had accepted, and MO_CHINV took 442 to 447 cycles, so a claimed job waited far past SLICE + L_MM + 40
     - high
     - the sequencer hands CHINV to the engine in eight steps, each shorter than an MM, and parks the steps left at a drain
     - ``rsa_sign_preempted``, ``top_admission_large``, ``top_expiry_chinv`` (an expiry while a curve job and a key setup each have a CHINV in flight), the assertion ``a_prog_within_mm`` of wdw_mme
     - ``rsa_sign_preempted``, ``top_admission_large`` and ``top_expiry_chinv`` pass in ``make test``, and ``a_prog_within_mm`` stopped no run of it

   * - DR-19
     - a job left its segments on its last multiplication while its final PMUL waited in the core's register, so the PMUL was parked and the job ran again a whole job later
     - medium
     - a drain issues the program's final instruction when the engine finishes it within one MM and parks it otherwise, a job ends only once the engine has taken that instruction, and ``a_no_run_after_last`` checks that a context whose drain issued it never runs again
     - dv/unit/seq, ``top_preempt_last_mm_aimed``, ``top_bounded_wait_final_pmul``, the assertion ``a_drain_within_mm`` of wdw_seq_core
     - dv/unit/seq, ``top_preempt_last_mm_aimed`` and ``top_bounded_wait_final_pmul`` pass in ``make test``, and ``a_drain_within_mm`` and ``a_no_run_after_last`` stopped no run of it

   * - DR-20
     - a tenant that stopped draining its completion rings kept finished jobs in their slots, so other tenants received 0.32 of their lane-cycles
     - high
     - fetch takes a descriptor only while its completion ring has room for the record, so every finished job retires at once
     - dv/unit/fetch, ``top_stuck_queue``, ``completion_ring_full``, ``quota_limits_outstanding``
     - dv/unit/fetch, ``top_stuck_queue``, ``completion_ring_full`` and ``quota_limits_outstanding`` pass in ``make test``

   * - DR-21
     - a head dropped by a queue disable or halt while it was admitted, or an admission whose bank set was reserved by another queue while it was in flight, completed anyway and could land in a set reserved for another queue
     - high
     - the scheduler drops such an admission with its bank set and releases any key mark, and takes a candidate only if its head was valid in the cycle before
     - dv/unit/sched ``dropped_heads`` and ``reserved_in_flight``, ``top_disable_admission``, ``top_halt_admission``, the proofs ``banks`` and ``admit`` with heads that may fall in any cycle
     - ``dropped_heads``, ``reserved_in_flight``, ``top_disable_admission`` and ``top_halt_admission`` pass in ``make test``. ``banks`` and ``admit`` are undecided (UNKNOWN) on this RTL (``formal/banks`` and ``formal/admit``). Both were proved by k-induction on 6bb61ed, before context spill

   * - DR-22
     - a key release in the cycle a key check was sent or answered left a head answered WAIT unheld and checked again with its reservation, so releases in every check window could keep a free reserved set waiting past the admission bound
     - medium
     - the scheduler leaves such a head out of the pointer, the reservation and the refill until a new probe answers it
     - dv/unit/sched ``stale_wait``, the proof ``admit``
     - ``stale_wait`` passes in ``make test``. ``admit`` is undecided (UNKNOWN) on this RTL (``formal/admit``) and was proved by k-induction on 6bb61ed, before context spill

   * - DR-23
     - the interface specification promised that a job swapped out at an expiry returns within SLICE + L_MM + 40 cycles of its departure on the observation port, which no schedule meets when SLICE is shorter than an MM and the swap, because the incoming job starts only after the displaced job's drain and then holds the segments until the next expiry and its own drain (``sched_config_slice`` saw 616 cycles at SLICE 256 against 602)
     - medium
     - the specification now gives SLICE + 2 x L_MM + 40 from the departure, since the displaced job is eligible again only after its own drain, and the bounded wait of the requirement, counted from eligibility, is unchanged and checked by ``a_bounded_wait``
     - ``sched_config_slice`` (SLICE 0 to 0xFFFFFF under traffic), ``top_bounded_wait``, ``top_preempt_last_mm``
     - ``top_bounded_wait`` and ``top_preempt_last_mm`` pass in ``make test``. ``sched_config_slice`` seed 1 passes in ``make test``, and seeds 2 and 3 passed when run alone on ba2a0d3. It counts each wait from the eligibility that the scheduler's bounded-wait monitor reports and takes the SLICE loaded at the last expiry before it (``weakness:slice_eligibility``)

   * - DR-24
     - a C2048 spill takes about 4,300 cycles, longer than the default slice. A standby job of a reserved set runs whatever its deficit, so at the next expiry the job being spilled takes its segments and runs while its bank is copied out. The record then mixes old and new words under a valid tag, and the restored job returns a wrong result with status OK
     - high
     - from the spill decision until its restore has ended, a job is neither ready nor eligible, its context issues nothing, and the reserved-set rule does not apply to it
     - ``top_spill_across_expiries`` (a C2048 MODEXP whose spill spans at least two slice expiries at SLICE 1,024, with a monitor of the observation port and the sequencer contexts that no context of the job runs from the spill decision until the restore has ended, and its result checked against the model), and an assertion in wdw_sched that a slot being spilled or restored is never eligible
     - ``top_spill_across_expiries`` passes in ``make test``: its spilled job does not run from the decision to the end of its restore, and the result matches the model. The assertions ``a_transfer_not_running`` and ``a_hold_not_run`` of wdw_sched_spill, which run in every top-level test, check that a slot being spilled or restored never runs. No assertion checks its eligibility. The record tests ``top_spill_tamper_flip``, ``top_spill_restore_error`` and ``top_spill_write_error`` pass in ``make test`` and check every restored result

   * - DR-25
     - wdw_dma issues a read burst only when its client's 16-beat buffer has room, so at the memory latency of 100 cycles a client gets about 2 bytes per cycle, and a 64 KB restore takes about 30,000 cycles, as long as the C2048 job itself. Service is again a whole job at a time
     - medium
     - the restore client keeps up to eight 16-beat bursts of the 16 reads in flight, with room kept in its own 128-beat buffer for every beat requested, the read address channel alternates between it and the other clients at each burst, and while a restore is busy the other clients hold at most one read in flight between them
     - ``top_restore_rate`` (a 66,640-byte record restored at a memory latency of 100 cycles, at least 12 bytes per cycle), and two dv/unit/dma cases with a restore beside four job read clients that read back to back, which check the 12 bytes per cycle, the limit of 8 restore bursts, the one job read in flight during the restore and the progress of both sides
     - ``top_restore_rate`` and both dv/unit/dma cases pass in ``make test``. The job clients get about 2 bytes per cycle together during a restore (``weakness:restore_shared_rate``)

   * - DR-26
     - a queue's only job is spilled, then software clears the queue's ENABLE, or QUOTA is 1. A disabled queue is not backlogged and earns no credit, and the pointer stops only at queues with positive deficit, so the job is never restored and BUSY stays 1
     - high
     - a spilled job is a waiting job exempt from the ENABLE and QUOTA tests, keeps its queue backlogged, and comes before the queue's head descriptor
     - ``top_spill_disabled_queue`` (spill a queue's only job, clear ENABLE, and wait for its completion record with the model's result and for BUSY = 0) and ``top_spill_quota_one`` (the same with QUOTA 1 and a second descriptor in the ring)
     - passes. Both tests are in ``make test-long`` and passed on 26ae174 (seed 1, results document, section Spill tests of make test-long). dv/unit/sched covers the rule in its spill cases for a disabled queue and for QUOTA 1 (``sched_spill_disabled`` and ``sched_spill_quota``), which pass in ``make test``

   * - DR-27
     - a C4096 RSA_SIGN holds s_q in wdw_rev's operand entry of its slot from the q half to the Garner step. It is spilled, another tenant's job uses the slot and leaves its secret exponent there, and the sign is restored into the same slot, so the Garner step mixes the other tenant's exponent into a signature that the first tenant can undo
     - high
     - the record holds every per-slot state outside the bank that a later instruction reads (the list is in the units document under wdw_spill), and each is cleared at the end of every spill and written into the new slot at the restore
     - ``top_spill_rsa4096_halves`` (a C4096 RSA_SIGN spilled between its halves while another tenant's MODEXP with a secret exponent uses the slot, its signature verified with OpenSSL), and an assertion that every per-slot state of that list is zero after every spill
     - shown in part. ``top_spill_rsa4096_halves`` (``make test-long``, full build, 81cda9a) spills the sign five times in its second half, and after one of them a job of the other tenant is admitted into the slot the sign left. The signature and every other result verify. After the other four the other tenant's own spilled job was restored into that slot, which the test does not count. The assertion on the per-slot state has not been written. In its place every spill test checks at the ports that each spilled slot is retired, reads free and zeroized (``o_ctx_free``) and has its operand entry flushed before it is used again. The other per-slot states of the list are seen only through the results of later jobs in the slot

   * - DR-28
     - an AES-256 pipeline of about 45,000 cells and a GHASH multiplier of about 35,000 exceed the 60,000 cells that one layout run routes on the build machine, and the scheduler grows with 16 job entries
     - medium
     - make pnr takes the AES pipeline and the GHASH multiplier as units of their own, each under 60,000 cells, and the scheduler stays under 60,000 cells
     - make synth of each of the three, and make pnr of both spill units and of the scheduler
     - ``make synth-spill`` gives 134,889 cells for the whole unit on 500f632, and ``make synth-spill_aes`` and ``make synth-spill_ghash`` give 68,509 cells for the AES pipeline and 40,145 for the GHASH multiplier on f979e1c. ``make pnr`` takes each seven-round half of the pipeline (31,461 and 36,877 cells) and the GHASH multiplier as blocks of their own. The GHASH multiplier is laid out and meets every check (5cd1ef3), the first half met every check on d48768e, and the second half has no finished layout (``target:pnr``). ``make synth-sched`` gives 62,569 cells on c5d6e5e, over the 60,000, so the scheduler part of the fix is not met (``target:sched_cells``)
