#!/usr/bin/env python3
"""make mutants: one-line RTL faults, each applied to a copy of the tree and run against the test
that is expected to catch it (Python standard library, shuf, the project's test runner).

The 30 lines were drawn once, from the logic lines of rtl/<unit>/*.sv (packages and the
technology models left out; a logic line is a one-line assign, a procedural assignment whose
right-hand side is not a bare name or constant, or an if condition, outside the header, the
assertions and the `ifndef SYNTHESIS blocks), split into control lines (conditions, and
assignments to valid, ready, state, pointer, count, enable, select, flush, hit and similar
signals, and one-bit decisions: logical operators and equality compares) and datapath lines;
parameter conditions, the reset branch and the sinks of unused inputs are not logic lines.
Fifteen were drawn from each pool, by:

  python3 dv/scripts/mutants.py draw     # writes $BUILD_DIR/mutants/pool_{control,datapath}.txt
  shuf -n 15 --random-source=<(yes elmwood-mutants) $BUILD_DIR/mutants/pool_control.txt
  shuf -n 15 --random-source=<(yes elmwood-mutants) $BUILD_DIR/mutants/pool_datapath.txt

(`draw` runs the two shuf commands itself and prints the drawn lines.) dv/mutants/mutants.tsv
holds, per drawn line: id, unit, class, file, line, the smallest configuration that has the
line, the test expected to catch the fault, old text, new text, and the expectation: "kill", or
"equivalent: <reason>" (proved with eqy, the proof named in the reason), or "waived: <reason>".

  python3 dv/scripts/mutants.py run [-j 2] [--id N ...]

copies the tree (git ls-files) for each mutant, replaces old text by new text on that line (the
line must hold the old text once), and runs the test in the copy: a unit bench with
dv/scripts/run_tests.py, a top-level test with dv/scripts/coverage.py on the core testbench
build of make coverage ($BUILD_DIR/tb_<cfg>_cov, copied into the copy once, so that Verilator
rebuilds only the files the fault changes and one core build serves both targets). Before the
mutants, every named test runs once on an unchanged copy and must pass; its cycle count there
(the testbench's "cycles:" line, kept in $BUILD_DIR/mutants/cycles.tsv) bounds the top-level
test under a mutant: +max_cycles of CYCLE_MARGIN times it plus CYCLE_SLACK (the runner's
ELM_MAX_CYCLES), so that a fault that keeps the program from ending stops at the testbench's
cycle bound. A mutant is killed when its test fails; a build error, a runner error or a
wall-clock time-out is not a kill (the testbenches' cycle watchdogs and cycle bound are), and
a top-level mutant without the cycle count of its unchanged run is not run. Core-testbench
mutants run one at a time in one copy, next to one unit-bench mutant at a time in copies of
their own. Results of earlier calls (other --id sets) are kept in
$BUILD_DIR/mutants/results.tsv. Exit status 1 when a mutant expected to be killed survives or
was not run, or when more than two are waived.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BUILD = os.path.abspath(os.environ.get("BUILD_DIR", os.path.join(ROOT, "build", "cov")))
MDIR = os.path.join(BUILD, "mutants")
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "class", "file", "line", "cfg", "test", "old", "new", "expect"]
SHUF_SOURCE = "elmwood-mutants"
PER_POOL = 15
TEST_TIMEOUT = 2400  # wall-clock seconds per run of the runner (a build included)
# Cycle bound of a top-level test under a mutant: CYCLE_MARGIN times the cycles of the test's
# unchanged run (the baseline) plus CYCLE_SLACK, the testbench's retire watchdog. A fault that
# keeps the program from ending while it still retires (a trap loop) then stops at the
# testbench's cycle bound, which is a kill, long before the wall-clock limit; a fault that only
# slows the program down by less than that runs to the program's end.
CYCLE_MARGIN = 4
CYCLE_SLACK = 20000
CYCLES_LINE = re.compile(r"^cycles: (\d+)$")

# ------------------------------------------------------------------------------------------------
# Drawing the lines
# ------------------------------------------------------------------------------------------------
CONTROL_NAME = re.compile(
    r"(valid|vld|ready|rdy|req|ack|gnt|grant|state|busy|full|empty|flush|stall|kill|squash|hit|"
    r"miss|_en\b|_en_|^en\b|we\b|wen|sel|cnt|count|ptr|head|tail|pend|done|fire|stop|hold|lock|"
    r"retire|redirect|replay|alloc|free|credit|timer|idle|drain|start|last|first|mask|take|"
    r"block|fault|err|trap|exc|irq|expire|wait|taken|mispred|match|older|commit|wake|spec)", re.I)
NOT_LOGIC = re.compile(
    r"^(logic|wire|reg|int|integer|bit|byte|localparam|parameter|typedef|genvar|input|output|"
    r"inout|import|module|endmodule|function|endfunction|return|for\b|automatic|static|unique|"
    r"priority|default\s*:|case|endcase|begin|end\b|else\s*$|\.|`|initial)")
IF_LINE = re.compile(r"^(end\s+)?(else\s+)?if\s*\(.+\)")
ASSIGN_LINE = re.compile(
    r"^(assign\s+)?([A-Za-z_][\w.]*)(\s*\[[^=]*\])*(\.\w+)*\s*(<=|=)\s*([^=].*);")
BARE_RHS = re.compile(r"^([A-Za-z_][\w.]*|'[01]|\d*'[bdh][0-9a-fA-F_]+|\d+|'\{default:.*\})$")


def logic_lines():
    """(control, datapath) lists of "file:line:text" for every logic line of the RTL units."""
    control, datapath = [], []
    for unit in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        udir = os.path.join(ROOT, "rtl", unit)
        if unit == "pkg" or not os.path.isdir(udir):
            continue
        for name in sorted(os.listdir(udir)):
            if not name.endswith(".sv") or name.endswith("_pkg.sv"):
                continue
            rel = f"rtl/{unit}/{name}"
            header = skip = False
            for n, raw in enumerate(open(os.path.join(ROOT, rel)), 1):
                code = raw.split("//")[0].strip()
                if re.match(r"^module\b", code):
                    header = True
                if header:
                    header = not re.match(r"^\);", code)
                    continue
                if code.startswith("`ifndef SYNTHESIS"):
                    skip = True
                if skip:
                    skip = not code.startswith("`endif")
                    continue
                if not code or re.search(r"assert|assume|cover|\$error|\$fatal|\$info", code) or \
                        code.count("(") != code.count(")"):
                    continue
                text = raw.rstrip("\n").replace("\t", " ")
                if IF_LINE.match(code):
                    cond = code[code.index("(") + 1:code.rindex(")")]
                    names = re.findall(r"[A-Za-z_][\w.]*", cond)
                    # Elaboration-time conditions on parameters and the reset branch are not
                    # logic that a fault on one line can change.
                    if any(x[0].islower() and not x.startswith("Cfg.") for x in names) and \
                            not re.fullmatch(r"!\s*rst_ni", cond.strip()):
                        control.append(f"{rel}:{n}:{text}")
                    continue
                m = ASSIGN_LINE.match(code)
                if m and not NOT_LOGIC.match(code) and not BARE_RHS.match(m[6].strip()) and \
                        not m[2].startswith("unused"):
                    rhs = m[6].strip()
                    decision = CONTROL_NAME.search(m[2]) or re.search(r"&&|\|\||==|!=", rhs) \
                        or rhs.startswith("!")
                    (control if decision else datapath).append(
                        f"{rel}:{n}:{text}")
    return control, datapath


def draw():
    os.makedirs(MDIR, exist_ok=True)
    pools = dict(zip(("control", "datapath"), logic_lines()))
    for kind, lines in pools.items():
        path = os.path.join(MDIR, f"pool_{kind}.txt")
        with open(path, "w") as f:
            f.write("\n".join(lines) + "\n")
        cmd = f"shuf -n {PER_POOL} --random-source=<(yes {SHUF_SOURCE}) {path}"
        print(f"# {kind}: {len(lines)} lines; {cmd}")
        out = subprocess.run(["bash", "-c", cmd], capture_output=True, text=True, check=True)
        print(out.stdout, end="")
    return 0


# ------------------------------------------------------------------------------------------------
# Running the mutants
# ------------------------------------------------------------------------------------------------
def read_table():
    rows = []
    with open(TABLE, newline="") as f:
        for row in csv.DictReader((l for l in f if not l.startswith("#")), delimiter="\t"):
            if set(COLUMNS) - set(row) or any(row[c] in (None, "") for c in COLUMNS):
                sys.exit(f"{TABLE}: malformed row {row}")
            rows.append(row)
    return rows


def copy_tree(dest):
    """A fresh copy of the tracked files of the tree at dest (kept build folders survive)."""
    files = subprocess.run(["git", "ls-files", "-z"], cwd=ROOT, capture_output=True,
                           check=True).stdout.decode().split("\0")
    for rel in filter(None, files):
        src, dst = os.path.join(ROOT, rel), os.path.join(dest, rel)
        if not os.path.isfile(src):
            continue
        os.makedirs(os.path.dirname(dst), exist_ok=True)
        if not os.path.exists(dst) or open(src, "rb").read() != open(dst, "rb").read():
            shutil.copy(src, dst)


def apply(tree, row):
    """Replace old text by new text on the row's line of the copy; the line must hold it once."""
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n")
    n = int(row["line"]) - 1
    if n >= len(lines) or lines[n].count(row["old"]) != 1:
        raise RuntimeError(f"{row['file']}:{row['line']} does not hold {row['old']!r} once")
    lines[n] = lines[n].replace(row["old"], row["new"])
    with open(path, "w") as f:
        f.write("\n".join(lines))


