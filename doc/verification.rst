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
``dv/coverage/short_list.txt``. The schedule uses ``JOBS`` cores. The full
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
  from reset instead of from a boot snapshot, and a test that restores a
  saved model (``top_rsa_sign_abort_pair``) fails in this build. A boot takes
  about 136,000 cycles.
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
``default`` arm shows as an uncovered line.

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
result variable is counted normally. Some other functions with runtime callers
(``cls_bytes``, ``cls_channels``, ``decode_opcode``) also record no hit in
their bodies. These lines stay counted as missing-test, and their reason
begins with "no test is missing". The report counts the uncovered ``return``
items and ``if`` branches of each unit in its columns Return lines and Return
branches. The ``set_open`` arms for two and four segments read 0 although
``rsa_pub_2048`` places jobs that need all four segments. The cause is not
known, so they stay counted as well.

A line that only one build elaborates has coverage points in that build's
runs alone, and the merged data counts it once.

Covergroups
-----------

``dv/coverage/wdw_cover.sv`` is bound to ``wdw_top`` and
``dv/coverage/wdw_cover_preempt.sv`` to every ``wdw_seq_ctx``. They read the
scheduler, fetch and sequencer signals named in ``wdw_cover_bind.sv`` and are
never part of the RTL file lists.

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

Verilator's ``get_coverage()`` returns 0 and it ignores ``binsof``, so the
covergroups have no ignore bins. The report reads the bins from the data file
and gives each hole the reason listed for it in ``dv/coverage/holes.txt``, or
says that no run of the list reaches it.

Corner cases
------------

Each corner case that the requirements name is reached by the tests below.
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
     - ``top_modexp_edges`` (C256 to C1536), ``top_modexp_edges_large``
       (C2048, C3072), ``top_modexp_edges_c4096``, ``rsa_sign_edges_2048``,
       ``rsa_sign_edges_3072``, ``rsa_sign_edges_4096``
     - the moduli are built at the lowest and the highest bit length of the
       class. MODEXP of N - 1 and of a random base is checked against
       ``BN_mod_exp`` and base N against RANGE, and the RSA_SIGN results of
       both keys against OpenSSL
   * - Scalar 0 and n - 1
     - ``ecdh_scalar_edges``, ``ecdh_p256_buffer``,
       ``ecdsa_sign_edges_p256``, ``ecdsa_sign_edges_p384``,
       ``ecdsa_verify_sums_p256``, ``ecdsa_verify_sums_p384``
     - scalars 0 and n end with RANGE from the buffer and at key setup, n - 1
       agrees with the EVP derive, d = n - 1 signs a digest that reduces to
       0, and digest 0 runs the generator ladder of a verify with scalar 0
   * - Additions that double or reach infinity through the complete formulas
     - ``ecdsa_verify_sums_p256``, ``ecdsa_verify_sums_p384``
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
       ``cg_preempt.cp_position.last``
   * - DMA error on a preempted job's operand fetch
     - ``top_dma_error_preempted``
     - the read error of the victim's slot reaches the scheduler while the
       monitor events place the victim in standby, it ends with DMA_READ, and
       a job of the other tenant then starts in the victim's slot and is
       correct. Bin ``cg_fault.x_kind_state.dma_read_x_standby``
   * - Reset while both banks of a segment are live
     - ``top_reset_both_banks``
     - two C2048 jobs have read their operands into both banks of every
       segment when reset comes. No record or output is written, every
       counter reads 0 from the first cycle after reset, and a job of a third
       tenant in the scrubbed banks is correct

Results
-------

The figures below come from one coverage model of the full build and the
steps of ``make coverage`` (``dv/coverage/run.sh``) run one at a time: the
top-level runs listed under Runs, taken from ``dv/coverage/short_list.txt``,
and the unit testbenches ``csr``, ``dma``, ``fetch``, ``fwd``, ``keys``,
``rev`` and ``sched``. Their data files were merged with
``verilator_coverage --write``, and the table was produced by
``dv/coverage/report.py`` on that merged file with the exclusions as
committed. ``make coverage`` itself was not run to its end. The rest of the
short list, the whole ``dv/tests/list.txt``, the unit testbenches ``chan``,
``sched_fairness`` and ``seq`` and the reduced build were not run, so every
figure is a lower bound. The target fails in ``wdw_keys`` and ``wdw_seq``. The
packages are marked under target in the report but are not held to it. Lines
is the number of counted lines, and Excluded the number of uncovered lines
listed as unreachable. The reasons were found by reading the sources that
``verilator_coverage --annotate`` writes from the same merged file.

