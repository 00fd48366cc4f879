Ogeechee-SCL interface specification
====================================

Ogeechee-SCL is a polar codec for 5G NR control channels. Software places
64-byte job descriptors in up to four rings in memory, rings a doorbell, and
collects one 16-byte completion record per job from a completion ring. The
block decodes uplink control information with CRC-aided successive-cancellation
list decoding and encodes DCI and broadcast codewords. Every memory access
goes through one 128-bit AXI4 master. This document gives everything that is
visible at the ports and registers, and is the reference for verification.

The code construction, CRCs, interleavers and rate matching follow 3GPP TS
38.212, sections 5.1 to 5.4 and 6.3.1 (UCI) and 7.1 and 7.3 (broadcast and
DCI). The decoder's arithmetic is given bit for bit in the decoder algorithm
specification (``decoder.rst``).

Clock, reset and build parameters
---------------------------------

The block has one clock, ``clk``, with a target of 320 MHz. ``rst_n`` is
active low and sampled on the rising edge of ``clk``. The block registers
``rst_n`` once before it reaches the logic, so the logic leaves reset one
cycle after ``rst_n`` rises. While ``rst_n`` is low, and in the first cycle
with ``rst_n`` high, every valid and ready output is low, so no port accepts
or offers a transfer while the logic behind it is in reset. You may offer a
register access in the first cycle with ``rst_n`` high. It is accepted in
the second cycle at the earliest. For 32 cycles after the logic leaves reset
the block clears its internal state of the rings, and descriptor reads and
abort requests made in that time start once it has finished.

A reset returns every register, ring and job to its reset state and forgets
every AXI transaction in flight. Because an AXI interface has one reset for
both ends, you must assert ``rst_n`` together with the reset of the
interconnect and memory that the master port talks to. Bursts left open by a
reset that reaches only the block are outside this specification. Reset is
the only recovery from a fatal error.

.. list-table:: Build parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``ADDR_WIDTH``
     - 40
     - Width of the AXI4 master addresses. Higher descriptor address bits are ignored.
   * - ``ENABLE_ENC``
     - 1
     - Downlink side present: the encoder and the downlink blind search. With 0, encode and search descriptors complete as ``INVALID``.
   * - ``ENABLE_COMB``
     - 1
     - Soft-combining store present. With 0, descriptors that ask for combining complete as ``INVALID``.
   * - ``MAX_L``
     - 8
     - Largest list size, 4 or 8. A descriptor with a larger L completes as ``INVALID``.

The three feature parameters are independent, so you can set any of their
eight combinations, and every one behaves as this specification describes.
Two builds ship: the default build and the small build. The names in the
table below are those of the make targets (``make lint-enc1-comb0-l4``, for
example).

.. list-table:: Build combinations
   :header-rows: 1

   * - Build
     - ``ENABLE_ENC``
     - ``ENABLE_COMB``
     - ``MAX_L``
     - Support
   * - ``default``
     - 1
     - 1
     - 8
     - Ships. Full test suite, coverage and synthesis.
   * - ``small``
     - 0
     - 0
     - 4
     - Ships. Full test suite, coverage and synthesis.
   * - ``enc1-comb1-l4``
     - 1
     - 1
     - 4
     - Supported. Lint, elaboration checks and one top-level job mix.
   * - ``enc1-comb0-l8``
     - 1
     - 0
     - 8
     - Supported. Lint, elaboration checks and one top-level job mix.
   * - ``enc1-comb0-l4``
     - 1
     - 0
     - 4
     - Supported. Lint, elaboration checks and one top-level job mix.
   * - ``enc0-comb1-l8``
     - 0
     - 1
     - 8
     - Supported. Lint, elaboration checks and one top-level job mix.
   * - ``enc0-comb1-l4``
     - 0
     - 1
     - 4
     - Supported. Lint, elaboration checks and one top-level job mix.
   * - ``enc0-comb0-l8``
     - 0
     - 0
     - 8
     - Supported. Lint, elaboration checks and one top-level job mix.

The area targets apply to the two shipped builds. The other six are not
synthesized.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axil_awaddr``, ``s_axil_araddr``
     - in
     - 16
     - Register byte address. Bits 1:0 are ignored.
   * - ``s_axil_awvalid``, ``s_axil_awready``, ``s_axil_wvalid``, ``s_axil_wready``, ``s_axil_bvalid``, ``s_axil_bready``, ``s_axil_arvalid``, ``s_axil_arready``, ``s_axil_rvalid``, ``s_axil_rready``
     - in/out
     - 1
     - AXI4-Lite handshakes
   * - ``s_axil_wdata``, ``s_axil_wstrb``
     - in
     - 32, 4
     - Write data. Byte lanes with a low strobe are not written.
   * - ``s_axil_bresp``, ``s_axil_rresp``
     - out
     - 2
     - ``OKAY``, or ``SLVERR`` for an unmapped address
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data, zero with ``SLVERR``
   * - ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``, ``m_axi_awvalid``, ``m_axi_awready``
     - out/in
     - 4, ``ADDR_WIDTH``, 8, 3, 2, 1, 1
     - Write address channel
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``, ``m_axi_wvalid``, ``m_axi_wready``
     - out/in
     - 128, 16, 1, 1, 1
     - Write data channel
   * - ``m_axi_bid``, ``m_axi_bresp``, ``m_axi_bvalid``, ``m_axi_bready``
     - in/out
     - 4, 2, 1, 1
     - Write response channel
   * - ``m_axi_arid``, ``m_axi_araddr``, ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``, ``m_axi_arvalid``, ``m_axi_arready``
     - out/in
     - 4, ``ADDR_WIDTH``, 8, 3, 2, 1, 1
     - Read address channel
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``, ``m_axi_rvalid``, ``m_axi_rready``
     - in/out
     - 4, 128, 2, 1, 1, 1
     - Read data channel
   * - ``irq``
     - out
     - 1
     - Level interrupt, high from the cycle after ``IRQ_STATUS & IRQ_MASK``
       becomes nonzero until the cycle after it becomes zero

