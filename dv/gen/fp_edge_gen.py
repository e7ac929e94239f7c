#!/usr/bin/env python3
"""Writes the fp_edge_*.S programs from the SoftFloat vectors in dv/tests/fixtures/fpu.

Each program runs one FP operation at FP32 and FP64 under frm 0 to 4. A group first runs as
one vector instruction over all its vectors and checks the results and the accrued fflags, then
runs again one element at a time (vl = 1) and checks the fflags of every vector. Reductions have
no useful whole-vector form, so they run element by element and check results as well. A
failing check ends the program with code (group << 16 | check), counted from 1.
"""

import argparse
import collections
import os

# operation: vector SEW from the fixture width, operand EEWs, instructions (result register, text)
SIMPLE = {
    "add": ("vfadd.vv v24, v8, v16",),
    "sub": ("vfsub.vv v24, v8, v16",),
    "mul": ("vfmul.vv v24, v8, v16",),
    "div": ("vfdiv.vv v24, v8, v16",),
    "sqrt": ("vfsqrt.v v24, v8",),
    "fma": ("vfmacc.vv v24, v8, v16",),
    "to_i": ("vfcvt.x.f.v v24, v8",),
    "to_u": ("vfcvt.xu.f.v v24, v8",),
    "from_i": ("vfcvt.f.x.v v24, v8",),
    "from_u": ("vfcvt.f.xu.v v24, v8",),
}
COMPARES = {"eq": "vmfeq.vv v1, v8, v16", "lt": "vmflt.vv v1, v8, v16", "le": "vmfle.vv v1, v8, v16"}
REDUCTIONS = {
    "fred_add": ("vfredosum.vs v24, v16, v8", "vfredusum.vs v24, v16, v8"),
    "fred_min": ("vfredmin.vs v24, v16, v8",),
    "fred_max": ("vfredmax.vs v24, v16, v8",),
    "fred_wadd": ("vfwredosum.vs v24, v16, v8", "vfwredusum.vs v24, v16, v8"),
}
# the widening min and max vectors serve the unit's own tests, as RVV has no such reductions
SKIPPED = {"fred_wmin", "fred_wmax"}
PROGRAMS = {
    "arith": ["add", "sub", "mul"],
    "divsqrt": ["div", "sqrt"],
    "fma": ["fma"],
    "compare": ["eq", "lt", "le"],
    "convert": ["to_i", "to_u", "from_i", "from_u", "widen", "narrow"],
    "reduce_add": ["fred_add"],
    "reduce_wadd": ["fred_wadd"],
    "reduce_minmax": ["fred_min", "fred_max"],
}


def shape(op, width):
    """SEW, EEW of a, b, c and of the result."""
    if op == "widen":
        return 32, 32, None, None, 64
    if op == "narrow":
        return 32, 64, None, None, 32
    if op == "fred_wadd":
        return 32, 64, 32, None, 64
    if op in COMPARES:
        return width, width, width, None, 1
    if op in ("sqrt", "to_i", "to_u", "from_i", "from_u"):
        return width, width, None, None, width
    if op == "fma":
        return width, width, width, width, width
    return width, width, width, None, width


def instructions(op):
    if op == "widen":
        return ("vfwcvt.f.f.v v24, v8",)
    if op == "narrow":
        return ("vfncvt.f.f.w v24, v8",)
    if op in COMPARES:
        return (COMPARES[op],)
    if op in REDUCTIONS:
        return REDUCTIONS[op]
    return SIMPLE[op]


def read_vectors(path):
    groups = collections.OrderedDict()
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            op, width, rm, a, b, c, result, flags = line.split()
            groups.setdefault((op, int(width), int(rm)), []).append(
                tuple(int(v, 16) for v in (a, b, c, result, flags)))
    return groups


def data_line(directive, values):
    return [f"  {directive} " + ", ".join(f"{v:#x}" for v in values[i:i + 8]) for i in range(0, len(values), 8)]


