===========
Loop buffer
===========

Status: implemented (``rtl/align/od_loop_buffer.sv``, instanced in the align unit); unit
testbench ``dv/unit/loop_buffer`` and top-level programs run by ``make test``. The debug
unit reads the buffer through the debug read port (debug-unit page, loop-buffer
inspection).

Function
========

A set-associative buffer of 64-bit fetch lines beside the ITCM, after the instruction buffer of
the align unit described in "Scalable DSP Core Architecture Addressing Compiler Requirements"
(section 2.5, Hardware Loops, for its use with zero-overhead loops). A hit supplies the line
and suppresses the ITCM read (the ITCM request is not made); a miss reads the ITCM with no lost
cycle. The buffer changes ITCM activity only, never cycle counts or results: a loop takes the
same number of cycles whether its lines hit or miss.

Pipeline placement
==================

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - F1
     - the fetch line address is compared with every way of its set (all ways in parallel,
       flops); a hit gates off the ITCM request of the same cycle and F1 advances as on a
       grant. The fill being written in this cycle (chosen in the cycle before, held in
       registers) is forwarded: its line hits in its way, and that way does not hit as the
       line it replaces; only flops are compared, so no fill decision of the same cycle
       reaches the hit or the ITCM request. With the fetch pc in halfword 3
       (``lb_next_lookup_i``) the next line (``lb_next_line_i``, fetch's sequential line
       address) is looked up too, in its own set, with the same forwarding; a hit replaces
       the ITCM's second read of that line (fetch page, section "Alignment of a fetch
       target")
   * - F2
     - the hit and its way are registered with the line; the data comes from that way (a
       multiplexer over the flops), otherwise from the ITCM response; the second lookup's hit
       and way are registered likewise and give that line (``lb_next_data_o``). For an ITCM
       line that follows the fill rule the victim way is chosen in F2 (the fetch-queue entry
       written with the line holds it) and the line is registered, also when a redirect drops
       the line from the fetch queue
   * - F2 + 1
     - the line is written into its way (the write in progress). While it is written, its
       way is not a victim of the next fill, a fill of the same line (a line fetched twice in
       a row) takes that way and starts no second write, a mark of the line (by address, or
       by the way a queue entry holds) goes into the write, and a slave write into the line
       leaves it invalid
   * - D
     - every fetch-queue entry keeps the way of its line; when an instruction of the line
       issues, the align unit registers which entries had a halfword consumed, with the
       lock-on-fill setting of the issue cycle (off when an unlock-all comes in that cycle),
       and the line's executed bit is set in the next cycle (the mark cycle), after a tag
       check, so a line replaced meanwhile (by an invalidation or FENCE.I; never by a fill,
       below) is not marked and no other line is. The issue count (late in D) thus reaches no
       flop of the buffer. One issue cycle can consume halfwords of up to four lines (the
       align unit's window), so the buffer takes up to four executed marks per cycle (one
       port per fetch-queue entry). A second fetch-queue entry of a cycle (the next line,
       written beside the F2 line; fetch page, section "Alignment of a fetch target") holds
       the way of the second lookup's hit when its word came from the buffer; when its word
       came from the ITCM it holds no way until its line is filled while it is queued (the
       fill of that line, usually in the next cycle, writes the fill's way into every queued
       second entry of that line). An entry without a way is marked by address in the mark
       cycle (two such ports: one issue holds at most two of these entries, as every one is
       written after a first entry), in the way of its set that holds it then, or, when the
       line is filled in that cycle, the filled line starts executed (and locked when
       lock-on-fill was on in the issue cycle)

The mark is one cycle after the issue. Until the end of the mark cycle the line's executed
and lock bits read 0 (also on the debug port). The line cannot be replaced meanwhile: a way
held by a valid fetch-queue entry, by an entry in its mark cycle (the entry still holds the
line then: entries are written only when free, and the entry is freed at the end of the issue
cycle at the earliest) or by the line in F2 (the hit of either lookup) is held, and a fill
never takes a held way as its victim (replacement, below). So from its fill (whose way the
entry written in the same cycle holds) or its hit until its executed mark, a line stays in its
way; with lock-on-fill on it is locked by that mark, and a locked line is never replaced. No
cycle count changes: the buffer changes ITCM activity only. A FENCE.I flush cycle that is also
a mark cycle clears the valid and lock bits; the mark sets at most the executed bit of a way
the clear invalidates, which a later fill rewrites.

