===
FPU
===

Status: implemented and integrated in slot 1 of the pipeline (``od_fpu`` with
``od_fpu_fma``, ``od_fpu_divsqrt``, ``od_fpu_f2i``, ``od_fpu_misc``, ``od_fpu_round``); FP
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
     - E1: unpack, 24x24 multiply (partial products), exponent difference; E2: alignment and
       48-bit add, leading-zero count; W: normalization, rounding, flags, register write.
       Latency 3, one per cycle.
   * - FSGNJ*, FMIN, FMAX, FMV.X.W, FMV.W.X, FEQ, FLT, FLE, FCLASS
     - E1 (carried through E2 to W)
     - latency 3: every FPU result is delivered at W
   * - FCVT.W[U].S, FCVT.S.W[U]
     - E1, E2, W
     - latency 3 (FCVT.S.W[U] rounds in W, FCVT.W[U].S rounds in E2)
   * - FDIV.S, FSQRT.S
     - E1 (28 cycles), E2, W
     - radix-2 iteration: 1 set-up, 26 iterations, 1 hand-over (E1 in t..t+27), rounding in
       W at t+29; holds E1 like DIV, with the pair's slot-0 instruction waiting in E1 too;
       cancelled at once by an older mispredict in the same pair, by a flush at W or by an
       interrupt (replayed from the start)
   * - FLW, FSW (and C.FLW, C.FSW, C.FLWSP, C.FSWSP)
     - LSU, slot 0
     - load latency 2 (FLW data forwarded from the W register to an FP consumer in E1);
       FSW data is an E1 operand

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
move with the pipeline's, which never stall.

Rounding mode: a static mode is taken from the instruction; ``rm`` = 7 is replaced in E1 by
``frm``. Issue holds an FP instruction with ``rm`` = 7 in D while a CSR instruction on
``frm`` or ``fcsr`` is in E1, E2 or W, so the value read is the one in program order; with
``frm`` = 5, 6 or 7 the instruction is illegal (trap in D, no register or flag change).
Static modes 5 and 6 are illegal in decode. Instructions that do not round ignore ``frm``.

Flags: the FP instruction retiring in W ORs ``out_fflags_o`` into ``fflags`` at the end of
the cycle, in program order; a CSR instruction never shares W with it (it issues alone), so
a CSR read of ``fflags`` sees every older FP instruction's flags.

``mstatus.FS`` is not implemented: the FPU is always enabled, FS reads as 0 and writes to it
are ignored, in the RTL and in the reference model alike. The start-up code still sets FS,
so the same programs run on instruction-set simulators that implement it.

State
=====

f0..f31 (no reset of the data); the E2 and W stage registers; the divide/square-root
iteration registers.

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
