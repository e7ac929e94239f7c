#!/usr/bin/env python3
"""Builds and runs the top-level test programs, and compares them with Spike when asked."""

import argparse
import concurrent.futures
import itertools
import os
import re
import shlex
import subprocess
import sys
import time

SPIKE_MEMORY = "-m0x3000000:0x1000,0x3010000:0x1000,0x10000000:0x20000,0x80000000:0x1000000"
SPIKE_ISA = "--isa=rv64gcv_zvl512b"
NOT_ON_SPIKE = {"ecc", "axihang", "axierr", "stecc", "wdog", "bursterr", "axiscatter", "quarantine", "wdogecc", "axicut",
                "axicutchain"}
MARKER_CYCLES, MARKER_BUSY = 0x4D56, 0x4D57
MARKER_REDUCTION = 0x4652
REDUCTION_SPANS = {
    0: "baseline span, SEW 64", 1: "vfredusum SEW 64 LMUL 8 vl 64", 2: "vfredosum SEW 64 LMUL 8 vl 64",
    3: "vfredmin SEW 64 LMUL 8 vl 64", 4: "vfredmax SEW 64 LMUL 8 vl 64", 5: "vfredusum SEW 32 LMUL 8 vl 128",
    6: "vfredosum SEW 32 LMUL 8 vl 128", 7: "vfredmin SEW 32 LMUL 8 vl 128", 8: "vfredmax SEW 32 LMUL 8 vl 128",
    9: "vfwredusum SEW 32 LMUL 8 vl 128", 10: "vfwredosum SEW 32 LMUL 8 vl 128", 11: "baseline span, SEW 32",
}
MARKER_SPARSE = 0x5350
MARKER_STREAM = 0x5354
STREAM_SPANS = {1: ("eight unit-stride stores of 16 EGs", 128), 2: ("copy loop, eight loads and stores of 16 EGs", 128)}
SPARSE_SPANS = {
    0: "baseline span", 1: "vlse8 SEW 8 LMUL 8 vl 512", 2: "vsse8 SEW 8 LMUL 8 vl 512", 3: "vle8 SEW 8 LMUL 8 vl 512",
    4: "vse8 SEW 8 LMUL 8 vl 512", 5: "vluxei8 SEW 8 LMUL 8 vl 512", 6: "vsuxei8 SEW 8 LMUL 8 vl 512",
    7: "vlse64 SEW 64 LMUL 8 vl 64", 8: "vsse64 SEW 64 LMUL 8 vl 64", 9: "vlsseg2e16 LMUL 4 vl 128",
    10: "vssseg2e16 LMUL 4 vl 128", 11: "vlseg4e8 LMUL 2 vl 128", 12: "vsseg4e8 LMUL 2 vl 128",
    13: "vlse8 SEW 8 LMUL 8 vl 512, first and last active",
    14: "vlse8 SEW 8 LMUL 8 vl 512, elements 0 and 31 active", 15: "vsse8 SEW 8 LMUL 8 vl 512, elements 0 and 31 active",
    16: "vlse16 SEW 16 LMUL 8 vl 256, elements 0 and 15 active",
    17: "vmseq then vlse8, elements 40 and 296 active", 18: "vmseq then vlse8, elements 0 and 256 active",
    19: "vmseq then vsse8, elements 40 and 296 active", 20: "vmseq then vsse8, elements 0 and 256 active",
    21: "vmseq then vle8, elements 40 and 296 active", 22: "vmseq then vle8, elements 0 and 256 active",
    23: "vmseq then vluxei8, elements 40 and 296 active", 24: "vmseq then vluxei8, elements 0 and 256 active",
    27: "vlm then vlse8, elements 40 and 296 active", 28: "vlm then vlse8, elements 0 and 256 active",
    29: "vlm then vsse8, elements 40 and 296 active", 30: "vlm then vsse8, elements 0 and 256 active",
    31: "vmsne then vlse8, no element active", 32: "vmseq then vlse8, elements 0 and 256 active",
    33: "vlsseg2e16 LMUL 4 vl 128, segments 0 and 15 active", 34: "vssseg2e16 LMUL 4 vl 128, segments 0 and 15 active",
    35: "vlseg4e8 LMUL 2 vl 128, segments 0 and 31 active", 36: "vsseg4e8 LMUL 2 vl 128, segments 0 and 31 active",
    37: "vlsseg4e8 LMUL 2 vl 128, segments 0 and 31 active",
    38: "vlse8 vl 64 from vstart 40", 39: "vlse8 vl 32 from vstart 8",
    40: "vse8 vl 64 from vstart 40", 41: "vse8 vl 32 from vstart 8",
}
MARKER_AXI = 0x4158
AXI_SPANS = {
    0: "baseline span", 1: "vle64 of 512 bytes from the L2 model, latency 20", 2: "vse64 of 512 bytes to the L2 model, latency 20",
}
VECTOR_CSRS = {0x008, 0x009, 0x00A, 0x00F, 0xC20, 0xC21, 0xC22}
SPIKE_CAUSES = {
    "trap_illegal_instruction": 2,
    "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5,
    "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7,
}


