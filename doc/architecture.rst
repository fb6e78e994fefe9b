Wadowice-PKE architecture
=========================

The engine is built around 64 lanes, each a 32-bit residue channel element
with its own multiplier, reducer and register banks. The lanes sit on a ring
that passes values from lane to lane, and the ring splits into four segments
of 16 lanes. A job holds one, two or four adjacent segments, chosen by its
size class, and runs a microcode program on them. Host-visible behaviour is
specified in the interface document. This document describes how the design
meets it.

The arithmetic is the residue-number-system Montgomery multiplication of the
CRNS article, Appendix A.1 (conversions and the offset alpha) and Appendix
A.3 (reduction), with k = 32, prime moduli 2^32 - c, lazy results below 3N
and no control flow that depends on data. The internal interfaces of the
units are described in the units document, and the instruction set and ROM
programs in the programs document.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Unit
     - Role
   * - wdw_csr
     - AXI4-Lite subordinate. Global control, boot-table load control, slice and quantum, and the registers of the 64 queues
   * - wdw_fetch
     - descriptor reads into one head buffer per queue, the take checks that need only the descriptor, completion records, per-queue interrupts and halts
   * - wdw_dma
     - AXI4 manager with 64-bit addresses, 128-bit data and 16 reads in flight. Serves descriptor, operand, key-blob, boot-table, result and completion transfers. Tags every request with its job and generation and reports each error to that job
   * - wdw_sched
     - deficit round robin on lane-cycles, admission and reservation, bank and segment allocation, ring configuration, slice timer, swaps, zeroize control, abort and retirement
   * - wdw_keys
     - 48 KB key store in 96 granules of 512 bytes with an owner tag each, key checks, use counts and locks, key setup and delete, blinding pairs, start-up system keys, scrub
   * - wdw_fwd
     - binary-to-RNS converter for operands, entropy words and values returned by wdw_rev, and the boot-table loader into the constant slices
   * - wdw_lane
     - one ring element, 64 instances. Multiply-accumulate pipeline, folding reducer, modular add and subtract, two banks, a constant slice and forwarding
   * - wdw_ring
     - ring registers, segment join multiplexers, one alpha accumulator per segment and the alpha broadcast
   * - wdw_seq
     - four sequencers, one per segment, with two job contexts each, the ROM programs and a Montgomery-multiplication engine per sequencer
   * - wdw_rev
     - CRT reverse converter, constant-time final reduction, range, zero and on-curve checks, the verify compare and the multi-word binary steps of key setup, scalar blinding and CRT recombination
   * - wdw_spill
     - context spill and restore (not built yet): AES-256-GCM at one block per cycle, spill key drawn from the entropy port, and a record table with IV, tag and job identity per record (see Context spill)

Data path
---------

Descriptors and operand bytes enter through wdw_dma. wdw_fwd turns each
operand into residues and writes them into the job's bank over the transfer
bus of each of its segments, while wdw_rev receives the same words and checks
their range. Key constants move from wdw_keys into the bank over the same
buses. At the end of a program the lanes compute the CRT weights of the
result, the transfer bus reads them out to wdw_rev, and wdw_rev hands binary
result words to wdw_dma. wdw_fetch then writes the completion record.

Each segment has one transfer bus, and its sequencer arbitrates it among
wdw_fwd, wdw_keys, wdw_rev and zeroize. Entropy words join the operand stream
of wdw_fwd, so a program loads random values like operands. Values that
wdw_rev forms in binary (r = x mod n in ECDSA, A = M1 mod N in key setup, s_q
for the Garner step and blinded scalars) go back into the bank through
wdw_fwd's input, tagged with their job, and the program takes them with a
load-from-rev instruction. wdw_rev reads the binary key components it needs
(n, p, q, d) from wdw_keys over its own read port.

Size classes and channel placement
----------------------------------

A class with h channels uses the first 2h primes of a fixed list of 258
primes 2^32 - c with c ascending and below 2^13. The list is a generated
constant table in ``wdw_primes_pkg``, committed together with its generator.
Channel e takes prime 2e for basis B1 and prime 2e + 1 for B2. Channel e sits
in lane (e mod L) of the job's lanes at slot (e div L), and its two residues
share one 64-bit bank word, B2 in bits 63:32 and B1 in bits 31:0. Variable v
of a job uses bank addresses v F + f for slot f. With 256 words per bank and
a 7-bit variable index, a C4096 job has 85 variables and C256 to C3072 jobs
have 128.

