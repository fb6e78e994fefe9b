Wadowice-PKE verification coverage
==================================

Coverage is measured with Verilator on the testbenches that make test runs.
The top-level testbench is built once more with line coverage and with
functional covergroups bound to ``wdw_top``, and every unit testbench is built
through a wrapper of ``verilator`` that adds line, branch and toggle coverage.
Each simulation writes its own data file, ``verilator_coverage`` merges them,
and ``dv/coverage/report.py`` groups the points by unit and compares them with
the target.

Running it
----------

``make coverage`` runs the top-level list ``dv/tests/list.txt`` in both
builds, as the list assigns its tests, and every unit testbench in
``dv/unit``, then writes the report to ``$(BUILD)/coverage/report.txt`` and
prints it. ``WDW_LIST`` names another top-level list, for example
``dv/coverage/short_list.txt``, and ``WDW_UNITS`` names the unit testbenches
to run, separated by spaces, so that one unit can be measured with the runs
that reach it. With ``WDW_COVERAGE_REUSE=1`` the models, data files and
results already in ``$(BUILD)/coverage`` are kept and only the runs and unit
testbenches without a result are made, so a schedule that was cut short can
be resumed, and the report then covers every run whose data is there. The
schedule uses ``JOBS`` cores. The full
model is built first on all of them. The reduced model is then built on one
job beside the unit testbenches and the runs, and the runs start shortest
first, so that a schedule cut short has covered the most tests.

The target fails when a unit testbench or a top-level run leaves no data file,
when a unit has no coverage data, or when a unit covers less than 90% of its
lines or of its branches once its listed exclusions are taken out. A branch
point on an excluded line is excluded with it. A failing test still counts
its coverage, and its verdict is printed in the report.

Note that the coverage build differs from the test build in three ways:

* Verilator 5.052 refuses ``--savable`` together with any coverage option
  ("--coverage and --savable not supported together"), so every test boots
  from reset instead of from a boot snapshot. A boot takes about 136,000
  cycles.
* The top level has no toggle coverage, because it makes the generated model
  2.5 times larger (186 MB of C++ against 74 MB) and slows its compile by as
  much. Toggle figures come from the unit testbenches.
* The full model is compiled as the profiled test build is, at ``-O1`` with
  the branch profile of one P-256 sign (``top_p256_sign_cycles``). The reduced
  model is compiled at ``-O1`` without a profile.

Units and lines
---------------

Each RTL file belongs to the unit whose file list in ``rtl/f`` names it, so
``wdw_mme`` counts with ``wdw_lane``. ``wdw_top.sv``, the packages and the
memory wrappers are reported as their own groups. A line is covered when any
instance of its module executes it in any run. Verilator places branch points
on ``if`` and ``?:``, but not on the arms of a ``case``, so an uncovered
``default`` arm shows as an uncovered line. An ``if`` whose ``else`` is
another ``if`` gets no branch point either, and each arm of the chain is
counted as a line.

Every uncovered line is listed in ``dv/coverage/exclusions.txt`` with one of
three kinds and its reason:

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Kind
     - Counted
     - Meaning
   * - unreachable
     - no
     - no input sequence executes the line in simulation, and the reason names
       the condition (a ``default`` arm of a ``case`` that lists every state, a
       function with no caller, or a function called only to build a
       ``localparam``)
   * - other-build
     - no
     - the line runs only under the other value of a build parameter
   * - missing-test
     - yes
     - the line is reachable and no run of the list executes it, and the reason
       names the test that is missing

Note that Verilator 5.052 records no hit on a ``case`` item whose statement
is a ``return``, nor on the branch of an ``if`` whose statement is a
``return``, although the function runs. This holds with and without its
optimizations (``-O0``, ``-fno-inline-funcs``), and an item that assigns a
result variable is counted normally. The functions of ``wdw_keys``,
``wdw_seq`` and ``wdw_mme`` are therefore written with a result variable that
each branch assigns and one ``return`` at the end. Those of the other units
and of the shared packages return from their items. Some other
functions with runtime callers (``cls_bytes``, ``cls_channels``,
``decode_opcode``) also record no hit in their bodies. These lines stay
counted as missing-test, and their reason begins with "no test is missing".
The report counts the uncovered ``return`` items and ``if`` branches of each
unit in its columns Return lines and Return branches. The ``set_open`` arms
for two and four segments read 0 although ``rsa_pub_2048`` places jobs that
need all four segments. The cause is not known, so they stay counted as well.

A line that only one build elaborates has coverage points in that build's
runs alone, and the merged data counts it once.

Covergroups
-----------

``dv/coverage/wdw_cover.sv`` and ``dv/coverage/wdw_cover_spill.sv`` are
bound to ``wdw_top`` and ``dv/coverage/wdw_cover_preempt.sv`` to every
``wdw_seq_ctx``. They read the scheduler, fetch, sequencer and spill signals
named in ``wdw_cover_bind.sv`` and are never part of the RTL file lists.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Covergroup
     - Bins
     - Sampled when
   * - ``cg_completion``
     - operation (10) x size class (8) x status (13)
     - fetch completes a descriptor at its take, the scheduler fails one at
       admission, or a job or a bankless job retires
   * - ``cg_fault``
     - fault kind (9) x job state (5)
     - a DMA error of a job, a queue abort over each live job of the queue, a
       failed range check of a load, a failed check of the reverse converter, a
       context that ends on a key, range or point failure, and a failure at the
       take or at admission
   * - ``cg_preempt``
     - the multiplication a preemption meets
     - the run flag of an unfinished context falls while it is not stopped
   * - ``cg_spill_record``
     - record (8) x stage (5)
     - a decision reserves the record, its spill request is taken (writing),
       its spill ends with the record written (held), its restore request is
       taken (reading), and its bit of IN_USE falls (freed)
   * - ``cg_spill_job``
     - operation (8) x size class (7) x way (2)
     - a spill ends with its record written, or a restore ends with a
       matching tag
   * - ``cg_spill_error``
     - error (7)
     - a spill ends abandoned (write error), a restore ends with DMA_READ
       (read error) or CONTEXT_INVALID (tag failure), a decided spill is
       dropped before its request because the job finished, failed or was
       stopped (cancelled), an abort releases the record of a spilled job, or a
       queue abort meets a spill or a restore in transfer
   * - ``cg_spill_expiry``
     - outcome (7)
     - a slice expiry finds a reserved bank set with resident jobs
   * - ``cg_spill_decided``
     - active (2), split (2), slots in the reserved set (3)
     - a decision, once for each job it spills
   * - ``cg_spill_enable``
     - new value of ENABLE (2) x activity (4)
     - SPILL_CTRL.ENABLE changes
   * - ``cg_spill_in_use``
     - records in use (5), all RECORDS in use (2)
     - SPILL_STATUS.IN_USE changes, decided spills included
   * - ``cg_spill_reset``
     - key (3), activity (4), WRITE_ERROR or INTEGRITY set (2)
     - the first cycle of a reset of a running engine, which still shows the
       state before it

