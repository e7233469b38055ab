#!/usr/bin/env python3
"""make mutants: every row of the mutation table (dv/mutants/mutants.tsv, whose header gives the
columns) is applied to a copy of rtl/, dv/ and lint/ in BUILD/mutants/ID, its test's simulator
is built there (--sim-cmd or --unit-cmd, the Makefile's Verilator commands) and the test is run.
Result: killed (the test failed by its own check, an assertion or the cycle watchdog), survived
(it passed), or error (old text not on its line, build error, crash, wall-clock time-out: no
kill). A row expected equivalent that survives is given to eqy (original against mutated module,
RAM wrappers as black boxes): equivalent if eqy passes. Before the rows, every test runs once on
an unmodified copy (BUILD/mutants/base) and must pass, or its rows cannot run and fail. Prints
one line per row and a summary; exits non-zero unless every row is killed, equivalent or waived
(at most two waived rows, each with a reason). Builds run one at a time.
"""
import argparse
import os
import shlex
import shutil
import subprocess
import sys
import time
import zlib

CFG_SEL = {"npu-control": 0, "sensor-hub": 1}
COPIED = ("rtl", "dv", "lint")
BUILD_TIMEOUT_S = 3600
RUN_TIMEOUT_S = 1200
MAX_WAIVED = 2


def parse_table(path):
    rows = []
    with open(path, encoding="utf-8") as f:
        for lineno, line in enumerate(f, 1):
            if line.startswith("#") or not line.strip():
                continue
            col = line.rstrip("\n").split("\t")
            if len(col) != 11 or not col[4].isdigit() or col[6] not in CFG_SEL:
                sys.exit(f"{path}:{lineno}: expected 11 tab-separated columns")
            keys = ("id", "unit", "kind", "file", "line", "test", "config", "args", "expect",
                    "old", "new")
            row = dict(zip(keys, col))
            row["line"] = int(row["line"])
            exp = row["expect"]
            if exp not in ("killed", "equivalent") and \
                    not (exp.startswith("waived:") and exp[7:].strip()):
                sys.exit(f"{path}:{lineno}: expect is killed, equivalent or 'waived: REASON'")
            rows.append(row)
    return rows


def run(cmd, cwd, log, timeout):
    """Return code of cmd (None on a wall-clock time-out) and its output lines."""
    with open(log, "w", encoding="utf-8") as out:
        try:
            rc = subprocess.run(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                timeout=timeout, check=False).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nwall-clock time-out after {timeout} s\n")
            rc = None
    with open(log, encoding="utf-8", errors="replace") as f:
        return rc, f.read().splitlines()


def digest(root):
    """CRC of every copied source file, names and contents."""
    crc = 0
    for d in COPIED:
        for folder, _, files in sorted(os.walk(os.path.join(root, d))):
            for name in sorted(files):
                path = os.path.join(folder, name)
                crc = zlib.crc32(os.path.relpath(path, root).encode(), crc)
                with open(path, "rb") as f:
                    crc = zlib.crc32(f.read(), crc)
    return str(crc)


def make_copy(root, dst, row):
    """Copies the sources to dst and applies row's change; returns an error text or None. The
    unmodified copy (row None) and its builds are kept while the sources are unchanged."""
    stamp = os.path.join(dst, "sources.crc")
    if row is None and os.path.exists(stamp):
        with open(stamp, encoding="utf-8") as f:
            if f.read() == digest(root):
                return None
    shutil.rmtree(dst, ignore_errors=True)
    os.makedirs(dst)
    for d in COPIED:
        shutil.copytree(os.path.join(root, d), os.path.join(dst, d))
    if row is None:
        with open(stamp, "w", encoding="utf-8") as f:
            f.write(digest(root))
        return None
    path = os.path.join(dst, row["file"])
    with open(path, encoding="utf-8") as f:
        lines = f.readlines()
    n = row["line"]
    if n > len(lines) or lines[n - 1].strip() != row["old"]:
        return f"old text not on {row['file']}:{n}"
    text = lines[n - 1]
    lines[n - 1] = text[:len(text) - len(text.lstrip())] + row["new"] + "\n"
    with open(path, "w", encoding="utf-8") as f:
        f.writelines(lines)
    return None


def build(args, dst, row):
    """Builds the row's simulator in copy dst; returns (binary, error text or None)."""
    cfg = str(CFG_SEL[row["config"]])
    if row["test"].startswith("prog:"):
        mdir = os.path.join(dst, "obj", "sim", row["config"])
        cmd = args.sim_cmd.format(cfg=cfg, mdir=mdir)
        binary = os.path.join(mdir, "Vod_tb_top")
    else:
        unit, top = row["test"][5:].split("/")
        mdir = os.path.join(dst, "obj", "unit", unit, row["config"])
        cmd = args.unit_cmd.format(cfg=cfg, mdir=mdir, unit=unit, top=top)
        binary = os.path.join(mdir, "V" + top)
    if os.path.exists(binary):
        return binary, None
    os.makedirs(mdir, exist_ok=True)
    # the Makefile's line continuations arrive inside the quoted command
    rc, _ = run(shlex.split(cmd.replace("\\\n", " ")), dst, os.path.join(mdir, "build.log"), BUILD_TIMEOUT_S)
    if rc != 0 or not os.path.exists(binary):
        return binary, "build error" if rc is not None else "build time-out"
    return binary, None


