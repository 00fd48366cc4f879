#!/usr/bin/env python3
"""Register header check against the RTL definitions."""

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..")
HEADER = os.path.join(ROOT, "sw", "ogc_regs.h")
DEFINES = os.path.join(ROOT, "rtl", "ogc_defines.vh")

# Arguments for every function-like macro of the header
MACRO_ARGS = {
    "OGC_REG_RING": [(r, o) for r in range(4) for o in (0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18)],
    "OGC_REG_RING_BASE_LO": [(r,) for r in range(4)],
    "OGC_REG_RING_BASE_HI": [(r,) for r in range(4)],
    "OGC_REG_RING_LOG2SIZE": [(r,) for r in range(4)],
    "OGC_REG_RING_PROD": [(r,) for r in range(4)],
    "OGC_REG_RING_CONS": [(r,) for r in range(4)],
    "OGC_REG_RING_CTRL": [(r,) for r in range(4)],
    "OGC_REG_RING_STATUS": [(r,) for r in range(4)],
    "OGC_REG_CNT_STATUS": [(s,) for s in range(8)],
    "OGC_REG_COMB_CTX_STATE": [(c,) for c in range(32)],
    "OGC_REG_COMB_CTX_TICK": [(c,) for c in range(32)],
    "OGC_IRQ_RING_HALT": [(r,) for r in range(4)],
    "OGC_ABORT_REQ": [(0, 0), (3, 255), (2, 17), (1, 0x1FF), (7, 5)],
    "OGC_FIELD_GET": [("0x12345678u", "OGC_DESC_W2_E"), ("0xFFFFFFFFu", "OGC_DESC_W0_SCALE")],
    "OGC_FIELD_PUT": [("0x2000u", "OGC_DESC_W2_E"), ("9u", "OGC_DESC_W0_SCALE")],
}

# Structures and their members, read with sizeof and offsetof
STRUCTS = {
    "ogc_desc": ["word"],
    "ogc_cpl": ["tag", "info", "cycles", "result"],
    "ogc_srch_rec": ["info", "metric", "payload"],
}


def mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def width(value):
    """Width of a contiguous bit field."""
    if value == 0:
        return 0
    low = (value & -value).bit_length() - 1
    field = value >> low
    if field & (field + 1):
        return -1
    return field.bit_length()


# Register map version of BUILD bits 31:16
SPEC_MAP_VERSION = 4

