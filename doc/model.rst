Reference model
===============

The reference model is a Python package (``dv/model/ogcmodel``) that computes
what the block must produce for every job. It is written from the interface
specification and the decoder algorithm specification alone, and it is the
source of every expected value in the top-level tests. Where the model and
the RTL disagree, the specifications decide which one is fixed.

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``tables``
     - Reliability sequence, sub-block interleaver pattern and input interleaver pattern of TS 38.212
   * - ``crc``
     - CRC6, CRC11 and CRC24C, with the ones prefix and RNTI scrambling of DCI
   * - ``construct``
     - UCI parameters (CRC length, n_PC, K, segmentation), mother code length, rate-matching mode, frozen set, parity-check positions
   * - ``ratematch``
     - Sub-block interleaver, bit selection, channel interleaver, rate recovery to 6-bit channel LLRs
   * - ``decoder``
     - The fixed-point CA-SCL decoder of the decoder algorithm specification, with simplified nodes or leaf by leaf, an optional per-step trace, the list of a code's simplified nodes, and a floating-point variant for the accuracy run
   * - ``encoder``
     - DCI, broadcast and UCI encoders (the UCI encoder only builds test inputs)
   * - ``job``
     - Descriptor fields, validation, build options, completion status, CRC and RETRY flags and output bytes
   * - ``search``
     - Distributed CRC of a search entry (pattern values, CRC columns, start syndrome, RNTI bits) and the search job: descriptor, validation, entries, hit records and completion
   * - ``short``
     - Short-code decoding (A from 1 to 11): the basis sequences of TS 38.212 Table 5.3.3.3-1, placeholder patterns, encoder, cyclic rate matching and the decision with ``CORR`` and ``MARGIN``

``job.run_job(words, data, build)`` takes descriptor words 0 to 3 and the
input bytes and returns the status, the CRC0, CRC1 and SEG flags, the RETRY0
and RETRY1 flags, the output bytes and, for a short-code decode, ``CORR``
and ``MARGIN``. The decoder returns, for each codeword, the decoded bits, the
verdict, the chosen slot, the final metrics, the live mask and the value of
M. With ``trace=True`` it also returns one record per step, so that you can
compare the RTL step by step. The metrics of a dead slot are not specified,
so the model reports them as 0, and you should compare metrics under the live
mask only.

Simplified nodes
----------------

``decoder.decode(..., leaf=False)`` decides rate-0 and repetition nodes in one
step and rate-1 and SPC nodes in splits and a commit, as the decoder
algorithm specification (section "Simplified nodes") describes, and
``leaf=True`` walks every leaf. ``run_job`` passes the
descriptor's ``LEAF`` bit (word 0 bit 7) to every decode of a job, the
second pass of an adaptive decode included, and encodes ignore it.
``make_descriptor`` takes it as ``leaf``. The floating-point decoder always
walks leaf by leaf.

The recursive walk classifies each node before it enters it, from prefix
counts of information and parity-check leaves, so a node of any size is
classified in constant time. A node at level 1 to n - 1 with no
parity-check leaf is rate-0 when it holds no information leaf, a
repetition node when its only information leaf is its last, rate-1 at
levels 1 to 4 when every leaf is an information leaf, and SPC at levels 2 to
4 when every leaf but the first is one. At a node every
live path sums P0 and P1 over the node LLRs without saturation, and the
metric step is that of a leaf with the penalty in place of the leaf LLR. A
repetition node gives each path the candidates (m_b0, p, 0) and
(m_(1-b0), p, 1) with b0 = 1 only when m1 < m0, and the selection and slot
assignment are those of an information leaf. The walk returns the node's
codeword (all zero, or all c) to its parent, so the partial sums, the g that
follows and the traceback see exactly the bits of the node. The CRC register
shifts c in once at a repetition node, and the parity-check register rotates
2^t times and then takes c.

At a rate-1 or SPC node the model ranks each slot's node LLRs with a stable
sort on magnitude, so the lower position comes first on a tie, and keeps
beta, the entry slot and tau per slot. Each split forms the keep and flip
metrics of every live slot and goes through the same selection and slot
assignment as an information leaf, with the CRC, parity-check registers and
survivor memory left alone. A new slot takes its parent's node registers
with the rest of its state and then applies its flip. The commit forms u =
beta G per slot, steps the parity-check register leaf by leaf, shifts the
u bits of the information leaves into the CRC and writes one survivor row
per information leaf, the first with the entry slot as parent. The walk
returns beta to the parent node as the node's codeword.