class Test:
    def __init__(self, name, source, classes, harness_args, seed=None, length=None, then=None):
        self.name = name
        self.source = source
        self.classes = classes
        self.harness_args = harness_args
        self.seed = seed
        self.length = length
        self.then = then
        self.elf = None
        self.then_elf = None
        self.on_spike = True


def read_seeds(path):
    """Seed records: name seed= classes= length= count=; a count expands into that many programs on
    consecutive seeds, named name_0000 upwards."""
    records = []
    with open(path) as handle:
        for line in handle:
            words = line.split("#")[0].split()
            if not words:
                continue
            fields = dict(word.split("=", 1) for word in words[1:] if "=" in word)
            classes = fields.get("classes", "").split(",")
            harness_args = shlex.split(fields.get("harness", "").replace(":", " "))
            seed, length = int(fields["seed"]), int(fields.get("length", 200))
            if "count" not in fields:
                records.append([Test(words[0], None, classes, harness_args, seed, length)])
                continue
            records.append([Test(f"{words[0]}_{index:04d}", None, classes, harness_args, seed + index, length)
                            for index in range(int(fields["count"]))])
    # one program of each record in turn, so a run cut short has still covered every class
    interleaved = itertools.zip_longest(*records)
    return [test for row in interleaved for test in row if test is not None]


def read_tests(cases, seeds=None, directed=True):
    tests = []
    for entry in sorted(os.listdir(cases)) if directed else []:
        if not entry.endswith(".S"):
            continue
        path = os.path.join(cases, entry)
        classes, harness_args, then, run, on_spike = [], [], None, True, True
        with open(path) as handle:
            for line in handle:
                if not line.startswith("#"):
                    break
                match = re.match(r"#\s*(\w+):\s*(.*)", line)
                if not match:
                    continue
                key, value = match.group(1), match.group(2).strip()
                if key == "classes":
                    classes = [c for c in value.split(",") if c]
                elif key == "harness":
                    harness_args = shlex.split(value)
                elif key == "then":
                    then = os.path.join(cases, value)
                elif key == "standalone" and value == "no":
                    run = False
                elif key == "spike" and value == "no":
                    on_spike = False
        if run:
            tests.append(Test(entry[:-2], path, classes, harness_args, then=then))
            tests[-1].on_spike = on_spike
    seeds = seeds or os.path.join(cases, "seeds.txt")
    if os.path.exists(seeds):
        tests.extend(read_seeds(seeds))
    return tests


def run(command, **kwargs):
    return subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, **kwargs)


def build(test, args):
    source = test.source
    if source is None:
        source = os.path.join(args.build, test.name + ".S")
        result = run([sys.executable, args.gen, "--seed", str(test.seed), "--classes", ",".join(test.classes),
                      "--length", str(test.length), "--out", source])
        if result.returncode:
            return result.stdout
    test.elf = os.path.join(args.build, test.name + ".elf")
    flags = ["-march=rv64imfdv_zicsr", "-mabi=lp64d", "-nostdlib", "-nostartfiles", "-T", args.ld]
    result = run([args.cc] + flags + [source, "-o", test.elf])
    if result.returncode:
        return result.stdout
    if test.then:
        test.then_elf = os.path.join(args.build, test.name + ".then.elf")
        result = run([args.cc] + flags + ["-Wl,--defsym=ram_base=0x80100000", "-Wl,--defsym=tcm_base=0x1001c000",
                                          "-Wl,--defsym=l2_base=0x80180000", test.then, "-o", test.then_elf])
        if result.returncode:
            return result.stdout
    return None


# spike comparison

def is_vector(insn):
    opcode = insn & 0x7F
    width = (insn >> 12) & 7
    if opcode == 0x57:
        return True
    if opcode in (0x07, 0x27):
        return width == 0 or width >= 5
    if opcode == 0x73 and width & 3:
        return (insn >> 20) in VECTOR_CSRS
    return False