class Writer:
    def __init__(self):
        self.text = []
        self.tcm = []
        self.data = []
        self.group = 0

    def emit(self, line):
        self.text.append("  " + line if line and not line.endswith(":") else line)

    def check(self, branch):
        self.emit("addi s9, s9, 1")
        self.emit(branch)

    def load_operands(self, name, sew, a_eew, b_eew, c_eew, lmul):
        self.emit(f"la t1, {name}_a")
        self.emit(f"vle{a_eew}.v v8, (t1)")
        if b_eew:
            self.emit(f"la t1, {name}_b")
            self.emit(f"vle{b_eew}.v v16, (t1)")
        if c_eew:
            self.emit(f"la t1, {name}_c")
            self.emit(f"vle{c_eew}.v v24, (t1)")

    def add_group(self, op, width, rm, rows):
        self.group += 1
        name = f"g{self.group}"
        sew, a_eew, b_eew, c_eew, r_eew = shape(op, width)
        count = len(rows)
        reduction = op in REDUCTIONS
        texts = instructions(op)
        for key, eew, index in (("a", a_eew, 0), ("b", b_eew, 1), ("c", c_eew, 2)):
            if eew:
                self.tcm.append("  .align 3")
                self.tcm.append(f"{name}_{key}:")
                self.tcm += data_line(".dword" if eew == 64 else ".word", [row[index] for row in rows])
        self.data.append(f"{name}_flags:")
        self.data += data_line(".byte", [row[4] for row in rows])
        if r_eew == 1:
            packed = [0] * ((count + 7) // 8)
            for i, row in enumerate(rows):
                packed[i // 8] |= (row[3] & 1) << (i % 8)
            self.data.append(f"{name}_mask:")
            self.data += data_line(".byte", packed)
        self.data.append("  .align 3")
        self.data.append(f"{name}_r:")
        self.data += data_line(".dword" if r_eew == 64 else ".word", [row[3] for row in rows])
        self.data.append("  .align 3")

        self.emit("")
        self.emit(f"# {op} FP{width} frm {rm}")
        self.emit(f"li s8, {self.group}")
        self.emit("li s9, 0")
        self.emit(f"fsrmi {rm}")
        load = "lwu" if r_eew == 32 else "ld"
        step = r_eew // 8

        if not reduction:
            lmul = "m4" if sew == 32 else "m8"
            self.emit(f"li t0, {count}")
            self.emit(f"vsetvli x0, t0, e{sew}, {lmul}, ta, ma")
            self.load_operands(name, sew, a_eew, b_eew, c_eew, lmul)
            self.emit("fsflags x0")
            self.emit(texts[0])
            self.emit("frflags t2")
            accrued = 0
            for row in rows:
                accrued |= row[4]
            self.emit(f"li t3, {accrued}")
            self.check("bne t2, t3, fail")
            self.emit("la t1, result")
            if r_eew == 1:
                self.emit("vsm.v v1, (t1)")
                self.emit(f"la t4, {name}_mask")
                self.emit(f"li t5, {(count + 7) // 8}")
                self.emit("1:")
                self.emit("lbu t2, 0(t1)")
                self.emit("lbu t3, 0(t4)")
                self.check("bne t2, t3, fail")
                self.emit("addi t1, t1, 1")
                self.emit("addi t4, t4, 1")
            else:
                self.emit(f"vse{r_eew}.v v24, (t1)")
                self.emit(f"la t4, {name}_r")
                self.emit(f"li t5, {count}")
                self.emit("1:")
                self.emit(f"{load} t2, 0(t1)")
                self.emit(f"{load} t3, 0(t4)")
                self.check("bne t2, t3, fail")
                self.emit(f"addi t1, t1, {step}")
                self.emit(f"addi t4, t4, {step}")
            self.emit("addi t5, t5, -1")
            self.emit("bnez t5, 1b")

        # one element at a time, results of reductions collected in the TCM and compared after the loop
        self.emit(f"vsetivli x0, 1, e{sew}, m1, ta, ma")
        for text in texts:
            self.emit(f"la s0, {name}_a")
            if b_eew:
                self.emit(f"la s1, {name}_b")
            if c_eew:
                self.emit(f"la s2, {name}_c")
            self.emit(f"la s3, {name}_flags")
            self.emit("la s4, result")
            self.emit(f"li s5, {count}")
            self.emit("2:")
            self.emit(f"vle{a_eew}.v v8, (s0)")
            if b_eew:
                self.emit(f"vle{b_eew}.v v16, (s1)")
            if c_eew:
                self.emit(f"vle{c_eew}.v v24, (s2)")
            self.emit("fsflags x0")
            self.emit(text)
            self.emit("frflags t2")
            self.emit("lbu t3, 0(s3)")
            self.check("bne t2, t3, fail")
            if reduction:
                self.emit(f"vse{r_eew}.v v24, (s4)")
                self.emit(f"addi s4, s4, {step}")
            self.emit(f"addi s0, s0, {a_eew // 8}")
            if b_eew:
                self.emit(f"addi s1, s1, {b_eew // 8}")
            if c_eew:
                self.emit(f"addi s2, s2, {c_eew // 8}")
            self.emit("addi s3, s3, 1")
            self.emit("addi s5, s5, -1")
            self.emit("bnez s5, 2b")
            if reduction:
                self.emit("la t1, result")
                self.emit(f"la t4, {name}_r")
                self.emit(f"li t5, {count}")
                self.emit("1:")
                self.emit(f"{load} t2, 0(t1)")
                self.emit(f"{load} t3, 0(t4)")
                self.check("bne t2, t3, fail")
                self.emit(f"addi t1, t1, {step}")
                self.emit(f"addi t4, t4, {step}")
                self.emit("addi t5, t5, -1")
                self.emit("bnez t5, 1b")

    def add_reserved_rounding(self):
        """frm 5 to 7 make every vector FP instruction illegal; the handler counts each trap."""
        self.group += 1
        self.emit("")
        self.emit("# reserved rounding modes")
        self.emit(f"li s8, {self.group}")
        self.emit("li s9, 0")
        self.emit("vsetivli x0, 4, e64, m1, ta, ma")
        self.emit("la s6, fault_count")
        self.emit("ld s7, 0(s6)")
        traps = 0
        for rm in (5, 6, 7):
            for text in ("vfadd.vv v24, v8, v16", "vfmacc.vv v24, v8, v16", "vmfle.vv v1, v8, v16",
                         "vfcvt.x.f.v v24, v8"):
                self.emit(f"fsrmi {rm}")
                self.emit(text)
                traps += 1
        self.emit("fsrmi 0")
        self.emit("ld t2, 0(s6)")
        self.emit("sub t2, t2, s7")
        self.emit(f"li t3, {traps}")
        self.check("bne t2, t3, fail")

    def render(self, classes, ops):
        out = [f"# classes: {classes}",
               f"# generated by dv/gen/fp_edge_gen.py from the SoftFloat vectors: {', '.join(ops)}",
               '#include "tb.inc"',
               "",
               "  tb_start"]
        out += self.text
        out += ["", "  fsrmi 0", "  tb_pass", "",
                "fail:",
                "  slli t0, s8, 16",
                "  or t0, t0, s9",
                "  slli t0, t0, 1",
                "  ori t0, t0, 1",
                "  la t1, tohost",
                "  sd t0, 0(t1)",
                "1:",
                "  j 1b",
                "  tb_handler",
                "",
                "  .section .data",
                "resume_table: .dword 0",
                "  .align 3"]
        out += self.data
        out += ["", "  .section .tcm, \"aw\"", "  .align 6", "result:", "  .space 2048"]
        out += self.tcm
        out += ["", "  .section .tbcfg", "  .ascii \"max_cycles 2000000\\n\""]
        return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--vectors", default="dv/tests/fixtures/fpu/softfloat_vectors.txt")
    parser.add_argument("--out", default="dv/tests/cases")
    args = parser.parse_args()
    groups = read_vectors(args.vectors)
    known = set(SIMPLE) | set(COMPARES) | set(REDUCTIONS) | SKIPPED | {"widen", "narrow"}
    unknown = {op for op, _, _ in groups} - known
    if unknown:
        raise SystemExit(f"no vector form for {', '.join(sorted(unknown))}")
    for program, ops in PROGRAMS.items():
        writer = Writer()
        for (op, width, rm), rows in groups.items():
            if op in ops:
                writer.add_group(op, width, rm, rows)
        if program == "arith":
            writer.add_reserved_rounding()
        classes = "int,mem,fp,perm" if program.startswith("reduce") else "int,mem,fp"
        if program == "arith":
            classes += ",illegal"
        with open(os.path.join(args.out, f"fp_edge_{program}.S"), "w") as handle:
            handle.write(writer.render(classes, ops))


if __name__ == "__main__":
    main()