``decoder.simplified_nodes(N, mask, pc_pos)`` lists a code's nodes in walk
order as (kind, level, first leaf), with kind ``rate0``, ``rep``, ``rate1``
or ``spc``.
``formats.mask_flags(mask)`` gives the 64 flag bits that ``ogc_seq`` hands
the decoder (bit 2w for an all-frozen word w, bit 2w + 1 for a word whose
only information leaf is leaf 31) for the words below N / 32, and 0 above.

A trace record (``StepRecord``) holds the step's kind (``frozen``, ``info``,
``pc``, ``rate0`` or ``rep``), level, first and last leaf, the leaf LLRs of a
leaf step or P0 and P1 of every slot at a node (0 for a dead slot), the
metrics, M and live mask after the step, and the parent and bit of every
slot after an information leaf or a repetition node. A rate-1 or SPC node
gives these records:

.. list-table::
   :header-rows: 1

   * - Kind
     - One per
     - Fields
   * - ``rate1``, ``spc``
     - Split, or the single step of a node at L = 1
     - ``split`` (0 to S - 1), ``position`` (split position of every slot
       before the split), ``p0`` and ``p1`` (keep and flip penalty),
       metrics, M, live mask, ``parents`` and ``bits`` (the flip bit).
       The single step has ``p0`` its penalty and no ``p1``, ``parents``
       or ``bits``.
   * - ``rate1_commit``, ``spc_commit``
     - Node
     - ``entry`` (entry slot e), ``codeword`` (beta) and ``u`` of every
       slot, with the metrics, M and live mask of the last split

Dead slots read -1 in ``position``, ``parents``, ``bits`` and ``entry``.

With min-sum f and no saturation, the penalty of a rate-0 node equals the sum
of its leaves' penalties, and a repetition node picks the same candidates as
the leaf-by-leaf walk, a tie included (a zero leaf LLR gives bit 0).
``make test-model`` checks the penalty identity on random node LLRs. Rate-1
and SPC nodes do not keep this identity, because a split ranks the node's
own LLRs instead of walking its leaves, so the two modes can decode
different bits on noisy input.

A decode with ``ADAPT`` decodes each codeword at its own L and, when its CRC
fails and L is below the build's ``MAX_L``, again at ``MAX_L`` from the same
channel LLRs. The second pass gives the codeword's verdict and payload, and
the result's ``retry`` field holds RETRY0 and RETRY1 (word 1 bits 27 and 28
shifted down to bits 0 and 1). ``first`` keeps the first pass of every
codeword. A combining context is freed or kept by the final verdict. The
result depends on ``MAX_L``, so ``run_job`` takes the build, and
``record_key`` gives the fields that a record and an output buffer show
(status, CRC flags, output bytes and RETRY bits) for comparing builds.

Soft combining and two-codeword segmentation are modelled in full. The
switches ``COMB_BUILT`` and ``SEG_BUILT`` in ``ogcmodel/job.py`` are True.
Setting one to False makes the model expect every combining or segmented
decode to complete ``INVALID``, as a block without the feature would.

Downlink search
---------------

``decoder.decode(..., dl=Downlink(A, rntis, full))`` decodes one search
entry as the decoder algorithm specification (section "Downlink search")
describes. The code is the caller's (K = A + 24, CRC length 24, no
parity-check leaves), and ``LEAF`` works as for an uplink decode. Every path
carries the syndrome S and the RNTI mask R with the rest of its state, so a
clone copies them. An information leaf, a repetition node and each
information leaf of a rate-1 or SPC commit take the next pattern value
v_k from ``search.info_values(K)`` and apply the column, CRC-bit and
RNTI-bit rules to the live slots. A step that decides a CRC bit is a check
step. Unless ``full`` is set, the decode stops after a check step with no
live path of R nonzero, and the result and the trace end there. The verdict
takes the live path with R nonzero and the smallest metric, the lowest slot
on a tie. A hit is traced back and its payload bits are picked out by
walking the pattern values backwards. The uplink CRC register still shifts
in a downlink decode, but nothing reads it.

A downlink ``DecodeResult`` adds these fields (all None for an uplink
decode):

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - ``dl_hit``
     - A live path with R nonzero was left after the last leaf
   * - ``dl_slot``, ``dl_rnti``, ``dl_metric``, ``dl_payload``
     - The chosen slot, the lowest set bit of its R, its metric after the
       last leaf and its A payload bits, None on a miss
   * - ``dl_early``
     - The decode stopped after a check step that did not end at leaf N - 1
   * - ``dl_stop_leaf``
     - The last leaf of the step after which the decode stopped, or N - 1