The register slave accepts one read and one write at a time. A read and a
write may be in progress together, and their order is free. The slave takes
the address and data of a write in the same cycle, at the earliest in the
cycle after both are offered. In the first cycle that both are offered the
slave copies them into holding registers, and it writes the register from
that copy, so that the write inputs reach a few registers and not the whole
register file. The write takes effect in the cycle it is taken, which is the
cycle before its write response is given. A read returns the register as it
stands in the cycle its address is accepted.

Master port rules
~~~~~~~~~~~~~~~~~

Every burst is an INCR burst of 1 to 16 beats with ``AxSIZE`` = 4 (16 bytes),
and it never crosses a 4 KiB boundary. Addresses of bursts are 16-byte
aligned. Writes to a buffer that starts or ends inside a 16-byte word use
``WSTRB`` so that no byte outside the buffer is written. Reads of a buffer
touch only the 16-byte words that hold its bytes. At most eight read
bursts are outstanding. ``m_axi_rready`` and ``m_axi_bready`` are held high
outside reset, from the second cycle with ``rst_n`` high. A read burst is
issued only when its data has room, so the block never stalls the R or B
channel.

Each internal client uses one fixed ID, so responses of one client return in
order and responses of different clients may be reordered by the memory
system.

.. list-table:: AXI IDs
   :header-rows: 1

   * - ID
     - Client
     - Traffic
   * - 0
     - Job queues
     - Descriptor reads, completion-record writes
   * - 1
     - Rate recovery
     - LLR reads
   * - 2
     - Soft combining
     - Stored-sum reads and writes
   * - 3
     - Result writer
     - Decoded payload writes
   * - 4
     - Encoder
     - Payload reads, codeword writes

A ``SLVERR`` or ``DECERR`` response is turned into an error status of the job
that issued the access. The remaining beats of that burst are still taken.
Accesses of different clients have no defined order among themselves.

Data formats in memory
----------------------

Bits are packed little-endian within bytes. Bit i of a bit sequence is bit
``i mod 8`` of byte ``i / 8``. Unused bits of the last byte are written as 0
and ignored when read.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Size
     - Content
   * - Decode input
     - E bytes
     - One signed 8-bit LLR per received coded bit, in transmission order (the
       sequence f of TS 38.212 section 5.4.1.3, or e when the channel
       interleaver is off). A positive LLR favours bit 0.
   * - Decode output
     - ceil(A / 8) bytes
     - Decoded payload a_0 to a_(A-1), without CRC bits.
   * - Encode input
     - ceil(A / 8) bytes
     - Payload a_0 to a_(A-1). For broadcast this is the 32-bit payload that
       TS 38.212 section 7.1.3 produces.
   * - Encode output
     - ceil(E / 8) bytes
     - Rate-matched codeword bits e_0 to e_(E-1).

Buffers may start at any byte address.

Descriptors
-----------

A descriptor is 64 bytes (16 little-endian 32-bit words) at ``base + 64 *
index`` in its ring. Words 8 to 15 are reserved and ignored, except in a
search descriptor (opcode 4), whose layout is given in section "Downlink blind
search".

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 3:0
     - ``OPCODE``
     - 1 decode, 2 DCI encode, 3 broadcast encode, 4 search. Any other value is invalid.
   * - 0
     - 5:4
     - ``LOG2L``
     - Decode list size L = 2^LOG2L (1, 2, 4 or 8)
   * - 0
     - 6
     - ``IBIL``
     - Decode: the channel interleaver was applied (set for UCI)
   * - 0
     - 7
     - ``LEAF``
     - Decode: decode every codeword and pass of the job leaf by leaf,
       without simplified nodes (see the decoder specification, section
       "Simplified nodes")
   * - 0
     - 10:8
     - ``SCALE``
     - Decode: LLR sums are shifted right by this amount before saturation
   * - 0
     - 11
     - ``ADAPT``
     - Decode: a codeword whose CRC fails at L below ``MAX_L`` is decoded
       again at L = ``MAX_L`` (see Adaptive list size)
   * - 0
     - 13:12
     - ``COMB_OP``
     - Decode: 0 no combining, 1 first transmission, 2 accumulate, 3 invalid
   * - 0
     - 20:16
     - ``COMB_CTX``
     - Decode: combining context 0 to 31
   * - 0
     - 27:24
     - ``QM``
     - Short-code decode with A of 1 or 2: modulation order Qm (1, 2, 4, 6
       or 8), which sets the placeholder pattern (see Short-code decoding)
   * - 1
     - 31:0
     - ``TAG``
     - Copied into the completion record
   * - 2
     - 10:0
     - ``A``
     - Payload bits
   * - 2
     - 29:16
     - ``E``
     - Rate-matched length in bits
   * - 3
     - 15:0
     - ``RNTI``
     - DCI encode: RNTI that scrambles the last 16 CRC bits
   * - 4, 5
     - 63:0
     - ``IN_ADDR``
     - Input buffer byte address
   * - 6, 7
     - 63:0
     - ``OUT_ADDR``
     - Output buffer byte address

Fields and bits that an opcode does not use are ignored.

Validation
~~~~~~~~~~

The CRC length of a decode is 6 bits with 3 parity-check bits for 12 <= A <=
19, and 11 bits with no parity-check bits for A >= 20. K is A plus the CRC
length. A decode with A >= 1013, or with A >= 360 and E >= 1088, is
segmented into two codewords as in TS 38.212 section 6.3.1.2.1. A descriptor
completes as ``INVALID``, with no memory access beyond its own fetch, when
any of these holds:

* the opcode is not 1, 2, 3 or 4, or names a unit that the build leaves out
  (2, 3 and 4 with ``ENABLE_ENC`` = 0);
* decode with A = 0, A > 1706, E < 1 or E > 8192;
* polar decode (A >= 12) with L > ``MAX_L``, ``COMB_OP`` = 3, or ``COMB_OP``
  nonzero with ``ENABLE_COMB`` = 0;
* polar decode with K + n_PC > E, where for a segmented job K, n_PC and E are
  those of one codeword (K_r = ceil(A / 2) + 11, E_r = floor(E / 2));
* short-code decode (1 <= A <= 11) with E < A, with ``COMB_OP`` nonzero, or
  with A <= 2 and a ``QM`` other than 1, 2, 4, 6 and 8;
* DCI encode with A < 12, A > 140, E < A + 24 or E > 8192;
* broadcast encode with A other than 32, E < 56 or E > 8192;
* search with any of the rules of section "Downlink blind search".

``LEAF`` and ``ADAPT`` never make a descriptor invalid. An encode ignores
both. A short-code decode ignores ``LOG2L``, ``IBIL``, ``LEAF``, ``ADAPT``
and ``COMB_CTX``, and with A >= 3 also ``QM``, so an L above ``MAX_L`` does
not make it invalid. A polar decode ignores ``QM``.

Completion records
------------------

A completion record is 16 bytes (four words) at ``CQ_BASE + 16 * CQ_PROD``.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 31:0
     - ``TAG``
     - Descriptor tag, or 0 when the descriptor could not be read
   * - 1
     - 7:0
     - ``INDEX``
     - Ring index of the descriptor
   * - 1
     - 9:8
     - ``RING``
     - Ring number
   * - 1
     - 19:16
     - ``STATUS``
     - Status code below
   * - 1
     - 24
     - ``CRC0``
     - CRC of codeword 0 passed (decode)
   * - 1
     - 25
     - ``CRC1``
     - CRC of codeword 1 passed (segmented decode)
   * - 1
     - 26
     - ``SEG``
     - The decode was segmented
   * - 1
     - 27
     - ``RETRY0``
     - Codeword 0 was decoded a second time at L = ``MAX_L`` (``ADAPT``)
   * - 1
     - 28
     - ``RETRY1``
     - Codeword 1 of a segmented decode was decoded a second time at L =
       ``MAX_L`` (``ADAPT``)
   * - 2
     - 31:0
     - ``CYCLES``
     - Decode cycles, from the start of decoding on a full channel buffer to
       the CRC verdict, summed over the codewords and, for a codeword that
       was decoded twice, over both passes. For a short-code decode, the
       cycles from the end of its LLR sums to its decision (see Short-code
       decoding). 0 for encodes and for jobs that never decoded.
   * - 3
     - 3:0
     - ``HITS``
     - Search: hit records written (see Downlink blind search). 0 for other
       opcodes.
   * - 3
     - 11:8
     - ``EARLY``
     - Search: entries whose decode stopped early. 0 for other opcodes.
   * - 3
     - 10:0
     - ``CORR``
     - Short-code decode: correlation of the decided codeword. 0 for other
       decodes.
   * - 3
     - 26:16
     - ``MARGIN``
     - Short-code decode: ``CORR`` minus the largest correlation of a
       codeword with a different payload. 0 for other decodes.

Other bits of words 1 and 3 are 0. A short-code decode completes ``OK``
with ``CRC0``, ``CRC1``, ``SEG``, ``RETRY0`` and ``RETRY1`` 0. A decode that
completes ``WRITE_ERR`` keeps its CRC flags, ``SEG``, ``RETRY0``,
``RETRY1``, ``CYCLES``, ``CORR`` and ``MARGIN``. Records with
status ``INVALID``, ``FETCH_ERR``, ``READ_ERR``, ``ABORTED`` or ``COMB_ERR``
carry ``CRC0``, ``CRC1``, ``SEG``, ``RETRY0``, ``RETRY1``, ``CORR`` and
``MARGIN`` 0.

.. list-table:: Status codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - ``OK``
     - Done. For a polar decode, every CRC passed. A short-code decode has no
       CRC and completes ``OK`` at its decision. For a search, every entry
       was searched, with or without hits.
   * - 1
     - ``CRC_FAIL``
     - Decode done, and a CRC failed. The payload of the best-metric path was written.
   * - 2
     - ``INVALID``
     - The descriptor failed validation. No data was touched.
   * - 3
     - ``FETCH_ERR``
     - The descriptor read returned an error. The ring halts.
   * - 4
     - ``READ_ERR``
     - An input read returned an error. No output was written, except the
       hit records of a search written before the failing entry.
   * - 5
     - ``WRITE_ERR``
     - An output write returned an error.
   * - 6
     - ``ABORTED``
     - The job was aborted. Its output buffer holds none or all of its
       output (see Abort).
   * - 7
     - ``COMB_ERR``
     - The combining context was invalid or did not match N, E or segmentation.

Every accepted descriptor gets exactly one completion record.

Registers
---------

