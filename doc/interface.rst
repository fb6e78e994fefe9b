Wadowice-PKE interface
======================

Wadowice-PKE is a public-key engine shared by 64 host queues. The host writes
64-byte descriptors into a ring in its memory for each queue and writes the new
producer index to the queue's doorbell. The engine fetches each descriptor,
checks it, runs the operation on its residue-number-system lanes, writes the
result to the output buffer and then writes a 16-byte completion record into
the queue's completion ring. Operands, results, key blobs, descriptors and
completion records all move over one AXI4 manager port. Registers are reached
over an AXI4-Lite subordinate port.

The block has one clock (``i_clk``, 320 MHz target) and one synchronous
active-low reset (``i_rst_n``). All cycle counts in this document are cycles of
``i_clk``.

Ports
-----

The top level is ``wdw_top``. Two parameters select the build.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Parameter
     - Default
     - Meaning
   * - ``WDW_HAS_4096``
     - 1
     - 0 leaves out the 4096-bit class (class code 6)
   * - ``WDW_HAS_X25519``
     - 1
     - 0 leaves out X25519 (operation 0x20, key type 5)

.. list-table:: Clock, reset, entropy and interrupts
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - clock, every flop samples on the rising edge
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low, held low for at least 8 cycles
   * - ``i_ent_valid``
     - in
     - 1
     - entropy word valid
   * - ``i_ent_data``
     - in
     - 64
     - entropy word, taken when ``i_ent_valid`` and ``o_ent_ready`` are both high
   * - ``o_ent_ready``
     - out
     - 1
     - engine takes an entropy word
   * - ``o_irq``
     - out
     - 64
     - level interrupt of queue q on bit q

.. list-table:: AXI4-Lite subordinate (registers)
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_axil_awvalid``, ``o_axil_awready``
     - in, out
     - 1
     - write address handshake
   * - ``i_axil_awaddr``
     - in
     - 16
     - byte address, bits 1:0 are ignored
   * - ``i_axil_wvalid``, ``o_axil_wready``
     - in, out
     - 1
     - write data handshake
   * - ``i_axil_wdata``
     - in
     - 32
     - write data
   * - ``i_axil_wstrb``
     - in
     - 4
     - byte strobes, must be 4'b1111
   * - ``o_axil_bvalid``, ``i_axil_bready``
     - out, in
     - 1
     - write response handshake
   * - ``o_axil_bresp``
     - out
     - 2
     - OKAY (2'b00) or SLVERR (2'b10)
   * - ``i_axil_arvalid``, ``o_axil_arready``
     - in, out
     - 1
     - read address handshake
   * - ``i_axil_araddr``
     - in
     - 16
     - byte address, bits 1:0 are ignored
   * - ``o_axil_rvalid``, ``i_axil_rready``
     - out, in
     - 1
     - read data handshake
   * - ``o_axil_rdata``
     - out
     - 32
     - read data
   * - ``o_axil_rresp``
     - out
     - 2
     - OKAY or SLVERR

