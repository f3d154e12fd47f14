#!/usr/bin/env python3
"""Sign-off check of one unit's layout from the flow's metrics (make pnr).

Reads the metrics files that OpenROAD-flow-scripts writes in LOG_DIR (5_1_grt.json,
5_2_route.json, 6_report.json) and the per-corner lines of syn/pnr_corners.tcl (6_corners.log)
and fails unless: every net of global routing is detail-routed, the detailed router leaves no
DRC violation, and the worst setup and hold slacks after extraction are not negative, both over
the flow's corners (its metrics) and at each of the slow (WC) and fast (BC) corners. A missing
file, metric or corner is a failure.  usage: pnr_check.py LOG_DIR UNIT
"""
import json
import os
import re
import sys

CORNERS = ("WC", "BC")


def metric(log_dir, name, key):
    path = os.path.join(log_dir, name)
    try:
        with open(path) as f:
            data = json.load(f)
    except (OSError, ValueError) as e:
        sys.exit(f"pnr: FAIL: cannot read {path}: {e}")
    if key not in data:
        sys.exit(f"pnr: FAIL: {path} has no metric {key}")
    return data[key]


def corner_slacks(log_dir):
    path = os.path.join(log_dir, "6_corners.log")
    try:
        with open(path) as f:
            text = f.read()
    except OSError as e:
        sys.exit(f"pnr: FAIL: cannot read {path}: {e}")
    found = {}
    for m in re.finditer(r"^pnr-corner: (\S+) setup (\S+) hold (\S+)$", text, re.M):
        try:
            found[m.group(1)] = (float(m.group(2)), float(m.group(3)))
        except ValueError:
            sys.exit(f"pnr: FAIL: {path}: unparsed slack in {m.group(0)!r}")
    for corner in CORNERS:
        if corner not in found:
            sys.exit(f"pnr: FAIL: {path} has no slack line for corner {corner}")
    return found


def main():
    log_dir, unit = sys.argv[1], sys.argv[2]
    gr_nets = metric(log_dir, "5_1_grt.json", "globalroute__route__net")
    dr_nets = metric(log_dir, "5_2_route.json", "detailedroute__route__net")
    drc = metric(log_dir, "5_2_route.json", "detailedroute__route__drc_errors")
    setup = metric(log_dir, "6_report.json", "finish__timing__setup__ws")
    hold = metric(log_dir, "6_report.json", "finish__timing__hold__ws")
    cells = metric(log_dir, "6_report.json", "finish__design__instance__count__stdcell")
    per_corner = corner_slacks(log_dir)
    fails = []
    # The resizer may add nets after the global-routing count (hold buffers); the detailed router
    # routes those too, so only fewer detail-routed nets than globally routed ones is a failure.
    if dr_nets < gr_nets:
        fails.append(f"{dr_nets} of {gr_nets} nets detail-routed")
    if drc != 0:
        fails.append(f"{drc} DRC violations")
    if setup < 0:
        fails.append(f"setup slack {setup:.1f} ps")
    if hold < 0:
        fails.append(f"hold slack {hold:.1f} ps")
    for corner in CORNERS:
        c_setup, c_hold = per_corner[corner]
        if c_setup < 0:
            fails.append(f"{corner} setup slack {c_setup:.1f} ps")
        if c_hold < 0:
            fails.append(f"{corner} hold slack {c_hold:.1f} ps")
    corners = ", ".join(f"{c} setup {per_corner[c][0]:.1f} ps hold {per_corner[c][1]:.1f} ps"
                        for c in CORNERS)
    print(f"pnr: {unit}: {cells} cells, {dr_nets} nets routed, {drc} DRC violations, "
          f"worst setup slack {setup:.1f} ps, worst hold slack {hold:.1f} ps ({corners}): "
          + ("FAIL (" + "; ".join(fails) + ")" if fails else "PASS"))
    sys.exit(1 if fails else 0)


if __name__ == "__main__":
    main()
