Top-level test plan
===================

The top-level testbench (``dv/tb/tb_top.sv``) drives ``ogc_top`` through its
register port and serves its master port from the AXI4 memory model
(``dv/bfm/ogc_axi_mem.sv``). Every test starts from the simulator's random
two-state start of ``ogc_top``, with the bound checkers on. It prints a line
beginning with ``PASS`` only when every check of the testbench and of
``ogc_top_chk`` passed. The testbench cannot count the failures of the other
bound checkers, so these print ``ERROR`` lines and make the simulator exit
non-zero, and the test runner counts the test as failed. You run one test with
``make test-top-<name>``. The log is ``build/results/test-top-<name>.log``.

How a job is checked
--------------------

Jobs come from job files. The reference model (``dv/model/gen_jobs.py``)
writes most of them into ``build/tb/jobs``. A few are written by hand in
``dv/tests/cases`` where the specification alone gives the result:

* ``invalid_descriptors.jobs``: descriptors that fail validation, on both
  builds, and features that the small build leaves out.
* ``zero_codewords.jobs`` and ``segmented_codewords.jobs``: positive LLRs of
  the all-zero codeword, which decode to a zero payload whose CRC passes, and
  zero broadcast payloads, which encode to a zero codeword.
* ``review_cases.jobs`` and ``zero_latency.jobs``: the design-review and
  latency cases below.

The case lists ``top_load.txt`` and ``top_latency.txt`` in the same folder ask
the model for the sustained-load and latency jobs.

The testbench places each job's input at a random byte address in its own
16-byte words, fills words 4 to 7 of the descriptor (with random junk above
``ADDR_WIDTH`` in half of the runs and addresses above 4 GiB in half of the
runs), writes random words 8 to 15, and posts jobs on their rings with random
batch sizes and doorbell timing. It collects records by polling ``CQ_PROD`` or
on ``irq``, and frees them through ``CQ_CONS``, sometimes late so that the
completion ring fills. For every record it checks:

.. list-table::
   :header-rows: 1

   * - Item
     - Rule
   * - Order
     - Jobs of one ring complete in index order
   * - Tag, ring, index
     - As posted, tag 0 for ``FETCH_ERR``
   * - Status and CRC flags
     - As the job file, or as the injected error
   * - ``CYCLES``
     - Nonzero for a finished decode, at most ``expect_cycles_max``, zero for encodes and jobs that never decoded
   * - Reserved bits
     - Word 1 outside its fields and word 3 are zero
   * - Output buffer
     - Byte for byte as the job file, and every byte around it unchanged
   * - Memory record
     - Present in memory when ``CQ_PROD`` passes it

A monitor on the master port checks every burst against the buffers that the
testbench handed out: the right AXI ID for the client, reads only from inputs
and rings, writes only to outputs and the completion ring, nothing at all for
an invalid job, and nothing to a buffer of a job that was reset away.

Checkers
--------