.. list-table:: AXI4 manager (memory)
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_axi_awvalid``, ``i_axi_awready``
     - out, in
     - 1
     - write address handshake
   * - ``o_axi_awid``
     - out
     - 4
     - write ID
   * - ``o_axi_awaddr``
     - out
     - 64
     - byte address, 16-byte aligned
   * - ``o_axi_awlen``
     - out
     - 8
     - beats minus one, at most 15
   * - ``o_axi_awsize``
     - out
     - 3
     - always 3'd4 (16 bytes)
   * - ``o_axi_awburst``
     - out
     - 2
     - always INCR (2'b01)
   * - ``o_axi_awuser``
     - out
     - 16
     - requester ID of the transfer
   * - ``o_axi_wvalid``, ``i_axi_wready``
     - out, in
     - 1
     - write data handshake
   * - ``o_axi_wdata``
     - out
     - 128
     - write data, byte i of the beat on bits 8i+7:8i
   * - ``o_axi_wstrb``
     - out
     - 16
     - always all ones
   * - ``o_axi_wlast``
     - out
     - 1
     - last beat of the burst
   * - ``i_axi_bvalid``, ``o_axi_bready``
     - in, out
     - 1
     - write response handshake
   * - ``i_axi_bid``
     - in
     - 4
     - write response ID
   * - ``i_axi_bresp``
     - in
     - 2
     - write response
   * - ``o_axi_arvalid``, ``i_axi_arready``
     - out, in
     - 1
     - read address handshake
   * - ``o_axi_arid``
     - out
     - 4
     - read ID
   * - ``o_axi_araddr``
     - out
     - 64
     - byte address, 16-byte aligned
   * - ``o_axi_arlen``
     - out
     - 8
     - beats minus one, at most 15
   * - ``o_axi_arsize``
     - out
     - 3
     - always 3'd4
   * - ``o_axi_arburst``
     - out
     - 2
     - always INCR
   * - ``o_axi_aruser``
     - out
     - 16
     - requester ID of the transfer
   * - ``i_axi_rvalid``, ``o_axi_rready``
     - in, out
     - 1
     - read data handshake
   * - ``i_axi_rid``
     - in
     - 4
     - read data ID
   * - ``i_axi_rdata``
     - in
     - 128
     - read data, byte i of the beat on bits 8i+7:8i
   * - ``i_axi_rresp``
     - in
     - 2
     - read response of the beat
   * - ``i_axi_rlast``
     - in
     - 1
     - last beat of the burst

Every AXI4 burst is INCR with 16-byte beats, at most 16 beats long, and never
crosses a 4 KB boundary. How a transfer is split into bursts and which IDs are
used is not specified. The engine accepts any response order that AXI4
allows, including read data of different IDs interleaved. At most 16 reads are
outstanding. A response of SLVERR or DECERR (``xRESP[1]`` set) on any beat is
an error. The engine never issues exclusive accesses. The port has no AxPROT,
AxCACHE, AxLOCK or AxQOS signals, and the integration ties them off.

``o_axi_aruser`` and ``o_axi_awuser`` carry the 16-bit requester ID of the
queue the transfer is for (TENANT bits 31:16), on descriptor, operand, result,
key-blob and completion transfers, and SYS_RID on boot-table reads and on
spill writes and restore reads (see Context spill). The
integration must place an IOMMU or an address checker that translates and
checks every transfer by this ID, because the engine itself does not limit the
addresses a tenant names.

Size classes
------------

Every operation runs in one of seven size classes. B is the byte size of an
operand in the class. A modulus of a class must have a bit length in the range
given.

.. list-table::
   :header-rows: 1
   :widths: 10 12 10 10 12 10 10 26

   * - Code
     - Class
     - B (bytes)
     - Channels h
     - Segments
     - Lanes L
     - Slots F
     - Modulus bit length
   * - 0
     - C256
     - 32
     - 9
     - 1
     - 16
     - 1
     - 129 to 256
   * - 1
     - C384
     - 48
     - 13
     - 1
     - 16
     - 1
     - 257 to 384
   * - 2
     - C1024
     - 128
     - 33
     - 2
     - 32
     - 2
     - 385 to 1024
   * - 3
     - C1536
     - 192
     - 49
     - 2
     - 32
     - 2
     - 1025 to 1536
   * - 4
     - C2048
     - 256
     - 65
     - 4
     - 64
     - 2
     - 1537 to 2048
   * - 5
     - C3072
     - 384
     - 97
     - 4
     - 64
     - 2
     - 2049 to 3072
   * - 6
     - C4096
     - 512
     - 129
     - 4
     - 64
     - 3
     - 3073 to 4096

Code 7 is invalid. Class C4096 is present only when ``WDW_HAS_4096`` is 1.

Register map
------------

Registers are 32 bits wide at byte addresses. Only full-word writes are
supported. A write whose strobes are not all set is ignored and answered with
SLVERR at every address, read-only registers and the statistics window
included. A write to a read-only register, or to a read-only field, has no
effect on it and is answered with OKAY. A write of a value outside the stated
range of a field is ignored as a whole and answered with SLVERR. Reserved bits
read as 0 and are ignored on write. An address outside every register
(0x2000 to 0xFFFF and the holes of the global block) is answered with SLVERR
and read data 0. Addresses of the statistics window 0x0100 to 0x0FFF that
hold no statistics register read as 0, ignore writes, and are answered with
OKAY.

A read returns the register value at some cycle between the address handshake
and the data handshake. A read and a write that are outstanding together may
be ordered either way. A read issued after the write response has arrived
returns the written value.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 14 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x5744_504B
     - "WDPK"
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     - version 1.0
   * - 0x008
     - BUILD
     - RO
     - 0x0000_3F03
     - bit 0 HAS_4096, bit 1 HAS_X25519, bits 15:8 number of queues minus one (63). The reset value is that of the default build
   * - 0x00C
     - CTRL
     - RW
     - 0x0000_0000
     - bit 0 ENABLE. Descriptors are fetched only while it is 1
   * - 0x010
     - STATUS
     - RO
     - 0x0000_0001
     - bit 0 SCRUBBING, bit 1 BOOT_LOADED, bit 2 SYSKEYS_READY, bit 3 READY, bit 4 BOOT_ERROR, bit 5 SYSKEY_ERROR
   * - 0x020
     - BOOT_BASE_LO
     - RW
     - 0x0000_0000
     - boot-table address bits 31:4. Bits 3:0 read as 0
   * - 0x024
     - BOOT_BASE_HI
     - RW
     - 0x0000_0000
     - boot-table address bits 63:32
   * - 0x028
     - BOOT_LEN
     - RW
     - 0x0000_0000
     - boot-table length in bytes
   * - 0x02C
     - BOOT_CTRL
     - WO
     - 0x0000_0000
     - bit 0 START, write 1 to start a load. Reads return 0
   * - 0x030
     - BOOT_STATUS
     - RO
     - 0x0000_0000
     - bit 0 BUSY, bit 1 DONE, bit 2 DMA_ERROR, bit 3 LEN_ERROR, bit 4 PARAM_ERROR
   * - 0x034
     - SYS_RID
     - RW
     - 0x0000_0000
     - bits 15:0 requester ID of boot-table reads
   * - 0x040
     - SLICE
     - RW
     - 0x0000_1000
     - bits 23:0 time slice in cycles. A value below 256 is stored as 256
   * - 0x044
     - QUANTUM
     - RW
     - 0x0001_0000
     - bits 23:0 lane-cycles per weight unit at a refill. A value below 256 is stored as 256
   * - 0x050
     - SPILL_BASE_LO
     - RW, spill idle
     - 0x0000_0000
     - spill-area address bits 31:17. Bits 16:0 read as 0
   * - 0x054
     - SPILL_BASE_HI
     - RW, spill idle
     - 0x0000_0000
     - spill-area address bits 63:32
   * - 0x058
     - SPILL_CTRL
     - RW
     - 0x0008_0100
     - bit 0 ENABLE, bits 11:8 SPILL_HOLD (slice expiries, 1 to 15), bits 19:16 RECORDS (records the host provides, 1 to 8, changed only while spill idle)
   * - 0x05C
     - SPILL_STATUS
     - RO, W1C
     - 0x0000_0000
     - bit 0 KEY_READY (RO), bit 1 WRITE_ERROR (W1C), bit 2 INTEGRITY (W1C), bits 15:8 IN_USE (RO, bit r set while record r is in use)

STATUS.READY is SYSKEYS_READY and BOOT_LOADED and not SCRUBBING. BOOT_LOADED
equals BOOT_STATUS.DONE. BOOT_ERROR is set when BOOT_STATUS.DMA_ERROR,
LEN_ERROR or PARAM_ERROR is set. SYSKEY_ERROR is set when the start-up key setup fails, which
can only happen with a wrong boot table.

Clearing CTRL.ENABLE stops descriptor reads, while descriptors already in head
buffers and jobs already taken proceed. Writes to SLICE take effect at the
next slice expiry, except that a slice with more than the new SLICE cycles
left ends SLICE cycles after the write. Writes to QUANTUM take effect at the
next refill. BOOT_BASE,
BOOT_LEN and SYS_RID are captured by the accepted BOOT_CTRL.START write, also
during the scrub, so later writes do not affect that load.

The spill registers are described under Context spill. Spilling is idle
while SPILL_CTRL.ENABLE is 0 and SPILL_STATUS.IN_USE is 0. A write to
SPILL_BASE_LO or SPILL_BASE_HI at any other time, or a write to SPILL_CTRL
that changes RECORDS at any other time, is ignored as a whole and answered
with SLVERR. A write to SPILL_CTRL that keeps RECORDS is accepted at any time.
The idle state is that of the cycle in which the write is applied, so a
write of ENABLE = 1 together with a new RECORDS is accepted when ENABLE was 0
and no record was in use.

Statistics registers
~~~~~~~~~~~~~~~~~~~~

Every counter is 48 bits wide, so none wraps within an hour at 320 MHz, and
occupies two words: LO at the counter's offset (bits 31:0) and HI at the offset
plus 4 (bits 47:32 in bits 15:0). A read of a LO word also copies bits 47:32 of
the same counter, sampled in the same cycle as the returned bits, into a
snapshot register, and a read of any HI word returns that snapshot. Software
therefore reads a counter as LO and then HI, with no other LO read in between,
and gets one consistent 48-bit value while the counter moves. The snapshot is
0 after reset and after a clear.

.. list-table::
   :header-rows: 1
   :widths: 14 18 8 60

   * - Offset
     - Name
     - Access
     - Counts
   * - 0x100
     - STATS_CTRL
     - RW
     - bit 0 CLEAR (write 1, reads 0), bit 1 CLEARING (RO)
   * - 0x200 + s * 8
     - SEG_BUSY[s]
     - RO
     - cycles in which segment s (0 to 3) is held by a job's active context, from the cycle the context starts until the segment is released at a swap or, at the end of the job, once its last request has completed
   * - 0x220
     - SWAPS
     - RO
     - jobs that left their segments at a slice expiry with multiplications still to issue (one per job, whatever its number of segments)
   * - 0x228
     - DMA_ERRORS
     - RO
     - AXI4 transfers answered with SLVERR or DECERR: a read burst with at least one such beat counts once, and a write burst counts once when its response is SLVERR or DECERR. Every transfer counts, including descriptor, completion, boot-table, spill and restore transfers
   * - 0x400 + q * 0x20
     - Q_LANE_CYCLES[q]
     - RO
     - lane-cycles charged to queue q (0 to 63), the same amounts that are taken from its deficit
   * - 0x408 + q * 0x20
     - Q_JOBS_OK[q]
     - RO
     - completion records of queue q with status OK whose write response has arrived with OKAY
   * - 0x410 + q * 0x20
     - Q_JOBS_ERROR[q]
     - RO
     - completion records of queue q with any other status whose write response has arrived with OKAY
   * - 0x418 + q * 0x20
     - Q_RESTORE_FAILS[q]
     - RO
     - restores of jobs of queue q that ended with a read error or a tag mismatch
   * - 0xC00 + q * 0x10
     - Q_SPILLS[q]
     - RO
     - spills of jobs of queue q that ended with the record written and its tag stored. An abandoned spill is not counted
   * - 0xC08 + q * 0x10
     - Q_RESTORES[q]
     - RO
     - restores of jobs of queue q that ended with a matching tag

Writing STATS_CTRL.CLEAR with 1 sets every counter and the snapshot to 0.
CLEARING reads 1 from the write until the clear is complete, at most 256
cycles later. Events during the clear may or may not be counted, and counter
reads during it return 0 or a value counted after the clear began. Once
CLEARING reads 0, every counter holds only events that came after the clear.
Neither a queue's enable nor its abort clears its counters. A reset starts a
clear as a CLEAR write does, so CLEARING reads 1 for up to 256 cycles after
reset and counter reads return 0 until then. The counters stop while the engine
scrubs after reset.

Queue registers
~~~~~~~~~~~~~~~

Queue q (0 to 63) has 16 registers at 0x1000 + q * 0x40 + offset.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 14 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - RING_BASE_LO
     - RW, idle
     - 0x0000_0000
     - descriptor ring address bits 31:6. Bits 5:0 read as 0
   * - 0x04
     - RING_BASE_HI
     - RW, idle
     - 0x0000_0000
     - descriptor ring address bits 63:32
   * - 0x08
     - RING_SIZE
     - RW, idle
     - 0x0000_0002
     - bits 3:0 log2 of the number of entries, 2 to 12
   * - 0x0C
     - TAIL
     - RW
     - 0x0000_0000
     - bits 15:0 producer index (doorbell)
   * - 0x10
     - HEAD
     - RO
     - 0x0000_0000
     - bits 15:0 consumer index
   * - 0x14
     - CPL_BASE_LO
     - RW, idle
     - 0x0000_0000
     - completion ring address bits 31:4. Bits 3:0 read as 0
   * - 0x18
     - CPL_BASE_HI
     - RW, idle
     - 0x0000_0000
     - completion ring address bits 63:32
   * - 0x1C
     - CPL_SIZE
     - RW, idle
     - 0x0000_0002
     - bits 3:0 log2 of the number of entries, 2 to 12
   * - 0x20
     - CPL_TAIL
     - RO
     - 0x0000_0000
     - bits 15:0 index of the next completion record the engine writes
   * - 0x24
     - CPL_HEAD
     - RW
     - 0x0000_0000
     - bits 15:0 host consumer index of the completion ring
   * - 0x28
     - WEIGHT
     - RW
     - 0x0000_0001
     - bits 7:0 scheduling weight, 1 to 255
   * - 0x2C
     - QUOTA
     - RW
     - 0x0000_0010
     - bits 4:0 maximum outstanding jobs, 1 to 16
   * - 0x30
     - TENANT
     - RW, idle
     - 0x0000_0000
     - bits 7:0 tenant ID, 0 to 254. Bits 31:16 requester ID
   * - 0x34
     - CTRL
     - RW
     - 0x0000_0000
     - bit 0 ENABLE, bit 1 ABORT (write 1, reads 0), bit 2 IRQ_EN, bit 3 BUSY (RO)
   * - 0x38
     - IRQ_STATUS
     - W1C
     - 0x0000_0000
     - bit 0 CPL, bit 1 ERROR
   * - 0x3C
     - ERROR
     - RO
     - 0x0000_0000
     - bit 0 CPL_WRITE_FAIL, bit 1 FETCH_FAIL

A register marked "idle" can only be written while the queue is idle, that is
while CTRL.ENABLE is 0 and CTRL.BUSY is 0. A write at any other time is
ignored and answered with SLVERR. CTRL.BUSY is 1 while the queue has a
descriptor fetch in flight, a descriptor in its head buffer, or a job that has
been taken and whose completion record has not been written or dropped.

Writing CTRL.ENABLE from 0 to 1 is accepted only while BUSY is 0 (otherwise
the whole write is ignored with SLVERR). It sets HEAD, TAIL, CPL_TAIL and
CPL_HEAD to 0, clears ERROR, sets the queue's deficit to 0 and restarts the
completion phase at 1. The driver therefore clears the completion ring before
it enables a queue and writes TAIL after it. Writing ENABLE from 1 to 0 stops
fetching and discards the head buffer, and the jobs already taken run to
completion and write their records.

IRQ_STATUS.CPL is set when a completion record of the queue has been written
(its write response has arrived). IRQ_STATUS.ERROR is set when a bit of ERROR
is set. A bit that is set by hardware and cleared by a write in the same cycle
stays set. ``o_irq[q]`` is CTRL.IRQ_EN and (IRQ_STATUS.CPL or
IRQ_STATUS.ERROR).

TENANT bits 7:0 give the tenant ID that owns the queue's keys. 0xFF is the
system tag and a write of it is ignored with SLVERR. Several queues may carry
the same tenant ID. TENANT bits 31:16 give the requester ID that the queue's
transfers carry on AxUSER.

WEIGHT takes effect at the next refill and QUOTA at the next take. Lowering
QUOTA below the number of outstanding jobs affects no job already taken.

Descriptor ring
---------------

Entries are 64 bytes. Descriptor index i is at RING_BASE + (i mod
2^RING_SIZE) * 64. HEAD, TAIL, CPL_TAIL and CPL_HEAD count modulo 2^16. The
number of pending descriptors is P = (TAIL - HEAD) mod 2^16. The engine reads
the descriptor at HEAD when 0 < P <= 2^RING_SIZE, the global and queue ENABLE
are both 1, the queue is not halted, and its head buffer is empty. A TAIL with
P > 2^RING_SIZE is a host error, and no descriptor is read until the host
writes a TAIL that brings P back into range.

Each queue holds one fetched descriptor in its head buffer. The descriptor is
taken from the head buffer when it fails the take checks below, or when it is
admitted. HEAD advances by one when a descriptor is taken, and the
host may then reuse its ring entry. Every taken descriptor produces exactly
one completion record, unless the queue halts on a completion write error. A
descriptor is taken only while the queue has fewer outstanding jobs than QUOTA
and its completion ring has an entry for the record of every outstanding job
and of this one, which is while (HEAD - CPL_HEAD) mod 2^16 < 2^CPL_SIZE.
A job is outstanding from its take until its completion record is written.

The host must write a descriptor before the TAIL write that covers it and
must not change an entry between its TAIL write and the HEAD advance past it.
The engine may read an entry more than once.

Descriptor
~~~~~~~~~~

Multi-byte fields are little-endian in host memory.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bytes
     - Field
     - Description
   * - 0
     - opcode
     - operation code
   * - 1
     - class
     - bits 2:0 size class code, bits 7:3 reserved 0
   * - 2
     - flags
     - bit 0 KEY_IN_BUFFER (ECDSA_SIGN, ECDH and X25519 only), bits 3:1 reserved 0, bits 7:4 key type (KEY_SETUP only, otherwise 0)
   * - 3
     - reserved
     - 0
   * - 4 to 5
     - key handle
     - bits 6:0 index of the key's first granule, bits 15:7 reserved 0. Must be 0 for an operation that names no key
   * - 6 to 7
     - exponent length
     - MODEXP: exponent bit length, 1 to 8B. Otherwise 0
   * - 8 to 15
     - input address
     - input buffer, 16-byte aligned. Must be 0 when the input length is 0
   * - 16 to 23
     - output address
     - output buffer, 16-byte aligned. Must be 0 when the output length is 0
   * - 24 to 27
     - input length
     - bytes, must equal the length in the buffer table
   * - 28 to 31
     - output length
     - bytes, must equal the length in the buffer table
   * - 32 to 39
     - cookie
     - returned in the completion record
   * - 40 to 63
     - reserved
     - 0

.. list-table:: Operation codes
   :header-rows: 1
   :widths: 10 18 22 50

   * - Code
     - Name
     - Classes
     - Key named by the handle
   * - 0x01
     - MODEXP
     - 0 to 6
     - MOD of the descriptor class
   * - 0x02
     - RSA_PUB
     - 4, 5, 6
     - RSA_PUB of the descriptor class
   * - 0x03
     - RSA_SIGN
     - 4, 5, 6
     - RSA_CRT of the descriptor class
   * - 0x10
     - ECDSA_SIGN
     - 0 (P-256), 1 (P-384)
     - EC_PRIV of the descriptor class, none with KEY_IN_BUFFER
   * - 0x11
     - ECDSA_VERIFY
     - 0, 1
     - none
   * - 0x12
     - ECDH
     - 0, 1
     - EC_PRIV of the descriptor class, none with KEY_IN_BUFFER
   * - 0x20
     - X25519
     - 0
     - X25519_PRIV, none with KEY_IN_BUFFER
   * - 0x30
     - KEY_SETUP
     - by key type
     - the target granules
   * - 0x31
     - KEY_DELETE
     - class field 0
     - the key to delete

Completion record
~~~~~~~~~~~~~~~~~

Completion index j is written at CPL_BASE + (j mod 2^CPL_SIZE) * 16 as one
16-byte beat.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bytes
     - Field
     - Description
   * - 0 to 7
     - cookie
     - cookie of the descriptor
   * - 8
     - status
     - status code
   * - 9
     - queue
     - queue number, 0 to 63
   * - 10 to 11
     - index
     - 16-bit ring index of the descriptor (the HEAD value at its take)
   * - 12
     - phase
     - bit 0 phase, bits 7:1 0
   * - 13 to 15
     - reserved
     - 0

The phase of record j is 1 when bit CPL_SIZE of j is 0, and 0 otherwise, so the
first pass after enabling writes 1. The engine writes record j only when
(j - CPL_HEAD) mod 2^16 < 2^CPL_SIZE. Every job has an entry kept for its
record from its take, so a finished job never waits for the ring. While no
entry is left, the head descriptor waits in the head buffer until the host
advances CPL_HEAD. Records of one queue are written in the order the jobs
retire, which may differ from descriptor order. A record is written only
after every write response of the job's output has arrived. CPL_TAIL advances
when the record's write response arrives.

Status codes
------------

A descriptor in the head buffer is checked in the order below. The first
failing check gives the status, and the descriptor is taken as soon as QUOTA
and the completion ring allow (see Descriptor ring) and
completes without being admitted. Checks 1 to 3 depend only on the
descriptor. Checks 4 and 5 depend on the engine state and are made again in
every cycle in which the descriptor waits for admission, so the state in the
cycle of its take decides.

1. MALFORMED: unknown opcode, class code 7, a reserved bit or byte set, a flag
   or field that the opcode does not use set (a key handle, exponent length,
   class field or key type, or an address of a buffer the operation does not
   have), a key type outside 1 to 5, or an address not 16-byte aligned.
2. UNSUPPORTED: the class is not listed for the operation or key type, or the
   class or operation is left out of the build.
3. MALFORMED: an input or output length that differs from the buffer table,
   or a MODEXP exponent length outside 1 to 8B.
4. NOT_READY: STATUS.READY is 0.
5. KEY_OWNER and KEY_INVALID, as given under Keys.

A descriptor that passes these checks is admitted by the scheduler into a bank
set, except KEY_DELETE, which needs no bank and is taken as soon as it passes
its checks and the use count of its key is 0. The checks below happen while
the job runs.

.. list-table::
   :header-rows: 1
   :widths: 6 18 76

   * - Code
     - Name
     - Returned when
   * - 0
     - OK
     - the operation finished and its output is written
   * - 1
     - MALFORMED
     - take checks 1 and 3
   * - 2
     - UNSUPPORTED
     - take check 2
   * - 3
     - NOT_READY
     - take check 4
   * - 4
     - KEY_OWNER
     - the named key or a target granule belongs to another tenant, or a KEY_SETUP or KEY_DELETE names a system granule
   * - 5
     - KEY_INVALID
     - the handle is not the start of a key of the type and class the operation needs, the key is under change, a KEY_SETUP range overlaps a key other than one it replaces exactly, or a key blob fails its checks
   * - 6
     - RANGE
     - an operand at or above its modulus, a MODEXP exponent at or above 2^(exponent length), or a nonce or private scalar outside [1, n-1]
   * - 7
     - POINT_INVALID
     - an input point not on the curve, or an ECDH result at infinity
   * - 8
     - SIG_INVALID
     - ECDSA verify found r or s outside [1, n-1], u1 G + u2 Q at infinity, or x mod n not equal to r
   * - 9
     - RESULT_ZERO
     - ECDSA sign produced r = 0 or s = 0, or X25519 produced an all-zero output
   * - 10
     - DMA_READ
     - SLVERR or DECERR on a read of the job's input buffer or key blob, or of its spill record at a restore
   * - 11
     - DMA_WRITE
     - SLVERR or DECERR on a write of the job's output buffer
   * - 12
     - ABORTED
     - the queue was aborted while the job was outstanding and before its status was fixed
   * - 13
     - CONTEXT_INVALID
     - the record of a spilled job failed its tag check at the restore (changed, replayed or swapped with another record)

Within one operation the data checks are ordered: RANGE on any operand before
POINT_INVALID, before SIG_INVALID and RESULT_ZERO. When a job meets a DMA error
and a data failure, or is aborted while it meets a failure, either status may
be reported. A job's status is fixed when it stops on a failure or when its
program issues the conversion of its output (for RSA_SIGN the recombination of
the halves). Later errors of its outstanding transfers are
ignored.

The output buffer is written only by a job that ends with OK. A job that ends
with DMA_WRITE may leave part of its output written. Any other status leaves
the output buffer untouched.

Buffers
-------

Every operand is padded to B bytes of its class with leading zero bytes and is
big-endian (byte 0 is the most significant), except for X25519, whose scalar
and u-coordinate are little-endian 32-byte strings as in RFC 7748. Fields are
placed one after another with no gaps, in the order listed.

.. list-table::
   :header-rows: 1
   :widths: 18 40 14 28

   * - Operation
     - Input
     - Input bytes
     - Output
   * - MODEXP
     - base, exponent
     - 2B
     - base^exponent mod N (B)
   * - RSA_PUB
     - x
     - B
     - x^e mod n (B)
   * - RSA_SIGN
     - m
     - B
     - s = m^d mod n (B)
   * - ECDSA_SIGN
     - [d], digest z, nonce k
     - 2B, 3B with KEY_IN_BUFFER
     - r, s (2B)
   * - ECDSA_VERIFY
     - digest z, r, s, Qx, Qy
     - 5B
     - none (0)
   * - ECDH
     - [d], Qx, Qy
     - 2B, 3B with KEY_IN_BUFFER
     - x of dQ (B)
   * - X25519
     - [scalar], u
     - 32, 64 with KEY_IN_BUFFER
     - u of the product (32)
   * - KEY_SETUP
     - key blob
     - blob size
     - none (0)
   * - KEY_DELETE
     - none
     - 0
     - none (0)

Every result is fully reduced. MODEXP defines 0^0 as 1. The ECDSA digest z is
the B-byte string as an integer, reduced mod n. Because bitlen(n) is 8B for both
curves, a longer hash is submitted as its leftmost B bytes, which are its
leftmost bitlen(n) bits, and a shorter one with leading zero bytes. RSA_SIGN reports RANGE for m >= n.
X25519 clamps the scalar, clears bit 255 of u and accepts u at or above
2^255 - 19.

The engine reads the input buffer at least once and may read it more than once
(the two halves of an RSA CRT sign each read m). The host must not change the
input buffer or touch the output buffer until the completion record arrives.

Keys
----

The key store has 96 granules of 512 bytes. Each granule is either free or
belongs to one key and carries that key's 8-bit owner tag (the tenant ID of the
queue that set it up, or 0xFF for the system). A key occupies consecutive
granules starting at its handle. Granules 89 to 95 are system granules. At
start-up the engine sets up these system keys in them, each of type MOD.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Granules
     - Class
     - Key
   * - 89
     - C256
     - P-256 field prime p
   * - 90
     - C256
     - P-256 group order n
   * - 91 to 92
     - C384
     - P-384 field prime p
   * - 93 to 94
     - C384
     - P-384 group order n
   * - 95
     - C256
     - 2^255 - 19 (absent without X25519, granule 95 then stays empty)

