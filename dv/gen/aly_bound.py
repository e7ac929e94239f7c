#!/usr/bin/env python3
"""Indexed-access bound harness: generates gather and scatter programs, runs them with the subordinate
port in every bank slot, and prints the worst issue-to-retire latency of every class against
ceil(8n/7) + 20 cycles, where n counts every active element moved (s x nf for s active segments).

The CI set measures every class at its largest n, at every n from 1 to 16 that its field count
allows, and at the variant of its worst case in the last full sweep (--worst). The full sweep adds a
sparse mask at a random group size and vl, and a last-element-only mask for one-field classes."""

import argparse
import concurrent.futures
import json
import os
import random
import re
import subprocess
import sys

SEWS = (8, 16, 32, 64)
SMALL_N = 16
EEWS = (8, 16, 32, 64)
LMULS = (0.125, 0.25, 0.5, 1, 2, 4, 8)
PATTERNS = ("one", "word", "bank", "stride", "random")
LMUL_NAMES = {0.125: "mf8", 0.25: "mf4", 0.5: "mf2", 1: "m1", 2: "m2", 4: "m4", 8: "m8"}
LMUL_CODES = {0.125: 5, 0.25: 6, 0.5: 7, 1: 0, 2: 1, 4: 2, 8: 3}
VLEN = 512

LOAD_BASE = 0x0000
STORE_BASE = 0x8000
DATA_END = 0x10100
MASK_BASE = 0x10100
MASK_END = 0x18000


def strict_bound(n):
    return (8 * n + 6) // 7 + 20


def narrow_bound(n):
    return (16 * n + 6) // 7 + 20


def narrow_class(store, sew, nf, pattern):
    """Single-field scatters narrower than 64 bits whose elements land in distinct words of one bank: each
    element needs a read and a write slot, so the design's own figure is ceil(16n/7) + 20."""
    return store and sew < 64 and nf == 1 and pattern in ("bank", "stride")


def family(kind, sew, nf, pattern):
    shape = "segment" if nf > 1 else "narrow, one bank" if narrow_class(kind == "scatter", sew, nf, pattern) else "single field"
    return f"{kind} sew {sew} {shape}"


def legal_lmuls(sew, eew, nf):
    result = []
    for lmul in LMULS:
        index_emul = lmul * eew / sew
        if lmul < sew / 64 or index_emul > 8 or index_emul < 0.125:
            continue
        if nf * max(lmul, 1) > 8:
            continue
        result.append(lmul)
    return result