``dv/checkers/ogc_top_chk.sv`` is bound to ``ogc_top`` and watches only its
ports. It checks that no valid or ready output is high while ``rst_n`` is low,
that ``m_axi_rready`` and ``m_axi_bready`` are high outside reset, that at most
eight read bursts are outstanding, that every posted job gets exactly one
completion record (it follows the doorbells on the register port and the
record writes on the master port), and that ``irq`` agrees with
``IRQ_STATUS`` and the mask written through the register port.
``ogc_axi_chk`` is bound to the same master port for the AXI4 rules.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
     - Cover points
   * - ``test-top-regs``, ``test-top-regs-small``
     - Reset values of every register, writable bits, byte strobes, read-only
       registers ignoring writes, ``SLVERR`` and zero data on unmapped
       addresses (including aliases above 0x0FFF), a read beside a write,
       abort of an unposted index, W1C and mask of ``IRQ_STATUS``, status and
       error counters and their clearing, a descriptor fetch error halting a
       ring until it is re-enabled, and a sweep of a W1C of bit 0 across the
       cycle of a completion (set wins)
     - every register, each W1C bit, halt and resume
   * - ``test-top-zero``, ``test-top-zero-small``
     - Hand-written invalid and all-zero jobs on all four rings, with memory
       latency, random stalls and reordering
     - every validation rule, segmentation, puncturing, shortening, repetition
       at E = 8,192
   * - ``test-top-reset``, ``test-top-reset-small``
     - Reset alone from the random start, then twice a reset with bursts open
       (the memory model is reset with the block) and a clean run of new jobs.
       After each reset a register read and a doorbell arrive in the first
       cycle, and the jobs behind that doorbell must complete.
     - reset with reads open, with writes open
   * - ``test-top-dec-mix``
     - Model decode jobs, directed and random, on the default build, with
       latency, stalls and reordering
     - every L, N from 32 to 1,024, CRC pass and fail
   * - ``test-top-enc-mix``
     - Model DCI, broadcast and invalid jobs spread over the rings
     - DCI with RNTI, broadcast, every validation rule
   * - ``test-top-mix-small``
     - Model jobs on the small build, where L = 8, encodes and combining
       complete ``INVALID``
     - build options
   * - ``test-top-errors``, ``test-top-errors-small``
     - Read errors (``READ_ERR``, nothing written), write errors
       (``WRITE_ERR``), descriptor fetch errors (``FETCH_ERR``, ring halt,
       interrupt bit 1 + r, resume after re-enable), with SLVERR and DECERR
     - each error on decodes and encodes
   * - ``test-top-abort``
     - Aborts of posted jobs at random times and of unposted indices. A job
       reported found completes ``ABORTED``, one not found completes normally,
       and an unposted index is not found. Rings are also disabled and
       enabled at random, and a descriptor posted while its ring is disabled
       must not be fetched until the ring is enabled again.
     - found, not found, ring disabled with jobs in flight
   * - ``test-top-fatal``
     - A completion-record write error: ``FATAL``, interrupt bit 5,
       ``RING_STATUS`` bit 1 on every ring, ``CQ_PROD`` stays, no later record
       write. A reset then recovers and new jobs run clean.
     - fatal halt
   * - ``test-top-review``
     - Every ring 4 entries deep and kept full, reposting a slot as soon as
       ``RING_CONS`` frees it, with aborts by index in that state. K + n_PC > E
       next to the smallest valid E (A = 100, E = 110 and 111, A = 12, E = 20
       and 21), A = 1,012 at E = 1,060 (one codeword), and short jobs
       queued behind long decodes on one ring.
     - full ring, abort while full, mixed finishing order
   * - ``test-top-seg``
     - Two-codeword decodes (A = 1,013 with E = 1,036 and 1,060, A = 400 with
       E = 2,000) with zero payloads, expected as the specification gives
       them. Segmentation is not built, so this test is a listed known
       failure. When it is built, the cases must add a segmented job queued
       behind jobs that fill both channel-buffer slots, whose second codeword
       must still decode right after its first.
     - segmentation, second-codeword slot claim
   * - ``test-top-latency``
     - The N = 1,024, L = 8, K = 512 decode: ``CYCLES`` of the record and
       ``LAST_DEC_CYCLES`` against the target of 4,600
     - latency
   * - ``test-top-load``
     - 24 decodes (N = 1,024, K = 512, L = 8) and 48 DCI encodes (N = 512)
       posted at the start of a 160,000-cycle slot, with 200-cycle memory
       latency and random stalls, first on separate rings (encodes on ring 0,
       decodes on ring 1) and then 48 encodes ahead of 24 decodes on ring 0.
       Every job must complete, correct, within the slot. The log gives the
       cycle of the last completion.
     - both arrangements

Options
-------

The testbench takes these plusargs:

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Meaning
   * - ``+test=NAME``
     - ``regs``, ``jobs``, ``reset``, ``fatal``, ``review``, ``latency``, ``load``
   * - ``+jobs=FILE``
     - Job file
   * - ``+seed=N``
     - Seed of the testbench and the memory model
   * - ``+mem_latency=N``, ``+mem_stall=P``, ``+mem_reorder=1``
     - Memory model settings
   * - ``+err_read=P``, ``+err_write=P``, ``+err_fetch=P``
     - Percentage of jobs (or postings) that get an error
   * - ``+abort=P``, ``+toggle=P``
     - Chance of an abort, or of disabling or enabling a ring, at each step of the job loop
   * - ``+ring_mode=file|one|spread``
     - Rings from the job file, all on ring 0, or random
   * - ``+cq_log2=N``, ``+ring_log2=N``
     - Fixed ring sizes instead of random ones
   * - ``+watchdog=N``, ``+stall_limit=N``
     - Cycle limits of the whole test and between completions

Measured figures
----------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - ``CYCLES`` of the N = 1,024, L = 8, K = 512 decode
     - 4,600
     - 3,914
     - ``test-top-latency``
   * - Last completion after the slot start, encodes and decodes on separate rings
     - 160,000
     - 108,009
     - ``test-top-load``
   * - Last completion after the slot start, 48 encodes ahead of 24 decodes on one ring
     - 160,000
     - 141,333
     - ``test-top-load``

The load test simulates both slots (about 250,000 cycles) in about 11
seconds, so it runs in CI.

Coverage build
--------------

``make tb-verilate`` builds the same testbench with Verilator into
``build/tb/verilator/Vtb_top``. It takes the plusargs above. Start it with
``+verilator+rand+reset+2`` for a random start state, and with
``+verilator+error+limit+N`` so that the first failed assertion does not stop
the run.

Limits
------

The testbench cannot see the cycle in which a counter increments, so the rule
that a clear applied in the same cycle leaves the counter at 1 is not checked.
Counter saturation at 2^32 - 1 is not reached. ``COMB_TIMEOUT`` and
``SLOT_TICK`` are written but context expiry is not checked, because the job
file format has no slot ticks.

Job queue, counter and DMA tests
--------------------------------

