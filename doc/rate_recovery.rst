Rate recovery
=============

``ogc_rrec`` reads the E received LLRs of one codeword through DMA client 1,
stages them in 16 single-port banks in deinterleaved order, and then gathers
them in mother-code order into one channel-buffer slot, one 192-bit row at a
time. The arithmetic is the rate recovery of the decoder algorithm
specification, section "Rate recovery".

The unit is split into four modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``ogc_rrec``
     - Job control, read command, triangle size, staging banks
   * - ``ogc_rrec_walk``
     - Splits each received beat into column pieces of the channel interleaver
   * - ``ogc_rrec_stage``
     - Computes the deinterleaved index of every lane and writes the banks
   * - ``ogc_rrec_gather``
     - Reads the banks in mother-code order, sums, shifts, saturates, and
       writes the channel buffer

Staging-bank mapping
--------------------

Received LLR f (0 to E - 1, in transmission order) is the sequence element
e_k of TS 38.212 section 5.4.1.3. Without ``IBIL``, k = f. With ``IBIL``, the
channel interleaver writes e_k row by row into a triangle of T rows, where T
is the smallest integer with T (T + 1) / 2 >= E, and transmits it column by
column, skipping the null cells after e_(E-1). The cell in row i and column
j holds

.. code-block:: text

   k = i T - i (i - 1) / 2 + j

LLR e_k is stored in

.. code-block:: text

   bank    = k mod 16
   address = floor(k / 16)

Each bank is an ``ogc_ram_sp`` of 512 entries of 8 bits, one ASAP7 macro of
512 x 8. Because k takes every value from 0 to E - 1 once, the mapping is a
bijection and no bank holds more than ceil(E / 16) <= 512 entries. Any 16
consecutive values of k sit in 16 different banks, at two adjacent addresses
at most, which is what the gather reads.

A skewed mapping in triangle coordinates (bank (i + j) mod 16) would make the
column writes free of bank conflicts too, but it needs at least 566 entries
per bank at E = 8,192, which doubles the macro area. The linear mapping keeps
one macro per bank and resolves the write conflicts with one held write per
bank, as described below.

Column walk
-----------

Before the first beat is taken, the unit finds T in steps of 16 and then in
steps of 1 (at most 24 cycles), and then the number Q of fully null rows at
the bottom of the triangle and the number z of null cells in the row above
them. With Z = T (T + 1) / 2 - E null cells, Q is the largest integer with
Q (Q + 1) / 2 <= Z, and z = Z - Q (Q + 1) / 2. Column j then holds

.. code-block:: text

   C_j = T - j - max(0, Q - j) - (1 if Q + 1 - z <= j <= Q, else 0)

received LLRs, rows 0 to C_j - 1, in transmission order.

Each cycle the walker takes one column piece: the LLRs of the current beat
that lie in the current column, at most 16 and at most the rest of the beat.
A beat that spans two columns takes two cycles, and the short columns at the
end of the triangle take one cycle each. Lane d of a piece that starts at row
i0 of column j has

.. code-block:: text

   k_d = k_0 + d s - d (d - 1) / 2,   with s = T - i0

where k_0 = j for a piece that starts a column and otherwise
k_0 = k_0' + n' s' - n' (n' - 1) / 2 from the previous piece (its start
index, lane count and stride). Without ``IBIL`` a piece is a whole beat and
k_d = 16 b + d for beat b.

Staging writes
--------------

The lanes of one piece can share a bank, at most twice, because the values of
k_d mod 16 over 32 consecutive rows of a column take every residue exactly
twice. The write stage marks as second every lane whose bank an earlier lane
of the same piece also takes. Each bank has one held write. In a cycle where
a piece is taken:

* a bank with a held write writes it, and holds the piece's first lane for
  that bank, if any
* a bank without a held write writes the piece's first lane for that bank, if
  any, and holds its second lane, if any

A piece is refused for one cycle when a bank has a held write and the piece
has a second lane for that bank. The held writes are then written, and the
piece is taken in the next cycle. At E = 8,192 with ``IBIL`` the writes take
632 cycles for 512 beats, 13 LLRs a cycle.

Gather
------

The gather fills the channel-buffer rows in order. Row r holds the 16
positions 16 r to 16 r + 15 of the lower half and the 16 positions at the
same offset in the upper half (N / 32 rows, one row for N = 32). Each half
is read as 16 / L runs of L = min(16, N / 32) positions that lie in one
sub-block, so their sub-block positions m are consecutive. Each run is read
once for every e_k that carries it:

.. list-table::
   :header-rows: 1

   * - Mode
     - Reads of a run at sub-block positions m to m + L - 1
   * - Repetition
     - k = m + t N for t = 0, 1, ... while m + t N < E
   * - Puncturing
     - k = m - (N - E), lanes with k < 0 are not read
   * - Shortening
     - k = m, lanes with k >= E are not read

