Wadowice-PKE programs
=====================

Every operation that runs on the lanes is a program in the ROM of the
sequencers, written by hand in ``wdw_prog_pkg``. A program works on the
variables of its job's bank. It hands macro-instructions to the
Montgomery-multiplication engine of its lead segment, and it moves values in
and out of the bank through wdw_fwd, wdw_keys and wdw_rev. Loop counts, jumps
and subroutine calls depend only on the class and the descriptor, and secret
bits reach the engine only as the bit of a masked swap or select or as the
index of a table read.

Variables
---------

Variable v of a job occupies bank addresses v F + f, where F is the number of
slots of the class and f the slot. A variable holds every channel of the
class, with the B1 residue in bits 31:0 and the B2 residue in bits 63:32 of
each bank word. Jobs of C256 to C3072 can address 128 variables, a C4096 job
85. The ECDSA variables exist only in the curve classes.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Variable
     - Name
     - Use
   * - 0
     - ``VAR_N``
     - residues of the modulus N, read by every MM and SUB
   * - 1
     - ``VAR_MMK``
     - lambda1 = \|-N^-1 (M1/m1_e)^-1\| mod m1_e in B1 and \|N M1^-1\| mod m2_e in B2, read by every MM
   * - 2, 3
     - ``VAR_R2``, ``VAR_R3``
     - M1^2 mod N and M1^3 mod N
   * - 4
     - ``V_ONE``
     - the integer 1, formed as N times its per-channel inverse
   * - 5
     - ``V_ONEM``
     - the Montgomery one, MM(R2, 1) = M1 mod N
   * - 6
     - ``V_CW``
     - CRT weight constants, \|(M1/m1_e)^-1\| in B1 and \|(M2/m2_e)^-1\| in B2
   * - 7 to 15
     - ``V_ZERO``, ``V_B``, ``V_QX``, ``V_QY``, ``V_T0`` to ``V_T3``, ``V_NINV``
     - zero, curve constant, input point and temporaries
   * - 16 to 21, 24 to 29
     - ``L_X0`` to ``L_Z1``, ``L_X0N`` to ``L_Z1N``
     - the two point sets of a ladder
   * - 32 to 63
     - ``LADDER_TEMP`` + i, ``WINDOW_TABLE`` + i
     - ladder temporaries, or the 32 entries of the exponentiation table
   * - 64 to 68
     - ``V_BLIND_A``, ``V_BLIND_B``, ``V_QINV``, ``V_SQ``, ``V_SIGN_HALF``
     - RSA sign blinding pair, qinv, s_q and the half result
   * - 104 to 121
     - ``V_Z``, ``V_K`` and others
     - ECDSA operands and intermediates
   * - 127
     - ``V_NONE``
     - no variable (destination of loads that only feed the bit buffer)

An instruction with its ping-pong bit set, issued inside a loop whose
innermost count is odd, has every operand index in 16 to 31 XORed with 8. A
ladder step therefore reads one point set and writes the other, and the two
sets trade names on every iteration without a move.

Macro-instructions
------------------

Each macro-instruction works on every channel of the class, in both bases
and in every slot. A value is kept lazily: it is congruent to the intended
value modulo N and below a small multiple of N, and only MM reduces it.

.. list-table::
   :header-rows: 1
   :widths: 8 10 62 20

   * - Code
     - Name
     - Result
     - Issue
   * - 0
     - ``MO_MM``
     - dst = a b M1^-1 mod N, below 3N whenever a b < M1 N. Also reads ``VAR_N`` and ``VAR_MMK``
     - overlapped
   * - 1
     - ``MO_ADD``
     - dst = a + b
     - beside MMs
   * - 2
     - ``MO_SUB``
     - dst = a - b + k N with k = imm[7:0]. The program picks k at least as large as the bound on b in units of N, so the value stays non-negative
     - beside MMs
   * - 3
     - ``MO_MULC``
     - dst = a imm[7:0]
     - beside MMs
   * - 4
     - ``MO_CSWAP``
     - exchanges a and b when the bit is 1. Both are read and written in either case, and dst is ignored
     - beside MMs
   * - 5
     - ``MO_CSEL``
     - dst = b when the bit is 1, else a. Both sources are read
     - beside MMs
   * - 6
     - ``MO_MOV``
     - dst = a in the halves selected by imm[1:0] (1 B1, 2 B2, 0 or 3 both). The other half keeps its old value
     - beside MMs
   * - 7
     - ``MO_ZERO``
     - dst = 0
     - beside MMs
   * - 8
     - ``MO_CHINV``
     - dst = a^(m-2) mod m in each channel modulus m, the inverse of a nonzero residue. Issued by the sequencer as eight steps, imm[2:0] = 0 to 7
     - alone, 7F + 68 cycles per step
   * - 9
     - ``MO_TSEL``
     - dst = variable a + imm[4:0]. All 32 entries are read and a masked select keeps one
     - alone, 34F + 9 cycles
   * - 10
     - ``MO_LDC``
     - B1 half = channel constant imm[7:0], B2 half = channel constant imm[15:8], each reduced by the modulus of its half. Constants 0 to 4 are the five boot-table constants of the channel, 5 is one, others read 0
     - alone, 4F + 16 cycles
   * - 11
     - ``MO_PMUL``
     - dst = a b in every channel, with no reduction modulo N
     - alone, 4F + 17 cycles
   * - 15
     - ``MO_NOP``
     - nothing
     - always