def spike_records(log_path):
    records = []
    pending = None
    vstart = 0
    commit = re.compile(r"core\s+\d+: \d (0x[0-9a-f]+) \((0x[0-9a-f]+)\)(.*)")
    fetch = re.compile(r"core\s+\d+: (0x[0-9a-f]+) \((0x[0-9a-f]+)\)")
    with open(log_path) as handle:
        for line in handle:
            match = commit.match(line)
            if match:
                pc, insn = int(match.group(1), 16), int(match.group(2), 16)
                if is_vector(insn):
                    records.append(["C", pc, insn, parse_spike_writes(match.group(3)), vstart])
                written = re.search(r"c8_vstart (0x[0-9a-f]+)", match.group(3))
                if written:
                    vstart = int(written.group(1), 16)
                pending = None
                continue
            match = fetch.match(line)
            if match:
                pending = (int(match.group(1), 16), int(match.group(2), 16))
                continue
            if "exception" in line:
                name = line.split("exception")[1].split(",")[0].strip()
                epc = int(line.split("epc")[1].split()[0], 16)
                # a faulting vector memory access first logs its vstart write, then the exception
                if records and records[-1][0] == "C" and records[-1][1] == epc:
                    records[-1][0] = "T"
                    records[-1][3] = {"cause": SPIKE_CAUSES.get(name, -1)}
                elif pending and pending[0] == epc and is_vector(pending[1]):
                    records.append(["T", pending[0], pending[1], {"cause": SPIKE_CAUSES.get(name, -1)}, vstart])
                pending = None
                continue
            if "tval" in line and records and records[-1][0] == "T":
                records[-1][3]["tval"] = int(line.split("tval")[1].split()[0], 16)
    return [tuple(record) for record in records]


def spike_deviation(mine, reference):
    """Spike traps whole-register moves while vill is set, which the V specification exempts from
    vtype, and traps every OP-V instruction but vset{i}vl{i} at a nonzero vstart, where the design
    resumes."""
    if reference[0] != "T" or mine[0] != "C" or reference[3].get("cause") != 2:
        return False
    insn = reference[2]
    if (insn & 0x7F) != 0x57:
        return False
    if (insn >> 26) == 0x27 and (insn >> 12) & 7 == 3:
        return True
    return (insn >> 12) & 7 != 7 and len(reference) > 4 and reference[4] != 0


def byte_writes(addr, size, value):
    return [(addr + i, (value >> (8 * i)) & 0xFF) for i in range(size)]