.. list-table::
   :header-rows: 1

   * - Class
     - h
     - Segments
     - Lanes L
     - Slots F
   * - C256
     - 9
     - 1
     - 16
     - 1
   * - C384
     - 13
     - 1
     - 16
     - 1
   * - C1024
     - 33
     - 2
     - 32
     - 2
   * - C1536
     - 49
     - 2
     - 32
     - 2
   * - C2048
     - 65
     - 4
     - 64
     - 2
   * - C3072
     - 97
     - 4
     - 64
     - 2
   * - C4096
     - 129
     - 4
     - 64
     - 3

Two-segment jobs use the aligned pairs {0, 1} and {2, 3}. Every M1 and M2
exceeds 2^(32h - 1), which leaves at least 27 bits above 9N in every class.

Montgomery multiplication
-------------------------

MM(a, b) returns U with U = a b M1^-1 mod N and 0 <= U < 3N whenever
a b < M1 N. Because every M1 exceeds 2^27 times 9N, a program may add several
lazy values before a multiplication. An operand longer than the class, such
as the 2048-bit message of a C1024 CRT half, is still exact in B1 and B2
because it is below M1 M2. The program brings it in with MM(m, 1), which
gives m M1^-1 mod N, followed by an MM with R3 = M1^3 mod N.

The steps use merged constants, in the manner of the CRNS article,
Appendix A.3.

1. r = a b in both bases. In B1, xi_e = r_e lambda1_e with
   lambda1_e = \|-N^-1 (M1/m1_e)^-1\| mod m1_e.
2. Extension of q from B1 to B2 over the ring. Each lane accumulates
   q'_e = sum of xi_j \|M1/m1_j\| mod m2_e for its B2 channels as the xi
   values pass, while the alpha accumulator forms alpha1. The extended q is
   q'_e - alpha1 \|M1\|.
3. In B2, u_e = r_e \|M1^-1\| + q'_e \|N M1^-1\| + (1 - alpha1) \|N\|,
   which is (r + q N)/M1 + N with the alpha1 correction folded into the
   multiple of N, and sigma_e = u_e \|(M2/m2_e)^-1\|.
4. Extension from B2 to B1 with sigma_j, \|M2/m2_j\| mod m1_e and the exact
   alpha2. The result is U in B1, and u_e is U in B2.

The per-key constants (the residues of N, lambda1, \|N M1^-1\| mod m2_e,
R2 = M1^2 mod N and R3) are derived by key setup. The basis constants come
from the boot table.

Basis extension offsets
~~~~~~~~~~~~~~~~~~~~~~~

Both extensions compute alpha from truncated fixed-point sums with t = 10 for
every class. As the xi (or sigma) values travel the ring, the alpha
accumulator of the job's lead segment adds up the top t bits of each value and
forms

  alpha = (sum of the top t bits of every value + offset) >> t.

From B1 to B2 the offset is 2^t, exactly 1 in fixed point. Truncation and
m_j < 2^32 both lower each term, so the plain sum is at most the true value,
and it is below it by less than h (2^-t + max c / 2^32), which is below 0.13
for h = 129. With the offset of 1, alpha1 is therefore the true alpha or
alpha + 1, and the extended q is Q or Q - M1. With q = Q the step 3 result is
(r + Q N)/M1 + N < 3N, and with q = Q - M1 it is (r + Q N)/M1, which is at
least 0 and below 2N. Both are congruent to a b M1^-1 mod N.

From B2 to B1 the offset is 2^(t-1), beta = 1/2, under the CRNS article,
Appendix A.1. U < 3N is far below (1 - beta) M2 and the truncation error is
below beta, so alpha2 is exact and U reaches B1 without an extra multiple of
M2.