The engine accepts macro-instructions in order, one per cycle at most, and
keeps its own scoreboard. An instruction waits while an instruction in flight
writes one of its sources (for MM and SUB also ``VAR_N`` or ``VAR_MMK``), or
reads or writes one of its destinations. A CSWAP has both sources as
destinations. Further rules apply per kind:

* An MM starts when no MM is running, or when a whole number of initiation
  intervals have passed since the last one started. At most four MMs are in
  flight, two in C4096.
* ADD, SUB, MULC, MOV, ZERO, CSEL and CSWAP are placed into free bank-port and
  adder cycles of the next six cycles, beside running MMs.
* PMUL, LDC, CHINV and TSEL start only on an empty engine and hold it for the
  cycle counts in the table. These counts are the schedule lengths of
  ``wdw_mme_prog``.

A program names CHINV once, and the sequencer core hands it to the engine as
eight steps with the step number in imm[2:0]. Each step runs four
square-and-multiply iterations over the 32 bits of m - 2, reading a and the
accumulator from the bank, and writes the accumulator that its next bit
selects back to dst. Step 0 starts from one and step 7 leaves the inverse. A
step therefore needs no lane temporaries from the step before, and the steps
of a displaced job are taken up again when it runs. No program operation
holds the engine longer than an MM of its class (the assertion
``a_prog_within_mm`` in ``wdw_mme``), so the drain at a swap never waits
longer than one MM latency. The step count is fixed, so the cycles of an
operation do not depend on a key or scalar.

The sequencer adds two waits of its own. A macro-instruction waits until no
load or key-store load into one of its variables (or ``VAR_N`` and
``VAR_MMK``) is pending, and a TSEL waits until no load at all is pending.
Every macro-instruction also waits while a reverse-converter request or a key
store of the job is outstanding, so a later write never overtakes a read of
the bank. The MM latency and initiation interval per class are listed in the
units document under wdw_mme.

Instruction encoding
--------------------

An instruction is the packed ``instr_t`` of ``wdw_prog_pkg``, 62 bits wide.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - 61:58
     - ``kind``
     - instruction kind, see the next table
   * - 57:54
     - ``sub``
     - macro opcode, ``ld_src_e``, ``key_req_op_e``, ``rev_op_e``, bit source, ``count_e``, jump condition or failure flag, by kind
   * - 53:47
     - ``dst``
     - destination variable
   * - 46:40
     - ``src_a``
     - first source variable, or the variable a key store or reverse-converter request reads
   * - 39:33
     - ``src_b``
     - second source variable
   * - 32:17
     - ``imm``
     - macro immediate, loop count or exit address, jump or call target, load length, key vector, bit count, or status
   * - 16:15
     - ``bitsel``
     - bit of a CSWAP or CSEL: 0 none, 1 current bit, 2 current XOR previous, 3 previous
   * - 14
     - ``imm_window``
     - the macro immediate is the bit register (the window of a TSEL)
   * - 13
     - ``pred``
     - the macro-instruction is skipped when the current bit is 0. Allowed only on a public bit
   * - 12
     - ``pingpong``
     - rename variables 16 to 31 by loop parity
   * - 11
     - ``last``
     - the MM is the job's last (``o_ctx_last``)
   * - 10:9
     - ``key``
     - key named by the request: 0 the descriptor's handle, 1 the curve prime (granule 89 or 91, or 95 for X25519), 2 the group order (granule 90 or 93), 3 the descriptor's handle on the other CRT half
   * - 8:6
     - ``comp``
     - binary key component (``key_comp_e``)
   * - 5:4
     - ``check``
     - range check of a load: 0 none, 1 below the modulus of ``key``, 2 in [1, n - 1]
   * - 3
     - ``to_bits``
     - the loaded words go only to wdw_rev, for a bit stream
   * - 2:0
     - ``field``
     - operand number in the input or output buffer (byte offset field B), or the bit-count source of a bit fetch

