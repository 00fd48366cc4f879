Line and branch coverage
========================

The simulator of ``make test`` counts no coverage, so the same testbenches are
also built with Verilator, which counts lines, branches and the cover points
of the bound checkers. ``make coverage`` builds the top-level testbench for
both shipped builds and four unit testbenches, runs the top-level tests with
the plusargs and job files of ``make test``, merges the coverage data of every
run and reports each RTL file under ``rtl/`` against the requirement of 90% of
the RTL's lines and of its branches. It then checks that every cover point
named in the test plan was reached by at least one run.

Running it
----------

Run ``make coverage`` from the top of the repository. Everything is written
to ``build/coverage/``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``default/``, ``small/``, ``unit-<name>/``
     - Verilator builds
   * - ``runs/<test>.log``, ``runs/<test>.dat``
     - Log and coverage data of each run
   * - ``coverage.info``
     - Merged coverage of every run, in lcov format
   * - ``missed.txt``
     - Every line and branch of the RTL that no run reached

The two top-level builds use the parameters of the shipped builds:

.. list-table::
   :header-rows: 1

   * - Build
     - ``ENABLE_ENC``
     - ``ENABLE_COMB``
     - ``MAX_L``
   * - default
     - 1
     - 1
     - 8
   * - small
     - 0
     - 0
     - 4

The builds take ``--coverage-line`` and ``--coverage-user`` and leave toggle
coverage off. The six builds run side by side, two threads each, and their
C++ is compiled without optimization, because the top-level testbench takes
about eight minutes to build at ``-Os`` and about one minute at ``-O0``. The
runs then go as many at a time as the machine has cores. The job files are
those of ``make test``, which the reference model writes into ``build/tb/``
while the builds run. As in ``make test``, a run starts from a random state,
set by ``--x-initial unique`` and ``+verilator+rand+reset+2`` with the test's
seed.

``dv/coverage/report.py`` prints one line per RTL file, one per unit and the
total, then the files under 90%, then every cover point of the test plan with
its count. It fails when the coverage run itself failed (a missing data file
or log, a run that ended without a ``PASS`` or ``FAIL`` line, an unparsed line
in the data, or an exclusion that matches no line), and when a cover point
check fails (below). A line or branch figure under 90% and a test that fails
are printed, and do not fail the target.

A failing test ends with ``$fatal``, and Verilator's ``$fatal`` exits before
the coverage data is written. The build therefore links
``dv/coverage/cov_stop.cpp``, which ends the run in the normal way instead, so
that the coverage of a failing test is still counted.

What is counted
---------------

Verilator places a coverage point on every block of an ``always`` or
``initial`` process and on each arm of every ``if``, ``case`` and ``?:``.
The report counts a source line as reached when any point on it was reached
in any instance, and counts every arm as one branch. Continuous assignments
carry no points, so a file made only of assignments and instances
(``ogc_top.v``, ``ogc_dma.v``, ``ogc_enc.v``, ``ogc_arb_fixed.v``) does not
appear in the figures. The report names these files.

Cover points
------------

The test plan names its cover points in the "Cover points" columns of its
test tables and of its corner-case table. The report reads the names from
``doc/testplan.rst`` on every run, so a new row or a new name in the plan
needs no change to the script. A name is one of these:

* the label of a cover property (``cp_seq_abort_decode``), summed over every
  instance
* the name of a covergroup's coverpoint (``cp_dec_list``), which stands for
  every bin of it, each bin counted alone
* either of the above ending in ``*``, which takes every cover point that
  begins with it