The curve operations use the system keys of their class without naming them.
A tenant may name a system key in a MODEXP, since its owner tag 0xFF is
accepted for use by every tenant.

.. list-table:: Key types, blobs and granule counts
   :header-rows: 1
   :widths: 6 14 10 36 34

   * - Type
     - Name
     - Classes
     - Blob (big-endian unless stated)
     - Granules per class
   * - 1
     - MOD
     - 0 to 6
     - N (B)
     - C256 1, C384 2, C1024 4, C1536 5, C2048 7, C3072 10, C4096 14
   * - 2
     - RSA_PUB
     - 4, 5, 6
     - n (B), e (8)
     - C2048 7, C3072 10, C4096 14
   * - 3
     - RSA_CRT
     - 4, 5, 6
     - n (B), e (8), p (B/2), q (B/2), dp (B/2), dq (B/2), qinv (B/2)
     - C2048 11, C3072 15, C4096 20
   * - 4
     - EC_PRIV
     - 0 (P-256), 1 (P-384)
     - d (B)
     - 1
   * - 5
     - X25519_PRIV
     - 0
     - scalar (32, little-endian)
     - 1

The blob size, which the KEY_SETUP input length must equal, is B for MOD and
EC_PRIV, B + 8 for RSA_PUB, 7B/2 + 8 for RSA_CRT and 32 for X25519_PRIV. In
RSA_CRT, dp = d mod (p - 1), dq = d mod (q - 1) and qinv = q^-1 mod p.