class Program:
    def __init__(self, store, sew, eew, seed, mode, worst):
        self.store = store
        self.sew = sew
        self.eew = eew
        self.rng = random.Random(seed * 1000003 + sew * 2 + store)
        self.mode = mode
        self.worst = worst
        self.lines = []
        self.expected = []
        self.masks = {}
        self.mask_data = []
        # drawn first, so a variant named by lmul, vl and mask is the same instruction in every mode
        self.sparse = [self.rng.random() < 0.25 for _ in range(VLEN)]
        self.rng = random.Random(seed * 1000003 + sew * 2 + store + eew * 64)

    def mask_table(self, kind, vl):
        key = (kind, vl)
        if key not in self.masks:
            bits = [False] * VLEN
            if kind == "sparse":
                bits = list(self.sparse)
            else:
                bits[vl - 1] = True
            self.masks[key] = MASK_BASE + 64 * len(self.mask_data)
            self.mask_data.append(bits)
            if self.masks[key] + 64 > MASK_END:
                raise RuntimeError("mask tables overflow the TCM area")
        return self.masks[key]

    def index_ops(self, pattern, eew, sew, nf):
        align = ~(sew // 8 - 1)
        out = []
        if pattern == "one":
            out.append("vmv.v.i v16, 0")
        elif pattern == "word":
            out += ["vid.v v16", "vand.vi v16, v16, 7", f"li t2, {align}", "vand.vx v16, v16, t2"]
        elif pattern == "stride":
            out += ["vid.v v16", "vsll.vi v16, v16, 6"]
        elif pattern == "bank":
            limit = 0xC0 if eew == 8 else 0x7FC0
            out += ["vid.v v16", f"li t3, {0x9E37 | 1}", "vmul.vx v16, v16, t3", f"li t4, {limit}", "vand.vx v16, v16, t4"]
        else:
            limit = 0xFF if eew == 8 else 0x7FFF
            limit &= align & 0xFFFF
            out += ["vid.v v16", f"li t3, {0x9E3779B1 | 1}", "vmul.vx v16, v16, t3", "vsrl.vi v24, v16, 5",
                    "vxor.vv v16, v16, v24", f"li t4, {limit}", "vand.vx v16, v16, t4"]
        return out

    def add(self, eew, nf, pattern, lmul, vl, mask, ordered):
        sew = self.sew
        index_emul = lmul * eew / sew
        self.lines.append(f"  li a1, {vl}")
        self.lines.append(f"  vsetvli t0, a1, e{eew}, {LMUL_NAMES[index_emul]}, ta, mu")
        for op in self.index_ops(pattern, eew, sew, nf):
            self.lines.append("  " + op)
        if mask != "full":
            self.lines.append(f"  li t5, {hex(0x10000000 + self.mask_table(mask, vl))}")
            self.lines.append("  vlm.v v0, (t5)")
        self.lines.append(f"  vsetvli a0, a1, e{sew}, {LMUL_NAMES[lmul]}, ta, mu")
        kind = ("vso" if ordered else "vsu") if self.store else ("vlo" if ordered else "vlu")
        name = f"{kind}xseg{nf}ei{eew}.v" if nf > 1 else f"{kind}xei{eew}.v"
        base = "s2" if self.store else "s1"
        self.lines.append(f"  {name} v8, ({base}), v16{', v0.t' if mask != 'full' else ''}")
        if mask == "full":
            active = vl
        elif mask == "sparse":
            active = sum(self.sparse[:vl])
        else:
            active = 1
        # every field of an active segment is an element of its own register group
        self.expected.append({"store": self.store, "sew": sew, "eew": eew, "nf": nf, "pattern": pattern, "lmul": lmul,
                              "vl": vl, "mask": mask, "ordered": ordered, "segments": active, "n": active * nf})

    def build(self):
        rng = self.rng
        flip = rng.random() < 0.5
        eew = self.eew
        for nf in range(1, 9):
            for pattern in PATTERNS:
                lmuls = legal_lmuls(self.sew, eew, nf)
                if not lmuls:
                    continue
                top = max(lmuls)
                vlmax = int(top * VLEN / self.sew)
                flip = not flip
                done = {(top, vlmax, "full")}
                self.add(eew, nf, pattern, top, vlmax, "full", flip)
                if self.mode == "largest":
                    continue

                # small n: s segments of nf fields for every s x nf up to 16
                for segments in range(1, min(SMALL_N // nf, vlmax - 1) + 1):
                    flip = not flip
                    done.add((top, segments, "full"))
                    self.add(eew, nf, pattern, top, segments, "full", flip)

                # the worst case of the last full sweep
                label = class_label(self.store, self.sew, eew, nf, pattern)
                if label in self.worst:
                    lmul, vl, mask, ordered = self.worst[label]
                    if (lmul, vl, mask) not in done and lmul in lmuls and vl <= int(lmul * VLEN / self.sew):
                        done.add((lmul, vl, mask))
                        self.add(eew, nf, pattern, lmul, vl, mask, ordered)
                if self.mode != "full":
                    continue

                lmul = rng.choice(lmuls)
                vlmax = int(lmul * VLEN / self.sew)
                self.add(eew, nf, pattern, lmul, rng.randint(1, vlmax), "sparse", not flip)
                if nf == 1 and pattern in ("bank", "random"):
                    self.add(eew, nf, pattern, top, int(top * VLEN / self.sew), "last", rng.random() < 0.5)

    def text(self):
        rng = self.rng
        out = ["# classes: int,mem,idx,mask,mul,perm",
               f"# {'scatters' if self.store else 'gathers'} at SEW {self.sew}, indices of EEW {self.eew}",
               '#include "tb.inc"', "  tb_start", "  li s1, 0x10000000", f"  li s2, {hex(0x10000000 + STORE_BASE)}",
               "  li a1, 64", "  vsetvli x0, a1, e64, m8, ta, mu", "  vle64.v v8, (s1)"]
        out += self.lines
        out += ["  tb_pass", "  tb_handler", "  .section .data", "resume_table: .dword 0", '  .section .tcm, "aw"']
        words = DATA_END // 8
        for start in range(0, words, 4):
            out.append("  .dword " + ", ".join(hex(rng.getrandbits(64)) for _ in range(4)))
        for bits in self.mask_data:
            for start in range(0, VLEN, 64):
                value = sum(1 << i for i in range(64) if bits[start + i])
                out.append(f"  .dword {hex(value)}")
        return "\n".join(out) + "\n"


def class_label(store, sew, eew, nf, pattern):
    return f"{'scatter' if store else 'gather'} sew {sew} eew {eew} nf {nf} {pattern}"


def key_label(key):
    return class_label(key[0] == "scatter", *key[1:])


def label_key(label):
    kind, sew, eew, nf, pattern = CLASS_LABEL.match(label).groups()
    return kind, int(sew), int(eew), int(nf), pattern


def read_worst(path):
    """Variant of each class's worst case: label, then lmul L vl V mask M ordered|unordered."""
    worst = {}
    if not path:
        return worst
    with open(path) as handle:
        for line in handle:
            words = line.split("#")[0].split()
            if not words:
                continue
            if len(words) != 15 or words[8] != "lmul" or words[10] != "vl" or words[12] != "mask" or \
                    words[14] not in ("ordered", "unordered"):
                raise RuntimeError(f"{path}: unparsed line: {line.strip()}")
            worst[" ".join(words[:8])] = (float(words[9]) if "." in words[9] else int(words[9]), int(words[11]),
                                          words[13], words[14] == "ordered")
    return worst


CLASS_LABEL = re.compile(r"(gather|scatter) sew (8|16|32|64) eew (8|16|32|64) nf ([1-8]) (one|word|bank|stride|random)$")


def read_known(path):
    """Listed classes with their figures (LABEL narrow, or LABEL worst W n N), and WCL register checks
    (WCL_GATHER or WCL_SCATTER, then the program)."""
    figures, registers = {}, set()
    if not path:
        return figures, registers
    with open(path) as handle:
        for line in handle:
            words = line.split("#")[0].split()
            if not words:
                continue
            if words[0] in ("WCL_GATHER", "WCL_SCATTER") and len(words) == 2:
                registers.add(" ".join(words))
                continue
            label = " ".join(words[:8])
            match = CLASS_LABEL.match(label)
            if match is None or label in figures:
                raise RuntimeError(f"{path}: unparsed line: {line.strip()}")
            store, sew, nf, pattern = match.group(1) == "scatter", int(match.group(2)), int(match.group(4)), match.group(5)
            if words[8:] == ["narrow"] and narrow_class(store, sew, nf, pattern):
                figures[label] = ("narrow",)
            elif len(words) == 12 and words[8] == "worst" and words[10] == "n" and words[9].isdigit() and \
                    words[11].isdigit() and int(words[9]) > strict_bound(int(words[11])):
                figures[label] = ("worst", int(words[9]), int(words[11]))
            else:
                raise RuntimeError(f"{path}: unparsed line: {line.strip()}")
    return figures, registers


def figure_limit(figure, n):
    """Cycles a class may take at n: the target, ceil(16n/7) + 20 for a listed narrow class, or the target
    plus the cycles by which a listed class's recorded worst case ran over the target at its own n."""
    if figure is None:
        return strict_bound(n)
    if figure[0] == "narrow":
        return narrow_bound(n)
    return strict_bound(n) + figure[1] - strict_bound(figure[2])


def figure_text(figure):
    return "narrow" if figure[0] == "narrow" else f"worst {figure[1]} n {figure[2]}"


def parse_latencies(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle:
            words = line.split()
            rows.append({words[i]: words[i + 1] for i in range(0, len(words) - 1, 2)})
    return rows


def run_program(args, store, sew, eew, worst):
    name = f"bound_{'scatter' if store else 'gather'}_e{sew}_i{eew}"
    if args.reuse:
        with open(os.path.join(args.build, name + ".json")) as handle:
            expected = json.load(handle)
        with open(os.path.join(args.build, name + ".log")) as handle:
            output = handle.read()
        return (name, expected, parse_latencies(os.path.join(args.build, name + ".lat"))) + outcome(output)
    program = Program(store, sew, eew, args.seed, args.mode, worst)
    program.build()
    source = os.path.join(args.build, name + ".S")
    with open(source, "w") as handle:
        handle.write(program.text())
    with open(os.path.join(args.build, name + ".json"), "w") as handle:
        json.dump(program.expected, handle)
    elf = os.path.join(args.build, name + ".elf")
    flags = ["-march=rv64imfdv_zicsr", "-mabi=lp64d", "-nostdlib", "-nostartfiles", "-T", args.ld, "-I", args.inc]
    result = subprocess.run([args.cc] + flags + [source, "-o", elf], stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode:
        return name, program.expected, [], False, "build failed: " + result.stdout[-400:], None
    latencies = os.path.join(args.build, name + ".lat")
    if os.path.exists(latencies):
        os.remove(latencies)
    command = [args.bin, "--elf", elf, "--seed", str(args.seed), "--saturate", "--bound", latencies, "--max-cycles", "3000000"]
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, timeout=args.timeout)
        output, passed = result.stdout, result.returncode == 0
    except subprocess.TimeoutExpired:
        output, passed = f"timed out after {args.timeout} s", False
    with open(os.path.join(args.build, name + ".log"), "w") as handle:
        handle.write(output)
    return (name, program.expected, parse_latencies(latencies)) + outcome(output, passed)


def outcome(output, passed=None):
    if passed is None:
        passed = re.search(r"^PASS ", output, re.M) is not None
    summary = "; ".join([line for line in output.splitlines() if "FAIL" in line][:3] or output.strip().splitlines()[-1:])
    match = re.search(r"worst gather (\d+) cycles, worst scatter (\d+) cycles", output)
    registers = (int(match.group(1)), int(match.group(2))) if match else None
    return passed, summary, registers


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bin", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--ld", required=True)
    parser.add_argument("--inc", required=True)
    parser.add_argument("--cc", default="riscv64-unknown-elf-gcc")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--mode", choices=("largest", "ci", "full"), default="full",
                        help="largest n only; the CI set (largest n, every n to 16, last worst case); or the full sweep")
    parser.add_argument("--worst", help="file of each class's worst-case variant, replayed by the CI set and the full sweep")
    parser.add_argument("--write-worst", help="write each class's worst-case variant to this file")
    parser.add_argument("--only", help="gather or scatter, optionally with :SEW and :EEW")
    parser.add_argument("--reuse", action="store_true", help="report on the programs and logs already in the build folder")
    parser.add_argument("--known", help="file of listed classes with their figures, and WCL register checks, one a line")
    parser.add_argument("--write-known", help="write the listed classes to this file from the full sweep, each figure lowered "
                                              "where the sweep measured less; no figure is raised and no class added")
    args = parser.parse_args()
    if args.write_known and (args.mode != "full" or args.only):
        parser.error("--write-known takes the full sweep of every program")
    os.makedirs(args.build, exist_ok=True)

    # the narrow scatters run longest, so they start first
    programs = [(store, sew, eew) for store in (1, 0) for sew in SEWS for eew in EEWS]
    if args.only:
        kind, _, rest = args.only.partition(":")
        sew, _, eew = rest.partition(":")
        programs = [p for p in programs if p[0] == (kind == "scatter") and (not sew or p[1] == int(sew)) and
                    (not eew or p[2] == int(eew))]
    worst_variants = read_worst(args.worst)

    # a listed class within its figure at every n is reported as KNOWN; over it at any n, it fails
    figures, known = read_known(args.known)
    known_seen = 0

    passed = failed = 0
    classes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_program, args, store, sew, eew, worst_variants) for store, sew, eew in programs]
        for future in concurrent.futures.as_completed(futures):
            name, expected, measured, ok, summary, registers = future.result()
            print(f"{'PASS' if ok else 'FAIL'} {name}: {summary}", flush=True)
            passed += ok
            failed += not ok

            # latencies follow program order, one per indexed instruction that retired without a trap
            worst = {0: 0, 1: 0}
            if len(measured) != len(expected):
                print(f"FAIL {name}: {len(measured)} indexed instructions measured, {len(expected)} in the program")
                failed += 1
            for want, got in zip(expected, measured):
                fields = (int(got["store"]) == want["store"], int(got["sew"]) == want["sew"], int(got["eew"]) == want["eew"],
                          int(got["nf"]) == want["nf"], int(got["vl"]) == want["vl"], int(got["n"]) == want["n"],
                          int(got.get("segments", -1)) == want["segments"])
                if not all(fields):
                    print(f"FAIL {name}: measured {got} does not match the program's {want}")
                    failed += 1
                    break
                latency = int(got["latency"])
                worst[want["store"]] = max(worst[want["store"]], latency)
                key = ("scatter" if want["store"] else "gather", want["sew"], want["eew"], want["nf"], want["pattern"])
                entry = classes.setdefault(key, {"worst": -10 ** 9, "margin": 10 ** 9})
                margin = strict_bound(want["n"]) - latency
                if margin < entry["margin"]:
                    entry.update(margin=margin, n=want["n"], latency=latency, lmul=want["lmul"], vl=want["vl"],
                                 mask=want["mask"], ordered=want["ordered"])
                if latency - strict_bound(want["n"]) > entry.get("excess", -10 ** 9):
                    entry.update(excess=latency - strict_bound(want["n"]),
                                 variant=(want["lmul"], want["vl"], want["mask"], want["ordered"]))
                entry["worst"] = max(entry["worst"], latency)
                over = latency - figure_limit(figures.get(key_label(key)), want["n"])
                if over > entry.get("over", -10 ** 9):
                    entry.update(over=over, over_n=want["n"], over_latency=latency)
            if registers is None:
                print(f"FAIL {name}: WCL registers not read")
                failed += 1
            else:
                hardware = registers[1] if "scatter" in name else registers[0]
                mine = worst[1] if "scatter" in name else worst[0]
                label = "WCL_SCATTER" if "scatter" in name else "WCL_GATHER"
                if abs(hardware - mine) > 2 and f"{label} {name}" in known:
                    print(f"KNOWN {name}: {label} reads {hardware} cycles, worst measured at the port {mine}")
                    known_seen += 1
                elif abs(hardware - mine) > 2:
                    print(f"FAIL {name}: {label} reads {hardware} cycles, worst measured at the port {mine}")
                    failed += 1
                else:
                    print(f"PASS {name}: {label} {hardware} cycles, worst measured at the port {mine}")
                    passed += 1

    print("n counts every active element moved, s x nf for a segment access of s active segments")
    print("verdict  class                              latency     n  bound  margin  variant")
    families = {}
    written = {}
    for key in sorted(classes):
        entry = classes[key]
        kind, sew, eew, nf, pattern = key
        narrow = narrow_class(kind == "scatter", sew, nf, pattern)
        variant = f"lmul {entry['lmul']} vl {entry['vl']} mask {entry['mask']} {'ordered' if entry['ordered'] else 'unordered'}"
        label = key_label(key)
        figure = figures.get(label)
        note = ""
        if figure is not None:
            limit = figure_limit(figure, entry["over_n"])
            note = f"  listed {figure_text(figure)}, closest {entry['over_latency']} against {limit} at n {entry['over_n']}"
        if entry["margin"] >= 0:
            verdict = "PASS"
            passed += 1
        elif figure is not None and entry["over"] <= 0:
            verdict = "KNOWN"
            known_seen += 1
        else:
            verdict = "FAIL"
            failed += 1
            if figure is not None:
                note += ", over its figure"

        # a figure is only ever lowered here, to this run's worst case, or dropped once the class meets the target
        if figure is not None and entry["margin"] < 0:
            lower = figure[0] == "worst" and -entry["margin"] < figure[1] - strict_bound(figure[2])
            written[key] = ("worst", entry["latency"], entry["n"]) if lower else figure

        stats = families.setdefault(family(kind, sew, nf, pattern), {"classes": 0, "met": 0, "worst": None})
        stats["classes"] += 1
        stats["met"] += entry["margin"] >= 0
        if stats["worst"] is None or entry["margin"] < stats["worst"]["margin"]:
            stats["worst"] = dict(entry, label=label, narrow=narrow)
        print(f"{verdict:8} {label:34} {entry['latency']:7} {entry['n']:5} {strict_bound(entry['n']):6} {entry['margin']:7}  {variant}{note}")

    print("summary per class family, worst class against ceil(8n/7)+20:")
    for name in sorted(families):
        stats = families[name]
        worst = stats["worst"]
        figure = f", ceil(16n/7)+20 = {narrow_bound(worst['n'])}" if worst["narrow"] else ""
        print(f"  {name:34} {stats['met']:4} of {stats['classes']:4} classes met, worst {worst['latency']} cycles at n {worst['n']} "
              f"against {strict_bound(worst['n'])}{figure} ({worst['label'].split(' eew ')[1]})")

    # a listed class must be measured by every run that runs its program
    for label in sorted(figures):
        key = label_key(label)
        if key not in classes:
            written[key] = figures[label]
            if (int(key[0] == "scatter"), key[1], key[2]) in programs:
                print(f"FAIL {label}: listed, not measured")
                failed += 1

    if args.write_known:
        with open(args.write_known, "w") as handle:
            handle.write("# indexed-access bound classes that miss ceil(8n/7) + 20 (n counts every active element moved), each with\n"
                         "# the figure make test-bound holds it to at every n. A narrow class may take ceil(16n/7) + 20 cycles. A\n"
                         "# class listed as worst W n N took W cycles at n N, and no n may run further over ceil(8n/7) + 20 than that.\n"
                         "# The file is kept by dv/gen/aly_bound.py --write-known, which lowers or drops a figure but never raises or\n"
                         "# adds one. A figure rises only by hand, with the miss and its reason in the known issues of the README.\n")
            for line in sorted(known):
                handle.write(line + "\n")
            for key in sorted(written):
                handle.write(f"{key_label(key)}  {figure_text(written[key])}\n")
    if args.write_worst:
        with open(args.write_worst, "w") as handle:
            handle.write("# variant of each indexed-access bound class's worst case (largest latency over ceil(8n/7) + 20),\n"
                         "# replayed by make test-bound; written by dv/gen/aly_bound.py --write-worst from make test-bound-full\n")
            for key in sorted(classes):
                entry = classes[key]
                lmul, vl, mask, ordered = entry["variant"]
                handle.write(f"{class_label(key[0] == 'scatter', *key[1:])}  lmul {lmul} vl {vl} mask {mask} "
                             f"{'ordered' if ordered else 'unordered'}  # {entry['excess']:+d}\n")
    if known_seen:
        print(f"{known_seen} listed checks within their figures (known misses of the target)")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed or not programs else 0)


if __name__ == "__main__":
    main()