# Header names with no define, each with its reason, and the value that doc/interface.rst gives
SPEC_ONLY = {
    "OGC_REG_RING": ("ring register address helper, checked through the ring registers", None),
    "OGC_CNT_MAX": ("counter saturation value of CNT_STATUS", 0xFFFFFFFF),
    "OGC_BUILD_ENABLE_ENC_SHIFT": ("BUILD bit 0", 0),
    "OGC_BUILD_ENABLE_ENC_MASK": ("BUILD bit 0", 0x1),
    "OGC_BUILD_ENABLE_COMB_SHIFT": ("BUILD bit 1", 1),
    "OGC_BUILD_ENABLE_COMB_MASK": ("BUILD bit 1", 0x2),
    "OGC_BUILD_MAX_L_SHIFT": ("BUILD bits 7:4", 4),
    "OGC_BUILD_MAX_L_MASK": ("BUILD bits 7:4", mask(7, 4)),
    "OGC_BUILD_VERSION_SHIFT": ("BUILD bits 31:16", 16),
    "OGC_BUILD_VERSION_MASK": ("BUILD bits 31:16", mask(31, 16)),
    "OGC_FATAL_CPL_WRITE": ("FATAL bit 0", 0x1),
    "OGC_CQ_BASE_LO_MASK": ("CQ_BASE_LO bits 31:4", mask(31, 4)),
    "OGC_CQ_LOG2SIZE_MASK": ("CQ_LOG2SIZE bits 3:0", mask(3, 0)),
    "OGC_CQ_LOG2SIZE_MIN": ("smallest completion ring, 2^1 records", 1),
    "OGC_COMB_BASE_LO_MASK": ("COMB_BASE_LO bits 31:11", mask(31, 11)),
    "OGC_RING_BASE_LO_MASK": ("RING_BASE_LO bits 31:6", mask(31, 6)),
    "OGC_RING_LOG2SIZE_MASK": ("RING_LOG2SIZE bits 3:0", mask(3, 0)),
    "OGC_RING_LOG2SIZE_MIN": ("smallest ring, 2^1 descriptors", 1),
    "OGC_RING_CTRL_ENABLE": ("RING_CTRL bit 0", 0x1),
    "OGC_RING_STATUS_HALTED": ("RING_STATUS bit 0", 0x1),
    "OGC_RING_STATUS_FATAL": ("RING_STATUS bit 1", 0x2),
    "OGC_ABORT_INDEX_SHIFT": ("ABORT_REQ bits 7:0", 0),
    "OGC_ABORT_RING_SHIFT": ("ABORT_REQ bits 9:8", 8),
    "OGC_ABORT_REQ": ("ABORT_REQ value helper", None),
    "OGC_ABORT_STATUS_MASK": ("ABORT_STATUS bits 1:0", 0x3),
    "OGC_ABORT_IDLE": ("ABORT_STATUS idle", 0),
    "OGC_ABORT_BUSY": ("ABORT_STATUS in progress", 1),
    "OGC_ABORT_FOUND": ("ABORT_STATUS found", 2),
    "OGC_ABORT_NOT_FOUND": ("ABORT_STATUS not found", 3),
    "OGC_DESC_WORDS": ("descriptor of 16 words", 16),
    "OGC_DESC_W1_TAG": ("descriptor word 1, TAG", 1),
    "OGC_DESC_W_IN_ADDR_LO": ("descriptor words 4 and 5, IN_ADDR", 4),
    "OGC_DESC_W_IN_ADDR_HI": ("descriptor words 4 and 5, IN_ADDR", 5),
    "OGC_DESC_W_OUT_ADDR_LO": ("descriptor words 6 and 7, OUT_ADDR", 6),
    "OGC_DESC_W_OUT_ADDR_HI": ("descriptor words 6 and 7, OUT_ADDR", 7),
    "OGC_CPL_W0_TAG": ("completion record word 0, TAG", 0),
    "OGC_CPL_W1": ("completion record word 1", 1),
    "OGC_CPL_W2_CYCLES": ("completion record word 2, CYCLES", 2),
    "OGC_CPL_W3": ("completion record word 3, HITS and EARLY or CORR and MARGIN", 3),
    "OGC_DESC_W_ENTRIES": ("search descriptor words 8 to 14, entries", 8),
    "OGC_DESC_W_RNTI23": ("search descriptor word 15, RNTI2 and RNTI3", 15),
    "OGC_DESC_W15_RNTI2_SHIFT": ("search descriptor word 15 bits 15:0, RNTI2", 0),
    "OGC_DESC_W15_RNTI2_MASK": ("search descriptor word 15 bits 15:0, RNTI2", mask(15, 0)),
    "OGC_DESC_W15_RNTI3_SHIFT": ("search descriptor word 15 bits 31:16, RNTI3", 16),
    "OGC_DESC_W15_RNTI3_MASK": ("search descriptor word 15 bits 31:16, RNTI3", mask(31, 16)),
    "OGC_SRCH_ENTRY_BITS": ("search entry of 16 bits", 16),
    "OGC_FIELD_GET": ("field helper, checked on sample fields", None),
    "OGC_FIELD_PUT": ("field helper, checked on sample fields", None),
}

# Define names with no header name, each with its reason
RTL_ONLY = {}
for _name in ("OGC_AXI_DATA_W", "OGC_AXI_STRB_W", "OGC_AXI_ID_W", "OGC_AXIL_ADDR_W", "OGC_AXIL_DATA_W",
              "OGC_MAX_BURST_BEATS", "OGC_MAX_RD_OUTSTANDING", "OGC_RESP_OKAY", "OGC_RESP_EXOKAY",
              "OGC_RESP_SLVERR", "OGC_RESP_DECERR"):
    RTL_ONLY[_name] = "bus width or AXI constant, seen by the interconnect and not by software"
for _name in ("OGC_NUM_CLIENTS", "OGC_CLIENT_JOBQ", "OGC_CLIENT_RREC", "OGC_CLIENT_COMB", "OGC_CLIENT_RES",
              "OGC_CLIENT_ENC", "OGC_DMA_LEN_W"):
    RTL_ONLY[_name] = "AXI ID of a DMA client or DMA length width, not a register field"
