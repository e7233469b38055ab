=============
DSP extension
=============

The extension occupies the four custom major opcodes. It adds packed 16-bit and 8-bit
arithmetic, 40-bit accumulators, a branch file of flags that predicates every extension
instruction, pointer-based addressing with modulo and bit-reversed updates, two nested
zero-overhead loops and loop-buffer locking. Saturation, rounding and fractional arithmetic
follow "Scalable DSP Core Architecture Addressing Compiler Requirements", section 2.2,
Saturation, section 2.3, Rounding and section 2.4, Fixed-Point, Floating-Point.

Status per group, in this release: custom-0 (MAC unit, pipe 1), custom-1 (SIMD ALU, pipe 1),
custom-2 and predication of every extension instruction (branch file, either pipe), the
custom-3 pointer instructions (pointer set-up, PGET, PLW, PLH, PSW, PSH, PLXY; AGU in pipe 0)
and the hardware-loop and loop-buffer instructions execute and are checked against the
reference model instruction by instruction; the CSRs ``DSPSTAT`` and ``DSPFLAGS`` are
implemented. The Q31 fractional forms (section "Q31 fractional mode"), the dot products, SAD,
ACC.RND, ACC.EXT.P and the custom-1 instructions of funct3 100 sub 4..7, 101 sub 4..7, 110
and 111 are checked by the MAC unit test and by the top-level programs ``dsp_q31``,
``dsp_simd2``, ``dsp_ext_illegal``, ``dsp_ext_hazards``, ``dsp_ext_sweep`` and
``timing_q31``; the random instruction streams do not generate them. The per-register dynamic
flags (section "Branch file"), FGET, ``DSPXV``, PGET of every pointer field and the lane
compares CMPL.cond.B/H with SEL.B are implemented; lint and elaboration are clean on both
configurations, and the directed programs ``dsp_regflags``, ``timing_flags`` and ``dsp_sel``
and the predicated programs pass their own checks on both configurations. The comparison of
every instruction with the reference model needs a model that follows the sections "Branch
file", custom-2 and custom-3 of this chapter (CMPL and SEL.B included). Of section "Extended
custom-0 operations", the exact-rule forms (xop 3), the rounded Q31 x Q31 forms (xop 2) and
the ETSI forms (xop 5) are built; MULH.WQ is built in the MAC unit and still decodes as
illegal; the complex, dual-lane, exchanged, difference, ACC.NORM and ACC.EXTV forms are
specified only and decode as illegal instructions.

Instruction format XR
=====================

::

   31    28 27   25 24    20 19    15 14  12 11     7 6       0
  +--------+-------+--------+--------+------+--------+---------+
  |  pred  |  sub  |  rs2   |  rs1   |funct3|   rd   | opcode  |
  +--------+-------+--------+--------+------+--------+---------+

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Opcode
     - Group
   * - ``0x0B`` custom-0
     - MAC unit, slot 1
   * - ``0x2B`` custom-1
     - packed SIMD and saturating ALU, slot 1
   * - ``0x5B`` custom-2
     - branch file (compares and flag logic), either slot
   * - ``0x7B`` custom-3
     - address generation, hardware loops, loop buffer, slot 0

A field that an instruction does not use must be zero; otherwise, and for every encoding
marked reserved, the instruction is illegal (cause 2). In assembly the format is written with
``.insn r CUSTOM_n, funct3, funct7, rd, rs1, rs2`` where ``funct7`` = ``pred << 3 | sub``;
LP.SETUP is written with ``.insn i`` (its [31:20] field, ``pred << 8 | n``, given as a signed
12-bit immediate).

Notation: ``x.h0`` = ``x[15:0]``, ``x.h1`` = ``x[31:16]``, ``x.bi`` = ``x[8i+7:8i]``;
``sext`` sign extension; ``>>>`` arithmetic shift right; ``clamp(v, lo, hi)`` = ``max(lo,
min(hi, v))``. "rs1", "rs2" denote the GPR named by the field; "rs1-field", "rs2-field"
denote the 5-bit field value itself.

Saturation and rounding, used by every table below (section 2.2, Saturation, and section 2.3,
Rounding, of the reference document):

- ``sat_n(v)`` = ``clamp(v, -2^(n-1), 2^(n-1) - 1)``; ``satu_n(v)`` = ``clamp(v, 0, 2^n -
  1)``; v is the exact (unbounded) value. V is set when the clamp changed the value.
- ``rnd(x, s, mode)`` for an exact integer x and s >= 1: ``q = floor(x / 2^s)`` (``x >>>
  s``); ``h`` = bit s-1 of x; ``t`` = 1 when any of bits s-2..0 of x is 1 (0 for s = 1).
  mode *truncate*: q. *Two's-complement rounding*: ``q + h`` (round half up: exactly one half,
  h = 1 and t = 0, rounds toward plus infinity, for negative x too). *Convergent rounding*:
  ``q + (h & (t | q[0]))`` (exactly one half rounds to the even neighbour). ``rnd(x, 0,
  mode)`` = x.
- Lane order: lane 0 is the least significant (``x.h0``, ``x.b0``). A result built from two
  sources takes its low lanes from rs1 and its high lanes from rs2 unless the table says
  otherwise.

Predication
===========

Every extension instruction carries a predicate in [31:28] (``od_pred_e``). The predicate is
evaluated in E1 with the branch-file values forwarded from older instructions. A predicate
names a flag kind; a dynamic predicate (9..14) also names a register, its *flag register*,
through the instruction's own register fields (below), so a predicated instruction tests the
Z, N or V flag of one particular register's latest write.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - pred
     - Name
     - Executes when
   * - 0
     - ``PRED_ALWAYS``
     - always
   * - 1..8
     - ``PRED_F0`` .. ``PRED_F7``
     - static flag f(pred-1) = 1
   * - 9, 10, 11
     - ``PRED_Z``, ``PRED_N``, ``PRED_V``
     - Z = 1, N = 1, V = 1 of the flag register
   * - 12, 13, 14
     - ``PRED_NZ``, ``PRED_NN``, ``PRED_NV``
     - Z = 0, N = 0, V = 0 of the flag register
   * - 15
     - ``PRED_RSVD``
     - never: illegal instruction

Flag register of an instruction (the same for every predicate value; only 9..14 use it):

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Instruction
     - Flag register
   * - custom-0 forms with an accumulator destination (funct3 000, 001, 010 sub 0..6,
       100..111, every xop)
     - accumulator a[rd[1:0]] (the destination; for a pair form the first of the pair)
   * - custom-0 funct3 011 (ACC.EXT, ACC.EXT.P, MULHR.WQ, MULHRC.WQ, MULH.WQ, CMULR.HQ,
       CMULRJ.HQ) and funct3 010 sub 7 (ACC.NORM, ACC.EXTV)
     - GPR x[rd] (the destination)
   * - custom-1
     - GPR x[rd] (the destination)
   * - PLW, PLH, PGET; PLXY
     - GPR x[rd]; for PLXY x[rd], the X destination
   * - FGET (custom-2 funct3 011)
     - the register it reads: x[rs1-field] (sub 0..2) or a[rs1-field[1:0]] (sub 3..5)
   * - every other extension instruction (CMP, CMPI, flag logic, CMPL, PSW, PSH, PSET, MSET,
       BSET, LSET, PMODE, LP.SETUP, LB.LOCK, LB.UNLOCK)
     - GPR x[rs1-field]; where that field must be zero (PSW, PSH, LB.LOCK, LB.UNLOCK, FSET,
       FCLR) it is x0

A predicate on a destination's flags makes a conditional update of that register (for
example ``SUB.H x5, x0, x5`` under ``PRED_N`` of x5 is a lane-0 sign test followed by a
negate, ``MAC2S.H a1`` under ``PRED_NV`` stops accumulating once a1 has saturated). A predicate
on the flags of any other register is formed by FGET into a static flag (one instruction,
usable by the next instruction with no stall), or by a compare. x0 is never written: its flags
are constant Z = 1, N = 0, V = 0.

A predicated-off instruction retires (it counts in ``minstret``, appears on ``rvfi_o`` with
``rd_addr`` = 0 and no memory mask) with no side effect at all: no GPR, accumulator, flag,
pointer, memory, loop-register or loop-buffer change. It raises no exception except those
decided before E1 (illegal instruction, instruction access
fault, the loop-end rules of the hardware loops). Its timing is identical to the
executed case: the predicate never changes issue, stalls or latency. Base-ISA instructions are
not predicated (``PRED_ALWAYS``).

Branch file
===========

