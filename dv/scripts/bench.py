#!/usr/bin/env python3
"""Runs the benchmarks on one configuration and prints their figures.

bench_fir (DSP extension) and bench_fir_rv32 (plain RV32IMC C) each leave, in t0..t3 at their
symbol bench_report, the cycles and instructions of the inner loop and of the whole kernel
(read with mcycle and minstret); the figures are taken from the commit trace of the run.
bench_fir runs its kernel in two nested hardware loops; the testbench prints its count of ITCM
core-port reads (itcm_reads=N window_reads=M), M being the reads of the outer loop body's
lines (between the program's symbols lb_window_start and lb_window_end) after the first outer
iteration.
bench_fir runs a second time with AXI slave traffic into the Y DTCM (+axi_traffic=incr); the
testbench counts the AXI beats between the program's symbols bench_window_start and
bench_window_end (the kernel). bench_control (table-driven control code) leaves the cycles and
instructions of its measured pass and of both passes the same way, and at bench_events a
presence flag and its eight event counts (printed as a breakdown only when the counters were
read and are not all 0). irq_latency leaves, in
t0..t3 at irq_report, the minimum and maximum interrupt entry latency and the minimum and
maximum return latency over its pipeline states (requests set by IPSET stores).
irq_latency_pin and irq_late_arrival request their interrupts through the pins (the
testbench's interrupt agent and synchronizer); the testbench's latency meter prints one line
per measured event, and bench takes minimum and maximum of each figure: entry to the table word and to the handler's own
first instruction over the combined worst case (divide in flight, MAC in E2, loop end in
fetch, store buffer draining), late arrival, tail-chain and return. A program that the test
list marks as a known failure is run and its figures printed, but its failure does not fail
the benchmark (the known-issues list carries it).
bench_biquad (four Q31 biquad sections over 256 samples), bench_requant (256 int32 values to
int8 with a Q31 scale) and bench_fft (256-point radix-2 complex FFT in Q15) are C programs
built twice from one source, with the DSP-extension intrinsics and as plain RV32IMC
(NAME_rv32); each leaves, at bench_report, the kernel's cycles and instructions, a checksum of
its results and its count of work units (section-samples, elements, points). The DSP build
checks its results against the plain C kernel itself; the checksums of the two builds must
be equal. fe_axi_code leaves, at bench_report, the cycles and instructions of a loop running
from the memory behind the AXI master port with its default latency, the loop's result and
the instructions of one iteration: the fetch throughput from AXI memory. These figures have
no requirement: they are printed only.
bench_poll (a polling loop LW, ANDI, BEQZ on the interrupt controller's IP register, waiting
for a pin pulse) leaves the cycles and instructions of its longer poll minus its shorter one,
whole iterations of 3 instructions: cycles per iteration (goal: at most 3). bench_engine
leaves the cycles and instructions of 16 engine commands through the AXI master port (four
descriptor stores, a doorbell store, a status poll) at a slave latency of ENGINE_LATENCY
cycles for reads and writes, and the cycles of their stores timed alone: cycles per command
and per store (goal: one cycle per store). The goals are printed with the figures; a missed
goal does not fail the benchmark.
Exits non-zero if a run fails or its figures are missing, if the two builds of a C benchmark
give different results, and if any requirement figure is
missed: the FIR inner loop (2 MACs per cycle, IPC >= 1.9, no ITCM read after the first
iteration), the AXI slave during the FIR (>= 0.5 beats per cycle, <= 10 % slow-down), the
control-code IPC (>= 1.1), and the interrupt entry (<= 12 cycles) and return (<= 8 cycles).
"""
import argparse
import os
import subprocess
import sys

