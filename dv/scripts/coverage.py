#!/usr/bin/env python3
"""Line, branch and cover-point figures of a merged Verilator coverage data file.

Reads COVERAGE.dat (verilator_coverage --write of every run), keeps the points of files
under rtl/ for line and branch coverage, and for the cover points the covergroup bins of the
environment and the cover properties at the end of the RTL modules; merges each point over
instances and runs (covered when any count is non-zero), drops the line and branch points
that the exclusion file names (each with its reason), prints the figures, the uncovered bins
(ignore bins are not counted; one that was hit is named) and cover properties and the least
covered RTL files, writes an lcov info file of the RTL lines (--info) and exits non-zero when
lines or branches are below --min percent.

Line points: Verilator's v_line points (a block of statements); branch points: its v_branch
points (each arm of an if/else or case). Exclusion file: one line per exclusion,
"PATH[:FIRST-LAST] reason", PATH relative to the repository, lines inclusive; a line without a
reason is an error.

Usage: coverage.py COVERAGE.dat --exclusions FILE [--min PCT] [--info FILE]
"""
import argparse
import collections
import fnmatch
import os
import sys


def parse_point(text):
    """Key/value fields of one coverage point."""
    fields = {}
    for item in text.split("\x01"):
        if "\x02" in item:
            k, v = item.split("\x02", 1)
            fields[k] = v
    return fields


# Ignore bins of the covergroups (combinations the specification rules out), by page and name:
# not counted as bins; one that was hit is named.
IGNORED = {}


def read_points(path):
    points = collections.defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as f:
        for line in f:
            if not line.startswith("C '"):
                continue
            body, count = line[3:].rsplit("' ", 1)
            p = parse_point(body)
            page = p.get("page", "")
            kind = page.split("/", 1)[0]
            # RTL points merge over instances (h); a covergroup bin is named by h
            name = p.get("h", "") if kind == "v_covergroup" else p.get("o", "")
            if kind == "v_covergroup" and p.get("bin_type") in ("ignore", "illegal"):
                IGNORED[(page, name)] = max(IGNORED.get((page, name), 0), int(count))
                continue
            key = (kind, p.get("f", ""), int(p.get("l", "0") or 0), name,
                   p.get("n", ""), page)
            points[key] = max(points[key], int(count))
    return points


def read_exclusions(path):
    excl = []
    with open(path, encoding="utf-8") as f:
        for lineno, line in enumerate(f, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2:
                sys.exit(f"{path}:{lineno}: an exclusion needs a reason")
            spec = parts[0]
            lo, hi = 0, 1 << 30
            if ":" in spec:
                spec, rng = spec.split(":", 1)
                a, b = rng.split("-") if "-" in rng else (rng, rng)
                lo, hi = int(a), int(b)
            excl.append((spec, lo, hi, parts[1]))
    return excl


def excluded(excl, fname, line):
    for spec, lo, hi, _ in excl:
        if (fnmatch.fnmatch(fname, spec) or fname.endswith("/" + spec) or fname == spec) \
                and lo <= line <= hi:
            return True
    return False


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("dat")
    ap.add_argument("--exclusions", required=True)
    ap.add_argument("--min", type=float, default=90.0)
    ap.add_argument("--info", default="")
    args = ap.parse_args()
    points = read_points(args.dat)
    excl = read_exclusions(args.exclusions)

    lines = {}  # (file, line) -> covered
    branches = {}
    bins = {}
    props = {}
    per_file = collections.defaultdict(lambda: [0, 0])
    for (kind, fname, line, comment, _n, page), count in points.items():
        rtl = "rtl/" in fname
        if rtl and kind in ("v_line", "v_branch"):
            if excluded(excl, fname[fname.index("rtl/"):], line):
                continue
            if kind == "v_line":
                key = (fname, line)
                lines[key] = lines.get(key, False) or count > 0
            else:
                key = (fname, line, comment)
                branches[key] = branches.get(key, False) or count > 0
        elif kind.startswith("v_user") and rtl:
            # a cover property at the end of an RTL module, merged over its instances and
            # over the module's parameterizations (Verilator's page suffix __C...)
            key = (page.split("__", 1)[0], comment)
            props[key] = props.get(key, False) or count > 0
        elif kind.startswith("v_user") or kind.startswith("v_covergroup") or "cover" in kind:
            if "dv/" in fname or not rtl:
                key = (page, comment)
                bins[key] = bins.get(key, False) or count > 0
    for (fname, line), cov in lines.items():
        pf = per_file[fname[fname.index("rtl/"):]]
        pf[0] += 1
        pf[1] += int(cov)

    def pct(d):
        return 100.0 * sum(d.values()) / len(d) if d else 0.0

    print(f"exclusions: {len(excl)} (each with its reason in {args.exclusions})")
    print(f"line coverage of rtl/: {sum(lines.values())} of {len(lines)} lines: "
          f"{pct(lines):.1f} %")
    print(f"branch coverage of rtl/: {sum(branches.values())} of {len(branches)} arms: "
          f"{pct(branches):.1f} %")
    print(f"cover points (covergroup bins): {sum(bins.values())} of {len(bins)}: "
          f"{pct(bins):.1f} %")
    print(f"cover points (cover properties of rtl/): {sum(props.values())} of {len(props)}: "
          f"{pct(props):.1f} %")
    print(f"ignore bins (combinations ruled out, not counted): {len(IGNORED)}, "
          f"hit: {sum(1 for v in IGNORED.values() if v)}")
    for _page, name in sorted(k for k, v in IGNORED.items() if v):
        print(f"  ignore bin hit: {name.replace('__vlAnonCG_', '')}")
    missing = sorted(k for k, v in bins.items() if not v)
    for _page, name in missing[:80]:
        print(f"  bin not hit: {name.replace('__vlAnonCG_', '')}")
    if len(missing) > 80:
        print(f"  ... and {len(missing) - 80} more bins not hit")
    for page, name in sorted(k for k, v in props.items() if not v):
        print(f"  cover property not hit: {page.split('/', 1)[-1]}.{name}")
    # RTL files without a single point: packages, modules made only of continuous assignments,
    # and modules no simulation instantiates (named, so that the figures hide nothing).
    all_rtl = sorted(os.path.join(d, f).replace(os.sep, "/") for d, _, fs in os.walk("rtl")
                     for f in fs if f.endswith(".sv"))
    seen = set(per_file) | {k[0][k[0].index("rtl/"):] for k in branches}
    silent = [f for f in all_rtl if f not in seen and not excluded(excl, f, 1)]
    if silent:
        print("files of rtl/ without coverage points: " + " ".join(silent))
    worst = sorted(per_file.items(), key=lambda kv: kv[1][1] / kv[1][0])[:12]
    for fname, (total, hit) in worst:
        print(f"  {fname}: {hit} of {total} lines ({100.0 * hit / total:.1f} %)")
    if args.info:
        with open(args.info, "w", encoding="utf-8") as out:
            by_file = collections.defaultdict(list)
            for (fname, line), cov in lines.items():
                by_file[fname].append((line, cov))
            for fname in sorted(by_file):
                out.write(f"SF:{fname}\n")
                for line, cov in sorted(by_file[fname]):
                    out.write(f"DA:{line},{int(cov)}\n")
                out.write("end_of_record\n")
    ok = pct(lines) >= args.min and pct(branches) >= args.min
    if not ok:
        print(f"FAIL: line or branch coverage below {args.min:.0f} %")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