The branch file holds the eight static flags and, per register, the dynamic flags of the
register's latest write: Z, N and V for each integer register x1..x31 and for each accumulator
a0..a3. The flags are related to the destination register, as in "Scalable DSP Core
Architecture Addressing Compiler Requirements", section 4.4, HLL-Compiler Friendly Core
Architecture (no mode register: the status flags are destination-register related and kept in
a separate branch file), so that the scheduler may place any instruction between a flag's
producer and its predicate; section 3.4, xDSPcore, gives the same organisation.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Flag
     - Definition
   * - f0..f7 (static)
     - written only by custom-2 instructions and by ``DSPFLAGS`` writes
   * - Z(xk), N(xk), V(xk)
     - written by every write of xk (k = 1..31) through an integer register write port:
       both slots at W and the second destination of PLXY, base ISA included (ALU, LUI,
       AUIPC, JAL and JALR links, loads, MUL, DIV, CSR reads, FP instructions with an integer
       destination) and the debugger's register write. Z = (value = 0) on the 32-bit value
       written, N = bit 31 of it; V = 1 when the instruction saturated or clamped (any lane),
       defined below; V = 0 for every other write
   * - Z(ak), N(ak), V(ak)
     - written by every executed custom-0 instruction with accumulator destination ak:
       Z = (40-bit value = 0), N = bit 39, V = 1 when a saturating form clamped or an
       exact-rule wrapping form (xop 1..5) overflowed the guard bits; V = 0 for the xop 0
       wrapping forms, ACC.CLR, ACC.WLO, ACC.WHI, ACC.SRA, ACC.SLL, ACC.ADD and ACC.RND
   * - ``DSPSTAT.SV``
     - sticky OR of every V written (integer registers and accumulators); cleared only by a
       CSR write

V = 1 of an integer register comes only from: the custom-1 forms that saturate or clamp
(those the custom-1 table says set V), ACC.EXT and ACC.EXT.P with sat = 1 that clamped, and
MULHR.WQ / MULHRC.WQ / MULH.WQ that saturated. Every base-ISA write, every load (PLW, PLH, both
destinations of PLXY), PGET, the wrapping custom-1 forms and a debugger write set V(xk) = 0.
Z(xk) and N(xk) therefore always equal the zero test and the sign of xk's value. Two
instructions of one issue pair never write the same register, so a register's flags have one
writer per cycle. A predicated-off or trapping instruction writes no flag.

Timing: a register's flags are ready for a predicate when the register's value is ready for
an operand (timing chapter): from an instruction whose result is formed in E1 (base ALU, LUI,
AUIPC, JAL/JALR links, custom-1, PGET) the next instruction's predicate sees them with no
stall; from loads, MUL, ACC.EXT, ACC.EXT.P, MULHR.WQ, MULHRC.WQ, CSR reads and FP
instructions with an integer destination the predicate waits as an operand would. The flags
of an accumulator have *L* = 2 (one stall at distance 1), although a custom-0 instruction
reads the accumulator itself at *L* = 1. Static flags written by custom-2 have *L* = 1.

CSR access and saving:

- ``DSPFLAGS`` (``0x801``): [7:0] f0..f7 (bit i = fi); for k = 0..3: [8 + 3k] Z(ak),
  [9 + 3k] N(ak), [10 + 3k] V(ak); [31:20] read 0, writes ignored.
- ``DSPXV`` (``0x802``): [k] V(xk) for k = 1..31; [0] reads 0, writes ignored. A write
  changes only V; Z(xk) and N(xk) follow xk's value. A CSR instruction on ``DSPXV`` that also
  writes rd writes rd last, so V(rd) = 0.
- A shadow-stack frame (shadow-stack chapter) saves the static flags, the accumulator flags
  and ``DSPSTAT.SV`` (word 9, ``DSPFLAGS`` layout with SV in bit 20) and V of x1..x31 (word
  18, ``DSPXV`` layout); MRET restores them. Z(xk) and N(xk) are state of the registers: a
  handler that saves and restores xk restores them with the value; V(xk) comes back from the
  frame even when the handler's restoring load wrote V(xk) = 0. An RTOS that switches
  contexts saves and restores ``DSPFLAGS``, ``DSPXV`` and ``DSPSTAT`` with the registers
  (``DSPXV`` after the register loads, which clear V).

Fixed-point formats and accumulators
====================================

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Format
     - Range
     - Use
   * - Q15
     - [-1, 1 - 2^-15]
     - 16-bit lane; one sign bit, 15 fraction bits
   * - Q31
     - [-1, 1 - 2^-31]
     - 32-bit word; products of two Q15 values after the left shift
   * - accumulator
     - 40 bits, 8 guard bits
     - Q31 value in [31:0], guard bits [39:32]; holds up to 2^8 full-scale Q31 sums without
       wrap (section 2.2, Saturation, of the reference document)

A Q15 x Q15 product has two sign bits; the fractional forms (``.HQ``) shift each product left
by one to give Q31. The one product that overflows Q31, (-1) x (-1) = 2^31, is held exactly in
the accumulator's guard bits; only the saturating forms clamp it.

custom-0: MAC unit
==================

``rd[1:0]`` names the destination accumulator (``rd[4:2]`` = 0 in this table; other values are
the xop field of section "Extended custom-0 operations"), except for funct3 011 and funct3
010 sub 7, where ``rd`` is a GPR. Products are exact: ``p0 = sext(rs1.h0) * sext(rs2.h0)``, ``p1 =
sext(rs1.h1) * sext(rs2.h1)``. The new accumulator value is formed in 40 bits, wrapping
(V = 0 for the non-saturating forms); the saturating forms then clamp that 40-bit value to
[-2^31, 2^31 - 1], sign-extended into the guard bits, and set V when they clamp.