The job state is taken from the slot of the job:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Condition
   * - admission
     - the job has no context yet (take checks, admission checks and bankless
       jobs)
   * - loading
     - the context has started and has not yet run on its segments
   * - running
     - the context runs on its segments
   * - standby
     - the context has run before and waits in its bank
   * - writing back
     - the job has issued its first result store

A preemption meets no multiplication when the context has issued none, the
first when it has issued exactly one, and the last once the context reports
its last multiplication accepted by the MM engine (``o_last``). Only MM
operations count.

The outcome of an expiry is the decision, or else the first of these that
holds it back: ENABLE clear (disabled), KEY_READY clear (no key),
WRITE_ERROR set, an earlier decision whose spills are not all requested
(busy), a resident that is not spillable, and fewer free records than
residents (records short). A decided job is active when it runs at the
expiry and leaves its segments for the spill, and in standby otherwise.

The activity at an ENABLE change or a reset is restoring while a restore
request has been taken and its restore has not ended, spilling likewise for a
spill, held while IN_USE is not 0 and no transfer runs, and idle otherwise.
The key at a reset is none while KEY_READY is 0, redrawn when the key was
drawn after an earlier reset that followed a ready key, and ready otherwise.

Verilator's ``get_coverage()`` returns 0 and it ignores ``binsof``, so the
covergroups have no ignore bins. The report reads the bins from the data file
and gives each hole the reason listed for it in ``dv/coverage/holes.txt``, or
says that no run of the list reaches it.

Corner cases
------------

The tests below reach each corner case that the requirements name.
Preemption on the last multiplication is reached for MODEXP only
(``weakness:preempt_last_mm``), and the tests marked ``make test-long`` have
not been run on this RTL.