.. list-table::
   :header-rows: 1
   :widths: 8 10 82

   * - Kind
     - Name
     - Action
   * - 0
     - ``IK_MAC``
     - hands ``{sub, dst, src_a, src_b, imm, bit}`` to the engine
   * - 1
     - ``IK_LD``
     - load through wdw_fwd: ``sub[1:0]`` 0 from the input buffer at field B (imm bytes, B when imm is 0), 1 from the entropy port, 2 from wdw_rev. ``sub[2]`` reports a range failure of the load as SIG_INVALID instead of RANGE. The load is big-endian except in X25519
   * - 2
     - ``IK_KEY``
     - key-store request: ``sub`` 0 loads vector imm[2:0] into dst, 1 stores src_a as vector imm[2:0], 2 streams component ``comp`` into the bit buffer
   * - 3
     - ``IK_REV``
     - reverse-converter request ``sub`` on src_a, with the output address at field B of the output buffer
   * - 4
     - ``IK_BITS``
     - bit fetch, one bit per cycle into the 5-bit bit register. ``sub`` 0 takes bits from the bit buffer, 1 from the constant exponent imm[4:3] (p - 2, n - 2 or 2^255 - 21), 2 rewinds the constant and clears the bit register. The count is imm[2:0], or with ``field`` 1 the leading bits to skip (a one among them records RANGE) and with ``field`` 2 the length of the first window. imm[3] on a buffer fetch applies the X25519 clamp by stream position
   * - 5
     - ``IK_LOOP``
     - pushes a loop of count ``sub``: 0 imm, 1 class bits, 2 class bits / 16, 3 exponent length, 4 windows - 1, 5 class bits + 64. A zero count jumps to imm
   * - 6
     - ``IK_NEXT``
     - ends the innermost loop iteration
   * - 7, 8
     - ``IK_CALL``, ``IK_RET``
     - subroutine call to imm and return
   * - 9
     - ``IK_JUMP``
     - jump to imm, always (``sub`` 0), when the descriptor has KEY_IN_BUFFER (``sub`` 1), in the q-half context of a split RSA_CRT job (``sub`` 2), or when the last returned reverse-converter flag is 1 (``sub`` 3, ``JC_ZERO``). A ``JC_ZERO`` jump first waits for the job's reverse-converter requests
   * - 10
     - ``IK_FAIL``
     - waits for the job's reverse-converter requests, then records status imm[7:0] when the last returned flag equals ``sub[0]``. It does not branch
   * - 11
     - ``IK_END``
     - ends the program with status imm[7:0]

Loops and calls nest two deep each and the program counter has 10 bits. No
table in the package holds more than 64 instructions, so that synthesis maps
each to a ROM of at most 4,096 bits, and a longer block is split in two. A
call and a return are fetched and issued like any other instruction, which
takes two cycles when the fetch port is free. They do not wait for the
engine, so they usually pass while MMs run.
Besides ``IK_FAIL``, a failure is recorded when a load reports a range
failure (RANGE), when a reverse-converter request returns a status other
than OK, and when a skipped exponent bit is one. A recorded failure stops
the job at its next macro-instruction boundary, except between a key store of
vector ``KV_BLIND_A`` and the next store of ``KV_BLIND_B``, where a failure
or a stop from the scheduler waits until the second store is issued. The
job reports done once its requests have completed and its engine is drained,
with the recorded failure status, the END status, or ABORTED after a stop
from the scheduler.

The exponent of MODEXP and RSA_PUB is read in windows of five bits with a
shorter first window. At the start of a job the context computes the number
of windows ceil(E / 5) as ((E + 4) 52429) >> 18, the first window length
E - 5 (windows - 1), and the leading bits to skip, 8B - E for MODEXP and 0 for
RSA_PUB. E is the exponent length of the descriptor, or 64 for RSA_PUB.

ROM layout
----------