Registers are 32 bits wide. Unlisted addresses inside 0x0000 to 0x0FFF and
every address above answer ``SLVERR``, and writes to them have no effect.
Reserved bits read as 0. Read-only registers ignore writes and answer
``OKAY``, and write-only registers read as 0 with ``OKAY``. The high halves
of the base registers keep the address bits below ``ADDR_WIDTH`` (bits 7:0
in the shipped builds), and their other bits read as 0.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ``ID``
     - RO
     - 0x4F474353
     - Block identifier
   * - 0x0004
     - ``BUILD``
     - RO
     - build
     - Bit 0 ``ENABLE_ENC``, bit 1 ``ENABLE_COMB``, bits 7:4 ``MAX_L``, bits 31:16 register map version (4)
   * - 0x0010
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - Interrupt sources below. Writing 1 clears a bit. A set in the same cycle wins over the clear.
   * - 0x0014
     - ``IRQ_MASK``
     - RW
     - 0
     - A 1 enables the source onto ``irq``
   * - 0x0018
     - ``FATAL``
     - RO
     - 0
     - Bit 0: a completion-record write failed. Only reset clears it.
   * - 0x0020
     - ``CQ_BASE_LO``
     - RW
     - 0
     - Completion ring base, bits 31:4 (bits 3:0 read as 0)
   * - 0x0024
     - ``CQ_BASE_HI``
     - RW
     - 0
     - Completion ring base, bits 63:32
   * - 0x0028
     - ``CQ_LOG2SIZE``
     - RW
     - 0
     - Bits 3:0, completion ring size 2^n records, n from 1 to 10
   * - 0x002C
     - ``CQ_PROD``
     - RO
     - 0
     - Index of the next record the block writes
   * - 0x0030
     - ``CQ_CONS``
     - RW
     - 0
     - Index of the next record software reads (bits 9:0)
   * - 0x0040
     - ``ABORT_REQ``
     - WO
     - 
     - Bits 7:0 index, bits 9:8 ring. Requests abort of that job.
   * - 0x0044
     - ``ABORT_STATUS``
     - RO
     - 0
     - Bits 1:0: 0 idle, 1 in progress, 2 found (the job completes as ``ABORTED``), 3 not found
   * - 0x0050
     - ``COMB_BASE_LO``
     - RW
     - 0
     - Combining store base, bits 31:11 (bits 10:0 read as 0)
   * - 0x0054
     - ``COMB_BASE_HI``
     - RW
     - 0
     - Combining store base, bits 63:32
   * - 0x0058
     - ``COMB_TIMEOUT``
     - RW
     - 0
     - Bits 15:0, context lifetime in slot ticks
   * - 0x005C
     - ``SLOT_TICK``
     - WO
     - 
     - Any write advances the slot tick by one
   * - 0x0060
     - ``LAST_DEC_CYCLES``
     - RO
     - 0
     - Decode cycles of the latest codeword verdict (one codeword of a
       segmented job). For a codeword decoded twice it is set once, at the
       second verdict, to the cycles of both passes. Short-code decodes
       leave it unchanged.
   * - 0x0400 + 8 c
     - ``COMB_CTX_STATE``
     - RO
     - 0
     - Context c (0 to 31): bit 0 valid, bit 1 busy, bit 2 segmented, bits 6:4 ``SCALE``, bits 11:8 log2 N, bits 15:12 transmissions combined (saturates at 15), bits 29:16 E
   * - 0x0404 + 8 c
     - ``COMB_CTX_TICK``
     - RO
     - 0
     - Context c: bits 15:0, the slot tick of its last update
   * - 0x0100 + 0x20 r
     - ``RING_BASE_LO``
     - RW
     - 0
     - Ring r base, bits 31:6 (bits 5:0 read as 0)
   * - 0x0104 + 0x20 r
     - ``RING_BASE_HI``
     - RW
     - 0
     - Ring r base, bits 63:32
   * - 0x0108 + 0x20 r
     - ``RING_LOG2SIZE``
     - RW
     - 0
     - Bits 3:0, ring size 2^n descriptors, n from 1 to 8
   * - 0x010C + 0x20 r
     - ``RING_PROD``
     - RW
     - 0
     - Bits 7:0, producer index (doorbell)
   * - 0x0110 + 0x20 r
     - ``RING_CONS``
     - RO
     - 0
     - Bits 7:0, index of the oldest job whose completion is not yet written
   * - 0x0114 + 0x20 r
     - ``RING_CTRL``
     - RW
     - 0
     - Bit 0 enable. Writing 1 also clears the ring's halt.
   * - 0x0118 + 0x20 r
     - ``RING_STATUS``
     - RO
     - 0
     - Bit 0 halted after a fetch error, bit 1 fatal halt
   * - 0x0200 + 4 s
     - ``CNT_STATUS``
     - RW
     - 0
     - Completions with status s (s from 0 to 7). Saturates at 2^32 - 1. A write clears it.
   * - 0x0220
     - ``CNT_FETCH_ERR``
     - RW
     - 0
     - Descriptor reads answered with an error
   * - 0x0224
     - ``CNT_RD_ERR``
     - RW
     - 0
     - Read bursts answered with an error, all clients
   * - 0x0228
     - ``CNT_WR_ERR``
     - RW
     - 0
     - Write bursts answered with an error, all clients
   * - 0x022C
     - ``CNT_RETRY``
     - RW
     - 0
     - Codewords decoded a second time at L = ``MAX_L`` (``ADAPT``),
       counted when the second pass starts. Saturates at 2^32 - 1. A write
       clears it.
   * - 0x0230
     - ``CNT_SRCH_ENT``
     - RW
     - 0
     - Search entries decoded to a verdict (hit, miss or early stop),
       counted at the verdict. Saturates at 2^32 - 1. A write clears it.
       With ``ENABLE_ENC`` = 0 this register and the two below read as 0
       and ignore writes.
   * - 0x0234
     - ``CNT_SRCH_EARLY``
     - RW
     - 0
     - Search entries whose decode stopped early. Saturates, a write clears it.
   * - 0x0238
     - ``CNT_SRCH_HIT``
     - RW
     - 0
     - Search entries with a hit, counted at the verdict, whether or not the
       record write succeeds. Saturates, a write clears it.
   * - 0x023C
     - ``CNT_SHORT``
     - RW
     - 0
     - Short-code decodes that reached their decision, counted at the
       decision, whether or not the payload write succeeds. Saturates at
       2^32 - 1. A write clears it. Present in every build.

