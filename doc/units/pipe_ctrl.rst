================
Pipeline control
================

Status: in this release (``rtl/core/od_pipe_ctrl.sv``, with the external accesses of
``rtl/core/od_ext_access.sv``).

Function
========

One unit holds the whole stall, kill, flush and redirect logic of the back end, and forms
the event-counter events (programmer's model, event counters). The rule it enforces: no
signal that is known only late in a cycle (an address compare, a grant, a forwarded value, a
branch compare) holds a stage or reaches another stage's enables. Conditions known late are
handled by replay from W. The same rule holds for the memory requests of E1: the DTCM read
requests and the store-buffer drain decision are formed from the bank claims (flops), so the
E1 address adders, the region decode and the store-buffer lookup reach only the RAM address
and the E2 registers (load-store unit page). Operand forwarding from W, integer and FP,
takes the W registers: an external load's data is loaded into its W register in the cycle
its port presents it (from the port's response flop) and the load retires in the next
cycle, so its consumers take it from the W register as from a DTCM load, and no grant,
response or bus data reaches the hold, the retirement, the flush or an enable in its own
cycle.

Stall
=====

E1 stalls (keeps its instructions; D issues nothing) on the OR of these conditions, each
formed from flops:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Formed from
   * - divide busy
     - the E1 registers (a live DIV, DIVU, REM or REMU in pipe 1) and the divider's state
       (result not yet produced or captured)
   * - FDIV.S / FSQRT.S busy
     - the E1 registers and the iterative unit's state
   * - DTCM refusal
     - the TCMs' refusal flops (the slave's starvation slot on a bank, decided one cycle
       ahead) and the banks the E1 load claims (from the pointer registers, known at the start
       of E1, or every bank for a base + offset or indexed address)
   * - external access in E2
     - the E2 registers (region and attribute registered from E1): a load outside the DTCMs
       (it always waits at W), or a store for the write queue when the queue's count and the
       store in W leave no room (equality compares of the count)
   * - external access at W
     - ``od_ext_access``: a load whose response is not yet in the W register (its pending
       and done flops), a store for the full write queue (the queue's count)
   * - WFI
     - the WFI's waiting flop in ``od_commit``

E2 never stalls. W keeps its instructions while an external access or a WFI waits there;
E2 is empty then (E1 stalled from the access's E2 cycle; a WFI's first waiting cycle
flushes), so nothing reaches W behind it. The older pipe-1 instruction of the pair retires
in the first W cycle; a younger one waits and retires with the access, except one of the MAC
unit or the FPU, whose W stages do not hold: it is marked stale in the first W cycle (a flop
from then), does not retire, and fetch restarts at it in the cycle the access retires.

Redirect and kill
=================

An E1 instruction resolves its next pc in its first E1 cycle (``e1_first``, a flop: E1
took new instructions at the end of the previous cycle). A mispredict or an LP.SETUP
redirects the front end in that cycle, whether E1 stalls or not, so the penalty is the fixed 3
cycles of the timing chapter. The older instruction of the pair
wins and kills the younger (its valid bit clears, its unit operations are cancelled). The
redirect is late in its cycle: it only clears the valid bits of what D issues in the same
cycle, and the front end registers it at its boundary. In the next cycle D is squashed by a
flop (``d_squash``) so that nothing fetched before the redirect issues.

A flush from W (trap, interrupt entry, MRET, FENCE.I, a CSR or loop-unit write that
refetches, the replay of a load, a debug halt taking an external load out of W, the refetch
of a stale pipe-1 instruction) overrides an E1 redirect in the same cycle;
then come the debug unit's resume and step redirect, and last the refetch of a cut
instruction (``CUT_PRED``) from D: in the cycle D issues it (alone, from slot 0, so E1 does not
stall), ``od_stage_d`` raises ``d_refetch`` instead of loading it into E1, and the front end is
redirected to its pc with ``no_pred``; it is then in D again 3 cycles later, the mispredict
penalty (an E1 refetch would cost 4).

Replay
======

No load replays in this release: a load partly covered by the store buffer takes its bytes
per byte in E2 (load-store unit page, "Store-buffer forwarding"). The replay path of od_commit
(the ``replay`` field of the W registers, its flush to the load's own pc, the ``HPM_REPLAY``
event) is kept, but its only source, the memory pipe's replay mark, is 0.

External accesses
=================

A load or store outside the DTCMs (peripheral region, ITCM, AXI master port) is issued by
``od_ext_access`` (timing chapter, "Accesses outside the DTCMs"). ``od_pipe_ctrl`` forms the
issue condition from flops: ``e2_issue_ok`` lets an E2 load's request leave when no W
instruction has an exception, replays, is a CSR, system or loop-unit instruction, has a
watchpoint hit or is an external store, the older E2 instruction of the pair has no
exception, no interrupt entry can be taken (``irq_req``: the trap unit's entry condition
without its W boundary, from flops: the controller's request, ``mie.MEIE``, ``mstatus.MIE`` or
U mode, not masked by the debug unit, no handler's trap state saved) and no debug halt
request waits; ``w_issue_ok`` (no debug halt request) lets a W load's request leave, which
``od_ext_access`` also holds back in every cycle with ``irq_req``. Neither hold waits for
an entry or a halt: with a W load that has not left, W is a boundary at which the trap unit
takes the entry in every cycle with ``irq_req`` (asserted in ``od_commit``), and a halt
request takes the load out of W in its first cycle; an E2 load that is held moves on to W
(E2 never stalls). So a load's request is never granted in the cycle an entry or a halt is
taken before it (asserted in ``od_ext_access``), and an E2 load whose request may leave is
never flushed in that cycle (asserted in ``od_stage_w``). PMP's check of the registered E2
address gates the E2 request. A grant only sets the port's pending flop. An interrupt entry is taken before a W load that has not left, or that has
left and reads memory (the ITCM, AXI memory): the load is abandoned (``od_commit`` treats it
as a CSR instruction before which an entry is taken: it does not retire and ``mepc`` is its
pc), and the bus interface unit drops its late data. A debug halt request takes the same
load out of W by a flush to its own pc, after which the halt completes. An issued device
load is waited for. There is no flush for an external access otherwise.

Events
======

``hpm_event_o`` carries one bit per ``od_hpm_event_e`` value, registered (an event of cycle
t reaches the counters in t + 1); the reasons of D
(from ``od_issue``) count only in cycles E1 does not stall and D is not squashed, each cycle
in one reason at most, in the priority order of the programmer's model.

Interfaces
==========

Inputs: the four stall conditions, the E1 resolution per pipe (mispredict, refetch, next pc,
program-order bit), the W flush with its pc, the FENCE.I and replay marks and the retire
vector, the debug redirect, the refetch of D with its pc, and the D reasons. Outputs:
``e1_stall_o``, ``e1_first_o``, ``e1_redirect_o``, ``e1_kill_o``, ``d_squash_o``, ``redirect_o`` (``od_redirect_t`` with
``no_pred`` for a refetch and ``fence_i`` for FENCE.I) and ``hpm_event_o``. Combinational but
for the two flops ``first_q`` and ``squash_q``.

Assertions
==========

Never the older instruction of a pair is killed; a refetch is always a mispredict; a redirect
from E1 happens only in the first E1 cycle; the stall and the redirect are never unknown.