.. list-table::
   :header-rows: 1
   :widths: 26 12 12 50

   * - Block
     - Start
     - Length
     - Entered for
   * - ``SETUP``
     - 0
     - 13
     - KEY_SETUP and the start-up system key setups
   * - ``SETUP_SUBS``
     - 13
     - 28
     - subroutines of the key setups
   * - ``ECDH_HEAD``, ``ECDH_SLOT``, ``ECDH_BUFFER``, ``ECDH_BODY``
     - 41
     - 25
     - ECDH
   * - ``LADDER_STEP``, ``LADDER_FINISH``
     - 66
     - 82
     - subroutine, one Weierstrass ladder step
   * - ``AFFINE_X``
     - 148
     - 16
     - subroutine, affine x of R0
   * - ``EC_SUBS``
     - 164
     - 53
     - the subroutines of the table below
   * - ``ECDSA_SIGN``
     - 217
     - 53
     - ECDSA_SIGN
   * - ``ECDSA_VERIFY``, ``VERIFY_POINTS``
     - 270
     - 74
     - ECDSA_VERIFY
   * - ``MODEXP``, ``RSA_PUB``, ``EXP_BODY``
     - 344
     - 24
     - MODEXP and RSA_PUB
   * - ``WINDOW_POWER``
     - 368
     - 44
     - subroutine, window table and exponentiation
   * - ``X25519_HEAD``, ``X25519_SLOT``, ``X25519_BUFFER``, ``X25519_BODY``
     - 412
     - 62
     - X25519
   * - ``REFUSE``
     - 474
     - 1
     - every other operation, and a class or operation left out of the build. Ends with UNSUPPORTED
   * - ``SIGN_HALF``
     - 475
     - 19
     - RSA_SIGN C2048 and C3072, both halves
   * - ``SIGN_WHOLE``
     - 494
     - 21
     - RSA_SIGN C4096
   * - ``SIGN_KEYS``
     - 515
     - 8
     - subroutine, the key vectors of one sign half
   * - ``SIGN_POWER``
     - 523
     - 14
     - subroutine, blinded exponentiation of one half
   * - ``SETUP_CRT_HEAD``, ``SETUP_CRT_TAIL``
     - 537
     - 44
     - KEY_SETUP of RSA_CRT C2048 and C3072, both halves
   * - the same tables twice, the second time under ``KS_OTHER``
     - 581
     - 88
     - KEY_SETUP of RSA_CRT C4096

The curve programs share the subroutines of ``EC_SUBS``. Each ends with a
return and none nests a call.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Subroutine
     - Offset
     - Action
   * - ``FIELD_KEYS``
     - 0
     - loads N, MMK and R2 of the field prime (or of 2^255 - 19)
   * - ``ORDER_KEYS``
     - 4
     - loads N, MMK and R2 of the group order
   * - ``CONSTANTS``
     - 8
     - the integer one, the CRT weight constants and the Montgomery one of the loaded modulus
   * - ``CURVE_POINTS``
     - 13
     - b, Gx and Gy from the curve-prime system key into ``V_T0``, ``V_GX`` and ``V_GY``
   * - ``ON_CURVE``
     - 20
     - fails with POINT_INVALID unless (``L_X1``, ``L_Y1``) in Montgomery form is on the curve
   * - ``LADDER_INIT``
     - 32
     - R0 at infinity (0 : 1 : 0) and Z of R1 set to one
   * - ``FINAL_SWAP``
     - 37
     - swaps the two point sets by the current bit, undoing the swap of the last ladder step
   * - ``INVERT_N``
     - 41
     - ``V_T2`` = ``V_T3``\ ^(n-2) over the constant bits of n - 2
   * - ``BLIND_NONCE``
     - 49
     - 8 bytes of entropy to wdw_rev, which streams k + rho n into the bit buffer

The RSA programs and the key setups have subroutines of their own, listed
below with their start addresses. ``SIGN_POWER`` calls ``WINDOW_POWER``,
which is the only call made from inside a subroutine.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Subroutine
     - Start
     - Action
   * - ``MODULUS_MMK``
     - 13
     - N^-1 in every channel into ``V_NINV``, and ``VAR_MMK`` of the loaded modulus
   * - ``SQUARE_M1``
     - 22
     - loads the second M1 mod N stream into the bit buffer and forms ``VAR_R2`` by the masked Horner loop
   * - ``BLIND_STEP``
     - 36
     - one step of the ladder over r of an RSA_CRT setup, inside the caller's loop
   * - ``WINDOW_POWER``
     - 368
     - the window table from entries 0 and 1, then every window of the exponent into ``V_POWER``
   * - ``SIGN_KEYS``
     - 515
     - N, MMK, R2, R3, the blinding pair and qinv of one sign half

Programs
--------

