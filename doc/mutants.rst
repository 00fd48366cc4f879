Mutants
=======

The mutants are deliberate test bugs. Each is a one-line fault in the RTL,
planted in a copy of the RTL under ``build/mutants/<id>/`` and never in
``rtl/`` itself, and the test named for it must fail. The table
``dv/mutants/mutants.tsv`` holds 111 of them. The first draw gave 30, 15 in
control logic and 15 in the datapath, later draws added rows of the
combining store, of adaptive list size, of the top-L filter, of
simplified-node decoding and of the downlink search, and the last one added
18 rows over the lines of short-code decoding (``ogc_rmd``, the short-code
side of the sequencer and the job queues). The short-code decoder's rows run
``test-rmd`` and ``test-rmd-random-state``.

Drawing the table
-----------------

``dv/mutants/draw.py`` lists every line of the unit RTL that assigns a signal
or tests a condition, leaving out declarations, port connections, loops and
reset values. It shuffles the list with ``shuf`` and a fixed random source
(``yes mutant_draw_2026``), so the draw repeats. It walks the shuffled lines
and takes the first 15 of each class. A line is control when it is an ``if``
condition, when it assigns a state, valid, ready, enable, counter or pointer
signal, or when it combines such signals in a comparison or a logical term.
Every other line is datapath. The fault of each line is picked from this list
by a hash of the seed, the file and the line:

.. list-table::
   :header-rows: 1

   * - Operator
     - Fault
   * - ``invert_condition``
     - ``if (c)`` becomes ``if (!(c))``
   * - ``eq_to_ne``
     - ``==`` and ``!=`` swap
   * - ``lt_to_le``
     - ``<`` becomes ``<=``, ``>=`` becomes ``>``, and so on
   * - ``and_to_or``
     - ``&&`` and ``||`` swap
   * - ``plus_to_minus``
     - ``+ 1`` and ``- 1`` swap
   * - ``constant_off_by_one``
     - a sized decimal constant is one more (or one less at its maximum)
   * - ``bit_index_off_by_one``
     - a fixed bit index or part-select is one lower
   * - ``swap_operands``
     - the two arms of a ``?:`` or the operands of a subtraction swap
   * - ``stuck_at_0``, ``stuck_at_1``
     - the assigned value is ``1'b0`` or ``1'b1``

A stuck-at fault is only used on a line that no other operator fits. The
common blocks (``rtl/common``) and ``ogc_top`` are not drawn, because they
belong to no single unit.

The table is committed before any run. A row leaves it only when its mutant
does not build or its line is gone. Run ``python3 dv/mutants/draw.py --drop
<id> ...`` from the repository root to take such rows out, and the same
command draws new rows in their place from the current RTL. Earlier rows are
kept, so a later draw only adds rows. ``--add N --units U ...`` draws N more
rows, half of them control, from the named units only, for a unit built
after the first draw, and ``--since REV`` draws only from lines added or
changed since revision REV.

Running the mutants
-------------------

``dv/mutants/run.py`` copies ``rtl/`` into ``build/mutants/<id>/rtl`` and
links every other top-level folder of the repository beside it. It finds the
row's line in the copy by its text (comment stripped), so that unrelated
edits do not move it, and replaces it with the fault. It then runs the row's
test targets with ``make`` inside that folder, so that every file list that
names ``rtl/`` reads the copy.

A row's result is one of:

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
     - Counted as
   * - ``killed``
     - a test printed a ``FAIL`` or ``ERROR`` line (the testbench's cycle
       watchdog included) or failed
     - passed
   * - ``equivalent``
     - every test passed and eqy proved the mutated module equal to the RTL
     - passed
   * - ``survived``
     - every test passed and no proof was found
     - failed, unless the row is waived
   * - ``no-build``
     - Verilator's lint of the copy reports an error
     - failed
   * - ``line-gone``
     - the line is not found exactly once
     - failed
   * - ``timeout``
     - a test passed the wall-clock limit without a failing check
     - failed
   * - ``baseline-fail``
     - the test fails on the unmutated RTL as well
     - failed