for _name in ("OGC_JOBS", "OGC_JOB_W", "OGC_RING_RESERVED", "OGC_RING_MAX_WAITING"):
    RTL_ONLY[_name] = "job table sizing, with no register"
for _name in ("OGC_K_W", "OGC_POS_W", "OGC_E_MAX", "OGC_DEC_A_MIN", "OGC_DEC_A_MAX", "OGC_DCI_A_MIN",
              "OGC_DCI_A_MAX", "OGC_BCH_A", "OGC_DEC_NMAX_LOG2", "OGC_ENC_NMAX_LOG2", "OGC_NPC"):
    RTL_ONLY[_name] = "code parameter or validation limit, not a register or memory layout"
for _name in ("OGC_RM_REPEAT", "OGC_RM_PUNCTURE", "OGC_RM_SHORTEN", "OGC_CC_SLOT0", "OGC_CC_SLOT1",
              "OGC_CC_ENC", "OGC_COMB_END_RELEASE", "OGC_COMB_END_FREE", "OGC_COMB_END_KEEP"):
    RTL_ONLY[_name] = "internal mode or requester code"
for _name in ("OGC_LLR_IN_W", "OGC_LLR_CH_W", "OGC_LLR_CH_MAX", "OGC_LLR_W", "OGC_LLR_MAX", "OGC_PM_W",
              "OGC_PM_MAX", "OGC_LEAF_FROZEN", "OGC_LEAF_INFO", "OGC_LEAF_PC", "OGC_CHAN_ROWS",
              "OGC_CHAN_ROW_W", "OGC_CHAN_ROW_AW", "OGC_MASK_WORDS", "OGC_MASK_AW", "OGC_NODE_PEN_W",
              "OGC_MASK_FLAG_ZERO", "OGC_MASK_FLAG_LAST", "OGC_MASK_FLAGS_W"):
    RTL_ONLY[_name] = "decoder datapath format or internal RAM geometry"
RTL_ONLY["OGC_OP_NOP"] = "opcode 0 is invalid and has no header name"
for _name in ("OGC_SENT_W", "OGC_SENT_CCE", "OGC_SENT_ALC", "OGC_SENT_SEL", "OGC_SRCH_ENT_W"):
    RTL_ONLY[_name] = "search entry as the job queues give it to the sequencer, not a memory layout"
for _name in ("OGC_SHORT_A_MIN", "OGC_SHORT_A_W", "OGC_SHORT_CYC_W", "OGC_SHORT_ACC_W", "OGC_SHORT_POS"):
    RTL_ONLY[_name] = "short-code datapath width or limit, not a register or memory layout"
RTL_ONLY["OGC_CRC24_W"] = "code parameter of the DCI CRC, not a register or memory layout"


def log(message):
    print(f"[regs-header] {message}", flush=True)


def parse_header(path):
    """Return object-like and function-like macro names of the header."""
    objects, functions = [], []
    with open(path) as handle:
        for line in handle:
            found = re.match(r"\s*#\s*define\s+([A-Za-z_]\w*)(\()?", line)
            if not found:
                continue
            name = found.group(1)
            if name.endswith("_H"):
                continue
            (functions if found.group(2) else objects).append(name)
    return objects, functions


def parse_literal(text):
    text = text.strip()
    found = re.fullmatch(r"(\d+)?'([hdbHDB])([0-9a-fA-F_]+)", text)
    if found:
        base = {"h": 16, "d": 10, "b": 2}[found.group(2).lower()]
        return ("int", int(found.group(3).replace("_", ""), base))
    found = re.fullmatch(r"(\d+):(\d+)", text)
    if found:
        return ("range", (int(found.group(1)), int(found.group(2))))
    if re.fullmatch(r"\d+", text):
        return ("int", int(text))
    return None


def parse_defines(path):
    values = {}
    bad = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            found = re.match(r"\s*`define\s+(\w+)\s*(.*?)\s*(//.*)?$", line)
            if not found:
                continue
            name, text = found.group(1), found.group(2)
            if name.endswith("_VH") and not text:
                continue
            value = parse_literal(text)
            if value is None:
                bad.append(f"{path}:{number}: cannot read the value of {name} ('{text}')")
            else:
                values[name] = value
    return values, bad


