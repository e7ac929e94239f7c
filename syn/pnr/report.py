#!/usr/bin/env python3
"""Prints cells, area, slack per corner, DRC count, unrouted nets and equivalence per unit."""
import json
import re
import sys
from pathlib import Path

CORNER_CHECKS = [(corner, check) for corner in ("WC", "BC") for check in ("setup", "hold")]

# a slack this large means the check found no path
NO_PATH = 1.0e20


class ReportError(Exception):
    pass


def metrics(path, keys):
    if not path.is_file():
        raise ReportError(f"missing report {path.name}")
    try:
        data = json.loads(path.read_text())
    except json.JSONDecodeError as err:
        raise ReportError(f"{path.name} is not JSON: {err}") from err
    for key in keys:
        if key not in data:
            raise ReportError(f"{path.name} has no {key}")
    return [data[key] for key in keys]


def corners(path):
    if not path.is_file():
        raise ReportError(f"missing report {path.name}")
    slack, unrouted, ports = {}, None, None
    for line in path.read_text().splitlines():
        if m := re.fullmatch(r"slack (WC|BC) (setup|hold) (-?[0-9]+\.[0-9]|-?[Ii]nf)", line):
            value = float(m.group(3))
            if abs(value) >= NO_PATH:
                raise ReportError(f"{path.name}: no {m.group(2)} path at {m.group(1)}")
            slack[m.group(1, 2)] = value
        elif m := re.fullmatch(r"unrouted nets ([0-9]+)", line):
            unrouted = int(m.group(1))
        elif m := re.fullmatch(r"port delays (complete|incomplete)", line):
            ports = m.group(1)
        else:
            raise ReportError(f"unparsed line in {path.name}: {line!r}")
    if any(key not in slack for key in CORNER_CHECKS) or unrouted is None or ports is None:
        raise ReportError(f"{path.name} lacks a corner, the port check or the unrouted count")
    return [slack[key] for key in CORNER_CHECKS], unrouted, ports


def exit_code(path):
    exits = re.findall(r"^equivalence exit ([0-9]+)$", path.read_text(), re.MULTILINE)
    if len(exits) != 1:
        raise ReportError(f"{path.name} has no single exit line")
    return exits[0]


def equivalence(folder):
    """The routed netlist against the RTL in one search, or in the steps that eq-steps lists:
    each kept module against its RTL, then the routed netlist against the synthesized one."""
    listed = folder / "eq-steps"
    if listed.is_file():
        steps = listed.read_text().split()
    elif (folder / "eq-rtl.log").is_file():
        steps = ["rtl"]
    else:
        raise ReportError("no equivalence log")
    if steps == ["rtl"]:
        code = exit_code(folder / "eq-rtl.log") if (folder / "eq-rtl.log").is_file() else "missing"
        return "proved" if code == "0" else f"not proved (exit {code})"
    codes = {step: exit_code(folder / f"eq-{step}.log") if (folder / f"eq-{step}.log").is_file()
             else "missing" for step in steps}
    if all(code == "0" for code in codes.values()):
        return f"proved in {len(steps)} steps"
    failed = ", ".join(f"{step} {code}" for step, code in codes.items() if code != "0")
    return f"not proved ({failed})"


def unit_row(root, unit):
    logs = root / unit / "flow" / "logs" / "asap7" / unit / "base"
    reports = root / unit / "flow" / "reports" / "asap7" / unit / "base"
    cells, area = metrics(logs / "6_report.json",
                          ["finish__design__instance__count__stdcell",
                           "finish__design__instance__area"])
    (drc,) = metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    slack, unrouted, ports = corners(reports / "corners.rpt")
    proof = equivalence(root / unit)
    clean = (min(slack) >= 0 and drc == 0 and unrouted == 0 and ports == "complete"
             and proof.startswith("proved"))
    row = (f"{unit:16} {cells:8d} {area:9.0f} " + " ".join(f"{s:8.1f}" for s in slack)
           + f" {drc:4d} {unrouted:5d} {ports:10}  {proof}")
    return row, clean


def main():
    root, units = Path(sys.argv[1]), sys.argv[2:]
    if not units:
        raise SystemExit("pnr-report: no units given")
    print(f"{'unit':16} {'cells':>8} {'area um2':>9} {'WC setup':>8} {'WC hold':>8} "
          f"{'BC setup':>8} {'BC hold':>8} {'DRC':>4} {'open':>5} {'ports':10}  equivalence")
    clean = True
    for unit in units:
        try:
            row, unit_clean = unit_row(root, unit)
        except ReportError as err:
            row, unit_clean = f"{unit:16} no result: {err}", False
        print(row)
        clean &= unit_clean
    print("all units clean" if clean else "units above miss their layout targets")
    sys.exit(0 if clean else 1)


if __name__ == "__main__":
    main()