These tests aim at the abort bits, the counters and the DMA, in both builds.
Their procedures are in ``dv/tb/tb_top_queue_tests.svh`` and their make
targets in ``dv/tb/top_queue.mk``. The model writes their jobs from the case
lists ``dv/tests/cases/queue_*.cases`` with ``dv/model/gen_queue_jobs.py``
into ``build/tb/queue_jobs``. Add ``+queue_trace`` to the simulator command to
log every descriptor read and every abort with its cycle.

A ring head is a decode with E = 8,192. It reads 512 input beats before it can
finish, so no later job of its ring can complete within 512 cycles of its
doorbell, and no later decode of its ring can finish before it. An abort of
such a decode must therefore be found, and the tests write these aborts back
to back without reading ``ABORT_STATUS`` in between. They check the premise at
the end of each burst by reading ``CQ_PROD`` and the completion ring. Every
other abort waits for its answer: a job reported found must complete
``ABORTED``, and one reported not found must complete normally.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
     - Cover points
   * - ``test-top-queue-boot``, ``test-top-queue-boot-small``
     - From the random start state, ring 0 (at its reset base of 0) is
       enabled and rung about 10 cycles after reset, with up to 12 aborts
       behind the doorbell. Ring 1 is then rung and aborted while disabled,
       and aborted again once enabled. The completion ring is set up last.
       Every job completes once, aborted ones ``ABORTED`` and the others
       with their model status. Then 7 jobs of a disabled ring are aborted
       (indices 0, 1, 30 to 33 and 47, each answered found), another ring is
       rung with 10 aborts behind its doorbell, and the block is reset while
       that ring fetches. New jobs on the same indices of both rings, rung
       about 16 cycles after reset, must run normally, apart from fresh
       aborts on the second ring.
     - fetch and abort during the clear after reset, abort bits left set
       across a reset
   * - ``test-top-queue-word``, ``test-top-queue-word-small``
     - Ten rounds of 32 jobs on ring 0 (256 entries) and on ring 1 (64
       entries, batches across the boundary of indices 31 and 32), each
       behind a ring head. For 420 cycles after the doorbells, aborts follow
       the descriptor reads on the master port, 0 to 8 cycles after each,
       and hit the next index to be fetched and its neighbour. After that
       every fetch is followed by an abort that waits for its answer, until
       all jobs are done. A job whose descriptor has not been read must be
       found. The test fails if no abort was written within 8 cycles of a
       fetch of the neighbouring index in the same 32-index word.
     - abort of index i beside the fetch of i + 1, both in one word, in
       rings of 64 and 256, reuse of indices after the ring wraps
   * - ``test-top-queue-counters``, ``test-top-queue-counters-small``
     - 48 decodes whose model result is ``CRC_FAIL`` on rings 0 and 1 beside
       jobs with read, write and descriptor-fetch errors on rings 2 and 3.
       Then 16 decodes on ring 0, a ring head and 15 behind it, aborted back
       to back (the head last) while jobs with read errors complete on the
       other rings. Last, 48 jobs at once with read errors on two rings,
       write errors on the other two and descriptor-fetch errors. After each
       phase every ``CNT_STATUS`` counter equals the records collected, and
       ``CNT_FETCH_ERR``, ``CNT_RD_ERR`` and ``CNT_WR_ERR`` equal the error
       bursts seen on the master port (read bursts with an error beat,
       counted per ID, and write responses with an error). The log gives the
       cycles in which a failed read burst ended beside a write response.
     - a descriptor-fetch error, which counts in two counters at once,
       completions beside error responses
   * - ``test-top-dma``, ``test-top-dma-small``
     - Three passes of 32 decodes and 32 encodes with inputs and outputs at
       every byte offset from 0 to 15 and lengths that end anywhere in a
       word, posted at once on four rings: without stalls in order (read
       beats back to back), without stalls reordered between IDs, and with
       30-cycle latency, 30% stalls and reordering. Outputs match the model,
       every byte around them and every input is unchanged. The test fails
       if no read beat came right behind one of its own burst, or if no
       beats of two IDs interleaved.
     - every input and output offset, E up to 8,192, back-to-back beats,
       interleaved read IDs
   * - ``test-regs-header``
     - Compiles ``sw/ogc_regs.h`` with the C compiler into a program that
       prints every value, every helper at every ring, counter and context
       index, and the sizes and offsets of the record structures, and
       compares each with ``rtl/ogc_defines.vh``. A name in one file with no
       counterpart in the other fails unless the script lists it with its
       reason. Header values with no define are checked against the register
       and record tables of the interface specification.
     - every register, field and code of the header

In the small build the encodes of ``test-top-dma-small`` complete
``INVALID``, so only decode buffers are moved there.

The specification does not say whether an abort finds a job that has
finished and waits to complete in index order. In ``test-top-queue-word`` the
block answers "not found" for such a job and completes it normally (an invalid
descriptor read 40 cycles before its abort, for example). The tests accept either
answer for a job whose descriptor has been read, and the word test counts
these answers in its log.
