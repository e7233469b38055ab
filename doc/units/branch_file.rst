===========
Branch file
===========

Status: implemented in this release and in the pipeline: ``od_flag_pipe`` (``rtl/core``) holds
the architectural flags (``od_branch_file``), forwards them to E1 and evaluates, for each
pipe, the predicate (``od_pred_eval``) and the compare or flag operation (``od_flag_alu``).
Custom-2 instructions issue in either slot; every extension instruction is predicable.
Checked against the reference model at the top level (``dsp_pred``, ``dsp_corner``,
``dsp_smoke``, the ``dspcore`` random streams) and timed (``timing_pred_off``). The
shadow-stack port (``flags_o``, ``restore_i``) is wired but unused until the interrupt unit
lands.

Function
========

Holds the static flags f0..f7 and the dynamic flags Z, N, V; computes compares and flag
logic (custom-2); evaluates the predicate of every extension instruction. Predicated execution
driven by flags follows "Scalable DSP Core Architecture Addressing Compiler Requirements",
section 4.1.4, Predicated Execution using Loop Flags, with the flags held in a separate
register file.

Pipeline placement
==================

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - E1
     - ``od_pred_eval`` for each pipe on the flags seen by the instruction: the architectural
       flags overlaid by the writes of the W instructions and then of the E2 instructions,
       each stage in program order (the younger write wins); ``od_flag_alu`` result for
       custom-2; dynamic flags of E1 producers (custom-1, PGET) formed from the result
   * - E2
     - dynamic flags of pointer loads (formed from the load data on its way to W)
   * - W
     - dynamic flags of custom-0 (from the MAC unit's W register); the branch file is
       written for the retiring instructions in program order; ``DSPSTAT.SV`` accumulates V;
       ``DSPFLAGS`` and ``DSPSTAT`` CSR read and write (through ``od_csr``)

Interfaces
==========

``od_flag_alu``: operation, operands, field values and the static flags in; the flag value
out. ``od_pred_eval``: predicate and flags in; enable out (reserved predicate gives 0; it is
illegal in decode). ``od_branch_file``: two W write ports in program order, the CSR port and
the shadow-stack port. ``od_flag_pipe``: per pipe the E1 predicate, operands and fields in,
enable and flag value out; the branch-file writes of E2 and W (``od_flag_wr_t``: static flag
index and value, dynamic flags) with their program-order bits; the W retire strobes; the CSR
port.

A predicated-off instruction retires (it is reported on the retirement port with no
destination and no memory access) with no effect: no GPR, accumulator, flag, pointer or
memory write, no trap of its own (a pointer access through a misaligned pointer does not
fault), and no TCM request; its scoreboard and pairing behaviour are those of the executed
instruction, so its timing is the same.

State
=====

f0..f7, Z, N, V (reset 0); ``DSPSTAT.SV`` (reset 0).

Hazards
=======

The scoreboard has two flag rows: the static flags (read by predicates on f0..f7 and by FAND,
FOR, FXOR, FNOT) and the dynamic flags (read by predicates on Z, N, V). Static flags are always
ready for the next instruction (compares and flag operations complete in E1). The dynamic
flags of pointer loads and custom-0 instructions in E1 are late: a reader waits one cycle. A
CSR instruction in E1 or E2 blocks every flag reader (it may write ``DSPFLAGS`` at W), so no
flush is needed. In a pair, the younger does not read a flag class the older writes and the
two do not write the same static flag; both may write the dynamic flags (PLXY paired with
MAC2.HQ, as in the FIR inner loop), applied in program order.

Measured: ``timing_pred_off`` (make test): predicated-off MAC2.HQ with PLXY, pointer load and
ACC.EXT have the timing of the executed ones; a compare feeds the predicate of the next
instruction with no stall (``dsp_pred``); a MAC's flags feed it one cycle later
(``dsp_corner``).

Configuration
=============

Fixed: ``NUM_SFLAGS`` = 8.
