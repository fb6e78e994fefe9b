Wadowice-PKE units
==================

The engine is built from ten units and the multiplication engine that wdw_seq
instantiates once per segment. Every unit's port list is its instance in
``wdw_top``, and every type that crosses a unit boundary is declared in
``wdw_pkg``. The datapath types between wdw_seq, wdw_lane and wdw_ring
(micro-operation, ring value and ring control) are in ``wdw_dp_pkg``.

Conventions
-----------

A ``*_valid`` and ``*_ready`` pair is a valid/ready handshake. A transfer
happens in a cycle with both high, and a valid, once high, stays high with a
stable payload until it is taken. A ``*_valid`` without a ready is an event
that lasts one cycle. The outputs of a unit held in reset are idle.

There is one exception to the handshake rule. When the scheduler flushes a
slot (``o_flush_valid`` with ``o_flush_slot``), a valid that carries data of
that slot may fall without a ready in the flush cycle. This applies to the
bank writes of wdw_fwd on the transfer bus (``XF_WRITE``), to the operand
copies from wdw_fwd to wdw_rev (``fwd_word``), and to the binary words from
wdw_rev to wdw_fwd (``rev_word``). It keeps data of a retired job out of a
bank that is being zeroized. Every other valid, including the boot-table
writes of wdw_fwd, stays up until it is taken, and the sending and receiving
units assert this.

A job slot is {lead segment, bank}, three bits, and every job carries a 4-bit
generation. Job traffic is tagged ``{is_job = 1, slot, gen}``. Descriptor
reads and completion writes are tagged with ``is_job = 0`` and the queue
number in the low six bits.

wdw_csr
-------

wdw_csr is the AXI4-Lite subordinate. It holds the global registers, the
spill registers and the registers of the 64 queues in flops, owns IRQ_STATUS
and drives ``o_irq``. The statistics counters are in its submodule
``wdw_csr_stats``. The register map and its access rules are in the interface
document.

The parameter ``QUEUES`` (64 by default) sets how many queues' registers are
built. It exists for the reduced layout of ``make pnr`` (12 queues). There, a
queue block at or above ``QUEUES`` decodes as an unmapped address, so it
answers SLVERR and reads as zero, its statistics events are dropped and BUILD
bits 15:8 report ``QUEUES`` - 1.

A write waits until both its address and its data have been taken, then
passes through a decode cycle and an apply cycle before ``o_axil_bvalid``
rises. A read selects the queue row in one cycle and the field in the next.
One write and one read are in progress at a time, and each channel takes a
new address only after the previous response has been accepted.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Signals
     - Peer
     - Meaning
   * - ``o_global_cfg``
     - all units
     - CTRL.ENABLE, boot base, length and SYS_RID, SLICE, QUANTUM
   * - ``o_queue_cfg[q]``
     - fetch, sched
     - ring and completion-ring registers, TAIL, CPL_HEAD, WEIGHT, QUOTA, tenant, requester ID, ENABLE, IRQ_EN. The scheduler takes only ENABLE of every queue
   * - ``o_weight_valid``, ``o_weight_queue``, ``o_weight``
     - sched
     - a write of WEIGHT, in the cycle the register takes it, so the scheduler's copy changes on the same clock edge
   * - ``o_queue_abort[q]``
     - fetch, sched
     - one-cycle pulse on a write of 1 to CTRL.ABORT, and in the cycle after ERROR.CPL_WRITE_FAIL of the queue rises
   * - ``o_boot_start``
     - fwd
     - one-cycle pulse on BOOT_CTRL.START while the load is neither busy nor done, held to the end of the scrub
   * - ``o_boot_cfg``
     - fwd
     - BOOT_BASE, BOOT_LEN and SYS_RID as the accepted START write found them
   * - ``o_spill_cfg``
     - spill
     - SPILL_BASE, SPILL_CTRL.ENABLE, SPILL_HOLD and RECORDS, and the current SYS_RID (``spill_cfg_t``)
   * - ``o_spill_status_clear[1:0]``
     - spill
     - one-cycle pulse in the apply cycle of a SPILL_STATUS write, bit 1 for INTEGRITY and bit 0 for WRITE_ERROR, each set where the written bit is 1
   * - ``i_queue_state[q]``
     - fetch
     - HEAD, CPL_TAIL, ERROR and CTRL.BUSY
   * - ``i_irq_cpl[q]``, ``i_irq_err[q]``
     - fetch
     - set IRQ_STATUS bit 0 or bit 1. A set wins over a clear in the same cycle
   * - ``i_boot_status``
     - fwd
     - BOOT_STATUS
   * - ``i_scrubbing``
     - keys, seq, rev
     - OR of their scrubs, STATUS.SCRUBBING
   * - ``i_sys_ready``, ``i_sys_error``
     - keys
     - STATUS.SYSKEYS_READY and SYSKEY_ERROR
   * - ``i_stat_events``
     - top
     - the events of one cycle for the engine and queue counters (``stat_events_t``)
   * - ``i_spill_status``
     - spill
     - KEY_READY, WRITE_ERROR, INTEGRITY and IN_USE (``spill_status_t``), read as SPILL_STATUS
   * - ``i_spill_reserved[7:0]``
     - sched
     - records held for decided spills that wdw_spill has not opened yet, read as part of IN_USE
   * - ``i_spill_event_valid``, ``i_spill_event``
     - spill
     - one count of Q_SPILLS, Q_RESTORES or Q_RESTORE_FAILS for a queue (``spill_event_t``), at most one a cycle

Writing CTRL.ENABLE from 0 to 1 clears TAIL and CPL_HEAD here and HEAD and
CPL_TAIL in wdw_fetch. BOOT_STATUS bit 4 reports a boot-table parameter word
that differs from 0x0200_000A (see wdw_fwd), and STATUS.BOOT_ERROR includes
it.

Spill registers
~~~~~~~~~~~~~~~

SPILL_BASE (bits 63:17), ENABLE, SPILL_HOLD and RECORDS are flops of wdw_csr.
IN_USE is the OR of ``i_spill_status.in_use``, the records of the table in
wdw_spill, and ``i_spill_reserved``, the records the scheduler holds for
decided spills. The range check of SPILL_HOLD and RECORDS is made in the
decode cycle. The idle check of a write to SPILL_BASE_LO, SPILL_BASE_HI, or to
SPILL_CTRL with a RECORDS that differs from the stored one, is made in the
apply cycle from ENABLE and from IN_USE of that same cycle. A write that
fails it stores nothing and turns the response into SLVERR. Because of this,
IN_USE reaches the write enables of these registers without a flop in
between, and wdw_spill and the scheduler must drive both inputs from flops.

WRITE_ERROR and INTEGRITY are held in wdw_spill, which lets a set win over a
clear in the same cycle. wdw_csr only sends the clear pulse, one cycle before
``o_axil_bvalid`` rises, so a read issued after the response sees the
cleared bit. A write to SPILL_STATUS with partial strobes is refused and sends
no pulse. The ``sys_rid`` field of ``o_spill_cfg`` follows SYS_RID at every
write, unlike the boot parameters, which are captured by START.

Statistics counters
~~~~~~~~~~~~~~~~~~~

The engine counters (SEG_BUSY, SWAPS and DMA_ERRORS) are flops. The queue
counters are 48-bit words in four 1R1W RAMs of 64-bit words, each behind a
``wdw_csr_count`` that adds one event a cycle in a three-stage
read-add-write pipeline, forwards the two additions not yet written, and
answers a host read in a cycle without an addition.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - RAM
     - Words
     - Counters, word address
   * - ``u_lanes``
     - 64
     - Q_LANE_CYCLES, q
   * - ``u_jobs``
     - 128
     - Q_JOBS_OK at 2q, Q_JOBS_ERROR at 2q + 1
   * - ``u_spills``
     - 128
     - Q_SPILLS at 2q, Q_RESTORES at 2q + 1
   * - ``u_fails``
     - 64
     - Q_RESTORE_FAILS, q

A clear, and a reset, writes zero into every word at one word a cycle, so
CLEARING falls 128 cycles after it starts. While any RAM clears, and while
the engine scrubs, no event is counted. A counter read during a clear
returns 0.

``make synth-csr`` maps the unit to 100,945 cells and four register-file
macros (13,704 um2) with a worst setup slack of +1,442 ps at the slow corner
and 320 MHz. The worst path runs from ``i_scrubbing`` into the engine
counters.

Tests
~~~~~

Measured by dv/unit/csr (make test) against a model of the register file:
reset values, every register, unmapped addresses, interrupt set and clear in
the same cycle, the abort and boot-start pulses, the idle-only registers,
STATUS, random accesses with resets and back-pressure, and an access in the
first cycle after reset. For the spill registers it runs every case of the
idle rule (base and RECORDS written while idle, refused with SLVERR and
without effect while ENABLE is 1 or any one IN_USE bit is set, ENABLE = 1
with a new RECORDS accepted while idle, SPILL_HOLD and ENABLE written at any
time), SPILL_HOLD 0 and RECORDS 0, 9 and 15 refused in every state, a record
reserved by the scheduler read in IN_USE and locking the area after ENABLE is
cleared and through its hand-over to the table, IN_USE and the reserved
records rising and falling 0 to 9 cycles after a write is posted against the
apply cycle of that write, the clear pulses of every SPILL_STATUS value, and
``sys_rid`` against SYS_RID. The counters are checked against a model under
random events of every kind, back-to-back spill events of one and of several
queues, LO then HI reads across bit 32 of every counter kind, the stop during
the scrub and the clear. The run takes about 190,000 cycles.

wdw_fetch
---------

wdw_fetch reads descriptors into one head buffer per queue, makes the take
checks that need only the descriptor, writes completion records and raises
the per-queue interrupt events. Per queue it keeps in flops the head-buffer
state, the checked head summary, HEAD, the outstanding count against QUOTA,
the free entries of the completion ring (counted to 31), the ring-range flag
and the two halt flags. A descriptor is taken only while the outstanding
count is below both QUOTA and the free entries, so every job has an entry
kept for its record.

The parameter ``QUEUES`` (64 by default, a power of two) sets how many
queues' logic is built, for the reduced layout of ``make pnr`` (eight
queues). A queue at or above ``QUEUES`` never fetches or shows a head, space
or an interrupt, and a completion record for it is dropped. The head buffer
and record store keep their full-size macros.

A round-robin picker chooses among the queues that may fetch (enabled, not
halted, engine enabled, head buffer empty, 0 < TAIL - HEAD <= 2^RING_SIZE)
and presents one 64-byte read at a time to wdw_dma. A queue that stops
between its pick and the request sends no read. The four beats of a
descriptor are collected, checked by ``wdw_fetch_check`` in one registered
stage, and written into the head buffer. A descriptor that fails checks 1 to
4 of the interface document is taken at once. Its record (status, index and
cookie) moves to a per-queue store of 16 records, which frees the head buffer
for the next descriptor while the record waits for the completion ring.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Signals
     - Peer
     - Meaning
   * - ``o_rd_req``, ``i_rd_data``
     - dma ``RD_DESC``
     - descriptor reads, 64 bytes each, queue tag and the queue's requester ID
   * - ``o_wr_req``, ``o_wr_data``, ``i_wr_rsp``
     - dma ``WR_CPL``
     - one 16-byte completion record per request
   * - ``o_head_valid[q]``
     - sched
     - queue q has a checked head (enabled, engine ready, below QUOTA, a completion entry free for it). It can fall in any cycle
   * - ``o_head_write_valid``, ``o_head_write_queue``, ``o_head_write_op``, ``o_head_write_cls``, ``o_head_write_key_type``
     - sched
     - a descriptor enters the head buffer of the queue, in the cycle before its summary is stored and before ``o_head_valid[q]`` can rise, so the scheduler keeps the shape of every head current
   * - ``i_head_queue``, ``o_head_info``, ``o_head_tenant``, ``o_head_rid``
     - sched
     - the summary (operation, class, key type, KEY_IN_BUFFER, handle) of the head of queue ``i_head_queue`` with the queue's tenant ID and requester ID, combinational from flops in the same cycle
   * - ``i_admit_valid``, ``i_admit_queue``
     - sched
     - the scheduler takes the head of the queue, only in a cycle in which ``o_head_valid[q]`` is high. ``o_head_valid[q]`` falls in the next cycle
   * - ``o_desc_valid``, ``o_desc``, ``o_desc_index``
     - sched
     - the admitted descriptor and its ring index, exactly two cycles after ``i_admit_valid``. The scheduler takes the flags, EXP_BITS, both addresses and the cookie
   * - ``i_cpl_valid``, ``o_cpl_ready``, ``i_cpl``
     - sched
     - completion request {queue, index, cookie, status}
   * - ``o_cpl_space[q]``
     - sched
     - queue q can take a scheduler record now
   * - ``o_queue_state[q]``, ``o_irq_cpl[q]``, ``o_irq_err[q]``
     - csr
     - register state and interrupt events
   * - ``i_engine_ready``
     - top
     - boot table loaded, system keys ready and no scrub, check 4 (NOT_READY)

Records leave in the order their jobs ended. ``o_cpl_space[q]`` is high
while the completion ring of queue q has room, fetch owes the queue no record
of its own and no write of the queue is in flight, or while the queue drops
its records after a halt. The scheduler presents a record only for a queue
that showed space in the cycle before, and fetch takes it without checking
the ring again, because a record held here would stall every queue. Own
records that arrive later wait behind it. A record is counted (CPL_TAIL,
outstanding count, ``o_irq_cpl``) when its write response arrives. A write
error sets CPL_WRITE_FAIL, the queue halts, and later records of the queue
are dropped.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Memory
     - Organization
     - Contents
   * - head buffer
     - 64 x 512, single port
     - one descriptor per queue. Admission reads go first, then descriptor writes, then cookie reads for local records
   * - record store
     - two 2048 x 39, single port, 1,024 rows used
     - 16 records of 78 bits per queue

Both memories are cleared after reset because their contents survive it.
Measured by dv/unit/fetch (make test, eight seeds on the full and the
reduced build): random traffic on all queues, malformed, unsupported and
not-ready descriptors, full completion rings, halts and reset in mid traffic.

wdw_dma
-------

wdw_dma is the AXI4 manager. It serves four read clients and two write
clients of the jobs and of wdw_fetch, and a spill write client and a restore
read client of the context spill. It splits each request into INCR bursts of
at most 16 beats that never cross a 4 KB boundary, and tags the traffic of
every job.

.. list-table:: Clients
   :header-rows: 1
   :widths: 18 12 12 58

   * - Client
     - Unit
     - AXI ID
     - Traffic
   * - ``RD_DESC``
     - fetch
     - AR 0
     - descriptors
   * - ``RD_OPERAND``
     - fwd
     - AR 1
     - operands of loads
   * - ``RD_KEY``
     - keys
     - AR 2
     - key blobs of KEY_SETUP
   * - ``RD_BOOT``
     - fwd
     - AR 3
     - boot table
   * - restore
     - spill
     - AR 4
     - spill records read back
   * - ``WR_CPL``
     - fetch
     - AW 0
     - completion records
   * - ``WR_RESULT``
     - rev
     - AW 1
     - results
   * - spill
     - spill
     - AW 2
     - spill records

A client request of the jobs and of wdw_fetch is {address, byte count (a
multiple of 16, up to 64 KB), requester ID, tag}. AxUSER carries the
request's requester ID. Reads issue round robin among these clients with at
most 16 in flight. A read burst is issued only when its client's 16-beat
buffer has room for it, so read data never waits for a slow client. RREADY
and BREADY are high outside reset, except while the error events of their
side are backing up (more than two of four queue entries in use). Beats
return to each client in request order on ``o_rd_valid`` and ``o_rd_data``
{data, last, err, tag}. Every beat of a request is delivered, with zero data
and ``err`` set after SLVERR or DECERR. A write request is followed by
exactly nbytes / 16 data beats from its client, and each write client may
have eight bursts awaiting their B. An AW is issued only once its whole burst
is buffered, W follows AW order, and one response per request
(``o_wr_rsp``, with ``err`` if any burst failed) follows the last B.

Both sides split their requests in ``wdw_dma_burst``, which holds one
request per client, registers the length of the client's next burst, issues
bursts on AR or AW and keeps the tag of every burst in flight until its
response.

.. list-table:: Job tracking
   :header-rows: 1
   :widths: 30 18 52

   * - Signals
     - Peer
     - Meaning
   * - ``i_slot_gen[s]``
     - sched
     - current generation of slot s. Read beats with a job tag of another generation are dropped and not delivered
   * - ``o_slot_busy[s]``
     - sched
     - a read or write with a job tag of slot s is accepted and not fully answered
   * - ``o_err_valid``, ``o_err``
     - sched
     - one event per failed request with a job tag, {write, tag}. None for a dropped generation