Key checks
~~~~~~~~~~

An operation that names a key with handle h needs a key of type T and class C
from the operation table, which occupies g granules. The take checks are, in
order:

1. KEY_OWNER if granule h is in use and its owner tag is neither the queue's
   tenant ID nor 0xFF.
2. KEY_INVALID if h is above 95, if granule h is not the first granule of a key
   of type T and class C, or if that key is under change.

KEY_SETUP of type T and class C at handle h targets granules h to h + g - 1.
KEY_DELETE targets the key that starts at h. Their take checks are, in order:

1. KEY_OWNER if a target granule is a system granule, or is in use with an
   owner tag other than the queue's tenant ID.
2. KEY_INVALID if the range passes granule 95 or h is above 95. For KEY_SETUP,
   KEY_INVALID if a target granule is in use and the range is not exactly the
   granules of one existing key (which the setup then replaces). For
   KEY_DELETE, KEY_INVALID if granule h is not the first granule of a key.
   Both give KEY_INVALID if the key is under change.

A key is under change from the cycle a KEY_SETUP or KEY_DELETE naming it
passes its take checks at the head of its queue until that job retires. A
KEY_SETUP into free granules claims them in that cycle with its tenant ID. A
KEY_SETUP or KEY_DELETE whose key has a nonzero use count passes its checks,
marks the key as under change and then waits at the head of its queue until
the use count is zero. Jobs that name the key after that fail with
KEY_INVALID, so the wait ends. The use count of a key is the number of
admitted jobs that name it and have not retired.

KEY_SETUP checks the blob while it runs and reports KEY_INVALID for any of:

* N, n, p or q even, or with a bit length outside its class (p and q use the
  half class, C1024 for C2048, C1536 for C3072, C2048 for C4096),
* N of a MOD or RSA_PUB key with a zero residue in any channel of its class,
  or p or q with a zero residue in any channel of the half class (n of an
  RSA_CRT key is not checked),
* e even or below 3,
* dp >= p, dq >= q or qinv >= p,
* EC_PRIV d outside [1, n - 1].

The engine does not check that n = p q or that e, dp, dq and qinv agree, and
an inconsistent key gives wrong signatures. A failed setup leaves every target
granule free and zeroized, including those of a key it was replacing. A
successful setup writes the owner tag, type and class, derives the key's
constants on the engine and, for RSA_CRT, forms the first blinding pair of each
half from entropy words. The blinding value r of a half is B/2 bytes of
entropy, drawn again while it is zero or a multiple of p (q in the q half).
KEY_DELETE zeroizes its granules and frees them.

Boot table
----------

The driver builds the boot table in host memory, writes BOOT_BASE and BOOT_LEN
and writes BOOT_CTRL.START. The table is a sequence of 32-bit little-endian
words, word k at byte offset 4k. It holds all seven classes in every build, in
class order, 70,012 words (280,048 bytes) in all. BOOT_LEN must be 280,048. A
build without C4096 reads its part of the table and ignores it.

The primes are the 258 largest primes below 2^32, written 2^32 - c with c
ascending (p_0 = 2^32 - 5). Channel e of a class uses m1_e = p_2e in basis B1 and
m2_e = p_(2e+1) in basis B2, for e = 0 to h - 1. M1 is the product of the h B1
primes of the class and M2 that of the h B2 primes. Each class section holds:

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Part
     - Words
     - Word at offset e*h + j (matrices) or e*5 + i (constants)
   * - matrix A
     - h*h
     - \|M1/m1_j\| mod m2_e
   * - matrix B
     - h*h
     - \|M2/m2_j\| mod m1_e
   * - channel constants
     - 5h
     - i = 0 \|(M1/m1_e)^-1\| mod m1_e, i = 1 \|M2\| mod m1_e, i = 2 \|M1^-1\| mod m2_e, i = 3 \|(M2/m2_e)^-1\| mod m2_e, i = 4 \|M1\| mod m2_e
   * - parameter
     - 1
     - 0x0200_000A (bits 4:0 t = 10, bits 31:16 B2-to-B1 offset 512)

.. list-table:: Section word offsets
   :header-rows: 1
   :widths: 16 16 16 16 18 18

   * - Class
     - Section
     - Matrix B
     - Constants
     - Parameter
     - Words
   * - C256
     - 0
     - 81
     - 162
     - 207
     - 208
   * - C384
     - 208
     - 377
     - 546
     - 611
     - 404
   * - C1024
     - 612
     - 1,701
     - 2,790
     - 2,955
     - 2,344
   * - C1536
     - 2,956
     - 5,357
     - 7,758
     - 8,003
     - 5,048
   * - C2048
     - 8,004
     - 12,229
     - 16,454
     - 16,779
     - 8,776
   * - C3072
     - 16,780
     - 26,189
     - 35,598
     - 36,083
     - 19,304
   * - C4096
     - 36,084
     - 52,725
     - 69,366
     - 70,011
     - 33,928