The monitors of ``dv/coverage/wdw_cover_watch.sv`` are bound into the test
and coverage builds of the top-level testbench. They report the events of the
scheduler, the slice timer and each sequencer context to the test through a
DPI call, so a test can check that it reached a state that no port shows. A
test that relies on them fails when they report nothing.

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - Corner case
     - Tests
     - Shown by
   * - Moduli at the bottom and top of each size class
     - ``top_modexp_edges`` (C256 to C1536) and ``top_modexp_edges_c4096``,
       and in ``make test-long`` ``top_modexp_edges_large`` (C2048, C3072),
       ``rsa_sign_edges_2048``, ``rsa_sign_edges_3072`` and
       ``rsa_sign_edges_4096``
     - the moduli are built at the lowest and the highest bit length of the
       class. MODEXP of N - 1 and of a random base is checked against
       ``BN_mod_exp`` and base N against RANGE, and the RSA_SIGN results of
       both keys against OpenSSL
   * - Scalar 0 and n - 1
     - ``ecdh_scalar_edges``, ``ecdh_p256_buffer`` and
       ``ecdsa_sign_edges_p256``, and in ``make test-long``
       ``ecdsa_sign_edges_p384``, ``ecdsa_verify_sums_p256`` and
       ``ecdsa_verify_sums_p384``
     - scalars 0 and n end with RANGE from the buffer and at key setup, n - 1
       agrees with the EVP derive, d = n - 1 signs a digest that reduces to
       0, and digest 0 runs the generator ladder of a verify with scalar 0
   * - Additions that double or reach infinity through the complete formulas
     - ``ecdsa_verify_sums_p256`` and ``ecdsa_verify_sums_p384``
       (``make test-long``)
     - with z = r d the two ladder results of a verify are equal and their
       sum doubles (OK, accepted by OpenSSL), and with z = -r d they cancel
       and the sum is at infinity (SIG_INVALID, as the model says)
   * - X25519 u-coordinates at or above 2^255 - 19 or with the top bit set
     - ``x25519_u_edges``, ``x25519_low_order``
     - u = p + 2, a random u with bit 255 set and all-ones u agree with the EVP
       derive. u = p + 1 is a point of order 1 and gives RESULT_ZERO
   * - Preemption on a job's last multiplication
     - ``top_preempt_last_mm_aimed``
     - the expiry is placed inside the last multiplication of a C2048 job
       while a job of another tenant waits ready in the other bank. The run
       flag of the job falls after that expiry with ``o_last`` and
       ``o_unfinished`` set, the job never runs again, SWAPS does not count
       it, and both results match the model. Bin
       ``cg_preempt.cp_position.last``. ``top_bounded_wait_final_pmul``
       places two expiries inside the last MM of a C4096 job: 16 cycles after
       its final PMUL is taken the drain parks the PMUL and the job runs again,
       half an MM later the drain issues it and the job never runs again, and
       in both the waiting job of another tenant runs within the bounded wait
   * - DMA error on a preempted job's operand fetch
     - ``top_dma_error_preempted``
     - the read error of the victim's slot reaches the scheduler while the
       monitor events place the victim in standby, it ends with DMA_READ, and
       a job of the other tenant then starts in the victim's slot and is
       correct. Bin ``cg_fault.x_kind_state.dma_read_x_standby``
   * - Abort in the blinding-pair write-back of an RSA CRT sign
     - ``top_rsa_sign_abort_window``, ``top_rsa_sign_abort_pair``
       (``make test-long``)
     - the pair-store monitor, bound into the key store's sequencer port,
       reports the take and the end of every store of a blinding vector, and
       the stop monitor the cycle a stop reaches each sequencer context. The
       queue abort of a C2048 sign is written as the key store ends the first
       half's store of A, and it reaches that half 81 cycles after the take
       of A and 64 cycles before its store of B ends (in
       ``top_rsa_sign_abort_pair`` it is written as that store is taken and
       arrives 9 cycles after the take). The sign ends with ABORTED and an
       untouched output buffer, the half stores A and then B before it
       retires, the other half stores both members or neither, and two
       further signs with the key verify with OpenSSL (in
       ``top_rsa_sign_abort_pair`` a sign with an output write error, then
       one that verifies). The stop of a context between its issue of A and
       of B is not aimed at (``weakness:rsa_abort_window``)
   * - Reset while both banks of a segment are live
     - ``top_reset_both_banks``
     - two C2048 jobs have read their operands into both banks of every
       segment when reset comes. No record or output is written, every
       counter reads 0 from the first cycle after reset, and a job of a third
       tenant in the scrubbed banks is correct
   * - DMA read error while the job runs
     - ``top_fault_states_dma_read_running``
     - a C2048 MODEXP runs once its key constants are in, while its operand
       bursts still come back with a latency of 200 to 2,500 cycles, and with
       the longest slice it keeps its segments. The fault monitor, which takes
       the job state as ``cg_fault`` does, places the SLVERR or DECERR of a
       late burst in running. The job ends with DMA_READ and an untouched
       output buffer, the jobs of two other tenants and one more job of each
       tenant are correct. Bin ``cg_fault.x_kind_state.dma_read_x_running``
   * - DMA read error and failed range check in standby
     - ``top_fault_states_dma_read_standby``, ``top_fault_states_range_standby``
     - the same C2048 MODEXP takes turns with a job of another tenant in the
       other bank on a 256-cycle slice, and the failing burst, or the last
       word of a base at or just above N, arrives after the job has run and
       left its segments. The fault monitor places the read error or the
       failed check of the load in standby, the job ends with DMA_READ or
       RANGE without running again and with an untouched output buffer, and
       the other jobs are correct. Bins
       ``cg_fault.x_kind_state.dma_read_x_standby`` and ``range_x_standby``
   * - Point check that fails in standby
     - ``top_fault_states_point_invalid_standby``
     - a P-256 ECDH with a point off the curve starts at an expiry in the
       bank next to a C2048 MODEXP of another tenant. SLICE, written before
       that expiry, ends the victim's slice 40 to 600 cycles before the time
       to done that a first round measured, moving earlier each round. The
       context reports done with POINT_INVALID while the monitor places it in
       standby, it never runs again, its output buffer is untouched and both
       tenants are served afterwards. Bin
       ``cg_fault.x_kind_state.point_invalid_x_standby``
   * - DMA read error or RANGE while the job writes back
     - none, it cannot happen
     - a job writes back from its first result store (``RV_STORE``), and by
       then every read and every range check of its input is complete. A
       macro-instruction waits until no load into its variables is pending,
       and a TSEL until no load at all is pending (programs document,
       Macro-instructions). MODEXP and RSA_PUB run their TSELs after the base
       and exponent loads and store only at the end. ECDH and X25519 use Qx,
       Qy or u in multiplications and fetch every scalar bit in the ladder
       before the result, and ECDSA_SIGN uses z, k and d in the products of s
       before it stores r and s. ECDSA_VERIFY and KEY_SETUP store no result,
       and RSA_SIGN writes its output through ``RV_GARNER`` after the
       exponentiation of each half. The skipped exponent bits are fetched
       before the windows. Bins ``dma_read_x_writing_back`` and
       ``range_x_writing_back``
   * - Abort or DMA error between a stream request and its load
     - ``top_abort_stream_load``
     - a P-384 ECDH with its key in the buffer is aborted at each of the
       first 100 cycles after its start, once clean and once with SLVERR on
       its first input beat. Every job must write its record within 200,000
       cycles, with ABORTED and an untouched output buffer or with the
       status and output of the model. On the RTL of 419f6b4 the job aborted
       67 cycles after its start (reduced build, seed 1) wrote no record
       (``weakness:isolation_stall``)
   * - Abort around the conversion of the output
     - ``top_abort_output_modexp``, ``top_abort_output_ecdsa``, ``top_abort_output_rsa``
     - a C256 MODEXP on key 89 with an 8-bit exponent, a P-256 ECDSA_SIGN and
       a C2048 RSA_SIGN, each alone at memory latency 10 and SLICE 4,096. A
       reference run finds the first output AW (and for ECDSA that of r and
       of s). Reruns from in-memory checkpoints find the latest abort that
       leaves the output untouched, and CTRL.ABORT is then written in every
       cycle of a 64-cycle window around it. Every run must end OK with the
       model's output or ABORTED with the buffer untouched
   * - Boot load restarted on its error
     - ``boot_restart_dma_error``, ``boot_restart_param_error``
     - a boot load of 280,048 bytes at memory latency 100 with one SLVERR
       beat among the first 200, or with word 207 at 0x0200_000B. No error
       bit may be read with BUSY. A START written as soon as STATUS.BOOT_ERROR
       is seen must show BUSY alone, and the new load must reach READY with
       DONE, after which a MODEXP on key 89 ends OK
   * - Take statuses of every operation and class
     - ``top_fault_states_completion_take``
     - before boot, one descriptor for each opcode (an unknown one included),
       class code 0 to 7 and KEY_SETUP key type ends with NOT_READY when the
       operation-code or key-type table lists the class, with UNSUPPORTED
       when it does not and with MALFORMED for class code 7, an unknown
       opcode or KEY_DELETE with a class field other than 0. A copy with its
       reserved byte set ends with MALFORMED. Every status agrees with the
       model, and the booted engine then runs a key setup and a MODEXP.
       Bins ``cg_completion.x_op_cls_status`` of NOT_READY, UNSUPPORTED and
       MALFORMED
   * - Key checks of the take for every operation and class
     - ``top_fault_states_completion_keys``
     - every operation that names a key, at each class that the table lists,
       ends with KEY_OWNER when it names the C256 MOD key of another tenant
       and with KEY_INVALID when it names a free granule. KEY_SETUP of a MOD
       key at each class ends with KEY_OWNER over that key and with
       KEY_INVALID at handle 100, and KEY_DELETE with KEY_OWNER and
       KEY_INVALID in the same way. Every status agrees with the model, and
       the other tenant's key then serves its MODEXP. Bins
       ``cg_completion.x_op_cls_status`` of KEY_OWNER and KEY_INVALID
   * - Run-time statuses of the short jobs at each class
     - ``top_fault_states_completion_run``
     - MODEXP at C256 to C2048, ECDH, ECDSA_SIGN and ECDSA_VERIFY at C256
       and C384, X25519 and KEY_SETUP of a MOD key at every class end with
       DMA_READ from an error on the first input burst and with ABORTED from
       a queue abort while their operands load. All but X25519 and KEY_SETUP
       end with RANGE from an operand at or above its modulus (a zero nonce
       for ECDSA_SIGN), and MODEXP with an 8-bit exponent also ends with OK
       and with DMA_WRITE from an error on the first output burst. Statuses
       and outputs agree with the model, and no failed job writes its
       output. MODEXP at C3072 and C4096 and RSA_PUB are left out, because
       their key setups would take most of the run
   * - ``cg_completion`` bins that cannot happen
     - none
     - KEY_DELETE has no buffers and no operand (Buffers), so it never ends
       with DMA_READ, DMA_WRITE or RANGE. An abort leaves a KEY_DELETE in the
       head buffer alone, and after admission the delete completes with OK
       (Errors and aborts), so it never ends ABORTED. ECDSA_VERIFY has no
       output buffer and never ends with DMA_WRITE. X25519 clears bit 255 of
       u, accepts u at or above 2^255 - 19 and clamps its scalar, so no
       operand of it is range-checked and it never ends with RANGE. The
       classes that the operation-code table lists for an operation never
       end UNSUPPORTED, except C4096 without ``WDW_HAS_4096`` and X25519
       without ``WDW_HAS_X25519`` (architecture document, Build options).
       This holds for MODEXP at C256 to C3072, RSA_PUB and RSA_SIGN at C2048
       and C3072, the curve operations at C256 and C384 and KEY_DELETE at
       class field 0

Context spill scheduling
------------------------

The spill tests run in the top-level testbench with SPILL_CTRL.ENABLE set,
RECORDS 8 and SPILL_HOLD 1, and with the spill area claimed for SYS_RID, so
that every spill and restore transfer is checked against it. The monitors of
``dv/common/wdw_spill_watch.sv`` read only ports. They report through the
same DPI call as the monitors of ``dv/coverage/wdw_cover_watch.sv``:

* every spill request taken by ``wdw_spill`` with its queue, job, record and
  slots, and every spill done with its ok flag,
* every restore request with its record and new slots, and every restore
  done with its status,
* each rise of ``o_ctx_free`` of ``wdw_seq`` (slot empty and its bank
  zeroized on every segment it held),
* each ``i_flush_valid`` of ``wdw_rev`` with its slot, which clears the
  slot's operand entry,
* each change of ``o_dbg_seg_valid`` or ``o_dbg_seg_queue`` of ``wdw_top``.