def run_test(args, dst, row, binary):
    """Runs the row's test; returns killed, survived or error and the log."""
    extra = [] if row["args"] == "-" else row["args"].split(",")
    extra = [a.replace("{build}", args.build_dir) for a in extra]
    if row["test"].startswith("prog:"):
        name, cfg = row["test"][5:], row["config"]
        seed = zlib.crc32(f"{name}/{cfg}".encode()) % 1000000 + 1
        elf = os.path.join(args.build_dir, "sw", cfg, name + ".elf")
        cmd = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", "+elf=" + elf]
    else:
        seed = int(extra.pop(0).split("=", 1)[1])
        cmd = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+seed={seed}"]
    log = os.path.join(dst, "test.log")
    rc, lines = run(cmd + extra, dst, log, RUN_TIMEOUT_S)
    if rc is None:
        return "error", log
    if rc == 0:
        passed = "PASS" in lines if row["test"].startswith("prog:") else True
        return ("survived" if passed else "error"), log
    # a failure by the test's own check, an assertion or the watchdog ($fatal, $error)
    checked = any(x.startswith(("%Fatal", "%Error", "FAIL")) for x in lines)
    return ("killed" if checked else "error"), log


def prove_equivalent(args, dst, row):
    """eqy: the mutated file's module against the original; True if proved equivalent."""
    top = os.path.splitext(os.path.basename(row["file"]))[0]
    common = sorted(os.path.join("rtl/common", f) for f in os.listdir(
        os.path.join(args.root, "rtl/common")) if f.endswith(".sv"))
    pkgs = ["rtl/pkg/od_pkg.sv", "rtl/pkg/od_bus_pkg.sv"]

    def side(base):
        files = " ".join(os.path.join(base, f) for f in pkgs + common + [row["file"]])
        return (f"read_slang -I {base}/rtl/pkg {files} --top {top}\n"
                "blackbox od_ram_*\n" f"prep -top {top}\n")
    cfg = (f"[gold]\n{side(args.root)}\n[gate]\n{side(dst)}\n"
           "[strategy sat]\nuse sat\ndepth 5\n")
    eqy_file = os.path.join(dst, "equiv.eqy")
    with open(eqy_file, "w", encoding="utf-8") as f:
        f.write(cfg)
    env_cmd = ["env", "TMPDIR=/tmp", "eqy", "-f", "-d", os.path.join(dst, "eqy"), eqy_file]
    rc, lines = run(env_cmd, dst, os.path.join(dst, "eqy.log"), RUN_TIMEOUT_S)
    return rc == 0 and any("DONE (PASS" in x for x in lines)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--table", default="dv/mutants/mutants.tsv")
    ap.add_argument("--build-dir", required=True, help="absolute build folder")
    ap.add_argument("--sim-cmd", required=True, help="top-level build, {cfg} {mdir}")
    ap.add_argument("--unit-cmd", required=True, help="unit build, {cfg} {mdir} {unit} {top}")
    ap.add_argument("--only", default="", help="comma-separated row ids (default: all)")
    args = ap.parse_args()
    args.root = os.getcwd()
    rows = parse_table(args.table)
    waived = [r for r in rows if r["expect"].startswith("waived:")]
    only = set(args.only.split(",")) - {""}
    todo = [r for r in rows if not only or r["id"] in only]
    work = os.path.join(args.build_dir, "mutants")
    start = time.time()

    # Baseline: each test once on the unmodified sources.
    base = os.path.join(work, "base")
    make_copy(args.root, base, None)
    base_ok = {}
    for row in todo:
        key = (row["test"], row["config"], row["args"])
        if key in base_ok:
            continue
        binary, err = build(args, base, row)
        result = err or run_test(args, base, row, binary)[0]
        base_ok[key] = result == "survived"
        print(f"base {row['test']} {row['config']} {row['args']}: "
              f"{'pass' if base_ok[key] else result}", flush=True)

    counts = {}
    bad = 0
    for row in todo:
        t0 = time.time()
        dst = os.path.join(work, row["id"])
        key = (row["test"], row["config"], row["args"])
        result, log = "error", dst
        if not base_ok[key]:
            note = "the test fails on the unmodified design"
        else:
            note = make_copy(args.root, dst, row)
            if note is None:
                binary, note = build(args, dst, row)
            if note is None:
                result, log = run_test(args, dst, row, binary)
                if result == "survived" and row["expect"] == "equivalent" and \
                        prove_equivalent(args, dst, row):
                    result, log = "equivalent", os.path.join(dst, "eqy.log")
        ok = result in ("killed", "equivalent") or \
            (result == "survived" and row["expect"].startswith("waived:"))
        if result == "survived" and row["expect"].startswith("waived:"):
            result = "waived"
        bad += not ok
        counts[result] = counts.get(result, 0) + 1
        print(f"{row['id']}  {row['unit']:12} {row['kind']:9} {row['test']:36} "
              f"{result:10} {time.time() - t0:6.0f} s  {note or log}", flush=True)
    summary = ", ".join(f"{counts.get(k, 0)} {k}" for k in
                        ("killed", "equivalent", "waived", "survived", "error"))
    print(f"mutants: {len(todo)} rows: {summary}; {time.time() - start:.0f} s")
    if len(waived) > MAX_WAIVED:
        print(f"FAIL: {len(waived)} rows waived, at most {MAX_WAIVED}")
        return 1
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
