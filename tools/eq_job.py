#!/usr/bin/env python3
"""Writes the equivalence job of one step of a routed unit."""
import glob
import os

repo, unit, libdir = os.environ["REPO"], os.environ["UNIT"], os.environ["LIBDIR"]
step = os.environ.get("EQ_STEP", "rtl")
budget = int(os.environ.get("EQ_BUDGET", "1800"))
threads = os.environ.get("EQ_THREADS")

libs = []
for group in ("AO", "INVBUF", "OA", "SIMPLE"):
    libs += glob.glob(f"{libdir}/asap7sc7p5t_{group}_RVT_SS_nldm_*.lib.gz")
libs += glob.glob(f"{libdir}/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib")
libs += glob.glob(f"{libdir}/fakeram7_2048x39.lib")
if len(libs) != 6:
    raise SystemExit(f"eq_job: expected 6 Liberty files in {libdir}, found {len(libs)}")

# golden and candidate of each step; synthesis and layout together make rtl
pairs = {
    "rtl": ("eq/ref.v", "eq/routed.v"),
    "synthesis": ("eq/ref.v", "eq/net.v"),
    "layout": ("eq/net.v", "eq/routed.v"),
}
if step not in pairs:
    raise SystemExit(f"eq_job: unknown EQ_STEP {step}")
golden, candidate = pairs[step]

print("input_paths:")
print(f"  - ['{golden}', 'eq/ref.v.boxes']")
print(f"  - ['{candidate}', 'eq/ref.v.boxes']")
print(f"verilog_design1_top: '{unit}'")
print(f"verilog_design2_top: '{unit}'")
print("liberty_files: [" + ", ".join(f"'{lib}'" for lib in libs) + "]")
if step == "layout":
    # the layout resizes and buffers but keeps every register
    print("mode: strict")
    print("registers: paired")
else:
    print("mode: replace")
    print("golden_x: free")
    print("coarse_cells: true")
    print("hints: ['stages']")
print("clock: ['i_clk']")
print(f"budget_wall_s: {budget}")
if threads:
    print(f"threads: {threads}")
print(f"report_json: 'eq/report-{step}.json'")