One read is one cycle and touches at most L banks, all different. Bank b
serves slot ``(b - k_s) mod 16`` of a read whose slot 0 corresponds to index
k_s, from address ``floor(k_s / 16)``, plus 1 when b < k_s mod 16. The read
data are rotated into slot order and added to 32 accumulators of 16 bits,
which hold 256 copies of -128 without overflow, so no sum saturates on the
way. After the last read of a row, each sum is shifted right by ``SCALE``
and saturated to +-127, which gives the 8-bit sums of the row. Whether each
position was read at all is kept beside the sums.

The 8-bit sums then go to the combining store on ``comb_in_*`` and come back
on ``comb_out_*`` when the job combines (``rr_comb_op`` not ``NONE``), or go
straight on otherwise. At most four rows are inside the combining store at a
time. Each sum is then saturated to +-31. A position that no LLR carries is
written as 0 when puncturing and as +31 when shortening. The row is written
with ``chan_wr_*``, and ``rr_done_valid`` follows the last row by one cycle.

The bank addresses of a read are registered before the banks, so a read
reaches the accumulators three cycles after it is issued. One set of 16
converters shifts and saturates the lower half when its last read is added,
and the upper half with the last read of the row. Without combining, a
finished row leaves the cycle after it is done, so the reads run back to back
and a row of N >= 512 without repetition takes two cycles. With combining,
the last read of a lower half waits until the previous row has been handed
to the combining store.

Errors and abort
----------------

The unit issues one read command of E bytes. When the last beat arrives with
``rd_data_err``, the staging writes are dropped, no row is written, and
``rr_done_valid`` pulses with ``rr_done_err``.

``rr_abort`` during the fetch drops the staging writes, takes and discards the
remaining beats of the command, and then reports done. ``rr_done_err`` is set
when the drained command had a read error. ``rr_abort`` during the gather
stops the reads at once, drops the rows in flight, withdraws ``comb_in_valid``
if a row was offered, and reports done in the next cycle. Rows written before
the abort stay in the slot. An abort while the unit is idle is ignored.

Throughput
----------

These cycle counts run from the start handshake to ``rr_done_valid``, with a
read port that delivers one beat every cycle (``make test-rrec``, second pass
of the large cases):

.. list-table::
   :header-rows: 1

   * - Job
     - Cycles
     - LLRs per cycle
   * - E = 8,192, N = 1,024, ``IBIL``
     - 1,191
     - 6.9
   * - E = 8,192, N = 256, ``IBIL``
     - 1,703
     - 4.8
   * - E = 8,192, N = 32, no ``IBIL``
     - 8,718
     - 0.9

The staging writes run at 13 LLRs a cycle at E = 8,192 with ``IBIL``, and at
16 without it. The gather reads 16 LLRs a cycle for N >= 512, 8 for N = 256
and N / 32 for smaller codes, because a run never leaves one sub-block. The
writes and the gather do not overlap, so the whole job stays below 8 LLRs a
cycle. For N of 128 or less, uplink code construction gives E of at most
9 N / 8, so the last line is a stress case that it never produces.

Known limitations
-----------------

* The job as a whole stays below 8 LLRs a cycle (table above), because the
  staging writes and the gather run one after the other.
* The gather reads fewer than 16 LLRs a cycle for N <= 256.
* The combining path has been run only against the behavioral store of the
  unit testbench, not against ``ogc_comb``.

Verification
------------

You can check the mapping on its own with ``make test-rrec-staging-map``,
which runs ``dv/model/staging_map.py``. For every E from 1 to 8,192, with and
without ``IBIL``, it checks the triangle size, the column lengths and the
lane formula against the channel interleaver of the reference model, that the
mapping is a bijection into 16 banks of 512, that a piece takes no bank more
than twice, and that every 16 consecutive indices sit in different banks. It
also reports the write cycles at E = 8,192.

``make test-rrec`` writes the cases and the rows that the reference model
expects into ``build/rrec/`` (``dv/unit/rrec/rrec_cases.py``) and runs
``tb_rrec`` with a read port and a combining store that stall at random. It
compares every channel-buffer row and every row sent to the combining store
with the model, and covers every mode and N, ``IBIL`` on and off, every
``SCALE``, E from 1 to 8,192 and a read error. Aborts land in every phase
(while the triangle size and the null cells are found, in the fetch, in the
cycle that the fetch ends, and in the gather with and without combining),
and resets in the fetch and in the
gather are each followed by a job that starts in the first cycle after the
reset. ``make test-rrec-random-state``
runs the same cases from a random start state. The bound checkers
``ogc_rrec_chk``, ``ogc_rrec_stage_chk`` and ``ogc_rrec_gather_chk`` assert
the handshakes, one done per job, that every row of the slot is written
exactly once per job, that no bank takes two writes in one cycle, and that a
finished half never overwrites a row that still waits.