def restore(tree, row):
    shutil.copy(os.path.join(ROOT, row["file"]), os.path.join(tree, row["file"]))


CYCLES_LOCK = threading.Lock()


def log_cycles(path):
    """The cycle count of a top-level test's log (the testbench's "cycles: N"), or None."""
    try:
        for line in open(path, errors="replace"):
            m = CYCLES_LINE.match(line.strip())
            if m:
                return int(m[1])
    except OSError:
        pass
    return None


def read_cycles():
    """{test:cfg: cycles of its unchanged run} of $BUILD_DIR/mutants/cycles.tsv."""
    out = {}
    try:
        for line in open(os.path.join(MDIR, "cycles.tsv")):
            f = line.split()
            if len(f) == 2 and f[1].isdigit():
                out[f[0]] = int(f[1])
    except OSError:
        pass
    return out


def note_cycles(name, log):
    """Keep the cycle count of the unchanged run of name (test:cfg) from its log; returns it,
    or None when the log has none."""
    n = log_cycles(log)
    if n is None:
        return None
    with CYCLES_LOCK:
        c = read_cycles()
        c[name] = n
        with open(os.path.join(MDIR, "cycles.tsv"), "w") as f:
            f.write("".join(f"{k}\t{v}\n" for k, v in sorted(c.items())))
    return n