.. list-table:: Interrupt sources
   :header-rows: 1

   * - Bit
     - Source
   * - 0
     - A completion record was written and ``CQ_PROD`` advanced
   * - 1 to 4
     - Ring 0 to 3 halted after a descriptor fetch error
   * - 5
     - Fatal error
   * - 6
     - An abort request finished (``ABORT_STATUS`` is 2 or 3)

When a counter increments in the cycle that software clears it, the clear is
applied first and the counter reads 1.

Job flow
--------

Rings and doorbells
~~~~~~~~~~~~~~~~~~~

Software programs a ring's base and size while the ring is disabled and empty
(``RING_PROD`` = ``RING_CONS``), writes descriptors, then writes
``RING_PROD``. A ring holds at most size - 1 jobs. Indices wrap at the ring
size. The block fetches descriptors from ``RING_CONS`` onward up to the last
written ``RING_PROD``, several per burst. Software must make the descriptors
visible in memory before it writes ``RING_PROD``. A doorbell that arrives
while a fetch is in flight is honoured by the next fetch.

``RING_CONS`` advances past a job when its completion record has been
written, so a ring slot is never reused while its job is in the block. Jobs of
one ring complete in index order. Jobs of different rings complete in any
order.

Disabling a ring stops further fetches from it. Jobs already fetched run to
completion.

Priority and dispatch
~~~~~~~~~~~~~~~~~~~~~

Ring 0 has the highest priority. The block holds up to 16 fetched jobs. Two
places are reserved for each ring and eight are shared. A ring holds at most
four fetched jobs that are waiting for their engine. Fetch takes the
highest-priority enabled ring that has unfetched descriptors, a free place it
may use, and fewer than four waiting jobs. Each engine (decoder, encoder)
takes the oldest waiting job of its type from the highest-priority ring that
has one, so a job of one type never waits behind a job of the other type.
Polar and short-code decodes are one type and go to the decoder side in
order. A short-code decode runs beside the polar decoder core, so it can
finish before a polar decode that was taken before it. A job that has
finished but waits to complete in index order keeps its place.

Completion
~~~~~~~~~~

A completion record is written only after every write of its job has been
answered. ``CQ_PROD`` advances, and interrupt bit 0 is set, after the record's
own write response. The block has at most one record write outstanding: the
write of the next record starts only after the response to the previous one. The completion ring is full when ``(CQ_PROD + 1) mod
size`` equals ``CQ_CONS``. While it is full, completions wait and none is
dropped. You program ``CQ_BASE`` and ``CQ_LOG2SIZE`` while no job is in the
block. Software frees records by writing ``CQ_CONS``, and the block sees the
new value from the next cycle.

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Result
   * - Descriptor read answered with an error
     - Every descriptor of that read (one fetch of up to four consecutive
       descriptors) completes ``FETCH_ERR`` with tag 0, except one whose
       abort was already reported found, which completes ``ABORTED``, also
       with tag 0. The
       ring halts (``RING_STATUS`` bit 0, interrupt bit 1 + r) until software
       writes 1 to its enable. Fetch then resumes after the failed descriptors.
   * - Invalid descriptor
     - Completes ``INVALID`` without touching data.
   * - Input read answered with an error
     - The job stops, writes no output and completes ``READ_ERR``. A search
       job keeps the hit records of the entries before the failing one (see
       Downlink blind search).
   * - Output write answered with an error
     - Completes ``WRITE_ERR``.
   * - Completion-record write answered with an error
     - ``FATAL`` bit 0 and interrupt bit 5 are set, every ring halts
       (``RING_STATUS`` bit 1) and no further record is written, because the
       next record's write starts only after this response. ``CQ_PROD``
       stays at the failed record. No descriptor read is requested after
       the response. A read requested before it may still start on the
       master port afterwards, because a requested read is never
       withdrawn, and at most four descriptor reads are open (requested
       and not fully returned) at any time, so at most four start after
       the response. Jobs already in the block, including those that such
       reads bring, may still run and write their output, but none
       completes. Only reset recovers.

Adaptive list size
~~~~~~~~~~~~~~~~~~

A decode with ``ADAPT`` set decodes each codeword first at the L of its
descriptor. When that pass gives a CRC failure and L is below ``MAX_L``, the
codeword is decoded again from the same channel LLRs at L = ``MAX_L``, with
no new input read and no new rate recovery. The result of the first pass is
discarded, and the second pass gives the codeword's CRC flag and payload as
if the job had asked for L = ``MAX_L``. A codeword whose first pass passes,
or whose L is already ``MAX_L``, is decoded once, exactly as without
``ADAPT``. Each codeword of a segmented job is retried on its own, so either,
both or neither may be decoded twice. In the small build the second pass
runs at L = 4.

.. list-table:: Fields of a decode with ``ADAPT``
   :header-rows: 1

   * - Field
     - Effect
   * - ``LOG2L``
     - L of the first pass. With L = ``MAX_L`` there is one pass.
   * - ``COMB_OP``, ``COMB_CTX``
     - The combined LLRs are decoded in both passes. The context is read and
       written once per codeword, stays busy until the final verdict, and is
       freed on a final CRC pass and kept on a final CRC failure.
   * - ``IBIL``, ``LEAF``, ``SCALE``, ``A``, ``E``
     - As without ``ADAPT``. Validation is unchanged, and ``ADAPT`` makes no
       descriptor invalid.
   * - ``OPCODE`` other than decode
     - ``ADAPT`` is ignored.

``RETRY0`` and ``RETRY1`` of the record mark the codewords that were decoded
twice. ``CYCLES`` adds the cycles of both passes of such a codeword, each
counted from its start to its verdict as for a one-pass decode, so the
cycles between the first verdict and the second start are not counted.
``CNT_RETRY`` counts every second pass that starts. The channel-buffer slot
of the codeword stays claimed through the second pass, so the other slot's
input read and rate recovery go on meanwhile. An abort in either pass, or
between them, completes the job ``ABORTED`` with the output rule of Abort
below, and an abort of a segmented job's second codeword behaves the same
whether or not its first codeword was decoded twice.