After every test the events are checked against these rules:

* No slot of a spill has its run flag rise between the spill request and the
  spill done, and no slot of a restore between the restore request and the
  restore done.
* After every spill with its record written, each of its slots is retired,
  reads free and zeroized and has its operand entry cleared before the next
  job starts in it, and it does not run in between.
* Q_SPILLS, Q_RESTORES and Q_RESTORE_FAILS of every queue of the test, read
  after a statistics clear, equal the spills, restores and failed restores
  that the monitor saw.
* SPILL_STATUS shows no record in use, no WRITE_ERROR and no INTEGRITY once
  every job has ended.

No port shows the bank words of a freed set, the sequencer context
registers, the bit buffer, the parked macro-instruction or the contents of
the operand entry. These are covered only through the results of the jobs
that later use the slot and of the restored job itself.

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Rule (interface specification, Context spill)
     - Test
     - Stimulus and check
   * - A job is neither ready nor eligible from the spill decision until its restore has ended
     - ``top_spill_across_expiries``
     - two tenants each run one C2048 MODEXP (64-bit exponent) on the whole
       ring at SLICE 1,024, and a third tenant's job waits for a bank set.
       Each queue is enabled again after its key setup, so that every
       deficit starts at 0.
       The queue of a spilled job must not appear on the observation outputs
       from its spill request to its restore done, at least one spill must
       span two slice expiries, and every result must match the model
   * - A spilled job is exempt from the ENABLE and QUOTA tests and keeps its queue backlogged
     - ``top_spill_disabled_queue``, ``top_spill_quota_one``
     - the same traffic. In the first, the spilled job's queue is disabled
       as soon as the spill is done, and its record must arrive with the
       model's result and BUSY must fall within 20,000 cycles. In the
       second, every queue has QUOTA 1 and a second descriptor in its ring.
       No job of the spilled queue may start between the spill and the
       restore, and the spilled job must complete first
   * - Every per-slot state outside the bank is in the record and is cleared after every spill
     - ``top_spill_rsa4096_halves`` (full build)
     - a C4096 RSA_SIGN beside another tenant that keeps two C2048 MODEXP
       jobs with 256-bit secret exponents waiting. The sign must be spilled
       at least once after the second read of its input buffer, which starts
       its second half, with a job of the other tenant started in a freed
       slot before the restore. The signature must verify with OpenSSL and
       the other tenant's results must match the model
   * - A job that runs alone is never spilled, and its cycle count is that of Job flow
     - ``top_rsa2048_sign_cycles_spill``, ``top_p256_sign_cycles_spill``
     - at a memory latency of 100 cycles, one sign with ENABLE clear and
       then one with each of two keys with ENABLE set. The three must take
       the same cycles from TAIL to completion record, within 300,000 for
       RSA-2048 and 450,000 for P-256, the signatures must verify with
       OpenSSL, Q_SPILLS must stay 0 and no transfer may reach the spill area
   * - A restore reaches at least 12 bytes per cycle at a memory latency of 100 cycles
     - ``top_restore_rate``
     - the traffic of ``top_spill_across_expiries`` at a fixed latency of 100
       cycles without backpressure. Each restore must read the 66,640 bytes
       of its record, counted from the read bursts in the record's range, and
       reach 12 bytes per cycle from the address handshake of its first read
       to its restore done at the port of ``wdw_spill``
   * - Fair share with spill (Bounds with spill)
     - ``top_fairness_spill`` (seed 1 in make test, seeds 2 to 8 in make test-long), ``top_fairness_small_spill``
     - the mixes of ``top_fairness`` and ``top_fairness_small`` with spill
       enabled. Every share must be within 5 % of its weight share over
       2,000,000 cycles, at least one job must be spilled, and the shares and
       the spills of each queue are printed
   * - Isolation with spill
     - ``top_isolation_spill``
     - the traffic of ``top_isolation``, in which the faulty tenant also
       sends C2048 MODEXP jobs. At least one of them must be spilled, every
       other tenant's result and every status must match the model, and
       aborts meet spilled jobs as they come

In ``.ci/run`` of 223c60e, ``top_spill_across_expiries`` and
``top_restore_rate`` passed, and seed 1 of ``top_fairness_spill`` missed the
5 %, a known issue. The spill tests of ``make test-long`` ran on 26ae174
(results document, section Spill tests of make test-long).
``top_spill_disabled_queue``, ``top_spill_quota_one``,
``top_fairness_small_spill``, ``top_isolation_spill``,
``top_rsa2048_sign_cycles_spill``, ``top_p256_sign_cycles_spill`` and seeds
4 to 8 of ``top_fairness_spill`` passed. Seeds 2 and 3 of
``top_fairness_spill`` missed the 5 %, and ``top_spill_rsa4096_halves`` never
had the other tenant's job in the slot that the sign left, so it did not reach
its case. Both are known issues.

Results
-------

The last whole run of ``make coverage`` was made on commit 1e90c11, before
the context spill: every unit met 90 % of its lines and branches, and 363 of
1,134 covergroup bins were hit, each other bin with a reason.

The figures below come from a partial run on commit 77fb74a, whose
covergroups include those of the context spill. It was made with
``WDW_COVERAGE_REUSE=1`` in several schedules on one full model (the
reduced model was built and not run) and took:

* the 14 spill runs of ``dv/tests/list.txt`` (full build),
* the 10 tests of ``dv/tests/cover_spill.cpp`` (``make test-long``),
* five other runs of ``dv/tests/list.txt``: ``rsa_sign_key_checks``,
  ``top_rsa2048_sign_cycles``, ``ecdsa_verify_p256``, ``top_modexp_edges``
  and ``top_isolation``,
* seven unit testbenches: chan, csr, dma, fetch, fwd, keys and rev.

It did not run the other 103 runs of ``dv/tests/list.txt``, the runs of the
reduced build, or the unit testbenches sched, sched_fairness, seq, spill,
spill_gcm and spill_rate, which were stopped for lack of time. Of the runs
made, ``top_fairness_spill`` and ``top_spill_records`` failed as their known
issues say, and their data is counted.

.. list-table:: Line, branch and toggle coverage per unit (partial run, 77fb74a)
   :header-rows: 1
   :widths: 16 10 10 10 10 10 12 12

   * - Unit
     - Lines
     - Excluded
     - Line %
     - Branch %
     - Toggle %
     - Return lines
     - Return branches
   * - wdw_csr
     - 210
     - 3
     - 100.0
     - 100.0
     - 94.3
     - 0
     - 0
   * - wdw_fetch
     - 196
     - 2
     - 100.0
     - 98.8
     - 77.0
     - 0
     - 0
   * - wdw_dma
     - 170
     - 0
     - 100.0
     - 100.0
     - 88.7
     - 0
     - 0
   * - wdw_sched
     - 762
     - 1
     - 97.0
     - 93.9
     - 42.4
     - 20
     - 9
   * - wdw_keys
     - 523
     - 3
     - 100.0
     - 94.6
     - 75.2
     - 0
     - 0
   * - wdw_fwd
     - 298
     - 6
     - 97.3
     - 100.0
     - 86.5
     - 8
     - 0
   * - wdw_lane
     - 561
     - 1
     - 98.9
     - 98.9
     - 90.2
     - 6
     - 1
   * - wdw_ring
     - 69
     - 0
     - 100.0
     - 100.0
     - 98.7
     - 0
     - 0
   * - wdw_seq
     - 658
     - 277
     - 95.0
     - 96.6
     - not measured
     - 0
     - 0
   * - wdw_rev
     - 614
     - 7
     - 93.0
     - 98.4
     - 86.6
     - 32
     - 0
   * - wdw_spill
     - 330
     - 0
     - 100.0
     - 99.2
     - not measured
     - 0
     - 0
   * - memories
     - 3
     - 0
     - 100.0
     - 100.0
     - 100.0
     - 0
     - 0
   * - packages
     - 141
     - 19
     - 67.4
     - 66.7
     - not measured
     - 32
     - 2
   * - wdw_top
     - 61
     - 0
     - 100.0
     - 96.2
     - not measured
     - 0
     - 2

