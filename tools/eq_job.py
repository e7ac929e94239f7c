#!/usr/bin/env python3
"""Writes the equivalence job of one step of a routed unit.

Steps: rtl (the routed netlist against the RTL in one search), layout (the routed netlist
against the synthesized one), or the name of a module of the synthesized netlist (that module
against its RTL, with the modules kept below it as boxes). For a module step the netlist of
that module alone goes to eq/net-MODULE.v and the names of its boxes to eq/boxes-MODULE.txt.
"""
import glob
import os
import re

repo, unit, libdir = os.environ["REPO"], os.environ["UNIT"], os.environ["LIBDIR"]
step = os.environ.get("EQ_STEP", "rtl")
budget = int(os.environ.get("EQ_BUDGET", "1800"))
threads = os.environ.get("EQ_THREADS")
kept = os.environ.get("EQ_KEPT", "").split()
# a glue unit: the RTL module and the wrapper that puts the routed unit between its boxes
module = os.environ.get("EQ_TOP") or unit
wrapper = os.environ.get("EQ_WRAP")

libs = []
for group in ("AO", "INVBUF", "OA", "SIMPLE"):
    libs += glob.glob(f"{libdir}/asap7sc7p5t_{group}_RVT_SS_nldm_*.lib.gz")
libs += glob.glob(f"{libdir}/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib")
libs += glob.glob(f"{libdir}/fakeram7_2048x39.lib")
if len(libs) != 6:
    raise SystemExit(f"eq_job: expected 6 Liberty files in {libdir}, found {len(libs)}")

MODULE = re.compile(r"^module\s+(\\\S+|[\w$]+)", re.MULTILINE)
INSTANCE = re.compile(r"^\s*(\\\S+|[\w$]+)\s+(?:#\s*\(.*?\)\s*)?(\\\S+|[\w$]+)\s*\(", re.MULTILINE | re.DOTALL)


def modules(text):
    """Module name to its text, in the order of the netlist."""
    found = {}
    for match in MODULE.finditer(text):
        end = text.index("endmodule", match.end()) + len("endmodule")
        found[match.group(1)] = text[match.start():end]
    return found


def split(top):
    """The modules under top down to the kept ones, and the kept ones met there."""
    netlist = modules(open("eq/net.v").read())
    if top not in netlist:
        raise SystemExit(f"eq_job: the synthesized netlist has no module {top}")
    reached, boxes, todo = [], [], [top]
    while todo:
        name = todo.pop()
        if name in reached:
            continue
        reached.append(name)
        for match in INSTANCE.finditer(netlist[name]):
            child = match.group(1)
            if child not in netlist or child in reached or child in boxes:
                continue
            if child in kept and child != top:
                boxes.append(child)
            else:
                todo.append(child)
    with open(f"eq/net-{top}.v", "w") as out:
        out.write("\n\n".join(netlist[name] for name in reached) + "\n")
    with open(f"eq/boxes-{top}.txt", "w") as out:
        out.write("".join(f"{name}\n" for name in boxes))


# golden and candidate of each step; synthesis and layout together make rtl
boxes = "eq/ref.v.boxes"
if step == "rtl":
    golden, candidate, top = "eq/ref.v", "eq/routed.v", module
elif step == "layout":
    golden, candidate, top = "eq/net.v", "eq/routed.v", unit
else:
    split(step)
    golden, candidate, top = f"eq/ref-{step}.v", f"eq/net-{step}.v", step
    boxes = f"eq/ref-{step}.v.boxes"

print("input_paths:")
print(f"  - ['{golden}', '{boxes}']")
if wrapper:
    print(f"  - ['{wrapper}', '{candidate}', '{boxes}']")
else:
    print(f"  - ['{candidate}', '{boxes}']")
print(f"verilog_design1_top: '{top}'")
print(f"verilog_design2_top: '{top}'")
print("liberty_files: [" + ", ".join(f"'{lib}'" for lib in libs) + "]")
if step == "layout":
    # the layout resizes and buffers but keeps every register
    print("mode: strict")
    print("registers: paired")
else:
    print("mode: replace")
    print("golden_x: free")
    print("coarse_cells: true")
    if not wrapper:
        print("hints: ['stages']")
print("clock: ['i_clk']")
print(f"budget_wall_s: {budget}")
if threads:
    print(f"threads: {threads}")
print(f"report_json: 'eq/report-{step}.json'")