Short-code decoding
~~~~~~~~~~~~~~~~~~~

A decode with A from 1 to 11 is too short for polar coding and is decoded
with the codes of TS 38.212 section 5.3.3: repetition for A = 1, the (3, 2)
simplex code for A = 2 and the (32, A) block code for A = 3 to 11. Rate
matching is the cyclic repetition of section 5.4.3, so received LLR k (k from
0 to E - 1) carries coded position k mod P, where P is the length of the
coded sequence: Qm for A = 1, 3 Qm for A = 2 and 32 for the block code.
There is no CRC, segmentation, channel interleaver or soft combining. The job
reads its E LLRs from ``IN_ADDR`` once, in order, and writes ceil(A / 8)
payload bytes at ``OUT_ADDR``.

The block first sums the LLRs of each coded position p, exactly, and then
shifts and saturates each sum once::

    sum_p    = sum of llr_k over every k < E with k mod P = p
    lambda_p = sat(sum_p >> SCALE, 31)

Here ``>>`` is an arithmetic shift, which rounds toward minus infinity, and
``sat(x, 31)`` clips x to -31 to +31. A position that E does not reach (p >=
E) has lambda_p = 0.

For A of 1 or 2 the coded sequence holds placeholders (section 5.3.3.1 and
5.3.3.2). An x position carries no information and its LLR is ignored. A y
position repeats the bit before it, and you must deliver its LLR descrambled
so that it is an LLR of that bit. The patterns are:

.. list-table:: Coded sequences with placeholders
   :header-rows: 1

   * - A
     - ``QM``
     - P
     - Coded positions 0 to P - 1
   * - 1
     - 1
     - 1
     - c0
   * - 1
     - 2
     - 2
     - c0 y
   * - 1
     - 4
     - 4
     - c0 y x x
   * - 1
     - 6
     - 6
     - c0 y x x x x
   * - 1
     - 8
     - 8
     - c0 y x x x x x x
   * - 2
     - 1
     - 3
     - c0 c1 c2
   * - 2
     - 2
     - 6
     - c0 c1 c2 c0 c1 c2
   * - 2
     - 4
     - 12
     - c0 c1 x x c2 c0 x x c1 c2 x x
   * - 2
     - 6
     - 18
     - c0 c1 x x x x c2 c0 x x x x c1 c2 x x x x
   * - 2
     - 8
     - 24
     - c0 c1 x x x x x x c2 c0 x x x x x x c1 c2 x x x x x x

For A = 1, c0 = a0 and each y carries c0. For A = 2, c0 = a0, c1 = a1 and c2
= a0 XOR a1. S_j is the sum of lambda_p over the positions that carry c_j (y
positions included). For the block code, c_i = (a_0 M(i, 0) + ... +
a_(A-1) M(i, A - 1)) mod 2 for i from 0 to 31, with the basis sequences M of
TS 38.212 Table 5.3.3.3-1. py3gpp has no short block codes, so the
reference model's copy of that table is checked entry by entry against a
transcription of the standard's table.

The payload value is v = a_0 + 2 a_1 + ... + 2^(A-1) a_(A-1), the payload
bytes read as a little-endian integer. The correlation of payload v is:

.. list-table:: Correlation of a payload
   :header-rows: 1

   * - A
     - corr(v)
   * - 1
     - (1 - 2 a_0) S_0
   * - 2
     - (1 - 2 c0) S_0 + (1 - 2 c1) S_1 + (1 - 2 c2) S_2
   * - 3 to 11
     - sum over i from 0 to 31 of (1 - 2 c_i) lambda_i

The decoded payload is the one with the largest correlation, and the lowest
v among payloads whose correlations are equal. ``CORR`` is its correlation
and ``MARGIN`` is ``CORR`` minus the largest correlation of any other
payload. Both are 0 or more, because every code holds the complement of each
codeword or, for A = 2, four codewords whose correlations add up to 0.
``CORR`` is at most 992 and ``MARGIN`` at most 1984. A ``MARGIN`` of 0
means that a tie was broken. The block applies no DTX threshold. You compare
``CORR`` or ``MARGIN`` with your own.

A short-code decode takes no channel-buffer slot. Its input read follows
the input reads of the decodes taken before it, and it is decided and
written beside the polar decoder core, so it can finish before a polar
decode taken earlier. Completions stay in index order within each ring.
``CYCLES`` counts from the cycle after the job's last LLR arrives to its
decision. It depends only on A and is at most 300. The job completes ``OK``
with ``CRC0``, ``CRC1``, ``SEG``, ``RETRY0`` and ``RETRY1`` 0, ``CORR`` and
``MARGIN`` in word 3, and counts in ``CNT_SHORT`` at its decision.
``LAST_DEC_CYCLES`` is left unchanged. An input read error completes the job
``READ_ERR`` with no output, and a payload write error ``WRITE_ERR``.

Downlink blind search
~~~~~~~~~~~~~~~~~~~~~

A search job (opcode 4) decodes a list of PDCCH candidates of one CORESET
against one to four RNTIs and reports every DCI that it finds. Each candidate
(an entry) is decoded as a DCI codeword of TS 38.212 section 7.3: K = A + 24
with the CRC24C of section 7.3.2 (24 leading ones, the last 16 CRC bits
scrambled by the RNTI), the input interleaver, n_max = 9 and no
parity-check bits, E = 108 AL for aggregation level AL, and no channel
interleaver. The decoder checks the distributed CRC while it decodes and
stops an entry early when no path can still pass it (see the decoder
specification, section "Downlink search").

