"""Job-level model of descriptors, completions and output buffers."""

from collections import namedtuple

import numpy as np

from .construct import construct, rate_match_mode, uci_params
from .decoder import decode
from .encoder import encode_bch, encode_dci
from .ratematch import combine, channel_llrs, rate_recover_sums
from . import search, short

# Features the model expects the RTL to build
COMB_BUILT = True
SEG_BUILT = True

OP_DECODE = 1
OP_ENC_DCI = 2
OP_ENC_BCH = 3
OP_SEARCH = search.OPCODE

ST_OK = 0
ST_CRC_FAIL = 1
ST_INVALID = 2
ST_FETCH_ERR = 3
ST_READ_ERR = 4
ST_WRITE_ERR = 5
ST_ABORTED = 6
ST_COMB_ERR = 7
STATUS_NAMES = ["OK", "CRC_FAIL", "INVALID", "FETCH_ERR", "READ_ERR", "WRITE_ERR", "ABORTED", "COMB_ERR"]

CRC0 = 1
CRC1 = 2
SEG = 4

# RETRY0 and RETRY1 (word 1 bits 27 and 28 shifted down)
RETRY0 = 1
RETRY1 = 2

E_MAX = 8192
SHORT_A_MIN = short.A_MIN
SHORT_A_MAX = short.A_MAX
DEC_A_MIN = 12
DEC_A_MAX = 1706
DCI_A_MIN = 12
DCI_A_MAX = 140
BCH_A = 32
BCH_E_MIN = 56

Build = namedtuple("Build", "name enable_enc enable_comb max_l")
DEFAULT_BUILD = Build("default", True, True, 8)
SMALL_BUILD = Build("small", False, False, 4)
BUILDS = {"default": DEFAULT_BUILD, "small": SMALL_BUILD}

Descriptor = namedtuple("Descriptor",
                        "opcode log2l ibil scale comb_op comb_ctx tag A E rnti adapt leaf full nent nrnti qm",
                        defaults=(0, 0, 0, 0, 0, 0))

JobResult = namedtuple("JobResult", "status crc out codewords retry first hits early undefined corr margin",
                       defaults=(0, (), 0, 0, (), 0, 0))
JobResult.__doc__ = """Expected completion of one job.

``status`` is the completion status code, ``crc`` the CRC0, CRC1 and SEG
bits (word 1 bits 24 to 26 shifted down to bits 0 to 2), ``out`` the output
bytes (empty when nothing is written) and ``codewords`` the DecodeResult of
each decoded codeword, from its second pass where it had one. ``retry``
holds RETRY0 and RETRY1 (word 1 bits 27 and 28 shifted down to bits 0 and
1), and ``first`` the DecodeResult of the first pass of each codeword.
``hits`` and ``early`` are the ``HITS`` and ``EARLY`` fields of a search
(0 for other opcodes), and ``undefined`` lists the (offset, length) of
output bytes that a failed hit-record or payload write leaves undefined.
``corr`` and ``margin`` are ``CORR`` and ``MARGIN`` of a short-code decode
(0 for other jobs), and its ``codewords`` hold its ShortResult.
"""


def record_key(result):
    """Return the fields of a result that its completion record and output show."""
    return (result.status, result.crc, bytes(result.out), result.retry, result.hits, result.early, result.corr,
            result.margin)


def word3(result):
    """Return completion word 3 of a result: HITS and EARLY of a search, CORR and MARGIN of a short code."""
    return result.hits | (result.early << 8) | result.corr | (result.margin << 16)


def is_short(result):
    """Return True for the result of a short-code decode that reached its decision."""
    return bool(result.codewords) and isinstance(result.codewords[0], short.ShortResult)