Verilator's ``get_coverage()`` returns 0 in the testbench, so the counts are
read from the coverage data of the runs (``runs/*.dat``) and summed over the
runs. For each point the report prints its count, the number of runs that
reached it and the run that reached it most often. The target fails when:

* a name in the plan is in the data of no run (a cover property that was not
  compiled or was renamed)
* a point was reached by no run and is not excluded
* a cell of a "Cover points" column holds a literal that is not a cover point
  name, or no name and does not begin with "none"
* an excluded point was reached, or a cover exclusion names no point of the
  plan

A cover point is excluded in ``dv/coverage/exclusions.txt`` by a line
``cover | name | reason``. The decoder's unit testbenches of this target are
also built with ``ogc_cover_prune.sv`` and ``ogc_cover_verdict.sv``, so that
the metric corner cases of ``test-prune-l8`` and ``test-dec-l8`` count. The
cover properties of the other checkers that the plan does not name are listed
by name at the end of the report, and unnamed ones are left out.

Runs
----

Every top-level test declared in the make files of ``dv/tb/`` runs with the
build, seed, plusargs and job files of its ``make test`` target, because both
targets come from one declaration (``top_test``). The exceptions are
``test-top-comb-tick-wrap``, which spends three million cycles on slot ticks,
``test-top-abort-seg`` with ``test-top-abort-seg-small``, which run 13.4
million cycles a build and take about an hour in the unoptimized coverage
build, and the adaptive abort sweeps ``test-top-abort-adapt`` and
``test-top-abort-adapt-small``. They are left out for their length. Two runs
of coverage alone, ``top-abort-adapt-coarse`` and
``top-abort-adapt-coarse-small``, sweep the abort across one adaptive decode
every 64 cycles and at every second cycle near the restart, in place of the
adaptive sweeps. The segmented abort pairs are reached by the shorter
directed runs ``test-top-abort-held`` and ``test-top-abort-wait``.

The unit runs are ``test-dma-*`` (all eight), ``test-jobq`` and
``test-jobq-random-state`` (default parameters), ``test-prune-l8`` and
``test-dec-l8``. The other unit tests are left out. ``test-dec-l4``,
``test-prune-l4`` and ``test-jobq-small`` each need one more build of
parameters that the top-level small build already runs. ``test-enc``,
``test-froz``, ``test-rrec`` and ``test-comb`` read their cases from the unit
tests' own build folders, which this target does not write.

Results
-------

These figures were measured by ``make coverage`` in one run of ``.ci/run`` on
a clean clone of this revision, after the exclusions below. Every one of the 57 runs passed,
and the target took 717 s with eight jobs at a time, while two longer
simulations of other work shared the machine.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - comb
     - 236
     - 100.0%
     - 126
     - 96.0%
   * - common
     - 42
     - 100.0%
     - 50
     - 100.0%
   * - dec
     - 459
     - 100.0%
     - 564
     - 100.0%
   * - dma
     - 370
     - 100.0%
     - 460
     - 100.0%
   * - enc
     - 344
     - 98.3%
     - 170
     - 97.1%
   * - froz
     - 569
     - 100.0%
     - 191
     - 100.0%
   * - jobq
     - 353
     - 100.0%
     - 452
     - 100.0%
   * - rrec
     - 332
     - 99.4%
     - 151
     - 98.7%
   * - seq
     - 311
     - 99.0%
     - 210
     - 98.1%
   * - top
     - 198
     - 100.0%
     - 236
     - 99.6%
   * - Total
     - 3,214
     - 99.7%
     - 2,610
     - 99.3%

The requirement of 90% is met in total and in every file.

The test plan names 142 cover points, which expand to 289 with the bins of
their covergroups. Runs reached 275 of them. The other 14 are excluded with
their reasons and listed in ``doc/known_issues.rst``:

.. list-table::
   :header-rows: 1

   * - Cover points
     - Reason
   * - ``cp_seq_abort_rr_start``, ``cp_seq_abort_between``
     - No test of this target times an abort to these states of the
       sequencer's front end
   * - ``cp_comb_prefetch_beside_enc``
     - ``test-top-comb-stall`` has no encoder read open beside a prefetch
   * - ``cp_comb_tick_wrap``
     - ``test-top-comb-tick-wrap`` is left out of this target
   * - ten ``c_abort_seg_*`` points
     - ``test-top-abort-seg``, the one test that reaches them, is left out
       of this target for its length

Exclusions
----------

``dv/coverage/exclusions.txt`` lists every exclusion with its reason. An entry
names the file and the text of the line, or of the first and last lines of a
range, so that it follows the line when the file changes. There are three
kinds, and none of them holds code that a test fails to reach:

* Constant functions of the RAM wrappers, the DMA read buffer and the prune
  filter. They are called only in parameter expressions, so they run at
  elaboration and never during simulation.
* The ``default`` arms of the case statements in the reliability ROM and the
  sub-block interleaver table, which list every value of their index.
* The ``default`` arms of four state machines (``ogc_dec_sched``,
  ``ogc_enc_core``, ``ogc_enc_front``, ``ogc_froz``) whose state register is
  reset and is written only with named states, so an unused encoding never
  appears.

Lines and branches not reached
------------------------------

``build/coverage/missed.txt`` lists them. At this revision they fall in
these groups.

.. list-table::
   :header-rows: 1

   * - Unit
     - Not reached
     - Test that would reach it
   * - seq
     - The combining store not ready for a start (``ogc_seq_front.v`` line
       229), an abort in the cycle that the front end starts rate recovery
       (lines 244 to 246), the back end stopping the first codeword of a
       segmented job (``ogc_seq_back.v`` lines 287 and 288), a held payload
       cancelled (``ogc_rrec_join.v`` lines 164 and 165) and the join waiting
       for its write command to be taken (line 187)
     - ``test-top-abort-dec`` reaches the other abort paths of the
       sequencer. These need an abort timed to one cycle, a busy combining
       store, or write back-pressure at the end of a decode, which no test
       of this target arranges.
   * - comb
     - The context table waiting for its RAM port while a timeout sweep or a
       register read holds it (``ogc_comb_table.v`` lines 181 to 209), and a
       spill command that waits for the DMA (``ogc_comb_engine.v`` line 282)
     - A context check or a kept context in the cycle of a slot tick or a
       context read, and a spill behind a busy write engine. ``test-comb``
       is not run here, and whether it reaches them was not checked.
   * - rrec
     - Abort while placing nulls (``ogc_rrec.v`` lines 137 and 138), abort
       after the last read beat arrived (line 145), and a read error on the
       last beat seen while the fetch ends (line 149)
     - ``test-rrec`` covers these phases at the unit level and is not run
       here.
   * - enc
     - Abort in the cycle that hands a job to ``ogc_enc_core`` (lines 419 to
       428), the payload ending before the last read beat
       (``ogc_enc_front.v`` lines 221 to 226), and a flush that waits for the
       packer (``ogc_enc_pack.v`` lines 126 and 131)
     - ``test-top-abort`` with more aborts timed on encodes. The read case of
       ``ogc_enc_front`` needs an input whose last beat starts after the
       payload, which no job file holds and which was not analysed further.
   * - top
     - A counter read in the cycle that a write clears it (``ogc_regs.v``
       line 347)
     - A register test that reads and clears one counter back to back.

The suggested tests were not written or run.
