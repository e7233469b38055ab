#!/usr/bin/env python3
"""Compare a commit trace with QEMU's execution of the same ELF program.

Runs qemu-system-riscv32 (virt machine, no firmware, one instruction per translation block,
with the CPU state logged before every instruction; -icount shift=0, so that QEMU's counters
advance by one per instruction and a program that times itself ends as on the core), turns
the log into a commit trace
("PC INSN" then "xN=VALUE" / "fN=VALUE" for each register written, inferred from the state
difference), from the ELF entry point (the boot ROM of the virt machine is skipped) up to and
including the first store to the symbol tohost, and compares it line by line with TRACE (the
reference model's --trace output or the RTL testbench's trace in the same format).

A register write in TRACE is checked against QEMU's register value after the instruction; a
register that QEMU changed must appear in TRACE. A "trap" token in TRACE is accepted (QEMU
shows a trap as the control flow to the handler). The value a counter read (a CSR instruction
with rd != x0 that reads cycle, time, instret, hpmcounterN, mcycle, minstret, mhpmcounterN or
their high halves) writes is not compared: the counters differ from the core by nature; a
value computed from it later is compared and differs. With -icount QEMU logs the state a
second time every 65,536 instructions: a dump equal to the one before it (same pc and
registers) is skipped. An unparsed log line, a missing or empty
log, no store to tohost, an unparsed trace line or an empty comparison is a failure.

Exit status 0 with "N instructions compared, 0 mismatches" (after a line with the number of
counter reads masked), otherwise 1 with the first mismatch and its context.

Usage: qemu_cmp.py PROG.elf TRACE [--timeout S] [--max-log-mb N] [--log FILE]
                   [--write-trace FILE]
"""

import argparse
import os
import re
import signal
import struct
import subprocess
import sys
import tempfile
import time

QEMU_CMD = [
    "qemu-system-riscv32", "-machine", "virt", "-bios", "none", "-nographic",
    "-cpu", "rv32,f=true,c=true", "-accel", "tcg,one-insn-per-tb=on",
    "-d", "cpu,fpu,nochain", "-icount", "shift=0",
]

# Counter CSRs whose reads are masked: cycle, time, instret, hpmcounter3..31 and their high
# halves (0xC00..0xC1F, 0xC80..0xC9F); mcycle, minstret, mhpmcounter3..31 and their high
# halves (0xB00..0xB1F, 0xB80..0xB9F).
COUNTER_CSRS = frozenset(list(range(0xC00, 0xC20)) + list(range(0xC80, 0xCA0)) +
                         list(range(0xB00, 0xB20)) + list(range(0xB80, 0xBA0)))
OPCODE_SYSTEM = 0x73


def counter_read_rd(insn):
    """The destination register of a counter CSR read (CSRRW/S/C and their immediate forms
    with rd != x0), else None."""
    if insn & 0x7F != OPCODE_SYSTEM or (insn >> 12) & 7 in (0, 4):
        return None
    rd = (insn >> 7) & 31
    if rd == 0 or (insn >> 20) not in COUNTER_CSRS:
        return None
    return rd


class Failure(Exception):
    pass


