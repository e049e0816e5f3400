#!/usr/bin/env python3
"""Layout table"""

import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
COLUMNS = [
    ("Unit", "unit"),
    ("Cells", "cells"),
    ("Area (um2)", "area"),
    ("Macros", "macros"),
    ("Setup WC (ps)", "setup"),
    ("Hold BC (ps)", "hold"),
    ("DRC", "drc"),
    ("Unrouted", "unrouted"),
    ("Equivalence", "equivalence"),
    ("Time (s)", "time"),
    ("Result", "result"),
]


class Missing(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Missing(f"no {path.name}")
    return path.read_text()


def read_metric(path, key):
    data = json.loads(read_text(path))
    if key not in data:
        raise Missing(f"no {key} in {path.name}")
    return data[key]


def worst_slack(path):
    """Return the worst slack of an endpoint report over all its path groups."""
    slacks = []
    for line in read_text(path).splitlines():
        match = re.search(r"(-?\d+\.\d+)\s+\((MET|VIOLATED)\)\s*$", line)
        if match:
            slacks.append(float(match.group(1)))
    if not slacks:
        raise Missing(f"no path in {path.name}")
    return min(slacks)


def failing_paths(path):
    """Return (start, end, slack) of the violated paths of a full report."""
    paths = []
    start = end = None
    for line in read_text(path).splitlines():
        if line.startswith("Startpoint:"):
            start = line.split()[1]
        elif line.startswith("Endpoint:"):
            end = line.split()[1]
        else:
            match = re.search(r"(-?\d+\.\d+)\s+slack \(VIOLATED\)", line)
            if match and start and end:
                paths.append((start, end, float(match.group(1))))
                start = end = None
    return paths


def field(row, key, reader):
    try:
        row[key] = reader()
    except (Missing, ValueError, json.JSONDecodeError) as error:
        row[key] = None
        row["faults"].append(f"{key}: {error}")


def read_unit(pnr_dir, unit):
    base = pnr_dir / unit
    nickname = f"samburu_{unit}"
    reports = base / "flow" / "reports" / PLATFORM / nickname / "base"
    logs = base / "flow" / "logs" / PLATFORM / nickname / "base"
    row = {"unit": unit, "faults": [], "paths": []}

    field(row, "cells", lambda: int(read_metric(logs / "6_report.json", "finish__design__instance__count__stdcell")))
    field(row, "area", lambda: float(read_metric(logs / "6_report.json", "finish__design__instance__area")))
    field(row, "macros", lambda: int(read_metric(logs / "6_report.json", "finish__design__instance__count__macros")))
    field(row, "setup", lambda: worst_slack(reports / "6_setup_WC.rpt"))
    field(row, "hold", lambda: worst_slack(reports / "6_hold_BC.rpt"))
    field(row, "drc", lambda: int(read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")))

    def unrouted():
        match = re.search(r"^unrouted_nets (\d+)$", read_text(reports / "6_unrouted.rpt"), re.M)
        if not match:
            raise Missing("no count in 6_unrouted.rpt")
        return int(match.group(1))

    field(row, "unrouted", unrouted)
    field(row, "equivalence", lambda: read_text(base / "equiv" / "result.txt").strip() or "no answer")

    def wall_time():
        steps = dict(line.split() for line in read_text(base / "times.txt").splitlines() if line.strip())
        return sum(int(value) for value in steps.values())

    field(row, "time", wall_time)

    # Collect the failing paths of each corner
    for corner, name in (("setup WC", "6_setup_WC_paths.rpt"), ("hold BC", "6_hold_BC_paths.rpt")):
        try:
            row["paths"] += [(corner,) + path for path in failing_paths(reports / name)]
        except Missing as error:
            row["faults"].append(f"paths: {error}")

    checks = [
        row["setup"] is not None and row["setup"] >= 0,
        row["hold"] is not None and row["hold"] >= 0,
        row["drc"] == 0,
        row["unrouted"] == 0,
        row["equivalence"] == "proved",
        row["cells"] is not None,
    ]
    row["result"] = "pass" if all(checks) and not row["faults"] else "FAIL"
    return row


def show(value):
    if value is None:
        return "missing"
    if isinstance(value, float):
        return f"{value:,.1f}"
    if isinstance(value, int):
        return f"{value:,}"
    return str(value)


def main():
    if len(sys.argv) < 3:
        print("usage: syn/pnr_table.py PNR_DIR UNIT...", file=sys.stderr)
        return 2
    pnr_dir = Path(sys.argv[1])
    rows = []
    for unit in sys.argv[2:]:
        print(f"pnr_table: reading {unit}", file=sys.stderr)
        rows.append(read_unit(pnr_dir, unit))

    # Print the table in Markdown
    lines = ["| " + " | ".join(title for title, _ in COLUMNS) + " |"]
    lines.append("|" + "---|" * len(COLUMNS))
    for row in rows:
        cells = [f"`{row['unit']}`"] + [show(row[key]) for _, key in COLUMNS[1:]]
        lines.append("| " + " | ".join(cells) + " |")
    lines.append("")
    for row in rows:
        for fault in row["faults"]:
            lines.append(f"{row['unit']}: {fault}")
        for corner, start, end, slack in row["paths"]:
            lines.append(f"{row['unit']}: {corner} {slack:.1f} ps from {start} to {end}")
    text = "\n".join(lines) + "\n"
    print(text, end="")
    (pnr_dir / "table.md").write_text(text)

    failed = [row["unit"] for row in rows if row["result"] != "pass"]
    print(f"{len(rows) - len(failed)} passed, {len(failed)} failed" + (f": {' '.join(failed)}" if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
