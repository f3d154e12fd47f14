#!/usr/bin/env python3
"""make coverage: line, branch and functional coverage of the core from the top-level tests
(Python standard library, Verilator, verilator_coverage, the project's test runner).

  coverage.py [-j 2] [--cfg application|management ...] [--filter TEXT] [--tests A,B]
              [--stop-at HH:MM] [--no-build] [--also LOG] [--report-only]

1. Builds the core testbench of each configuration with Verilator's --coverage-line (line and
   branch points) and --coverage-user (the covergroups of dv/coverage/) into
   $BUILD_DIR/tb_<cfg>_cov (the runner's other flags and the co-simulation unchanged; C++ at
   -O1).
2. Runs the tests of dv/tests/top.list on it with dv/scripts/run_tests.py's functions (the
   scoreboard self-tests, which do not hold the core, are left out); each run writes
   coverage_<test>_<cfg>.dat. Old data files are removed first.
3. Merges the data files of the tests that passed or failed for their known reason with
   verilator_coverage -write, per configuration and in total, and annotates the sources
   (verilator_coverage --annotate) into $BUILD_DIR/coverage/annotated.
4. Reports, from the merged file, line coverage (the source lines of Verilator's line points)
   and branch coverage (its branch points) per unit folder of rtl/ and in total, after the
   exclusions of dv/coverage/exclusions.txt (each with its reason), and the cover points of
   dv/coverage/cover_points.txt (the test plan's): every bin of each hit, or listed as missed.

Exit status 1 when the total line or branch coverage is under 90 %, a cover point has a missed
bin, an exclusion has no reason, or a step cannot run (build, a missing data file of a test
that ran, verilator_coverage); a failing test is reported and its data left out.
"""
import argparse
import concurrent.futures
import fnmatch
import glob
import os
import re
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
import run_tests as rt  # noqa: E402  (the runner's build and test functions, BUILD_DIR included)

COVDIR = os.path.join(rt.BUILD, "coverage")
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions.txt")
COVER_POINTS = os.path.join(ROOT, "dv", "coverage", "cover_points.txt")
TARGET = 90.0
COV_FLAGS = ["--coverage-line", "--coverage-user"]
# The instrumented model is about 50 MB of C++: -O1 compiles it in minutes where the default -Os
# takes hours on a shared machine, and simulates at a similar speed.
OPT_FLAGS = ["-MAKEFLAGS", "OPT_FAST=-O0", "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS",
             "OPT_GLOBAL=-O0"]


class Fail(Exception):
    pass


def build(cfg):
    """The coverage build of the core testbench, registered as the runner's core testbench."""
    mdir = os.path.join(rt.BUILD, "tb_" + cfg + "_cov")
    return rt.cached_build(("top", "tb_elm_core", cfg), lambda: rt.build_verilator(
        "tb_elm_core", ["rtl/common/tech/generic/tech.f", "rtl/elm_core.f", "dv/tb/tb.f"], mdir,
        ["--x-assign", "unique", "--x-initial", "unique", f"-GCfgName=\"{cfg}\""] + COV_FLAGS +
        OPT_FLAGS + rt.cosim_flags()))