Spill and restore
~~~~~~~~~~~~~~~~~

The spill unit moves its records through two clients of their own. A request
of either is {address, beat count} (``dma_spill_req_t``), with a 16-byte
aligned address and 1 to 8,191 beats, which covers the largest record. Both
carry ``i_sys_rid`` on AxUSER, sampled when the request is taken, and an
internal tag that is not a job tag. Their traffic therefore does not count
towards ``o_slot_busy``, passes no generation check and raises no
``o_err_valid``. Each client holds one request at a time, and takes
the next one once the last burst of the current one has been issued.

.. list-table:: Spill and restore ports
   :header-rows: 1
   :widths: 30 10 60

   * - Signals
     - Dir
     - Meaning
   * - ``i_spill_req_valid``, ``o_spill_req_ready``, ``i_spill_req``
     - in
     - spill write request
   * - ``i_spill_valid``, ``o_spill_ready``, ``i_spill_data``
     - in
     - data beats of the spill write {data, last}, exactly the requested count, ``last`` on the final one
   * - ``o_spill_done``, ``o_spill_err``
     - out
     - one-cycle end of a spill write, after every B of its bursts, with ``o_spill_err`` if any B was SLVERR or DECERR
   * - ``i_restore_req_valid``, ``o_restore_req_ready``, ``i_restore_req``
     - in
     - restore read request
   * - ``o_restore_valid``, ``i_restore_ready``, ``o_restore_data``
     - out
     - restore beats in address order {data, last, err} (``dma_restore_t``)
   * - ``i_sys_rid``
     - in
     - SYS_RID from the global registers

The spill client is a third write client in the round robins of AW and of the
write buffer's input. Its bursts follow the rules of the other write clients,
and ``o_spill_done`` rises two cycles after the B of its last burst. Bursts of
one ID answer in order, so that B is the last of the transfer.

The restore client keeps up to eight bursts in flight and reserves room in
its own 128-beat buffer for every beat it requests. A burst is issued only
when the free room covers it, and room is returned as each beat leaves the
buffer for a three-beat output queue, so the client holds at most 131 beats
that it has requested and not taken, and R is not stalled for it. A failed beat
is delivered with zero data, and ``err`` is set on it and on every later beat
of the transfer, so the last beat carries the outcome of the whole restore.

The read side keeps at most 16 reads in flight, and the restore client may
have at most eight of them. The job clients keep their 16-beat buffers and
round robin among themselves. When the restore client and one of the others
both have a burst ready, AR alternates between the restore client and the
others at every burst. A client can issue a burst every second cycle at
most, because its next length is registered.

While a restore is busy, from the acceptance of its request until the last
beat of its last burst, a job client is issued a burst only while no other
job read is in flight (``RESTORE_OTHER_READS`` of ``wdw_dma_rd``, 1). R
carries the beats of every burst in flight, so a client's share of R follows
its share of those beats, and turns on AR alone leave the restore below 12
bytes per cycle beside four busy job clients. Reads issued
before the restore are not cut short, so the job clients can hold more than
one read for up to one memory latency after its start.

The first AR of a restore leaves three cycles after its request is taken, and
a beat reaches ``o_restore_valid`` four cycles after its R handshake when the
output queue is empty.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Memory
     - Organization
     - Contents
   * - read buffer
     - two 64 x 64 1R1W
     - 16 beats per job read client
   * - restore buffer
     - two 128 x 64 1R1W
     - 128 beats of the restore client
   * - write buffer
     - two 128 x 64 1R1W
     - 32 beats per write client, a quarter unused

Measured by dv/unit/dma (make test): random reads and writes, 16 reads in
flight, a stalled client, error responses, dead generations and reset in
mid traffic, then the two spill clients. Expected data comes from the
testbench's memory model.

.. list-table:: Spill and restore results of dv/unit/dma
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Result
   * - spill writes
     - six records of 333 to 4,200 beats starting 208 bytes below a 4 KB boundary, with random backpressure on W, AW and the client, beside both job write clients. One record has SLVERR responses and ends with ``o_spill_err``, the others without, and no job error event is raised
   * - restore throughput
     - 4,096 beats at a memory latency of 100 cycles, fabric never stalled: 4,203 cycles from the request to the last beat (15.59 bytes per cycle against the 12 required), eight restore reads in flight at the peak
   * - restore beside job reads
     - the same restore while all four job read clients issue requests of up to 64 beats back to back, with dead generations on ``RD_OPERAND``: restore 14.10 bytes per cycle (at least 12 required), job clients 1.85 together, R 14.97 of 16. Both progress in every 1,000 cycles, nine reads in flight with eight of the restore at the peak, no job read issued during the restore beside another job read, every beat intact
   * - restore beside job reads served first
     - the same with requests of 64 beats aligned to 1 KB, so every job burst has 16 beats, and a memory that returns the beats of the lowest ready ID first, so job beats go ahead of restore beats: restore 13.49 bytes per cycle, job clients 2.27 together, R 15.39 of 16, the same checks
   * - restore backpressure
     - a restore client that takes 40 % of the beats, then none for 3,000 cycles: no burst issued beyond the reserved room, data intact
   * - restore read errors
     - restores with SLVERR and DECERR beats beside job reads with errors: ``err`` from the first failed beat on, error events only for the failing job requests
   * - reset in mid restore
     - reset during a restore and a spill, nothing ready in reset, and a restore and a spill requested in the first cycle after it

wdw_sched
---------

wdw_sched is the scheduler. It admits head descriptors into bank sets by
deficit round robin on lane-cycles, runs the key checks and key commands,
starts the sequencer contexts, decides the swaps at each slice expiry,
charges lane-cycles, stops jobs on aborts and DMA errors, retires them and
queues their completion records for wdw_fetch. It also admits the start-up
key setups that wdw_keys asks for.

``wdw_sched`` itself keeps the head shapes and weights, merges the two
contexts of a split sign and connects the modules below by name.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contains
   * - ``wdw_sched_admit``
     - admission steps, per-queue head flags, probe and release picks, key marks
   * - ``wdw_sched_drr``
     - deficits and ranks, eligibility, admission pointer, reservation, refill
   * - ``wdw_sched_slots``
     - slot records, context starts, descriptor and record stores
   * - ``wdw_sched_retire``
     - retirement, key uses, completion pushes, and ``wdw_sched_cpl`` (the completion buffer)
   * - ``wdw_sched_keycmd``
     - key commands, and ``wdw_sched_bankless`` (jobs that run in the key store alone)
   * - ``wdw_sched_slices``
     - hand-over summaries, ring joins, statistics events, and ``wdw_sched_swap`` (slice timer, hand-over of segments and lane-cycle accounts)
   * - ``wdw_sched_spill``
     - spill decisions, hold flags, spill and restore requests, and the entries of spilled jobs

Per-queue flags (deficit sign, eligibility, held and taken) are in flops, and
every choice over the queues is a rotating priority encoder built as a
binary tree over those flags, so nothing searches a RAM. The deficits
themselves are in register files, described below.

.. list-table::
   :header-rows: 1
   :widths: 36 14 50

   * - Signals
     - Peer
     - Meaning
   * - ``i_queue_enable[q]``
     - csr
     - CTRL.ENABLE of every queue
   * - ``i_weight_valid``, ``i_weight_queue``, ``i_weight``
     - csr
     - a WEIGHT write, stored in the unit's copy on the edge at which wdw_csr stores it
   * - ``i_slice``, ``i_quantum``, ``i_sys_rid``
     - csr
     - SLICE, QUANTUM and SYS_RID
   * - ``i_queue_abort[q]``
     - csr
     - abort pulse of every queue
   * - ``i_head_valid[q]``
     - fetch
     - queue q has a checked head
   * - ``i_head_write_valid``, ``i_head_write_queue``, ``i_head_write_op``, ``i_head_write_cls``, ``i_head_write_key_type``
     - fetch
     - a descriptor enters a head buffer. The unit stores the shape of the head (no bank, one segment, a pair or all four) on the same edge as fetch stores the summary
   * - ``o_head_queue``, ``i_head_info``, ``i_head_tenant``, ``i_head_rid``
     - fetch
     - read by queue of a head summary with its queue's tenant ID and requester ID, answered in the same cycle. ``o_head_queue`` comes from a flop
   * - ``o_admit_valid``, ``o_admit_queue``
     - fetch
     - take the head of a queue, for admission or for a key-check failure
   * - ``i_desc_valid``, ``i_desc_flags``, ``i_desc_exp_bits``, ``i_desc_in_addr``, ``i_desc_out_addr``, ``i_desc_cookie``, ``i_desc_index``
     - fetch
     - the fields of the taken descriptor that the unit keeps, two cycles after the take
   * - ``o_cpl_valid``, ``i_cpl_ready``, ``o_cpl``
     - fetch
     - completion requests from the completion buffer
   * - ``i_cpl_space[q]``
     - fetch
     - queue q can take a record now
   * - ``o_key_chk_valid``, ``o_key_chk``, ``i_key_chk_valid``, ``i_key_chk``
     - keys
     - key check {op, class, key type, KEY_IN_BUFFER, handle, tenant}, answered one cycle later with OK, OWNER, INVALID or WAIT. Op ``OP_NONE`` releases the mark of a dropped head and gets no answer
   * - ``o_key_use_valid``, ``o_key_use``
     - keys
     - acquire at admission (with the lock for RSA_SIGN), release at retirement
   * - ``o_key_cmd``, ``i_key_cmd_done_valid``, ``i_key_cmd_done_status``
     - keys
     - SETUP_BEGIN, SETUP_END and DELETE, one in flight
   * - ``i_sys_req_*``, ``o_sys_done_*``
     - keys
     - start-up key setups and their result
   * - ``o_job_start_valid``, ``o_job_start``
     - seq
     - one context load per cycle at most, registered
   * - ``o_ctx_run``, ``o_ctx_stop``, ``o_ctx_retire``
     - seq
     - run and stop levels, retire event
   * - ``i_ctx_done``, ``i_ctx_status``, ``i_ctx_drained``, ``i_ctx_ready``, ``i_ctx_last``, ``i_ctx_free``
     - seq
     - context state
   * - ``o_ring_cfg``
     - ring
     - joins of the jobs that run or drain on their segments
   * - ``o_slot_gen``, ``i_slot_busy``, ``i_dma_err_valid``, ``i_dma_err``
     - dma
     - generations, outstanding transfers and error events
   * - ``o_flush_valid``, ``o_flush_slot``
     - fwd, rev, keys
     - the slot retires, drop its state
   * - ``i_spill_enable``, ``i_spill_hold[3:0]``
     - csr
     - SPILL_CTRL.ENABLE and SPILL_HOLD
   * - ``i_spill_key_ready``, ``i_spill_write_error``
     - spill
     - SPILL_STATUS.KEY_READY and WRITE_ERROR
   * - ``i_record_free[7:0]``
     - spill
     - ``o_record_free`` of wdw_spill, records free and below RECORDS
   * - ``o_spill_req_valid``, ``i_spill_req_ready``, ``o_spill_req``
     - spill
     - spill of a parked job (``spill_req_t``)
   * - ``o_restore_req_valid``, ``i_restore_req_ready``, ``o_restore_req``
     - spill
     - restore of a spilled job into its new slots (``restore_req_t``)
   * - ``i_spill_done_valid``, ``i_spill_done``, ``i_restore_done_valid``, ``i_restore_done``
     - spill
     - end of a spill or restore (``spill_done_t``, ``restore_done_t``)
   * - ``o_record_release_valid``, ``o_record_release[2:0]``
     - spill
     - one cycle, the record of an aborted spilled job is free again
   * - ``o_record_reserved[7:0]``
     - csr
     - records held for decided spills, from flops, part of SPILL_STATUS.IN_USE
   * - ``o_ctx_hold``, ``i_ctx_parked``, ``i_ctx_quiet``, ``i_ctx_last_taken``
     - seq
     - hold of the contexts of a job being spilled or restored, and the context state of the spill test

Of each queue only head valid, ENABLE, the abort pulse and the completion
space reach the unit in parallel, because the DRR unit and the slot records
need them in every cycle. The shape of every head and the weight of every
queue are kept in flops here, and everything else is read by queue when a
head is admitted, 1,404 port bits in all. The
table below gives the cycles a change needs to reach the scheduler, counted
from the clock edge at which its source register changes.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Change
     - Cycles
     - Path
   * - a head enters or leaves a head buffer
     - 0
     - the shape is stored on the edge at which fetch stores the summary, and ``i_head_valid[q]`` comes from the head-buffer state
   * - WEIGHT
     - 0
     - the copy is written on the edge at which wdw_csr writes the register
   * - ENABLE, ABORT
     - 0
     - ``i_queue_enable`` and ``i_queue_abort`` in parallel
   * - TENANT, requester ID, QUOTA
     - 0
     - TENANT is written only while the queue is idle and has no head, so the read at admission always returns the value the head was fetched under. QUOTA acts in fetch alone
   * - SLICE, QUANTUM
     - 0
     - in parallel. A refill waits for the registered triple of QUANTUM as before
   * - SYS_RID
     - 1
     - in parallel, registered once more before the descriptor store. It is read only when wdw_keys asks for a start-up setup

Every rule of the interface document for requests that meet holds as
before: a QUOTA, WEIGHT, TENANT or ENABLE write, an abort, and a head that
arrives or falls during its admission have the same outcome, because each of
them reaches the scheduler in the cycle it did when the whole configuration
and every head summary were ports.

Admission handles one head at a time. A candidate or a probe names its queue
in ``ADM_IDLE`` and reads the head's summary, tenant and requester ID in the
next step, ``ADM_READ``, which sends the key check. A head that falls in that
step, or a set reserved meanwhile, ends the admission before a check is sent.
This step adds one cycle to every admission. The key check request that the
read builds also describes the head when it is taken, so the slot record is
filled from it without a second read by queue. A head is first probed with a key check. A head whose key is locked, or a KEY_SETUP
or KEY_DELETE that waits for the use count, is marked held and left out of the pointer, the
reservation and the refill until a key is released. A key release in the
cycle a check is sent or answered makes a WAIT answer stale, so that head is
not held but left out in the same way until a new probe answers it, because
releases could otherwise make every answer stale while the head keeps a
reserved set waiting. A head that fails its
check is taken and completed with KEY_OWNER or KEY_INVALID. The DRR unit
offers the next eligible head (D > 0, not held) in rotating order from the
admission pointer together with a free bank set for it. The set offered is
the lowest free one on segments that hold no job, if the head fits there,
and otherwise the lowest free one, so that new jobs do not share lanes
while other segments stand idle. When no bank set is
open for the head at the pointer, the unit reserves the bank set of that
class whose most overdrawn resident queue has the highest coarse deficit
(three-stage tournament, ties to the lower slot) and admits nothing else
into it. The reservation keeps the shape it was made for, and it is dropped
when the shape of the job its queue presents changes, which a spilled job
coming ahead of the head does, so that the next cycle reserves a set of the
new shape. After each admission or refill the admission waits three cycles so
that the flags it changed have settled. A refill adds WEIGHT x QUANTUM to
every backlogged queue in a sweep of eight queues per cycle. Each product is
the sum of four partial products, one for each two bits of the weight, chosen
from 0, 1, 2 and 3 times the quantum. The quantum and its triple are
registered, so a refill starts only when they match QUANTUM, one cycle after a
write to it. A queue is
backlogged while it has a waiting head or a job that has not finished its
program. A finished job waiting in ``SLOT_FINISH`` or ``SLOT_RETIRE`` does
not count, so the queue earns no credit while the record waits, and the
next job of the queue meets the same deficit whatever the slice phase was.
This keeps the time from issue to completion of a constant-time job
independent of the slice phase.

A head can fall in any cycle, when its queue is disabled or halted. An
admission whose head falls during its read or key check, or in the cycle
of its take, is dropped. The take is not made, so no slot is written and the
bank set stays free, the key use is acquired only with the take, and a mark
that the check left on a key is released with an ``OP_NONE`` check like that
of any dropped head.

A reservation is chosen from the busy cells alone, so it can be placed on
the bank set of an admission whose key check is in flight. Such an
admission is dropped in the same way when the set is reserved by another
queue, and its head is offered again later. A candidate describes the head
of two cycles before, and fetch can put a new head in place of one that has
fallen, so a candidate is taken only if its head was also valid in the
previous cycle.