def c_program(objects, functions):
    lines = ["#include <stdio.h>", "#include <stddef.h>", '#include "ogc_regs.h"', "", "int main(void)", "{"]
    for name in objects:
        lines.append(f'  printf("{name} %llu\\n", (unsigned long long)({name}));')
    for name in functions:
        for args in MACRO_ARGS[name]:
            text = ", ".join(str(a) for a in args)
            key = ",".join(str(a) for a in args)
            lines.append(f'  printf("{name}({key}) %llu\\n", (unsigned long long)({name}({text})));')
    for struct, members in STRUCTS.items():
        lines.append(f'  printf("sizeof({struct}) %llu\\n", (unsigned long long)sizeof(struct {struct}));')
        for member in members:
            lines.append(f'  printf("offsetof({struct}.{member}) %llu\\n", '
                         f'(unsigned long long)offsetof(struct {struct}, {member}));')
    lines += ["  return 0;", "}", ""]
    return "\n".join(lines)


class Checker:
    def __init__(self, header, defines):
        self.header = header
        self.defines = defines
        self.used_header = set()
        self.used_defines = set()
        self.failures = []
        self.count = 0

    def h(self, name):
        self.used_header.add(name.split("(")[0])
        if name not in self.header:
            raise KeyError(f"header value {name} missing")
        return self.header[name]

    def d(self, name, kind="int"):
        self.used_defines.add(name)
        if name not in self.defines:
            raise KeyError(f"define {name} missing")
        found_kind, value = self.defines[name]
        if found_kind != kind:
            raise KeyError(f"define {name} is a {found_kind}, expected a {kind}")
        return value

    def expect(self, what, seen, expected):
        self.count += 1
        if seen != expected:
            self.failures.append(f"{what}: header gives 0x{seen:x}, expected 0x{expected:x}")

    def run(self, what, function):
        try:
            function()
        except KeyError as error:
            self.failures.append(f"{what}: {error.args[0]}")

    # Same value under the same or a renamed name
    def same(self, header_name, define_name=None):
        define_name = define_name or header_name
        self.run(header_name, lambda: self.expect(f"{header_name} against `{define_name}",
                                                  self.h(header_name), self.d(define_name)))

    # A SHIFT and MASK pair against a bit range
    def field(self, prefix, define_name):
        def body():
            high, low = self.d(define_name, "range")
            self.expect(f"{prefix}_SHIFT against `{define_name}", self.h(prefix + "_SHIFT"), low)
            self.expect(f"{prefix}_MASK against `{define_name}", self.h(prefix + "_MASK"), mask(high, low))
        self.run(prefix, body)

    # A one-bit mask against a bit number
    def bit(self, header_name, define_name):
        self.run(header_name, lambda: self.expect(f"{header_name} against bit `{define_name}",
                                                  self.h(header_name), 1 << self.d(define_name)))

    # A field width against a width define
    def field_width(self, header_name, define_name):
        self.run(header_name, lambda: self.expect(f"width of {header_name} against `{define_name}",
                                                  width(self.h(header_name)), self.d(define_name)))


