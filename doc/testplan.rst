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
the model for the sustained-load and latency jobs. The case list
``build_mix.cases`` holds the job mix of the build combinations that do not
ship (see Build combinations below).

A case with ``leaf=1`` sets descriptor bit 7 (``LEAF``), so it decodes leaf by
leaf. A case without it decodes with simplified nodes (see the decoder
specification, section "Simplified nodes"). The random decode jobs draw
``LEAF`` for about one job in three, from a random stream of their own
(``seed_leaf_mix``), so the other fields of the random mixes do not depend
on it. ``landing_switches.txt`` holds segmented jobs and a first
transmission with ``LEAF`` beside those without it. Expected results come
from the model with the same descriptor in both cases.

Step files
~~~~~~~~~~

Combining needs jobs in a fixed order with register steps between them, so
its tests run step files (``+test=steps``). A step list in
``dv/tests/cases/*.steps`` names jobs with the fields of the case lists, each
on a ring of its own choosing, and these steps between them:

.. list-table::
   :header-rows: 1

   * - Step
     - Testbench action
   * - ``sync``
     - Wait until every posted job has completed, then check the combining
       area (below)
   * - ``tick n``
     - Write ``SLOT_TICK`` n times, then wait 48 cycles
   * - ``timeout v``
     - Write ``COMB_TIMEOUT``
   * - ``ctx c ...``
     - Read ``COMB_CTX_STATE`` and ``COMB_CTX_TICK`` of context c and compare
       them with the model under its masks
   * - ``wait_busy c``
     - Poll ``COMB_CTX_STATE`` until the busy bit of context c is set
   * - ``arm kind c``
     - Apply a fault to the next job, on the 2 KiB of context c (below)
   * - ``watch c [n]``
     - Poll context c through the adaptive job just posted, which must run
       alone and retry, write ``SLOT_TICK`` n times once its second pass has
       started, and read the context once after its record (see
       ``test-top-adapt-comb-busy``)

The model (``gen_jobs.py``) replays the steps on its combining store and
writes the expected record of every job and the expected context registers
into ``build/tb/jobs/<name>.jobs``, for each build. A job is posted as soon as
its step is reached. Jobs of one context share a ring, and a tick that falls
inside a job comes after a ``wait_busy`` on its context, so the model's order
is the block's order. While a job runs, only the busy bit (and the valid bit
of an accumulate's context) is compared, and for a context that is not valid
only the valid and busy bits are, because the specification fixes no other
field of a free context.

Before the first step the testbench fills the combining area, 64 bytes below
it and 4 KiB above it with a known pattern. At every ``sync`` each context
that no job has named so far, and the bytes below and above the area, must
still hold it. The monitor also counts the ID 2 bursts of each context, which
the armed faults use:

.. list-table::
   :header-rows: 1

   * - Fault
     - Action and expected result
   * - ``read_error``
     - Reads of the context answer ``SLVERR``. The job completes
       ``READ_ERR``, writes no output, and the context is freed.
   * - ``write_error``
     - Writes to the context answer ``DECERR``. The job completes
       ``WRITE_ERR`` with the model's CRC flags, and the context is freed.
   * - ``abort_prefetch``, ``abort_spill``
     - The abort request is written after the first read (or write) burst of
       the context. A job found completes ``ABORTED`` and frees the context.
       One not found completes as the model gives it.
   * - ``abort_queued``
     - The abort is written as soon as the job is posted behind a busy
       context. It must be found while the context is still busy, and the
       context keeps the state of the job before it.
   * - ``reset_spill``
     - Reset after the first write burst of the context, with a register
       read and write in the first cycle after it. Every context then reads
       0, and the model's store starts empty.

In every top-level test the checker ``ogc_comb_end_chk`` compares each
context end with the job table of ``ogc_jobq`` at the hand-over of the job's
completion. A job that an abort found never keeps its context
(``a_end_aborted_free``), and a ``CRC_FAIL`` that no abort found keeps it
(``a_end_fail_keep``). ``ogc_seq_chk`` asserts that an end goes out only
with the hand-over of its completion (``a_end_at_handover``).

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
   * - ``RETRY0``, ``RETRY1``
     - As the job file's ``expect_retry`` (0 when the line is absent) for
       ``OK``, ``CRC_FAIL`` and a decode's ``WRITE_ERR``, and 0 for every
       other status
   * - ``CYCLES``
     - Nonzero for a finished decode, at most ``expect_cycles_max``, zero for
       encodes and jobs that never decoded, and with ``expect_cycles_sum``
       equal to the sum of the named twins' ``CYCLES`` (below)
   * - Word 3 of a short-code decode
     - As the job file's ``expect_word3`` (``CORR`` and ``MARGIN``) after
       ``OK`` and ``WRITE_ERR``, and 0 after every other status
   * - Reserved bits
     - Word 1 outside its fields is zero, and so is word 3 of a polar
       decode or an encode
   * - Output buffer
     - Byte for byte as the job file, and every byte around it unchanged
   * - Output buffer of an ``ABORTED`` job
     - Either every byte as the testbench filled it or the job file's whole
       output (below), and every byte around it unchanged
   * - Memory record
     - Present in memory when ``CQ_PROD`` passes it

A decode with A from 1 to 11 is a short-code decode, which the testbench
tells from its descriptor. Its record must have ``CRC0``, ``CRC1``, ``SEG``,
``RETRY0`` and ``RETRY1`` 0 with every status. After ``OK`` or ``WRITE_ERR``
its ``CYCLES`` must be from 1 to 300 and equal to that of every other
decision at the same A in the run, because the specification makes it depend
on A alone. After ``READ_ERR`` it must be 0. Short-code records leave the
largest polar ``CYCLES`` and the value expected in ``LAST_DEC_CYCLES``
alone. Every counter check also reads ``CNT_SHORT``, which must equal the
short-code decisions that the records show (``OK`` and ``WRITE_ERR``), with
up to one more for each aborted short-code job.

The model does not predict absolute cycle counts. The testbench checks them
through twins. An adaptive decode written with ``cycle_twins=1`` names, in
``expect_cycles_sum``, one-pass twin jobs on the same input: the job without
``ADAPT`` at its own L, and for each retried codeword a decode at ``MAX_L``
(the whole job, or for a segmented job a one-codeword job of the same code on
that codeword's half of the input). After the run the job's ``CYCLES`` must
equal the sum of the twins' ``CYCLES`` exactly, and a twin that did not
complete with a verdict fails the check. The model document gives the rule.

A monitor on the master port checks every burst against the buffers that the
testbench handed out. Each burst must carry the right AXI ID for its client.
Reads may touch only inputs and rings, and writes only outputs and the
completion ring. An invalid job must cause no burst at all, and the buffer of
a job that was reset away must see none.

Aborts are checked against the table "Output buffer after an abort reported
found" of the interface specification. A job reported found must complete
``ABORTED`` and one reported not found must complete as the job file gives
it. The output buffer of an ``ABORTED`` job must hold either the random bytes
that the testbench wrote before posting it or, where the job file says
``expect_abort full``, the model's whole output. A mix of the two fails, and
so does any change to the buffer of a job without output. When the answer
"found" arrives before the master port has shown a read of the job's
descriptor, the job has not been dispatched, so its output must be unchanged
and its input and output buffers may see no burst at all from then on.
Each buffer sits in 16-byte words of its own with 16 guard bytes on either
side, so the burst monitor and the guard bytes together cover every byte
outside the job's buffers. The log of every test with aborts counts how often
an aborted job left its output unchanged and how often whole. Earlier
revisions accepted any bytes in the output buffer of an ``ABORTED`` job. That
rule is gone, and a partial output now fails every abort test, the step-file
aborts (``abort_prefetch``, ``abort_spill``, ``abort_queued``) and the queue
tests included.

Checkers
--------

``dv/checkers/ogc_top_chk.sv`` is bound to ``ogc_top`` and watches only its
ports. It checks that:

* no valid or ready output is high while ``rst_n`` is low
* ``m_axi_rready`` and ``m_axi_bready`` are high outside reset
* at most eight read bursts are outstanding
* every posted job gets exactly one completion record, which the checker
  follows through the doorbells on the register port and the record writes
  on the master port
* ``irq`` agrees with ``IRQ_STATUS`` and the mask written through the
  register port
* no burst of ID 2 crosses a 2 KiB boundary, so that stored sums never reach
  into the next context

``ogc_axi_chk`` is bound to the same master port for the AXI4 rules.

``ogc_dma_chk`` is bound to ``ogc_dma`` and checks the write-client contract
of every client (section "DMA client ports" of ``doc/units.rst``). It counts
the beats that each client owes from its accepted commands, and asserts that
``wr_data_valid`` is high only while a beat is owed, that ``wr_data_last``
marks exactly the final beat of each command, that a client owing beats
offers one within 64 cycles, and that ``wr_done_valid`` answers an accepted
command.

The cover points in the tables below are cover properties and covergroups of
the bound modules ``dv/checkers/ogc_cover_*.sv``, one module per unit. A port
event is covered in ``ogc_cover_top``, which is bound to the ports of
``ogc_top``. A name that is a covergroup's coverpoint stands for every bin of
it (``cp_dec_list`` has the bins ``l1``, ``l2``, ``l4`` and ``l8``). The
simulator of ``make test`` evaluates them but counts nothing, so
``make coverage`` counts them (see the coverage document), and fails if a name in a
"Cover points" column of this plan is missing from its data or was reached by
no run.

The downlink search is built only with the encoder, so its cover points
(``cp_search_*``, ``cp_seq_srch_*``, ``cp_cnt_srch_*``, ``cp_val_srch_*`` and
``cp_dl_*``) are counted only in runs of the default build and of the unit
testbenches. The rules that say so are the ``builds`` and ``never`` lines of
``dv/coverage/exclusions.txt``, and ``make coverage`` reads the build of each
top-level run from the make file. A run of the small build that reaches a
cover point of the search logic itself (all but ``cp_val_srch_*``, which the
checker takes from the descriptor words alone) fails the report, because
that build must leave the logic out. No row of a small-build test names a
search cover point.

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
       error counters and their clearing (``CNT_RETRY`` and the three search
       counters and ``CNT_SHORT`` included, which read 0 after reset and
       after a write), map version 4 in ``BUILD``, a
       descriptor fetch error halting a
       ring until it is re-enabled, and a sweep of a W1C of bit 0 across the
       cycle of a completion (set wins)
     - ``cp_regs_read``, ``cp_regs_write``, ``cp_regs_write_ro``,
       ``cp_regs_read_slverr``, ``cp_regs_write_slverr``,
       ``cp_regs_read_alias``, ``cp_regs_read_beside_write``,
       ``cp_irq_w1c_cpl``, ``cp_irq_w1c_halt0``, ``cp_irq_w1c_halt1``,
       ``cp_irq_w1c_halt2``, ``cp_irq_w1c_halt3``, ``cp_irq_w1c_abort``,
       ``cp_irq_set_wins``, ``cp_ring_halt``, ``cp_ring_resume``
   * - ``test-top-zero``, ``test-top-zero-small``
     - Hand-written invalid and all-zero jobs on all four rings, with memory
       latency, random stalls and reordering
     - ``cp_val_opcode``, ``cp_val_e_zero``, ``cp_val_e_over``,
       ``cp_val_dec_a_low``, ``cp_val_dec_a_high``, ``cp_val_comb_op``,
       ``cp_val_k_over_e``, ``cp_seg_job``, ``cp_rm_puncture``,
       ``cp_rm_shorten``, ``cp_rm_repeat``, ``cp_rm_e8192``
   * - ``test-top-reset``, ``test-top-reset-small``
     - Reset alone from the random start, then twice a reset with bursts open
       (the memory model is reset with the block) and a clean run of new jobs.
       After each reset a register read and a doorbell arrive in the first
       cycle, and the jobs behind that doorbell must complete.
     - ``cp_reset_reads_open``, ``cp_reset_writes_open``
   * - ``test-top-reset-leaf``
     - The same on the default build with the parity-check jobs of
       ``node_codes.txt``, half of them with ``LEAF``, after the invalid
       descriptors
     - None
   * - ``test-top-dec-mix``
     - Model decode jobs, directed and random, and the 60 random short-code
       jobs of ``random_short.jobs`` (every A and QM, E up to 8,192, the
       ignored fields drawn too), on the default build, with latency, stalls
       and reordering
     - ``cp_dec_list``, ``cp_dec_length``, ``cp_dec_crc``,
       ``cp_rm_switch_puncture``, ``cp_rm_switch_shorten``,
       ``cp_psum_multi_pass``, ``cp_psum_no_pass``
   * - ``test-top-enc-mix``
     - Model DCI, broadcast and invalid jobs spread over the rings, with the
       random short-code jobs and 30 invalid descriptors drawn with the
       short-code rules (``random_invalid_short.jobs``)
     - ``cp_enc_dci_rnti``, ``cp_enc_bch``, ``cp_val_dci_a``, ``cp_val_dci_e``,
       ``cp_val_bch_a``, ``cp_val_bch_e``
   * - ``test-top-mix-small``
     - Model jobs on the small build, where L = 8, encodes and combining
       complete ``INVALID``, with the random short-code jobs and the invalid
       ones of the short-code rules
     - ``cp_val_dec_list``, ``cp_val_comb_missing``, ``cp_val_enc_missing``
   * - ``test-top-errors``, ``test-top-errors-small``
     - Read errors (``READ_ERR``, nothing written), write errors
       (``WRITE_ERR``), descriptor fetch errors (``FETCH_ERR``, ring halt,
       interrupt bit 1 + r, resume after re-enable), with SLVERR and DECERR
     - ``cp_err_fetch``, ``cp_err_dec_read``, ``cp_err_dec_write``,
       ``cp_err_enc_read``, ``cp_err_enc_write``, ``cp_err_read_slverr``,
       ``cp_err_read_decerr``, ``cp_err_write_slverr``, ``cp_err_write_decerr``
   * - ``test-top-abort``
     - Aborts of posted jobs at random times and of unposted indices. A job
       reported found completes ``ABORTED``, one not found completes normally,
       and an unposted index is not found. Rings are also disabled and
       enabled at random, and a descriptor posted while its ring is disabled
       must not be fetched until the ring is enabled again.
     - ``cp_abort_found``, ``cp_abort_not_found``, ``cp_ring_disable_busy``
   * - ``test-top-abort-dec``
     - The same aborts on the directed and random decodes and the
       segmented and combining jobs of ``landing_switches``, so that aborts
       reach the sequencer with either slot full and during a context
       check. The random times rarely meet the one cycle in which rate
       recovery starts or a second codeword that waits for a slot, and the
       directed tests below aim at those.
     - ``cp_seq_abort_construct``, ``cp_seq_abort_check``,
       ``cp_seq_abort_fetch``, ``cp_seq_abort_full``,
       ``cp_seq_abort_decode``, ``cp_seq_abort_traceback``
   * - ``test-top-abort-fetch``, ``test-top-abort-fetch-small``
     - Four decodes posted on ring 1 while it is disabled, every descriptor
       read of them answered ``SLVERR``, indices 0 and 2 aborted (both must
       be found), then the ring enabled: indices 0 and 2 must complete
       ``ABORTED`` with their outputs unchanged and tag 0, and 1 and 3
       ``FETCH_ERR``, and the
       ring halts. Then the aborts and ring toggles of ``test-top-abort``
       with descriptor fetch errors on 10% of the postings, under the same
       rule. When the answer "found" was read after the failed read, either
       status passes.
     - none, because the test itself fails unless each descriptor aborted
       before its failed read completes ABORTED and the ring halts
   * - ``test-top-abort-seg``, ``test-top-abort-seg-small``
     - A segmented decode (A = 400, E = 2,000, L = 4, two codewords of
       N = 1,024) beside a plain decode (A = 200, E = 1,000), both on ring 0
       with one doorbell, first with the plain decode ahead and then behind.
       A run without abort calibrates the port events of the pair (first and
       last input read of each codeword, result writes, records). Then each
       run of the same pair aborts the segmented job at one offset after the
       doorbell (see Abort sweeps below).
     - none in this row. The twelve c_abort_seg points of the sequencer's
       checker are listed in the table "Cover points of test-top-abort-seg"
       below.
   * - ``test-top-abort-sweep-enc``
     - The abort swept across a DCI encode's codeword write (A = 100,
       E = 4,000, 32 beats), one offset per run
     - ``cp_abort_found``, ``cp_abort_not_found``. No cover point marks the
       encoder's write state, and the test itself counts aborts before and
       after the first AW
   * - ``test-top-abort-sweep-dec``, ``test-top-abort-sweep-dec-small``
     - The same across a decode's result write (A = 200, E = 1,000, 2 beats)
     - ``c_abort_in_write``, ``cp_seq_abort_traceback``,
       ``cp_seq_abort_decode``
   * - ``test-top-abort-sweep-decleaf``
     - The same across the result write of the same code decoded with
       ``LEAF`` (``abort_sweep_decleaf``), default build
     - ``c_abort_in_write``
   * - ``test-top-abort-sweep-spill``
     - The same across the spill of a first transmission on context 9
       (A = 60, E = 900, L = 8, 64 beats of stored sums). Context 9 may change
       and every other context and the memory around the combining area must
       keep its pattern.
     - ``cp_comb_fault_abort_spill``, ``cp_seq_abort_check``
   * - ``test-top-abort-sweep-decspill``
     - A plain decode (A = 200, E = 1,000, L = 4) and behind it on the same
       ring the spill job above, whose rate recovery and spill run in the
       other slot while the plain decode decodes. The abort of the plain
       decode is swept across that spill write, one offset per run. The
       plain decode completes ``ABORTED`` with its output unchanged, and the
       combining job completes with its model status and stored sums.
     - ``cp_comb_abort_decode_spill``
   * - ``test-top-abort-held``, ``test-top-abort-held-small``
     - The segmented decode of ``abort_states.txt`` (A = 380, E = 1,100,
       L = 1, two codewords of N = 512) alone, with the read data of its
       second codeword 2,600 cycles late, so that the second fills while the
       first decodes, traces back and waits as a held payload. One abort in
       code construction, in the first input read, in the first decode, in
       its traceback, while it is held and in the second decode, then every
       cycle from 24 cycles before the second decode starts to 4 after it
       (see Directed aborts of sequencer states).
     - ``c_abort_seg_cc_none``, ``c_abort_seg_rr_none``,
       ``c_abort_seg_tb_fill``, ``c_abort_seg_held_fill``,
       ``c_abort_seg_held_full``, ``c_abort_seg_held_dec``
   * - ``test-top-abort-wait``, ``test-top-abort-wait-small``
     - Two plain decodes (A = 100, E = 280, L = 4) ahead of the same
       segmented decode, with the write responses of their results
       3,000 cycles late. The first codeword waits full while the second
       waits for a slot, then the second claims the freed slot and fills,
       then both wait full while the decoder holds off for the two
       unanswered results, then the first traces back beside a full
       second. Twelve aborts spread over these phases, three of them 8, 32
       and 128 cycles after the first codeword's verdict, because the
       result writer holds each write until its response, so the payload
       write no longer marks the end of a traceback.
     - ``c_abort_seg_full_none``, ``c_abort_seg_full_fill``,
       ``c_abort_seg_full_full``, ``c_abort_seg_tb_full``,
       ``cp_seq_abort_between``
   * - ``test-top-abort-wait-comb``
     - The aborts of ``test-top-abort-wait`` with the segmented decode as a
       first transmission on context 7, reposted after each abort without a
       reset, so that a pending flag or a context left busy by one abort
       stops the next run under the stall limit. It found a rate-recovery
       pending flag that a combining codeword aborted during its spill left
       set, which held the next codeword for ever.
     - none beyond those of the row above
   * - ``test-top-abort-rr-start``, ``test-top-abort-rr-start-small``
     - The plain decode aborted at every cycle from 48 cycles before its
       first input read to 2 after it
     - ``cp_seq_abort_rr_start``
   * - ``test-top-abort-prefetch-enc``
     - ``abort_prefetch.steps``: a first transmission on context 12 that
       fails, then an accumulate on it whose prefetch of stored sums is
       answered 600 cycles late, with a DCI encode posted on ring 1 as soon
       as the prefetch is issued. The pair runs twice, the second time with
       the accumulate aborted in the middle of its prefetch. It must
       complete ``ABORTED`` with its output unchanged, the encode must
       complete with the model's codeword, and ``COMB_CTX_STATE`` of
       context 12 must read 0.
     - ``cp_comb_prefetch_beside_enc``
   * - ``test-top-abort-adapt``, ``test-top-abort-adapt-small``
     - The two ``ADAPT`` decodes of ``abort_adapt.txt`` (A = 40, E = 200,
       first pass at L = 1 and at L = 2), whose first pass fails and whose
       second pass at ``MAX_L`` passes, each swept on its own (see Abort
       sweep of adaptive decodes)
     - ``cp_seq_abort_retry_first``, ``cp_seq_abort_retry_restart``,
       ``cp_seq_abort_retry_second``
   * - ``test-top-abort-adapt-seg``, ``test-top-abort-adapt-seg-small``
     - The segmented ``ADAPT`` decode of ``abort_adapt_seg.txt`` (A = 400,
       E = 2,000, L = 1, two codewords of N = 1,024), whose codewords both
       fail their first pass and pass at ``MAX_L``, with a plain decode
       (A = 40, E = 200) behind it on the same doorbell, swept across both
       codewords' passes and restarts (see Abort sweep of adaptive decodes)
     - ``cp_seq_abort_retry_seg_restart0``,
       ``cp_seq_abort_retry_seg_restart1``,
       ``cp_seq_abort_retry_seg_second0``,
       ``cp_seq_abort_retry_seg_second1``
   * - ``test-top-abort-adapt-comb``
     - ``abort_adapt_comb.steps``: a first transmission on context 5 that
       fails and keeps it, then an ``ADAPT`` accumulate at L = 1 that fails
       its first pass and passes at L = 8, swept with the abort. After each
       abort the context is read and one more job is posted on it (see Abort
       sweep of adaptive decodes)
     - ``cp_seq_abort_retry_acc_wait``
   * - ``test-top-abort-behind``, ``test-top-abort-behind-small``
     - Aborts of ring 1 index 0 while it waits in the block behind ring 0,
       with the jobs of ``abort_wait.txt``, each case from a reset. In the
       default build a broadcast encode (A = 32, E = 864) and then a DCI
       encode (A = 40, E = 200) wait behind a DCI encode with A = 140 and
       E = 8,192, aborted once that encode's payload has been read. In both
       builds a short-code decode (A = 8, E = 1,311, ``QM`` = 4) waits
       behind one polar decode (A = 501, E = 1,024, L = 4, ``LEAF``),
       aborted when its input read begins, and behind three, aborted once
       ``LAST_DEC_CYCLES`` shows the first verdict and again when the third
       begins its input read. Encodes and short-code decodes on rings 1 to
       3 follow the target. The test fails unless, at the found answer, the
       target's descriptor read has ended, no burst has met its buffers, the
       first job of ring 0 has begun its input read and not its output
       write, and for a decode the last polar decode of ring 0 has not ended
       its input read. A short-code decode reads its input only after the
       decodes taken before it, so it cannot have begun. From the found
       answer on, no burst may meet the target's input or output, and its
       record must be ``ABORTED`` with ``CYCLES`` 0 and every flag and word 3
       0, its output unchanged, ``CNT_SHORT`` counting only the other
       decisions, and every other job complete as the job file gives it.
     - none
   * - ``test-top-comb-abort-late``, ``test-top-comb-abort-late-seg``
     - ``comb_abort_late.steps``: an accumulate that fails its CRC and keeps
       its context, one codeword on context 4 (A = 100, E = 300, L = 2) or
       two on context 13 (A = 360, E = 1,088, L = 2) of which the first
       fails, swept with the abort across its payload write and record (see
       Late abort of a combining accumulate)
     - none. The coverage build does not run these sweeps, and the test
       itself counts the aborts of each phase.
   * - ``test-top-fatal``
     - A completion-record write error: ``FATAL``, interrupt bit 5,
       ``RING_STATUS`` bit 1 on every ring, ``CQ_PROD`` stays, no later record
       write. A reset then recovers and new jobs run clean.
     - ``cp_fatal``, ``cp_irq_w1c_fatal``
   * - ``test-top-review``
     - Every ring 4 entries deep and kept full, reposting a slot as soon as
       ``RING_CONS`` frees it, with aborts by index in that state. K + n_PC > E
       next to the smallest valid E (A = 100, E = 110 and 111, A = 12, E = 20
       and 21), and short jobs queued behind long decodes on one ring.
     - ``cp_ring_full``, ``cp_abort_ring_full``, ``cp_jobq_done_out_of_order``
   * - ``test-top-seg``
     - Two-codeword decodes (A = 1,013 with E = 1,036 and 1,060, A = 400 with
       E = 2,000) with zero payloads, expected as the specification gives
       them
     - ``cp_seg_job``, ``cp_seg_second``
   * - ``test-top-landing``, ``test-top-landing-small``
     - ``landing_switches.txt``: segmented decodes at the edges of the rule,
       first transmissions on contexts 0 and 31 and an accumulate on an
       invalid context, kept apart from the decode mixes
     - ``cp_seg_job``, ``cp_comb_first``, ``cp_comb_acc``
   * - ``test-top-comb-regs``, ``test-top-comb-regs-small``
     - ``BUILD``, the reset value of all 64 context registers, writes to
       them ignored, the combining registers writable in the default build
       and reading 0 in the small build, ``SLOT_TICK`` reading 0, and no
       context made valid by ticks
     - ``cp_build_default_ctx_read``, ``cp_build_small_ctx_read``
   * - ``test-top-comb``, ``test-top-comb-small``
     - ``comb_transmissions.steps``: one UCI codeword on each of contexts 0,
       7, 12 and 31 sent four, three, two and three times at low SNR, between
       plain decodes and DCI and broadcast encodes on the same rings. The
       model checks that every transmission alone fails its CRC and that the
       combined decode passes on the last one with the sent payload. The
       contexts read free afterwards. In the small build every combining job
       completes ``INVALID`` and the context registers read 0.
     - ``cp_comb_length``, ``cp_comb_scale``, ``cp_comb_crc``
   * - ``test-top-comb-rules``
     - ``comb_rules.steps``: a CRC fail keeps the context with the fields and
       count read back; accumulates with a different E, N, ``SCALE`` or
       segmentation and one on an invalid context complete ``COMB_ERR`` and
       leave the context as it was, and a matching accumulate then combines
       with the original sums and passes (also the design-review case of a
       context with N = 512 and E = 600 named with E = 700); a passing first
       transmission frees its context; an accumulate and a first
       transmission wait while their context is busy, and an accumulate
       waiting for a job that passes completes ``COMB_ERR``; timeout at age 2
       and 3 with ``COMB_TIMEOUT`` = 2, a busy context outliving its timeout
       and aging from the end of its job, ``COMB_TIMEOUT`` = 0; the count
       saturating at 15 over 17 transmissions, and a first transmission
       overwriting it
     - ``cp_comb_first_overwrite``, ``cp_comb_acc_combine``,
       ``cp_comb_acc_invalid``, ``cp_comb_acc_mismatch_n``,
       ``cp_comb_acc_mismatch_e``, ``cp_comb_acc_mismatch_seg``,
       ``cp_comb_acc_mismatch_scale``, ``cp_comb_count_saturate``,
       ``cp_comb_end_free``, ``cp_comb_end_keep``, ``cp_comb_wait_busy``,
       ``cp_comb_timeout_free``, ``cp_comb_timeout_busy``,
       ``cp_comb_timeout_zero``
   * - ``test-top-comb-tick-wrap``
     - ``comb_tick_wrap.steps``: 65,530 slot ticks, then a context updated
       at tick 65,530 that must survive 10 ticks across the wrap with
       ``COMB_TIMEOUT`` = 20, read back its tick, be updated again at tick 4
       and expire at tick 25
     - ``cp_comb_tick_wrap``
   * - ``test-top-seg-comb``, ``test-top-seg-comb-small``
     - ``seg_decodes.steps``: segmented decodes with odd and even A, A =
       1,013 at E = 1,060 and 1,036, A = 1,012 at E = 1,060 and A = 359 at E
       = 1,088 (one codeword), A = 360 at E = 1,088, A = 1,706 at E = 8,192,
       one codeword failing (``CRC0`` or ``CRC1`` with ``SEG``) and both;
       ``CYCLES`` of two segmented jobs between 1.5 and 2.5 times that of a
       one-codeword job of the same code and L (A = 200, E = 1,000 beside A
       = 400, E = 2,000, and A = 507, E = 530 beside A = 1,013, E = 1,060),
       a bound from the sum over codewords and the decoder schedule, not
       from the model;
       then segmented first and accumulate jobs with two N = 1,024 codewords
       on context 30 and on context 31, with context 31 and the memory above
       the area checked untouched after the jobs on context 30
     - ``cp_seg_edge_a1013``, ``cp_seg_edge_a1012``, ``cp_seg_edge_a360``,
       ``cp_seg_edge_a359``, ``cp_seg_filler``, ``cp_seg_crc``,
       ``cp_comb_seg_last_contexts``
   * - ``test-top-comb-wait-seg``
     - ``comb_wait_seg.steps``: a segmented accumulate waits for context 9
       while a segmented first transmission holds it, with segmented and plain
       decodes queued behind it on its own ring and on the others. Every job
       completes with the model's payload, so no job hangs and no second
       codeword loses its slot.
     - ``cp_comb_wait_seg``
   * - ``test-top-comb-stall``
     - ``comb_stall.steps``: three transmissions with N = 1,024 and E = 8,192
       on context 17 between DCI and broadcast encodes with E up to 8,192 and
       long decodes, on rings of four entries so that descriptor fetches run
       throughout, with 60-cycle memory latency, 60 % stalls and reordering
     - ``cp_comb_prefetch_beside_desc``, ``cp_comb_prefetch_beside_llr``
   * - ``test-top-comb-faults``
     - ``comb_faults.steps``: a read error on a prefetch, write errors on
       spills (CRC fail and pass), an abort during a prefetch, an abort
       mid-decode during a spill, an abort of a job waiting for a busy
       context followed by an accumulate that must combine with the first
       transmission only, and a reset in mid-spill followed by new combining
       jobs
     - ``cp_comb_fault_read_err``, ``cp_comb_fault_write_err``,
       ``cp_comb_fault_abort_prefetch``, ``cp_comb_fault_abort_spill``,
       ``cp_comb_reset_spill``
   * - ``test-top-latency``
     - The N = 1,024, L = 8, K = 512 decode: ``CYCLES`` of the record and
       ``LAST_DEC_CYCLES`` against the target of 4,600, without ``LEAF``
       and with it. The same code also runs at L = 1, 2 and 4 in both
       modes. The log gives the ``CYCLES`` of every job on lines beginning
       with ``[latency]`` and the node monitor's cycles on lines beginning
       with ``[node]`` (see Simplified nodes below). A short-code decode at
       A = 11 (E = 1,024) must complete ``OK`` with ``CYCLES`` at most 300,
       and its ``[latency]`` line also gives the cycles from its last LLR
       beat at the master port to its payload write address, which must be
       at least ``CYCLES``
     - ``cp_dec_latency_case``
   * - ``test-top-latency-nodes``
     - The same code at L = 8 without ``LEAF`` against 2,300 cycles, the
       latency target of simplified-node decoding
     - None
   * - ``test-top-node-pc``, ``test-top-node-pc-small``
     - ``node_codes.txt``: parity-check codes A = 16, E = 100 (N = 128,
       parity-check leaves 61, 91 and 116), A = 12, E = 40, A = 19, E = 64
       and A = 17, E = 300, each at L = 1, 2, 4 and 8, with and without
       ``LEAF``, with latency, stalls and reordering. The L = 8 jobs complete
       ``INVALID`` on the small build
     - ``cp_node_leaf_job``
   * - ``test-top-node-levels``, ``test-top-node-levels-small``
     - ``node_levels.txt``: codes whose simplified nodes reach levels 1 to 8
       of both kinds (A = 54, E = 600 and A = 23, E = 605 among them, N = 1,024
       and 512), at L = 1, 2, 4 and 8, zero LLRs for tied penalties, and
       saturated, inverted and random LLRs for saturated metrics
     - ``cp_node_rate0_level``, ``cp_node_rep_level``,
       ``cp_node_rate0_list``, ``cp_node_rep_list``, ``cp_node_left_level``,
       ``cp_node_rep_tie``, ``cp_node_rep_both_saturate``,
       ``cp_node_rate0_saturate``
   * - ``test-top-node-wide``, ``test-top-node-wide-small``
     - ``node_wide.txt``: codes with rate-1 nodes at levels 1 to 4 and SPC
       nodes at levels 2 to 4 (A = 45, E = 62, N = 64, and A = 61, E = 78,
       A = 68, E = 181 and A = 79, E = 579, N = 128 to 1,024) at L = 1, 2, 4
       and 8, some with ``LEAF``. L = 8 jobs at low SNR whose payload bits lie
       in node rows, so the traceback reads them and leaves through entry
       slots, and zero, saturated, inverted and random LLRs. A = 20, E = 62
       has repetition nodes at level 1, which shortening leaves outside any
       SPC node. The L = 8 jobs complete ``INVALID`` on the small build
     - ``cp_node_rate1_level_list``, ``cp_node_spc_level_list``,
       ``cp_node_rate1_split_clone``, ``cp_node_spc_split_clone``,
       ``cp_node_split_tie``, ``cp_node_rate1_single``,
       ``cp_node_spc_single``
   * - ``test-top-node-wide-pc``, ``test-top-node-wide-pc-small``
     - ``node_wide_pc.txt``: parity-check codes whose parity-check leaves sit
       inside nodes that would otherwise be rate-1 or SPC nodes (A = 16,
       E = 100, and A = 12, 13 and 18 at N = 32, with the rate-1 node of
       leaves 16 to 31 at A = 18, E = 32 and the SPC node of leaves 16 to 31
       at A = 13, E = 36), at L = 1, 2, 4 and 8, some with ``LEAF``. A = 16,
       E = 100 has a rate-1 node as its first decision step
     - ``cp_node_rate1_one_path``, ``cp_node_rows_at_step``
   * - ``test-top-load``
     - 24 decodes (N = 1,024, K = 512, L = 8) and 48 DCI encodes (N = 512)
       posted at the start of a 160,000-cycle slot, with 200-cycle memory
       latency and random stalls, first on separate rings (encodes on ring 0,
       decodes on ring 1) and then 48 encodes ahead of 24 decodes on ring 0.
       Every job must complete, correct, within the slot. The log gives the
       cycle of the last completion. A third run, after a reset, posts 24
       adaptive decodes at L = 2 of the same code on ring 1 beside the 48
       encodes. Two of its eight decode inputs fail their first pass and pass
       at ``MAX_L``, so 6 of the 24 decodes retry. Its records are checked
       like the others, ``CNT_RETRY`` must match them, and the log gives its
       last completion and retry count without a target, because the slot
       target is stated for L = 8. A sixth run, after a reset, posts the whole
       mix of the slot: the 48 encodes on ring 0, the 24 decodes at L = 8
       with 64 short-code jobs (A from 1 to 11, E from 16 to 1,024) spread
       between them on ring 1, and the three searches on ring 2. It must
       complete within the slot.
     - ``cp_load_dec_beside_enc``, ``cp_load_dec_behind_enc``
   * - ``test-top-adapt``, ``test-top-adapt-small``
     - Adaptive decodes (``adapt_decodes.txt``) of N = 256 at L = 1, 2 and 4
       whose first pass passes, whose retry passes and whose retry fails, a
       parity-check code and an N = 1,024 code that retry, ``ADAPT`` at
       L = ``MAX_L`` (one pass, RETRY 0, and ``INVALID`` at L = 8 on the
       small build), and encodes with bit 11 set. Each decode runs with its
       one-pass twins, and its ``CYCLES`` must equal their sum. Then
       ``CNT_RETRY`` against the records, a retried one-codeword job alone
       with ``LAST_DEC_CYCLES`` equal to its ``CYCLES``, and a write that
       clears ``CNT_RETRY``
     - None
   * - ``test-top-adapt-seg``, ``test-top-adapt-seg-small``
     - Segmented adaptive decodes (A = 400, E = 2,000) where neither
       codeword, only the first, only the second and both retry, and where
       both retries fail, with the cycle sums of their twins
     - None
   * - ``test-top-adapt-comb``
     - Three adaptive transmissions of one codeword on context 6 at L = 1.
       The first two fail after their retries and keep the context (count 1
       and 2, tick of the last update), the third passes on its retry and
       frees it. ``COMB_CTX_STATE`` and ``COMB_CTX_TICK`` are read after
       each, and a first transmission at L = 8 decodes once
     - None
   * - ``test-top-adapt-comb-busy``
     - ``adapt_comb_busy.steps``: adaptive jobs on context 12 at L = 1 and 2
       (a first transmission whose retry fails, an accumulate whose retry
       fails with a slot tick at ``COMB_TIMEOUT`` = 0 during its second pass,
       and an accumulate whose retry passes after one more tick), then on
       context 30 a segmented first transmission whose two retries fail and
       an accumulate whose two retries pass. Each runs alone under a
       ``watch``, which reads ``CNT_RETRY``, ``CQ_PROD``, ``COMB_CTX_STATE``
       and ``COMB_CTX_TICK`` in a loop and sorts each context read by the
       cycle its address was taken. From the job's first LLR read to the
       answer of its payload write the context must read busy with the
       job's fields and count, and with the tick of its last update before
       the job for an accumulate. Up to the record it may read either that
       or its end state, and after the record exactly the end state from the
       model (kept with the tick of the job's end, or freed). There must be
       busy reads both before and after ``CNT_RETRY`` counts the second
       pass, and through the checkers' conditions by hierarchical name, reads
       in a first and in a second pass, every one busy, busy in each cycle
       between the failing first verdict and the second start, and one free
       or keep of each accumulate at its completion
     - ``cp_comb_retry_read_busy``, ``cp_comb_retry_end_free``,
       ``cp_comb_retry_end_keep``
   * - ``test-top-adapt-overlap``, ``test-top-adapt-overlap-small``
     - A decode at L = 1 (N = 1,024) that retries. Once ``CNT_RETRY`` reads
       1 the testbench posts a second decode on ring 1. The last LLR beat of
       the second job (ID 1) must arrive before the first job's payload
       write address (ID 3). The log gives the three cycles and the margin.
       The margin shrinks as memory latency grows (with 1,500 cycles the
       reads end after the payload write), so the test holds the latency at
       30 cycles without stalls
     - None
   * - ``test-top-adapt-write-err``, ``test-top-adapt-write-err-small``
     - Adaptive decodes whose payload write is answered with ``SLVERR`` or
       ``DECERR`` after a retry that passes, a retry that fails, no retry,
       and a segmented job retrying its second codeword. Each completes
       ``WRITE_ERR`` with its CRC flags, ``SEG``, RETRY bits and the
       ``CYCLES`` sum of its twins, which run without errors
     - None

Abort sweeps
~~~~~~~~~~~~

The sweep tests repeat the same jobs many times with the abort request at
another cycle each time. They run as ``+test=abort_seg`` and
``+test=abort_sweep``, with their procedures in
``dv/tb/tb_top_abort_tests.svh`` and their jobs in
``dv/tests/cases/abort_sweeps.txt``. The memory model runs with a fixed
latency of 30 cycles and without stalls or reordering, and register accesses
run without random delays. Every run takes the same buffer addresses and the
same slots of a 4-entry ring, so the timing repeats from run to run. The
offset counts cycles from the write response of the doorbell to the cycle in
which the abort request is offered.
A first run without abort records the cycle of each port event of the jobs:
first and last read of each input (of each codeword for the segmented job),
first AW, last W beat and last B of each output and of the spill, and the
completion records. Every later run compares the events that came before its
abort with these cycles and fails if one moved by more than
``+sweep_tolerance`` cycles (2 for the segmented sweep, 0 for the others),
because the sweep would then not be as dense as planned.

The segmented sweep aborts at every 16th cycle from 1 to 32 cycles past the
last record (``+sweep_step``) and at every cycle within 8 cycles of each
calibrated event (``+sweep_fine``). That makes about 900 runs for each order
and 13.4 million cycles for both orders on one build, which take two to five
minutes in the simulator, depending on the machine's load. The step is set by
the length of the sequencer states that the ports do not show. In the
calibration runs the first LLR read of a job comes about 450 cycles after its
code construction can start. It comes 457 cycles after the doorbell for the
job ahead, and 566 cycles after the last LLR read of the job ahead for the one
behind it. A decode of N = 1,024 at L = 4 takes about 3,100 cycles
(``CYCLES`` of the plain decode), and a full slot waits for the decoder for
about 2,700 cycles in the plain-first order. Rate recovery, a claimed slot
that fills, and the release of a slot end at a port event (the first or last
LLR read of a codeword, the plain decode's first LLR read in the
segmented-first order, a result write), and the fine sweep runs every cycle
there. In the
plain-first order the result writes of the three decodes that follow each
other on the decoder come 3,360 cycles apart on average ((10,759 - 4,039) / 2),
against 3,106 cycles of decoding each. About 250 cycles therefore pass between
one verdict and the next decode start, and the first codeword's traceback
beside a full second codeword lasts that long. A pair of states that holds for
fewer than 16 cycles away from any port event can still be missed.
``make coverage`` with the sequencer's cover points shows whether every
reachable pair was hit, and ``+sweep_step=1`` reruns the sweep at
every cycle (about 11,000 runs for each order). The log gives the number of
aborts in each phase that the ports show, and each such phase that lasts in
the calibration run must receive at least one abort.

The output sweeps run every 32nd cycle from the doorbell (``+sweep_coarse``),
so that the point where an abort stops leaving the output unchanged is
seen, and then every cycle from 48 cycles before the first AW of the write
(``+sweep_before``) to 24 cycles after its last B (``+sweep_after``). At
least one abort written before the first AW must be found.

After every run the testbench takes the memory model's log of written bytes
and fails if any byte outside the jobs' outputs (those that may be written),
the job's own combining context and the completion ring was written.

Abort sweep of adaptive decodes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``+sweep=adapt`` takes every ``ADAPT`` decode named ``abort_adapt_*`` in
the job file (``+sweep_only`` picks one) and sweeps the abort across it at
the fixed memory timing of the other sweeps. The ports show the restart,
because ``CNT_RETRY`` counts a second pass when it starts, and the
calibration run polls that register. The abort is offered every 16th cycle
from the doorbell to 32 cycles past the record (``+sweep_step``), every
cycle from 32 cycles before the second pass is counted to 8 after it
(``+sweep_before``, ``+sweep_fine``), which takes in the failing verdict and
the restart between the passes, and every cycle within 8 of each port event.
The calibration record must carry ``RETRY0``, so a case that stops failing
its first pass fails the test. Every run must write one record, a found
abort must complete ``ABORTED`` with ``CRC0``, ``CRC1``, ``SEG``,
``RETRY0`` and ``RETRY1`` 0 and the output unchanged or whole, and one that
is not found must complete as the job file gives it. The log counts the
aborts and the found ones in each phase (input read, first pass, around the
restart, second pass, result write), and each of the first pass, the
restart and the second pass must have a found abort. The two jobs take 251
aborts each, about 594,000 cycles on either build and 15 seconds in the
simulator of ``make test``. The coverage build runs the first job alone
with every 64th cycle and a margin of 2 cycles around port events instead
(``top-abort-adapt-coarse`` and ``top-abort-adapt-coarse-small``, 97
aborts and 117,830 cycles, about a minute there).

``+sweep=adapt_seg`` runs the segmented job of ``abort_adapt_seg.txt``
with a plain decode behind it, both posted with one doorbell. The
calibration run polls ``CNT_RETRY``, which counts each codeword's restart,
and ``LAST_DEC_CYCLES``, which changes at the first codeword's final
verdict. Both codewords are of one code, so the second one's first pass
starts a first pass's length before its restart. The abort is offered
every 32nd cycle from the doorbell to 32 cycles past the segmented job's
record, every cycle from 32 cycles before each restart to 4 after it, and
every cycle within 4 of each port event. The log counts the aborts and the
found ones in ten phases (first codeword's input, its first pass, its
restart, its second pass, between the codewords, and the same for the
second codeword, the result write and after it), and each phase from the
first codeword's first pass to the second codeword's second pass must have
a found abort. Each run must write two records. The segmented job must
complete as the job file gives it or ``ABORTED`` under the output rule,
and the decode behind it must complete as the job file gives it. A found
abort offered before the first input read must carry ``CYCLES`` 0. The
sweep takes 593 aborts and 4.76 million cycles on the default build, 68
seconds in the simulator of ``make test`` (595 aborts, 4.78 million cycles
and 45 seconds on the small build).

``+sweep=adapt_comb`` runs the jobs of ``abort_adapt_comb.steps`` on the
default build. Each run posts the first transmission, then the accumulate
with its abort, and reads ``COMB_CTX_STATE`` and ``COMB_CTX_TICK`` of
context 5 once the accumulate has completed. An accumulate that was not
found has passed, so the context must read 0. A found one must leave the
context as the model gives it after the first transmission when it was
found before its descriptor was read, and free it (both registers 0) when
the abort was offered at or after the first burst on its stored sums or its
input. Between the two, either is accepted, and the log counts both. Then
the run posts one more job on the context: the accumulate again, which
must complete as the job file gives it, when the context is still valid,
or else ``adapt_comb_swept_after``, which must complete ``COMB_ERR``. The
context must read 0 after it. The offsets are those of ``+sweep=adapt``
(every 16th cycle, every cycle from 32 before the restart to 8 after it and
within 8 of each port event), and each of the first pass, the restart and
the second pass must have a found abort. At least one found abort must
have kept the context and one must have freed it after the first burst. The
sweep takes 201 aborts and 539,000 cycles, 15 to 26 seconds in the
simulator of ``make test`` on a shared machine.

In the full runs the aborts that reach the restart are offered 7 to 9
cycles before ``CNT_RETRY`` is seen to count. ``make coverage`` runs both
sweeps at a coarser spacing in their place: ``top-abort-adapt-seg-coarse``
and ``top-abort-adapt-seg-coarse-small`` abort every 512th cycle, every
cycle from 20 before each restart to the restart and at each port event,
and ``top-abort-adapt-comb-coarse`` every 128th cycle, every cycle from 16
before the restart to 1 after it and within 1 of each port event. The
segmented one took 66 aborts and 546,647 cycles on the default build (3
minutes 17 seconds in the coverage build) and 546,037 cycles on the small
build (about 2 minutes) before simplified nodes, at a spacing of 1,024
cycles. With simplified nodes that spacing stepped over the first pass of
the second codeword, so the spacing is now 512 (229,441 cycles and 97
seconds on the default build). The accumulate took 41 aborts and 113,634
cycles (46 seconds) before simplified nodes. Each reached every cover point
that its full sweep aims at.

Late abort of a combining accumulate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``+test=comb_abort`` sweeps the abort of an accumulate whose CRC fails, so
that the job would keep its context if it completed. ``+comb_late=plain``
takes the one-codeword jobs of ``comb_abort_late.steps`` and
``+comb_late=seg`` the segmented ones, whose first codeword carries noise
in every transmission and fails while the second passes. Each group has
four jobs on one context: ``late_<kind>_after``, an accumulate on the
empty context that completes ``COMB_ERR``, and ``late_<kind>_first``,
``late_<kind>_acc`` and ``late_<kind>_third``, a first transmission and two
accumulates that all complete ``CRC_FAIL`` in the model. The memory runs
at the fixed timing of the other sweeps, ``COMB_TIMEOUT`` is written with
the step file's 65,535 and no slot tick is written.

The test first runs the four jobs once in file order and reads
``COMB_CTX_STATE`` and ``COMB_CTX_TICK`` after each record. The run of the
accumulate calibrates the port events, and the third job checks the stored
sums that a completed accumulate leaves, because its payload and context
depend on them. The specification gives the value of the stored sums and
not their layout, so they are checked only through such a decode. The
calibration must show the spill answered before the payload write starts.

Each sweep point then posts the first transmission, which overwrites the
context, and the accumulate with the abort offered at its offset from the
doorbell, then reads the context and posts one more job on it. The offsets
are every 16th cycle from the doorbell (``+sweep_step``), every cycle from
48 cycles before the payload AW (``+sweep_before``) to 24 cycles after the
record's B (``+sweep_after``), and every cycle within 4 of each calibrated
port event (``+sweep_fine``). Every run must write one record, and the
rules of the record, output and context are:

.. list-table::
   :header-rows: 1

   * - Abort
     - Expected result
   * - Found before the descriptor was read
     - ``ABORTED``, output unchanged, the context as the first transmission
       left it, and the accumulate behind it completes as the job file gives
   * - Found, offered at or after the first read of the stored sums or the
       input
     - ``ABORTED``, output unchanged or whole (whole when offered after the
       payload AW), both context registers 0, and an accumulate behind it
       completes ``COMB_ERR``
   * - Found, offered between the two
     - Either of the two rows above
   * - Not found
     - ``CRC_FAIL`` with the model's payload, the context kept with count 2,
       and the third accumulate behind it completes as the job file gives,
       with count 3
   * - Offered at or after the record's AW
     - Not found

Each phase from the first read of the sums to the payload write must have
a found abort, and one abort at least must be offered after the record's
AW. The port events before each abort must fall on their calibrated cycle.
The log gives the aborts, the found ones and the failing offsets of each
phase, and the failing offsets split by whether the register port took
``ABORT_REQ`` before or after the payload write's response. The plain sweep
takes 265 aborts and 839,000 cycles (9 seconds in the simulator of
``make test``), and the segmented one 340 aborts and 1.85 million cycles
(14 seconds).

Directed aborts of sequencer states
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Some states of the sequencer last only while memory is slow, or for a single
cycle, so the sweeps above meet them by chance or not at all. The directed
tests (``+sweep=seg_held``, ``seg_wait``, ``rr_start`` and
``prefetch_enc``) slow one place of memory down and place their aborts from
a calibration run of the same jobs. The memory model answers a read burst
that starts in a slow region, or the write response of a burst that starts
in one, a set number of cycles late (``+sweep_extra``), and lets the bursts
of other IDs pass it. Jobs are read and written at the same addresses and
ring slots in every run. A run of three jobs is followed by an invalid
descriptor, so that every run starts on the same slot of the 4-entry ring.

The ports do not show when a codeword starts to decode. The calibration run
therefore polls ``LAST_DEC_CYCLES``: it changes at a verdict, and its value
is the decode time, so the decode start is the verdict less that value. Two
codewords of one code take the same time, so their verdicts give one
change, and the plain decode beside the segmented one uses another length
of code. A segmented codeword that is full decodes as soon as the decoder is
free, and the second codeword fills in the same time as the first after its
last read. From these the test places the first codeword's traceback and the
start of the second decode. Each test checks the ordering of port events
that its states need (for example that the second codeword's last read
comes after the first codeword's traceback ends) and fails when the
calibration no longer gives it.

The simulator of ``make test`` prints no cover counts, so the testbench
reads the conditions of the cover points in the bound checkers
(``ogc_seq_chk``, ``ogc_cover_seq`` and ``ogc_cover_top``) and logs which of
them each abort reached. A test fails when one of the points that it aims at
was not reached. Every abort must be found, the job must complete
``ABORTED`` with one record, and the record must carry ``CRC0``, ``CRC1``,
``SEG``, ``RETRY0`` and ``RETRY1`` 0.

Search jobs in the sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer's checker ``ogc_seq_chk`` asserts in every test that runs a
search: each entry starts in downlink mode with the s0(A) that a CRC24C
register in the checker computes from its K, the start mask of its job and
no parity-check fields; entries are read in order; a record write starts
only when no other write of the sequencer is open; records of a search
follow entry order at ``OUT_ADDR + 32 h``; ``HITS`` equals the record
writes started; no entry at or after one whose read failed is decoded; and
every dispatched search gets one completion. The search tests below aim at
its cover points.

.. list-table::
   :header-rows: 1

   * - Test
     - Sequencer cases
     - Cover points
   * - ``test-top-search-mixed``, ``test-top-search-mix``
     - Entries at every aggregation level and both sizes, one to four RNTIs,
       fourteen entries, hits and early stops
     - ``cp_seq_srch_al1``, ``cp_seq_srch_al2``, ``cp_seq_srch_al4``,
       ``cp_seq_srch_al8``, ``cp_seq_srch_al16``, ``cp_seq_srch_size0``,
       ``cp_seq_srch_size1``, ``cp_seq_srch_rnti1``, ``cp_seq_srch_rnti2``,
       ``cp_seq_srch_rnti3``, ``cp_seq_srch_rnti4``,
       ``cp_seq_srch_entries14``, ``cp_seq_srch_early``,
       ``cp_seq_srch_hit``
   * - ``test-top-search-errors``
     - A read error on the first, a middle and the last entry, and a record
       write answered with an error
     - ``cp_seq_srch_rd_err_first``, ``cp_seq_srch_rd_err_middle``,
       ``cp_seq_srch_rd_err_last``, ``cp_seq_srch_wr_err``
   * - ``test-top-search-abort``
     - Aborts swept over a search: an entry in code construction, in fetch
       and rate recovery, waiting for a slot, full, decoding, in traceback
       and with its record write started
     - ``cp_seq_srch_abort_construct``, ``cp_seq_srch_abort_fetch``,
       ``cp_seq_srch_abort_between``, ``cp_seq_srch_abort_full``,
       ``cp_seq_srch_abort_decode``, ``cp_seq_srch_abort_traceback``,
       ``cp_seq_srch_abort_record``

Build combinations
------------------

The six build combinations that do not ship (see the build parameters of the
interface specification) run one short job mix each, with memory latency,
stalls and reordering (``+test=jobs``). ``gen_jobs.py --build-mix`` writes
one job file per combination into ``build/tb/build_jobs``, with the status,
CRC flags and output that the model gives for that build. The jobs are drawn
once, so every combination runs the same descriptors and inputs, and each
file must only be run on its own build. A search line of the case list
(``op=search``) takes the fields of a search case list. The testbench takes the build from
its ``-G`` parameters.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
     - Cover points
   * - ``test-top-build-enc1-comb1-l4``, ``test-top-build-enc1-comb0-l8``,
       ``test-top-build-enc1-comb0-l4``, ``test-top-build-enc0-comb1-l8``,
       ``test-top-build-enc0-comb1-l4``, ``test-top-build-enc0-comb0-l8``
     - 34 jobs of ``build_mix.cases`` on four rings: decodes at L = 1, 2, 4
       and 8 (``INVALID`` where ``MAX_L`` = 4), four short-code decodes
       (one with L = 8, which every build runs, and one with E = 8,192),
       CRC6 with parity checks and
       CRC11, a decode that fails its CRC, one with several paths passing,
       segmented decodes at L = 4 and 8, DCI and broadcast encodes
       (``INVALID`` without the encoder), a first transmission that fails
       alone followed by an accumulate on the same context that passes, a
       first transmission at L = 8, an accumulate on an invalid context
       (``COMB_ERR``, or ``INVALID`` without the store), ten
       descriptors that every build rejects (two of them short-code
       decodes), and two searches: one at L = 4
       with a DCI and a noise-only entry, and one at L = 8 with ``FULL``.
       With the encoder both are checked as in Search job tests (the second
       is ``INVALID`` where ``MAX_L`` = 4), and without it both must
       complete ``INVALID`` with the checks of Searches in the small build
     - ``cp_val_enc_missing``, ``cp_val_comb_missing``, ``cp_val_dec_list``
       (counted in the shipped builds only)

Each of these runs in about 15 seconds. They are not part of
``make coverage``, which builds its testbench for the two shipped builds only.
Run on a build other than its own, a mix fails (the mix of
``enc1-comb1-l4`` on ``MAX_L`` = 8 gave 32 errors).

Options
-------

The testbench takes these plusargs:

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Meaning
   * - ``+test=NAME``
     - ``regs``, ``jobs``, ``reset``, ``fatal``, ``review``, ``latency``, ``load``, ``short_order``, ``abort_seg``, ``abort_sweep``
   * - ``+jobs=FILE``
     - Job file
   * - ``+jobs2=FILE``
     - A second job file. In ``+test=reset`` every job of it is traffic, also
       one that completes ``INVALID``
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
   * - ``+short_latency``
     - In ``+test=latency``, print the short-code jobs' ``CYCLES`` and the
       cycles from their last LLR beat to their payload write, and require a
       short-code decode at A = 11
   * - ``+sweep=enc|dec|decleaf|spill|decspill``, ``+sweep_step=N``,
       ``+sweep_fine=N``, ``+sweep_before=N``, ``+sweep_after=N``,
       ``+sweep_coarse=N``, ``+sweep_tolerance=N``, ``+sweep_orders=N``
     - Abort sweeps: the write swept, the spacing of the aborts, the window
       around the write, the allowed drift and the job orders of the
       segmented sweep
   * - ``+sweep=seg_held|seg_wait|rr_start|prefetch_enc|adapt|adapt_seg|adapt_comb``,
       ``+sweep_extra=N``, ``+sweep_window=N``, ``+sweep_only=NAME``
     - Directed aborts of sequencer states and the adaptive sweeps: the
       cycles that the slow region adds, the window swept at every cycle,
       and the one job swept

Simplified nodes
----------------

Two bound modules watch the node signals of ``ogc_dec`` (the unit
interfaces, section "Decoder"). They are compiled into the top-level
testbench, for ``make test`` and ``make coverage``, only when the RTL holds
``rtl/dec/ogc_dec_node.v``. ``dv/tb/top.mk`` then also defines
``OGC_NODE_CHECKERS``, and the latency test reads the monitor by
hierarchical name.

``ogc_cover_node`` holds the cover points below. It tells the four kinds
apart by ``nd_kind`` and keeps its own copy of the pending normalization M
of the decoder specification (section "Path metrics"). The copy is updated
from the live metrics before every metric step: a leaf (``leaf_valid``), a
rate-0 or repetition node (``nd_valid``), a split of a rate-1 or SPC node
(``sp_valid``) and the single step of such a node without splits
(``sp_zero``). The entry of a rate-1 or SPC node (``nd_valid`` with
``nd_kind`` 2 or 3) is no metric step. From M and the penalties of the step
(``nd_p0`` and ``nd_p1`` at a node, ``sp_keep`` and ``sp_flip`` at a split)
the module forms both candidate metrics of every live slot below L before
the clamp to 4,095. Two assertions check that copy:

* ``a_node_rate0_metric``: the cycle after a rate-0 node or a single step,
  the live mask is unchanged and every live slot holds
  ``sat12(PM - M + P)``, with P the node's P0 or the step's keep penalty.
* ``a_node_split_metric``: the cycle after a split's ``info_done``, the live
  mask equals ``info_live`` and every live slot holds the clamped keep or
  flip metric of its parent slot (``info_parent``).

A decode ends at an abort (``dec_abort``) or at the early stop of a search
entry (``verdict_valid`` with ``verdict_early``). Either restarts the
metrics and the live mask at the next edge, so a step in the cycle of the
end has no effect. Both assertions arm no check from a step or an
``info_done`` in the cycle of an end, and are off in the cycle of an end and
in a cycle with ``dec_start``. The copy of M restarts at a start and at an
end. For the same reason ``a_live_count``
and ``a_wide_entry_copy`` of ``ogc_dec_chk`` skip an ``info_done`` in the
cycle of an early stop, as their default disable skips one at an abort.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Condition
   * - ``cp_node_rate0_level``, ``cp_node_rep_level``
     - A rate-0 or repetition node step at each level 1 to 9 (bins ``t1``
       to ``t9``)
   * - ``cp_node_rate0_list``, ``cp_node_rep_list``
     - Either kind of node at each run-time L (bins ``l1`` to ``l8``). The
       small build reaches ``l1`` to ``l4``
   * - ``cp_node_left_level``
     - A node that is a left child (bit t of ``nd_index`` clear) at levels 5
       to 9, whose codeword becomes a stored partial sum
   * - ``cp_node_rep_tie``
     - A repetition node with ``nd_p0`` equal to ``nd_p1`` in a live slot
       below L
   * - ``cp_node_rep_both_saturate``
     - A repetition node whose two candidate metrics both reach 4,095 in a
       live slot below L
   * - ``cp_node_rate0_saturate``
     - A rate-0 node with a nonzero P0 that takes the metric of a live slot
       from below 4,095 to 4,095
   * - ``cp_node_rate1_level_list``
     - A rate-1 node entry at each level 1 to 4 and each run-time L (bins
       ``t1_l1`` to ``t4_l8``). The small build reaches ``l1`` to ``l4``
   * - ``cp_node_spc_level_list``
     - An SPC node entry at each level 2 to 4 and each run-time L (bins
       ``t2_l1`` to ``t4_l8``)
   * - ``cp_node_rate1_split_clone``, ``cp_node_spc_split_clone``
     - At L = 8, a split of a rate-1 or SPC node while a live slot holds a
       path cloned by an earlier split of the same node (``nc_entry`` of the
       slot is not the slot)
   * - ``cp_node_rate1_one_path``
     - A rate-1 node entered with one live path at L of 2 or more
   * - ``cp_node_split_tie``
     - A split whose clamped keep and flip metrics are equal in a live slot
       below L
   * - ``cp_node_rate1_single``, ``cp_node_spc_single``
     - The single step of a rate-1 or SPC node without splits (S = 0, at
       L = 1)
   * - ``cp_node_rows_at_step``
     - A decision step (information leaf, repetition node or split) while
       survivor rows of a rate-1 or SPC node still wait in the buffer
       (``rows_pending`` in the cycle of the step, three cycles before its
       ``info_done``)
   * - ``cp_node_leaf_job``
     - A decode start with ``dec_leaf`` set
   * - ``cp_node_step_at_stop``
     - A rate-0 step or a single step in the cycle of an early stop, which
       the metric assertions skip. Only where the search is built. The
       module counts these steps (``stop_steps``) for
       ``test-top-search-stop-step``

No UCI code has a simplified node at level 9. The root is never simplified,
so a level-9 node is a half of an N = 1,024 code, and the left half of every
such code holds at least two information leaves (510 and 511 at A = 54,
E = 584, the smallest count among the codes of N = 1,024). The bins ``t9``
are therefore excluded in ``dv/coverage/exclusions.txt``.

``ogc_node_mon`` times every node of a decode and prints, at each verdict,
one line per kind and level (``[node]``), one line per kind over all levels
and a total. For each node it counts:

* the cycles from the one in which its chunk 0 is in execute
  (``ex_node_first``) through the one with its ``nd_valid``, both included,
  as cycles to the step
* the cycles after ``nd_valid`` up to, not including, the next
  ``iss_valid``, as waiting (0 when the next operation issues in the step's
  cycle). For a rate-1 or SPC node this holds its splits and its commit.

For rate-1 and SPC nodes the lines also give the splits (``sp_valid``), the
single steps (``sp_zero``) and the commits (``nc_valid``). The total is the
count of cycles from ``dec_start`` to ``verdict_valid``, and the plain walk
is that total less the node cycles, so it holds every leaf, every operation
of a node that is not simplified and the issue of each node's operation.

The monitor asserts that a decode with ``LEAF`` has no ``ex_node``,
``nd_valid``, ``sp_valid``, ``sp_zero`` or ``nc_valid``
(``a_leaf_no_node``), that every ``nd_valid`` follows a chunk 0 of its decode
(``a_step_timed``), that splits and single steps come only inside a rate-1 or
SPC node (``a_split_in_node``), that the commit closes such a node with
``nc_spc`` of its kind (``a_commit_in_node``), and that the node commits
before the next ``nd_valid`` and before the verdict
(``a_commit_before_next``). The latency test checks that the monitor saw one
verdict for every decode record of the run, a node step before the verdict
of every decode without ``LEAF``, and a rate-1 or SPC commit in at least one
of them. Without the node datapath it prints that the node cycles are not
reported.

Decode latency by mode
~~~~~~~~~~~~~~~~~~~~~~

``make test-top-latency`` prints one ``[latency]`` line per job with its L,
its ``LEAF`` and its ``CYCLES``, and the node monitor's lines for each
decode. The targets hold at L = 8: 4,600 cycles in either mode, and 2,300
without ``LEAF`` (``test-top-latency-nodes``). The table gives the
``CYCLES`` of the latency code (N = 1,024, K = 512, SNR 2 dB).

.. list-table::
   :header-rows: 1

   * - L
     - ``CYCLES`` with ``LEAF``
     - ``CYCLES`` without ``LEAF``
     - Make target
   * - 1
     - 4,009
     - 1,040
     - ``test-top-latency``
   * - 2
     - 4,009
     - 1,288
     - ``test-top-latency``
   * - 4
     - 4,009
     - 1,700
     - ``test-top-latency``
   * - 8
     - 4,009
     - 2,232
     - ``test-top-latency``

Without ``LEAF`` the monitor splits these cycles by node kind as follows.
Rate-0 and repetition nodes take the same cycles at every L, and the plain
walk takes 480 cycles at every L.

.. list-table::
   :header-rows: 1

   * - L
     - Rate-0 (14 nodes)
     - Repetition (28 nodes)
     - Rate-1 (27 nodes)
     - SPC (26 nodes)
     - Make target
   * - 1
     - 77
     - 250
     - 136 (27 single steps)
     - 97 (26 single steps)
     - ``test-top-latency``
   * - 2
     - 77
     - 250
     - 232 (27 splits)
     - 249 (26 splits)
     - ``test-top-latency``
   * - 4
     - 77
     - 250
     - 436 (78 splits)
     - 457 (78 splits)
     - ``test-top-latency``
   * - 8
     - 77
     - 250
     - 760 (159 splits)
     - 665 (130 splits)
     - ``test-top-latency``

Measured figures
----------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - ``CYCLES`` of the N = 1,024, L = 8, K = 512 decode with ``LEAF``
     - 4,600
     - 4,009
     - ``test-top-latency``
   * - ``CYCLES`` of the N = 1,024, L = 8, K = 512 decode without ``LEAF``
     - 2,300
     - 2,232
     - ``test-top-latency-nodes``
   * - Last completion after the slot start, encodes and decodes on separate rings
     - 160,000
     - 67,896
     - ``test-top-load``
   * - Last completion after the slot start, 48 encodes ahead of 24 decodes on one ring
     - 160,000
     - 105,286
     - ``test-top-load``
   * - Last completion after the slot start, 24 adaptive decodes at L = 2 (6 retried) and 48 encodes
     - none set
     - 58,647
     - ``test-top-load``
   * - Last completion after the slot start, the whole mix: 48 encodes, 24 decodes at L = 8 with 64 short-code jobs between them, three 12-entry searches
     - 160,000
     - 94,529
     - ``test-top-load``
   * - Last completion after the slot start, small build: 24 decodes at L = 4 with 64 short-code jobs between them
     - 160,000
     - 55,698
     - ``test-top-load-small``
   * - ``CYCLES`` of a short-code decode at A = 11 (the same for every E)
     - 300
     - 268
     - ``test-top-latency``
   * - Cycles from the last LLR beat of that job at the master port to its payload write address
     - none set
     - 275
     - ``test-top-latency``

   * - ``CYCLES`` of one search entry, N = 512 (AL 8), K = 164, L = 8, with and without ``FULL``
     - none set
     - 974 and 974
     - ``test-top-search-cycles``
   * - ``CYCLES`` of one search entry, N = 512 (AL 8), K = 64, L = 8, with and without ``FULL``
     - none set
     - 586 and 586
     - ``test-top-search-cycles``
   * - Mean ``CYCLES`` of a noise-only entry (AL 1 to 16, A 40 and 100), early termination and ``FULL``, L = 1
     - none set
     - 286.5 and 341.9
     - ``test-top-search-cycles``
   * - The same at L = 2
     - none set
     - 338.9 and 410.7
     - ``test-top-search-cycles``
   * - The same at L = 4
     - none set
     - 443.9 and 508.1
     - ``test-top-search-cycles``
   * - The same at L = 8
     - none set
     - 535.8 and 601.0
     - ``test-top-search-cycles``
   * - Last completion after the slot start, with three 12-entry searches at L = 8 on a ring of their own
     - 160,000
     - 92,033
     - ``test-top-load``
   * - Last completion after the slot start, with the three searches behind the encodes and decodes on one ring
     - 160,000
     - 129,470
     - ``test-top-load``

The search figures come from ``test-top-search-cycles``, whose records are
all checked against the model. The load test simulates its five slots in well under a minute, so it
runs in CI. The figures are those of the named targets on this revision, with
simplified nodes.

Soak runs
---------

``make soak`` runs the abort, error, reset and load tests on more seeds than CI
does, outside CI: ``test-top-abort``, ``test-top-abort-dec``, the output
sweeps, ``test-top-abort-fetch``, ``test-top-errors``, ``test-top-reset``,
``test-top-load``, the adaptive decode mixes ``test-top-adapt``, the
adaptive abort sweeps ``test-top-abort-adapt``, ``test-top-abort-adapt-seg``
and ``test-top-abort-adapt-comb``, the completion-record error rounds
``test-top-fatal-next`` and last the segmented sweep, each on both
builds where the test has a small-build target, with the plusargs of its CI target and seeds 301
to 320. The seed sets the random start state, the memory model's stalls and the
testbench's choices. The rules are in ``dv/tb/top_soak.mk``, and you can set
``SOAK_TESTS``, ``SOAK_SEEDS`` and ``SOAK_TIMEOUT`` (seconds, 3,600 by default)
on the command line. Run it with ``make -j3 soak``. Each run leaves its log in
``build/soak/<test>-seed<n>.log``, and ``dv/scripts/soak_summary.sh`` prints
one verdict line per test and seed and a total. A run that crashes, hits the
wall-clock limit, stops at the testbench's cycle watchdog or leaves no verdict
counts as failed, and the target fails if any run failed.

Coverage build
--------------

``make build/coverage/default/Vtb_top`` (or ``small``) builds the same
testbench with Verilator, as ``make coverage`` does for each build. It takes
the plusargs above. Start it with
``+verilator+rand+reset+2`` for a random start state, and with
``+verilator+error+limit+N`` so that the first failed assertion does not stop
the run.

Netlist build
-------------

``make signoff-gate-default`` and ``make signoff-gate-small`` run the same
testbench on the synthesized netlist of each build, and
``signoff-gate-routed-default`` and ``signoff-gate-routed-small`` on the routed
ones. ``OGC_NETLIST`` is defined, so that the netlist is instantiated without
parameters. The test runs the jobs of ``gate_mix.txt`` (decodes at every L, a
CRC failure, DCI and broadcast encodes, a short-code decode at A = 11, and
one search of two entries at L = 4, a DCI and a noise-only entry) with the memory stalls of the other job
tests, from X rather than from a random start. In the small build the
encodes and the search complete ``INVALID``. ``make test-top-gate-mix`` and
``make test-top-gate-mix-small`` run the same job file on the RTL with the
seeds of the netlist runs. Only ``ogc_top_chk`` and
``ogc_axi_chk`` are bound (``dv/gate/ogc_gate_binds.sv``). The reset test of
the netlists is described in ``syn/README.rst``, section Netlist sign-off.

Limits
------

The testbench cannot see the cycle in which a counter increments, so the rule
that a clear applied in the same cycle leaves the counter at 1 is not checked.
Counter saturation at 2^32 - 1 is not reached. A ``COMB_TIMEOUT`` of 0xFFFF,
under which no context ever expires, is not run, because it takes 2^16 ticks
per context. The byte layout of the stored sums in memory is not checked,
because the interface specification does not give it. An input (LLR) read error
on a combining job is not injected, because whether it frees the context
depends on whether the prefetch had started.

Search job tests
----------------

These tests run search jobs (opcode 4) through the whole block. The search
is built only with the encoder, so in the default build they check the
search itself, and in the small build the same job streams check that every
search completes ``INVALID`` (see Searches in the small build). Their
procedures are in ``dv/tb/tb_top_search_tests.svh`` and their make targets in
``dv/tb/top_search.mk``. The writer
``dv/model/gen_search_jobs.py`` reads the case lists
``dv/tests/cases/search_*.srch`` and writes ``build/tb/jobs/search_*.jobs``.
A case line gives the list size, the sizes ``A0`` and ``A1``, the RNTIs and
the entries, each as ``CCE:AL:SEL``, optionally followed by a DCI label and
the index of the RNTI it is sent with (``x`` for an RNTI outside the list).
A labelled entry places that DCI, with its own level and size, in the CORESET
buffer at its first CCE, over noise LLRs of standard deviation 40. A case
with ``twin_full=1`` is written a second time with ``FULL`` set, and the
model's records of the two must be the same.

py3gpp's rate matching only repeats, so it can encode a DCI only where E is
at least N = 512, at AL 8 and 16. There the writer takes py3gpp's bits and
fails when the model's encoder gives other bits. At AL 1, 2 and 4 the model's
encoder gives the bits, and ``test-top-search-loop`` checks those levels
against the block's own encoder. The writer also fails when the model's
``INVALID`` verdict of a search descriptor disagrees with the rules of the
interface specification, which it applies itself, and when a noiseless DCI
sent with one of the job's RNTIs is not a hit in the model with its payload.

A search job file gives all 16 descriptor words (the testbench fills words 4
to 7), the hit records as the expected output, ``expect_word3`` (``HITS`` and
``EARLY``) and ``expect_entries``, one letter per entry: ``h`` a hit, ``e``
a miss that stopped early and ``m`` a miss at the last leaf. For every record
of a search the testbench checks:

* the status, the tag, ``CRC0``, ``CRC1``, ``SEG``, ``RETRY0`` and ``RETRY1``
  0, and the reserved bits of words 1 and 3;
* ``HITS`` and ``EARLY`` by status: those of the model after ``OK`` and
  ``WRITE_ERR``, those of the entries before the failing one after
  ``READ_ERR``, and after ``ABORTED`` at most those of the model, with
  ``EARLY`` at least the early stops before the entry of the last record;
* ``CYCLES`` nonzero when an entry was decoded, 0 when none was, and at most
  ``expect_cycles_max`` where the job file gives it;
* the first ``HITS`` records byte for byte at ``OUT_ADDR + 32 h``, and the 16
  guard bytes below and every byte above them as they were, up to 32
  ``NENT`` + 16 bytes. After a write error the bytes of the records whose
  beats meet the failing range are not compared;
* in runs that hold a search, ``CNT_SRCH_ENT``, ``CNT_SRCH_EARLY`` and
  ``CNT_SRCH_HIT`` against the sums of the records, with up to the model's
  counts of each aborted search on top.

A read error is planned on the bytes of one entry, and the testbench takes
the first entry whose 16-byte beats meet that range as the failing one. A
write error is planned on the 32 bytes of one record. Both rules assume that
an entry reads only the beats of its own LLRs and a record writes only the
beats of its own bytes. The LLR reads are checked as ID 1 bursts and the
record writes as ID 3 bursts.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
     - Cover points
   * - ``test-top-search``
     - ``search_loopback.srch``: noiseless and noisy DCIs at every level with
       A from 12 to 140, one to four RNTIs with hits on each index, an RNTI
       given twice, and DCIs sent with an RNTI outside the list (misses), at
       L = 1, 2, 4 and 8 and with ``LEAF``. ``search_nested.srch``: a DCI at
       AL 16 read by AL 16 and AL 8 at CCE 0 (both hit), AL 8 at CCE 8 and
       smaller levels inside it, and one AL 8 DCI read by four repeated
       entries. ``search_noise.srch``: noise-only entries at every L.
       ``search_invalid.srch``: every ``INVALID`` rule of opcode 4 (``NENT``
       0 and 15, ``NRNTI`` 0, 5 and 7, ``ALC`` 5 and 7 on entry 0 and 1, CCE
       + AL past 128, A0 11 and 0, A1 141, A + 24 > 108 at AL 1, L = 8 on
       the small build) and the valid boundaries beside them (an unselected
       size of 0, entries past ``NENT``, A = 84 at AL 1, CCE 127 at AL 1,
       ``NRNTI`` 1 of four given). Every list with and without ``FULL``
     - ``cp_search_hit_rnti0``, ``cp_search_hit_rnti1``,
       ``cp_search_hit_rnti2``, ``cp_search_hit_rnti3``,
       ``cp_search_nrnti1``, ``cp_search_nrnti2``, ``cp_search_nrnti3``,
       ``cp_search_nrnti4``, ``cp_search_nent14``, ``cp_search_early``
   * - ``test-top-search-small``
     - The job stream of ``test-top-search``, every search ``INVALID`` with
       the checks of Searches in the small build below
     - None
   * - ``test-top-search-mixed``
     - 14 entries of both sizes at every level, half of them holding DCIs,
       at L = 1, 2, 4 and 8, with and without ``LEAF`` and ``FULL``, and A =
       140 at AL 8 and 16 with L = 8 (the case of design-review finding 27)
     - ``cp_search_nent14``
   * - ``test-top-search-mixed-small``
     - The 14-entry searches of ``test-top-search-mixed``, every one
       ``INVALID``
     - None
   * - ``test-top-search-loop``
     - Default build. Each DCI of ``search_loop.srch`` is first encoded by a
       DCI encode job of the block (checked against the model), and the
       testbench writes that job's output bits into the CORESET buffer as
       LLRs of magnitude 100, then runs the search: every level, A from 12
       to 140, one, two and four RNTIs, a wrong RNTI, and L = 1 with
       ``LEAF``
     - None
   * - ``test-top-search-errors``
     - For each list of ``search_errors.srch`` (four to six entries, hits
       and misses, a CCE apart), one run with a read error on each entry in
       turn, which must complete ``READ_ERR`` with the records of the
       entries before it and nothing else (design-review finding 30), and
       one run with a write error on each hit record, which must complete
       ``WRITE_ERR`` with every other record written and ``HITS`` counting
       all of them
     - None
   * - ``test-top-search-errors-small``
     - The same lists, each run alone once per entry with an error armed on
       that entry's LLRs and once per record slot with an error armed on its
       32 bytes. Every run must complete ``INVALID`` and no burst may meet an
       armed error, so the error counters stay 0
     - None
   * - ``test-top-search-abort``
     - Each list of ``search_errors.srch`` is run once to measure it, then
       aborted at 25 points spread from its doorbell to past its record.
       Each abort found must leave only whole records of the first ``HITS``
       hits, and each job exactly one record. The run fails unless some
       aborts find the job and some come too late
     - None
   * - ``test-top-search-abort-small``
     - The same sweep over the same lists, each of which completes
       ``INVALID``. An abort found must give ``ABORTED`` with nothing
       written, one not found ``INVALID``, and the run fails unless some
       aborts find the job and some come too late
     - None
   * - ``test-top-search-reset``
     - The reset test of ``test-top-reset`` on 16 random searches, so the
       resets land in the middle of searches
     - None
   * - ``test-top-search-reset-small``
     - The reset test with the 16 random searches, all ``INVALID``, as the
       traffic (``+jobs2``), so the resets land among their descriptor reads
       and record writes
     - None
   * - ``test-top-search-mix``
     - 16 random searches (1 to 14 entries, one to four RNTIs, random
       levels, sizes, L, ``LEAF`` and ``FULL``, 40% of the entries holding
       DCIs at Es/N0 of 2 to 8 dB) beside the random decodes, short-code
       jobs and encodes, spread over the rings with memory stalls
     - None
   * - ``test-top-search-mix-small``
     - The 16 random searches, all ``INVALID``, beside the random decodes
       and short-code jobs
     - None
   * - ``test-top-search-errmix``
     - The random searches and encodes with random read, write and
       descriptor errors
     - None
   * - ``test-top-search-abortmix``
     - The random searches and decodes with random aborts and ring toggles
     - None
   * - ``test-top-search-cycles``
     - Figures: the searches of ``search_figures.srch`` one at a time. Prints
       ``CYCLES`` of one entry at N = 512 (AL 8) with K = 164 and K = 64,
       with and without ``FULL``, and the mean ``CYCLES`` per entry of 14
       noise-only entries at AL 1 to 16 at L = 1, 2, 4 and 8, with and
       without ``FULL``. Every record is checked as above, and
       ``LAST_DEC_CYCLES`` after each search must equal ``CYCLES`` when it
       has one entry, and be nonzero and below ``CYCLES`` otherwise
     - None
   * - ``test-top-search-stop-step``
     - Default build. The four lists of ``search_stop_step.srch`` (L = 1,
       seven entries, two DCIs for the first of three RNTIs, five noise
       entries), one at a time with fixed memory latency. Each completes
       ``OK`` with every record, ``HITS`` and ``EARLY`` equal to the model's,
       and each must have at least one single step in the cycle of an early
       stop, as the node checker counts them
     - ``cp_node_step_at_stop``

``test-top-load`` also runs three random searches of 12 entries at L = 8
(``search_load.jobs``: mixed levels, both sizes, some entries holding DCIs)
in two more timed slots after the two slots of decodes and encodes alone: on
a ring of their own beside the decodes and the encodes, and behind them on
one ring. The soak list takes the search mixes,
the error, abort and reset tests.

Searches in the small build
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Without the encoder the model gives ``INVALID`` for every search descriptor,
whatever its other fields hold, so the writers put each search that the
default build runs into the job file twice: under ``build default`` with its
records and under ``build small`` with status ``INVALID``, no output,
``expect_word3 00000000`` and no entry outcomes. The testbench checks such a
job as one that never decodes:

* the record: status ``INVALID``, the job's tag, ring and index, ``CRC0``,
  ``CRC1``, ``SEG``, ``RETRY0`` and ``RETRY1`` 0, ``CYCLES`` 0 and word 3 0;
* no access to the job's data: the master port monitor fails any burst that
  touches the CORESET buffer or the output buffer of the job, from the moment
  the buffers are placed, and any burst outside every buffer;
* the output buffer and the guard bytes around it (32 ``NENT`` + 16 bytes)
  keep their random fill pattern;
* the counters at the end of each run that holds a search job of 16 words
  (every run of these tests and of the build mixes without the encoder):
  ``CNT_STATUS`` of every status
  against the records, ``CNT_SRCH_ENT``, ``CNT_SRCH_EARLY`` and
  ``CNT_SRCH_HIT`` 0 before and after a write of a nonzero value, and
  ``CNT_FETCH_ERR``, ``CNT_RD_ERR`` and ``CNT_WR_ERR`` equal to the
  descriptor reads, read bursts and write bursts that the monitor saw
  answered with an error since the last reset.

An abort of such a job follows the Abort section of the interface
specification. Found while the job is still in its ring or waiting, it
completes ``ABORTED`` with word 3 0, ``CYCLES`` 0 and the output buffer as it
was. Once the job has been found invalid it has finished, so the abort
reports "not found" and the job completes ``INVALID``. The testbench accepts
either, as long as the record agrees with what the abort reported.

Short-code tests
----------------

These tests run short-code decodes (A from 1 to 11) through the whole block
in both builds, because the short codes are part of both. Their make targets
are in ``dv/tb/top_short.mk`` and the order test in
``dv/tb/tb_top_short_tests.svh``. A case line of a short-code decode takes
``qm`` (default 1), and the model writes its input from a random payload as
the reference model document describes, with ``expect_word3`` and
``expect_cycles_max 300``. The records are checked as How a job is checked
gives. The case lists sit in ``dv/tests/cases``: ``short_codes.txt``,
``short_invalid.steps`` and ``short_order.txt``.

At E = A the block code does not tell every payload apart, so at A = 6 and
9 with E = A and at A = 11 with E = 16 the model's decision is the tie rule's
lowest payload, not the one sent. These cases stay in the list, because the
rule is the specification's. Every other case of ``short_codes.txt`` decodes
the payload that was sent.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
     - Cover points
   * - ``test-top-short-codes``, ``test-top-short-codes-small``
     - ``short_codes.txt``, 159 jobs, most at Es/N0 of 8 dB, over four rings with
       latency, stalls and reordering: A = 1 and 2 at every ``QM`` with E of
       1 (or 2) to 1,024, A = 3 to 11 with E = A, 16, 31, 32, 33, 64, 100
       and 1,024, ``SCALE`` from 0 to 7 wherever the shifted sums
       stay above the saturation level, E = 8,192 with full-scale LLRs at
       P = 1, 3, 8, 24 and 32, every LLR at full scale against the sent
       bits at A = 1 with E = 40, A = 2 with E = 97 and A = 11 with
       E = 1,025 (the sums that a 13-bit accumulator would wrap), all-zero
       LLRs at A = 1, 2 and 11 (every
       payload ties), and the fields that a short-code decode ignores:
       L = 1, 2, 4 and 8 (L = 8 is above ``MAX_L`` in the small build, and
       every case without ``L`` has it), ``IBIL`` 0 and 1, ``LEAF``,
       ``ADAPT``, ``COMB_CTX`` with ``COMB_OP`` 0, and ``QM`` of 0, 3, 5
       and 15 at A of 3 or more. Each completes ``OK`` with the model's
       payload and word 3. The log gives ``CYCLES`` for each A
     - None of their own. The cover points of the short-code decoder are
       counted by its unit test
   * - ``test-top-short-invalid``, ``test-top-short-invalid-small``
     - ``short_invalid.steps``: a polar first transmission that fails keeps
       context 3, and contexts 3 and 4 are read. Then every ``INVALID``
       rule of short codes: E below A and E = 0 at A = 1, 2, 3, 6, 7 and
       11, E of 8,193 and 16,383, ``QM`` of 0, 3, 5, 7 and 9 to 15 at A = 1 and 2, and
       ``COMB_OP`` 1, 2 and 3 on context 3, on the free context 4 and on
       contexts 0 and 31, with a short job with ``COMB_CTX`` 3 and
       ``COMB_OP`` 0 that decodes, and the polar accumulate of the
       design-review case (A = 12, E = 36) on context 4, which must complete
       ``COMB_ERR`` because no short job made the context valid. Contexts
       3, 4, 0 and 31 are read again, and an accumulate on context 3 must
       combine with the sums of the first transmission and pass with its
       payload. Each invalid job must cause no burst. In the small build
       every combining job completes ``INVALID`` and the contexts read 0
     - None
   * - ``test-top-short-order``, ``test-top-short-order-small``
     - ``short_order.txt``, 22 jobs posted at once with one doorbell per
       ring (``+test=short_order``, memory latency 30 cycles, 10 % stalls):
       on ring 0 a short job behind a long polar decode (A = 501,
       E = 1,024, L = 4), a short job with E = 8,192 ahead of a polar
       decode, and a short job behind a segmented decode; on the other rings
       short jobs between polar decodes, a DCI encode and a search (these
       two ``INVALID`` in the small build). Besides the record checks, the
       first LLR read of every short job that decided must come after the
       last LLR read of each decode before it on its ring, and the short job
       behind the long decode must write its payload before that decode
       writes its own, so that the case of a short job finishing during an
       earlier decode held. The log counts short jobs that wrote their
       payload, or got their record, before an earlier polar decode of
       another ring, which the specification allows and does not require
     - ``cp_seq_short_overtake``, ``cp_seq_short_wait_front``,
       ``cp_seq_polar_wait_short``
   * - ``test-top-load-small``
     - The small build's slot: the 24 decodes at L = 4 (A = 501, E = 1,024)
       with the 64 short-code jobs of the load list spread between them on
       ring 1, posted at once with 200-cycle memory latency and 20 % stalls.
       Every job must complete, correct, within 160,000 cycles
     - None

Short-code jobs also run in ``test-top-load`` (the whole mix), in
``test-top-latency`` (A = 11), in the random mixes (``test-top-dec-mix``,
``test-top-enc-mix``, ``test-top-mix-small``, ``test-top-search-mix`` and
its small twin), in the mixes of the build combinations and in the gate-level
mix.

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
     - ``cp_queue_abort_in_sweep``, ``cp_queue_doorbell_in_sweep``,
       ``cp_queue_bits_across_reset``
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
     - ``cp_queue_abort_beside_fetch``, ``cp_queue_ring_wrap``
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
     - ``cp_cnt_fetch_err_two``, ``cp_cnt_cpl_beside_err``
   * - ``test-top-dma``, ``test-top-dma-small``
     - Three passes of 32 decodes and 32 encodes with inputs and outputs at
       every byte offset from 0 to 15 and lengths that end anywhere in a
       word, posted at once on four rings: without stalls in order (read
       beats back to back), without stalls reordered between IDs, and with
       30-cycle latency, 30% stalls and reordering. Outputs match the model,
       every byte around them and every input is unchanged. The test fails
       if no read beat came right behind one of its own burst, or if no
       beats of two IDs interleaved.
     - ``cp_dma_in_offset``, ``cp_dma_out_offset``, ``cp_dma_e8192``,
       ``cp_dma_read_back_to_back``, ``cp_dma_read_interleave``
   * - ``test-top-fatal-next``, ``test-top-fatal-next-small``
     - Six rounds, each from a reset, of eight short jobs on each of the four
       rings (invalid descriptors first, then some all-zero decodes) with
       memory latency between 120 and 240 cycles, so that finished jobs
       wait for their records. The write of record k (k = 0, 1, 2, 4, 7 and
       11) is answered with ``SLVERR`` or ``DECERR`` in turn. At least k + 2
       invalid descriptors must have arrived 32 cycles before that response,
       or the round fails. A doorbell is then rung on a halted ring. For
       4,000 cycles after the error no completion-record write may be
       accepted. Then ``FATAL``, interrupt bit 5, ``RING_STATUS`` bit 1 of
       every ring, ``CQ_PROD`` = k, records 0 to k - 1 against their jobs,
       every completion-ring slot from k on still holding its fill pattern,
       and ``RING_CONS`` of each ring at its oldest job without a record.
       A reset with a doorbell in its first cycle and 16 mixed jobs on the
       four rings follow, with ``FATAL`` and ``RING_STATUS`` clear and the
       status counters matching the records. The log counts the
       descriptor reads that start after the error response.
     - ``cp_fatal``
   * - ``test-top-fatal-halt``
     - The rounds of ``test-top-fatal-next`` with ``+fatal_halt_fetch``,
       which also fails a round in which more than four descriptor reads
       start after the error response (the limit of the interface
       specification, Errors).
     - ``cp_fatal``
   * - ``test-jobq``, ``test-jobq-small``
     - The job-queue unit testbench, with ``ogc_regs`` beside it. Among its
       cases: ``ADAPT`` and ``LEAF`` carried to the decoder on every
       dispatch, encodes with ``LEAF`` set that complete as without it,
       ``RETRY0`` and ``RETRY1`` kept or cleared with the CRC flags for every
       status, a completion-record write answered with an error while later
       records are ready (no further record command, ``CQ_PROD`` at the
       failed record), and ``CNT_RETRY`` counting retries that meet a completion,
       runs of completions and a clear in the same cycle, and saturating.
       Aborts found while a polar decode, a short-code decode and, with the
       encoder, an encode are each offered to an engine that holds its ready
       low, after which no engine takes the job.
       Search jobs: every ``INVALID`` rule of opcode 4 at its boundary
       (``NENT`` 14 and 15, ``NRNTI`` 0, 4 and 5, ``ALC`` 4, 5 and 7,
       ``CCE`` 127 at AL 1 and 2 and 112 and 113 at AL 16, A 84 and 85 at AL
       1, A 12, 11, 140 and 141 through ``A1``, a bad entry at ``NENT`` - 1
       and at ``NENT`` in both entry beats, sizes that no entry selects),
       each expected status also written out from the specification, the
       search fields of every dispatch, entries read back in random cycles
       and checked against the descriptor, ``HITS`` and ``EARLY`` in word 3
       with every engine status and after aborts of a waiting and a running
       search, searches never held behind busy contexts, and the three
       search counters beside completions and retries, cleared in the cycle
       of an event, saturating and in the sweep after reset. In the small
       build, valid and invalid searches between decodes complete
       ``INVALID`` without a dispatch or a data access, and the search
       counters read 0 and ignore writes. L above ``MAX_L`` has its cover
       point ``cp_val_srch_list`` only in a build with the encoder and
       ``MAX_L`` below 8, which neither shipped build is, so no run of
       ``make coverage`` has it.
     - ``cp_cnt_retry_beside_cpl``, ``cp_cnt_retry_clear_same``,
       ``cp_cnt_retry_held_clear``, ``cp_val_srch_nent_zero``,
       ``cp_val_srch_nent_over``, ``cp_val_srch_nrnti_zero``,
       ``cp_val_srch_nrnti_over``, ``cp_val_srch_alc``, ``cp_val_srch_cce``,
       ``cp_val_srch_size``, ``cp_val_srch_al1``, ``cp_val_srch_beyond_nent``,
       ``cp_val_srch_size_unselected``, ``cp_cnt_srch_beside_cpl``,
       ``cp_cnt_srch_ent_clear_same``, ``cp_cnt_srch_early_clear_same``,
       ``cp_cnt_srch_hit_clear_same``, ``cp_cnt_srch_hit_held_clear``,
       ``cp_val_srch_missing``
   * - ``test-regs-header``
     - Compiles ``sw/ogc_regs.h`` with the C compiler into a program that
       prints every value, every helper at every ring, counter and context
       index, and the sizes and offsets of the record structures, and
       compares each with ``rtl/ogc_defines.vh``. A name in one file with no
       counterpart in the other fails unless the script lists it with its
       reason. Header values with no define are checked against the register
       and record tables of the interface specification.
     - none, the script compares every name of the header itself

In the small build the encodes of ``test-top-dma-small`` complete
``INVALID``, so only decode buffers are moved there.

Every top-level test also checks that the block has at most one
completion-record write open. A write of ID 0 that is offered while an
earlier write of ID 0 has no response yet fails the test, and so does one
offered in the cycle of that response. Only the job queues use ID 0, and
their only writes are completion records, so the writes of other clients
never count. The check is an ``always`` block of
``dv/tb/tb_top_queue_tests.svh`` and reports through the testbench's error
count.

The specification does not say whether an abort finds a job that has finished
and waits to complete in index order. In ``test-top-queue-word`` the block
answers "not found" for such a job and completes it normally (an invalid
descriptor read 40 cycles before its abort, for example). The tests accept
either answer for a job whose descriptor has been read, and the word test
counts these answers in its log.

Short-code aborts, errors and resets
------------------------------------

These tests abort, fail and reset short-code jobs at the top level, alone
and beside polar decodes, in both builds. They run as ``+test=abort_sweep``
with ``+sweep=short``, ``short_errors`` or ``short_reset``, with their
procedures at the end of ``dv/tb/tb_top_abort_tests.svh``, their make targets
in ``dv/tb/top_short_abort.mk`` and their jobs in
``dv/tests/cases/abort_short.txt``: A = 1 with ``QM`` 4 and E = 16, A = 2
with ``QM`` 6 and E = 64, A = 3 with E = 100, A = 7 with E = 256, A = 11 with
E = 1,024 and with E = 8,192, all at L = 8 (above ``MAX_L`` in the small
build, which a short-code decode ignores), a polar decode (A = 100, E = 280,
L = 4) and an invalid descriptor. The memory answers after 30 cycles, with
20 % stalls and reordering. Beside the record checks of How a job is
checked, each test checks the records as the master port carries them.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``test-top-abort-sweep-short``, ``test-top-abort-sweep-short-small``
     - Seven runs on ring 0, each swept with one abort of its short-code
       job: A = 1 alone, A = 2 behind the polar decode, A = 3 alone, A = 7
       ahead of the polar decode, A = 11 alone with E = 1,024 and with
       E = 8,192, and A = 3 between two polar decodes. The abort is offered
       every 16th cycle from the doorbell to 32 cycles past the last record
       (``+sweep_step``), every cycle from 24 cycles before the first LLR
       read to 4 after it (``+sweep_before``, ``+sweep_fine``) and every
       cycle within 4 of the descriptor read's last beat, the last LLR beat,
       the payload write's address and its response.
   * - ``test-top-errors-short``, ``test-top-errors-short-small``
     - Each short-code job first alone, then with a read error at its first,
       a middle and its last input byte and with its payload write answered
       with an error, ``SLVERR`` and ``DECERR`` in turn. The failing job is
       posted ahead of or behind the polar decode, with another short-code
       job behind both on the same doorbell.
   * - ``test-top-reset-short``, ``test-top-reset-short-small``
     - A reset after the first input beat of a short-code job, half its
       ``CYCLES`` after the last beat, and after the address of its payload
       write, for each job with 64 LLRs or more, alone or behind the polar
       decode. After each reset a register read and a doorbell come in the
       first cycle, and the short-code job, the polar decode and another
       short-code job run on fresh rings.

The sweep repeats its jobs at the same buffers and ring slots, and the
memory's stalls restart from the run's seed at every doorbell, so a run
without abort gives the cycle of every port event and every later run must
show the events before its abort at the same cycles. The testbench takes
the cycle in which the register port accepts the write to ``ABORT_REQ`` and
places it in a phase of the short-code job: in the ring (before the
descriptor read has returned), in the table, in the input read, between the
last LLR beat and the payload write, during the payload write, and after its
response. The interface specification gives no latency for an abort to take
effect, so the rules below leave a margin of 16 cycles (``+sweep_margin``)
around the port events:

* an abort taken before the payload write's address must be found, and one
  taken more than the margin after its response must be not found, whether
  the job waits for a polar decode ahead of it or has written its record;
* a found abort must complete ``ABORTED`` with word 3 0 and ``CRC0``,
  ``CRC1``, ``SEG``, ``RETRY0`` and ``RETRY1`` 0, with ``CYCLES`` 0 when it
  was taken more than the margin before the last LLR beat, with the output
  unchanged when taken more than the margin before the payload write, and
  with the whole payload when taken at or after its address;
* a job not found must complete ``OK`` with its payload, word 3 and
  ``CYCLES`` as without abort;
* every run writes one record per job, and the polar decodes complete as
  the job file gives them;
* ``CNT_SHORT`` rises by one for a decision, by none for an abort taken more
  than the margin before the last LLR beat, and by one when the aborted job
  left its whole payload;
* ``LAST_DEC_CYCLES`` ends at the ``CYCLES`` of the last polar decode of the
  run, or as it was in a run without one.

The sweep takes 797 aborts and 752,374 cycles on the default build and 799
aborts and 756,896 cycles on the small build, 8 and 5 seconds in the
simulator of ``make test``. On the default build 81 aborts were taken in
the ring, 152 in the table, 127 in the input read, 96 between the last LLR
beat and the payload write and 80 during the payload write, every one found,
and 261 after its response, of which 7 (within the margin) were found.
Found aborts left the output unchanged 439 times and whole 102 times.

The sweep fails unless aborts were found in each of the first five phases,
one was not found after the payload write's response, and one left the
whole payload. It also counts the conditions of the cover points of
``ogc_rmd_chk`` and fails unless ``cp_rmd_abort_read``,
``cp_rmd_abort_decide`` and ``cp_rmd_abort_write`` held. No abort of the
sweep reached ``cp_rmd_abort_cmd`` (the decoder holding its job with its
read command not yet taken), even with every cycle before the first LLR
read tried, so that point is only reported. ``+sweep_only=N`` runs the Nth
job list alone and ``+sweep_at=N`` one offset. The error test requires
``READ_ERR`` with word 3 and ``CYCLES`` 0 and no write to the output buffer,
``WRITE_ERR`` with the ``CYCLES`` and word 3 of the run without error, the
rise of ``CNT_RD_ERR`` and ``CNT_WR_ERR`` by the bursts that the port
answered with an error, ``CNT_SHORT`` rising by the decisions of the run
(the failed read's job makes none), ``LAST_DEC_CYCLES`` at the polar
decode's ``CYCLES``, and ``cp_rmd_read_err`` and ``cp_rmd_write_err``. The
reset test requires that each reset landed where it was aimed for at least
one job, ``CNT_SHORT`` 0 after the reset and 2 after the jobs behind it.

``make coverage`` runs the sweep every 128th cycle, every cycle from 4
before the first LLR read and within one of the port events
(``top-abort-sweep-short-coarse`` and ``top-abort-sweep-short-coarse-small``)
in place of the full sweeps. With these plusargs the simulator of ``make
test`` took 229 aborts and 213,752 cycles on the default build and 226 and
211,344 on the small build, and both passed. They have not been run in the
coverage build. The
18 short-code jobs of ``abort_short_mix.txt`` (every A and ``QM``, E from 1
to 8,192, one of random LLRs) also run in ``test-top-abort``,
``test-top-abort-dec``, ``test-top-abort-fetch`` and its small twin, and
after the zero codewords in ``test-top-reset`` and its small twin. The six
targets above and ``test-top-short-codes``, ``test-top-short-invalid`` and
``test-top-short-order`` with their small twins are in the soak list.

Abort of a segmented job
------------------------

``test-top-abort-seg`` aborts a segmented job while the other channel-buffer
slot holds a plain decode, and sweeps the time of the abort. The bound
checker ``ogc_seq_chk`` has one cover point for each pair of states that the
two codewords of the job can be in when the abort reaches the sequencer.
The first codeword is in code construction, in rate recovery (which here
includes the context check of a combining job), full, decoding, in traceback
or held as a payload in ``ogc_rrec_join``. The second codeword is not
claimed, claimed and filling, full or decoding.

.. list-table:: Cover points of test-top-abort-seg
   :header-rows: 1

   * - Cover point
     - First codeword
     - Second codeword
   * - ``c_abort_seg_cc_none``
     - Code construction
     - Not claimed
   * - ``c_abort_seg_rr_none``
     - Rate recovery
     - Not claimed
   * - ``c_abort_seg_full_none``
     - Full
     - Not claimed (the plain decode holds the other slot)
   * - ``c_abort_seg_full_fill``
     - Full
     - Claimed and filling
   * - ``c_abort_seg_full_full``
     - Full
     - Full
   * - ``c_abort_seg_dec_fill``
     - Decoding
     - Claimed and filling
   * - ``c_abort_seg_dec_full``
     - Decoding
     - Full
   * - ``c_abort_seg_tb_fill``
     - Traceback
     - Claimed and filling
   * - ``c_abort_seg_tb_full``
     - Traceback
     - Full
   * - ``c_abort_seg_held_fill``
     - Payload held
     - Claimed and filling
   * - ``c_abort_seg_held_full``
     - Payload held
     - Full
   * - ``c_abort_seg_held_dec``
     - Payload held
     - Decoding

The other twelve pairs cannot occur, for these reasons:

* While the first codeword is in code construction or rate recovery, the
  front end works on it and has claimed no slot for the second, so the
  second is not filling, full or decoding (six pairs).
* The second codeword turns full after its first and is marked younger, and
  the back end decodes the older of two full slots first, so the second does
  not decode while the first is full (one pair).
* The decoder is busy from the start of the first codeword to the end of its
  traceback, so the second does not decode then (two pairs).
* The second codeword claims the next free slot once the first is full. The
  other slot is free at the latest when the first starts to decode, because
  every older job has then decoded or been skipped, so the second is claimed
  by then and is never unclaimed while the first decodes, traces back or is
  held (three pairs).

``make coverage`` leaves ``test-top-abort-seg`` out for its length. It
counts these twelve points from ``test-top-abort-held`` and
``test-top-abort-wait`` (and ``c_abort_seg_dec_fill`` and
``c_abort_seg_dec_full`` also from other runs), which reach every pair of
the table on both builds. Two full codewords of one job need a decoder
that is free but does not start. In the runs the decoder held off while the
results of two earlier decodes were unanswered, and the directed test uses
that.

``a_abort_seg_claimed`` asserts the last rule, and ``a_abort_seg_order`` that
the second codeword is not decoding while the first is in code
construction, rate recovery or full, at every abort in every test that
aborts decodes. ``c_abort_in_write`` covers an abort that arrives while the
result writer still owes beats of a write command.

Adaptive retry in the sequencer
-------------------------------

A decode with ``ADAPT`` whose first pass fails below ``MAX_L`` is stopped
and started again on its slot (see the sequencer's section of the unit
document). The sequencer's checker ``ogc_seq_chk`` asserts in every test
that decodes:

* a second pass starts only after a failing first-pass verdict of an
  ``ADAPT`` codeword with L below ``MAX_L``, at most once per codeword, on
  the slot of the first pass and at L = ``MAX_L``, whichever slot the pick
  of the oldest ready slot would give (``a_retry_cause``, ``a_retry_once``,
  ``a_retry_slot``)
* such a verdict loads no payload into the join, frees no slot and sets no
  ``LAST_DEC_CYCLES`` (``a_retry_hold``, ``a_retry_slot_kept``)
* traceback beats and their end reach the back end only after a verdict
  that was taken, so none comes from a stopped first pass (``a_tb_taken``)
* the cycles reported at every taken verdict equal the sum, over the passes
  of the codeword, of the cycles from each decoder start to its verdict
  (``a_retry_cycles``)
* records with a status other than ``OK``, ``CRC_FAIL`` and ``WRITE_ERR``
  carry no retry flag, and a record that is not segmented carries no
  ``RETRY1`` (``a_retry_flags_status``, ``a_retry_flags_seg``)

The cover points below mark where a retry or an abort of an adaptive
codeword took place. The gap between the first verdict and the second start
is two cycles long, so ``cp_seq_abort_retry_restart`` is reached only by an
abort timed against the first verdict of a calibrated run.

.. list-table:: Cover points of the adaptive retry
   :header-rows: 1

   * - Cover point
     - Event
   * - ``cp_seq_retry_slot0``
     - A second pass starts on slot 0
   * - ``cp_seq_retry_slot1``
     - A second pass starts on slot 1
   * - ``cp_seq_retry_seg_first``
     - A second pass of the first codeword of a segmented job
   * - ``cp_seq_retry_seg_second``
     - A second pass of the second codeword of a segmented job
   * - ``cp_seq_abort_retry_first``
     - An abort during a first pass that would be retried on failure
   * - ``cp_seq_abort_retry_restart``
     - An abort between the failing first verdict and the second start
   * - ``cp_seq_abort_retry_second``
     - An abort during a second pass
   * - ``cp_comb_retry_read_busy``
     - ``COMB_CTX_STATE`` of a context read while the decoder runs the second
       pass of a combining codeword on it, and the context busy one cycle
       after the address (``ogc_cover_top``)
   * - ``cp_comb_retry_end_free``
     - A retried accumulate completes ``OK`` and its end frees the context
   * - ``cp_comb_retry_end_keep``
     - A retried accumulate completes ``CRC_FAIL`` and its end keeps the
       context
   * - ``cp_seq_abort_retry_seg_restart0``
     - An abort between the failing first verdict and the second start of
       the first codeword of a segmented job
   * - ``cp_seq_abort_retry_seg_restart1``
     - The same for the second codeword
   * - ``cp_seq_abort_retry_seg_second0``
     - An abort during the second pass of the first codeword of a segmented
       job
   * - ``cp_seq_abort_retry_seg_second1``
     - An abort during the second pass of the second codeword
   * - ``cp_seq_abort_retry_acc_wait``
     - An abort of an adaptive accumulate between its failing first verdict
       and its final verdict, while its context is busy and waits for the
       final verdict

LEAF and mask-word flags
------------------------

``test-froz`` forms the two flags of every mask word from the expected word
and compares them with the flags written beside it. It fails when its cases
hold no word for one of the flags. ``ogc_froz_chk`` asserts the same rule on
every write (``a_flag_zero``, ``a_flag_last``), and ``ogc_jobq_retry_chk``
asserts that every dispatched decode carries the ``LEAF`` bit of its own
descriptor (``a_dec_leaf``). ``test-jobq`` sets ``LEAF`` on some decodes and
encodes and compares ``dec_job_leaf`` with the descriptor at every dispatch.

In every test that decodes, ``ogc_seq_chk`` asserts that:

* every pass, including a second codeword's and a retry, starts with the
  ``LEAF`` that its job entry was dispatched with (``a_leaf_start``)
* the N / 32 mask words of a pass were written into its slot after the slot
  was taken and before the pass starts (``a_flags_written``)
* the pass starts with the flags that the checker forms from those words as
  they are written (``a_flags_value``)
* the flags of those words stay unchanged from the start of the pass to its
  verdict or abort (``a_flags_stable``)

Decoder core tests
------------------

The decoder core testbench (``dv/unit/dec/tb_dec.sv``) runs ``ogc_dec`` alone
on case files that ``dv/unit/dec/gen_cases.py`` writes from the reference
model. Each case gives the code (N, L, K, CRC length, parity-check leaves,
mask words), the channel rows, ``dec_leaf`` and, for every step of the
model's walk, the step's kind, level and last leaf, the metrics and live
slots after it and, at a node, P0 and P1 of every slot. The testbench
computes ``mask_flags`` from the case's mask words by the rule of the unit
interfaces (section "Code construction") for the words below N / 32 and
holds the others at 0.

The testbench compares the metrics and live slots after every frozen or
parity-check leaf (the cycle after ``leaf_valid``), every information leaf,
repetition node and split (the cycle after ``info_done``) and every rate-0
node (the cycle after ``nd_valid``). At ``nd_valid`` it also compares the
node kind, ``nd_level`` and ``nd_index`` with the model's next step, and
``nd_p0`` and ``nd_p1`` of the live slots for rate-0 and repetition nodes.
At ``sp_valid`` it compares ``sp_keep`` and ``sp_flip`` of the live slots
with the split's keep and flip penalties, and at ``sp_zero`` the keep
penalty of a node without splits. At ``nc_valid`` it compares ``nc_code``
(the lanes below 2^t) and ``nc_entry`` of the live slots, ``nd_level`` and
``nd_index`` with the model's commit record, and the metrics in the cycle
after. It counts the steps of each kind in every case and
fails a case whose counts differ from the model's, naming a node kind that
never came. Decoded bits, verdict and the case's step count are compared at
the end. Of the two abort cases, the one in the traceback aborts 1,800
cycles after the start with ``LEAF`` and 60 cycles after the verdict
without it, and the testbench fails an abort that finds the decoder idle.

.. list-table::
   :header-rows: 1

   * - Target
     - Cases
   * - ``test-dec-l8``, ``test-dec-l4``
     - The cases of seed ``dec_core_cases`` with ``LEAF`` set (``MAX_L`` = 8
       and 4): every L at six code lengths, payloads of 12 to 19 bits with
       parity checks, several CRC passes and none, zero channel LLRs, metric
       saturation over 480 frozen leaves, a long frozen prefix at low SNR,
       24 random codes, shortening, two aborts and the latency case. The run
       requires reads through a shared pointer at every LLR level and
       partial-sum level 5 to 8, a saturated metric, an information leaf with
       all 2L candidates equal and a full split.
   * - ``test-dec-nodes-l8``, ``test-dec-nodes-l4``
     - The node cases of seed ``dec_node_cases`` (below), on codes without
       rate-1 or SPC nodes
   * - ``test-dec-split-l8``, ``test-dec-split-l4``
     - The cases of ``test-dec-l8`` and ``test-dec-l4`` without ``LEAF``,
       and the rate-1 and SPC cases of seed ``dec_split_cases`` (below)
   * - ``test-dec-dl-l8``, ``test-dec-dl-l4``
     - The search entries of seed ``dec_search_cases`` (below) in downlink
       mode, each with its own ``LEAF`` and ``FULL``

The rate-1 and SPC signals (``nd_kind``, ``sp_valid``, ``sp_zero``,
``sp_keep``, ``sp_flip``, ``nc_valid``, ``nc_code`` and ``nc_entry``) are
read when ``rtl/dec/dec.f`` lists ``ogc_dec_split``, or when you set
``DEC_SPLIT_SIGNALS=1``. Otherwise the testbench reads ``nd_rep`` and sees no
split or commit, so every case with a rate-1 or SPC node fails on the count
of its steps.

The node cases are these, at every L that the build allows unless a list
size is named. Every leaf that the node list of a level code leaves out
forms an (information, frozen) pair, which no node rule takes.

.. list-table::
   :header-rows: 1

   * - Cases
     - Aim
   * - Three level codes (two of N = 1,024, one of N = 128) whose masks are
       built from a node list
     - Rate-0 and repetition nodes at every level 1 to 9, every node at
       level 5 to 9 a left child whose partial sums the next g reads
   * - Codes of N = 32 to 1,024 whose leaf pairs are (frozen, frozen),
       (frozen, information) or (information, frozen)
     - Both kinds on noisy channels at every code length
   * - One such code of N = 128 at -12 dB, drawn until a repetition node
       has P0 = P1 > 0, and one of N = 256 with zero channel LLRs
     - The tie rule b0 = 0, and all 2L candidates equal
   * - A level-9 repetition node with P0 = 6,200 and P1 = 5,270 (L = 2 and
       the largest L)
     - m0 and m1 both saturated at 4,095, so bit 0 wins
   * - A level-9 repetition node and a level-9 rate-0 node with P0 =
       15,872
     - Penalties above 4,095 at full width
   * - Three such codes of N = 1,024 at -9 dB
     - Rate-0 penalties driving metrics up

The rate-1 and SPC cases are these:

.. list-table::
   :header-rows: 1

   * - Cases
     - Aim
   * - Three codes (N = 64, 128 and 256) built from node lists, each at
       every L and two SNRs
     - Rate-1 nodes at levels 1 to 4 and SPC nodes at levels 2 to 4, each
       as a left and a right child, beside rate-0 and repetition nodes
   * - The SPC node -127 -127 -127 +127 (N = 32, K = 3) at L = 1 and 2
     - Odd parity with every magnitude tied, so the flip of split 0 costs
       no more than the keep, and the keep stays the d = 0 candidate
   * - Nodes on the last leaves of N = 32 after frozen leaves with LLR 0,
       at every L: rate-1 5 -3 3 -5, SPC 2 4 -6 -8, a rate-1 node of 16
       leaves and an SPC node of 16 zero LLRs
     - Ranking on equal magnitude, a flip after tau is set, one live path
       entering a node at L = 8, and keys tied at every split
   * - A rate-0 node of 256 leaves with penalty 7,936 before rate-1 nodes
       (N = 512, largest L)
     - A split with m0 = m1 = 4,095
   * - A = 16, E = 100 (N = 128, parity-check leaves 61, 91 and 116) at
       every L, and A = 12, 14, 17 and 19 at the largest L
     - Nodes that hold a parity-check leaf are walked leaf by leaf
   * - A = 40, 200 and 501 at -1 dB and the largest L
     - Splits of a full list whose survivors land in cloned slots

For the rate-1 and SPC cases the generator fails unless they hold both kinds
at every level they take and every L, each as a left and as a right child,
an SPC split whose keep equals its flip, and a split of a full list at the
build's ``MAX_L`` whose survivors move into other slots. The testbench
requires that split from the RTL (``info_done`` of a split with every slot
live and a survivor whose parent is another slot). The decoded bits of the
chosen path, traced back through the entry slots, are compared with the
model in every case.

For the rate-0 and repetition cases the generator fails unless they hold
both kinds at every level 1 to 9 and every L, both kinds as left children at levels 5 to 9, a
repetition tie, both metrics saturated at a repetition node, a penalty above
4,095 on each kind, a repetition node with all 2L candidates equal (the zero
LLR cases) and a rate-0 node that saturates a metric. It writes the node
cover points (kind, level, L, left or right child) of its cases to
``points.hex``, and the testbench fails if ``nd_valid`` never shows one of
them. The testbench itself requires, in a run with node cases, a repetition
node with P0 = P1, a penalty above 4,095 on each kind, a repetition node
with all 2L candidates equal and a metric of 4,095 after a rate-0 node.

The search entries are DCIs encoded by the model (K = A + 24, E = 108 AL,
no channel interleaver), sent over AWGN and recovered without scaling, and
decoded by the model's downlink decode with trace. The RNTIs are 0x4a3f,
0xffff, 0x0001 and 0xc35a, the first one to four of them per entry.

.. list-table::
   :header-rows: 1

   * - Cases
     - Aim
   * - The first sizes (A from 12, AL 1, 2 and 4) whose code puts a CRC bit
       in a rate-1 node, an SPC node and a repetition node, as hits at the
       largest L
     - CRC checks inside each node kind, in the commit's drain
   * - A = 140, AL 8 (E = 864, N = 512) at the largest L, two hits without
       ``FULL`` and two with it
     - Sibling rate-1 and SPC nodes whose CRC bits drain back to back
   * - A hit on each RNTI index, with and without ``LEAF``, at L from 1 up
     - The RNTI index, metric and payload of every index
   * - A miss stopped in a leaf (``LEAF``) and one stopped at a commit,
       each also with ``FULL``
     - Early termination, and the same entries decoded to the end
   * - A = 93 and 94 at AL 2 (N = 256) at every L, and A = 12 to 140 in
       steps of 16 at AL 2 and the largest L, all hits
     - Commits that take pattern values faster than a walk with gaps finds
       them (the walk hold)
   * - Entries of another RNTI or of noise at every L, with and without
       ``LEAF``, and 12 random entries (sizes, levels, RNTI counts, noise,
       ``FULL`` and ``LEAF`` drawn)
     - Misses at the last leaf and early stops at random

After every step the testbench compares the syndrome and mask of every live
slot with the model. After a commit with buffered rows it compares them once
the drain has ended, since the bits of the node arrive two a cycle. It
checks the verdict, ``verdict_rnti``, ``verdict_metric`` and
``verdict_early``, and for a hit every traceback beat (index v - (164 - K)
and bit) against the model. A miss must have no traceback and ``dec_busy``
low in the cycle after the verdict. When the model stops early, the steps
that the decoder has started before its stop are not compared. The run fails
without a syndrome comparison or without a cycle in which a step waits for a
drain. These cover points of ``ogc_cover_verdict`` and ``ogc_cover_node``
mark the downlink cases, and ``make coverage`` counts them from the cases of
``test-dec-dl-l8``:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Condition
   * - ``cp_dl_early_leaf``, ``cp_dl_early_commit``
     - An early stop after a check step that was an information leaf or
       repetition node, or a rate-1 or SPC commit
   * - ``cp_dl_full_no_stop``
     - A check step with ``FULL`` after which no live slot keeps an RNTI
   * - ``cp_dl_hit_rnti``
     - A hit on RNTI index 0 to 3 (bins ``r0`` to ``r3``)
   * - ``cp_dl_crc_rep``, ``cp_dl_crc_rate1``, ``cp_dl_crc_spc``
     - A CRC bit decided by a repetition node, or in the commit or drain of
       a rate-1 or SPC node
   * - ``cp_dl_drain_hold``
     - A step held while more than 12 rows of a node still drain
   * - ``cp_dl_walk_hold``
     - A step held until the pattern walk has found a value for each of its
       rows

Short-code decoder tests
------------------------

The short-code testbench (``dv/unit/rmd/tb_rmd.sv``) runs ``ogc_rmd`` alone
with its bound checker. It plays ``ogc_seq`` on the start and abort ports,
the DMA on both client ports and the job queue on the completion port. The
case writer ``dv/unit/rmd/rmd_cases.py`` draws the cases from the seed
``rmd-cases`` and takes the payload, ``CORR`` and ``MARGIN`` of each from
the reference model (``dv/model/ogcmodel/short.py``). It writes them to
``build/rmd``, with ``names.txt`` listing each case and its expected result.

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``test-rmd``
     - Every case below with seed 1
   * - ``test-rmd-random-state``
     - The same cases with seed 7, from a random two-state start of
       ``ogc_rmd``

The cases are:

* every A from 1 to 11, and every ``QM`` for A of 1 and 2, on a codeword
  with noise;
* E below 32 with E = A, E = P - 1 and E = 32, for each of these codes;
* full-scale LLRs (all +127, all -128 and alternating signs) at E = 8,192
  with P = 1, 3 and 32 at ``SCALE`` 0 and 7, and the 40 LLRs of +127 at A =
  1 and ``QM`` = 1 that once wrapped a 13-bit sum;
* ties: zero LLRs at every A and ``QM``, LLRs that cancel, the A = 2 tie of
  payloads 1 and 2, and sparse LLRs at A = 3 to 11 that leave many payloads
  on the largest correlation;
* random E (mostly below 64, up to 8,192), ``SCALE`` and LLRs at every A,
  half of them full-range noise that saturates, and for A of 3 or more any
  ``QM`` value, which the unit must ignore;
* back-to-back beats at E near 8,192, and unaligned addresses, including
  the top and the bottom of the 40-bit range;
* read and write errors, aborts, aborts that name another job and resets,
  each followed by a plain job.

The read port takes the one command, checks its address and its length of E
bytes, and returns ceil(E / 16) beats with random gaps, ``rd_data_last`` on
the last and the error flag there when the case asks. In every cycle of
``fetching`` after the command, ``rd_data_ready`` must be high. ``fetching``
must be low in the cycle of the start handshake, high from the cycle after
it to the last beat and low from the cycle after that (or after an abort
that came before the command was taken). ``start_ready`` must be low in the
8 cycles out of reset, in which the unit clears its accumulators, and from
then on high exactly while the unit holds no job. The write port must see one command of ceil(A / 8) bytes at the
output address and one beat with ``wr_data_last``, never in the cycle of its
own command handshake. Its payload bytes must equal the model's, unused bits
included. The testbench answers the write after a random delay, and takes the
completion with random backpressure. It checks every held handshake for
stable payloads, the status and id, ``CORR`` and ``MARGIN`` against the
model, and one ``decide_event`` per decided job. ``done_cycles`` must equal
the cycles from the last beat to ``decide_event``, be at most 300, be the
same for every job of one A, and equal 8 x 2^max(0, A - 6) + 12 as the unit
interfaces give it. The log ends with the decision cycles of each A.

An abort is raised when the job reaches the point that its case names, and
the testbench holds the port that would move the job past that point until
the abort is sent. A unit that raises its write command in the cycle of
``decide_event`` leaves no cycle between the decision and the write, and the
log then says that the aborts in the decision cycle met a raised command. The point where the abort landed, judged from the ports,
must be the one asked for, and the outcome must follow the abort table of
the unit interfaces (section "Short-code decoder"):

.. list-table::
   :header-rows: 1

   * - Point
     - Expected
   * - Before the read command is taken (the cycle after the start, and
       three cycles later)
     - ``ABORTED``, no read command after the abort, ``fetching`` low from
       the next cycle, no decision and no write
   * - During the beats (after 0, 1, 20, 55 and 511 beats)
     - ``ABORTED`` after every beat was taken, ``fetching`` high until the
       last beat, no decision and no write
   * - After the last beat, before the decision (1 to 3 cycles after it,
       and 1 or 2 cycles before the decision cycle of an earlier job of the
       same A)
     - ``ABORTED``, no ``decide_event`` and no write
   * - In the cycle of ``decide_event``, before the write command
     - ``ABORTED`` with one ``decide_event`` and no write, or, where the
       write command rises with ``decide_event``, as for a raised write
       command below
   * - Write command raised, data sent, or completion waiting for its
       handshake
     - The write runs to its response and the job completes ``OK`` or
       ``WRITE_ERR`` with the model's payload, ``CORR`` and ``MARGIN``
   * - No job held, naming the next job's id
     - Ignored
   * - Any of the points above, naming another id
     - Ignored

``READ_ERR`` must come after the last beat with no decision and no write,
and ``done_cycles``, ``CORR`` and ``MARGIN`` 0. An abort during the read wins
over a read error, so the job completes ``ABORTED``. One case puts that abort
in the cycle of the last beat, which carries the error flag. ``WRITE_ERR`` keeps the cycles, ``CORR`` and
``MARGIN``. An aborted job that has not decided must report
``done_cycles``, ``CORR`` and ``MARGIN`` 0. After its decision the unit interfaces give no rule, so the
testbench accepts 0 or the model's values. The job is reset during the
beats, after the last beat before the decision, and while its write waits
for the response. The next job starts in the first cycle out of reset, and
the testbench checks that the unit is idle then and takes the job in the
ninth cycle. A job that does
not complete within 40,000 cycles of its start stops the run as a failure.

The DMA read port fills the lanes of the last beat at and above E with 0, as
the DMA does, so the test cannot see whether the unit drops those lanes or
sums them.

The checker modules ``ogc_rmd_chk`` and ``ogc_rmd_sat_chk`` (both in
``dv/checkers/ogc_rmd_chk.sv``) hold the unit's cover points, and ``make
coverage`` counts them from the runs ``rmd`` and ``rmd-random-state``:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Condition
   * - ``cp_rmd_a``, ``cp_rmd_rep_qm``, ``cp_rmd_simplex_qm``
     - A start with each A, and with each ``QM`` for A of 1 and 2
   * - ``cp_rmd_fold``
     - A beat that carries several copies of one position, for each P below
       16
   * - ``cp_rmd_e_short``, ``cp_rmd_tie``, ``cp_rmd_saturated``
     - E below 32, a ``MARGIN`` of 0 at the decision, and a sum that
       saturates after its shift
   * - ``cp_rmd_read_err``, ``cp_rmd_write_err``
     - A read answered with an error, and a write answered with an error
   * - ``cp_rmd_abort_cmd``, ``cp_rmd_abort_read``, ``cp_rmd_abort_decide``,
       ``cp_rmd_abort_write``
     - An abort of the job before its read command is taken, during its
       beats, after its last beat before the write command, and once the
       write command is raised

Formal proofs
-------------

``make formal`` runs every proof with SymbiYosys and ends with the same
``N passed, N failed`` line as ``make test``. A proof that does not finish,
or that finishes undecided, counts as failed. The run times below are from
one ``make formal`` on a shared machine with simulations running beside it,
4 minutes 9 seconds in all. Each proof has a harness in
``dv/formal/<unit>/`` that drives the unit from free inputs restricted by the
assumptions written in that harness, and a script ``run.sh`` that prints its
verdict. The same properties are written as concurrent assertions in the
bound checkers, so every simulation checks them at full size. The times of
the four job-queue targets come from runs of each target alone on this
revision, at most two at a time, while the machine was loaded with other
work (load average 5 to 20 on 8 cores), so they vary by up to a fifth from
run to run. Before the retry flags were freed, the same targets took 51 to
60 s, 23 s, 349 s and 136 s on that machine at that time.

.. list-table::
   :header-rows: 1
   :widths: 18 40 22 20

   * - Target
     - Properties
     - Size and engine
     - Depth and run time
   * - ``formal-jobq``
     - Every completion record is for a posted job and carries the next
       index of its ring and the tag of its own descriptor (0 after a failed
       descriptor read), so the records of one ring leave once each and in
       index order. Engines are offered only fetched, posted jobs, each at
       most once and never after the job's abort was reported found, and a
       job that an engine took is recorded only after the engine answered.
       Once the oldest unrecorded job of a ring has been answered, its
       record leaves within 4 cycles per ring in use in which
       the writer waits neither for memory nor for room in the completion
       ring (8 cycles here). A record is ``ABORTED`` only for a job whose
       abort was reported found or is being worked on. Found names a posted
       job that has not completed normally, and not found leaves an
       ``ABORTED`` record to no job. Every abort request ends with one
       report. A decode is dispatched on a combining context only while the
       context is not busy. A decode is offered with the ``ADAPT`` bit of
       its own descriptor. A search (opcode 4, drawn with the other
       opcodes, with one RNTI and one entry) is offered as a search, and
       never with a combining context or as segmented. A record whose
       status is ``OK``, ``CRC_FAIL`` or ``WRITE_ERR`` carries the retry
       flags of its own job's engine answer, any other record carries
       ``RETRY0`` and ``RETRY1`` 0, and only the record of a decode with
       ``ADAPT`` has one set.
     - ``ogc_jobq`` with its 16-entry table, rings 0 and 1 of 4 entries,
       a completion ring of 4 records, ``ABORT_INDEX_W`` = 2; abc ``bmc3``
     - Bounded, 20 cycles from reset. 97 s in a run of its own after
       search jobs joined the harness
   * - ``formal-jobq-found``
     - A job whose abort was reported found leaves one record, and it is
       ``ABORTED``, also when its descriptor read then fails. It runs as a
       separate check, so that a failure of it leaves the other properties
       checked.
     - As ``formal-jobq``
     - Bounded, 20 cycles from reset. 24 s in a run of its own after
       search jobs joined the harness
   * - ``formal-jobq-deep``
     - Every property of ``formal-jobq`` and ``formal-jobq-found``, and
       with record writes answered within the bounds below, the record of
       an answered oldest job leaves within 20 cycles.
     - As ``formal-jobq``, in the narrowed environment below; abc ``bmc3``
     - Bounded, 40 cycles from reset. 566 s and 594 s in two runs, 561 s
       in a run of its own after search jobs joined the harness
   * - ``formal-jobq-cover``
     - One trace that holds two records on each ring, an ``ABORTED``
       record of a job whose abort was found while it waited and that no
       engine ever took, and one of a job whose abort was found while an
       engine held it (``c_two_per_ring_both_aborts``). Two more covers
       reach a record with ``RETRY0`` and ``RETRY1`` set (``c_retry_both``)
       and an ``ABORTED`` record, with both flags 0, of a job that the
       decoder answered ``OK`` with a retry flag set (``c_retry_aborted``).
       A fourth reaches an ``OK`` and an ``INVALID`` search record in one
       trace (``c_search_ok_and_invalid``). Each must be reached
       within 40 cycles, which shows that the depth of ``formal-jobq-deep``
       holds these sequences.
     - As ``formal-jobq-deep``, further narrowed; cover mode with btor
       ``btormc``, searched at step 39 only
     - Each reached at step 39 of 40. 353 s for the first three, about
       110 s per cover, because the solver searches for each cover alone,
       and 248 s for all four in a run of its own after search jobs joined
       the harness
   * - ``formal-comb-owner``
     - A context is busy exactly while one job holds it, from the cycle
       after its claim until its end is applied, and an end is applied
       once. Helper invariants tie the queue of ends to the contexts whose
       end is due.
     - ``ogc_comb_table`` with jobs on contexts 0 to 3 (two RAM words) of
       the 32; smtbmc with bitwuzla
     - Unbounded, k-induction at depth 3. 53 s
   * - ``formal-prune-node``
     - With free leaves and nodes, the metrics, live mask and ``info_done``
       of ``ogc_prune``, and the parent, bit and liveness of every live slot
       after a decision step, equal a reference written from the decoder
       specification. A repetition node keeps the L smallest of the keys
       (m_b0, p, 0) and (m_(1 - b0), p, 1), where b0 = 1 only when m1 < m0,
       and each survivor carries the bit b0 XOR d. A rate-0 node gives
       sat12(PM - M + P0). After every decision step the number of live
       paths is min(L, 2 x the live paths before), and M never exceeds a
       live metric.
     - ``ogc_prune`` with its filter, layers and slot assignment,
       ``MAX_L`` = 4, run-time L free; smtbmc with bitwuzla
     - Unbounded, k-induction at depth 6. 227 s. A tie (m0 =
       m1 below 4,095) and two saturated metrics (m0 = m1 = 4,095) of a
       repetition node are each reached at step 5 of 12 (4 s)
   * - ``formal-ptr-llr-node``
     - Every read that a node walk makes, through ``ptr_next`` at issue,
       finds for every live path a level written since ``init`` and the
       path's own copy of it
     - ``ogc_dec_ptr`` with the 9 levels of the LLR table, a tree of 1,024
       leaves, ``MAX_L`` = 4; smtbmc with bitwuzla
     - Unbounded, k-induction at depth 8. 10 s. A read through
       a pointer to another slot after a node decision is reached at step
       8, and a whole walk with decisions at a node of level 2 or above and
       at a leaf at step 38 of 40 (70 s)
   * - ``formal-psum-store``
     - Every chunk of a combine equals its right code, its left code on
       even chunks, and for each stored level k below the combine whose
       chunk bit k - 4 is clear, the path's own copy of the row that the
       latest pass at level k wrote, or zero while a node above level k has
       committed since that pass. Helper invariants compare every row that
       a path's copy holds with the row of the slot that Q names, and the
       zero flags with the reference.
     - ``ogc_psum_store`` with its table Q and the macro model of the level
       8 RAM, ``MAX_L`` = 4; smtbmc with bitwuzla
     - Unbounded, k-induction at depth 5. 401 s
   * - ``formal-psum-store-cover``
     - Reads of every stored level, of a flagged level 5 and level 8, of a
       row copied at a clone, and a chunk that reads a flagged and a copied
       row together, in the environment of ``formal-psum-store``. It runs
       as a separate target to keep each run under 10 minutes.
     - As ``formal-psum-store``; cover mode with smtbmc and bitwuzla
     - Each reached within 30 cycles, the read of level 8 at step 20 after
       a whole level-8 pass. 409 s

The job-queue harness models software, memory and both engines with small
state of their own. Software posts in order on rings 0 and 1, keeps one
slot of each ring empty, does not post on a ring while an abort of that ring
is in progress, and moves ``CQ_CONS`` freely. Memory answers descriptor reads
in order with four beats per descriptor and answers only records that have
both their command and their data. A descriptor is built from free opcode,
list size, ``ADAPT``, combining fields, one bit that makes it invalid (E = 0)
and one that makes it long. A short descriptor (A = 32, E = 200) passes the
checks of every opcode. A long one (A = 360, E = 1,088) is a valid segmented
decode and an invalid encode. Its tag and its input address carry its ring
and index, so that the harness knows every record and every dispatched job
by its descriptor. Ring 1 starts at 0x100, so a read address names its ring. With
``ABORT_INDEX_W`` = 2 the abort-bit sweep after reset takes 2 cycles instead
of 32.
Engines return only jobs they hold and say ``ABORTED`` only after an abort of
that job, and a context turns busy only in the cycle after a claim. Errors on
reads and on record writes are free. The decoder's retry flags are free with
every status, except that it sets one only for a job that it took with
``dec_job_adapt`` set, and ``RETRY1`` only for one that it took with
``dec_job_seg`` set (the unit interfaces, Adaptive retry). The harness does
not assume that the first pass ran below ``MAX_L``, nor that a status other
than ``OK``, ``CRC_FAIL`` and ``WRITE_ERR`` comes with the flags 0, so the
proof also covers the masking of flags that the decoder should not send.
``ogc_seq_chk`` checks the decoder's side in simulation (``a_retry_cause``,
``a_retry_flags_status``, ``a_retry_flags_seg``). The engines' CRC flags,
``SEG`` and cycle count are still tied to 0.

``ogc_jobq_progress_chk`` carries the job-queue properties that
``ogc_jobq_chk`` lacks as concurrent assertions at full size: dispatch at
most once with the job's own input address, the record's tag, the record
only after the engine's answer, and the progress bound with all four rings
(16 cycles in which the writer does not wait). It is bound to ``ogc_jobq``
in the unit and top-level testbenches. With its bound set to 0, ``a_progress``
fired in ``test-jobq`` and ``test-top-zero``, which shows that both run it.
``ogc_jobq_retry_chk``, bound to ``ogc_jobq`` in the same testbenches,
carries the retry properties of ``formal-jobq`` at full size, with each job
named by its table entry instead of its ring slot. ``a_retry_adapt`` holds
only while the engine sets retry flags for ``ADAPT`` jobs alone, as the
decoder contract says and the unit test's engine model does. That model
sends the flags with every status but ``ABORTED``, and ``RETRY1`` for
one-codeword jobs too, so that the masking is seen.

A wide check of this kind grows too hard for the solver beyond about 20
cycles, where each added cycle roughly doubles the solver time, while the
first record can leave only 13 cycles after reset. ``formal-jobq-deep`` therefore
narrows the environment to one sequence of posts and checks it to 40 cycles
instead. These assumptions are written as ``assume`` statements under
``OGC_FORMAL_BOUNDED_ENV`` in the harness:

* Software posts two jobs on each of rings 0 and 1 in the first cycle after
  reset and no more, keeps both rings enabled, and frees every record as
  soon as it is produced (``CQ_CONS`` equals ``CQ_PROD``). Aborts stay free
  in time, ring and index.
* Memory takes every read command at once and returns one beat per cycle,
  with free read errors. A record-write command or data beat waits at most
  2 cycles for ready, its response comes at most 3 cycles after it is owed,
  and no record write fails.
* Engines take every offered job at once and, while they hold jobs, answer
  one within 6 cycles of their previous answer, with ``OK``, or ``ABORTED``
  after an abort of that job. The decoder's retry flags stay as free as in
  ``formal-jobq``.
* Descriptors keep free opcode, validity, length and ``ADAPT`` but use no
  combining context and L = 1.

``formal-jobq-cover`` narrows this once more (memory answering at once
without errors, abort indices within the ring, and the decoder answering
``ABORTED`` with its retry flags 0), so that every trace it finds is also a
trace of ``formal-jobq-deep``. Its marks stay set once reached, so
the search looks at the last step only, which saves the solver the proof
that the earlier steps cannot reach them.

The context-table harness claims only contexts that are not busy, sends an
end only for a job that holds its context and only while the end queue has
room (``ogc_comb`` asserts that it always has), checks only first jobs, and
leaves a cycle between register reads and 64 cycles between slot ticks.

The node harness of the pruner gives steps only after ``init`` and never
in its cycle, never a leaf and a node together, and no step in the three
cycles after an information leaf or a repetition node. Leaf LLRs range from
-127 to 127, and P0 and P1 are free 16-bit values with P0 + P1 at most
65,024 (127 x 512). A rate-1 or SPC split reaches the pruner as a
repetition step whose P0 is at most its P1, so these free penalties hold
it too. The reference keeps its own metrics, live mask and M. M and the
run-time L are not visible at the ports, so two helper assertions tie them
to ``norm_reg`` and ``below_l_reg`` of ``ogc_prune``. With ``MAX_L`` = 8
the base case passed in 25 s, but the induction step had not finished
after 12 minutes and was stopped, so the proof runs at ``MAX_L`` = 4.
The times of the node targets come from runs of each target through
``make`` on this revision, with up to two other proofs running beside it.
The total for ``make formal`` above was measured before they were added
and has not been measured again.

The walk harness enters the root after ``init``. At each node it either
stops, at any level from 0 to 9 (a leaf always stops), or issues the f
into the left child. After a stop it issues the g at the lowest level m at
or above the node's level whose bit m of the node's first leaf is clear
(decoder specification, section "Schedule"), and the walk ends after the
last leaf. A decision clones three cycles after its stop, with free
parents among the live paths, and the next operation issues no earlier.
Each operation writes its level in the cycle after issue (a leaf writes
none), and stalls are free. ``formal-ptr-llr`` already shows, for any
order of writes and clones, that every level a live path has written reads
its own copy, and the walk proof uses that property as a helper
invariant. What the walk proof adds is that a node walk, which leaves the
levels below each node unwritten, reads only levels written since ``init``.

The store harness drives combine passes, clones and node commits with free
codes, free commit levels from 1 to 9 and clone parents among the live
paths. A pass at level 5 to 9 issues every chunk of its level in order,
with free stalls, and starts only when no chunk executes. Clones and
commits come between passes, in a cycle in which no chunk executes, and
may meet the issue of chunk 0. The harness needs this whole-pass rule,
because the first chunk of a pass makes every path own its level in Q. A
first version that let a clone fall between two chunks failed at cycle 8:
after a clone between chunks 0 and 1 of a level-6 pass, chunk 1 made slot
0 own level 6 again, and a level-7 combine read slot 0's old row
(0x7c02) instead of the row of its parent, slot 2 (0xbdfe). The decoder
never does this, because a pass runs within one g, but
``ogc_psum_store_chk`` does not assert it. The helper invariants read
``q_reg``, ``zero_reg`` and ``ex_valid_reg`` of ``ogc_psum_store``, the
row flops of levels 5 to 7 and the two 46-bit columns of the macro model
that holds level 8 at ``MAX_L`` = 4, so they must follow a change of the
RAM tiling.

Of these properties, ``ogc_prune_chk`` carries the live count, the
survivor set and the rate-0 metrics as concurrent assertions
(``a_live_count``, ``a_survivors``, ``a_zero_node``), and
``ogc_psum_store_chk`` the zero flags (``a_flag_set``, ``a_flag_clear``,
``a_flag_read``). The row that a combine reads through Q is checked only
by ``formal-psum-store``.

What the small sizes leave out:

* The job-queue checks are bounded. The wide check at 20 cycles holds one
  or two jobs through fetch, dispatch, their engine and their record. The
  deep check holds two jobs on each ring and both kinds of abort, as its
  cover shows, but only for the one sequence of posts above. Long sequences
  (a full table, a wrapped ring, a full completion ring) are covered only by
  the simulation checkers. Rings 2 and 3, ring sizes other than 4 and index
  bits above the second are not run.
* That every job completes is shown only in part. The job-queue checks show
  that no record comes out of order, twice or for a job never posted, and
  that an answered job's record leaves within the bound, so a job lost
  after its engine answered is caught. A job lost before any engine takes
  it, or a dropped job whose record never leaves, is caught only by the
  testbenches, which wait for every record under a cycle watchdog. The
  table proof shows that busy is never cleared early or twice, but an end
  that never leaves goes unnoticed. The harness of the table has a bound for this (an end is
  applied within 160 cycles, with ``-D OGC_FORMAL_END_BOUND``), which did
  not finish under abc ``pdr`` and is not part of ``make formal``.
  ``a_end_applied`` checks the same bound in simulation.
* The table proof uses 4 of the 32 contexts, and accumulate checks, whose
  outcome only changes how long the RAM port is held, are not run.
* The node proofs run at ``MAX_L`` = 4. ``formal-prune-node`` checks the
  pruner alone. That the scheduler keeps the timing it assumes is checked
  only by ``ogc_prune_chk`` in simulation.
* The store proof takes the codes of level 4 and below as free inputs, so
  the flop partial sums of ``ogc_psum`` and the choice of which combine
  follows a node are not part of it. The decoder unit tests cover them.

Each proof was run on deliberate test bugs, one changed line in a copy of
the RTL outside ``rtl/``, to show that it can fail. These bugs are not part
of the mutant table. The second and third job-queue bugs were run before
``formal-jobq-found`` was split out of ``formal-jobq``, and the assertion
that failed is in ``formal-jobq``. In simulation the same kind of bug fires a
checker assertion. ``a_found_aborted`` fires in ``test-jobq`` with an abort
that does not flag its job, and ``a_held_busy`` fires in ``test-comb`` with a
claim that does not set busy. The three retry bugs below fire
``a_retry_cleared``, ``a_retry_kept`` and ``a_dec_adapt`` (with
``a_retry_adapt``) of ``ogc_jobq_retry_chk`` in ``test-jobq``, and the
swapped flags fire ``a_retry_kept`` in ``test-top-adapt`` as well. The two
offer bugs fire ``a_dec_offer_not_aborted`` and ``a_dec_job_stable``, and
``a_enc_offer_not_aborted`` and ``a_enc_job_stable``, in ``test-jobq``.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Proof
     - Deliberate test bug
     - Result
   * - ``formal-jobq-found``
     - ``ogc_jobq``: an abort found in the table does not flag the job
     - Fails, a found job completes normally. The same bug passes
       ``formal-jobq``, which does not hold the property.
   * - ``formal-jobq``
     - ``ogc_jobq_cpl``: the record carries the index after the right one
     - Fails on the first record
   * - ``formal-jobq``
     - ``ogc_jobq_dispatch``: a decode is offered without looking at its
       context's busy bit
     - Fails, a second job claims a busy context
   * - ``formal-jobq``
     - ``ogc_jobq_cpl``: a record keeps the engine's flags after its abort
       was found
     - Fails, ``a_retry_cleared`` at cycle 18 (47 s)
   * - ``formal-jobq``
     - ``ogc_jobq_cpl``: ``RETRY0`` and ``RETRY1`` swapped in the record
     - Fails, ``a_retry_kept`` at cycle 18 (47 s)
   * - ``formal-jobq``
     - ``ogc_jobq_dispatch``: ``dec_job_adapt`` taken from the descriptor
       store bit below ``ADAPT``
     - Fails, ``a_dec_adapt`` at cycle 13 (26 s)
   * - ``formal-jobq``
     - ``ogc_jobq_dispatch``: a decode stays offered after its abort bit is
       set (``dec_offered`` without the abort bit)
     - Fails, ``a_dec_not_found`` at cycle 13 (13 s)
   * - ``formal-jobq``
     - ``ogc_jobq_dispatch``: an encode stays offered after its abort bit is
       set (``enc_offered`` without the abort bit)
     - Fails, ``a_enc_not_found`` at cycle 13 (14 s)
   * - ``formal-jobq-deep``
     - ``ogc_jobq``: a decode answered ``OK`` leaves its entry active, so
       its record never leaves
     - Fails, ``a_progress_ring0`` at cycle 28 (28 s). The same bug passes
       ``formal-jobq``, whose 20 cycles end before the bound runs out.
   * - ``formal-jobq-deep``
     - ``ogc_jobq``: a decode answered ``ABORTED`` leaves its entry active
     - Fails, ``a_progress_ring0`` at cycle 38 (186 s), because the abort
       of a running job comes late in the 40 cycles
   * - ``formal-comb-owner``
     - ``ogc_comb_table``: an applied end clears every busy bit, not only
       its own context's
     - Induction fails, and a bounded run finds a trace of 5 cycles
   * - ``formal-comb-owner``
     - ``ogc_comb_table``: a kept context's end is never taken off the queue
     - Passes, because a lost end is liveness (see above)
   * - ``formal-prune-node``
     - ``ogc_prune``: a repetition node takes bit 1 on a tie (``<=`` for
       ``<`` in the choice of b0)
     - Fails, the bit of a survivor, in the base case (9 s)
   * - ``formal-prune-node``
     - ``ogc_prune``: the P0 metric of a node wraps instead of saturating
     - Fails, the metrics after a rate-0 node, in the base case (3 s)
   * - ``formal-ptr-llr-node``
     - ``ogc_dec_ptr``: a clone keeps the child's own pointer row
     - Fails, the freshness invariant at step 7 (12 s)
   * - ``formal-psum-store``
     - ``ogc_psum_store``: a node at level t also flags level t
     - Fails, the zero flags against the reference, in the base case (40 s)

Corner cases
------------

The requirements name six corner cases. Each is reached by the runs of
``make coverage`` at the cover points below, which that target counts and
requires. ``test-prune-l8`` and ``test-dec-l8`` are unit tests of the
decoder that ``make coverage`` also runs. The runs named are those that
reached each point in ``make coverage``.

.. list-table::
   :header-rows: 1

   * - Corner case
     - Runs that reach it
     - Cover points
     - Proof
   * - All 2L candidate metrics equal
     - ``test-prune-l8`` (every metric equal at each L), ``test-dec-l8``,
       ``test-top-dec-mix`` and four other top-level runs
     - ``cp_prune_all_equal``
     - ``formal-prune`` (top-L filter against a full sort at L = 4)
   * - Several paths passing the CRC, and none
     - Several: ``test-dec-l8``, ``test-top-dec-mix``, ``test-top-abort-dec``
       and ``test-top-mix-small``. None: 19 runs, ``test-top-dec-mix`` and
       the job-queue tests among them.
     - ``cp_psum_multi_pass``, ``cp_psum_no_pass``
     - none
   * - E above N with heavy repetition (E at least 8 N)
     - 22 runs with E = 8,192, most often ``test-top-queue-word``, whose ring
       heads have E = 8,192
     - ``cp_rm_repeat_heavy``, ``cp_rm_e8192``
     - none
   * - The switch between puncturing and shortening (E one step from the
       rule's edge 16 K = 7 E, on either side)
     - Puncturing side: ``test-top-dec-mix`` (jobs ``dec_switch_*``),
       ``test-top-abort-dec`` and ``test-top-mix-small``. Shortening side:
       10 runs.
     - ``cp_rm_switch_puncture``, ``cp_rm_switch_shorten``
     - none
   * - Metric normalization at saturation
     - ``test-dec-l8`` (a path driven to 4,095 over 480 frozen leaves) and
       ``test-prune-l8``
     - ``cp_prune_norm_saturated``
     - none
   * - An abort mid-decode while a combining context spills
     - ``test-top-abort-sweep-decspill`` aborts a plain decode while the
       combining job in the other slot writes its stored sums, at every
       cycle of that write. ``test-top-comb-faults`` aborts a combining job
       during its own spill, which comes before its decode.
     - ``cp_comb_abort_decode_spill``, ``cp_comb_fault_abort_spill``
     - none