.. list-table:: Search descriptor
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 3:0
     - ``OPCODE``
     - 4
   * - 0
     - 5:4
     - ``LOG2L``
     - List size L = 2^LOG2L for every entry
   * - 0
     - 7
     - ``LEAF``
     - Decode every entry leaf by leaf, without simplified nodes
   * - 0
     - 10:8
     - ``SCALE``
     - As for a decode
   * - 0
     - 14
     - ``FULL``
     - Decode every entry to its last leaf, without early termination
   * - 0
     - 27:24
     - ``NENT``
     - Number of entries, 1 to 14
   * - 0
     - 30:28
     - ``NRNTI``
     - Number of RNTIs, 1 to 4
   * - 1
     - 31:0
     - ``TAG``
     - Copied into the completion record
   * - 2
     - 10:0
     - ``A0``
     - DCI size 0 in bits
   * - 2
     - 26:16
     - ``A1``
     - DCI size 1 in bits
   * - 3
     - 15:0, 31:16
     - ``RNTI0``, ``RNTI1``
     - RNTIs 0 and 1
   * - 4, 5
     - 63:0
     - ``IN_ADDR``
     - CORESET LLRs: 108 signed 8-bit LLRs per CCE, CCE 0 first, each CCE's
       LLRs in transmission order
   * - 6, 7
     - 63:0
     - ``OUT_ADDR``
     - Hit records
   * - 8 to 14
     - 15:0, 31:16
     - entries
     - Entry 2(w - 8) in bits 15:0 of word w and entry 2(w - 8) + 1 in bits
       31:16, laid out as in the next table. Entries at and above ``NENT``
       are ignored.
   * - 15
     - 15:0, 31:16
     - ``RNTI2``, ``RNTI3``
     - RNTIs 2 and 3

``IBIL``, ``ADAPT``, ``COMB_OP``, ``COMB_CTX`` and the other bits are
ignored. RNTIs at and above ``NRNTI`` are ignored.

.. list-table:: Search entry (16 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 6:0
     - ``CCE``
     - First CCE of the candidate, 0 to 127
   * - 10:8
     - ``ALC``
     - Aggregation level AL = 2^ALC (1, 2, 4, 8 or 16)
   * - 12
     - ``SEL``
     - DCI size: 0 for ``A0``, 1 for ``A1``

Entry n reads its E = 108 AL LLRs from ``IN_ADDR + 108 CCE``. Entries may
overlap or repeat; each is searched on its own.

A search descriptor completes ``INVALID``, touching no data, when any of these
holds:

* ``NENT`` is 0 or above 14;
* ``NRNTI`` is 0 or above 4;
* L > ``MAX_L``;
* an entry below ``NENT`` has ``ALC`` above 4, has ``CCE`` + AL above 128, or
  selects a size A outside 12 to 140, or one with A + 24 > 108 AL (at AL = 1,
  A above 84).

A size that no entry below ``NENT`` selects is not checked.

A build with ``ENABLE_ENC`` = 0 has no downlink search. There a descriptor
with opcode 4 completes ``INVALID`` whatever its other fields hold, touches
no data and counts only in ``CNT_STATUS`` of ``INVALID``, as an encode does
in such a build.

Each entry is decoded with every RNTI of the job. An entry has a hit when its
decode finds a path whose CRC passes with one of the RNTIs (the rules are in
the decoder specification). A hit writes one 32-byte record at ``OUT_ADDR +
32 h``, where h counts the job's hits before it, so records follow entry
order. An entry without a hit writes nothing.

.. list-table:: Hit record (32 bytes)
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 3:0
     - ``ENTRY``
     - Entry index, 0 to 13
   * - 0
     - 9:8
     - ``RNTI``
     - Index of the RNTI whose check passed (the lowest one if several did)
   * - 0
     - 23:16
     - ``A``
     - DCI size of the entry
   * - 1
     - 11:0
     - ``METRIC``
     - Path metric of the decoded path
   * - 2 to 7
     - 
     - payload
     - a_0 to a_(A-1) from byte 8 on, bit i in bit i mod 8 of byte 8 + i / 8

Every other bit of the record, including the bytes after the payload, is
written as 0.

The completion record of a search carries ``CRC0``, ``CRC1``, ``SEG``,
``RETRY0`` and ``RETRY1`` 0. ``HITS`` (word 3) is the number of hit records
written, ``EARLY`` the number of entries whose decode stopped early, and
``CYCLES`` the sum over the entries decoded of the cycles from the start of
the entry's decode to its verdict (a hit, a miss at the last leaf or an early
stop).

.. list-table:: Search completion
   :header-rows: 1

   * - Event
     - Status and output
   * - Every entry searched
     - ``OK``, with or without hits. Records of every hit.
   * - The LLR read of entry i answered with an error
     - ``READ_ERR``. Entries 0 to i - 1 are decoded and write their records.
       No entry from i on is decoded and none writes a record. ``HITS``,
       ``EARLY`` and ``CYCLES`` count entries 0 to i - 1.
   * - A hit record write answered with an error
     - ``WRITE_ERR``. The search goes on to its last entry and writes every
       hit's record. ``HITS`` counts every record, the failed one included,
       and the bytes of a failed record are undefined.
   * - Abort
     - ``ABORTED`` (see Abort). The output holds only whole records, those
       of the first ``HITS`` hits. ``EARLY`` and ``CYCLES`` count the entries
       that reached a verdict before the search stopped.

A read error after a write error completes ``READ_ERR``. ``CNT_SRCH_ENT``,
``CNT_SRCH_EARLY`` and ``CNT_SRCH_HIT`` count entries, early stops and hits
at each verdict. ``LAST_DEC_CYCLES`` is set at each entry's verdict to that
entry's cycles. For opcode 4, unlike the other opcodes, ``READ_ERR`` and
``ABORTED`` can come with records already written.

Abort
~~~~~

