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
custom-2 and predication of every extension instruction (branch file, either pipe), and the
custom-3 pointer instructions (pointer set-up, PGET, PLW, PLH, PSW, PSH, PLXY; AGU in pipe 0)
execute and are checked against the reference model instruction by instruction; the CSRs
``DSPSTAT`` and ``DSPFLAGS`` are implemented. The hardware-loop unit and the loop buffer are
not built yet: LP.SETUP, LB.LOCK, LB.UNLOCK and the CSRs ``LPSTARTk``, ``LPENDk``,
``LPCOUNTk`` and ``LBCTL`` raise an illegal-instruction exception (the reference model
implements them; the tests that use them are known failures until the loop unit lands).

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

Predication
===========

Every extension instruction carries a predicate in [31:28] (``od_pred_e``). The predicate is
evaluated in E1 with the branch-file values forwarded from older instructions.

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
     - Z = 1, N = 1, V = 1
   * - 12, 13, 14
     - ``PRED_NZ``, ``PRED_NN``, ``PRED_NV``
     - Z = 0, N = 0, V = 0
   * - 15
     - ``PRED_RSVD``
     - never: illegal instruction

A predicated-off instruction retires (it counts in ``minstret``, appears on ``rvfi_o`` with
``rd_addr`` = 0 and no memory mask) with no side effect at all: no GPR, accumulator, flag,
pointer, memory, loop-register or loop-buffer change. It raises no exception except those
decided before E1 (illegal instruction, instruction access
fault, the loop-end rules of the hardware loops). Its timing is identical to the
executed case: the predicate never changes issue, stalls or latency. Base-ISA instructions are
not predicated (``PRED_ALWAYS``).

Branch file
===========

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Flag
     - Definition
   * - f0..f7 (static)
     - written only by custom-2 instructions and by ``DSPFLAGS`` writes
   * - Z
     - result = 0 (GPR result: 32 bits; accumulator result: 40 bits)
   * - N
     - result sign: bit 31 of a GPR result, bit 39 of an accumulator result
   * - V
     - the instruction saturated or clamped (any lane); 0 for non-saturating forms
   * - ``DSPSTAT.SV``
     - sticky OR of every V written; cleared only by a CSR write

Z, N and V are written together by every executed extension instruction that writes a GPR or
an accumulator (custom-0, custom-1, PGET, PLW, PLH, PLXY). For PLXY the flags describe the X
data. Compares and flag operations (custom-2) and base-ISA instructions leave Z, N, V
unchanged. A flag written in E1 (custom-1, custom-2, PGET) is usable by the next
instruction's predicate with no stall; a flag written in E2 (custom-0, loads) costs one stall
at distance 1 (timing chapter). The branch file is read and written as a whole through
``DSPFLAGS`` and is saved in a shadow-stack frame on interrupt entry.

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

``rd[1:0]`` names the destination accumulator (``rd[4:2]`` = 0), except for ACC.EXT where
``rd`` is a GPR. Products are exact: ``p0 = sext(rs1.h0) * sext(rs2.h0)``, ``p1 =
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
     - 6, 7
     - reserved
     - illegal
   * - 011
     - fmt
     - ACC.EXT
     - GPR rd = extract(a[rs2-field[1:0]]), below
   * - 1xx
     - any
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
     - reserved
     - illegal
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
     - 4..7
     - reserved
     - illegal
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
     - 4..7
     - reserved
     - illegal
   * - 110, 111
     - any
     - reserved
     - illegal

A saturating left shift clamps a lane whose shifted value does not fit the lane to the
maximum or minimum of the lane's sign (section 2.2, Saturation, of the reference document).

custom-2: branch file
=====================

Either slot, one cycle. ``fd`` = rd[2:0] (rd[4:3] = 0). Compares and flag operations do not
change Z, N, V. Predicated off, the destination flag keeps its value.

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
   * - 011..111
     - any
     - reserved
     - illegal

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
     - X word load via p[rs1-field[1:0]] (p0..p3) into rd; Y word load via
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
     - PGET rd, pN
     - GPR rd = p[rs1-field[2:0]]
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

A PSET, MSET, BSET, LSET, PMODE is visible to the next instruction with no stall. Alignment
and access rules are those of LW, LH, SW, SH (misaligned: cause 4 or 6). For a dual load the
two halves are checked X first; if either faults, neither register nor pointer is written.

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
     - o = p - b; bits [k-1:0] of o and of m are added with the carry propagating from bit
       k-1 downwards (reversed carry), k = log2(l) with l rounded down to a power of two; the
       carry out of bit 0 is discarded; bits k and above of o are kept; p = b + o. l = 0
       behaves as linear; l = 1 leaves p unchanged.
   * - 3
     - not stored (PMODE writes 0)

All updates take no extra cycle: the AGU computes the address and the updated pointer in E1,
and the next instruction sees the new pointer. The pointer is committed at W; a squashed or
trapped instruction leaves it unchanged. These modes follow section 2.6, Addressing Modes
(register indirect with pre/post modification, indexing, modulo and bit reversal), of the
reference document; unlike the aligned circular buffers discussed there, the base here is
programmable with any alignment.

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

Bit-reversed: an 8-point buffer of words at b3 = ``0x8010_0200``, l3 = 32 (k = 5), m3 = 16
(half the buffer), mode 2, p3 = b3. Post-modify loads visit offsets 0, 16, 8, 24, 4, 20, 12,
28: word indices 0, 4, 2, 6, 1, 5, 3, 7, the bit-reversed order of an 8-point FFT. The carry
also runs through the two bits below the word, so a ninth step gives offset 2: software
reloads p3 for each pass.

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
       bits [2:1] = 3) executes correctly, but the front end cannot take the back edge from
       that line: each back edge costs a mispredict (3 cycles). Place such bodies with
       ``.balign`` to keep the back edge free.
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
     - same bits by CSR (``LOCK``, ``UNLOCK_ALL``, ``NOFILL``)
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
   * - ACC.EXT
     - 1
     - GPR *L* = 2; flags *L* = 2
   * - custom-1
     - 1
     - GPR and flags *L* = 1
   * - custom-2
     - 0, 1
     - flag *L* = 1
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
