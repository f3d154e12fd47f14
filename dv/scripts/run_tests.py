#!/usr/bin/env python3
"""Test runner of Elmwood-CPU (Python standard library only).

Runs (a) the unit tests listed in dv/unit/*/tests.list (<name> <top> <filelist.f> [+args]), (b)
the top-level tests of dv/tests/top.list on both configurations with randomized AXI timing,
each program first run on Spike, and prints one final line "N passed, N failed". A missing tool
or file, a crash or a time-out is a failure. Builds go to $BUILD_DIR (default build/dv), their
C++ at -O1 (the core testbenches' Verilator runtime at -O3). The two core testbenches build
first (Verilator -j $DV_CORE_BUILD_JOBS, default 8), then the unit benches (-j 2 each), each
build a task of its own, in parallel; then the unit tests and the top-level tests run; builds
and tests each longest first, by the durations of the previous run ($BUILD_DIR/durations.json),
else by the committed dv/tests/durations.json. A test's duration leaves out its wait for a
simulator build; its result line gives the duration and the CPU seconds of its simulation, and
the last lines their sum over the top-level and the unit tests. ELM_MAX_CYCLES=N bounds every
core test at N cycles (+max_cycles; make mutants uses it). The result line of a top-level test
ends with the LSU's ordering violations of its run and their rate per thousand instructions
(the testbench's "ordering violations:" line).

Known failures: a line of dv/tests/known_fail.list is
<test>[:<cfg>] /<regex>/ <low>..<high> <reason>; the regex has one group, which captures the
failure's figure (a number). A listed test is a known failure, not counted as failed, when the
regex matches its first failure reason (the runner's own message, or the first diagnostic line
of its log: the first mismatch, assertion or watchdog) and the captured figure lies in
[low, high]. A figure outside the band (better or worse), another reason or a pass (an
unexpected pass) fails the test, and so does a malformed line.

  run_tests.py [-j N] [--unit-only | --top-only] [--filter TEXT ...] [--cfg CFG] [--list L]
  run_tests.py --sw-only                      build every test program (and its Spike trace)
  run_tests.py --run PROG.elf --cfg CFG [--isa ISA] [+plusarg ...]
                                              one program: cycles, instructions, IPC, Spike check
--list names the top-level list (default dv/tests/top.list; the nightly list adds
dv/tests/nightly.list). --run takes any bare-metal ELF that runs on Spike (or a .c/.S source,
compiled with dv/sw first); its Spike reference and log go to a directory of their own under
$BUILD_DIR/run, so two runs of one ELF never share files; +axi_random turns on random AXI timing.
top.list lines: <name> <source in dv/tests/cases | gen:SEEDNAME> [cfg=CFG] [tb=TOP]
[compare=off] [isa=SPIKE_ISA (default DEFAULT_ISA, the core's ISA)]
[sw=bare (no dv/sw start-up code or library)] [ld=SCRIPT (linker script in dv/tests/cases,
default dv/sw/link.ld)] [figure=KIND:MARKS[:COUNT] min=V | max=V] [+plusarg ...]
Where the lock-step co-simulation runs (every test but compare=off, +compare=0 and +cosim=0)
the offline comparison with Spike's --log-commits trace is off (+offline=0; +offline=1 turns it
on): the co-simulation compares every slot, with the values Spike cannot know (counter reads,
device loads, SC outcomes) forced from the core, which the offline trace cannot take. Spike's
reference run (the program's exit status on Spike, the poll loops) is bounded: a program that
has not ended after SPIKE_MAX_INSNS instructions (default 5,000,000, the testbench's default
cycle limit; --run: at least its +max_cycles=N) fails with that reason.
A figure is computed from the testbench's report of marks A-B (MARKS "A-B"; several windows
"A-B,C-D" for redirect): ipc (instructions per cycle), cpe (cycles per element, COUNT
elements), latency (spacing in cycles of the retirements of the loads between the marks: the
load-to-use latency of a dependent chain), bpc (bytes per cycle, COUNT bytes), redirect
(largest branch-resolution-to-rename latency of the mispredictions whose correct path did not
need an I-cache read). It is printed in both configurations and compared with its target
(min= or max=) in the Application configuration; a missed target fails the test.
"""
import argparse
import concurrent.futures
import glob
import json
import os
import re
import shutil
import subprocess
import sys
import struct
import tempfile
import threading
import time
import zlib

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BUILD = os.path.abspath(os.environ.get("BUILD_DIR", os.path.join(ROOT, "build", "dv")))
SPIKE = os.environ.get("SPIKE", "/opt/elm-venv/bin/spike")
CC = os.environ.get("RISCV_CC", "riscv64-unknown-elf-gcc")
CFGS = ["application", "management"]
CFLAGS = ["-march=rv64gc", "-mabi=lp64d", "-mcmodel=medany", "-mno-relax", "-static",
          "-nostdlib", "-nostartfiles", "-ffreestanding", "-fno-tree-loop-distribute-patterns",
          "-O2", "-g", "-Wl,--no-warn-rwx-segments"]
