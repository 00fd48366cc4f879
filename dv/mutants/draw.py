#!/usr/bin/env python3
# Mutant draw
import argparse
import csv
import hashlib
import os
import re
import subprocess
import sys

SEED = "mutant_draw_2026"
PER_CLASS = 15
TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "before", "after", "operator", "class", "test", "status", "note"]

# Map files to units and their tests
UNITS = [
    ("prune", r"rtl/dec/ogc_prune\w*\.v", "test-prune-l8 test-prune-l4"),
    ("dec", r"rtl/dec/ogc_(dec|llr|psum|dl)\w*\.v",
     "test-dec-l8 test-dec-l4 test-dec-nodes-l8 test-dec-nodes-l4 test-dec-split-l8 test-dec-split-l4 "
     "test-dec-dl-l8 test-dec-dl-l4"),
    ("froz", r"rtl/froz/ogc_froz_rel_rom\.v", "test-froz-tables test-froz"),
    ("froz", r"rtl/froz/\w+\.v", "test-froz test-froz-uplink"),
    ("enc", r"rtl/enc/\w+\.v", "test-enc"),
    ("dma", r"rtl/dma/\w+\.v",
     "test-dma-random test-dma-errors test-dma-rd-stalled-client "
     "test-dma-outstanding test-dma-throughput test-dma-reset"),
    ("jobq", r"rtl/jobq/\w+\.v", "test-jobq test-jobq-small"),
    ("jobq", r"rtl/top/ogc_regs\.v", "test-jobq test-jobq-small"),
    ("rrec", r"rtl/rrec/\w+\.v", "test-rrec"),
    ("comb", r"rtl/comb/\w+\.v", "test-comb test-comb-rand"),
    ("seq", r"rtl/seq/\w+\.v", "test-top-dec-mix test-top-enc-mix test-top-errors-small test-top-comb-faults "
                                  "test-top-adapt test-top-adapt-seg test-top-search test-top-search-errors "
                                  "test-top-search-abort test-top-search-errmix test-top-search-abortmix "
                                  "test-top-short-codes test-top-short-order test-top-errors-short"),
    ("rmd", r"rtl/rmd/\w+\.v", "test-rmd test-rmd-random-state"),
]

CONTROL_WORDS = re.compile(
    r"state|valid|ready|_en\b|enable|cnt|count|busy|done|last|start|fire|req|ack|grant|"
    r"stall|full|empty|ptr|idle|first|flush|abort|credit|issue|accept|pop|push|room|active|"
    r"halt|eligible",
    re.IGNORECASE)
ASSIGN = re.compile(
    r"^(?P<head>(assign\s+)?((wire|reg)\s+(signed\s+)?(\[[^\]]*\]\s*)?)?(?P<lhs>[\w.]+(\[[^\]]*\])*)\s*"
    r"(?P<op><=|=)\s*)(?P<rhs>.+);$")
SKIP = re.compile(
    r"^(module|endmodule|input|output|inout|parameter|localparam|genvar|integer|function|"
    r"endfunction|task|endtask|generate|endgenerate|initial|`|\.|\)|end\b|begin\b|case|endcase|default)")


def is_constant(text):
    # Drop literals, parameters and macros
    text = re.sub(r"\d*'[bdh][0-9a-fA-FxXzZ_]+|`?\b[A-Z][A-Z0-9_]*\b|\b\d+\b", "", text)
    return not re.search(r"[a-z_]", text)


def unit_of(path):
    for name, pattern, tests in UNITS:
        if re.fullmatch(pattern, path):
            return name, tests
    return None, None


def strip_comment(line):
    return line.split("//", 1)[0].strip()


# Apply one fault, or return None where it does not fit
def op_invert_condition(text):
    match = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?$", text)
    if not match or "rst" in match.group(2):
        return None
    return f"{match.group(1)}(!({match.group(2)})){match.group(3) or ''}"


def op_eq_ne(text):
    for old, new in (("==", "!="), ("!=", "==")):
        index = text.find(old)
        if index >= 0 and text[index - 1:index] not in "=!<>" and text[index + 2:index + 3] != "=":
            return text[:index] + new + text[index + 2:]
    return None