.. list-table::
   :header-rows: 1
   :widths: 8 8 14 70

   * - funct3
     - sub
     - Mnemonic
     - Operation (acc = a[rd[1:0]])
   * - 000
     - 0
     - MAC2.H
     - acc += p0 + p1 (integer)
   * - 000
     - 1
     - MSU2.H
     - acc -= p0 + p1
   * - 000
     - 2
     - MUL2.H
     - acc = p0 + p1
   * - 000
     - 3
     - MAC2.HQ
     - acc += (p0 << 1) + (p1 << 1) (Q15 x Q15 to Q31)
   * - 000
     - 4
     - MSU2.HQ
     - acc -= (p0 << 1) + (p1 << 1)
   * - 000
     - 5
     - MUL2.HQ
     - acc = (p0 << 1) + (p1 << 1)
   * - 000
     - 6
     - DOT4.B
     - acc += sum over i = 0..3 of sext(rs1.bi) * sext(rs2.bi)
   * - 000
     - 7
     - DOT4.BSU
     - acc += sum over i of zext(rs1.bi) * sext(rs2.bi)
   * - 001
     - 0..7
     - MAC2S.H, MSU2S.H, MUL2S.H, MAC2S.HQ, MSU2S.HQ, MUL2S.HQ, DOT4S.B, DOT4S.BSU
     - as funct3 000 with saturating accumulate
   * - 010
     - 0
     - ACC.CLR
     - acc = 0 (rs1-field = rs2-field = 0)
   * - 010
     - 1
     - ACC.WLO
     - acc = sext40(rs1) (rs2-field = 0)
   * - 010
     - 2
     - ACC.WHI
     - acc[39:32] = rs1[7:0]; acc[31:0] unchanged (rs2-field = 0)
   * - 010
     - 3
     - ACC.SRA
     - acc = acc >>> rs2-field (5-bit immediate; rs1-field = 0)
   * - 010
     - 4
     - ACC.SLL
     - acc = acc << rs2-field, wraps in 40 bits (rs1-field = 0)
   * - 010
     - 5
     - ACC.ADD
     - acc = acc + a[rs1-field[1:0]], wraps in 40 bits (rs1-field[4:2] = 0, rs2-field = 0)
   * - 010
     - 6
     - ACC.RND
     - acc = rnd(acc, s, mode) << s, 40 bits, guard bits kept; s = rs2-field, mode =
       rs1-field[1:0] (00 truncate, 01 two's complement, 10 convergent, 11 reserved);
       rs1-field[4:2] = 0
   * - 010
     - 7
     - ACC.NORM, ACC.EXTV
     - GPR rd = sign-bit count of a[rs2-field[1:0]], or its extraction by a GPR shift
       amount (section "Extended custom-0 operations"; specified, illegal until built)
   * - 011
     - 0, 1
     - ACC.EXT
     - GPR rd = extract(a[rs2-field[1:0]]), below
   * - 011
     - 2
     - ACC.EXT.P
     - GPR rd = {extract16(a[k+1]), extract16(a[k])}, k = rs2-field[1:0] (k[0] = 0), below
   * - 011
     - 3, 4
     - MULHR.WQ, MULHRC.WQ
     - GPR rd = Q31 multiply-high of rs1 and rs2, rounded, saturated (section "Q31 fractional
       mode"); sub 3 two's-complement, sub 4 convergent rounding
   * - 011
     - 5
     - MULH.WQ
     - GPR rd = ``sat_32(floor(rs1 * rs2 / 2^31))`` (section "Extended custom-0 operations";
       illegal until enabled, see the status there)
   * - 011
     - 6, 7
     - CMULR.HQ, CMULRJ.HQ
     - GPR rd = complex product, rounded and saturated to packed Q15 (section "Extended
       custom-0 operations"; specified, illegal until built)
   * - 100
     - 0..7
     - MACWL.Q, MACWH.Q, MSUWL.Q, MSUWH.Q, MACRWL.Q, MACRWH.Q, MACCWL.Q, MACCWH.Q
     - Q31 x Q15 multiply-accumulate (section "Q31 fractional mode"); wrapping
   * - 101
     - 0..7
     - MACWLS.Q .. MACCWHS.Q
     - as funct3 100 with saturating accumulate
   * - 110
     - 0..6
     - DOT4.BUU, DOT2.HBL, DOT2.HBH, SADA.BU, MACWW.Q, MSUWW.Q, MULWW.Q
     - dot products, sum of absolute differences, Q31 x Q31 (below); wrapping
   * - 110
     - 7
     - reserved
     - illegal
   * - 111
     - 0..6
     - DOT4S.BUU, DOT2S.HBL, DOT2S.HBH, SADAS.BU, MACWWS.Q, MSUWWS.Q, MULWWS.Q
     - as funct3 110 with saturating accumulate
   * - 111
     - 7
     - reserved
     - illegal

ACC.EXT fields: shift ``s`` = rs1-field (0..31); ``sat`` = rs2-field[2]; ``rnd`` =
rs2-field[4:3]; fmt = sub (0: 32-bit result, 1: 16-bit result; 2..7 reserved).

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - rnd
     - Name
     - Value before clamping (exact, 41 bits), for s > 0; s = 0 gives acc unchanged
   * - 00
     - truncate
     - acc >>> s
   * - 01
     - two's-complement rounding
     - (acc + 2^(s-1)) >>> s
   * - 10
     - convergent rounding
     - as 01, except when the discarded bits equal exactly 2^(s-1): then acc >>> s rounded to
       the even neighbour (add 1 only if bit s of acc is 1)
   * - 11
     - reserved
     - illegal

Then: fmt 0: sat = 1 clamps to [-2^31, 2^31 - 1], sat = 0 keeps bits [31:0]; fmt 1: sat = 1
clamps to [-2^15, 2^15 - 1], sat = 0 keeps bits [15:0]; the 16-bit result is sign-extended to
32 bits. V = 1 when the value was clamped. Rounding follows section 2.3, Rounding, of the
reference document (two's-complement rounding has a small positive bias; convergent rounding
removes it).

Worked example (Q31 accumulator to Q15 with rounding): acc = ``0x00_4000_8000``, s = 16,
fmt = 1, sat = 1. The discarded bits are ``0x8000`` = exactly half. rnd = 01 gives
``0x4001``; rnd = 10 gives ``0x4000`` (bit 16 is 0, so no increment); rnd = 00 gives
``0x4000``. With acc = ``0x00_4001_8000`` rnd = 10 gives ``0x4002``. With acc =
``0x01_0000_0000`` (2.0 in Q31 terms) fmt = 1, s = 16, sat = 1 gives ``0x0000_7FFF`` and V = 1.

ACC.EXT.P: ``extract16`` is the fmt 1 extraction above (shift s = rs1-field, rnd =
rs2-field[4:3], sat = rs2-field[2]) applied to each of the two accumulators on its own; lane 0
comes from a[k], lane 1 from a[k+1]; rs2-field[0] = 0 (k is a0 or a2), otherwise illegal. V is
set when either lane was clamped; Z and N describe the packed 32-bit result. One instruction
converts two Q31 accumulators into a packed Q15 pair for a store.

ACC.RND: rounds the accumulator in place to a multiple of 2^s, keeping the guard bits, for
example s = 16 before a later ACC.EXT with truncation. The result ``rnd(acc, s, mode) << s`` is
formed in 40 bits and wraps (only possible for acc within 2^(s-1) of 2^39 - 1; V = 0). s = 0
leaves acc unchanged.

Dot products and SAD (funct3 110, 111), added to acc like MAC2.H (integer, no shift):

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - sub
     - Mnemonic
     - Value added
   * - 0
     - DOT4.BUU
     - sum over i = 0..3 of zext(rs1.bi) * zext(rs2.bi) (u8 x u8)
   * - 1
     - DOT2.HBL
     - sext(rs1.h0) * sext(rs2.b0) + sext(rs1.h1) * sext(rs2.b1) (16 x 8)
   * - 2
     - DOT2.HBH
     - sext(rs1.h0) * sext(rs2.b2) + sext(rs1.h1) * sext(rs2.b3)
   * - 3
     - SADA.BU
     - sum over i of \|zext(rs1.bi) - zext(rs2.bi)\| (sum of absolute differences)
   * - 4..6
     - MACWW.Q, MSUWW.Q, MULWW.Q
     - Q31 x Q31, section "Q31 fractional mode"

Q31 fractional mode
===================

Q31 operands are 32-bit GPR values with 31 fraction bits. The multiplier arrays are the two
16 x 16 arrays of MAC2.H, extended by one bit so that a half can be unsigned, and, for the
Q31 x Q31 forms, two cross arrays. Products are exact in E1; the partial products are added in
E2 with the accumulator, in one carry-save sum and one adder.

**Q31 x Q15 multiply-accumulate** (funct3 100 wrapping, 101 saturating). ``c`` =
sext(rs2.h0) for sub[0] = 0 (``..WL``) and sext(rs2.h1) for sub[0] = 1 (``..WH``). The exact
product ``x = rs1 * c`` is a Q46 value; the fractional left shift makes it Q47 and the Q31
result drops 16 bits of that, so ``q = rnd(x, 15, mode)``:

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - sub[2:1]
     - Mnemonic
     - Operation
   * - 00
     - MACWL.Q, MACWH.Q
     - acc += rnd(x, 15, truncate)
   * - 01
     - MSUWL.Q, MSUWH.Q
     - acc -= rnd(x, 15, truncate)
   * - 10
     - MACRWL.Q, MACRWH.Q
     - acc += rnd(x, 15, two's complement)
   * - 11
     - MACCWL.Q, MACCWH.Q
     - acc += rnd(x, 15, convergent)

The sum is formed in 40 bits (wrapping); the saturating forms then clamp it to [-2^31, 2^31 -
1] sign-extended into the guard bits, as MAC2S.H. (-1) x (-1), rs1 = ``0x8000_0000`` and c =
-2^15, gives q = 2^31, held in the guard bits. In hardware, with ``a0`` = zext(rs1.h0) and
``a1`` = sext(rs1.h1): ``x = a1 * c * 2^16 + a0 * c``, so ``q = 2 * (a1 * c) + (a0 * c >>>
15) + inc``, where inc depends only on bits 15..0 of ``a0 * c``; both terms and inc come from
E1 and enter the E2 sum as two rows and a carry-in.

**Q31 x Q31 multiply-accumulate** (funct3 110/111, sub 4 MACWW.Q acc += q, 5 MSUWW.Q acc -=
q, 6 MULWW.Q acc = q). With ``a0`` = zext(rs1.h0), ``a1`` = sext(rs1.h1), ``b0`` =
zext(rs2.h0), ``b1`` = sext(rs2.h1), the four exact partial products are ``hh = a1 * b1``,
``hl = a1 * b0``, ``lh = a0 * b1``, ``ll = a0 * b0``, and

  ``q = 2 * hh + (hl >>> 15) + (lh >>> 15) + (ll >> 31)``

(the Q63 product ``2 * rs1 * rs2`` shifted right by 32, each partial product truncated on its
own; no rounding). q is at most 2 below ``floor(rs1 * rs2 / 2^31)`` and never above it; (-1) x
(-1) gives 2^31 exactly. The four terms enter the E2 sum as four rows, so the instruction
issues in one cycle like MAC2.H. An exactly rounded Q31 product into a register is MULHR.WQ.

**Q31 multiply-high into a register** (MULHR.WQ, MULHRC.WQ): GPR rd = ``sat_32(rnd(rs1 *
rs2, 31, mode))`` on the exact 64-bit product, mode two's complement (sub 3) or convergent
(sub 4). This is the requantization of a 32-bit value by a Q31 scale (``x * scale``, rounded).
Only rs1 = rs2 = ``0x8000_0000`` saturates (to ``0x7FFF_FFFF``, V = 1). Examples: rs1 =
``0x4000_0000`` (0.5), rs2 = ``0x0000_0001`` gives x = 2^30, exactly one half: MULHR.WQ gives
1, MULHRC.WQ gives 0; rs2 = ``0x0000_0003`` gives 1.5 ulp: both give 2. rs1 = ``0xC000_0000``
(-0.5), rs2 = 1: MULHR.WQ gives 0 (half rounds up), MULHRC.WQ gives 0 (even).

Worked example, Q31 x Q15: rs1 = ``0x4000_0000`` (0.5), rs2.h0 = ``0x0001``: x = 2^30, q =
``rnd(2^30, 15)`` = 2^15 for every mode. rs1 = ``0x0000_4000``, rs2.h0 = ``0x0001``: x =
2^14, exactly one half: truncate adds 0, two's complement adds 1, convergent adds 0 (q = 0 is
even). rs1 = ``0x0000_C000``: x = 3 * 2^14: truncate 1, two's complement 2, convergent 2.

Extended custom-0 operations (xop field)
========================================

``xop`` = ``rd[4:2]`` of the custom-0 forms with an accumulator destination (funct3 000, 001,
100..111) selects a table of this section; ``rd[1:0]`` still names the accumulator. xop = 0
is the table above, whose results stay bit for bit as they were, so that existing binaries and
their expected values are unchanged. funct3 010 and 011 have no xop (``rd[4:2]`` = 0, or a GPR
``rd``); their new forms use the reserved sub values (below). Every xop, funct3, sub
combination not listed is reserved (illegal instruction, cause 2). Assembly: ``.insn r
CUSTOM_0, funct3, funct7, rd, rs1, rs2`` with the register number ``rd`` = 4 * xop + k for
accumulator ak (``x12`` is a0 with xop 3). Predication, the flag register (``a[rd[1:0]]``) and
the illegal-field rules are those of every custom-0 instruction.

.. list-table::
   :header-rows: 1
   :widths: 8 16 46 30

   * - xop
     - funct3
     - Group
     - Status in this release
   * - 0
     - all
     - the custom-0 table above
     - built
   * - 1
     - 000, 001
     - complex Q15 multiply-accumulate into an accumulator pair
     - specified; illegal until built
   * - 2
     - 110, 111
     - Q31 x Q31 rounded (sub 4..6)
     - built
   * - 3
     - 000, 001, 100..111
     - exact-rule forms: every accumulate form of the xop 0 table with the exact rules below;
       Q31 x Q31 from the full product (floor)
     - built
   * - 4
     - 000, 001, 100, 101
     - dual-lane MAC into an accumulator pair; exchanged and difference dual MACs
     - specified; illegal until built
   * - 5
     - 001
     - ETSI-compatible Q15 multiply-accumulate (per-product and per-add saturation)
     - built
   * - 6, 7
     - 
     - reserved
     - illegal

Exact rules (every form of xop 1..5)
------------------------------------

Let A be the accumulator as a signed 40-bit integer (0 for the MUL forms) and T the value the
operation adds (for the MSU forms, -T). The exact sum ``E = A + T`` is formed without loss:
\|T\| <= 2^32 for every form, so E has at most 41 significant bits.

- Wrapping forms: acc = E wrapped to 40 bits. **V = 1 when E lies outside [-2^39, 2^39 - 1]**
  (the guard bits overflowed and the stored value is wrong), V = 0 otherwise. This is the
  per-accumulator overflow flag: the V(ak) of the branch file (section "Branch file"), read by
  ``PRED_V`` / ``PRED_NV`` on the accumulator, by FGET (sub 5) into a static flag, in
  ``DSPFLAGS`` bit [10 + 3k] and accumulated into ``DSPSTAT.SV``. It is saved and restored by
  the shadow-stack frame in word 9 with Z and N of the accumulator, so the frame needs no new
  field. It is not sticky: the next write of ak replaces it; ``DSPSTAT.SV`` is the sticky
  record. The xop 0 wrapping forms keep V = 0.
- Saturating forms: acc = ``sext40(sat_32(E))`` on the exact E, V = 1 when the clamp changed
  the value. xop 0 clamps the 40-bit wrapped sum instead; the two differ only when that sum
  wrapped. Example: a1 = ``0x7F_FFFF_FFFF`` (2^39 - 1, written by ACC.WHI and ACC.WLO),
  rs1 = rs2 = ``0x0000_8000``, so T = 2 * (-2^15)^2 = 2^31: MAC2S.HQ.X gives
  ``0x00_7FFF_FFFF``, V = 1 (E is positive); the xop 0 MAC2S.HQ gives ``0xFF_8000_0000``
  (the wrapped sum is negative), V = 1; MAC2.HQ.X gives ``0x80_7FFF_FFFF`` with V = 1,
  MAC2.HQ the same value with V = 0.

Exact-rule forms (xop 3)
------------------------

Mnemonic: that of xop 0 with the suffix ``.X`` (``MAC2.HQ.X``, ``MAC2S.HQ.X``, ``DOT4.B.X``,
``MACWLS.Q.X``, ``MACWW.Q.X``). The term T is that of xop 0 (products of MAC2.H and the dot
products, SAD, Q31 x Q15 with ``rnd(x, 15, mode)`` on its exact product), except for the
Q31 x Q31 forms, funct3 110/111 sub 4..6 (MACWW.Q.X, MSUWW.Q.X, MULWW.Q.X and their
saturating forms MACWWS.Q.X, MSUWWS.Q.X, MULWWS.Q.X):

  ``T = floor(rs1 * rs2 / 2^31)``

on the exact 64-bit product P = rs1 * rs2 (both signed): the Q63 product ``2 * P`` shifted
right by 32, the operator of Arm SQDMULH and of the ETSI ``L_mult`` of 32-bit operands before
its saturation. The xop 0 forms (MACWW.Q) floor each partial product on its own and stay 0 to
2 below this T. sub 7 of funct3 110 and 111 is reserved in xop 3.

Q31 x Q31 rounded (xop 2, funct3 110 wrapping, 111 saturating)
--------------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - sub
     - Mnemonic
     - Operation (exact rules)
   * - 4
     - MACWWR.Q.X, MACWWRS.Q.X
     - acc += ``rnd(P, 31, two's complement)`` = ``floor((P + 2^30) / 2^31)``
   * - 5
     - MSUWWR.Q.X, MSUWWRS.Q.X
     - acc -= ``rnd(P, 31, two's complement)``
   * - 6
     - MULWWR.Q.X, MULWWRS.Q.X
     - acc = ``rnd(P, 31, two's complement)`` (with funct3 111 the SQRDMULH result in an
       accumulator)
   * - 0..3, 7
     - reserved
     - illegal

There is no convergent accumulate form: its tie correction depends on bit 31 of the product,
known only from the carry chain that also adds the accumulator, and a second chain does not
fit E2. MULHRC.WQ gives the convergent product into a GPR.

Corner values (floor T, rounded R; acc before = 0; wrapping unless noted):

.. list-table::
   :header-rows: 1
   :widths: 26 26 24 24

   * - rs1, rs2
     - P
     - T (MACWW.Q.X)
     - R (MACWWR.Q.X)
   * - ``0x7FFF_FFFF``, ``0x7FFF_FFFF``
     - 2^62 - 2^32 + 1
     - ``0x7FFF_FFFE`` (xop 0: ``0x7FFF_FFFD``)
     - ``0x7FFF_FFFE``
   * - ``0x8000_0000``, ``0x8000_0000``
     - 2^62
     - 2^31: acc = ``0x00_8000_0000``, V = 0; MACWWS.Q.X: ``0x00_7FFF_FFFF``, V = 1
     - same
   * - ``0x8000_0000``, ``0x7FFF_FFFF``
     - -2^62 + 2^31
     - ``0xFF_8000_0001``
     - ``0xFF_8000_0001``
   * - ``0xFFFF_FFFF``, ``0x0000_0001``
     - -1
     - ``0xFF_FFFF_FFFF`` (floor of -2^-31)
     - 0
   * - ``0x4000_0000``, ``0x0000_0001``
     - 2^30 (tie)
     - 0
     - 1 (half up)
   * - ``0xC000_0000``, ``0x0000_0001``
     - -2^30 (tie)
     - ``0xFF_FFFF_FFFF``
     - 0 (half up)
   * - ``0x4000_0000``, ``0x0000_0003``
     - 3 * 2^30
     - 1
     - 2

Multiply-high into a GPR, floor (funct3 011, sub 5)
---------------------------------------------------

MULH.WQ: GPR rd = ``sat_32(floor(rs1 * rs2 / 2^31))`` on the exact product (Arm SQDMULH).
Only rs1 = rs2 = ``0x8000_0000`` saturates (``0x7FFF_FFFF``, V = 1). ``0x7FFF_FFFF`` squared
gives ``0x7FFF_FFFE``. It sits beside MULHR.WQ (two's-complement rounding, SQRDMULH) and
MULHRC.WQ (convergent). Flag register: GPR x[rd]; *L* = 2 as MULHR.WQ.

Complex Q15 multiply-accumulate (xop 1)
---------------------------------------

A complex operand is a packed register: real part in h0, imaginary part in h1. The
destination is an accumulator pair: k = ``rd[1:0]`` with ``rd[0]`` = 0, real part in a[k],
imaginary part in a[k+1]; the four accumulators form two complex accumulators, (a0, a1) and
(a2, a3). The four products are exact and fractional (doubled, Q31):

``rr = 2 sext(rs1.h0) sext(rs2.h0)``, ``ii = 2 sext(rs1.h1) sext(rs2.h1)``,
``ri = 2 sext(rs1.h0) sext(rs2.h1)``, ``ir = 2 sext(rs1.h1) sext(rs2.h0)``.

.. list-table::
   :header-rows: 1
   :widths: 8 28 64

   * - sub
     - Mnemonic (funct3 000 wrapping, 001 saturating)
     - Operation, exact rules on each accumulator on its own
   * - 0
     - CMAC.HQ, CMACS.HQ
     - a[k] += rr - ii; a[k+1] += ri + ir (acc += rs1 * rs2)
   * - 1
     - CMSU.HQ, CMSUS.HQ
     - a[k] -= rr - ii; a[k+1] -= ri + ir
   * - 2
     - CMUL.HQ, CMULS.HQ
     - a[k] = rr - ii; a[k+1] = ri + ir
   * - 3
     - CMACJ.HQ, CMACJS.HQ
     - a[k] += rr + ii; a[k+1] += ir - ri (acc += rs1 * conj(rs2))
   * - 4
     - CMSUJ.HQ, CMSUJS.HQ
     - a[k] -= rr + ii; a[k+1] -= ir - ri
   * - 5
     - CMULJ.HQ, CMULJS.HQ
     - a[k] = rr + ii; a[k+1] = ir - ri
   * - 6, 7
     - reserved
     - illegal; ``rd[0]`` = 1 is illegal too

Each term is at most 2^32 in magnitude (both products -1 x -1). Z, N and V are written for
both accumulators, each from its own value; the flag register of a dynamic predicate is a[k]
(the real part). One complex MAC issues per cycle (four 17 x 17 arrays in E1, two carry-save
sums and adders in E2); the next custom-0 instruction reading either accumulator of the pair
has *L* = 1 (forwarded from W), the flags of both *L* = 2.

What the pairs mean for the rest of the core:

- Shadow-stack frame: no change. The pair is two of the four accumulators, already saved with
  their flags in words 9..17.
- Flags: the branch file takes a second accumulator-flag write per cycle (Z, N, V of a[k+1]
  beside those of a[k]) from the MAC unit's W register; ``DSPFLAGS`` keeps its layout.
- Scoreboard (``od_issue``): the accumulator-flag row of a pair form is busy for both a[k] and
  a[k+1]. The decoded instruction carries ``acc_pair`` (set for xop 1 and the xop 4 pair forms);
  ``busy_aflags[j]`` is set by an E1 writer with ``acc_we`` and either ``acc_dst == j`` or
  ``acc_pair && acc_dst[1] == j[1]``, and the pairing check of a flag reader against an older
  writer in the same issue pair compares the same way. The accumulator values need no row
  (every reader is a custom-0 instruction of slot 1 reading in E2, forwarded from W).
- MAC unit: port B reads a[k+1] (it serves ACC.ADD and ACC.EXT.P already); the W register
  holds two results; the file writes two accumulators; forwarding from W compares an E2 read
  against both W destinations.

Complex multiply into a packed GPR (funct3 011, sub 6 and 7), with the undoubled Q30 parts
``re = sext(rs1.h0) sext(rs2.h0) - sext(rs1.h1) sext(rs2.h1)`` and ``im = sext(rs1.h0)
sext(rs2.h1) + sext(rs1.h1) sext(rs2.h0)``: CMULR.HQ rd = ``{sat_16(rnd(im, 15, two's
complement)), sat_16(rnd(re, 15, two's complement))}``, each part of rs1 * rs2 rounded half
up to Q15 and saturated (lane 0 real, lane 1 imaginary); CMULRJ.HQ the same for rs1 *
conj(rs2) (``re`` with + for the second product, ``im`` = ``sext(rs1.h1) sext(rs2.h0) -
sext(rs1.h0) sext(rs2.h1)``). V when either lane clamped: rs1 = rs2 = ``0x8000_8000``
((-1 - i) squared = 2i) gives ``0x7FFF_0000``, V = 1. GPR *L* = 2; one issue cycle; the two
lanes are the two E2 adders of the complex MAC.

Dual-lane and exchanged MACs (xop 4)
------------------------------------

funct3 000 integer wrapping, 001 integer saturating, 100 fractional (Q15, products doubled)
wrapping, 101 fractional saturating. ``p0 = sext(rs1.h0) sext(rs2.h0)``, ``p1 = sext(rs1.h1)
sext(rs2.h1)``, ``x0 = sext(rs1.h0) sext(rs2.h1)``, ``x1 = sext(rs1.h1) sext(rs2.h0)``, each
doubled in the fractional forms. Exact rules.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - sub
     - Mnemonic (integer / Q15)
     - Operation
   * - 0
     - DMAC.H / DMAC.HQ
     - a[k] += p0; a[k+1] += p1 (pair, ``rd[0]`` = 0): stereo or two-output FIR
   * - 1
     - DMSU.H / DMSU.HQ
     - a[k] -= p0; a[k+1] -= p1 (pair)
   * - 2
     - DMUL.H / DMUL.HQ
     - a[k] = p0; a[k+1] = p1 (pair)
   * - 3
     - MACX2.H / MACX2.HQ
     - acc += x0 + x1 (exchanged, the SMLADX kind)
   * - 4
     - MSD2.H / MSD2.HQ
     - acc += p0 - p1 (difference, the SMLSD kind)
   * - 5
     - MSDX2.H / MSDX2.HQ
     - acc += x0 - x1 (exchanged difference, the SMLSDX kind)
   * - 6, 7
     - reserved
     - illegal

Saturating names insert S as in xop 0 (DMACS.HQ, MSD2S.HQ). The pair forms have the pair
rules of xop 1 (two flag writes, scoreboard pair, flag register a[k]).

ETSI-compatible Q15 mode (xop 5, funct3 001)
--------------------------------------------

``L_mult(a, b) = sat_32(2 a b)`` (only -1 x -1 clamps, to ``0x7FFF_FFFF``) and ``L_add``,
``L_sub`` saturating on the exact sum, as in the ETSI basic operators.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - sub
     - Mnemonic
     - Operation
   * - 0
     - LMAC.L
     - acc = ``sext40(sat_32(A + L_mult(rs1.h0, rs2.h0)))``: ETSI ``L_mac``
   * - 1
     - LMAC.H
     - the same on rs1.h1, rs2.h1
   * - 2
     - LMSU.L
     - acc = ``sext40(sat_32(A - L_mult(rs1.h0, rs2.h0)))``: ETSI ``L_msu``
   * - 3
     - LMSU.H
     - the same on rs1.h1, rs2.h1
   * - 4
     - LMULT.L
     - acc = ``sext40(L_mult(rs1.h0, rs2.h0))``
   * - 5..7
     - reserved
     - illegal

V = 1 when the product or the add clamped (ETSI's ``Overflow``). With A inside the 32-bit
range, as ETSI code keeps it, the result is bit-exact with the basic operators. One product
per instruction: the product clamp is a compare of the operands with ``0x8000`` beside the
array in E1, and the one add fits the E2 sum. Two products with a saturation between them
(``L_mac`` twice) would need two saturating adds in series in E2, which do not fit a cycle:
MAC2S.HQ(.X) saturates once on the sum of both doubled products, so it differs from two
``L_mac`` when the first sum or a product clamps, and an ETSI loop runs one product per cycle.

Accumulator normalization and variable extraction (funct3 010, sub 7)
---------------------------------------------------------------------

GPR destination ``rd``; source accumulator ``k = rs2-field[1:0]``; flag register x[rd];
GPR *L* = 2 as ACC.EXT.

- rs1-field = 0: ACC.NORM rd, ak: rd = the number of bits below bit 39 equal to bit 39 before
  the first that differs (redundant sign bits, 0..39; 39 for 0 and for -1); rs2-field[4:2] = 0.
  A normalizing shift of the accumulator into 32 bits is ``8 - rd``.
- rs1-field != 0: ACC.EXTV rd, ak, rs1: as ACC.EXT with fmt 0 (32-bit result), rnd =
  rs2-field[4:3], sat = rs2-field[2], and the shift ``s = sext(rs1[5:0])`` from the GPR
  (rs1[31:6] ignored): s >= 0 shifts right with rounding as ACC.EXT; s < 0 shifts left by -s
  exactly (no rounding) before the clamp or the wrap to 32 bits. Block floating point: ACC.NORM
  then ACC.EXTV by ``8 - n`` or any exponent chosen over a block.

Status: the forms of xop 1, 4, MULH.WQ, CMULR.HQ, CMULRJ.HQ, ACC.NORM and ACC.EXTV are
specified and decode as illegal instructions (cause 2) in this release. The MAC unit executes
MULH.WQ, but its encoding (funct3 011 sub 5), like funct3 011 sub 6, 7 and funct3 010 sub 7, is
checked as reserved by the program ``dsp_ext_illegal`` of the previous release; it is enabled
in the decoder together with the change of that check. The xop values were chosen so that the
reserved encodings that program checks (rd = 4 on MACWL.Q, rd = 8 on MACCWHS.Q, rd = 16 on
MACWW.Q) stay reserved.

custom-1: packed SIMD and saturating ALU
========================================

All one cycle, slot 1. Lanes are signed unless stated; ``.H`` two 16-bit lanes, ``.B`` four
8-bit lanes, ``.W`` one 32-bit value. Saturating forms (S in the mnemonic) clamp each lane to
its signed range and set V when any lane clamped; the wrapping forms set V = 0.

.. list-table::
   :header-rows: 1
   :widths: 8 8 18 66

   * - funct3
     - sub
     - Mnemonic
     - Operation
   * - 000
     - 0..3
     - ADD.H, SUB.H, ADDS.H, SUBS.H
     - per lane rs1 +/- rs2; wrap or saturate
   * - 000
     - 4
     - ABS.H
     - per lane \|rs1\|, saturating: \|-32768\| = 32767 (rs2-field = 0)
   * - 000
     - 5, 6
     - MIN.H, MAX.H
     - per lane signed minimum, maximum
   * - 000
     - 7
     - PACK.H
     - rd = {rs2[15:0], rs1[15:0]}
   * - 001
     - 0..6
     - ADD.B, SUB.B, ADDS.B, SUBS.B, ABS.B, MIN.B, MAX.B
     - as funct3 000 on four 8-bit lanes; \|-128\| = 127
   * - 001
     - 7
     - SEL.B
     - lane select under the lane mask m = {f7, f6, f5, f4}: rd.bi = f(4 + i) ? rs1.bi :
       rs2.bi for i = 0..3 (with a mask written by CMPL.H, a halfword select); V = 0
   * - 010
     - 0..3
     - SLL.H, SRL.H, SRA.H, SLLS.H
     - per lane shift by rs2[3:0] (other bits of rs2 ignored); SLLS saturates
   * - 010
     - 4..7
     - SLLI.H, SRLI.H, SRAI.H, SLLSI.H
     - same by the immediate rs2-field[3:0] (rs2-field[4] = 0)
   * - 011
     - 0..3
     - SLL.B, SRL.B, SRA.B, SLLS.B
     - per lane shift by rs2[2:0]
   * - 011
     - 4..7
     - SLLI.B, SRLI.B, SRAI.B, SLLSI.B
     - by rs2-field[2:0] (rs2-field[4:3] = 0)
   * - 100
     - 0, 1
     - ADDS.W, SUBS.W
     - saturating 32-bit add, subtract
   * - 100
     - 2
     - ABSS.W
     - \|rs1\|, \|-2^31\| = 2^31 - 1 (rs2-field = 0)
   * - 100
     - 3
     - SLLS.W
     - saturating left shift by rs2[4:0]
   * - 100
     - 4
     - CLS.W, CLS.H
     - count leading sign bits: rs2-field 0: rd = number of bits below bit 31 equal to bit 31
       (0..31); rs2-field 1: per halfword lane, the same below bit 15 (0..15); other
       rs2-field values reserved
   * - 100
     - 5
     - UNPK.BL, UNPK.BH, UNPKU.BL, UNPKU.BH
     - byte-to-halfword widening by rs2-field: 0 {sext(rs1.b1), sext(rs1.b0)}; 1
       {sext(rs1.b3), sext(rs1.b2)}; 2, 3 the same with zext; other values reserved
   * - 100
     - 6
     - NARS.WH
     - saturating narrowing 2x32 to 2x16: rd = {sat_16(rs2), sat_16(rs1)}
   * - 100
     - 7
     - NARSU.WH
     - unsigned saturating narrowing: rd = {satu_16(rs2), satu_16(rs1)}
   * - 101
     - 0
     - CLIP.W
     - rd = clamp(rs1, -2^n, 2^n - 1), n = rs2-field; V = 1 when clamped
   * - 101
     - 1
     - CLIPU.W
     - rd = clamp(rs1, 0, 2^n - 1); V = 1 when clamped
   * - 101
     - 2
     - SRAR.W
     - rd = (rs1 + 2^(n-1)) >>> n in 33 bits, n = rs2-field; n = 0 gives rs1; V = 0
   * - 101
     - 3
     - SRARC.W
     - as SRAR.W with convergent rounding (round half to even); V = 0
   * - 101
     - 4, 5
     - SRARI.H, SRARCI.H
     - per lane rnd(rs1.h, n, mode), n = rs2-field[3:0] (rs2-field[4] = 0), mode two's
       complement (4) or convergent (5); exact, never overflows; V = 0
   * - 101
     - 6
     - NARS.HB
     - saturating narrowing 4x16 to 4x8: rd = {sat_8(rs2.h1), sat_8(rs2.h0), sat_8(rs1.h1),
       sat_8(rs1.h0)}
   * - 101
     - 7
     - NARSU.HB
     - the same with satu_8 (unsigned lane saturation of signed halfwords to pixels)
   * - 110
     - 0
     - ASX.H
     - add-subtract with exchange: rd.h1 = rs1.h1 + rs2.h0, rd.h0 = rs1.h0 - rs2.h1
   * - 110
     - 1
     - SAX.H
     - rd.h1 = rs1.h1 - rs2.h0, rd.h0 = rs1.h0 + rs2.h1
   * - 110
     - 2, 3
     - ASXS.H, SAXS.H
     - as ASX.H, SAX.H with sat_16 per lane
   * - 110
     - 4, 5
     - HADD.H, HSUB.H
     - halving: per lane (rs1 + rs2) >>> 1, (rs1 - rs2) >>> 1 on the exact 17-bit value
       (truncation toward minus infinity); never overflows; V = 0
   * - 110
     - 6
     - ABSD.H
     - per signed lane \|rs1 - rs2\| as an unsigned 16-bit value (0..65535); V = 0
   * - 110
     - 7
     - reserved
     - illegal
   * - 111
     - 0, 1
     - ADDUS.B, SUBUS.B
     - per unsigned byte satu_8(rs1 + rs2), satu_8(rs1 - rs2)
   * - 111
     - 2, 3
     - MINU.B, MAXU.B
     - per unsigned byte minimum, maximum
   * - 111
     - 4
     - ABSDU.B
     - per unsigned byte \|rs1 - rs2\| (0..255); V = 0
   * - 111
     - 5
     - PACKHH.H
     - rd = {rs2.h1, rs1.h1}
   * - 111
     - 6
     - PACKHL.H
     - rd = {rs2.h0, rs1.h1} (cross pack)
   * - 111
     - 7
     - PACKLH.H
     - rd = {rs2.h1, rs1.h0} (cross pack)

Radix-2 butterfly on complex Q15 values (real part in h0, imaginary in h1): with u = a + b
and v = a - b computed by ADDS.H and SUBS.H, the twiddle -j is applied by the exchange forms:
``SAXS.H rd, x, y`` gives x + (-j) * y = {x.im - y.re, x.re + y.im}.

Compare-select per lane: MIN.H, MAX.H, MIN.B, MAX.B (signed) and MINU.B, MAXU.B (unsigned)
choose by the comparison of the two operands. Any other per-lane choice is a lane compare into
the lane mask and a select under it: CMPL.cond.B or CMPL.cond.H (custom-2) writes the mask
m = {f7, f6, f5, f4}, one static flag per byte lane, and SEL.B takes each byte from rs1 where
its mask flag is set and from rs2 where it is clear. The mask is held in the branch file, so
it can be combined with FAND, FOR, FXOR, FNOT, kept across other instructions and read by
predicates; the select needs no third register operand. Examples: ``CMPL.LT.H x, y`` then
``SEL.B r, x, y`` gives the signed halfword minimum of x and y; ``CMPL.EQ.B c, x0`` then
``SEL.B r, y, x`` takes y in the byte lanes where c is zero and x in the others.

A saturating left shift clamps a lane whose shifted value does not fit the lane to the
maximum or minimum of the lane's sign (section 2.2, Saturation, of the reference document).

custom-2: branch file
=====================

Either slot, one cycle. ``fd`` = rd[2:0] (rd[4:3] = 0). Custom-2 instructions write no
register and no dynamic flag. Predicated off, the destination flag keeps its value.

.. list-table::
   :header-rows: 1
   :widths: 8 8 18 66

   * - funct3
     - sub
     - Mnemonic
     - Operation
   * - 000
     - cond
     - CMP.cond fd, rs1, rs2
     - f[fd] = cond(rs1, rs2); cond 0 EQ, 1 NE, 2 LT, 3 GE, 4 LTU, 5 GEU, 6 TST
       ((rs1 & rs2) != 0), 7 reserved
   * - 001
     - cond
     - CMPI.cond fd, rs1, imm5
     - as CMP with rs2 replaced by sext(rs2-field); TST uses zext(rs2-field); LTU and GEU
       compare with the sign-extended immediate as unsigned
   * - 010
     - 0, 1, 2
     - FAND, FOR, FXOR
     - f[fd] = f[rs1-field[2:0]] op f[rs2-field[2:0]] (rs1-field[4:3] = rs2-field[4:3] = 0)
   * - 010
     - 3
     - FNOT
     - f[fd] = !f[rs1-field[2:0]] (rs2-field = 0)
   * - 010
     - 4, 5
     - FSET, FCLR
     - f[fd] = 1, 0 (rs1-field = rs2-field = 0)
   * - 010
     - 6, 7
     - reserved
     - illegal
   * - 011
     - 0, 1, 2
     - FGET.Z, FGET.N, FGET.V fd, xr
     - f[fd] = Z, N, V of GPR x[rs1-field] (rs2-field = 0); for x0: Z = 1, N = 0, V = 0
   * - 011
     - 3, 4, 5
     - FGET.Z, FGET.N, FGET.V fd, ak
     - f[fd] = Z, N, V of accumulator a[rs1-field[1:0]] (rs1-field[4:2] = 0, rs2-field = 0)
   * - 011
     - 6, 7
     - reserved
     - illegal
   * - 100
     - cond
     - CMPL.cond.B m, rs1, rs2
     - lane mask: f(4 + i) = cond(rs1.bi, rs2.bi) for byte lanes i = 0..3; cond as CMP
       (0 EQ, 1 NE, 2 LT, 3 GE, 4 LTU, 5 GEU on the lane values, 6 TST = lanes AND non-zero,
       7 reserved); rd-field = 4 (other values reserved)
   * - 101
     - cond
     - CMPL.cond.H m, rs1, rs2
     - f(4 + 2i) = f(5 + 2i) = cond(rs1.hi, rs2.hi) for halfword lanes i = 0, 1; cond and
       rd-field as CMPL.B
   * - 110, 111
     - any
     - reserved
     - illegal

CMPL writes the four flags f4..f7 together; for the pairing rule (two instructions of one
issue pair never write the same static flag, nor does the younger read a static flag the
older writes) it writes each of them. SEL.B reads the four. Both complete in E1: a predicate
or a SEL.B at distance 1 sees the new mask with no stall.

FGET reads the flags of the named register's latest write with the forwarding of a predicate
(branch file), so it waits exactly as a predicate on that register would (section "Branch
file", timing) and its static flag is usable by the next instruction with no stall.

custom-3: address generation, loops, loop buffer
================================================

Slot 0. Pointer registers p0..p7, each with modifier m, base b, length l (bytes) and mode
(0 linear, 1 modulo, 2 bit-reversed). Reset: all zero, linear.

.. list-table::
   :header-rows: 1
   :widths: 8 10 18 64

   * - funct3
     - sub
     - Mnemonic
     - Operation
   * - 000
     - amode
     - PLW rd, pN
     - 32-bit load, pointer p[rs1-field[2:0]] (rs1-field[4:3] = 0). amode 0 ``[p]``; 1
       ``[p]`` then p = upd(p); 2 p = upd(p) then ``[p]``; 3 ``[p + rs2]`` (rs2 a GPR, p
       unchanged); 4..7 reserved
   * - 001
     - amode
     - PLH rd, pN
     - signed 16-bit load, same modes
   * - 010
     - amode
     - PSW rs2, pN
     - 32-bit store of rs2, pointer p[rd[2:0]] (rd[4:3] = 0); amode 0..2 only
   * - 011
     - amode
     - PSH rs2, pN
     - 16-bit store of rs2[15:0], amode 0..2 only
   * - 100
     - mode
     - PLXY rdx, rdy
     - X word load (any byte alignment inside the X DTCM) via p[rs1-field[1:0]] (p0..p3)
       into rd; Y word load (any byte alignment inside the Y DTCM) via
       p[4 + rs1-field[3:2]] (p4..p7) into the GPR named by rs2-field; rs1-field[4] = 0;
       sub[0] post-modify X, sub[1] post-modify Y, sub[2] = 0. X address must be in X DTCM,
       Y address in Y DTCM, else load access fault. rd = rs2-field is illegal. Both accesses
       in the same cycle.
   * - 101
     - 0..3
     - PSET, MSET, BSET, LSET
     - p, m, b, l of register rd[2:0] = rs1 (rd[4:3] = 0, rs2-field = 0)
   * - 101
     - 4
     - PMODE
     - mode[rd[2:0]] = rs1[1:0]; the value 3 is written as 0 (linear)
   * - 101
     - 5
     - PGET rd, pN, field
     - GPR rd = one field of pointer register p[rs1-field[2:0]] (rs1-field[4:3] = 0), chosen
       by rs2-field: 0 p, 1 m, 2 b, 3 l, 4 mode (zero-extended, 0..2); rs2-field 5..31
       reserved (illegal). ``PGET rd, pN`` is field 0
   * - 101
     - 6, 7
     - reserved
     - illegal
   * - 110
     - n field
     - LP.SETUP
     - hardware-loop set-up, below
   * - 111
     - 0
     - LB.LOCK
     - loop-buffer lock-on-fill on (all register fields 0)
   * - 111
     - 1
     - LB.UNLOCK
     - lock-on-fill off; every line unlocked
   * - 111
     - 2..7
     - reserved
     - illegal

A PSET, MSET, BSET, LSET, PMODE is visible to the next instruction with no stall, PGET of any
field included. With the set-up instructions, PGET lets a handler or an RTOS save and restore
the whole addressing state of a context (for each pointer: PGET of the five fields, later
PSET, MSET, BSET, LSET, PMODE of the saved values; PMODE last is not required, every field is
stored as written). The debug unit reads the same fields through the pointer unit's
architectural read port (debug-unit chapter). Alignment and access rules are those of LW, LH,
SW, SH: a PLW or PLH whose bytes all lie in one DTCM is performed at any alignment, also
across an 8-byte row; every other misaligned PLW or PLH traps with cause 4 and a misaligned
PSW or PSH with cause 6 (a trapped access moves no pointer). Each half of PLXY is performed
at any byte alignment when its four bytes lie in its own DTCM (the X half in the X DTCM, the
Y half in the Y DTCM), also when it runs into the next row, with the timing of an aligned
PLXY; a misaligned half that is not wholly inside its own DTCM traps with cause 4. So a
sliding-window Q15 FIR can read its samples at any halfword offset of one unshifted buffer.
For a dual load the halves are checked in the order X misaligned, X outside the X DTCM, Y
misaligned, Y outside the Y DTCM, Y denied by PMP, X denied by PMP (mtval the faulting
half's address); if either faults, neither register nor pointer is written.

Pointer update ``upd(p)``
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Mode
     - New pointer
   * - 0 linear
     - p + m
   * - 1 modulo
     - t = p + m; if t >= b + l then t = t - l; if t < b then t = t + l. Requires
       \|m\| <= l; otherwise the single correction still applies and p may leave the
       buffer. l = 0 behaves as linear. b and l have any alignment (multiple of the access
       size in practice).
   * - 2 bit-reversed
     - k = log2(l) with l rounded down to a power of two; e = log2 of the access size (1 for
       PLH and PSH, 2 for PLW, PSW and PLXY). Bits [k-1:e] of p and of m are added with the
       carry propagating from bit k-1 downwards (reversed carry); the carry out of bit e is
       discarded, so after 2^(k-e) updates p is back at offset 0; every other bit of p is
       kept, and b is not read. The buffer must start at a multiple of 2^k (b aligned to the
       buffer size): bits [k-1:0] of p are its offset. l = 0 behaves as linear; k <= e
       leaves p unchanged.
   * - 3
     - not stored (PMODE writes 0)

All updates take no extra cycle: the AGU computes the address and the updated pointer in E1,
and the next instruction sees the new pointer. The pointer is committed at W; a squashed or
trapped instruction leaves it unchanged. These modes follow section 2.6, Addressing Modes
(register indirect with pre/post modification, indexing, modulo and bit reversal), of the
reference document; unlike the aligned circular buffers discussed there, the base of a modulo
buffer is programmable with any alignment. A bit-reversed buffer is aligned to its size, as in
the reverse-carry addressing discussed there: its update is then one reversed-carry addition
on the offset bits, with no subtract of the base and no add back, and fits E1.

Worked examples
---------------

Post-modify, linear: p0 = ``0x8010_0000``, m0 = 4. ``PLW x5, p0, amode 1`` loads from
``0x8010_0000``; p0 becomes ``0x8010_0004``. Pre-modify (amode 2) from the same state loads
from ``0x8010_0004`` and leaves p0 = ``0x8010_0004``.

Indexed: p1 = ``0x8010_0100``, x6 = 12. ``PLW x5, p1, amode 3, rs2 = x6`` loads from
``0x8010_010C``; p1 is unchanged.

Modulo, unaligned base: a buffer of five halfwords at b2 = ``0x8020_0012``, l2 = 10, m2 = 2,
mode 1. Starting at p2 = ``0x8020_0012``, successive post-modify PLH accesses read
``0x12``, ``0x14``, ``0x16``, ``0x18``, ``0x1A``, then ``0x12`` again (``0x1C`` >= b + l,
minus 10). With m2 = -2 from ``0x8020_0012`` the pointer goes to ``0x8020_001A``
(``0x10`` < b, plus 10).

Bit-reversed: an 8-point buffer of words at b3 = ``0x8010_0200`` (a multiple of 32), l3 = 32
(k = 5), m3 = 16 (half the buffer), mode 2, p3 = b3. Post-modify PLW loads visit offsets 0,
16, 8, 24, 4, 20, 12, 28: word indices 0, 4, 2, 6, 1, 5, 3, 7, the bit-reversed order of an
8-point FFT. The carry out of bit 2 is discarded, so the ninth load is at offset 0 again and
the next pass needs no reload. With the same p3, m3 and l3, PLH (e = 1) sees a 16-point
buffer of halfwords: indices 0, 8, 4, 12, 2, 10, 6, 14, 1, ..., 15, then 0.

Dual X/Y load, FIR inner loop (two taps per cycle): p0 = coefficients in X DTCM, p4 =
samples in Y DTCM (modulo delay line), m0 = m4 = 4. ``PLXY x10, x11, sub = 3`` loads x10 from
``[p0]`` and x11 from ``[p4]`` and post-modifies both. Because load data has a latency of two
issue cycles, the body is unrolled by two with two register pairs, each pair one issue cycle::

    MAC2.HQ a0, x10, x11   |   PLXY x10, x11, sub = 3
    MAC2.HQ a0, x12, x13   |   PLXY x12, x13, sub = 3

Each MAC (the older of its pair) reads data loaded two issue cycles earlier; the younger
PLXY of the same pair overwrites that register (a write after read, which pairs). The body is
16 bytes; with ``LPSTART`` 8-byte aligned it is two fetch lines, served by the loop buffer
after the first iteration.

LP.SETUP encoding
-----------------

::

   31    28 27            20 19    15 14  12 11     7 6       0
  +--------+----------------+--------+------+--------+---------+
  |  pred  |   n (halfwords)|  rs1   | 110  |   rd   | 0x7B    |
  +--------+----------------+--------+------+--------+---------+

``k`` = rd[0] (rd[4:1] = 0); count = rs1 (GPR, unsigned); ``LPSTARTk`` = pc + 4; ``LPENDk``
= pc + 2n, the address of the first halfword of the last instruction of the body;
``LPCOUNTk`` = count. Loop 1 is the outer loop, loop 0 the inner one. A loop is active while
``LPCOUNTk`` != 0.

Hardware loops
==============

Zero-overhead loops follow section 2.5, Hardware Loops, of the reference document: the loop
count and the body end are given once; the front end detects the end of the body and fetches
the start with no branch, and the count decrements when the last instruction of the body
commits.

Set-up rules
------------

LP.SETUP raises ``EXC_HWLOOP_SETUP`` (cause 25, ``mtval`` = 0, nothing written) when:

#. count = 0;
#. n < 2 (the body would not follow the LP.SETUP);
#. k = 0, loop 1 is active, and the new body [pc + 4, pc + 2n] is not inside loop 1's body
   [``LPSTART1``, ``LPEND1``];

Setting up loop 1 while loop 0 is active, re-arming a loop from inside its own body and a
LP.SETUP at a loop end are not checked: the set-up replaces the loop registers.

A predicated-off LP.SETUP changes nothing and has the same timing as an executed one. A
LP.SETUP that re-arms a loop that is active but whose body it is outside of (for example after
an early exit) is legal and replaces the loop registers.

Defined behaviour (normative)
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Behaviour
   * - set-up cost
     - LP.SETUP resolves in E1 like a jump to pc + 4 that always redirects: a fixed 3 cycles,
       as a mispredict. The loop registers and the count reach the front end before the first
       body line is fetched, so every iteration, the first included, has a free back edge.
   * - back edge
     - after the instruction at ``LPENDk`` with ``LPCOUNTk`` > 1 the next instruction is the
       one at ``LPSTARTk``, in the next issue position: 0 cycles. The count decrements when
       that instruction commits at W.
   * - exit
     - after the instruction at ``LPENDk`` with ``LPCOUNTk`` = 1 execution falls through to
       the next sequential instruction: 0 cycles; ``LPCOUNTk`` becomes 0 (inactive).
   * - one-instruction body
     - n = 2 (``LPSTARTk`` = ``LPENDk``) is legal. The instruction repeats once per cycle or
       better; consecutive iterations pair by the ordinary pairing rules, as any two
       instructions would.
   * - body ending on a compressed instruction
     - legal; ``LPENDk`` is the address of the 16-bit instruction and the back edge follows
       it whatever its position in the fetch line.
   * - straddling last instruction
     - a 32-bit last instruction that starts in the last halfword of a fetch line (address
       bits [2:1] = 3) executes correctly; once the loop unit has recorded its length, each
       back edge costs 0 cycles, like any other (timing chapter, "Hardware loops", row
       "32-bit last instruction straddling two fetch lines").
   * - ``LPENDk`` inside an instruction
     - ``LPENDk`` is the second halfword of a 32-bit instruction (n points one halfword into
       the body's last instruction, in one fetch line or across two). That instruction,
       reached while loop k is active, raises ``EXC_HWLOOP_SETUP`` (cause 25) at its own pc,
       in every iteration including the last: ``mepc`` and ``mtval`` are its pc, it has no
       effect and takes no loop step, and no later instruction retires. The loop registers
       are unchanged; the handler ends the loop (``LPCOUNTk`` = 0) or moves ``LPENDk``.
   * - control transfer as the last instruction
     - a branch, JAL, JALR, ECALL, EBREAK, MRET, WFI, FENCE.I or LP.SETUP at ``LPENDk`` of an
       active loop executes; a taken branch or jump wins over the back edge, and the count
       still decrements when the instruction commits.
   * - nested loops sharing an end
     - ``LPEND0`` = ``LPEND1``: at the shared last instruction, if ``LPCOUNT0`` > 1 the back
       edge goes to ``LPSTART0`` and only ``LPCOUNT0`` decrements. If ``LPCOUNT0`` = 1, loop 0
       exits (count 0) and, in the same commit, loop 1 is evaluated: ``LPCOUNT1`` > 1 goes to
       ``LPSTART1`` and decrements ``LPCOUNT1``; ``LPCOUNT1`` = 1 falls through and ends both.
       Loop 0 must be set up again inside loop 1's body to run on the next outer iteration.
   * - branch or jump inside the body
     - allowed, predicted and resolved as anywhere else; a mispredict costs the fixed 3
       cycles and does not affect the count. The front end restores its speculative loop
       count from the committed count on every redirect.
   * - leaving the body early
     - a branch out of the body does not end the loop: the loop stays active until its count
       reaches 0. Software ends it with a CSR write of 0 to ``LPCOUNTk``. A call from inside
       the body to code that does not contain ``LPENDk`` is transparent.
   * - exception inside the body
     - precise. The faulting instruction does not commit (if it is the last instruction, the
       count is not decremented). The loops stay active during the exception handler; MRET to
       ``mepc`` resumes the loop exactly. A handler that executes code at an active
       ``LPENDk`` must save and clear ``LPCOUNTk`` itself.
   * - interrupt inside the body
     - ``mepc`` = the next instruction in program order after the last committed one: after a
       committed last instruction with count remaining this is ``LPSTARTk``; after the final
       iteration it is the fall-through. The loop registers are pushed on the shadow stack and
       both loops are inactive in the handler; MRET restores them.
   * - interrupt on the last instruction while the loop buffer refills after a mispredict
     - as above: the loop buffer's state never changes architectural results or the entry
       latency (a loop-buffer miss costs no cycle).
   * - CSR read of a loop register inside the body
     - exact in program order: ``LPCOUNTk`` reads the number of iterations left including the
       current one (N in the first iteration, 1 in the last); ``LPSTARTk`` and ``LPENDk``
       read the set-up values. The read is performed at W.
   * - CSR write of a loop register
     - performed at W; the core then flushes and refetches from the next instruction (timing
       chapter, CSR write). Writes are not checked against the set-up rules; writing
       0 to ``LPCOUNTk`` ends the loop. Software uses these writes to save and restore loops.
   * - single step across a loop end
     - stepping the last instruction commits it with its back edge or exit; the debug pc is
       then ``LPSTARTk`` or the fall-through.
   * - reset
     - all loop registers 0: both loops inactive.

Loop-buffer lock and unlock
===========================

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Operation
     - Effect
   * - LB.LOCK
     - sets ``LBCTL.LOCK``: every line filled from now on is locked. A locked line becomes
       immune to replacement once an instruction from it has issued (its executed bit is
       set); a locked line that was filled on a wrong path and never executed can still be
       replaced.
   * - LB.UNLOCK
     - clears ``LBCTL.LOCK`` and the lock bit of every line; contents stay valid.
   * - ``LBCTL`` write
     - same bits by CSR (``LOCK``, ``UNLOCK_ALL``, ``NOFILL``): ``UNLOCK_ALL`` = 1 clears the
       lock bit of every line, then ``LOCK`` takes bit 0 of the write (``0x3`` unlocks every
       line and turns lock-on-fill on); ``NOFILL`` = 1 stops misses from filling lines until
       a write clears it, hits are still served and executed lines still lock, and an
       interrupt entry and return leave it as it is; ``LOCKED`` ([23:16], read-only) counts
       the locked lines (registers chapter)
   * - all ways of a set locked
     - a miss in that set is served from the ITCM and not filled; no cycle is lost
   * - AXI slave write to the ITCM
     - invalidates a matching line, locked or not
   * - FENCE.I
     - refetch only; the loop buffer is kept coherent by the slave-write invalidation

Usage for a while-loop (no hardware loop count): execute LB.LOCK immediately before the loop,
run it, and LB.UNLOCK after it. Lines of the loop that were already in the buffer before
LB.LOCK stay unlocked and may be replaced. Locking changes only ITCM reads, never cycle
counts.

Timing summary
==============

Latency *L* as defined in the timing chapter (a consumer at distance *d* stalls max(0, *L* -
*d*) cycles); every extension instruction occupies E1 for one cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Instructions
     - Slot
     - Latency
   * - custom-0 arithmetic and ACC.* into an accumulator
     - 1
     - *L* = 1 to the next custom-0 instruction reading that accumulator (forwarded in E2);
       flags *L* = 2
   * - ACC.EXT, ACC.EXT.P, MULHR.WQ, MULHRC.WQ, MULH.WQ (CMULR.HQ, CMULRJ.HQ, ACC.NORM,
       ACC.EXTV when built)
     - 1
     - GPR *L* = 2; flags *L* = 2
   * - exact-rule forms (xop 3), rounded Q31 x Q31 (xop 2); complex, dual-lane and ETSI
       forms (xop 1, 4, 5, when built)
     - 1
     - as custom-0 arithmetic: *L* = 1 to the next custom-0 instruction on the accumulator
       (either accumulator of a pair); flags *L* = 2 (both of a pair); one issue cycle each
   * - Q31 forms, DOT2, DOT4.BUU, SADA.BU, ACC.RND into an accumulator
     - 1
     - as custom-0 arithmetic: *L* = 1 to the next custom-0 instruction on that accumulator;
       one issue cycle each
   * - custom-1
     - 1
     - GPR and flags *L* = 1
   * - custom-2 (FGET included)
     - 0, 1
     - static flag *L* = 1; FGET waits on its register's flags as a predicate would
   * - PLW, PLH, PLXY
     - 0
     - GPR and flags *L* = 2; pointer update *L* = 1
   * - PSW, PSH
     - 0
     - pointer update *L* = 1; store-buffer rules of the base ISA
   * - PSET, MSET, BSET, LSET, PMODE, PGET
     - 0
     - *L* = 1
   * - LP.SETUP
     - 0
     - 3-cycle redirect
   * - LB.LOCK, LB.UNLOCK
     - 0
     - no stall