def compare(header, defines):
    check = Checker(header, defines)

    # Block registers
    for name in ("OGC_REG_ID", "OGC_REG_BUILD", "OGC_REG_IRQ_STATUS", "OGC_REG_IRQ_MASK", "OGC_REG_FATAL",
                 "OGC_REG_CQ_BASE_LO", "OGC_REG_CQ_BASE_HI", "OGC_REG_CQ_LOG2SIZE", "OGC_REG_CQ_PROD",
                 "OGC_REG_CQ_CONS", "OGC_REG_ABORT_REQ", "OGC_REG_ABORT_STATUS", "OGC_REG_COMB_BASE_LO",
                 "OGC_REG_COMB_BASE_HI", "OGC_REG_COMB_TIMEOUT", "OGC_REG_SLOT_TICK", "OGC_REG_CNT_RD_ERR",
                 "OGC_REG_CNT_WR_ERR", "OGC_REG_COMB_CTX_BASE", "OGC_REG_COMB_CTX_STRIDE", "OGC_ID_VALUE"):
        check.same(name)
    check.same("OGC_REG_LAST_DEC_CYCLES", "OGC_REG_LAST_DEC_CYC")
    check.same("OGC_REG_CNT_FETCH_ERR", "OGC_REG_CNT_DESC_ERR")
    check.same("OGC_REG_CNT_RETRY")
    for name in ("OGC_REG_CNT_SRCH_ENT", "OGC_REG_CNT_SRCH_EARLY", "OGC_REG_CNT_SRCH_HIT", "OGC_REG_CNT_SHORT"):
        check.same(name)

    # Map version, in both files and as the specification gives it
    check.same("OGC_MAP_VERSION", "OGC_REG_MAP_VERSION")
    check.run("OGC_MAP_VERSION", lambda: check.expect("OGC_MAP_VERSION against the specification",
                                                      check.h("OGC_MAP_VERSION"), SPEC_MAP_VERSION))

    # Ring registers
    for name in ("BASE_LO", "BASE_HI", "LOG2SIZE", "PROD", "CONS", "CTRL", "STATUS"):
        check.same(f"OGC_RING_{name}")

        def ring_body(name=name):
            for ring in range(4):
                expected = (check.d("OGC_REG_RING_BASE") + check.d("OGC_REG_RING_STRIDE") * ring +
                            check.d(f"OGC_RING_{name}"))
                check.expect(f"OGC_REG_RING_{name}({ring})", check.h(f"OGC_REG_RING_{name}({ring})"), expected)
                check.expect(f"OGC_REG_RING({ring},{check.d(f'OGC_RING_{name}')})",
                             check.h(f"OGC_REG_RING({ring},{check.d(f'OGC_RING_{name}')})"), expected)
        check.run(f"OGC_REG_RING_{name}", ring_body)
    check.same("OGC_NUM_RINGS")

    # Counters
    def counter_body():
        for status in range(8):
            check.expect(f"OGC_REG_CNT_STATUS({status})", check.h(f"OGC_REG_CNT_STATUS({status})"),
                         check.d("OGC_REG_CNT_BASE") + 4 * status)
    check.run("OGC_REG_CNT_STATUS", counter_body)

    # Combining context registers
    def context_body():
        base = check.d("OGC_REG_COMB_CTX_BASE")
        stride = check.d("OGC_REG_COMB_CTX_STRIDE")
        contexts = check.d("OGC_COMB_CTXS")
        for context in range(32):
            check.expect(f"OGC_REG_COMB_CTX_STATE({context})", check.h(f"OGC_REG_COMB_CTX_STATE({context})"),
                         base + stride * context)
            check.expect(f"OGC_REG_COMB_CTX_TICK({context})", check.h(f"OGC_REG_COMB_CTX_TICK({context})"),
                         base + stride * context + 4)
        check.expect("last byte of OGC_REG_COMB_CTX_TICK against `OGC_REG_COMB_CTX_END",
                     check.h(f"OGC_REG_COMB_CTX_TICK({contexts - 1})") + 3, check.d("OGC_REG_COMB_CTX_END"))
    check.run("OGC_REG_COMB_CTX_STATE", context_body)
    check.bit("OGC_COMB_CTX_STATE_VALID", "OGC_CTX_VALID")
    check.bit("OGC_COMB_CTX_STATE_BUSY", "OGC_CTX_BUSY")
    check.bit("OGC_COMB_CTX_STATE_SEG", "OGC_CTX_SEG")
    check.field("OGC_COMB_CTX_STATE_SCALE", "OGC_CTX_SCALE")
    check.field("OGC_COMB_CTX_STATE_LOG2N", "OGC_CTX_LOG2N")
    check.field("OGC_COMB_CTX_STATE_COUNT", "OGC_CTX_COUNT")
    check.field("OGC_COMB_CTX_STATE_E", "OGC_CTX_E")
    check.field_width("OGC_COMB_CTX_STATE_LOG2N_MASK", "OGC_LOG2N_W")
    check.field_width("OGC_COMB_CTX_STATE_COUNT_MASK", "OGC_COMB_COUNT_W")
    check.field_width("OGC_COMB_CTX_TICK_MASK", "OGC_COMB_TICK_W")
    check.field_width("OGC_COMB_TIMEOUT_MASK", "OGC_COMB_TICK_W")

    # Interrupt sources
    check.bit("OGC_IRQ_CPL", "OGC_IRQ_CPL")
    check.bit("OGC_IRQ_FATAL", "OGC_IRQ_FATAL")
    check.bit("OGC_IRQ_ABORT", "OGC_IRQ_ABORT")

    def halt_body():
        low, high = check.d("OGC_IRQ_HALT_LO"), check.d("OGC_IRQ_HALT_HI")
        check.expect("rings against `OGC_IRQ_HALT_LO..HI", high - low + 1, 4)
        for ring in range(4):
            check.expect(f"OGC_IRQ_RING_HALT({ring})", check.h(f"OGC_IRQ_RING_HALT({ring})"), 1 << (low + ring))
        check.expect("OGC_IRQ_ALL against `OGC_IRQ_W", check.h("OGC_IRQ_ALL"), (1 << check.d("OGC_IRQ_W")) - 1)
    check.run("OGC_IRQ_RING_HALT", halt_body)

    # Index and size fields
    check.field_width("OGC_RING_INDEX_MASK", "OGC_RING_IDX_W")
    check.field_width("OGC_ABORT_INDEX_MASK", "OGC_RING_IDX_W")
    check.field_width("OGC_CPL_W1_INDEX_MASK", "OGC_RING_IDX_W")
    check.field_width("OGC_ABORT_RING_MASK", "OGC_RING_W")
    check.field_width("OGC_CPL_W1_RING_MASK", "OGC_RING_W")
    check.field_width("OGC_CPL_W1_STATUS_MASK", "OGC_STATUS_W")
    check.field_width("OGC_CQ_INDEX_MASK", "OGC_CQ_IDX_W")
    check.same("OGC_RING_LOG2SIZE_MAX", "OGC_RING_LOG2_MAX")
    check.same("OGC_CQ_LOG2SIZE_MAX", "OGC_CQ_LOG2_MAX")

    # Descriptor
    check.same("OGC_DESC_BYTES")
    check.field("OGC_DESC_W0_OPCODE", "OGC_D0_OPCODE")
    check.field("OGC_DESC_W0_LOG2L", "OGC_D0_LOG2L")
    check.run("OGC_DESC_W0_IBIL", lambda: (
        check.expect("OGC_DESC_W0_IBIL_SHIFT against `OGC_D0_IBIL", check.h("OGC_DESC_W0_IBIL_SHIFT"),
                     check.d("OGC_D0_IBIL")),
        check.expect("OGC_DESC_W0_IBIL_MASK against `OGC_D0_IBIL", check.h("OGC_DESC_W0_IBIL_MASK"),
                     1 << check.d("OGC_D0_IBIL"))))
    check.field("OGC_DESC_W0_SCALE", "OGC_D0_SCALE")
    check.bit("OGC_DESC_W0_LEAF", "OGC_D0_LEAF")
    check.bit("OGC_DESC_W0_ADAPT", "OGC_D0_ADAPT")
    check.field("OGC_DESC_W0_COMB_OP", "OGC_D0_COMB_OP")
    check.field("OGC_DESC_W0_COMB_CTX", "OGC_D0_COMB_CTX")
    check.field("OGC_DESC_W0_QM", "OGC_D0_QM")
    check.field_width("OGC_DESC_W0_QM_MASK", "OGC_QM_W")
    check.same("OGC_SHORT_A_MAX")
    check.field("OGC_DESC_W2_A", "OGC_D2_A")
    check.field("OGC_DESC_W2_E", "OGC_D2_E")
    check.field("OGC_DESC_W3_RNTI", "OGC_D3_RNTI")
    check.field_width("OGC_DESC_W0_OPCODE_MASK", "OGC_OP_W")
    check.field_width("OGC_DESC_W2_A_MASK", "OGC_A_W")
    check.field_width("OGC_DESC_W2_E_MASK", "OGC_E_W")
    check.field_width("OGC_DESC_W0_COMB_CTX_MASK", "OGC_COMB_CTX_W")

    # Search descriptor, entries and hit records
    check.bit("OGC_DESC_W0_FULL", "OGC_D0_FULL")
    check.field("OGC_DESC_W0_NENT", "OGC_D0_NENT")
    check.field("OGC_DESC_W0_NRNTI", "OGC_D0_NRNTI")
    check.field("OGC_DESC_W2_A1", "OGC_D2_A1")
    check.field("OGC_DESC_W3_RNTI1", "OGC_D3_RNTI1")
    check.field_width("OGC_DESC_W2_A1_MASK", "OGC_A_W")
    check.field("OGC_SRCH_ENTRY_CCE", "OGC_SE_CCE")
    check.field("OGC_SRCH_ENTRY_ALC", "OGC_SE_ALC")
    check.bit("OGC_SRCH_ENTRY_SEL", "OGC_SE_SEL")
    check.same("OGC_SRCH_ENTRIES_MAX", "OGC_SRCH_ENT_MAX")
    check.same("OGC_SRCH_RNTIS_MAX", "OGC_SRCH_RNTI_MAX")
    for name in ("OGC_SRCH_CCES", "OGC_SRCH_CCE_LLRS", "OGC_SRCH_ALC_MAX", "OGC_SRCH_REC_BYTES"):
        check.same(name)
    check.field("OGC_SRCH_REC_W0_ENTRY", "OGC_HR0_ENTRY")
    check.field("OGC_SRCH_REC_W0_RNTI", "OGC_HR0_RNTI")
    check.field("OGC_SRCH_REC_W0_A", "OGC_HR0_A")
    check.field("OGC_SRCH_REC_W1_METRIC", "OGC_HR1_METRIC")
    check.same("OGC_SRCH_REC_PAYLOAD_BYTE", "OGC_HR_PAYLOAD_BYTE")

    # Codes
    for name in ("OGC_OP_DECODE", "OGC_OP_ENC_DCI", "OGC_OP_ENC_BCH", "OGC_OP_SEARCH", "OGC_COMB_NONE", "OGC_COMB_FIRST",
                 "OGC_COMB_ACC", "OGC_ST_OK", "OGC_ST_CRC_FAIL", "OGC_ST_INVALID", "OGC_ST_FETCH_ERR",
                 "OGC_ST_READ_ERR", "OGC_ST_WRITE_ERR", "OGC_ST_ABORTED", "OGC_ST_COMB_ERR", "OGC_NUM_STATUS"):
        check.same(name)

    # Combining store and completion records
    check.same("OGC_COMB_CONTEXTS", "OGC_COMB_CTXS")
    check.same("OGC_COMB_CONTEXT_BYTES", "OGC_COMB_CTX_BYTES")
    check.same("OGC_COMB_SEGMENT_OFFSET", "OGC_COMB_CW_OFFSET")
    check.same("OGC_CPL_BYTES")
    check.field("OGC_CPL_W1_INDEX", "OGC_C1_INDEX")
    check.field("OGC_CPL_W1_RING", "OGC_C1_RING")
    check.field("OGC_CPL_W1_STATUS", "OGC_C1_STATUS")
    for name in ("CRC0", "CRC1", "SEG", "RETRY0", "RETRY1"):
        check.bit(f"OGC_CPL_W1_{name}", f"OGC_C1_{name}")
    check.field("OGC_CPL_W3_HITS", "OGC_C3_HITS")
    check.field("OGC_CPL_W3_EARLY", "OGC_C3_EARLY")
    check.field("OGC_CPL_W3_CORR", "OGC_C3_CORR")
    check.field("OGC_CPL_W3_MARGIN", "OGC_C3_MARGIN")
    check.field_width("OGC_CPL_W3_CORR_MASK", "OGC_SHORT_CORR_W")
    check.field_width("OGC_CPL_W3_MARGIN_MASK", "OGC_SHORT_CORR_W")

    # Header names with no define, against the specification
    for name, (_, value) in SPEC_ONLY.items():
        check.used_header.add(name)
        if value is not None:
            check.run(name, lambda name=name, value=value: check.expect(f"{name} against the specification",
                                                                        check.h(name), value))

    # Helpers with arguments
    def helper_body():
        for ring, index in MACRO_ARGS["OGC_ABORT_REQ"]:
            check.expect(f"OGC_ABORT_REQ({ring},{index})", check.h(f"OGC_ABORT_REQ({ring},{index})"),
                         ((ring & 3) << 8) | (index & 0xFF))
        check.expect("OGC_FIELD_GET(E of 0x12345678)", check.h("OGC_FIELD_GET(0x12345678u,OGC_DESC_W2_E)"),
                     (0x12345678 >> 16) & 0x3FFF)
        check.expect("OGC_FIELD_GET(SCALE of all ones)", check.h("OGC_FIELD_GET(0xFFFFFFFFu,OGC_DESC_W0_SCALE)"), 7)
        check.expect("OGC_FIELD_PUT(E = 0x2000)", check.h("OGC_FIELD_PUT(0x2000u,OGC_DESC_W2_E)"), 0x2000 << 16)
        check.expect("OGC_FIELD_PUT(SCALE = 9)", check.h("OGC_FIELD_PUT(9u,OGC_DESC_W0_SCALE)"), 1 << 8)
    check.run("helpers", helper_body)

    # Memory layouts
    def layout_body():
        check.expect("sizeof(struct ogc_desc)", check.h("sizeof(ogc_desc)"), check.d("OGC_DESC_BYTES"))
        check.expect("sizeof(struct ogc_cpl)", check.h("sizeof(ogc_cpl)"), check.d("OGC_CPL_BYTES"))
        for word, member in enumerate(STRUCTS["ogc_cpl"]):
            check.expect(f"offset of ogc_cpl.{member}", check.h(f"offsetof(ogc_cpl.{member})"), 4 * word)
        check.expect("sizeof(struct ogc_srch_rec)", check.h("sizeof(ogc_srch_rec)"), check.d("OGC_SRCH_REC_BYTES"))
        check.expect("offset of ogc_srch_rec.info", check.h("offsetof(ogc_srch_rec.info)"), 0)
        check.expect("offset of ogc_srch_rec.metric", check.h("offsetof(ogc_srch_rec.metric)"), 4)
        check.expect("offset of ogc_srch_rec.payload", check.h("offsetof(ogc_srch_rec.payload)"),
                     check.d("OGC_HR_PAYLOAD_BYTE"))
    check.run("layouts", layout_body)
    return check