SPIKE_ARGS = ["--log-commits", "-l", "-m0x40000000:0x1000,0x80000000:0x80000000"]
# The core's ISA: RV64GC with the counters (Zicntr, Zihpm); Zicsr and Zifencei are in G.
DEFAULT_ISA = "rv64gc_zicntr_zihpm_zifencei_zicsr"
SPIKE_MAX_INSNS = int(os.environ.get("SPIKE_MAX_INSNS", "5000000"))
# ELM_MAX_CYCLES=N: a lower cycle bound for every top-level test of tb_elm_core, passed as
# +max_cycles (the lowest of N, the line's own +max_cycles and the testbench's default
# TB_MAX_CYCLES stands); make mutants sets it per mutant, so that a fault that keeps the
# program from ending stops at the testbench's cycle bound. Empty or 0: no bound of its own.
TB_MAX_CYCLES = 5000000
MAX_CYCLES = int(os.environ.get("ELM_MAX_CYCLES") or "0")
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal"]
# The model's C++ compiles at -O1 (Verilator's default for it is -Os): measured on the Management
# core testbench, -O1 compiled with a fifth less CPU time and its tests simulated faster
# (doc/testplan.rst, "CI run time"). An OPT_FAST in the caller's MAKEFLAGS stands instead.
OPT_FAST = ["-MAKEFLAGS", "OPT_FAST=-O1"]
# The two core testbenches compile the Verilator runtime (verilated.cpp and its companions, a few
# files) at -O3: every concurrent assertion of the core asks it each cycle whether assertions are
# on, which at -Os took a tenth to a fifth of a core test's CPU time, at -O2 still 15 %, at -O3
# 9 % (Management smode_demand; doc/testplan.rst, "CI run time"). The unit benches, whose tests
# simulate for seconds, keep the default and its shorter compile. An OPT_FAST in the caller's
# MAKEFLAGS stands instead.
CORE_OPT_GLOBAL = ["-MAKEFLAGS", "OPT_GLOBAL=-O3"]
# Verilator's -j N sets the verilation threads, the parallel C++ compile jobs and the number of
# files the model's classes are concatenated into (--output-groups): a unit bench builds with 2,
# each core testbench, on which every top-level test waits, with CORE_BUILD_JOBS.
UNIT_BUILD_JOBS = 2
CORE_BUILD_JOBS = int(os.environ.get("DV_CORE_BUILD_JOBS", "8"))
SIM_ARGS = ["+verilator+seed+1", "+verilator+rand+reset+2"]
SW_TIMEOUT, SPIKE_TIMEOUT, BUILD_TIMEOUT, SIM_TIMEOUT = 600, 600, 3600, 1800

TRAP_CAUSES = {
    "trap_instruction_address_misaligned": 0, "trap_instruction_access_fault": 1,
    "trap_illegal_instruction": 2, "trap_breakpoint": 3, "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5, "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7, "trap_user_ecall": 8, "trap_supervisor_ecall": 9,
    "trap_machine_ecall": 11, "trap_instruction_page_fault": 12, "trap_load_page_fault": 13,
    "trap_store_page_fault": 15}


class Fail(Exception):
    """A failure; reason is its first cause in one line (the message itself by default)."""

    def __init__(self, msg, reason=None):
        super().__init__(msg)
        self.reason = reason if reason is not None else msg


RUN_CPU = threading.local()  # .secs: CPU seconds of this thread's last command (run)


def run(cmd, log, timeout, cwd=ROOT):
    """Run a command with its output in log; a missing tool, nonzero status or time-out fails.
    Returns the exit status; the command's CPU time (user and system, its waited-for children
    included) goes to RUN_CPU.secs."""
    RUN_CPU.secs = 0.0
    with open(log, "w") as f:
        try:
            p = subprocess.Popen(cmd, cwd=cwd, stdout=f, stderr=subprocess.STDOUT)
        except FileNotFoundError:
            raise Fail(f"tool not found: {cmd[0]}")
        deadline = time.time() + timeout
        while True:
            pid, status, usage = os.wait4(p.pid, os.WNOHANG)
            if pid:
                break
            if time.time() > deadline:
                p.kill()
                os.wait4(p.pid, 0)
                p.returncode = -9
                raise Fail(f"time-out after {timeout} s: {os.path.basename(cmd[0])} (log {log})")
            time.sleep(0.05)
    p.returncode = os.waitstatus_to_exitcode(status)
    RUN_CPU.secs = usage.ru_utime + usage.ru_stime
    return p.returncode


def last_line(path):
    """Last line of a test's output; Verilator's own end-of-run report ("- ...") is not part
    of it."""
    lines = [l.strip() for l in open(path, errors="replace")
             if l.strip() and not l.startswith("- ")]
    return lines[-1] if lines else ""


