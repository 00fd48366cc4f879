Line and branch coverage
========================

The simulator of ``make test`` counts no coverage, so the same testbenches are
also built with Verilator, which counts lines and branches. ``make coverage``
builds the top-level testbench for both shipped builds and four unit
testbenches, runs the top-level tests with the plusargs and job files of
``make test``, merges the coverage data of every run and reports each RTL file
under ``rtl/`` against the requirement of 90% of the RTL's lines and of its
branches.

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
   * - ``jobs/``
     - Job files written by the reference model (``dv/model/gen_jobs.py``)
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

The builds take ``--coverage-line`` and leave toggle coverage off. Verilator
compiles with ``-j 4`` and the runs go four at a time, so the target never
takes more than four cores. A run starts from a random state, as in
``make test``, by ``--x-initial unique`` and ``+verilator+rand+reset+2`` with
the test's seed.

``dv/coverage/report.py`` prints one line per RTL file, one per unit and the
total, then the files under 90%. It fails only when the coverage run itself
failed: a missing data file or log, a run that ended without a ``PASS`` or
``FAIL`` line, an unparsed line in the merged data, or an exclusion that
matches no line. A figure under 90% and a test that fails are printed, and do
not fail the target.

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

Runs
----

Every top-level test of ``make test`` runs, with its own seed, plusargs and
job files:

* on the default build: ``regs``, ``zero``, ``reset``, ``dec-mix``,
  ``enc-mix``, ``errors``, ``abort``, ``fatal``, ``review``, ``latency`` and
  ``load``
* on the small build: ``regs-small``, ``zero-small``, ``reset-small``,
  ``mix-small`` and ``errors-small``

The unit runs are ``test-dma-*`` (all six), ``test-jobq`` and
``test-jobq-random-state`` (default parameters), ``test-prune-l8`` and
``test-dec-l8``. The other unit tests are left out. ``test-dec-l4``,
``test-prune-l4`` and ``test-jobq-small`` each need one more build of
parameters that the top-level small build already runs. ``test-enc``,
``test-froz`` and ``test-rrec`` read their cases from fixed paths in the unit
tests' own build folders, which this target does not write.

Results
-------

Measured by ``make coverage`` on the RTL of this revision, after the
exclusions below. From a clean ``build/coverage/`` the run took 388 s on the shared eight-core
machine, most of it in the six Verilator builds.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - common
     - 57
     - 100.0%
     - 74
     - 100.0%
   * - dec
     - 405
     - 100.0%
     - 502
     - 100.0%
   * - dma
     - 322
     - 100.0%
     - 389
     - 100.0%
   * - enc
     - 343
     - 98.0%
     - 170
     - 96.5%
   * - froz
     - 644
     - 100.0%
     - 191
     - 99.0%
   * - jobq
     - 336
     - 100.0%
     - 445
     - 100.0%
   * - rrec
     - 405
     - 99.0%
     - 169
     - 98.8%
   * - seq
     - 176
     - 96.0%
     - 100
     - 93.0%
   * - top
     - 187
     - 100.0%
     - 226
     - 100.0%
   * - Total
     - 2,875
     - 99.4%
     - 2,266
     - 99.2%

The requirement of 90% is met in total and in every file. The segmented
decodes of ``segmented_codewords.jobs`` form ``test-top-seg``, the listed
known failure, and the coverage runs leave them out. A run with them in the
``zero`` runs gave the same totals.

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

``build/coverage/missed.txt`` lists them. At this revision they fall in four
groups.

.. list-table::
   :header-rows: 1

   * - Unit
     - Not reached
     - Test that would reach it
   * - seq
     - Abort of a decode while the front end waits for code construction or
       for rate recovery to start (``ogc_seq.v`` lines 279 to 295), abort of a
       decode that holds a full slot and its release (lines 404 to 411), and
       a front-end report held for one cycle (line 319)
     - ``test-top-abort`` with decode jobs. It runs the all-zero decodes and
       random encodes only, so few decodes are in flight when an abort
       arrives. Adding ``random_decode.jobs`` to its job file would reach
       these.
   * - rrec
     - Abort while sizing or placing nulls (``ogc_rrec.v`` lines 130 to 138),
       abort after the last read beat arrived (line 145), and a read error
       seen before the fetch ends (line 149)
     - The same abort test with decodes, and ``test-top-errors`` with decode
       jobs (it runs encodes and invalid jobs on the default build)
   * - enc
     - Abort in the cycle that hands a job to ``ogc_enc_core`` (lines 416 to
       418), abort while the output write is in flight (line 477), the
       payload ending before the last read beat (``ogc_enc_front.v`` lines
       221 to 226), and a flush that waits for the packer
       (``ogc_enc_pack.v`` lines 126 and 131)
     - ``test-top-abort`` with more aborts timed on encodes. The read case of
       ``ogc_enc_front`` needs an input whose last beat starts after the
       payload, which no job file holds and which was not analysed further.
   * - froz, seq
     - A construction whose threshold rank is not found (``ogc_froz.v`` line
       296), ``ST_DONE`` waiting for the last write (line 392), and the join
       waiting for the write command (``ogc_rrec_join.v`` line 86)
     - ``test-froz`` is not run here, and whether it reaches the first two
       was not checked. The join case needs write back-pressure at the end
       of a decode, which ``test-top-load`` with a higher ``+mem_stall`` may
       give.

The suggested tests were not written or run.