The figures below are macro-instruction counts (each CHINV step counted),
MM counts, and cycles from job start to done with the job alone, measured by
the sequencer testbench (dv/unit/seq, make test) against its engine model on
the RTL of commit 9acfd41. The model starts
independent MMs 28, 36 or 172 cycles apart with latencies of 92, 100 or 185
cycles (C256, C384, larger classes), and gives each CHINV step 70 cycles and
every other macro-instruction 8. For C384 and for C1536 and above these are
shorter than the engine measured by dv/unit/chan, so those cycle figures are
lower bounds. The testbench does not time the P-384 sign, and its MM count
is taken from the program text. The RSA_CRT row is one p half with r drawn
once. A second draw, forced by an entropy value equal to p, added 305 cycles.

.. list-table::
   :header-rows: 1
   :widths: 40 22 16 22

   * - Program
     - Macro-instructions
     - MMs
     - Cycles
   * - key setup C256 / C384
     - 802 / 1,194
     - 17 / 25
     - 6,796 / 10,177
   * - key setup C1024 / C1536 / C2048
     - 3,154 / 4,722 / 6,290
     - 65 / 97 / 129
     - 30,433 / 45,281 / 59,907
   * - key setup C3072 / C4096
     - 9,426 / 12,562
     - 193 / 257
     - 89,408 / 118,899
   * - RSA_CRT key setup, one C1024 half
     - 6,431
     - 2,244
     - 428,411
   * - ECDH P-256 / P-384
     - 20,899 / 31,457
     - 7,307 / 11,081
     - 250,919 / 475,823
   * - ECDSA sign P-256 / P-384
     - 26,452 / not timed
     - 9,467 / 13,488
     - 344,230 / not timed
   * - ECDSA verify P-256 / P-384
     - 41,922 / 62,967
     - 14,679 / 22,156
     - 507,880 / 950,971
   * - MODEXP, 64-bit exponent, C256 / C1024
     - 130
     - 105
     - 9,602 / 20,783
   * - RSA public C2048
     - 130
     - 105
     - 20,172
   * - X25519
     - 5,631
     - 3,063
     - 152,845

Key setup
~~~~~~~~~

``SETUP`` derives the constants of an odd modulus N for MOD and RSA_PUB keys
and for the system keys. It runs in a job of the key's class.

1. wdw_rev streams N from the key store (``RV_KEY_TO_FWD``, component N) and
   the program loads it into ``VAR_N`` with the check ``CHK_RESIDUE``, which
   fails the setup when N has a zero residue in some channel.
2. CHINV gives N^-1 in every channel. LDC loads \|(M1/m1_e)^-1\| in B1 and
   \|M1^-1\| in B2, two PMULs form N^-1 (M1/m1_e)^-1 and N M1^-1, a SUB from
   zero negates the B1 product, and two half MOVs assemble ``VAR_MMK``.
3. wdw_rev computes A = M1 mod N twice, once loaded as a value and once
   streamed into the bit buffer.
4. A Horner loop over the 8B bits of A, most significant first, forms
   t = 2t + a_i A with a masked CSEL for a_i A. Every 16 bits it applies
   MM(t, A). Because A is congruent to M1, MM(t, A) is congruent to t, so it
   only brings t back below 3N. The result is A A, congruent to R2 = M1^2.
5. R3 = MM(R2, R2), then N, MMK, R2 and R3 are stored to the key store.

The loop uses 8B / 16 MMs and R3 one more. The masked Horner loop is used
because A is secret when N is a private prime.

``SETUP_CRT_HEAD`` and ``SETUP_CRT_TAIL`` set up one half of an RSA_CRT key.
They run in each half of the split job in the half class, written for p. The
q context runs the same words with q in place of p, and its qinv vector is
stored but not used.

1. Steps 1 to 5 of ``SETUP`` run on p, with component P in place of N.
2. ``V_ONE`` comes from a PMUL of N by its channel inverses, and the
   Montgomery one is MM(R2, 1).
3. qinv is streamed from the key store and taken into Montgomery form as
   MM(qinv, R2).
4. r is an entropy load of B bytes of the half class, which wdw_fwd draws
   again while it is zero. The program forms r M1 mod p as MM(r, R2), tests
   it for zero in wdw_rev and, when it is zero mod p, jumps back to the load
   with ``JC_ZERO`` to draw r again.
5. B = r^(p-2) in Montgomery form comes from a Montgomery ladder over the
   8B bits of the Fermat exponent p - 2 (``KR_BITS`` of component D). Each
   step (``BLIND_STEP``) swaps the pair on a change of bit, then forms the product and the
   square into the other variable set, so both MMs of a step are independent.
6. A = r^e comes from the same ladder over the 64 bits of e.
7. N, MMK, R2, R3, qinv, A and B are stored to the half's vectors.

