======================================
Interrupt controller and trap unit
======================================

Status: in this release. The interrupt controller (``od_irq_ctrl``, with ``od_irq_resolve``,
``od_irq_morph`` and ``od_irq_berr``) sits in ``od_top`` on ``irq_i``, with ``bus_err_i`` and
``bus_err_addr_i`` from the bus interface unit's failed-write event; its registers are reached
by the load-store unit in the core-local peripheral region. The trap unit is ``od_csr`` (CSRs,
trap entry and MRET), ``od_trap`` (interrupt entry, late arrival, running level,
tail-chaining, the overflow and refill exceptions and the shadow-stack CSRs) and
``od_shadow_stack``, all under ``od_commit`` at W. The trap unit takes 7-bit source numbers,
gives the 5-bit running level and vectors through the handler table. Not in this release: the
machine software and timer interrupts (``mip.MSIP`` and ``mip.MTIP`` read 0). Late arrival,
the entry before a CSR, FENCE or loop-unit instruction, the WFI hold, hardware vectoring
through the handler table and the bus-error source at the top level are built and run under the programs of ``make test``, but have no
directed top-level program of their own yet, and the reference model does not yet follow
every one of them (known issues).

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
     - ``SRC_CFG.PRIO`` (0 to 15), moved by morphing (``MEN``, ``MPERIOD`` != 0) by the
       rule of the registers chapter, section "Interrupt controller (memory-mapped)": every
       ``MPERIOD`` cycles by ``MSTEP`` towards ``MLIMIT`` while the source waits (pending,
       enabled, not active); held from the cycle of its acknowledge until its entry ends;
       back to ``PRIO`` in the cycle its handler is done (``irq_done_i`` without
       ``irq_done_repend_i``), on a write of ``SRC_CFG`` (first) and in any cycle the source
       is neither waiting nor active. A withdrawn entry is not a service: the source keeps
       its counter and effective priority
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
     - set by the acknowledge (entry, tail-chain or re-vector), cleared by the done of its
       handler or the withdrawal of its entry (``irq_done_repend_i``: an edge source is then
       pending again from the cycle after the withdrawal: it has no cycle in which it is
       neither pending nor active); an active source is not presented again, even when
       pending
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
``irq_id_o``. At an entry, a tail-chain or a re-vector (late arrival) the trap unit
redirects fetch to ``irq_handler_o``, the handler's own first instruction, when
``irq_handler_en_o`` = 1, and to the ``mtvec`` table otherwise; the controller does not take
part in that choice. With ``HWV`` = 1 the first instruction in D is the handler's own, with no
jump from a table word.

The entry leaves a flop with the winner: each candidate carries its entry through the selects
of the two resolution stages, next to its number and level, so the request keeps its
three-cycle latency and no adder or table lookup follows the winner flop. The table is 31
flops per source (2015 bits for the 65 sources of npu-control, below the limit above which
arrays go to the RAM macros), so it stays in flops and is read in parallel by the
resolution; a RAM would need the winner's number one cycle earlier than the resolution has
it.

Each resolution stage selects its winner in one compare level rather than a tree of them:
every pair of candidates of a group (stage 1, 8 candidates) or of the group winners (stage
2, up to 16) is compared at once, the candidate that beats all others (a higher level, or
the same level and a lower number) gives a one-hot select, and an AND-OR of the selected
43-bit candidates (valid, level, number, table entry) forms the result. The wide selects so
sit behind one compare instead of three or four in series (a balanced tree left selects of
fanouts 71 to 73 on its critical path).