Lock guarantee: with lock-on-fill on, every line of a loop body that is executed is locked by
its first execution, unless its set has no way left that is neither locked nor held (the body
has more lines in the set than the set has ways; the line is then not filled and is read from
the ITCM in every iteration). A body whose lines fit reads the ITCM only in its first
iteration (a one-line body in its first two, section "Hazards"), whatever other code fills the buffer meanwhile (wrong-path lines, interrupt
handlers) and under any AXI slave traffic into the ITCM's banks (a refused bank delays an ITCM
read, never a buffer hit); a slave write into one of its lines invalidates that line, which is
then read and locked again.

Organization
============

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Item
     - npu-control / sensor-hub
   * - lines, ways, sets
     - 32, 4, 8 / 8, 2, 4
   * - line
     - 64 bits, aligned to 8 bytes; tag = line address above the set index
   * - per-line bits
     - valid, lock, executed
   * - fill
     - an ITCM line fetched while a hardware loop is active (the front end's speculative
       count of either loop is non-zero when the line is fetched) or while lock-on-fill is on,
       that missed the buffer and has no PMP-denied half at or after its fetch pc (decided in
       F1 and registered, so no ITCM data reaches the F1 lookup through the fill), while
       ``LBCTL.NOFILL`` is 0 in its F2 cycle; straight-line code outside loops does not
       displace buffered loop bodies. A filled line starts unlocked and not executed, unless
       it is marked by address in its fill cycle (above)
   * - replacement
     - only unlocked ways that are not held, in the set of the line: the lowest invalid way;
       else the lowest valid way that was never executed (a line fetched on a path that was
       not executed); else the next executed way after the set's round-robin pointer (the
       pointer moves past every filled way); else no fill. A way is held while a valid
       fetch-queue entry or an entry in its mark cycle holds it (the way of the entry's line,
       written with the entry: the F2 hit's way, the fill's way, the second lookup's way or
       the way of a later fill of a second entry's line), and while the F2 line holds it (the
       registered hit of the F1 lookup or of the second lookup). The held ways come from flops
       (the queue entries' set and way, the mark register, the F2 hit registers), compared with
       the fill's set only. A locked line is never replaced; an unexecuted line that is still
       to be executed (queued) is never replaced either
   * - lock control
     - a line is locked when it gets its executed mark (in the cycle after an instruction
       of it issues) and lock-on-fill was on in the issue cycle, so only executed lines are
       locked and a wrong-path line never
       takes a locked way. LB.LOCK turns lock-on-fill on (``LBCTL.LOCK``, bit 0 = 1);
       LB.UNLOCK turns it off and clears every lock bit (the unlock-all pulse of its W cycle:
       also one set in its cycle). A CSR write of ``LBCTL`` sets lock-on-fill to its bit 0;
       with bit 1 (``UNLOCK_ALL``, reads 0) set it also gives the unlock-all pulse in its W
       cycle, so ``0x3`` unlocks every line and leaves lock-on-fill on for the lines executed
       after the write, and ``0x2`` is LB.UNLOCK. LB.LOCK, LB.UNLOCK and a CSR write of
       ``LBCTL`` commit at W and refetch the next instruction, so every line fetched after
       them follows the new setting
   * - no fill (``LBCTL.NOFILL``)
     - a flop of the hardware-loop unit, set and cleared only by a CSR write of ``LBCTL``
       (bit 2); while it is 1 no new fill is chosen (``fill_done_o`` stays 0 for a line
       that needs a victim): no line, tag or valid bit is written and no replacement pointer
       moves. Hits are served, the F2 line that is being written already (a line fetched
       twice in a row) still takes that write's way, the write of a fill chosen before the
       bit was set completes, and executed marks set the executed and lock bits as usual. An
       interrupt entry, its handler's LB.LOCK or LB.UNLOCK and the return leave it as it is
       (the shadow frame holds ``LBCTL.LOCK`` only). Like the buffer as a whole, it changes
       ITCM activity only, never a cycle count
   * - locked-line count (``LBCTL.LOCKED``)
     - ``lock_count_o``: the number of valid lines whose lock bit is set, counted per set
       and summed over the sets from the valid and lock flops and registered, so the CSR
       read at W takes a flop; it is one cycle behind the lock bits. A lock set by an
       executed mark in cycle m (the cycle after the issue) is counted from m + 2; an
       unlock-all, a FENCE.I clear or an invalidation in cycle u is reflected from u + 2. A
       CSR read of ``LBCTL`` at W in cycle c reads the count of the lock bits of cycle c - 1
       (every mark up to cycle c - 2). It is in W three cycles after its issue at the
       earliest, so it counts the lines locked by every instruction issued up to and
       including itself (its own line too, when lock-on-fill locks it), and those of a
       younger instruction only when it waited in E1 or E2
   * - interrupts
     - an interrupt entry, its handler and its return leave the lock bits as they are: the
       entry's and the return's redirects are not FENCE.I and clear no valid or lock bit, and
       LB.UNLOCK is the only unlock. The entry clears ``LBCTL.LOCK`` after the shadow frame has
       saved it (shadow-stack unit page), so lines the handler fetches and executes, its own
       hardware loops included, are filled unlocked and take only unlocked ways; the return
       restores ``LBCTL.LOCK`` from the frame, so a locked while-loop hits its locked lines
       again from the first refetch after the return and goes on locking the lines it
       executes. A handler that wants its own lines held runs LB.LOCK itself; a handler that
       runs LB.UNLOCK unlocks every line, the interrupted program's too
   * - invalidation
     - a write by the AXI slave into the ITCM invalidates a matching line, locked or not, in
       every cycle it is requested, and drops a fill of the same line in that cycle
   * - FENCE.I
     - the redirect of FENCE.I (``fence_i``) clears every valid and lock bit in its cycle,
       drops a fill of that cycle and gives no hit to the lookup of that cycle
   * - debug read port
     - set and way in; valid, lock, executed, tag and data out, combinationally; no change to
       replacement, executed or lock state
   * - storage
     - flops (npu-control: 32 x (64 data + 26 tag + 3) bits, and the write in progress:
       64 data bits, its line address, set, way and marks), no RAM

Interfaces
==========

Line address, lookup valid, the next-line lookup and F1 advance from fetch; both hits to fetch
(same cycle); the registered hits and ways of both lookups, and the held ways (set and way of
each queue entry that holds one) from the align unit's queue; F2 data and the next line's data to
fetch, which presents it to the fetch queue as it presents an ITCM line; ITCM-line and
hardware-loop-active marks from fetch for the fill rule; lock control from W (lock-on-fill
and no-fill levels and the unlock-all pulse from the hardware-loop unit) and the locked-line
count back to it; invalidation from the AXI slave's ITCM
write port; debug read port to the debug unit. All ports are on ``od_align``.

Hazards
=======

The F1 lookup and the write in progress of the same set in one cycle: the way being written
does not hit as its old line, and the line being written hits in it, so a line is never held
twice (an assertion checks it). The F1 lookup of the cycle in which a fill is chosen does not
see that fill: a line fetched again in the cycle after its own F2 (a one-line loop body) reads
the ITCM twice, in its first two iterations, and hits from the third; a body of two or more
lines reads it in its first iteration only. A fill and a slave invalidation of the same line in
the cycle the fill is chosen: the invalidation wins and the fill is dropped; in the write's
cycle the line is written invalid. A way whose line is marked in the cycle a fill is chosen
(by way, or by address) is held too, so no mark locks a line that the write then replaces.
Lines filled on a wrong path keep executed = 0, are never locked and are replaced first once
no queue entry holds them. Assertions check the lock guarantee: a locked line is an executed
one, no fill replaces a locked line, and no fill replaces a held way; and the no-fill rule
and the count: no new fill is chosen while ``nofill_i`` is 1 and no write is made in the
cycle after, and the count equals the number of valid locked lines of the cycle before.
The forwarding compare takes two registered line addresses (the line being written and the F1
address, a select of the pc and redirect registers). Assertions check the protocol: a lookup
of the line being written hits in its way, a way being written hits only as the written line,
the write never replaces a locked line, the way read in F2 still holds the line that hit in F1,
and fetch offers only ITCM lines that missed the buffer and have no PMP-denied half.

Verification
============

``dv/unit/loop_buffer`` (``make test`` runs it on both configurations, two seeds each) drives
random lookups of more tags per set than ways (the model follows the lock and replacement
rules above), with the next-line lookup at random (its hit and the F2 line checked), fills
of missed lines, executed marks (also of
stale tags), held ways at random (the model never takes a held way as a victim), marks by address (of held lines, of the line being filled and of absent lines), lock-on-fill changes, unlock-all pulses, FENCE.I clears, invalidations and a debug
read every cycle, and checks the hit, the F2 data, the allocation and every debug field against
a model written from this page; a reset under traffic; and a phase of debug reads only,
bracketed by full debug-port dumps, that shows the debug port changes no state (the replacement
decisions after it still match the model). It prints ``loop_buffer: N checks, M mismatches``.
It leaves ``nofill_i`` at 0 and does not check ``lock_count_o``; there the count is checked by
its assertion only, and no program of this release sets ``LBCTL.NOFILL``.
One run::

  make BUILD_DIR=build build/unit/loop_buffer/npu-control/Vod_loop_buffer_tb
  build/unit/loop_buffer/npu-control/Vod_loop_buffer_tb +verilator+rand+reset+2 +verilator+seed+1

Top level (``make test``): ``lb_itcm_reads`` (a three-line hardware-loop body: no ITCM read of
its lines after the first iteration, and the same cycle count when every line hits as when the
first iteration misses) and ``lb_locked_while`` (a branch-based while-loop locked with LB.LOCK:
no ITCM read of its lines after the first iteration) and ``fe_lb_while_irq`` (the same loop
with interrupts taken inside it, whose handlers run a branch loop and a hardware loop over
more lines than the buffer holds, so that every unlocked line is replaced: no ITCM read of the
loop's lines after its first iteration; a design that unlocks at the entry fails it). The
testbench counts ITCM core-port reads
and prints ``itcm_reads=N window_reads=M``; a program that defines ``lb_window_start`` and
``lb_window_end`` fails unless M = 0.

Synthesis
=========

``od_loop_buffer`` synthesized on its own at npu-control, by hand (not a make target): Yosys 0.69 with
``read_slang``, ``synth -top UNIT -flatten``, ``dfflibmap`` and ``abc -D 2500`` on the ASAP7
RVT slow-corner libraries, then OpenROAD (OpenSTA) with a 2500 ps ideal clock, input delays of
200 ps (1.5 ns on ``redirect_i``, ``lp_restore_i`` and ``issue_count_i``, 300 ps on the ITCM
responses), output delays of 500 ps (800 ps on the ITCM requests), ``repair_design
-pre_placement`` with at most 16 pins per net, no placement and no wires; indicative only.
Before and after are the same flow on the RTL before and after this release's loop-buffer
changes (held ways, the registered fill write, the second entries' ways):

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - before
     - after
   * - area
     - 3,274 um2
     - 3,526 um2
   * - worst path (slack)
     - +1,007 ps, ``fill_line_i`` to ``lookup_next_hit_o`` (the fill decision's forwarding)
     - +1,104 ps, ``fill_line_i`` to ``fill_way_o`` (the victim choice, which now ends in F2)
   * - ``lookup_hit_o`` (the F1 hit, into the ITCM request), arrival after the clock
     - 942 ps, from ``fill_line_i`` through the victim choice and the forwarding
     - 683 ps, from flops; no path from a fill input
   * - worst register-to-register path (slack)
     - +1,613 ps
     - +1,649 ps

``od_align`` with the loop buffer, timed by ``syn/unit_timing.sh`` at npu-control (inputs and
outputs at 0 ps; indicative only), before and after ``LBCTL.NOFILL`` and the locked-line
count: worst path +1,343 ps and +1,278 ps slack, both from the align unit's halfword count
(``tot_q``) to the bundle register; the count's path (lock and valid flops to ``lock_cnt_q``)
+1,521 ps; ``nofill_i`` to a flop 239 ps after the clock.

Configuration
=============

``lb_lines``, ``lb_ways`` (``lb_ways`` and ``lb_lines / lb_ways`` powers of two, at least 2;
checked at elaboration).