On a downlink decode ``crc_pass`` is ``dl_hit``, ``slot`` is ``dl_slot``,
``crc_ok`` marks the live slots with R nonzero, and ``bits`` holds the K
traced-back bits of a hit in information-leaf order (None on a miss). A
trace record adds ``syn`` (S of every slot, bit j is S[j]), ``rmask`` (R of
every slot) and ``check`` (the step decided a CRC bit). S and R are given
after the step and are meaningful for the live slots only.

``search.crc_column(v)`` gives col(v) for v below 140 and ``search.syn0(A)``
the start syndrome, both with bit j the coefficient of x^(23 - j), so that
bit j is CRC bit p_j. They are computed by polynomial division, not read
from a table.

The search is built only with the encoder. For a build without it
(``Build.enable_enc`` False) ``job.run_job`` gives ``INVALID`` for every
descriptor with opcode 4, whatever its other words hold, with no output, no
decoded entry, ``HITS`` and ``EARLY`` 0, and without looking at the CORESET
bytes, so a planned read or write error never takes effect there. Otherwise
``job.run_job`` hands opcode 4 to ``search.run_search``. It takes descriptor
words 0 to 15 (``job.make_search_descriptor`` builds them from entries given
as (CCE, ALC, SEL), the RNTIs and (A0, A1)) and the CORESET bytes from
``IN_ADDR`` on. A descriptor that fails a rule of the interface
specification (section "Downlink blind search") gives ``INVALID`` without
reading any LLR. Otherwise each entry below ``NENT`` is built with the
encoder's construction (n_max = 9, no parity-check bits), reads its 108 AL
LLRs from byte 108 CCE, is recovered without the channel interleaver with
the descriptor's ``SCALE``, and is decoded with L, ``LEAF``, ``FULL`` and the
first ``NRNTI`` RNTIs. Every hit appends its 32-byte record to the output in
entry order. The result's ``hits`` and ``early`` are ``HITS`` and ``EARLY``
of the completion record, and ``codewords`` holds the ``DecodeResult`` of
every entry decoded, from which you can count the entries, early stops and
hits of ``CNT_SRCH_ENT``, ``CNT_SRCH_EARLY`` and ``CNT_SRCH_HIT``.
``record_key`` includes ``hits`` and ``early``.

