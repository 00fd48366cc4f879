Known issues
============

Each line is a missed target, a feature not yet built, a failing test or a
known weakness, with its reason. Failing tests listed here are named in
``dv/known_failures.txt``, so ``make test`` reports them without failing.

Missed targets
--------------

Simplified-node decoding is over the cells set aside for it, 12,000 in the
default build and 6,000 in the small build. Against the revision before simplified nodes (102,264
and 57,082 cells) it adds 18,602 cells to the default build and 9,395 to the
small build (``make synth-default``, ``make synth-small``):

.. list-table::
   :header-rows: 1

   * - Sub-unit
     - Default build
     - Small build
   * - ``ogc_dec_split`` (node registers, ranking searches), new
     - 8,665
     - 3,783
   * - ``ogc_dec_node`` (node LLRs, penalty sums), new
     - 5,542
     - 2,817
   * - Growth of ``ogc_psum`` (commit, row buffer, zero flags)
     - 1,979
     - 911
   * - Growth of ``ogc_prune`` and ``ogc_dec_sched``
     - 1,556
     - 997
   * - Growth of ``ogc_seq`` and ``ogc_rrec_join`` (mask-word flags)
     - 633
     - 611
   * - Growth of the other units and the glue
     - 227
     - 276

This is the best of two attempts. The first build of rate-1 and SPC nodes
added about 26,500 and 12,300 cells. The second cut the node LLR register
to raw LLRs whose halves swap, searched eight lanes a cycle, summed P0 and P1
in one adder tree per path and wrote survivor rows two a cycle. The node
registers of every slot with their clone selects, the ranking searches of
every entry slot and the node LLR register still take most of it. These
figures are from the revision that added simplified nodes. On this revision
the node units hold 14,005 and 6,455 cells (``make synth-default``, ``make
synth-small``), and both block targets are met.

Units over their allocations
----------------------------

The allocations of the unit interfaces (section "Area") are checked against
the synthesis that keeps the units apart (``make synth-default``, ``make
synth-small``). These are over, by what simplified nodes and the downlink
search added to them:

.. list-table::
   :header-rows: 1

   * - Unit
     - Default build (allocation)
     - Small build (allocation)
   * - ``ogc_psum``
     - 15,092 (12,000)
     - 7,808 (6,700)
   * - ``ogc_prune``, ``ogc_dec_sched``
     - 9,302 (8,000)
     - 3,865 (3,000)
   * - ``ogc_seq``, ``ogc_rrec_join``
     - 6,643 (4,000)
     - 5,109 (4,000)
   * - Simplified nodes
     - 14,005 (12,000)
     - 6,455 (6,000)
   * - ``ogc_regs``
     - 3,257 (3,000)
     - within
   * - Glue in ``ogc_dec`` and ``ogc_top``
     - 647 (500)
     - within
   * - ``ogc_jobq``
     - 7,002 (7,000)
     - within

``ogc_jobq`` is over by 2 cells since an offered job whose abort is found is
withdrawn. Its dispatch grew by 53 cells and its abort logic shrank by 50,
and cells of unchanged sub-units moved by up to 11 between runs. No trim was
tried, because the RTL would then have needed a second layout run. The
sequencer grew by 167 cells in the default build and 197 in the small build
with the context end that travels with each completion and the per-job
abort flags. In the small build, which has no combining store, that logic
drives nothing. Its netlist of layout grew by 228 cells in all, against 819
in the default build.

The trims of this revision took the slot index of the small build to 2 bits,
the split penalties to their value widths, the encode dispatch and the
search out of the small build's job queues, and one buffer per constant port
bit out of the sequencer. The syndrome and RNTI-mask registers of every path
with their clone selects, the node registers and ranking searches of every
slot, and the sequencer's record and entry state still hold most of the
excess. Every block target is met in synthesis and after layout.

Measured on release 1.3, short-code decoding is within its 6,000 cells when it is counted as the
difference between the builds (5,901 in the default build and 5,630 in the
small build against the revision before, units kept apart) or as
``ogc_rmd`` with the growth of the sequencer (5,899 and 5,929). Counted by
parts, as the unit interfaces count it, with the growth of ``ogc_jobq`` and
``ogc_regs`` as well, the default build holds 6,113 and is 113 cells over
(``make synth-default``). The unit had two attempts: the first came to
6,155 cells, the second to 5,579. Of ``ogc_rmd``'s cells about 134 drive
port bits that are constant (the upper write data, length and last bits) in
the synthesis that keeps the units apart. The netlist of layout folds them.

