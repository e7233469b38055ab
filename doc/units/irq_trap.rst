======================================
Interrupt controller and trap unit
======================================

Status: in this release. The interrupt controller (``od_irq_ctrl``, with ``od_irq_resolve``,
``od_irq_morph`` and ``od_irq_berr``) sits in ``od_top`` on ``irq_i``; its registers are reached by the
load-store unit in the core-local peripheral region. The trap unit is ``od_csr`` (CSRs, trap
entry and MRET), ``od_trap`` (interrupt entry, running level, tail-chaining, the overflow and
refill exceptions and the shadow-stack CSRs) and ``od_shadow_stack``, all under ``od_commit``
at W. The controller has the bus-error source, the handler table and the pending output;
in ``od_top`` its ``bus_err_i`` is tied low (the bus interface unit's failed-write pulse is
not connected yet, because the trap unit takes 6-bit source numbers and the bus-error source
is 64), and the trap unit does not yet use ``irq_handler_o`` or ``irq_handler_en_o`` and
gives the running level in its earlier 4-bit form (``od_top`` extends it, so a level-0
handler runs as if in thread mode until the trap unit gives the 5-bit level). Not in this
release: the machine software and timer interrupts (``mip.MSIP`` and ``mip.MTIP`` read 0),
the late re-vectoring of an entry under way, and the rules of the section "Decision timing"
below, which are the specification's and not yet the design's (known issues).

Function
========

Up to 64 external sources (``Cfg.irq_sources``), level or edge, and the internal bus-error
source, 16 priority levels, vectored
entry, preemption by a higher priority, tail-chaining, and priority morphing. The trap unit
takes exceptions precisely at W and interrupts at an instruction boundary at W, holds the CSRs
and the modes, and drives the shadow stack. The interrupt treatment addresses the worst-case
execution time concern of "Scalable DSP Core Architecture Addressing Compiler Requirements",
section 2.10, Real-Time Requirements: every path into and out of a handler has a fixed bound.

Interrupt controller
====================

The controller's own header and register map are the reference; the registers chapter copies
the map.

Sources
-------

Source numbers are 7 bits (``irq_id_o``, ``irq_ack_id_i``, ``irq_done_id_i``). Sources 0 to
``Cfg.irq_sources`` - 1 are the external inputs ``irq_i``; source 64 is the bus-error source
in every configuration (so its number, cause 96 and vector do not move between
configurations). The cause of source i is 32 + i (``mcause[6:0]``); in vectored mode its
``mtvec`` table word is at ``mtvec.BASE`` + 4 x (32 + i), 0x180 bytes above the base for the
bus-error source. On a tie of effective priorities the lower number wins, so the bus-error
source loses a tie to every external source.

Priority levels and the running level
-------------------------------------