Reverse conversion works in B1. The program forms the CRT weights
xi_e = x_e \|(M1/m1_e)^-1\| mod m1_e with a per-channel multiply by a
constant, and wdw_rev reads them over the transfer bus, accumulates
xi_e M1/m1_e in binary, and takes alpha from the top t bits of the weights
with the offset 1/2, which is exact for values below 3N. It subtracts
alpha M1 and reduces the result below N with two constant-time conditional
subtractions (2N, then N).

Lanes and ring
--------------

Each lane has one 32x32 multiplier in two pipeline stages, four 74-bit
accumulators, a folding reducer mod 2^32 - c in two stages
(three folds and a conditional subtraction, with c taken from the package
table), a modular add and subtract unit, and forwarding from the reducer back
to the operand registers. Each lane has two banks of 256 x 64 bits, one per
resident job, each made of two 1R1W 128 x 64 register files. The compute port
serves the active bank, and the transfer port loads, reads out or zeroizes
either bank while the other computes.

The constant slice of a lane is 2048 x 32 in both builds and holds, for every
class and every slot f of the lane, its row of matrix A, its row of matrix B
and its five channel constants (2h + 5 words per slot). Lane 0 needs the most,
1,859 words with C4096 and 1,070 without it. An elaboration-time assertion
computes this need from the package tables. One-segment classes are
replicated in all four segments and two-segment classes in both pairs, and
the loader writes each boot-table word into every lane that needs it in one
cycle.

The ring has one register per lane. A q value moves one lane per cycle and
every lane sees every value of its job once per tour. A one-segment job
closes its ring after its last channel (lane 8 for C256, lane 12 for C384),
so its tour takes h cycles. The segment inputs are multiplexed as follows:

.. list-table::
   :header-rows: 1

   * - Segment input
     - Sources
   * - segment 1
     - own last lane, last lane of segment 0
   * - segment 3
     - own last lane, last lane of segment 2
   * - segment 0
     - own last lane, last lane of segment 1 (registered return path), last lane of segment 3 (registered wrap path)
   * - segment 2
     - own last lane, last lane of segment 3 (registered return path), last lane of segment 1

This gives the four ring configurations: four 16-lane rings, two 32-lane rings,
one 32-lane ring beside two 16-lane rings, and one 64-lane ring. The return
and wrap registers add one cycle to the tour of a joined ring, so a 32-lane
tour takes 33 cycles and a 64-lane tour 65. The configuration of a segment
changes only while it is drained at a swap. The alpha accumulator of the lead segment sums the truncated values as
they pass and broadcasts alpha to every lane of the job through a fixed-latency
registered pipeline.

Sequencers and programs
-----------------------

A program is a list of macro-instructions on the variables of its bank: MM,
modular add and subtract (the subtraction adds a multiple of N so the
value stays positive), multiply by a small constant, per-channel inversion,
conditional swap and conditional select on a secret bit, table read at a
secret window index, loads and stores on the operand, key, result and
key-setup streams, bit fetch, counted loops, call and return, and end. Loop
counts come from the class and the descriptor, never from data. Secret bits
only steer masked swaps, masked selects and fixed-latency table reads.

Each sequencer keeps two contexts, one per bank. The sequencer of a job's
lowest segment drives all its segments, and the other sequencers leave that
bank's context unused. Exponent and scalar bits reach the context's bit buffer
from wdw_keys (secret exponents and scalars) or from wdw_rev (exponents and
nonces from the input buffer, after blinding). The MM engine issues in order
with a scoreboard on variables and can start an independent MM every II
cycles while earlier ones are in flight. The lane pipeline, the ring slots and
the bank ports follow one reservation pattern per class, so overlapping MMs
never collide. The P-256 signature budget depends on this overlap.

The ROM programs are written by hand in a package:

* window-5 modular exponentiation with a 32-entry table, in which every window
  multiplies, a zero window by the Montgomery one,
* scalar multiplication with the complete formulas of Renes, Costello and
  Batina for a = -3, run as a Montgomery ladder with a conditional swap per
  scalar bit,
* the X25519 ladder of RFC 7748,
* Fermat inversion, point validation, ECDSA sign and verify, the RSA public
  operation, the RSA CRT sign and key setup.

Jobs
----