Every other target is met. Both builds meet 320 MHz at the slow corner in
synthesis and after layout, lay out with no DRC violation and pass sign-off
(``make pnr``, ``make signoff``, see the synthesis guide). After layout the
default build holds 139,383 standard cells and the small build 72,340, under
the block targets of 150,000 and 80,000 (``make pnr``). The latency job decodes in
2,232 cycles with simplified nodes and 4,009 with ``LEAF``
(``make test-top-latency``, targets 2,300 and 4,600).

Downlink search
---------------

The search is built only with the encoder. Against a synthesis of the
revision before it (121,291 cells with the units kept apart) the default
build holds 5,737 more cells, within the search's 8,000 (``make
synth-default``). That difference also holds this revision's other changes.
When the search landed, it added 6,292 cells to the default build and 5,374
to the small build, which no longer has it:

.. list-table::
   :header-rows: 1

   * - Part
     - Default build, when the search landed
   * - ``ogc_dl_walk`` (pattern walk, its FIFO and the two column-table reads), new
     - 1,510
   * - ``ogc_dl_syn`` (syndrome and mask steps of every slot), new
     - 1,384
   * - ``ogc_jobq_search`` (entry checks and store), new
     - 480
   * - Growth of ``ogc_seq`` and ``ogc_rrec_join`` (entries, search fields,
       records)
     - 1,464
   * - Growth of ``ogc_psum``, ``ogc_jobq``, ``ogc_regs`` and the glue
       (syndrome and mask registers with their clone selects, row values,
       counters)
     - 1,454

Soak runs
---------

``make -j3 soak`` ran the whole list of this revision: 50 tests with the
seeds 301 to 320, 1,000 runs. The list now holds the short-code tests
(``top-short-codes``, ``top-short-invalid``, ``top-short-order``, the
short-code abort sweep, error and reset tests, each on both builds) beside
the abort, error, reset, load, adaptive, node and search tests. 982 runs
passed and 18 failed:

.. list-table::
   :header-rows: 1

   * - Runs
     - Cause
     - State
   * - ``top-reset-short`` and ``-small``, 16 seeds
     - ``a_r_stable`` and ``a_ar_stable`` of ``ogc_axi_chk`` fired after a
       reset of one cycle in the middle of a read burst. ``disable iff``
       reads the reset after the edge where the reset ends, so an attempt
       started there from the beat that the reset took away.
     - The checker's payload-hold assertions take the sampled reset in
       their antecedents. The 16 runs pass again with the same seeds.
   * - ``top-reset-small``, seed 310
     - ``a_tb_step`` of ``ogc_dec_chk`` fired the same way after a reset in
       the middle of a traceback.
     - Fixed the same way. The run passes again.
   * - ``top-search-reset-small``, seed 311
     - The testbench draws the reset 100 to 1,500 cycles after the doorbell.
       In the small build every search of the list completes ``INVALID`` at
       once, and with this seed all eight jobs had completed (by cycle
       5,955) before the reset came, so the test reports that the reset
       was not in mid-traffic. No design check failed. The revision before
       passed the same seed, because its timing differed.
     - Open. The draw would need to follow the length of the traffic. It
       fails only in the soak, whose seeds ``make test`` does not use.