Every unit meets 90 % of its lines and branches in this run. wdw_spill is
reported as a unit of its own. The packages group is not held to the target,
as before. Uncovered are two spill lines of wdw_sched, each listed with its
missing case in ``dv/coverage/exclusions.txt``, and 25 lines of
``wdw_prog_pkg`` (program words and builders of the X25519, ECDH slot and
C4096 RSA_CRT setup programs) that the runs left out have no listed reason.
These lines were covered in the whole run of 1e90c11, so the partial run
does not show whether they still are.

Of the 233 bins of the spill covergroups, 153 were hit. Of the 80 not hit, 58
are unreachable and 20 are open: the spill and restore of a key setup of
C256 to C1536, of an RSA_SIGN of C3072 or C4096, of a P-384 ECDH, a P-256
ECDSA_VERIFY and a C384 MODEXP, an expiry that finds no key ready and a
reset before the key is ready. The other two are reached by tests that did
not run. Each has its reason in ``dv/coverage/holes.txt``. Of all 1,367 bins 255 were hit, and the bins
of the other covergroups not hit are mostly reached by the runs that were
left out.

Unit testbenches
----------------

A unit testbench lives in ``dv/unit/<unit>``. Its ``run.sh`` takes a build
folder, verilates the unit with ``-Wall``, ``--assert`` and
``rtl/lint/waivers.vlt``, and runs the C++ testbench from random initial state
(``+verilator+rand+reset+2``) on fixed seeds. The script fails when the build
or a check fails, and ``dv/run_suite.sh`` reports it as ``unit/<unit>`` in
``make test``. ``dv/unit/sched_fairness`` runs each of its eight seeds in a
process of its own and reports them as ``unit/sched_fairness/seed1`` to
``unit/sched_fairness/seed8``. An entry of ``dv/tests/known_issues.txt``
quotes the parts of the FAIL line that it excuses, among them every assertion
that stops the run, so any other failure of the same test, case or proof fails
the run, and a proof is excused only while its verdict is UNKNOWN.

wdw_spill_gcm unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/spill_gcm`` drives the AES-256-GCM engine of the context spill alone
and checks it against OpenSSL's EVP interface (``EVP_aes_256_gcm`` with a
12-byte IV and a 16-byte tag). Each message is predicted before it starts. In
encryption the expected output blocks and tag are OpenSSL's ciphertext and
tag. In decryption the expected blocks are OpenSSL's plaintext, and the tag is
that of encrypting this plaintext again, which must give the input back. When
the engine's tag has been taken, OpenSSL also decrypts the engine's ciphertext
(its input in decryption) with that tag, and the tag must verify and the
plaintext must come back. The reference itself is checked first against the
AES-256 example of FIPS 197, Appendix C.3, and against test cases 13 to 16 of
the GCM specification (McGrew and Viega, *The Galois/Counter Mode of
Operation*), typed into the testbench.

The testbench checks these rules in every cycle:

* ``o_start_ready`` is 0 while ``o_key_ready`` is 0, and from the cycle after
  a start handshake up to and including the tag handshake of that message.
* ``o_key_ready`` is 0 after reset until a key is loaded, and in the cycle
  after ``i_key_valid``, and it falls only after a key load.
* An output block is valid only when more input blocks than output blocks have
  been taken, so no block is lost, duplicated or reordered, and every block is
  compared with the expected one in input order.
* ``o_tag_valid`` is asserted only after the last output block of the message
  was taken in an earlier cycle.
* A waiting output block or tag keeps its valid asserted and its data
  unchanged.
* No input block is taken before the start handshake of its message.
* ``o_start_ready`` and ``o_in_ready`` are 0 in every cycle of a reset.

Inputs whose valid is 0 carry random data, and ``i_key`` carries random data
outside the cycle of ``i_key_valid``. A key is loaded only when no message is
open, because a load during a message is not defined.

.. list-table:: Cases of the wdw_spill_gcm testbench
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Stimulus and check
   * - no start before a key
     - a start held for 200 cycles after reset with no key, then the key
       loaded while the start still waits, and the message under that key
   * - FIPS 197 C.3 key
     - the key and plaintext block of Appendix C.3 in one encryption, and the
       C.3 ciphertext block decrypted
   * - GCM test cases 14 and 15
     - their key, IV and plaintext with a 16-byte AAD, each way. The output
       blocks are compared with the blocks typed from the specification,
       because the ciphertext does not depend on the AAD, and the tags with
       OpenSSL. The tag of test case 15 must change with the AAD
   * - lengths
     - random key, IV, AAD and data of 1, 2, 15, 16, 17 and 255 blocks, each
       encrypted and decrypted
   * - 64 KB records under backpressure
     - 4,096 blocks each way with random valid gaps on the start and the input
       and random ready gaps on the output and the tag
   * - throughput
     - 4,096 blocks with every valid and ready held at 1. From the first input
       handshake to the last output handshake the message may take at most
       4,096 cycles plus the latency (first input to first output) plus 4
   * - back-to-back messages
     - 40 messages of 1 to 8 blocks, each start offered while the previous
       message runs
   * - random gaps and early offers
     - 60 messages of 1 to 40 blocks with random gaps on every port, and the
       next start and first input block offered before the previous tag has
       been taken
   * - long stalls
     - 12 messages of 1 to 300 blocks with the input valid and the output and
       tag readies each on and off for random stretches of 1 to 200 cycles,
       so that the engine fills up
   * - ready after valid
     - 20 messages with ``i_out_ready`` and ``i_tag_ready`` asserted only 0
       to 3 cycles after their valid, so an output that waits for its ready
       hangs the run
   * - new key after messages
     - one 17-block message under a key, under a second key and under the
       first key again. The tag must change and then return
   * - start during key expansion
     - a new key, with starts offered from the cycle after ``i_key_valid``
   * - reset in mid message
     - four resets of 1 to 3 cycles inside a 255-block message under gaps,
       each followed by a new key in the first cycle after reset (twice with a
       start offered in the same cycle) and a message under it
   * - reset with the tag waiting and during key expansion
     - a reset while a tag waits, and a reset four cycles after a key load
       with every valid (``i_key_valid`` among them) asserted in its three
       cycles. Then a start is held for 300 cycles with no key, and a key load
       and two messages follow
   * - 65,535 blocks
     - the longest message, every bit of ``i_start_blocks`` set, decrypted at
       full rate

