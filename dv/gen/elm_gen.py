#!/usr/bin/env python3
"""Constrained-random RV64IMAC(FD) instruction streams on fixed seeds.

Writes one assembly program (function main, linked with dv/sw) per named seed of
dv/gen/seeds.list: random integer, multiply/divide, compressed, load/store and AMO instructions
on a 4 KiB data area (base in s0, x8), forward branches and jumps, bounded loops, and traps
(ECALL, EBREAK, C.EBREAK, the illegal all-zero encoding, load access faults) that a handler
skips. Reserved registers: x0, ra, sp, gp and tp (handler), s0 (data base), s1 (AMO and
fault address). Results are checked by the commit scoreboard against Spike.

Seeds with the feature "fp" (fourth field of the seed list) also draw F and D instructions:
arithmetic and FMA under every static rounding mode and the dynamic one, divide and square
root, conversions, moves, sign injection, minimum and maximum, comparisons, classification,
FP loads and stores (also compressed), frm and fflags reads and writes, and (with traps) a
dynamic rounding mode while frm holds a reserved value. The FP registers start from special
and random values, some single-precision values NaN-boxed and some not. Seeds without the
feature draw exactly the same stream as before the feature existed. The feature "noamo" draws
integer loads in place of AMO, LR and SC instructions.

usage: elm_gen.py --seeds dv/gen/seeds.list --name NAME --out FILE.S
"""
import argparse
import random
import sys

POOL = [5, 6, 7] + list(range(10, 32))          # destination and source registers
CPOOL = [10, 11, 12, 13, 14, 15]                 # compressed-format registers (not s0/s1)
ALU_RR = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
          "addw", "subw", "sllw", "srlw", "sraw"]
MUL_RR = ["mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu",
          "mulw", "divw", "divuw", "remw", "remuw"]
ALU_RI = ["addi", "slti", "sltiu", "xori", "ori", "andi", "addiw"]
SHIFT_RI = [("slli", 63), ("srli", 63), ("srai", 63), ("slliw", 31), ("srliw", 31),
            ("sraiw", 31)]