Unit synthesis of ``od_irq_ctrl`` at npu-control (Yosys with ABC at 2.5 ns on the ASAP7 RVT
slow-corner libraries, then OpenSTA, a 2.5 ns clock, ports with zero delay, no placement,
no wires and no sizing; indicative only, ``make synth`` not run): 34,623 cells, 4,748 um2;
as mapped by ABC the worst register-to-register path has +838 ps of slack. A run through an
OpenROAD floorplan, global placement, ``repair_design`` to a fanout of 16 and
``repair_timing`` with estimated wires was not made on this RTL. The balanced compare-and-select trees of the earlier
resolution gave -216 ps as mapped (+485 ps after OpenROAD's ``repair_design``) with 33,018
cells and 4,534 um2.

Acknowledge timing at 64 sources with port delays (the same Yosys and ABC mapping of
``od_irq_ctrl`` at npu-control, 34,623 cells; then OpenROAD with a 2500 ps clock, 50 ps
uncertainty, the input and output delays of the unit layout constraints, 750 ps on every
port, a BUFx2 driver and a 3.0 load, ``set_max_fanout 16`` and ``repair_design
-pre_placement``, 3,804 buffers inserted; no placement, no wires; indicative only): every
path meets timing. ``irq_ack_i`` and ``irq_ack_id_i`` reach the active, pending and morphing
state of all 65 sources in 472 ps (slack +1186 ps); ``irq_done_i`` and ``irq_done_id_i``, which
restart the morphing of the returning source, in 462 ps (+1196 ps), ``irq_done_repend_i`` in
388 ps (+1271 ps); ``cur_level_i`` reaches ``irq_valid_o`` in 129 ps (+821 ps), and the worst
register-to-register path has +1654 ps. So the acknowledge and the done stay unregistered:
they may arrive up to about 1.93 ns after the clock edge. Whether the core's ``irq_ack_o``
and ``irq_done_o``, formed from the W decision, arrive by then is not known: ``make synth``
was not run on this RTL.

``sh syn/unit_timing.sh od_irq_ctrl`` (ports at 0 ps; indicative only), worst setup slack:
+1,705 ps at npu-control (34,623 cells) and +1,707 ps at sensor-hub's 16 sources (9,482
cells, with ``-G Cfg=od_pkg::OD_CFG_SENSOR_HUB`` among the files given to ``read_slang``).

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
     - entry, tail-chain or re-vector to ``irq_id_o``, only in a cycle with ``irq_valid_o``
   * - ``irq_done_i``, ``irq_done_id_i``, ``irq_done_repend_i``
     - 1, 7, 1
     - the handler of an active source returned; with ``irq_done_repend_i``, its entry was
       withdrawn by a re-vector: an edge source's pending bit is set again (the bus-error
       source and level sources follow their flag and input). Morphing: rule "effective
       priority" above

Trap unit: interrupt entry
==========================