Every case has its own cycle limit, a key load must end within 2,000 cycles,
and the whole run stops at 2 million cycles. Each of them fails the run. A
case that leaves a message open is followed by a reset and a reload of its
key, so that the later cases still run. The stimulus comes from one
``std::mt19937_64`` seeded with 20261222 (``+seed=`` selects another).

Every case passed on the engine of commit 10fccc0, with the default seed and
with ``+seed=1`` to ``+seed=4``. The run of the default seed gave these
figures.

.. list-table:: wdw_spill_gcm figures on 10fccc0 (``dv/unit/spill_gcm``)
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - ``i_key_valid`` to ``o_key_ready``
     - 31 cycles
   * - start handshake to first input handshake, no gaps
     - 15 cycles
   * - first input handshake to first output handshake (latency)
     - 1 cycle
   * - 4,096 blocks, first input handshake to last output handshake
     - 4,097 cycles
   * - last output handshake to tag handshake
     - 3 cycles
   * - simulated cycles of the whole run
     - 99,195
   * - build and run, two compile jobs on the shared machine
     - 50 s wall, of which 12 s simulation

wdw_spill unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/spill`` drives wdw_spill with its GCM engine through its ports. C++
models stand in for its peers:

* the sequencers' context port, which holds 36 random words per slot, sends
  a saved context at one word per cycle for the four register words and one
  every four cycles for the bit-buffer words, and records the loaded words
  with their slot and generation,
* the spill transfer client, which keeps the bank memories of every segment,
  bank, lane and address, answers each ``XF_READ`` on its segment 5 to 8
  cycles after the request is taken (a delay per segment, drawn again for
  each job, in order on each segment), writes each ``XF_WRITE``, and puts responses of source
  ``XS_FWD`` with random data on idle buses,
* the operand entry port of wdw_rev, which sends 32 beats from 3 cycles after
  a read request and records the loaded beats, word count and fresh flag,
* the ``WR_SPILL`` client, which writes the beats into a host memory model
  and ends the request 20 to 80 cycles after its last beat, with the error
  flag when a case injects one,
* the ``RD_RESTORE`` client, which follows the rules of wdw_dma (bursts of at
  most 16 beats, at most eight in flight, one every second cycle, room in a
  128-beat buffer reserved for each, each beat delivered four cycles after
  its R), with a memory latency of 40 cycles, 100 in the rate case, and an
  error from a chosen beat to the last.

The entropy words come from the testbench, so the testbench knows the key.
A monitor bound into wdw_spill reads ``mon_spill_start``, ``mon_spill_iv``
and ``mon_tag`` and their records. Outside the rate case the peers' readies
are random.

After every spill the record in host memory is decrypted with OpenSSL's
``EVP_aes_256_gcm`` under the key of the entropy words, the IV of the
monitor's counter value and the identity block built from the request. The
tag must be the monitor's tag and the plaintext must equal the state of the
models, laid out as the interface document gives it (Context spill, Record
layout). After a restore the words loaded into the new slots, the operand
beats, word count and fresh flag and the bank words of the new slot's
segments must give the same plaintext again, and every context word must
carry the generation of the request. The record sizes of the interface
document's table are checked against the testbench's layout first.

.. list-table:: Cases of the wdw_spill testbench
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Stimulus and check
   * - reset and key draw
     - after reset, no ready on the entropy port and no request taken with
       every valid asserted, status 0, no word taken during a 20-cycle scrub,
       ``o_ent_owned`` low after the fourth word and KEY_READY within 100
       cycles of it
   * - RECORDS
     - ``o_record_free`` is 0x07 with RECORDS 3 and 0xff with 8
   * - classes and programs
     - a C256 P-256 ECDH, a C256 X25519, a C384 MODEXP, a C1024 MODEXP, a
       C1536 KEY_SETUP of a MOD key, a C2048 RSA_SIGN (two sections), a C3072
       KEY_SETUP of an RSA_CRT key (two sections), a C2048 MODEXP, a C4096
       RSA_SIGN (one section) and a C4096 MODEXP, each spilled and restored
       into another bank or segment pair, with its event, in-use bit and
       generation
   * - flipped bit
     - one ciphertext bit of a C1024 record flipped in host memory: restore
       ends CONTEXT_INVALID, INTEGRITY is set, the record is freed and
       ``SPE_RESTORE_FAIL`` is counted
   * - status bits
     - a W1C write of INTEGRITY held until the cycle in which a failed
       restore sets it leaves it set, a write of WRITE_ERROR leaves
       INTEGRITY, and a later write clears it
   * - replay and swap
     - a record saved, restored, spilled again into the same record and
       replaced by the saved copy, and two records of the same size swapped:
       each restore ends CONTEXT_INVALID
   * - read error
     - an error from a random beat on: DMA_READ without INTEGRITY, after the
       last beat, record freed
   * - write error
     - an error on the spill write, with a WRITE_ERROR clear written until
       the done: spill done not ok, WRITE_ERROR set, the record in use until
       the done and free after it, no event
   * - eight records
     - all eight records held at once, then restored in the reverse order
   * - reset in mid transfer
     - a reset 500 cycles into a spill and one 800 cycles into a restore,
       each followed by a new key: the records are gone, the counter starts
       at 0 again, and the same context gives other ciphertext under the new
       key, which restores
   * - request order
     - a restore request raised during a spill and a spill request a cycle
       later: the restore is taken first
   * - spill counter
     - two spills in a row take counter values one apart
   * - restore rate (``dv/unit/spill_rate``)
     - a C2048 MODEXP and a C256 ECDH record restored with every ready held
       high and a memory latency of 100 cycles, 12 bytes per cycle required

Every transfer must end within 200,000 cycles. Every spill transfer is
checked for source ``XS_SEQ``, both halves enabled, a segment mask of its own
segment and an address inside the bank. The stimulus comes from one
``std::mt19937_64`` seeded with 20261223 (``+seed=`` selects another).
``make test`` runs the default seed. Every case passed with the default seed
and with ``+seed=1`` to ``+seed=3`` on eb0686a, before the per-segment spill
client (f54eb5b) and the restore that waits for the tag (b18a303).

.. list-table:: wdw_spill figures (``make test``, ``dv/unit/spill`` and ``dv/unit/spill_rate``)
   :header-rows: 1
   :widths: 50 32 18

   * - Figure
     - Value
     - Commit
   * - fourth entropy word to KEY_READY
     - 33 cycles
     - 04d8edf
   * - C2048 MODEXP restore, 66,640 bytes, latency 100
     - 4,285 cycles, 15.55 bytes per cycle
     - 9efee42
   * - C2048 MODEXP spill, 66,640 bytes
     - 4,356 cycles, 15.30 bytes per cycle
     - 9efee42
   * - C1024 MODEXP restore, 33,872 bytes, latency 100
     - 2,237 cycles, 15.14 bytes per cycle
     - 9efee42
   * - C256 ECDH restore, 16,720 bytes, latency 100 (one segment)
     - 2,141 cycles, 7.81 bytes per cycle
     - 9efee42
   * - restore reads in flight at the peak
     - 8
     - 04d8edf
   * - simulated cycles of ``dv/unit/spill``
     - 239,613
     - 989d211
   * - simulation of ``dv/unit/spill`` on the shared machine
     - 3.5 s
     - eb0686a

