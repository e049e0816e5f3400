#!/usr/bin/env python3
"""Draw RTL lines for mutation and append their rows to the mutant table.

Lines are drawn with shuf until the table holds the given number of rows (30 by
default), so that half of the table is control logic and half datapath logic, spread
over the units. Each line gets the first operator of the fixed list that
applies to it. Existing rows are kept; a new draw only adds rows.

  draw.py [SIZE]               fill the table up to SIZE rows
  draw.py --since REV COUNT    add COUNT rows drawn from the RTL lines changed since REV,
                               half of them control logic
"""
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

UNITS = ["regs", "qctx", "arb", "fetch", "ctag", "dptr", "h2d", "d2h", "pi", "cq", "be", "err", "hif", "copy"]

# Test that should catch a fault in each unit
TESTS = {
    "regs": "top_admin_bringup_s1",
    "qctx": "top_many_queues_s1",
    "arb": "top_wrr_urgent_s1",
    "fetch": "top_prp1_rw_s1",
    "ctag": "ctag_unit",
    "dptr": "dptr_unit",
    "h2d": "h2d_unit",
    "d2h": "top_prp_lists_s1",
    "pi": "pi_unit",
    "cq": "top_cc_en_toggle_s1",
    "be": "top_credit_tight_s1",
    "err": "top_shutdown_s1",
    "hif": "hif_dram_unit",
    "copy": "top_copy_basic_s1",
}

# Control logic: lines that steer state, handshakes, pointers and counters
CONTROL = re.compile(r"(state|valid|ready|_en\b|enable|count|ptr|head|tail|busy|pend|full|empty|stop|grant|last|done|credit|rsv|drop)")

# Fixed operator list, tried in this order
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + 1'b1", " - 1'b1"),
    (" - 1'b1", " + 1'b1"),
    (">=", ">"),
    ("<=", "<"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
]

# Assignments inside always blocks use <= as an operator; never mutate that one
NONBLOCKING = re.compile(r"^\s*[\w\[\]\.:+\-` ]+<=")


def changed_lines(since):
    """Lines of rtl/ added or changed since a commit, as (path, number) pairs."""
    out = subprocess.run(["git", "diff", "-U0", since, "--", "rtl"], cwd=ROOT, capture_output=True, text=True,
                         check=True).stdout
    lines, path = set(), None
    for text in out.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if match and path:
            first, count = int(match.group(1)), int(match.group(2) or 1)
            lines.update((path, number) for number in range(first, first + count))
    return lines


def candidates(unit, only=None):
    files = sorted((ROOT / "rtl").glob(f"smb_{unit}.v")) + sorted((ROOT / "rtl").glob(f"smb_{unit}_*.v"))
    rows = []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if only is not None and (path.relative_to(ROOT).as_posix(), number) not in only:
                continue
            code = text.split("//")[0]
            if not code.strip() or re.match(r"\s*(input|output|wire|reg|localparam|parameter|`|module|end|begin|\)|\(|case|default)", code):
                continue
            if mutate(code) is None:
                continue
            rows.append((path.relative_to(ROOT).as_posix(), number, text))
    return rows


def mutate(code):
    """Return the mutated line, or None when no operator applies."""
    for old, new in OPERATORS:
        start = 0
        if NONBLOCKING.match(code):
            start = code.index("<=") + 2
        position = code.find(old, start)
        if position >= 0:
            return code[:position] + new + code[position + len(old):]
    return None


def shuf(items, count):
    if not items or count <= 0:
        return []
    text = "\n".join(str(i) for i in range(len(items)))
    out = subprocess.run(["shuf", "-n", str(count)], input=text, capture_output=True, text=True, check=True)
    return [items[int(i)] for i in out.stdout.split()]


def main():
    only = None
    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    rows = [line for line in existing if line.startswith("M")]
    if len(sys.argv) > 1 and sys.argv[1] == "--since":
        only = changed_lines(sys.argv[2])
        total = int(sys.argv[3])
        want_control = (total + 1) // 2
    else:
        size = int(sys.argv[1]) if len(sys.argv) > 1 else 30
        total = max(size - len(rows), 0)
        have_control = sum(1 for line in rows if line.split("\t")[3] == "control")
        want_control = min(max(size // 2 - have_control, 0), total)
    seen = {tuple(line.split("\t")[1:3]) for line in rows}
    control, data = [], []
    for unit in UNITS:
        for row in candidates(unit, only):
            if (row[0], str(row[1])) in seen:
                continue
            target = control if CONTROL.search(row[2]) else data
            target.append((unit,) + row)
    picked = shuf(control, want_control) + shuf(data, total - want_control)
    lines = existing or [
        "# Deliberate test bugs. Each row is one fault that the mutant runner applies to a copy of the design; none of them is in the product.",
        "id\tfile\tline\tkind\told\tnew\ttest",
    ]
    next_id = max((int(line.split("\t")[0][1:]) for line in rows), default=0) + 1
    for unit, path, number, text in picked:
        kind = "control" if CONTROL.search(text) else "data"
        old_text = text.strip()
        new_text = mutate(old_text)
        test = TESTS[unit]
        lines.append(f"M{next_id:02d}\t{path}\t{number}\t{kind}\t{old_text}\t{new_text}\t{test}")
        next_id += 1
    TABLE.write_text("\n".join(lines) + "\n")
    print(f"drew {len(picked)} lines into {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