An admitted job gets the slot {lead segment, bank} of its set, the next
generation of that slot, and a copy of the queue's tenant and requester ID.
A slot passes through the states below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - ``SLOT_FREE``
     - empty, bank zeroized
   * - ``SLOT_DESC``
     - admitted, waiting for the descriptor
   * - ``SLOT_BEGIN``
     - KEY_SETUP of a MOD, RSA_PUB or RSA_CRT key, or a start-up setup, waiting for SETUP_BEGIN
   * - ``SLOT_RUN``
     - context loaded or to be loaded, program running
   * - ``SLOT_END``
     - key setup waiting for SETUP_END
   * - ``SLOT_FINISH``
     - status fixed, waiting until wdw_dma has nothing outstanding for the slot and the completion buffer can take the record
   * - ``SLOT_RETIRE``
     - flush sent, waiting for ``i_ctx_free`` and for the last charge to be handed over

The completion buffer holds 40 records, oldest first. Each cycle it
chooses the oldest record whose queue shows ``i_cpl_space``, and one cycle
later the record moves to the request register if its queue still shows
space. A record never passes an older record of its own queue. Fetch takes
a descriptor only with an entry of its completion ring kept for the record,
so every record can be written and a finished job retires once the buffer
has room. The last 8 entries are a reserve against a host that moves
CPL_HEAD backwards: while more than 32 records are held, a finished job
retires only if its queue shows space, and otherwise stays in its slot.

Retirement takes one slot per cycle. It pulses ``o_ctx_retire`` and
``o_flush_valid``, releases the key use and pushes the completion record in
the next cycle, when the record store has answered. A push is staged in
flops and enters the buffer one cycle later. The buffer counts that record
as held from the retirement on, and a staged push as held until it lands.
Start-up setups push no record and answer ``o_sys_done`` instead. KEY_DELETE
and the KEY_SETUP of EC_PRIV and X25519_PRIV keys need no bank. They go
through ``wdw_sched_bankless``, which sends the key command (the blob read
carries the queue tag) and completes the job. An abort cancels a bankless
setup but never a delete.

A DMA error event whose tag matches a slot and its generation stops the job
and fixes DMA_READ or DMA_WRITE, unless a status is already fixed. An abort
of the queue stops every job of the queue that is not yet finishing, and a
job not yet started is fixed as ABORTED.

Swaps follow the rules of the interface document. A job holds its segments
while it runs, drains or has claimed them. At a slice expiry every eligible
standby job claims all of its segments (jobs that were already eligible
first, and the first pick rotating between expiries), and a running job that
loses one segment drains on all of them. A job whose last MM is in flight
drains in the same way but is not counted as a swap, and it ends from its
bank with no engine, so it is never started again. A claimed job runs when
all of its segments are drained. Between expiries an
idle set of segments starts an eligible ready job at once, otherwise the
ready job of the least overdrawn queue. The start decision uses context
state registered one cycle earlier and a registered rank order of the slots,
and each start is gated by the current ``i_ctx_done`` and ``i_ctx_ready``.
An expiry with no eligible standby job leaves a running job untouched. A holding job is charged 16
lane-cycles per segment and cycle, and the charge is handed to its queue's
deficit at every expiry and when the job leaves its segments. Swaps at an expiry are
decided only after every charge of that expiry has reached the deficits.
Start-up setups are not charged.

The deficits (40 bits each) are kept in eight 64-word register files
(fakeregfile_64x64 in the ASAP7 build), one for each queue of a refill group.
Queue q is word q / 8 of bank q mod 8, so a refill step reads and writes its
group of eight queues in one cycle, as the deficit registers did before. A
charge reads the word of its queue in the cycle it is accepted and writes the
result in the next cycle. A read that names the word written in its own cycle
takes the written value instead. Only the sign of each deficit is kept in a
flop, because eligibility needs it for every queue in every cycle. An enable
edge, or a queue on credit that stops being backlogged, clears its deficit by
a flag alone, and the stored word then counts as zero until the queue is
written again. Charge and refill latencies are unchanged, and so is every
decision that depends on them.

The coarse deficit (rank) is kept for each slot rather than for each queue.
It follows every write of the slot's queue one cycle later, as a rank taken
from a deficit register did. A slot whose record changes queue reads its rank
from the banks in the next cycle in which no refill step or charge uses the
read port, so the rank of a newly admitted job is current one cycle later
than before (about 17 cycles later when a refill step and a round of charges
hold the port). Ranks only order jobs that are not eligible and choose the
reserved set, and a new job waits for its descriptor and context load before
it can run, so the bounded wait does not depend on them.

The slot records keep in flops only what the scheduler reads every cycle or
at admission (state, queue, class, operation, segments, generation, key handle,
job number and flags). The descriptor fields, tenant and requester ID of each
job are in a store of three fakeregfile_64x64 addressed by job number,
written with the descriptor (or at the admission of a start-up setup) and
read at a context start, a key command or a spill request.
A key command that would read in the cycle of a context start waits one
cycle, and its tenant, requester ID and blob address come from the store in
the cycle after the take. Index and cookie are in two more register files,
also addressed by job number and read at retirement. The handle and tenant that a key check marked are kept
for each queue in one register file and read when the mark is released.

No write port of a register file in the unit is driven from an input port
without a flop between them. The descriptor, its index and cookie are
registered when they arrive and written one cycle later, and the slot leaves
``SLOT_DESC`` on that same edge, so a context start or key command never
reads a word that is still being written. A key mark is written in the cycle
after the check answer, and the next release can only read it from
``ADM_IDLE`` after ``ADM_SETTLE``. A refill step writes a deficit with the
backlog of the cycle before. The completion buffer writes a staged push.
In the netlist of make synth-sched on commit 10b2432, OpenSTA finds no path
from an input port to any of the 1,136 write-enable, address and data pins
of the 16 register files.

The completion buffer keeps the queue and the rest of each record in a
register file (two fakeregfile_64x64), and its order entries hold the queue
and the store index.

The scheduler is synthesized on its own by make synth-sched. The first
column is the unit of commit c519f84, with every head summary and the
configuration of all queues as ports, the second the unit with narrowed
ports (commit 10b2432), the third the unit with context spill (commit
78014c0), the fourth the unit with the spill-aware reservation (commit
e28cc5c), and the fifth the unit with the record reservation of a spill
decision and the last-instruction input of the contexts, as described here
(make gate-sched on 26ae174, which runs make synth-sched).

.. list-table::
   :header-rows: 1
   :widths: 24 15 15 15 15 16

   * - make synth-sched
     - c519f84
     - 10b2432
     - 78014c0
     - e28cc5c
     - 26ae174
   * - ports (bits)
     - 16,123
     - 1,404
     - 1,560
     - 1,560
     - 1,576
   * - cells
     - 57,467
     - 55,574
     - 62,614
     - 62,446
     - 62,899
   * - RAM macros
     - 16
     - 16
     - 17
     - 17
     - 17
   * - cell area
     - 10,403 um2
     - 10,553 um2
     - 11,613 um2
     - 11,575 um2
     - 11,671 um2
   * - worst setup slack at 320 MHz
     - +571 ps
     - +964 ps
     - +252 ps
     - +96 ps
     - +271 ps

On commit e28cc5c the worst setup path runs from the input i_record_free
through the record count of the spill decision and the swap choice into the
swap statistics of wdw_sched_slices. The reservation change adds no logic to
that path, so the lower slack comes from a different mapping of the same
logic.

A generic gate count of each module (Yosys ``synth`` with the hierarchy kept,
mapped to simple gates, RAMs as black boxes) places the increase from context
spill as follows. It is a rough guide, not a figure of make synth-sched.

.. list-table::
   :header-rows: 1

   * - Module
     - Before spill (da87be9^)
     - 829c8e3
   * - wdw_sched_spill
     - none
     - 4,665
   * - wdw_sched (own logic)
     - 3,734
     - 5,080
   * - wdw_sched_slots
     - 6,480
     - 6,975
   * - wdw_sched_drr
     - 23,363
     - 23,600
   * - wdw_sched_admit
     - 5,369
     - 5,555
   * - wdw_sched_retire
     - 2,027
     - 2,201
   * - wdw_sched_slices
     - 1,856
     - 1,015
   * - wdw_sched_swap
     - 5,739
     - 5,797
   * - wdw_sched_cpl
     - 7,289
     - 7,312
   * - wdw_sched_keycmd and wdw_sched_bankless
     - 1,100
     - 1,083
   * - all modules
     - 56,957
     - 63,283

With context spill the unit is above the 60,000 cells that one layout run can
route on the build machine (see the known-issues list). Its layout
configuration sizes the core for its cells at 40 % utilization. It has not
been laid out since its ports were narrowed.
Its gate-level testbench (make gate-sched) starts the synthesized netlist
from X with every input idle, spilling disabled, and passed on commit
78014c0: no valid rises in reset and every control output is known in the 64
cycles after it.

Measured by dv/unit/sched (make test) with models of
fetch, the key store, the sequencers and the DMA: one-segment traffic, mixed
one, two and four-segment jobs, a reservation against saturating one-segment
traffic, two queues sharing one locked RSA_CRT key, key-check failures, DMA
errors and aborts, bankless key commands with the start-up setups,
completion rings that the host stops draining (no finished job may wait more
than 64 cycles to retire), a completion writer stalled for 40,000 cycles
while the 40-record buffer fills, a banked KEY_SETUP that waits for a bank
set after its probe, heads that fall during their key check or take, a
reservation placed on the bank set of an admission in flight (eight queues
of mixed one, two and four-segment jobs with heads that fall at random), a lone
job that keeps its segment through the expiries of a 256-cycle slice at two
start phases, and three queues that join while another queue runs on credit
(each must be admitted within 300 cycles of its arrival, on a segment of its
own). The key-store model marks a key at a KEY_SETUP or KEY_DELETE check until
the job is admitted or the mark released, answers KEY_INVALID to a further
check of a marked key, and every case ends with no key marked or in use. In
the cases of one-segment jobs, a ready job on segments with no running or
draining context must start within 64 cycles. The fairness mix 1:1:2:4 of
256-bit and 2048-bit exponentiations over 2,000,000 cycles runs in
dv/unit/sched_fairness (make test), which checks every share to 5% of the
weight share on seeds 1 to 8. Over the window it also checks that each
queue's charges match the lane-cycles its jobs held their segments, to
within 65,536, and that each refill gave every backlogged queue exactly
WEIGHT x QUANTUM. Its shares are given in the results document, section
Fair share. Every run checks that an eligible job waits no longer
than SLICE + 828 + 56 cycles
with its sequencer model. On commit 10b2432 the longest wait in the cases of
dv/unit/sched was 4,349 cycles at the default slice of 4,096, and every late
queue was admitted within its 300 cycles.

The assertions ``a_exclusive_banks``, ``a_admission_progress`` (an eligible
head with an open bank set is taken within 64 cycles) and
``a_one_context_per_segment`` run in every simulation, and ``a_bounded_wait``
counts the wait of every eligible or claimed slot against SLICE + L_MM + 40.
``make formal`` proves properties of the whole scheduler at two segments and
four queues with SymbiYosys: exclusive bank ownership, the bounded wait, a
job on all of its segments or on none, and the admission of the reserving
head. ``formal/README.rst`` describes the harness and its environment rules,
and the known-issues list gives the state of each proof.

A C2048 or C3072 job on an RSA_CRT key (RSA_SIGN, or KEY_SETUP of an
RSA_CRT key) holds one bank of all four segments in its lead slot b, and
runs as two sub-jobs: the p half in the context of slot b with segment mask
0011 and the q half in the context of slot b + 4 with segment mask 1100, both
in the half class. Both contexts start together, and one run, stop and
retire flag drives both. The ring is set to two 32-lane rings while the job
runs. The job counts as done, drained, free and quiet on the DMA when both
contexts are, as ready when either is, and its last MM is in flight when
each context has its last MM in flight or is done. A half that ends with a
failure stops the other, and the job reports that failure (the p half's when
both fail on their own). The p half counts the q half as done only when it
ended with OK, so it never reads a failed result. Slot b + 4 has its own
generation number, and a DMA error on it stops the job. At retirement slot b
is flushed and slot b + 4 one cycle later. A C4096 job on an RSA_CRT key runs
in one context of slot b in the half class C2048. Admission, reservation,
swaps, charging and aborts see only the job in slot b.

Context spill
~~~~~~~~~~~~~

Every tenant job and start-up setup takes a job number (0 to 15) at its
admission, the lowest free one, and keeps it until it retires, whether it is
resident or spilled. A flop per number marks it used from the admission to
the retirement, and a slot left by a spill does not free it. Each slot record
holds the number of its job, and the descriptor and record stores are
addressed by it, so a job that leaves its slot keeps its fields there. Eight
slots and eight records bound the jobs in flight to 16, so a number is always
free for an admission.

A spilled job is kept in ``wdw_sched_spill`` in the entry of its record. The
fields that admission, the queue flags and aborts read are in flops, and the
rest in a register file (one fakeregfile_64x64, eight words used), which is
read when the job is restored or retired from its record. Each queue also has
a flag in flops that it holds a spilled job and the shape of the oldest one,
which the DRR unit and admission read in place of the head's shape.

.. list-table::
   :header-rows: 1
   :widths: 24 10 16 50

   * - Field
     - Bits
     - Kept in
     - Contents
   * - valid, abort
     - 2
     - flops
     - the record holds a spilled job, and its queue was aborted
   * - job, queue
     - 10
     - flops
     - job number and queue
   * - shape
     - 2
     - flops
     - one segment, a pair or all four
   * - order
     - 8
     - flops
     - the entries whose spill ended earlier
   * - class, operation, key type, key handle
     - 18
     - register file
     - as in the slot record
   * - key use, lock, split
     - 3
     - register file
     - the key use and RSA_SIGN lock it keeps, and the two contexts of a split job

A job is spillable at a slice expiry when its slot is in ``SLOT_RUN`` and
started, it is not a start-up setup, it has run since its admission or
restore and has seen at least SPILL_HOLD expiries since then, its queue has
D <= 0, it is neither stopped nor has a fixed status, ``i_ctx_done`` and
``i_ctx_last`` are low, ``i_ctx_quiet`` is high and ``i_ctx_last_taken`` is
low (of both contexts of a split job), ``i_slot_busy`` and the blinding-pair write-back of its slots are low,
and it is not draining. A running job qualifies and leaves its segments. A
draining one qualifies once it has drained.

The test is made in the cycle in which the swaps of an expiry are decided.
When SPILL_CTRL.ENABLE and KEY_READY are 1, WRITE_ERROR is 0, no job of an
earlier decision still waits for its spill to end, the admission pointer
holds a reservation,
every slot that holds a cell of the reserved set is spillable, and at least
as many records are free as there are such jobs, all of them are decided for
a spill. From that cycle on they are neither ready nor eligible and give up
any claim. A running one drains as at a swap and is counted in
``o_stat_swapped``. Its run flag falls in the next cycle and ``o_ctx_hold``
of its contexts rises in the same cycle. Jobs that are not running are held
from the cycle after the decision.

The decision also reserves the lowest free records of ``i_record_free``, one
for each decided job, in a mask of flops that drives ``o_record_reserved``.
A request takes the lowest reserved record. A spill done gives up that
record and a job that drops its spill gives up the highest one, so the mask
always holds one record for each decided job whose spill has not been
answered. wdw_spill holds a record in its own table from the cycle after it
takes the request, and wdw_csr reads IN_USE as the OR of both, so a decided
spill is in use from the cycle after the decision until its record is freed.
No decision is made while a job of the last one waits, so the decision test
never meets a reserved record. Admission prefers sets that a spill could
empty only while a record is free and not reserved.

One spill is requested at a time, and the next job is picked only when the
answer of the last one has come. The pick is the lowest slot whose contexts
all show ``i_ctx_parked``. The unit reads the tenant and descriptor flags of
the job from the descriptor store, where a context start and a key command go
first, and offers ``o_spill_req`` with the lowest reserved record three cycles
after the pick, if nothing else used the read port. A job whose context
finishes, fails, is stopped or takes its last macro-instruction before its
request is offered drops its hold and its reserved record, and carries on as
if no spill had been decided. A running job can take its last
macro-instruction in the cycle of the decision, and the drain then parks it,
so this drop is what keeps such a job out of a record. From
the request on, a stop of the job reaches its contexts only once the transfer
has ended.

A spill done with ok moves the slot to ``SLOT_FINISH`` in the next cycle and
creates the entry of the record. The slot then retires like a finished job
but pushes no completion record and keeps its key use: ``o_ctx_retire`` of
both contexts while the hold is still high, which zeroizes the banks, and
``o_flush_valid`` for both slots, which clears the operand entries of
wdw_rev. The hold
falls when the slot is free. A spill done without ok drops the hold, and
the job is a standby job again.