Mutants 53 to 56 of ``dv/mutants.tsv`` lie in wdw_spill outside the cipher
and are killed by this testbench.

The rates above were measured with the sequencers' spill client taking one
transfer per segment bus in a cycle, and the restore meets the 12 bytes per
cycle of the interface specification. The testbench uses models of wdw_seq,
wdw_rev and wdw_dma, and a restore beside job reads on the DMA unit is not
run here. The unit at the top level is exercised by the top-level spill
tests of make test.

Context spill tests
-------------------

The top-level tests of ``dv/tests/spill_records.cpp`` check the spill
records, the spill errors and the security rules of the interface
specification, section Context spill. A monitor (``dv/coverage/wdw_spill_check.sv``)
is bound into wdw_spill. It reads the unit's entropy, request and done ports
and the monitor signals of the units document (wdw_spill, Monitor signals),
and reports them to the test through the DPI call ``wdw_spill_check_event``.
The test takes the spill key from the four entropy words that pass while
``o_ent_owned`` is high and checks that they are the first four words the
entropy port gave after reset. A test that needs the monitor fails when it
has reported no key. Every test boots from reset (``boot`` in the list),
because the key is drawn before the boot snapshot is taken.

At each tag store the test reads the record from host memory, decrypts its
first two blocks in counter mode to find the job by the buffer addresses of
context word 1, and then decrypts the whole record with OpenSSL's
``EVP_aes_256_gcm`` under the IV of the spill start, the tag of the tag store
and the identity block built from the test's own descriptor and queue. The
record check then requires:

* a matching tag, and a length equal to the Record size table's figure for the
  job, which must also equal the sum of its sections,
* an IV equal to the number of spills started under the key before it, the
  abandoned ones included,
* the job fields of context word 0 (segment mask of the section's shape,
  class, operation, queue, tenant, requester ID, descriptor flags, key handle,
  exponent length, system job 0) and the buffer addresses of context word 1,
* zero in the unused bits of context words 0, 2 and 3, in the blinding, last
  macro-instruction and failure bits of word 0, in its end status for a job of
  one section, in every bit-buffer entry at or above the written count, in
  the unused bits of the operand status and in every operand beat at or past
  the word count divided by four,
* each byte of the record written exactly once by the spill, nothing written
  past the record or outside the area, and each byte read exactly once by
  its restore, all with the SYS_RID that stood at the start of the transfer.

At the end of a test no bank word of any record may be found in host memory
outside the spill area, at any byte offset. Words whose halves are equal or
whose either half is below 2^16 are left out of that search, because such a
value can be held in clear by the host for other reasons. Q_SPILLS,
Q_RESTORES and Q_RESTORE_FAILS of every queue of the test must equal the tag
stores and the restore outcomes that the monitor reported. Every result of a
job that ends OK is checked against the reference model, and RSA_SIGN, ECDH
and X25519 results also against OpenSSL.

The loads use SLICE 1,024, QUANTUM 256 and SPILL_HOLD 1, so that every
resident job of a reserved bank set is overdrawn at the next expiry. Every
queue has QUOTA 1 and the loads hold more whole-ring jobs than there are
whole-ring bank sets, so a waiting queue has no resident job of its own and
keeps the positive D that holds its reservation until the expiry. Loads in
which each queue had several jobs in flight gave no spill at all, because
the waiting head's own resident job drove its D to 0 first.

The tamper and enable-clear tests use a denser load: C256 MODEXP jobs on
system key 89 from 11 queues of different tenants, SLICE 256 and QUANTUM 256,
so that late jobs force spills within a few hundred thousand cycles. A
record is also checked for bank words that are all zero, which a bank
cleared under a resident job would leave. A bit-buffer count above 64 is
reported at the end of the test rather than at the tag store, so that a run
reaches its later checks. ``top_spill_sys_rid`` passed on 26ae174.
``top_spill_abort`` and ``top_spill_reset`` have not yet shown their rule, and
``top_spill_records`` has not shown the C256 MODEXP record (known issues).

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - Rule and stimulus
     - Not shown
   * - ``top_spill_records``
     - record layout, cipher and identity of MODEXP C2048 and C256, RSA_SIGN C2048 (two sections), ECDH P-256 and X25519 records, on six queues. Fails when any of these kinds was never spilled
     - records of the other classes, of ECDSA, RSA_PUB and key setups, and bank words that the search leaves out
   * - ``top_spill_disabled``
     - with SPILL_CTRL.ENABLE at 0 no transfer reaches the area, IN_USE stays 0 and no spill starts, under the load of the spill tests
     - that cycle counts equal those of a build without spill
   * - ``top_spill_write_error``
     - SLVERR on every spill write until a spill is abandoned: no tag stored, WRITE_ERROR set, no spill start for 12 slices while it is set, spills again after its W1C, every job OK
     - DECERR, and an abandoned spill of a split job
   * - ``top_spill_restore_error``
     - SLVERR on one beat of the first stored record: that job ends DMA_READ with its output untouched, the others OK, Q_RESTORE_FAILS counts it
     - DECERR, and a split job
   * - ``top_spill_tamper_flip``
     - one ciphertext bit of the first stored record flipped: CONTEXT_INVALID for that job, INTEGRITY set and cleared by W1C, Q_RESTORE_FAILS, the other jobs OK
     - a flip placed in a chosen block
   * - ``top_spill_tamper_replay``
     - with RECORDS 1 and four C256 MODEXP jobs on each of 11 queues at SLICE 256, the first ciphertext of a job written back over its second spill into the same record: that job ends CONTEXT_INVALID, every other result matches the model and every later record holds bank data
     - a replay under another record number
   * - ``top_spill_tamper_swap``
     - two held C256 MODEXP records of jobs of different tenants exchanged whole: both jobs end CONTEXT_INVALID, every other result matches the model, and a record of another job is stored after the failed restores with bank data that is not all zero
     - records of the other classes
   * - ``top_spill_tamper_swap_shapes``
     - the same with a C256 and a C1024 MODEXP record, so that each restore is given a bank set of another shape than its record names
     - a C2048 record
   * - ``top_spill_abort``
     - CTRL.ABORT of the queue of the first spilled job as its tag is stored, and of the queue of the next spill request as it is taken: its jobs end ABORTED with their outputs untouched, the spilled record is not restored, IN_USE reaches 0
     - an abort that meets a restore, and the counters, which the test leaves unchecked
   * - ``top_spill_enable_clear``
     - ENABLE cleared 24 cycles after every slice expiry that finds no record in use, IN_USE polled until it reads 0, SPILL_BASE moved to a second area and ENABLE kept clear for 2,000 cycles: no spill transfer in that time and none into a released area, and at least one clear meets a spill decided at its expiry
     - a clear while records are held
   * - ``top_spill_reset``
     - reset while a record is held, with fixed memory timing: IN_USE, WRITE_ERROR and INTEGRITY read 0 after the scrub, a new key is drawn, and the first record of the same load after the reset holds the same plaintext under different ciphertext
     - WRITE_ERROR and INTEGRITY set before the reset, and a reset during a restore
   * - ``top_spill_sys_rid``
     - SYS_RID changed after the first tag store: every spill write and restore read carries the value that stood at its start, Q_SPILLS and Q_RESTORES count
     - a change in the middle of a spill or restore