def run_tests(cfgs, filt, jobs, stop_at=None, names=(), no_build=False, keep=False):
    """Run the top-level tests in list order; returns {test: (state, data file)} for every test
    that ran. With stop_at (seconds since the epoch) no test starts after that time: the ones
    left are reported as not run."""
    for cfg in cfgs:
        if no_build:
            binary = os.path.join(rt.BUILD, "tb_" + cfg + "_cov", "Vtb_elm_core")
            if not os.path.exists(binary):
                raise Fail(f"--no-build: {binary} does not exist")
            rt.BUILD_CACHE[("top", "tb_elm_core", cfg)] = [threading.Lock(), binary]
        else:
            print(f"coverage: building tb_{cfg}_cov", flush=True)
            binary = build(cfg)
        if not keep:
            for old in glob.glob(os.path.join(os.path.dirname(binary), "coverage_*.dat")):
                os.remove(old)
    lists = [os.path.join("dv", "tests", "top.list")]
    kv_of = {}
    for f in rt.read_list(os.path.join(ROOT, lists[0])):
        kv_of[f[0]] = dict(o.split("=", 1) for o in f[2:] if "=" in o and not o.startswith("+"))
    tests = [t for t in rt.top_tests(cfgs, lists) if filt in t[0] and
             (not names or t[0].rsplit(":", 1)[0] in names) and
             kv_of[t[0].rsplit(":", 1)[0]].get("tb", "tb_elm_core") == "tb_elm_core"]
    known = rt.known_failures()
    results = {}

    def one(t):
        start = time.time()
        if stop_at and start > stop_at:
            return t[0], "NOT RUN", 0.0
        try:
            t[1]()
            return t[0], None, time.time() - start
        except rt.Fail as e:
            return t[0], str(e), time.time() - start
        except Exception as e:  # a crash of the runner is a failure of that test
            return t[0], f"runner error: {e!r}", time.time() - start

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as ex:
        for fut in concurrent.futures.as_completed([ex.submit(one, t) for t in tests]):
            name, err, secs = fut.result()
            if err == "NOT RUN":
                print(f"NOT RUN {name}: the --stop-at time had passed", flush=True)
                continue
            state, _, detail = rt.verdict(name, err, known)
            test, cfg = name.rsplit(":", 1)
            dat = os.path.join(rt.BUILD, f"tb_{cfg}_cov", f"coverage_{test}_{cfg}.dat")
            results[name] = (state, dat)
            print(f"{state} {name} ({secs:.0f} s){': ' + detail[:300] if detail else ''}",
                  flush=True)
    return results


def merge(results, cfgs):
    """verilator_coverage -write per configuration and in total; returns the total file."""
    os.makedirs(COVDIR, exist_ok=True)
    used = {}
    for name, (state, dat) in sorted(results.items()):
        if state not in ("PASS", "KNOWN FAIL"):
            continue
        if not os.path.exists(dat):
            raise Fail(f"{name} ran ({state}) but wrote no coverage data ({dat})")
        used.setdefault(name.rsplit(":", 1)[1], []).append(dat)
    if not used:
        raise Fail("no coverage data: no test passed")
    for cfg, files in used.items():
        tool(["verilator_coverage", "-write", os.path.join(COVDIR, f"merged_{cfg}.dat")] + files)
    total = os.path.join(COVDIR, "merged.dat")
    tool(["verilator_coverage", "-write", total] +
         [os.path.join(COVDIR, f"merged_{c}.dat") for c in used])
    tool(["verilator_coverage", "--annotate", os.path.join(COVDIR, "annotated"), total])
    return total, {c: len(f) for c, f in used.items()}


def tool(cmd):
    log = os.path.join(COVDIR, "verilator_coverage.log")
    if rt.run(cmd, log, 1800):
        raise Fail(f"{' '.join(cmd[:2])} failed (log {log})")


# ------------------------------------------------------------------------------------------------
# Report
# ------------------------------------------------------------------------------------------------
POINT = re.compile(r"^C '(.*)' (\d+)$")


def points(path):
    """The points of a coverage data file: (fields, count) per point."""
    out = []
    for line in open(path, errors="replace"):
        m = POINT.match(line.rstrip("\n"))
        if m:
            fields = dict(kv.split("\x02", 1) for kv in m[1].split("\x01") if "\x02" in kv)
            out.append((fields, int(m[2])))
    if not out:
        raise Fail(f"{path} holds no coverage points")
    return out


def line_set(spec, default):
    """Lines of an S= field ("4-5,8"), or the point's own line."""
    lines = set()
    for part in (spec or "").split(","):
        if "-" in part:
            a, b = part.split("-", 1)
            lines.update(range(int(a), int(b) + 1))
        elif part.isdigit():
            lines.add(int(part))
    return lines or {default}


