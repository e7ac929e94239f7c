#!/usr/bin/env python3
"""Prints cells, area, slack per corner, DRC count, unrouted nets and equivalence per unit."""
import json
import re
import sys
from pathlib import Path


def fail(unit, what):
    raise SystemExit(f"pnr-report: {unit}: {what}")


def metrics(unit, path, keys):
    if not path.is_file():
        fail(unit, f"missing report {path.name}")
    data = json.loads(path.read_text())
    for key in keys:
        if key not in data:
            fail(unit, f"{path.name} has no {key}")
    return [data[key] for key in keys]


def corners(unit, path):
    if not path.is_file():
        fail(unit, f"missing report {path.name}")
    slack, current, unrouted = {}, None, None
    for line in path.read_text().splitlines():
        if m := re.fullmatch(r"corner (WC|BC) (setup|hold)", line.strip()):
            current = m.groups()
        elif m := re.fullmatch(r"clk\s+(-?[0-9.]+)", line.strip()):
            if current is None:
                fail(unit, f"unparsed line in {path.name}: {line}")
            slack[current] = float(m.group(1))
            current = None
        elif m := re.fullmatch(r"unrouted nets (\d+)", line.strip()):
            unrouted = int(m.group(1))
    want = [(c, k) for c in ("WC", "BC") for k in ("setup", "hold")]
    if any(w not in slack for w in want) or unrouted is None:
        fail(unit, f"{path.name} lacks a corner or the unrouted count")
    return [slack[w] for w in want], unrouted


def equivalence(unit, path):
    if not path.is_file():
        fail(unit, "missing eq.log")
    text = path.read_text()
    m = re.search(r"equivalence exit (\d+)", text)
    if not m:
        fail(unit, "eq.log has no exit line")
    return "equal" if m.group(1) == "0" else f"not proved (exit {m.group(1)})"


def main():
    root, units = Path(sys.argv[1]), sys.argv[2:]
    head = f"{'unit':14} {'cells':>8} {'area um2':>9} {'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8} {'DRC':>4} {'open':>5}  equivalence"
    print(head)
    clean = True
    for unit in units:
        logs = root / unit / "flow" / "logs" / "asap7" / unit / "base"
        cells, area = metrics(unit, logs / "6_report.json",
                              ["finish__design__instance__count__stdcell", "finish__design__instance__area"])
        (drc,) = metrics(unit, logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
        slack, unrouted = corners(unit, logs / "corners.log")
        eq = equivalence(unit, root / unit / "eq.log")
        print(f"{unit:14} {cells:8d} {area:9.0f} " + " ".join(f"{s:8.1f}" for s in slack)
              + f" {drc:4d} {unrouted:5d}  {eq}")
        clean &= min(slack) >= 0 and drc == 0 and unrouted == 0 and eq == "equal"
    print("all units clean" if clean else "units above miss their layout targets")
    sys.exit(0 if clean else 1)


if __name__ == "__main__":
    main()