``top_spill_records``, ``top_spill_write_error``, ``top_spill_restore_error``,
the four tamper tests, ``top_spill_enable_clear``,
``top_spill_across_expiries``, ``top_restore_rate`` and seed 1 of
``top_fairness_spill`` run in ``make test``. The other spill tests run in
``make test-long``. In ``.ci/run`` of 223c60e every spill test of
``make test`` passed except ``top_spill_records``, whose load no longer
spills a C256 MODEXP job, and ``top_fairness_spill``. Both are known issues.
The same spill tests ran in ``.ci/run`` of 26ae174 with the same verdicts.

The tests of ``dv/tests/cover_spill.cpp`` reach the spill covergroups that
the tests above leave open. They use the same record checks and run in
``make test-long``. Every job that ends is checked against the reference
model, and a job of an aborted queue may instead end ABORTED with its output
buffer untouched. Register accesses during a load are made cycle by cycle
through the record checker, because a spill event handled only after the
access would have its transfers missed.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - Rule and stimulus
     - Not shown
   * - ``cover_spill_curves``
     - ten one-segment jobs of ten tenants at SLICE 256 (ECDSA_SIGN, ECDSA_VERIFY, ECDH and MODEXP at C384 and C256, two X25519), keys in the buffer or system keys: records checked, every result as the model says, and at least one spill
     - which of the operations is spilled, which the covergroups show
   * - ``cover_spill_c1024``, ``cover_spill_c1536``, ``cover_spill_c2048``, ``cover_spill_c3072``, ``cover_spill_c4096``
     - three whole-ring (five two-segment) MODEXP jobs of one tenant with 128-bit exponents on queues of QUOTA 1, a KEY_SETUP of a second MOD key of the class and, at C2048 to C4096, two RSA_PUB jobs with a 64-bit public exponent, beside four C256 jobs. The same checks
     - RSA_SIGN at C3072 and C4096
   * - ``cover_spill_enable_toggle``
     - the C256 load of the tamper tests with SPILL_CTRL.ENABLE cleared and set again every 200 to 6,200 cycles without waiting for IN_USE. The same checks, IN_USE reaches 0 at the end, and at least one clear meets a record in use
     - a move of the area
   * - ``cover_spill_aborts``
     - the same load, with CTRL.ABORT of the queue of the first spilled job, of a queue whose spill request is taken and of a queue whose record's restore request is taken. The jobs of those queues end ABORTED with their outputs untouched or as the model says, and all three aborts must find their event
     - the counters, which the test leaves unchecked
   * - ``cover_spill_reset_transfers``
     - the same load twice, with a reset during a restore after a flipped record has set INTEGRITY, and a reset 200 cycles after the first spill start, then the load a third time to its end. After each reset SPILL_STATUS reads 0 but KEY_READY and the key differs from every earlier one
     - a reset with WRITE_ERROR set

Built with the RTL of 79a2d7a and the tests of 26ae174 (full build without
the profile, seed 1), ``top_spill_tamper_swap`` stops on ``a_load_shape``,
``top_spill_tamper_replay`` gets an all-zero MODEXP output,
``top_spill_enable_clear`` sees a spill write after IN_USE read 0, the three
``top_abort_output`` tests see ABORTED with the output written, and both
``boot_restart`` tests read an error bit with BUSY and start no new load.
All eight pass on the RTL of 223c60e.

Gate-level replay
-----------------

The synthesized netlists of the lane, the ring segment, the scheduler and
the DMA unit run a top-level test at gate level. The top-level testbench is
built once more with ``dv/common/wdw_gate_record.sv`` bound to the lane, the
ring segment, the scheduler and the DMA unit
(``dv/unit/<unit>/gate/record.sv``). One instance of each writes its inputs
and outputs as sampled at every rising clock edge: lane 0, ring segment 0,
the scheduler and the DMA unit. ``dv/common/gate_record.sh`` makes this
build and runs ``modexp_basic`` with seed 1. The test boots from reset
without a boot snapshot, so the recording begins where the netlist does. The
build is not part of ``make test``.

``dv/unit/<unit>/gate/tb_replay.v`` applies the recorded inputs to the
unit's netlist in Icarus, with the ASAP7 cell models and the macro models of
``dv/common/macros``, starting from X. The inputs of a cycle are applied at
the falling edge, and the outputs are compared 100 ps before the next rising
edge in every cycle from the first one after reset. The checker is
``dv/common/gate_replay.v``, and its rules are:

- A known output bit must equal the recording.
- An unknown bit fails on a valid, ready or state output, and on a payload
  while its valid is high. Other unknown bits are counted.
- The replay fails when no cycle is compared or when no cycle carries a
  transfer.

``syn/gate.sh`` runs the replay after the reset check, so ``make gate-<unit>``
and ``make pnr-<unit>`` run both. It makes the recording again when the
recording is older than the RTL or the testbench sources.

The netlists simulate at about 80 (scheduler) to 2,000 (ring segment) cycles
per CPU second, so the lane, the scheduler and the DMA unit replay the first
140,000 cycles of the test. That window holds the scrub, the boot table load,
the system-key jobs and the first MODEXP jobs, whose output and completion
writes reach the DMA unit from cycle 138,823. The ring segment replays the
whole test. ``GATE_CYCLES`` sets another window.

.. list-table::
   :header-rows: 1

   * - Unit
     - A cycle with a transfer
   * - lane
     - ``o_xfer_rsp_valid`` or a value injected on the ring
   * - ring segment
     - a valid value at the ring exit or in the broadcast to lane 0, or ``o_xfer_rsp_valid``
   * - scheduler
     - ``o_admit_valid``, ``o_job_start_valid`` or ``o_cpl_valid``
   * - DMA unit
     - a read return (``o_rd_valid``) or a write response (``o_wr_rsp_valid``)

The replays below ran on the synthesized netlists (``make synth-<unit>``,
``1_2_yosys.v``) of the RTL of commit 79a2d7a, with the benches of 97c1c74.
The routed netlists were not replayed. The two spill cipher blocks keep their
known-answer benches and have no replay, because ``modexp_basic`` makes no
spill and the first spill of the spill tests comes long after a window that
Icarus can run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Window (cycles)
     - Compared
     - With a transfer
     - Unknown payload bits, summed over cycles
     - Result
   * - lane
     - 42,803
     - 140,000
     - 139,992
     - 143
     - 503,210
     - passed
   * - ring segment
     - 5,288
     - 166,711
     - 166,703
     - 28,647
     - 0
     - passed
   * - scheduler
     - 62,633
     - 140,000
     - 139,992
     - 10
     - 32,027,866
     - passed
   * - DMA unit
     - 33,964
     - 140,000
     - 139,992
     - 67,095
     - 95,010,744
     - passed