An RSA CRT sign runs as two halves in the half class. For C2048 and C3072
the scheduler admits one job into one bank of all four segments and starts
two contexts in it, the p half on segments 0 and 1 and the q half on
segments 2 and 3, which run at the same time on two 32-lane rings. For the
scheduler the pair stays one job: it swaps, charges, stops and retires both
contexts together. For C4096 the halves run one after the other in one
context of the whole ring, so the other bank set stays free. Each half brings
in m as above, blinds it with the key's pair, exponentiates with a fixed
window, multiplies by B and squares the pair, which it writes back to the key
store. The p half then takes s_q from the bank of the q half through wdw_rev,
runs the modular multiplication of Garner's step, and wdw_rev forms
s = s_q + q h in binary and writes it out.

ECDSA sign forms k + rho n with 64 random bits rho, so the ladder runs over
bitlen(n) + 64 bits, and inverts the nonce as (k beta)^-1 beta with a random
beta. wdw_rev brings x back into the bank as r, below p and so below 2n, and
reduces r modulo n when it tests it for zero and when it writes it out.

Key setup derives every per-modulus constant on the engine. The lanes compute
N^-1 in each channel by a per-channel Fermat power whose exponent bits come
from the lane's own modulus. wdw_rev computes A = M1 mod N in binary by a
constant-time shift and subtract with a fixed step count per class, in a
working area of its own that it serves between word passes of other jobs by
round robin. The lanes then build R2 by a Horner loop over the bits of A
(t = 2t + a_i A, with an MM by A every 16 steps), using masked additions
because A is secret for a private prime, and R3 = MM(R2, R2). For an RSA_CRT
key, setup also forms the Montgomery form of qinv and the first blinding pair
of each half from entropy words, with B = r^(p-2) from a ladder over the
Fermat exponent. At start-up the engine runs the same key setup on the
P-256 and P-384 primes and group orders and on 2^255 - 19, whose values are
constants of the design.

Scheduling and swaps
--------------------

wdw_sched keeps per queue the deficit, the outstanding count against QUOTA and
the head summary from wdw_fetch. Eligibility, backlog and head-ready state are
64-bit vectors in flops, and every choice (admission pointer, out-of-order
admission, refill test) is a rotating priority encoder over them, so nothing
scans a RAM. Each active job has a lane-cycle counter that is added to its
queue's deficit at every slice expiry and when it leaves its segments.

Swaps are decided per job. At a slice expiry every eligible standby job takes
all of its segments at once, and an active job that loses one segment leaves
all of them, so a multi-segment job never runs out of step. A swap drains the
in-flight MMs, zeroizes the lane temporaries, sets the ring configuration and
starts the new context when all of its segments are ready. Reservation lets
a large job reach a bank set that small jobs would otherwise keep busy, and
the jobs resident in a reserved set keep running with a non-positive deficit
when nothing eligible wants their segments, so the reservation always
drains.

Every slot carries a concurrent assertion (``a_bounded_wait``) that counts
the cycles a job stays eligible or claimed before it becomes active. It fails
when the count passes SLICE + L_MM + 40, with L_MM taken from the MM plan of
the largest class active on the job's segments in between. The assertion is
compiled into every simulation with assertions on, the top-level tests
included. The swap allowance is the parameter ``WAIT_SWAP_CYCLES``, 40 by
default. The scheduler testbench sets it to 800, which with the C256 latency
matches its own check of SLICE + 828 + 56, because its sequencer model drains
up to 20 cycles past the MM latency.

The drain of a displaced job waits for every macro-instruction that the MM
engine has accepted, not only for multiplications. The sequencer therefore
hands a channel inversion to the engine as eight MO_CHINV steps, each shorter
than an MM, and parks the steps not yet accepted at a drain. A drain that
issues the final PMUL of a program can last L_MM plus that PMUL, which the
bound does not allow for (see the known issues).

wdw_sched and its submodules take the queue count (``QUEUES``) and the
segment count (``SEGS``) as parameters, 64 and 4 in the product. With
``DEFICIT_BITS``, ``SLICE_BITS``, ``SLICE_FLOOR`` and ``SLICE_START`` a formal
harness builds the same RTL at two segments and four queues with narrow
counters.

