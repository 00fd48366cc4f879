Known issues
============

Each line is a missed target, a feature not yet built, a failing test or a
known weakness, with its reason. Failing tests listed here are named in
``dv/known_failures.txt``, so ``make test`` reports them without failing.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Place and route, netlist equivalence, gate-level test
     - Not run. Synthesis of both builds meets the clock before placement
       (``make synth``), but the router, the equivalence check of a routed
       netlist with the RTL and a top-level test of the synthesized netlist
       from unknown values have not been run.
   * - Verilator runs of the tests
     - The testbenches compile and run under Verilator for ``make coverage``,
       but ``make test`` runs them in one simulator only.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Under 150,000 standard cells in the default build
     - Missed: 187,255 cells (``make synth-default``). The first synthesis
       gave 208,010. Placing small arrays in macros where they take less than
       half the flop area was the attempt that brought it down. Rate
       recovery, code construction, the sequencer with its payload buffer,
       the DMA, the job queues and the registers together take about 74,000
       cells against 31,000 estimated, and the partial sums and LLR memory
       are 9,500 over.
   * - Under 80,000 standard cells in the small build
     - Missed: 114,319 cells (``make synth-small``), from 133,916 at the first
       synthesis. The same units are over their estimates. The decoder units
       are within theirs.
   * - Rate recovery of at least 8 LLRs per cycle
     - Missed. Staging and gather run one after the other, so a whole job
       averages 6.9 LLRs per cycle at E = 8,192 and N = 1,024, and 4.8 at N =
       256 (``make test-rrec``). E = 8,192 still finishes in 1,191 cycles,
       well inside one decode.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Abort of a job that finishes at the same time
     - Once ``ABORT_STATUS`` reports a job as found, its record is written
       as ``ABORTED`` even when its engine completed it normally a few cycles
       later, so its output may have been written. The encoder lets a
       codeword write that has started run to its end before it completes
       ``ABORTED``.
   * - Metric saturation in the decoder core
     - No decoder-core test drives a live metric to 4,095. The saturation and
       tie rules are tested in ``test-prune-l4`` and ``test-prune-l8`` and
       proved for the filter by ``make formal-prune``.
   * - Register header
     - ``sw/ogc_regs.h`` is not checked automatically against
       ``rtl/ogc_defines.vh``.
   * - Accuracy conditions
     - ``make accuracy`` measures one code rate (about 1/2) and one LLR step
       (0.5, ``SCALE`` = 0) for each length.
   * - Second codeword that fails before it decodes
     - When the second codeword of a segmented job stops in rate recovery
       (read error or abort), the first codeword still decodes if it was
       already full, and the job then completes with the error. The decoder
       time of that codeword is lost, up to about 4,000 cycles.
   * - Spill ahead of the decode
     - A combining codeword spills its new sums and waits for the write
       response before its slot is full, so its rate recovery takes a few
       hundred cycles longer than a plain one. The next job's decode overlaps
       it, except when two combining jobs follow an idle decoder.
