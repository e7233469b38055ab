============
Shadow stack
============

Status: in this release (``od_shadow_stack`` under ``od_trap``), with the CSRs ``SHSTAT``,
``SHWSEL`` and ``SHWDATA`` and the spill and refill handler of the software driver
(``sw/include/od_irq.h``, ``OD_SHADOW_SPILL_HANDLER``). The frame holds the trap state, the
hardware-loop registers, the branch file and the accumulators; an entry makes both hardware
loops inactive, so a handler may run hardware loops with no save prologue.

Function
========

On an interrupt entry the shadow stack saves the state that a handler would otherwise need a
save prologue for and that a two-stage execute could leave inconsistent: the trap state of the
interrupted context (``mepc``, ``mcause``, ``MPIE``, ``MPP``, running level and source), the
loop registers and ``LBCTL.LOCK``, the branch file (static flags, Z, N, V of each
accumulator, DSPSTAT.SV and V of each integer register) and the four
accumulators. A handler may change all of them without saving; the interrupt return restores
them. Depth ``Cfg.shadow_depth`` (4 in npu-control, 2 in sensor-hub); deeper nesting is
spilled to memory by software. Integer and FP registers, pointer registers, ``fcsr`` and
``mstatus.FS`` are not saved: the frame holds no FP state (a handler that uses them saves
them; programmer's model, FP state). A synchronous exception inside a handler does not use
the stack: the trap unit keeps the handler's trap state in ``SH_SAVE`` (trap unit page,
exceptions inside a handler).

Frame
=====

Nineteen 32-bit words, as the window ``SHWDATA`` shows them:

