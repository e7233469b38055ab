===========
Branch file
===========

Status: implemented in this release and in the pipeline: ``od_flag_pipe`` (``rtl/core``) holds
the architectural flags (``od_branch_file``), forwards them to E1 and evaluates, for each
pipe, the predicate (``od_pred_eval``) and the compare, flag operation or FGET
(``od_flag_alu``). The dynamic flags are kept per register (Z, N, V of x1..x31 and of a0..a3)
and written by every register write, base ISA and debugger included; ``DSPXV`` and the
shadow-stack frame words 9 and 18 hold them for software and interrupts. Custom-2
instructions issue in either slot; every extension instruction is predicable. Lint and
elaboration are clean on both configurations; the directed programs (``dsp_pred``,
``dsp_corner``, ``dsp_simd2``, ``dsp_q31``, ``corner_mac_pred_irq``, ``dsp_regflags``,
``timing_flags``) are written for the per-register flags and pass only with a reference model
that follows the specification's branch-file section. The lane compares CMPL.cond.B and
CMPL.cond.H write the lane mask f4..f7 (``od_flag_alu``, one comparator per lane) that SEL.B
(SIMD ALU) reads; ``dsp_sel`` checks them and is a known failure until the reference model
implements them.

Function
========

Holds the static flags f0..f7 and, per register, the dynamic flags Z, N, V of the register's
latest write; computes compares, flag logic and FGET (custom-2); evaluates the predicate of
every extension instruction on the static flags or on the flags of its flag register (the
destination, else x[rs1]). Predicated execution driven by flags follows "Scalable DSP Core
Architecture Addressing Compiler Requirements", section 4.1.4, Predicated Execution using
Loop Flags, with the flags held in a separate register file; the flags are related to the
destination register as in section 4.4, HLL-Compiler Friendly Core Architecture, of that
document, so no instruction between a producer and its predicate can change the flags it tests.

Pipeline placement
==================

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - E1
     - ``od_pred_eval`` for each pipe. Static flags: the architectural ones overlaid by the
       writes of the W instructions and then of the E2 instructions, each stage in program
       order. Dynamic flags of the flag register: for a GPR, the architectural bits overlaid
       by the W producer of that register and then the E2 producer (the two instructions of
       a stage never write one register), with Z and N formed from the value the operand
       network forwards (five 32-bit zero detects on flops, shared by both pipes) and V from
       the producer's flag write; for an accumulator, the architectural bits overlaid by a
       MAC-unit write in W. ``od_flag_alu`` result for custom-2 (a static flag, or the
       lane mask f4..f7 of CMPL, forwarded with the static flags and given to the SIMD ALU
       for SEL.B); V of custom-1 results
   * - E2
     - nothing: the flag writes travel in the E2 register (``od_flag_wr_t``)
   * - W
     - V, Z, N of custom-0 (from the MAC unit's W register); the integer register-file write
       ports (both slots, the second destination of PLXY) and the debugger's port set Z, N of
       their register from the value written and V from the instruction; the accumulator and
       static flags are written for the retiring instructions in program order;
       ``DSPSTAT.SV`` accumulates every V; ``DSPFLAGS``, ``DSPXV`` and ``DSPSTAT`` (SV and RND)
       CSR read and write (through ``od_csr``)

Interfaces
==========

``od_flag_alu``: operation, operands, field values, the static flags and the flag register's
Z, N, V in; the flag value out. ``od_pred_eval``: predicate, static flags and the flag
register's Z, N, V in; enable out (reserved predicate gives 0; it is illegal in decode).
``od_branch_file``: the integer write ports (enable, address, data, V), per slot the
accumulator and static-flag writes with the program-order bit, the CSR port (DSPFLAGS, DSPXV,
DSPSTAT), the read outputs and the shadow-stack restore. ``od_flag_pipe``: per pipe the E1
predicate, flag register, operands and fields in, enable and flag value out; the E2 and W
producers as the operand network sees them (``od_ex_t``, the W results offered to
forwarding) and their flag writes (``od_flag_wr_t``: static flag index and value, V, the
accumulator written and its Z, N); the W retire strobes; the register-file write ports; the
CSR port; the frame state (``od_bf_save_t``).

A predicated-off instruction retires (it is reported on the retirement port with no
destination and no memory access) with no effect: no GPR, accumulator, flag, pointer or
memory write, no trap of its own (a pointer access through a misaligned pointer does not
fault), and no TCM request; its scoreboard and pairing behaviour are those of the executed
instruction, so its timing is the same.

State
=====

f0..f7; Z, N, V of x1..x31 (x0 reads Z = 1, N = 0, V = 0); Z, N, V of a0..a3; ``DSPSTAT.SV``;
``DSPSTAT.RND`` (2 bits, stored and read back, written only by a ``DSPSTAT`` write; no
instruction reads it and the shadow-stack frame does not hold it); every bit resets to 0. 116
flip-flops.

Hazards
=======

The scoreboard (decode and issue page) has one static-flag row and follows the registers for
the dynamic flags: a predicate or FGET on GPR xk waits while xk's row is busy (a load, MUL,
MAC-unit, CSR or FPU writer of xk whose value is not forwardable), so a register's flags are
ready exactly when its value is; a predicate or FGET on accumulator ak waits while a MAC-unit
instruction writing ak is in E1 (its flags are formed at W). Static flags are always ready for
the next instruction (compares, flag operations and FGET complete in E1). A CSR instruction in
E1 or E2 blocks every flag reader (it may write ``DSPFLAGS`` or ``DSPXV`` at W), so no flush is
needed. In a pair, the younger does not read a static flag the older writes nor the flags of a
register the older writes; the two never write the same static flag or register.

Standalone synthesis of ``od_flag_pipe`` (Yosys with abc on the ASAP7 RVT slow-corner
libraries, OpenSTA, no placement, indicative only): 2,846 cells with 114 flip-flops; from
the E1 registers (flag register, predicate) to the predicate enable 0.57 ns, from the E2
results 0.47 ns, to the lane mask of SEL.B 0.41 ns.

Measured: ``timing_pred_off`` (make test): predicated-off MAC2.HQ with PLXY, pointer load and
ACC.EXT have the timing of the executed ones; ``timing_q31``: MULHR.WQ to a predicate on V of
its destination one stall, SUBUS.B to a predicate on Z of its destination none. A compare
feeds the predicate of the next instruction with no stall (``dsp_pred``); a MAC's flags feed
an FGET or a predicate on its accumulator one cycle later (``dsp_corner``).

Configuration
=============

Fixed: ``NUM_SFLAGS`` = 8, ``NUM_ACC`` = 4, 31 integer registers with flags.