.. list-table:: Line, branch and toggle coverage per unit
   :header-rows: 1
   :widths: 16 12 12 12 12 12 12

   * - Unit
     - Lines
     - Excluded
     - Line %
     - Branch %
     - Toggle %
     - Source
   * - wdw_csr
     - 174
     - 3
     - 100.0
     - 100.0
     - 93.1
     - unit testbench and top level
   * - wdw_fetch
     - 193
     - 2
     - 100.0
     - 100.0
     - 75.5
     - unit testbench and top level
   * - wdw_dma
     - 126
     - 0
     - 100.0
     - 100.0
     - 84.1
     - unit testbench and top level
   * - wdw_sched
     - 447
     - 0
     - 91.5
     - 88.3
     - 16.0
     - unit testbench and top level
   * - wdw_keys
     - 491
     - 6
     - 81.1
     - 80.5
     - 66.0
     - unit testbench and top level
   * - wdw_fwd
     - 296
     - 6
     - 97.3
     - 99.0
     - 86.0
     - unit testbench and top level
   * - wdw_lane
     - 546
     - 1
     - 98.9
     - 95.4
     - not measured
     - top level
   * - wdw_ring
     - 62
     - 0
     - 95.2
     - 100.0
     - not measured
     - top level
   * - wdw_seq
     - 367
     - 227
     - 88.3
     - 77.5
     - not measured
     - top level
   * - wdw_rev
     - 586
     - 7
     - 92.7
     - 98.3
     - 85.7
     - unit testbench and top level
   * - memories
     - 3
     - 0
     - 100.0
     - 100.0
     - 100.0
     - unit testbench and top level
   * - packages
     - 141
     - 19
     - 63.1
     - 66.7
     - not measured
     - top level
   * - wdw_top
     - 34
     - 0
     - 100.0
     - 100.0
     - not measured
     - top level

Every uncovered line has a listed reason. The counted uncovered lines split as
follows:

.. list-table:: Counted uncovered lines per unit
   :header-rows: 1
   :widths: 20 20 20 40

   * - Unit
     - Test missing
     - Not recorded
     - Missing tests
   * - wdw_sched
     - 18
     - 20
     - queue abort of a key-setup head holding a key mark, key setup or delete
       of a key in use, RSA_SIGN
   * - wdw_keys
     - 15
     - 78
     - key-setup handle above granule 95, key setup over a key still busy,
       DMA error on a key blob, bad key blobs (``key_setup_rsa_crt_bad``)
   * - wdw_fwd
     - 0
     - 8
     -
   * - wdw_lane
     - 0
     - 6
     -
   * - wdw_ring
     - 0
     - 3
     -
   * - wdw_seq
     - 35
     - 8
     - RSA_SIGN (``rsa_sign_2048``), RSA_CRT key setup with a q half and at
       C4096 (``key_setup_rsa_crt``)
   * - wdw_rev
     - 11
     - 32
     - key setup and job finishing together, abort during a forward-port
       stream, a stream that ends mid-beat
   * - packages
     - 0
     - 52
     -

Not recorded means a line of a function whose callers run, which reads 0 in
this Verilator build as described under Units and lines. The missing tests of ``wdw_seq`` are all on
the RSA_SIGN and RSA_CRT paths. The ``seq`` unit testbench, read but not run,
has no RSA_SIGN job and runs its RSA_CRT key-setup halves at C1024 in the p
context of segment 0 only, so it reaches none of these lines. Of the 227
excluded lines of ``wdw_seq``, 224 are the instruction builders of
``wdw_prog_pkg``, which only build the program ROM at elaboration.