A START write is ignored while BOOT_STATUS.BUSY is 1 or BOOT_STATUS.DONE is 1,
because the constant memories cannot change under running jobs. Otherwise it
clears BOOT_STATUS and STATUS bits 5:4, sets BUSY and captures BOOT_BASE,
BOOT_LEN and SYS_RID. If BOOT_LEN is not 280,048 the load ends at once with
LEN_ERROR and no read. Otherwise the engine reads the whole table with SYS_RID
on AxUSER. An error response on any beat ends the load with DMA_ERROR once
every read of the load has returned. Of the table's content the engine
checks only the parameter word of each class (t = 10 in bits 4:0, 512 in bits
31:16), and a mismatch ends the load with PARAM_ERROR. A load that ends with an
error leaves DONE at 0, and
the driver may start another. When the load succeeds, DONE is set and the
engine sets up the system keys, which sets SYSKEYS_READY (or SYSKEY_ERROR)
within 1,000,000 cycles. STATUS.READY then becomes 1 and jobs other than
those already failed with NOT_READY are accepted.

Start-up
--------

After reset the engine scrubs its memories (STATUS.SCRUBBING is 1) and then
waits for the boot table. The driver brings it up as follows:

1. Wait until STATUS.SCRUBBING is 0.
2. Build the boot table, write BOOT_BASE, BOOT_LEN and SYS_RID, and write
   BOOT_CTRL.START.
3. Wait until STATUS.READY is 1, or STATUS.BOOT_ERROR or SYSKEY_ERROR is 1.
4. Write CTRL.ENABLE = 1.
5. For each queue, clear its completion ring, write its ring, completion ring,
   WEIGHT, QUOTA and TENANT registers, write its CTRL with ENABLE set, and then
   write TAIL as descriptors are added.

Queues may be configured and enabled before READY. Descriptors taken before
READY complete with NOT_READY.

Job flow
--------

A descriptor that passes the take checks waits in the head buffer until the
scheduler admits it into a bank set. At admission the job gets a slot, its
generation number, its key use (use count and, for RSA_SIGN, the key lock)
and a copy of its queue's tenant ID and requester ID. The job then reads its
key constants and operands, runs its program, converts the result, writes the
output buffer and waits for every write response. It then retires: its bank
is zeroized, its key use is released and its completion record is queued for
the completion ring.

RSA_SIGN runs its two CRT halves as two sub-jobs of one job. For C2048 and
C3072 the job holds one bank of all four segments, and the halves run at the
same time, the p half on segments 0 and 1 and the q half on segments 2 and 3.
For C4096 both halves are C2048 work and run one after the other, the q half
first, in one bank set of the whole ring. Each half blinds its base with the
key's blinding pair (A = r^e and B = r^-1 mod p, or mod q for the q half),
multiplies the result by B and squares both members of the pair. Each half
writes its squared pair back to the key store after its exponentiation and
before the job's output is written. A half that fails stops the other, and
the job then writes no output. The key is locked from admission to
retirement, so one RSA_CRT key serves one job at a time. A KEY_SETUP of an
RSA_CRT key is split into halves in the same way.

ECDSA_SIGN adds rho n to the nonce with a 64-bit rho from the entropy port and
inverts the nonce as (k beta)^-1 beta, where beta is B bytes of entropy,
drawn again while it is zero modulo n. The job draws rho as its first entropy
word and beta later as B/8 words, the first word the most significant and each
word a big-endian 64-bit value. Entropy values never change a result.
Any other drawn value that is zero modulo its modulus is discarded and drawn
again. A job that needs an entropy word waits while ``i_ent_valid`` is low,
and jobs that need entropy at the same time take words in a free order.

For each operation, class and flag setting, the number of cycles from
admission to retirement of a job that runs alone, with a fixed memory latency,
``i_ent_valid`` held high and the same phase of the slice timer at its
admission, is the same for every key, scalar, nonce,
message and operand among the jobs that end with OK. It depends only on public
values: the MODEXP exponent length and the RSA public exponent e. A second
draw of r or beta adds time that depends on the entropy alone, and it happens
with a probability below 2^-255.

A job that ends with any other status is not covered, because its status
already tells the host which check failed. This includes an ECDSA_VERIFY that
ends with SIG_INVALID after its scalar multiplications, for example one whose
sum is at infinity. Its inputs are public, and it may retire some cycles
before or after a verify that ends with OK.

Scheduling
----------

The scheduler shares the ring between queues by deficit round robin on
lane-cycles. A job on s segments holds 16s lanes. It is charged 16s
lane-cycles for every cycle in which it is the active context of its segments,
from the cycle its swap-in starts to the cycle its swap-out ends or, when its
program ends on its segments, to the cycle its last request (its output writes
included) has completed and its segments are released. Resident jobs that are not active are not charged.

Each queue has a signed deficit D, which is 0 after reset and after the queue
is enabled and saturates at plus and minus 2^39. The charge that an active job
has gathered is subtracted from its queue's D at every slice expiry, before
eligibility and refill are evaluated for that cycle, every 256 cycles between
expiries, and when the job leaves its segments.

A waiting head is a descriptor in a head buffer that has passed its take
checks, whose queue is below QUOTA and has a completion entry for it, and
whose key is not held. A key is held
for a job when the job's RSA_CRT key is locked by another job, or when the
job is a KEY_SETUP or KEY_DELETE that waits for the use count of its key. A
held head is left out of the admission pointer, the reservation and the refill
test until the key is released. A queue is backlogged while it is enabled and
has a waiting head or a resident job. A queue that is not backlogged and has a
positive D has it set to 0, while a negative D is kept.

Refill
~~~~~~

The refill adds WEIGHT * QUANTUM to D of every backlogged queue at once. It
happens in a cycle in which some queue is backlogged, no waiting head has
D > 0, and either some waiting head fits into a free bank set that is not
reserved, or no resident job has D > 0. The deficits of resident jobs
therefore never block a refill when a waiting job could start in an idle bank.

Admission
~~~~~~~~~

The admission pointer moves over the queues in rotating order. It stops at the
next queue that has a waiting head with D > 0. If a bank set for the head's
class is free, the head is admitted and the pointer moves on to the next
queue. Otherwise the scheduler reserves one bank set that the head can use
and admits nothing else into it, and the pointer stays. Among the bank sets
that can serve the head, the one reserved is the one whose most overdrawn
resident queue has the highest D (a free bank counts as D = +infinity), with
ties going to the lowest slot number. While a spill can be decided
(SPILL_CTRL.ENABLE is 1, SPILL_STATUS.KEY_READY is 1, SPILL_STATUS.WRITE_ERROR
is 0 and at least one record below RECORDS is free), a set whose resident jobs
all have D <= 0 is preferred over a set with a resident job whose queue has
D > 0, and the rule above chooses among the preferred sets, or among all sets
when none is preferred. D is taken in the cycle the reservation is made. A
reservation stays on its set until the head is admitted or stops being
eligible. While the pointer waits, other waiting
heads with D > 0 are admitted into free bank sets that are not reserved, in
rotating order from the pointer.

A bank set is a bank index b and the segments of the class: any one segment
for C256 and C384, segments {0, 1} or {2, 3} for C1024 and C1536, and all four
for C2048 to C4096. A bank is free when no job is resident in it and it has
been zeroized. Which free bank set a head is admitted to is not specified.

Admission bound: a head that has reserved a bank set is admitted no later than
512 cycles after the last job resident in that set retires. The jobs resident
in a reserved set are eligible whatever their D, so they take their segments
from overdrawn jobs of other bank sets at the next expiry and the reservation
always drains.

Slices and swaps
~~~~~~~~~~~~~~~~

Each segment has one active context and may have a standby job in its other
bank. A resident job is ready when the operands of its next instruction have
arrived, and eligible when it is ready and either its queue has D > 0 or it is
resident in the reserved bank set (see Admission). A segment with
no active job starts a ready job resident on it at once, an eligible one
first. A multi-segment job is always active on all of its segments or on
none, so on idle segments it starts only when all of them are idle.

One global timer expires every SLICE cycles, counting from the end of the
scrub. At each expiry, every eligible
standby job takes over all of its segments, and every active job that loses
one of its segments leaves all of them. On each affected segment the
sequencer stops issuing, the multiplications in flight complete, the lane
temporaries are zeroized, the ring is reconfigured, and the new job starts
when all of its segments are ready. An active job with D <= 0 keeps its
segments when no eligible job needs them. A job whose last macro-instruction
(the PMUL after its last Montgomery multiplication) is held by the sequencer
also leaves its segments when an eligible job takes one of them, if the
engine can finish that instruction within one MM latency of the swap
decision. This is the case once the engine has accepted it, or once its own
engine time plus 4 cycles (4F + 21 for a PMUL, see the programs document)
have passed since the engine last accepted an operation. The instruction
completes in the drain, and the job finishes its remaining reverse
conversions and writes from its bank without running again. Such a departure
is not counted in SWAPS. A job that leaves earlier in that wait is swapped
out as at any other expiry, and issues the instruction when it runs again. A
job ends only after the engine has accepted its last macro-instruction.

