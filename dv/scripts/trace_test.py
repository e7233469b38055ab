#!/usr/bin/env python3
"""Trace unit test: top-level programs' retirement logs through od_trace and the decoder.

For each program of --progs on --config: the top-level simulation runs the program with
+rvfi_log (the testbench-only monitor od_rvfi_log) and must pass; the unit testbench
od_trace_tb replays the log into od_trace in each run variant; the decoder (dv/trace, on the
riscv-etrace crate) rebuilds the instruction sequence from the trace and the ELF and compares
it with the log, and its count of overflow markers must equal the unit's TRACE_LOST count.
Variants: "port" (trace port always ready), "bp" (trace port ready half of the cycles and not at
all in the first half of the program's cycles, for the programs of --bp-progs, whose trace is
long enough: at least one overflow marker, and so a resynchronization, required), "full"
(stop-when-full buffer drained one word per 400 cycles, for the programs of --full-progs, whose
trace exceeds the buffer: at least one overflow required), "filt" (address filter on the first
256 bytes from the symbol main, for the programs of --filt-progs, which do not overflow: the
decoded instructions must be those of the log in the range, in runs of the log, all of them
unless an overflow dropped some), "circ" (circular buffer read one word per 8 cycles, which
keeps up: no overflow and no overwritten word allowed; --filt-progs), "window" (START_BP and
STOP_BP with start_i at a quarter and stop_i at half of the program's cycles: runs of the log
decoded, in order, not all of it; --filt-progs), "sync" (port, a start packet every 16 packets, timestamps on). Prints one line
per run and, for the "port" variant, the trace bits per retired instruction; exits non-zero if
any run fails.
"""
import argparse
import os
import re
import subprocess
import sys

VARIANTS = {
    "port": (["+sink=port"], "any"),
    "bp": (["+sink=port", "+ready_pct=50"], "some"),
    "full": (["+sink=buf", "+bufmode=1", "+drain=400"], "some"),
    "sync": (["+sink=port", "+sync=16", "+ts"], "any"),
    "filt": (["+sink=port"], "any"),
    "circ": (["+sink=buf", "+bufmode=0", "+drain=8"], "none"),
    "window": (["+sink=port"], "any"),
}
FILT_BYTES = 0x100  # the address filter's range: this many bytes from the symbol main
TIMEOUT_S = 900


def run(cmd, log):
    with open(log, "w", encoding="utf-8") as out:
        try:
            return subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT, timeout=TIMEOUT_S,
                                  check=False).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\ntimeout after {TIMEOUT_S} s\n")
            return -1


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--build-dir", default="build")
    ap.add_argument("--config", default="npu-control")
    ap.add_argument("--progs", required=True, help="comma-separated program names")
    ap.add_argument("--variants", default=",".join(VARIANTS))
    ap.add_argument("--bp-progs", default="",
                    help="programs with enough packets to overflow: the only ones run in 'bp'")
    ap.add_argument("--filt-progs", default="",
                    help="programs that do not overflow: the only ones run in 'filt', 'circ'")
    ap.add_argument("--full-progs", default="",
                    help="programs whose trace exceeds the buffer: the only ones run in 'full'")
    ap.add_argument("--decoder", required=True)
    ap.add_argument("--unit-tb", help="unit testbench binary (default: the build folder's)")
    ap.add_argument("--reuse-logs", action="store_true",
                    help="take the retirement logs of an earlier run instead of simulating")
    args = ap.parse_args()
    bdir = args.build_dir
    wdir = os.path.join(bdir, "trace", args.config)
    os.makedirs(wdir, exist_ok=True)
    sim = os.path.join(bdir, "sim", args.config, "Vod_tb_top")
    utb = args.unit_tb or os.path.join(bdir, "unit", "trace", args.config, "Vod_trace_tb")
    failed = 0
    for prog in args.progs.split(","):
        elf = os.path.join(bdir, "sw", args.config, prog + ".elf")
        rlog = os.path.join(wdir, prog + ".rvfi")
        if args.reuse_logs and os.path.exists(rlog):
            rc = 0
        else:
            rc = run([sim, "+verilator+rand+reset+2", "+elf=" + elf, "+rvfi_log=" + rlog],
                     os.path.join(wdir, prog + ".sim.log"))
        if rc != 0:
            print(f"FAIL {args.config} {prog}: top-level simulation (rc {rc})")
            failed += 1
            continue
        for var in args.variants.split(","):
            if var == "full" and prog not in args.full_progs.split(","):
                continue
            if var == "bp" and prog not in args.bp_progs.split(","):
                continue
            if var in ("filt", "circ", "window") and prog not in args.filt_progs.split(","):
                continue
            plus, lost_rule = VARIANTS[var]
            tfile = os.path.join(wdir, f"{prog}.{var}.trace")
            ulog = os.path.join(wdir, f"{prog}.{var}.unit.log")
            dec_extra = []
            if var == "filt":
                nm = subprocess.run(["riscv64-unknown-elf-nm", elf], capture_output=True,
                                    text=True, check=True).stdout
                lo = int(next(l.split()[0] for l in nm.splitlines() if l.endswith(" main")), 16)
                plus = plus + [f"+filt_lo={lo:x}", f"+filt_hi={lo + FILT_BYTES:x}"]
                dec_extra = ["--filter", f"{lo:x}", f"{lo + FILT_BYTES:x}"]
            if var == "window":
                # start_i at a quarter and stop_i at half of the program's cycles
                with open(rlog, encoding="utf-8") as f:
                    cycles = int(f.read().split("\n")[-2].split()[0], 16)
                plus = plus + [f"+start_at={cycles // 4}", f"+stop_at={cycles // 2}"]
                dec_extra = ["--window"]
            if var == "bp":
                # port not ready for the first half of the program
                with open(rlog, encoding="utf-8") as f:
                    cycles = int(f.read().split("\n")[-2].split()[0], 16)
                plus = plus + [f"+stall={max(200, cycles // 2)}"]
            rc = run([utb, "+verilator+rand+reset+2", "+verilator+seed+1", "+log=" + rlog,
                      "+out=" + tfile] + plus, ulog)
            text = open(ulog, encoding="utf-8").read()
            m = re.search(r"od_trace_tb: lost=(\d+) words=(\d+)", text)
            if rc != 0 or not m:
                print(f"FAIL {args.config} {prog} {var}: unit testbench (see {ulog})")
                failed += 1
                continue
            lost = int(m.group(1))
            dlog = os.path.join(wdir, f"{prog}.{var}.decode.log")
            dec = [args.decoder, "--trace", tfile, "--elf", elf, "--log", rlog,
                   "--expect-lost", str(lost)] + (["--ts"] if "+ts" in plus else []) + dec_extra
            rc = run(dec, dlog)
            dtext = open(dlog, encoding="utf-8").read().strip().splitlines()
            last = dtext[-1] if dtext else "(no output)"
            ok = rc == 0 and "PASS" in last
            if ok and lost_rule == "none" and lost != 0:
                ok = False
                last += f" [overflow not allowed in this variant: {lost}]"
            mk = re.search(r"(\d+) overflow markers", last)
            if ok and lost_rule == "some" and (not mk or int(mk.group(1)) == 0):
                ok = False
                last += " [no overflow marker: the variant did not test a resynchronization]"
            print(f"{'PASS' if ok else 'FAIL'} {args.config} {prog} {var}: {last}")
            failed += 0 if ok else 1
    print(f"trace test: {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