def condition_span(text):
    # Return the inside of the parentheses of a leading if, or None
    if not re.match(r"^(end\s+)?(else\s+)?if\s*\(", text):
        return None
    opened = text.index("(")
    depth = 0
    for index in range(opened, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return opened + 1, index
    return None


def op_lt_le(text):
    body, start, stop = text, 0, len(text) - 1
    match = ASSIGN.match(text)
    span = condition_span(text)
    if match:
        start = len(match.group("head"))
    elif span:
        # Keep a nonblocking assignment behind the condition as it is
        start, stop = span
    for index in range(start, stop):
        pair = body[index:index + 2]
        before = body[index - 1:index]
        if pair in ("<=", ">=") and before not in "<>=!":
            return body[:index] + pair[0] + body[index + 2:]
        if body[index] in "<>" and pair[1] not in "<>=" and before not in "<>-=":
            return body[:index + 1] + "=" + body[index + 1:]
    return None


def op_and_or(text):
    for old, new in (("&&", "||"), ("||", "&&")):
        if old in text:
            return text.replace(old, new, 1)
    return None


def op_plus_minus(text):
    match = ASSIGN.match(text)
    start = len(match.group("head")) if match else 0
    # Skip a part-select width, change arithmetic only
    for found in re.finditer(r"([+-])\s*(1|\d+'[dbh]1)\b", text[start:]):
        at = start + found.start(1)
        if text[:at].count("[") > text[:at].count("]"):
            continue
        sign = "-" if found.group(1) == "+" else "+"
        return text[:at] + sign + text[at + 1:]
    return None


def op_constant(text):
    match = ASSIGN.match(text)
    start = len(match.group("head")) if match else 0
    for found in re.finditer(r"\b(\d+)'d(\d+)\b", text[start:]):
        width, value = int(found.group(1)), int(found.group(2))
        new = value + 1 if value + 1 < (1 << width) else value - 1
        begin, end = start + found.start(2), start + found.end(2)
        return text[:begin] + str(new) + text[end:]
    return None


def op_bit_index(text):
    match = ASSIGN.match(text)
    start = len(match.group("head")) if match else 0
    found = re.search(r"\[(\d+)(?::(\d+))?\]", text[start:])
    if not found:
        return None
    high, low = int(found.group(1)), found.group(2)
    if low is None:
        index = high - 1 if high > 0 else high + 1
        new = f"[{index}]"
    elif int(low) > 0:
        new = f"[{high - 1}:{int(low) - 1}]"
    else:
        new = f"[{high + 1}:1]" if high > 0 else None
    if new is None:
        return None
    return text[:start + found.start()] + new + text[start + found.end():]


def op_swap_operands(text):
    match = re.search(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*(;|\)|$)", text)
    if match and match.group(1) != match.group(2):
        return (text[:match.start()] + f"? {match.group(2)} : {match.group(1)}"
                + text[match.end(2):])
    # Leave a replication count alone, because a negative count does not build
    match = re.search(r"\b(\w+)\s*-\s*(\w+)\b(?!\)\s*\{)", text)
    if match and not match.group(2).isdigit() and not match.group(1).isdigit():
        return text[:match.start()] + f"{match.group(2)} - {match.group(1)}" + text[match.end():]
    return None


def op_stuck(value):
    def apply(text):
        match = ASSIGN.match(text)
        if not match or is_constant(match.group("rhs")):
            return None
        return f"{match.group('head')}{value};"
    return apply


OPERATORS = [
    ("invert_condition", op_invert_condition),
    ("eq_to_ne", op_eq_ne),
    ("lt_to_le", op_lt_le),
    ("and_to_or", op_and_or),
    ("plus_to_minus", op_plus_minus),
    ("constant_off_by_one", op_constant),
    ("bit_index_off_by_one", op_bit_index),
    ("swap_operands", op_swap_operands),
    ("stuck_at_0", op_stuck("1'b0")),
    ("stuck_at_1", op_stuck("1'b1")),
]


def is_candidate(text):
    if not text or SKIP.match(text) or "$" in text or "for (" in text:
        return False
    if text.startswith(("if", "else if", "end else if")):
        return "rst" not in text
    match = ASSIGN.match(text)
    if not match:
        return False
    return not is_constant(match.group("rhs"))


def classify(text):
    if text.startswith(("if", "else if", "end else if")):
        return "control"
    match = ASSIGN.match(text)
    if match and CONTROL_WORDS.search(match.group("lhs")):
        return "control"

    # Count boolean terms of control signals as control
    if match and re.search(r"&&|\|\||==|!=|<|>", match.group("rhs")) and \
            CONTROL_WORDS.search(match.group("rhs")):
        return "control"
    return "data"


def pick_operator(path, text):
    faults = [(name, fn(text)) for name, fn in OPERATORS]
    faults = [(name, new) for name, new in faults if new and new != text]
    if not faults:
        return None, None

    # Use stuck-at only where no finer fault fits the line
    finer = [fault for fault in faults if not fault[0].startswith("stuck_at")]
    faults = finer or faults
    digest = hashlib.sha256(f"{SEED}:{path}:{text}".encode()).hexdigest()
    return faults[int(digest, 16) % len(faults)]


def changed_lines(root, since):
    # Take the added lines of the RTL since a revision, comments stripped
    result = subprocess.run(["git", "-C", root, "diff", "-U0", since, "--", "rtl"],
                            capture_output=True, text=True, check=True)
    changed = set()
    path = None
    for line in result.stdout.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("+") and path:
            changed.add((path, strip_comment(line[1:])))
    return changed


def candidates(root, since=None):
    rows = []
    changed = changed_lines(root, since) if since else None
    for folder, _, names in sorted(os.walk(os.path.join(root, "rtl"))):
        for name in sorted(names):
            path = os.path.relpath(os.path.join(folder, name), root)
            unit, _ = unit_of(path)
            if unit is None:
                continue
            with open(os.path.join(root, path)) as handle:
                lines = [strip_comment(line) for line in handle]
            for text in lines:
                if changed is not None and (path, text) not in changed:
                    continue
                if lines.count(text) == 1 and is_candidate(text):
                    rows.append(f"{path}\t{text}")
    return rows


def shuffled(rows):
    # Use a fixed random source, so the draw repeats
    command = f"shuf --random-source=<(yes {SEED})"
    result = subprocess.run(["bash", "-c", command], input="\n".join(rows) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(path, rows):
    with open(path, "w") as handle:
        handle.write("# Deliberate test bugs. Each row is a one-line fault planted in a copy of the\n")
        handle.write("# RTL by dv/mutants/run.py, never in rtl/ itself. Drawn by dv/mutants/draw.py.\n")
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--drop", nargs="*", default=[],
                        help="ids to take out because they do not build or their line is gone")
    parser.add_argument("--add", type=int, default=0,
                        help="rows to add beyond the table's size, half of them control")
    parser.add_argument("--units", nargs="*", default=[],
                        help="units that the added rows come from")
    parser.add_argument("--since", default=None,
                        help="draw only lines of the RTL added or changed since this revision")
    args = parser.parse_args()

    # Keep earlier rows, so a new draw only adds
    table = read_table(args.table)
    dropped = set(args.drop)
    table = [row for row in table if row["id"] not in dropped]
    taken = {(row["file"], row["before"]) for row in table}
    need = {"control": PER_CLASS, "data": PER_CLASS}
    for row in table:
        need[row["class"]] -= 1
    need = {kind: max(count, 0) for kind, count in need.items()}
    next_id = 1 + max([int(row["id"][1:]) for row in read_table(args.table)] + [0])

    # Walk the shuffled lines and fill each class, then the added rows
    pool = candidates(args.root, args.since)
    scope = f", changed since {args.since}" if args.since else ""
    print(f"[draw] {len(pool)} candidate lines{scope}, seed {SEED}")
    need["control"] += args.add // 2
    need["data"] += args.add - args.add // 2
    for entry in shuffled(pool):
        if need["control"] <= 0 and need["data"] <= 0:
            break
        path, text = entry.split("\t", 1)
        kind = classify(text)
        if need[kind] <= 0 or (path, text) in taken:
            continue
        if args.units and unit_of(path)[0] not in args.units:
            continue
        operator, new = pick_operator(path, text)
        if operator is None:
            continue
        unit, tests = unit_of(path)
        table.append({"id": f"m{next_id:02d}", "unit": unit, "file": path, "before": text,
                      "after": new, "operator": operator, "class": kind, "test": tests,
                      "status": "drawn", "note": ""})
        print(f"[draw] m{next_id:02d} {kind} {path}: {operator}")
        taken.add((path, text))
        need[kind] -= 1
        next_id += 1

    if need["control"] > 0 or need["data"] > 0:
        print(f"[draw] not enough candidate lines: {need}", file=sys.stderr)
        return 1
    write_table(args.table, table)
    print(f"[draw] {len(table)} rows in {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
