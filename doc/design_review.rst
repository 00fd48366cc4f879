Design review
=============

The plan was checked against the requirements by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the latency, load and area budgets. Each row gives
the failing case, its severity, the fix now in the design or the reason for
none, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - 48 encodes on ring 0 and 24 decodes on ring 1 (or encodes ahead of
       decodes on one ring). The 16-entry job table fills with encodes and
       the last decode misses the 160,000-cycle slot.
     - Serious
     - A ring holds at most four waiting jobs, and fetch moves to the next
       ring with work at that cap.
     - ``test-top-load`` (both arrangements)
   * - Segmented accumulate on context 30 with two N = 1,024 codewords. Its
       sums overrun context 31 when contexts are 1 KiB apart.
     - Serious
     - Contexts are 2 KiB apart, the second codeword at offset 1 KiB, and
       the context records segmentation.
     - ``test-top-seg-comb`` (segmented first and accumulate on contexts 30
       and 31), ``test-comb`` (the whole combining area and the memory beyond
       it compared after every codeword)
   * - Accumulate with N = 1,024 and E = 8,192. Prefetched sums have nowhere
       to go, R stalls and every client hangs.
     - Serious
     - A burst is issued only when its client has room for every beat, and
       combining gets a 1 KiB prefetch RAM.
     - ``test-dma-rd-stalled-client``, ``test-top-comb-stall``
   * - The two-cycle filter held four compare layers of about 1 ns in one
       stage at L = 8.
     - Serious
     - The first layer is wiring and six layers are split three and three,
       each compare doing the metric and index comparison in parallel.
     - ``make synth-prune`` at the slow corner, and ``make synth``
   * - Partial sums at about 7 cells a bit were undercounted and pushed both
       builds to their area limits.
     - Serious
     - The separate 64:1 read multiplexer was dropped, the frozen masks were
       moved to small RAMs and the budget was redone.
     - ``make synth`` area per unit
   * - Decoded bits per path in flops cost about 41,000 cells, taking the
       default build to about 185,000.
     - Serious
     - A survivor memory row per information leaf and a traceback after the
       verdict. The feature and the area target stand.
     - ``test-dec-l8``, ``test-dec-l4`` (several CRC passes and none),
       ``test-top-dec-mix``
   * - A = 1,013 and E = 1,060 is two codewords in TS 38.212 but was decoded
       as one.
     - Minor
     - Segment when A >= 1,013, or A >= 360 with E >= 1,088.
     - ``test-top-seg``, ``test-top-seg-comb`` (A = 1,013 and 1,012 at E =
       1,060, and both sides of A = 360 at E = 1,088)
   * - Context 3 holds N = 512 and E = 600, and an accumulate names it with E
       = 700. One rule kept the context and another freed it.
     - Minor
     - A mismatch completes ``COMB_ERR`` before any data moves and leaves the
       context as it was.
     - ``test-top-comb-rules`` (that case, then a matching accumulate),
       ``test-comb``
   * - A = 100 and E = 100 give K = 111 with 100 usable positions.
     - Minor
     - K + n_PC > E completes ``INVALID``.
     - ``test-jobq`` (E = 100 and 110 invalid, E = 111 valid),
       ``test-top-review``
   * - Copies +100, +100, -100, -60 of one position at E = 4N. An 8-bit
       running sum gives -33 where the sum is +40.
     - Minor
     - Repetitions are summed in at least 13 bits and saturated once.
     - ``test-rrec``
   * - Shortening with scale 3 turned the +127 fill into +15 against channel
       LLRs of up to 31.
     - Minor
     - Shortened positions are written as +31 after the shift.
     - ``test-rrec``
   * - N = 1,024 with K about 100 at low SNR. The single path's metric
       saturated over the frozen prefix and the first split tied.
     - Minor
     - Metrics are normalized at every leaf from a registered minimum.
     - ``test-prune-l4``, ``test-prune-l8`` (1,000 leaves with one path),
       ``test-dec-l8`` (N = 1,024, K = 100 at low SNR)
   * - A 4-entry ring whose fetched slots were reposted while their jobs were
       still in the block held two jobs with one (ring, index).
     - Minor
     - The consumer index advances when the completion record is written.
     - ``test-jobq``, ``test-top-review`` (4-entry ring kept full)
   * - The staging banks needed 566 entries at E = 8,192 with the plain
       diagonal skew, against 512.
     - Minor
     - The staging mapping is linear (bank k mod 16, address k / 16), so each
       bank holds exactly 512 entries. A column write stops before the lane
       that would meet a bank twice, checked for every E.
     - ``test-rrec-staging-map``, ``test-rrec`` at E = 8,192
   * - Counting and wording slips (30 LLRs per path at levels 1 to 4, the
       encoder staging array below the macro threshold).
     - Minor
     - Corrected.
     - ``make synth-default``, whose netlist holds no macro for the
       encoder's transform staging (``u_stage``), and ``test-dec-l8``,
       which decodes through the 30 flop LLRs per path of levels 1 to 4
   * - A reset of the block alone in mid-traffic leaves AXI bursts open, and
       the memory then delivers stale beats to new jobs.
     - Serious
     - The specification requires ``rst_n`` to be asserted together with the
       interconnect and memory reset, as AXI has one reset for both ends.
     - ``test-top-reset``, ``test-top-reset-small`` (mid-traffic reset with
       the memory model reset too, then an access in the first cycle)
   * - A segmented job's second codeword finds both channel-buffer slots
       taken by later jobs, one of which waits for the first job's context.
     - Serious
     - A segmented job's second codeword has first claim on the next free
       slot, and a job waiting for a busy context holds no slot.
     - ``test-top-comb-wait-seg``
   * - Aborts of jobs still in the ring (20 and 30 of ring 2) and of a
       running job, one after another, with one abort register.
     - Serious
     - Rings have at most 256 entries, and one abort bit per entry remembers
       every outstanding request until the descriptor is fetched.
     - ``test-jobq`` (several aborts in the ring), ``test-top-abort``,
       ``test-top-review``
   * - Finished encodes of ring 3 hold ten table places while they wait
       behind a decode, and a later encode on ring 1 waits some 70,000
       cycles.
     - Serious
     - Two table places are reserved for each ring and eight are shared,
       finished jobs counted.
     - ``test-jobq`` (reservation case)
   * - 32 repetitions at N = 256 with noise deviation 30. The sums are
       clipped to 8 bits before the scale and about half saturate.
     - Serious
     - The unsaturated sum is shifted by the scale first and saturated
       after.
     - ``test-rrec`` (E = 8,192 at N = 256 with every scale)
   * - At L = 4 with path 0 at 4,095 and a negative LLR, both candidates
       saturate and the disagreeing bit 0 had the smaller key (metric, p,
       bit), so the wired first layer was wrong.
     - Serious
     - The key is (metric, p, d) with d = bit XOR hard decision, so the
       agreeing candidate always sorts first.
     - ``test-prune-l4`` (this case), ``make formal-prune``
   * - Partial sums of every level were held in flops with a copy select per
       bit. ``ogc_psum`` measured 62,299 cells at L = 8, and with the other
       units at their allocations the default build cannot meet 150,000 cells.
     - Serious
     - Levels 5 to 8 are stored once per left child in one single-port bank
       per level and shared on clone through a second pointer table. The
       combine runs one chunk ahead of the g that reads it, and level 9 is
       taken by that g as it is combined. The combine formula was worked by
       hand for N = 4 and for a level-6 combine against the polar transform.
       The sharing at splits, parity-check leaves, the last leaf, the root and
       the bank use were checked as well, and all held.
     - ``test-dec-l8``, ``test-dec-l4`` (bit-exact with the model, shared
       reads at every level), ``make formal`` (``formal-ptr-llr``,
       ``formal-ptr-psum``), ``make synth-default``, ``make synth-small``
   * - The departure for decoded bits still quoted 185,000 cells for the
       default build, a figure from before the unit allocations.
     - Minor
     - The decoder specification states both storage departures with
       current figures. Decoded bits in flops would bring the default build
       to about 146,500 cells and the small build to about 80,000.
     - ``make synth-default``, ``make synth-small`` (cells per unit)
   * - From a random start state, a RAM bit of ring 0 index 0 reads 1 and a
       job that nobody aborted completes ``ABORTED``. An abort of index 5
       and the fetch that clears index 4 both rewrite word 0, and the later
       write drops the abort.
     - Serious
     - The abort bits sit in a 32 x 32 RAM that a sweep clears after every
       reset. Fetches and abort requests wait for the sweep, and an abort
       and a clearing read of one word are kept at least two cycles apart.
     - ``test-jobq`` and ``test-jobq-random-state`` (both orders at the
       closest spacing, a start with the RAM full of ones),
       ``test-top-queue-boot``, ``test-top-queue-word`` and their small-build
       runs
   * - An LLR buffer at byte offset 5 returns a 16-beat burst on consecutive
       cycles. Beat t + 1 needs the realignment carry that beat t wrote, so
       per-beat state in a single-port RAM stalls R or shifts the LLRs.
     - Serious
     - Only static per-burst metadata leaves the flops. The carry, beat
       counts and pointers stay in registers.
     - ``test-dma-unaligned`` (offset 5 with a run of at least 16 beats of
       one ID, every offset, interleaved IDs under stalls), ``test-top-dma``,
       ``test-top-dma-small``
   * - Sixteen table-resident jobs aborted on one ring complete back to
       back, and a completion count and an abort count tick in the same
       cycle into one shared incrementer.
     - Serious
     - Only the eight completion-status counters share an incrementer,
       because a completion has exactly one status. The three error counters
       keep their own.
     - ``test-jobq`` (a completion every cycle, 16 aborted jobs and 24 CRC
       failures), ``test-top-queue-counters``, ``test-top-queue-counters-small``
   * - A job found by an abort after its engine finished completes
       ``ABORTED`` although its output may already be written, and the
       testbench accepted any bytes in the output of an aborted job, so a
       partial output would have passed.
     - Serious
     - The specification fixes the outcome: the output buffer of an aborted
       job is unchanged or holds the whole output, nothing outside the job's
       buffers but its context's sums is written, and the record carries
       ``CRC0``, ``CRC1`` and ``SEG`` 0.
     - Every abort test checks the output against the model's whole output
       and the bytes written before posting (``test-top-abort``,
       ``test-top-abort-dec``, the step-file aborts, the queue tests), and
       the sweeps above check every written byte of each run
   * - A segmented job is aborted while its first codeword waits full for
       the decoder and a plain decode is written out. Its second codeword is
       skipped while the payload join writes the other job's result, and the
       sequencer sends the join a cancel for a first payload that was never
       loaded.
     - Minor
     - The sequencer cancels only a payload that the join holds, and the
       join acts on a cancel only in its hold state.
     - ``test-top-abort-dec``, ``test-top-abort-seg`` and
       ``test-top-abort-seg-small`` (the abort swept over the states of both
       codewords, with the other slot holding a plain decode, in both
       orders), with the ``c_abort_seg_*`` covers in ``ogc_seq_chk``
   * - A plain decode is written out while a segmented job beside it, whose
       first codeword was aborted while full, is skipped. The skip clears the
       cycle count that the plain decode's completion takes at the end of its
       write, so the job completes ``OK`` with ``CYCLES`` 0.
     - Minor
     - The cycle count changes only at a verdict. A second codeword
       skipped after a failed first one reports 0 cycles through the
       failure flag instead.
     - ``test-top-abort-seg`` (seed 141), and ``a_pending_cycles`` in
       ``ogc_seq_chk`` in every top-level test
   * - An abort reaches a decode during its traceback, which the
       specification lists as leaving the output buffer unchanged, but the
       payload was written.
     - Minor
     - The payload join drops an aborted payload instead of raising its
       write command, and the job completes ``ABORTED``. A write whose
       command is raised runs to its end.
     - ``test-top-abort-dec``, ``test-top-abort-sweep-dec``,
       ``test-top-abort-sweep-dec-small`` (an abort at every cycle around the
       result write), ``test-top-abort-seg``, with ``a_wr_*`` and
       ``c_abort_in_write`` in ``ogc_seq_chk``
   * - An abort reaches an encode job in the cycle its transform ends. The
       job completes ``ABORTED``, but its codeword write command is raised
       anyway and accepted. No data follows, so the DMA waits for the beats
       of that command and the next encode's write command waits behind it
       for ever.
     - Serious
     - An abort that ends a job before its write command is offered drops
       the command. A write client owes every beat of an accepted command,
       and the checker of ``ogc_dma`` asserts for each client that beats
       follow accepted commands, that the last flag marks exactly the final
       beat and that a client owing beats offers one within 64 cycles.
     - ``test-enc``, ``test-enc-rand``, ``test-enc-backpressure`` (an abort
       in the cycle the command is raised, with and without a transform
       pass), the write-client assertions in the DMA unit tests and every
       top-level test, ``test-top-abort-sweep-enc``,
       ``test-top-abort-sweep-dec``, ``test-top-abort-sweep-dec-small`` and
       ``test-top-abort-sweep-spill`` (one abort per cycle from before the
       first AW to after the last B), and ``make soak``
   * - The latency job with simplified nodes was projected at about 1,500
       cycles by scaling a node cost model that counted level-0 operations
       the decoder never spends. Counted item by item it is about 1,990,
       with ten cycles left for the overheads of 95 nodes.
     - Serious
     - The parity fix of an SPC node is folded into its first split, the
       projection was redone item by item and the target is 2,300 cycles.
       The built decoder takes 2,232.
     - ``test-top-latency`` (both modes at L = 1, 2, 4 and 8, with the
       cycles of every node kind from ``ogc_node_mon``),
       ``test-top-latency-nodes``
   * - A rate-1 node of 16 leaves at L = 8 makes 7 splits. Writing a
       survivor row per split gives 7 rows of flip bits where the traceback
       needs 16 rows of u in leaf order, and a split that clones a slot
       loses the slot's codeword, entry slot and SPC toggle.
     - Serious
     - Every slot keeps node registers (codeword, entry slot, toggle) that
       a clone copies. A split writes no row and changes no CRC,
       parity-check or partial-sum state. The node commits once at its end
       (u = beta G, CRC, parity check, partial sums, one row per information
       leaf in leaf order, the first holding the entry slot).
     - ``test-dec-split-l8``, ``test-dec-split-l4`` (rate-1 and SPC nodes of
       every size at every L, splits landing on cloned slots, payload bits
       in node rows), ``cp_node_rate1_split_clone``,
       ``cp_node_spc_split_clone``, ``cp_node_rate1_one_path``, and the
       entry-slot and commit assertions of ``ogc_dec_chk``
   * - An SPC node of 4 leaves at L = 2 with alpha = (-127, -127, -127,
       +127). The parity is odd, the split on bit 1 then costs nothing, and
       under a (metric, p, bit) key the flip sorts ahead of the keep, which
       breaks the wired first layer of the filter. A repetition node whose
       two metrics saturate does the same.
     - Minor
     - Every split is keyed (metric, p, d), with d = 0 for the keep, or at a
       repetition node for the smaller saturated metric with bit 0 on a tie.
     - The model tests of that case at L = 1 and 2, the tie and saturation
       cases of ``test-dec-nodes-l8`` and ``test-dec-split-l8``,
       ``formal-prune-node`` (ties and saturated metrics covered),
       ``cp_node_rep_tie``, ``cp_node_split_tie``,
       ``cp_node_rep_both_saturate``
   * - A = 16 and E = 100 (N = 128, parity-check leaves 61, 91 and 116).
       Classified from the mask alone, leaves 88 to 91 form a repetition
       node whose last leaf is a parity check, and leaves 60 to 63 and 116
       to 119 SPC and rate-1 nodes, so the parity-check bit is split on or
       forced to 0.
     - Minor
     - The classifier compares the job's parity-check positions with each
       node's leaf range, and a node that holds one is walked below.
     - ``test-top-node-pc``, ``test-top-node-wide-pc`` and their small
       builds, the parity-check cases of ``test-dec-split-l8`` and
       ``test-dec-split-l4``, the classification tests of the model, and
       the parity-check assertion of ``ogc_dec_chk``
   * - A rate-0 node at leaves 256 to 287, a left child at level 5, leaves
       its partial sums unwritten. The g of leaves 288 to 319 reads them
       through the pointer table and finds the codeword of leaves 192 to
       223.
     - Minor
     - A node clears the flop partial sums below its level and sets a zero
       flag for each stored level below it, which a combine reads as zero
       until that level is written again. The node's own codeword is built
       by the combine that follows.
     - ``test-dec-nodes-l8``, ``test-dec-nodes-l4`` (rate-0 and repetition
       left children at levels 5 to 9), ``formal-psum-store``,
       ``formal-ptr-llr-node``, and the zero-flag assertions of
       ``ogc_psum_store_chk``
   * - The latency job with the rows of each node written one a cycle at
       its end. The backlog reaches 16 rows at L = 8 but 26, 109 and 164 at
       L = 4, 2 and 1, and the first pass of an adaptive decode stalls.
     - Minor
     - The survivor memory keeps even and odd rows in two banks, a node's
       rows are written two a cycle, and the walk holds a decision step only
       while more than 8 (or 12) rows are left. The cycles are reported at
       every L.
     - ``test-top-latency`` (L = 1, 2, 4 and 8), the row-hold assertions of
       ``ogc_psum_chk``, ``cp_node_rows_at_step``
   * - A search entry with A = 140 at AL 8 (E = 864, N = 512) at L = 8,
       with sibling rate-1 nodes at leaves 480 to 495 and 496 to 511. The
       first node's commit feeds its 16 bits into the syndromes two a cycle
       over 8 cycles, and the sibling's first split assigns slots in the
       sixth. A clone then copies a syndrome and RNTI mask that still miss
       bits, and the transmitted DCI is reported as a miss.
     - Serious
     - The next slot assignment waits until the commit's drain has ended,
       and the wait is counted in the entry's cycles. Every CRC check of a
       node happens inside its drain.
     - ``test-dec-dl-l8`` and ``test-dec-dl-l4`` (the A = 140 sibling
       cases with and without ``FULL``, CRC bits inside rate-1, SPC and
       repetition nodes, the syndrome and mask of every live slot compared
       with the model after every step), the drain-hold and clone-copy
       assertions of ``ogc_dl_chk``, ``cp_dl_drain_hold``,
       ``cp_dl_walk_hold``, ``cp_dl_crc_rate1``, ``cp_dl_crc_spc``,
       ``cp_dl_crc_rep``
   * - A search of 12 entries in which entry 3 hits and writes its record
       and the LLR read of entry 5 fails while entry 4 decodes. Whether entry
       4's record is written depends on when the error arrives, and the
       interface said that ``READ_ERR`` writes no output.
     - Minor
     - The entries before the failing one finish and write their records,
       none is written from it on, and the completion gives the count in
       ``HITS``. An abort leaves only whole records and their count. The
       interface specification states both rules for opcode 4.
     - ``test-top-search-errors`` and ``test-top-search-abort`` and their
       small builds (a read error on each entry of short lists, a record
       write error, an abort swept over search jobs, each checked against
       the model's records and count), ``cp_seq_srch_rd_err_first``,
       ``cp_seq_srch_rd_err_middle``, ``cp_seq_srch_rd_err_last``,
       ``cp_seq_srch_wr_err`` and the ``cp_seq_srch_abort_*`` points
   * - A short code with A = 1 and Qm = 1 (P = 1), E = 40, every LLR +127.
       Sums of 13 bits, sized for 32 copies of a polar position, wrap 5,080
       to -3,112, so the bit is decided as 1 and the job completes ``OK``.
       A = 2 with Qm = 1 fails from E = 97 and the block code from E =
       1,025.
     - Serious
     - ``ogc_rmd`` sums exactly: the accumulators that A = 1 and A = 2 use
       hold 21 bits, enough for all 8,192 copies of one position, and the
       block code's hold 16 bits for its 256 copies. A beat with P below 16
       folds its copies of one position through an adder tree. Each sum is
       shifted and saturated once.
     - ``test-rmd`` (E = 8,192 with all +127, all -128 and alternating
       LLRs at P = 1, 3 and 32, against the model), ``test-top-short-codes``
       and ``-small`` (full-scale LLRs at E = 40, 97 and 1,025),
       ``cp_rmd_saturated``, the ``cp_rmd_fold`` points, the model's
       ``test_short.py``
   * - Polar and short jobs alternate, and a short job takes a channel-buffer
       slot. The back end keeps job order, so each polar fetch and rate
       recovery (about 2,250 cycles at E = 8,192) waits for the slot, the
       decoder idles about 1,950 cycles per polar job, and the whole mix
       takes about 165,000 cycles.
     - Serious
     - A short job takes no slot and no code construction. ``ogc_rmd`` has
       its own accumulators and decides and writes beside the decoder core.
       Its read shares the rate-recovery read client in dispatch order, and
       the job table writes completions in ring order.
     - ``test-top-load`` (the whole mix in one run: 24 decodes, 48 encodes,
       three searches of 12 entries, 64 short jobs) and
       ``test-top-load-small`` (24 decodes at L = 4 and 64 short jobs), both
       within 160,000 cycles, ``test-top-short-order`` and ``-small``,
       ``cp_seq_short_overtake``, ``cp_seq_short_wait_front``,
       ``cp_seq_polar_wait_short``
   * - A short job with A = 5 and E = 36 writes context 3 as first, and a
       polar job with A = 12 and E = 36 (N = 32) accumulates on it. N, E and
       segmentation match, so block-code sums are added to mother-order
       LLRs. For A = 2 the context's N field cannot even hold P.
     - Minor
     - Soft combining is not offered for short codes. A short-code
       descriptor with ``COMB_OP`` nonzero completes ``INVALID`` and leaves
       every context as it was. The interface specification says so.
     - ``test-top-short-invalid`` and ``-small`` (``COMB_OP`` 1, 2 and 3,
       context registers read before and after, and on the default build a
       polar accumulate on the context that still behaves as the context
       says), ``test-jobq``, the model's ``test_short_job.py``
   * - The small build with the search, 72,023 cells after synthesis,
       holds 82,273 after layout (1,750 tie cells, 624 clock-tree cells,
       the rest repair buffers), over its target of 80,000. The margins of
       the area budget had been counted on synthesis.
     - Serious
     - The block targets are counted on the routed netlist. The search is
       built only with the encoder, so the uplink-only small build leaves it
       out. The cells that layout adds are counted by kind in every layout
       run and cut at their causes: no constant on a RAM macro's write mask
       or spare columns, a netlist optimized over the unit borders, hold
       cells for hold repair, a clock tree of fewer levels, placement by
       wire length, and a registered reset and register write path so that
       fewer ports reach registers straight.
     - ``make pnr`` of both builds, whose check prints the cells that
       layout adds by kind and fails on a missing or unreadable figure
   * - Caps after layout of 143,000 and 73,000 cells, plus the short codes'
       6,000 synthesized cells at 15 % growth, leave about 100 cells in the
       small build, and the search cost 1.5 times its synthesized cells
       after layout there.
     - Minor
     - Before short codes the builds must hold at most 141,000 and 71,000
       cells after layout, and ``make pnr`` is run again when they land.
     - ``make pnr`` of both builds (figures in the synthesis guide, section
       Layout)
   * - The area paragraph of the plan still gave the search 5,000 cells in
       the small build, so a designer could budget for logic that the build
       no longer has.
     - Minor
     - The search has 8,000 cells in the default build and none in the
       small build (``syn/budget.tsv``).
     - ``make synth``, whose summary shows the search's line as not in the
       small build's netlist
   * - An opcode-4 descriptor fetched by a build without the encoder had
       three outcomes in three places of the plan (a missing-feature status,
       ``INVALID``, an error status), so model, tests and RTL could
       disagree on the status and the counters.
     - Minor
     - It completes ``INVALID`` whatever its other fields hold, touches no
       data and counts only in ``CNT_STATUS`` of ``INVALID``. The search
       counters read 0 and ignore writes in such a build. The interface
       specification states it once.
     - ``test-jobq-small`` (valid and invalid searches between decodes),
       ``formal-jobq-small``, the model tests of the four builds without the
       encoder, ``test-top-search-small`` and the other small-build search
       tests, the ``test-top-build-enc0-*`` mixes and
       ``test-top-gate-mix-small``
   * - The small build's search tests, written for a build with the search,
       would receive ``INVALID``, and a combined load mix with encodes and
       searches would be rejected by the small build, so its load would
       never be measured.
     - Minor
     - The search tests of the small build keep their names and job streams
       and check the ``INVALID`` rule (each record, memory untouched, every
       counter). Every other build with the encoder runs a search in its job
       mix, and the gate-level mix holds a search. The small build's load mix
       holds only job kinds it has.
     - ``test-top-search-small``, ``-mixed-small``, ``-errors-small``,
       ``-abort-small``, ``-reset-small``, ``-mix-small``, the
       ``test-top-build-*`` mixes, ``test-top-gate-mix`` and
       ``test-top-gate-mix-small``, and the sign-off gate-level test
