"""Downlink blind search: distributed CRC tables and the search job."""

from collections import namedtuple
from functools import lru_cache

import numpy as np

from . import decoder
from .construct import construct
from .crc import POLY
from .ratematch import rate_recover
from .tables import INPUT_INTERLEAVER_MAX, K_IL_MAX

PATTERN = INPUT_INTERLEAVER_MAX
CRC_LEN = 24
PAYLOAD_VALUES = K_IL_MAX - CRC_LEN
RNTI_BITS = 16
RNTI_FIRST_BIT = CRC_LEN - RNTI_BITS

_GENERATOR = (1 << CRC_LEN) | POLY[CRC_LEN]


def _power_mod(exponent):
    """Return x^exponent mod g(x) as an int with bit i the coefficient of x^i."""
    value = 1
    for _ in range(exponent):
        value <<= 1
        if value >> CRC_LEN:
            value ^= _GENERATOR
    return value


def _reverse(value):
    """Return the remainder with bit j the coefficient of x^(23 - j)."""
    return int(format(value, f"0{CRC_LEN}b")[::-1], 2)


_COLUMNS = [_reverse(_power_mod(K_IL_MAX - 1 - v)) for v in range(PAYLOAD_VALUES)]


def crc_column(v):
    """Return col(v), the 24 parity bits that a payload bit of value v flips (bit j is p_j)."""
    if not 0 <= v < PAYLOAD_VALUES:
        raise ValueError("col(v) is defined for v below 140")
    return _COLUMNS[v]


@lru_cache(maxsize=None)
def syn0(A):
    """Return s0(A), the parity of 24 leading ones followed by A zero bits (bit j is p_j)."""
    value = 0
    for exponent in range(CRC_LEN + A, 2 * CRC_LEN + A):
        value ^= _power_mod(exponent)
    return _reverse(value)


def info_values(K):
    """Return v_0 to v_(K-1), the pattern values that information leaves 0 to K - 1 carry."""
    if not CRC_LEN < K <= K_IL_MAX:
        raise ValueError("K must lie in 25 to 164")
    return PATTERN[PATTERN >= K_IL_MAX - K].copy()


def rnti_bit(rnti, m):
    """Return x_(r,m), bit 15 - m of an RNTI (the most significant bit first)."""
    return (int(rnti) >> (RNTI_BITS - 1 - m)) & 1


def parity_of(payload):
    """Return the 24 unscrambled CRC bits of a payload as an int, from the columns."""
    payload = np.asarray(payload)
    A = payload.size
    value = syn0(A)
    for i in np.flatnonzero(payload):
        value ^= _COLUMNS[int(i) + PAYLOAD_VALUES - A]
    return value


# Search job (opcode 4)

OPCODE = 4
ENTRY_MAX = 14
RNTI_MAX = 4
CCES = 128
CCE_LLRS = 108
ALC_MAX = 4
A_MIN = 12
A_MAX = 140
RECORD_BYTES = 32
PAYLOAD_BYTE = 8
WORDS = 16
ENTRY_WORD = 8
RNTI_WORD = 15

SearchEntry = namedtuple("SearchEntry", "cce alc sel")
SearchEntry.__doc__ = """One candidate: first CCE, aggregation-level code (AL = 2^alc) and size select."""

SearchDescriptor = namedtuple("SearchDescriptor",
                              "opcode log2l leaf scale full nent nrnti tag sizes rntis entries in_addr out_addr")
SearchDescriptor.__doc__ = """Fields of a search descriptor.

``sizes`` holds A0 and A1, ``rntis`` the four RNTI fields and ``entries`` the
14 entry fields, whatever ``NRNTI`` and ``NENT`` say.
"""