LOADS = [("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4), ("lwu", 4), ("ld", 8)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4), ("sd", 8)]
AMOS = ["amoswap", "amoadd", "amoxor", "amoand", "amoor", "amomin", "amomax", "amominu",
        "amomaxu"]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
TRAPS = ["ecall", "ebreak", "c.ebreak", ".half 0x0000", "fault"]
RMS = ["rne", "rtz", "rdn", "rup", "rmm", "dyn"]
FP_BIN = ["fadd", "fsub", "fmul"]
FP_FMA = ["fmadd", "fmsub", "fnmsub", "fnmadd"]
FP_SGN = ["fsgnj", "fsgnjn", "fsgnjx", "fmin", "fmax"]
FP_CMP = ["feq", "flt", "fle"]
FP_INT = ["w", "wu", "l", "lu"]
FP_SPECIAL = [0x0, 0x8000000000000000, 0x3ff0000000000000, 0x7ff0000000000000,
              0xfff0000000000000, 0x7ff8000000000000, 0x7ff0000000000001, 0x0000000000000001,
              0x000fffffffffffff, 0x7fefffffffffffff, 0xffffffff3f800000, 0xffffffff7fc00000,
              0xffffffff7f800001, 0xffffffff00000001, 0xffffffff7f7fffff, 0x000000003f800000]


class Gen:
    def __init__(self, seed, with_traps, with_fp=False, no_amo=False):
        self.r = random.Random(seed)
        self.lines = []
        self.label = 0
        self.with_traps = with_traps
        self.with_fp = with_fp
        self.no_amo = no_amo
        self.busy = set()

    def x(self, n):
        return f"x{n}"

    def dst(self):
        return self.x(self.r.choice([p for p in POOL if p not in self.busy]))

    def src(self):
        return self.x(self.r.choice(POOL))

    def emit(self, s):
        self.lines.append("  " + s)

    def new_label(self):
        self.label += 1
        return f".Lg{self.label}"

    def imm64(self):
        return self.r.choice([0, 1, -1, 0x7fffffffffffffff, -0x8000000000000000, 0x80000000,
                              self.r.getrandbits(64) - (1 << 63),
                              self.r.randrange(-2048, 2048)])

    def one(self):
        r = self.r
        if self.with_fp and r.random() < 0.45:
            self.fp_one()
            return
        k = r.random()
        if k < 0.25:
            self.emit(f"{r.choice(ALU_RR)} {self.dst()}, {self.src()}, {self.src()}")
        elif k < 0.37:
            self.emit(f"{r.choice(ALU_RI)} {self.dst()}, {self.src()}, {r.randrange(-2048, 2048)}")
        elif k < 0.45:
            op, mx = r.choice(SHIFT_RI)
            self.emit(f"{op} {self.dst()}, {self.src()}, {r.randrange(0, mx + 1)}")
        elif k < 0.53:
            self.emit(f"{r.choice(MUL_RR)} {self.dst()}, {self.src()}, {self.src()}")
        elif k < 0.65:
            op, sz = r.choice(LOADS)
            self.emit(f"{op} {self.dst()}, {r.randrange(0, 2048 // sz) * sz}(s0)")
        elif k < 0.75:
            op, sz = r.choice(STORES)
            self.emit(f"{op} {self.src()}, {r.randrange(0, 2048 // sz) * sz}(s0)")
        elif k < 0.82 and self.no_amo:
            op, sz = r.choice(LOADS)
            self.emit(f"{op} {self.dst()}, {r.randrange(0, 2048 // sz) * sz}(s0)")
        elif k < 0.79:
            w = r.choice([".w", ".d"])
            sz = 4 if w == ".w" else 8
            order = r.choice(["", ".aq", ".rl", ".aqrl"])
            self.emit(f"addi s1, s0, {r.randrange(0, 2048 // sz) * sz}")
            self.emit(f"{r.choice(AMOS)}{w}{order} {self.dst()}, {self.src()}, (s1)")
        elif k < 0.82:
            self.emit(f"addi s1, s0, {r.randrange(0, 256) * 8}")
            self.emit(f"lr.d {self.dst()}, (s1)")
            if r.random() < 0.8:
                self.emit(f"sc.d {self.dst()}, {self.src()}, (s1)")
        elif k < 0.88:
            c = self.x(r.choice([c for c in CPOOL if c not in self.busy]))
            s = self.x(r.choice(CPOOL))
            form = r.choice(["c.add", "c.sub", "c.xor", "c.or", "c.and", "c.addw", "c.subw",
                             "c.li", "c.addi", "c.slli", "c.srli", "c.srai", "c.andi", "c.mv"])
            if form in ("c.li", "c.addi", "c.andi"):
                imm = r.randrange(-32, 32) or 1
                self.emit(f"{form} {c}, {imm}")
            elif form in ("c.slli", "c.srli", "c.srai"):
                self.emit(f"{form} {c}, {r.randrange(1, 64)}")
            else:
                self.emit(f"{form} {c}, {s}")
        elif k < 0.90:
            self.emit(f"lui {self.dst()}, {r.randrange(0, 1 << 20)}")
        elif k < 0.91:
            self.emit(f"auipc {self.dst()}, {r.randrange(0, 1 << 20)}")
        elif k < 0.97:
            lab = self.new_label()
            self.emit(f"{r.choice(BRANCHES)} {self.src()}, {self.src()}, {lab}")
            for _ in range(r.randrange(1, 5)):
                self.simple()
            self.lines.append(f"{lab}:")
        elif k < 0.985:
            lab = self.new_label()
            self.emit(f"jal {self.dst()}, {lab}")
            self.simple()
            self.lines.append(f"{lab}:")
        elif self.with_traps:
            t = r.choice(TRAPS)
            if t == "fault":
                self.emit(f"li s1, {r.choice([0x30000000, 0x100000000])}")
                self.emit(f"ld {self.dst()}, {r.randrange(0, 256) * 8}(s1)")
            else:
                self.emit(t)
        else:
            self.emit("fence")

    def f(self):
        return f"f{self.r.randrange(32)}"

    def fp_one(self):
        r = self.r
        fmt = r.choice([".s", ".d"])
        rm = r.choice(RMS)
        k = r.random()
        if k < 0.20:
            self.emit(f"{r.choice(FP_BIN)}{fmt} {self.f()}, {self.f()}, {self.f()}, {rm}")
        elif k < 0.32:
            self.emit(f"{r.choice(FP_FMA)}{fmt} {self.f()}, {self.f()}, {self.f()}, {self.f()}, "
                      f"{rm}")
        elif k < 0.36:
            if r.random() < 0.5:
                self.emit(f"fdiv{fmt} {self.f()}, {self.f()}, {self.f()}, {rm}")
            else:
                self.emit(f"fsqrt{fmt} {self.f()}, {self.f()}, {rm}")
        elif k < 0.44:
            self.emit(f"{r.choice(FP_SGN)}{fmt} {self.f()}, {self.f()}, {self.f()}")
        elif k < 0.50:
            self.emit(f"{r.choice(FP_CMP)}{fmt} {self.dst()}, {self.f()}, {self.f()}")
        elif k < 0.53:
            self.emit(f"fclass{fmt} {self.dst()}, {self.f()}")
        elif k < 0.60:
            self.emit(f"fcvt.{r.choice(FP_INT)}{fmt} {self.dst()}, {self.f()}, {rm}")
        elif k < 0.66:
            i = r.choice(FP_INT)
            exact = fmt == ".d" and i in ("w", "wu")
            self.emit(f"fcvt{fmt}.{i} {self.f()}, {self.src()}" + ("" if exact else f", {rm}"))
        elif k < 0.69:
            if fmt == ".s":
                self.emit(f"fcvt.s.d {self.f()}, {self.f()}, {rm}")
            else:
                self.emit(f"fcvt.d.s {self.f()}, {self.f()}")
        elif k < 0.74:
            w = "w" if fmt == ".s" else "d"
            if r.random() < 0.5:
                self.emit(f"fmv.x.{w} {self.dst()}, {self.f()}")
            else:
                self.emit(f"fmv.{w}.x {self.f()}, {self.src()}")
        elif k < 0.84:
            op, sz = r.choice([("flw", 4), ("fld", 8), ("fsw", 4), ("fsd", 8)])
            self.emit(f"{op} {self.f()}, {r.randrange(0, 2048 // sz) * sz}(s0)")
        elif k < 0.88:
            op = r.choice(["c.fld", "c.fsd"])
            self.emit(f"{op} f{r.randrange(8, 16)}, {r.randrange(0, 32) * 8}(s0)")
        elif k < 0.93:
            form = r.choice(["frflags", "frrm", "frcsr"])
            self.emit(f"{form} {self.dst()}")
        elif k < 0.97 or not self.with_traps:
            form = r.choice(["fsflagsi", "fsrmi"])
            self.emit(f"{form} {r.randrange(0, 32 if form == 'fsflagsi' else 5)}")
        else:
            # Dynamic rounding with a reserved frm: illegal instruction, skipped by the handler.
            self.emit(f"fsrmi {r.randrange(5, 8)}")
            self.emit(f"fadd{fmt} {self.f()}, {self.f()}, {self.f()}, dyn")
            self.emit(f"fsrmi {r.randrange(0, 5)}")

    def simple(self):
        self.emit(f"{self.r.choice(ALU_RR)} {self.dst()}, {self.src()}, {self.src()}")

    def loop(self, body):
        cnt = self.r.choice([p for p in POOL if p not in self.busy])
        self.busy.add(cnt)
        lab = self.new_label()
        self.emit(f"li x{cnt}, {self.r.randrange(2, 9)}")
        self.lines.append(f"{lab}:")
        for _ in range(body):
            self.one()
        self.emit(f"addi x{cnt}, x{cnt}, -1")
        self.emit(f"bnez x{cnt}, {lab}")
        self.busy.discard(cnt)

    def program(self, blocks):
        isa = "RV64IMAFDC" if self.with_fp else "RV64IMAC"
        out = [f"// Generated by dv/gen/elm_gen.py: random {isa} stream, checked against Spike.",
               "  .text", "  .globl main", "  .align 2", "main:",
               "  la t0, gen_trap", "  csrw mtvec, t0", "  la s0, gen_data"]
        if self.with_fp:
            out += ["  li t0, 0x2000", "  csrs mstatus, t0",
                    f"  csrwi frm, {self.r.randrange(0, 5)}", "  csrwi fflags, 0"]
            for n in range(32):
                v = self.r.choice(FP_SPECIAL) if self.r.random() < 0.4 else \
                    self.r.getrandbits(64)
                out += [f"  li t0, 0x{v:016x}", f"  fmv.d.x f{n}, t0"]
        for p in POOL:
            out.append(f"  li x{p}, {self.imm64()}")
        for _ in range(blocks):
            if self.r.random() < 0.2:
                self.loop(self.r.randrange(3, 10))
            else:
                for _ in range(self.r.randrange(5, 20)):
                    self.one()
        out += self.lines
        out += ["  li a0, 0", "  j elm_exit", "",
                "// Skip the trapping instruction (2 or 4 bytes).", "  .align 2", "gen_trap:",
                "  csrr gp, mcause", "  csrr tp, mepc", "  lhu gp, 0(tp)", "  andi gp, gp, 3",
                "  addi gp, gp, -3", "  addi tp, tp, 2", "  bnez gp, 1f", "  addi tp, tp, 2",
                "1:", "  csrw mepc, tp", "  li gp, 0", "  mret", "", "  .data", "  .align 12",
                "gen_data:"]
        for _ in range(512):
            out.append(f"  .dword 0x{self.r.getrandbits(64):016x}")
        return "\n".join(out) + "\n"


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--seeds", required=True,
                    help="seed list: <name> <seed> <blocks> [features, comma-separated: fp, noamo]")
    ap.add_argument("--name", required=True, help="entry of the seed list")
    ap.add_argument("--out", required=True, help="assembly file to write")
    a = ap.parse_args()
    for line in open(a.seeds):
        f = line.split()
        if not f or f[0].startswith("#"):
            continue
        if f[0] == a.name:
            features = f[3].split(",") if len(f) > 3 else []
            for x in features:
                if x not in ("fp", "noamo"):
                    sys.exit(f"elm_gen.py: unknown feature {x} of seed {f[0]}")
            g = Gen(int(f[1]), with_traps="traps" in f[0] or int(f[1]) % 2 == 0,
                    with_fp="fp" in features, no_amo="noamo" in features)
            with open(a.out, "w") as fo:
                fo.write(g.program(int(f[2])))
            return 0
    sys.exit(f"elm_gen.py: seed name {a.name} not in {a.seeds}")


if __name__ == "__main__":
    sys.exit(main())