Of the 1,134 covergroup bins, 119 are hit, 697 are holes with a
reason in ``dv/coverage/holes.txt`` and 318 are holes that no run above
reaches. The open holes of ``cg_fault`` and ``cg_preempt`` are listed below.
The open holes of ``cg_completion`` are mostly operations and statuses of the
tests that were not run, and ``$(BUILD)/coverage/report.txt`` lists each of
them. No test has yet been written for a hole.

* ``cg_fault.x_kind_state.abort_x_loading``
* ``cg_fault.x_kind_state.abort_x_writing_back``
* ``cg_fault.x_kind_state.dma_read_x_admission``
* ``cg_fault.x_kind_state.dma_read_x_running``
* ``cg_fault.x_kind_state.dma_read_x_standby``
* ``cg_fault.x_kind_state.dma_read_x_writing_back``
* ``cg_fault.x_kind_state.key_invalid_x_loading``
* ``cg_fault.x_kind_state.key_invalid_x_running``
* ``cg_fault.x_kind_state.key_invalid_x_standby``
* ``cg_fault.x_kind_state.key_invalid_x_writing_back``
* ``cg_fault.x_kind_state.point_invalid_x_loading``
* ``cg_fault.x_kind_state.point_invalid_x_standby``
* ``cg_fault.x_kind_state.point_invalid_x_writing_back``
* ``cg_fault.x_kind_state.range_x_standby``
* ``cg_fault.x_kind_state.range_x_writing_back``
* ``cg_preempt.cp_position.last``

Note that ``top_preempt_last_mm`` is among the runs, and in it no preemption
met the last multiplication of a job.

Runs
~~~~

.. list-table:: Top-level runs of the coverage model (seed 1)
   :header-rows: 1
   :widths: 40 15 20 20

   * - Test
     - Verdict
     - Cycles
     - CPU seconds
   * - ``irq_enable_w1c``
     - PASS
     - 12,890
     - 4
   * - ``desc_unsupported``
     - PASS
     - 13,576
     - 5
   * - ``dma_fetch_error``
     - PASS
     - 15,177
     - 7
   * - ``desc_malformed``
     - PASS
     - 15,982
     - 7
   * - ``reg_readwrite``
     - PASS
     - 3,880
     - 2
   * - ``dma_completion_write_error``
     - PASS
     - 16,063
     - 7
   * - ``ecdh_range``
     - PASS
     - 139,871
     - 57
   * - ``ecdh_scalar_edges``
     - PASS
     - 138,736
     - 51
   * - ``completion_ring_full``
     - PASS
     - 18,849
     - 5
   * - ``axil_backpressure``
     - PASS
     - 7,628
     - 3
   * - ``quota_limits_outstanding``
     - PASS
     - 25,234
     - 12
   * - ``ecdsa_verify_p384``
     - PASS
     - 153,202
     - 52
   * - ``modexp_basic``
     - PASS
     - 165,577
     - 47
   * - ``reset_mid_traffic``
     - PASS
     - 42,949
     - 10
   * - ``x25519``
     - PASS
     - 294,964
     - 88
   * - ``boot_errors``
     - PASS
     - 221,597
     - 63
   * - ``stats_mixed``
     - PASS
     - 383,509
     - 115
   * - ``rsa_pub_2048``
     - PASS
     - 389,673
     - 119
   * - ``ecdh_key_owner``
     - PASS
     - 409,818
     - 126
   * - ``top_preempt_last_mm``
     - PASS
     - 666,895
     - 189
   * - ``top_abort_preempted``
     - PASS
     - 756,918
     - 222

``ecdh_dma_errors`` and ``top_abort_loading`` were started and stopped before
their end, and their runs left no data.

Cost
~~~~

The coverage model of the top level took 18 CPU minutes to build. It
simulates about 3,260 cycles per CPU second, against about 9,530 for the
profile-guided test build, because it counts lines and has no profile
feedback. The
whole top-level list (100 million cycles in 112 runs) would take about
9 CPU hours, so ``make coverage`` is not part of CI.
