================
Decode and issue
================

Status: in this release (``rtl/core``: ``od_rvc_expander``, ``od_decoder``, ``od_issue``,
``od_regfile``, instanced in the D stage module ``od_stage_d`` with the E1 registers); every
decoded instruction class issues to its unit.

Function
========

Decodes two instructions per cycle (RV32IMFC, Zicsr, the DSP extension), reads the register
file, applies the pairing rules and the scoreboard, and issues 0, 1 or 2 instructions into the
two pipes, returning the count to the align unit in the same cycle.

Pipeline placement
==================

D. The register file is read in D with write-through from W; forwarding muxes sit at the
start of E1. ``od_stage_d`` also holds the E1 registers (``od_e1_t`` per pipe): the decoded
instruction, the operands (re-captured from the forwarding network while E1 stalls), the D
exception, and the branch values formed in D for each slot before the pipe selection: the
sequential pc (pc + 2/4), the taken target pc + imm, the predicted next pc and its compares
with both targets (integer pipes page, branch resolution). The debugger's register port is
the last read and write port of the integer register file; the W ports come first.

Interfaces
==========

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Interface
     - Protocol
   * - ``od_rvc_expander``
     - 16-bit in, 32-bit and illegal out; combinational
   * - ``od_decoder``
     - ``od_fetch_instr_t`` in, ``od_decoded_t`` out; combinational; ``rd_we`` = 0 for x0;
       ``fetch_fault`` forces ``UNIT_NONE``; ``pred`` = ``PRED_ALWAYS`` for the base ISA;
       the groups are decoded inside it by ``od_decoder_base`` (RV32IMF, Zicsr, fences,
       privileged) and ``od_decoder_dsp`` (custom-0 to custom-3), one decoded instruction per
       group, selected by the major opcode
   * - ``od_regfile``
     - 4 read ports, 3 write ports (two pipes and the second destination of PLXY), and one
       read and one write port of the debugger; write-through, x0 reads 0, no reset of the
       data
   * - ``od_issue``
     - decoded pair, E1 stall, D squash and scoreboard writers in; issue per pipe,
       program-order bit, ``issue_count`` and the reasons for the event counters out

Pairing
=======

The rules of the architecture chapter. In addition: a DIV (later FDIV, FSQRT) pairs only as
the older instruction; an instruction that traps in D goes to pipe 0 and issues alone; the
older instruction may take either pipe.

Scoreboard
==========

One row per register of each class: 32 integer, 32 FP, 4 accumulators, the static flags and
the flags of the 4 accumulators. A row is busy while an instruction in E1 or E2 will write it
with a result not yet forwardable to an E1 consumer in the next cycle (loads and MUL in E1;
results that reach only the register file, such as CSR reads).

Flag scoreboard. The decoder names each instruction's flag register (``freg_acc``, ``freg``:
its GPR or accumulator destination, else x[rs1]; FGET's is the register it reads). An
instruction with a dynamic predicate (Z, N, V, !Z, !N, !V) or an FGET reads the flags of that
register: for GPR xk it waits exactly while xk's integer row is busy, since the flags of xk
are forwarded with its value (branch-file page); for accumulator ak it waits while a MAC-unit
instruction writing ak is in E1 (accumulator-flag row; the flags are formed at W, *L* = 2,
while the accumulator value itself is forwarded in E2). A predicate on a static flag or a
static-flag operand (FAND, FOR, FXOR, FNOT) waits only for a CSR instruction in E1 or E2,
which blocks every flag reader (it may write ``DSPFLAGS`` or ``DSPXV`` at W). In a pair the
younger may not read the flags of a register or the static flag the older writes (SEL.B
reads the lane mask f4..f7); the two never write one register or one static flag (pairing
rule; CMPL writes all of f4..f7), so each register's flags have at most one writer per
stage. Store-buffer space: a store issues only when an entry is free,
counting a store in E1. FENCE and FENCE.I issue only when the store buffer is empty and E1
holds no store.

Hazards
=======

In-order issue: if the older instruction cannot issue, neither does. Issue count is 0 while
E1 stalls or D is squashed (the cycle after a redirect); both come from flops (pipeline
control page). An E1 redirect in the same cycle does not reach the issue count: it clears
the E1 valid bits of what D issues. An instruction that the align unit cuts (``cut`` of
``od_fetch_instr_t``: a cutting prediction on its first halfword, or ``LPENDk`` of an active
loop on the second halfword of a 32-bit instruction; align unit page) is not decoded: with
``CUT_PRED`` it issues alone from slot 0 and, in its issue cycle, D redirects to its own pc
with prediction suppressed (it does not enter E1; pipeline-control page); with ``CUT_LOOP``
it takes the hardware-loop set-up exception (mtval its pc).
``od_issue`` also reports why the older instruction did not issue (store buffer full, load
result, multiply or MAC result, other rules, pairing refused, D empty) for the event
counters.

Configuration
=============

None beyond ``Cfg.sb_entries`` for the store-space check.