Bounded wait: a resident job that stays eligible becomes active no later than
SLICE + L_MM + 40 cycles after it first becomes eligible. L_MM is the
latency of one Montgomery multiplication of the largest class among the jobs
active on its segments at that time, from acceptance by the MM engine to the
last result write. The 40 cycles cover the bank swap: the charges of the
expiry, the drain guard, the zeroization of the lane temporaries and the ring
reconfiguration.

The swap is decided once every charge of the expiry has reached the deficits,
which is 2 cycles plus 1 for each job holding segments at the expiry, and up
to 9 more when a refill is in progress. The
incoming job is charged from that decision, before the displaced job has
drained. On the observation port, a job that leaves its segments at an expiry
and stays eligible has its bits fall in the cycle after that decision and rise
again no later than SLICE + 2 x L_MM + 40 cycles later, with L_MM of the
largest class that ran on its segments in between. The job becomes eligible
again only when its own drain has ended, up to one L_MM after the decision,
and the bounded wait counts from then. When SLICE is shorter than an MM and
the swap, the incoming job can start only after the next expiry, so no
schedule returns the displaced job within SLICE + L_MM + 40 of its departure.

.. list-table:: Montgomery-multiplication latency L_MM (``make test``, ``dv/unit/chan``)
   :header-rows: 1

   * - Class
     - C256
     - C384
     - C1024
     - C1536
     - C2048
     - C3072
     - C4096
   * - Cycles
     - 88
     - 112
     - 178
     - 276
     - 306
     - 500
     - 828

Fair share: with every queue backlogged, the lane-cycles each queue receives
over 2,000,000 cycles are within 5% of WEIGHT / (sum of WEIGHT) of the
lane-cycles used.

Observation port
~~~~~~~~~~~~~~~~

Two outputs show which tenant job runs on each segment. They have no function
in the block, may be left open, and exist so that a testbench can check the
bounded wait.

.. list-table::
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_dbg_seg_valid``
     - out
     - 4
     - bit s is 1 while a tenant job runs on segment s
   * - ``o_dbg_seg_queue``
     - out
     - 24
     - bits 6s+5 to 6s hold the queue of that job, and 0 while bit s of ``o_dbg_seg_valid`` is 0

A job runs on a segment from the cycle its context may issue there, which is
after the previous job of the segment has drained and the lane temporaries
have been zeroized, until the cycle it is told to stop at an expiry or its
program ends. Both outputs are registered, so they lag that interval by one
cycle. A multi-segment job shows on all of its segments in the same cycles.
Start-up key setups are not shown. Both outputs are 0 during reset.

Context spill
-------------

Context spill lets more jobs be in flight than the banks hold. When the
admission pointer has reserved a bank set and the jobs resident in it are
overdrawn, the engine writes each of them, encrypted and authenticated, to a
record in a spill area in host memory, zeroizes its banks and so frees the set
for the waiting job. The spilled job waits like a head descriptor and is later
restored into any free bank set of its shape, where it continues as if it had
stayed resident. Up to eight jobs can be spilled at once, so up to 16 jobs are
in flight.

Spilling is controlled by SPILL_CTRL. With SPILL_CTRL.ENABLE at 0 and no
record in use, the engine behaves exactly as with spilling left out: no spill
transfer is issued, no job waits in a record, and every rule of this
specification outside this section holds unchanged. The driver enables
spilling as follows:

1. Allocate 131,072 x RECORDS bytes aligned to 131,072 bytes, and map them in
   the IOMMU for the requester ID in SYS_RID.
2. Write SPILL_BASE_LO, SPILL_BASE_HI and SPILL_CTRL with the RECORDS, the
   SPILL_HOLD and ENABLE = 1.

To move or shrink the area, the driver clears ENABLE, waits until
SPILL_STATUS.IN_USE reads 0 and then writes the new values.

Spill area
~~~~~~~~~~

The spill area holds RECORDS records (1 to 8). Record r (0 to RECORDS - 1)
starts at SPILL_BASE + r x 131,072. The stride of 131,072 bytes is the
largest record, 99,408 bytes for a C4096 MODEXP or RSA_PUB job, rounded up to
a power of two, and it is the same in both builds. The engine writes only the
first bytes of a record, as many as the job's record size below, and never
reads or writes outside the area. Which free record a spill uses is not
specified.

The host must give this area to the engine and must not read, write or map
it for any other use while the engine may hold a record in it, that is from
the first spill after reset until SPILL_STATUS.IN_USE reads 0. What the host
reads from it is ciphertext only. A record that is changed, replayed from an
earlier spill, or copied from another record fails its tag at the restore,
and the job ends with CONTEXT_INVALID (see Spill errors).

Record layout
~~~~~~~~~~~~~

A record is the AES-256-GCM ciphertext of a plaintext of the same length.
Plaintext byte i of the record is encrypted into byte i, which is written at
SPILL_BASE + r x 131,072 + i, so cipher block k (plaintext bytes 16k to
16k + 15) is the AXI4 beat at offset 16k with its byte 0 on bits 7:0.

The plaintext holds one section for each sequencer context of the job: two
for RSA_SIGN and for the KEY_SETUP of an RSA_CRT key at C2048 and C3072 (the
p half first, then the q half), and one for every other job. The second
section starts directly after the first. A section holds the parts below, in
this order. Multi-byte words are little-endian.

.. list-table::
   :header-rows: 1
   :widths: 14 10 14 62

   * - Part
     - Offset
     - Bytes
     - Contents
   * - context
     - 0
     - 576
     - the 36 words of 16 bytes of the sequencer's saved context: four words of registers (job fields, program counter, loop and call stacks, parked macro-instruction, bit register and bit counts, bit-buffer fill and read position), then the 64 bit-buffer entries, two to a word, laid out in the units document under wdw_seq. Unused bits and entries that the job has not written are 0
   * - operand
     - 576
     - 512
     - beat k (0 to 31) of the operand that the reverse converter last received for the context's slot at 576 + 16k. Beats past the operand are 0
   * - operand status
     - 1,088
     - 16
     - the operand's word count in bits 8:0 and its fresh flag in bit 9, the rest 0
   * - bank
     - 1,104
     - 8 V F L
     - bank word j at 1,104 + 8j, with j = (16a + n) s + k, for bank address a from 0 to V F - 1, lane n from 0 to 15 within its segment, and segment k of the context's s segments, counted from the lowest. Each word is {B2 residue in bits 63:32, B1 residue in bits 31:0}

F and L are the slots and lanes of the section's class (see Size classes), and
s = L / 16. For RSA_SIGN and the RSA_CRT key setup the section's class is the
half class: C1024 for C2048, C1536 for C3072, and C2048 on the whole ring for
C4096. V is the number of variables the program keeps, variables 0 to V - 1,
which is the highest variable that the program's ROM tables name, plus one:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Program
     - V
   * - MODEXP, RSA_PUB
     - 64
   * - RSA_SIGN, each half
     - 69
   * - ECDSA_SIGN, ECDSA_VERIFY, ECDH
     - 122
   * - X25519
     - 46
   * - KEY_SETUP of MOD and RSA_PUB keys
     - 28
   * - KEY_SETUP of RSA_CRT keys, each half
     - 32

.. list-table:: Record size in bytes
   :header-rows: 1

   * - Program
     - C256
     - C384
     - C1024
     - C1536
     - C2048
     - C3072
     - C4096
   * - MODEXP
     - 9,296
     - 9,296
     - 33,872
     - 33,872
     - 66,640
     - 66,640
     - 99,408
   * - RSA_PUB
     -
     -
     -
     -
     - 66,640
     - 66,640
     - 99,408
   * - RSA_SIGN
     -
     -
     -
     -
     - 72,864
     - 72,864
     - 71,760
   * - ECDSA_SIGN, ECDSA_VERIFY, ECDH
     - 16,720
     - 16,720
     -
     -
     -
     -
     -
   * - X25519
     - 6,992
     -
     -
     -
     -
     -
     -
   * - KEY_SETUP MOD, RSA_PUB
     - 4,688
     - 4,688
     - 15,440
     - 15,440
     - 29,776
     - 29,776
     - 44,112
   * - KEY_SETUP RSA_CRT
     -
     -
     -
     -
     - 34,976
     - 34,976
     - 33,872

KEY_DELETE, the KEY_SETUP of EC_PRIV and X25519_PRIV keys (which take no
bank) and the start-up key setups are never spilled.

Cipher
~~~~~~

Records are encrypted and authenticated with AES-256 in Galois/Counter Mode
(NIST SP 800-38D) with a 96-bit IV and a 128-bit tag.

The key is drawn once per reset. The first four words taken from the entropy
port after the scrub ends, w0 to w3, form the 32-byte key: key byte 8i + j is
bits 63 - 8j to 56 - 8j of w_i. No job takes an entropy word before these
four. SPILL_STATUS.KEY_READY rises no later than 100 cycles after the fourth
word is taken, when the round keys and the hash key are ready. The key
cannot be read through any port or register, and it is lost at reset, so a
record written before a reset can never be restored. A testbench that
supplies the entropy words knows the key and can decrypt a record and check
its layout and tag.

Each spill takes a fresh IV from a 64-bit spill counter, which is 0 when the
key is drawn and counts up by one at the start of every spill, an abandoned
spill included, so no IV is used twice under one key. IV bytes 0 to 3 are 0
and bytes 4 to 11 hold the counter value, most significant byte first.

