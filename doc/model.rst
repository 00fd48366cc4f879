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
     - The fixed-point CA-SCL decoder of the decoder algorithm specification, with an optional per-leaf trace, and a floating-point variant for the accuracy run
   * - ``encoder``
     - DCI, broadcast and UCI encoders (the UCI encoder only builds test inputs)
   * - ``job``
     - Descriptor fields, validation, build options, completion status, CRC and RETRY flags and output bytes

``job.run_job(words, data, build)`` takes descriptor words 0 to 3 and the
input bytes and returns the status, the CRC0, CRC1 and SEG flags, the RETRY0
and RETRY1 flags and the output bytes. The decoder returns, for each codeword, the decoded bits, the
verdict, the chosen slot, the final metrics, the live mask and the value of
M. With ``trace=True`` it also returns one record per leaf, so that you can
compare the RTL leaf by leaf. The metrics of a dead slot are not specified,
so the model reports them as 0, and you should compare metrics under the live
mask only.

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
   * - Decoded bits, verdict and slot on 200 random codes (every L, CRC6 and CRC11, all three rate-matching modes)
     - The iterative decoder loop of the accuracy run, written separately from the recursive model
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
       the same descriptors and inputs in each, and every encode, combining
       job and decode with L above ``MAX_L`` ``INVALID`` where its build
       leaves the feature out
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

py3gpp leaves out N selection from E, puncturing, shortening, the channel
interleaver, parity-check bits and list decoding. Its rate recovery keeps only
the first copy unless told otherwise, and its decoder is SC with a fixed N.
The model's handling of these rests on the hand-worked cases above and on
round trips through its own encoder and decoder.

Accuracy
--------

``make accuracy`` compares the fixed-point decoder with the floating-point
model (same L, min-sum f, no saturation, no normalization) on BPSK over AWGN
at L = 1, 2, 4 and 8, for four codes with E = N. The codes have A = 53 and
117 at N = 256 and A = 245 and 501 at N = 1,024 (rates of about 1/4 and 1/2
with the CRC).
Each point runs until both decoders have a set number of failed frames,
and the run reports the Eb/N0 of each decoder at FER 10^-2 and the gap
against the 0.25 dB target. It exits non-zero when a gap misses the target
or a crossing is not found. The method and the results are in the decoder
algorithm specification, section Accuracy.

The sweep uses an iterative copy of the decoder loop compiled with numba,
which shares LLRs and partial sums between paths through pointer tables as
the design does. Before the sweep it is compared with both Python decoders
on 12 frames near the waterfall for every L and code, and ``make test-model``
compares it with the fixed-point model on 200 random codes.
