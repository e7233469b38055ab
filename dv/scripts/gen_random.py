#!/usr/bin/env python3
"""Constrained-random instruction-stream generator for the base ISA and the F extension.

Writes a self-contained assembly test: a function `main` (called by the start-up code, returns
0) that enables the FPU, initializes every register it uses, then runs a body of COUNT random
static instructions of the chosen kind ITERS times in an outer loop (counter in x4), so that
a stream of a few kilobytes of code executes tens of thousands of instructions, and returns.
Loads and stores stay inside a scratch buffer in .data, aligned except the traps, the AXI
accesses of the kinds that have them and a few percent of the loads of mem, dsp and dspcore:
misaligned loads inside the buffer's 8-byte rows and across into the next row, which the DTCM
performs (base + offset, PLW, PLH and PLXY halves through pointers moved off their words);
branches go forward to local labels or close short
loops with a bounded count, so the program always terminates. No counter CSR is read, so an
instruction-set simulator and the reference model agree exactly. The same seed always gives
the same file.

Kinds: hazard (dense register dependences, load-use, multiply and divide chains), branch
(forward branches, jumps, bounded loops), mem (loads and stores of every size), mixed (all
integer kinds), compressed (explicit 16-bit encodings), fp (F extension, every rounding
mode, special values, fflags reads), dsp (the DSP extension through .insn: MAC and
accumulator operations, packed SIMD, compares, lane compares and SEL.B, flag logic and FGET,
predicates on static flags and on the per-register flags of base-ISA, load and saturating
results, DSPFLAGS and DSPXV accesses, PGET of every pointer field, pointer loads and stores
in linear and modulo addressing, dual X/Y loads, hardware loops; for comparison with
the reference model only, since other simulators do not know the extension), dspcore (dsp
without hardware loops and loop-buffer control), trap (mixed with ECALL, illegal
instructions and CSR accesses, every trap instruction 32 bits so the handler skips it; QEMU
runs it too), full (everything in one stream, reference model only: integer, FP and DSP
instructions, hardware loops, ECALL, illegal, misaligned and access-fault traps, user-mode
sections, machine CSRs and mstatus.MIE toggling, loads and stores over the AXI master port
and reads of the interrupt controller, interrupts from the testbench's interrupt agent
(irq_agent_cfg) on two edge sources and one level source with morphing, and templates that
aim dependent pairs at both issue slots), ext (accesses outside the DTCMs among integer
instructions and branches, reference model only: loads and stores of every size to the AXI
device window and the AXI memory, store-load pairs on one device word, on one 8-byte granule
of memory and on two granules, peripheral register reads and writes of unused sources'
configuration, loads of the program's ITCM words and stores to an ITCM buffer, loads and
stores answered SLVERR (access fault, imprecise bus error), with the interrupt schedule of
full racing them). dspx and dspxcore are dsp and dspcore with the extended custom-0 forms
built in this release mixed in (--mac-ext built); --mac-ext all adds to any DSP kind the forms
the DSP extension chapter specifies as decoding as illegal in this release (MULH.WQ, complex,
dual-lane, CMULR, ACC.NORM, ACC.EXTV), for a design and a model that execute them. Without
the option the dsp, dspcore and full streams are those of earlier releases, seed for seed.

Usage: gen_random.py --seed N --kind KIND --count N [--iters N] [--mac-ext LEVEL] -o out.S
"""

import argparse
import random
import struct
import sys

# Registers the stream may write. x1 (ra), x2 (sp), x3 (gp), x4 (tp) are left to the calling
# convention, x8 (s0) holds the scratch-buffer base and x9 (s1) the loop counter.
POOL = [5, 6, 7] + list(range(10, 18)) + list(range(18, 28)) + list(range(28, 32))
# Registers that 16-bit register-prime encodings can name (x8..x15), minus the reserved ones.
POOL_C = [10, 11, 12, 13, 14, 15]
BASE = 8
LOOP = 9
BUF_BYTES = 256
OUTER = 4  # x4 (tp): count of the outer loop around the body
AXI_BASE = 0x90000000  # the testbench's memory behind the AXI master port
AXI_DEV_BASE = 0xA0000000  # the testbench's device window (device attribute)
AXI_ERR = 0x90010000  # outside the testbench's AXI windows: answered SLVERR
ITCM_BUF_BYTES = 64  # ITCM data buffer of the ext kind, in .text
PERIPH_BASE = 0x80300000  # interrupt controller registers
FRAME = 128  # stack frame of main; C.LWSP and C.SWSP address it

ALU_RR = ["add", "sub", "and", "or", "xor", "sll", "srl", "sra", "slt", "sltu"]
ALU_RI = ["addi", "andi", "ori", "xori", "slti", "sltiu"]
SHIFT_I = ["slli", "srli", "srai"]
MUL = ["mul", "mulh", "mulhsu", "mulhu"]
DIV = ["div", "divu", "rem", "remu"]
BRANCH = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
LOADS = [("lw", 4), ("lh", 2), ("lhu", 2), ("lb", 1), ("lbu", 1)]
STORES = [("sw", 4), ("sh", 2), ("sb", 1)]
RMS = ["rne", "rtz", "rdn", "rup", "rmm", "dyn"]

# xop = rd[4:2] of the extended custom-0 groups (DSP extension chapter, "Extended custom-0
# operations"): complex, Q31 x Q31 rounded, exact-rule, dual-lane, ETSI.
XOP_CPLX, XOP_RND, XOP_EXACT, XOP_DUAL, XOP_ETSI = 1, 2, 3, 4, 5

SPECIAL_INT = [0, 1, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF, 2, 0xFFFFFFFE, 0x8000, 0xFFFF, 0x7FFF]
SPECIAL_FP = [
    0x00000000, 0x80000000, 0x3F800000, 0xBF800000, 0x7F800000, 0xFF800000, 0x7FC00000,
    0x7F800001, 0xFFC00001, 0x7FA00000, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000,
    0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F000000, 0x4B000000, 0x4F000000, 0xCF000000,
    0x4F800000, 0x3FC00000, 0x40490FDB, 0x33800000, 0x34000000, 0x00400000, 0x0C000000,
    # small magnitudes whose products and quotients land in the subnormal range
    0x00000003, 0x00012345, 0x01000000, 0x1F800000, 0x20000001, 0x1FC00000, 0x9F800001,
    0x5F000000, 0x60000000,
]


def xreg(r):
    return "x%d" % r


def freg(r):
    return "f%d" % r