TAPS = 64
SAMPLES = 256
# Inner loop of bench_fir as measured: 4 iterations of the 32-instruction hardware-loop body,
# 16 MAC2.HQ (two MACs each) per iteration.
DSP_INNER_MACS = 4 * 16 * 2
RV32_INNER_MACS = TAPS
# Requirement: interrupt entry and return bounds, in cycles.
IRQ_ENTRY_BOUND = 12
IRQ_RETURN_BOUND = 8
# Goals of the external-access figures, and bench_engine's command count and slave latency.
POLL_GOAL = 3
ENGINE_COMMANDS = 16
ENGINE_STORES = 5
ENGINE_LATENCY = 4
TESTS_LIST = os.path.join("dv", "tests", "cases", "tests.list")
IRQ_FIGURES = (("entry_table", "entry, synchronized pin request to the vector table word in D",
                IRQ_ENTRY_BOUND),
               ("entry_handler", "entry, synchronized pin request to the handler's own first "
                "instruction in D", IRQ_ENTRY_BOUND),
               ("late_arrival", "late arrival, the later request to its re-vectored handler's "
                "own first instruction in D", IRQ_ENTRY_BOUND),
               ("tail_chain", "tail-chain, MRET in D to the chained handler's first "
                "instruction in D", IRQ_RETURN_BOUND),
               ("return", "return, MRET in D to the interrupted instruction in D",
                IRQ_RETURN_BOUND))


def known_failure(name, cfg):
    """True when the test list marks program name on configuration cfg as a known failure."""
    with open(TESTS_LIST, encoding="utf-8") as f:
        for line in f:
            text = line.split("#", 1)[0].split()
            if len(text) >= 4 and text[0] == name and cfg in text[1].split(","):
                return text[3] == "known-fail"
    return False


def irq_pin_figures(bdir, cfg, name):
    """Runs a program timed by the testbench's latency meter; returns its figures
    ({figure: (count, min, max)}), whether the run passed and its log."""
    elf = os.path.join(bdir, "sw", cfg, name + ".elf")
    log = os.path.join(bdir, "bench", name + ".log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    cmd = [os.path.join(bdir, "sim", cfg, "Vod_tb_top"), "+verilator+rand+reset+2",
           "+elf=" + elf]
    with open(log, "w", encoding="utf-8") as out:
        rc = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT, check=False).returncode
    with open(log, encoding="utf-8", errors="replace") as f:
        lines = f.read().splitlines()
    # one line per measured event: "[irq_lat] FIGURE source S: V cycles" (also when the run
    # stops at a figure above its bound, before the summary)
    values = {}
    for line in lines:
        words = line.split()
        if len(words) == 6 and words[0] == "[irq_lat]" and words[2] == "source":
            values.setdefault(words[1], []).append(int(words[4]))
    figures = {k: (len(v), min(v), max(v)) for k, v in values.items()}
    return figures, rc == 0 and "PASS" in lines, log


def irq_pin_report(bdir, cfg):
    """Prints the pin-timed interrupt figures; returns the names of missed requirements."""
    missed = []
    for name in ("irq_latency_pin", "irq_late_arrival"):
        known = known_failure(name, cfg)
        figures, passed, log = irq_pin_figures(bdir, cfg, name)
        for key, text, bound in IRQ_FIGURES:
            if key not in figures:
                continue
            n, lo, hi = figures[key]
            print(f"{name}: interrupt {text}: min {lo}, max {hi} cycles over {n} "
                  f"(bound {bound})")
        status = "passed" if passed else f"FAILED (see {log})"
        if not passed and known:
            status += ", a known failure of the test list"
        print(f"{name}: {status}")
        if not passed and not known:
            missed.append(name)
    return missed