A ladder is used for both powers because the sequencer skips a predicated
multiply only on bits of its constant tables, and the bits of p - 2 are
secret. The ladder over p - 2 always takes 8B steps, so the setup time does
not depend on the key. Each ladder starts with ``bits_rewind``, a bit reset
that also empties the bit buffer, because the buffer holds 4096 bits a job
and a C4096 half streams 4160.

An RSA_CRT key setup takes, from the TAIL write to the completion record with
the job alone, 552,674 cycles at 2048 bits (``top_rsa2048_sign_cycles``,
make test, 9acfd41), 1,114,539 cycles at 3072 bits (``key_setup_rsa_crt``,
make test-long, 9acfd41) and 3,058,158 cycles at 4096 bits
(``rsa_sign_4096``, make test-long, 3448d14). The first test has a memory
latency of 100 cycles. With the memory model's default timing,
``key_setup_rsa_crt`` gave 552,233 cycles at 2048 bits.

For C4096 the single context runs both halves from the same two tables: the
p half, a macro that waits until the p half's stores have read their
variables, and then the q half with every key, reverse-converter and load
request under ``KS_OTHER``.

ECDH
~~~~

1. N, MMK and R2 of the curve prime are loaded from the system key. The
   scalar bits come from the key slot (``KR_BITS`` of d) or, with
   KEY_IN_BUFFER, from the input buffer, range-checked in [1, n - 1] and
   streamed into the bit buffer by wdw_rev. Qx and Qy are loaded with a
   check below p.
2. The curve coefficient b is brought in from the system key, and the
   integer one, the Montgomery one, the weight constants and Q and b in
   Montgomery form are computed.
3. The on-curve test evaluates y^2 + 3x - x^3 - b, converts it, and fails
   with POINT_INVALID unless it is zero modulo p.
4. R0 is set to infinity (0 : 1 : 0) and R1 to Q. The ladder runs over all
   8B scalar bits. Each ``LADDER_STEP`` fetches one bit, swaps the two point
   sets when the bit differs from the previous one, and computes R1 = R0 + R1
   and R0 = 2 R0 into the other set with the complete formulas of Renes,
   Costello and Batina for a = -3 (27 MMs, ordered to expose independent
   MMs).
5. ``AFFINE_X`` undoes the last swap, fails with POINT_INVALID if Z is zero,
   raises Z to p - 2 by square-and-multiply over the constant bits, and
   forms x = X Z^-1 out of Montgomery form.
6. x is converted to CRT weights and written to the output buffer reduced
   modulo p.

MM count: 11 + 27 (8B) + 8B + wt(p - 2), where wt is the number of set bits.

ECDSA sign
~~~~~~~~~~

1. With the field prime loaded, z is read without a check and the nonce k
   with a check in [1, n - 1]. With KEY_IN_BUFFER, d is read first with the
   same check. After ``CONSTANTS``, ``BLIND_NONCE`` has wdw_rev form the
   blinded nonce k + rho n from the CRT weights of k and 8 bytes of entropy
   (``RV_BLIND``) and stream its 8B + 64 bits into the bit buffer. Without
   KEY_IN_BUFFER, d then comes from the key slot through wdw_rev.
2. ``CURVE_POINTS`` brings b, Gx and Gy from the curve-prime system key
   (components E, P and Q), and G and b are put in Montgomery form.
3. The ladder of ECDH runs over 8B + 64 bits from R1 = G, then ``AFFINE_X``
   gives x.
4. x (below p, so below 2n) returns through wdw_rev and wdw_fwd as r. The
   group order is loaded as the modulus, and r = 0 modulo n fails with
   RESULT_ZERO. beta is an entropy load of B bytes, which is tested in
   wdw_rev and drawn again with ``JC_ZERO`` while it is zero modulo n.
5. k, beta, z, r and d are put in Montgomery form, and ``INVERT_N`` raises
   k beta to n - 2 over the constant bits of n - 2. Multiplying by beta gives
   k^-1.
6. s = k^-1 (z + r d) is taken out of Montgomery form, s = 0 fails with
   RESULT_ZERO, and r and s are written to the output buffer reduced
   modulo n.

A reverse-converter request that reads a bank variable, ``RV_BLIND``
included, waits until the engine is drained, so it never reads the variable
before the macro-instruction that writes it has finished.

MM count: 18 + 27 (8B + 64) + 16B + wt(p - 2) + wt(n - 2).

ECDSA verify
~~~~~~~~~~~~

