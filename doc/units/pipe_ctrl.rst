================
Pipeline control
================

Status: in this release (``rtl/core/od_pipe_ctrl.sv``, with the W-stage accesses of
``rtl/core/od_serial_access.sv``).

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
takes the W registers, not the W view in which an access completing at W delivers its data
and error: E1 is empty while such an access is held (its first held cycle flushed E1, and E1
stalls until it completes), so its read data never reaches an operand or an address adder.
The W view's Z and N flags of such a load still reach the branch file's forwarding (they are
its commit data too).

Stall
=====

E1 stalls (keeps its instructions; D issues nothing) on the OR of four conditions, each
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
   * - access at W
     - ``od_serial_access``'s flop: an access outside the TCMs waits at W

The E2 and W stages never stall; the only instruction that stays in W is an access outside
the TCMs, and the flush of its first held cycle empties E2 and E1, so nothing reaches W
behind it.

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
refetches, the replay of a load, an access at W) overrides an E1 redirect in the same cycle;
then come the debug unit's resume and step redirect, and last the refetch of a cut
instruction (``CUT_PRED``) from D: in the cycle D issues it (alone, from slot 0, so E1 does not
stall), ``od_stage_d`` raises ``d_refetch`` instead of loading it into E1, and the front end is
redirected to its pc with ``no_pred``; it is then in D again 3 cycles later, the mispredict
penalty (an E1 refetch would cost 4).

Replay
======

A load that finds its bytes only partly in the store buffer does not wait in E1: it goes on
to W without data and is flushed there with the instructions after it; fetch restarts at its
own pc. By then every older store has committed, and the committed entries drain. A replayed
load never retires twice (it does not retire when it replays).

Accesses at W
=============

Loads from the core-local peripheral region and every load or store through the AXI master
port are performed by ``od_serial_access`` from the W registers, when no older instruction
can redirect or trap. An AXI store that the bus interface unit grants in its first W cycle
retires at once. Otherwise the instruction stays in W: in its first held cycle the younger
instructions are flushed (fetch restarts after it), E1 stalls from the next cycle, and when
the access completes (a store granted, load data returned) the instruction retires or takes
its precise access fault, and fetch restarts after it again (so that the loop state and the
pointer registers that the front end and E1 see include its commit). An interrupt is not
taken while an access is held; an issued access is never dropped or repeated.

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