# ---------------------------------------------------------------------------------------------
# ELF32 little-endian reader: loadable bytes, entry point, symbols
# ---------------------------------------------------------------------------------------------
class Elf:
    def __init__(self, path):
        with open(path, "rb") as f:
            b = f.read()
        if len(b) < 52 or b[:4] != b"\x7fELF" or b[4] != 1 or b[5] != 1:
            raise Failure("%s: not a little-endian ELF32 file" % path)
        (self.entry, phoff, shoff) = struct.unpack_from("<III", b, 24)
        (phentsize, phnum, shentsize, shnum) = struct.unpack_from("<HHHH", b, 42)
        self.segments = []
        for i in range(phnum):
            p_type, off, _vaddr, paddr, filesz, _memsz = struct.unpack_from(
                "<IIIIII", b, phoff + i * phentsize)
            if p_type == 1 and filesz > 0:
                self.segments.append((paddr, b[off:off + filesz]))
        self.symbols = {}
        for i in range(shnum):
            sh = shoff + i * shentsize
            sh_type = struct.unpack_from("<I", b, sh + 4)[0]
            if sh_type != 2:
                continue
            off, size, link = struct.unpack_from("<III", b, sh + 16)
            entsize = struct.unpack_from("<I", b, sh + 36)[0]
            stroff = struct.unpack_from("<I", b, shoff + link * shentsize + 16)[0]
            for k in range(0, size, entsize or 16):
                name, value = struct.unpack_from("<II", b, off + k)
                end = b.index(b"\0", stroff + name)
                s = b[stroff + name:end].decode("ascii", "replace")
                if s and s not in self.symbols:
                    self.symbols[s] = value

    def half(self, addr):
        for base, data in self.segments:
            if base <= addr and addr + 2 <= base + len(data):
                return data[addr - base] | (data[addr - base + 1] << 8)
        return None

    def insn(self, addr):
        lo = self.half(addr)
        if lo is None:
            return None
        if lo & 3 != 3:
            return lo
        hi = self.half(addr + 2)
        if hi is None:
            return None
        return lo | (hi << 16)


def sext(v, bits):
    m = 1 << (bits - 1)
    v &= (1 << bits) - 1
    return (v ^ m) - m


def store_address(insn, x):
    """Address of a store instruction given the registers before it, or None."""
    if insn & 3 == 3:
        opc = insn & 0x7F
        if opc in (0x23, 0x27):
            imm = sext(((insn >> 25) << 5) | ((insn >> 7) & 31), 12)
            return (x[(insn >> 15) & 31] + imm) & 0xFFFFFFFF
        return None
    op = insn & 3
    f3 = (insn >> 13) & 7
    if op == 0 and f3 in (6, 7):  # C.SW, C.FSW
        uimm = (((insn >> 5) & 1) << 6) | (((insn >> 10) & 7) << 3) | (((insn >> 6) & 1) << 2)
        return (x[8 + ((insn >> 7) & 7)] + uimm) & 0xFFFFFFFF
    if op == 2 and f3 in (6, 7):  # C.SWSP, C.FSWSP
        uimm = (((insn >> 7) & 3) << 6) | (((insn >> 9) & 15) << 2)
        return (x[2] + uimm) & 0xFFFFFFFF
    return None


# ---------------------------------------------------------------------------------------------
# QEMU log parser
# ---------------------------------------------------------------------------------------------
RE_X = re.compile(r"x(\d+)/\w+\s+([0-9a-f]{8})")
RE_F = re.compile(r"f(\d+)/\w+\s+([0-9a-f]{16})")
RE_CSR = re.compile(r"^ ([a-z][a-z0-9]*)\s+([0-9a-f]{8,16})$")
RE_V = re.compile(r"^ V\s+=\s+[01]$")


def parse_log(path):
    """Yields (pc, x[32], f[32]) for every complete state dump in the log."""
    pc = None
    x = [None] * 32
    f = [None] * 32
    with open(path, "r", errors="replace") as fh:
        for lineno, line in enumerate(fh, 1):
            line = line.rstrip("\n")
            if RE_V.match(line):
                if pc is not None:
                    raise Failure("%s:%d: state dump before pc %08x is incomplete"
                                  % (path, lineno, pc))
                continue
            if line.startswith(" x"):
                items = RE_X.findall(line)
                if len(items) != 4 or RE_X.sub("", line).strip():
                    raise Failure("%s:%d: unparsed line: %r" % (path, lineno, line))
                for r, v in items:
                    x[int(r)] = int(v, 16)
                continue
            if line.startswith(" f") and "/" in line:
                items = RE_F.findall(line)
                if len(items) != 4 or RE_F.sub("", line).strip():
                    raise Failure("%s:%d: unparsed line: %r" % (path, lineno, line))
                for r, v in items:
                    f[int(r)] = int(v, 16)
                if int(items[-1][0]) == 31:
                    if pc is None or None in x or None in f:
                        raise Failure("%s:%d: incomplete state dump" % (path, lineno))
                    yield pc, list(x), list(f)
                    pc = None
                continue
            m = RE_CSR.match(line)
            if m:
                if m.group(1) == "pc":
                    pc = int(m.group(2), 16)
                continue
            raise Failure("%s:%d: unparsed line: %r" % (path, lineno, line))