Every DMA request carries its job's slot and 4-bit generation. A job retires
only when wdw_dma counts none of its transfers outstanding, and read beats of
an older generation are dropped. Retirement zeroizes the bank through the
transfer port, flushes the job's state in wdw_fwd, wdw_rev and wdw_keys, and
releases its key use before the completion record is queued. KEY_DELETE and
the key setup of EC_PRIV and X25519_PRIV keys run in wdw_keys alone and take
no bank.

Context spill
-------------

Release 1.0 keeps every admitted job in its bank until the job ends. A C2048
job holds one bank on all four segments, so at most two are resident, and
the fair share is missed (see Fair-share bound). Context spill removes the
limit of two resident jobs per segment, but the fair share is still missed
for the reason given in that section. It is specified in the interface
document and in the units document under wdw_spill.

When the admission pointer has reserved a bank set, the scheduler may write
the jobs resident there out to the spill area in host memory instead of
letting them run to completion. Each spilled job leaves its banks encrypted
and authenticated, the banks are zeroized and freed, and the job is later
restored into any free bank set of its shape, another bank or another
segment or pair included. Eight records give up to 16 jobs in flight.

The work is split as follows. wdw_sched decides what is spilled and restored
and grows from eight slot records to 16 job entries. A job keeps its job
number while it is in flight, and a slot maps to the job that holds it, so
DMA tags, generations and the requests of wdw_keys and wdw_rev keep naming
slots, and a restored job takes a fresh generation in its new slot. The
sequencers save and load a context through a context port, the transfer bus
of each segment moves the bank words, wdw_dma carries the record with a
restore read client and a spill write client, and the new unit wdw_spill
holds the key and the record table and does the cryptography.

Record
~~~~~~

A record holds all that a drained job keeps on the engine: the bank words of
the variables its program uses, for every lane of every segment it holds,
its sequencer context, the bit buffer and the reverse converter's operand
entry of its slot, and for a split RSA sign both halves. The operand entry is
where s_q waits between the q half and the Garner step of a C4096 sign,
which is why every such per-slot state is listed in the units document, saved
in the record, cleared after every spill and written into the new slot at the
restore. A job is spilled and restored whole, in one record. The largest
record, a C4096 MODEXP or RSA_PUB job, is 99,408 bytes, and the records sit
131,072 bytes apart from SPILL_BASE.

Cipher
~~~~~~

Records are protected with AES-256 in GCM mode. At the end of the start-up
scrub the engine takes a 256-bit key from the entropy port, expands its round
keys and forms the hash key. No register or port reads the key, and a reset
loses it. Every spill takes its 96-bit IV from a 64-bit counter that only
counts up while the key lives, so no IV repeats. The tag, the IV and the job's
identity (record, queue, tenant, class and program) stay in wdw_spill's
record table, and the identity is the additional authenticated data. Only
ciphertext leaves the engine, and a record that is changed, replayed or
swapped with another fails its tag, so its job ends with CONTEXT_INVALID.

The AES pipeline and the GHASH multiplier each take one 128-bit block per
cycle, which matches the 16 bytes per cycle of the AXI4 port. Counter mode
decrypts with the forward cipher, so only that is built. A restore at the
specified memory latency of 100 cycles needs about eight bursts in flight,
where the other read clients keep at most one, so the restore client has a
128-beat buffer of its own, holds up to 8 of the 16 reads in flight, and takes
every other burst on the read address channel when other clients are also
waiting. A C2048 MODEXP record of about 65 KB then moves in about 4,300
cycles each way.

Spill scheduling
~~~~~~~~~~~~~~~~

Spilling replaces only the run-to-completion of a reserved bank set. At a
slice expiry, if every job resident in the reserved set is spillable, all of
them are spilled. A job is spillable when spilling is enabled and a record is
free, its queue is overdrawn, it is drained at an MM boundary or leaves its
segments at that expiry, it has nothing outstanding on the DMA, wdw_fwd,
wdw_rev or the key store and no blinding-pair write-back open, and it has run
since it arrived and held its banks for SPILL_HOLD expiries. From the
decision until its restore ends the job is neither ready nor eligible, so no
context runs on a bank while it is copied out or in.