def run(bdir, cfg, name, plusargs=(), tag="", symbol="bench_report", count=4, events=0):
    """Runs one program; returns the count figures left at symbol and the log lines, and with
    events > 0 also the events + 1 figures left at bench_events."""
    elf = os.path.join(bdir, "sw", cfg, name + ".elf")
    trace = os.path.join(bdir, "bench", name + tag + ".trace")
    log = os.path.join(bdir, "bench", name + tag + ".log")
    os.makedirs(os.path.dirname(trace), exist_ok=True)
    cmd = [os.path.join(bdir, "sim", cfg, "Vod_tb_top"), "+verilator+rand+reset+2",
           "+elf=" + elf, "+trace=" + trace] + list(plusargs)
    with open(log, "w", encoding="utf-8") as out:
        rc = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT, check=False).returncode
    with open(log, encoding="utf-8", errors="replace") as f:
        lines = f.read().splitlines()
    if rc != 0 or "PASS" not in lines:
        sys.exit(f"{name}: run failed (see {log})")
    nm = subprocess.run(["riscv64-unknown-elf-nm", elf], capture_output=True, text=True,
                        check=True).stdout.split()
    figures = figures_at(name, trace, int(nm[nm.index(symbol) - 2], 16), count)
    if events:
        addr = int(nm[nm.index("bench_events") - 2], 16)
        return figures, lines, figures_at(name, trace, addr, events + 1)
    return figures, lines