class Gen:
    def __init__(self, seed, kind, count, iters=1, mac_ext="none"):
        self.rng = random.Random(seed)
        self.seed = seed
        self.kind_text = kind
        if kind in ("dspx", "dspxcore"):  # dsp, dspcore with the built extended forms
            kind = kind.replace("x", "", 1)
            mac_ext = "built" if mac_ext == "none" else mac_ext
        self.kind = kind
        self.mac_ext = mac_ext
        self.count = count
        self.iters = iters
        self.lines = []
        self.label = 0
        self.emitted = 0
        self.recent = []  # recently written registers, for dependences
        self.protect = set()  # registers that must keep their value (hardware-loop counts)

    # -- helpers -------------------------------------------------------------------------
    def emit(self, text, counts=True):
        self.lines.append("  " + text)
        if counts:
            self.emitted += 1

    def new_label(self, stem):
        self.label += 1
        return ".L%s_%d" % (stem, self.label)

    def rand_int(self):
        r = self.rng.random()
        if r < 0.3:
            return self.rng.choice(SPECIAL_INT)
        if r < 0.6:
            return self.rng.randrange(-64, 64) & 0xFFFFFFFF
        return self.rng.getrandbits(32)

    def src(self, pool=POOL):
        # Prefer a recently written register to create read-after-write dependences.
        cand = [r for r in self.recent if r in pool]
        if cand and self.rng.random() < (0.8 if self.kind == "hazard" else 0.4):
            return self.rng.choice(cand)
        return self.rng.choice(pool)

    def dst(self, pool=POOL):
        pool = [r for r in pool if r not in self.protect]
        if self.kind == "hazard":
            pool = [r for r in pool if r in (5, 6, 7, 10, 11, 12)] or pool
        r = self.rng.choice(pool)
        self.recent = ([r] + [x for x in self.recent if x != r])[:4]
        return r

    # -- instruction classes -------------------------------------------------------------
    def alu(self):
        k = self.rng.random()
        if k < 0.45:
            op = self.rng.choice(ALU_RR)
            s1, s2 = self.src(), self.src()
            self.emit("%s %s, %s, %s" % (op, xreg(self.dst()), xreg(s1), xreg(s2)))
        elif k < 0.75:
            op = self.rng.choice(ALU_RI)
            s1 = self.src()
            self.emit("%s %s, %s, %d" % (op, xreg(self.dst()), xreg(s1),
                                         self.rng.randrange(-2048, 2048)))
        elif k < 0.9:
            op = self.rng.choice(SHIFT_I)
            s1 = self.src()
            self.emit("%s %s, %s, %d" % (op, xreg(self.dst()), xreg(s1), self.rng.randrange(32)))
        elif k < 0.97:
            self.emit("lui %s, 0x%x" % (xreg(self.dst()), self.rng.getrandbits(20)))
        else:
            self.emit("auipc %s, 0x%x" % (xreg(self.dst()), self.rng.getrandbits(20)))

    def muldiv(self):
        if self.rng.random() < 0.7:
            op = self.rng.choice(MUL)
        else:
            op = self.rng.choice(DIV)
        s1, s2 = self.src(), self.src()
        self.emit("%s %s, %s, %s" % (op, xreg(self.dst()), xreg(s1), xreg(s2)))

    def misaligned_off(self, size):
        """A misaligned offset for a load of size bytes (2 or 4) inside the scratch buffer
        (8-aligned): half of them inside one 8-byte row, half across into the next row."""
        row = 8 * self.rng.randrange(BUF_BYTES // 8 - 1)
        if self.rng.random() < 0.5:
            return row + self.rng.choice([o for o in range(1, 9 - size) if o % size])
        return row + self.rng.randrange(9 - size, 8)

    def mem(self):
        if self.rng.random() < 0.5:
            op, size = self.rng.choice(LOADS)
            off = self.rng.randrange(0, BUF_BYTES // size) * size
            if self.kind == "mem" and size > 1 and self.rng.random() < 0.1:
                # Misaligned DTCM load, performed at any alignment (QEMU performs it too).
                off = self.misaligned_off(size)
            if self.rng.random() < 0.3:
                # Address through a register: a dependence of the load on an ALU result.
                t = self.dst()
                self.emit("addi %s, %s, %d" % (xreg(t), xreg(BASE), off))
                self.emit("%s %s, 0(%s)" % (op, xreg(self.dst()), xreg(t)))
            else:
                self.emit("%s %s, %d(%s)" % (op, xreg(self.dst()), off, xreg(BASE)))
        else:
            op, size = self.rng.choice(STORES)
            off = self.rng.randrange(0, BUF_BYTES // size) * size
            self.emit("%s %s, %d(%s)" % (op, xreg(self.src()), off, xreg(BASE)))
            if self.rng.random() < 0.4:
                # Load back from the same place: store-to-load forwarding.
                lop = {4: "lw", 2: self.rng.choice(["lh", "lhu"]),
                       1: self.rng.choice(["lb", "lbu"])}[size]
                self.emit("%s %s, %d(%s)" % (lop, xreg(self.dst()), off, xreg(BASE)))

    def body_insn(self, allow_branch):
        k = self.kind
        if k == "compressed":
            return self.compressed()
        if k == "fp":
            return self.fp()
        if k in ("dsp", "dspcore"):
            return self.dsp(allow_branch and k == "dsp")
        if k == "full":
            return self.full(allow_branch)
        if k == "ext":
            return self.ext(allow_branch)
        r = self.rng.random()
        if k == "trap":
            if r < 0.04:
                self.trap(qemu=True)
            elif r < 0.08:
                self.csr(machine=False)
            elif r < 0.12 and allow_branch:
                self.pair()
            else:
                self.kind = "mixed"
                self.body_insn(allow_branch)
                self.kind = "trap"
            return
        if k == "hazard":
            if r < 0.45:
                self.alu()
            elif r < 0.7:
                self.muldiv()
            else:
                self.mem()
        elif k == "mem":
            if r < 0.75:
                self.mem()
            else:
                self.alu()
        elif k == "branch":
            if r < 0.5 and allow_branch:
                self.branch()
            else:
                self.alu()
        else:  # mixed
            if r < 0.4:
                self.alu()
            elif r < 0.55:
                self.muldiv()
            elif r < 0.8:
                self.mem()
            elif allow_branch:
                self.branch()
            else:
                self.alu()

    def branch(self):
        r = self.rng.random()
        if r < 0.55:
            # Forward conditional branch over a few instructions.
            lab = self.new_label("fwd")
            op = self.rng.choice(BRANCH)
            self.emit("%s %s, %s, %s" % (op, xreg(self.src()), xreg(self.src()), lab))
            for _ in range(self.rng.randrange(0, 4)):
                self.body_insn(False)
            self.lines.append("%s:" % lab)
        elif r < 0.7:
            lab = self.new_label("jal")
            self.emit("jal %s, %s" % (xreg(self.dst()), lab))
            for _ in range(self.rng.randrange(0, 3)):
                self.body_insn(False)
            self.lines.append("%s:" % lab)
        elif r < 0.8:
            lab = self.new_label("jalr")
            t = self.dst()
            self.emit("la %s, %s" % (xreg(t), lab))
            self.emit("jalr %s, 0(%s)" % (xreg(self.dst()), xreg(t)))
            for _ in range(self.rng.randrange(0, 3)):
                self.body_insn(False)
            self.lines.append("%s:" % lab)
        else:
            # Short loop with a bounded count held in the reserved loop register.
            lab = self.new_label("loop")
            self.emit("li %s, %d" % (xreg(LOOP), self.rng.randrange(1, 6)))
            self.lines.append("%s:" % lab)
            for _ in range(self.rng.randrange(1, 5)):
                self.body_insn(False)
            self.emit("addi %s, %s, -1" % (xreg(LOOP), xreg(LOOP)))
            self.emit("bnez %s, %s" % (xreg(LOOP), lab))

    def compressed(self):
        r = self.rng.random()
        rd = self.dst(POOL_C)
        s = self.src(POOL_C)
        if r < 0.08:
            self.emit("c.li %s, %d" % (xreg(rd), self.rng.randrange(-32, 32)))
        elif r < 0.16:
            self.emit("c.addi %s, %d" % (xreg(rd), self.rng.choice(
                [i for i in range(-32, 32) if i != 0])))
        elif r < 0.22:
            self.emit("c.lui %s, %d" % (xreg(rd), self.rng.choice(
                list(range(1, 32)) + list(range(0xFFFE0, 0x100000)))))
        elif r < 0.3:
            self.emit("c.mv %s, %s" % (xreg(rd), xreg(s)))
        elif r < 0.38:
            self.emit("c.add %s, %s" % (xreg(rd), xreg(s)))
        elif r < 0.5:
            op = self.rng.choice(["c.sub", "c.xor", "c.or", "c.and"])
            self.emit("%s %s, %s" % (op, xreg(rd), xreg(s)))
        elif r < 0.55:
            self.emit("c.andi %s, %d" % (xreg(rd), self.rng.randrange(-32, 32)))
        elif r < 0.63:
            op = self.rng.choice(["c.srli", "c.srai", "c.slli"])
            self.emit("%s %s, %d" % (op, xreg(rd), self.rng.randrange(1, 32)))
        elif r < 0.7:
            self.emit("c.lw %s, %d(%s)" % (xreg(rd), 4 * self.rng.randrange(32), xreg(BASE)))
        elif r < 0.76:
            self.emit("c.sw %s, %d(%s)" % (xreg(s), 4 * self.rng.randrange(32), xreg(BASE)))
        elif r < 0.81:
            self.emit("c.lwsp %s, %d(sp)" % (xreg(self.dst()), 4 * self.rng.randrange(FRAME // 4)))
        elif r < 0.86:
            self.emit("c.swsp %s, %d(sp)" % (xreg(self.src()), 4 * self.rng.randrange(FRAME // 4)))
        elif r < 0.9:
            self.emit("c.addi4spn %s, sp, %d" % (xreg(rd), 4 * self.rng.randrange(1, 256)))
        elif r < 0.92:
            # Forward jumps through C.JAL, C.JR and C.JALR (x1 is restored from the frame at
            # the end of main).
            lab = self.new_label("cjal")
            how = self.rng.choice(["c.jal", "c.jr", "c.jalr"])
            if how == "c.jal":
                self.emit("c.jal %s" % lab)
            else:
                t = self.dst(POOL_C)
                self.emit("la %s, %s" % (xreg(t), lab))
                self.emit("%s %s" % (how, xreg(t)))
            for _ in range(self.rng.randrange(0, 3)):
                self.compressed_simple()
            self.lines.append("%s:" % lab)
        elif r < 0.95:
            lab = self.new_label("cb")
            op = self.rng.choice(["c.beqz", "c.bnez"])
            self.emit("%s %s, %s" % (op, xreg(s), lab))
            for _ in range(self.rng.randrange(0, 3)):
                self.compressed_simple()
            self.lines.append("%s:" % lab)
        else:
            lab = self.new_label("cj")
            self.emit("c.j %s" % lab)
            for _ in range(self.rng.randrange(0, 3)):
                self.compressed_simple()
            self.lines.append("%s:" % lab)

    def compressed_simple(self):
        rd = self.dst(POOL_C)
        self.emit("c.addi %s, %d" % (xreg(rd), self.rng.choice([1, -1, 3, 7, -5])))

    # -- DSP extension -------------------------------------------------------------------
    # Format XR through .insn r: funct7 = predicate[3:0] : sub[2:0].
    def xr(self, opc, f3, sub, rd, rs1, rs2, pred=None):
        if pred is None:
            pred = 0 if self.rng.random() < 0.7 else self.rng.randrange(1, 15)
        self.emit(".insn r 0x%02x, %d, %d, x%d, x%d, x%d" % (opc, f3, (pred << 3) | sub, rd,
                                                           rs1, rs2))

    def dsp_simple(self):
        """One extension instruction without control flow or pointer accesses."""
        # The extended forms draw from the generator only when enabled, so that a stream
        # without them is the same as before they existed.
        if self.mac_ext != "none" and self.rng.random() < 0.3:
            self.dsp_mac_ext()
            return
        r = self.rng.random()
        if r < 0.25:  # MAC, MSU, MUL, DOT4, plain and saturating
            self.xr(0x0B, self.rng.randrange(2), self.rng.randrange(8), self.rng.randrange(4),
                    self.src(), self.src())
        elif r < 0.35:  # accumulator operations
            sub = self.rng.randrange(6)
            acc = self.rng.randrange(4)
            if sub == 0:
                self.xr(0x0B, 2, 0, acc, 0, 0)
            elif sub in (1, 2):
                self.xr(0x0B, 2, sub, acc, self.src(), 0)
            elif sub in (3, 4):
                self.xr(0x0B, 2, sub, acc, 0, self.rng.randrange(32))
            else:
                self.xr(0x0B, 2, 5, acc, self.rng.randrange(4), 0)
        elif r < 0.45:  # ACC.EXT
            field = (self.rng.randrange(3) << 3) | (self.rng.randrange(2) << 2) | \
                self.rng.randrange(4)
            self.xr(0x0B, 3, self.rng.randrange(2), self.dst(), self.rng.randrange(32), field)
        elif r < 0.75:  # custom-1
            f3 = self.rng.choice([0, 0, 1, 2, 3, 4, 5])
            sub = self.rng.randrange(8)
            if f3 == 1:
                sub = self.rng.randrange(8)  # sub 7: SEL.B under the lane mask
            if f3 in (4, 5):
                sub = self.rng.randrange(4)
            if f3 in (0, 1) and sub == 4 or f3 == 4 and sub == 2:
                rs2 = 0
            elif f3 == 2 and sub >= 4:
                rs2 = self.rng.randrange(16)
            elif f3 == 3 and sub >= 4:
                rs2 = self.rng.randrange(8)
            elif f3 == 5:
                rs2 = self.rng.randrange(32)
            else:
                rs2 = self.src()
            self.xr(0x2B, f3, sub, self.dst(), self.src(), rs2)
        elif r < 0.86:  # compares
            f3 = self.rng.randrange(2)
            rs2 = self.src() if f3 == 0 else self.rng.randrange(32)
            self.xr(0x5B, f3, self.rng.randrange(7), self.rng.randrange(8), self.src(), rs2)
        elif r < 0.9:  # lane compares CMPL.cond.B, CMPL.cond.H into the lane mask f4..f7
            self.xr(0x5B, self.rng.randrange(4, 6), self.rng.randrange(7), 4, self.src(),
                    self.src())
        elif r < 0.95:  # flag logic
            sub = self.rng.randrange(6)
            fa = self.rng.randrange(8) if sub <= 3 else 0
            fb = self.rng.randrange(8) if sub <= 2 else 0
            self.xr(0x5B, 2, sub, self.rng.randrange(8), fa, fb)
        else:  # FGET.Z/N/V of an integer register (sub 0..2) or an accumulator (3..5)
            sub = self.rng.randrange(6)
            src = self.rng.randrange(4) if sub >= 3 else self.rng.choice([0] + POOL)
            self.xr(0x5B, 3, sub, self.rng.randrange(8), src, 0)

    def dsp_mac_ext(self):
        """One extended custom-0 form (DSP extension chapter, section "Extended custom-0
        operations"): rd = 4 * xop + k for accumulator ak, or a GPR rd. built: the
        exact-rule forms (xop 3), Q31 x Q31 rounded (xop 2) and the ETSI forms (xop 5); all:
        also MULH.WQ, the complex MAC (xop 1), dual-lane MAC (xop 4), CMULR.HQ, CMULRJ.HQ,
        ACC.NORM and ACC.EXTV."""
        forms = ["exact", "exact", "rnd", "etsi"]
        if self.mac_ext == "all":
            forms += ["mulh", "cplx", "cplx", "dual", "cmulr", "norm", "extv"]
        form = self.rng.choice(forms)
        k = self.rng.randrange(4)
        if form == "exact":  # every accumulate form of funct3 000, 001, 100..111
            f3 = self.rng.choice([0, 1, 4, 5, 6, 7])
            sub = self.rng.randrange(7 if f3 >= 6 else 8)
            self.xr(0x0B, f3, sub, 4 * XOP_EXACT + k, self.src(), self.src())
        elif form == "rnd":  # MACWWR, MSUWWR, MULWWR and the saturating forms
            self.xr(0x0B, self.rng.choice([6, 7]), self.rng.randrange(4, 7), 4 * XOP_RND + k,
                    self.src(),
                    self.src())
        elif form == "mulh":
            self.xr(0x0B, 3, 5, self.dst(), self.src(), self.src())
        elif form == "cplx":  # complex MAC into the pair (a0, a1) or (a2, a3)
            self.xr(0x0B, self.rng.randrange(2), self.rng.randrange(6), 4 * XOP_CPLX + (k & 2),
                    self.src(), self.src())
        elif form == "dual":  # dual-lane (pair), exchanged and difference forms
            sub = self.rng.randrange(6)
            self.xr(0x0B, self.rng.choice([0, 1, 4, 5]), sub,
                    4 * XOP_DUAL + ((k & 2) if sub <= 2 else k), self.src(), self.src())
        elif form == "etsi":  # LMAC.L/H, LMSU.L/H, LMULT.L
            self.xr(0x0B, 1, self.rng.randrange(5), 4 * XOP_ETSI + k, self.src(), self.src())
        elif form == "cmulr":
            self.xr(0x0B, 3, self.rng.randrange(6, 8), self.dst(), self.src(), self.src())
        elif form == "norm":
            self.xr(0x0B, 2, 7, self.dst(), 0, k)
        else:  # ACC.EXTV: rnd 0..2, sat, k; the shift from a nonzero GPR
            field = (self.rng.randrange(3) << 3) | (self.rng.randrange(2) << 2) | k
            self.xr(0x0B, 2, 7, self.dst(), self.src(), field)

    def flag_pred(self):
        """A register's flags tested by a later predicated extension instruction (dynamic
        predicates test the flags of the instruction's flag register, its destination): a
        base-ISA, load or saturating producer of t, 0..3 other instructions, then a custom-1
        instruction writing t under PRED_Z .. PRED_NV, or FGET of t and a predicate on the
        static flag."""
        t = self.dst()
        r = self.rng.random()
        if r < 0.4:
            self.emit("%s %s, %s, %s" % (self.rng.choice(["sub", "and", "xor", "slt"]),
                                         xreg(t), xreg(self.src()), xreg(self.src())))
        elif r < 0.6:
            self.emit("lw %s, %d(%s)" % (xreg(t), 4 * self.rng.randrange(BUF_BYTES // 4),
                                         xreg(BASE)))
        else:  # saturating forms (ADDS.H, SUBS.H, ADDS.W, SUBS.W) that may set V(t)
            f3, sub = self.rng.choice([(0, 2), (0, 3), (4, 0), (4, 1)])
            self.xr(0x2B, f3, sub, t, self.src(), self.src())
        keep = self.protect
        self.protect = keep | {t}
        for _ in range(self.rng.randrange(4)):
            self.alu()
        self.protect = keep
        if self.rng.random() < 0.75:
            f3, sub = self.rng.choice([(0, 0), (0, 1), (0, 2), (0, 3), (4, 0), (4, 1), (4, 3)])
            self.xr(0x2B, f3, sub, t, self.src(), self.src(), pred=self.rng.randrange(9, 15))
        else:
            f = self.rng.randrange(8)
            self.xr(0x5B, 3, self.rng.randrange(3), f, t, 0)
            self.xr(0x2B, 0, self.rng.randrange(4), self.dst(), self.src(), self.src(),
                    pred=1 + f)

    def dsp(self, allow_branch):
        r = self.rng.random()
        if r < 0.55:
            self.dsp_simple()
        elif r < 0.62:
            # PLW, PLH: [p], post, pre, [p + x9]
            amode = self.rng.randrange(4)
            self.xr(0x7B, self.rng.randrange(2), amode, self.dst(), self.rng.randrange(8),
                    LOOP if amode == 3 else 0)
        elif r < 0.68:  # PSW, PSH
            self.xr(0x7B, self.rng.randrange(2, 4), self.rng.randrange(3), self.rng.randrange(8),
                    0, self.src())
        elif r < 0.73:  # PLXY
            rdx = self.dst()
            rdy = self.dst()
            while rdy == rdx:
                rdy = self.dst()
            self.xr(0x7B, 4, self.rng.randrange(4), rdx, self.rng.randrange(16), rdy)
        elif r < 0.76:  # PGET of a field: 0 p, 1 m, 2 b, 3 l, 4 mode
            self.xr(0x7B, 5, 5, self.dst(), self.rng.randrange(8), self.rng.randrange(5))
        elif r < 0.79:  # new modifier for a pointer
            t = self.dst()
            self.emit("li %s, %d" % (xreg(t), 4 * self.rng.randrange(-16, 17)))
            self.xr(0x7B, 5, 1, self.rng.randrange(8), t, 0, pred=0)
        elif r < 0.81 and self.kind == "dsp":
            self.xr(0x7B, 7, self.rng.randrange(2), 0, 0, 0)  # LB.LOCK, LB.UNLOCK
        elif r < 0.83:  # DSPFLAGS, DSPXV
            t = self.dst()
            csr = self.rng.choice(["0x801", "0x802"])
            if self.rng.random() < 0.5:
                self.emit("csrr %s, %s" % (xreg(t), csr))
            else:
                self.emit("csrw %s, %s" % (csr, xreg(self.src())))
        elif r < 0.86:
            self.flag_pred()
        elif r < 0.87:
            self.dsp_misaligned()
        elif r < 0.95 and allow_branch:
            self.hwloop()
        else:
            self.alu()

    def dsp_misaligned(self):
        """Misaligned DTCM loads: a base + offset LW, LH or LHU of the X buffer inside a row or
        across into the next one, or a pointer p moved 1 to 3 bytes off its word (p is a word
        address of its buffer, so the loads land at row offsets 1 to 3 or 5 to 7: inside the
        row or across into the next), then PLW, PLH or a PLXY with p as one half or both
        halves moved, [p] or post-modify; p is restored afterwards, so that later pointer
        stores stay aligned. Template instructions are not predicated."""
        if self.rng.random() < 0.3:
            op, size = self.rng.choice([("lw", 4), ("lh", 2), ("lhu", 2)])
            self.emit("%s %s, %d(%s)" % (op, xreg(self.dst()), self.misaligned_off(size),
                                         xreg(BASE)))
            return
        kind = self.rng.randrange(3)  # 0 PLW, 1 PLH, 2 PLXY
        if kind == 2:
            px = self.rng.randrange(4)
            py = 4 + self.rng.randrange(4)
            moved = self.rng.choice([[px], [py], [px, py]])
        else:
            moved = [self.rng.randrange(8)]
        keep = self.protect
        saved = []
        for p in moved:
            t = self.dst()
            self.protect = self.protect | {t}
            u = self.dst()
            self.xr(0x7B, 5, 5, t, p, 0, pred=0)  # PGET t, p
            self.emit("addi %s, %s, %d" % (xreg(u), xreg(t), self.rng.randrange(1, 4)))
            self.xr(0x7B, 5, 0, p, u, 0, pred=0)  # PSET p, u
            saved.append((p, t))
        for _ in range(self.rng.randrange(1, 3)):
            amode = self.rng.randrange(2)  # [p] or post-modify
            if kind == 2:
                rdx = self.dst()
                rdy = self.dst()
                while rdy == rdx:
                    rdy = self.dst()
                self.xr(0x7B, 4, 3 * amode, rdx, ((py - 4) << 2) | px, rdy, pred=0)
            else:
                self.xr(0x7B, kind, amode, self.dst(), moved[0], 0, pred=0)
        for p, t in saved:
            self.xr(0x7B, 5, 0, p, t, 0, pred=0)  # PSET p, t: restored
        self.protect = keep

    def hwloop_body(self, n):
        for _ in range(n):
            if self.rng.random() < 0.7:
                self.dsp_simple()
            else:
                self.alu()

    def hwloop(self):
        """A hardware loop (loop 0 or 1), sometimes with loop 0 nested in loop 1. 32-bit
        encodings only inside, so the end offset is known."""
        self.lines.append("  .option push")
        self.lines.append("  .option norvc")
        t = self.dst()
        if self.rng.random() < 0.3:
            t2 = self.dst()
            while t2 == t:
                t2 = self.dst()
            inner = self.rng.randrange(1, 4)
            tail = self.rng.randrange(1, 3)
            self.emit("li %s, %d" % (xreg(t), self.rng.randrange(1, 4)))
            self.emit("li %s, %d" % (xreg(t2), self.rng.randrange(1, 4)))
            self.emit(".insn i 0x7B, 6, x1, %s, %d" % (xreg(t), 2 * (1 + inner + tail)))
            self.emit(".insn i 0x7B, 6, x0, %s, %d" % (xreg(t2), 2 * inner))
            # The outer body sets up the inner loop again on every iteration: its count
            # register must keep its value.
            self.protect = {t2}
            self.hwloop_body(inner)
            self.hwloop_body(tail)
            self.protect = set()
        else:
            body = self.rng.randrange(1, 6)
            self.emit("li %s, %d" % (xreg(t), self.rng.randrange(1, 5)))
            self.emit(".insn i 0x7B, 6, x%d, %s, %d" % (self.rng.randrange(2), xreg(t), 2 * body))
            self.hwloop_body(body)
        self.lines.append("  .option pop")

    # -- traps, CSRs, user mode, AXI and controller accesses, pair templates -------------
    def norvc(self, lines):
        """32-bit encodings only: the trap handler skips 4 bytes."""
        self.lines.append("  .option push")
        self.lines.append("  .option norvc")
        for ln in lines:
            self.emit(ln)
        self.lines.append("  .option pop")

    def trap(self, qemu):
        r = self.rng.random()
        t = xreg(self.dst())
        if r < 0.35 or (qemu and r < 0.6):
            self.norvc(["ecall"])
        elif qemu or r < 0.6:
            # CSRRW of the read-only cycle CSR: the 32-bit illegal instruction (UNIMP)
            self.norvc([".word 0xc0001073"])
        elif r < 0.8:
            op, size = self.rng.choice([("lw", 4), ("lh", 2), ("lhu", 2), ("sw", 4), ("sh", 2)])
            word = self.rng.randrange(0, BUF_BYTES // 4)
            sub = self.rng.randrange(1, size)
            off = word * 4 + sub
            if op[0] == "l":
                # A misaligned load inside the DTCM is performed (from an even word of the
                # 8-aligned buffer inside its row); from an odd word it is a misaligned load of
                # the AXI memory, which traps (cause 4).
                if word % 2:
                    off = word * 4 + 4 - size + sub
                    self.emit("li %s, 0x%08x" % (t, AXI_BASE + off))
                    self.norvc(["%s %s, 0(%s)" % (op, t, t)])
                else:
                    self.norvc(["%s %s, %d(%s)" % (op, t, off, xreg(BASE))])
            else:
                self.norvc(["%s %s, %d(%s)" % (op, xreg(self.src()), off, xreg(BASE))])
        else:
            # byte load from the peripheral region (32-bit accesses only): a load access fault
            self.emit("li %s, 0x80300000" % t)
            self.norvc(["lb %s, %d(%s)" % (xreg(self.dst()), 4 * self.rng.randrange(16), t)])

    def csr(self, machine):
        """CSR accesses. Without machine: only mscratch, mepc and mcause, whose values QEMU
        agrees with (misa, mstatus.FS and mtval differ between QEMU and this design)."""
        r = self.rng.random()
        t = xreg(self.dst())
        if r < 0.3:
            self.emit("csrrw %s, mscratch, %s" % (t, xreg(self.src())))
        elif r < 0.45:
            self.emit("csrr %s, mepc" % t)
        elif r < 0.55:
            self.emit("csrr %s, mcause" % t)
        elif r < 0.65 or not machine:
            self.emit("csrs mscratch, %s" % xreg(self.src()))
        elif r < 0.7:
            self.emit("csrr %s, mstatus" % t)
        elif r < 0.75:
            self.emit("csrr %s, mtval" % t)
        elif r < 0.85:
            self.emit("csrr %s, 0x801" % t)  # DSPFLAGS
        elif r < 0.9:
            self.emit("csrci mstatus, 8")
            for _ in range(self.rng.randrange(1, 6)):
                self.alu()
            self.emit("csrsi mstatus, 8")
        elif r < 0.95:
            self.emit("csrr %s, 0x7C0" % t)  # SHSTAT
        else:
            self.emit("csrr %s, fcsr" % t)

    def user_section(self):
        """MRET to user mode, a few instructions, ECALL back (the handler returns to M)."""
        t = xreg(self.dst())
        lab = self.new_label("user")
        self.emit("la %s, %s" % (t, lab))
        self.emit("csrw mepc, %s" % t)
        self.emit("li %s, 0x1800" % t)
        self.emit("csrc mstatus, %s" % t)
        self.emit("csrw mcause, zero")
        self.emit("mret")
        self.lines.append("%s:" % lab)
        for _ in range(self.rng.randrange(2, 12)):
            r = self.rng.random()
            if r < 0.5:
                self.alu()
            elif r < 0.8:
                self.mem()
            elif r < 0.9:
                self.muldiv()
            else:
                self.dsp_simple()
        self.norvc(["ecall"])

    def axi(self):
        """A load or store over the AXI master port (the testbench's AXI memory window)."""
        t = xreg(self.dst())
        off = 8 * self.rng.randrange(64)
        self.emit("li %s, 0x%08x" % (t, AXI_BASE + off))
        if self.rng.random() < 0.5:
            self.emit("sw %s, 0(%s)" % (xreg(self.src()), t))
        self.emit("lw %s, 0(%s)" % (xreg(self.dst()), t))

    def ext(self, allow_branch):
        """ext: one external access, a store-load pair on it, or an instruction of mixed."""
        r = self.rng.random()
        op, size = self.rng.choice(LOADS)
        sop, ssize = self.rng.choice(STORES)
        t = self.dst()
        if r < 0.15:
            base = self.rng.choice([AXI_BASE, AXI_DEV_BASE])
            self.emit("li %s, 0x%08x" % (xreg(t), base + 8 * self.rng.randrange(64)))
            self.emit("%s %s, %d(%s)" % (op, xreg(self.dst()),
                                         size * self.rng.randrange(8 // size), xreg(t)))
        elif r < 0.27:
            base = self.rng.choice([AXI_BASE, AXI_DEV_BASE])
            self.emit("li %s, 0x%08x" % (xreg(t), base + 8 * self.rng.randrange(64)))
            self.emit("%s %s, %d(%s)" % (sop, xreg(self.src()),
                                         ssize * self.rng.randrange(8 // ssize), xreg(t)))
        elif r < 0.4:
            # store then load: the same word, the same 8-byte granule or the next granule
            base = self.rng.choice([AXI_BASE, AXI_DEV_BASE])
            self.emit("li %s, 0x%08x" % (xreg(t), base + 8 * self.rng.randrange(63)))
            self.emit("sw %s, 0(%s)" % (xreg(self.src()), xreg(t)))
            if self.rng.random() < 0.3:
                self.alu()
            lo = self.rng.choice([0, 4, 8, 12])
            self.emit("lw %s, %d(%s)" % (xreg(self.dst()), lo, xreg(t)))
        elif r < 0.47:
            self.periph()
        elif r < 0.5:
            # SRC_CFG of sources the schedule does not use: priority, no morphing
            src = self.rng.randrange(8, 16)
            self.emit("li %s, 0x%08x" % (xreg(t), PERIPH_BASE + 0x1000 + 4 * src))
            v = self.dst()
            self.emit("li %s, %d" % (xreg(v), self.rng.randrange(16)))
            self.emit("sw %s, 0(%s)" % (xreg(v), xreg(t)))
            if self.rng.random() < 0.5:
                self.emit("lw %s, 0(%s)" % (xreg(self.dst()), xreg(t)))
        elif r < 0.58:
            self.emit("la %s, rnd_itcm" % xreg(t))
            off = size * self.rng.randrange(ITCM_BUF_BYTES // size)
            if self.rng.random() < 0.5:
                soff = ssize * self.rng.randrange(ITCM_BUF_BYTES // ssize)
                self.emit("%s %s, %d(%s)" % (sop, xreg(self.src()), soff, xreg(t)))
            self.emit("%s %s, %d(%s)" % (op, xreg(self.dst()), off, xreg(t)))
        elif r < 0.61:
            # answered SLVERR: a load takes an access fault (the handler skips it), a store
            # retires and raises the imprecise bus error
            self.emit("li %s, 0x%08x" % (xreg(t), AXI_ERR + 8 * self.rng.randrange(32)))
            if self.rng.random() < 0.5:
                self.emit(".option push")
                self.emit(".option norvc")
                self.emit("lw %s, 0(%s)" % (xreg(self.dst()), xreg(t)))
                self.emit(".option pop")
            else:
                self.emit("sw %s, 0(%s)" % (xreg(self.src()), xreg(t)))
        elif r < 0.7 and allow_branch:
            self.branch()
        elif r < 0.8:
            self.mem()
        else:
            self.alu()

    def periph(self):
        """A read of an interrupt-controller register (the model predicts the value)."""
        t = xreg(self.dst())
        off = self.rng.choice([0x0, 0x4, 0x8, 0x100, 0x108, 0x120, 0x128, 0x200, 0x1000,
                               0x1004, 0x1008])
        self.emit("li %s, 0x%08x" % (t, PERIPH_BASE + off))
        self.emit("lw %s, 0(%s)" % (xreg(self.dst()), t))

    def pair(self):
        """A producer and its consumer next to each other, so that the two land in one bundle
        (slot 0 then slot 1) or in consecutive ones: ALU-ALU, load-use, multiply-use,
        compare-predicated DSP, MAC-ACC.EXT, FP-FP."""
        r = self.rng.random()
        a = self.dst()
        if r < 0.3:
            self.emit("add %s, %s, %s" % (xreg(a), xreg(self.src()), xreg(self.src())))
            self.emit("xor %s, %s, %s" % (xreg(self.dst()), xreg(a), xreg(self.src())))
        elif r < 0.5:
            self.emit("lw %s, %d(%s)" % (xreg(a), 4 * self.rng.randrange(BUF_BYTES // 4),
                                         xreg(BASE)))
            self.emit("addi %s, %s, 1" % (xreg(self.dst()), xreg(a)))
        elif r < 0.65:
            self.emit("mul %s, %s, %s" % (xreg(a), xreg(self.src()), xreg(self.src())))
            self.emit("sub %s, %s, %s" % (xreg(self.dst()), xreg(a), xreg(self.src())))
        elif self.kind in ("full",) and r < 0.85:
            # compare setting a static flag, then an extension instruction predicated on it
            f = self.rng.randrange(8)
            self.xr(0x5B, 0, self.rng.randrange(7), f, self.src(), self.src())
            self.xr(0x0B, 0, self.rng.randrange(8), self.rng.randrange(4), self.src(),
                    self.src(), pred=1 + f)
        elif self.kind in ("full",):
            acc = self.rng.randrange(4)
            self.xr(0x0B, 0, self.rng.randrange(8), acc, self.src(), self.src())
            self.xr(0x0B, 3, 0, self.dst(), acc, 0)
        else:
            self.emit("sw %s, %d(%s)" % (xreg(a), 4 * self.rng.randrange(BUF_BYTES // 4),
                                         xreg(BASE)))
            self.emit("lw %s, %d(%s)" % (xreg(self.dst()), 4 * self.rng.randrange(BUF_BYTES // 4),
                                         xreg(BASE)))

    def full(self, allow_branch):
        r = self.rng.random()
        if r < 0.25:
            self.alu()
        elif r < 0.32:
            self.muldiv()
        elif r < 0.45:
            self.mem()
        elif r < 0.53 and allow_branch:
            self.branch()
        elif r < 0.6:
            self.pair()
        elif r < 0.75:
            self.dsp(allow_branch)
        elif r < 0.85:
            self.fp()
        elif r < 0.88:
            self.trap(qemu=False)
        elif r < 0.92:
            self.csr(machine=True)
        elif r < 0.93 and allow_branch:
            self.user_section()
        elif r < 0.935:
            self.axi()
        elif r < 0.94:
            self.periph()
        else:
            self.alu()

    def fp_rm(self):
        return self.rng.choice(RMS)

    def fp(self):
        r = self.rng.random()
        fd = self.rng.randrange(32)
        fa = self.rng.randrange(32)
        fb = self.rng.randrange(32)
        fc = self.rng.randrange(32)
        if r < 0.3:
            op = self.rng.choice(["fadd.s", "fsub.s", "fmul.s", "fdiv.s"])
            self.emit("%s %s, %s, %s, %s" % (op, freg(fd), freg(fa), freg(fb), self.fp_rm()))
        elif r < 0.4:
            op = self.rng.choice(["fmadd.s", "fmsub.s", "fnmsub.s", "fnmadd.s"])
            self.emit("%s %s, %s, %s, %s, %s" % (op, freg(fd), freg(fa), freg(fb), freg(fc),
                                                 self.fp_rm()))
        elif r < 0.45:
            self.emit("fsqrt.s %s, %s, %s" % (freg(fd), freg(fa), self.fp_rm()))
        elif r < 0.52:
            op = self.rng.choice(["fsgnj.s", "fsgnjn.s", "fsgnjx.s", "fmin.s", "fmax.s"])
            self.emit("%s %s, %s, %s" % (op, freg(fd), freg(fa), freg(fb)))
        elif r < 0.6:
            op = self.rng.choice(["fcvt.w.s", "fcvt.wu.s"])
            self.emit("%s %s, %s, %s" % (op, xreg(self.dst()), freg(fa), self.fp_rm()))
        elif r < 0.66:
            op = self.rng.choice(["fcvt.s.w", "fcvt.s.wu"])
            self.emit("%s %s, %s, %s" % (op, freg(fd), xreg(self.src()), self.fp_rm()))
        elif r < 0.73:
            op = self.rng.choice(["feq.s", "flt.s", "fle.s"])
            self.emit("%s %s, %s, %s" % (op, xreg(self.dst()), freg(fa), freg(fb)))
        elif r < 0.76:
            self.emit("fclass.s %s, %s" % (xreg(self.dst()), freg(fa)))
        elif r < 0.8:
            self.emit("fmv.x.w %s, %s" % (xreg(self.dst()), freg(fa)))
        elif r < 0.84:
            t = self.dst()
            self.emit("li %s, 0x%08x" % (xreg(t), self.rng.choice(SPECIAL_FP)
                                          if self.rng.random() < 0.5 else self.rng.getrandbits(32)))
            self.emit("fmv.w.x %s, %s" % (freg(fd), xreg(t)))
        elif r < 0.88:
            off = 4 * self.rng.randrange(BUF_BYTES // 4)
            k = self.rng.randrange(6)
            if k == 0:
                self.emit("flw %s, %d(%s)" % (freg(fd), off, xreg(BASE)))
            elif k == 1:
                self.emit("fsw %s, %d(%s)" % (freg(fa), off, xreg(BASE)))
            elif k == 2:
                self.emit("c.flw %s, %d(%s)" % (freg(8 + fd % 8), off % 128, xreg(BASE)))
            elif k == 3:
                self.emit("c.fsw %s, %d(%s)" % (freg(8 + fa % 8), off % 128, xreg(BASE)))
            elif k == 4:
                self.emit("c.flwsp %s, %d(sp)" % (freg(fd), off % FRAME))
            else:
                self.emit("c.fswsp %s, %d(sp)" % (freg(fa), off % FRAME))
        elif r < 0.95:
            self.emit("frflags %s" % xreg(self.dst()))
        elif r < 0.98:
            self.emit("fsrmi %s, %d" % (xreg(self.dst()), self.rng.randrange(5)))
        else:
            self.emit("fsflags %s, %s" % (xreg(self.dst()), xreg(self.src())))
        if self.rng.random() < 0.05:
            self.alu()

    def trap_setup(self):
        """Vectored mtvec (exceptions to word 0), PMP region 0 opening the whole address space
        to user mode; for full, the interrupt controller: edge source 0 at priority 3 morphing
        up to 5, edge source 1 at 5, level source 2 at 3 (at most two levels nest, within the
        sensor-hub shadow stack), presentation on, mie.MEIE and mstatus.MIE set."""
        h = ["la t0, rnd_vectors", "ori t0, t0, 1", "csrw mtvec, t0",
             "li t0, -1", "csrw pmpaddr0, t0", "li t0, 0x1f", "csrw pmpcfg0, t0"]
        if self.kind in ("full", "ext"):
            cfg = [(0, 3 | (5 << 4) | (2 << 8) | (1 << 13) | (40 << 16)), (1, 5), (2, 3)]
            h.append("li t1, 0x%08x" % (PERIPH_BASE + 0x1000))
            for src, word in cfg:
                h.append("li t0, 0x%08x" % word)
                h.append("sw t0, %d(t1)" % (4 * src))
            h.append("li t1, 0x%08x" % PERIPH_BASE)
            h += ["li t0, 3", "sw t0, 0x120(t1)",   # TRIG: 0 and 1 edge
                  "li t0, 7", "sw t0, 0x100(t1)",   # IE
                  "li t0, 1", "sw t0, 4(t1)",       # IC_CTRL.EN
                  "li t0, 0x800", "csrs mie, t0", "csrsi mstatus, 8"]
        return h

    def handlers(self):
        """Exception handler: skips the 4-byte trapping instruction and returns to machine
        mode. Interrupt handler: saves t0 on the stack, reads IC_STATUS, returns (a
        higher-level source may preempt it; sp is never written by the stream)."""
        # a vectored table is 512-byte aligned: the entry forms the word by concatenation
        out = ["", "  .balign 512", "rnd_vectors:", "  .option push", "  .option norvc"]
        out += ["  j rnd_exception"] * 32
        out += ["  j rnd_interrupt"] * 4
        out += ["  .option pop", "rnd_exception:"]
        for ln in ["addi sp, sp, -16", "sw t0, 0(sp)", "csrr t0, mepc", "addi t0, t0, 4",
                   "csrw mepc, t0", "li t0, 0x1800", "csrs mstatus, t0", "lw t0, 0(sp)",
                   "addi sp, sp, 16", "mret"]:
            out.append("  " + ln)
        out.append("rnd_interrupt:")
        for ln in ["addi sp, sp, -16", "sw t0, 0(sp)", "li t0, 0x%08x" % PERIPH_BASE,
                   "lw t0, 8(t0)", "lw t0, 0(sp)", "addi sp, sp, 16", "mret"]:
            out.append("  " + ln)
        return out

    # -- program -------------------------------------------------------------------------
    def program(self):
        out = []
        out.append("# Generated by gen_random.py: seed %s, kind %s, count %d, iters %d%s." % (
            self.seed_text, self.kind_text, self.count, self.iters,
            "" if self.mac_ext == "none" else ", mac-ext %s" % self.mac_ext))
        out.append("# Self-contained: main initializes its registers and returns 0.")
        out.append("  .text")
        out.append("  .globl main")
        out.append("  .type main, @function")
        out.append("  .align 2")
        out.append("main:")
        head = []
        head.append("addi sp, sp, -%d" % (FRAME + 16))
        head.append("sw ra, %d(sp)" % (FRAME + 12))
        head.append("sw s0, %d(sp)" % (FRAME + 8))
        head.append("sw s1, %d(sp)" % (FRAME + 4))
        head.append("sw tp, %d(sp)" % (FRAME + 0))
        # Enable the FPU (mstatus.FS = initial) for instruction-set simulators that check it.
        head.append("li t0, 0x2000")
        head.append("csrs mstatus, t0")
        head.append("la %s, rnd_buf" % xreg(BASE))
        head.append("li %s, 0" % xreg(LOOP))
        for r in POOL:
            head.append("li %s, 0x%08x" % (xreg(r), self.rand_int()))
        for k in range(FRAME // 4):
            head.append("sw %s, %d(sp)" % (xreg(self.rng.choice(POOL)), 4 * k))
        if self.kind in ("trap", "full", "ext"):
            head += self.trap_setup()
        if self.kind in ("fp", "full"):
            head.append("fsrmi 0")
            head.append("fsflags zero")
            for r in range(32):
                v = self.rng.choice(SPECIAL_FP) if self.rng.random() < 0.6 else \
                    self.rng.getrandbits(32)
                head.append("li t0, 0x%08x" % v)
                head.append("fmv.w.x %s, t0" % freg(r))
            head.append("li t0, 0x%08x" % self.rand_int())
        if self.kind in ("dsp", "dspcore", "full"):
            # Pointers p0..p3 in the X buffer and p4..p7 in the Y buffer, modulo addressing
            # over the whole buffer so that every access stays inside it; x9 is the index of
            # [p + rs2] accesses.
            head.append("la t1, rnd_ybuf")
            head.append("li t2, %d" % BUF_BYTES)
            head.append("li t3, 1")
            for p in range(8):
                base = "s0" if p < 4 else "t1"
                head.append("addi t0, %s, %d" % (base, 4 * self.rng.randrange(BUF_BYTES // 4)))
                head.append(".insn r 0x7B, 5, 0, x%d, t0, x0" % p)     # PSET
                head.append(".insn r 0x7B, 5, 2, x%d, %s, x0" % (p, base))  # BSET
                head.append(".insn r 0x7B, 5, 3, x%d, t2, x0" % p)     # LSET
                head.append(".insn r 0x7B, 5, 4, x%d, t3, x0" % p)     # PMODE modulo
                head.append("li t0, %d" % (4 * self.rng.randrange(-16, 17)))
                head.append(".insn r 0x7B, 5, 1, x%d, t0, x0" % p)     # MSET
            head.append("li %s, %d" % (xreg(LOOP), 4 * self.rng.randrange(4)))
            for r in POOL:
                head.append("li %s, 0x%08x" % (xreg(r), self.rand_int()))
        head.append("li %s, %d" % (xreg(OUTER), self.iters))
        out += ["  " + h for h in head]
        out.append(".Louter:")
        while self.emitted < self.count:
            self.body_insn(True)
        out += self.lines
        tail = ["addi %s, %s, -1" % (xreg(OUTER), xreg(OUTER)),
                "beqz %s, .Ldone" % xreg(OUTER), "j .Louter", ".Ldone:"]
        if self.kind in ("trap", "full", "ext"):
            tail += ["csrci mstatus, 8", "csrw mtvec, zero"]
        tail += ["lw ra, %d(sp)" % (FRAME + 12), "lw s0, %d(sp)" % (FRAME + 8),
                 "lw s1, %d(sp)" % (FRAME + 4), "lw tp, %d(sp)" % (FRAME + 0),
                 "addi sp, sp, %d" % (FRAME + 16), "li a0, 0", "ret"]
        out += [(t if t.endswith(":") else "  " + t) for t in tail]
        out.append("  .size main, .-main")
        if self.kind in ("trap", "full", "ext"):
            out += self.handlers()
        if self.kind == "ext":
            out += ["", "  .balign 8", "rnd_itcm:"]
            out += ["  .word 0x%08x" % self.rand_int() for _ in range(ITCM_BUF_BYTES // 4)]
        out.append("")
        out.append("  .data")
        out.append("  .align 3")
        out.append("rnd_buf:")
        words = []
        for _ in range(BUF_BYTES // 4):
            if self.kind == "fp" and self.rng.random() < 0.5:
                words.append(self.rng.choice(SPECIAL_FP))
            else:
                words.append(self.rand_int())
        for i in range(0, len(words), 8):
            out.append("  .word " + ", ".join("0x%08x" % w for w in words[i:i + 8]))
        if self.kind in ("full", "ext"):
            # Interrupt agent schedule (od_test_program): edge sources 0 and 1, level source 2.
            out.append("  .globl irq_agent_cfg")
            out.append("  .align 2")
            out.append("irq_agent_cfg:")
            out.append("  .word 0x3, 0x4, %d, %d" % (self.seed * 7919 + 1,
                                                     max(4, self.count * self.iters // 150)))
        if self.kind in ("dsp", "dspcore", "full"):
            out.append("")
            out.append("  .section .ydata, \"aw\"")
            out.append("  .align 3")
            out.append("rnd_ybuf:")
            words = [self.rand_int() for _ in range(BUF_BYTES // 4)]
            for i in range(0, len(words), 8):
                out.append("  .word " + ", ".join("0x%08x" % w for w in words[i:i + 8]))
        out.append("")
        return "\n".join(out)


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--seed", type=int, required=True)
    ap.add_argument("--kind", required=True,
                    choices=["hazard", "branch", "mem", "mixed", "compressed", "fp", "dsp",
                             "dspcore", "dspx", "dspxcore", "trap", "full", "ext"])
    ap.add_argument("--count", type=int, required=True)
    ap.add_argument("--iters", type=int, default=1, help="outer-loop iterations of the body")
    ap.add_argument("--mac-ext", choices=["none", "built", "all"], default="none",
                    help="extended custom-0 forms in the DSP kinds: none (default), those "
                    "built in this release, or all the specified ones")
    ap.add_argument("-o", "--output", required=True)
    args = ap.parse_args()
    if args.count < 1:
        ap.error("--count must be at least 1")
    g = Gen(args.seed, args.kind, args.count, args.iters, args.mac_ext)
    g.seed_text = str(args.seed)
    text = g.program()
    with open(args.output, "w") as f:
        f.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