A spilled job waits at its queue ahead of the next descriptor. It is exempt
from the ENABLE and QUOTA tests and keeps its queue backlogged, so every job
already taken still runs to completion as release 1.0 promises. It keeps its
QUOTA place, its key use and its key lock. Restoring is an admission through
the same pointer and reservation. Spill and restore cycles are not charged,
and the other bank of each segment keeps computing while they run.

Spilling happens only for a reservation, that is only when another queue's
job waits. A job that runs alone is therefore never spilled, and the decision
depends on deficits, the slice timer and job state but never on data, so the
constant-time behaviour of release 1.0 stands. With spilling disabled and no
record in use the engine behaves exactly as release 1.0.

Errors
~~~~~~

A write error abandons the spill without failing anything. The job keeps its
banks, and no further spill starts until software clears WRITE_ERROR. A read
error or a tag mismatch at a restore ends the job with DMA_READ or
CONTEXT_INVALID and zeroizes the new bank set. An abort reaches a spilled job
without restoring it, and a transfer in progress first ends. A reset loses
every job as before, and a new key is drawn after the scrub.

Budgets of the spill
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Budget
     - Estimate
   * - fair share
     - an overdrawn job leaves a reserved set after at most SPILL_HOLD slices and one drain, 284,288 lane-cycles at the default slice and SPILL_HOLD 1, against about 1.9 million without spilling. The job beside the set runs on through the spill and the restore, so the fair-share bound stays above the margin (see Fair-share bound)
   * - area
     - about 45,000 cells for the AES pipeline (14 round stages, round keys in flops), about 35,000 for the one-cycle GHASH multiplier, and the record table in flops. One layout run routes at most 60,000 cells on the build machine, so make pnr takes the AES pipeline and the GHASH multiplier as units of their own, and the scheduler with 16 job entries stays under 60,000 cells
   * - timing
     - one AES round, or one carry-less multiply with its reduction, per stage, well inside the 3.1 ns clock at the slow corner

These are estimates made before any RTL. No make target measures them yet.

Isolation
---------

Isolation rests on four mechanisms: owner tags on granules checked at every
take, zeroize of the bank after every job and of the lane temporaries at every
swap, generation tags that drop late read data, and the requester ID on AxUSER
so that the system IOMMU checks every address a tenant names. After reset
the scrub clears every bank, the key store, the wdw_rev working RAM and the
head buffers, because RAM contents survive reset.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Count
     - Organization
     - Wrapper
   * - lane bank
     - 2 per lane
     - 256 x 64
     - two 1R1W 128 x 64 register files
   * - lane constant slice
     - 1 per lane
     - 2048 x 32
     - single-port SRAM
   * - key store
     - 1
     - 12,288 x 32, tags and key headers in flops
     - single-port SRAMs
   * - wdw_rev working RAM
     - 1
     - 512 x 64, job, key-setup and bit areas
     - four 1R1W 128 x 64 register files
   * - wdw_rev operand buffer
     - 1
     - 256 x 128, the latest operand of each slot
     - four 1R1W 128 x 64 register files
   * - head descriptors
     - 1
     - 64 x 512
     - single-port SRAM
   * - fetch record store
     - 1
     - 16 records of 78 bits per queue
     - two single-port 2048 x 39 SRAMs, 1,024 rows used
   * - sequencer bit buffer
     - 1 per context, 8 in all
     - 64 x 64
     - 1R1W register file
   * - DMA read and write buffers
     - 2
     - 64 x 128 each
     - two 1R1W 64 x 64 register files each
   * - scheduler deficits
     - 1
     - 64 deficits of 64 bits, eight per refill group
     - eight 1R1W 64 x 64 register files, eight rows used
   * - scheduler completion buffer
     - 1
     - 40 records of 128 bits
     - two 1R1W 64 x 64 register files
   * - statistics counters
     - 2
     - 64 and 128 counters of 48 bits
     - one 1R1W register file of 64 bits per word each
   * - spill record table (not built)
     - 1
     - 8 records of state, job, identity, IV and tag
     - flops

Budgets
-------

The planned limits of the MM engine are listed beside the values measured by
dv/unit/chan (make test, ba2a0d3). The bounded wait in the interface document
uses the measured latencies as L_MM. The measured intervals exceed the plan in every
class, and the measured latency exceeds the limit for C384, C1536 and C3072.