def parse_descriptor(words):
    """Return the SearchDescriptor of descriptor words 0 to 15 (missing words read as 0)."""
    w = [int(word) & 0xFFFFFFFF for word in words[:WORDS]]
    w += [0] * (WORDS - len(w))
    halves = []
    for word in w[ENTRY_WORD:ENTRY_WORD + ENTRY_MAX // 2]:
        halves += [word & 0xFFFF, word >> 16]
    entries = tuple(SearchEntry(half & 0x7F, (half >> 8) & 0x7, (half >> 12) & 0x1) for half in halves)
    return SearchDescriptor(
        opcode=w[0] & 0xF,
        log2l=(w[0] >> 4) & 0x3,
        leaf=(w[0] >> 7) & 0x1,
        scale=(w[0] >> 8) & 0x7,
        full=(w[0] >> 14) & 0x1,
        nent=(w[0] >> 24) & 0xF,
        nrnti=(w[0] >> 28) & 0x7,
        tag=w[1],
        sizes=(w[2] & 0x7FF, (w[2] >> 16) & 0x7FF),
        rntis=(w[3] & 0xFFFF, w[3] >> 16, w[RNTI_WORD] & 0xFFFF, w[RNTI_WORD] >> 16),
        entries=entries,
        in_addr=w[4] | (w[5] << 32),
        out_addr=w[6] | (w[7] << 32),
    )


def make_descriptor(entries, rntis, sizes, log2l=0, leaf=0, scale=0, full=0, tag=0, nent=None, nrnti=None,
                    in_addr=0, out_addr=0):
    """Return descriptor words 0 to 15 of a search job.

    ``entries`` are (CCE, ALC, SEL) triples, ``rntis`` one to four RNTIs and
    ``sizes`` (A0, A1). ``nent`` and ``nrnti`` default to the list lengths
    and may be given apart to build invalid descriptors.
    """
    nent = len(entries) if nent is None else nent
    nrnti = len(rntis) if nrnti is None else nrnti
    a0, a1 = sizes
    fields = [0] * ENTRY_MAX
    for index, (cce, alc, sel) in enumerate(entries):
        fields[index] = (cce & 0x7F) | ((alc & 0x7) << 8) | ((sel & 1) << 12)
    rnti = list(rntis) + [0] * (RNTI_MAX - len(rntis))
    w0 = ((OPCODE & 0xF) | ((log2l & 3) << 4) | ((leaf & 1) << 7) | ((scale & 7) << 8) | ((full & 1) << 14)
          | ((nent & 0xF) << 24) | ((nrnti & 0x7) << 28))
    words = [w0, tag & 0xFFFFFFFF, (a0 & 0x7FF) | ((a1 & 0x7FF) << 16), (rnti[0] & 0xFFFF) | ((rnti[1] & 0xFFFF) << 16),
             in_addr & 0xFFFFFFFF, (in_addr >> 32) & 0xFFFFFFFF, out_addr & 0xFFFFFFFF, (out_addr >> 32) & 0xFFFFFFFF]
    words += [fields[2 * i] | (fields[2 * i + 1] << 16) for i in range(ENTRY_MAX // 2)]
    words.append((rnti[2] & 0xFFFF) | ((rnti[3] & 0xFFFF) << 16))
    return words


def entry_size(desc, entry):
    """Return A, AL and E of an entry."""
    A = desc.sizes[entry.sel]
    AL = 1 << entry.alc
    return A, AL, CCE_LLRS * AL


def invalid_by_word0(desc, max_l):
    """Return True when word 0 alone makes a search descriptor invalid (NENT, NRNTI, L)."""
    if not 1 <= desc.nent <= ENTRY_MAX or not 1 <= desc.nrnti <= RNTI_MAX:
        return True
    return (1 << desc.log2l) > max_l


def invalid(desc, max_l):
    """Return True when a search descriptor fails validation."""
    if invalid_by_word0(desc, max_l):
        return True
    for entry in desc.entries[:desc.nent]:
        if entry.alc > ALC_MAX:
            return True
        A, AL, E = entry_size(desc, entry)
        if entry.cce + AL > CCES or not A_MIN <= A <= A_MAX or A + CRC_LEN > E:
            return True
    return False


def entry_llrs(desc, entry, data):
    """Return the E signed LLRs of an entry from the CORESET bytes at IN_ADDR."""
    _, _, E = entry_size(desc, entry)
    start = CCE_LLRS * entry.cce
    raw = bytes(data[start:start + E])
    if len(raw) != E:
        raise ValueError(f"the CORESET buffer ends before CCE {entry.cce} + {E // CCE_LLRS}")
    return np.frombuffer(raw, dtype=np.int8).astype(np.int64)


def decode_entry(desc, entry, data):
    """Construct, recover and decode one entry against the job's RNTIs; return its DecodeResult."""
    A, _, E = entry_size(desc, entry)
    K = A + CRC_LEN
    code = construct(K, E, 0, False)
    chan = rate_recover(entry_llrs(desc, entry, data), E, code.N, K, False, desc.scale)
    downlink = decoder.Downlink(A, list(desc.rntis[:desc.nrnti]), bool(desc.full))
    return decoder.decode(chan, code.N, K, code.mask, code.pc_pos, CRC_LEN, 1 << desc.log2l, leaf=bool(desc.leaf),
                          dl=downlink)


def hit_record(index, rnti, A, metric, payload):
    """Return the 32-byte hit record of entry ``index``."""
    record = bytearray(RECORD_BYTES)
    word0 = (index & 0xF) | ((rnti & 0x3) << 8) | ((A & 0xFF) << 16)
    record[0:4] = word0.to_bytes(4, "little")
    record[4:8] = (metric & 0xFFF).to_bytes(4, "little")
    packed = np.packbits(np.asarray(payload, dtype=np.uint8), bitorder="little").tobytes()
    record[PAYLOAD_BYTE:PAYLOAD_BYTE + len(packed)] = packed
    return bytes(record)


HitRecord = namedtuple("HitRecord", "entry rnti A metric payload")


def parse_record(record):
    """Return the fields of a 32-byte hit record (payload as A bits)."""
    word0 = int.from_bytes(record[0:4], "little")
    A = (word0 >> 16) & 0xFF
    bits = np.unpackbits(np.frombuffer(bytes(record[PAYLOAD_BYTE:]), dtype=np.uint8), bitorder="little")
    return HitRecord(word0 & 0xF, (word0 >> 8) & 0x3, A, int.from_bytes(record[4:8], "little") & 0xFFF,
                     bits[:A].astype(np.uint8))


def run_search(words, data, max_l, read_error=None, write_error=None):
    """Return the JobResult of a search descriptor.

    ``data`` holds the CORESET LLR bytes from IN_ADDR on. ``read_error`` is
    the index of an entry whose LLR read answers with an error, and
    ``write_error`` the hit whose record write answers with an error (the
    first hit is 0). The result's ``codewords`` are the DecodeResults of the
    entries decoded, in entry order, and ``undefined`` lists the (offset,
    length) of output bytes that a failed record write leaves undefined.
    """
    # Import the job model here, because it imports this module
    from . import job

    # Leave words 4 to 15 out only of a descriptor that word 0 already rejects
    desc = parse_descriptor(words)
    if len(words) < WORDS and not invalid_by_word0(desc, max_l):
        raise ValueError("a search descriptor needs words 0 to 15")
    if invalid(desc, max_l):
        return job.JobResult(job.ST_INVALID, 0, b"", [])
    records = []
    results = []
    stop = desc.nent if read_error is None else min(read_error, desc.nent)

    # Decode each entry and write a record per hit
    for index, entry in enumerate(desc.entries[:stop]):
        result = decode_entry(desc, entry, data)
        results.append(result)
        if result.dl_hit:
            A = desc.sizes[entry.sel]
            records.append(hit_record(index, result.dl_rnti, A, result.dl_metric, result.dl_payload))

    # Pick the status
    early = sum(1 for result in results if result.dl_early)
    failed = write_error is not None and write_error < len(records)
    undefined = ((RECORD_BYTES * write_error, RECORD_BYTES),) if failed else ()
    if read_error is not None and read_error < desc.nent:
        status = job.ST_READ_ERR
    elif failed:
        status = job.ST_WRITE_ERR
    else:
        status = job.ST_OK
    return job.JobResult(status, 0, b"".join(records), results, hits=len(records), early=early,
                         undefined=undefined)


def abort_outputs(result):
    """Return the (HITS, output bytes) pairs that an aborted search may report.

    The output holds the records of the first HITS hits and nothing else,
    for any HITS up to the hits of the job run to its end.
    """
    return [(hits, bytes(result.out[:RECORD_BYTES * hits])) for hits in range(result.hits + 1)]