.. list-table::
   :header-rows: 1
   :widths: 10 34 56

   * - Word
     - Content
     - Notes
   * - 0
     - ``mepc``
     - of the interrupted context (the value before the entry)
   * - 1
     - ``mcause``
     - before the entry
   * - 2
     - [0] MPIE, [2:1] MPP, [8:4] level, [15:9] source; [3] reserved (reads 0, a write is
       ignored)
     - ``mstatus`` fields before the entry; a write of MPP other than 3 stores U. The
       running level of the interrupted context in its 5-bit form
       (``5'b0_0000`` thread mode, ``{1, L}`` a handler of level L) and its source (7 bits)
   * - 3, 4, 5
     - ``LPSTART0``, ``LPEND0``, ``LPCOUNT0``
     - the interrupted context's loop 0, after the commits of the entry cycle; bit 0 of the
       two addresses reads 0 and is dropped on a write
   * - 6, 7, 8
     - ``LPSTART1``, ``LPEND1``, ``LPCOUNT1``
     - the same for loop 1
   * - 9
     - [7:0] f0..f7, [19:8] Z, N, V of a0..a3 ([8 + 3k] Z, [9 + 3k] N, [10 + 3k] V of ak),
       [20] SV, [21] LBCTL.LOCK
     - ``DSPFLAGS`` layout, with ``DSPSTAT.SV`` in bit 20 and the interrupted context's
       loop-buffer lock-on-fill bit (``LBCTL[0]``) in bit 21
   * - 10..17
     - a0[31:0], a0[39:32], a1[31:0], a1[39:32], a2[31:0], a2[39:32], a3[31:0], a3[39:32]
     - accumulators; the high words hold 8 bits (zero-extended on read)
   * - 18
     - [31:1] V of x31..x1, [0] reads 0
     - ``DSPXV`` layout: the saturation flags of the integer registers (their Z and N follow
       the register values, which the frame does not hold)

Operation
=========

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operation
     - Effect
   * - push (entry)
     - in the W cycle t of the entry the trap part (words 0..2) is written from the live
       CSRs; in t + 1, when the commits of t are architectural and no instruction is in E2 or
       W, the DSP part (words 3..18) is captured from the architectural loop registers,
       ``LBCTL``, the branch file and the accumulators; DEPTH + 1. Both hardware loops are
       inactive in the handler: the front-end and E1 copies of the loop registers are loaded
       with 0 by the entry's redirect, the architectural registers and ``LBCTL.LOCK`` at the
       end of t + 1, after the capture; every loop register and ``LBCTL.LOCK`` then read 0
       until the handler sets a loop up (a handler's loops are not locked into the loop buffer
       unless it sets ``LBCTL.LOCK`` itself). ``LBCTL.NOFILL`` is not in the frame: an entry
       and a return leave it as it is
   * - pop (interrupt return)
     - in the MRET's W cycle the newest frame restores ``mepc``, ``mcause``, ``MPIE``,
       ``MPP`` (after the MRET's own update), the running level and source, the loop
       registers (architectural, E1 and front-end copies, with the MRET's redirect) and
       ``LBCTL.LOCK``, the
       branch file and the accumulators (``acc_restore_i``) at the end of the cycle; DEPTH - 1
   * - tail-chain
     - the newest frame's flags and accumulators are restored, the frame stays with the
       interrupted context's loop registers and ``LBCTL.LOCK``, and both loops are made
       inactive and ``LBCTL.LOCK`` cleared again for the new handler (as at an entry)
   * - re-vector (late arrival)
     - no push and no restore: the frame of the entry under way stays (trap unit page, late
       arrival)
   * - overflow
     - an entry at DEPTH = CAPACITY raises ``EXC_SHADOW_OVERFLOW`` (``mtval`` = 0) instead of
       pushing; the interrupt stays pending. Before the exception writes ``mepc``,
       ``mcause``, ``MPIE`` and ``MPP``, their live values (the running handler's) are saved
       in the trap unit (``SH_SAVE``); ``SAVED`` = ``OVF`` = 1 (``HEXC`` = 0), ``REFILL`` = 0
   * - refill
     - an interrupt-return MRET at DEPTH = 0 with ``SPILLED`` > 0 traps with
       ``EXC_SHADOW_OVERFLOW`` (``mtval`` = 1, ``mepc`` = the MRET) with the same save;
       ``OVF`` = 1, ``REFILL`` = 1
   * - MRET with ``SAVED`` = 1 and ``XNEST`` = 0
     - the return of the spill or refill handler (or of an exception taken in a handler):
       RISC-V MRET, then the saved ``mepc``, ``mcause``, ``MPIE``, ``MPP`` are reloaded;
       ``SAVED`` = ``OVF`` = ``REFILL`` = 0; no pop

Software spill and refill
=========================

Both run in the exception handler (``mtvec.BASE``, ``MIE`` = 0) for ``mcause`` = 24; no
interrupt is taken before its MRET (``SAVED`` = 1), and an exception it takes follows the
privileged specification (``XNEST`` + 1: it overwrites ``mepc``, which the spill handler
must then have saved).

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Case
     - Sequence
   * - spill (``REFILL`` = 0)
     - for w = 0..18: write w to ``SHWSEL``, read ``SHWDATA`` (word w of the oldest frame)
       and store it on a software stack of frames; write ``SHSTAT`` with [31:30] = 1 (DROP:
       the oldest frame is removed, the others move down, DEPTH - 1, SPILLED + 1); MRET. The
       still-pending interrupt is then taken with a free frame, or a higher one if morphing
       or a new request raised it meanwhile
   * - refill (``REFILL`` = 1)
     - write ``SHSTAT`` with [31:30] = 2 (INSERT: a zero frame is added below the oldest,
       DEPTH + 1, SPILLED - 1); for w = 0..18: load word w of the newest spilled frame from
       the software stack, write w to ``SHWSEL`` and the word to ``SHWDATA`` (written into
       the oldest frame); pop it from the software stack; MRET. It returns to the
       interrupted MRET, which now pops the refilled frame

The hardware holds the newest frames; the software stack holds older ones, newest on top
(last in, first out). DROP with DEPTH = 0, INSERT with DEPTH = CAPACITY or SPILLED = 0, and a
window write with DEPTH = 0 do nothing; SPILLED stops at 255. ``OD_SHADOW_SPILL_HANDLER``
implements both cases with four integer registers saved in a save area that ``mscratch``
points to (``OD_SHADOW_SPILL_INIT``).

Hazards
=======

The push takes the trap part in the W cycle of the entry, after that cycle's commits, and the
DSP part one cycle later, so a MAC or flag write retiring in the entry cycle is in the frame
and one in E2 is replayed after the return; likewise a loop end retiring in the entry cycle
has decremented the saved count (``mepc`` is then ``LPSTARTk``), and one in E2 steps after the
return. The hardware-loop unit clears its architectural registers only in t + 1, when nothing
is in W (the entry flushed E2 and E1), so no commit is lost; its E1 and front-end copies are
cleared in t, so no handler instruction is fetched or resolved with the interrupted loops. The
pop restores in the MRET's W cycle; the first instruction of the interrupted code reaches E1
four cycles later, with the restored loop state in every copy. A source whose handler is
active (running or preempted, or spilled) does not advance its morph counter.

Morphing continues while the spill handler runs. When it returns, the winner is resolved with
the effective priorities of that cycle: if morphing has raised another pending source above
the one that caused the overflow, the raised source is taken first (and may overflow again,
which repeats the spill); ``irq_overflow`` checks this case.

Configuration
=============

``shadow_depth`` (1..15).

Verification
============

``irq_shadow`` (handlers clobbering accumulators, flags and DSPSTAT; nested), ``irq_overflow``
(spill and refill on both configurations, overflow while morphing raises a pending source),
``irq_random`` (random nesting), ``irq_hwloop`` (interrupts swept over nested hardware loops,
on the last instruction of the body while the loop buffer refills after a mispredict in it;
handlers that run hardware loops with no save, preempted inside their own loops, a
tail-chain from a handler that left a loop active, and on sensor-hub the interrupted loops
spilled and refilled through words 3..8); ``make test``, every instruction compared with the
reference model, which holds the same frames.
