#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Lines are drawn with shuf from a fixed random source, so a draw is repeatable.
A new draw only adds rows for units that have none yet, and --lines keeps it to
the lines of new logic. A row whose line has left the code is drawn again with
--redraw, keeping its id and kind. Every row
is a deliberate test bug, applied to a copy of the tree by run.sh and never to
the product.
"""
import argparse
import hashlib
import os
import re
import subprocess
import sys

TABLE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "mutants.tsv")
HEADER = "# deliberate test bugs, never part of the product: dv/mutants/run.sh applies each row to its own copy of the tree\n"
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# mutation operators, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?!\s*[^;]*;\s*$)", "<"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![->=])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![->:])", "+"),
    (r"\bif \(", "if (!"),
    (r"~", ""),
    (r"\^", "|"),
    (r"&(?!&)", "|"),
]

CONTROL = re.compile(r"valid|ready|state|_r\b|if \(|case|gnt|grant|req|credit|flush|stall|full|empty|count|ptr")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|\$|import|module|endmodule|input|output|parameter|localparam|typedef|end\b|begin\b|else\b|`|logic\b|wire\b|reg\b|bit\b|int\b|genvar\b|[a-z_]+_[te]\s)")


def table_rows():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for text in handle:
            if text.startswith("#") or text.startswith("id\t") or not text.strip():
                continue
            rows.append(dict(zip(COLUMNS, text.rstrip("\n").split("\t"))))
    return rows


def in_assertion_block(lines, index):
    for back in range(index, max(-1, index - 12), -1):
        if re.search(r"\b(property|assert property|endproperty)\b", lines[back]):
            return True
    return False


def line_set(spec):
    if not spec:
        return None
    numbers = set()
    for part in spec.split(","):
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def candidates(files, only=None):
    found = []
    for path in files:
        with open(path) as handle:
            lines = handle.read().split("\n")
        for index, text in enumerate(lines):
            if only is not None and index + 1 not in only:
                continue
            if SKIP.search(text) or in_assertion_block(lines, index):
                continue
            for pattern, replacement in OPERATORS:
                if re.search(pattern, text):
                    new = re.sub(pattern, replacement, text, count=1)
                    if new != text:
                        kind = "control" if CONTROL.search(text) else "data"
                        found.append((path, index + 1, text, new, kind))
                        break
    return found


def shuffled(items, seed):
    source = hashlib.sha256(seed.encode()).digest() * 4096
    seed_path = "/tmp/aly_mutant_seed"
    with open(seed_path, "wb") as handle:
        handle.write(source)
    numbered = "\n".join(str(n) for n in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "--random-source=" + seed_path], input=numbered,
                         capture_output=True, text=True, check=True).stdout.split()
    return [items[int(n)] for n in out]


def redraw(rows, args):
    old_row = next((row for row in rows if int(row["id"]) == args.redraw), None)
    kind = old_row["kind"] if old_row else args.kind
    if kind is None:
        sys.exit(f"row {args.redraw} has left the table: give its --kind")
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [c for c in candidates(args.files, line_set(args.lines)) if c[4] == kind and (c[0], c[2].strip()) not in taken]
    if not pool:
        sys.exit(f"no {kind} line left to draw for row {args.redraw}")
    path, line, old, new, kind = shuffled(pool, f"{args.unit}-{kind}-redraw-{args.redraw}")[0]
    fields = [str(args.redraw), args.unit, kind, path, str(line), old.strip(), new.strip(), args.test]
    rows = [row for row in rows if int(row["id"]) != args.redraw] + [dict(zip(COLUMNS, fields))]
    rows.sort(key=lambda row: int(row["id"]))
    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, help="rows to draw for a new unit")
    parser.add_argument("--test", required=True, help="make target that must catch the faults")
    parser.add_argument("--redraw", type=int, help="id of a row whose line is gone")
    parser.add_argument("--kind", choices=["control", "data"], help="kind of a redrawn row that has left")
    parser.add_argument("--lines", help="draw only from these lines, for example 502-521,539-542")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rows = table_rows()
    if args.redraw is not None:
        redraw(rows, args)
        return
    if args.count is None:
        sys.exit("give --count for a new unit")
    if any(row["unit"] == args.unit for row in rows):
        sys.exit(f"unit {args.unit} already drawn; redraw a row whose line is gone with --redraw")

    pool = candidates(args.files, line_set(args.lines))
    control = shuffled([c for c in pool if c[4] == "control"], args.unit + "-control")
    data = shuffled([c for c in pool if c[4] == "data"], args.unit + "-data")
    want_control = (args.count + 1) // 2
    picked = control[:want_control] + data[: args.count - want_control]
    if len(picked) < args.count:
        picked += [c for c in control[want_control:]][: args.count - len(picked)]

    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    new_file = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if new_file:
            handle.write(HEADER)
            handle.write("\t".join(COLUMNS) + "\n")
        for path, line, old, new, kind in picked:
            fields = [str(next_id), args.unit, kind, path, str(line), old.strip(), new.strip(), args.test]
            handle.write("\t".join(fields) + "\n")
            next_id += 1


if __name__ == "__main__":
    main()