def parse_spike_writes(text):
    words = text.split()
    writes = {"v": {}, "x": None, "mem": []}
    hex_word = re.compile(r"0x[0-9a-f]+")
    i = 0
    while i < len(words):
        word = words[i]
        if re.fullmatch(r"[vxf]\d+", word) and i + 1 < len(words):
            if word[0] == "v":
                writes["v"][int(word[1:])] = int(words[i + 1], 16)
            else:
                writes["x"] = (word[0], int(word[1:]), int(words[i + 1], 16))
            i += 2
        elif word == "mem" and i + 1 < len(words):
            # a store carries its data after the address, a load only the address
            if i + 2 < len(words) and hex_word.fullmatch(words[i + 2]):
                size = max(1, (len(words[i + 2]) - 2) // 2)
                writes["mem"].extend(byte_writes(int(words[i + 1], 16), size, int(words[i + 2], 16)))
                i += 3
            else:
                i += 2
        else:
            i += 1
    return writes


def harness_records(log_path):
    records = []
    with open(log_path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "C":
                pc, insn = int(words[1], 16), int(words[2], 16)
                if len(words) > 3 and words[3] == "T":
                    records.append(("T", pc, insn, {"cause": int(words[4]), "tval": int(words[6], 16)}))
                else:
                    writes = {"v": {}, "x": None, "mem": []}
                    if len(words) > 3 and words[3] == "R":
                        kind = "x" if words[4] == "1" else "f"
                        writes["x"] = (kind, int(words[5]), int(words[6], 16))
                    records.append(("C", pc, insn, writes))
            # register and memory lines after a trap belong to the fault dump, which spike does not log
            elif words[0] == "V" and records and records[-1][0] == "C":
                records[-1][3]["v"][int(words[1])] = int(words[2], 16)
            elif words[0] == "M" and records and records[-1][0] == "C":
                records[-1][3]["mem"].extend(byte_writes(int(words[1], 16), int(words[2]), int(words[3], 16)))
    return records


def compare_with_spike(harness_log, spike_log):
    ours, theirs = harness_records(harness_log), spike_records(spike_log)
    if not ours:
        return "harness log holds no vector instruction"
    position = 0
    state = {}
    for index, mine in enumerate(ours):
        if position >= len(theirs):
            return f"harness logged {len(ours)} vector instructions, spike {index}"
        reference = theirs[position]
        where = f"vector instruction {index} pc {mine[1]:#x} insn {mine[2]:08x}"
        if mine[1:3] == reference[1:3] and spike_deviation(mine, reference):
            # the states part here, so the comparison ends at this instruction
            return None

        position += 1
        if mine[:3] != reference[:3]:
            return f"{where}: spike has {reference[0]} pc {reference[1]:#x} insn {reference[2]:08x}, harness {mine[0]}"
        if mine[0] == "T":
            if mine[3]["cause"] != reference[3]["cause"] or mine[3].get("tval") != reference[3].get("tval", mine[3].get("tval")):
                return f"{where}: trap {mine[3]} differs from spike {reference[3]}"
            continue
        mine_writes, spike_writes = mine[3], reference[3]
        # spike logs every register of a destination group, also one whose elements are all masked off or
        # in the tail, so a register that only spike logs must hold its previous value
        unchanged = all(reg in mine_writes["v"] or state.get(reg, 0) == value for reg, value in spike_writes["v"].items())
        if not unchanged or any(spike_writes["v"].get(reg) != value for reg, value in mine_writes["v"].items()):
            return f"{where}: vector register writes differ (harness {sorted(mine_writes['v'])}, spike {sorted(spike_writes['v'])})"
        state.update(spike_writes["v"])
        if spike_writes["x"] and mine_writes["x"] != spike_writes["x"] and spike_writes["x"][1] != 0:
            return f"{where}: scalar result {mine_writes['x']} differs from spike {spike_writes['x']}"
        if mine_writes["mem"] != spike_writes["mem"]:
            first = next((i for i, (a, b) in enumerate(zip(mine_writes["mem"], spike_writes["mem"])) if a != b), None)
            detail = "" if first is None else f", first {mine_writes['mem'][first]} against {spike_writes['mem'][first]}"
            return f"{where}: memory writes differ (harness {len(mine_writes['mem'])} bytes, spike {len(spike_writes['mem'])}{detail})"
    if position != len(theirs):
        return f"harness logged {len(ours)} vector instructions, spike {len(theirs)}"
    return None


def fma_utilization(output):
    """FMA_BUSY over CYCLE, as a matrix-vector program reports them through program markers."""
    counters = {}
    for match in re.finditer(r"program marker (\d+)", output):
        value = int(match.group(1))
        counters[value >> 48] = value & ((1 << 48) - 1)
    cycles, busy = counters.get(MARKER_CYCLES), counters.get(MARKER_BUSY)
    if cycles is None or busy is None:
        return None
    share = 100.0 * busy / cycles if cycles else 0.0
    return f"matvec FMA utilization: {share:.1f}% (FMA_BUSY {busy} of CYCLE {cycles})"


def reduction_cycles(output):
    """FP reduction cycles from issue to retire, as fred_cycles reports them through program markers."""
    lines = []
    for match in re.finditer(r"program marker (\d+)", output):
        value = int(match.group(1))
        if value >> 48 == MARKER_REDUCTION:
            span = (value >> 32) & 0xFFFF
            lines.append(f"{REDUCTION_SPANS.get(span, span)}: {value & 0xFFFFFFFF} cycles")
    return lines


def stream_cycles(output):
    """Cycles per EG of back-to-back stores and of a copy loop, as store_stream_cycles reports them."""
    lines = []
    for match in re.finditer(r"program marker (\d+)", output):
        value = int(match.group(1))
        if value >> 48 == MARKER_STREAM and (value >> 32) & 0xFFFF in STREAM_SPANS:
            label, egs = STREAM_SPANS[(value >> 32) & 0xFFFF]
            cycles = value & 0xFFFFFFFF
            lines.append(f"{label}: {cycles} cycles, {cycles / egs:.2f} cycles per EG")
    return lines


def sparse_cycles(output):
    """Cycles that programs report by marker: masked_sparse_cycles and axi_burst_cycles."""
    lines = []
    for match in re.finditer(r"program marker (\d+)", output):
        value = int(match.group(1))
        if value >> 48 == MARKER_SPARSE:
            span = (value >> 32) & 0xFFFF
            lines.append(f"{SPARSE_SPANS.get(span, span)}: {value & 0xFFFFFFFF} cycles")
        elif value >> 48 == MARKER_AXI:
            span = (value >> 32) & 0xFFFF
            lines.append(f"{AXI_SPANS.get(span, span)}: {value & 0xFFFFFFFF} cycles")
    return lines


def spike_dtb(args, elf):
    dtb = os.path.join(args.build, "spike.dtb")
    if os.path.exists(dtb):
        return dtb, None
    # the default platform puts a UART on the TCM base, so the device tree is rebuilt without it
    result = run([args.spike, SPIKE_ISA, "-m0x80000000:0x1000000", "--dump-dts", elf])
    if result.returncode or "/dts-v1/" not in result.stdout:
        return None, "spike cannot dump its device tree: " + result.stdout[-300:]
    text = re.sub(r"\n\t\tns16550@[0-9a-f]+ \{.*?\n\t\t\};", "", result.stdout, flags=re.S)
    text = re.sub(r"\s*stdout-path = [^;]*;", "", text)
    dts = os.path.join(args.build, "spike.dts")
    with open(dts, "w") as handle:
        handle.write(text)
    result = run(["dtc", "-q", "-I", "dts", "-O", "dtb", "-o", dtb, dts])
    if result.returncode:
        return None, "dtc failed: " + result.stdout[-300:]
    return dtb, None


# worst figures the harness printed for each program, over the whole run
WORST_FIGURES = [
    ("fault report latency", re.compile(r"^worst fault report latency: (\d+) cycles", re.M), "cycles"),
    ("illegal instruction report latency at the ports",
     re.compile(r"^illegal instruction report latency: worst (\d+) cycles", re.M), "cycles"),
    ("AXI error report latency at the ports", re.compile(r"^axi fault report latency: worst (\d+) cycles", re.M), "cycles"),
    ("double-bit error report latency at the ports", re.compile(r"^tcm fault report latency: worst (\d+) cycles", re.M),
     "cycles"),
    ("watchdog abort", re.compile(r"^watchdog bound: worst (-?\d+) cycles over budget", re.M), "cycles over budget"),
]


def print_worst(tests, args):
    for label, pattern, unit in WORST_FIGURES:
        worst = None
        for test in tests:
            path = os.path.join(args.build, test.name + ".log")
            if not os.path.exists(path):
                continue
            with open(path) as handle:
                for match in pattern.finditer(handle.read()):
                    value = int(match.group(1))
                    worst = value if worst is None else max(worst, value)
        if worst is not None:
            print(f"worst {label} over the run: {worst} {unit}")


def execute(test, args):
    error = build(test, args)
    if error:
        return False, "build failed: " + error.strip().splitlines()[-1] if error.strip() else "build failed"
    log_file = os.path.join(args.build, test.name + ".log")
    trace = os.path.join(args.build, test.name + ".trace")
    command = [args.bin, "--elf", test.elf, "--seed", str(test.seed or 1), "--log", trace] + test.harness_args
    if test.then_elf:
        command += ["--then", test.then_elf]
    started = time.time()
    try:
        result = run(command, timeout=args.timeout)
        output = result.stdout
        passed = result.returncode == 0
    except subprocess.TimeoutExpired:
        output, passed = f"timed out after {args.timeout} s", False
    seconds = time.time() - started
    with open(log_file, "w") as handle:
        handle.write(output)
    summary = [line for line in output.splitlines() if "FAIL" in line][:3] or output.strip().splitlines()[-1:]
    cycles = re.search(r"^cycles (\d+),", output, re.M)
    summary[-1:] = [f"{line} ({cycles.group(1) + ' cycles, ' if cycles else ''}{seconds:.0f} s)" for line in summary[-1:]]
    utilization = fma_utilization(output)
    reductions = reduction_cycles(output) or sparse_cycles(output) or stream_cycles(output)
    if reductions:
        summary = reductions + summary
    elif test.name in ("fred_cycles", "masked_sparse_cycles", "axi_burst_cycles", "store_stream_cycles"):
        passed = False
        summary.insert(0, "no cycle counts reported")
    if utilization:
        summary.insert(0, utilization)
    elif test.name.startswith("matvec"):
        passed = False
        summary.insert(0, "no performance counter values reported")
    if not args.spike:
        return passed, "; ".join(summary)
    if set(test.classes) & NOT_ON_SPIKE or test.then or not test.on_spike:
        return passed, "; ".join(summary + ["spike not run for this program"])
    dtb, error = spike_dtb(args, test.elf)
    if error:
        return False, error
    spike_log = os.path.join(args.build, test.name + ".spike")
    try:
        result = run([args.spike, SPIKE_ISA, "--dtb=" + dtb, SPIKE_MEMORY, "--instructions=5000000", "--log-commits", "-l",
                      "--log=" + spike_log, test.elf], timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return False, "spike timed out"
    if result.returncode:
        return False, "spike failed: " + result.stdout[-200:]
    mismatch = compare_with_spike(trace, spike_log)
    if mismatch:
        return False, "; ".join(([] if passed else summary) + ["spike: " + mismatch])
    return passed, "; ".join(summary)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bin", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--gen", required=True)
    parser.add_argument("--ld", required=True)
    parser.add_argument("--cc", default="riscv64-unknown-elf-gcc")
    parser.add_argument("--classes", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--spike")
    parser.add_argument("--only")
    parser.add_argument("--seeds", help="seed records to generate programs from, instead of the cases folder's seeds.txt")
    parser.add_argument("--no-directed", action="store_true", help="run only the generated programs")
    parser.add_argument("--resume", action="store_true",
                        help="keep the results of programs that passed with the same harness binary in an earlier run")
    parser.add_argument("--known", help="tests listed as known issues: run and reported, not counted as failures")
    parser.add_argument("--results", help="file that receives one line per test: PASS, FAIL or KNOWN and its name")
    args = parser.parse_args()
    known = {}
    if args.known and os.path.exists(args.known):
        with open(args.known) as handle:
            for text in handle:
                text = text.strip()
                if text and not text.startswith("#"):
                    name, _, reason = text.partition(" ")
                    known[name] = reason.strip()
    os.makedirs(args.build, exist_ok=True)

    allowed = set(c for c in args.classes.split(",") if c)
    tests = []
    for test in read_tests(args.cases, args.seeds, not args.no_directed):
        if args.only and not re.search(args.only, test.name):
            continue
        if allowed and not set(test.classes) <= allowed:
            continue
        tests.append(test)

    started = time.time()
    passed = failed = known_failed = resumed = 0
    outcomes = []
    results = {}
    pending = []
    for test in tests:
        result = os.path.join(args.build, test.name + ".result")
        if args.resume and os.path.exists(result) and os.path.getmtime(result) > os.path.getmtime(args.bin):
            with open(result) as handle:
                verdict, _, detail = handle.read().strip().partition(" ")
            if verdict == "PASS":
                results[test.name] = (True, detail)
                resumed += 1
                continue
        pending.append(test)

    # the largest directed programs run longest, so they start first and the generated ones fill in at the end
    pending.sort(key=lambda test: -os.path.getsize(test.source) if test.source else 0)

    def run_one(test):
        ok, detail = execute(test, args)
        with open(os.path.join(args.build, test.name + ".result"), "w") as handle:
            handle.write(f"{'PASS' if ok else 'FAIL'} {detail}\n")
        return ok, detail

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_one, test): test for test in pending}
        done = [(test, None) for test in tests if test.name in results]
        running = ((futures[f], f) for f in concurrent.futures.as_completed(futures))
        for test, future in itertools.chain(done, running):
            if future is None:
                ok, detail = results[test.name]
            else:
                try:
                    ok, detail = future.result()
                except Exception as error:  # a crash of the runner itself is a failure of that test
                    ok, detail = False, f"runner error: {error}"
            outcomes.append(f"{'PASS' if ok else 'KNOWN' if test.name in known else 'FAIL'} {test.name}")
            if not ok and test.name in known:
                print(f"KNOWN FAIL {test.name}: {detail} (known issue: {known[test.name]})", flush=True)
                known_failed += 1
                continue
            if ok and test.name in known:
                print(f"PASS {test.name}: listed as a known issue but passes now; take it off the list", flush=True)
            else:
                print(f"{'PASS' if ok else 'FAIL'} {test.name}: {detail}", flush=True)
            passed += ok
            failed += not ok
    if known_failed:
        print(f"{known_failed} known failures, each listed in the known issues of the README")
    print_worst(tests, args)
    if args.results:
        with open(args.results, "w") as handle:
            handle.write("".join(line + "\n" for line in sorted(outcomes, key=lambda line: line.split()[1])))
    if resumed:
        print(f"{resumed} results kept from an earlier run with the same harness binary")
    print(f"programs ran for {time.time() - started:.0f} s")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed or not tests else 0)


if __name__ == "__main__":
    main()