def main():
    parser = argparse.ArgumentParser(description="Check sw/ogc_regs.h against rtl/ogc_defines.vh.")
    parser.add_argument("--out", default="build/regs_header", help="folder for the compiled program")
    parser.add_argument("--cc", default=os.environ.get("CC", "cc"))
    parser.add_argument("--header", default=HEADER)
    parser.add_argument("--defines", default=DEFINES)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    # Read both files
    objects, functions = parse_header(args.header)
    log(f"{len(objects)} values and {len(functions)} helpers in {args.header}")
    defines, bad = parse_defines(args.defines)
    log(f"{len(defines)} defines in {args.defines}")
    failures = list(bad)
    missing_args = [name for name in functions if name not in MACRO_ARGS]
    failures += [f"header helper {name} has no argument list in this check" for name in missing_args]
    functions = [name for name in functions if name in MACRO_ARGS]

    # Compile and run the printing program
    source = os.path.join(args.out, "print_regs.c")
    program = os.path.join(args.out, "print_regs")
    with open(source, "w") as handle:
        handle.write(c_program(objects, functions))
    command = [args.cc, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", "-I", os.path.dirname(args.header),
               "-o", program, source]
    log("compiling: " + " ".join(command))
    built = subprocess.run(command, capture_output=True, text=True)
    if built.returncode != 0:
        print(built.stdout + built.stderr)
        print("FAIL regs-header: the header does not compile")
        return 1
    ran = subprocess.run([program], capture_output=True, text=True)
    if ran.returncode != 0:
        print("FAIL regs-header: the printing program failed")
        return 1
    header = {}
    for line in ran.stdout.splitlines():
        name, value = line.rsplit(" ", 1)
        header[name.replace(" ", "")] = int(value)
    log(f"{len(header)} values printed by the compiled header")

    # Compare
    check = compare(header, defines)
    failures += check.failures
    for name in objects + functions:
        if name not in check.used_header:
            failures.append(f"header name {name} has no counterpart in rtl/ogc_defines.vh and no listed reason")
    for name in defines:
        if name not in check.used_defines and name not in RTL_ONLY:
            failures.append(f"define {name} has no counterpart in sw/ogc_regs.h and no listed reason")
    for name in RTL_ONLY:
        if name not in defines:
            failures.append(f"listed define {name} is gone from rtl/ogc_defines.vh")
        elif name in check.used_defines:
            failures.append(f"listed define {name} is compared after all, drop it from the list")
    for name in SPEC_ONLY:
        if name not in objects + functions:
            failures.append(f"listed header name {name} is gone from sw/ogc_regs.h")
    log(f"{check.count} comparisons, {len(SPEC_ONLY)} header names checked against the specification only, "
        f"{len(RTL_ONLY)} defines listed as internal")
    for failure in failures:
        print(f"ERROR {failure}")
    if failures:
        print(f"FAIL regs-header: {len(failures)} mismatches")
        return 1
    print(f"PASS regs-header: {check.count} comparisons")
    return 0


if __name__ == "__main__":
    sys.exit(main())