def figures_at(name, trace, addr, count):
    """The values written by the count 4-byte instructions at addr, from the commit trace."""
    values = {}
    with open(trace, encoding="utf-8") as f:
        for line in f:
            parts = line.split()
            pc = int(parts[0], 16)
            if addr <= pc < addr + 4 * count and len(parts) > 2:
                values[(pc - addr) // 4] = int(parts[2].split("=")[1], 16)
    if len(values) != count:
        sys.exit(f"{name}: figures missing in {trace}")
    return [values[i] for i in range(count)]


def axi_window(name, lines):
    """The testbench's count of AXI slave beats between bench_window_start and _end."""
    for line in lines:
        if line.startswith("axi_window "):
            f = dict(x.split("=") for x in line.split()[1:])
            if f["closed"] != "1":
                break
            return int(f["cycles"]), int(f["w_beats"]), int(f["r_beats"])
    sys.exit(f"{name}: no closed AXI window in the log")


def itcm_reads(name, lines):
    """The testbench's count of ITCM reads: all, and in the loop-buffer window."""
    for line in lines:
        if line.startswith("itcm_reads="):
            f = dict(x.split("=") for x in line.split())
            return int(f["itcm_reads"]), int(f["window_reads"])
    sys.exit(f"{name}: no ITCM read count in the log")


# Events of bench_control's counters mhpmcounter3..10, in the order of bench_events.
HPM_EVENTS = ["fetch empty (cycles)", "load use (cycles)", "multiply use (cycles)",
              "other dependency (cycles)", "pair refused (cycles)", "mispredicts (events)",
              "store buffer full (cycles)", "dual retire (cycles)"]


def print_events(hpm, cycles):
    """The event-counter breakdown of bench_control's measured pass, when it was measured."""
    present, counts = hpm[0], hpm[1:]
    if not present:
        print("bench_control event counters: not read by the program; no breakdown")
        return
    if not any(counts):
        print("bench_control event counters: all read 0 (no event is driven to the counters "
              "in this build); no breakdown")
        return
    print(f"bench_control event counters over the measured pass ({cycles} cycles):")
    for label, n in zip(HPM_EVENTS, counts):
        print(f"  {label}: {n} ({100.0 * n / cycles:.1f} % of the cycles)")


# C benchmarks built with the DSP extension and as plain RV32IMC: program, what it computes,
# the work unit of its per-unit figure.
DSP_RV32_BENCHES = [
    ("bench_biquad", "Q31 biquad cascade, 4 sections x 256 samples", "sample per section"),
    ("bench_requant", "requantization of 256 int32 values to int8 with a Q31 scale", "element"),
    ("bench_fft", "256-point radix-2 complex FFT in Q15, bit reversal included", "point"),
]


def dsp_rv32_bench(bdir, cfg, name, what, unit):
    """Runs both builds of a C benchmark, prints its figures; False if the results differ."""
    dsp, _ = run(bdir, cfg, name)
    ref, _ = run(bdir, cfg, name + "_rv32")
    print(f"{name}: {what}, {cfg}")
    for label, fig in (("DSP extension", dsp), ("plain RV32IMC", ref)):
        print(f"  {label}: {fig[0]} cycles, {fig[1]} instructions, IPC {fig[1] / fig[0]:.2f}, "
              f"{fig[0] / fig[3]:.2f} cycles per {unit}")
    print(f"  kernel cycles, RV32IMC / DSP extension: {ref[0] / dsp[0]:.1f}")
    same = dsp[2] == ref[2] and dsp[3] == ref[3]
    print(f"  results of the two builds (checksum {dsp[2]:08x} and {ref[2]:08x}): " +
          ("equal" if same else "DIFFERENT"))
    return same


def ext_bench(bdir, cfg):
    """Prints the figures of bench_poll and bench_engine with their goals."""
    poll, _ = run(bdir, cfg, "bench_poll")
    if poll[1] <= 0 or poll[1] % 3:
        sys.exit(f"bench_poll: {poll[1]} instructions between the polls is not whole iterations")
    per_iter = 3 * poll[0] / poll[1]
    print(f"bench_poll: polling loop on a peripheral register (LW, ANDI, BEQZ), {poll[1] // 3} "
          f"iterations: {per_iter:.2f} cycles per iteration (goal <= {POLL_GOAL}: " +
          ("met" if per_iter <= POLL_GOAL else "NOT met") + ")")
    eng, _ = run(bdir, cfg, "bench_engine")
    per_cmd = eng[0] / ENGINE_COMMANDS
    per_store = (eng[2] - eng[3]) / (ENGINE_STORES * ENGINE_COMMANDS)
    print(f"bench_engine: engine command through the AXI master port (4 descriptor stores, a "
          f"doorbell store, a status poll), slave latency {ENGINE_LATENCY} cycles: "
          f"{per_cmd:.1f} cycles and {eng[1] / ENGINE_COMMANDS:.1f} instructions per command; "
          f"stores {per_store:.2f} cycles each (goal 1: " +
          ("met" if per_store <= 1.0 else "NOT met") + ")")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build-dir", default="build")
    ap.add_argument("--config", default="npu-control")
    args = ap.parse_args()
    dsp, dsp_lines = run(args.build_dir, args.config, "bench_fir")
    itcm_all, itcm_win = itcm_reads("bench_fir", dsp_lines)
    ref, _ = run(args.build_dir, args.config, "bench_fir_rv32")
    # bench_fir again while the AXI master agent writes and reads 64-beat INCR bursts into
    # the upper half of the Y DTCM without pause (the program's own data are not touched)
    dsp_axi, lines = run(args.build_dir, args.config, "bench_fir", ["+axi_traffic=incr"],
                         "_axi")
    win_cycles, w_beats, r_beats = axi_window("bench_fir with AXI traffic", lines)
    _, itcm_win_axi = itcm_reads("bench_fir with AXI traffic", lines)
    ctl, _, hpm = run(args.build_dir, args.config, "bench_control", events=len(HPM_EVENTS))
    macs = TAPS * SAMPLES
    print(f"FIR {TAPS} taps x {SAMPLES} samples, Q15, {args.config}")
    print(f"bench_fir (DSP extension), inner hardware loop (PLXY + MAC2.HQ, steady state): "
          f"{dsp[1]} instructions in {dsp[0]} cycles: IPC {dsp[1] / dsp[0]:.2f}, "
          f"{DSP_INNER_MACS / dsp[0]:.2f} MACs per cycle")
    print(f"bench_fir kernel: {macs} MACs, {dsp[3]} instructions in {dsp[2]} cycles: "
          f"IPC {dsp[3] / dsp[2]:.2f}, {macs / dsp[2]:.2f} MACs per cycle")
    print(f"bench_fir ITCM reads of the kernel's loop bodies after the first outer iteration: "
          f"{itcm_win} (with AXI traffic: {itcm_win_axi}); whole program: {itcm_all}")
    print(f"bench_fir_rv32 (RV32IMC), one output: {ref[1]} instructions in {ref[0]} cycles: "
          f"IPC {ref[1] / ref[0]:.2f}, {RV32_INNER_MACS / ref[0]:.2f} MACs per cycle")
    print(f"bench_fir_rv32 kernel: {ref[3]} instructions in {ref[2]} cycles: "
          f"IPC {ref[3] / ref[2]:.2f}, {macs / ref[2]:.3f} MACs per cycle")
    print(f"kernel cycles, RV32IMC / DSP extension: {ref[2] / dsp[2]:.1f}")
    met = (DSP_INNER_MACS / dsp[0] >= 2.0) and (dsp[1] / dsp[0] >= 1.9) and \
        itcm_win == 0 and itcm_win_axi == 0
    print("requirement, inner loop: 2 MACs per cycle, IPC >= 1.9 and no ITCM read after the "
          "first iteration: " + ("met" if met else "NOT met"))
    beats = w_beats + r_beats
    slowdown = 100.0 * (dsp_axi[2] - dsp[2]) / dsp[2]
    print(f"bench_fir with AXI slave traffic into the Y DTCM (64-beat INCR writes and reads): "
          f"{w_beats} write and {r_beats} read beats in the {win_cycles}-cycle kernel window: "
          f"{beats / win_cycles:.2f} beats per cycle")
    print(f"bench_fir kernel with AXI traffic: {dsp_axi[2]} cycles, without: {dsp[2]} cycles: "
          f"slow-down {slowdown:.1f} %")
    met_axi = (beats / win_cycles >= 0.5) and (slowdown <= 10.0)
    print("requirement, AXI slave during the FIR: >= 0.5 beats per cycle and <= 10 % "
          "slow-down: " + ("met" if met_axi else "NOT met"))
    print(f"bench_control (decoder state machine and command interpreter over a 4 KB byte "
          f"stream), measured pass: {ctl[1]} instructions in {ctl[0]} cycles: "
          f"IPC {ctl[1] / ctl[0]:.3f}; both passes (first one cold): {ctl[3]} instructions in "
          f"{ctl[2]} cycles: IPC {ctl[3] / ctl[2]:.3f}")
    print("requirement, table-driven control code: IPC >= 1.1: " +
          ("met" if ctl[1] / ctl[0] >= 1.1 else "NOT met"))
    print_events(hpm, ctl[0])
    lat, _ = run(args.build_dir, args.config, "irq_latency", symbol="irq_report")
    print("interrupt entry, synchronized request to the first handler instruction in D, over "
          "idle, divide in flight, MAC in E2 and store buffer draining, 8 interrupt points each: "
          f"min {lat[0]}, max {lat[1]} cycles")
    print(f"interrupt return, MRET in D to the interrupted instruction in D: min {lat[2]}, "
          f"max {lat[3]} cycles")
    pin_missed = irq_pin_report(args.build_dir, args.config)
    irq_met = lat[1] <= IRQ_ENTRY_BOUND and lat[3] <= IRQ_RETURN_BOUND and not pin_missed
    print(f"requirement, entry <= {IRQ_ENTRY_BOUND} and return <= {IRQ_RETURN_BOUND}: " +
          ("met" if irq_met else "NOT met"))
    differ = [name for name, what, unit in DSP_RV32_BENCHES
              if not dsp_rv32_bench(args.build_dir, args.config, name, what, unit)]
    axi, _ = run(args.build_dir, args.config, "fe_axi_code")
    print(f"fe_axi_code: code from the AXI memory (default latency, {axi[3]} instructions per "
          f"iteration, mixed 16-bit and 32-bit): {axi[1]} instructions in {axi[0]} cycles: "
          f"IPC {axi[1] / axi[0]:.2f}")
    ext_bench(args.build_dir, args.config)
    missed = [name for name, ok in (("FIR inner loop", met), ("AXI slave during the FIR", met_axi),
                                    ("control-code IPC", ctl[1] / ctl[0] >= 1.1),
                                    ("interrupt entry and return", irq_met)) if not ok]
    if differ:
        print("results of the DSP and plain RV32IMC builds differ: " + ", ".join(differ))
    if missed:
        print("requirements NOT met: " + ", ".join(missed))
    if differ or missed:
        return 1
    print("every requirement figure met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