# ------------------------------------------------------------------------------------------------
# Spike log to reference trace
# ------------------------------------------------------------------------------------------------
COMMIT = re.compile(r"^(\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
SPIKE_COMMIT = re.compile(rb"^core +\d+: \d 0x")
EXC = re.compile(r"^exception (.+), epc 0x([0-9a-f]+)$")
TVAL = re.compile(r"^\s+tval 0x([0-9a-f]+)$")


def branch_target(pc, insn):
    """Target of a conditional branch (B-type, C.BEQZ, C.BNEZ), or None for anything else."""
    if insn & 3 == 3:
        if insn & 0x7f != 0x63:
            return None
        imm = ((insn >> 31) & 1) << 12 | ((insn >> 7) & 1) << 11 | ((insn >> 25) & 0x3f) << 5 | \
            ((insn >> 8) & 0xf) << 1
        return pc + imm - (1 << 13 if imm & (1 << 12) else 0)
    if insn & 3 != 1 or (insn >> 13) & 7 not in (6, 7):
        return None
    imm = ((insn >> 12) & 1) << 8 | ((insn >> 5) & 3) << 6 | ((insn >> 2) & 1) << 5 | \
        ((insn >> 10) & 3) << 3 | ((insn >> 3) & 3) << 1
    return pc + imm - (1 << 9 if imm & (1 << 8) else 0)


def spike_to_ref(log, out, entry, htif_addrs=()):
    """Convert Spike's --log-commits -l log; any line of an unknown form is an error.
    The instructions before the first one at the ELF entry point are Spike's boot ROM and are
    dropped; every later instruction is kept, at any address. Returns the number of entries
    and the poll loops on the HTIF words: [lo, hi) PC ranges of a load of an address in
    htif_addrs and the conditional branch after it back to (or before) the load, whose
    iteration counts depend on the host's timing (the testbench skips them on both sides)."""
    entries, loads, polls = [], [], set()
    started = False
    for n, line in enumerate(open(log, errors="replace"), 1):
        line = line.rstrip("\n")
        if not line.startswith("core   0: "):
            raise Fail(f"{log}:{n}: unparsed line: {line[:80]}")
        rest = line[10:]
        if rest.startswith(">>>>") or rest.startswith("0x"):
            continue
        m = COMMIT.match(rest)
        if m:
            priv, pc, insn, tail = int(m[1]), int(m[2], 16), int(m[3], 16), m[4].split()
            started = started or pc == entry
            if not started:
                continue
            rd_kind, rd, rd_val, mem_kind, addr, data, nbytes = 0, 0, 0, 0, 0, 0, 0
            i = 0
            while i < len(tail):
                t = tail[i]
                if re.fullmatch(r"[xf]\d+", t) and i + 1 < len(tail):
                    if not (t == "x0"):
                        rd_kind = 1 if t[0] == "x" else 2
                        rd, rd_val = int(t[1:]), int(tail[i + 1], 16)
                    i += 2
                elif re.fullmatch(r"c\d+_\w+", t) and i + 1 < len(tail):
                    i += 2
                elif t == "mem" and i + 1 < len(tail):
                    a = int(tail[i + 1], 16)
                    if i + 2 < len(tail) and tail[i + 2].startswith("0x"):
                        mem_kind |= 2
                        addr, data, nbytes = a, int(tail[i + 2], 16), (len(tail[i + 2]) - 2) // 2
                        i += 3
                    else:
                        mem_kind |= 1
                        if not mem_kind & 2:
                            addr = a
                        i += 2
                else:
                    raise Fail(f"{log}:{n}: unparsed field {t!r} in: {line[:100]}")
            if mem_kind == 1 and (addr & ~7) in htif_addrs:
                loads.append(pc)
            elif loads:
                tgt = branch_target(pc, insn)
                if tgt is not None and tgt <= loads[0]:
                    polls.add((tgt, pc + (4 if insn & 3 == 3 else 2)))
                if tgt is not None or len(loads) > 4:
                    loads = []
                else:
                    loads.append(pc)
            entries.append(f"R {pc:x} {insn:x} {priv:x} {rd_kind:x} {rd:x} {rd_val:x} {mem_kind:x} "
                           f"{addr:x} {data:x} {nbytes:x}")
            continue
        m = EXC.match(rest)
        if m:
            if not started:
                raise Fail(f"{log}:{n}: trap before the entry point 0x{entry:x}")
            name, epc = m[1], int(m[2], 16)
            im = re.match(r"interrupt #?(\d+)", name)
            if im:
                entries.append(f"T {epc:x} 1 {int(im[1]):x} 0")
            elif name in TRAP_CAUSES:
                entries.append(f"T {epc:x} 0 {TRAP_CAUSES[name]:x} 0")
            else:
                raise Fail(f"{log}:{n}: unknown trap {name}")
            continue
        m = TVAL.match(rest)
        if m and entries and entries[-1].startswith("T "):
            f = entries[-1].split()
            f[4] = m[1].lstrip("0") or "0"
            entries[-1] = " ".join(f)
            continue
        raise Fail(f"{log}:{n}: unparsed line: {line[:80]}")
    if not entries:
        raise Fail(f"{log}: no committed instruction at or after the entry point 0x{entry:x}")
    with open(out, "w") as f:
        f.write("\n".join(entries) + "\n")
    return len(entries), sorted(polls)


def elf_info(elf):
    """Entry point and symbol table (name to address) of a 64-bit little-endian ELF."""
    try:
        data = open(elf, "rb").read()
    except OSError as e:
        raise Fail(f"cannot read {elf}: {e}")
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1 or \
            struct.unpack_from("<H", data, 18)[0] != 243:
        raise Fail(f"{elf} is not a 64-bit little-endian RISC-V ELF")
    entry, shoff = struct.unpack_from("<Q", data, 24)[0], struct.unpack_from("<Q", data, 40)[0]
    shentsize, shnum = struct.unpack_from("<HH", data, 58)
    syms = {}
    for i in range(shnum):
        sh = shoff + i * shentsize
        if struct.unpack_from("<I", data, sh + 4)[0] != 2:  # SHT_SYMTAB
            continue
        off, size = struct.unpack_from("<QQ", data, sh + 24)
        link = struct.unpack_from("<I", data, sh + 40)[0]
        stroff = struct.unpack_from("<Q", data, shoff + link * shentsize + 24)[0]
        for k in range(size // 24):
            name_off = struct.unpack_from("<I", data, off + 24 * k)[0]
            value = struct.unpack_from("<Q", data, off + 24 * k + 8)[0]
            end = data.index(b"\0", stroff + name_off)
            syms.setdefault(data[stroff + name_off:end].decode(errors="replace"), value)
    return entry, syms


# ------------------------------------------------------------------------------------------------
# Programs
# ------------------------------------------------------------------------------------------------
def build_program(name, source, isa=DEFAULT_ISA, bare=False, ld=None):
    """Compile one test program (with dv/sw's start-up code and library unless bare; with the
    linker script ld of dv/tests/cases, default dv/sw/link.ld) and run it on Spike; returns
    (elf, reference, skip file)."""
    d = os.path.join(BUILD, "sw")
    os.makedirs(d, exist_ok=True)
    if source.startswith("gen:"):
        src = os.path.join(BUILD, "gen", source[4:] + ".S")
        os.makedirs(os.path.dirname(src), exist_ok=True)
        rc = run([sys.executable, "dv/gen/elm_gen.py", "--seeds", "dv/gen/seeds.list", "--name",
                  source[4:], "--out", src], os.path.join(d, name + ".gen.log"), SW_TIMEOUT)
        if rc:
            raise Fail(f"generator failed (log {d}/{name}.gen.log)")
    else:
        src = source if os.path.isabs(source) else \
            os.path.join(ROOT, "dv", "tests", "cases", source)
    if not os.path.exists(src):
        raise Fail(f"missing source {src}")
    elf = os.path.join(d, name + ".elf")
    script = os.path.join("dv", "tests", "cases", ld) if ld else "dv/sw/link.ld"
    if not os.path.exists(os.path.join(ROOT, script)):
        raise Fail(f"missing linker script {script}")
    cmd = [CC] + CFLAGS + ["-Idv/sw", "-Idv/tests/cases", "-T", script, "-o", elf] + \
        ([src] if bare else ["dv/sw/crt0.S", "dv/sw/elm_lib.c", src, "-lgcc"])
    if run(cmd, os.path.join(d, name + ".cc.log"), SW_TIMEOUT):
        raise Fail(f"compile failed (log {d}/{name}.cc.log)")
    return (elf,) + spike_reference(elf, os.path.join(d, name), isa)


def spike_reference(elf, base, isa=DEFAULT_ISA, max_insns=None):
    """Run elf on Spike, at most max_insns instructions (default SPIKE_MAX_INSNS); writes
    base.ref (reference trace) and base.skip (poll loops on the HTIF words, "lo hi" in hex per
    line) and returns both paths. A program that has not ended within the bound fails."""
    log, ref, skip = base + ".spike.log", base + ".ref", base + ".skip"
    if shutil.which("dtc") is None:
        raise Fail("tool not found: dtc (Spike needs it)")
    if not re.fullmatch(r"rv64[a-z0-9_]+", isa):
        raise Fail(f"malformed Spike ISA string {isa!r}")
    entry, syms = elf_info(elf)
    if "tohost" not in syms:
        raise Fail(f"{elf} has no symbol tohost (HTIF): Spike and the testbench cannot end it")
    bound = max_insns or SPIKE_MAX_INSNS
    rc = run([SPIKE] + SPIKE_ARGS + ["--isa=" + isa, "--log=" + log, f"--instructions={bound}",
              elf], base + ".spike.out", SPIKE_TIMEOUT)
    if rc:
        raise Fail(f"Spike exit status {rc} (log {base}.spike.out)")
    # Spike stops silently, with status 0, at the bound: count the instructions it ran.
    with open(log, "rb") as f:
        ran = sum(1 for line in f if SPIKE_COMMIT.match(line))
    if ran >= bound:
        os.remove(log)
        raise Fail(f"Spike: the program did not end within {bound} instructions "
                   f"(--instructions bound; SPIKE_MAX_INSNS raises it)")
    htif = {syms[k] for k in ("tohost", "fromhost") if k in syms}
    _, polls = spike_to_ref(log, ref, entry, htif)
    with open(skip, "w") as f:
        f.write("".join(f"{lo:x} {hi:x}\n" for lo, hi in polls))
    os.remove(log)
    return ref, skip


# ------------------------------------------------------------------------------------------------
# Simulators
# ------------------------------------------------------------------------------------------------
def build_verilator(top, flists, mdir, extra=(), jobs=UNIT_BUILD_JOBS, core=False):
    os.makedirs(mdir, exist_ok=True)
    opt = [] if "OPT_FAST=" in os.environ.get("MAKEFLAGS", "") else \
        OPT_FAST + (CORE_OPT_GLOBAL if core else [])
    cmd = VERILATOR + opt + ["-j", str(jobs), "--top-module", top, "-Irtl/common", "-Mdir",
                             mdir] + list(extra)
    for f in flists:
        if not os.path.exists(os.path.join(ROOT, f)):
            raise Fail(f"missing file list {f}")
        cmd += ["-f", f]
    if run(cmd, os.path.join(mdir, "build.log"), BUILD_TIMEOUT):
        raise Fail(f"Verilator build of {top} failed (log {mdir}/build.log)")
    return os.path.join(mdir, "V" + top)


BUILD_CACHE = {}
BUILD_LOCK = threading.Lock()
BUILD_WAIT = threading.local()  # .secs: this thread's time in simulator builds (its own or shared)


def cached_build(key, build):
    """Run build() once per key; tests with the same key share its result (or its failure).
    Different keys build in parallel. The time spent here for a simulator (not a program) is
    added to BUILD_WAIT.secs, which the runner leaves out of a test's duration."""
    start = time.time()
    with BUILD_LOCK:
        entry = BUILD_CACHE.setdefault(key, [threading.Lock(), None])
    try:
        with entry[0]:
            if entry[1] is None:
                try:
                    entry[1] = build()
                except Fail as e:
                    entry[1] = e
    finally:
        if key[0] != "sw":
            BUILD_WAIT.secs = getattr(BUILD_WAIT, "secs", 0.0) + time.time() - start
    if isinstance(entry[1], Fail):
        raise entry[1]
    return entry[1]


def program(name, source, isa=DEFAULT_ISA, bare=False, ld=None):
    """build_program once per name, shared by the configurations."""
    return cached_build(("sw", name), lambda: build_program(name, source, isa, bare, ld))


def cosim_flags():
    """Verilator arguments of the lock-step co-simulation: dv/cosim/elm_cosim.cc compiled with
    Verilator's C++ compiler against the Spike wheel's headers, linked with its libriscv.so and
    libfesvr.a ($SPIKE_DATA, default the riscv/data folder beside $SPIKE's virtual
    environment). A missing wheel fails the build."""
    data = os.environ.get("SPIKE_DATA") or next(iter(sorted(glob.glob(os.path.join(
        os.path.dirname(os.path.dirname(SPIKE)), "lib", "python3*", "site-packages", "riscv",
        "data")))), "")
    lib = os.path.join(data, "lib")
    if not os.path.exists(os.path.join(lib, "libriscv.so")):
        raise Fail(f"Spike's libriscv.so not found (SPIKE_DATA={data!r})")
    return [os.path.join(ROOT, "dv", "cosim", "elm_cosim.cc"),
            os.path.join(ROOT, "dv", "cosim", "elm_cov_file.cc"),
            "-CFLAGS", f"-I{data}/include -Wno-c++20-extensions",
            "-LDFLAGS", f"-L{lib} -Wl,-rpath,{lib} -lriscv {lib}/libfesvr.a"]


def tb_binary(top, cfg):
    """The core testbench of a configuration; with ELM_COVERAGE=1 it is built with
    --coverage-user into tb_<cfg>_cov, and each run writes coverage_<program>_<cfg>.dat
    there."""
    if top == "tb_elm_core":
        cov = os.environ.get("ELM_COVERAGE", "0") not in ("", "0")
        return cached_build(("top", top, cfg), lambda: build_verilator(
            top, ["rtl/common/tech/generic/tech.f", "rtl/elm_core.f", "dv/tb/tb.f"],
            os.path.join(BUILD, "tb_" + cfg + ("_cov" if cov else "")),
            ["--x-assign", "unique", "--x-initial", "unique", f"-GCfgName=\"{cfg}\""]
            + (["--coverage-user"] if cov else []) + cosim_flags(), CORE_BUILD_JOBS, core=True))
    # Another testbench (tb= of a top.list line) has no configuration: one build for both.
    return cached_build(("top", top), lambda: build_verilator(
        top, [f"dv/unit/dv_agents/{top_flist(top)}"], os.path.join(BUILD, "unit", top)))


def top_flist(top):
    return {"elm_tb_sb_selftest": "sb_selftest.f"}.get(top, top + ".f")


# Lines of a simulation log that say why it failed (the statistics lines are left out).
DIAG = re.compile(r"tb:|TB: |^cycle \d+: |MISMATCH|%Error|%Fatal|%Warning|[Aa]ssert|SNOOP|HTIF|"
                  r"MEM|AXI CHECK|[Ee]rror|violat|FAIL:|time-out|timeout|exit code|mismatch")
STATS = re.compile(r"^(tb: \w+ configuration, |AXI: \d+ reads|loads checked|Spike check: match|cycles:|retired:|IPC:|"
                   r"marks? \d|console:|memory scoreboard: \d+ loads|"
                   r"tb_elm_safety: watchdog expired \d+ ps after the quiet start|"
                   r"ordering violations: \d+ in)")


def failure_reason(log):
    """The first line of a log that says why the test failed (the first mismatch, assertion,
    watchdog or error), or "" when there is none."""
    return diagnostics(log, 1)


def diagnostics(log, limit=6):
    """The first diagnostic lines of a log, joined by " | "."""
    out = []
    try:
        for line in open(log, errors="replace"):
            line = line.strip()
            if line and not STATS.match(line) and DIAG.search(line):
                out.append(line[:200])
                if len(out) == limit:
                    break
    except OSError:
        pass
    return " | ".join(out)


SIM_CPU = threading.local()  # .secs: CPU seconds of this thread's simulations of one test


def simulate(binary, args, log, defaults=True, cwd=None):
    try:
        rc = run([binary] + (SIM_ARGS if defaults else []) + args, log, SIM_TIMEOUT,
                 cwd=cwd or os.path.dirname(binary))
    finally:
        SIM_CPU.secs = getattr(SIM_CPU, "secs", 0.0) + RUN_CPU.secs
    if rc != 0 or last_line(log) != "PASS":
        diag = diagnostics(log)
        msg = f"exit status {rc}, last line {last_line(log)!r}"
        raise Fail(f"{msg}{': ' + diag if diag else ''} (log {log})",
                   failure_reason(log) or msg)


# ------------------------------------------------------------------------------------------------
# Lists
# ------------------------------------------------------------------------------------------------
# Durations in seconds of the builds and tests of a make test run on a fresh clone (the
# runner's $BUILD_DIR/durations.json of that run): the order of a build folder without one.
DURATION_HINTS = os.path.join(ROOT, "dv", "tests", "durations.json")


def read_durations(path):
    """{build or test name: seconds} of a durations file; {} when it is missing or unreadable."""
    try:
        with open(path) as f:
            d = json.load(f)
        if not isinstance(d, dict):
            return {}
        # Keys starting with "_" are notes (the committed file says where it came from).
        return {k: float(v) for k, v in d.items() if not k.startswith("_")}
    except (OSError, ValueError, TypeError):
        return {}


def read_list(path):
    out = []
    for line in open(path):
        f = line.split("#", 1)[0].split()
        if f:
            out.append(f)
    return out


def unit_tests():
    """(name, test, bench) per line of dv/unit/*/tests.list; bench is the line's (top, file
    list), None for a malformed line."""
    tests = []
    for lst in sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*", "tests.list"))):
        for f in read_list(lst):
            if len(f) < 3:
                tests.append(("unit:" + f[0], lambda l=lst: (_ for _ in ()).throw(
                    Fail(f"malformed line in {l}")), None))
                continue
            name, top, flist, extra = f[0], f[1], f[2], f[3:]
            tests.append(("unit:" + name, lambda n=name, t=top, fl=flist, x=extra:
                          unit_test(n, t, fl, x), (top, flist)))
    return tests


def unit_bench(top, flist):
    """The build folder name of a unit bench: one simulator per (top, file list)."""
    return top + "." + flist.replace("/", "_")


def unit_binary(top, flist):
    """The unit bench's simulator, shared by every tests.list line that names it."""
    bdir = os.path.join(BUILD, "unit", "build", unit_bench(top, flist))
    return cached_build(("unit", top, flist), lambda: build_verilator(top, [flist], bdir))


def unit_test(name, top, flist, extra):
    """Extra fields of a tests.list line are plusargs; the default seed and random-reset
    plusargs are replaced when the line gives its own."""
    binary = unit_binary(top, flist)
    mdir = os.path.join(BUILD, "unit", name)
    os.makedirs(mdir, exist_ok=True)
    simulate(binary, extra, os.path.join(mdir, "run.log"),
             defaults=not any(x.startswith("+verilator+") for x in extra), cwd=mdir)


def top_tests(cfgs, lists):
    tests = []
    for f in [f for lst in lists for f in read_list(os.path.join(ROOT, lst))]:
        name, source, opts = f[0], f[1], f[2:]
        kv = dict(o.split("=", 1) for o in opts if not o.startswith("+") and "=" in o)
        plus = [o for o in opts if o.startswith("+")]
        tb = kv.get("tb", "tb_elm_core")
        for cfg in ([kv["cfg"]] if "cfg" in kv else cfgs):
            if cfg not in cfgs:
                continue
            tests.append((f"{name}:{cfg}", lambda n=name, s=source, c=cfg, t=tb, k=kv, p=plus:
                          top_test(n, s, c, t, k, p), tb))
    return tests


FIGURE_UNITS = {"ipc": "IPC", "cpe": "cycles per element", "latency": "cycles per load",
                "bpc": "bytes per cycle", "redirect": "cycles from branch resolution to rename"}
MARKS_LINE = re.compile(r"^marks (\d+)-(\d+): (\d+) cycles \(trace\), \d+ mcycle, "
                        r"(\d+) instructions")
LOADS_LINE = re.compile(r"^loads marks (\d+)-(\d+): (\d+) loads, first retired in cycle (\d+), "
                        r"last in cycle (\d+)")
REDIRECT_LINE = re.compile(r"^redirect to rename marks (\d+)-(\d+): (\d+) events, min (\d+), "
                           r"max (\d+)")


def figure(log, spec):
    """The figure named by spec (KIND:MARKS[:COUNT]) from a test log; a missing report fails."""
    f = spec.split(":")
    kind, windows = f[0], f[1].split(",") if len(f) > 1 else []
    counted = kind in ("cpe", "bpc")
    if kind not in FIGURE_UNITS or not windows or counted != (len(f) == 3):
        raise Fail(f"malformed figure={spec}")
    marks, redirect, loads = {}, {}, {}
    for line in open(log, errors="replace"):
        m = LOADS_LINE.match(line)
        if m:
            loads[f"{m[1]}-{m[2]}"] = (int(m[3]), int(m[4]), int(m[5]))
        m = MARKS_LINE.match(line)
        if m:
            marks[f"{m[1]}-{m[2]}"] = (int(m[3]), int(m[4]))
        m = REDIRECT_LINE.match(line)
        if m:
            redirect[f"{m[1]}-{m[2]}"] = (int(m[3]), int(m[5]))
    if kind == "redirect":
        worst = None
        for w in windows:
            if w not in redirect or redirect[w][0] == 0:
                raise Fail(f"no mispredicted branch measured in marks {w} (log {log})")
            worst = max(worst or 0, redirect[w][1])
        return float(worst), f"marks {','.join(windows)}"
    w = windows[0]
    if kind == "latency":
        if w not in loads or loads[w][0] < 2:
            raise Fail(f"fewer than two loads reported in marks {w} (log {log})")
        n, first, last = loads[w]
        return (last - first) / (n - 1), f"marks {w}, {n} loads retired in cycles {first}-{last}"
    if w not in marks or marks[w][0] == 0:
        raise Fail(f"no report of marks {w} (log {log})")
    cycles, insns = marks[w]
    if kind == "ipc":
        return insns / cycles, f"marks {w}, {insns} instructions in {cycles} cycles"
    count = int(f[2])
    if kind == "bpc":
        return count / cycles, f"marks {w}, {count} bytes in {cycles} cycles"
    return cycles / count, f"marks {w}, {cycles} cycles for {count}"


def check_figure(log, cfg, kv):
    """Print the figure; in the Application configuration compare it with its target."""
    if "figure" not in kv:
        return ""
    if ("min" in kv) == ("max" in kv):
        raise Fail(f"figure={kv['figure']} needs exactly one of min= and max=")
    value, how = figure(log, kv["figure"])
    unit = FIGURE_UNITS[kv["figure"].split(":")[0]]
    limit = float(kv.get("min", kv.get("max")))
    target = (">= " if "min" in kv else "<= ") + kv.get("min", kv.get("max"))
    text = f"{value:.3f} {unit} ({how}); target {target}"
    if cfg != "application":
        return text + ", not checked in this configuration"
    met = value >= limit if "min" in kv else value <= limit
    if not met:
        raise Fail(f"target missed: {text}")
    return text + ", met"


COSIM_ISA = "rv64gc_zicntr_zihpm_zicclsm"  # the co-simulation's Spike (tb_elm_core CosimIsa)


def cosim_isa_arg(isa):
    """+cosim_isa for a test whose Spike reference runs with isa: the co-simulation's default
    extensions and every further extension of isa (e.g. _svadu)."""
    exts = COSIM_ISA.split("_")
    exts += [e for e in isa.split("_")[1:] if e not in exts]
    return "+cosim_isa=" + "_".join(exts)


def offline_arg(kv, plus):
    """+offline=0 where the co-simulation runs and no +offline= is given (see the header)."""
    cosim = kv.get("compare") != "off" and "+compare=0" not in plus and "+cosim=0" not in plus
    return ["+offline=0"] if cosim and not any(p.startswith("+offline=") for p in plus) else []


def top_test(name, source, cfg, tb, kv, plus):
    isa = kv.get("isa", DEFAULT_ISA)
    elf, ref, skip = program(name, source, isa, kv.get("sw") == "bare", kv.get("ld"))
    binary = tb_binary(tb, cfg)
    seed = zlib.crc32(f"{name}:{cfg}".encode()) & 0xffff
    args = [f"+elf={elf}", f"+ref={ref}", f"+skip_file={skip}", f"+axi_seed={seed}",
            "+axi_random=1", cosim_isa_arg(isa)] + plus
    if tb == "tb_elm_core":
        args += offline_arg(kv, plus)
    if kv.get("compare") == "off":
        args.append("+compare=0")
    if MAX_CYCLES and tb == "tb_elm_core":
        own = [int(p.split("=", 1)[1]) for p in plus if re.fullmatch(r"\+max_cycles=\d+", p)]
        args = [a for a in args if not a.startswith("+max_cycles=")]
        args.append(f"+max_cycles={min([MAX_CYCLES, TB_MAX_CYCLES] + own)}")
    log = os.path.join(BUILD, "logs", f"{name}.{cfg}.log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    simulate(binary, args, log)
    return "; ".join(t for t in (check_figure(log, cfg, kv), violations(log)) if t)


VIOL_LINE = re.compile(r"^ordering violations: (\d+) in (\d+) instructions, ([0-9.]+) per 1000")


def violations(log):
    """The LSU's ordering-violation count of a test log (elm_tb_perf), for the report line."""
    for line in open(log, errors="replace"):
        m = VIOL_LINE.match(line)
        if m:
            return f"{m[1]} ordering violations ({m[3]} per 1000 instructions)"
    return ""


KNOWN_LINE = re.compile(r"^(\S+)\s+/((?:[^/\\]|\\.)+)/\s+([-+0-9.eE]+)\.\.([-+0-9.eE]+)"
                        r"(?:\s+(.*))?$")


def known_failures():
    """known_fail.list: test (or test:cfg) to (compiled pattern or None, (low, high), reason,
    line). A malformed line (no /pattern/, no band low..high, a pattern without exactly one
    group, low > high) is kept with pattern None: it fails the test it names."""
    path = os.path.join(ROOT, "dv", "tests", "known_fail.list")
    known = {}
    if os.path.exists(path):
        for n, line in enumerate(open(path), 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            m = KNOWN_LINE.match(line)
            bad = None
            if not m:
                bad = "has no /pattern/ and figure band low..high"
            else:
                try:
                    pat, low, high = re.compile(m[2]), float(m[3]), float(m[4])
                    if pat.groups != 1:
                        bad = "pattern must have exactly one group (the figure)"
                    elif low > high:
                        bad = f"band {m[3]}..{m[4]} is empty"
                except re.error as e:
                    bad = f"bad pattern ({e})"
                except ValueError:
                    bad = f"band {m[3]}..{m[4]} is not two numbers"
            if bad:
                known[line.split()[0]] = (None, None, f"known_fail.list:{n} {bad}", n)
            else:
                known[m[1]] = (pat, (low, high), m[5] or "", n)
    return known


def known_entry(test, known):
    """The known_fail.list entry of a test: "name:cfg" first, then "name"."""
    return known.get(test) or known.get(test.rsplit(":", 1)[0]) if ":" in test else \
        known.get(test)


def verdict(test, err, known, first=None):
    """(state, counted as failed, detail) of one result under known_fail.list; first is the
    failure's first reason (the only text the pattern is matched against)."""
    k = known_entry(test, known)
    if k is None:
        return ("PASS", False, "") if err is None else ("FAIL", True, err)
    pattern, band, reason, n = k
    if pattern is None:
        return "FAIL", True, f"{reason}" + (f"; {err}" if err else "")
    if err is None:
        return "UNEXPECTED PASS", True, f"listed in known_fail.list:{n} ({reason})"
    first = err if first is None else first
    m = pattern.search(first)
    if not m:
        return "FAIL", True, (f"listed in known_fail.list:{n} for /{pattern.pattern}/ "
                              f"({reason}), but its first failure reason is another: {first}; "
                              f"{err}")
    try:
        value = float(m[1])
    except (TypeError, ValueError):
        return "FAIL", True, (f"known_fail.list:{n}: the pattern's group captured "
                              f"{m[1]!r}, not a figure; {err}")
    if not band[0] <= value <= band[1]:
        return "FAIL", True, (f"listed in known_fail.list:{n} with its figure in "
                              f"[{band[0]:g}, {band[1]:g}], but the figure is {value:g}: {err}")
    return "KNOWN FAIL", False, f"figure {value:g} in [{band[0]:g}, {band[1]:g}]: {err}"


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("-j", type=int, default=2, help="parallel tests")
    ap.add_argument("--unit-only", action="store_true")
    ap.add_argument("--top-only", action="store_true")
    ap.add_argument("--filter", action="append", default=[],
                    help="run only tests whose name contains this (repeatable: any of them)")
    ap.add_argument("--cfg", default="", help="application or management (default both)")
    ap.add_argument("--list", action="append", default=[],
                    help="top-level list (repeatable; default dv/tests/top.list)")
    ap.add_argument("--sw-only", action="store_true", help="build programs and Spike traces")
    ap.add_argument("--run", metavar="ELF", help="run one program and print its figures")
    ap.add_argument("--isa", default=DEFAULT_ISA, help="Spike ISA string of --run")
    a, plus = ap.parse_known_args()
    bad = [p for p in plus if not p.startswith("+")]
    if bad or (plus and not a.run):
        ap.error(f"unexpected arguments {' '.join(plus)} (plusargs go with --run)")
    lists = a.list or [os.path.join("dv", "tests", "top.list")]
    cfgs = [a.cfg] if a.cfg else CFGS
    for c in cfgs:
        if c not in CFGS:
            sys.exit(f"unknown configuration {c}")
    if a.run:
        return run_one(a.run, cfgs[0], a.isa, plus)
    if a.sw_only:
        failed = 0
        for f in [f for lst in lists for f in read_list(os.path.join(ROOT, lst))]:
            kv = dict(o.split("=", 1) for o in f[2:] if not o.startswith("+") and "=" in o)
            try:
                build_program(f[0], f[1], kv.get("isa", DEFAULT_ISA), kv.get("sw") == "bare",
                              kv.get("ld"))
                print(f"built {f[0]}")
            except Fail as e:
                print(f"FAIL {f[0]}: {e}")
                failed += 1
        return 1 if failed else 0
    # Order: the core testbenches of the configurations with selected tests, then the other
    # testbenches (tb=) and the unit benches of the selected tests, each build a task of its own
    # (no test waits idle for a build it could have started); then the unit tests, then the
    # top-level tests, which wait for the core testbenches. Builds and tests each longest first, by
    # the durations of the previous run ($BUILD_DIR/durations.json) or, for one not in it, by the
    # committed DURATION_HINTS of a run on a fresh clone; one in neither goes first. A test's
    # duration leaves out its wait for a simulator build.
    def selected(name):
        return not a.filter or any(f in name for f in a.filter)

    units = [] if a.top_only else [t for t in unit_tests() if selected(t[0])]
    tops = [] if a.unit_only else [t for t in top_tests(cfgs, lists) if selected(t[0])]
    core = {t[0].rsplit(":", 1)[1] for t in tops if t[2] == "tb_elm_core"}
    builds = [(f"build:tb_elm_core:{c}", lambda c=c: tb_binary("tb_elm_core", c) and None)
              for c in cfgs if c in core]
    other = sorted({(t[2], t[0].rsplit(":", 1)[1]) for t in tops if t[2] != "tb_elm_core"})
    benches = [(f"build:{tb}", lambda tb=tb, c=c: tb_binary(tb, c) and None)
               for tb, c in dict(other).items()]
    for top, fl in sorted({t[2] for t in units if t[2]}):
        benches.append((f"build:unit:{unit_bench(top, fl)}", lambda top=top, fl=fl:
                        unit_binary(top, fl) and None))
    units, tops = [t[:2] for t in units], [t[:2] for t in tops]
    dur_path = os.path.join(BUILD, "durations.json")
    durations = read_durations(dur_path)
    cost = read_durations(DURATION_HINTS)
    cost.update(durations)

    def longest_first(ts):
        return sorted(ts, key=lambda t: -cost.get(t[0], 1e9))

    tests = longest_first(builds) + longest_first(benches) + longest_first(units) + \
        longest_first(tops)
    known = known_failures()
    results = {}
    sim_cpu = {"unit": 0.0, "top": 0.0}  # CPU seconds of the simulations, per kind of test

    def one(t):
        start = time.time()
        BUILD_WAIT.secs = 0.0
        SIM_CPU.secs = 0.0

        def secs():
            wait = 0.0 if t[0].startswith("build:") else BUILD_WAIT.secs
            return time.time() - start - wait

        try:
            info = t[1]()
            return t[0], None, info, secs(), None, SIM_CPU.secs
        except Fail as e:
            return t[0], str(e), None, secs(), e.reason, SIM_CPU.secs
        except Exception as e:  # a crash of the runner is a failure of that test
            return t[0], f"runner error: {e!r}", None, secs(), None, SIM_CPU.secs

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, a.j)) as ex:
        futures = [ex.submit(one, t) for t in tests]
        for fut in concurrent.futures.as_completed(futures):
            name, err, info, secs, first, cpu = fut.result()
            if name.startswith("build:"):
                # A build of 5 s or less was up to date: the last real build's duration stands.
                if not err and (secs > 5 or name not in durations):
                    durations[name] = round(secs, 1)
                print(f"{'FAIL' if err else 'built'} {name} ({secs:.0f} s){': ' + err if err else ''}",
                      flush=True)
                continue
            state, counted, detail = verdict(name, err, known, first)
            results[name] = (state, counted)
            durations[name] = round(secs, 1)
            sim_cpu["unit" if name.startswith("unit:") else "top"] += cpu
            detail = detail or (info or "")
            print(f"{state} {name} ({secs:.0f} s, {cpu:.1f} s CPU)"
                  f"{': ' + detail if detail else ''}", flush=True)
    os.makedirs(BUILD, exist_ok=True)
    with open(dur_path, "w") as f:
        json.dump(durations, f, indent=0, sort_keys=True)
    passed = sum(1 for st, _ in results.values() if st == "PASS")
    kfail = sorted(n for n, (st, _) in results.items() if st == "KNOWN FAIL")
    failed = sum(1 for _, c in results.values() if c)
    for n in kfail:
        print(f"known failure: {n} ({known_entry(n, known)[2]})")
    print(f"simulation CPU time: top-level tests {sim_cpu['top']:.0f} s, unit tests "
          f"{sim_cpu['unit']:.0f} s")
    print(f"{passed} passed, {failed} failed" + (f", {len(kfail)} known failures" if kfail else ""))
    return 1 if failed else 0


def run_one(prog, cfg, isa, plus):
    """Run one program: any bare-metal ELF that runs on Spike, or a C or assembly source that
    is compiled with dv/sw first. Spike's reference, the skip file and the log go to a new
    directory under $BUILD_DIR/run."""
    try:
        prog = os.path.abspath(prog)
        if not os.path.exists(prog):
            raise Fail(f"missing {prog}")
        base = os.path.splitext(os.path.basename(prog))[0]
        os.makedirs(os.path.join(BUILD, "run"), exist_ok=True)
        rdir = tempfile.mkdtemp(prefix=f"{base}.{cfg}.", dir=os.path.join(BUILD, "run"))
        if prog.endswith((".c", ".S")):
            elf = os.path.join(rdir, base + ".elf")
            cmd = [CC] + CFLAGS + ["-Idv/sw", "-Idv/tests/cases", "-T", "dv/sw/link.ld", "-o",
                                   elf, "dv/sw/crt0.S", "dv/sw/elm_lib.c", prog, "-lgcc"]
            if run(cmd, os.path.join(rdir, "cc.log"), SW_TIMEOUT):
                raise Fail(f"compile failed (log {rdir}/cc.log)")
        else:
            elf = prog
        # Spike's bound: SPIKE_MAX_INSNS, or more where +max_cycles= allows the core more.
        cyc = [int(p.split("=", 1)[1]) for p in plus
               if re.fullmatch(r"\+max_cycles=\d+", p)]
        bound = max([SPIKE_MAX_INSNS] + [c * 4 for c in cyc])
        ref, skip = spike_reference(elf, os.path.join(rdir, base), isa, bound)
        binary = tb_binary("tb_elm_core", cfg)
        # A bare +axi_random (or +axi_random=N) selects random AXI timing.
        args = [p if p != "+axi_random" else "+axi_random=1" for p in plus]
        args.append(cosim_isa_arg(isa))
        args += offline_arg({}, plus)
        log = os.path.join(rdir, "sim.log")
        print(f"run directory: {rdir}")
        rc = run([binary] + SIM_ARGS + [f"+elf={elf}", f"+ref={ref}", f"+skip_file={skip}"] +
                 args, log, SIM_TIMEOUT, cwd=rdir)
        for line in open(log, errors="replace"):
            if re.match(r"(cycles|retired|IPC|marks|mark|Spike check|Co-simulation|console|tb|"
                        r"HTIF):", line):
                print(line.rstrip())
        ok = rc == 0 and last_line(log) == "PASS"
        if not ok:
            print("reason: " + (failure_reason(log) or
                                f"exit status {rc}, last line {last_line(log)!r}"))
        print(last_line(log) or "FAIL")
        return 0 if ok else 1
    except Fail as e:
        print(f"FAIL: {e}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
