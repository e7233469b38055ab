#!/usr/bin/env python3
"""Summary of make pnr: one line per laid-out unit, read from the flow's reports.

Per unit: standard cells, macros, cell and macro area (um^2) and core utilisation after the
final step (logs/.../6_report.json), worst setup and hold slack (ps) at each corner after extraction
(reports/.../6_corners.rpt, written by syn/pnr_corners.tcl), router DRC violations
(logs/.../5_2_route.json) and unrouted nets (6_corners.rpt). Exits 2 on a missing report or
section, 1 when a unit misses (negative slack, a DRC violation or an unrouted net), else 0.
Usage: pnr_report.py WORK_HOME UNIT...
"""
import json
import os
import sys

CORNERS = ("WC", "BC")


def fail(msg):
    print(f"pnr_report: {msg}")
    sys.exit(2)


def metrics(path, keys):
    if not os.path.isfile(path):
        fail(f"missing {path}")
    with open(path, encoding="utf-8") as f:
        data = json.load(f)
    missing = [k for k in keys if k not in data]
    if missing:
        fail(f"no {', '.join(missing)} in {path}")
    return [data[k] for k in keys]


def corners(path):
    if not os.path.isfile(path):
        fail(f"missing {path}")
    slack = {}
    unrouted = None
    with open(path, encoding="utf-8") as f:
        for line in f:
            w = line.split()
            if len(w) == 6 and w[0] == "corner":
                slack[w[1]] = (float(w[3]), float(w[5]))
            elif len(w) == 2 and w[0] == "unrouted_nets":
                unrouted = int(w[1])
    for c in CORNERS:
        if c not in slack:
            fail(f"no corner {c} in {path}")
    if unrouted is None:
        fail(f"no unrouted_nets in {path}")
    return slack, unrouted


def main():
    if len(sys.argv) < 3:
        fail("usage: pnr_report.py WORK_HOME UNIT...")
    work, units = sys.argv[1], sys.argv[2:]
    head = f"{'unit':<12}{'cells':>8}{'macros':>7}{'area um2':>11}{'util %':>8}"
    for c in CORNERS:
        head += f"{'setup ' + c:>11}{'hold ' + c:>10}"
    head += f"{'DRC':>6}{'unrouted':>10}"
    rows = []
    misses = []
    for u in units:
        logs = os.path.join(work, "logs", "asap7", u, "base")
        reports = os.path.join(work, "reports", "asap7", u, "base")
        cells, macros, area, util = metrics(os.path.join(logs, "6_report.json"), [
            "finish__design__instance__count__stdcell",
            "finish__design__instance__count__macros",
            "finish__design__instance__area",
            "finish__design__instance__utilization"])
        (drc,) = metrics(os.path.join(logs, "5_2_route.json"),
                         ["detailedroute__route__drc_errors"])
        slack, unrouted = corners(os.path.join(reports, "6_corners.rpt"))
        row = f"{u:<12}{cells:>8}{macros:>7}{area:>11.1f}{100 * util:>8.1f}"
        for c in CORNERS:
            row += f"{slack[c][0]:>11.1f}{slack[c][1]:>10.1f}"
            if slack[c][0] < 0:
                misses.append(f"{u}: setup slack {slack[c][0]:.1f} ps at {c}")
            if slack[c][1] < 0:
                misses.append(f"{u}: hold slack {slack[c][1]:.1f} ps at {c}")
        row += f"{drc:>6}{unrouted:>10}"
        if drc:
            misses.append(f"{u}: {drc} router DRC violations")
        if unrouted:
            misses.append(f"{u}: {unrouted} unrouted nets")
        rows.append(row)
    print("slack in ps; WC slow corner, BC fast corner; after routing and extraction")
    print(head)
    print("\n".join(rows))
    for m in misses:
        print(f"MISS {m}")
    sys.exit(1 if misses else 0)


if __name__ == "__main__":
    main()