1. With the field prime loaded, Qx and Qy are read with a check below p.
   b and G are brought in, and Q is tested on the curve (POINT_INVALID).
2. r and s are then read with a check in [1, n - 1] whose failure is
   SIG_INVALID (``sub[2]`` of the load), and z without a check. The
   sequencer tells the two statuses apart by the kind of the checked loads in
   flight, and an assertion (``a_check_kind_alone``) requires that no checked
   load of the other kind is outstanding when one is issued. Because these loads follow the point
   checks, RANGE and POINT_INVALID take precedence over SIG_INVALID.
3. With the group order loaded, w = s^(n-2), u1 = z w and u2 = r w are
   computed and streamed one after the other into the bit buffer through
   wdw_rev.
4. With the field prime loaded again, the ladder runs over u1 from R1 = G,
   the result is saved, and a second ladder runs over u2 from R1 = Q. Each
   ends with ``FINAL_SWAP``.
5. The two results are added by one ``LADDER_STEP`` entered past its bit
   fetch and swaps. Its complete formulas also give the right sum when the
   two points are equal or one of them is at infinity. A zero Z of the sum
   fails with SIG_INVALID.
6. ``AFFINE_X`` gives x, which returns through wdw_rev. With the group order
   loaded again, x - r + 2n is tested for zero modulo n in wdw_rev, and a
   nonzero value fails with SIG_INVALID.

MM count: 46 + 56 (8B) + wt(n - 2) + wt(p - 2).

MODEXP and RSA public
~~~~~~~~~~~~~~~~~~~~~

``MODEXP`` loads N, MMK and R2 of the descriptor's key, loads the base with a
check below N, and streams the exponent from the input buffer into the bit
buffer. ``RSA_PUB`` loads the base the same way and streams the 64-bit public
exponent of the key (``KR_BITS`` of component E). Both continue in
``EXP_BODY``:

1. the integer one, the weight constants and the Montgomery one,
2. the table of base^i in Montgomery form for i = 0 to 31 (31 MMs),
3. skip of the 8B - E leading bits, the first window and a TSEL of its
   entry. A one among the skipped bits means the exponent is at or above
   2^E, and the job fails with RANGE,
4. for each further window, five squarings, a 5-bit fetch, a TSEL of the
   entry and one MM by it. A zero window multiplies by entry 0, the
   Montgomery one,
5. MM by one to leave Montgomery form, conversion, and the write of the
   result reduced modulo N.

Steps 2 to 4 are the subroutine ``WINDOW_POWER``, which the RSA sign shares.

MM count: 33 + 6 (ceil(E / 5) - 1), which is 105 for E = 64.

RSA CRT sign
~~~~~~~~~~~~

A C2048 or C3072 sign is one job in one bank of all four segments. The
scheduler starts two contexts in that bank, the p half in the lead context
(segments 0 and 1) and the q half in the context of segment 2 (segments 2
and 3). Both run ``SIGN_HALF`` in the half class (C1024 or C1536) at the same
time, each on its own 32-lane ring. The program names the p components, and
the q-half context turns p into q and dp into dq on its key-store, load and
reverse-converter requests and sets the half of its key-store requests. Each
half:

1. loads N, MMK, R2 and R3 of its half, the blinding pair A and B and qinv
   (zero in the q half) in ``SIGN_KEYS``, and reads m twice. The first read is a bit-buffer
   load in the whole class, which checks m < n and fails with RANGE. The
   second converts all B bytes of m into the half class, which is exact
   because m is below M1 M2. dp (dq) streams into the bit buffer,
2. in ``SIGN_POWER``, forms the one, the weight constants and the Montgomery
   one, brings m into Montgomery form with MM(m, 1) and an MM by R3, and
   multiplies it by A, which is kept in Montgomery form in the key store,
3. builds the 32-entry table of the blinded base and runs the windows over
   the 8B/2 bits of dp in ``WINDOW_POWER``, with no leading bits to skip,
4. multiplies by B, which removes r because A^dp = r^(e dp) = r mod p,
   squares A and B, and leaves the half result both in Montgomery form
   (``V_POWER``) and out of it (``V_SIGN_HALF``),
5. stores the squared A and then B to the key store. A stop or failure
   waits until both stores are issued, and the job retires only after both
   have completed, so the key always holds a whole pair.

The q half then turns s_q into CRT weights and ends. The p half waits for
it with ``RV_PEER_TO_FWD``, which converts the q context's ``V_SIGN_HALF``,
reduces it below q and loads it into the p bank as ``V_SQ``. In Montgomery
form mod p it forms h = qinv (s_p - s_q) with an MM by R2, a SUB with 3p
and an MM by qinv, leaves Montgomery form and hands h to ``RV_GARNER``,
which reduces h below p and writes s = s_q + q h, B bytes, to the output
buffer. s is below n, so it needs no reduction.