A queue with a spilled job is waiting with the shape of its oldest one, and
it stays backlogged while it is disabled. A candidate of such a queue is
restored instead of the queue's head: admission goes from ``ADM_IDLE`` to
``ADM_READ``, which reads the job's entry, and takes the set in ``ADM_CHECK``
unless another queue has reserved it meanwhile, the job no longer fits it,
or a spill ends in that cycle. There is no key check, no
descriptor and no ``o_admit_valid``, and the admission pointer and
reservation move as at any admission. The slot record takes the job's fields
from the entry, the next generation of its slot (and of the peer slot of a
split job), and the hold, and the entry is freed. ``o_restore_req`` is
registered in the next cycle and stays valid until taken, and no other
restore is admitted meanwhile. A head admission whose queue gets a spilled
job during its read step is dropped, so a spilled job comes before the head.

A restore sends no ``o_job_start``. wdw_seq takes the job word with the
saved context, rebased to the new slot and generation, and every other unit
names a job by the slot and generation of its requests, which
``o_slot_gen`` gives from the cycle after the take. A restore done with
``ST_OK`` marks the contexts started and drops the hold in the next cycle,
after which the job is a standby job. Any other status fixes that status
(unless an abort fixed ABORTED first) and the slot retires from
``SLOT_FINISH``, retiring the contexts that the restore loaded.

An abort of a queue with spilled jobs clears its flag at once, so none of
them is restored, and a scan of one entry a cycle marks them within eight
cycles. Such a job retires through the retirement path in a cycle in which
no slot retires: the completion record with ABORTED, the release of its key
use and lock, and one cycle later ``o_record_release`` with its record, so
that wdw_spill frees it.

Neither spill nor restore cycles are charged, because the job holds no
segment meanwhile, and they are not counted in ``o_stat_seg_busy``. With
``i_spill_enable`` low and no job spilled, no decision is made, every flag of
the unit is low and the scheduler behaves exactly as without it.

Measured by dv/unit/sched (make test) with the spill-aware reservation of the
interface specification (section Admission), with a model of
wdw_spill that runs one transfer at a time, answers after 100 cycles plus one
cycle per 16 bytes of the record (8 bytes for a job on one segment), and
injects write errors, read errors and tag mismatches when a case asks for
them. Every case that existed before gives the same cycle counts and figures
as on commit ed0af4b, because the reservation changes only while spilling is
enabled. The spill cases run with the property bind of
``formal/wdw_sched_props.sv``, whose model of a slot covers restores, so its
lemmas (``a_spill_state`` among them) are checked in them too. The model checks that a
spill names the parked contexts of one job with its segments and identity,
that the job has run since its start or restore, that a restore goes into
free slots of the same shape, that no context runs while its restore is under
way, that hold and run never meet, that a reservation has, 8 cycles after any
change, the shape of the job its queue presents (its oldest spilled job ahead
of its head), and every completion status.
``a_exclusive_banks``, ``a_bounded_wait``, ``a_admission_progress``,
``a_hold_not_run``, ``a_transfer_not_running``, ``a_spilled_flags``,
``a_number_held``, ``a_spill_banks_owned`` and ``a_restore_banks_owned`` (the
banks a transfer names are those of the held slot record of its job, which
no other record covers) run in every case, and so do ``a_reserved_decided``,
``a_reserved_free``, ``a_reserved_requested`` and ``a_decided_held`` (as many records are
reserved as jobs are decided and unanswered, a reserved record stays free in
the table until its request, and a request names the lowest reserved
record). The model also takes
IN_USE as its own records together with ``o_record_reserved`` and fails a
spill request whose record is not reserved.

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - Case
     - Stimulus and check
     - Spills
     - Restores
   * - sched_spill_basic
     - weights 1:1:2:4, C2048 exponentiations on queues 0 to 2 and C256 or C2048 on queue 3. Every result as without spilling, and a job spilled twice
     - 61
     - 61
   * - sched_spill_sign
     - the same with C2048 RSA signs on queue 0, one spilled as two sections
     - 47
     - 47
   * - sched_spill_faults
     - one write error (the job ends OK, and no spill starts in the 30,000 cycles until WRITE_ERROR is cleared), one read error (DMA_READ) and one tag mismatch (CONTEXT_INVALID)
     - 63, 1 failed
     - 62, 2 failed
   * - sched_spill_abort
     - aborts of two queues with a spilled job and of two with a spill or restore under way. The spilled jobs end ABORTED and release their records
     - 56
     - 52
   * - sched_spill_enable_clear
     - ENABLE cleared in the cycle after each of three decisions made with no record in use. IN_USE must be nonzero from the cycle after the decision, and no spill may be requested once the driver, reading IN_USE every eight cycles, has seen 0 and taken the area back for 20,000 cycles
     - 47
     - 47
   * - sched_spill_disabled
     - queue 0 disabled while one of its jobs is spilled, which is restored and ends
     - 22
     - 22
   * - sched_spill_quota
     - QUOTA 1 on queue 0, whose spilled job is restored
     - 44
     - 44
   * - sched_spill_lone_job
     - a lone job at two start phases with spilling enabled, never spilled and as long as without it
     - 0
     - 0
   * - sched_spill_shape
     - a C2048 job spilled for a queue that then leaves, while its own queue reserves one cell for a C256 head. When the spill ends, the reservation must take the shape of the spilled job within 8 cycles
     - 16
     - 16

dv/unit/sched_fairness runs the fairness mix with SPILL_HOLD 1 and eight
records (``SCHED_SPILL=0`` runs it without spilling). Seeds 4 and 5 give one
weight-1 queue 256-bit jobs only. With the spill-aware reservation of the
interface specification (section Admission), dv/unit/sched_fairness/run.sh
gives the shares below. Seeds 5, 6 and 7 miss the 5 % bound (queue 1
7.0 % over, queue 0 6.4 % over and queue 0 5.8 % over) and the other five
seeds meet it.

.. list-table::
   :header-rows: 1

   * - Seed
     - Queue 0 (1/8)
     - Queue 1 (1/8)
     - Queue 2 (2/8)
     - Queue 3 (4/8)
     - Spills
   * - 1
     - 0.1302
     - 0.1300
     - 0.2404
     - 0.4995
     - 117
   * - 2
     - 0.1304
     - 0.1240
     - 0.2402
     - 0.5054
     - 122
   * - 3
     - 0.1258
     - 0.1221
     - 0.2483
     - 0.5038
     - 124
   * - 4
     - 0.1270
     - 0.1284
     - 0.2466
     - 0.4979
     - 128
   * - 5
     - 0.1252
     - 0.1338
     - 0.2423
     - 0.4986
     - 136
   * - 6
     - 0.1330
     - 0.1281
     - 0.2468
     - 0.4921
     - 117
   * - 7
     - 0.1322
     - 0.1245
     - 0.2409
     - 0.5023
     - 129
   * - 8
     - 0.1246
     - 0.1263
     - 0.2524
     - 0.4967
     - 130

Before the reservation preferred sets without a job that has credit, seeds 1,
4, 5 and 7 missed on commit 78014c0 (seed 1 gave 0.1173, 0.1156, 0.2588 and
0.5083 with 105 spills). On seed 1, 351 of the 537 expiries with a
reservation then found a resident of the reserved set that was not
spillable, 358 times because its queue had credit, since the reservation took
the set of the least overdrawn resident queue. Overdrawn jobs of a reserved
set ran 10 % of all lane-cycles (48 % without spilling), and overdrawn jobs
outside it 45 % (11 % without), mostly on the segments of a set whose job is
being spilled. These breakdowns have not been repeated with the spill-aware
reservation.

wdw_keys
--------

wdw_keys is the key store. It holds 96 granules of 512 bytes in one
12,288 x 32 single-port RAM, with the granule metadata in flops: in use,
first granule of a key, valid, owner tag, and on the first granule the key
type, class, granule count, change state (idle, pending, busy), use count and
blinding-pair lock. It answers the scheduler's key checks, counts key uses,
runs the key commands, serves the sequencers' key requests over the transfer
bus, answers the binary read port of wdw_rev, sets up the system keys after
the boot table is loaded, and zeroizes the whole RAM after reset.

A key occupies consecutive granules from its handle. Its binary components
come first, least significant word first (N, then e, then for RSA_CRT p, q,
dp, dq and qinv at half the class size). The residue vectors follow, two
words per channel (word 2e holds the B1 residue of channel e and word 2e + 1
the B2 residue).

An RSA_CRT key of W words per operand (W = B/4) keeps its two halves in the
half class with c channels (33, 49 or 65). Half 0 belongs to p and half 1 to
q. The offsets below are words from the first word of the key.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Contents
     - Offset
     - Words
   * - n, e
     - 0, W
     - W, 2
   * - p, q, dp, dq, qinv (binary)
     - W + 2 + k W/2 for k = 0 to 4
     - W/2 each
   * - vector v of half h
     - 7W/2 + 2 + (7h + v) 2c
     - 2c
   * - p - 2, q - 2 (binary)
     - 7W/2 + 2 + 28c + h W/2
     - W/2 each

The vectors v of each half are N (0), MMK (1), R2 (2), R3 (3), qinv (4, half
0 only, zero in half 1), and the blinding pair A = r^e (5) and B = r^-1 (6)
of that half. The vectors qinv, A and B are in Montgomery form (x M1 mod p,
or mod q, below three times the half modulus). The Fermat
exponents p - 2 and q - 2 are read as component D of the key, the half
selecting which. The layout takes 1,214 of the 1,408 words of a C2048 key,
1,806 of 1,920 for C3072 and 2,398 of 2,560 for C4096.

.. list-table::
   :header-rows: 1
   :widths: 36 14 50

   * - Signals
     - Peer
     - Meaning
   * - ``i_key_chk_valid``, ``i_key_chk``, ``o_key_chk_valid``, ``o_key_chk``
     - sched
     - key check, answered exactly one cycle later. A KEY_SETUP into free granules claims them for the tenant in the same cycle, and a KEY_SETUP or KEY_DELETE of an existing key marks it (busy, or pending while its use count is not zero)
   * - ``i_key_use_valid``, ``i_key_use``
     - sched
     - use count +1 or -1, lock set or cleared
   * - ``i_key_cmd``, ``o_key_cmd_ready``, ``o_key_cmd_done_valid``, ``o_key_cmd_done_status``
     - sched
     - DELETE, SETUP_BEGIN, SETUP_END, one answer each
   * - ``o_sys_req_valid``, ``o_sys_req_handle``, ``o_sys_req_cls``, ``i_sys_req_ready``, ``i_sys_done_valid``, ``i_sys_done_ok``
     - sched
     - start-up key setups of granules 89, 90, 91, 93 and 95
   * - ``o_rd_req``, ``i_rd_data``
     - dma ``RD_KEY``
     - blob reads with the job's tag and requester ID
   * - ``i_key_req``, ``o_key_req_ready``, ``o_key_done_valid``, ``o_key_done_slot``
     - seq
     - ``KR_LOAD``, ``KR_STORE``, ``KR_BITS``, one at a time
   * - ``o_bits``, ``i_bits_ready``
     - seq
     - component words of ``KR_BITS``, most significant first
   * - ``o_xfer``, ``i_xfer_rsp[seg]``
     - seq
     - ``XF_WRITE`` of loaded vectors, ``XF_READ`` of stored ones (``src = XS_KEYS``)
   * - ``i_krd_valid``, ``i_krd``, ``o_krd_valid``, ``o_krd_data``
     - rev
     - binary word reads, answered in order. Words past the component or of a free granule read 0
   * - ``i_boot_done``, ``o_scrubbing``, ``o_sys_ready``, ``o_sys_error``
     - fwd, csr
     - start-up and status
   * - ``i_flush_valid``, ``i_flush_slot``
     - sched
     - abandons a sequencer request of the slot
   * - ``o_pair_busy``, ``o_pair_slot``
     - sched
     - a store of a blinding vector of an RSA_CRT key is running for the slot, whose retirement waits

The RAM serves three clients. The read port of wdw_rev goes first because its
answers have no back-pressure, then the sequencer requests, then the command
engine. A ``KR_LOAD`` walks the channels of the class and writes one bank word
per channel to lane (e mod L) of the right segment. A ``KR_STORE`` reads the
variable back with ``XF_READ`` and keeps at most four reads outstanding. A
``KR_BITS`` streams B/4 words for a private scalar and two words for the
64-bit public exponent.

SETUP_BEGIN reads the blob through ``RD_KEY``, stores the components and
checks them: N, p and q odd and long enough for their class (p and q in the
half class), e odd and not 1, dp < p, dq < q and qinv < p, and an EC_PRIV d
in [1, n - 1] against the group order in the system granule. A failure gives
KEY_INVALID, a read error DMA_READ. An RSA_CRT key that passes then gets its
Fermat exponents p - 2 and q - 2, read a word at a time from the least
significant end with the borrow carried, about 3 cycles a word. For EC_PRIV
and X25519_PRIV keys the
scheduler follows with SETUP_END at once. For MOD, RSA_PUB and RSA_CRT keys
the key-setup program runs between the two commands and stores N, MMK, R2
and R3 with ``KR_STORE``. SETUP_END with ok marks the key valid, and without
ok zeroizes and frees the granules. DELETE zeroizes and frees them.

After ``i_boot_done`` the command engine writes the constant system blobs
(the curve primes and orders, 2^255 - 19, the curve coefficient b or a24 in
component E, and Gx and Gy in components P and Q of granules 89 and 91),
marks the system keys busy with owner 0xFF and asks the scheduler for one
setup job per key. ``o_sys_ready`` rises when all of them end with OK, and
``o_sys_error`` when one fails. Without X25519 granule 95 stays empty.

A store of a blinding vector reads the job's bank, so the key store raises
``o_pair_busy`` for its slot and the scheduler holds the slot's retirement,
flush and key release until it ends. A flush that still meets such a store is
an assertion failure. The sequencer holds a stop from the store of A until the
store of B is issued, so the key always holds a whole pair.

Measured by dv/unit/keys (make test): the start-up, whose scrub of the RAM
takes 12,288 cycles, 22 key setups with their blob checks, 423 key checks
against a model of the ownership rules, round trips of residue vectors through
the bank, and the Fermat exponents of CRT keys in every class whose p and q
borrow across words.

wdw_fwd
-------

wdw_fwd turns binary operands into residues and writes them into a bank
over the transfer bus. It also loads the boot table into the constant slices
of the lanes. The parameters ``UNITS`` (nine) and ``CHANNELS`` (129) set the
number of conversion units and of channels the converter holds. A build with
fewer channels converts only the classes that fit, which ``a_class_fits``
checks. The reduced layout of ``make pnr`` has one unit of 15 rows.

A load request from a sequencer enters a queue of four. Its source is the
input buffer (through ``RD_OPERAND``), the entropy port, or binary words from
wdw_rev. The feed stage byte-reverses big-endian beats, reads a little-endian
operand one beat at a time from its top and clears its bit 255, and hands
32-bit words to the converter most significant first. Each 64-bit entropy
word gives its high half, then its low half. Nine channel units run a Horner
recurrence r = r 2^32 + w modulo 2^32 - c, where 2^32 folds back in as c, and
unit u serves channels u, u + 9, u + 18 and so on. The drain writes each
channel as one bank word {B2 residue, B1 residue} to lane (e mod L), address
dst F + (e div L), of the right segment. Loads run one at a time through
feed, conversion and check.

Every input word is also copied to wdw_rev on ``fwd_word`` so that wdw_rev
can range-check the operand against a key component. An entropy load can carry
a range check too. An entropy value that is zero, or that fails its range
check, is drawn again at once, overwriting the variable, before any other load
runs. A load with ``CHK_RESIDUE`` (a modulus in key setup) reports
``range_fail`` when any channel has a zero B1 or B2 residue. A load with
``to_bits`` writes nothing to the bank. A load from wdw_rev waits in a park
of its slot until wdw_rev offers that slot's stream, so a long key-setup
stream holds back only later loads of its own slot. ``o_rev_want_slot``
rotates over the parks while nothing is offered and holds from the first
offered word to the last. A park is wanted only from its second cycle on,
so the time to a stream is the same whether or not the wanted slot has to
move to it.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Signals
     - Peer
     - Meaning
   * - ``i_ld``, ``o_ld_ready``
     - seq
     - load request ``ld_req_t``
   * - ``o_ld_done_valid``, ``o_ld_done``
     - seq
     - {slot, dst, range_fail} once the last bank word is written and the range result is known. Loads of a slot complete in order
   * - ``o_op_req``, ``i_op_data``
     - dma ``RD_OPERAND``
     - operand reads with the job tag
   * - ``o_boot_req``, ``i_boot_data``
     - dma ``RD_BOOT``
     - boot-table reads with SYS_RID
   * - ``i_ent_valid``, ``i_ent_data``, ``o_ent_ready``
     - top port
     - 64-bit entropy words
   * - ``o_fwd_word``
     - rev
     - copy of every input beat {slot, data, first, last, check, class, key, component, to_bits, byte order}
   * - ``i_chk_valid``, ``i_chk``
     - rev
     - range-check result of a load
   * - ``i_rev_word``, ``o_rev_want_valid``, ``o_rev_want_slot``
     - rev
     - binary words of a wdw_rev stream, most significant first, for the slot wanted
   * - ``o_xfer``
     - seq
     - ``XF_WRITE`` of bank words and ``XF_CWRITE`` of constant-slice words
   * - ``i_boot_start``, ``i_boot_cfg``, ``o_boot_status``
     - csr
     - boot-table load with the captured base, length and requester ID
   * - ``i_flush_valid``, ``i_flush_slot``
     - sched
     - drops every queued, parked or running load of the slot