The runner first runs every needed test on an unmutated copy. A test that
fails there makes its rows ``baseline-fail``, and its run time times 10 (at
least 60 s) is the wall-clock limit for the mutants. A test is stopped as soon
as its log shows a failing check. For a survivor the runner tries an eqy proof
of the mutated module, with its neighbours in the unit and the common blocks
as black boxes, by SAT induction to depth 5. A proof that cannot run or does
not close leaves the row a survivor.

A row is waived when its note begins with ``waived`` and gives the reason. At
most two rows can be waived, or the run fails.

The make targets are:

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``make mutants``
     - the rows whose tests are all listed in ``MUTANT_TARGETS``, which CI runs
   * - ``make mutants-all``
     - every row, including units whose tests do not pass yet

``MUTANT_JOBS`` sets the parallel runs (8 by default, from ``nproc``), and
under ``make -jN`` the runner takes its slots from make, so at most N run. Both
targets print one line per row and end with ``N passed, N failed``, and they
exit non-zero when a row failed. The results are also written to
``build/mutants/results.tsv``. Add ``--update-table`` to the runner's command
to write them into the table's status column.

A unit's rows join ``MUTANT_TARGETS`` when its own tests first pass. Every
unit's rows are in the list now. The decoder core rows name the decoder unit
tests (``test-dec-l8``, ``test-dec-l4``), the combining-store rows name its
unit tests (``test-comb``, ``test-comb-rand``), and the sequencer rows name
top-level tests.

Results
-------

The table's status column holds the result of each row from ``make mutants``.
Rows m73 to m91 were run on their own with the runner's ``--update-table``
before they were committed, and each of them was killed (m77 once the
search mixes joined its tests). Rows m92 to m107, and later m108 to m125,
were run on their own with the runner's ``--ids`` and each of them was
killed. A clean-clone run of ``.ci/run`` then ran every row.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed
     - 108
   * - equivalent (eqy)
     - 2 (m03, m14)
   * - survived, waived
     - 1 (m30)

Row m23 left the table because its line in ``ogc_jobq.v`` was rewritten, and
m31 was drawn in its place. Rows m06, m08, m10, m16 and m17 left when the
job queues, the DMA write engine and the rate-recovery gather were rewritten
for area, and m32 to m36 were drawn in their place. Rows m37 to m40 were
drawn from ``rtl/comb/`` once the combining store was built.

Rows m41 to m50 were drawn with ``--since 140ac1f --add 10`` over the lines
that adaptive list size, the one-record completion writer and ``CNT_RETRY``
added or changed, five in control logic and five in the datapath. From then
on a sequencer row also names ``test-top-adapt`` and ``test-top-adapt-seg``.
Row m50 forces the context of a skipped codeword to 0 in ``ogc_seq_back``.
It survived every test of its row, because no test aborted a full codeword
of a combining job and then used its context again.
``test-top-abort-wait-comb`` was written for it, found a separate fault of
the front end on its first run, and names it.

Rows m51 and m52 were drawn with ``--since c62c2ea --add 2`` over the lines
of the top-L filter and the slot assignment that changed when the run-time L
mask moved into the filter's output register, one in control logic and one
in the datapath. Both were killed by ``test-prune-l8`` in a run of those two
rows alone.

Rows m53 and m54 were drawn with ``--since d665d76 --add 2`` over the lines
that mark a checked context valid in ``ogc_comb_table``, and both were killed
by ``test-comb``.

Rows m55 to m72 were drawn with ``--since b0a3028 --add 16`` over the lines
that simplified-node decoding added or changed, eight in control logic and
eight in the datapath, all in the decoder core. Row m01 left the table
because the mask fetch that it faulted was rewritten to fetch at every new
mask word, and rows m60 and m71 left because their faults did not build (a
negative replication count). ``draw.py`` now leaves replication counts alone,
and it no longer turns the nonblocking assignment behind an ``if`` condition
into a comparison, which a first draw of this set did three times before any
row was run (that draw was discarded). From
then on a decoder row also names the node unit tests (``test-dec-nodes-l8``,
``test-dec-nodes-l4``, ``test-dec-split-l8``, ``test-dec-split-l4``), which
killed most of the new rows. Row m70 lets the walk hold a decision step
with exactly 8 survivor rows left. It survived every test until
``ogc_psum_chk`` asserted the row-hold flags of the unit interfaces
(``a_rows_busy``, ``a_rows_many``), and ``test-dec-split-l8`` then killed it.