RAN = set()  # logs written by this process
RESULT = re.compile(r"^(PASS|FAIL|KNOWN FAIL|UNEXPECTED PASS) (\S+) \(\d+ s(?:, [0-9.]+ s CPU)?\)"
                    r"(?:: (.*))?$")
NOT_A_KILL = re.compile(r"Verilator build of|compile failed|time-out after|runner error|"
                        r"tool not found|missing (file|source)|generator failed")


def run_test(tree, row, log, core_tests=(), max_cycles=0):
    """(state, detail) of the row's test in the copy: pass, fail (a kill), or error. Unit
    benches run with the test runner; top-level tests with dv/scripts/coverage.py, whose core
    testbench build (seeded from $BUILD_DIR/tb_<cfg>_cov of make coverage) the copy reuses.
    core_tests: run these top-level tests in one call (the baseline) and read the row's.
    max_cycles: the cycle bound of a top-level test (the runner's ELM_MAX_CYCLES)."""
    test = row["test"]
    name = test if test.startswith("unit:") else f"{test}:{row['cfg']}"
    if test.startswith("unit:"):
        args = [sys.executable, "dv/scripts/run_tests.py", "-j", "1", "--unit-only", "--filter",
                test]
    else:
        seed = os.path.join(BUILD, f"tb_{row['cfg']}_cov")
        mine = os.path.join(tree, "build", f"tb_{row['cfg']}_cov")
        if not os.path.exists(mine):
            if not os.path.exists(os.path.join(seed, "Vtb_elm_core")):
                return "error", f"no coverage build {seed} to start from (run make coverage)"
            os.makedirs(os.path.dirname(mine), exist_ok=True)
            subprocess.run(["cp", "-a", seed, mine], check=True)
            # The testbench's own C sources are named by paths relative to the build folder:
            # their objects and dependency files are rebuilt in the copy.
            for f in os.listdir(mine):
                if f.endswith((".o", ".d")) and not f.startswith(("V", "verilated")):
                    os.remove(os.path.join(mine, f))
        args = [sys.executable, "dv/scripts/coverage.py", "-j", "2" if core_tests else "1",
                "--cfg", row["cfg"], "--tests", ",".join(core_tests or [test])]
    # C++ at -O0 (make's command-line variables through MAKEFLAGS): a unit bench compiles in
    # seconds, and a core rebuild after a fault recompiles only the files the fault changes.
    env = dict(os.environ, BUILD_DIR=os.path.join(tree, "build"),
               MAKEFLAGS="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
               ELM_MAX_CYCLES=str(max_cycles) if max_cycles else "")
    if not (core_tests and log in RAN):
        RAN.add(log)
        try:
            with open(log, "w") as f:
                subprocess.run(args, cwd=tree, env=env, stdout=f, stderr=subprocess.STDOUT,
                               timeout=TEST_TIMEOUT * (3 if core_tests else 1))
        except subprocess.TimeoutExpired:
            return "error", f"wall-clock time-out after {TEST_TIMEOUT} s"
    for line in open(log, errors="replace"):
        line = line.rstrip("\n")
        if line.startswith("FAIL build:") or line.startswith("coverage: FAIL: Verilator"):
            return "error", line
        m = RESULT.match(line)
        if m and m[2] == name:
            detail = m[3] or ""
            if m[1] == "PASS":
                return "pass", ""
            if NOT_A_KILL.search(detail):
                return "error", detail
            return "fail", detail
    return "error", f"no result line for {name} (log {log})"


