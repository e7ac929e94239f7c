#!/usr/bin/env python3
"""Constrained-random vector programs for the Alytus-VPU top-level testbench."""

import argparse
import random
import sys

TCM_BASE = 0x10000000
LOAD_AREA = TCM_BASE + 0x0000       # 16 KiB of random data, loads only
NOACCESS_PAGE = TCM_BASE + 0x4000   # PMP region without permissions
READONLY_PAGE = TCM_BASE + 0x5000   # PMP region with R only
ECC_AREA = TCM_BASE + 0x6000        # words that get injected errors, loads only
STORE_AREA = TCM_BASE + 0x8000      # 16 KiB, loads and stores
PATTERN_AREA = TCM_BASE + 0xC000    # mask patterns and index tables of the stchain and segsp classes, loads only
TB_CTRL = 0x03000000
TB_APB = 0x03010000
L2_OKAY = 0x80080000
L2_SLVERR = 0x20000000
L2_DECERR = 0x21000000
L2_HANG = 0x22000000
BURST_AREA = 0x80400000            # a window of 16 KiB per unit-stride AXI access of the burst classes
BURST_WINDOW = 0x4000
BURST_WINDOWS = 256
WDOG_BUDGET = 65536
WDOG_BUDGET_RESET = 4096
MIX_AREA = TCM_BASE + 0x10000       # TCM elements of indexed accesses that also reach AXI, 4 KiB each
QUARANTINE_AREA = 0x23000000       # a hung target of 4 KiB per quarantine sequence
STATUS_CODES = 4000
APB_CTRL, APB_STATUS, APB_IRQ_STATUS, APB_WDOG_BUDGET, APB_AXI_TIMEOUT = 0x004, 0x008, 0x00C, 0x014, 0x018
APB_FLOG_INFO, APB_FLOG_ELEM, APB_FLOG_ADDR_LO, APB_FLOG_ADDR_HI, APB_FLOG_WRITTEN = 0x020, 0x024, 0x028, 0x02C, 0x030
APB_ERRCNT = 0x040
CTRL_PRECISE, CTRL_POSTED = 0x2, 0x3
IRQ_WATCHDOG, IRQ_AXI_TIMEOUT, IRQ_AXI_ERROR = 0x01, 0x02, 0x10
IRQ_BUS = 0x13                     # WATCHDOG, AXI_TIMEOUT and AXI_ERROR
TRAFFIC_RATES = (0.02, 0.05, 0.1)
MASK_PATTERNS = 32
INDEX_AREA = PATTERN_AREA + 64 * MASK_PATTERNS
INDEX_KINDS = 6
INDEX_TABLE = 512
SPARSE_MASKS = [1, 2, 3, 4, 5, 6, 8, 9, 10, 11] + list(range(12, MASK_PATTERNS))

ALL_CLASSES = [
    "int", "fixed", "mask", "mem", "vtype", "vstart", "illegal", "misalign", "pmp", "ecc",
    "mul", "fp", "perm", "stride", "idx", "seg", "fof", "axi", "axihang", "stchain", "segsp", "stecc", "wdog",
    "burst", "burstodd", "bursterr", "axiscatter", "quarantine", "wdogecc", "axicut",
    "axicutchain",
]
BUILT_CLASSES = ["int", "fixed", "mask", "mem", "vtype", "vstart", "illegal", "misalign", "pmp", "ecc"]
NOT_ON_SPIKE = {"ecc", "axihang", "stecc", "wdog", "bursterr", "axiscatter", "quarantine", "wdogecc", "axicut",
                "axicutchain"}
# classes that run the store and segment sequences below. A program without them draws exactly the
# random numbers it drew before they were added, so the fixed seeds keep their programs
SEQUENCE_CLASSES = {"stchain", "segsp", "stecc", "wdog"}
BURST_CLASSES = {"burst", "burstodd", "bursterr"}
# classes whose programs check the fault log, error counters and interrupt bits themselves
STATUS_CLASSES = {"axiscatter", "quarantine", "wdogecc"}
# classes of loads cut by a bus fault, the load forms they draw and the fault log source of each way a load is cut
CUT_CLASSES = {"axicut", "axicutchain"}
CUT_FORMS = ["stride", "stride", "ordered", "unordered", "segstride", "segindex", "segunit", "fof0", "foflater", "unit"]
CUT_KINDS = {"slverr": 6, "decerr": 7, "timeout": 8, "refusal": 10}

# OP-V function codes (funct3, funct6) that run on a unit other than the ALU; funct3 0, 3, 4 are
# OPIVV, OPIVI, OPIVX, 2 and 6 are OPMVV and OPMVX, 1 and 5 are OPFVV and OPFVF
OPI, OPM, OPF = (0, 3, 4), (2, 6), (1, 5)
PERM_OPI = {0b001100, 0b001110, 0b001111, 0b110000, 0b110001}
PERM_OPM = set(range(0b000000, 0b001000)) | {0b001110, 0b001111, 0b010000, 0b010100, 0b010111}
MUL_OPM = set(range(0b100000, 0b101000)) | {0b101001, 0b101011, 0b101101, 0b101111} | \
    {0b111000, 0b111010, 0b111011, 0b111100, 0b111101, 0b111110, 0b111111}
PERM_OPF = {0b000001, 0b000011, 0b000101, 0b000111, 0b001110, 0b001111, 0b010000, 0b110001, 0b110011}


def opv_classes(word):
    """Classes an OP-V word needs beyond int: the units that would run it if it is legal."""
    funct3, funct6 = (word >> 12) & 7, word >> 26
    if funct3 in OPI:
        if funct6 in PERM_OPI:
            return {"perm"}
        if funct6 == 0b100111 and funct3 != 3:
            return {"mul"}
    elif funct3 in OPM:
        if funct6 in PERM_OPM:
            return {"perm"}
        if funct6 in MUL_OPM:
            return {"mul"}
    elif funct3 in OPF:
        return {"fp", "perm"} if funct6 in PERM_OPF else {"fp"}
    return set()

SEWS = [8, 16, 32, 64]
LMULS = ["mf8", "mf4", "mf2", "m1", "m2", "m4", "m8"]
LMUL_REGS = {"mf8": 1, "mf4": 1, "mf2": 1, "m1": 1, "m2": 2, "m4": 4, "m8": 8}
LMUL_VALUE = {"mf8": 0.125, "mf4": 0.25, "mf2": 0.5, "m1": 1, "m2": 2, "m4": 4, "m8": 8}