The boot loader reads the 280,048-byte table in order and checks its length
and the parameter word 0x0200_000A of each class section present in the
build. Each table word becomes one ``XF_CWRITE`` to the lane and constant
address of its channel. One-segment classes are written into all four
segments and two-segment classes into both pairs in the same cycle, so a
word costs one bus cycle. A DMA error or a wrong parameter word stops the
requests, and the load ends once every issued beat has returned. The failure
is kept in a flag of its own and copied into DMA_ERROR or PARAM_ERROR in the
cycle BUSY falls (checked by ``a_error_when_ended``), so a START written as
soon as BOOT_ERROR is seen starts a new load. A wrong length sets LEN_ERROR
without starting the load.

Measured by dv/unit/fwd (make test, full and reduced build): residues of
every load source, class and byte order against BIGNUM, entropy redraws after
a zero draw and after failed range checks, the zero-residue check on moduli
built as multiples of a channel prime, flushes, and the boot table, with a
check in every cycle that no error bit shows while the load is busy and a
restart written as soon as a read error or a wrong parameter word is seen. The
full build writes 70,005 constant words in a boot load of 87,301 cycles, and
the build without C4096 writes 36,078 words in 79,024 cycles. A 4096-bit
operand takes 2,072 cycles from request to ``ld_done``.

The unit has no RAM. The Horner accumulators and the load queue are flops.

wdw_rev
-------

wdw_rev converts RNS values back to binary and does the multi-word binary
steps of the programs. It reads CRT weights from the bank over the transfer
bus, writes results through ``WR_RESULT``, returns binary words to wdw_fwd
and bit words to the sequencers, and range-checks operand copies from
wdw_fwd.

Requests enter a table of eight entries. Two contexts share one word-serial
arithmetic unit: the job context runs every request except M1 mod N, and the
setup context runs M1 mod N in its own area of the working RAM. Each context
takes the oldest request it can run whose slot has no older request waiting,
so the requests of a slot complete in order. The contexts alternate whole
passes round robin. The arithmetic unit has three pipelined 32x32
multipliers built from 16x16 partial products, and it works one 32-bit word
per cycle.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Request
     - Action
   * - ``RV_STORE``
     - convert variable src, reduce below the modulus of (key, comp), write B bytes at addr
   * - ``RV_TO_FWD``
     - convert and reduce, send the words to wdw_fwd for an ``LS_REV`` load
   * - ``RV_ZERO_TEST``
     - flag = (value mod modulus == 0)
   * - ``RV_COMPARE``
     - flag = (reduced value equals the operand last received for the slot)
   * - ``RV_M1_MOD_N``
     - A = M1 mod N in binary, words to wdw_fwd
   * - ``RV_KEY_TO_FWD``
     - stream key component comp to wdw_fwd
   * - ``RV_MOD_N``
     - value mod n to wdw_fwd
   * - ``RV_BLIND``
     - k + rho n from the slot's nonce and 8 bytes of entropy, streamed to the bit buffer as (8B + 64) / 32 words
   * - ``RV_GARNER``
     - q h + s_q, with h converted from src and reduced below p, and s_q the operand last received for the slot, written at addr at twice the class size
   * - ``RV_PEER_TO_FWD``
     - as ``RV_TO_FWD``, reading src in the bank of slot s XOR 4
   * - ``RV_BITS``
     - the operand last received from wdw_fwd for the slot, streamed to the bit buffer

A bit operand (a ``to_bits`` load or a captured stream) is held in the
operand buffer while an ``RV_BITS`` or ``RV_BLIND`` of its slot waits, and
it is used up when that request finishes. A second forwarded value with its
own ``RV_BITS`` can therefore be queued behind the first.

Conversion reads the B1 halves of variable src as CRT weights xi_e, which the
program has formed with a PMUL by \|(M1/m1_e)^-1\|. It accumulates
S = sum xi_e M1/m1_e by incremental products (S = S m_k + xi_k P,
P = P m_k), takes alpha from the top 10 bits of every weight with the offset
1/2, which is exact for values below 3N, subtracts alpha M1, and then
subtracts 2N and N, each kept only when the result is non-negative. M1 mod N
takes M1 from the prime table and runs a non-restoring shift and add or
subtract with a fixed step count per class. A range check compares the
operand copy, 128 bits at a time from the most significant beat, against the
key component words.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Signals
     - Peer
     - Meaning
   * - ``i_rev``, ``o_rev_ready``
     - seq
     - request ``rev_req_t``
   * - ``o_rev_done_valid``, ``o_rev_done``
     - seq
     - {slot, flag, status}, one per request not flushed, after the last output word
   * - ``o_bits``, ``i_bits_ready``
     - seq
     - bit words, most significant first, ``last`` on the final word
   * - ``o_xfer``, ``i_xfer_rsp[seg]``
     - seq
     - ``XF_READ`` of weights. The data return on the segment's response with ``src = XS_REV``
   * - ``o_wr_req``, ``o_wr_data``, ``i_wr_rsp``
     - dma ``WR_RESULT``
     - results with the job tag
   * - ``i_fwd_word``, ``o_chk_valid``, ``o_chk``
     - fwd
     - operand copies and range results
   * - ``o_rev_word``, ``i_rev_want_valid``, ``i_rev_want_slot``
     - fwd
     - binary words, offered only for the slot wdw_fwd wants
   * - ``o_krd_valid``, ``o_krd``, ``i_krd_valid``, ``i_krd_data``
     - keys
     - binary key words {handle, comp, word}, answered in order, at most eight outstanding
   * - ``i_flush_valid``, ``i_flush_slot``
     - sched
     - drops every request, operand and stream of the slot
   * - ``i_ob_*``, ``o_ob_*``
     - spill, sched
     - operand entries read out, cleared and loaded at a spill or restore (see Spill port)

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Memory
     - Organization
     - Contents
   * - working RAM
     - 512 x 64, four 128 x 64 1R1W
     - job area (words 0 to 255), setup area (256 to 447), bit area (448 to 511)
   * - operand buffer
     - two 256 x 64, 1R1W in 128-word tiles
     - the latest operand of each slot, 32 beats of 128 bits per slot

Both are cleared after reset, one word per cycle. Measured by dv/unit/rev
(make test), with every input ready, in cycles from request to
``o_rev_done``:

.. list-table::
   :header-rows: 1

   * - Class
     - C256
     - C384
     - C1024
     - C1536
     - C2048
     - C3072
     - C4096
   * - ``RV_STORE``
     - 143
     - 206
     - 804
     - 1,570
     - 2,591
     - 5,398
     - 9,234
   * - ``RV_ZERO_TEST``
     - 135
     - 206
     - 804
     - 1,570
     - 2,590
     - 5,403
     - 9,238
   * - ``RV_M1_MOD_N``
     - 1,595
     - 2,297
     - 23,069
     - 28,249
     - 37,940
     - 107,882
     - 145,438

``RV_PEER_TO_FWD`` is ``RV_TO_FWD`` on the weights of the same bank in the
other segment pair (slot s XOR 4), with the output still for slot s. The RSA
sign uses it to bring s_q into the p half. ``RV_MOD_N`` is built but no ROM
program uses it yet.

Spill port
~~~~~~~~~~

The operand entry of a slot is the only state of wdw_rev that a later
request of the same job reads: s_q between the q half and the Garner step of
a C4096 sign, the nonce of ``RV_BLIND`` and the operand of ``RV_COMPARE``.
The areas of the working RAM, the flags of the arithmetic unit, the output
buffers and the state of an operand copy in progress hold values of one
request or load only, and a request clears the area it used before it
completes. An entry is 32 beats of 128 bits in the operand buffer with a
word count and a fresh flag in flops. The spill port reads an entry out for a spill record,
clears it once the record is written, and loads a record's entry into the
job's new slot at a restore. The port logic is in ``wdw_rev_spill`` and the
restore writes in ``wdw_rev_chk``. Until wdw_spill is built, ``wdw_top``
ties the port off with no request, clear or load.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Signals
     - Peer
     - Meaning
   * - ``i_ob_read_valid``, ``o_ob_read_ready``, ``i_ob_read_slot``
     - spill
     - read-out of the slot's entry
   * - ``o_ob_beat_valid``, ``i_ob_beat_ready``, ``o_ob_beat_slot``, ``o_ob_beat_index``, ``o_ob_beat_data``
     - spill
     - beats 0 to 31 of the entry, in order
   * - ``o_ob_beat_words``, ``o_ob_beat_fresh``
     - spill
     - word count (9 bits, 0 to 128 words of 32 bits) and fresh flag of the entry, the same on every beat of a read-out
   * - ``i_ob_load_valid``, ``o_ob_load_ready``, ``i_ob_load_slot``, ``i_ob_load_index``, ``i_ob_load_data``
     - spill
     - beats 0 to 31 of a restored entry, in order
   * - ``i_ob_load_words``, ``i_ob_load_fresh``
     - spill
     - word count and fresh flag of the restored entry, taken with beat 31

Beat k is word k of the slot's entry as wdw_rev holds it, so beat 0 carries
the most significant 128 bits of the operand, and within a beat bits 127:96
hold the most significant 32-bit word. Beats at or past the word count
divided by four are sent as zero, whatever an earlier and longer operand of
the slot left in the buffer. A read-out does not change the entry.

A read-out takes the count and the fresh flag with its request and shows
them on every beat, so wdw_spill can place them in context word 6 from the
first beat before it takes that beat. One read-out runs at a time, and the
next request is taken once the last beat of the previous one has been
taken. With ``i_ob_beat_ready`` held high and the read port free, beat 0 is
offered 3 cycles after the request is taken and beat 31 is taken 34 cycles
after it. A buffer of three beats absorbs backpressure.

A clear sets the count and the fresh flag to 0 in the next cycle, so no
later request of the slot reads the operand, and then zeroizes the 32 beats
one per cycle, as a flush of the slot does. A load writes each beat in the
cycle it is taken and sets the count and the fresh flag with beat 31, and
the entry can be used from the next cycle. A load of a slot whose
zeroization is still pending waits until it has ended, and while any slot is
zeroized, loads, operand copies and captured streams all wait.

The port serves drained slots only. From a read-out request until its last
beat is taken, and from the first to the last beat of a load, the slot must
have no request in the table or at ``i_rev``, no operand copy or captured
stream under way and no flush or clear, and a read-out and a load never name
the same slot. A spillable job and a job being restored have nothing
outstanding, so the scheduler and wdw_spill keep this by construction. The
clear of a spilled slot comes after the last beat of its read-out. Load
beats come in order of index for one slot at a time. ``wdw_rev_spill``
asserts each of these rules.

Read-outs share the read port of the operand buffer with the arithmetic
unit, which reads it in passes of ``RV_COMPARE``, ``RV_GARNER``,
``RV_BLIND`` and ``RV_BITS``. Loads share the write port with operand copies
from wdw_fwd and captured streams. On each port, when the spill side and the
converter both want it in a cycle, the spill side wins only if it was
refused in the previous cycle, so under steady contention the two alternate.
The arithmetic unit stalls its word issue in a cycle it loses. A transfer of
32 beats therefore delays the converter's other slots by at most 32 cycles,
and a contended beat waits at most one cycle. Beats past the operand need no
read and do not take the port.

wdw_seq
-------

wdw_seq holds four sequencer cores, one per segment, with two job contexts
each, one per bank. The parameter ``SEGS`` (four by default, or one or two)
sets how many cores are built, for the reduced layout of ``make pnr``. The
outputs of the segments left out are zero and their slots never read free. The context of slot s lives in core s[2:1] at bank s[0].
The core of a job's lead segment runs its program and feeds its own
multiplication engine, and the micro-operations of that engine go to every
segment of the job. The other cores leave that bank's context unused.

A context holds the job, the program counter, the instruction register, a
two-level loop stack and a two-level call stack, the 5-bit bit register with
the previous bit, a scoreboard of pending variables, counts of outstanding
loads, reverse-converter and key-store requests, and the failure and end
status. Instruction fetch reads the ROM of ``wdw_prog_pkg`` combinationally,
the running context first. The instruction set and programs are described in
the programs document.

A core owns its engine in four states. From idle it runs the context whose
run flag is set. When the flag falls it drains the engine (no new
macro-instruction, in-flight MMs finish), has the engine zeroize the lane
temporaries, and returns to idle. ``o_ctx_drained`` is high while the
context is not the engine owner or the engine is idle. A context reports
done once it has ended or failed (or was stopped), has no request
outstanding and is drained.

A stop (``i_ctx_stop``) halts the program before its next instruction, and
the context then reports ABORTED. Once the context has issued the conversion
of its output (``RV_STORE`` or ``RV_GARNER``) the job's status is fixed and a
stop is ignored. The job ends with OK and its whole output, or with
DMA_WRITE when a write of the output fails, because that failure still stops
the context. An output conversion is issued only after the one before it has
completed, so a write error on r of an ECDSA sign stops the job before s is
converted. The p half of a split RSA_CRT sign issues ``RV_GARNER`` only once
the q half has ended with OK, so a later stop finds the q half already
done. A context that has issued its output conversion is past its last
macro-instruction, which no spill decision accepts, so the flag is not part
of the saved context. ``a_output_after_last``, ``a_output_not_saved`` and
``a_output_status_fixed`` check these rules.

A stream of wdw_rev (``RV_TO_FWD``, ``RV_KEY_TO_FWD``, ``RV_MOD_N``,
``RV_PEER_TO_FWD`` and ``RV_M1_MOD_N``) starts only once the ``LS_REV`` load
that takes its words waits in wdw_fwd. A stop or failure that meets a context
after such a request is granted and before its load is issued is therefore
held until the load is issued. Otherwise the request would never end and the
context would never report done. That load of a stopping context waits only
for the engine to leave the bank, because a parked instruction of a stopped
context never runs.

A macro-instruction that waits in the core's register when the drain begins
is not handed to the engine while its context is unfinished. It is parked in
a register of the context's bank and issued first when that context runs
again. A CHINV stays in the register for its eight engine steps, with the
step number in imm[2:0], so the steps not yet accepted are parked in the same
way. No operation that the engine accepts holds it longer than an MM of the
class (see Macro-instructions in the programs document), so a drain that
parks lasts at most one MM latency. While an instruction is parked, the
context sends no request that needs a quiet engine and does not end. A parked
instruction of a context that is stopped or fails is dropped at retirement.

The last macro-instruction of a program (the ``last`` mark) is, in an
exponentiation, the PMUL by the CRT weights after the final MM, and it waits
for that MM to complete. The engine reports room for the instruction it is
offered (``o_op_room``) once the cycles since its last acceptance reach the
instruction's own engine time plus 4, so the instruction would end no later
than an MM accepted now. ``o_ctx_last`` rises once the register holds the last
macro-instruction and the engine has room for it or has accepted it. A drain
issues the last macro-instruction when ``o_ctx_last`` was high in the cycle
before the run flag fell, which is the cycle of the scheduler's swap decision.
The job then ends from its bank and is never started again. Otherwise the
drain parks it like any other instruction and the job runs again for it, so a
drain never lasts longer than one that waits for an MM accepted as the run
falls (checked by ``a_drain_within_mm``). A context executes its finish
instruction only once the engine has accepted its last macro-instruction.
This covers the q half of a split RSA_CRT sign, whose last PMUL is followed
directly by finish.

The two contexts of a split RSA_CRT job sit in the same bank of cores 0 and
2 (slots s and s XOR 4), and each sees the other's done flag, counted only
when that half ended with OK. The context in core 2 is the q half. It maps
the components p and dp named by the program to q and dq and sets the half
of its key-store requests, and ``JC_CRT_Q`` jumps only there. A C4096 sign
context does the same for instructions with key select 3.

