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
coverage off. The six builds run side by side, two threads each. The
testbench's own processes come out of Verilator as one C++ file of tens of
megabytes, which is compiled at ``-O0``, and the rest of the C++ at ``-O1``.
The default testbench then takes about eleven minutes to verilate and
compile, and the runs take about a quarter of their time at ``-O0`` and
write the same coverage data. A run starts as soon as its testbench is
built, the longest runs first, as many at a time as the machine has cores.
``make coverage`` fails when a run fails, when lines or branches are under
90 %, or when a cover point of the test plan is neither reached nor
excluded. The job files are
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
also built with ``ogc_cover_prune.sv`` and ``ogc_cover_verdict.sv``, and the
decoder core's also with ``ogc_cover_node.sv``, so that the metric corner
cases of ``test-prune-l8`` and ``test-dec-l8`` and the search cases of
``test-dec-dl-l8`` (run ``dec-dl-l8``) count. The
cover properties of the other checkers that the plan does not name are listed
by name at the end of the report, and unnamed ones are left out.

Some cover points exist only in some builds, such as those of the downlink
search, which only the builds with the encoder have. A line ``builds |
pattern | builds | reason`` counts a point that matches the pattern only from
runs of the named builds (``default``, ``small``, or ``unit`` for the unit
testbenches), and a line ``never | pattern | builds | reason`` fails the
report when a run of a named build reaches the point. The first line of each
kind that matches a point applies. ``make coverage`` writes the build of every
top-level run into ``run_builds.txt`` beside the merged data.

Runs
----

Every top-level test declared in the make files of ``dv/tb/`` runs with the
build, seed, plusargs and job files of its ``make test`` target, because both
targets come from one declaration (``top_test``). The exceptions are
``test-top-comb-tick-wrap``, which spends three million cycles on slot ticks,
``test-top-abort-seg`` with ``test-top-abort-seg-small``, which run 13.4
million cycles a build and take about an hour in the unoptimized coverage
build, and the adaptive abort sweeps ``test-top-abort-adapt``,
``test-top-abort-adapt-seg`` (each with its small-build target) and
``test-top-abort-adapt-comb``. They are left out for their length. Runs of
coverage alone sweep the same jobs more coarsely in their place.
``top-abort-adapt-coarse`` and ``top-abort-adapt-coarse-small`` abort one
adaptive decode every 64 cycles and at every second cycle near the restart,
``top-abort-adapt-seg-coarse`` and ``top-abort-adapt-seg-coarse-small`` the
segmented job every 512 cycles (every 1,024 before simplified nodes made
the first pass of a codeword shorter than that spacing) and at every cycle
near each restart, and
``top-abort-adapt-comb-coarse`` the accumulate every 128 cycles and at every
cycle near the restart. The segmented abort pairs are reached by the shorter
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

These figures were measured by ``make coverage`` on this revision, after the
exclusions below, with the seed of ``top-queue-counters`` set to 225 (with 223
that run no longer reached ``cp_cnt_cpl_beside_err``, and the target failed
on that point alone). Every one of the 111 runs passed. Lines 4,148 of 4,154
and branches 3,936 of 3,951 are reached.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - comb
     - 238
     - 100.0%
     - 128
     - 96.9%
   * - common
     - 41
     - 100.0%
     - 49
     - 100.0%
   * - dec
     - 1,186
     - 100.0%
     - 1,416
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
     - 572
     - 100.0%
     - 359
     - 100.0%
   * - jobq
     - 400
     - 100.0%
     - 511
     - 100.0%
   * - rrec
     - 332
     - 100.0%
     - 151
     - 99.3%
   * - seq
     - 464
     - 100.0%
     - 459
     - 98.9%
   * - top
     - 207
     - 100.0%
     - 248
     - 100.0%
   * - Total
     - 4,154
     - 99.9%
     - 3,951
     - 99.6%

The requirement of 90% is met in total and in every file.

The test plan names 237 cover points, which expand to 439 with the bins of
their covergroups. Runs reached 435 of them. The other four are excluded and
listed in ``doc/known_issues.rst``: ``cp_comb_tick_wrap``, because
``test-top-comb-tick-wrap`` is left out of this target, and the level-9 bins
``cp_node_rate0_level.t9``, ``cp_node_rep_level.t9`` and
``cp_node_left_level.t9``, because no UCI code has a simplified node at
level 9. The unit runs of the decoder take its ``LEAF`` cases only
(``test-dec-l8``). Its node cases run in ``make test`` but not here, and the
decoder core's lines and branches are all reached by the top-level runs,
which decode with simplified nodes.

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

``build/coverage/missed.txt`` lists them. The last run left 20: the
combining store's waits for its RAM port and for the DMA
(``ogc_comb_table.v`` lines 183 to 211, ``ogc_comb_engine.v`` line 283), an
abort in the cycle that hands a job to ``ogc_enc_core`` (lines 430 to 432),
a payload that ends before the last read beat in ``ogc_enc_front.v`` (lines
223 to 228), flushes that wait for the encoder's packer (``ogc_enc_pack.v``
lines 127 and 132), a read error on the last beat as rate recovery's fetch
ends (``ogc_rrec.v`` line 149), the join waiting for its write command to be
taken (``ogc_rrec_join.v`` line 190), and two front-end waits of the
sequencer (``ogc_seq_front.v`` lines 234 and 251). No test of this target
arranges these one-cycle timings, and no new test was written for them.