``run_job(..., read_error=i)`` models an error on the LLR read of entry i
(``READ_ERR``, with the records, ``HITS`` and ``EARLY`` of entries 0 to i -
1), and ``write_error=h`` one on the record write of hit h (``WRITE_ERR``,
every record written and counted, and the failed record's 32 bytes listed in
the result's ``undefined``). A read error wins over a write error.
``search.abort_outputs(result)`` lists the (``HITS``, output) pairs that an
aborted search may report, the first h records for every h up to the hits of
the whole job. ``search.parse_record`` reads a record back.

``job.Counters(build)`` holds ``CNT_STATUS`` of each status and the three
search counters of one build. ``complete(result)`` counts a completion and,
for a search, its entries, early stops and hits, saturating at 2^32 - 1.
``write(name)`` clears a counter, whatever the data. Without the encoder the
search counters do not exist: they stay 0 and ignore writes. The error
counters (``CNT_FETCH_ERR``, ``CNT_RD_ERR``, ``CNT_WR_ERR``) count bursts at
the master port and are left to the testbench.

The model leaves out ``CYCLES`` and ``LAST_DEC_CYCLES`` of a search, as it
does for decodes, the order of record writes against other jobs, and which
entries an abort lets reach a verdict (``EARLY`` of an aborted search). A
search descriptor given with fewer than 16 words is accepted only when word
0 already makes it invalid or the build has no encoder, so the existing
cases that use opcode 4 as an invalid opcode (with ``NENT`` = 0) stay
``INVALID``. Any other short search descriptor raises an error.

``gen_search_jobs.py`` writes the search job files. A line of a
``gen_jobs.py`` case list with ``op=search`` takes the fields of a search
case list instead (the gate-level mix and the build mixes hold such lines),
and ``gen_jobs.py`` writes it through the same search writer, with its
records per build. A search that the default build runs is written once for
each shipped build, the small build's copy ``INVALID``.

Short-code decoding
-------------------

``short`` models the decodes with A from 1 to 11 as the interface
specification (section "Short-code decoding") gives them. It keeps its own
copy of TS 38.212 Table 5.3.3.3-1 in ``BASIS``, where bit n of entry i is
M(i, n). A payload is a list of bits a_0 to a_(A-1), and its value v is
the sum of a_n 2^n.

.. list-table::
   :header-rows: 1

   * - Function
     - Result
   * - ``coded_length(a, qm)``
     - P: Qm for A = 1, 3 Qm for A = 2 and 32 for A >= 3
   * - ``pattern(a, qm)``
     - For each of the P positions, the index j of the coded bit c_j that it carries (0 for a y position) or -1 for an x position
   * - ``code_bits(bits, qm)``
     - The bit of each position (c0 at a y position), None at an x position
   * - ``transmit_bits(bits, qm, e)``
     - E bits, position k carrying ``code_bits`` entry k mod P
   * - ``position_llrs(llrs, a, qm, scale)``, ``correlations(...)``
     - lambda_p of every position, and corr(v) of every payload
   * - ``decode(llrs, a, qm, scale)``
     - ``ShortResult(bits, value, corr, margin)`` of E = ``len(llrs)`` signed 8-bit LLRs
   * - ``payload_bytes(bits)``
     - The ceil(A / 8) payload bytes, packed little-endian

``decode`` sums the LLRs of each position exactly, shifts each sum right by
``SCALE`` and clips it to -31 to +31 once, and correlates every payload
with these values by brute force, a matrix of 2^A rows against the P
positions. The largest correlation wins and the lowest v breaks a tie. The
block code ignores ``qm``, and for A of 1 or 2 a Qm other than 1, 2, 4, 6
and 8 raises an error, because the job model rejects such a descriptor
before it decodes.

With E below 32 the block code loses positions, and below the E in the next
table two payloads send the same bits. Such a job always decodes the lower
of them with ``MARGIN`` 0.

.. list-table:: Smallest E at which every payload sends different bits
   :header-rows: 1

   * - A
     - 3
     - 4
     - 5
     - 6 to 10
     - 11
   * - E
     - 3
     - 5
     - 6
     - 11
     - 17

``job.run_job`` applies the short-code rules of the interface specification
(section "Validation") in every build. A short-code decode is ``INVALID``
for E < A, a nonzero ``COMB_OP`` or, with A of 1 or 2, a ``QM`` other than
1, 2, 4, 6 and 8, and L, ``IBIL``, ``LEAF``, ``ADAPT`` and ``COMB_CTX`` do
not change its result. ``make_descriptor`` takes ``qm`` (word 0 bits 27:24)
and ``parse_descriptor`` returns it. A valid job completes ``OK`` with CRC
and RETRY flags 0, writes ``payload_bytes`` of the decision, and carries
``corr`` and ``margin`` in its result, which ``record_key`` includes.
``job.word3(result)`` gives completion word 3 (``CORR`` in bits 10:0 and
``MARGIN`` in bits 26:16, or ``HITS`` and ``EARLY`` of a search), and the
result's ``codewords`` hold the ``ShortResult``. A short-code decode never
touches the combining store.

``run_job(..., read_error=0)`` gives ``READ_ERR`` with no output and word 3
0, and ``write_error=0`` gives ``WRITE_ERR`` with ``CORR`` and ``MARGIN``
kept and the payload bytes listed in ``undefined`` (any value other than
None has the same effect on a short-code decode). ``abort_outputs`` allows
the buffer unchanged or the whole payload, and ``job.aborted_result()`` is
the record of an abort reported found, with flags and word 3 0.
``Counters`` counts ``CNT_SHORT`` in every build for each ``OK`` and
``WRITE_ERR`` completion of a short-code decode. An aborted one may have
counted or not, depending on whether it reached its decision, so
``complete`` leaves it out. The model does not predict ``CYCLES``.

Combining store
---------------

``job.CombStore`` holds the 32 contexts, the slot tick and ``COMB_TIMEOUT``.
A context keeps its valid and busy flags, N, E, the segmented flag,
``SCALE``, the transmission count, the tick of its last update and the stored
sums of each codeword. ``run_job`` applies a combining job to the store at
once. A first transmission overwrites the context with count 1. An
accumulate that matches N, E, segmentation and ``SCALE`` adds one to the
count (up to 15). A CRC pass frees the context, and a mismatch or an invalid
context gives ``COMB_ERR`` and changes nothing. ``claim`` and ``release``
mark a context busy while its job runs, and ``release`` records the current
tick as the last update. ``slot_tick`` advances the tick and frees every
valid context that is not busy and whose age, modulo 2^16, exceeds the
timeout. ``state`` returns the expected ``COMB_CTX_STATE`` and
``COMB_CTX_TICK`` with the mask of the fields that are specified. For a
context that is not valid only the valid and busy bits are specified.

An abort that the block reports found leaves a job's output buffer either as
it was or holding the whole output of the job, never part of it.
``job.abort_outputs(result)`` returns the contents that the model allows:
``None`` for the buffer left as it was and, for a job that writes an output,
that output (a decode's payload with either verdict, an encode's codeword).
A job without output (invalid, read error, combining error) may only leave
its buffer as it was.

The model is sequential. It gives the block's results as long as the jobs of
one context are posted on one ring, so that they dispatch in the order
given, and a slot tick that falls between a job's post and its completion
comes after the context was seen busy.

Job files
---------

``dv/model/gen_jobs.py OUTDIR`` writes the job files of the top-level
testbench into ``OUTDIR`` (a build folder). It reads the directed case lists
in ``dv/tests/cases/`` and draws random jobs from the named seeds
``seed_decode_mix``, ``seed_encode_mix`` and ``seed_invalid_mix``. Decode
inputs are BPSK over AWGN at the Es/N0 given in the case, scaled by
``llr_scale`` per unit of LLR, rounded and clipped to 8 bits. A case with a
``want`` field is redrawn until the model shows that outcome (several paths
passing the CRC, none passing, or a passing path that is not the best
metric). Each job is checked against both shipped builds. Where the two
expectations differ, the job is written once under ``build default`` and
once under ``build small``, otherwise once under ``build any``. Each job
ends with ``expect_abort full`` or ``expect_abort none`` from
``abort_outputs``, so that the testbench knows whether an aborted job may
hold its whole output. Hand-written job files leave the line out, and the
testbench then allows the whole output only for a job that completes ``OK``
or ``CRC_FAIL`` with output bytes.

A decode case with A from 1 to 11 takes ``qm`` (default 1), which goes
into word 0 bits 27:24 of that descriptor only, so the descriptors of
other jobs stay as they were. Its input is ``short.transmit_bits`` of a
random payload sent as BPSK over AWGN at the case's Es/N0 and ``llr_scale``,
with a random bit at every x position. The LLR styles ``zero``, ``random``
and ``inverted`` apply as for a polar decode, and a ``QM`` that A = 1 or 2
cannot use gives random LLRs. ``want=tie`` redraws until ``MARGIN`` is 0.
Every short-code decode gets two more lines:

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``expect_word3 H``
     - Completion word 3 in hex (``CORR`` and ``MARGIN``) when the job completes with the status given, 0 for ``INVALID``. It holds after ``WRITE_ERR`` too, and word 3 is 0 after ``READ_ERR`` and ``ABORTED``.
   * - ``expect_cycles_max 300``
     - Written when the job completes ``OK``: ``CYCLES`` must be nonzero and at most 300

A reader tells a short-code decode from its descriptor (opcode 1, A from 1
to 11). ``random_short_fields`` draws short-code jobs for the random mixes
(every A, E from A to 1,024 and in one job of ten up to 8,192, every Qm and
for the block code any ``QM`` in one job of five, ``SCALE`` 0 to 3, Eb/N0
from 4 to 10 dB, and ``llr_scale`` set so that a position's sum after the
shift averages about 16). About 97 % of its jobs decode their payload.
``random_invalid_fields(rng, short_rules=True)`` adds the three short-code
``INVALID`` rules to the draw and uses A = 0 for the A below 12 that the
polar rules alone reject. Without the option the draw is as before, so
``random_invalid.jobs`` keeps its draws, but its jobs with A from 1 to 11
and E = 200 are now valid short-code decodes.

Adaptive decodes take ``adapt=1`` in a case list or step file, and every
case file accepts it. ``want`` then selects the passes, with the first pass
the same on both builds and the second pass required on every build that
runs it:

.. list-table::
   :header-rows: 1

   * - ``want``
     - Codewords whose first pass fails
     - Their second pass
   * - ``first_pass``
     - None
     - None runs
   * - ``retry_pass``
     - Every codeword
     - Passes
   * - ``retry_fail``
     - Every codeword
     - Fails
   * - ``retry_cw0_only``, ``retry_cw1_only``
     - Codeword 0, or codeword 1, of a segmented job
     - Passes
   * - ``retry_both``, ``retry_both_fail``
     - Both codewords of a segmented job
     - Passes, or fails

The job file gives ``expect_retry`` for every job with ``ADAPT`` set. The
model does not predict the decoder's cycle count. It checks absolute cycle
counts through twins instead. A case with ``cycle_twins=1`` is written with
one-pass twin jobs on the same input and with ``expect_cycles_sum`` naming
them, per build, and the testbench requires the job's ``CYCLES`` to equal the
sum of their ``CYCLES``. The first twin is the job without ``ADAPT`` at its
own L. A retried codeword adds a twin at ``MAX_L`` (L = 8 on the default
build and 4 on the small build): the whole job for one codeword, and for a
segmented job a plain job with A = ceil(A / 2) and E = floor(E / 2) on that
codeword's half of the input, which has the same code as the codeword. A
segmented job's ``CYCLES`` is therefore its twin's at L plus the one-codeword
twin at ``MAX_L`` of each retried codeword. Combining jobs get no twins,
because their decoded LLRs are the combined sums.

``gen_jobs.py OUTDIR --build-mix BUILD...`` writes only the job mixes of
the named build combinations (``enc1-comb0-l4``, for example) from
``dv/tests/cases/build_mix.cases``, one file each. The jobs are drawn once
against the default build and written with the expectations of the named
build, with one combining store per file, so an accumulate that follows a
first transmission on its ring combines with it.

Step lists (``dv/tests/cases/*.steps``) hold combining scenarios. Each is a
list of jobs in a fixed order with slot ticks, timeout writes, context
readbacks, busy waits and armed faults between them. The generator replays them on one combining
store per build and writes the expected records and context registers
between the jobs (see the top-level test plan). Combining cases take three
more ``want`` values, each with the job decoded alone failing its CRC:
``alone_fail``, ``comb_fail`` (the combined decode fails too) and
``comb_pass`` (the combined decode passes and returns the sent payload). A
``codeword`` label gives every transmission of one codeword the same payload
(seed ``seed_codeword``), and each draws its own noise. ``seg_one_fail``
asks for a segmented job with exactly one CRC passing, which the LLR styles
``first_bad`` and ``second_bad`` (small random LLRs on one half) produce.

Checks
------

``make test-model`` runs the model tests with pytest. py3gpp covers only part
of the standard, so the tests use it where it applies and hand-worked cases
from TS 38.212 elsewhere.

.. list-table::
   :header-rows: 1

   * - Item
     - Checked against
   * - CRC6, CRC11, CRC24C, DCI scrambling
     - py3gpp ``nrCRCEncode``
   * - Reliability sequence, input interleaver, sub-block interleaver
     - py3gpp tables, entry by entry
   * - Information set with E = N
     - py3gpp ``generate_5g_ranking``
   * - Polar transform with N = 2^n_max, DCI and broadcast encoding with repetition
     - py3gpp ``nrPolarEncode`` and ``nrRateMatchPolar``
   * - Rate recovery sums with repetition
     - py3gpp ``nrRateRecoverPolar`` (with repetitions summed)
   * - Decoding at high SNR with E = N = 1,024
     - py3gpp ``nrPolarDecode`` (an SC decoder) and the payload
   * - Mother code length, puncturing and shortening sets, puncturing prefix T, parity-check positions and bits, channel interleaver
     - Hand-worked cases of TS 38.212 sections 5.3.1, 5.4.1.2 and 5.4.1.3
   * - Rate recovery rules (sum then saturate, shift rounding, +31 and 0 fills)
     - Hand-worked cases of the decoder algorithm specification
   * - Decoder properties
     - Live-path count min(L, 2^bits), metrics in 0 to 4095, the lag of M, the d = 0 candidate before d = 1, the slot assignment with all keys tied, the verdict rule, decoding at high SNR for every L
   * - Decoded bits, verdict and slot on 200 random codes (every L, CRC6 and CRC11, all three rate-matching modes), with and without ``LEAF``
     - The iterative decoder loop of the accuracy run, written separately from the recursive model
   * - Simplified nodes
     - The walk's nodes on 150 random codes against a brute-force search of
       every node and its ancestors, every leaf covered once by the trace,
       hand-worked P0, P1, metrics and bits (a repetition node followed by a
       rate-0 node, a tie with b0 = 0, both metrics saturated, penalties
       above 4,095 on each kind), parity-check codes (A = 16, E = 100 has
       parity-check leaves 61, 91 and 116 and walks the nodes that hold
       them), K bits passing the CRC on clean channels, and the live-path
       count after every decision step in both modes
   * - Rate-1 and SPC nodes
     - Classification of all four kinds at their levels and beside
       parity-check leaves, rate-1 and SPC nodes of every size at L = 1, 2,
       4 and 8 (split count and positions, live count, distinct survivors,
       even parity, metrics apart by the codewords' penalties, rate-1
       survivors equal to the best words over the split positions),
       hand-worked splits (the SPC node -127 -127 -127 +127 at L = 1 and 2,
       ties in magnitude, a flip after tau is set, one live path at L = 8,
       a split after a saturated metric), u = beta G and traceback through
       the entry slot, clean channels passing with the CRC at L = 1, 2 and
       8, the live-path count after every split, and eight rate-0 and
       repetition decodes pinned to the results of the decoder before
       rate-1 and SPC nodes were added
   * - ``LEAF`` decodes
     - Eleven decodes pinned to the bits, verdict, slot, metrics, M and a
       digest of the trace that the decoder gave before nodes were added,
       and the descriptor bit reaching every decode of a job
   * - Validation and build options
     - The validation list of the interface specification
   * - Job files
     - Read back by a strict parser and recomputed
   * - Adaptive list size
     - A retried codeword against a plain decode at ``MAX_L`` on the same
       input, a passing first pass against a plain decode at L, one pass at
       ``MAX_L`` on both builds, segmented codewords against one-codeword
       jobs on each half, ``ADAPT`` ignored by encodes and by validation,
       the combining context freed by the final verdict only, every ``want``
       value and the twins of a segmented job
   * - Output after an abort
     - ``abort_outputs`` against the interface specification (Abort): a
       decode with either verdict and an encode may leave their whole
       output, an invalid job nothing
   * - Job mixes of the build combinations
     - All eight read back and recomputed in file order on their own build,
       the same descriptors and inputs in each, every encode, search,
       combining job and decode with L above ``MAX_L`` ``INVALID`` where its
       build leaves the feature out, ``HITS``, ``EARLY`` and the entry
       outcomes of each search, a search with hits in every build with the
       encoder and only ``INVALID`` searches in every build without it
   * - Gate-level mix
     - One search, the same descriptor for both builds, with a hit on the
       default build and ``INVALID`` with no output on the small build
   * - Step files
     - ``comb_transmissions`` replayed on a fresh store, record by record and
       context line by context line, every transmission decoded alone
       failing, and each codeword passing on its last transmission only
   * - Segmentation
     - py3gpp CRC, polar encoding and rate matching of each codeword (with
       repetition and without the channel interleaver, which py3gpp lacks),
       odd and even A, and the joined payload decoded back
   * - Combining store
     - Count, saturation at 15, mismatch on every key field leaving the sums
       unchanged, timeout with and without busy, tick wrap at 2^16
   * - Distributed CRC order and tables
     - Every CRC bit of K = 164 after every payload bit whose column has a 1
       in its row, the pattern walk of every K from 36 to 164 against the
       input interleaver, the 140 columns (at A = 140 and a random A),
       ``syn0`` for A = 12 to 140 and the RNTI bit order on 200 random DCIs,
       against py3gpp ``nrCRCEncode`` with the 24C polynomial and the RNTI
       mask
   * - Downlink decodes
     - DCIs from the model's encoder at every aggregation level and three
       sizes, and from py3gpp ``nrPolarEncode`` and ``nrRateMatchPolar`` at
       AL 8 and 16 (the N = 512 repetition codes that py3gpp builds), with
       one to four RNTIs, L = 1 to 8, with and without ``LEAF``: payload,
       RNTI index and hit, and a miss without the sender's RNTI
   * - Syndrome, mask and check flag in the trace
     - Every live path of ten full traces replayed from the parents and
       bits of the trace, against S and R recomputed from its bits and, at
       the last leaf, against the plain CRC of its de-interleaved block
   * - Early termination
     - 240 random entries (120 noise-only, 120 DCIs at -4 to 4 dB, every L,
       with and without ``LEAF``) decoded with and without ``FULL``: the
       same verdict, slot, RNTI, metric and payload, a stop exactly after
       the first check step with no live R nonzero, and the trace up to the
       stop equal to the full trace. All 120 noise-only entries stopped
       early, and 26 of the 120 DCI entries
   * - Search jobs
     - Descriptor fields and bit positions, every ``INVALID`` rule with its
       boundary values on both builds, hit-record layout, records of a
       12-entry job against the DCIs placed in the CORESET (overlapping and
       repeated entries, a wrong size), ``FULL`` changing only ``EARLY``,
       ``READ_ERR`` at every entry, ``WRITE_ERR`` and the abort outputs
   * - Search without the encoder
     - On each of the four builds without the encoder: every valid and
       invalid search descriptor of the tests above, the 12-entry job with
       DCIs, 200 descriptors of random words and the same cut to 4 to 15
       words, each alone and with a planned read or write error, all
       ``INVALID`` with no output, no entry, ``HITS`` and ``EARLY`` 0 and
       the CORESET never read, and the abort outputs of an untouched buffer
   * - Counters
     - ``CNT_STATUS`` and the search counters over two searches, an invalid
       search and a decode: every entry, early stop and hit counted on the
       default build, and on each build without the encoder the searches
       counted as ``INVALID`` only and the search counters 0 before and
       after a write
   * - Short-code basis sequences
     - The transcription of TS 38.212 Table 5.3.3.3-1 in
       ``dv/tests/fixtures/ts38212_basis_32.txt``, entry by entry (py3gpp
       has no short block codes), sequence 0 all ones, sequences 1 to 5
       giving 32 distinct labels, 2^A distinct codewords for every A
   * - Short-code encoding
     - Placeholder patterns for every Qm against the table of the
       interface specification, coded bits of every payload, cyclic rate
       matching up to E = 8,192, payload bytes, and the smallest E that
       separates the payloads
   * - Short-code decoding
     - A brute-force decoder written in the test from the formulas of the
       specification, on random LLRs at every A and Qm, E up to 8,192 and
       ``SCALE`` 0 to 7, and a fast Hadamard transform decoder (labels of
       sequences 1 to 5, masks of sequences 6 to 10, sign of sequence 0)
       on random frames and on small values with ties. Ties on all-zero
       LLRs, E < P, E = A, E = 8,192 at full scale at P = 1, 3 and 32
       (a sum of -2^20, large partial sums with a small total), the
       rounding of the shift, and noiseless round trips at every A
   * - Short-code jobs
     - On both shipped builds: every ``INVALID`` rule and its boundary,
       ignored fields, ``QM`` ignored by the block code and by polar
       decodes, record, word 3 and payload against ``short.decode``,
       ``READ_ERR``, ``WRITE_ERR``, abort outputs, ``CNT_SHORT`` and
       every combining context left as it was
   * - Short-code job files
     - Every A and Qm written and read back with ``expect_word3`` and
       ``expect_cycles_max``, clean and inverted inputs decoding the
       payload or its complement, a random mix of 150 jobs with at least
       90 % decoding their payload, and 300 draws of the short-code
       ``INVALID`` rules, all ``INVALID`` on both builds

py3gpp leaves out N selection from E, puncturing, shortening, the channel
interleaver, parity-check bits and list decoding. Its rate recovery keeps only
the first copy unless told otherwise, and its decoder is SC with a fixed N.
The model's handling of these rests on the hand-worked cases above and on
round trips through its own encoder and decoder.

Accuracy
--------

``make accuracy`` compares the fixed-point decoder, with and without
``LEAF``, with the floating-point model (same L, min-sum f, no saturation, no normalization) on BPSK over AWGN
at L = 1, 2, 4 and 8, for four codes with E = N. The codes have A = 53 and
117 at N = 256 and A = 245 and 501 at N = 1,024 (rates of about 1/4 and 1/2
with the CRC).
Each point runs until every decoder has a set number of failed frames,
and the run reports the Eb/N0 of each decoder at FER 10^-2 and the gap of
each fixed-point mode against the 0.25 dB target. It exits non-zero when a gap misses the target
or a crossing is not found. The method and the results are in the decoder
algorithm specification, section Accuracy.

The sweep uses an iterative copy of the decoder loop compiled with numba,
which shares LLRs and partial sums between paths through pointer tables as
the design does, and decodes all four node kinds. It runs the fixed-point decoder with and without ``LEAF``
and the floating-point decoder on the same frames, and a point runs until
each of the three has its failed frames. Before the sweep it is compared with
the three Python decodes on 12 frames near the waterfall for every L and
code, and ``make test-model`` compares it with the fixed-point model in both
modes on 200 random codes. ``make accuracy ACCURACY_WORKERS=4`` runs it on
four worker processes (eight by default).

The same run measures short-code decoding at A = 3, 6 and 11 with E = 64
(two copies of each of the 32 positions). Each frame is a random payload
sent as BPSK over AWGN, and both decoders see the same frames. The
fixed-point decoder is ``short.decode`` on 8-bit LLRs rounded to steps of
0.25 (the LLR 2y / sigma^2 divided by 0.25 and clipped to -128 to +127)
with ``SCALE`` = 0. The floating-point decoder is maximum likelihood, the
largest correlation of the unquantized LLR sums with every codeword. Each
sweep climbs from Eb/N0 = -1 dB in steps of 0.25 dB, each point runs until
both decoders have 200 block errors, and Eb/N0 counts the A payload bits.
The target is the 0.25 dB of the polar points at a block error rate of
10^-2, and ``--short-only`` runs these three sweeps alone.

.. list-table:: Eb/N0 at block error rate 10^-2 (``make accuracy``)
   :header-rows: 1

   * - A
     - E
     - Maximum likelihood
     - ``short.decode``
     - Gap
   * - 3
     - 64
     - 4.47 dB
     - 4.50 dB
     - 0.03 dB
   * - 6
     - 64
     - 3.06 dB
     - 3.07 dB
     - 0.01 dB
   * - 11
     - 64
     - 3.00 dB
     - 3.00 dB
     - 0.00 dB

``make accuracy ACCURACY_WORKERS=4`` took 121 s on four workers on a
machine shared with other runs, with 361 s of CPU in the polar sweeps and
42 s in the short-code sweeps. Only the LLR step of 0.25 and ``SCALE`` = 0
were measured for short codes.
