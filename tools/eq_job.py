#!/usr/bin/env python3
"""Writes the equivalence job that compares a unit's routed netlist with its RTL."""
import glob
import os

repo, unit, libdir = os.environ["REPO"], os.environ["UNIT"], os.environ["LIBDIR"]
libs = []
for group in ("AO", "INVBUF", "OA", "SIMPLE"):
    libs += glob.glob(f"{libdir}/asap7sc7p5t_{group}_RVT_SS_nldm_*.lib.gz")
libs += glob.glob(f"{libdir}/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib")
libs += glob.glob(f"{libdir}/fakeram7_2048x39.lib")
if len(libs) != 6:
    raise SystemExit(f"eq_job: expected 6 Liberty files in {libdir}, found {len(libs)}")

print("input_paths:")
print("  - ['eq/ref.v', 'eq/ref.v.boxes']")
print("  - ['eq/routed.v', 'eq/ref.v.boxes']")
print(f"verilog_design1_top: '{unit}'")
print(f"verilog_design2_top: '{unit}'")
print("liberty_files: [" + ", ".join(f"'{lib}'" for lib in libs) + "]")
print("mode: replace")
print("golden_x: free")
print("coarse_cells: true")
print("clock: ['i_clk']")
print("hints: ['stages']")
print("budget_wall_s: 1800")
print("report_json: 'eq/report.json'")