def pack_bits(bits):
    """Return bytes with bit i at bit i mod 8 of byte i / 8."""
    bits = np.asarray(bits, dtype=np.uint8)
    padded = np.zeros(-(-bits.size // 8) * 8, dtype=np.uint8)
    padded[: bits.size] = bits
    return bytes(np.packbits(padded, bitorder="little"))


def unpack_bits(data, count):
    """Return the first ``count`` bits of little-endian packed bytes."""
    raw = np.frombuffer(bytes(data), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:count].astype(np.uint8)


def parse_descriptor(words):
    """Return the fields of descriptor words 0 to 3."""
    w0, w1, w2, w3 = (int(w) & 0xFFFFFFFF for w in words[:4])
    return Descriptor(
        opcode=w0 & 0xF,
        log2l=(w0 >> 4) & 0x3,
        ibil=(w0 >> 6) & 0x1,
        scale=(w0 >> 8) & 0x7,
        comb_op=(w0 >> 12) & 0x3,
        comb_ctx=(w0 >> 16) & 0x1F,
        tag=w1,
        A=w2 & 0x7FF,
        E=(w2 >> 16) & 0x3FFF,
        rnti=w3 & 0xFFFF,
        adapt=(w0 >> 11) & 0x1,
        leaf=(w0 >> 7) & 0x1,
        full=(w0 >> 14) & 0x1,
        nent=(w0 >> 24) & 0xF,
        nrnti=(w0 >> 28) & 0x7,
        qm=(w0 >> 24) & 0xF,
    )


parse_search_descriptor = search.parse_descriptor
make_search_descriptor = search.make_descriptor


def make_descriptor(opcode, A=0, E=0, log2l=0, ibil=0, scale=0, comb_op=0, comb_ctx=0, tag=0, rnti=0, adapt=0,
                    leaf=0, qm=0):
    """Return descriptor words 0 to 3 from field values."""
    w0 = ((opcode & 0xF) | ((log2l & 3) << 4) | ((ibil & 1) << 6) | ((leaf & 1) << 7) | ((scale & 7) << 8)
          | ((adapt & 1) << 11) | ((comb_op & 3) << 12) | ((comb_ctx & 0x1F) << 16) | ((qm & 0xF) << 24))
    w2 = (A & 0x7FF) | ((E & 0x3FFF) << 16)
    return [w0, tag & 0xFFFFFFFF, w2, rnti & 0xFFFF]


CONTEXTS = 32
TICK_MASK = 0xFFFF
COUNT_MAX = 15

# COMB_CTX_STATE fields
CTX_VALID = 1 << 0
CTX_BUSY = 1 << 1
CTX_SEG = 1 << 2
CTX_FIELDS_MASK = 0x3FFF_FF77


class Context:
    """One combining context: parameters, counters and stored sums."""

    def __init__(self):
        self.valid = False
        self.busy = False
        self.key = None
        self.count = 0
        self.tick = 0
        self.sums = None

    def copy(self):
        other = Context()
        other.__dict__.update(self.__dict__)
        return other


class CombStore:
    """Soft-combining contexts, the slot tick and the timeout.

    A job that combines calls ``claim`` at dispatch and ``release`` when its
    verdict and spill writes are done. The model applies the sums of a job
    at once (``write`` or ``free``), which matches the block as long as the
    jobs of one context run in the order they are given to the model.
    """

    def __init__(self):
        self.contexts = [Context() for _ in range(CONTEXTS)]
        self.tick_count = 0
        self.timeout = 0

    def copy(self):
        other = CombStore()
        other.contexts = [context.copy() for context in self.contexts]
        other.tick_count = self.tick_count
        other.timeout = self.timeout
        return other

    def check(self, ctx, key):
        context = self.contexts[ctx]
        return context.valid and context.key == key

    def stored(self, ctx, index):
        return self.contexts[ctx].sums[index]

    def write(self, ctx, key, sums, first):
        context = self.contexts[ctx]
        context.count = 1 if first else min(context.count + 1, COUNT_MAX)
        context.valid = True
        context.key = key
        context.sums = [np.asarray(part).copy() for part in sums]
        context.tick = self.tick_count

    def free(self, ctx):
        context = self.contexts[ctx]
        context.valid = False
        context.key = None
        context.sums = None

    def claim(self, ctx):
        self.contexts[ctx].busy = True

    def release(self, ctx):
        """End a job on the context: the last update is the current tick."""
        context = self.contexts[ctx]
        context.busy = False
        context.tick = self.tick_count

    def slot_tick(self):
        """Advance the tick and free every idle context older than the timeout."""
        self.tick_count = (self.tick_count + 1) & TICK_MASK
        for ctx, context in enumerate(self.contexts):
            age = (self.tick_count - context.tick) & TICK_MASK
            if context.valid and not context.busy and age > self.timeout:
                self.free(ctx)

    def state(self, ctx):
        """Return (COMB_CTX_STATE, mask, COMB_CTX_TICK, mask) of a context.

        The fields of a context that is not valid are not specified, so only
        its valid and busy bits are compared.
        """
        context = self.contexts[ctx]
        busy = CTX_BUSY if context.busy else 0
        if not context.valid:
            return busy, CTX_VALID | CTX_BUSY, 0, 0
        ns, E, seg, scale = context.key
        word = (CTX_VALID | busy | (CTX_SEG if seg else 0) | (scale << 4) | ((ns[0].bit_length() - 1) << 8)
                | (context.count << 12) | (E << 16))
        return word, CTX_FIELDS_MASK, context.tick, TICK_MASK


def decode_invalid(desc, build):
    """Return True when a decode descriptor fails validation.

    A short-code decode (A from 1 to 11) has rules of its own, the same in
    every build, and ignores L, IBIL, LEAF, ADAPT and COMB_CTX.
    """
    L = 1 << desc.log2l
    if desc.A < SHORT_A_MIN or desc.A > DEC_A_MAX or desc.E < 1 or desc.E > E_MAX:
        return True
    if desc.A <= SHORT_A_MAX:
        return desc.E < desc.A or desc.comb_op != 0 or (desc.A <= 2 and desc.qm not in short.QM_VALUES)
    if L > build.max_l or desc.comb_op == 3:
        return True
    if desc.comb_op and not build.enable_comb:
        return True
    params = uci_params(desc.A, desc.E)
    if params.K_r + params.n_pc > params.E_r:
        return True
    if desc.comb_op and not COMB_BUILT:
        return True
    if params.segmented and not SEG_BUILT:
        return True
    return False


def run_decode(desc, data, store, max_l=DEFAULT_BUILD.max_l):
    """Return the JobResult of a valid decode descriptor.

    With ADAPT a codeword whose CRC fails at L below ``max_l`` is decoded
    again from the same channel LLRs at ``max_l``, and the second pass
    gives its verdict and payload. Both passes decode leaf by leaf when the
    descriptor sets LEAF, and with simplified nodes otherwise.
    """
    params = uci_params(desc.A, desc.E)
    L = 1 << desc.log2l
    llrs = np.frombuffer(bytes(data[: desc.E]), dtype=np.int8).astype(np.int64)
    codes = [construct(params.K_r, params.E_r, params.n_pc, True) for _ in range(params.segments)]
    key = (tuple(code.N for code in codes), desc.E, params.segmented, desc.scale)
    if desc.comb_op == 2 and (store is None or not store.check(desc.comb_ctx, key)):
        return JobResult(ST_COMB_ERR, 0, b"", [])

    # Recover and decode each codeword
    leaf = bool(desc.leaf)
    results = []
    first = []
    retry = 0
    new_sums = []
    for index, code in enumerate(codes):
        part = llrs[index * params.E_r:(index + 1) * params.E_r]
        sums, carried = rate_recover_sums(part, params.E_r, code.N, params.K_r, desc.ibil, desc.scale)
        if desc.comb_op == 2:
            sums = combine(sums, store.stored(desc.comb_ctx, index))
        new_sums.append(sums)
        chan = channel_llrs(sums, carried, rate_match_mode(params.K_r, params.E_r, code.N))
        result = decode(chan, code.N, params.K_r, code.mask, code.pc_pos, params.crc_len, L, leaf=leaf)
        first.append(result)
        if desc.adapt and not result.crc_pass and L < max_l:
            result = decode(chan, code.N, params.K_r, code.mask, code.pc_pos, params.crc_len, max_l, leaf=leaf)
            retry |= RETRY0 << index
        results.append(result)

    # Join the payloads
    payloads = [result.bits[: params.A_r] for result in results]
    if params.segmented:
        payload = np.concatenate([payloads[0][params.filler:], payloads[1]])
    else:
        payload = payloads[0]
    crc = 0
    for index, result in enumerate(results):
        if result.crc_pass:
            crc |= CRC0 << index
    passed = all(result.crc_pass for result in results)
    if params.segmented:
        crc |= SEG

    # Update the combining context
    if desc.comb_op:
        if passed:
            store.free(desc.comb_ctx)
        else:
            store.write(desc.comb_ctx, key, new_sums, desc.comb_op == 1)
    status = ST_OK if passed else ST_CRC_FAIL
    return JobResult(status, crc, pack_bits(payload), results, retry, first)


def run_short(desc, data, read_error=None, write_error=None):
    """Return the JobResult of a valid short-code decode.

    A read error gives READ_ERR with nothing written. A write error gives
    WRITE_ERR with CORR and MARGIN kept and the payload bytes undefined.
    """
    if read_error is not None:
        return JobResult(ST_READ_ERR, 0, b"", [])
    llrs = np.frombuffer(bytes(data[: desc.E]), dtype=np.int8).astype(np.int64)
    if llrs.size != desc.E:
        raise ValueError(f"short-code decode needs {desc.E} input bytes, got {llrs.size}")
    result = short.decode(llrs, desc.A, desc.qm, desc.scale)
    out = short.payload_bytes(result.bits)
    if write_error is not None:
        return JobResult(ST_WRITE_ERR, 0, out, [result], undefined=((0, len(out)),), corr=result.corr,
                         margin=result.margin)
    return JobResult(ST_OK, 0, out, [result], corr=result.corr, margin=result.margin)


def aborted_result():
    """Return the record of a job that an abort reported found.

    Its flags, ``CORR`` and ``MARGIN`` are 0, and ``abort_outputs`` gives
    what its output buffer may hold.
    """
    return JobResult(ST_ABORTED, 0, b"", [])


def run_job(words, data, build=DEFAULT_BUILD, store=None, read_error=None, write_error=None):
    """Return the expected JobResult of descriptor words 0 to 3 and input bytes.

    ``store`` holds the combining contexts across jobs and is only needed
    for combining descriptors. A descriptor that combines with no store
    given is treated as an accumulate on an invalid context. A search
    (opcode 4) takes descriptor words 0 to 15 and the CORESET bytes, and
    ``read_error`` and ``write_error`` name the entry whose LLR read and
    the hit whose record write answer with an error (see
    ``search.run_search``). For a valid short-code decode any value other
    than None makes its LLR read, or its payload write, answer with an
    error. Other decodes and encodes ignore both.
    """
    desc = parse_descriptor(words)
    if desc.opcode == OP_SEARCH:
        # The search is built only with the encoder, so without it every search is INVALID
        if not build.enable_enc:
            return JobResult(ST_INVALID, 0, b"", [])
        return search.run_search(words, data, build.max_l, read_error, write_error)
    if desc.opcode == OP_DECODE:
        if decode_invalid(desc, build):
            return JobResult(ST_INVALID, 0, b"", [])
        if desc.A <= SHORT_A_MAX:
            return run_short(desc, data, read_error, write_error)
        if desc.comb_op and store is None:
            store = CombStore()
        return run_decode(desc, data, store, build.max_l)

    if desc.opcode == OP_ENC_DCI and build.enable_enc:
        if desc.A < DCI_A_MIN or desc.A > DCI_A_MAX or desc.E < desc.A + 24 or desc.E > E_MAX:
            return JobResult(ST_INVALID, 0, b"", [])
        coded = encode_dci(unpack_bits(data, desc.A), desc.E, desc.rnti)
        return JobResult(ST_OK, 0, pack_bits(coded), [])

    if desc.opcode == OP_ENC_BCH and build.enable_enc:
        if desc.A != BCH_A or desc.E < BCH_E_MIN or desc.E > E_MAX:
            return JobResult(ST_INVALID, 0, b"", [])
        coded = encode_bch(unpack_bits(data, desc.A), desc.E)
        return JobResult(ST_OK, 0, pack_bits(coded), [])

    return JobResult(ST_INVALID, 0, b"", [])


COUNTER_NAMES = ["CNT_STATUS_%d" % status for status in range(8)] + ["CNT_SRCH_ENT", "CNT_SRCH_EARLY",
                                                                     "CNT_SRCH_HIT", "CNT_SHORT"]
SEARCH_COUNTERS = ("CNT_SRCH_ENT", "CNT_SRCH_EARLY", "CNT_SRCH_HIT")
COUNTER_MAX = (1 << 32) - 1


class Counters:
    """Status, search and short-code counters of one build, moved by completed jobs.

    Without the encoder the search counters do not exist: they read 0 and
    ignore writes. Any write clears a counter that exists. ``CNT_SHORT``
    counts a short-code decode that reached its decision (``OK`` or
    ``WRITE_ERR``). An aborted short-code decode may or may not have
    counted, so ``complete`` leaves it out and the caller bumps it when it
    knows.
    """

    def __init__(self, build=DEFAULT_BUILD):
        self.build = build
        self.values = dict.fromkeys(COUNTER_NAMES, 0)

    def exists(self, name):
        return name not in SEARCH_COUNTERS or self.build.enable_enc

    def bump(self, name, amount=1):
        if self.exists(name):
            self.values[name] = min(self.values[name] + amount, COUNTER_MAX)

    def complete(self, result):
        """Count one completion and, for a search, the verdicts of its entries."""
        self.bump("CNT_STATUS_%d" % result.status)
        verdicts = [decoded for decoded in result.codewords if getattr(decoded, "dl_hit", None) is not None]
        self.bump("CNT_SRCH_ENT", len(verdicts))
        self.bump("CNT_SRCH_EARLY", sum(1 for decoded in verdicts if decoded.dl_early))
        self.bump("CNT_SRCH_HIT", sum(1 for decoded in verdicts if decoded.dl_hit))
        if is_short(result) and result.status in (ST_OK, ST_WRITE_ERR):
            self.bump("CNT_SHORT")

    def write(self, name):
        """Apply a register write, whatever its data."""
        if name not in self.values:
            raise KeyError(name)
        if self.exists(name):
            self.values[name] = 0

    def read(self, name):
        return self.values[name]


def abort_outputs(result):
    """Return the output buffer contents that an abort reported found may leave.

    ``None`` stands for the buffer left as it was. A job that writes an output
    when it runs may also leave that whole output, never part of it. A job that
    writes nothing leaves the buffer as it was.
    """
    if result.status in (ST_OK, ST_CRC_FAIL) and result.out:
        return (None, bytes(result.out))
    return (None,)