def baseline(rows, log):
    """Every named test on an unchanged copy: the top-level ones in one call on the core copy
    (whose build the core mutants then reuse), the unit ones in a copy of their own. Returns
    the number that did not pass."""
    bad = 0
    core = {(r["test"], r["cfg"]) for r in rows if not r["test"].startswith("unit:")}
    units = sorted({r["test"] for r in rows if r["test"].startswith("unit:")})

    def core_part():
        n = 0
        tree = os.path.join(MDIR, "core")
        copy_tree(tree)
        for cfg in sorted({c for _, c in core}):
            names = sorted(t for t, c in core if c == cfg)
            for t in names:
                state, detail = run_test(tree, {"test": t, "cfg": cfg}, log(f"base_core_{cfg}"),
                                         names)
                if state == "pass" and note_cycles(f"{t}:{cfg}", os.path.join(
                        tree, "build", "logs", f"{t}.{cfg}.log")) is None:
                    state, detail = "error", "no cycle count in its log"
                print(f"baseline {t}:{cfg}: {state}{': ' + detail[:300] if detail else ''}",
                      flush=True)
                n += state != "pass"
        return n

    def unit_part():
        n = 0
        tree = os.path.join(MDIR, "base_unit")
        copy_tree(tree)
        for t in units:
            state, detail = run_test(tree, {"test": t, "cfg": "-"}, log("base_" + t[5:]))
            print(f"baseline {t}: {state}{': ' + detail[:300] if detail else ''}", flush=True)
            n += state != "pass"
        return n

    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as ex:
        futs = [ex.submit(core_part), ex.submit(unit_part)]
        bad = sum(f.result() for f in futs)
    return bad


def mutant(row, log):
    """(verdict, detail, seconds) of one mutant: core-testbench mutants in the shared core
    copy (its build folder reused), unit-bench mutants in a copy of their own."""
    start = time.time()
    unit = row["test"].startswith("unit:")
    tree = os.path.join(MDIR, f"m{int(row['id']):02d}" if unit else "core")
    copy_tree(tree)
    bound = 0
    if not unit:
        base = read_cycles().get(f"{row['test']}:{row['cfg']}")
        if base is None:
            return "not run", "no cycle count of the test's unchanged run", time.time() - start
        bound = CYCLE_MARGIN * base + CYCLE_SLACK
    try:
        apply(tree, row)
    except RuntimeError as e:
        return "not run", str(e), time.time() - start
    try:
        state, detail = run_test(tree, row, log(f"m{int(row['id']):02d}"), max_cycles=bound)
    finally:
        restore(tree, row)
    if bound:
        detail = f"+max_cycles={bound}" + (f": {detail}" if detail else "")
    verdict = {"fail": "killed", "pass": "survived", "error": "not run"}[state]
    return verdict, detail, time.time() - start