def qemu_trace(elf, log_path):
    """Commit records (pc, insn, {x: value}, {f: value64}, x_after, f_after)."""
    tohost = elf.symbols.get("tohost")
    if tohost is None:
        raise Failure("the ELF file has no symbol tohost")
    records = []
    started = False
    prev = None
    seen_store = False
    last = None
    for pc, x, f in parse_log(log_path):
        # -icount repeats the state dump every 65,536 instructions: the same pc and registers.
        if last is not None and last == (pc, x, f):
            continue
        last = (pc, x, f)
        if not started:
            if pc != elf.entry:
                continue
            started = True
        if prev is not None:
            ppc, px, pf, pinsn = prev
            xw = {r: x[r] for r in range(1, 32) if x[r] != px[r]}
            fw = {r: f[r] for r in range(32) if f[r] != pf[r]}
            records.append((ppc, pinsn, xw, fw, x, f))
            prev = None
        insn = elf.insn(pc)
        if insn is None:
            raise Failure("QEMU executed pc %08x, which holds no ELF bytes" % pc)
        addr = store_address(insn, x)
        if addr is not None and (addr & ~3) == (tohost & ~3):
            records.append((pc, insn, {}, {}, x, f))
            seen_store = True
            break
        prev = (pc, x, f, insn)
    if not started:
        raise Failure("QEMU never reached the ELF entry point %08x" % elf.entry)
    if not seen_store:
        raise Failure("QEMU log ends without a store to tohost (%08x)" % tohost)
    return records


# ---------------------------------------------------------------------------------------------
# Trace file parser
# ---------------------------------------------------------------------------------------------
RE_LINE = re.compile(r"^([0-9a-f]{8}) ([0-9a-f]{8})((?: (?:[xf]\d{1,2}=[0-9a-f]{8}|trap))*)$")


def parse_trace(path):
    out = []
    with open(path) as fh:
        for lineno, line in enumerate(fh, 1):
            line = line.rstrip("\n")
            m = RE_LINE.match(line)
            if not m:
                raise Failure("%s:%d: unparsed trace line: %r" % (path, lineno, line))
            xw = {}
            fw = {}
            for tok in m.group(3).split():
                if tok == "trap":
                    continue
                name, val = tok.split("=")
                r = int(name[1:])
                if r > 31:
                    raise Failure("%s:%d: bad register %s" % (path, lineno, name))
                (xw if name[0] == "x" else fw)[r] = int(val, 16)
            out.append((int(m.group(1), 16), int(m.group(2), 16), xw, fw, line))
    return out


def fmt_ref(rec):
    pc, insn, xw, fw, _x, _f = rec
    s = "%08x %08x" % (pc, insn)
    for r in sorted(xw):
        s += " x%d=%08x" % (r, xw[r])
    for r in sorted(fw):
        s += " f%d=%08x" % (r, fw[r] & 0xFFFFFFFF)
    return s


def compare_one(ref, got):
    """Returns None when the trace line agrees with QEMU, else the reason."""
    pc, insn, xw, fw, x_after, f_after = ref
    gpc, ginsn, gxw, gfw, _line = got
    if gpc != pc:
        return "pc differs"
    if ginsn != insn:
        return "instruction differs"
    masked = counter_read_rd(insn)
    for r, v in gxw.items():
        if r == masked:
            continue
        if r == 0 or x_after[r] != v:
            return "x%d: trace %08x, QEMU %08x" % (r, v, x_after[r])
    for r in xw:
        if r != masked and r not in gxw:
            return "x%d written by QEMU (%08x) but not in the trace" % (r, xw[r])
    for r, v in gfw.items():
        q = f_after[r]
        if (q >> 32) != 0xFFFFFFFF or (q & 0xFFFFFFFF) != v:
            return "f%d: trace %08x, QEMU %016x" % (r, v, q)
    for r in fw:
        if r not in gfw:
            return "f%d written by QEMU (%016x) but not in the trace" % (r, fw[r])
    return None


