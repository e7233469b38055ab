===
FPU
===

Status: implemented and integrated in slot 1 of the pipeline (``od_fpu`` with
``od_fpu_fma``, ``od_fpu_norm``, ``od_fpu_divsqrt``, ``od_fpu_f2i``, ``od_fpu_misc``,
``od_fpu_round``); FP
register file, FP loads and stores, ``fflags``/``frm``/``fcsr`` with flag accrual in the core.
Checked by the FPU unit testbench and, at the top level, by the F programs and random F
streams against the reference model and QEMU (test plan).

Function
========

IEEE 754 single precision per the RISC-V F extension: all five rounding modes (RNE, RTZ, RDN,
RUP, RMM, and dynamic through ``frm``), subnormal inputs and outputs (no flush to zero), the
canonical NaN for every generated NaN, exception flags accrued in ``fflags``, no traps on FP
exceptions. The fused multiply-add rounds once.

Pipeline placement
==================

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Operations
     - Stages
     - Work
   * - FADD, FSUB, FMUL, FMADD, FMSUB, FNMADD, FNMSUB
     - E1, E2, W
     - E1: unpack, 24x24 multiply reduced to two carry-save vectors, exponent difference,
       addend alignment (and inversion for an effective subtraction); E2: one 3:2 compressor
       and one 79-bit adder with a leading-zero anticipator beside it; W: normalization
       shift with a one-bit correction, rounding, flags, register write. Latency 3, one per
       cycle (datapath below).
   * - FSGNJ*, FMIN, FMAX, FMV.X.W, FMV.W.X, FEQ, FLT, FLE, FCLASS
     - E1 (carried through E2 to W)
     - latency 3: every FPU result is delivered at W
   * - FCVT.W[U].S, FCVT.S.W[U]
     - E1, E2, W
     - latency 3 (FCVT.S.W[U]: the magnitude enters the adder's window in E1 and is
       normalized and rounded in W like a sum; FCVT.W[U].S rounds in E2)
   * - FDIV.S, FSQRT.S
     - E1 (28 cycles), E2, W
     - radix-2 iteration: 1 set-up, 26 iterations, 1 hand-over (E1 in t..t+27), rounding in
       W at t+29; holds E1 like DIV, with the pair's slot-0 instruction waiting in E1 too;
       cancelled at once by an older mispredict in the same pair (in its first E1 cycle,
       before the set-up); squashed by a flush at W or an interrupt, it leaves its operation
       in the unit, which completes it and holds the hand-over window with its tag for the
       replay (timing chapter, section "Divide cancel and replay"; section "Cancel and
       replay" below)
   * - FLW, FSW (and C.FLW, C.FSW, C.FLWSP, C.FSWSP)
     - LSU, slot 0
     - load latency 2 (FLW data forwarded from the W register to an FP consumer in E1);
       FSW data is an E1 operand

Multiply-add datapath
=====================

The datapath (``od_fpu_fma`` in E1 and E2, ``od_fpu_norm`` and ``od_fpu_round`` in W) works
on a 78-bit window: the 48-bit product at bits 50..3 (unit bit 49) and the addend's
significand placed at bits 77..54 and shifted right by the exponent difference, its bits
below the window collapsed into a sticky bit 0. No stage has two carry chains in series.

- E1: the 24 partial products of the 24x24 multiply pass a tree of 3:2 compressors (seven
  levels of full adders) and leave as two 48-bit carry-save vectors; beside it, the exponent
  sum, the exponent difference and the alignment shift of the addend, whose bits are
  inverted (with a sign bit) for an effective subtraction. FADD and FSUB take the operand
  itself as the product (b = 1.0), FMUL a zero addend. Special operands (NaN, infinity,
  invalid products) are decided here and bypass the datapath.
- E2: one 3:2 compressor merges the two product vectors and the addend into two 79-bit
  vectors, and one adder adds them with carry-in 0 and 1 (a compound adder: two sums from
  one carry network). An addition takes the first sum; a subtraction takes the second
  (product - addend) or, when it is negative, the inverted first (its magnitude), so no
  increment follows the adder. A leading-zero anticipator works on the adder's inputs in
  parallel: an indicator bit per position, then a leading-zero count; the predicted shift is
  exact or one position off either way, and is limited so that the exponent stays at or
  above 1 (a one is forced into the indicator at that position).
- W: the sum is shifted left by the predicted count into a window with one spare bit on
  top; the position of the leading one selects one of three alignments (one less, exact, one
  more unless the limit was reached) of significand, round, guard and sticky bits and the
  exponent; rounding adds the round-up bit to exponent and fraction in one increment, then
  overflow, underflow (tininess after rounding) and the result selection.

FCVT.S.W[U] and the FDIV.S/FSQRT.S result enter the same window in place of the E1 result
(zero product), so they share the adder, the normalization and the rounding.

Synthesized on its own (Yosys with ``read_slang``, ``synth -flatten``, ``abc -D 2500`` on the
ASAP7 RVT slow-corner libraries; OpenROAD ``report_checks`` at 2500 ps after
``repair_design`` with a fanout limit of 16, ports at 0 ps delay, no placement or wires:
indicative only), worst path per stage of ``od_fpu``:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Stage
     - Worst path (ps)
     - Path
   * - E1 (from the ports)
     - 1401
     - operand unpacking, exponent difference, alignment
   * - E2
     - 2256
     - 3:2 compressor, 79-bit adder, magnitude selection
   * - W (to ``out_result_o``)
     - 1725
     - normalization shift, alignment selection, sticky, rounding increment
   * - FDIV.S/FSQRT.S iteration
     - 1541
     - trial subtraction

``od_fpu_fma`` alone: E1 1283 ps, E2 2040 ps. The W figure ends at ``out_result_o``; the
core's register-file write and write-through follow it.

Interfaces
==========

FP register file: 32 x 32 bits (``od_regfile`` without the zero register), read in D for
both decoded instructions (rs1, rs2, rs3 each: 6 ports) with write-through from W, 2 write
ports at W (slot 0: FLW data; slot 1: FPU result). Integer results (compares, FCLASS.S,
FMV.X.W, FCVT.W[U].S) use the slot-1 integer write port; integer sources (FMV.W.X,
FCVT.S.W[U]) come through the integer forwarding network like any E1 operand.

Core interface (``od_core``): ``in_valid_i`` is the slot-1 FPU instruction in E1, held while
it is there; ``kill_i`` is the flush at W (trap, ``mret``, FENCE.I); ``kill_e1_i`` cancels the
E1 operation when the older instruction of its pair mispredicts, when interrupt injection
squashes E1 (the interrupt unit drives it), and keeps a pipelined operation in E1 while the
slot-0 partner holds E1; ``stall_i`` keeps a finished FDIV.S/FSQRT.S in its hand-over state
while the partner still holds E1 (the unit's E2 and W are empty then). The unit's E2 and W
move with the pipeline's, which never stall. ``retire_i`` is the retirement at W of an
FDIV.S or FSQRT.S (it drops the unit's held window, below).

Cancel and replay
=================

``od_fpu_divsqrt`` follows the integer divider's rule (integer pipes page, the same section
name): a tag (FSQRT.S or FDIV.S, ``rs1`` and ``rs2`` bit patterns; the rounding mode is
applied in W, so it is not part of the window) captured at every start; a kill detaches the
operation from E1 and the iteration runs on to the hand-over state, whose registers hold the
window until the next set-up or until the FDIV.S or FSQRT.S that took it retires. A divide in
E1 that finds a squashed operation (iterating, or in the hand-over state with its divide not
in E2 or W) compares the tag in its first cycle t without a set-up; in t+1 a match takes that
operation (hand-over in its own cycle, t+1 at the earliest), a miss sets up from the E1
operands (29). ``in_ready_o`` and ``done_o`` come from the unit's flops.

Rounding mode: a static mode is taken from the instruction; ``rm`` = 7 is replaced in E1 by
``frm``. Issue holds an FP instruction with ``rm`` = 7 in D while a CSR instruction on
``frm`` or ``fcsr`` is in E1, E2 or W, so the value read is the one in program order; with
``frm`` = 5, 6 or 7 the instruction is illegal (trap in D, no register or flag change).
Static modes 5 and 6 are illegal in decode. Instructions that do not round ignore ``frm``.

Flags: the FP instruction retiring in W ORs ``out_fflags_o`` into ``fflags`` at the end of
the cycle, in program order; a CSR instruction never shares W with it (it issues alone), so
a CSR read of ``fflags`` sees every older FP instruction's flags.

``mstatus.FS`` enables the FPU as the registers chapter states (reset 0: F instructions are
illegal while FS is Off); the start-up code sets it.

State
=====

f0..f31 (no reset of the data); the E2 registers (the carry-save product, the aligned
addend, exponent and signs) and the W registers (the 78-bit sum, the predicted shift and its
limit flag, exponent and signs); the divide/square-root iteration registers.

Hazards
=======

The FP class is in the scoreboard. Every FPU result (FP or integer destination) to its
consumer: 2 stalls at distance 1, 1 at distance 2 (the destination is busy while the
instruction is in E1 and E2). FLW to consumer: 1 stall at distance 1. FDIV/FSQRT are
define-in-use: nothing younger issues while they hold E1; a dependent issues 2 cycles after
the divide leaves E1. Two FPU instructions never pair (one FPU, slot 1). Measured by
``timing_fpu`` (timing chapter).

Configuration
=============

None.