.. list-table::
   :header-rows: 1

   * - Class
     - II planned
     - II measured
     - Latency planned
     - Latency measured
   * - C256
     - 24
     - 27
     - 90
     - 88
   * - C384
     - 32
     - 35
     - 100
     - 112
   * - C1024
     - 144
     - 168
     - 185
     - 178
   * - C1536
     - 208
     - 266
     - 250
     - 276
   * - C2048
     - 272
     - 296
     - 315
     - 306
   * - C3072
     - 400
     - 490
     - 445
     - 500
   * - C4096
     - 792
     - 818
     - 835
     - 828

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Status
   * - RSA-2048 CRT sign, at most 300,000 cycles
     - met. 246,921 cycles from the TAIL write to the completion record with a memory latency of 100 cycles, measured by ``top_rsa2048_sign_cycles`` (make test, ba2a0d3). The halves run at the same time, with 1,262 and 1,265 MMs at the C1024 latency of 178 cycles
   * - P-256 ECDSA sign on one segment, at most 450,000 cycles
     - met. 370,534 cycles from the TAIL write to the completion record with a memory latency of 100 cycles, measured by ``top_p256_sign_cycles`` (make test, ba2a0d3)
   * - four concurrent P-256 signs, each at most 5% slower
     - met. The slowest of four signs from four queues on the four segments took 0.62% longer than one sign alone, measured by ``top_p256_sign_x4`` (make test, ba2a0d3). Only wdw_fwd, wdw_rev, wdw_dma and wdw_keys are shared between the signs
   * - bounded wait
     - met in every test. ``top_bounded_wait`` (make test, seed 1, SLICE 2,048, ba2a0d3) saw none of 181 returns of a preempted job over its bound, the worst 2,369 cycles against 2,394, and the assertion ``a_bounded_wait``, which checks every eligible or claimed slot against SLICE + L_MM + 40 in every top-level test, stops no test of make test. A drain waits for at most one CHINV step, which is shorter than an MM. A drain issues a program's final macro-instruction only when the engine finishes it within one MM, which the assertion ``a_drain_within_mm`` checks for every drain, and ``top_bounded_wait_final_pmul`` aims two expiries at the last MM of a C4096 job
   * - fair share within 5% over 2 million cycles
     - missed, a stated limit with spilling as without it (see Fair-share bound). On ba2a0d3 ``top_fairness`` (make test, seed 1) misses it by 11.3% and ``top_fairness_small`` (make test, seed 1) by 12.9%, where on 9acfd41 they gave 1.8% (met) and 10.1%. Seeds 2 to 8 of ``top_fairness`` (make test-long, ba2a0d3) meet it on seeds 3, 5, 6 and 8 and miss it on seeds 2, 4 and 7, by up to 15.8%. With spilling, dv/unit/sched_fairness (make test, 833c5ff) misses on seeds 5, 6 and 7 by up to 7.0%, and ``top_fairness_spill`` (26ae174) on seeds 1, 2 and 3 by up to 7.0%
   * - 320 MHz in ASAP7 at the slow corner
     - met before placement on an earlier RTL. The full design had a worst setup slack of +478 ps (make synth, bf8f80f). The lane's layout (make pnr-lane, lane RTL of e3f4534) meets every check at both corners with its measured clock arrivals in the SDC. The DMA unit's layout (make pnr-dma, e3f4534) missed hold at the fast corner by 40.0 ps on its output ports under the earlier SDC. The ring and the scheduler have not been laid out

Fair-share bound
~~~~~~~~~~~~~~~~

The error of a queue's share over a window is the change of its deficit
against the others', so it is bounded by the range its deficit can take. A
queue's deficit rises above 0 only at a refill and by at most WEIGHT * QUANTUM.
It falls below 0 by the charges of at most one slice of the whole ring,
64 (SLICE + L_MM + 40) lane-cycles, plus the work of a job that runs on in a
reserved bank set whatever its deficit, at most the lane-cycles J of the
largest job. The largest deviation of a queue from its share is therefore

   WEIGHT * QUANTUM + 64 (SLICE + L_MM + 40) + J