def run_qemu(elf_path, log_path, timeout, max_log_bytes):
    """Runs QEMU until it exits, the wall-clock limit passes or the log grows past its limit."""
    cmd = QEMU_CMD + ["-kernel", elf_path, "-D", log_path]
    proc = subprocess.Popen(cmd, stdin=subprocess.DEVNULL, stdout=subprocess.DEVNULL,
                            stderr=subprocess.PIPE, start_new_session=True)
    start = time.monotonic()
    reason = None
    while proc.poll() is None:
        if time.monotonic() - start > timeout:
            reason = "the %d s timeout" % timeout
        elif os.path.exists(log_path) and os.path.getsize(log_path) > max_log_bytes:
            reason = "the log size limit of %d MB" % (max_log_bytes >> 20)
        if reason is not None:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            print("qemu_cmp: QEMU stopped at %s" % reason, file=sys.stderr)
            return
        time.sleep(0.05)
    err = proc.stderr.read()
    if proc.returncode != 0:
        raise Failure("QEMU exited with status %d: %s" % (
            proc.returncode, err.decode(errors="replace").strip()))


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("elf")
    ap.add_argument("trace")
    ap.add_argument("--timeout", type=int, default=120, help="QEMU wall-clock limit (s)")
    ap.add_argument("--max-log-mb", type=int, default=2048, help="QEMU log size limit (MB)")
    ap.add_argument("--log", help="keep the QEMU log in this file")
    ap.add_argument("--write-trace", help="write the QEMU-derived trace to this file")
    ap.add_argument("--context", type=int, default=5)
    args = ap.parse_args()
    tmpdir = None
    try:
        elf = Elf(args.elf)
        if args.log:
            log_path = args.log
        else:
            tmpdir = tempfile.TemporaryDirectory(prefix="qemu_cmp_")
            log_path = os.path.join(tmpdir.name, "qemu.log")
        if os.path.exists(log_path):
            os.remove(log_path)
        run_qemu(args.elf, log_path, args.timeout, args.max_log_mb << 20)
        if not os.path.exists(log_path) or os.path.getsize(log_path) == 0:
            raise Failure("QEMU wrote no log")
        ref = qemu_trace(elf, log_path)
        if args.write_trace:
            with open(args.write_trace, "w") as fh:
                for rec in ref:
                    fh.write(fmt_ref(rec) + "\n")
        got = parse_trace(args.trace)
        if not ref or not got:
            raise Failure("empty comparison (QEMU %d lines, trace %d lines)"
                          % (len(ref), len(got)))
        n = min(len(ref), len(got))
        for i in range(n):
            why = compare_one(ref[i], got[i])
            if why is not None:
                print("qemu_cmp: mismatch at instruction %d: %s" % (i, why))
                lo = max(0, i - args.context)
                for k in range(lo, i + 1):
                    print("  QEMU  %s" % fmt_ref(ref[k]))
                    print("  trace %s" % got[k][4])
                print("%d instructions compared, 1 mismatches" % i)
                return 1
        if len(ref) != len(got):
            print("qemu_cmp: QEMU has %d instructions up to the tohost store, the trace %d"
                  % (len(ref), len(got)))
            k = n
            if k < len(ref):
                print("  QEMU  %s" % fmt_ref(ref[k]))
            if k < len(got):
                print("  trace %s" % got[k][4])
            print("%d instructions compared, 1 mismatches" % n)
            return 1
        masked = sum(1 for rec in ref[:n] if counter_read_rd(rec[1]) is not None)
        print("%d counter reads masked" % masked)
        print("%d instructions compared, 0 mismatches" % n)
        return 0
    except (Failure, OSError) as e:
        print("qemu_cmp: FAIL: %s" % e)
        return 1
    finally:
        if tmpdir is not None:
            tmpdir.cleanup()


if __name__ == "__main__":
    sys.exit(main())