class Program:
    def __init__(self, rng, classes, length):
        self.rng = rng
        self.classes = classes
        self.length = length
        self.lines = []
        self.labels = 0
        self.resume = []
        self.hang_released = False
        self.sew = 8
        self.lmul = "m1"
        self.vl = 0
        self.vill = True
        self.pmp = "pmp" in classes
        self.uses_ecc = False
        self.windows = []
        self.masks = []
        self.codes = 0
        self.triggers = []
        self.quarantines = 0
        self.hung_regions = []
        self.cut_latency = None
        self.latency_spans = []

    # helpers

    def emit(self, text):
        self.lines.append("  " + text)

    def label(self, resume=False):
        self.labels += 1
        name = f"f{self.labels}"
        self.lines.append(f"{name}:")
        if resume:
            self.resume.append(name)
        return name

    def vlmax(self):
        return int(512 * LMUL_VALUE[self.lmul] // self.sew)

    def group(self, scale=1, legal=0.95):
        regs = max(1, int(LMUL_REGS[self.lmul] * scale))
        regs = min(regs, 8)
        if self.rng.random() < legal:
            return self.rng.randrange(0, 32, regs)
        return self.rng.randrange(1, 32)

    def mask(self):
        return ", v0.t" if self.rng.random() < 0.3 else ""

    def dest(self, scale=1, masked=""):
        for _ in range(8):
            reg = self.group(scale)
            if not (masked and reg == 0):
                return reg
        return 8

    def offset(self, limit, align):
        return self.rng.randrange(0, limit // align) * align

    # vtype

    def set_vtype(self, reserved=0.05):
        rng = self.rng
        sew = rng.choice(SEWS)
        lmul = rng.choice(LMULS)
        tail = rng.choice(["ta", "tu"])
        mask = rng.choice(["ma", "mu"])
        vlmax = int(512 * LMUL_VALUE[lmul] // sew)
        avl = rng.choice([0, 1, 2, max(vlmax - 1, 0), vlmax, vlmax + 1, rng.randrange(0, 600), 1000])
        form = rng.random()
        if form < reserved:
            vtype = rng.choice([0x4 | rng.randrange(0, 4) << 3, 0x20 | rng.randrange(0, 8), 1 << 63, rng.randrange(0, 1 << 11)])
            self.emit(f"li t0, {avl}")
            self.emit(f"li t1, {vtype:#x}")
            self.emit("vsetvl a0, t0, t1")
            self.vill = True
            return
        if form < 0.3 and avl < 32:
            self.emit(f"vsetivli a0, {avl}, e{sew}, {lmul}, {tail}, {mask}")
        elif form < 0.4 and not self.vill:
            # keep the SEW/LMUL ratio, else the change is reserved
            ratio = LMUL_VALUE[self.lmul] / self.sew
            same = [name for name in LMULS if LMUL_VALUE[name] / sew == ratio and not (LMUL_VALUE[name] < 1 and sew > 64 * LMUL_VALUE[name])]
            if same and rng.random() < 0.9:
                lmul = same[0]
            self.emit(f"vsetvli x0, x0, e{sew}, {lmul}, {tail}, {mask}")
        else:
            self.emit(f"li t0, {avl}")
            self.emit(f"vsetvli a0, t0, e{sew}, {lmul}, {tail}, {mask}")
        self.sew, self.lmul = sew, lmul
        self.vill = LMUL_VALUE[lmul] < 1 and sew > 64 * LMUL_VALUE[lmul]

    # instruction classes

    def gen_int(self):
        rng = self.rng
        kind = rng.random()
        masked = self.mask()
        if kind < 0.45:
            op = rng.choice(["vadd", "vsub", "vand", "vor", "vxor", "vsll", "vsrl", "vsra", "vminu", "vmin", "vmaxu", "vmax"])
            form = rng.choice(["vv", "vx", "vi"])
            if op in ("vminu", "vmin", "vmaxu", "vmax") and form == "vi":
                form = "vx"
            if op == "vsub" and form == "vi":
                op = "vrsub"
            vd, vs2 = self.dest(masked=masked), self.group()
            if form == "vv":
                self.emit(f"{op}.vv v{vd}, v{vs2}, v{self.group()}{masked}")
            elif form == "vx":
                self.emit(f"li t0, {rng.randrange(-(1 << 63), 1 << 63)}")
                self.emit(f"{op}.vx v{vd}, v{vs2}, t0{masked}")
            else:
                imm = rng.randrange(0, 32) if op in ("vsll", "vsrl", "vsra") else rng.randrange(-16, 16)
                self.emit(f"{op}.vi v{vd}, v{vs2}, {imm}{masked}")
        elif kind < 0.6:
            op = rng.choice(["vmseq", "vmsne", "vmsltu", "vmslt", "vmsleu", "vmsle", "vmsgtu", "vmsgt"])
            form = "vx" if op in ("vmsgtu", "vmsgt") else rng.choice(["vv", "vx"])
            vd = rng.randrange(0, 32)
            if form == "vv":
                self.emit(f"{op}.vv v{vd}, v{self.group()}, v{self.group()}{masked}")
            else:
                self.emit(f"li t0, {rng.randrange(-300, 300)}")
                self.emit(f"{op}.vx v{vd}, v{self.group()}, t0{masked}")
        elif kind < 0.7:
            vd = self.dest(masked=", v0.t")
            choice = rng.randrange(4)
            if choice == 0:
                self.emit(f"vmerge.vvm v{vd}, v{self.group()}, v{self.group()}, v0")
            elif choice == 1:
                self.emit(f"vmerge.vim v{vd}, v{self.group()}, {rng.randrange(-16, 16)}, v0")
            elif choice == 2:
                self.emit(f"vadc.vvm v{vd}, v{self.group()}, v{self.group()}, v0")
            else:
                self.emit(f"vmadc.vv v{rng.randrange(0, 32)}, v{self.group()}, v{self.group()}")
        elif kind < 0.8:
            choice = rng.randrange(3)
            if choice == 0:
                self.emit(f"vmv.v.v v{self.dest()}, v{self.group()}")
            elif choice == 1:
                self.emit(f"li t0, {rng.randrange(-(1 << 31), 1 << 31)}")
                self.emit(f"vmv.v.x v{self.dest()}, t0")
            else:
                regs = rng.choice([1, 2, 4, 8])
                self.emit(f"vmv{regs}r.v v{rng.randrange(0, 32, regs)}, v{rng.randrange(0, 32, regs)}")
        elif kind < 0.9:
            op = rng.choice(["vzext.vf2", "vsext.vf2", "vzext.vf4", "vsext.vf4", "vzext.vf8", "vsext.vf8"])
            self.emit(f"{op} v{self.dest(masked=masked)}, v{self.group()}{masked}")
        else:
            op = rng.choice(["vwaddu.vv", "vwadd.vv", "vwsubu.vv", "vwsub.vv", "vwaddu.wv", "vwadd.wv", "vnsrl.wv", "vnsra.wv",
                             "vnsrl.wi", "vnsra.wi"])
            if op.startswith("vn"):
                source = f"v{self.group(2)}"
                if op.endswith("wi"):
                    self.emit(f"{op} v{self.dest(masked=masked)}, {source}, {rng.randrange(0, 32)}{masked}")
                else:
                    self.emit(f"{op} v{self.dest(masked=masked)}, {source}, v{self.group()}{masked}")
            else:
                vs2 = self.group(2) if ".w" in op else self.group()
                self.emit(f"{op} v{self.dest(2, masked)}, v{vs2}, v{self.group()}{masked}")

    def gen_fixed(self):
        rng = self.rng
        masked = self.mask()
        kind = rng.random()
        if kind < 0.15:
            self.emit(f"csrwi vxrm, {rng.randrange(0, 4)}")
            return
        if kind < 0.25:
            self.emit("csrr t2, vxsat" if rng.random() < 0.5 else "csrwi vxsat, 0")
            return
        if kind < 0.35:
            self.emit(f"csrwi vcsr, {rng.randrange(0, 8)}" if rng.random() < 0.5 else "csrr t2, vcsr")
            return
        op = rng.choice(["vsaddu", "vsadd", "vssubu", "vssub", "vaaddu", "vaadd", "vasubu", "vasub", "vssrl", "vssra",
                         "vnclipu", "vnclip"])
        narrow = op.startswith("vnclip")
        vs2 = self.group(2) if narrow else self.group()
        suffix = "w" if narrow else "v"
        if rng.random() < 0.5:
            self.emit(f"{op}.{suffix}v v{self.dest(masked=masked)}, v{vs2}, v{self.group()}{masked}")
        else:
            self.emit(f"li t0, {rng.randrange(-(1 << 20), 1 << 20)}")
            self.emit(f"{op}.{suffix}x v{self.dest(masked=masked)}, v{vs2}, t0{masked}")

    def gen_mask(self):
        rng = self.rng
        kind = rng.random()
        if kind < 0.6:
            op = rng.choice(["vmand", "vmnand", "vmandn", "vmxor", "vmor", "vmnor", "vmorn", "vmxnor"])
            self.emit(f"{op}.mm v{rng.randrange(0, 32)}, v{rng.randrange(0, 32)}, v{rng.randrange(0, 32)}")
        elif kind < 0.8:
            self.emit(f"li t0, {rng.randrange(-4, 4)}")
            self.emit(f"vmslt.vx v0, v{self.group()}, t0")
        else:
            self.emit(f"addi t1, s0, {self.offset(2000, 1)}")
            self.emit("vlm.v v0, (t1)")

    def mem_address(self, area, limit, align):
        base = {"load": "s0", "store": "s1", "noaccess": "s2", "readonly": "s3", "ecc": "s4"}[area]
        self.emit(f"li t1, {self.offset(limit, align)}")
        self.emit(f"add t1, {base}, t1")

    def gen_mem(self, area=None):
        rng = self.rng
        eew = rng.choice(SEWS)
        masked = self.mask()
        kind = rng.random()
        store = kind < 0.45
        area = area or ("store" if store or rng.random() < 0.3 else "load")
        if kind < 0.7:
            self.mem_address(area, 0x3000 if area in ("load", "store") else 0xe00, eew // 8)
            emul = eew / self.sew * LMUL_VALUE[self.lmul]
            regs = max(1, int(emul))
            reg = rng.randrange(0, 32, min(regs, 8))
            if masked and reg == 0:
                reg = 8
            if store:
                self.emit(f"vse{eew}.v v{reg}, (t1){masked}")
            else:
                self.emit(f"vle{eew}.v v{reg}, (t1){masked}")
        elif kind < 0.8:
            self.mem_address(area, 0x3000 if area in ("load", "store") else 0xe00, 1)
            if store:
                self.emit(f"vsm.v v{rng.randrange(0, 32)}, (t1)")
            else:
                self.emit(f"vlm.v v{rng.randrange(0, 32)}, (t1)")
        else:
            regs = rng.choice([1, 2, 4, 8])
            self.mem_address(area, 0x3000 - 512 if area in ("load", "store") else 0xa00, eew // 8)
            reg = rng.randrange(0, 32, regs)
            if store:
                self.emit(f"vs{regs}r.v v{reg}, (t1)")
            else:
                self.emit(f"vl{regs}re{eew}.v v{reg}, (t1)")

    def gen_vstart(self):
        rng = self.rng
        value = rng.choice([1, 2, self.vl, max(self.vlmax() - 1, 0), rng.randrange(0, 512)])
        if rng.random() < 0.5:
            self.emit(f"csrwi vstart, {value % 32}")
        else:
            self.emit(f"li t0, {value}")
            self.emit("csrw vstart, t0")
        follow = rng.random()
        if follow < 0.5:
            self.gen_mem()
        elif follow < 0.8:
            self.gen_int()
        else:
            self.emit("csrr t2, vstart")

    def gen_illegal(self):
        rng = self.rng
        kind = rng.random()
        if kind < 0.4:
            # OP-V words with random function fields, reserved ones among them; a word that is an
            # instruction of a class not selected is drawn again
            while True:
                word = (rng.randrange(0, 1 << 25) << 7) | 0x57
                if (word >> 12) & 7 == 7:
                    word &= ~(7 << 12)
                if opv_classes(word) <= set(self.classes):
                    break
            self.emit(f".word {word:#010x}")
        elif kind < 0.6:
            # misaligned register groups at LMUL 2 and above
            if LMUL_REGS[self.lmul] > 1:
                self.emit(f"vadd.vv v{rng.randrange(1, 32, 2)}, v{self.group()}, v{self.group()}")
            else:
                self.emit(f"vwadd.vv v{rng.randrange(1, 32, 2)}, v2, v4")
        elif kind < 0.8:
            # widening destination overlapping a source
            vd = self.group(2)
            self.emit(f"vwaddu.vv v{vd}, v{vd + LMUL_REGS[self.lmul] if vd < 24 else vd}, v{self.group()}")
        else:
            # masked op writing v0, or EMUL out of range
            if rng.random() < 0.5:
                self.emit(f"vadd.vv v0, v{self.group()}, v{self.group()}, v0.t")
            else:
                self.emit("addi t1, s0, 0")
                self.emit(f"vle64.v v{rng.randrange(0, 32, 8)}, (t1)")

    def gen_misalign(self):
        rng = self.rng
        eew = rng.choice([16, 32, 64])
        self.emit(f"addi t1, {rng.choice(['s0', 's1'])}, {self.offset(0x600, eew // 8) + rng.randrange(1, eew // 8)}")
        self.label()
        op = rng.choice(["vle", "vse"])
        self.emit(f"{op}{eew}.v v{rng.randrange(0, 32, 8)}, (t1){self.mask()}")

    def gen_pmp(self):
        rng = self.rng
        area = rng.choice(["noaccess", "readonly"])
        eew = rng.choice(SEWS)
        self.mem_address(area, 0xe00, eew // 8)
        if rng.random() < 0.3:
            # start below the page so the fault lands on a later element
            self.emit(f"addi t1, t1, -{rng.randrange(1, 8) * eew // 8}")
        self.label()
        op = rng.choice(["vle", "vse"])
        reg = rng.randrange(8, 32, 8)
        self.emit(f"{op}{eew}.v v{reg}, (t1){self.mask()}")

    def gen_ecc(self):
        rng = self.rng
        self.uses_ecc = True
        word = self.offset(0xe00, 8)
        double = rng.random() < 0.7
        self.emit(f"li t0, {ECC_AREA + word:#x}")
        self.emit(f"li t1, {TB_CTRL + (0 if double else 8):#x}")
        self.emit("sd t0, 0(t1)")
        start = max(0, word - 8 * rng.randrange(0, 8))
        self.emit(f"li t1, {start}")
        self.emit("add t1, s4, t1")
        self.label(resume=True)
        self.emit(f"vle{rng.choice(SEWS)}.v v{rng.randrange(8, 32, 8)}, (t1){self.mask()}")
        self.emit(f"li t1, {TB_CTRL + 0x10:#x}")
        self.emit("sd x0, 0(t1)")

    def gen_mul(self):
        rng = self.rng
        masked = self.mask()
        op = rng.choice(["vmul", "vmulh", "vmulhu", "vmulhsu", "vdivu", "vdiv", "vremu", "vrem", "vmacc", "vnmsac", "vmadd",
                         "vnmsub", "vsmul", "vwmul", "vwmulu", "vwmaccu"])
        widen = op.startswith("vw")
        vd = self.dest(2 if widen else 1, masked)
        if rng.random() < 0.5:
            if op in ("vmacc", "vnmsac", "vmadd", "vnmsub", "vwmaccu"):
                self.emit(f"{op}.vv v{vd}, v{self.group()}, v{self.group()}{masked}")
            else:
                self.emit(f"{op}.vv v{vd}, v{self.group()}, v{self.group()}{masked}")
        else:
            self.emit(f"li t0, {rng.choice([0, 1, -1, rng.randrange(-(1 << 63), 1 << 63)])}")
            if op in ("vmacc", "vnmsac", "vmadd", "vnmsub", "vwmaccu"):
                self.emit(f"{op}.vx v{vd}, t0, v{self.group()}{masked}")
            else:
                self.emit(f"{op}.vx v{vd}, v{self.group()}, t0{masked}")

    def gen_fp(self):
        rng = self.rng
        masked = self.mask()
        kind = rng.random()
        if kind < 0.1:
            self.emit(f"fsrmi {rng.randrange(0, 5)}")
            return
        if kind < 0.2:
            self.emit("la t1, fp_edges")
            self.emit(f"fld fa0, {8 * rng.randrange(0, 16)}(t1)")
            self.emit(f"flw fa1, {4 * rng.randrange(0, 32)}(t1)")
            return
        if kind < 0.3:
            self.emit("la t1, fp_edges")
            self.emit(f"vle{rng.choice([32, 64])}.v v{self.group()}, (t1)")
            return
        op = rng.choice(["vfadd", "vfsub", "vfmul", "vfdiv", "vfmin", "vfmax", "vfsgnj", "vfsgnjn", "vfsgnjx", "vfmacc",
                         "vfnmsac", "vmfeq", "vmflt", "vmfle"])
        vd = rng.randrange(0, 32) if op.startswith("vmf") else self.dest(masked=masked)
        scalar = "fa0" if self.sew == 64 else "fa1"
        if rng.random() < 0.5:
            self.emit(f"{op}.vv v{vd}, v{self.group()}, v{self.group()}{masked}")
        elif op in ("vfmacc", "vfnmsac"):
            self.emit(f"{op}.vf v{vd}, {scalar}, v{self.group()}{masked}")
        else:
            self.emit(f"{op}.vf v{vd}, v{self.group()}, {scalar}{masked}")
        if rng.random() < 0.2:
            single = rng.choice(["vfsqrt.v", "vfclass.v", "vfcvt.xu.f.v", "vfcvt.x.f.v", "vfcvt.f.x.v", "vfrec7.v", "vfrsqrt7.v"])
            self.emit(f"{single} v{self.dest(masked=masked)}, v{self.group()}{masked}")
        if rng.random() < 0.1:
            self.emit("frflags t2")

    def gen_perm(self):
        rng = self.rng
        masked = self.mask()
        kind = rng.random()
        vd = self.dest(masked=masked)
        if kind < 0.15:
            op = rng.choice(["vslideup", "vslidedown"])
            if rng.random() < 0.3:
                self.emit(f"{op}.vi v{vd}, v{self.group()}, {rng.randrange(0, 32)}{masked}")
            else:
                self.emit(f"li t0, {rng.choice([0, 1, 3, self.vlmax() - 1, self.vlmax(), self.vlmax() + 1, rng.randrange(0, 600), 1 << 40])}")
                self.emit(f"{op}.vx v{vd}, v{self.group()}, t0{masked}")
        elif kind < 0.25:
            self.emit(f"li t0, {rng.randrange(-1000, 1000)}")
            self.emit(f"{rng.choice(['vslide1up', 'vslide1down'])}.vx v{vd}, v{self.group()}, t0{masked}")
        elif kind < 0.3:
            scalar = "fa0" if self.sew == 64 else "fa1"
            self.emit(f"{rng.choice(['vfslide1up', 'vfslide1down'])}.vf v{vd}, v{self.group()}, {scalar}{masked}")
        elif kind < 0.4:
            form = rng.randrange(4)
            if form == 0:
                self.emit(f"vrgather.vv v{vd}, v{self.group()}, v{self.group()}{masked}")
            elif form == 1:
                self.emit(f"li t0, {rng.choice([0, 1, self.vlmax() - 1, self.vlmax(), rng.randrange(0, 1 << 20)])}")
                self.emit(f"vrgather.vx v{vd}, v{self.group()}, t0{masked}")
            elif form == 2:
                self.emit(f"vrgather.vi v{vd}, v{self.group()}, {rng.randrange(0, 32)}{masked}")
            else:
                scale = 16 / self.sew
                self.emit(f"vrgatherei16.vv v{vd}, v{self.group()}, v{self.group(scale)}{masked}")
        elif kind < 0.45:
            self.emit(f"vcompress.vm v{vd}, v{self.group()}, v{rng.randrange(0, 32)}")
        elif kind < 0.6:
            op = rng.choice(["vredsum", "vredand", "vredor", "vredxor", "vredminu", "vredmin", "vredmaxu", "vredmax",
                             "vwredsum", "vwredsumu"])
            self.emit(f"{op}.vs v{rng.randrange(0, 32)}, v{self.group()}, v{rng.randrange(0, 32)}{masked}")
        elif kind < 0.67:
            op = rng.choice(["vfredusum", "vfredosum", "vfredmin", "vfredmax", "vfwredusum", "vfwredosum"])
            self.emit(f"{op}.vs v{rng.randrange(0, 32)}, v{self.group()}, v{rng.randrange(0, 32)}{masked}")
        elif kind < 0.75:
            op = rng.choice(["vcpop.m", "vfirst.m"])
            self.emit(f"{op} t2, v{rng.randrange(0, 32)}{masked}")
        elif kind < 0.85:
            op = rng.choice(["vmsbf.m", "vmsif.m", "vmsof.m"])
            self.emit(f"{op} v{rng.randrange(1, 32)}, v{rng.randrange(1, 32)}{masked}")
        else:
            choice = rng.randrange(6)
            if choice == 0:
                self.emit(f"vid.v v{vd}{masked}")
            elif choice == 1:
                self.emit(f"viota.m v{vd}, v{rng.randrange(1, 32)}{masked}")
            elif choice == 2:
                self.emit(f"vmv.x.s t2, v{rng.randrange(0, 32)}")
            elif choice == 3:
                self.emit(f"li t0, {rng.randrange(-(1 << 40), 1 << 40)}")
                self.emit(f"vmv.s.x v{rng.randrange(0, 32)}, t0")
            elif choice == 4:
                self.emit(f"vfmv.f.s fa2, v{rng.randrange(0, 32)}")
            else:
                self.emit(f"vfmv.s.f v{rng.randrange(0, 32)}, {'fa0' if self.sew == 64 else 'fa1'}")

    def gen_stride(self):
        rng = self.rng
        eew = rng.choice(SEWS)
        stride = rng.choice([0, eew // 8, -(eew // 8), 2 * eew // 8, 24, 40])
        area = rng.choice(["load", "store"])
        self.emit(f"li t1, {0x1000 + self.offset(0x1000, eew // 8)}")
        self.emit(f"add t1, {'s0' if area == 'load' else 's1'}, t1")
        self.emit(f"li t0, {stride}")
        reg = rng.randrange(8, 32, 8)
        if area == "store" and rng.random() < 0.6:
            self.emit(f"vsse{eew}.v v{reg}, (t1), t0{self.mask()}")
        else:
            self.emit(f"vlse{eew}.v v{reg}, (t1), t0{self.mask()}")

    def gen_idx(self):
        rng = self.rng
        eew = self.sew
        index = rng.randrange(16, 32, 8)
        if rng.random() < 0.2:
            self.emit(f"vmv.v.i v{index}, 0")
        else:
            # vid.v runs on the permutation unit; without it every index is the same
            if "perm" in self.classes:
                self.emit(f"vid.v v{index}")
            else:
                self.emit(f"vmv.v.i v{index}, {rng.randrange(0, 16)}")
            self.emit(f"vsll.vi v{index}, v{index}, {[0, 1, 2, 3][SEWS.index(eew)]}")
            if rng.random() < 0.5:
                self.emit(f"vrsub.vi v{index}, v{index}, 0")
                self.emit(f"li t0, {0xff if eew == 8 else 0x7f8}")
                self.emit(f"vand.vx v{index}, v{index}, t0")
        self.emit(f"addi t1, {rng.choice(['s0', 's1'])}, 256")
        op = rng.choice(["vluxei", "vloxei", "vsuxei", "vsoxei"])
        if op.startswith("vs"):
            self.emit("addi t1, s1, 256")
        fields = 1
        if "seg" in self.classes and rng.random() < 0.4:
            # the fields stay in v8 to v15, clear of the index group and the mask
            fields = rng.randrange(2, 8 // LMUL_REGS[self.lmul] + 1) if LMUL_REGS[self.lmul] < 8 else 1
        form = op if fields == 1 else f"{op[:4]}seg{fields}{op[4:]}"
        self.emit(f"{form}{eew}.v v8, (t1), v{index}{self.mask()}")

    def gen_seg(self):
        rng = self.rng
        fields = rng.randrange(2, 9)
        eew = rng.choice(SEWS)
        store = rng.random() < 0.5
        self.mem_address("store" if store else "load", 0x2000, eew // 8)
        reg = rng.randrange(0, 32 - fields)
        op = "vsseg" if store else "vlseg"
        self.emit(f"{op}{fields}e{eew}.v v{reg}, (t1){self.mask()}")

    def gen_fof(self):
        rng = self.rng
        eew = rng.choice(SEWS)
        before = rng.choice([0, 1, 5, 40]) * eew // 8
        self.emit(f"li t1, {NOACCESS_PAGE - before:#x}")
        self.label()
        self.emit(f"vle{eew}ff.v v{rng.randrange(8, 32, 8)}, (t1){self.mask()}")
        self.emit("csrr t2, vl")

    def gen_axi(self):
        rng = self.rng
        eew = rng.choice(SEWS)
        target = rng.choice(["s5", "s5", "s6", "s7"])
        store = rng.random() < 0.5
        self.emit(f"li t1, {self.offset(0x800, eew // 8)}")
        self.emit(f"add t1, {target}, t1")
        if target != "s5":
            self.label()
        kind = rng.random()
        reg = rng.randrange(8, 32, 8)
        if kind < 0.6:
            self.emit(f"{'vse' if store else 'vle'}{eew}.v v{reg}, (t1){self.mask()}")
        else:
            self.emit(f"li t0, {rng.choice([eew // 8, 3 * eew // 8, 0])}")
            self.emit(f"{'vsse' if store else 'vlse'}{eew}.v v{reg}, (t1), t0{self.mask()}")

    def gen_axihang(self):
        self.emit(f"li t1, {L2_HANG:#x}")
        self.label()
        self.emit(f"vle64.v v8, (t1)")
        if self.hang_released or self.rng.random() < 0.5:
            return
        self.hang_released = True
        # the target answers what it holds, and the program waits for STATUS.QUARANTINE to clear
        self.emit(f"li t5, {L2_HANG:#x}")
        self.emit(f"li t6, {TB_CTRL + 0x20:#x}")
        self.emit("sd t5, 0(t6)")
        self.emit(f"li t6, {TB_APB + 0x008:#x}")
        poll = self.label()
        self.emit("lwu t5, 0(t6)")
        self.emit("andi t5, t5, 1")
        self.emit(f"bnez t5, {poll}")

    # store sequences and segment accesses

    def faulting(self):
        return bool({"stecc", "wdog"} & set(self.classes))

    def set_exact(self, sew, lmul, avl):
        rng = self.rng
        self.emit(f"li t0, {avl}")
        self.emit(f"vsetvli a0, t0, e{sew}, {lmul}, {rng.choice(['ta', 'tu'])}, {rng.choice(['ma', 'mu'])}")
        self.sew, self.lmul, self.vill = sew, lmul, False

    def sequence_vtype(self, lmuls=("mf2", "m1", "m2", "m4", "m8")):
        rng = self.rng
        while True:
            sew, lmul = rng.choice(SEWS), rng.choice(lmuls)
            if not (LMUL_VALUE[lmul] < 1 and sew > 64 * LMUL_VALUE[lmul]):
                break
        vlmax = int(512 * LMUL_VALUE[lmul] // sew)
        avl = rng.choice([1, 2, 3, max(vlmax - 1, 1), vlmax, vlmax, rng.randrange(1, vlmax + 1)])
        self.set_exact(sew, lmul, avl)
        return sew, lmul, min(avl, vlmax)

    def store_window(self, low=0x800, high=0x2c00):
        return STORE_AREA + self.rng.randrange(low // 64, high // 64) * 64

    def sparse_mask(self, dense=0.15):
        pattern = 0 if self.rng.random() < dense else self.rng.choice(SPARSE_MASKS)
        self.emit(f"li a5, {PATTERN_AREA + 64 * pattern:#x}")
        self.emit("vlm.v v0, (a5)")

    def index_table(self, reg, index_eew, sew):
        rng = self.rng
        kinds = [0, 0, 1, 2, 3] + ([4] if sew <= 16 else []) + ([5] if sew == 8 else [])
        kind = rng.choice(kinds) if rng.random() < 0.95 else rng.randrange(INDEX_KINDS)
        table = INDEX_AREA + (SEWS.index(index_eew) * INDEX_KINDS + kind) * INDEX_TABLE
        self.emit(f"li a5, {table:#x}")
        self.emit(f"vle{index_eew}.v v{reg}, (a5)")

    def legal_eews(self, sew, lmul, fields=1):
        emuls = {eew: eew / sew * LMUL_VALUE[lmul] for eew in SEWS}
        return [eew for eew, emul in emuls.items() if 0.125 <= emul and max(1, emul) * fields <= 8]

    def store_op(self, window, previous, sew, lmul, vl, masked, index_eew):
        """One TCM store of the run at an offset next to or over the store before it; returns its span."""
        rng = self.rng
        kind = rng.random()
        eew = rng.choice(self.legal_eews(sew, lmul))
        fields = rng.randrange(2, 5)
        if kind >= 0.82 and index_eew:
            eew = sew
        elif kind >= 0.82:
            if self.legal_eews(sew, lmul, fields):
                eew = rng.choice(self.legal_eews(sew, lmul, fields))
            else:
                kind = 0
        elif 0.65 <= kind < 0.82:
            eew = 8
        size = eew // 8
        regs = max(1, int(eew / sew * LMUL_VALUE[lmul]))
        start, end = previous
        offset = rng.choice([start, end, start + 8, end - 8, start + size, rng.randrange(0, 256), start - 8])
        offset = max(0, min(offset, 1024)) // size * size
        mask = ", v0.t" if masked and rng.random() < 0.8 else ""
        self.emit(f"li a5, {window + offset:#x}")
        if 0.5 <= kind < 0.65:
            stride = rng.choice([size, 2 * size, 8, 24, -size, 0])
            self.emit(f"li a4, {stride}")
        self.label(resume=self.faulting())
        if kind < 0.5:
            self.emit(f"vse{eew}.v v{rng.randrange(8, 32, regs)}, (a5){mask}")
            return offset, offset + vl * size
        if kind < 0.65:
            self.emit(f"vsse{eew}.v v{rng.randrange(8, 32, regs)}, (a5), a4{mask}")
            return offset, offset + max(size, vl * stride)
        if kind < 0.72:
            self.emit(f"vsm.v v{rng.randrange(8, 32)}, (a5)")
            return offset, offset + (vl + 7) // 8
        if kind < 0.82:
            whole = rng.choice([1, 2, 4, 8])
            self.emit(f"vs{whole}r.v v{rng.randrange(8, 32, whole)}, (a5)")
            return offset, offset + 64 * whole
        if index_eew:
            op = rng.choice(["vsoxei", "vsuxei"])
            self.emit(f"{op}{index_eew}.v v{rng.randrange(8, 24, regs)}, (a5), v24{mask}")
            return offset, offset + 512
        self.emit(f"vsseg{fields}e{eew}.v v{rng.randrange(8, 33 - fields * regs, regs)}, (a5){mask}")
        return offset, offset + vl * fields * eew // 8

    def store_run(self, window):
        """Back-to-back TCM stores of mixed widths and masks on overlapping and adjacent words."""
        rng = self.rng
        sew, lmul, vl = self.sequence_vtype()
        index_eew = None
        if rng.random() < 0.3:
            eews = [eew for eew in self.legal_eews(sew, lmul) if eew / sew * LMUL_VALUE[lmul] <= 8]
            index_eew = rng.choice(eews)
            self.index_table(24, index_eew, sew)
        masked = rng.random() < 0.6
        if masked:
            self.sparse_mask(dense=0.3)
        span = (0, 0)
        first_vl = vl
        for _ in range(rng.randrange(2, 9)):
            if rng.random() < 0.15:
                # a new vl between stores, never above the first, so the index table loaded above
                # still covers every element
                vl = rng.choice([1, 2, max(first_vl - 1, 1), first_vl, rng.randrange(1, first_vl + 1)])
                self.emit(f"li t0, {vl}")
                self.emit(f"vsetvli a0, t0, e{sew}, {lmul}, ta, mu")
            span = self.store_op(window, span, sew, lmul, vl, masked, index_eew)

    def copy_loop(self, window):
        """A loop of loads and stores that moves 2 to 5 blocks, from the load area or inside the store area."""
        rng = self.rng
        sew, lmul, vl = self.sequence_vtype(("m1", "m2", "m4", "m8"))
        eews = self.legal_eews(sew, lmul)
        load_eew, store_eew = rng.choice(eews), rng.choice(eews)
        if rng.random() < 0.6:
            store_eew = load_eew
        masked = rng.random() < 0.3
        if masked:
            self.sparse_mask()
        mask = ", v0.t" if masked else ""
        if rng.random() < 0.5:
            source = LOAD_AREA + 0x800 + self.offset(0x1000, 64)
        else:
            source = window + rng.choice([8, -8, 64, -64, 256, 24])
        pairs = rng.choice([1, 1, 2])
        self.emit(f"li a2, {rng.randrange(2, 6 if pairs == 1 else 4)}")
        self.emit(f"li a3, {source:#x}")
        self.emit(f"li a4, {window:#x}")
        self.emit(f"slli a5, a0, {SEWS.index(load_eew)}")
        loop = self.label()
        for pair in range(pairs):
            reg = 8 + 8 * pair
            self.label(resume=self.faulting())
            self.emit(f"vle{load_eew}.v v{reg}, (a3){mask}")
            self.label(resume=self.faulting())
            self.emit(f"vse{store_eew}.v v{reg}, (a4){mask}")
            if pair + 1 < pairs:
                self.emit("add a3, a3, a5")
                self.emit("add a4, a4, a5")
        self.emit("add a3, a3, a5")
        self.emit("add a4, a4, a5")
        self.emit("addi a2, a2, -1")
        self.emit(f"bnez a2, {loop}")

    def store_load_store(self, window):
        """A store, a load of some of its words and a store over them again, the loaded data among them."""
        rng = self.rng
        sew, lmul, vl = self.sequence_vtype()
        eews = self.legal_eews(sew, lmul)
        masked = rng.random() < 0.5
        if masked:
            self.sparse_mask()
        first = None
        for step in range(rng.randrange(3, 6)):
            eew = rng.choice(eews)
            size = eew // 8
            regs = max(1, int(eew / sew * LMUL_VALUE[lmul]))
            offset = 0 if first is None else max(0, first + rng.choice([0, 0, 8, -8, size, 32, vl * size // 2]))
            offset = offset // size * size
            first = offset if first is None else first
            mask = ", v0.t" if masked and rng.random() < 0.7 else ""
            self.emit(f"li a5, {window + offset:#x}")
            self.label(resume=self.faulting())
            if step % 2:
                self.emit(f"vle{eew}.v v16, (a5){mask}")
            else:
                # half the stores after a load write the group it loaded
                reg = 16 if step and rng.random() < 0.5 else rng.randrange(8, 32, regs)
                self.emit(f"vse{eew}.v v{reg}, (a5){mask}")

    def scatter_after_stores(self, window):
        """Unit-stride stores followed by ordered and unordered scatters on the same words."""
        rng = self.rng
        sew, lmul, vl = self.sequence_vtype(("mf2", "m1", "m2", "m4"))
        index_eew = rng.choice([eew for eew in self.legal_eews(sew, lmul) if eew / sew * LMUL_VALUE[lmul] <= 8])
        self.index_table(24, index_eew, sew)
        masked = rng.random() < 0.5
        if masked:
            self.sparse_mask()
        regs = max(1, int(LMUL_VALUE[lmul]))
        for _ in range(rng.randrange(1, 4)):
            self.emit(f"li a5, {window + self.offset(256, 8):#x}")
            self.label(resume=self.faulting())
            self.emit(f"vse{sew}.v v{rng.randrange(8, 24, regs)}, (a5)")
        self.emit(f"li a5, {window:#x}")
        for _ in range(rng.randrange(1, 4)):
            op = rng.choice(["vsoxei", "vsuxei"])
            mask = ", v0.t" if masked and rng.random() < 0.8 else ""
            self.label(resume=self.faulting())
            self.emit(f"{op}{index_eew}.v v{rng.randrange(8, 24, regs)}, (a5), v24{mask}")
        if rng.random() < 0.5:
            self.emit(f"li a5, {window + self.offset(256, 8):#x}")
            self.label(resume=self.faulting())
            self.emit(f"vse{sew}.v v{rng.randrange(8, 24, regs)}, (a5)")

    def gen_stchain(self, window=None):
        window = window or self.store_window()
        kind = self.rng.random()
        if kind < 0.4:
            self.store_run(window)
        elif kind < 0.6:
            self.copy_loop(window)
        elif kind < 0.8:
            self.store_load_store(window)
        else:
            self.scatter_after_stores(window)

    def segment_vtype(self, fields, eew, indexed):
        """SEW and LMUL for a legal segment access of the given fields; the data EEW is SEW when indexed."""
        rng = self.rng
        for _ in range(20):
            sew = eew if indexed or rng.random() < 0.7 else rng.choice(SEWS)
            emul = rng.choice([0.125, 0.25, 0.5, 1, 1, 2, 2, 4])
            value = emul * sew / eew
            names = [name for name in LMULS if LMUL_VALUE[name] == value]
            if max(1, emul) * fields <= 8 and names and not (value < 1 and sew > 64 * value):
                return sew, names[0], emul
        return eew, "m1", 1

    def gen_segsp(self, window=None):
        """A segment access of 2 to 8 fields, mostly under a sparse mask, from a vstart inside vl or not."""
        rng = self.rng
        fields = rng.randrange(2, 9)
        eew = rng.choice(SEWS)
        form = rng.choice(["unit", "unit", "stride", "index", "index", "first"])
        # with a window of its own the access mostly stores there, and a load reads what the error
        # or budget sequence set up
        store = form != "first" and rng.random() < (0.7 if window else 0.5)
        sew, lmul, emul = self.segment_vtype(fields, eew, form == "index")
        data_eew = sew if form == "index" else eew
        regs = max(1, int(emul if form != "index" else LMUL_VALUE[lmul]))
        vlmax = int(512 * LMUL_VALUE[lmul] // sew)
        avl = rng.choice([1, 2, 3, max(vlmax - 1, 1), vlmax, vlmax, rng.randrange(1, vlmax + 1)])
        self.set_exact(sew, lmul, avl)
        vl = min(avl, vlmax)
        segment = fields * data_eew // 8
        index_eew = None
        if form == "index":
            eews = [e for e in SEWS if 0.125 <= e / sew * LMUL_VALUE[lmul] <= 8]
            index_eew = rng.choice(eews)
            self.index_table(24, index_eew, sew)
        masked = rng.random() < 0.75
        if masked:
            self.sparse_mask()

        # a PMP fault in the middle of a segment below the page without permissions
        fault = "pmp" in self.classes and form != "index" and rng.random() < 0.25
        if fault:
            first = rng.randrange(1, vl + 1)
            field = rng.randrange(1, fields)
            address = NOACCESS_PAGE - first * segment + field * data_eew // 8
        elif store or window or (form != "first" and rng.random() < 0.3):
            address = (window or self.store_window()) + self.offset(128, 8)
        elif form == "first":
            address = NOACCESS_PAGE - rng.choice([0, 1, 3, vl // 2 + 1]) * segment
        else:
            address = LOAD_AREA + 0x800 + self.offset(0x2000, 8)
        stride = rng.choice([segment, segment, segment + data_eew // 8, segment + 8, -segment, 2 * segment])
        if rng.random() < 0.05:
            stride = 0
        self.emit(f"li a5, {address:#x}")
        self.emit(f"li a4, {stride}")
        if rng.random() < 0.4:
            start = rng.choice([1, vl - 1, vl // 2, rng.randrange(0, vl + 3)])
            self.emit(f"li t0, {start}")
            self.emit("csrw vstart, t0")
        high = 24 - fields * regs
        reg = rng.randrange(regs, high + 1, regs)
        mask = ", v0.t" if masked else ""
        self.label(resume=self.faulting())
        if form == "unit":
            op = "vsseg" if store else "vlseg"
            self.emit(f"{op}{fields}e{eew}.v v{reg}, (a5){mask}")
        elif form == "stride":
            op = "vssseg" if store else "vlsseg"
            self.emit(f"{op}{fields}e{eew}.v v{reg}, (a5), a4{mask}")
        elif form == "index":
            op = rng.choice(["vsoxseg", "vsuxseg"] if store else ["vloxseg", "vluxseg"])
            self.emit(f"{op}{fields}ei{index_eew}.v v{reg}, (a5), v24{mask}")
        else:
            self.emit(f"vlseg{fields}e{eew}ff.v v{reg}, (a5){mask}")
            self.emit("csrr t2, vl")

    def long_store_run(self, window):
        """A store of 256 or 512 narrow elements that takes a bank slot per element, then stores chained behind it."""
        rng = self.rng
        sew, lmul = rng.choice([8, 16]), rng.choice(["m4", "m8"])
        vl = int(512 * LMUL_VALUE[lmul] // sew)
        self.set_exact(sew, lmul, vl)
        kind = rng.choice(["stride", "index", "segment"] if lmul == "m4" else ["stride", "index"])
        if kind == "index":
            self.index_table(24, sew, sew)
        masked = rng.random() < 0.3
        if masked:
            self.sparse_mask(dense=0.5)
        mask = ", v0.t" if masked else ""
        self.emit(f"li a5, {window:#x}")
        self.emit(f"li a4, {rng.choice([8, 2 * sew // 8])}")
        self.label(resume=self.faulting())
        if kind == "stride":
            self.emit(f"vsse{sew}.v v8, (a5), a4{mask}")
        elif kind == "index":
            self.emit(f"{rng.choice(['vsoxei', 'vsuxei'])}{sew}.v v8, (a5), v24{mask}")
        else:
            self.emit(f"vsseg2e{sew}.v v8, (a5){mask}")
        for _ in range(rng.randrange(1, 4)):
            self.emit(f"li a5, {window + self.offset(512, 8):#x}")
            self.label(resume=self.faulting())
            self.emit(f"vse{sew}.v v{rng.choice([8, 16])}, (a5)")

    def error_target(self, long_share):
        """Stores into a window of their own, for an injected error or a short budget."""
        rng = self.rng
        window = self.store_window()
        if rng.random() < long_share:
            return window, self.long_store_run
        choices = [name for name in ("stchain", "segsp") if name in self.classes] or ["stchain"]
        return window, getattr(self, "gen_" + rng.choice(choices))

    def gen_stecc(self):
        rng = self.rng
        window, target = self.error_target(0.3)
        # the words are written only after every store before them has drained, so that no earlier
        # write replaces an injected word
        self.emit("fence")
        for _ in range(rng.randrange(1, 5)):
            double = rng.random() < 0.8
            self.emit(f"li t0, {window + self.offset(256, 8):#x}")
            self.emit(f"li t1, {TB_CTRL + (0 if double else 8):#x}")
            self.emit("sd t0, 0(t1)")
        target(window)
        self.emit("fence")
        self.emit(f"li t1, {TB_CTRL + 0x10:#x}")
        self.emit("sd x0, 0(t1)")

    def gen_wdog(self):
        rng = self.rng
        window, target = self.error_target(0.6)
        # the harness dumps the registers at every fault with whole-register stores, which a budget
        # below about 24 cycles aborts in turn, so the budget stays at 32 or more
        self.emit(f"li t5, {rng.choice([32, 40, 48, 64, 96, 150])}")
        self.emit(f"li t6, {TB_APB + 0x014:#x}")
        self.emit("sw t5, 0(t6)")
        target(window)
        self.emit(f"li t5, {WDOG_BUDGET_RESET}")
        self.emit(f"li t6, {TB_APB + 0x014:#x}")
        self.emit("sw t5, 0(t6)")

    def sequence_data(self):
        """Mask patterns and index tables, placed right after the random TCM data."""
        rng = self.rng
        out = []
        for pattern in range(MASK_PATTERNS):
            if pattern < 12:
                bits = [set(range(512)), {0}, {511, 255, 127, 63}, {0, 31}, set(range(0, 512, 8)), set(range(0, 512, 17)),
                        set(range(3, 512, 4)), set(range(0, 512, 2)), {0, 1, 2, 3}, {5}, {0, 511, 63, 64}, set()][pattern]
            else:
                density = rng.choice([4, 8, 16, 32])
                bits = {bit for bit in range(512) if rng.randrange(density) == 0}
            value = sum(1 << bit for bit in bits)
            out.append("  .dword " + ", ".join(f"{(value >> (64 * i)) & ((1 << 64) - 1):#x}" for i in range(8)))
        directive = {8: ".byte", 16: ".half", 32: ".word", 64: ".dword"}
        for index_eew in SEWS:
            limit = 256 if index_eew == 8 else 512
            count = INDEX_TABLE * 8 // index_eew
            for kind in range(INDEX_KINDS):
                same = rng.randrange(0, limit // 8) * 8
                few = [rng.randrange(0, limit // 8) * 8 for _ in range(4)]
                values = []
                for i in range(count):
                    values.append([rng.randrange(0, limit // 8) * 8, same, i * 8 % limit, rng.choice(few),
                                   rng.randrange(0, limit // 2) * 2, rng.randrange(0, limit)][kind])
                for first in range(0, count, 16):
                    out.append(f"  {directive[index_eew]} " + ", ".join(str(v) for v in values[first:first + 16]))
        return out

    # unit-stride AXI bursts

    def gen_burst(self):
        self.burst_access(errors=False, odd="burstodd" in self.classes)

    def gen_burstodd(self):
        self.burst_access(errors=False, odd=True)

    def gen_bursterr(self):
        self.burst_access(errors=True, odd="burstodd" in self.classes)

    def burst_mask(self, vl):
        rng = self.rng
        kind = rng.choice(["random", "sparse", "runs", "first_empty", "last_only", "one", "none"])
        if kind == "random":
            return [rng.random() < 0.5 for _ in range(vl)]
        if kind == "sparse":
            return [rng.random() < 0.1 for _ in range(vl)]
        if kind == "runs":
            bits, value = [], rng.random() < 0.5
            while len(bits) < vl:
                bits += [value] * rng.randrange(1, 40)
                value = not value
            return bits[:vl]
        if kind == "first_empty":
            cut = rng.randrange(0, vl)
            return [i >= cut and rng.random() < 0.8 for i in range(vl)]
        if kind == "last_only":
            return [i == vl - 1 for i in range(vl)]
        if kind == "one":
            one = rng.randrange(0, vl)
            return [i == one for i in range(vl)]
        return [False] * vl

    def burst_access(self, errors, odd):
        rng = self.rng
        if len(self.windows) >= BURST_WINDOWS:
            return
        window = BURST_AREA + len(self.windows) * BURST_WINDOW
        eew = rng.choice(SEWS)
        size = eew // 8
        lmul = rng.choice(["m1", "m2", "m4", "m8", "m8"])
        vlmax = 512 * LMUL_REGS[lmul] // eew
        vl = rng.choice([1, 2, 3, rng.randrange(1, vlmax + 1), max(vlmax - 1, 1), vlmax, vlmax])
        store = rng.random() < 0.5
        span = vl * size
        # element groups start on a word unless odd
        align = size if odd else 8
        if rng.random() < 0.4:
            # the run crosses the 4 KiB boundary in the middle of the window
            base = window + 0x1000 - rng.randrange(1, max(span // align, 1) + 1) * align
        else:
            base = window + 0x800 + rng.randrange(0, 0x100 // align) * align
        masked = rng.random() < 0.6
        mask = self.burst_mask(vl) if masked else [True] * vl
        vstart = rng.randrange(0, vl) if rng.random() < 0.15 else 0
        active = [masked_on and i >= vstart for i, masked_on in enumerate(mask)]
        source, dest = rng.choice([(8, 16), (16, 24), (24, 8)])

        error = None
        if errors:
            block = (base + rng.randrange(0, span) * (rng.random() < 0.9)) & ~15
            error = (block, 16 * rng.randrange(1, 4), rng.choice(["slverr", "decerr"]))
        posted = store and rng.random() < 0.4
        self.windows.append({"base": window, "ar": [], "aw": [], "prefix": False, "region": error})

        self.emit(f"li t0, {vl}")
        self.emit(f"vsetvli a0, t0, e{eew}, {lmul}, {rng.choice(['ta', 'tu'])}, {rng.choice(['ma', 'mu'])}")
        self.sew, self.lmul, self.vill = eew, lmul, False
        self.emit(f"li t0, {rng.getrandbits(64):#x}")
        self.emit(f"vid.v v{source}")
        self.emit(f"vxor.vx v{source}, v{source}, t0")
        self.emit(f"li t6, {base:#x}")
        if not store and not errors:
            # data to read back, written from the word below the base by a store whose bursts are checked too
            words = min(((base + span + 7) >> 3) - (base >> 3), 64)
            self.emit(f"li t0, {words}")
            self.emit("vsetvli x0, t0, e64, m8, ta, ma")
            self.emit("li t0, -8")
            self.emit("and t0, t6, t0")
            self.emit(f"vse64.v v{source}, (t0)")
            self.emit(f"li t0, {vl}")
            self.emit(f"vsetvli a0, t0, e{eew}, {lmul}, {rng.choice(['ta', 'tu'])}, {rng.choice(['ma', 'mu'])}")
            self.windows[-1]["aw"] += self.burst_requests(base & ~7, 8, [True] * words, False)
        if posted:
            self.emit("li t5, 3")
            self.emit(f"li t4, {TB_APB + 0x004:#x}")
            self.emit("sw t5, 0(t4)")
        if errors:
            self.emit("li t5, 1")
            self.emit(f"li t4, {TB_APB + 0x020:#x}")
            self.emit("sw t5, 0(t4)")
        if masked:
            self.masks.append(mask)
            self.emit(f"la t5, burst_mask{len(self.masks) - 1}")
            self.emit("vlm.v v0, (t5)")
        if vstart:
            self.emit(f"csrwi vstart, {vstart}" if vstart < 32 else f"li t5, {vstart}")
            if vstart >= 32:
                self.emit("csrw vstart, t5")
        self.emit(f"{'vse' if store else 'vle'}{eew}.v v{source if store else dest}, (t6){', v0.t' if masked else ''}")

        requests = self.burst_requests(base, size, active, not store)
        fault = self.burst_fault(base, size, active, not store, error) if error else None
        if fault and store and not posted:
            requests = requests[:fault["burst"] + 1]
        if fault and (posted or not store):
            self.windows[-1]["prefix"] = True
        self.windows[-1]["aw" if store else "ar"] += requests
        if errors:
            self.burst_flog(fault, store, posted)
        if posted:
            self.emit("fence")
            self.emit("li t5, 2")
            self.emit(f"li t4, {TB_APB + 0x004:#x}")
            self.emit("sw t5, 0(t4)")

    @staticmethod
    def burst_words(base, size, active):
        """Active byte lanes of each word, by word address."""
        words = {}
        for i, on in enumerate(active):
            if on:
                for byte in range(base + i * size, base + (i + 1) * size):
                    words[byte & ~7] = words.get(byte & ~7, 0) | 1 << (byte & 7)
        return words

    @classmethod
    def burst_requests(cls, base, size, active, read):
        """Transfers of a unit-stride access by the burst rule, each (address, len, size, first word, last word)."""
        words = cls.burst_words(base, size, active)
        requests, run = [], []

        def close():
            while run:
                first_block = run[0] >> 4
                burst = [word for word in run if (word >> 4) - first_block < 8]
                del run[:len(burst)]
                if len(burst) == 1:
                    requests.append((burst[0], 0, 3, burst[0], burst[0]))
                else:
                    requests.append((burst[0], (burst[-1] >> 4) - first_block, 4, burst[0], burst[-1]))

        for word in sorted(words):
            lanes = words[word]
            if run and (word != run[-1] + 8 or word % 4096 == 0):
                close()
            if read and not (lanes & 0x0F and lanes & 0xF0):
                close()
                half = word + (4 if lanes & 0xF0 else 0)
                requests.append((half, 0, 2, word, word))
                continue
            run.append(word)
        close()
        return requests

    @classmethod
    def burst_fault(cls, base, size, active, read, error):
        """The faulting transfer, element and tval of an access into an error region, or None."""
        low, length, kind = error
        requests = cls.burst_requests(base, size, active, read)
        elements = [i for i, on in enumerate(active) if on]
        for index, (_, _, _, first, last) in enumerate(requests):
            hit = [word for word in range(first, last + 8, 8) if low <= word < low + length]
            if not hit:
                continue
            if read:
                element = min(i for i in elements if low <= base + i * size < low + length)
                inside = [i for i in elements if first <= base + i * size <= last + 7]
            else:
                inside = [i for i in elements if first <= base + i * size <= last + 7]
                element = inside[0]
            return {"burst": index, "element": element, "tval": base + element * size,
                    "source": 6 if kind == "slverr" else 7, "written": len(inside),
                    "after": len([i for i in elements if i >= element])}
        return None

    def burst_check(self, offset, expected, code, relation="bne"):
        self.emit(f"li t6, {TB_APB + offset:#x}")
        self.emit("lwu t5, 0(t6)")
        self.emit(f"li t4, {expected:#x}")
        self.emit(f"li a7, {code}")
        self.emit(f"{relation} t5, t4, burst_fail")

    def burst_flog(self, fault, store, posted):
        code = 100 + len(self.windows) * 8
        if not fault:
            self.burst_check(0x020, 0, code)
            return
        cause = 7 if store else 5
        self.burst_check(0x020, 1 | cause << 4 | fault["source"] << 8, code)
        self.burst_check(0x024, fault["element"], code + 1)
        self.burst_check(0x028, fault["tval"] & 0xFFFFFFFF, code + 2)
        self.burst_check(0x02C, fault["tval"] >> 32, code + 3)
        if not store:
            self.burst_check(0x030, 0, code + 4)
        elif not posted:
            self.burst_check(0x030, fault["written"], code + 4)
        else:
            self.burst_check(0x030, fault["written"], code + 4, "bltu")
            self.burst_check(0x030, fault["after"], code + 5, "bgtu")

    # strided, indexed and segment AXI accesses, quarantine refusals and watchdog budgets near a fault

    def new_label(self):
        self.labels += 1
        return f"f{self.labels}"

    def apb_write(self, offset, value):
        self.emit(f"li t5, {value:#x}")
        self.emit(f"li t4, {TB_APB + offset:#x}")
        self.emit("sw t5, 0(t4)")

    def status_check(self, offset, expected, relation="bne", mask=None):
        self.codes += 1
        self.emit(f"li t6, {TB_APB + offset:#x}")
        self.emit("lwu t5, 0(t6)")
        if mask is not None:
            self.emit(f"andi t5, t5, {mask}")
        self.emit(f"li t4, {expected:#x}")
        self.emit(f"li a7, {STATUS_CODES + self.codes}")
        self.emit(f"{relation} t5, t4, burst_fail")

    def clear_status(self):
        """The fault log, the error counters of ECC, bus and watchdog faults and every interrupt bit."""
        self.apb_write(APB_FLOG_INFO, 1)
        for cause in (5, 6, 7, 8, 9):
            self.apb_write(APB_ERRCNT + 4 * cause, 0)
        self.apb_write(APB_IRQ_STATUS, 0x3F)

    def wait_quarantine(self):
        self.emit(f"li t6, {TB_APB + APB_STATUS:#x}")
        poll = self.label()
        self.emit("lwu t5, 0(t6)")
        self.emit("andi t5, t5, 1")
        self.emit(f"bnez t5, {poll}")

    def new_window(self, reads=False, latency=None):
        if len(self.windows) >= BURST_WINDOWS:
            return None
        window = BURST_AREA + len(self.windows) * BURST_WINDOW
        self.windows.append({"base": window, "ar": [], "aw": [], "prefix": False, "region": None, "reads": reads,
                             "latency": latency})
        return window

    def scatter_plan(self, store, masks=True, errors=False):
        """Shape, addresses and active elements of one strided, indexed or segment access."""
        rng = self.rng
        form = rng.choice(["stride", "stride", "index", "index", "segunit", "segstride", "segindex"])
        fields = rng.randrange(2, 9) if form.startswith("seg") else 1
        indexed = form in ("index", "segindex")
        if indexed:
            shapes = [(sew, lmul) for sew in SEWS for lmul in (1, 2, 4, 8) if 64 // sew * lmul <= 8 and lmul * fields <= 8]
        else:
            shapes = [(sew, lmul) for sew in SEWS for lmul in (1, 2, 4, 8) if lmul * fields <= 8]
        sew, lmul = rng.choice(shapes)
        size = sew // 8
        segment = fields * size
        vlmax = 512 * lmul // sew
        vl = rng.choice([1, 2, 3, rng.randrange(1, vlmax + 1), rng.randrange(1, vlmax + 1), vlmax])
        stride, descending = segment, False
        if form in ("stride", "segstride"):
            stride = rng.choice([segment, segment, segment + size, 2 * segment, max(16, segment), -segment, -2 * segment] +
                                ([0] if form == "stride" and not errors else []))
        elif indexed:
            stride = 1 << (segment - 1).bit_length()
            stride *= rng.choice([1, 1, 2])
            descending = rng.random() < 0.4
        vl = max(1, min(vl, 0x1000 // max(abs(stride), segment)))
        vstart = rng.randrange(0, vl) if rng.random() < 0.15 else 0
        mask = self.burst_mask(vl) if masks and rng.random() < 0.5 else [True] * vl
        return {"form": form, "fields": fields, "sew": sew, "lmul": lmul, "size": size, "vl": vl, "stride": stride,
                "descending": descending, "vstart": vstart, "mask": mask, "store": store, "indexed": indexed,
                "active": [on and i >= vstart for i, on in enumerate(mask)], "mixed": None}

    def scatter_addresses(self, plan, axi_base, tcm_base=None):
        """Element and field addresses; a mixed indexed access sends the elements that a pattern picks to AXI."""
        rng = self.rng
        vl, size, stride = plan["vl"], plan["size"], plan["stride"]
        if tcm_base is not None and plan["indexed"]:
            pattern = rng.choice(["tcm_first", "axi_first", "alternate"])
            plan["mixed"] = (pattern, rng.randrange(0, vl), tcm_base)
        if stride < 0:
            axi_base += (vl - 1) * -stride
        plan["base"] = axi_base

        def on_axi(i):
            if not plan["mixed"]:
                return True
            pattern, split, _ = plan["mixed"]
            return {"tcm_first": i > split, "axi_first": i < split, "alternate": i % 2 == 1}[pattern]

        addresses = []
        for i in range(vl):
            if plan["form"] == "segunit":
                first = axi_base + i * plan["fields"] * size
            elif plan["indexed"]:
                step = (vl - 1 - i if plan["descending"] else i) * stride
                first = (axi_base if on_axi(i) else plan["mixed"][2]) + step
            else:
                first = axi_base + i * stride
            addresses.append([first + f * size for f in range(plan["fields"])])
        plan["addresses"] = addresses
        plan["transfers"] = [(i, f, addresses[i][f]) for i in range(vl) if plan["active"][i] for f in range(plan["fields"])
                             if not (TCM_BASE <= addresses[i][f] < TCM_BASE + 0x20000)]

    def scatter_emit(self, plan, data=True):
        """Index and data registers, mask and vstart, then the access itself at a new label."""
        rng = self.rng
        vl, sew, lmul, fields = plan["vl"], plan["sew"], plan["lmul"], plan["fields"]
        if plan["indexed"]:
            emul = 64 // sew * lmul
            self.emit(f"li t0, {vl}")
            self.emit(f"vsetvli x0, t0, e64, m{emul}, ta, mu")
            self.emit("vid.v v16")
            self.emit(f"vsll.vi v24, v16, {plan['stride'].bit_length() - 1}")
            if plan["descending"]:
                self.emit(f"li t0, {(vl - 1) * plan['stride']}")
                self.emit("vrsub.vx v24, v24, t0")
            first = plan["mixed"][2] if plan["mixed"] else plan["base"]
            self.emit(f"li t0, {first:#x}")
            self.emit("vadd.vx v24, v24, t0")
            if plan["mixed"]:
                pattern, split, tcm_base = plan["mixed"]
                if pattern == "alternate":
                    self.emit("vand.vi v16, v16, 1")
                    self.emit("vmsne.vi v0, v16, 0")
                else:
                    self.emit(f"li t0, {split}")
                    self.emit(f"{'vmsgtu' if pattern == 'tcm_first' else 'vmsltu'}.vx v0, v16, t0")
                self.emit(f"li t0, {plan['base'] - tcm_base:#x}")
                self.emit("vadd.vx v24, v24, t0, v0.t")
        self.emit(f"li t0, {vl}")
        self.emit(f"vsetvli x0, t0, e{sew}, m{lmul}, ta, mu")
        self.sew, self.lmul, self.vill = sew, f"m{lmul}", False
        if data and plan["store"]:
            for field in range(fields):
                reg = 8 + field * lmul
                self.emit("vid.v v%d" % reg)
                self.emit(f"li t0, {rng.getrandbits(64):#x}")
                self.emit(f"vxor.vx v{reg}, v{reg}, t0")
        masked = not all(plan["mask"])
        if masked:
            self.masks.append(plan["mask"])
            self.emit(f"la t5, burst_mask{len(self.masks) - 1}")
            self.emit("vlm.v v0, (t5)")
        self.emit(f"li a5, {0 if plan['indexed'] else plan['base']:#x}")
        self.emit(f"li a4, {plan['stride']}")
        if plan["vstart"]:
            self.emit(f"li t5, {plan['vstart']}")
            self.emit("csrw vstart, t5")
        mask = ", v0.t" if masked else ""
        segment = f"seg{fields}" if fields > 1 else ""
        kind = "s" if plan["store"] else "l"
        self.label()
        if plan["form"] in ("stride", "segstride"):
            self.emit(f"v{kind}s{segment}e{sew}.v v8, (a5), a4{mask}")
        elif plan["form"] == "segunit":
            self.emit(f"v{kind}{segment}e{sew}.v v8, (a5){mask}")
        else:
            order = rng.choice(["ox", "ux"])
            self.emit(f"v{kind}{order}{segment}ei64.v v8, (a5), v24{mask}")

    def scatter_fault(self, plan, kind):
        """An error region on the word of one AXI transfer, and the transfer that fails first."""
        rng = self.rng
        target = rng.choice(plan["transfers"][:4] + plan["transfers"])
        word = target[2] & ~7
        for index, (element, field, addr) in enumerate(plan["transfers"]):
            if word <= addr < word + 8:
                return (word, 8, kind), {"index": index, "element": element, "tval": addr,
                                          "source": 6 if kind == "slverr" else 7}
        return None, None

    def fault_log_check(self, fault, store, posted):
        if not fault:
            self.status_check(APB_FLOG_INFO, 0)
            return
        cause = 7 if store else 5
        self.status_check(APB_FLOG_INFO, 1 | cause << 4 | fault["source"] << 8)
        self.status_check(APB_FLOG_ELEM, fault["element"])
        self.status_check(APB_FLOG_ADDR_LO, fault["tval"] & 0xFFFFFFFF)
        self.status_check(APB_FLOG_ADDR_HI, fault["tval"] >> 32)
        if posted:
            self.status_check(APB_FLOG_WRITTEN, 7, "bgtu")
        else:
            self.status_check(APB_FLOG_WRITTEN, 0)

    def gen_axiscatter(self):
        rng = self.rng
        if rng.random() < 0.25:
            # unit-stride bursts with an error response on one of them, posted or precise, at a latency of their own
            self.burst_access(errors=rng.random() < 0.7, odd=rng.random() < 0.3)
            if self.windows:
                self.windows[-1]["latency"] = rng.choice([(1, 3), (2, 12), (10, 40), (30, 80)])
            self.wait_quarantine()
            return
        store = rng.random() < 0.7
        errors = rng.random() < 0.5
        latency = rng.choice([(1, 3), (2, 12), (10, 40), (30, 80)])
        window = self.new_window(latency=latency)
        if window is None:
            return
        plan = self.scatter_plan(store, errors=errors)
        mixed = plan["indexed"] and rng.random() < 0.6
        tcm = MIX_AREA + (len(self.windows) % 7) * 0x1000 if mixed else None
        axi = window + 0x800 + self.offset(0x100, plan["size"])
        if not store and not errors and not mixed:
            axi = L2_OKAY + self.offset(0x200, plan["size"])
            self.windows[-1]["base"] = None
        self.scatter_addresses(plan, axi, tcm)
        if not plan["transfers"]:
            errors = False
        fault = None
        if errors:
            region, fault = self.scatter_fault(plan, rng.choice(["slverr", "decerr"]))
            self.windows[-1]["region"] = region
        posted = store and rng.random() < 0.5

        self.clear_status()
        self.apb_write(APB_CTRL, CTRL_POSTED if posted else CTRL_PRECISE)
        if store:
            requests = [(addr, 0, plan["size"].bit_length() - 1, 0, 0) for _, _, addr in plan["transfers"]]
            if fault and not posted:
                requests = requests[:fault["index"] + 1]
            self.windows[-1]["prefix"] = bool(fault and posted)
            self.windows[-1]["aw"] += requests
            # the harness turns POSTED_WRITES over at one of the store's write addresses, which must not
            # change the mode the store took at its first AXI element
            if requests and rng.random() < 0.7:
                sent = requests[:fault["index"] + 1] if fault else requests
                trigger = rng.choice(sent[:2] + sent)[0]
                self.triggers.append(f"apb_on aw {trigger:#x} {APB_CTRL:#x} {CTRL_PRECISE if posted else CTRL_POSTED:#x}")
        self.scatter_emit(plan)
        if fault:
            self.wait_quarantine()
        self.fault_log_check(fault, store, posted)
        self.status_check(APB_ERRCNT + 4 * 8, 0)
        self.status_check(APB_ERRCNT + 4 * 9, 0)
        if fault:
            self.status_check(APB_ERRCNT + 4 * fault["source"], 0, "beq")
            self.status_check(APB_ERRCNT + 4 * (13 - fault["source"]), 0)
            self.status_check(APB_IRQ_STATUS, IRQ_AXI_ERROR, mask=IRQ_BUS)
        else:
            self.status_check(APB_ERRCNT + 4 * 6, 0)
            self.status_check(APB_ERRCNT + 4 * 7, 0)
            self.status_check(APB_IRQ_STATUS, 0, mask=IRQ_BUS)
        self.apb_write(APB_CTRL, CTRL_PRECISE)

    def gen_quarantine(self):
        """A read or write that times out on a hung target, accesses refused in the quarantine that follows
        while the target is released at a random moment, and the same accesses again once it has ended."""
        rng = self.rng
        if self.quarantines >= 64 or len(self.windows) + 8 > BURST_WINDOWS:
            return
        hung = QUARANTINE_AREA + self.quarantines * 0x1000
        self.quarantines += 1
        self.hung_regions.append(hung)
        self.apb_write(APB_AXI_TIMEOUT, rng.choice([40, 64, 100, 200]))
        self.clear_status()
        vl = rng.choice([1, 2, 4, 8])
        store = rng.random() < 0.4
        self.emit(f"li t0, {vl}")
        self.emit("vsetvli x0, t0, e64, m1, ta, mu")
        self.sew, self.lmul, self.vill = 64, "m1", False
        self.emit(f"li a5, {hung:#x}")
        self.label()
        self.emit(f"{'vse64' if store else 'vle64'}.v v8, (a5)")
        self.status_check(APB_FLOG_INFO, 1 | (7 if store else 5) << 4 | 8 << 8)
        self.status_check(APB_FLOG_ELEM, 0)
        self.status_check(APB_FLOG_ADDR_LO, hung & 0xFFFFFFFF)
        self.status_check(APB_ERRCNT + 4 * 8, 0, "beq")
        self.status_check(APB_IRQ_STATUS, IRQ_AXI_TIMEOUT, mask=IRQ_AXI_TIMEOUT)
        self.status_check(APB_STATUS, 1, mask=1)

        # the target answers a random time after this write, possibly while a refused access is in flight
        self.clear_status()
        delay = rng.choice([0, 20, 60, 100, 150, 250, 400, rng.randrange(0, 600)])
        self.emit(f"li t5, {hung | delay << 48:#x}")
        self.emit(f"li t4, {TB_CTRL + 0x88:#x}")
        self.emit("sd t5, 0(t4)")
        plans = []
        for _ in range(rng.randrange(1, 4)):
            store = rng.random() < 0.6
            plan = self.scatter_plan(store, masks=False)
            window = self.new_window()
            mixed = plan["indexed"] and rng.random() < 0.5
            tcm = MIX_AREA + (len(self.windows) % 7) * 0x1000 if mixed else None
            self.scatter_addresses(plan, window + 0x800, tcm)
            self.windows[-1]["aw"] += [(addr, 0, plan["size"].bit_length() - 1, 0, 0) for _, _, addr in plan["transfers"]] if store else []
            self.windows[-1]["prefix"] = True
            plans.append((plan, mixed))
            self.scatter_emit(plan)

            # refused or not, depending on when the target answered; a refusal writes nothing
            done = self.new_label()
            self.emit(f"li t6, {TB_APB + APB_FLOG_INFO:#x}")
            self.emit("lwu t5, 0(t6)")
            self.emit(f"beqz t5, {done}")
            self.status_check(APB_FLOG_INFO, 1 | (7 if store else 5) << 4 | 10 << 8)
            self.status_check(APB_FLOG_WRITTEN, 0)
            self.emit(f"{done}:")
            self.apb_write(APB_FLOG_INFO, 1)
        for cause in (6, 7, 8, 9):
            self.status_check(APB_ERRCNT + 4 * cause, 0)
        self.status_check(APB_IRQ_STATUS, 0, mask=IRQ_WATCHDOG | IRQ_AXI_TIMEOUT)
        self.wait_quarantine()

        # the same accesses on fresh windows complete
        for plan, mixed in plans:
            window = self.new_window()
            tcm = MIX_AREA + (len(self.windows) % 7) * 0x1000 if mixed else None
            self.scatter_addresses(plan, window + 0x800, tcm)
            if plan["store"]:
                self.windows[-1]["aw"] += [(addr, 0, plan["size"].bit_length() - 1, 0, 0) for _, _, addr in plan["transfers"]]
            self.scatter_emit(plan)
        self.status_check(APB_FLOG_INFO, 0)
        self.apb_write(APB_AXI_TIMEOUT, 1024)

    def gen_wdogecc(self):
        """One access run under a sweep of watchdog budgets around the moment its double-bit error or AXI error
        response ends it, each run checking that the abort and the fault count only as what was reported."""
        rng = self.rng
        variant = rng.choice(["tcm_load", "tcm_store", "axi_load"])
        iterations, step = rng.randrange(6, 13), rng.choice([1, 1, 2, 3])
        if variant == "axi_load":
            latency = rng.randrange(48, 150)
            window = self.new_window(latency=(latency, latency))
            if window is None:
                return
            sew, vl = 64, rng.randrange(4, 65)
            base = window + 0x800
            element = rng.randrange(1, vl)
            self.windows[-1]["region"] = ((base + element * 8) & ~15, 16, "slverr")
            start = max(40, latency - iterations * step // 2 + rng.randrange(-4, 8))
        else:
            sew, vl = rng.choice([8, 16]), rng.randrange(96, 449)
            base = (ECC_AREA if variant == "tcm_load" else self.store_window(0x800, 0x800 + 0x40)) + self.offset(0x100, 8)
            element = rng.randrange(40, vl)
            start = max(40, element + rng.randrange(-10, 14) - iterations * step // 2)
        loop = self.new_label()
        self.emit(f"li s8, {start}")
        self.emit(f"li s9, {iterations}")
        self.emit(f"{loop}:")
        self.clear_status()
        if variant != "axi_load":
            self.emit(f"li t0, {base + element * 8:#x}")
            self.emit(f"li t1, {TB_CTRL:#x}")
            self.emit("sd t0, 0(t1)")
        self.emit(f"li t0, {vl}")
        self.emit(f"vsetvli x0, t0, e{sew}, m8, ta, mu")
        self.sew, self.lmul, self.vill = sew, "m8", False
        self.emit(f"li a5, {base:#x}")
        self.emit("li a4, 8")
        self.emit(f"li t4, {TB_APB + APB_WDOG_BUDGET:#x}")
        self.emit("sw s8, 0(t4)")
        self.label()
        if variant == "tcm_store":
            self.emit(f"vsse{sew}.v v8, (a5), a4")
        elif variant == "tcm_load":
            self.emit(f"vlse{sew}.v v8, (a5), a4")
        else:
            self.emit(f"{rng.choice(['vle64.v v8, (a5)', 'vlse64.v v8, (a5), a4'])}")
        self.apb_write(APB_WDOG_BUDGET, WDOG_BUDGET_RESET)
        self.wait_quarantine()

        # an abort reports tval 0 with source 9 and counts once; a fault's own report counts no abort
        fault, other, done = self.new_label(), self.new_label(), self.new_label()
        self.emit(f"li t6, {TB_APB:#x}")
        self.emit(f"lwu t0, {APB_FLOG_INFO}(t6)")
        self.emit(f"lwu t1, {APB_ERRCNT + 4 * 9}(t6)")
        self.emit(f"lwu t2, {APB_IRQ_STATUS}(t6)")
        self.emit("andi t2, t2, 1")
        self.emit("andi t3, t0, 1")
        self.codes += 1
        self.emit(f"li a7, {STATUS_CODES + self.codes}")
        self.emit(f"bnez t3, {fault}")
        self.emit("bne t1, t2, burst_fail")
        self.emit(f"j {done}")
        self.emit(f"{fault}:")
        self.emit("srli t0, t0, 8")
        self.emit("andi t0, t0, 15")
        self.emit("li t3, 9")
        self.emit(f"bne t0, t3, {other}")
        self.codes += 1
        self.emit(f"li a7, {STATUS_CODES + self.codes}")
        self.emit("li t3, 1")
        self.emit("bne t1, t3, burst_fail")
        self.emit("bne t2, t3, burst_fail")
        self.emit(f"lwu t0, {APB_FLOG_ADDR_LO}(t6)")
        self.emit("bnez t0, burst_fail")
        self.emit(f"lwu t0, {APB_FLOG_ADDR_HI}(t6)")
        self.emit("bnez t0, burst_fail")
        self.emit(f"j {done}")
        self.emit(f"{other}:")
        self.codes += 1
        self.emit(f"li a7, {STATUS_CODES + self.codes}")
        self.emit("bnez t1, burst_fail")
        self.emit("bnez t2, burst_fail")
        self.emit(f"{done}:")
        self.emit(f"addi s8, s8, {step}")
        self.emit("addi s9, s9, -1")
        self.emit(f"bnez s9, {loop}")
        self.emit(f"li t1, {TB_CTRL + 0x10:#x}")
        self.emit("sd x0, 0(t1)")

    # loads from AXI cut by a bus fault while many of their reads are queued

    def cut_plan(self, form):
        """Shape and stride of one load, weighted toward long vl."""
        rng = self.rng
        fields = rng.randrange(2, 9) if form.startswith("seg") else 1
        shapes = [(sew, lmul) for sew in SEWS for lmul in (1, 2, 4, 8) if lmul * fields <= 8]
        if rng.random() < 0.7:
            sew, lmul = rng.choices(shapes, [512 * lmul // sew for sew, lmul in shapes])[0]
        else:
            sew, lmul = rng.choice(shapes)
        size = sew // 8
        segment = fields * size
        vlmax = 512 * lmul // sew
        vl = rng.choice([vlmax, vlmax, vlmax - 1, rng.randrange(vlmax // 2, vlmax + 1), rng.randrange(1, vlmax + 1)])
        plan = {"form": form, "fields": fields, "indexed": form in ("ordered", "unordered", "segindex"), "sew": sew,
                "lmul": lmul, "size": size, "segment": segment, "stride": segment, "index_eew": None, "step": 0,
                "descending": False}
        if form in ("stride", "segstride"):
            stride = rng.choice([segment, segment, 2 * segment, segment + size, max(8, segment), 3 * segment, -segment,
                                 -2 * segment])
            plan["stride"] = stride
            vl = max(1, min(vl, (0x3000 - segment) // abs(stride) + 1))
        elif plan["indexed"]:
            plan["index_eew"] = rng.choice([eew for eew in SEWS if 0.125 <= eew / sew * lmul <= 8])
            plan["step"] = (1 << (segment - 1).bit_length()) * rng.choice([1, 1, 2])
            plan["descending"] = rng.random() < 0.4
        plan["vl"] = vl
        return plan

    @staticmethod
    def cut_offsets(plan):
        """Index values as vid, vsll, vrsub and vand leave them at the index EEW."""
        modulus = 1 << plan["index_eew"]
        limit = min(modulus, 0x2000)
        offsets = []
        for i in range(plan["vl"]):
            value = i % modulus * plan["step"] % modulus
            if plan["descending"]:
                value = ((plan["vl"] - 1) * plan["step"] - value) % modulus
            offsets.append(value & (limit - 1))
        return offsets, limit

    def cut_addresses(self, plan, window):
        rng = self.rng
        vl, size, stride, form = plan["vl"], plan["size"], plan["stride"], plan["form"]
        if plan["indexed"]:
            base = window + 0x800
            firsts = [base + offset for offset in self.cut_offsets(plan)[0]]
        elif form in ("stride", "segstride"):
            base = window + 0x800 + (vl - 1) * max(-stride, 0)
            firsts = [base + i * stride for i in range(vl)]
        else:
            span = vl * plan["segment"]
            if rng.random() < 0.3:
                # the run crosses a 4 KiB boundary
                base = window + 0x1000 - rng.randrange(1, span // size + 1) * size
            else:
                base = window + 0x800 + self.offset(0x100, size)
            firsts = [base + i * plan["segment"] for i in range(vl)]
        plan["base"] = base
        plan["addresses"] = [[first + f * size for f in range(plan["fields"])] for first in firsts]

    def cut_region(self, plan, active, target, kind):
        """The error or hung range on one transfer of the target element, and the first active element it hits."""
        size = plan["size"]
        addr = plan["addresses"][target][self.rng.randrange(plan["fields"])]
        if plan["form"] in ("unit", "fof0", "foflater"):
            region = (addr & ~15, 16, "hang" if kind == "timeout" else kind)
            if kind == "timeout":
                # a burst hangs as a whole, so the hung range starts at its address and covers its words
                for start, _, _, first, last in self.burst_requests(plan["base"], size, active, True):
                    if first <= addr <= last + 7:
                        region = (start, last + 8 - start, "hang")
        else:
            region = (addr & ~7, 8, "hang" if kind == "timeout" else kind)
        low, length, _ = region
        for i, on in enumerate(active):
            if on and any(low <= field + b < low + length for field in plan["addresses"][i] for b in range(size)):
                return region, i
        return region, target

    def cut_fill(self, plan, active):
        """Random words under the first KiB the load reads, stored by the core straight into the bus target."""
        touched = [addr for i, on in enumerate(active) if on for addr in plan["addresses"][i]]
        low = min(touched) & ~7
        high = min(max(touched) + plan["size"], low + 0x400)
        loop = self.new_label()
        self.emit(f"li t1, {low:#x}")
        self.emit(f"li t2, {high:#x}")
        self.emit(f"li t0, {self.rng.getrandbits(64):#x}")
        self.emit("li t3, 0x9e3779b97f4a7c15")
        self.emit(f"{loop}:")
        self.emit("sd t0, 0(t1)")
        self.emit("mul t0, t0, t3")
        self.emit("srli t4, t0, 29")
        self.emit("xor t0, t0, t4")
        self.emit("addi t1, t1, 8")
        self.emit(f"bltu t1, t2, {loop}")

    def cut_quarantine(self):
        """A unit-stride load whose first burst fails at the program's latency while its later bursts wait on a
        slow target, so the port stays in quarantine for several hundred cycles after the trap."""
        window = self.new_window(latency=(600, 900))
        base = window + 0x800
        self.latency_spans.append((base, 128, self.cut_latency, self.cut_latency))
        self.windows[-1]["region"] = (base, 16, "slverr")
        self.emit("li t0, 64")
        self.emit("vsetvli x0, t0, e64, m8, ta, mu")
        self.sew, self.lmul, self.vill = 64, "m8", False
        self.emit(f"li a5, {base:#x}")
        self.label()
        self.emit("vle64.v v8, (a5)")
        self.status_check(APB_FLOG_INFO, 1 | 5 << 4 | 6 << 8)
        self.apb_write(APB_FLOG_INFO, 1)
        self.apb_write(APB_ERRCNT + 4 * 6, 0)
        self.apb_write(APB_IRQ_STATUS, 0x3F)

    def cut_older_access(self):
        """A clean AXI load or store just ahead of the cut load, whose reads or write bursts may still be out when
        the cut load's fault is detected; returns whether it set posted writes."""
        rng = self.rng
        window = self.new_window(latency=(self.cut_latency, self.cut_latency))
        shape = rng.choice(["vle64", "vlse64", "vlse8", "vse64", "vse64"])
        posted = shape == "vse64" and rng.random() < 0.5
        if posted:
            self.apb_write(APB_CTRL, CTRL_POSTED)
        narrow = shape == "vlse8"
        self.emit(f"li t0, {256 if narrow else 64}")
        self.emit(f"vsetvli x0, t0, e{8 if narrow else 64}, m{4 if narrow else 8}, ta, mu")
        self.emit(f"li t1, {window + 0x800:#x}")
        self.emit(f"li t3, {16 if shape == 'vlse64' else 1}")
        if shape == "vse64":
            self.windows[-1]["aw"] += self.burst_requests(window + 0x800, 8, [True] * 64, False)
            self.emit("vse64.v v16, (t1)")
        elif shape == "vle64":
            self.emit("vle64.v v16, (t1)")
        else:
            self.emit(f"{shape}.v v16, (t1), t3")
        return posted

    def gen_axicutchain(self):
        self.gen_axicut(older_access=True)

    def gen_axicut(self, older_access=False):
        rng = self.rng
        if len(self.windows) + (3 if older_access else 2) > BURST_WINDOWS:
            return
        if self.cut_latency is None:
            self.cut_latency = rng.randrange(8, 31)
        form = rng.choice(CUT_FORMS)
        kind = rng.choice(list(CUT_KINDS))
        plan = self.cut_plan(form)
        vl, sew, lmul, fields = plan["vl"], plan["sew"], plan["lmul"], plan["fields"]
        if form == "foflater" and vl < 2:
            form = plan["form"] = "fof0"
        if older_access and kind == "refusal":
            # the older access would be refused as well, and end before the cut load reaches the bus
            kind = rng.choice(["slverr", "decerr", "timeout"])

        # active elements and the one that faults
        mask = self.burst_mask(vl) if rng.random() < 0.35 else [True] * vl
        vstart = rng.randrange(1, vl) if vl > 1 and not form.startswith("fof") and rng.random() < 0.1 else 0
        if form == "fof0" or not any(mask[vstart:]):
            mask[0], vstart = True, 0
        listed = [i for i in range(vstart, vl) if mask[i]]
        target = listed[0] if rng.random() < 0.5 else rng.choice(listed)
        if form == "foflater":
            target = rng.randrange(1, vl)
        elif form == "fof0":
            target = 0
        if kind == "refusal":
            # a refusal lands on the first active element, so the elements before the target are masked off or
            # below vstart
            if target > listed[0] or form == "foflater":
                if form.startswith("fof") or rng.random() < 0.5:
                    mask = [on and i >= target for i, on in enumerate(mask)]
                    mask[target] = True
                else:
                    vstart = target
        if target >= vstart:
            mask[target] = True
        active = [on and i >= vstart for i, on in enumerate(mask)]

        window = self.new_window(latency=(self.cut_latency, self.cut_latency))
        entry = self.windows[-1]
        self.cut_addresses(plan, window)
        element = target
        if kind != "refusal":
            region, element = self.cut_region(plan, active, target, kind)
            if form == "foflater" and element == 0:
                mask[0] = active[0] = False
                region, element = self.cut_region(plan, active, target, kind)
            entry["region"] = region
        trapped = not form.startswith("fof") or element == 0

        # data and mask, then the load that opens the quarantine for a refusal; the mask is read from AXI
        # space, so it is loaded before the quarantine
        self.cut_fill(plan, active)
        self.clear_status()
        tail, policy = rng.choice(["ta", "tu"]), rng.choice(["ma", "mu"])
        masked = not all(mask)
        if masked:
            self.masks.append(mask)
            self.emit(f"li t0, {vl}")
            self.emit(f"vsetvli x0, t0, e{sew}, m{lmul}, {tail}, {policy}")
            self.emit(f"la t5, burst_mask{len(self.masks) - 1}")
            self.emit("vlm.v v0, (t5)")
        if kind == "refusal":
            self.cut_quarantine()
        elif kind == "timeout":
            self.apb_write(APB_AXI_TIMEOUT, rng.choice([40, 64, 100, 160]))

        # index register, vtype and an older instruction that may still run at detection
        if plan["indexed"]:
            emul = plan["index_eew"] * lmul / sew
            name = {0.125: "mf8", 0.25: "mf4", 0.5: "mf2"}.get(emul, f"m{int(emul)}")
            self.emit(f"li t0, {vl}")
            self.emit(f"vsetvli x0, t0, e{plan['index_eew']}, {name}, ta, mu")
            self.emit("vid.v v24")
            if plan["step"] > 1:
                self.emit(f"vsll.vi v24, v24, {plan['step'].bit_length() - 1}")
            if plan["descending"]:
                self.emit(f"li t0, {(vl - 1) * plan['step']}")
                self.emit("vrsub.vx v24, v24, t0")
            self.emit(f"li t0, {self.cut_offsets(plan)[1] - 1}")
            self.emit("vand.vx v24, v24, t0")
        self.emit(f"li t0, {vl}")
        self.emit(f"vsetvli x0, t0, e{sew}, m{lmul}, {tail}, {policy}")
        self.sew, self.lmul, self.vill = sew, f"m{lmul}", False
        if kind == "refusal":
            self.status_check(APB_STATUS, 1, mask=1)
        if rng.random() < 0.3:
            self.emit("vfredosum.vs v1, v16, v2" if sew >= 32 and rng.random() < 0.5 else "vdivu.vv v16, v16, v16")
        posted = False
        if older_access:
            posted = self.cut_older_access()
            self.emit(f"li t0, {vl}")
            self.emit(f"vsetvli x0, t0, e{sew}, m{lmul}, {tail}, {policy}")
        self.emit(f"li a5, {plan['base']:#x}")
        self.emit(f"li a4, {plan['stride']}")
        if vstart:
            self.emit(f"li t5, {vstart}")
            self.emit("csrw vstart, t5")

        # the load
        suffix = ", v0.t" if masked else ""
        segment = f"seg{fields}" if fields > 1 else ""
        self.label()
        if form in ("stride", "segstride"):
            self.emit(f"vls{segment}e{sew}.v v8, (a5), a4{suffix}")
        elif plan["indexed"]:
            order = "ox" if form == "ordered" else rng.choice(["ox", "ux"]) if form == "segindex" else "ux"
            self.emit(f"vl{order}{segment}ei{plan['index_eew']}.v v8, (a5), v24{suffix}")
        elif form.startswith("fof"):
            self.emit(f"vle{sew}ff.v v8, (a5){suffix}")
            self.emit("csrr t2, vl")
        else:
            self.emit(f"vl{segment}e{sew}.v v8, (a5){suffix}")

        # the hung target answers once the load has ended
        if kind == "timeout":
            self.emit(f"li t5, {entry['region'][0]:#x}")
            self.emit(f"li t6, {TB_CTRL + 0x20:#x}")
            self.emit("sd t5, 0(t6)")
        self.wait_quarantine()
        if kind == "timeout":
            self.apb_write(APB_AXI_TIMEOUT, 1024)
        if posted:
            self.apb_write(APB_CTRL, CTRL_PRECISE)

        # the fault log names the cut, and a refusal counts no error
        source = CUT_KINDS[kind]
        self.status_check(APB_FLOG_INFO, 1 | 5 << 4 | source << 8 if trapped else 0)
        if kind == "refusal":
            for cause in (6, 7, 8):
                self.status_check(APB_ERRCNT + 4 * cause, 0)
        else:
            self.status_check(APB_ERRCNT + 4 * source, 0, "beq")
        self.status_check(APB_ERRCNT + 4 * 9, 0)

    # program

    def body(self):
        rng = self.rng
        weights = {name: 1.0 for name in self.classes}
        weights.update({c: w for c, w in {"int": 4, "mem": 3, "vtype": 1.5, "fixed": 2, "mask": 1.5, "illegal": 0.5,
                                            "misalign": 0.4, "pmp": 0.6, "ecc": 0.4, "axihang": 0.05,
                                            "stchain": 4, "segsp": 4, "stecc": 0.6, "wdog": 0.6,
                                            "axiscatter": 4, "quarantine": 0.5, "wdogecc": 0.5, "axicut": 4,
                                            "axicutchain": 4}.items()
                        if c in self.classes})
        names = list(weights)
        self.set_vtype(reserved=0)
        if SEQUENCE_CLASSES & set(self.classes):
            # random data in the groups that the store sequences write out
            self.emit(f"li a5, {LOAD_AREA + 0x1000:#x}")
            for reg in (8, 16, 24):
                self.emit(f"vl8re64.v v{reg}, (a5)")
                self.emit("addi a5, a5, 512")
        for _ in range(self.length):
            choice = rng.choices(names, [weights[n] for n in names])[0]
            if choice == "vtype" or (self.vill and rng.random() < 0.7):
                self.set_vtype()
                if choice == "vtype":
                    continue
            getattr(self, "gen_" + choice)()

    def render(self, seed):
        out = []
        emit = out.append
        emit(f"# seed {seed} classes {','.join(self.classes)} length {self.length}")
        emit("  .section .text.init")
        emit("  .globl _start")
        emit("_start:")
        emit("  la t0, trap_handler")
        emit("  csrw mtvec, t0")
        emit("  li t0, 0x6600")
        emit("  csrs mstatus, t0")
        emit("  csrwi fcsr, 0")
        for reg in range(1, 32):
            if reg not in (5,):
                emit(f"  li x{reg}, 0")
        # Spike reads an FP register that was never written as a NaN, as its reset value is not
        # NaN-boxed to its internal 128 bits
        for reg in range(32):
            emit(f"  fmv.d.x f{reg}, x0")
        if self.pmp:
            # region 0 no access, region 1 read only, region 7 the rest; the body runs in U mode
            emit(f"  li t0, {(NOACCESS_PAGE >> 2) | 0x1ff:#x}")
            emit("  csrw pmpaddr0, t0")
            emit(f"  li t0, {(READONLY_PAGE >> 2) | 0x1ff:#x}")
            emit("  csrw pmpaddr1, t0")
            emit("  li t0, -1")
            emit("  csrw pmpaddr7, t0")
            emit("  li t0, 0x1f00000000001918")
            emit("  csrw pmpcfg0, t0")
            emit("  li t0, 0x1800")
            emit("  csrc mstatus, t0")
            emit("  la t0, body")
            emit("  csrw mepc, t0")
            emit("  mret")
        emit("body:")
        emit(f"  li s0, {LOAD_AREA:#x}")
        emit(f"  li s1, {STORE_AREA:#x}")
        emit(f"  li s2, {NOACCESS_PAGE:#x}")
        emit(f"  li s3, {READONLY_PAGE:#x}")
        emit(f"  li s4, {ECC_AREA:#x}")
        emit(f"  li s5, {L2_OKAY:#x}")
        emit(f"  li s6, {L2_SLVERR:#x}")
        emit(f"  li s7, {L2_DECERR:#x}")
        out.extend(self.lines)
        emit("  li t0, 1")
        emit("  la t1, tohost")
        emit("  sd t0, 0(t1)")
        emit("1:")
        emit("  j 1b")
        if (BURST_CLASSES | STATUS_CLASSES | CUT_CLASSES) & set(self.classes):
            emit("burst_fail:")
            emit("  slli a7, a7, 1")
            emit("  ori a7, a7, 1")
            emit("  la t5, tohost")
            emit("  sd a7, 0(t5)")
            emit("2:")
            emit("  j 2b")
        emit("")
        emit("trap_handler:")
        emit("  csrr t0, mcause")
        emit("  csrr t1, mepc")
        emit("  csrr t2, vstart")
        emit("  la t3, fault_count")
        emit("  ld t4, 0(t3)")
        emit("  addi t4, t4, 1")
        emit("  sd t4, 0(t3)")
        emit("  andi t4, t4, 63")
        emit("  slli t4, t4, 4")
        emit("  la t3, fault_log")
        emit("  add t3, t3, t4")
        emit("  sd t0, 0(t3)")
        emit("  sd t2, 8(t3)")
        emit("  la t3, resume_table")
        emit("2:")
        emit("  ld t4, 0(t3)")
        emit("  beqz t4, 3f")
        emit("  beq t4, t1, 4f")
        emit("  addi t3, t3, 8")
        emit("  j 2b")
        emit("4:")
        emit("  li t4, 2")
        emit("  bne t0, t4, 5f")
        emit("3:")
        emit("  csrwi vstart, 0")
        emit("  addi t1, t1, 4")
        emit("  csrw mepc, t1")
        emit("  mret")
        emit("5:")
        emit("  li t4, 1")
        emit("  sd t4, 0(t3)")
        emit(f"  li t4, {TB_CTRL + 0x10:#x}")
        emit("  sd x0, 0(t4)")
        emit("  mret")
        emit("")
        emit("  .section .tohost, \"aw\"")
        emit("  .align 6")
        emit("  .globl tohost")
        emit("tohost: .dword 0")
        emit("  .align 6")
        emit("  .globl fromhost")
        emit("fromhost: .dword 0")
        emit("")
        emit("  .data")
        emit("  .align 3")
        emit("resume_table:")
        for name in self.resume:
            emit(f"  .dword {name}")
        emit("  .dword 0")
        for index, mask in enumerate(self.masks):
            value = sum(1 << i for i, on in enumerate(mask) if on)
            emit(f"burst_mask{index}:")
            emit("  .byte " + ", ".join(str(value >> (8 * k) & 0xFF) for k in range((len(mask) + 7) // 8)))
        if self.masks:
            emit("  .align 3")
        emit("fault_count: .dword 0")
        emit("fault_log: .space 1024")
        emit("fp_edges:")
        edges = [0x7ff8000000000000, 0x7ff4000000000001, 0xfff0000000000000, 0x7ff0000000000000, 0x8000000000000000, 0,
                 0x0000000000000001, 0x000fffffffffffff, 0x0010000000000000, 0x7fefffffffffffff, 0x3ff0000000000000,
                 0xbff8000000000000, 0x7fc000007f800001, 0x80000001007fffff, 0xff80000000800000, 0x3f8000007f7fffff]
        for value in edges:
            emit(f"  .dword {value:#018x}")
        emit("")
        emit("  .section .l2data, \"aw\"")
        for _ in range(64):
            emit("  .dword " + ", ".join(f"{self.rng.getrandbits(64):#x}" for _ in range(8)))
        emit("")
        emit("  .section .tcm, \"aw\"")
        for _ in range(0xC000 // 64):
            emit("  .dword " + ", ".join(f"{self.rng.getrandbits(64):#x}" for _ in range(8)))
        if SEQUENCE_CLASSES & set(self.classes):
            out.extend(self.sequence_data())
        emit("")
        emit("  .section .tbcfg")
        emit(f"  .ascii \"region {L2_SLVERR:#x} 0x1000000 slverr\\n\"")
        emit(f"  .ascii \"region {L2_DECERR:#x} 0x1000000 decerr\\n\"")
        emit(f"  .ascii \"region {L2_HANG:#x} 0x1000000 hang\\n\"")
        if "axi" in self.classes:
            # a strided AXI store of 512 elements, one write at a time, can outlast the reset budget
            emit(f"  .ascii \"wdog_budget {WDOG_BUDGET}\\n\"")
        if "wdogecc" in self.classes:
            # the fault dump would run its stores under the short budget, and an abort of one would count
            # against the access under test
            emit("  .ascii \"watchdog_tcm\\n\"")
            emit("  .ascii \"core fault_dump 0\\n\"")
        if ({"axiscatter", "quarantine"} | CUT_CLASSES) & set(self.classes) and "axi" not in self.classes:
            # a precise strided store of 512 elements to a slow target can outlast the reset budget
            emit(f"  .ascii \"wdog_budget {WDOG_BUDGET}\\n\"")
        if STATUS_CLASSES & set(self.classes):
            # every beat of a burst carries strobes unless a timeout or an abort ended its store
            emit("  .ascii \"whole_bursts\\n\"")
            emit(f"  .ascii \"stalls {self.rng.choice([0.3, 0.5, 0.7, 0.9])} {self.rng.choice([0.3, 0.6, 0.8, 1.0])}\\n\"")
        if CUT_CLASSES & set(self.classes):
            # the bus target answers every read at the program's latency, and each AXI fault's report is timed
            # from its detection
            emit("  .ascii \"fault_detection\\n\"")
            if not STATUS_CLASSES & set(self.classes):
                emit("  .ascii \"stalls 1 1\\n\"")
        for base, size, low, high in self.latency_spans:
            emit(f"  .ascii \"latency_range {base:#x} {size:#x} {low} {high}\\n\"")
        for hung in self.hung_regions:
            emit(f"  .ascii \"region {hung:#x} 0x1000 hang\\n\"")
        for line in self.triggers:
            emit(f"  .ascii \"{line}\\n\"")
        if "wdog" in self.classes:
            # a short budget aborts TCM accesses at an element that only the design knows
            emit("  .ascii \"watchdog_tcm\\n\"")
        for window in self.windows:
            if window["region"]:
                low, length, kind = window["region"]
                emit(f"  .ascii \"region {low:#x} {length:#x} {kind}\\n\"")
            if window.get("latency") and window["base"]:
                emit(f"  .ascii \"latency_range {window['base']:#x} {BURST_WINDOW:#x} {window['latency'][0]} {window['latency'][1]}\\n\"")
            if window["base"] is None:
                continue
            modes = (" prefix" if window["prefix"] else "") + ("" if window.get("reads", True) else " writes")
            emit(f"  .ascii \"axi_window {window['base']:#x} {BURST_WINDOW:#x}{modes}\\n\"")
            for channel in ("ar", "aw"):
                for addr, length, size, _, _ in window[channel]:
                    emit(f"  .ascii \"{channel} {addr:#x} {length} {size}\\n\"")
        # subordinate traffic of every burst kind beside the program, at a rate of its own
        emit(f"  .ascii \"traffic_rate {self.rng.choice(TRAFFIC_RATES)}\\n\"")
        emit("")
        return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--classes", default=",".join(BUILT_CLASSES))
    parser.add_argument("--length", type=int, default=200)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    classes = [c for c in args.classes.split(",") if c]
    unknown = [c for c in classes if c not in ALL_CLASSES]
    if unknown:
        sys.exit(f"unknown classes: {', '.join(unknown)}")
    program = Program(random.Random(args.seed), classes, args.length)
    program.body()
    with open(args.out, "w") as handle:
        handle.write(program.render(args.seed))


if __name__ == "__main__":
    main()