def run(a):
    rows = read_table()
    if a.id:
        rows = [r for r in rows if int(r["id"]) in a.id]
    os.makedirs(MDIR, exist_ok=True)

    def log(key):
        return os.path.join(MDIR, key + ".log")

    if a.baseline_from:
        # Top-level tests: the unchanged-tree runs are those of a make coverage log (the same
        # build); each core mutant waits for its test's line there.
        rows_base = [r for r in rows if r["test"].startswith("unit:")]
    else:
        rows_base = rows
    if not a.no_baseline:
        bad = baseline(rows_base, log)
        if bad:
            print(f"{bad} baseline runs did not pass: no mutant verdict without them")
            return 1
    # Two at a time: one queue of core-testbench mutants (one build folder), one of unit-bench
    # mutants.
    results = {}
    lock = threading.Lock()

    def base_state(r):
        """PASS, another state, or None (not yet) of the row's test in --baseline-from."""
        name = f"{r['test']}:{r['cfg']}"
        for line in open(a.baseline_from, errors="replace"):
            m = RESULT.match(line.rstrip("\n"))
            if m and m[2] == name:
                return m[1]
        return None

    def worker(queue):
        for r in queue:
            if a.baseline_from and not r["test"].startswith("unit:"):
                deadline = time.time() + 3600
                while base_state(r) is None and time.time() < deadline:
                    time.sleep(30)
                state = base_state(r)
                if state == "PASS" and note_cycles(f"{r['test']}:{r['cfg']}", os.path.join(
                        BUILD, "logs", f"{r['test']}.{r['cfg']}.log")) is None:
                    state = "PASS without a cycle count in its log"
                if state != "PASS":
                    with lock:
                        results[int(r["id"])] = (r, "not run", f"baseline {state}")
                        print(f"mutant {r['id']}: not run: baseline of {r['test']} {state}",
                              flush=True)
                    continue
                print(f"baseline {r['test']}:{r['cfg']}: pass ({a.baseline_from})", flush=True)
            verdict, detail, secs = mutant(r, log)
            with lock:
                results[int(r["id"])] = (r, verdict, detail)
                print(f"mutant {r['id']} {r['file']}:{r['line']} {r['test']}:{r['cfg']}: "
                      f"{verdict} ({secs:.0f} s){': ' + detail[:300] if detail else ''}",
                      flush=True)

    order = [l.split()[0] for l in open(os.path.join(ROOT, "dv", "tests", "top.list"))
             if l.strip() and not l.startswith("#")]
    queues = [sorted([r for r in rows if not r["test"].startswith("unit:")],
                     key=lambda r: order.index(r["test"]) if r["test"] in order else 0),
              [r for r in rows if r["test"].startswith("unit:")]]
    threads = [threading.Thread(target=worker, args=(q,)) for q in queues]
    for t in threads:
        t.start()
    for t in threads:
        t.join()
    # Results of earlier calls (other --id sets) are kept; the verdict covers the whole table.
    path = os.path.join(MDIR, "results.tsv")
    merged = {}
    if os.path.exists(path):
        for line in open(path).read().splitlines()[1:]:
            f = line.split("\t")
            if len(f) >= 2:
                merged[int(f[0])] = (f[1], f[3] if len(f) > 3 else "")
    for i, (r, verdict, detail) in results.items():
        merged[i] = (verdict, detail)
    table = read_table()
    bad = killed = 0
    with open(path, "w") as f:
        f.write("id\tverdict\texpect\tdetail\n")
        for r in table:
            i = int(r["id"])
            verdict, detail = merged.get(i, ("not run", ""))
            f.write(f"{i}\t{verdict}\t{r['expect']}\t{detail}\n")
            explained = verdict == "survived" and r["expect"].split(":")[0] in ("equivalent",
                                                                               "waived")
            killed += verdict == "killed"
            if verdict != "killed" and not explained:
                bad += 1
                print(f"mutant {i} ({r['file']}:{r['line']}): {verdict}, expected {r['expect']}")
    waived = sum(1 for r in table if r["expect"].startswith("waived"))
    print(f"mutants: {len(table)} in the table, {killed} killed, {len(table) - killed} not "
          f"killed ({bad} unexplained), {waived} waived (at most 2); results in {path}")
    return 1 if bad or waived > 2 else 0


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("cmd", choices=["draw", "run"])
    ap.add_argument("-j", type=int, default=2, help="mutants at a time (at most 2)")
    ap.add_argument("--id", type=int, action="append", default=[], help="run only this mutant")
    ap.add_argument("--baseline-from", default="", metavar="LOG",
                    help="a make coverage log whose results are the top-level tests' unchanged "
                    "runs (same build)")
    ap.add_argument("--no-baseline", action="store_true",
                    help="skip the unchanged-tree runs (only after they passed in this folder)")
    a = ap.parse_args()
    a.j = max(1, min(a.j, 2))
    return draw() if a.cmd == "draw" else run(a)


if __name__ == "__main__":
    sys.exit(main())
