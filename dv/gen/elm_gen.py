#!/usr/bin/env python3
"""Constrained-random RV64IMAC(FD) instruction streams on fixed seeds.

Writes one assembly program (function main, linked with dv/sw) per named seed of
dv/gen/seeds.list: random integer, multiply/divide, compressed, load/store and AMO instructions
on a 4 KiB data area (base in s0, x8), forward branches and jumps, bounded loops, and traps
(ECALL, EBREAK, C.EBREAK, the illegal all-zero encoding, load access faults) that a handler
skips. Reserved registers: x0, ra, sp, gp and tp (handler), s0 (data base), s1 (AMO and
fault address), with "big" also s2-s4 (bases in the large area). Results are checked by
the commit scoreboard against Spike.

Seeds with the feature "fp" (fourth field of the seed list) also draw F and D instructions:
arithmetic and FMA under every static rounding mode and the dynamic one, divide and square
root, conversions, moves, sign injection, minimum and maximum, comparisons, classification,
FP loads and stores (also compressed), frm and fflags reads and writes, and (with traps) a
dynamic rounding mode while frm holds a reserved value. The FP registers start from special
and random values, some single-precision values NaN-boxed and some not. Seeds without the
feature draw exactly the same stream as before the feature existed. The feature "noamo" draws
integer loads in place of AMO, LR and SC instructions.

The feature "big" adds, beside that stream, accesses over a 64 KiB data area (twice the
Application D-cache, eight times the Management one) through three more base registers (s2, s3,
s4: x18-x20) that are moved at random over the area: loads and stores of every width, AMOs and
LR/SC on them, loads that overlap recent stores with another width or offset (forwarding and
partial overlap), bursts of loads to one line (MSHR merging) and strides of one line (misses,
evictions and write-backs); calls through JAL and JALR (link ra or t0) to leaf functions that
return through JALR; and CSR accesses (mscratch, sscratch, mepc, mstatus read). The feature
"mis" (with "big") also draws misaligned loads and stores, across doublewords, lines and pages
(Spike must run with _zicclsm in its ISA string to perform them). Loop counters and leaf
functions keep to disjoint registers.

The feature "vm" runs the stream in U mode under Sv39, with an S-mode kernel (see program_vm):
the generated program builds two page tables (ASIDs 1 and 2) that map the user code, a data
page for s0 and seven more data pages that differ in permission and, for two of them, between
the ASIDs (one unmapped in ASID 1); loads, stores, AMOs and FP loads and stores go through s0
and three base registers (s2-s4) that move at random over those pages, so page faults (not
mapped, read-only, supervisor page, A clear, D clear) are taken and delegated to S mode, whose
handler skips the instruction; ECALL from U switches the ASID (satp write and SFENCE.VMA of
the new ASID); traps (EBREAK, illegal) are delegated as well.

The feature "fence" puts a FENCE (RW,RW, R,RW, W,W or the plain form) after every 10 to 20
drawn instructions, half of them right behind an ECALL or a CSR write, with ECALL traps (4 % of
the draws) and CSR accesses (6 %: writes of mscratch, sscratch and mepc, which flush the
pipeline at commit, and reads) in between, so that fences wait in the LSU while commit
flushes for traps and CSR writes.

The feature "svadu" (with "vm") turns on hardware A/D update (menvcfg.ADUE = 1; Spike must run
with _svadu in its ISA string): the pages with A or D clear are updated instead of faulting,
and at every ASID switch the kernel writes each mapped data leaf of both ASIDs again with A and
D clear (the PTE value from its frame and flags, never read back) and fences every address
space, so the walkers' compare-and-set updates recur through the run.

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


BIG_BYTES = 64 * 1024                            # large data area of the feature "big"
BIG_BASES = [18, 19, 20]                         # its base registers (s2-s4)
LEAF_REGS = [5, 6, 7]                            # registers the leaf functions write
LINK_T0_REGS = [6, 7]                            # ... when t0 holds the return address
BIG_CSRS = ["mscratch", "sscratch", "mepc"]


class Gen:
    def __init__(self, seed, with_traps, with_fp=False, no_amo=False, big=False, mis=False,
                 fence=False, svadu=False):
        self.r = random.Random(seed)
        self.fence = fence
        self.fence_count = 0
        self.fence_gap = 15
        self.svadu = svadu
        self.lines = []
        self.label = 0
        self.with_traps = with_traps
        self.with_fp = with_fp
        self.no_amo = no_amo
        self.busy = set()
        self.big = big
        self.mis = mis
        self.pool = [p for p in POOL if p not in BIG_BASES] if big else POOL
        self.base_off = {}
        self.stores = []
        self.leaves = []

    def x(self, n):
        return f"x{n}"

    def dst(self):
        return self.x(self.r.choice([p for p in self.pool if p not in self.busy]))

    def src(self):
        return self.x(self.r.choice(self.pool))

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
        if self.fence and self.fence_one():
            return
        if self.big and r.random() < 0.4:
            self.big_one()
            return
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

    def fence_one(self):
        """Feature "fence": a FENCE every 10 to 20 draws, ECALL and CSR accesses; True when
        this draw was one of them."""
        r = self.r
        self.fence_count += 1
        if self.fence_count >= self.fence_gap:
            self.fence_count = 0
            self.fence_gap = r.randrange(10, 21)
            # Half of the fences right behind an ECALL or a CSR write, whose commit flush may
            # come in the cycle the fence's check turns true.
            k = r.random()
            if k < 0.25:
                self.emit("ecall")
            elif k < 0.5:
                self.emit(f"csrrw {self.dst()}, {r.choice(BIG_CSRS)}, {self.src()}")
            self.emit(r.choice(["fence", "fence rw, rw", "fence r, rw", "fence w, w"]))
            return True
        k = r.random()
        if k < 0.04:
            self.emit("ecall")
            return True
        if k < 0.10:
            self.csr()
            return True
        return False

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

    # ---- Feature "big" ---------------------------------------------------------------------
    def rebase(self, b):
        """Point base register b at a random doubleword of the large area, 2 KiB from its ends,
        so that every 12-bit offset stays inside it."""
        off = self.r.randrange(2048, BIG_BYTES - 2048, 8)
        self.base_off[b] = off
        self.emit(f"la x{b}, gen_big+{off}")

    def big_addr(self, size, aligned=True):
        """(base register, offset) of a size-byte access inside the large area."""
        b = self.r.choice(BIG_BASES)
        lo, hi = -2048, 2048 - size
        off = self.r.randrange(lo, hi + 1)
        if aligned:
            off -= off % size
        return b, off

    def big_one(self):
        r = self.r
        k = r.random()
        if k < 0.06:
            self.rebase(r.choice(BIG_BASES))
        elif k < 0.30:
            op, sz = r.choice(LOADS)
            b, off = self.big_addr(sz)
            self.emit(f"{op} {self.dst()}, {off}(x{b})")
        elif k < 0.48:
            op, sz = r.choice(STORES)
            b, off = self.big_addr(sz)
            self.emit(f"{op} {self.src()}, {off}(x{b})")
            self.stores = (self.stores + [(b, off, sz)])[-8:]
        elif k < 0.60 and self.stores:
            # A load overlapping a recent store: same bytes, a part of them, or a wider span.
            b, off, sz = r.choice(self.stores)
            op, lsz = r.choice(LOADS)
            loff = off + r.randrange(-lsz + 1, sz)
            loff -= loff % lsz
            loff = max(-2048, min(2048 - lsz, loff))
            self.emit(f"{op} {self.dst()}, {loff}(x{b})")
        elif k < 0.68:
            # Loads to the doublewords of one line (merged in one MSHR), or one per line at a
            # stride of a line (misses, evictions of dirty lines).
            b = r.choice(BIG_BASES)
            stride = r.choice([8, 64, 64, 128])
            n = r.randrange(3, 9)
            start = r.randrange(-2048, 2048 - stride * n, 8)
            for i in range(n):
                self.emit(f"ld {self.dst()}, {start + stride * i}(x{b})")
        elif k < 0.74 and not self.no_amo:
            b, off = self.big_addr(8)
            w = r.choice([".w", ".d"])
            self.emit(f"addi s1, x{b}, {off}")
            if r.random() < 0.3:
                self.emit(f"lr{w} {self.dst()}, (s1)")
                self.emit(f"sc{w} {self.dst()}, {self.src()}, (s1)")
            else:
                self.emit(f"{r.choice(AMOS)}{w} {self.dst()}, {self.src()}, (s1)")
        elif k < 0.84:
            self.call()
        elif k < 0.92:
            self.csr()
        elif self.mis:
            self.misaligned()
        else:
            op, sz = r.choice(LOADS)
            b, off = self.big_addr(sz)
            self.emit(f"{op} {self.dst()}, {off}(x{b})")

    def call(self):
        r = self.r
        link_t0 = r.random() < 0.3
        name = f"gen_leaf{len(self.leaves)}"
        self.leaves.append((name, link_t0))
        link = "t0" if link_t0 else "ra"
        if r.random() < 0.5:
            self.emit(f"jal {link}, {name}")
        else:
            self.emit(f"la s1, {name}")
            self.emit(f"jalr {link}, {r.choice([0])}(s1)")

    def leaf(self, name, link_t0):
        regs = LINK_T0_REGS if link_t0 else LEAF_REGS
        out = ["  .align 1", f"{name}:"]
        for _ in range(self.r.randrange(1, 6)):
            out.append(f"  {self.r.choice(ALU_RR)} x{self.r.choice(regs)}, "
                       f"{self.src()}, {self.src()}")
        out.append("  jr t0" if link_t0 else self.r.choice(["  ret", "  jalr x0, 0(ra)"]))
        return out

    def csr(self):
        r = self.r
        k = r.random()
        c = r.choice(BIG_CSRS)
        if k < 0.5:
            self.emit(f"{r.choice(['csrrw', 'csrrs', 'csrrc'])} {self.dst()}, {c}, {self.src()}")
        elif k < 0.8:
            self.emit(f"{r.choice(['csrrwi', 'csrrsi', 'csrrci'])} {self.dst()}, {c}, "
                      f"{r.randrange(32)}")
        else:
            self.emit(f"csrr {self.dst()}, {r.choice(['mstatus', 'mscratch', 'sscratch'])}")

    def misaligned(self):
        r = self.r
        b = r.choice(BIG_BASES)
        op, sz = r.choice([x for x in LOADS + STORES if x[1] > 1])
        # Cross a doubleword, a line or (with the base's offset) a page boundary.
        edge = r.choice([8, 64, 4096])
        a = self.base_off[b] + r.randrange(-2048, 2048 - 16)
        a = a - a % edge + edge - r.randrange(1, sz)
        off = a - self.base_off[b]
        if not -2048 <= off <= 2048 - sz:
            off = r.randrange(-2047, 2040) | 1
        if op.startswith("s"):
            self.emit(f"{op} {self.src()}, {off}(x{b})")
        else:
            self.emit(f"{op} {self.dst()}, {off}(x{b})")

    def simple(self):
        self.emit(f"{self.r.choice(ALU_RR)} {self.dst()}, {self.src()}, {self.src()}")

    def loop(self, body):
        cnt = self.r.choice([p for p in self.pool if p not in self.busy and
                             not (self.big and p in LEAF_REGS)])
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
            if not (self.big and p in BIG_BASES):
                out.append(f"  li x{p}, {self.imm64()}")
        if self.big or self.fence:
            # Scratch and exception-PC registers are unspecified after reset: write them first.
            for c in BIG_CSRS:
                out += [f"  li t0, {self.imm64()}", f"  csrw {c}, t0"]
        if self.big:
            for b in BIG_BASES:
                off = self.r.randrange(2048, BIG_BYTES - 2048, 8)
                self.base_off[b] = off
                out.append(f"  la x{b}, gen_big+{off}")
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
                "1:", "  csrw mepc, tp", "  li gp, 0", "  mret", ""]
        for name, link_t0 in self.leaves:
            out += self.leaf(name, link_t0) + [""]
        out += ["  .data", "  .align 12", "gen_data:"]
        for _ in range(512):
            out.append(f"  .dword 0x{self.r.getrandbits(64):016x}")
        if self.big:
            out += ["  .align 12", "gen_big:"]
            for _ in range(BIG_BYTES // 8):
                out.append(f"  .dword 0x{self.r.getrandbits(64):016x}")
        return "\n".join(out) + "\n"

    # ---- Feature "vm": U-mode stream under Sv39 ----------------------------------------------
    # User virtual layout (VPN[2] = 4, VPN[1] = 0): code pages at VM_CODE, data pages from
    # VM_DATA. Leaf flags per data page and ASID (0: not mapped); the frame is gen_uframe + 4 KiB
    # x the frame number.
    VM_CODE = 0x100000000
    VM_CODE_PAGES = 16
    VM_DATA = VM_CODE + VM_CODE_PAGES * 4096
    PTE = {"V": 0x1, "R": 0x2, "W": 0x4, "X": 0x8, "U": 0x10, "G": 0x20, "A": 0x40, "D": 0x80}
    # (flags in ASID 1, frame in ASID 1, flags in ASID 2, frame in ASID 2)
    VM_PAGES = [
        ("VRWUAD", 0, "VRWUAD", 0),  # D0: s0, the base stream's area
        ("VRWUAD", 1, "VRWUAD", 8),  # D1: another frame in each ASID
        ("VRUA", 2, "VRUA", 2),      # D2: read only
        ("", 3, "VRWUAD", 3),        # D3: not mapped in ASID 1
        ("VRWAD", 4, "VRWAD", 4),    # D4: supervisor page
        ("", 5, "", 5),              # D5: not mapped
        ("VRWU", 6, "VRWU", 6),      # D6: A clear (page fault without hardware update)
        ("VRWUA", 7, "VRWUA", 7),    # D7: D clear (stores fault)
    ]
    VM_FRAMES = 9

    @classmethod
    def pte_flags(cls, f):
        return sum(cls.PTE[c] for c in f)

    def vm_rebase(self, b):
        """Point base register b at the middle of a random data page, so every 12-bit offset
        stays inside it."""
        k = self.r.randrange(1, len(self.VM_PAGES))
        self.emit(f"li x{b}, 0x{self.VM_DATA + k * 4096 + 2048:x}")

    def vm_one(self):
        r = self.r
        k = r.random()
        if k < 0.06:
            self.vm_rebase(r.choice(BIG_BASES))
        elif k < 0.36:
            b = r.choice(BIG_BASES)
            kind = r.random()
            if kind < 0.45:
                op, sz = r.choice(LOADS)
                self.emit(f"{op} {self.dst()}, {r.randrange(-2048 // sz, 2048 // sz) * sz}(x{b})")
            elif kind < 0.8:
                op, sz = r.choice(STORES)
                self.emit(f"{op} {self.src()}, {r.randrange(-2048 // sz, 2048 // sz) * sz}(x{b})")
            elif kind < 0.9 or not self.with_fp:
                w = r.choice([".w", ".d"])
                sz = 4 if w == ".w" else 8
                self.emit(f"addi s1, x{b}, {r.randrange(-2048 // sz, 2048 // sz) * sz}")
                self.emit(f"{r.choice(AMOS)}{w} {self.dst()}, {self.src()}, (s1)")
            else:
                op, sz = r.choice([("flw", 4), ("fld", 8), ("fsw", 4), ("fsd", 8)])
                self.emit(f"{op} {self.f()}, {r.randrange(-2048 // sz, 2048 // sz) * sz}(x{b})")
        elif k < 0.38:
            self.emit("ecall")  # ASID switch
        else:
            self.one()

    def vm_pte(self, out, table, index, value_reg):
        """Store the PTE in value_reg into entry index of table (t1, t2 scratch)."""
        out += [f"  la t1, {table}", f"  li t2, {index * 8}", "  add t1, t1, t2",
                f"  sd {value_reg}, 0(t1)"]

    def vm_leaf(self, out, table, index, sym, off, flags):
        """Leaf PTE of the 4 KiB frame at sym + off with flags."""
        out += [f"  la t0, {sym}", f"  li t1, {off}", "  add t0, t0, t1", "  srli t0, t0, 12",
                "  slli t0, t0, 10", f"  ori t0, t0, {flags}"]
        self.vm_pte(out, table, index, "t0")

    def program_vm(self, blocks):
        isa = "RV64IMAFDC" if self.with_fp else "RV64IMAC"
        self.pool = [p for p in POOL if p not in BIG_BASES]
        satp = {a: (8 << 60) | (a << 44) for a in (1, 2)}
        out = [f"// Generated by dv/gen/elm_gen.py: random {isa} stream in U mode under Sv39, "
               "checked against Spike.",
               "  .text", "  .globl main", "  .align 2", "main:",
               # Machine mode: PMP grants everything to S and U; U-mode traps go to S mode.
               "  li t0, -1", "  csrw pmpaddr0, t0", "  li t0, 0x1f", "  csrw pmpcfg0, t0",
               "  la t0, gen_m_trap", "  csrw mtvec, t0", "  la t0, gen_s_trap",
               "  csrw stvec, t0",
               f"  li t0, 0x{(1 << 2) | (1 << 3) | (1 << 8) | (1 << 12) | (1 << 13) | (1 << 15):x}",
               "  csrw medeleg, t0", "  csrw mideleg, zero"]
        if self.svadu:
            out += ["  li t0, 1", "  slli t0, t0, 61", "  csrs 0x30a, t0"]  # menvcfg.ADUE
        if self.with_fp:
            out += ["  li t0, 0x2000", "  csrs mstatus, t0"]
        # Page tables: root -> level-1 table -> level-0 table per ASID; both roots map the
        # kernel (1 GiB identity at 0x8000_0000 and 0x4000_0000, global, supervisor).
        for a in (1, 2):
            root, l1, l0 = f"gen_root{a}", f"gen_l1_{a}", f"gen_l0_{a}"
            for gi, base in ((2, 0x80000000), (1, 0x40000000)):
                out.append(f"  li t0, 0x{((base >> 12) << 10) | self.pte_flags('VRWXGAD'):x}")
                self.vm_pte(out, root, gi, "t0")
            out += [f"  la t0, {l1}", "  srli t0, t0, 12", "  slli t0, t0, 10", "  ori t0, t0, 1"]
            self.vm_pte(out, root, 4, "t0")
            out += [f"  la t0, {l0}", "  srli t0, t0, 12", "  slli t0, t0, 10", "  ori t0, t0, 1"]
            self.vm_pte(out, l1, 0, "t0")
            for i in range(self.VM_CODE_PAGES):
                self.vm_leaf(out, l0, i, "gen_user", i * 4096, self.pte_flags("VRXUA"))
            for k, (f1, fr1, f2, fr2) in enumerate(self.VM_PAGES):
                f, fr = (f1, fr1) if a == 1 else (f2, fr2)
                if f:
                    self.vm_leaf(out, l0, self.VM_CODE_PAGES + k, "gen_uframe", fr * 4096,
                                 self.pte_flags(f))
        out += ["  la t0, gen_root1", "  srli t0, t0, 12", f"  li t1, 0x{satp[1]:x}",
                "  or t0, t0, t1", "  csrw satp, t0", "  la t1, gen_root2", "  srli t1, t1, 12",
                f"  li t2, 0x{satp[2]:x}", "  or t1, t1, t2", "  xor t1, t1, t0",
                "  csrw sscratch, t1", "  sfence.vma zero, zero",
                # S mode from here: SUM lets the handler read the user code.
                "  li t0, 0x1800", "  csrc mstatus, t0", "  li t0, 0x800", "  csrs mstatus, t0",
                "  li t0, 0x40000", "  csrs mstatus, t0",
                "  la t0, gen_s_main", "  csrw mepc, t0", "  mret", "",
                "gen_s_main:"]
        if self.with_fp:
            out += [f"  csrwi frm, {self.r.randrange(0, 5)}", "  csrwi fflags, 0"]
            for n in range(32):
                v = self.r.choice(FP_SPECIAL) if self.r.random() < 0.4 else \
                    self.r.getrandbits(64)
                out += [f"  li t0, 0x{v:016x}", f"  fmv.d.x f{n}, t0"]
        for p in self.pool:
            out.append(f"  li x{p}, {self.imm64()}")
        out += ["  li gp, 0", "  li tp, 0", f"  li s0, 0x{self.VM_DATA:x}"]
        for b in BIG_BASES:
            out.append(f"  li x{b}, 0x{self.VM_DATA + 2048:x}")
        out += [f"  li t0, 0x{self.VM_CODE:x}", "  csrw sepc, t0", "  li t0, 0x100",
                "  csrc sstatus, t0", f"  li t0, {self.imm64()}", "  sret", ""]
        # The user stream, in pages of its own.
        for _ in range(blocks):
            if self.r.random() < 0.2:
                self.loop_vm(self.r.randrange(3, 10))
            else:
                for _ in range(self.r.randrange(5, 20)):
                    self.vm_one()
        out += ["  .align 12", "gen_user:"] + self.lines + [
            "  li gp, 1", "  ecall", "gen_user_end:", ""]
        out += [
            "// S-mode trap handler (gp and tp only): ECALL from U with gp = 1 ends the test;",
            "// any other ECALL switches the ASID (satp ^= sscratch) and fences the new one;",
            "// every other exception is skipped (2 or 4 bytes, read through SUM).",
            "  .align 2", "gen_s_trap:", "  li tp, 1", "  beq gp, tp, 4f", "  csrr gp, scause",
            "  li tp, 8", "  bne gp, tp, 3f", "  csrr tp, sepc", "  addi tp, tp, 4",
            "  csrw sepc, tp"] + self.vm_ad_clear() + [
            "  csrr gp, satp", "  csrr tp, sscratch", "  xor gp, gp, tp",
            "  csrw satp, gp", "  slli tp, gp, 4", "  srli tp, tp, 48",
            "  sfence.vma zero, zero" if self.svadu else "  sfence.vma zero, tp",
            "  li gp, 0", "  sret",
            "3:", "  csrr tp, sepc", "  lhu gp, 0(tp)", "  andi gp, gp, 3", "  addi gp, gp, -3",
            "  addi tp, tp, 2", "  bnez gp, 5f", "  addi tp, tp, 2", "5:", "  csrw sepc, tp",
            "  li gp, 0", "  sret",
            "4:", "  li a0, 0", "  ecall", "",
            "// M-mode trap handler: ECALL from S ends the test with a0; anything else fails it.",
            "  .align 2", "gen_m_trap:", "  csrr gp, mcause", "  li tp, 9", "  bne gp, tp, 1f",
            "  j elm_exit", "1:", "  addi a0, gp, 0x500", "  j elm_exit", ""]
        out += ["  .bss", "  .align 12"]
        for a in (1, 2):
            for t in (f"gen_root{a}", f"gen_l1_{a}", f"gen_l0_{a}"):
                out += [f"{t}:", "  .space 4096"]
        out += ["  .data", "  .align 12", "gen_uframe:"]
        for _ in range(self.VM_FRAMES * 512):
            out.append(f"  .dword 0x{self.r.getrandbits(64):016x}")
        return "\n".join(out) + "\n"

    def vm_ad_clear(self):
        """Feature svadu: the S-mode handler's rewrite of every mapped data leaf of both ASIDs
        with A and D clear (gp and tp only; the value is built from the frame, not read)."""
        out = []
        if not self.svadu:
            return out
        ad = self.PTE["A"] | self.PTE["D"]
        for a in (1, 2):
            for k, (f1, fr1, f2, fr2) in enumerate(self.VM_PAGES):
                f, fr = (f1, fr1) if a == 1 else (f2, fr2)
                if not f:
                    continue
                out += [f"  la gp, gen_uframe + {fr * 4096}", "  srli gp, gp, 2",
                        f"  ori gp, gp, {self.pte_flags(f) & ~ad}",
                        f"  la tp, gen_l0_{a} + {(self.VM_CODE_PAGES + k) * 8}",
                        "  sd gp, 0(tp)"]
        return out

    def loop_vm(self, body):
        cnt = self.r.choice([p for p in self.pool if p not in self.busy])
        self.busy.add(cnt)
        lab = self.new_label()
        self.emit(f"li x{cnt}, {self.r.randrange(2, 9)}")
        self.lines.append(f"{lab}:")
        for _ in range(body):
            self.vm_one()
        self.emit(f"addi x{cnt}, x{cnt}, -1")
        self.emit(f"bnez x{cnt}, {lab}")
        self.busy.discard(cnt)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--seeds", required=True,
                    help="seed list: <name> <seed> <blocks> [features, comma-separated: fp, "
                         "noamo, big, mis, vm, fence, svadu]")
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
                if x not in ("fp", "noamo", "big", "mis", "vm", "fence", "svadu"):
                    sys.exit(f"elm_gen.py: unknown feature {x} of seed {f[0]}")
            if "mis" in features and "big" not in features:
                sys.exit(f"elm_gen.py: seed {f[0]}: feature mis needs big")
            if "vm" in features and ("big" in features or "mis" in features):
                sys.exit(f"elm_gen.py: seed {f[0]}: feature vm excludes big and mis")
            if "vm" in features and "fence" in features:
                sys.exit(f"elm_gen.py: seed {f[0]}: feature vm excludes fence")
            if "svadu" in features and "vm" not in features:
                sys.exit(f"elm_gen.py: seed {f[0]}: feature svadu needs vm")
            g = Gen(int(f[1]), with_traps="traps" in f[0] or int(f[1]) % 2 == 0,
                    with_fp="fp" in features, no_amo="noamo" in features,
                    big="big" in features, mis="mis" in features, fence="fence" in features,
                    svadu="svadu" in features)
            with open(a.out, "w") as fo:
                fo.write(g.program_vm(int(f[2])) if "vm" in features else g.program(int(f[2])))
            return 0
    sys.exit(f"elm_gen.py: seed name {a.name} not in {a.seeds}")


if __name__ == "__main__":
    sys.exit(main())