Rows m73 to m90 were drawn with ``--since 8dc291a --add 18`` over the lines
that the downlink search added or changed in the decoder core, the
sequencer, the job queues and the registers, nine in control logic and nine
in the datapath. ``draw.py`` first left out ``ogc_dl_walk.v`` and
``ogc_dl_syn.v``, whose names its decoder pattern did not match, and a first
draw of this set was discarded before any row ran. From then on a decoder
row also names ``test-dec-dl-l8`` and ``test-dec-dl-l4``, and a sequencer
row the search tests (``test-top-search``, ``test-top-search-errors``,
``test-top-search-abort``, ``test-top-search-errmix``,
``test-top-search-abortmix``). Row m77 ties the job of a search that ends on
a skipped last entry to job table entry 0. It survived every test that then
stood in its row, because each of them ran such a search alone, in entry 0.
``test-top-search-abortmix``, where searches meet aborts beside other jobs,
kills it, and the two search mixes joined the sequencer rows for it. Row
m24 left the table because its line in ``ogc_psum_trace.v`` moved into the
wire ``scan_pass`` (a ``.ci/run`` on a clean clone stopped on it as
line-gone), and m91 was drawn in its place with ``--drop m24 --add 1 --since
8dc291a`` and killed by ``test-top-dec-mix``.

Rows m92 to m107 were drawn with ``--drop m72 m75 m80 m83 --add 16 --since
ef498c6`` over the lines that changed when the search was left out of the
builds without the encoder and the decoder, job queues and sequencer were
trimmed, eight in control logic and eight in the datapath. Rows m72 and m75
left because the trims rewrote their lines (the split penalties are now
narrower, and a slot's CRC register is built apart from its search state),
and rows m80 and m83 because their lines moved unchanged from
``ogc_seq_front.v`` to ``ogc_seq.v``. From then on a row of code construction
also names ``test-froz-uplink``, which builds the unit without the encoder.
Two rows (m93, m107) invert the condition of a generate block, so that a
build compiles the branch of the other kind of build, and the decoder unit
tests kill both.

Rows m108 to m125 were drawn with ``--add 18 --units rmd seq jobq --since``
the revision before short-code decoding, over the lines that it added or
changed: eleven in ``ogc_rmd``, five in ``ogc_seq_short`` and two in
``ogc_jobq_cpl``, nine in control logic and nine in the datapath. A row of
``ogc_rmd`` names ``test-rmd`` and ``test-rmd-random-state``, and from then
on a sequencer row also names ``test-top-short-codes``,
``test-top-short-order`` and ``test-top-errors-short``. ``test-rmd`` killed
every row of ``ogc_rmd``, ``test-jobq`` both rows of the job queues, and
``test-top-dec-mix`` the five rows of the sequencer, because every decode now
passes through ``ogc_seq_short``.

Rows m05 and m25 name ``ogc_dma_wr_client.v`` and ``ogc_dma_rd_client.v``.
Their lines moved there unchanged when the DMA engines were split at their
client ports.

Row m33 in ``ogc_seq`` makes the status of a codeword that rate recovery
stopped read ``CRC_FAIL``. It survived the two job mixes, which hold no decode with a
read error. The sequencer rows therefore also name ``test-top-errors-small``
and ``test-top-comb-faults``, and the first of these kills it.

Row m22 in ``ogc_enc_core`` leaves the chunk in flight out of the pack
buffer's projected level. It survived ``test-enc`` and ``test-enc-rand`` at first.
``test-enc-backpressure``, which holds the encoder's write data off for 40
cycles at a time, was added for it and kills it through the pack checker and
the cycle watchdog.

Row m30 in ``ogc_dma_rd`` raises the output queue limit of every read client
by four, and it is waived. The fault gives every client the two-entry output queue that
rate recovery has, which is a setting the ``RD_OUT_DEPTHS`` parameter allows.
Beats can only arrive sooner, so no behaviour at the ports that the
specification fixes changes, and no functional test can kill it. The eqy
proof that the runner tries did not close.