C4096 runs both halves in one context of the whole ring in ``SIGN_WHOLE``,
q first. Its q-half requests carry key select 3, the other half. After the q
half, s_q goes through ``RV_TO_FWD`` into the same bank, so it is the last
operand of the slot when ``RV_GARNER`` reads it, and the p half reuses m from
the first conversion.

MM count per half: 38 + 6 (ceil(8B/2 / 5) - 1), plus 3 on the p half, which
is 1,262 and 1,265 for C2048, 1,880 and 1,883 for C3072 and 4,987 for C4096.

X25519
~~~~~~

1. N, MMK and R2 of 2^255 - 19 are loaded, and a24 = 121665 comes from the
   system key (component E). u is loaded little-endian, with bit 255 cleared
   by wdw_fwd and no range check. The scalar comes from the key slot or the
   input buffer.
2. One bit fetch consumes bit 255 of the scalar. The loop then runs 255
   times, fetching bits 254 to 0 with the clamp applied by stream position
   (bit 254 set, bits 2 to 0 clear), swapping on a change of bit, and
   running the RFC 7748 ladder step with 10 MMs.
3. After a final swap by the current bit, z2 is raised to p - 2 over the
   constant bits and u = x2 z2^-1 is formed. An all-zero result fails with
   RESULT_ZERO, and u is written little-endian.

MM count: 3 + 10 (255) + 255 + wt(2^255 - 21) + 2 = 3,063.

Constant time
-------------

For each operation, class and flag setting the sequence of instructions
issued is fixed, so the time from job start to done depends only on public
values and on other traffic. The argument rests on these rules:

* Loop counts come from the class, the descriptor's exponent length, or a
  constant. Conditional jumps test KEY_IN_BUFFER, the q-half context, or the
  zero test of a drawn value. The last draws r of an RSA_CRT setup again
  while it is a multiple of p, and beta of ECDSA sign while it is zero
  modulo n. The time this adds depends on the entropy alone, and it happens
  with a probability below 2^-255.
* Calls and returns are fixed in number for each operation, class and flag
  setting, like every other instruction.
* A secret bit is used only as the bit of a CSWAP or CSEL, both of which read
  and write both operands, or as the index of a TSEL, which reads all 32
  table entries. These take the same engine cycles for every bit value.
* A predicated instruction may be skipped only on a public bit. The bit
  register records whether its last bit came from the constant exponents,
  and an assertion in ``wdw_seq_ctx`` (``a_secret_predicate``) fails on a
  predicated instruction after a bit from the bit buffer. The public
  exponents p - 2, n - 2 and 2^255 - 21 of Fermat inversion are constants of
  the package.
* A bit fetch takes one cycle per bit whatever its value. Scalars are always
  processed over the full class width (plus 64 bits for the blinded ECDSA
  nonce), and exponents over the descriptor's exponent length.
* The engine, the lanes and wdw_rev have no data-dependent timing. Modular
  steps compute both candidates and select, MM latency is fixed per class,
  the final reduction is two constant-time conditional subtractions, and
  M1 mod N uses a fixed step count per class.
* A failed check (``IK_FAIL``) records its status without a branch, and the
  job stops at its next instruction boundary. The checks reject malformed
  inputs, except RESULT_ZERO of ECDSA sign, which depends on secrets but
  occurs with negligible probability.

Not built
---------

* Fermat inversion is plain square-and-multiply, with no addition chain.

Measured cycles
---------------

The programs pass dv/unit/seq against its engine model (make test,
9acfd41). At the top level a P-256 ECDSA sign takes 370,533 cycles from the
TAIL write to the completion record with a memory latency of 100 cycles,
measured by the test ``top_p256_sign_cycles`` of ``make test`` on 9acfd41.
Four such signs from four queues on the four segments at once each took at
most 0.62 percent longer than one alone (test ``top_p256_sign_x4`` of
``make test``, 9acfd41), because the shared units serve a sign only at its
start and end. With a memory latency of 20 cycles a P-384 sign took 658,778
cycles, the same for every key, digest and nonce tried (test
``ecdsa_constant_time_p384`` of ``make test-long``, 9acfd41). The results
document gives the other operation latencies with the commit of each.
Top-level tests that still fail are listed with their reasons in
``dv/tests/known_issues.txt``.