The transfer bus of each segment is arbitrated round robin among wdw_fwd,
wdw_keys, wdw_rev and a turn of the sequencer, and the winner is registered
onto ``o_seg_xfer[seg]``. The segment's own zeroize and the spill client share
the sequencer's turn and take it alternately when both wait. A source that
can use the bus is therefore granted within four grants of its segment, and
the zeroize or the spill within eight. A transfer to the bank that the
segment is running waits for ``o_bank_port_free`` of its engine. Transfers
to the other bank are always allowed. An ``XF_CWRITE`` needs every segment
of its mask free in the same cycle, so it goes first. Retirement zeroizes the slot's bank in every
segment the job held, one address per cycle with ``XF_ZERO``. After reset
every bank of every segment is zeroized (``o_scrubbing``).

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Signals
     - Peer
     - Meaning
   * - ``i_job_start_valid``, ``i_job_start``
     - sched
     - load job ``job_t`` into the context of its slot. It is resident, not running
   * - ``i_ctx_run[s]``
     - sched
     - level, context s may issue. At most one per segment
   * - ``i_ctx_stop[s]``
     - sched
     - level, abort or error. The program stops at its next boundary and reports done. Ignored once the output conversion is issued
   * - ``i_ctx_retire[s]``
     - sched
     - event after done. Clears the context and zeroizes its bank
   * - ``o_ctx_done[s]``, ``o_ctx_status[s]``
     - sched
     - level until retirement, with OK or the program's status (ABORTED after a stop)
   * - ``o_ctx_drained[s]``, ``o_ctx_ready[s]``, ``o_ctx_last[s]``
     - sched
     - not issuing and nothing in flight, next instruction can issue, last macro-instruction taken into the core's register
   * - ``o_ctx_free[s]``
     - sched
     - slot empty and its bank zeroized on every segment it held
   * - ``o_ld``, ``i_ld_done``
     - fwd
     - loads, round robin over the eight contexts
   * - ``o_rev``, ``i_rev_done``, ``i_rev_bits``
     - rev
     - reverse-converter requests, completions and bit words
   * - ``o_key``, ``i_key_done_valid``, ``i_key_bits``
     - keys
     - key-store requests (``KR_LOAD``, ``KR_STORE``, ``KR_BITS``), completions and bit words. Key-store bits go first when both bit streams name one slot
   * - ``i_fwd_xfer``, ``i_keys_xfer``, ``i_rev_xfer``
     - fwd, keys, rev
     - transfer requests, one at a time per source
   * - ``o_seg_xfer[seg]``
     - lanes
     - one registered transfer per segment and cycle
   * - ``o_seg_uop[seg]``, ``o_ring_ctl[seg]``
     - lanes, ring
     - micro-operation and ring control of the engine active on the segment, registered

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Memory
     - Organization
     - Contents
   * - bit buffer
     - 64 x 64 1R1W per context, eight in all
     - 4,096 bits of exponent or scalar, consumed from the most significant bit of the first word

A bit stream must fill whole buffer entries, so every stream is an even
number of 32-bit words. Measured by dv/unit/seq (make test) with its own
engine model in place of wdw_mme: every program against the C++ model, jobs
on several contexts at once, stops and swaps, the q half of a C2048 RSA_CRT
sign whose run flag falls while finish waits behind its last PMUL, a C256
exponentiation whose run flag falls while its last PMUL waits with room and
which must end without running again, the same two cycles into that wait,
when the PMUL is parked and the job runs again, a stop that meets an ECDH, an
ECDSA sign (between r and s) and an exponentiation in the cycle after the
grant of its output conversion, a write error on the r of an ECDSA sign, and
the scrub of all eight banks, which takes 513 cycles.

Context save and load
~~~~~~~~~~~~~~~~~~~~~

A context spill writes a job out of its slot and restores it later, in the
same slot or in another slot of the same shape. The sequencer reads a parked
context out as 36 words of 128 bits and loads such words into the slot of a
restore, so that the job resumes at the instruction where it was parked. The
bank words go separately over the transfer buses.

A slot is parked when its job is resident and unfinished (``o_ctx_free`` and
``o_ctx_done`` low), its run flag is low and ``o_ctx_drained`` is high, it is
held by ``i_ctx_hold``, it is neither stopped nor failed, it has neither
taken its last macro-instruction nor executed finish, and it has no load,
reverse-converter or key-store request outstanding. ``o_ctx_parked`` reports exactly this state. A held context takes
no step of its program, not even a jump, a bit fetch or a request that needs
no engine, so its registers stay as they were saved until the slot is
cleared. ``i_ctx_hold`` must never be high together with ``i_ctx_run`` of the
slot. ``o_ctx_quiet`` reports the same state without the hold, the run flag
and the drain (resident, unfinished, neither failed nor ended, no load,
reverse-converter or key-store request outstanding), so the scheduler can
tell at a slice expiry whether a job could be spilled. ``o_ctx_last_taken``
is high from the cycle after the context takes its last macro-instruction
into the core's register until the slot is cleared, also while that
instruction is parked in the core, when ``o_ctx_last`` is low. A spill raises the hold with the run flag already low, waits for
``o_ctx_parked``, saves the slot, reads its bank words and then clears the slot
with ``i_ctx_retire`` while the hold is still high. A retirement of a held
context need not wait for done, and it zeroizes the bank on every segment the
job held, as any retirement does. A spill that is abandoned drops the hold and
the job carries on.

A save starts with a request (``i_save_valid``, ``i_save_slot``) and sends the
36 words in order on ``o_saved_word``, each with the slot, and
``o_saved_last`` on word 35. One save runs at a time, and the slot must stay
parked until its last word has been taken. The four register words leave one
per cycle, and the bit-buffer words one every four cycles.

A restore starts with the scheduler's request (``i_restore_valid``), which
gives each section its slot, bank set and generation. From that cycle the
slots are held and reported neither free nor parked, until their context is
loaded or they retire. The spill unit then sends the 36 words of each section
with its slot and generation, equal on every word. Words 0 to 3 are staged,
and words 4 to 35 write the bit buffer, one word in every two cycles
(``o_load_ready`` is low in the second). No word reaches the context before
the tag of the whole record has matched. When the spill unit answers with
``i_restore_done_ok``, the staged words load the context of each section, one
section a cycle from the next cycle on, and the context is then resident and
held until the scheduler starts it with its run flag. When the restore fails,
the staged words are cleared in the cycle after the answer, and the slots stay
held with no context until the scheduler retires them. That retirement
zeroizes the bank of each slot on exactly the segments that the request gave
it. A save and a load may run at the same time on different slots.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Signals
     - Peer
     - Meaning
   * - ``i_ctx_hold[s]``
     - spill
     - level, context s takes no step. Never with ``i_ctx_run[s]``
   * - ``o_ctx_parked[s]``
     - spill
     - slot s may be saved
   * - ``o_ctx_quiet[s]``
     - sched
     - slot s holds an unfinished job with nothing outstanding
   * - ``o_ctx_last_taken[s]``
     - sched
     - context s has taken its last macro-instruction
   * - ``i_save_valid``, ``o_save_ready``, ``i_save_slot``
     - spill
     - save request for a parked slot
   * - ``o_saved_valid``, ``i_saved_ready``, ``o_saved_slot``, ``o_saved_last``, ``o_saved_word``
     - spill
     - saved words in order, 128 bits each, last on word 35
   * - ``i_load_valid``, ``o_load_ready``, ``i_load_slot``, ``i_load_gen``, ``i_load_word``
     - spill
     - words of a saved context for a slot of the restore, with the slot and the new generation
   * - ``i_restore_valid``, ``i_restore_sec[1:0]``, ``i_restore_gen[1:0]``
     - sched
     - restore request as the spill unit takes it, with the slot, segment mask and generation of each section (a section with an empty mask is unused)
   * - ``i_restore_done_valid``, ``i_restore_done_ok``, ``i_restore_job``
     - spill
     - answer of the restore, with the class, operation, queue, tenant and flags of the job from the record table
   * - ``i_spill_valid[k]``, ``o_spill_ready[k]``, ``i_spill[k]``
     - spill
     - bank word transfer (``XF_READ`` or ``XF_WRITE``) of a held or free slot on the bus of segment k, one per cycle

The saved words are the registers that a later instruction of the job reads.
Bits not listed are zero.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Contents (bits)
   * - 0
     - job: slot (2:0), generation (6:3), segment mask (10:7), class (13:11), operation (17:14), queue (23:18), tenant (31:24), requester ID (47:32), descriptor flags (55:48), key handle (62:56), exponent length (78:63), system job (79). Status: blinding pair half written (80), flag of the last reverse-converter result (81), signature check of the last checked load (82), last macro-instruction issued (83), ``o_ctx_last`` (84), failure status (92:85), failed (93), end status (101:94), ended (102)
   * - 1
     - input buffer address (63:0), output buffer address (127:64)
   * - 2
     - program counter (79:70), loop depth (69:68), loop starts (67:58 level 1, 57:48 level 0), loop counts (47:35 level 1, 34:22 level 0), call depth (21:20), return addresses (19:10 level 1, 9:0 level 0). Macro-instruction parked in the core for the bank (121:80, as ``mac_op_t``) and its valid bit (122)
   * - 3
     - bit register (61:57), previous bit (56), bit public (55), bit step (54:42), window count (41:29), leading bits to skip (28:16), first window length (15:13), constant exponent position (12:0). Bit buffer: stream words received (122:115), entries written (114:108), half entry pending (107), held stream word (106:75), read position (74:62)
   * - 4 + k
     - bit-buffer entries 2k (127:64) and 2k + 1 (63:0), k = 0 to 31. An entry holds two stream words, the earlier one in its high half. Entries at or above the written count are sent as zero, because they may still hold bits of an earlier job

The instruction register is not saved, because it holds the ROM word at the
program counter and is fetched again after a load. The scoreboard and the
request counts are empty in a parked context, and the current bit-buffer
entry is read again from the buffer. Nothing of the job stays in the
multiplication engine, which is empty after the drain, or in the lane
temporaries, which the drain zeroizes.

The loaded job takes its slot, generation and segment mask from the restore
request, and its class, operation, queue, tenant and descriptor flags from
``i_restore_job``. The requester ID, key handle, exponent length, system
flag, addresses, status, program state and bit buffer come from the record,
which is authenticated by then. No other saved field names a segment or bank,
because variables are numbered within the bank and every request takes its
slot, generation and segments from the job. The half of a split RSA_CRT job
(sign or key setup) is told by bit 2 of its slot, so such a context may move
to the other bank but not to the other pair.

A matched record whose job word disagrees with ``i_restore_job``, or whose
segment mask shifted to the new lead segment differs from the bank set of the
request, fails ``a_load_shape``, and a half loaded into the other pair fails
``a_load_half``. A context loaded before its tag matched fails
``a_load_after_match``, a slot of a restore that issues a request or reports
done before its load fails ``a_restore_slot_idle``, and a retirement before
the load that zeroizes another bank set fails ``a_restore_zero_mask``. A save
request for a slot that is not parked fails ``a_save_parked``, and a first
load word for a slot that the restore was not given fails ``a_load_given``. A
reset drops a save or load in progress and every staged word, no request is
taken while reset is asserted, and the port is idle in the first cycle after
reset.

The bank words of a spilled job move over the transfer buses through the
spill client, which has one port per segment bus. Port k takes one
``XF_READ`` or ``XF_WRITE`` of one lane and address of segment k, and its
request must name segment k alone (``a_spill_port_seg``). On each bus the
port takes the sequencer's turn of the round-robin arbitration, which it
shares with the zeroize of that segment. The two alternate when both wait,
so neither is starved. The four ports are arbitrated independently, and a
section of two or four segments moves one word on each of its buses in the
same cycle when the buses are free. A request may name only a bank of a
held slot, or of a free slot whose zeroize has ended (checked on every port
by ``a_spill_parked_or_free``). The sequencer sends it with src
``XS_SEQ``, which no zeroize reads with, so the answer of a read is the
segment response with that src, 4 cycles after the request reaches the
bus.
Variable v of a class with F slots per lane is held at addresses vF to
vF + F - 1 of every lane, so a job's bank words are addresses 0 to nF - 1
of each of the 16 lanes of each of its segments, where n is the variable
count of its program. ``job_bank_words`` in ``wdw_prog_pkg`` gives nF. The
counts are computed at elaboration from the highest variable that the ROM
tables of each program family name, counting the renamed copy of a ladder
variable and the 32 entries of a table read, and a spill of a held slot
past them fails ``a_spill_within_job``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Programs
     - Variables n
   * - key setup of MOD and system keys
     - 28
   * - key setup of RSA_CRT keys
     - 32
   * - ECDH, ECDSA sign and verify
     - 122
   * - modular exponentiation, RSA public
     - 64
   * - X25519
     - 46
   * - RSA_CRT sign
     - 69
   * - refused jobs
     - 4

A C2048 exponentiation therefore spills 64 x 2 words in each of 64 lanes,
64 KB.

Measured by dv/unit/seq (make test): a P-256 ECDH parked in its ladder
(inside the ladder-step call, 131 of its 256 scalar bits consumed), saved,
cleared and loaded into its own slot and into slot 3 (the other bank of
segment 1), and another parked two cycles into an engine hold of an MM, so
that the core parks that MM with it, moved from slot 2 to slot 5. Each ends
with the result of OpenSSL and the macro-instructions of an uninterrupted
run, and every request after the load carries the new generation and
segment mask. The testbench also checks the saved job word, the loop and
call depths, the bit position and the bit-buffer words against the job and
its scalar, a load into a resident slot that fails ``a_load_given``, and a
reset after ten saved words, followed by a save and load that completes.
Two failed restores move a P-256 ECDH parked in slot 0 to slot 3 beside a
P-384 ECDH in slot 5, one from a record whose job word names a C2048 job on
four segments and one from random words, as a replayed or exchanged record
decrypts. In both, slot 3 takes no job, its retirement zeroizes bank 1 of
segment 1 and neither bank 1 of segments 0 and 3 nor the bank of the P-384
job, and the P-384 job ends with its result.
A third case spills the bank words of a parked P-256 ECDH from slot 0 to
slot 2 through the spill client, 122 words in each of 16 lanes each way.
Its reads meet the zeroize of slot 1 on segment 0, and its writes meet the
transfers of a P-384 ECDH running in slot 3. A fourth case spills a parked
C1024 exponentiation from slot 0 to slot 5 (segments 0 and 1 to segments 2
and 3), 128 words in each of 16 lanes of both segments each way, beside a
C1024 exponentiation running in slot 1. The testbench checks every spill
transfer on the segment buses against its request, that no spill request
waits more than 8 cycles, that the zeroize words stay at most 8 cycles
apart, and that the two segments of the C1024 section carry spill words in
the same cycle for at least half of its words. Every job ends with its
result.

wdw_mme
-------

wdw_mme turns macro-instructions into one lane micro-operation (``dp_uop_t``)
and one ring control word (``dp_ringctl_t``) per cycle for the segments of
the running job. It is instantiated inside each wdw_seq core. The
macro-instruction semantics and issue rules are in the programs document.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Signals
     - Peer
     - Meaning
   * - ``i_op_valid``, ``o_op_ready``, ``i_op``
     - seq core
     - macro-instruction ``mac_op_t``. Ready means accepted, in order
   * - ``i_cls``, ``i_bank``
     - seq core
     - class and bank of the running context. A class change blocks issue for one cycle
   * - ``o_uop``, ``o_ring_ctl``
     - lanes, ring
     - through one register in wdw_seq to the lanes
   * - ``o_idle``
     - seq core
     - nothing in flight, one cycle late
   * - ``o_op_room``
     - seq core
     - the cycles since the last acceptance cover the offered operation's own engine time plus 4, so it would end within one MM of now
   * - ``o_bank_port_free``
     - seq transfer arbiter
     - a transfer to the running bank may be granted this cycle
   * - ``i_zero_temps``, ``o_zero_done``
     - seq core
     - zeroize the lane temporaries and ring state, then a one-cycle pulse

The engine keeps four MM slots (``wdw_mme_mm``), a short-operation unit
(``wdw_mme_short``) and a program unit for PMUL, LDC, CHINV and TSEL
(``wdw_mme_prog``). Each MM follows a fixed per-class schedule
(``mm_plan`` in ``wdw_dp_pkg``): operand reads and B1 products, the B1-to-B2
extension as waves x slots laps of the ring, the B2 step that forms u and
sigma, the B2-to-B1 extension, and the B1 result with its alpha correction.
Schedules started a whole number of initiation intervals apart never use the
same multiplier, bank port, constant port, hold register, adder, ring
injection or alpha cycle, and an assertion (``a_mm_no_collision``) checks
this in simulation. Another (``a_prog_within_mm``) checks that PMUL, LDC,
TSEL and every CHINV step leave the engine no later than an MM of the class
accepted in the same cycle. A new MM places its operand reads straight into
the outgoing timeline, so it starts in the cycle it is accepted. An instruction
that reads or writes a variable of an MM can be accepted in the cycle that
the last write of that MM leaves the engine, because every bank access of the
MM has left by then and the instruction's own accesses leave later through
the same register stage to the lanes. Short
operations are inserted into a six-cycle window wherever the bank ports and
the adder are free.

Measured by dv/unit/chan (make test), from MM acceptance to the last result
write at the lanes, with the register stage between engine and lanes:

.. list-table::
   :header-rows: 1

   * - Class
     - C256
     - C384
     - C1024
     - C1536
     - C2048
     - C3072
     - C4096
   * - MM latency (cycles)
     - 88
     - 112
     - 178
     - 276
     - 306
     - 500
     - 828
   * - Initiation interval (cycles)
     - 27
     - 35
     - 168
     - 266
     - 296
     - 490
     - 818
   * - MMs in flight
     - 4
     - 4
     - 4
     - 4
     - 4
     - 4
     - 2

A basis extension takes waves x slots x ring-length cycles at one multiply
per lane and cycle. A joined ring is one position longer than its lanes
because of its return or wrap register. In C1536 and C3072 h exceeds the
ring length, so a second, short wave of two rows follows the first. Its
lanes put each value on the ring a second time once the first copies have
moved on, so both rows share one lap, and an extension takes three ring
lengths plus h minus the ring length. The next MM's first products cannot
share the gap between an MM's two extensions, which its own u and sigma
products take, so the interval of the multi-slot classes is two extensions
plus 2F + 32 cycles. For C256 and C384, 27 and 35 are the smallest intervals
found free of collisions.

wdw_lane
--------

wdw_lane is one ring element, instantiated 64 times. It executes the
micro-operation of its segment on its own channels. The lane-specific
values arrive on the constant port ``i_const``. They are the prime offsets c
of the six channels a lane can own in both bases (one channel of a
one-segment class, two of a two-segment class and three of a four-segment
class), which slots of each class hold a channel, whether the lane is job
lane 0 of each class, and the lane's segment and position. The top level ties
the port to ``lane_constants(n)`` from ``wdw_lane_pkg`` for lane n, so every
lane is the same module and synthesis maps it once. The channel tag is the
channel number and is built from the slot and the lane position. A slot that
holds no channel reduces modulo the prime of channel 0.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Signals
     - Peer
     - Meaning
   * - ``i_const``
     - top
     - constant lane tables, ``lane_const_t``, which must not change
   * - ``i_uop``
     - seq
     - micro-operation of the segment
   * - ``i_xfer_valid``, ``i_xfer``
     - seq
     - transfer of the segment. ``XF_WRITE`` and ``XF_READ`` act when ``lane`` matches, ``XF_ZERO`` in every lane, ``XF_CWRITE`` when the lane matches and the segment is in ``seg_mask``
   * - ``o_xfer_rsp_valid``, ``o_xfer_rsp``
     - ring
     - read data of an ``XF_READ`` with its source
   * - ``o_ring``
     - ring
     - value injected onto the ring {inject, valid, tag, value}
   * - ``i_bcast``
     - ring
     - ring value at the lane, the tag of the next value, and alpha

The datapath has a 32x32 multiplier in two stages of 16x16 partial products,
four accumulators of 74 bits, a folding reducer modulo 2^32 - c in two stages
(three folds and a final subtraction, c from the prime table), a modular add
and subtract unit for both halves, a small-factor multiplier for alpha
corrections and immediates, 16 hold registers of 32 bits, a masked table
select and forwarding from the reducer to the operands. Every modular step
computes both candidates and selects on the carry. The Fermat exponent
m - 2 of CHINV comes from the lane's own offset as the complement of c + 1.

A zero micro-operation clears the hold registers at once and the other
temporaries one cycle later. The hold registers also clear in reset. The
other temporaries have no reset, but reset leaves their clear pending, so
every temporary holds zero before the first operation after a reset.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Memory
     - Organization
     - Contents
   * - bank
     - two per lane, each 256 x 64 as two 128 x 64 1R1W
     - one resident job per bank, {B2, B1} residues
   * - constant slice
     - 2048 x 32, single port
     - per class and slot, the matrix-A row, the matrix-B row and five channel constants

The compute port of a bank serves the running job and the transfer port
serves the other bank, or the running bank when the engine leaves the port
free. A transfer write lands one cycle after the request so that a half
write (``half_en`` not 11) can merge with the old word, and a read in the
cycle of a write to the same word returns the new word. Lane 0 needs the
most constant words, 1,859 with C4096 and 1,070 without, and an
elaboration-time check fails the build if the need exceeds 2,048. Measured
by dv/unit/chan, an ``XF_READ`` returns its word on the segment response a
fixed 4 cycles after the request is issued to the segment's transfer bus.

wdw_ring
--------

wdw_ring holds one ring register per lane, the segment join multiplexers, one
alpha accumulator per segment and the per-segment collection of transfer
read responses.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Signals
     - Peer
     - Meaning
   * - ``i_ring_cfg``
     - sched
     - ``join_low`` (segments 0 and 1), ``join_high`` (2 and 3), ``join_all``
   * - ``i_ring_ctl[seg]``
     - seq
     - zero, short ring, alpha first, accumulate, done and direction, in step with the micro-operation
   * - ``i_lane_ring``, ``o_lane_bcast``
     - lanes
     - injected values and the ring view of each lane
   * - ``i_lane_xfer_rsp``, ``o_seg_xfer_rsp[seg]``
     - lanes, rev, keys
     - read responses, at most one lane per segment and cycle, registered

A value moves one lane per cycle. A one-segment job closes its ring after
lane 8 (C256) or lane 12 (C384), so a lap takes h cycles. A joined ring
passes through one extra register: the return register of a pair, or the
wrap register from segment 3 to segment 0 of the whole ring. The alpha
accumulator of the job's lead segment sums the top 10 bits of each value
passing its first lane, adds 1 (B1 to B2) or 1/2 (B2 to B1) in units of
2^-10, shifts, and broadcasts alpha to every lane of the job through one
register. Ring zero clears the ring registers, return registers and alpha
state of the segment. The ring has no RAM. Its four configurations are
exercised by dv/unit/chan.

wdw_spill
---------

wdw_spill writes a drained job out to its spill record and reads it back in.
It holds the spill key and the record table, runs AES-256-GCM at one 128-bit
block per cycle, and moves the plaintext between the record and the job's
banks, sequencer contexts and reverse-converter operand entries. The
scheduler decides what is spilled and restored and keeps the job entries,
and wdw_dma carries the ciphertext. The record layout seen at the AXI4 port
is in the interface document, section Context spill.

The cipher is the GCM engine ``wdw_spill_gcm`` with its AES-256 counter
pipeline and its GHASH multiplier, each a module of its own. wdw_spill feeds
it the IV, the identity block and data blocks, and takes the output blocks
and the tag. The DMA clients ``RD_RESTORE`` and ``WR_SPILL`` are described
under wdw_dma and the context port of the sequencers under wdw_seq. This
section gives how wdw_spill uses them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``wdw_spill``
     - the unit, its ports and the monitor signals
   * - ``wdw_spill_table``
     - record table, SPILL_STATUS and the queue counts
   * - ``wdw_spill_key``
     - key draw from the entropy port and the spill counter
   * - ``wdw_spill_ctrl``
     - request order, DMA requests, message start, tag and tag compare, done
   * - ``wdw_spill_block``
     - block assembly of a spill and write-back of a restore
   * - ``wdw_spill_rec_pkg``
     - record layout, identity block and IV

Record table
~~~~~~~~~~~~

The table has eight entries in flops, one per record.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Field
     - Bits
     - Contents
   * - state
     - 3
     - ``SP_FREE``, ``SP_SPILL`` (writing), ``SP_ABANDON`` (write error, waiting for the last response), ``SP_HELD`` (record valid), ``SP_RESTORE`` (reading)
   * - job
     - 4
     - the scheduler's job number
   * - identity
     - 48
     - record, queue, tenant, class, opcode and descriptor byte 2, the first six bytes of the identity block
   * - layout
     - 11
     - sections (1 or 2), section class and V, from which the record length follows
   * - IV
     - 64
     - the spill counter value taken at the spill's start
   * - tag
     - 128
     - the tag computed at the end of the spill, valid in ``SP_HELD``

An entry is in use in every state but ``SP_FREE``, and wdw_csr shows it in
SPILL_STATUS.IN_USE together with the records the scheduler has reserved. The
table, the spill counter and the key words are reset to zero. The round keys
and the hash key are not reset, but the engine stays unready after a reset
until a new key has been expanded, so a reset loses every record. ``o_record_free`` shows every free
record below RECORDS, and the scheduler reserves from them at its spill
decision. The entry is
written at the clock edge that takes the request, so the record is no longer
free from the next cycle on.

WRITE_ERROR and INTEGRITY are set by the end of a failed transfer and
cleared by a 1 in ``i_status_clear``. In a cycle with both, the bit is set.
Each spill that ends with OKAY gives one ``SPE_SPILL`` event and each restore
one ``SPE_RESTORE`` or ``SPE_RESTORE_FAIL`` event, for the queue in the
identity. An abandoned spill gives none.

Key draw
~~~~~~~~

When the scrub ends, wdw_spill takes the first four entropy words through
the top-level port, whose ready it drives until then, and only after that
hands the port to wdw_fwd. The ready rises only after ``i_scrubbing`` has
been seen high and then low, so no word is taken before the scrub. The GCM
engine expands the 15 round keys into flops, one per cycle, encrypts the
zero block to form the hash key H, and wdw_spill then raises KEY_READY, 33
cycles after the fourth word. The spill
counter is cleared when the key goes to the engine. The key words are
cleared once the round keys are formed, so the key exists only as round
keys. No spill or restore request is taken before KEY_READY.

Cipher pipeline
~~~~~~~~~~~~~~~

The AES pipeline has 14 round stages, each one AES-256 round with its round
key, and takes one counter block per cycle. Only the forward cipher is
built, because counter mode decrypts with it. For a record with IV ``iv``
wdw_spill first enters J0 = {``iv``, 32'd1}, whose result masks the tag, and
then {``iv``, k + 2} for cipher block k. The counter blocks enter as soon
as the message starts, ahead of the data, and the pipeline holds as a whole
while its last stage has a block that is not taken (see wdw_spill_gcm).

The GHASH multiplier forms Y = (Y xor X) H in GF(2^128) on one block per
cycle, with the multiply and its reduction in one stage. It takes the
identity block, then every ciphertext block, then the length block
{64'd128, 64'(8 x record bytes)}. The tag is the last Y xor E(J0).

A restore compares the computed tag with the stored one as the OR of the
bitwise XOR of all 128 bits, taken in one cycle, so the time of the compare
does not depend on where the tags differ.

Spill
~~~~~

The scheduler sends a spill request {job, record, split, slot and segment
mask of each section, identity} once the job's contexts have drained and its
run flags are low. From the request the contexts issue nothing. wdw_spill
takes V from the operation and key type, and the section class from the
class, halved for RSA_SIGN and the RSA_CRT key setup. It then:

1. writes the identity and takes the spill counter as IV, which then counts
   up,
2. issues one ``WR_SPILL`` request for the whole record at
   SPILL_BASE + r x 2^17 (the client takes up to 8,191 beats, and the
   largest record has 6,213),
3. enters J0 and the identity block,
4. streams the plaintext of each section in record order: the 36 saved
   context words from the context port of wdw_seq, the 32 operand beats and
   the operand status block of the slot's entry from wdw_rev, and the bank
   words by ``XF_READ`` through the sequencers' spill client on the transfer
   bus of each of the section's segments,
5. XORs each plaintext block with its keystream block and hands the
   ciphertext to ``WR_SPILL`` and to GHASH,
6. after the last block, forms the tag and waits for the response of every
   write.

The tag is taken from the engine after the last block, and the spill ends
with the client's ``i_wr_done``, which comes after the B of every burst.
With every response OKAY it stores the tag, sets ``SP_HELD`` and reports the
spill done. The scheduler then clears every per-slot state of the job (see
Per-slot state) and zeroizes its banks, as at a retirement but without a
completion record and without releasing the key. With an error response it
sets WRITE_ERROR, holds the record in ``SP_ABANDON`` until the last response,
frees it and reports the spill failed, and the job stays resident. The
client reports an error only with its end, which follows the last response,
so the entry is in ``SP_ABANDON`` for one cycle and is free from the cycle
of the spill done.

The bank words of a section are read with segment k of word j on the bus of
that segment, through the port of the sequencers' spill client for that
bus. Each port takes one request per cycle, so the bank words of a section
of two or four segments move at 16 bytes per cycle in either direction when
the buses are free, which is the rate of the cipher. Both words of a block
of a one-segment section use the same bus, so such a section moves at 8
bytes per cycle. ``XF_READ`` returns its word a fixed 4 cycles after it
reaches the bus. The transfers go to a bank that runs no context and take
a turn in the bus arbitration like any other source, so the other bank's
loads and key transfers can slow a spill but never stop it. The bit-buffer
entries at or above the context's fill count and the operand beats
past the slot's operand are sent as zero. Operand beat k is word k of the
slot's entry in the operand buffer, the most significant 128 bits of the
operand first, as wdw_rev holds it, and bank word j is sent as the 64-bit
value read, little-endian in the block.

Restore
~~~~~~~

The scheduler admits the spilled job into a free bank set with fresh slots
and generations and sends a restore request {job, record, slot, segment
mask and generation of each section}. wdw_spill then:

1. sets ``SP_RESTORE`` and issues one ``RD_RESTORE`` request for the whole
   record,
2. enters J0 and the identity block,
3. takes each ciphertext beat from the restore buffer together with its
   keystream block, hands the beat to GHASH and XORs it with the keystream,
4. writes the plaintext back in record order: the 36 context words through
   the context port, where the sequencer stages them, the operand beats and
   status to wdw_rev, and the bank words by ``XF_WRITE`` through the
   sequencers' spill client into the new slot's banks,
5. after the last beat, forms the tag and compares it.

It frees the record and reports the restore with OK, DMA_READ (an error on
any beat, after every read has returned) or CONTEXT_INVALID (a tag mismatch,
which also sets INTEGRITY). A read error takes precedence over the tag. The
done follows the last bank write that the spill client has taken, so no
write of the record reaches a bank after the scheduler has seen the done.

The answer also carries the job's class (as its contexts run in it),
operation, queue, tenant and descriptor flags from the record table
(``o_restore_job``), and the sequencer gives these to the loaded context. The
context words stay staged in the sequencer until a restore with OK, so no job
takes its identity, shape or program state from a record before its tag has
matched. The operand entry, the bit buffer and the banks are written as the
plaintext arrives, but only into the slots and bank set that the scheduler
gave the restore, which no job uses until the context is loaded. On a failure
the scheduler retires those slots. The retirement zeroizes exactly the bank
set of the request, clears the operand entries with the slot flush and resets
the bit-buffer pointers.

Block assembly
~~~~~~~~~~~~~~

``wdw_spill_ctrl`` takes one request at a time. Of a spill and a restore
request that both wait, the one that was valid alone first is taken first.
The control reads the table entry in the cycle after the request, forms the
block count in the next, and then offers the message start to the engine and
the request to the DMA client. Block assembly starts with the message.

On a spill ``wdw_spill_block`` fills one input register of the engine from
the part of the section under way: saved context words, operand beats, the
status block, then bank words, one block of two words per cycle. Each
segment of the section reads its own words of the record in order, lane by
lane within an address, and the words of a second section after those of
the first. The reads run ahead of the context and operand parts. Each
segment has a response buffer of eight words, and a read is issued to a
segment only while it has fewer than eight words issued and not yet taken,
because the responses cannot be stalled. A block is taken once both of its
words are buffered. Words j and j + 1 lie on segments k and k + 1 of one
lane in a section of two or four segments, and on lanes n and n + 1 of the
one segment otherwise. Because the buffers are read in word order,
responses that come back on different buses in another order still form
the blocks in record order. Responses with a source other than ``XS_SEQ``
are ignored. The engine output goes straight to ``WR_SPILL``, with
``last`` on the final block.

On a restore the ciphertext beats pass through the same input register, and
each output block is held in one register until its part of the section has
taken it: the load port for the context words, the operand load port for
beats 0 to 30, and the bank write queues for a bank block. Each segment has a
write queue of four words, whose head drives the port of that segment. A
bank block enters the queues of its one or two segments when they have room
for both of its words, judged from their fill at the start of the cycle.
The bus grants therefore stop at the queues and do not reach back through
the output register and the cipher to the restore buffer, which keeps that
path short at 320 MHz. The restore ends once the last block has entered the
queues and every queue has drained. Beat 31 of the operand is held until
the status block arrives, because the operand load port takes the word
count and fresh flag with that beat.

Per-slot state
~~~~~~~~~~~~~~

A record holds, besides the bank words, every state outside the bank that a
later instruction of the job reads. The list below comes from the RTL of
wdw_seq, wdw_rev, wdw_fwd, wdw_keys and wdw_mme. Each of these states is
cleared at the end of every spill and written into the new slot at the
restore.

.. list-table::
   :header-rows: 1
   :widths: 38 14 18 30

   * - State
     - Unit
     - Record part
     - Cleared after a spill by
   * - program counter (the instruction register is fetched again after a load)
     - wdw_seq context
     - context word 2
     - retirement of the held slot
   * - loop stack (depth, two start addresses, two counts) and call stack (depth, two return addresses)
     - wdw_seq context
     - context word 2
     - retirement of the held slot
   * - bit register, previous bit, public-bit flag and the bit-fetch counts (bit step, windows, leading bits to skip, first window length, constant-exponent position)
     - wdw_seq context
     - context word 3
     - retirement of the held slot
   * - flag of the last reverse-converter result (read by ``JC_ZERO`` and ``IK_FAIL``), signature-check kind of the last checked load, end flag and end status of a half of a split job that has ended
     - wdw_seq context
     - context word 0
     - retirement of the held slot
   * - parked macro-instruction and its valid flag, a CHINV with its step number in imm[2:0] included
     - wdw_seq core, per bank
     - context word 2
     - retirement of the held slot
   * - bit-buffer entries, stream words received, entries written, held stream word and read position
     - wdw_seq bit buffer
     - context words 3 to 35
     - retirement of the held slot
   * - operand entry of the slot (s_q between the q half and the Garner step of a C4096 sign, the nonce of ``RV_BLIND``, the operand of ``RV_COMPARE``), its word count and its fresh flag
     - wdw_rev
     - operand part and operand status
     - spill port clear (see wdw_rev, Spill port), which acts on the entry as a slot flush does
   * - bank words of variables 0 to V - 1
     - wdw_lane
     - bank part
     - bank zeroize

No other state outside the banks survives a spillable job. The loads queued
or parked in wdw_fwd, the requests in the table of wdw_rev, the key-store
requests and blinding-pair stores of wdw_keys, the MM engine's scoreboard
and operations in flight in wdw_mme, the context's pending-variable
scoreboard and request counts, and the DMA transfers of the slot exist only
while something is outstanding, which a spillable job never has. The lane
temporaries, ring registers and alpha accumulators are zeroized at every
swap. At the restore the new context takes its slot, generation and segment
mask from the restore request, its class, operation, queue, tenant and flags
from the record table, and its other job fields from the matched record.

Section layout
~~~~~~~~~~~~~~

A section of the record holds, in this order: the 36 words of the
sequencer's saved context (word w at bytes 16w to 16w + 15, as the wdw_seq
section lists them under Context save and load), the 32 beats of the slot's
operand entry, one operand status block with the entry's word count in bits
8:0 and its fresh flag in bit 9, and the bank words. A spillable context has
no failure recorded, has not taken its last macro-instruction and has no
blinding pair half written, so those bits of context word 0 are 0 in every
record.

