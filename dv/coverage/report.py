#!/usr/bin/env python3
"""Line and branch coverage of the RTL per unit from merged Verilator coverage data, and the test plan's cover points."""

import argparse
import fnmatch
import glob
import math
import os
import re
import sys

TARGET = 90.0
BRANCH_ARMS = {"if", "else", "elsif", "case"}


class Failure(Exception):
    pass


def read_list(path):
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip() if not text.lstrip().startswith("#") else ""
            if text:
                yield number, text


def rtl_files(list_file):
    files = []
    for _, text in read_list(list_file):
        if not text.startswith("-"):
            files.append(os.path.normpath(text))
    return files


def read_points(path, repo):
    """Coverage points keyed by source location; instances and parameter sets of one line are summed."""
    points = {}
    with open(path) as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise Failure(f"{path}: not a Verilator coverage file")
        for number, text in enumerate(handle, 2):
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", text)
            if not match:
                raise Failure(f"{path}:{number}: unparsed line: {text.strip()[:80]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            if not {"f", "l", "t"} <= fields.keys():
                raise Failure(f"{path}:{number}: point without file, line or type")
            source = os.path.normpath(os.path.relpath(os.path.join(repo, fields["f"]), repo))
            key = (source, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
            entry = points.setdefault(key, [0, fields.get("S", fields["l"])])
            entry[0] += int(match.group(2))
    return points


def span(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    rules = []
    for number, text in read_list(path):
        words = text.split(None, 2)
        if len(words) < 3:
            raise Failure(f"{path}:{number}: an exclusion needs a file, a line range or /pattern/, and a reason")
        where = words[1]
        if where.startswith("/") and where.endswith("/") and len(where) > 2:
            rule = ("pattern", re.compile(where[1:-1]))
        elif re.fullmatch(r"\d+(-\d+)?", where):
            rule = ("lines", span(where))
        elif where == "none":
            rule = ("none", None)
        else:
            raise Failure(f"{path}:{number}: unparsed range {where}")
        rules.append({"file": words[0], "rule": rule, "reason": words[2], "where": f"{path}:{number}", "used": 0})
    return rules


def excluded(rules, source, line, text_of):
    for rule in rules:
        if not fnmatch.fnmatch(source, rule["file"]):
            continue
        kind, value = rule["rule"]
        if (kind == "lines" and line in value) or (kind == "pattern" and value.search(text_of(source, line))):
            rule["used"] += 1
            return True
    return False


def measure(points, files, rules, repo):
    sources = {}

    def text_of(source, line):
        if source not in sources:
            with open(os.path.join(repo, source)) as handle:
                sources[source] = handle.read().split("\n")
        lines = sources[source]
        return lines[line - 1] if 0 < line <= len(lines) else ""

    lines, branches, user = {}, {}, {}
    for (source, line, column, kind, comment), (count, lines_spanned) in points.items():
        if kind == "user":
            user[comment] = user.get(comment, 0) + count
            continue
        if source not in files:
            continue
        if kind == "line":
            # a point whose first line is excluded leaves with every line it spans
            if excluded(rules, source, line, text_of):
                continue
            for number in span(lines_spanned):
                if not excluded(rules, source, number, text_of):
                    lines[(source, number)] = lines.get((source, number), 0) + count
        if kind == "branch" or (kind == "line" and comment in BRANCH_ARMS):
            if not excluded(rules, source, line, text_of):
                branches[(source, line, column, comment)] = count
    return lines, branches, user


def read_units(path):
    units = []
    for number, text in read_list(path):
        words = text.split()
        if len(words) < 2:
            raise Failure(f"{path}:{number}: a unit needs a name and file patterns")
        units.append((words[0], words[1:]))
    return units


def unit_of(units, source):
    for name, patterns in units:
        if any(fnmatch.fnmatch(source, pattern) for pattern in patterns):
            return name
    raise Failure(f"{source}: in no unit of the unit list")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_known(path):
    known = {}
    if os.path.exists(path):
        for number, text in read_list(path):
            words = text.split()
            if len(words) != 3:
                raise Failure(f"{path}:{number}: expected unit, line percent and branch percent")
            known[words[0]] = (float(words[1]), float(words[2]))
    return known


def read_results(paths):
    passed, ran = set(), set()
    for path in paths:
        if not os.path.exists(path):
            raise Failure(f"{path}: result list missing")
        with open(path) as handle:
            for text in handle:
                words = text.split()
                if len(words) >= 2:
                    ran.add(words[1].rstrip(":"))
                    if words[0] == "PASS":
                        passed.add(words[1].rstrip(":"))
    return passed, ran


def memory_form(insn):
    """Name of a vector load or store form, or None for other instructions."""
    opcode, width = insn & 0x7F, (insn >> 12) & 7
    if opcode not in (0x07, 0x27) or width not in (0, 5, 6, 7):
        return None
    side = "load" if opcode == 0x07 else "store"
    nf, mop, lumop = insn >> 29, (insn >> 26) & 3, (insn >> 20) & 0x1F
    segment = "seg_" if nf else ""
    if mop == 0:
        form = {0: segment + "unit", 8: "whole", 0xB: "mask", 0x10: segment + "fof"}.get(lumop, "reserved")
    elif mop == 2:
        form = segment + "strided"
    else:
        form = "seg_indexed" if nf else ("indexed_unordered" if mop == 1 else "indexed_ordered")
    return f"{side}.{form}"


def read_forms(folder):
    forms = {}
    traces = glob.glob(os.path.join(folder, "*.trace"))
    if not traces:
        raise Failure(f"{folder}: no harness trace")
    for path in traces:
        with open(path) as handle:
            for text in handle:
                words = text.split()
                if len(words) >= 3 and words[0] == "C" and (len(words) < 4 or words[3] != "T"):
                    form = memory_form(int(words[2], 16))
                    if form:
                        forms[form] = forms.get(form, 0) + 1
    return forms


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--files", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--cover-misses", required=True, help="cover points never hit yet, each with its reason")
    parser.add_argument("--results", action="append", default=[])
    parser.add_argument("--traces", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--record", action="store_true", help="write the measured figures to the known-figures file")
    args = parser.parse_args()
    repo = os.getcwd()

    files = set(rtl_files(args.files))
    points = read_points(args.data, repo)
    rules = read_exclusions(args.exclusions)
    lines, branches, user = measure(points, files, rules, repo)
    units = read_units(args.units)
    errors, notes = [], []

    # every module file must have been measured
    measured = {source for source, _ in lines}
    countless = {}
    for rule in rules:
        if rule["rule"][0] == "none":
            countless[rule["file"]] = rule
    for source in sorted(files):
        with open(os.path.join(repo, source)) as handle:
            has_module = re.search(r"^\s*module\s", handle.read(), re.M)
        if source in countless:
            # a file listed as holding nothing to count must really give no coverage point
            countless[source]["used"] += 1
            if source in measured:
                errors.append(f"{countless[source]['where']}: {source} is listed as holding nothing to count, "
                              f"but has coverage points")
        elif has_module and source not in measured:
            errors.append(f"{source}: no coverage data")
    for rule in rules:
        if not rule["used"]:
            errors.append(f"{rule['where']}: exclusion matches nothing")

    figures = {}
    for (source, _), count in lines.items():
        entry = figures.setdefault(unit_of(units, source), [0, 0, 0, 0])
        entry[0] += count > 0
        entry[1] += 1
    for (source, *_), count in branches.items():
        entry = figures.setdefault(unit_of(units, source), [0, 0, 0, 0])
        entry[2] += count > 0
        entry[3] += 1

    known = read_known(args.known)
    report = open(args.report, "w")
    print(f"{'unit':<10} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}  against {TARGET:.0f}%")
    measured_figures = {}
    total = [0, 0, 0, 0]
    for unit in sorted(figures):
        line_hit, line_total, branch_hit, branch_total = figures[unit]
        total = [a + b for a, b in zip(total, figures[unit])]
        line_pct, branch_pct = percent(line_hit, line_total), percent(branch_hit, branch_total)
        measured_figures[unit] = (line_pct, branch_pct)
        short = []
        if line_pct < TARGET:
            short.append(f"{math.ceil(line_total * TARGET / 100) - line_hit} lines short")
        if branch_pct < TARGET:
            short.append(f"{math.ceil(branch_total * TARGET / 100) - branch_hit} branches short")
        print(f"{unit:<10} {line_hit:>6}/{line_total:<6} {line_pct:>6.1f} {branch_hit:>6}/{branch_total:<6} {branch_pct:>6.1f}"
              f"  {', '.join(short) if short else 'met'}")
        if unit not in known:
            notes.append(f"{unit}: no recorded figure yet (make coverage-record writes the measured ones)")
        elif line_pct < known[unit][0] - 0.05 or branch_pct < known[unit][1] - 0.05:
            errors.append(f"{unit}: {line_pct:.1f}% lines and {branch_pct:.1f}% branches, below the recorded "
                          f"{known[unit][0]:.1f}% and {known[unit][1]:.1f}%")
    print(f"{'all':<10} {total[0]:>6}/{total[1]:<6} {percent(total[0], total[1]):>6.1f} "
          f"{total[2]:>6}/{total[3]:<6} {percent(total[2], total[3]):>6.1f}")

    # uncovered lines and branches, for the designers
    for (source, number), count in sorted(lines.items()):
        if not count:
            report.write(f"line {source}:{number}\n")
    for (source, number, column, comment), count in sorted(branches.items()):
        if not count:
            report.write(f"branch {source}:{number}:{column} {comment}\n")

    # cover points
    passed, ran = read_results(args.results)
    forms = read_forms(args.traces)
    misses = {}
    for number, text in read_list(args.cover_misses):
        words = text.split(None, 1)
        if len(words) < 2:
            raise Failure(f"{args.cover_misses}:{number}: a listed miss needs a reason")
        misses[words[0]] = words[1]
    hit = missed = listed = 0
    for number, text in read_list(args.cover_points):
        words = text.split(None, 3)
        if len(words) < 4:
            errors.append(f"{args.cover_points}:{number}: expected name, kind, detector and description")
            continue
        name, kind, detector = words[:3]
        if kind == "sva":
            if detector not in user:
                errors.append(f"cover point {name}: cover property {detector} not in the coverage data")
                continue
            count = user[detector]
        elif kind == "test":
            if detector not in ran:
                errors.append(f"cover point {name}: test {detector} did not run")
                continue
            count = int(detector in passed)
        elif kind == "form":
            count = forms.get(detector, 0)
        else:
            errors.append(f"{args.cover_points}:{number}: unknown kind {kind}")
            continue
        report.write(f"cover {name} {kind} {detector} {count}\n")
        if count and name in misses:
            hit += 1
            notes.append(f"cover point {name} is hit now; take it off {args.cover_misses}")
        elif count:
            hit += 1
        elif name in misses:
            listed += 1
            print(f"KNOWN MISS cover point {name} ({kind} {detector}): {misses[name]}")
        else:
            missed += 1
            errors.append(f"cover point {name} never hit ({kind} {detector})")
    report.close()
    print(f"cover points: {hit} hit, {listed} listed misses, {missed} never hit; uncovered lines and branches in "
          f"{args.report}")

    if args.record:
        with open(args.known, "w") as handle:
            handle.write("# unit, line percent, branch percent: the last figures measured by make coverage\n")
            for unit, (line_pct, branch_pct) in sorted(measured_figures.items()):
                handle.write(f"{unit} {int(line_pct * 10) / 10:.1f} {int(branch_pct * 10) / 10:.1f}\n")
    for note in notes:
        print("coverage: " + note)
    for error in errors:
        print("coverage: " + error)
    return 1 if errors else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, OSError, ValueError) as error:
        print(f"coverage: {error}")
        sys.exit(1)