The first two causes are checker faults of the same kind as the one that
``test-top-reset`` met in ``ogc_froz_chk``, which is fixed too. Other
assertions with ``|=>`` that are not guarded this way could still fire after
a reset of one cycle; only these three fired in the 1,000 runs. The soak ran
on the RTL of this revision. The reruns used the fixed checkers.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Node corner cases in the decoder core test
     - The decoder core testbench counts repetition ties, penalties above
       4,095, equal candidates and rate-0 saturation from ``nd_p0``,
       ``nd_p1`` and the metrics, but not a repetition node whose m0 and m1
       both saturate, because it cannot see M. That case is checked only
       through the model's comparison after every step, on the level-9 node
       of the node cases, which the generator requires. It does not read the
       split positions or tau either, so a wrong position or toggle shows
       only through the penalties, metrics, codewords and decoded bits.
   * - Node checkers and the pending normalization
     - ``ogc_cover_node`` keeps its own copy of the pending normalization M.
       Its assertions check the metrics after a rate-0 node or a single step
       exactly, but after a split only that every survivor holds the keep or
       the flip metric of its parent, not which of the two.
       ``cp_node_rows_at_step`` takes a decision step from the ``info_done``
       three cycles later, because no signal of ``ogc_dec`` that the unit
       interfaces name marks an information leaf by itself.
   * - Steps in the cycle of an early stop
     - ``test-top-search-stop-step`` meets an early stop with a single step
       through four lists picked on the decoder timing of this revision (24
       of 2,400 random lists at L = 1 met). A change of the decoder's cycle
       timing can move the stops off the steps; the test then fails on its
       own count and the lists must be picked again. No probe run (these
       2,400 lists, 1,500 more at L = 1 and 500 at L of 1 to 8) met a
       rate-0 step or an ``info_done`` at an early stop, so the early-stop
       skips of ``a_live_count`` and ``a_wide_entry_copy`` come from reading
       the RTL and no test reaches them.
   * - Reach of the node saturation points
     - ``cp_node_rep_both_saturate`` and ``cp_node_rate0_saturate`` are each
       reached by two or three steps of the jobs of ``node_levels.txt`` that
       the model showed to reach them (A = 31, E = 400 and A = 23, E = 605
       with weaker LLRs). The older saturated jobs of that list no longer
       reach them, because a rate-1 or SPC split drops a saturated path
       before the next repetition node. Other noise draws or a change of the
       node rules can lose them.
   * - Independence of the rate-1 and SPC model
     - The recursive model and the fast kernel of the accuracy run decode
       rate-1 and SPC nodes in two separate implementations that agree on 200
       random codes, but both were written from one reading of the
       specification. The hand-worked model tests are the check against
       that reading.
   * - Abort sweep of the waiting first codeword with combining
     - ``test-top-abort-wait-comb`` decodes its plain and segmented jobs with
       ``LEAF`` set. With simplified nodes the decodes were too short for any
       abort of the sweep to reach ``c_abort_seg_full_none`` and
       ``cp_seq_abort_between``. The same sequencer states with simplified
       nodes are reached only by the other segmented sweeps.
   * - A completion beside an error response
     - ``cp_cnt_cpl_beside_err`` is reached only when a completion and an
       error response happen to meet in one cycle. With simplified nodes the
       seed of ``top-queue-counters`` that reached it (215) no longer did, and
       with the search's register changes 223 no longer did either, nor did
       225 once the reset and the register writes were registered. Its seed
       is now 228, the first above 225 that reaches it in the coverage
       build. A later change of timing can lose it again.
   * - Abort points met by spacing
     - The registered reset and register writes moved every abort of the
       sweeps by a cycle, and ``cp_seq_abort_check`` (an abort during a
       context check, a window of about one cycle) and
       ``cp_seq_srch_abort_record`` (an abort while a hit record is written)
       were no longer reached. ``test-top-abort-sweep-spill`` now aborts
       every 26 cycles before its dense window instead of every 32, and
       ``test-top-search-abort`` sweeps 30 points of each list instead of
       24, the spacings that reach them in the coverage build. Neither is
       aimed at the state, so a change of timing can lose them again.
   * - Early aborts of a search that are not found
     - In ``test-top-search-abort`` some aborts early in a search (152
       cycles after the post of ``err_four_l2``, for example) report the job
       not found, and the search completes ``OK`` with every record. The
       same happens on the revision before this one. The test accepts either
       outcome of each abort and checks the records, but does not check that
       an abort of a running search is found. The cause was not analysed.
   * - Survivor-row stalls
     - A rate-1 or SPC node writes its rows two a cycle after the commit, and
       the walk holds the next decision step while more than 8 or 12 rows
       are left. The cycles of ``make test-top-latency`` include these
       holds, but no target counts them on their own.
   * - Search state of dead slots
     - The decoder unit tests compare the syndrome and RNTI mask of live
       slots only, because the specification leaves those of a dead slot
       undefined. After an early stop, the steps that the decoder had
       already started are not compared.
   * - CI time
     - ``.ci/run`` runs its stages side by side. On a clean clone of this
       revision with an empty ``HOME`` it took 34m36s on 8 cores, against
       34m25s on release 1.3 and the aim of about half an hour, so the aim
       is missed. The run before it, on the revision before this checker
       change, took 40m29s on the same machine, so the time varies by
       minutes from run to run. The coverage builds (32m38s, of which
       1,958 s for the default build's testbench and 1,130 s for the small
       build's) are the critical path. ``make test`` took 12m20s and the
       mutants 14m40s beside them. On a machine with 2 cores it will take
       far longer, and no run there was made.
   * - Cells per unit from a second synthesis
     - The netlist that layout takes is optimized over the unit borders,
       so its cells cannot be given to units. ``make synth`` therefore runs a
       second synthesis that keeps the units apart and reports the cells per
       unit from it. That run holds about 4,000 more cells than the netlist
       of layout in each build, and a unit's allocation is checked against
       it, not against the cells that the unit holds in the layout.
   * - Census of the cells that layout adds
     - ``syn/layout/census.tcl`` sorts new cells by the names that the
       router gives them and learns the running step from the name of the
       flow's log file. A renamed kind would show as other new cells or as
       synthesized cells. Global route runs setup and design repair
       together, so its line is not split by cause. Cell counts of layout
       move by a few hundred between netlists that differ a little, so a
       figure of one run is not a bound.
   * - Layout settings that follow the platform by hand
     - ``syn/layout/config.mk`` replaces the platform's list of cells not to
       use, to let hold repair take the delay cells ``HB3xp67`` and
       ``HB4xp67``, so a later change of the platform's list is not taken
       over. The clock-tree setting that cut its levels (load ratio 1.5) is
       an option of the router that OpenROAD lacks, so it sits in
       ``tools/layout.mk``.
   * - Reset lag of the units
     - The units take ``rst_n`` through one flop in ``ogc_top``, so they see
       one cycle less of reset than the port and leave it one cycle later.
       The ports are held idle in that cycle. ``ogc_top_chk`` asserts that no
       port accepts a transfer in the first cycle after ``rst_n`` rises, but
       no top-level test checks that an access offered in that cycle is
       accepted exactly in the second. The registered copy holds no known
       value before the first clock edge, so in a simulation from a random
       start state the units can run one cycle from that state while
       ``rst_n`` is already low. The bound checkers therefore check nothing
       until their reset input has been low once. The first coverage run of
       this revision showed the fault as assertions of many checkers firing
       at the first edge of ``top-abort-held``.
   * - Search descriptors in the small build
     - The testbench cannot see when the job queues find an opcode-4
       descriptor invalid, so an abort that reports "found" after that point
       would pass as long as the record matches ``ABORT_STATUS``. The exact
       check of the error counters against the error bursts on the port runs
       only in the builds without the encoder. No cover point of the top
       level marks an opcode-4 descriptor rejected for the missing encoder
       beside ``cp_val_srch_missing`` of the job queues.
   * - Pointer-table and pruning proofs at MAX_L = 4
     - The slot index is now log2 ``MAX_L`` bits wide, so the proofs at
       ``MAX_L`` = 4 run with 2-bit slots. A 3-bit slot index at ``MAX_L`` =
       4, which no build has, is no longer proved.
   * - Case seeds of the decoder unit tests
     - ``dv/unit/dec/gen_cases.py`` seeds its random streams from the first
       four characters of a seed name, so every ``dec_*`` seed, those of the
       downlink cases included, draws the same stream. Changing it would draw
       every existing suite anew.
   * - Search errors planned on beats
     - The search error tests take the failing entry as the first whose
       16-byte beats meet the error range, and the failed records as those
       whose beats meet it. This holds only while an entry reads the beats of
       its own LLRs and a record writes the beats of its own 32 bytes. A
       design that reads or writes wider would fail these checks without
       breaking the specification.
   * - py3gpp and the search levels
     - py3gpp's rate matching only repeats, so the search lists take
       py3gpp's DCI bits at AL 8 and 16 only. At AL 1, 2 and 4 the DCIs come
       from the model's encoder, and only ``test-top-search-loop`` checks
       them against an encoder of its own, the block's.
   * - Search abort sweep
     - ``test-top-search-abort`` aborts at 25 points evenly spread over each
       list, not at every cycle, and ``ABORTED`` records are checked for
       whole records and bounds on ``HITS`` and ``EARLY``, not for the
       exact count that the abort cycle implies.
   * - Search cycles
     - The model predicts no cycle counts. Search ``CYCLES`` are checked to
       be nonzero, and only printed by ``test-top-search-cycles``.
   * - Verilator runs of the tests
     - The testbenches compile and run under Verilator for ``make coverage``,
       but ``make test`` runs them in one simulator only.
   * - Reach of the segmented abort sweep
     - ``test-top-abort-seg`` aborts every 16 cycles and at every cycle near
       a port event (see the test plan, Abort sweeps). It runs 13.4 million
       cycles a build, about three minutes in the simulator of
       ``make test`` and about an hour in the unoptimized coverage build, so
       ``make coverage`` leaves it out. One coverage run of
       ``test-top-abort-seg-small`` outside that target (56 minutes) reached
       8 of its 12 points and missed ``full_full``, ``tb_fill``,
       ``held_fill`` and ``held_full``, because with memory that never
       stalls the second codeword fills far sooner than the first decodes.
       ``test-top-abort-held`` and ``test-top-abort-wait`` now reach all 12
       on both builds with slow memory, and coverage counts them from those
       runs. ``c_abort_seg_held_full`` holds for one cycle there and is met
       by one offset of a 29-cycle window, and ``c_abort_seg_full_full`` was
       only seen while the decoder held off for two unanswered result
       writes. A change of a few cycles in the sequencer's timing can
       therefore move either point out of reach, and the test then fails
       and names the point.
   * - Layout sign-off scope
     - The slack after layout comes from the flow's extraction with the
       platform's RC rules, and the RAM macros are timed with their one
       Liberty view at both corners. The router's own rule check is the only
       DRC run on the layout. The GDS has not been run through the flow's
       KLayout DRC deck, and no LVS has been run.
   * - Macro placement in layout
     - The RAM macros have no obstruction above their M4 pins, and the
       router reached pins by vias that shorted to the macros' own power
       pins. The hook ``syn/layout/macro_snap.tcl`` moves every RAM macro so
       that no M5 track crosses its pin column and blocks M5 for two tracks
       inside the column, so that pins are entered on M4 from outside. That
       rule was drawn from the routed layouts of this design, not from a
       rule of the platform. Both builds routed clean at their settings and
       at two points above (44 % default, 39 % small), but the flow's macro
       placer can still put two macros with their pin edges facing across a
       narrow channel, which no run of this revision showed.
   * - Timing margin before placement
     - The default build meets the clock before placement by 6.2 ps and
       the small build by 229.1 ps (``make synth``). The path from the
       filter to the partial sums has shown -81.2 ps in one run of the
       default build while ``ogc_rmd`` was changed, and +77.9 ps and +237.2
       ps in others. A run of release 1.3 with only the reset false path
       removed from the synthesis constraints missed by 56.7 ps, from the
       sequencer's slot state through the decode start to the partial sums,
       a path that met by more than 190 ps in release 1.3. Synthesis trades
       spare time for area, so a small change elsewhere can show a miss
       here. After layout the worst setup slack at WC is 389.9 ps and 872.4
       ps (``make pnr``).
   * - Descriptor reads after a fatal error
     - A descriptor read requested before a completion-record write is
       answered with an error can still start on the master port after the
       error, because a requested read is never withdrawn. With seed 221 of
       ``test-top-fatal-halt`` two reads started after the error response,
       one of them 200 cycles later, after ``RING_STATUS`` already showed
       the halt. The interface specification (Errors) allows at most four
       and the test checks that limit. Its first version failed on any read
       once the halt read back, a rule that the specification did not state,
       and the design was not changed to meet it.
   * - Scope of the netlist checks
     - The top-level test and the reset test run at zero delay, so they show
       nothing of timing. The top-level test is one short mix of twelve jobs
       (``dv/tests/cases/gate_mix.txt``) with one seed per build. The
       equivalence checker compares the RAM macros at their pins, so the
       macro contents are covered by the RAM models in simulation only.
       ``make signoff`` takes the routed netlists from the layout results
       folder, and a layout run that is rerun must be checked again.
   * - Second codeword that fails before it decodes
     - When the second codeword of a segmented job stops in rate recovery
       on a read error, the first codeword still decodes if it was already
       full, and the job then completes with the error. The decoder time of
       that codeword is lost, up to about 4,000 cycles. An abort does not
       cost this time, because it also finds the full first codeword and
       skips it.
   * - Spill ahead of the decode
     - A combining codeword spills its new sums and waits for the write
       response before its slot is full, so its rate recovery takes a few
       hundred cycles longer than a plain one. Rate recovery also hands one
       row at a time to the combining store. The next job's decode overlaps
       both, except when two combining jobs follow an idle decoder.
   * - Rate recovery at short codes
     - Rate recovery averages 4.7 LLRs a cycle at E = 8,192 and N = 1,024,
       above its target of 4, but 3.6 at N = 256 (``make test-rrec``), where
       the staging writes dominate.
   * - Ring held behind a busy context
     - A ring whose oldest decode waits for a busy combining context is
       retried every 16 cycles, at the cost of one descriptor-store read. No
       test measures the delay this adds.
   * - Proof scope of the pointer tables
     - ``formal-ptr-llr`` and ``formal-ptr-psum`` prove the pointer-table
       logic against a model in which every path keeps its own copy, by
       k-induction at depth 6 with ``MAX_L`` = 4. They do not cover the RAM
       datapath or the tree schedule, which the decoder unit tests cover.
       At L = 4 both partial-sum stores are flops, so the one-access-per-bank
       assertion sees a RAM store only at L = 8.
   * - Proof scope of the job queues and the context table
     - No job-queue check is unbounded. ``formal-jobq`` checks every
       job-queue property in a free environment for only 20 cycles from
       reset, one or two jobs. ``formal-jobq-deep`` reaches two jobs on each
       of two rings and both kinds of abort in 40 cycles, but only for one
       sequence of posts (two jobs per ring right after reset) with memory
       and engines answering within bounds. A full table, a wrapped ring, a
       full completion ring and rings 2 and 3 are not reached. The decoder's
       retry flags are free, but its CRC flags, ``SEG`` and cycle count are
       tied to 0. Progress is proved only from an engine's answer to the
       record, so a job lost before any engine takes it, or a dropped job
       whose record never leaves, is caught only by the testbenches, which
       wait for every record under a cycle watchdog. ``formal-comb-owner``
       is unbounded but uses 4 of the 32 contexts and no accumulate checks,
       and does not prove that every context end is applied. The bound for the context
       ends did not finish under abc ``pdr``. ``ogc_comb_owner_chk`` covers
       it at full size in every test.
   * - Context end of a failing job aborted late
     - A combining job whose CRC fails and which an abort finds while its
       payload write runs, or between the push of its completion and its
       hand-over, must free its context. ``ogc_comb_end_chk`` asserts the end
       against the job table in every top-level test, and only
       ``test-top-comb-abort-late`` and ``test-top-comb-abort-late-seg``
       abort such a job in that window. Coverage leaves both sweeps out, so
       no cover point counts the case.
       The sweeps reach the window between the push and the hand-over at one
       abort cycle each, and neither aborts an adaptive accumulate whose
       retry also fails. The end depends on two timings of the job queues
       (no abort acts in a hand-over cycle, and the engine abort follows the
       flag by one cycle), which ``ogc_comb_end_chk`` asserts in simulation
       and no proof covers.
   * - Aborts of jobs that wait behind a busy engine
     - ``test-top-abort-behind`` and ``-small`` abort an encode or a
       short-code decode while an earlier job of its kind runs. The
       specification does not say when an encode is taken. The encoder takes
       the next encode and reads its payload while it still encodes the one
       before, so the test aborts before that point. In the case that aborts
       a short-code decode behind three polar decodes, the abort is found
       about 110 cycles before the first decode's output write. The test
       fails on its precondition if that margin closes.
   * - Second codeword of an aborted job
     - A second codeword that waits for code construction when its job's
       abort arrives still runs code construction before it ends the job. It
       reads nothing, but it holds the construction unit for that time.
   * - Expected values of the combining unit test
     - ``test-comb`` and ``test-comb-rand`` compute the expected sums and
       context states in the testbench. The top-level combining tests take
       theirs from the reference model.
   * - Combining checks not run
     - The byte layout of the stored sums in memory is not checked, a
       ``COMB_TIMEOUT`` of 0xFFFF is not run, and the 40-cycle window after a
       slot tick is not probed. The ``CYCLES`` of a segmented job is checked
       against a range (1.5 to 2.5 times a one-codeword job of the same
       code), not against a model value. ``test-top-comb-tick-wrap`` is left
       out of ``make coverage`` because of its length.
   * - Build combinations that do not ship
     - The six combinations other than the default and small builds are
       linted, pass the elaboration checks and run one job mix of 26 jobs
       each (``test-top-build-*``). They run no error, abort, reset or
       register test, are not measured by ``make coverage`` and are not
       synthesized.
   * - Cover points that no coverage run reaches
     - ``make coverage`` reaches every cover point of the test plan except
       ``cp_comb_tick_wrap``, because ``test-top-comb-tick-wrap`` is not run
       by that target, and the level-9 bins of the node cover points, because
       no UCI code has a node at level 9. ``dv/coverage/exclusions.txt`` gives
       the reasons.
   * - Reach of the adaptive abort sweep
     - Three sweeps abort adaptive decodes, all with memory that never
       stalls. ``test-top-abort-adapt`` sweeps one plain ``ADAPT`` decode at
       a time. ``test-top-abort-adapt-seg`` sweeps a segmented job whose two
       codewords both retry, across each codeword's first pass, restart and
       second pass and the time between them, with a plain decode behind it.
       ``test-top-abort-adapt-comb`` sweeps an adaptive accumulate on a kept
       context through both passes and reads the context after each abort.
       These are not swept: a segmented job that retries only one codeword,
       a retry whose second pass fails, a segmented job that combines and
       retries, a retry beside a combining job that spills in the other
       slot, and any of these with slow or stalling memory. The segmented
       sweep aborts every 32nd cycle away from the restarts and the port
       events, so a state that lasts less than that elsewhere can be
       missed. A first and a second pass of one code take about the same
       number of cycles (about 3,100 at N = 1,024 on both builds), so no
       sweep meets a short first pass beside a long second one. Between the
       context check and the first burst on the stored sums, the ports do
       not show whether an abort came before or after the check, so the
       accumulate sweep accepts the context either as it was or freed
       there.
   * - Cover counts in the directed abort tests
     - The simulator of ``make test`` prints no cover counts, so the
       directed abort tests read the conditions of the cover points from
       the bound checkers by hierarchical name. A renamed wire in
       ``ogc_seq_chk``, ``ogc_cover_seq`` or ``ogc_cover_top`` stops the
       testbench from compiling until the names in
       ``dv/tb/tb_top_abort_tests.svh`` follow. The netlist simulation
       leaves these reads out.
   * - Cycle counts of adaptive decodes
     - The reference model does not predict decode cycles. The ``CYCLES`` of
       an adaptive job is checked against the sum of the ``CYCLES`` of twin
       jobs without ``ADAPT`` on the same input (one at the job's L and one
       at ``MAX_L`` for each retried codeword), which the same design
       decodes. Combining jobs get no twins, so their ``CYCLES`` is only
       checked to be nonzero and within the range of a plain job.
   * - Adaptive combining and load
     - ``test-top-adapt-comb-busy`` reads ``COMB_CTX_STATE`` and
       ``COMB_CTX_TICK`` throughout five retried combining jobs (first
       transmissions and accumulates, plain and segmented, kept and freed by
       the final verdict, one with a slot tick during its second pass) and
       once after each record. No register read can land in the two cycles
       between a failing first verdict and the second start, so busy there
       is checked only through the checkers' signals by hierarchical name,
       and only in that test. Each watched job runs alone, so no test reads
       a context during a second pass while a decode of another job fills
       the other slot, and none aborts or injects an error into a watched
       job.
       The adaptive run of ``test-top-load`` fixes its quarter of failing
       first passes by choosing the noise draws (``want=``) of 2 of its 8
       inputs, not by the SNR alone.
   * - Proofs and adaptive list size
     - ``formal-jobq`` and ``formal-jobq-deep`` drive the decoder's retry
       flags from free inputs and prove, within their bounds, that a
       decode is offered with its own descriptor's ``ADAPT``, that a record
       keeps its own job's retry flags with ``OK``, ``CRC_FAIL`` and
       ``WRITE_ERR`` and carries them 0 with every other status, and that
       only a decode with ``ADAPT`` has one set. They assume that the
       decoder sets a retry flag only for a job taken with ``ADAPT``, and
       ``RETRY1`` only for a segmented one. The engines' CRC flags, ``SEG``
       and cycle count are still tied to 0, so no proof covers their
       masking, which the unit and top-level tests check. The sequencer's
       retry rules are checked by the assertions of ``ogc_seq_chk`` in
       simulation only.
   * - Context fields of a first transmission while it runs
     - A first transmission on a free context showed only its busy bit in
       ``COMB_CTX_STATE`` until its record, because the context became
       valid only when its job ended. ``test-top-adapt-comb-busy`` found it,
       and the context table now marks the context valid when its check
       writes the fields. The test reads first transmissions on free
       contexts under ``ADAPT`` only. No test reads a first transmission
       without ``ADAPT``, or one that overwrites a valid context, while it
       runs.
   * - Races hit by chance
     - ``test-top-queue-word`` and ``test-top-queue-counters`` meet an abort
       and a fetch on one RAM word, and counter events in one cycle, by
       timing spread rather than by forcing the cycle, because the cycle is
       not visible at the ports. ``test-jobq`` forces both at the unit level.
       ``test-top-dma-small`` moves decode buffers only, since the small build
       has no encoder.
   * - Abort of a short-code job before its read command
     - ``cp_rmd_abort_cmd`` (an abort of a short-code job whose read command
       has not been taken) is reached by ``test-rmd`` only. At the top the
       read command follows the start by a cycle or two, and the abort
       sweep over short jobs, with an abort at every cycle from 40 before the
       first LLR read, never lands there. Coverage counts the point from the
       unit runs.
   * - Abort between the decision and the payload write
     - ``ogc_rmd`` raises its write command in the cycle of its decision, so
       an abort after the decision always meets a raised write and the job
       completes with its own status, recorded ``ABORTED`` with the whole
       payload written. The abort table's row for a decided job whose write
       is not yet raised is therefore never exercised, and the unit test
       accepts either outcome in that cycle.
   * - Short-code jobs behind the front end
     - A short-code job starts only when the front end has finished every
       read of the polar job ahead of it, including code construction, rate
       recovery, a second codeword and search entries, and a polar job
       waits while ``ogc_rmd`` reads. The load tests meet their budget with
       this order (``make test-top-load``), but no test measures the wait
       itself beyond the cover points ``cp_seq_short_wait_front`` and
       ``cp_seq_polar_wait_short``.
   * - One result write at a time
     - The result writer now keeps one command open until its response,
       from the back end or from ``ogc_rmd``, so the back end can no longer
       offer its next payload write while the previous one waits for its
       answer. A payload write can therefore wait one memory round trip. The
       load and latency tests meet their targets with it, and
       ``test-top-abort-wait`` had to move its traceback aborts (8, 32 and
       128 cycles after the first verdict), because the payload write no
       longer marks where the traceback ends.
   * - Checks of short-code records
     - The top-level testbench checks the ``CYCLES`` of every ``OK``
       short-code job (1 to 300, the same for every job of one A) but not
       of an aborted one, because it cannot tell whether the job had
       decided. The order test asserts that a short job right behind a long
       polar decode writes its payload first, which follows from the
       timing of the design rather than from a rule of the specification.
       The payload bytes after a ``WRITE_ERR`` are not checked, because the
       specification leaves them open.
   * - Lanes past E
     - ``test-rmd`` fills the lanes of the last beat past E with noise, so a
       unit that summed them would fail. The top-level tests cannot show it,
       because the DMA delivers those lanes as 0.
   * - Proofs and short-code jobs
     - The job-queue proofs (``make formal``) tie the short-code result
       fields ``dec_done_corr`` and ``dec_done_margin`` to 0 and leave the
       new dispatch fields unread, so no proof covers the validation of
       short-code descriptors, their dispatch fields or the packing of
       ``CORR`` and ``MARGIN`` into the result store. ``test-jobq`` and the
       top-level short-code tests check them in simulation. ``ogc_rmd`` and
       the short-code side of the sequencer have no proof.
