===================
Hardware-loop unit
===================

Status: implemented. ``rtl/hwloop/od_hwloop_pkg.sv`` (loop registers and the loop-end step),
``rtl/hwloop/od_hwloop_fetch.sv`` (front end, in ``od_fetch``) and ``rtl/hwloop/od_hwloop.sv``
(back end, in ``od_core``, with the save, clear and restore of the shadow stack). Tested by
the top-level programs listed below (``make test``).

Function
========

Two nested zero-overhead loops (loop 1 outer, loop 0 inner). The architectural rules are those
of the DSP extension chapter (hardware loops) as the reference model executes them; where this
page and that chapter differ, this page describes the implemented behaviour (see "Differences
from the DSP-extension chapter").

The loop-end step
=================

One function, evaluated in F1 (per fetch line, on the front end's speculative copy) and in E1
(per instruction, on the E1 copy), so that they agree by construction; W applies the E1
decisions (below). For the
instruction at ``pc``, loop 0 is checked first; an active loop (``LPCOUNTk`` != 0) whose
``LPENDk`` = ``pc`` decrements its count; if the count was above 1 the next instruction is at
``LPSTARTk`` (when the instruction would otherwise continue sequentially) and loop 1 is not
checked; if the count was 1 the loop ends and loop 1 is checked in the same step. Nested loops
sharing their last instruction therefore exit the inner loop and take the outer back edge in
one step.

Pipeline placement
==================

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - F1
     - ``od_hwloop_fetch`` holds a speculative copy of both loops. When the fetch line holds
       ``LPENDk`` of an active loop at or after the first fetched halfword, the loop-end step
       is applied to the loop ends of the line in address order, on the counts as they will be
       after the line now in F2; a back edge makes ``LPSTARTk`` the next F1 address, in place
       of the sequential line, so the back edge costs no fetch cycle. The same compare marks
       the halfwords of the line that are ``LPENDk`` of an active loop (``LPENDk`` itself,
       at or after the first fetched halfword, whether or not a back edge follows, also in a
       ``no_pred`` line), registered into F2 and given to the align unit with the line
   * - F2
     - the line is closed after the last instruction (its length read from the line data) and
       marked taken to ``LPSTARTk``, like a predicted-taken branch; the align unit then starts
       the next bundle at ``LPSTARTk``. The new speculative counts are kept when the line
       enters the fetch queue with its step. A predicted-taken BTB branch before the first loop
       end of the line wins over the back edge. The length of each loop's last instruction is
       recorded from the line data (kept over a redirect that restores the same ``LPENDk``).
       A 32-bit last instruction in the last halfword of a line: while its length is not yet
       recorded, the ``LPSTARTk`` fetch is dropped and the next sequential line fetched (one
       fetch cycle); once recorded, F1 takes the loop end at offset 0 of the next line, whose
       first halfword (the instruction's upper half) carries the mark, so the back edge is
       free. The ITCM data of F2 reaches only the queue and the F1 address register, never
       the F1 request
   * - E1
     - ``od_hwloop`` keeps an E1 copy of the loop registers that every instruction leaving E1
       steps. The back edge is resolved like a branch: the next pc of an instruction at the end
       of a body with iterations left is ``LPSTARTk``, compared with the front end's
       prediction (a mismatch is a mispredict, 3 cycles). LP.SETUP is checked here (an illegal
       set-up is marked to trap at W), written into the E1 copy, and always redirects to
       pc + 4, so the body is fetched with the new loop state
   * - W
     - the architectural ``LPSTARTk``, ``LPENDk``, ``LPCOUNTk`` and ``LBCTL``: LP.SETUP writes
       loop k when it commits; a committed instruction decrements the counts of the loops its
       E1 step decremented: the E1 step's decrement mask (one bit per loop) travels with the
       instruction in the E2 and W registers (``od_ex_t.lp_dec``), and W subtracts the
       committed instructions' decrements, one subtract per loop, with no loop-end compare.
       The E1 copy is exact in program order for every instruction that commits: anything
       that changes the loop registers at W (a CSR write of a loop register, an interrupt
       return) refetches or flushes the younger instructions and reloads the E1 copy. The
       one instruction whose E1 step saw other registers than its commit does is the one that
       makes that change: a CSR write of a loop register and an interrupt return commit alone
       and are stepped at W after their change, as the reference model orders them. An
       instruction the debugger injects (``w_inject_i``) takes no loop step (none in E1, no
       decrement and no step at W): its CSR write of a loop register or ``LBCTL`` commits as
       it retires, unstepped. CSR reads and writes of 0x804..0x80A and 0x80C; LB.LOCK and
       LB.UNLOCK. ``LBCTL`` (registers chapter): ``LOCK`` and ``NOFILL`` are flops here,
       given to the loop buffer as levels; a write with ``UNLOCK_ALL`` set drives the loop
       buffer's unlock-all pulse in its W cycle, as LB.UNLOCK does, and ``LOCK`` takes the
       write's bit 0 at the end of the cycle; ``UNLOCK_ALL`` reads 0 and ``LOCKED`` reads the
       loop buffer's registered count of locked lines (loop-buffer page). A CSR write of a
       loop register or ``LBCTL``, LB.LOCK and LB.UNLOCK refetch the next instruction
       (injected: the flush reloads the E1 and front-end copies with the written state, and
       the resume restarts fetch at the halted pc). Interrupt entry and return: see "Shadow
       stack" below

State and restore
=================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Content
   * - architectural ``LPSTARTk``, ``LPENDk``, ``LPCOUNTk``, ``LBCTL``
     - CSRs, updated at W; counts and ``LBCTL.LOCK`` and ``LBCTL.NOFILL`` reset to 0
   * - E1 copy
     - exact in program order: the state after every instruction that has left E1; on a
       flush from W it is reloaded with the architectural state after that cycle's commit
       (with 0 at an interrupt entry or tail-chain)
   * - count flags (E1 copy and architectural registers)
     - registered LPCOUNTk == 0, 1 and 2 beside each count. The loop-end decisions of a cycle
       (active, another iteration) use only these flags and the decrements already made in
       the cycle, never a decremented count; each cycle ends in one subtract per loop (the
       count minus the 0, 1 or 2 steps taken) and the flags of the result. The LP.SETUP
       checks in E1 take the operands directly: the nesting check compares pc + 4 and pc +
       offset with loop 1's bounds as one carry-save row and one carry chain each
   * - speculative copy (fetch)
     - reloaded with every redirect: after a flush from W with the architectural state of
       that cycle's commit (0 at an interrupt entry or tail-chain), after an E1 redirect with the E1 copy after the instructions that
       stay (the older instruction of the pair and, unless squashed, the younger). The loop
       ends in flight are thus never counted twice or lost

Because the E1 copy is exact and the back end resolves every back edge, a front-end
prediction that cannot be made (a straddling last instruction, a BTB branch taking priority)
costs cycles but never changes results.

Shadow stack
============

The shadow stack (shadow-stack page, frame words 3..8) saves and restores the loop registers,
and ``LBCTL.LOCK`` (frame word 9): an entry clears ``LOCK`` at the end of t + 1, after the
capture, and the return restores it. ``LBCTL.NOFILL`` and the loop buffer's contents are not
part of the frame: an entry, a tail-chain and a return leave them as they are.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Event (W cycle t)
     - Effect on the loop state
   * - interrupt entry
     - the instructions retiring in t step the loops as usual; the architectural registers
       after them are the frame's loop words (``arch_o``, captured by the shadow stack at the
       end of t + 1). ``irq_clear_i`` comes with the entry's flush: the E1 copy and the front
       end's speculative copy are loaded with 0 (both loops inactive) in t, so the handler is
       fetched and resolved without the interrupted loops; the architectural registers are
       cleared at the end of t + 1, a cycle in which nothing is in W. In the handler every
       loop register reads 0 and LP.SETUP of loop 0 is not checked against the interrupted
       loop 1
   * - tail-chain
     - as an entry: both loops inactive for the new handler (the frame keeps the interrupted
       context's loops); no capture
   * - interrupt return (pop)
     - ``irq_restore_i`` with the MRET's flush: the frame's loop registers replace the
       architectural ones before the MRET's own step (as the reference model executes it),
       and the result is loaded into the E1 copy and, with the redirect to ``mepc``, into the
       front end, so the interrupted body continues with its back edges predicted
   * - overflow or refill exception, other exceptions
     - no change: the loops stay active during the exception handler

Defined cases
=============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Implementation
   * - body of one instruction (n = 2)
     - the line holding it is fetched every cycle, closed after it; iterations issue back to
       back (``hwloop_basic``)
   * - last instruction 16-bit, at any halfword
     - the length is read from the F2 line; the back edge is free at every position
       (``hwloop_basic``)
   * - 32-bit last instruction straddling two lines
     - executes as the reference model defines (no trap): the front end fetches the second
       line sequentially and E1 resolves the back edge (a 3-cycle redirect plus one fetch cycle
       per iteration); place such bodies with ``.balign`` (``hwloop_basic``)
   * - ``LPENDk`` on the second halfword of a 32-bit instruction (``LPENDk`` inside the
       instruction rather than at its first halfword)
     - the instruction raises ``EXC_HWLOOP_SETUP`` (cause 25) at its own pc (``mepc`` and
       ``mtval`` its pc), precisely: it does not execute or step the loop and nothing after
       it retires. The align unit cuts it from the ``LPENDk`` halfword flag of fetch
       (``CUT_LOOP``, align-unit page), in every iteration including the one that exits,
       whatever the halfword at ``LPENDk`` reads as, in one fetch line or across two, from
       the ITCM, the loop buffer or AXI code (``fe_lpend_mid`` exercises it and still expects
       the earlier rules: test plan)
   * - nested loops sharing an end
     - one step exits loop 0 and takes loop 1's back edge (``hwloop_basic``,
       ``hwloop_random``)
   * - branch or mispredict inside the body
     - resolved in E1 as anywhere; the E1 redirect reloads the speculative counts from the E1
       copy, so the next back edge is predicted correctly (``hwloop_mispredict``,
       ``hwloop_random``)
   * - leaving the body early, calls from the body
     - the loop stays active until its count reaches 0 or software writes 0
       (``hwloop_mispredict``)
   * - exception inside the body
     - precise; a trapped last instruction does not step; the loops stay active in the handler
       (``hwloop_trap_body``)
   * - illegal LP.SETUP
     - trap cause 25, ``mtval`` = 0, no loop register written (``hwloop_setup_trap``)
   * - CSR read inside the body
     - at W, architectural: ``LPCOUNTk`` reads the iterations left including the current one
       (``hwloop_csr``)
   * - CSR write of a loop register
     - at W, applied before the instruction's own step, then refetch (``hwloop_csr``); a
       write injected by the debugger is applied with no step
   * - interrupt inside the body, on the last instruction while the loop buffer refills after
       a mispredict
     - loop registers pushed, both loops inactive in the handler, restored by the MRET;
       ``mepc`` = ``LPSTARTk`` after a committed last instruction with iterations left
       (``irq_hwloop``: the entry point swept over nested loops whose body holds a
       mispredicted branch, after the body's lines were evicted from the loop buffer; both
       entry before and after the last instruction are required; handlers run hardware loops
       with no save, nest, tail-chain, and on sensor-hub spill and refill the loop words)

Differences from the DSP-extension chapter
==========================================

The scoreboard checks every instruction against the reference model, so the implementation
follows the model where the chapter says more:

* set-up checks are those of the model: count = 0, n < 2, and loop 0 set up while loop 1 is
  active with the new body not inside loop 1's body. The chapter's further rules (loop 1 set up
  while loop 0 is active, an LP.SETUP inside its own active loop's body or at an active
  ``LPENDk``) do not trap;
* a 32-bit last instruction at halfword 3 of a line executes (no ``EXC_HWLOOP_SETUP``);
* a branch, jump, system instruction, LP.SETUP or loop-CSR write as the last instruction
  executes; it steps the loop when it commits, and a taken branch or jump there goes to its
  target, not to ``LPSTARTk``;
* a predicated-off LP.SETUP writes nothing and redirects like an executed one (same timing).

Timing
======

LP.SETUP: 3 cycles (its E1 redirect); back edge: 0 cycles in every iteration, the first
included; exit: 0 cycles; the shared-end step of nested loops (inner exit and outer back edge):
0 cycles. Measured by ``timing_hwloop`` (``make test``); see the timing chapter. A loop-buffer
miss costs no cycle (``lb_itcm_reads``).

Synthesis
=========

``od_hwloop`` synthesized on its own at npu-control (Yosys with ``read_slang``, ABC mapping to
the ASAP7 RVT slow-corner libraries, OpenSTA at 2.5 ns before placement, ideal clock, no wires,
input delays of 200 ps, 1.5 ns on the late ``redirect_i`` and ``issue_count_i``, output delays
of 500 ps; indicative only): area 488 um2 (552 um2 when W stepped every committed instruction),
worst path +298 ps slack, from the E1 pc through the LP.SETUP adders to ``restore_o``.
With ``syn/unit_timing.sh`` (inputs and outputs at 0 ps), before and after ``LBCTL.NOFILL``,
``UNLOCK_ALL`` and ``LOCKED``: worst register path +1,018 ps and +1,068 ps slack; the CSR read
(``csr_addr_i`` to ``csr_rdata_o``) 365 ps and 348 ps, ``lb_locked_i`` to ``csr_rdata_o``
92 ps, ``csr_we_i`` to ``lb_unlock_all_o`` 341 ps.

Configuration
=============

Fixed: ``NUM_HWLOOPS`` = 2.