A write to ``ABORT_REQ`` names one job by ring and index. A job that is still
in the ring or waiting in the block completes ``ABORTED`` without running. A
running job stops at its next step, waits for its outstanding bursts, releases
its combining context and completes ``ABORTED``. A job whose completion record
is already being written completes normally, and the abort reports "not
found". The abort also reports "not found" for a job that has finished and
waits for its record, behind an earlier job of its ring or another record,
and for an index that no posted job has. A job has finished once its
completion reaches the job queues. For a decode or an encode that writes its
output, this is at most 19 cycles after the response to that write. The
block works on one abort request at a time. A further write to
``ABORT_REQ`` takes effect, and gets its write response, once the previous
request has finished (``ABORT_STATUS`` is 2 or 3).

A job whose record says ``ABORTED`` leaves its output buffer either as it was
or holding its whole output, byte for byte what the same job writes when it
is not aborted. It never leaves part of an output, because a decode's payload
and an encode's codeword are each written by one write that runs to its end
once it has started. What the buffer holds depends on where the job was when
the abort took effect:

.. list-table:: Output buffer after an abort reported found
   :header-rows: 1

   * - Job at the abort
     - Output buffer
   * - In its ring or waiting in the block, not yet dispatched
     - Unchanged
   * - Running, before its output write has started (code construction,
       input read, rate recovery, a combining check or spill, decoding,
       either pass of an adaptive decode and the restart between them,
       traceback, encoding before rate matching, the sums and decision of a
       short-code decode)
     - Unchanged
   * - Output write started (an encode once rate matching begins, a decode
       once traceback has assembled its payload)
     - The whole output
   * - A search job, at any point
     - The hit records of the first ``HITS`` hits, each whole, and nothing
       else. A record whose write has started is written to its end and
       counted. A hit that has not started its record write when the abort
       takes effect writes none.

The first burst of a started write can reach the master port after the abort
is reported found.

Bytes outside the job's output buffer are never written by an aborted job,
except the stored sums of its combining context (see Soft combining). The
record of an aborted job carries ``CRC0``, ``CRC1``, ``SEG``, ``RETRY0`` and
``RETRY1`` 0 in every case.

Soft combining
~~~~~~~~~~~~~~

Context c keeps the stored 8-bit sums of a transmission in memory at
``COMB_BASE + 2048 c``, and those of the second codeword of a segmented job
at offset 1024. The order of the sums within this space is internal to the
block. Only polar decodes combine. A short-code decode with
``COMB_OP`` nonzero completes ``INVALID`` and leaves every context as it was.
A decode with ``COMB_OP`` = 1 overwrites the context. One with ``COMB_OP`` = 2
adds the stored sums to the new ones (saturating to 8 bits), decodes the
result and stores it back. With ``ADAPT``, the context stays busy through the
second pass, and the job's final CRC result decides whether it is freed or
kept. An accumulate whose N, E, segmentation or
``SCALE`` disagree with the context, or that names an invalid context,
completes ``COMB_ERR`` before any data moves and leaves the context as it
was. A job that names a busy context waits for it without holding a
channel-buffer slot. A CRC pass frees the context. A CRC fail keeps it. An
abort or error after the job has read or written the context's sums frees it
once its writes are answered. A write to ``SLOT_TICK`` frees every context
that is not busy and whose last update is more than ``COMB_TIMEOUT`` ticks
old.

The block counts slot ticks in 16 bits, starting from 0 at reset. A
context's last update is the tick at which its latest job ended with the
context kept (a CRC fail). A "first" job sets the context's transmission
count to 1 and each accumulate adds one. The context records the
descriptor's E and the N of one codeword. The check compares N, E,
segmentation and ``SCALE`` only, so an accumulate with another A, L or
``IBIL`` on the same code combines. A job that completes ``COMB_ERR`` leaves
every field of the context, its count and its tick as they were. After a write to
``SLOT_TICK`` has advanced the count to t, every valid context that is not
busy and whose last update u has (t - u) mod 2^16 greater than
``COMB_TIMEOUT`` is freed within 40 cycles of the write response. A job
dispatched in those 40 cycles may find its context either valid or freed.

A decode that names a busy context waits in the block. The dispatcher skips
it and may give the decoder later decodes of other rings. Decodes behind it
on its own ring wait with it, so each ring's decodes start in index order.
The waiting job holds no channel-buffer slot, so it never stops the second
codeword of a segmented job. A context becomes busy in the cycle after its
job is dispatched, so two jobs on one context never run together.

A combining job touches its context once the context check of its first
codeword has passed, which happens after code construction and before any
LLR is read. From then on the stored sums of each codeword are read (for an
accumulate) and written back before that codeword decodes, so the spill of a
job is always answered before its verdict. An abort or an error before the
check leaves the context as it was. An abort or an error after it frees the
context. An abort that arrives while a codeword's spill write is in flight
lets that write finish before the job completes ``ABORTED``. A spill write
answered with an error does not stop the job. The job decodes, writes its
payload and completes ``WRITE_ERR`` with its CRC flags, and its context is
freed. A stored-sum read answered with an error completes the job
``READ_ERR`` with no output and frees its context.

``COMB_CTX_STATE`` shows the job's N, E, segmented flag, ``SCALE`` and
transmission count from the moment its check passes, while the context is
still busy. A context that is not valid reads 0 in every field except busy,
and its ``COMB_CTX_TICK`` reads 0. The busy bit clears when the job's
completion is handed to the job queues, after its verdict and after its spill
and payload writes are answered, and before its completion record is
written. ``COMB_CTX_STATE`` and ``COMB_CTX_TICK`` return the context as it
stands one cycle after the read address is accepted.

In a build without the store (``ENABLE_COMB`` = 0), the ``COMB_*`` registers
read 0, writes to them have no effect, and every descriptor with
``COMB_OP`` not 0 completes ``INVALID``.