def read_exclusions():
    """Rules of dv/coverage/exclusions.txt: (kind, args, reason, line number)."""
    rules = []
    for n, line in enumerate(open(EXCLUSIONS), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        m = re.match(r"^(file|lines|block|bin)\s+(\S+)\s*(/(?:[^/\\]|\\.)*/)?\s*"
                     r"(/(?:[^/\\]|\\.)*/)?\s*(.*)$", line)
        if not m or not m[5].strip():
            raise Fail(f"{EXCLUSIONS}:{n}: an exclusion needs a kind, a pattern and a reason")
        rules.append((m[1], (m[2], m[3] and m[3][1:-1], m[4] and m[4][1:-1]), m[5].strip(), n))
    return rules


def excluded_lines(rules, files):
    """{file: {line: rule number}} of the line rules, over the source files seen ("file" rules
    under line 0: the whole file)."""
    out = {}
    for f in files:
        text = None
        for kind, (pat, start, end), _, n in rules:
            if kind == "file" and fnmatch.fnmatch(f, pat):
                out.setdefault(f, {})[0] = n
            elif kind == "lines" and fnmatch.fnmatch(f, pat.rsplit(":", 1)[0]):
                a, _, b = pat.rsplit(":", 1)[1].partition("-")
                out.setdefault(f, {}).update({i: n for i in range(int(a), int(b or a) + 1)})
            elif kind == "block" and fnmatch.fnmatch(f, pat):
                if not start or not end:
                    raise Fail(f"{EXCLUSIONS}:{n}: a block needs /start/ and /end/ patterns")
                if text is None:
                    path = os.path.join(ROOT, f)
                    if not os.path.exists(path):
                        raise Fail(f"source {f} of the coverage data is missing")
                    text = open(path, errors="replace").read().split("\n")
                inside = False
                for i, src in enumerate(text, 1):
                    inside = inside or bool(re.search(start, src))
                    if inside:
                        out.setdefault(f, {})[i] = n
                        inside = not re.search(end, src)
    return out


def rule_of(excl, f, ln):
    """The exclusion rule that covers line ln of f, or None."""
    e = excl.get(f, {})
    return e.get(0) or e.get(ln)


def unit_of(f):
    parts = f.split("/")
    return parts[1] if len(parts) > 2 else "."


def report(total):
    rules = read_exclusions()
    pts = points(total)
    rtl = [(p, c) for p, c in pts if p.get("f", "").startswith("rtl/") and
           p.get("t") in ("line", "branch")]
    excl = excluded_lines(rules, {p["f"] for p, _ in rtl})
    used_rules = set()
    lines = {}  # (file, line) -> hit
    branches = {}  # (file, line, column, kind) -> hit
    for p, c in rtl:
        f = p["f"]
        if p["t"] == "line":
            for ln in line_set(p.get("S"), int(p["l"])):
                rule = rule_of(excl, f, ln)
                if rule:
                    used_rules.add(rule)
                    continue
                lines[(f, ln)] = lines.get((f, ln), False) or c > 0
        else:
            ln = int(p["l"])
            rule = rule_of(excl, f, ln)
            if rule:
                used_rules.add(rule)
                continue
            key = (f, ln, p.get("n"), p.get("o"))
            branches[key] = branches.get(key, False) or c > 0
    units = sorted({unit_of(f) for f, _ in lines} | {unit_of(k[0]) for k in branches})

    def pct(hit, n):
        return 100.0 * hit / n if n else 100.0

    print(f"{'unit':10s} {'lines hit/total':>18s} {'%':>6s} {'branches hit/total':>20s} "
          f"{'%':>6s}")
    for u in units + ["total"]:
        ls = [h for (f, _), h in lines.items() if u == "total" or unit_of(f) == u]
        bs = [h for k, h in branches.items() if u == "total" or unit_of(k[0]) == u]
        print(f"{u:10s} {sum(ls):>8d}/{len(ls):<9d} {pct(sum(ls), len(ls)):6.1f} "
              f"{sum(bs):>10d}/{len(bs):<9d} {pct(sum(bs), len(bs)):6.1f}")
    line_pct = pct(sum(lines.values()), len(lines))
    branch_pct = pct(sum(branches.values()), len(branches))
    with open(os.path.join(COVDIR, "missed.txt"), "w") as f:
        for (src, ln), h in sorted(lines.items()):
            if not h:
                f.write(f"line {src}:{ln}\n")
        for (src, ln, col, kind), h in sorted(branches.items()):
            if not h:
                f.write(f"branch {src}:{ln} {kind}\n")
    print(f"missed lines and branches: {os.path.join(COVDIR, 'missed.txt')}; annotated "
          f"sources: {os.path.join(COVDIR, 'annotated')}")
    # Cover points of the test plan.
    bins = [(p.get("h", ""), c) for p, c in pts if p.get("t") == "covergroup"]
    bin_rules = [(pat, n) for kind, (pat, _, _), _, n in rules if kind == "bin"]
    missed_points = 0
    for n, line in enumerate(open(COVER_POINTS), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        cp = line.split()[0]
        mine = [(h, c) for h, c in bins if h.startswith(cp + ".")]
        kept, miss = [], []
        for h, c in mine:
            rule = next((r for pat, r in bin_rules if fnmatch.fnmatch(h, pat)), None)
            if rule:
                used_rules.add(rule)
                continue
            kept.append(h)
            if c == 0:
                miss.append(h[len(cp) + 1:])
        if not mine:
            print(f"cover point {cp}: no bins in the coverage data (MISSED)")
            missed_points += 1
        elif miss:
            print(f"cover point {cp}: {len(kept) - len(miss)}/{len(kept)} bins hit, MISSED: "
                  f"{' '.join(sorted(miss))}")
            missed_points += 1
        else:
            print(f"cover point {cp}: {len(kept)}/{len(kept)} bins hit")
    unused = [r for r in rules if r[3] not in used_rules]
    for kind, (pat, _, _), reason, n in unused:
        print(f"note: exclusion at line {n} ({kind} {pat}) matched nothing")
    print(f"total: lines {line_pct:.1f} %, branches {branch_pct:.1f} % (target {TARGET:.0f} %); "
          f"{missed_points} cover points missed")
    return 0 if line_pct >= TARGET and branch_pct >= TARGET and missed_points == 0 else 1


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("-j", type=int, default=2, help="parallel tests")
    ap.add_argument("--cfg", action="append", default=[], help="configuration (default both)")
    ap.add_argument("--filter", default="", help="run only tests whose name contains this")
    ap.add_argument("--tests", default="", metavar="NAME,NAME",
                    help="run only these tests of dv/tests/top.list (exact names)")
    ap.add_argument("--stop-at", default="", metavar="HH:MM",
                    help="start no test after this UTC time (the rest are listed as not run)")
    ap.add_argument("--no-build", action="store_true",
                    help="use the coverage build of an earlier run as it is")
    ap.add_argument("--also", default="", metavar="LOG",
                    help="merge too the tests of an earlier run's log (their data files kept)")
    ap.add_argument("--report-only", action="store_true",
                    help="report from $BUILD_DIR/coverage/merged.dat of an earlier run")
    a = ap.parse_args()
    cfgs = a.cfg or rt.CFGS
    try:
        if a.report_only:
            total = os.path.join(COVDIR, "merged.dat")
            if not os.path.exists(total):
                raise Fail(f"no {total}: run without --report-only first")
        else:
            stop = None
            if a.stop_at:
                hh, mm = (int(x) for x in a.stop_at.split(":"))
                now = time.gmtime()
                stop = time.time() + ((hh * 60 + mm) - (now.tm_hour * 60 + now.tm_min)) * 60 \
                    - now.tm_sec
            results = run_tests(cfgs, a.filter, a.j, stop, [t for t in a.tests.split(",") if t],
                                a.no_build, bool(a.also))
            if a.also:
                for line in open(a.also, errors="replace"):
                    m = re.match(r"^(PASS|FAIL|KNOWN FAIL|UNEXPECTED PASS) (\S+):(\w+) \(", line)
                    if m and f"{m[2]}:{m[3]}" not in results:
                        results[f"{m[2]}:{m[3]}"] = (m[1], os.path.join(
                            rt.BUILD, f"tb_{m[3]}_cov", f"coverage_{m[2]}_{m[3]}.dat"))
            total, used = merge(results, cfgs)
            ran = sum(1 for s, _ in results.values() if s in ("PASS", "KNOWN FAIL"))
            print(f"coverage: {ran} of {len(results)} test runs merged "
                  f"({', '.join(f'{c}: {n}' for c, n in sorted(used.items()))})")
        return report(total)
    except (Fail, rt.Fail) as e:
        print(f"coverage: FAIL: {e}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