Scheduler handshake
~~~~~~~~~~~~~~~~~~~

The scheduler owns the job entries and the contexts' hold and run flags, and
wdw_spill moves the data. The types are in ``wdw_pkg`` (``spill_req_t``,
``restore_req_t``, ``spill_done_t``, ``restore_done_t``).

A spill goes as follows. At the spill decision the scheduler raises
``i_ctx_hold`` of every slot of the job, with its run flag low, and waits
until ``o_ctx_parked`` of each is high. It then sends the spill request with
the record it reserved at the decision, the job's slots, their
segment masks and the job's identity. wdw_spill answers with one spill done
{job, record, ok}. With ok the scheduler retires the held slots, which
zeroizes their banks, clears the operand entries (``i_flush_valid`` of
wdw_rev) and marks the job spilled. Without ok it drops the hold and the job
is a resident standby job again. wdw_spill never drives the hold, run, stop
or retire flags.

A restore goes as follows. The scheduler admits the spilled job into free
slots of its shape with new generations, raises their hold and sends the
restore request with those slots, segment masks and generations, which the
sequencer takes at the same handshake. wdw_spill sends the context words of
each slot, the operand entries and the bank words, and answers with one
restore done {job, record, status}. With ``ST_OK`` the sequencer loads the
contexts and the scheduler drops the hold, and the job is a standby job that
can become ready. With any other status the slots have no context, and the
scheduler ends the job with that status and retires them. A
restore never waits for a spill, and wdw_spill runs one transfer at a time in
the order the requests were taken.

Signals
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Signals
     - Peer
     - Meaning
   * - ``i_spill_cfg``, ``i_status_clear[1:0]``
     - csr
     - SPILL_BASE, SPILL_CTRL and SYS_RID (``spill_cfg_t``), and W1C writes of INTEGRITY (bit 1) and WRITE_ERROR (bit 0)
   * - ``o_spill_status``
     - csr, sched
     - KEY_READY, WRITE_ERROR, INTEGRITY and IN_USE (``spill_status_t``)
   * - ``o_event_valid``, ``o_event``
     - csr
     - one count of Q_SPILLS, Q_RESTORES or Q_RESTORE_FAILS for a queue (``spill_event_t``)
   * - ``o_record_free[7:0]``
     - sched
     - records free and below RECORDS
   * - ``i_spill_req_valid``, ``o_spill_req_ready``, ``i_spill_req``
     - sched
     - spill of a parked job into a free record
   * - ``i_restore_req_valid``, ``o_restore_req_ready``, ``i_restore_req``
     - sched
     - restore of a held record into the job's new slots
   * - ``o_spill_done_valid``, ``o_spill_done``
     - sched
     - one cycle, after the last write response of the spill
   * - ``o_restore_done_valid``, ``o_restore_done``
     - sched, seq
     - one cycle, after the tag compare or the last read of a failed restore
   * - ``o_restore_job``
     - seq
     - with the restore done, the class (as the contexts run in it), operation, queue, tenant and flags of the job from the record table (``job_t``, other fields zero)
   * - ``i_scrubbing``
     - top
     - the key is drawn when it falls
   * - ``i_ent_valid``, ``i_ent_data``, ``o_ent_ready``, ``o_ent_owned``
     - top port
     - entropy words. ``o_ent_owned`` is high from reset until the fourth key word is taken, and wdw_fwd gets no word while it is high
   * - ``o_save_valid``, ``i_save_ready``, ``o_save_slot``, ``i_saved_valid``, ``o_saved_ready``, ``i_saved_slot``, ``i_saved_last``, ``i_saved_word``
     - seq
     - save of a parked context, 36 words
   * - ``o_load_valid``, ``i_load_ready``, ``o_load_slot``, ``o_load_gen``, ``o_load_word``
     - seq
     - 36 context words for each slot of a restore
   * - ``o_xfer_valid[3:0]``, ``i_xfer_ready[3:0]``, ``o_xfer[3:0]``
     - seq
     - the ports of the sequencers' spill client, port k on the bus of segment k, each with one ``XF_READ`` or ``XF_WRITE`` per cycle and src ``XS_SEQ``
   * - ``i_xfer_rsp_valid[3:0]``, ``i_xfer_rsp[3:0]``
     - ring
     - the segments' transfer responses, of which those with src ``XS_SEQ`` answer the reads
   * - ``o_ob_read_valid``, ``i_ob_read_ready``, ``o_ob_read_slot``, ``i_ob_beat_*``, ``o_ob_beat_ready``
     - rev
     - read-out of a slot's operand entry
   * - ``o_ob_load_valid``, ``i_ob_load_ready``, ``o_ob_load_slot``, ``o_ob_load_index``, ``o_ob_load_data``, ``o_ob_load_words``, ``o_ob_load_fresh``
     - rev
     - load of a restored operand entry
   * - ``o_wr_req_valid``, ``i_wr_req_ready``, ``o_wr_req``, ``o_wr_valid``, ``i_wr_ready``, ``o_wr_data``, ``i_wr_done``, ``i_wr_err``
     - dma ``WR_SPILL``
     - ciphertext of a spill
   * - ``o_rd_req_valid``, ``i_rd_req_ready``, ``o_rd_req``, ``i_rd_valid``, ``o_rd_ready``, ``i_rd_data``
     - dma ``RD_RESTORE``
     - ciphertext of a restore

Monitor signals
~~~~~~~~~~~~~~~

The testbench binds a monitor into wdw_spill that reads these signals of its
body, so their names and meaning are fixed. The key needs none, because the
monitor takes the four words that pass ``i_ent_valid`` and ``o_ent_ready``
while ``o_ent_owned`` is high.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Signal
     - Meaning
   * - ``mon_spill_start``, ``mon_spill_record``, ``mon_spill_iv[63:0]``
     - one cycle at the start of every spill, an abandoned one included, with its record and spill counter value
   * - ``mon_tag_store``, ``mon_tag_record``, ``mon_tag[127:0]``
     - one cycle when a spill's tag is stored, with the tag as the byte string of the GCM tag (byte k on bits 8k + 7 to 8k)

Measured results
~~~~~~~~~~~~~~~~

The unit testbench ``dv/unit/spill`` (make test) is described in the
verification document, section Unit testbenches. Every case passes on the
RTL of this section. The rates are measured by ``dv/unit/spill_rate`` (make
test), which passes when the C2048 restore reaches 12 bytes per cycle. It
runs each record from the request to the done at a memory latency of 100
cycles, with the DMA and sequencer models never stalling. A spill ends with
the last write response, which the model returns 20 to 79 cycles after the
last beat.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Figure
     - Restore
     - Spill
   * - C2048 MODEXP record (66,640 bytes, four segments)
     - 4,285 cycles, 15.55 bytes per cycle (target 12)
     - 4,356 cycles, 15.30 bytes per cycle
   * - C1024 MODEXP record (33,872 bytes, two segments)
     - 2,237 cycles, 15.14 bytes per cycle
     - 2,274 cycles, 14.90 bytes per cycle
   * - C256 ECDH record (16,720 bytes, one segment)
     - 2,141 cycles, 7.81 bytes per cycle
     - 2,183 cycles, 7.66 bytes per cycle

The fourth key word is followed by KEY_READY after 33 cycles (limit 100),
as ``dv/unit/spill`` reports. A one-segment record stays near 8 bytes per
cycle, because both words of each of its blocks use one bus. The DMA client
alone reaches 15.59 bytes per cycle (wdw_dma, Spill and restore).

Size
~~~~

The AES pipeline synthesizes to 68,509 cells and the GHASH multiplier to
40,145 (``make synth-spill_aes`` and ``make synth-spill_ghash``, figures in
wdw_spill_gcm below). The whole unit synthesizes to 134,889 cells with a
setup slack of 1,250 ps at the slow corner before placement
(``make synth-spill``, mapped for area as the cipher blocks are), so its
control, the response buffers and write queues of the four spill ports
included, adds about 36,920 cells to the GCM engine. The worst path runs
from ``i_restore_req_valid`` through the request choice to
``o_spill_req_ready``, and every path that ends at a flop has at least
1,535 ps.
One layout run routes at most 60,000 cells on the build machine, so make pnr
lays the unit out in parts: each half of the AES pipeline (seven rounds), the
GHASH multiplier, the key expansion, the key (``wdw_spill_key``), the record
table, the controller, the block assembly (``wdw_spill_block``) and the GCM
mode logic (``wdw_spill_gcm_mode``). wdw_spill, wdw_spill_gcm and
wdw_spill_aes hold only instances. The scheduler with its 16 job entries must
stay under 60,000 cells.

wdw_spill_gcm
~~~~~~~~~~~~~

wdw_spill_gcm encrypts or decrypts a message with AES-256 in GCM mode (NIST
SP 800-38D, Recommendation for Block Cipher Modes of Operation:
Galois/Counter Mode) and computes its tag. It contains the key expansion
(``wdw_spill_keyexp``), a cipher pipeline of 14 round stages
(``wdw_spill_aes``, built from two halves of seven rounds in
``wdw_spill_aes_rounds``), a GHASH accumulator (``wdw_spill_ghash``) and the
mode logic (``wdw_spill_gcm_mode``: counter blocks, GHASH input choice, output
register and tag).
Byte k of every key, IV, AAD, data and tag port is bits 8k+7:8k, which is the
AXI byte lane order, so the memory image of a block is the GCM byte string.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - clock, synchronous active-low reset
   * - ``i_key_valid``
     - in
     - 1
     - one-cycle pulse that takes ``i_key`` and starts the key expansion and the hash key
   * - ``i_key``
     - in
     - 256
     - AES-256 key, byte k of the key (FIPS 197 order) in bits 8k+7:8k
   * - ``o_key_ready``
     - out
     - 1
     - round keys and hash key ready, low from reset and from the cycle after ``i_key_valid`` until done
   * - ``i_start_valid``, ``o_start_ready``
     - in, out
     - 1
     - message start handshake, ready only while ``o_key_ready`` is high and no message is in progress
   * - ``i_start_iv``
     - in
     - 96
     - IV
   * - ``i_start_aad``
     - in
     - 128
     - exactly one block of additional authenticated data
   * - ``i_start_decrypt``
     - in
     - 1
     - 0: the input is plaintext and GHASH runs over the output, 1: the input is ciphertext and GHASH runs over the input
   * - ``i_start_blocks``
     - in
     - 16
     - number of 16-byte data blocks, 1 to 65,535
   * - ``i_in_valid``, ``o_in_ready``, ``i_in_data``
     - in, out, in
     - 1, 1, 128
     - input block handshake
   * - ``o_out_valid``, ``i_out_ready``, ``o_out_data``
     - out, in, out
     - 1, 1, 128
     - output block (input XOR keystream) handshake, blocks in input order
   * - ``o_tag_valid``, ``i_tag_ready``, ``o_tag``
     - out, in, out
     - 1, 1, 128
     - tag handshake, offered after the last output block has been taken

The IV is 96 bits, so J0 is IV || 0^31 || 1 and the data blocks use the
counter blocks inc32(J0) onward. The tag is GHASH_H(A || C || len(A) ||
len(C)) XOR E_K(J0) with len(A) = 128. A new message can start in the cycle
after its predecessor's tag has been taken.

A key is expanded at one round key per cycle into the pipeline's round-key
flops. The hash key H = E_K(0^128) then passes through the pipeline and is
written into the GHASH unit. A stage holds its round key and 16 S-boxes, each
the depth-16 circuit of Boyar and Peralta (A depth-16 circuit for the AES
S-box). The keystream does not depend on the data, so a message issues its
counter blocks into the pipeline from the cycle after the start handshake, one
per cycle, followed by J0 for the tag. The pipeline has a single stall. Every
stage advances in a cycle in which the last stage is empty or its block is
taken, so a keystream block waits in the last stage for its input block while
the stages behind it hold. ``o_in_ready`` is high while a keystream block
waits and the output has room. The output holds two blocks (a register and a
skid entry), so ``o_in_ready`` never depends on ``i_out_ready`` in the same
cycle. With ``i_in_valid`` and ``i_out_ready`` held high one block passes
every cycle. GHASH takes the ciphertext in the cycle of the input handshake,
and its 128 x 128 carry-less multiply with the reduction completes in one
cycle inside the accumulation loop, so it never stalls the data.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Cycle
   * - ``i_key_valid``
     - 0
   * - ``o_key_ready`` rises
     - 31
   * - start handshake
     - 0
   * - ``o_in_ready`` first high
     - 15
   * - ``o_out_valid`` for an input block
     - 1 after its input handshake
   * - ``o_tag_valid`` rises
     - 4 after the last input handshake, or 1 after the last output handshake if that is later

The outputs of a handshake are low while ``i_rst_n`` is low, and after reset
``o_key_ready`` stays low until a key has been taken and expanded. Round
keys and the hash key are not reset. A key taken while a message is in
progress leaves that message's output and tag undefined, and its hash key is
computed once the message has ended. A start with ``i_start_blocks`` of zero
returns the tag of empty data.

Each block is synthesized by ``make synth-<block>`` (``spill_aes``,
``spill_aes_rounds``, ``spill_ghash`` and ``spill_gcm``). ABC maps them for
area, because its delay script gives half the cipher pipeline 29 % more cells
for the same slack. The figures are at the slow corner before placement, with
the 3.125 ns clock.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Block
     - Cells
     - Setup slack (ps)
   * - ``wdw_spill_aes_rounds`` (rounds 1 to 7)
     - 31,461
     - 1,315
   * - ``wdw_spill_aes``
     - 68,509
     - 1,327
   * - ``wdw_spill_ghash``
     - 40,145
     - 2,172
   * - ``wdw_spill_gcm``
     - 97,970
     - 1,736

The whole cipher pipeline is past the 60,000 cells that one layout run
routes, so ``make pnr`` lays out each half of ``wdw_spill_aes_rounds``
(blocks ``spill_aes_rounds`` and ``spill_aes_back``, 31,461 and 36,877
cells), ``wdw_spill_ghash`` and ``wdw_spill_gcm_mode`` as blocks of their
own. The results document gives which of them have been laid out.

Not built
---------

* The use of ``RV_MOD_N``.