lane-cycles. For the 1:1:2:4 mix with QUANTUM 65,536, SLICE 4,096, the C2048
L_MM of 306 cycles and a C2048 job of about 30,000 active cycles (J = 1.92
million), a weight-1 queue may deviate by 2.27 million lane-cycles, against
the 5% margin of 0.8 million over 2 million cycles (its share is 16 million
of 128 million). Without the J term the bound is 0.35 million.

The first term assumes that a queue with a positive deficit always has a
waiting head. A queue that is backlogged only through its resident jobs, at
its QUOTA or while its next descriptor is fetched, still receives every
refill, and while every waiting head is overdrawn the refills repeat back to
back. Its deficit can therefore rise to several times WEIGHT * QUANTUM, which
the top-level fairness runs show for the weight-4 queue at a QUOTA of 4 (see
the known issues).

The J term comes from residency and no scheduling policy removes it. A C2048
job holds one bank on all four segments and cannot leave it before it ends, so
at most two C2048 jobs are resident at once. When all four queues of the mix
have C2048 heads, two of them receive nothing until a resident job ends. The
C2048 work, most of the lane-cycles of the mix, is therefore served a whole job
at a time, about 1.9 million lane-cycles, which is 12% of a weight-1 queue's
share over 2 million cycles against its margin of 0.8 million. This holds
whatever the admission, reservation, refill or run order.

Context spill (section Context spill) cuts the work of an overdrawn job in a
reserved set to SPILL_HOLD slices and one drain, 284,288 lane-cycles at
SPILL_HOLD 1, but the waiting job does not take the set at once. From the
expiry that decides the spill, the leaving job drains, its record is written,
the waiting job is restored or admitted and loaded, and that job takes its
segments only at the next expiry after it is ready. All that time the job in
the other bank of those segments keeps them whatever its D, because no
eligible job needs them. With C2048 records of about 4,300 cycles each way (a
restore took 4,308 cycles in top_restore_rate, results document) and SLICE
4,096, a restored job takes over at the third expiry after the decision and an
admitted one at the second. The job beside a restore can therefore run
64 x 12,288 = 786,432 lane-cycles overdrawn, and more when the transfer waits
for another one, because wdw_spill moves one record at a time. J becomes at
least that figure, and the bound for a weight-1 queue at least

   65,536 + 284,288 + 786,432 = 1,136,256

lane-cycles, above its margin of 0.8 million. Which set is reserved only
decides which of the two resident jobs runs beside the turnover, so no
reservation order removes the term. The charges and refills take no part:
every lane-cycle a job holds its segments is charged once, spill and restore
are not charged, and a queue whose jobs are spilled stays backlogged and
receives every refill.

The scheduler testbench measures this with SCHED_DUMP set (results document,
section Fair share). On the seeds that miss, turnovers took 9,429 to 10,976
cycles on average from the spill decision to the first run of the new job, at
most 28,918, and the overdrawn jobs beside one took up to 1,037,312
lane-cycles. Of the 13.9 to 15.2 million lane-cycles of a weight-1 queue only
2.1 to 3.0 million ran with D > 0, and 5.8 to 7.3 million ran overdrawn beside
a transfer. The lowest deficit of each queue was between -0.95 and -1.87
million. For example, on seed 6 the C2048 job of queue 2 (weight 2) in bank 1
held the segments for all but one slice from cycle 507,910 to 532,486, while
bank 0 turned over twice, first to a restored job of queue 3 and then, after a
spill decided at 516,102, to a restored job of queue 1. The deficit of queue 2
fell from -719,168 to -1,777,984.

The fair-share target of the interface document is therefore a stated limit
of this release, with spilling as without it, and is listed in the known
issues. Meeting it in every window needs turnovers of about one slice, which
transfers of 4,300 cycles each way do not allow at the default slice.

Build options
-------------

``WDW_HAS_4096`` and ``WDW_HAS_X25519`` default to 1. Without the 4096 class
the constant slices keep 2,048 words, C4096 reports UNSUPPORTED and RSA CRT
sign is offered at C2048 and C3072. Without X25519 its program and system key
are left out and the operation reports UNSUPPORTED. CI builds the full default
and the build without both.