Every source has an effective priority of 0 to 15, and all 16 levels are usable: level 0 is
the lowest level a source can have, not "never taken" (a source is kept from being taken by
its ``IE`` bit). The running level of the core, driven by the trap unit on ``cur_level_i``,
has one more state than the levels: thread mode, which is below level 0. It is 5 bits wide
(``IRQ_PRIO_W`` + 1):

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - ``cur_level_i``
     - Running level
   * - ``5'b0_xxxx``
     - thread mode: no handler is running; every level is above it ([3:0] are ignored; the
       trap unit drives 0)
   * - ``{1'b1, L}``
     - a handler of level L (0 to 15) is running

``irq_level_o`` stays 4 bits: the winner's effective priority L. The trap unit makes its
running level ``{1'b1, irq_level_o}`` at an entry or tail-chain, keeps that 5-bit value in
the shadow-stack frame of a preempted context, and gives it back on ``cur_level_i`` in the
W cycle of an interrupt return (``5'b0_0000`` when the return goes to thread code). A source
of level L beats the running level R when ``{1'b1, L} > R`` as unsigned 5-bit numbers: any
level beats thread mode, and inside a handler only a strictly higher level does. So a
level-0 source interrupts thread code, and a level-0 handler is preempted by levels 1 to 15
only.

Rules
-----

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Rule
   * - pending
     - level source (``TRIG`` = 0): follows its synchronized input; edge source (``TRIG`` =
       1): set by a rising synchronized input or a software set (``IPSET``, ``IP`` written
       with 1, or ``IC_SWI`` with SET = 1), cleared by the acknowledge of its entry or a
       software clear (``IPCLR``, ``IP`` written with 0, or ``IC_SWI`` with SET = 0); a
       rising edge wins over a clear in the same cycle
   * - software interrupt
     - ``IC_SWI`` names one source by number and sets or clears its pending bit in one store,
       with no read-modify-write of a banked vector. A software interrupt is an edge source
       that software raises this way (its ``irq_i`` line may be left low); it enters like any
       source, with cause 32 + source, its own priority and vector. The machine software
       interrupt of the privileged architecture (cause 3, ``mip.MSIP``) is not used
   * - effective priority
     - ``SRC_CFG.PRIO`` (0 to 15); with morphing (``MEN``, ``MPERIOD`` != 0) it moves by
       ``MSTEP`` towards ``MLIMIT`` every ``MPERIOD`` cycles while the source is pending,
       enabled and not active (raise: ``MDIR`` = 0, at most ``MLIMIT``, never down; lower:
       ``MDIR`` = 1, at least ``MLIMIT``, never up), and returns to ``PRIO`` on an
       acknowledge, a write of ``SRC_CFG`` or any cycle it is not waiting
   * - eligible
     - pending, enabled (``IE``) and not active, at any effective priority
   * - winner
     - highest effective priority among the eligible sources, the lowest number on a tie;
       resolved in a two-cycle pipeline from the pending state
   * - threshold
     - ``IC_CTRL.THRESH`` = 0: no threshold, every level passes; ``THRESH`` = t (1 to 15):
       only levels above t pass (levels 0 to t are held back). A threshold that holds back
       level 0 alone does not exist: clear the ``IE`` bits of the level-0 sources instead
   * - request
     - ``irq_valid_o``: a winner, ``IC_CTRL.EN`` = 1, its level passes the threshold and
       beats the running level (``cur_level_i``), and it was not acknowledged in the last
       two cycles
   * - active
     - set by the acknowledge (entry or tail-chain), cleared by the done of its handler; an
       active source is not presented again, even when pending
   * - bus-error source
     - pending while ``IC_BERR.FLAG`` = 1, like a level source on the flag: the acknowledge
       does not clear it, its handler clears it by writing 1 to ``IC_BERR``, and if it does
       not, the source is entered again after the return. Its enable is ``IC_BERR_CTRL.IE``,
       its priority and morphing ``SRC_CFG[64]``, its handler table entry ``SRC_VEC[64]``.
       ``bus_err_i`` is a one-cycle pulse per failed write from the bus interface unit, in the
       ``clk_i`` domain, with the write's address on ``bus_err_addr_i``. The pulse sets FLAG;
       ``IC_BERR_ADDR`` takes the address when FLAG is clear (or being cleared in that cycle),
       so it holds the first failing address since the last clear; an error in the cycle of a
       clear wins over the clear. ``IC_SWI`` and the banked vectors do not reach it
   * - pending output
     - ``irq_pending_o``, for ``mip.MEIP``: registered; high in cycle t + 1 when in cycle t a
       winner is presented that passes the threshold and beats the running level, that is
       the request condition of t without ``IC_CTRL.EN``. It is high exactly while some
       enabled, pending, not active source is above the running level and the threshold (the
       winner is the highest of them), one cycle after ``irq_valid_o`` would be, and, like
       the request, low in the two cycles after the acknowledge of the winner.
       ``IC_CTRL.EN`` = 0 does not clear it, so software can poll ``mip.MEIP`` with
       presentation off

Handler table (selective hardware vectoring)
--------------------------------------------

Each source has a handler table entry ``SRC_VEC[i]``: the address of its handler (bits
[31:2], so 4-byte aligned) and a hardware-vectoring enable ``HWV``, in the manner of the
selective hardware vectoring of the RISC-V core-local interrupt controller (CLIC), except
that the table is held in the controller's registers rather than in memory. The entry of the
winner is delivered with the request: ``irq_handler_o`` = ``{HANDLER, 2'b00}`` and
``irq_handler_en_o`` = ``HWV``, in the same cycle and with the same validity as
``irq_id_o``. The trap unit is meant to redirect fetch to ``irq_handler_o``, the handler's
own first instruction, when ``irq_handler_en_o`` = 1, and to the ``mtvec`` table otherwise;
the controller does not take part in that choice.

The entry leaves a flop with the winner: each candidate carries its entry through the selects
of the two resolution stages, next to its number and level, so the request keeps its
three-cycle latency and no adder or table lookup follows the winner flop. The table is 31
flops per source (2015 bits for the 65 sources of npu-control, below the limit above which arrays go to the RAM
macros), so it stays in flops and is read in parallel by the resolution; a RAM would need the
winner's number one cycle earlier than the resolution has it.

Unit synthesis of ``od_irq_ctrl`` at npu-control (Yosys with ABC at 2.5 ns on the ASAP7 RVT
slow-corner libraries, then OpenSTA in OpenROAD, a 2.5 ns clock, no placement and no wires;
indicative only, ``make synth`` not run): 33,018 cells, 4,534 um2 (53 % in 6,345 flops).
As mapped by ABC, the worst register-to-register path has -216 ps of slack: it runs through
the compare-and-select tree of the resolution, whose selects steer the whole 43-bit
candidate (valid, level, number, table entry) and are left at fanouts of 71 to 73 on the
smallest cells. After OpenROAD's ``repair_design`` (sizing to a fanout of 16) the same
netlist's worst path arrives at 1,960 ps, +485 ps of slack. The combinational path from
``cur_level_i`` to ``irq_valid_o`` takes 119 ps. Without the table entry in the candidate
the mapped controller had +1,041 ps. Two restructurings were tried and dropped: a compare tree
on a (valid, level, position) key with a final select by position came out slower (-545 ps
after sizing), and leaving the entry ungated by ``eligible`` gained 40 ps.

Latency: a source whose synchronized input rises in cycle c0 (for the bus-error source: whose
``bus_err_i`` pulse is in c0) is pending in c1, requested in c3, and shown on
``irq_pending_o`` in c4. A software set (``IPSET`` or ``IC_SWI`` store) acts in the cycle after the store's W
cycle, which is its c0.

Controller ports
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Port
     - Width
     - Meaning
   * - ``irq_i``
     - ``Cfg.irq_sources``
     - external sources, asynchronous, through ``od_sync``
   * - ``bus_err_i``, ``bus_err_addr_i``
     - 1, 32
     - failed write of the bus interface unit (one-cycle pulse) and its address
   * - ``reg_req_i``, ``reg_rsp_o``
     - struct
     - register port (``od_tcm_req_t`` / ``od_tcm_rsp_t``)
   * - ``irq_valid_o``
     - 1
     - request; combinational from ``cur_level_i`` only
   * - ``irq_id_o``
     - 7
     - winner's source number (registered)
   * - ``irq_level_o``
     - 4
     - winner's effective priority (registered)
   * - ``irq_handler_o``, ``irq_handler_en_o``
     - 32, 1
     - winner's ``SRC_VEC`` entry: handler address (bits [1:0] = 0) and ``HWV`` (registered)
   * - ``irq_pending_o``
     - 1
     - for ``mip.MEIP`` (registered)
   * - ``cur_level_i``
     - 5
     - running level: ``5'b0_0000`` thread mode, ``{1'b1, L}`` a handler of level L
   * - ``irq_ack_i``, ``irq_ack_id_i``
     - 1, 7
     - entry or tail-chain of ``irq_id_o``, only in a cycle with ``irq_valid_o``
   * - ``irq_done_i``, ``irq_done_id_i``
     - 1, 7
     - the handler of an active source returned

Trap unit: interrupt entry
==========================

The request is taken in a W cycle when all of these hold: ``irq_valid`` from the controller,
``mie.MEIE`` = 1, ``mstatus.MIE`` = 1 or the core in U mode, no exception, CSR, system
(ECALL, EBREAK, MRET, FENCE, FENCE.I) or loop-unit instruction in W (a WFI in W does not
prevent the entry: section "Sleep"), no handler trap state saved (``SAVED`` = 0: no
overflow, refill or handler exception being handled, section "Exceptions inside a handler"),
the first instruction of the previous entry has retired (or retires in this cycle), and an
instruction has retired since reset.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Stage at the entry
     - Rule (fixed)
   * - W
     - the instructions in W that retire in this cycle complete (results, stores committed
       to the store buffer, accumulators, flags, a loop end's count and back edge); the
       interrupt comes after them (``mepc`` = ``LPSTARTk`` after a loop end with iterations
       left). A CSR, system or loop-unit instruction in W (LP.SETUP, LB.LOCK, LB.UNLOCK)
       makes the entry wait one cycle
   * - E2
     - squashed and replayed after the return: a MAC in E2 does not accumulate, a load's data
       is dropped, a store's uncommitted buffer entry is removed
   * - E1
     - squashed and replayed: an iterating divide is killed (``od_div`` ``kill_i``); a load
       waiting on the store buffer or a bank grant is dropped
   * - D and the front end
     - flushed; fetch restarts at the vector
   * - store buffer
     - committed entries keep draining in the background; a committed store is never lost

``mepc`` is the next pc of the youngest instruction retiring in that cycle, or, with none,
of the last instruction retired (or the target of the last trap or return). Then, at the end
of the cycle: ``mcause`` = ``0x8000_0000 | (32 + source)``, ``MPIE`` = ``MIE``, ``MIE``
unchanged (a handler runs with interrupts enabled; only a higher level preempts it), ``MPP``
= mode, mode = M, ``mtval`` = 0; the shadow stack pushes a frame (loop registers included)
and both hardware loops become inactive (``lp_clear``: the E1 and front-end copies with the
entry's redirect, the architectural registers one cycle later, after the frame's DSP part is
captured; every loop register reads 0 in the handler); the running level becomes
the source's effective priority (``irq_level``) and the running source the source; the
controller is acknowledged (``irq_ack``, the source becomes active and, for an edge source,
not pending); fetch is redirected to ``mtvec.BASE + 4 x mcause[6:0]`` in vectored mode
(``mtvec.MODE`` = 1) or to ``mtvec.BASE`` in direct mode. Exceptions always enter at
``mtvec.BASE``.

With the shadow stack full, the entry raises the exception ``EXC_SHADOW_OVERFLOW`` (24)
instead, with ``mtval`` = 0 and ``mepc`` as above; the source is not acknowledged and stays
pending (shadow-stack chapter).

Running level and preemption
============================

The running level is thread mode (below level 0) in thread code and the entered source's
effective priority in a handler, in the 5-bit encoding of the controller section; the
controller presents only sources that beat it (and pass ``IC_CTRL.THRESH``), so a higher
source preempts a running handler at its next boundary, and an equal or lower one waits for
the return. The level and source of the preempted context are in its shadow-stack frame.

Exceptions inside a handler
===========================

Whether an MRET is an interrupt return is decided by the trap unit's own state, never by
``mcause`` (which software may write, and which an exception overwrites). The trap unit
holds:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Meaning
   * - running level
     - 0 in thread code, the handler's effective priority (never 0) in an interrupt handler
   * - ``SAVED``
     - the trap state of the running interrupt handler (``mepc``, ``mcause``, ``MPIE``,
       ``MPP``) is held in the trap unit's save register (``SH_SAVE``), because an exception
       (including the overflow and refill exceptions) was taken in that handler; read as
       ``SHSTAT.OVF`` (overflow or refill) or ``SHSTAT.HEXC`` (bit 10, any other exception)
   * - ``XNEST``
     - exceptions taken while ``SAVED`` = 1 whose MRET has not yet executed (0..15); read in
       ``SHSTAT[15:12]``

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event at W
     - Action
   * - synchronous exception, ``SAVED`` = 0, running level != 0
     - before the exception writes ``mepc``, ``mcause``, ``MPIE`` and ``MPP``, their values
       (the running handler's) are copied to ``SH_SAVE``; ``SAVED`` = ``HEXC`` = 1, ``XNEST`` = 0. Then
       the privileged specification's exception entry (``mepc``, ``mcause``, ``mtval``,
       ``MPIE`` = ``MIE``, ``MIE`` = 0, ``MPP`` = M, pc = ``mtvec.BASE``). The frame, the
       running level and source, the loops, the flags and the accumulators are untouched
   * - overflow or refill exception
     - the same save, with ``SHSTAT.OVF`` = 1 (and ``REFILL`` for a refill); ``HEXC`` = 0
   * - synchronous exception, ``SAVED`` = 1
     - the privileged specification's entry only: ``mepc``, ``mcause``, ``mtval``, ``MPIE``,
       ``MPP`` are overwritten (an exception handler that may itself trap saves them first,
       as on any RISC-V hart); ``XNEST`` + 1. Past 15 the count stays at 15 and the behaviour
       of the returns is the specification's limit: not defined
   * - synchronous exception, running level 0
     - the privileged specification's entry; no save (thread code)
   * - MRET, ``SAVED`` = 1, ``XNEST`` > 0
     - the privileged specification's MRET; ``XNEST`` - 1
   * - MRET, ``SAVED`` = 1, ``XNEST`` = 0
     - the privileged specification's MRET (pc = ``mepc``, ``MIE`` = ``MPIE``, mode =
       ``MPP``), then ``mepc``, ``mcause``, ``MPIE`` and ``MPP`` reloaded from ``SH_SAVE``;
       ``SAVED`` = ``OVF`` = ``HEXC`` = ``REFILL`` = 0. The handler continues with its own trap state
   * - MRET, ``SAVED`` = 0, running level != 0
     - interrupt return (next section)
   * - MRET, ``SAVED`` = 0, running level 0
     - the privileged specification's MRET

While ``SAVED`` = 1 no interrupt is taken: the exception handler runs to its MRET as with
``MIE`` = 0, and that time adds to the entry latency of a waiting source (software time,
outside the bound of the timing chapter). An ECALL, EBREAK, misaligned access that software
emulates or an access fault inside a handler at any nesting depth thus returns to the
handler with its ``mepc``, ``mcause``, ``MPIE`` and ``MPP`` intact, and the handler's own
MRET then pops its frame and lowers the level. An exception taken by the first instruction
of a handler (an exception during the entry: a fetch fault or an illegal instruction at the
vector) follows the same rule: the running level is already the handler's.

Return, tail-chaining, refill
=============================

MRET at W with the running level != 0 and ``SAVED`` = 0 is an interrupt return. In its
W cycle the trap unit gives the controller the level of the newest frame (the level being
returned to) as ``cur_level_i``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Case
     - Action at W
   * - return
     - no request beats the returned-to level, or ``mstatus.MPIE`` = 0 with ``MPP`` = M:
       MRET (pc = ``mepc``, ``MIE`` = ``MPIE``, mode = ``MPP``), then the newest frame is
       popped: ``mepc``, ``mcause``, ``MPIE``, ``MPP``, running level and source, loop
       registers, flags and accumulators restored (the loop registers into the architectural,
       E1 and front-end copies, with the MRET's redirect); the controller is told the handler
       is done (``irq_done``)
   * - tail-chain
     - a request beats the returned-to level (and ``MPIE`` = 1 or ``MPP`` = U): the MRET
       retires, the returning source is done and the new source acknowledged in the same
       cycle; no pop: the frame stays, its flags and accumulators are restored (the new
       handler starts from the interrupted context's state) and both hardware loops are made
       inactive as at an entry (the frame keeps the interrupted loops); ``mcause`` = the new
       cause, the level and source replaced, ``MIE`` = ``MPIE``; ``mepc``, ``MPIE``, ``MPP``
       unchanged;
       redirect to the new vector. The result equals an MRET followed at once by the entry
   * - refill
     - the stack is empty and ``SHSTAT.SPILLED`` > 0: the MRET does not execute; it traps with
       ``EXC_SHADOW_OVERFLOW``, ``mtval`` = 1, ``mepc`` = the MRET (shadow-stack chapter)
   * - return of the spill or refill handler, or of a handler exception
     - MRET while ``SAVED`` = 1 and ``XNEST`` = 0: MRET, then ``mepc``, ``mcause``,
       ``MPIE``, ``MPP`` are reloaded from ``SH_SAVE``; ``SAVED`` = ``OVF`` = 0; no pop
   * - exception return
     - running level 0, or ``XNEST`` > 0: RISC-V MRET, no frame

A source that becomes eligible after the MRET's W cycle enters normally after the return.

Sleep
=====

WFI (M mode; illegal in U mode) waits at W while no external interrupt is both pending and
enabled: it retires in the first W cycle with ``mip.MEIP`` = 1 and ``mie.MEIE`` = 1, whatever
``mstatus.MIE``, the running level and ``IC_CTRL.THRESH`` hold (the privileged
specification's wake-up condition). ``mip.MEIP`` is the controller's ``irq_pending_o``: an
eligible source (pending, ``IE`` set, not active, effective priority > 0) with
``IC_CTRL.EN`` = 1. A WFI that finds the condition false in W does not retire: it flushes
the younger instructions and is fetched again (a flush to its own pc), so it is back in W
every 6 cycles and nothing younger retires. ``od_commit`` drives ``sleeping_o`` from a flop
(set by the first waiting W cycle, cleared when the WFI retires or a trap or entry is
taken); ``od_core`` passes it to its ``sleeping_o``. While a sent-back WFI is on its way to
W no entry is taken, so the entry follows the WFI. A WFI in W does not block an entry: when the request is
taken in a cycle with WFI in W, WFI retires in that cycle and ``mepc`` = the pc after the
WFI. With the wake-up condition met and the interrupt not taken (``MIE`` = 0 in M mode, a
level at or below the running level or the threshold), WFI retires and execution continues
after it. A debug halt stops the issue of the re-fetched WFI, as of any instruction. Until the
controller's ``irq_pending_o`` is connected, ``od_core`` drives ``od_commit``'s
``irq_pending_i`` with the request ``irq_valid_i``, which is also masked by the running level
and the threshold: a source at or below either does not yet wake a WFI (known issue).

Forward progress
================

A divide (DIV, DIVU, REM, REMU) or an FDIV.S or FSQRT.S cancelled by an entry is replayed
after the return. So that it completes under any interrupt rate: after an MRET that pops a
frame, no entry is taken until the instruction at ``mepc`` (the first instruction of the
interrupted code) has retired or taken an exception; the entry may be taken in the cycle it
retires, after it. A tail-chain does not pop and is not affected. The bound this adds to the
entry latency (the longest instruction, a divide of 34 cycles) is in the timing chapter.

Decision timing
===============

The interrupt decision adds no logic to the core's critical path: the compare of the
controller's winner with the level of the newest frame (for the tail-chain of an MRET) is
made and registered every cycle before the MRET reaches W, and the vector is formed by
concatenation, ``{mtvec.BASE[31:9], code[6:0], 2'b00}``: in vectored mode ``mtvec.BASE``
must be 512-byte aligned (``mtvec[8:2]`` are ignored for the interrupt vector; exceptions
enter at ``mtvec.BASE`` as written). These rules are the specification's; the current design
adds ``4 x code`` to ``mtvec.BASE``, which gives the same address for every 512-byte
aligned table.

Register access
===============

The load-store unit routes aligned 32-bit loads and stores to ``Cfg.periph_base`` (64 KB)
to the controller's register port: a load requests in E1 and takes the data in E2 (the error
response of an unmapped offset is a load access fault); a store bypasses the store buffer and
writes from W when it commits (the register acts in the next cycle); a load waits in E1 while
an older peripheral store is in E2 or W, so it reads the written value. A byte or halfword
access to the region is a load or store access fault; a misaligned word access a misaligned
fault.

Interfaces
==========

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal (od_core)
     - Meaning
   * - ``irq_valid_i``, ``irq_id_i``, ``irq_level_i``
     - the controller's request of this cycle (combinational from ``irq_cur_level_o``)
   * - ``irq_cur_level_o``
     - running level; in the W cycle of an interrupt-return MRET, the newest frame's level
   * - ``irq_ack_o``, ``irq_ack_id_o``
     - entry or tail-chain of ``irq_id_i``, in a cycle with ``irq_valid_i``
   * - ``irq_done_o``, ``irq_done_id_o``
     - the running source's handler returned (pop or tail-chain)
   * - ``periph_req_o``, ``periph_rsp_i``
     - register port (``od_tcm_req_t`` / ``od_tcm_rsp_t``), to ``od_irq_ctrl``

Retirement port: the first instruction retired after an entry (or an overflow exception, or a
tail-chain) has ``intr`` = 1 with ``intr_cause`` = ``0x8000_0000 | (32 + source)`` and
``intr_level`` = the effective priority; after an exception ``intr`` = 1 with ``intr_cause`` =
0. The scoreboard gives these to the reference model, which takes the same interrupt (or the
same overflow) before that instruction.

Configuration
=============

``irq_sources`` (1..64), ``shadow_depth`` (1..15); fixed ``IRQ_PRIO_W`` = 4,
``IRQ_EXT_BASE`` = 32, the bus-error source number 64 and 7-bit source numbers.

Verification
============

Programs of ``make test`` (dv/tests/cases), every instruction compared with the reference
model: ``irq_periph`` (register access and faults), ``irq_vectored`` (vector per source),
``irq_nested`` (priorities, preemption, tail-chaining, morphing raising a waiting source over
a running handler, threshold), ``irq_shadow`` (shadow-stack save and restore, and a MAC
feeding a predicated instruction with the interrupt swept over the pair), ``irq_hwloop``
(interrupts swept over nested hardware loops, including the last instruction of the body
while the loop buffer refills after a mispredict in it; handlers running hardware loops with
no save, preemption inside a handler's loop, tail-chaining, spill and refill of the loop
words on sensor-hub), ``irq_overflow``
(overflow, spill, refill, and overflow while morphing raises a pending source), ``irq_random``
(level and edge sources driven by the interrupt agent on a fixed seed over a DSP workload),
``irq_latency`` (exact entry and return cycles; ``make bench`` reports them), ``irq_wfi``
(WFI with a source pending and masked by ``MIE`` = 0, and an entry that follows a WFI with
``mepc`` after it), ``irq_exc_nested`` (ECALL and an emulated misaligned load in handlers at
nesting depths 1 and 2, an exception by the first instruction of a handler; a known failure
until the reference model follows "Exceptions inside a handler"), ``irq_div_progress`` (a
divide and an FDIV.S under back-to-back entries, each retiring after at most two entries). Level sources
are driven only by the agent (software cannot set them).