The additional authenticated data is one 16-byte block, the identity of the
job:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Byte
     - Contents
   * - 0
     - record number r
   * - 1
     - queue number
   * - 2
     - tenant ID of the job (TENANT bits 7:0 copied at admission)
   * - 3
     - class code of the descriptor
   * - 4
     - opcode of the descriptor
   * - 5
     - descriptor byte 2 (KEY_IN_BUFFER and key type)
   * - 6 to 15
     - 0

The tag, the IV and the identity of each record stay on the engine until the
record is freed. Nothing but the ciphertext of the plaintext above leaves the
engine.

Spill and restore transfers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Spill writes and restore reads carry SYS_RID on AxUSER, as it stands when the
spill or restore starts. A spill writes each record byte once, and a restore
reads each once. How they are split into bursts follows the general rules of
the AXI4 port.

Reads are arbitrated as follows. At most 16 reads are in flight in all, as
before. The restore reads may hold at most 8 of them, each an INCR burst of at
most 16 beats, and a restore burst is issued only when the restore buffer of
128 beats has room for every beat requested and not yet delivered. When a
restore burst and a burst of another read client are both ready, the read
address channel alternates between the restore and the other clients at each
burst. The other clients share their turns round robin as before. From the
acceptance of a restore until the last beat of its last burst has arrived, the
other clients issue a burst only while none of their reads is in flight. Spill
writes are one more write client in the round-robin write arbitration, under
the same rules as the others.

A record moves at up to 16 bytes per cycle, 8 bytes per cycle for a job on one
segment. At a memory latency of 100 cycles a restore reaches at least 12 bytes
per cycle, also while the other read clients request back to back. A C2048
MODEXP record of 66,640 bytes therefore takes about 4,300 cycles each way.

Spill scheduling
~~~~~~~~~~~~~~~~

Spilling only replaces the run-to-completion of the jobs in a reserved bank
set (see Admission). A resident job is spillable at a slice expiry when all of
the following hold:

* SPILL_CTRL.ENABLE is 1, SPILL_STATUS.KEY_READY is 1, SPILL_STATUS.WRITE_ERROR
  is 0 and a record below RECORDS is free for it,
* its queue has D <= 0,
* it is drained at a Montgomery-multiplication boundary and not active, or it
  is active and leaves its segments at this expiry,
* it has no DMA transfer, load, reverse-converter request, key-store request
  or blinding-pair write-back outstanding (a write-back lasts from the store of
  A until the store of B has completed),
* its status is not fixed and its program has not taken its last
  macro-instruction,
* it has been active at least once since its admission or restore, and at
  least SPILL_HOLD slice expiries have passed since then.

At each slice expiry at which the admission pointer holds a reservation and
every job resident in the reserved bank set is spillable, the scheduler
decides to spill all of them. Each active one leaves its segments as at a
swap (counted in SWAPS), and each is spilled once drained. Otherwise the
residents run on as in Admission, and the test is made again at the next
expiry. Admission reserves a set without a resident job that has credit
whenever one can serve the head, so that its jobs become spillable once
they have run SPILL_HOLD expiries. A reservation does not move to another
set when a later expiry finds its own set not spillable. It drains by run
to completion as in Admission, and the admission bound holds unchanged. Spills happen only for a reservation, which needs a waiting job of
another queue, so a job that runs alone is never spilled, and the cycle
count of Job flow for a job that runs alone holds. The decision depends only
on deficits, the slice timer, SPILL_CTRL and job state, never on data.

Each decided job takes its own free record at the decision. The record is in
use from the cycle after the decision until it is freed, so
SPILL_STATUS.IN_USE shows a decided spill before its first write. A job that
finishes, fails or is stopped before its spill starts frees its record
without a write.

From the spill decision until its restore has ended, a job is neither ready
nor eligible, its context issues nothing, and the rule that makes the jobs of
a reserved set eligible whatever their D does not apply to it. Once every
write of the record has been answered with OKAY and its tag is stored, the
job's bank set is zeroized and freed, and the job is spilled.

A spilled job is a waiting job of its queue. It comes before the queue's head
descriptor, and a queue with several spilled jobs presents them in the order
their spills ended. In the rules of Refill and Admission it counts as the
queue's waiting head, except that the QUOTA and ENABLE tests do not apply to
it, it keeps its queue backlogged while the queue is disabled, and its key is
not checked again. It keeps its place against QUOTA, its completion entry, its
key use and, for RSA_SIGN, its key lock. When a spilled job comes ahead of a
head that holds a reservation and needs a bank set of another shape, the
reservation is given up no later than three cycles after the spill done, and
a set of the spilled job's shape is reserved as for any waiting head.

Restoring is an admission: the same pointer, reservation and choice of bank
set, into any free bank set of the job's shape (another bank, and for one and
two-segment jobs another segment or pair). The job is resident from the
start of its restore and can become ready and eligible only when the restore
has ended with a matching tag.

Spill and restore cycles are not charged to the queue and are not counted in
Q_LANE_CYCLES or SEG_BUSY. The drain of a job that leaves its segments to be
spilled is charged as at any swap. Spill and restore use only the transfer
ports of the job's own banks, so the other bank of each segment keeps
computing. Neither is shown on the observation port.

Spill errors
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Event
     - Outcome
   * - SLVERR or DECERR on a spill write
     - the spill is abandoned and nothing fails. The job keeps its banks and becomes a resident standby job again once every write of the spill has been answered, and its record is then freed. SPILL_STATUS.WRITE_ERROR is set, and no spill starts until software clears it
   * - SLVERR or DECERR on a restore read
     - the restore ends once every read of it has returned. The job retires with DMA_READ, its record is freed and its bank set is zeroized. Q_RESTORE_FAILS counts it
   * - tag mismatch at a restore
     - the job retires with CONTEXT_INVALID, its record is freed and its bank set is zeroized. SPILL_STATUS.INTEGRITY is set and Q_RESTORE_FAILS counts it
   * - queue abort of a spilled job
     - the job retires with ABORTED without a restore and its record is freed
   * - queue abort during a spill or a restore
     - takes effect when the transfer ends, as for any stopped job: a finished spill leaves a spilled job, which retires ABORTED, an abandoned spill a standby job, which stops, and a finished restore a resident job that stops without running. A restore that fails ends with its own status or ABORTED, either may be reported
   * - SPILL_CTRL.ENABLE cleared
     - no new spill is decided. Spills in progress end normally, and spilled jobs are still restored
   * - reset
     - every job is lost as in Reset and scrub, spilled ones included, IN_USE and WRITE_ERROR and INTEGRITY read 0, and a new key is drawn after the scrub

A job restored with a matching tag continues its program, and its result and
status are those it would have had without the spill. No value of a record
reaches a running job before the tag of the whole record has matched. A
failed restore leaves nothing of the record on the engine, because the bank
set and the slot state it wrote are cleared as at any retirement.

WRITE_ERROR and INTEGRITY are cleared by writing 1. A bit that is set by
hardware in the cycle a write clears it stays set.

Bounds with spill
~~~~~~~~~~~~~~~~~

Bounded wait: a resident job that stays eligible still becomes active no
later than SLICE + L_MM + 40 cycles after it first becomes eligible, because
a job being spilled or restored is never eligible, a job that leaves its
segments for a spill does so at an expiry like any swap, and spill and
restore use only the transfer ports of banks that run no context.

Admission: a head or spilled job that has reserved a bank set is admitted no
later than 512 cycles after the last job resident in that set has retired or
ended its spill. A set whose residents are all spillable at an expiry is
freed within one L_MM plus one spill of its largest record after that expiry
(about 4,600 cycles for a C2048 MODEXP, an estimate).

Fair share: the deviation bound of the architecture document (section
Fair-share bound) is WEIGHT x QUANTUM + 64 (SLICE + L_MM + 40) + J, where J
is the work an overdrawn job does in a reserved set or beside it. With
spilling, such a job is active in a reserved set for at most SPILL_HOLD slices
plus one drain before it leaves to be spilled. The job resident in the other
bank of the set's segments keeps them while the set is spilled and the waiting
job restored, until that job takes them at an expiry. For C2048 at SLICE
4,096, with about 4,300 cycles for each transfer, that is the third expiry
after the spill decision. For the 1:1:2:4 mix
with QUANTUM 65,536, SLICE 4,096, SPILL_HOLD 1 and the C2048 L_MM of 306
cycles:

* WEIGHT x QUANTUM = 65,536 lane-cycles for a weight-1 queue,
* 64 (4,096 + 306 + 40) = 284,288 lane-cycles for one slice of the ring,
* J = 64 x 3 x 4,096 = 786,432 lane-cycles beside a restore, against 1.92
  million without spilling,

which gives 1,136,256 lane-cycles, above the 5% margin of 0.8 million of a
weight-1 queue over 2,000,000 cycles (its share is 16 million of 128 million),
so the fair share is not assured with spilling either. With every record in
use an overdrawn job in a reserved set runs on as without spilling.

Isolation
---------

* A job may use a key only when granule h is owned by its queue's tenant ID or
  by the system. KEY_SETUP and KEY_DELETE reach only granules that are free or
  owned by the same tenant, and never a system granule.