The request is taken in a W cycle when all of these hold: ``irq_valid`` from the controller,
``mie.MEIE`` = 1, ``mstatus.MIE`` = 1 or the core in U mode, no exception in W and no MRET in
W (an MRET of an interrupt handler tail-chains instead, section "Return, tail-chaining,
refill"), no handler trap state saved (``SAVED`` = 0: no overflow, refill or handler exception
being handled, section "Exceptions inside a handler"), no load from device memory issued
and waited for at W and no store waiting at W for the write queue, and an instruction has
retired since reset. While an entry is under way (its handler's first instruction has not
retired) a request is taken as a re-vector of that entry (section "Late arrival"). The
conditions other than those on W (``od_trap``'s ``entry_ok``, from flops) also hold back
the request of every external load in E2 and W (timing chapter, "Accesses outside the
DTCMs"): with such a load in W that has not left, W is a boundary, so every cycle with
``entry_ok`` takes the entry before the load, and no load's request is granted in the cycle
of an entry taken before it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Stage at the entry
     - Rule (fixed)
   * - W
     - the instructions in W that retire in this cycle complete (results, stores committed
       to the store buffer, accumulators, flags, a loop end's count and back edge); the
       interrupt comes after them (``mepc`` = ``LPSTARTk`` after a loop end with iterations
       left). A CSR instruction, FENCE, FENCE.I or a loop-unit instruction (LP.SETUP,
       LB.LOCK, LB.UNLOCK) in W does not delay the entry: the interrupt is taken before it,
       it does not retire (no CSR is written, no loop set up) and it is replayed after the
       return (``mepc`` = its pc). Nor does an external load in W whose request has not
       left, or that reads memory (the ITCM, AXI memory): the interrupt is taken before it,
       it does not retire (an issued load's data is dropped when it comes) and it runs
       again after the return (``mepc`` = its pc). A WFI in W retires with the entry
       (section "Sleep"). An
       instruction in W that takes an exception (ECALL, EBREAK, an illegal CSR access) is
       taken first, with ``MIE`` = 0 in its handler
   * - E2
     - squashed and replayed after the return: a MAC in E2 does not accumulate, a load's data
       is dropped, a store's uncommitted buffer entry is removed
   * - E1
     - squashed and replayed: an iterating DIV, DIVU, REM, REMU, FDIV.S or FSQRT.S leaves
       E1, but its unit keeps iterating and holds the result for the replay (section
       "Forward progress"); a load waiting on the store buffer or a bank grant is dropped
   * - D and the front end
     - flushed; fetch restarts at the handler
   * - store buffer
     - committed entries keep draining in the background; a committed store is never lost

``mepc`` is the next pc of the youngest instruction retiring in that cycle, or, with none,
the pc of the instruction in W that the entry comes before, or, with neither, the next pc of
the last instruction retired (or the target of the last trap or return, or the pc of the
last debugger resume or step: debug-unit chapter). Then, at the end
of the cycle: ``mcause`` = ``0x8000_0000 | (32 + source)``, ``MPIE`` = ``MIE``, ``MIE``
unchanged on an entry from M mode and set to 1 on an entry from U mode (a handler runs with
interrupts enabled, so only a higher level preempts it; in U mode the request is taken
whatever ``MIE`` holds, so the U-mode value, kept in ``MPIE`` for the return, says nothing
about the handler), ``MPP`` = mode, mode = M, ``mtval`` = 0; the shadow stack pushes a frame (loop registers and
``LBCTL.LOCK`` included) and both hardware loops become inactive (``lp_clear``: the E1 and
front-end copies with the entry's redirect, the architectural registers and ``LBCTL.LOCK`` one
cycle later, after the frame's DSP part is captured; every loop register and ``LBCTL.LOCK``
read 0 in the handler, ``LBCTL.NOFILL`` is kept); the running level becomes
``{1, irq_level}`` and the running source the
source; the controller is acknowledged (``irq_ack``, the source becomes active and, for an
edge source, not pending); fetch is redirected to the handler:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Condition
     - Handler address
   * - ``irq_handler_en`` = 1 (the source's ``SRC_VEC.HWV``)
     - ``irq_handler`` (``SRC_VEC.HANDLER``): the handler's own first instruction
   * - else, ``mtvec.MODE`` = 1 (vectored)
     - ``{mtvec.BASE[31:9], mcause[6:0], 2'b00}``: the table word of the cause, formed by
       concatenation (no adder); ``mtvec.BASE`` of a vectored table must be 512-byte
       aligned, ``mtvec[8:2]`` are ignored for interrupts
   * - else (direct)
     - ``mtvec.BASE``

Exceptions always enter at ``mtvec.BASE`` as written (all of ``mtvec[31:2]``).

With the shadow stack full, the entry raises the exception ``EXC_SHADOW_OVERFLOW`` (24)
instead, with ``mtval`` = 0 and ``mepc`` as above; the source is not acknowledged and stays
pending (shadow-stack chapter).

Late arrival
============

An entry (or a tail-chain) is under way from the cycle after its W cycle until the first
instruction of its handler retires (or takes an exception). A request presented in that
window beats the running level, which is already the entered source's: it is of a strictly
higher level. It is taken at W in the cycle it is presented, as a re-vector of the entry under
way, in the manner of the late-arrival handling of the Arm NVIC:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Rule
   * - shadow stack
     - no push: the frame of the entry under way stays, with the interrupted context's
       state; the re-vector cannot overflow
   * - trap state
     - ``mepc``, ``MPIE``, ``MPP``, mode and ``MIE`` unchanged (still the entry's);
       ``mcause`` = ``0x8000_0000 | (32 + new source)``, ``mtval`` = 0
   * - running level and source
     - the new source's (``{1, irq_level}``, ``irq_id``)
   * - controller
     - the new source is acknowledged (``irq_ack``); the source of the entry under way is
       withdrawn in the same cycle (``irq_done`` with ``irq_done_repend``): it is no longer
       active and, if it is an edge source, pending again, with its morphing state kept
       (controller rule "effective priority"), so it is entered (or tail-chained) after the
       new handler returns, or preempts it once morphing has raised it above that level
   * - pipeline
     - D, E1, E2 and the front end are flushed (they hold only handler instructions, none
       retired); fetch is redirected to the new source's handler (table above)
   * - retirement port
     - the first retired handler instruction reports the last entry cause and level; the
       re-vector cycle is an entry cycle (``entry_o``)

The window repeats: a still higher request re-vectors the re-vectored entry. A W cycle in
which the handler's first instruction retires is a boundary like any other: a request
presented then preempts after it, with a new frame.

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
     - thread mode (``5'b0_0000``) in thread code, ``{1, L}`` in an interrupt handler of
       effective priority L (0 to 15)
   * - ``SAVED``
     - the trap state of the running interrupt handler (``mepc``, ``mcause``, ``MPIE``,
       ``MPP``) is held in the trap unit's save register (``SH_SAVE``), because an exception
       (including the overflow and refill exceptions) was taken in that handler; read as
       ``SHSTAT.OVF`` (overflow or refill) or ``SHSTAT.HEXC`` (bit 10, any other exception)
   * - ``XNEST``
     - exceptions taken while ``SAVED`` = 1 whose MRET has not yet executed (0..15); read in
       ``SHSTAT[15:12]``
   * - ``XSAT``
     - an exception was taken with ``SAVED`` = 1 and ``XNEST`` = 15 (not counted); read in
       ``SHSTAT[11]``, cleared with ``SAVED``

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event at W
     - Action
   * - synchronous exception, ``SAVED`` = 0, in a handler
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
       as on any RISC-V hart); ``XNEST`` + 1. ``XNEST`` saturates at 15: an exception taken
       with ``XNEST`` = 15 is taken the same way but not counted, and sets ``XSAT``. The
       returns count down from 15 as usual, so with ``XSAT`` = 1 the MRET that finds
       ``XNEST`` = 0 (the handler's trap state reloaded from ``SH_SAVE``, ``SAVED`` = 0) is
       reached one return early for each uncounted exception; more than 15 exceptions
       nested inside an exception handler of an interrupt handler is outside the
       specification's limit, and ``XSAT`` lets software detect it
   * - synchronous exception, thread mode
     - the privileged specification's entry; no save (thread code)
   * - MRET, ``SAVED`` = 1, ``XNEST`` > 0
     - the privileged specification's MRET; ``XNEST`` - 1
   * - MRET, ``SAVED`` = 1, ``XNEST`` = 0
     - the privileged specification's MRET (pc = ``mepc``, ``MIE`` = ``MPIE``, mode =
       ``MPP``), then ``mepc``, ``mcause``, ``MPIE`` and ``MPP`` reloaded from ``SH_SAVE``;
       ``SAVED`` = ``OVF`` = ``HEXC`` = ``REFILL`` = ``XSAT`` = 0. The handler continues with its own trap state
   * - MRET, ``SAVED`` = 0, in a handler
     - interrupt return (next section)
   * - MRET, ``SAVED`` = 0, thread mode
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

MRET at W in a handler (running level ``{1, L}``) with ``SAVED`` = 0 is an interrupt return.
In its W cycle the trap unit gives the controller the level of the newest frame (the level
being returned to) as ``cur_level_i``; that choice is registered in the MRET's E2 cycle
(section "Decision timing").

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Case
     - Action at W
   * - return
     - no request beats the returned-to level, or ``mstatus.MPIE`` = 0 with ``MPP`` = M:
       MRET (pc = ``mepc``, ``MIE`` = ``MPIE``, mode = ``MPP``), then the newest frame is
       popped: ``mepc``, ``mcause`` (its bits 31 and 6:0; other bits of a frame word that
       ``SHWDATA`` wrote are dropped), ``MPIE``, ``MPP``, running level and source, loop
       registers, flags and accumulators restored (the loop registers into the architectural,
       E1 and front-end copies, with the MRET's redirect); the controller is told the handler
       is done (``irq_done``)
   * - tail-chain
     - a request beats the returned-to level (and ``MPIE`` = 1 or ``MPP`` = U): the MRET
       retires, the returning source is done and the new source acknowledged in the same
       cycle; no pop: the frame stays, its flags and accumulators are restored (the new
       handler starts from the interrupted context's state) and both hardware loops are made
       inactive as at an entry (the frame keeps the interrupted loops); ``mcause`` = the new
       cause, the level and source replaced, ``MIE`` = ``MPIE``, or 1 when ``MPP`` = U (as
       at an entry from U mode); ``mepc``, ``MPIE``, ``MPP`` unchanged;
       redirect to the new handler (``irq_handler`` or the ``mtvec`` table, as at an
       entry). The result equals an MRET followed at once by the entry
   * - refill
     - the stack is empty and ``SHSTAT.SPILLED`` > 0: the MRET does not execute; it traps with
       ``EXC_SHADOW_OVERFLOW``, ``mtval`` = 1, ``mepc`` = the MRET (shadow-stack chapter)
   * - return of the spill or refill handler, or of a handler exception
     - MRET while ``SAVED`` = 1 and ``XNEST`` = 0: MRET, then ``mepc``, ``mcause``,
       ``MPIE``, ``MPP`` are reloaded from ``SH_SAVE``; ``SAVED`` = ``OVF`` = 0; no pop
   * - exception return
     - thread mode, or ``XNEST`` > 0: RISC-V MRET, no frame

A source that becomes eligible after the MRET's W cycle enters normally after the return.

Sleep
=====

WFI (M mode; illegal in U mode) waits at W while no external interrupt is both pending and
enabled and no debug halt is requested: it retires in the first W cycle with ``mip.MEIP`` = 1
(or the controller's request ``irq_valid``) and ``mie.MEIE`` = 1, whatever ``mstatus.MIE``,
the running level and ``IC_CTRL.THRESH`` hold (the privileged specification's wake-up
condition), or with a debug halt request. ``mip.MEIP`` is the controller's ``irq_pending_o``
(an eligible source above the running level and the threshold, whatever ``IC_CTRL.EN``).

A WFI that finds the condition false in W stays in W (a hold, like an access outside the
TCMs): in its first waiting cycle the younger instructions are flushed and fetch restarts at
the pc after the WFI; from the next cycle E1 stalls on a registered flag, so the instruction
after the WFI waits in D and nothing younger enters W. ``od_commit`` drives
``sleeping_o`` from a flop: high from the cycle after the first waiting W cycle up to the
cycle the WFI retires; ``od_core`` and ``od_top`` pass it on as ``core_sleeping_o``.
When the condition holds, the WFI retires in that W cycle; the instruction after it issues from
D in the next cycle at the earliest and is in W four cycles after the WFI (six after its
first waiting cycle at the earliest; timing chapter). The entry of a
request taken in a W cycle with a WFI in W (waiting or not) follows the WFI: the WFI retires in
that cycle and ``mepc`` = the pc after the WFI. With the wake-up condition met and the
interrupt not taken (``MIE`` = 0 in M mode, a level at or below the running level or the
threshold), WFI retires and execution continues after it. A debug halt request ends the wait:
the WFI retires and the core halts after it.

Forward progress
================

A divide (DIV, DIVU, REM, REMU), FDIV.S or FSQRT.S iterating in E1 when an entry is taken is
squashed in the pipeline and replayed after the return, but its unit (``od_div``,
``od_fpu_divsqrt``) keeps iterating on the operands it captured and holds the result with
its tag (operation and both operand values); the replay whose tag matches takes that result
in its unit's result cycle, one cycle after its first E1 cycle at the earliest. A divide
with another tag drops the squashed operation (timing chapter, section "Divide cancel and
replay", for the cycle counts). The trap unit has no forward-progress state: no entry, re-
vector or tail-chain waits for a divide, and the frame records nothing about one. A divide
completes under any interrupt rate that leaves it, after its full iteration count has
elapsed since its start, one return followed by four cycles without an entry, provided the
handlers in between do not use its unit.

Request presentation and eligibility
====================================

The controller's request is its winner register, formed from the pending, enable, active
and effective-priority state two cycles earlier (resolution stages c1 and c2) and qualified
in the decision cycle only by ``IC_CTRL.EN``, the threshold, the running level and the
acknowledge of the last two cycles. The winner is therefore up to two cycles stale at the
decision:

- a level source whose synchronized input falls in cycle d may still be entered at a
  decision in d + 1 or d + 2; its handler then finds the device idle (a handler of a level
  source reads its device's status before acting on it);
- a store that clears the source's ``IE`` bit or its pending bit (``IPCLR``, ``IP``,
  ``IC_SWI``), or raises ``IC_CTRL.THRESH``, acts in the cycle after its W cycle w; a
  decision in w + 1 or w + 2 may still enter the source;
- the entered level is the winner's effective priority at the resolution: a morphing step
  in the two cycles before the decision is not seen, and the handler runs at the level
  before that step (the step moves the level by ``MSTEP`` once; the next decision uses the
  new one).

Masking sequence: to be certain that a source is no longer entered, software writes the
disable (``IE`` = 0, ``IPCLR``, or the threshold) and then loads any controller register; a
load from the controller waits in E1 while the store is in E2 or W, so it retires at w + 3
at the earliest, and no decision from then on presents the disabled source. An entry taken
before that load retires comes before it (``mepc`` is at or before the load). Clearing
``mstatus.MIE`` (M mode) or ``mie.MEIE`` with a CSR instruction acts at once: the entry is
taken before the CSR instruction or not at all.

Decision timing
===============

The interrupt decision adds no logic to the core's critical path:

- the level that the controller compares its winner with is chosen from flops: the trap unit
  registers, in the cycle an MRET is in E2 and not flushed, that the next W cycle holds an
  MRET (``ret_sel_q``); in that W cycle ``cur_level`` is the newest frame's level when the
  trap unit is in a handler with ``SAVED`` = 0 and a frame held, else the running level. The
  controller's compare (``{1, irq_level} > cur_level``) is made on its winner flops and the
  trap unit's flops, so ``irq_valid`` never depends on the W instruction's decode, and the
  MRET's tail-chain is the AND of its decode with a request already made;
- the vector is formed by concatenation, ``{mtvec.BASE[31:9], code[6:0], 2'b00}``, or taken
  from the handler table flops (``irq_handler``): no adder follows the winner flop.

Unit synthesis of ``od_trap`` with its shadow stack at npu-control (the same flow as the
controller's above, then an OpenROAD floorplan, global placement, ``repair_design`` to a
fanout of 16 and ``repair_timing`` with estimated wires; ports with zero delay, so the paths
through the W stage are not included; indicative only): 11,125 cells, 1,488 um2 placed, worst
register-to-register slack +5 ps at 2.5 ns, on the shadow stack's frame-select buffer trees
(a drop or insert moves every frame, so one select reaches about 1,300 frame bits). As mapped
by ABC without buffering the same select nets leave the unit far from timing (a fanout of
1,291 on one cell), so the figure depends on the buffering.

Register access
===============

The load-store unit routes aligned 32-bit loads and stores to ``Cfg.periph_base`` (64 KB)
to the controller's register port: a load's request leaves from E2 or W (timing chapter,
"Accesses outside the DTCMs") and the load returns the registers' values of the cycle after
its request (the error response of an unmapped offset is a load access fault); a store
bypasses the store buffer and writes from W when it commits (the register acts in the next
cycle); a load's request leaves at the earliest two cycles after an older peripheral store's
request, so it reads the written value. A byte or halfword
access to the region is a load or store access fault; a misaligned word access a misaligned
fault.

Interfaces
==========

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal (od_core)
     - Meaning
   * - ``irq_valid_i``, ``irq_id_i`` (7), ``irq_level_i`` (4)
     - the controller's request of this cycle (combinational from ``irq_cur_level_o``)
   * - ``irq_handler_i`` (32), ``irq_handler_en_i``
     - the winner's handler table entry; with ``irq_handler_en_i`` the entry, tail-chain or
       re-vector goes to ``irq_handler_i``
   * - ``irq_pending_i``
     - the controller's ``irq_pending_o``: ``mip.MEIP`` and the WFI wake-up
   * - ``irq_cur_level_o`` (5)
     - running level (``5'b0_0000`` thread mode, ``{1, L}`` level L), from flops; in the W
       cycle of an interrupt-return MRET, the newest frame's level
   * - ``irq_ack_o``, ``irq_ack_id_o`` (7)
     - entry, tail-chain or re-vector to ``irq_id_i``, in a cycle with ``irq_valid_i``
   * - ``irq_done_o``, ``irq_done_id_o`` (7), ``irq_done_repend_o``
     - the running source's handler returned (pop or tail-chain), or, with
       ``irq_done_repend_o``, its entry was withdrawn by a re-vector (an edge source is
       pending again)
   * - ``periph_req_o``, ``periph_rsp_i``
     - register port (``od_tcm_req_t`` / ``od_tcm_rsp_t``), to ``od_irq_ctrl``

Retirement port: the first instruction retired after an entry (or an overflow exception, a
tail-chain or a re-vector: the last of them) has ``intr`` = 1 with ``intr_cause`` = ``0x8000_0000 | (32 + source)`` and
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
``irq_latency`` (exact entry and return cycles; ``make bench`` reports them; its own vector
table is 512-byte aligned), ``irq_wfi``
(WFI with a source pending and masked by ``MIE`` = 0, and an entry that follows a WFI with
``mepc`` after it), ``irq_exc_nested`` (ECALL and an emulated misaligned load in handlers at
nesting depths 1 and 2, an exception by the first instruction of a handler; a known failure
until the reference model follows "Exceptions inside a handler"), ``irq_div_progress`` (a
divide and an FDIV.S under back-to-back entries: each retires and its result is compared). Level sources
are driven only by the agent (software cannot set them).

The controller's unit testbench (``dv/unit/irq``, ``od_irq_tb``, in ``make test``) checks
every output in every cycle against its own transaction-level model: all 16 levels with thread
mode below level 0 and the threshold rules, the handler table entry with each winner, the
bus-error source, ``IC_SWI``, ``irq_pending_o``, and dones that withdraw an entry
(``irq_done_repend_i``, a quarter of the random dones).
