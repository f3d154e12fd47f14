#!/usr/bin/env python3
"""make formal: SymbiYosys proofs of the common control cells, then the planted-bug check.

Runs every dv/formal/*.sby in $BUILD_DIR/formal and requires SymbiYosys's verdict PASS; then
applies each deliberate test bug of dv/formal/planted.list to a copy of its RTL file and requires
that proof to end in FAIL. A missing tool, an error, a time-out or an undecided proof fails.
Prints one line per run and closes with "N passed, N failed".
"""
import glob
import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BUILD = os.path.join(os.path.abspath(os.environ.get("BUILD_DIR", os.path.join(ROOT, "build"))),
                     "formal")
TIMEOUT = 600


def prove(tree, sby, workdir):
    """Run one proof in a copy laid out as the repository; return SymbiYosys's verdict."""
    cmd = ["sby", "-f", "-d", workdir, os.path.join(tree, "dv", "formal", sby + ".sby")]
    try:
        p = subprocess.run(cmd, cwd=os.path.join(tree, "dv", "formal"), capture_output=True,
                           text=True, timeout=TIMEOUT)
    except FileNotFoundError:
        return "NO-TOOL"
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    for line in reversed(p.stdout.splitlines()):
        if "DONE (" in line:
            return line.split("DONE (")[1].split(",")[0].split(")")[0]
    return "NO-VERDICT"


def copy_tree(dst, rtl_file=None, old=None, new=None):
    """Copy dv/formal and rtl/common into dst, with one replacement in rtl_file."""
    shutil.rmtree(dst, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "dv", "formal"), os.path.join(dst, "dv", "formal"))
    shutil.copytree(os.path.join(ROOT, "rtl", "common"), os.path.join(dst, "rtl", "common"))
    if rtl_file:
        path = os.path.join(dst, rtl_file)
        text = open(path).read()
        if text.count(old) != 1:
            return False
        open(path, "w").write(text.replace(old, new))
    return True


def main():
    passed = failed = 0
    proofs = sorted(os.path.basename(f)[:-4] for f in glob.glob(os.path.join(ROOT, "dv", "formal",
                                                                              "*.sby")))
    if not proofs:
        print("FAIL formal: no proofs found")
        failed += 1
    tree = os.path.join(BUILD, "tree")
    copy_tree(tree)
    for sby in proofs:
        verdict = prove(tree, sby, os.path.join(BUILD, "run", sby))
        ok = verdict == "PASS"
        print(f"{'PASS' if ok else 'FAIL'} formal:{sby} ({verdict})")
        passed, failed = passed + ok, failed + (not ok)
    lines = [l.strip() for l in open(os.path.join(ROOT, "dv", "formal", "planted.list"))
             if l.strip() and not l.startswith("#")]
    for n, line in enumerate(lines):
        head, new = line.split(" => ", 1)
        sby, rtl_file, old = head.split(None, 2)
        name = f"planted:{sby}:{n}"
        mtree = os.path.join(BUILD, "planted", str(n))
        if not copy_tree(mtree, rtl_file, old, new):
            print(f"FAIL {name}: old text not found exactly once in {rtl_file}")
            failed += 1
            continue
        verdict = prove(mtree, sby, os.path.join(BUILD, "planted_run", str(n)))
        ok = verdict == "FAIL"
        print(f"{'PASS' if ok else 'FAIL'} {name} (proof {verdict}, must be FAIL)")
        passed, failed = passed + ok, failed + (not ok)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