* Every transfer carries the requester ID of its queue on AxUSER, and
  boot-table reads carry SYS_RID.
* A bank is zeroized after every job before it is freed. The lane temporaries
  (pipeline registers, accumulators, forwarding registers, ring registers and
  the alpha accumulator) are zeroized at every swap. The working state of the
  forward and reverse converters is flushed when a job retires, and the
  key-setup working area of the reverse converter is zeroized when the setup
  ends.
* A job retires only when none of its reads or writes is outstanding. Read
  data that arrives for a retired generation is dropped.
* A failure of one job changes the status of no other job. The queue halts of
  the next section affect only that queue.
* A spilled job leaves the engine only as AES-256-GCM ciphertext under a key
  that never leaves it. At the end of every spill the job's bank set is
  zeroized and every state its slots held outside the banks (sequencer
  context, bit buffer, parked macro-instruction and the reverse converter's
  operand entry) is cleared as at a retirement. A restore writes that state
  into the new slots.

Errors and aborts
-----------------

A failure found while a job runs (a DMA error on its reads or writes, or a
failed check on its data) stops the job. A job that is loading stops issuing
reads at once. An active job stops at its next Montgomery-multiplication
boundary, and a standby job stops without becoming active again. In every
case the other bank of the segment goes on. The stopped job waits until none
of its transfers is outstanding and then retires with its status. A DMA_WRITE
error stops further writes of the output buffer.

RSA_SIGN blinding pairs: once a half starts writing its pair back to the key
store, both members are stored completely before an abort or an error takes
effect, and the key lock is released only after that. A pair is therefore
either the old pair or the new pair, never a mix.

Writing 1 to a queue's CTRL.ABORT aborts every job of the queue that has been
taken and whose status is not yet fixed. The descriptor in the head buffer
and the descriptors still in the ring are not affected, and fetching goes on
if ENABLE is 1. The effect depends on the job's state:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Job state at the abort
     - Outcome
   * - failed at take, record not yet written
     - status already fixed, record written with it
   * - admitted, loading key constants or operands
     - stops issuing reads, waits for those outstanding, retires with ABORTED
   * - active
     - stops at its next Montgomery-multiplication boundary, retires with ABORTED
   * - standby (preempted)
     - stops without running again, retires with ABORTED
   * - writing a blinding pair back
     - finishes both members of the pair, then retires with ABORTED
   * - converting or writing its output, or stopped by a failure
     - status already fixed, no effect
   * - KEY_SETUP before its key is stored
     - retires with ABORTED, target granules left free and zeroized
   * - KEY_DELETE after admission
     - no effect, the delete completes with OK
   * - spilled, or being spilled or restored
     - as in Spill errors

Queue halts:

* A SLVERR or DECERR on a descriptor read sets ERROR.FETCH_FAIL. The queue
  reads no further descriptors and HEAD does not advance past the failed
  entry. Jobs already taken complete and write their records.
* A SLVERR or DECERR on a completion record write sets ERROR.CPL_WRITE_FAIL.
  CPL_TAIL does not advance, the queue reads no further descriptors, its head
  buffer is discarded, every other outstanding job of the queue is stopped as
  by an abort, and no further record of the queue is written.

Both set IRQ_STATUS.ERROR. The host clears a halt by writing ENABLE = 0,
waiting for BUSY = 0, and enabling the queue again.

Reset and scrub
---------------

The block has one clock domain and one reset. ``i_rst_n`` resets the whole
block. Every register returns to its reset value, every queue is disabled with
its indices at 0, every job is lost without a completion record (spilled jobs
included, see Context spill), the deficits and the slice timer restart, and BOOT_LOADED and SYSKEYS_READY are
cleared, so the driver loads the boot table again. The contents of the RAMs
survive a reset, so after it the engine zeroizes every bank, the whole key
store, the reverse converter's working RAM and the head-descriptor buffers
before it reports ready. Every key, including the system keys, is gone after
a reset.

While ``i_rst_n`` is low, every valid and ready output of the three ports
(``o_axil_awready``, ``o_axil_wready``, ``o_axil_arready``, ``o_axil_bvalid``,
``o_axil_rvalid``, ``o_axi_awvalid``, ``o_axi_wvalid``, ``o_axi_arvalid``,
``o_axi_bready``, ``o_axi_rready``, ``o_ent_ready``) and ``o_irq`` are 0 from
the first rising edge that samples it low. No port accepts a transfer while
the logic behind it is in reset or scrubbing. The AXI4-Lite port answers from
the first cycle after reset, including during the scrub, and STATUS.SCRUBBING
shows the scrub. During the scrub the AXI4 manager issues nothing and holds
``o_axi_rready`` and ``o_axi_bready`` low, and ``o_ent_ready`` is 0. The scrub
ends within 16,384 cycles of the end of reset.

Register writes during the scrub are accepted and stored as at any other
time. A BOOT_CTRL.START written during the scrub sets BUSY and captures
BOOT_BASE, BOOT_LEN and SYS_RID at once, and the load begins with the captured
values when the scrub ends. Descriptor fetch also begins only when the scrub ends.

The AXI4 interconnect and the memory behind it must be reset together with the
engine, because responses to transfers issued before the reset would
otherwise arrive afterwards and meet new transfers with the same IDs. A
response that arrives with no transfer outstanding is a protocol error whose
outcome is not defined. The AXI4-Lite manager must be reset with the engine as
well, because an access accepted before the reset gets no response.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - TAIL written while the queue's descriptor read is in flight
     - the read completes, the new TAIL decides the next read. A fetched descriptor is taken only while its index is still HEAD and 0 < P <= 2^RING_SIZE, otherwise the copy is discarded and read again later
   * - TAIL more than 2^RING_SIZE ahead of HEAD, or behind it
     - host error. No descriptor is read or taken until a TAIL in range is written. None is lost or taken twice
   * - completion ring full
     - the head descriptor stays in the head buffer and is taken once CPL_HEAD has advanced. Jobs already taken write their records into the entries kept for them. Other queues are not affected. No record is lost
   * - QUOTA reached
     - the head descriptor stays in the head buffer and is taken when a record is written
   * - abort against loading, active, preempted and retiring jobs
     - as in the abort table
   * - KEY_SETUP or KEY_DELETE against jobs that use the key
     - the setup or delete marks the key as under change and waits until the use count is 0. Later jobs naming the key fail with KEY_INVALID. Jobs already admitted finish with the old key
   * - two jobs naming one RSA_CRT key
     - the second waits at its head, held, until the first retires. Which of two waiting jobs goes first follows the admission pointer
   * - two KEY_SETUP jobs on overlapping granules
     - the first to pass its take checks wins. The other fails with KEY_INVALID (same tenant) or KEY_OWNER (other tenant). Which is first is free
   * - two queues with the same tenant ID
     - scheduled as separate queues with their own D and QUOTA. Both may use and change the tenant's keys under the rules above
   * - write to an idle-only queue register while the queue is enabled or busy
     - ignored, SLVERR
   * - write to WEIGHT, QUOTA, TAIL, CPL_HEAD, CTRL or IRQ_STATUS while enabled
     - accepted. WEIGHT applies at the next refill, QUOTA at the next take
   * - head buffer discarded (ENABLE cleared, queue halted, TAIL out of range) while it holds a KEY_SETUP or KEY_DELETE that marked its key
     - the mark is removed and the key, or the claimed free granules, return to their state before the mark
   * - BOOT_CTRL.START while BUSY or DONE
     - ignored, OKAY
   * - register writes during the scrub
     - stored. START and descriptor fetch wait for the end of the scrub
   * - AXI4-Lite read and write of one register outstanding together
     - either order
   * - hardware sets an IRQ_STATUS bit in the cycle a write clears it
     - the bit stays set
   * - DMA error and data failure in one job, or abort against a failing job
     - either status
   * - reset while jobs are resident in both banks of a segment
     - all jobs are lost without records, every bank is zeroized by the scrub
   * - write to SPILL_BASE_LO, SPILL_BASE_HI or SPILL_CTRL.RECORDS while spilling is not idle
     - ignored, SLVERR. The area and the record count never change under a record in use
   * - write of SPILL_CTRL.ENABLE = 0 or of SPILL_HOLD at any time
     - accepted. Both apply from the next slice expiry, so a spill decided at an expiry before the write goes ahead. Its record is in use from the cycle after the decision, so IN_USE reads 0 only once that record has been freed
   * - spilled job and the head descriptor of the same queue
     - the spilled job is admitted first. Spilled jobs of one queue are restored in the order their spills ended
   * - spill decisions for several jobs of one reserved set
     - each job takes its own record. Which free record each takes, and the order of their transfers, are free
   * - hardware sets SPILL_STATUS.WRITE_ERROR or INTEGRITY in the cycle a write clears it
     - the bit stays set
   * - abort or a restore failure meeting a restore
     - either status (ABORTED, or DMA_READ or CONTEXT_INVALID). INTEGRITY is set on a tag mismatch in either case

Performance
-----------

The figures below are cycles from the TAIL write to the completion record,
for a job that runs alone with a memory latency of at most 100 cycles.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Operation
     - Limit
   * - RSA_SIGN C2048, halves concurrent
     - 300,000 cycles
   * - ECDSA_SIGN P-256 on one segment
     - 450,000 cycles
   * - four ECDSA_SIGN P-256 from four queues at once
     - each at most 5% slower than alone
