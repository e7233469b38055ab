=====================
Fetch and prediction
=====================

Status: in this release (``rtl/fetch``: ``od_fetch``, ``od_btb``, ``od_bht``, ``od_ras``,
the AXI line prefetch ``od_fetch_axi``, with the hardware-loop end detection
``od_hwloop_fetch`` and the loop-buffer lookup). Lines
outside the TCMs and the peripheral region are read through the bus interface unit.

Function
========

Produces one 64-bit line per cycle from the ITCM, the loop buffer or the AXI master port
(read ahead by sequential prefetch), predicts branches, jumps and returns, and hands each line
with its prediction to the align unit's fetch queue.

Pipeline placement
==================

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - F1
     - address: the registered redirect pc in the cycle after a redirect, else the pc
       register (a 2:1 select of flops); next pc: predicted target from F2, hardware-loop back
       edge, sequential line; ITCM request for the line holding pc (held unchanged while
       ``gnt`` = 0); BTB and bimodal lookup of the line; PMP check of the line (registered
       into F2) and the loop-buffer fill eligibility (an ITCM line that missed the buffer
       with no denied half at or after the fetch pc, registered into F2); with the pc in
       halfword 3, the next line's word (section "Alignment of a fetch target")
   * - F2
     - line data returns; BTB hit evaluated; a predicted-taken hit loads its target into F1
       for the next cycle and drops the sequential F1 fetch of this cycle (one fetch bubble);
       a return takes the top of the return stack; the line is written into the fetch queue,
       with the next line (whole, with its prediction, or its halfword 0) as a second entry
       after a halfword-3 target

Interfaces
==========

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Protocol
   * - ``redirect_i`` (``od_redirect_t``), ``lp_restore_i``
     - registered at the boundary (the back end drives them late in cycle t, from a branch
       compare; nothing else uses them): in t + 1 F1 addresses pc, the line in F2 is dropped,
       the BIU flush is raised, and the return stack and the speculative loop state are
       restored (F1 of t + 1 already sees the restored loop state). The F1 and F2 work of
       cycle t goes on and is dropped in t + 1 (the align unit registers the redirect too).
       ``no_pred`` (the back end's answer to an instruction cut by a BTB mark): the first line
       at pc is fetched with no BTB, return-stack or loop-end prediction, and the BTB entry of
       that line whose branch ends at pc is dropped. ``fence_i`` (FENCE.I): every BTB valid
       bit is cleared at the end of the flush cycle and no BTB way hits in it, so the F1
       lookup of the redirect pc (the line after the FENCE.I) uses no entry from before the
       FENCE.I; the align unit empties the loop buffer, locked lines included
   * - ``bp_update_i`` (``od_bp_update_t``)
     - branch resolution in E1; updates visible to a lookup in the next cycle
   * - ``fetch_enable_i``, ``boot_addr_i``
     - first request, for ``boot_addr_i``, one cycle after ``fetch_enable_i`` is first seen
   * - ``itcm_req_o`` / ``itcm_rsp_i``
     - TCM port: request held until ``gnt``; ``rdata`` in the cycle after the grant
   * - ``itcm_next_req_o`` / ``itcm_next_rsp_i``
     - the ITCM's second core read port (another bank than ``itcm_req_o``'s): the next line's
       word with an F1 pc in halfword 3; not held when refused; ``rdata`` in the cycle after
       the grant
   * - ``line_next_valid_o``, ``line_next_data_o``, ``line_next_fault_o``,
       ``line_next_last_o``, ``line_next_taken_o``, ``line_next_loop_o``,
       ``line_next_target_o``, ``line_next_lpend_o``
     - with ``line_valid_o`` (a line from halfword 3, not predicted taken): the next line's
       word as a second fetch-queue entry, valid from halfword 0 to ``line_next_last_o``, with
       its predicted-taken mark and target (``line_next_loop_o`` is always 0: a line with a
       loop end is not entered whole) and its ``LPENDk`` halfwords as for ``line_lpend_o``
       (from F1's compare of that line, which F1 fetches in the same cycle)
   * - ``lb_next_lookup_o``, ``lb_next_hit_i``, ``lb_next_data_i``
     - the loop buffer's second lookup (the next line, F1) and its line (F2)
   * - ``line_*_o`` to the align unit
     - line pc (first valid halfword), data, fault, predicted-taken flag, last valid halfword
       offset, target, and ``line_loop_o`` when the mark is a hardware-loop end (the align
       unit then reports an instruction it cuts as ``CUT_LOOP``, else ``CUT_PRED``);
       ``line_lpend_o``: one bit per halfword, set where the halfword is ``LPENDk`` of a loop
       active in the speculative loop state (at or after the first fetched halfword), whether
       or not a back edge is predicted there, also in a line fetched with ``no_pred``; the
       align unit cuts a 32-bit instruction whose second halfword it is (``CUT_LOOP``). From
       F1's compare of flops (the loop end address with the line address), registered into F2
       with the line; no line data in its cone
   * - ``fq_count_i``
     - F1 requests only when the queue has room for the line in F2 (two entries with a
       second entry; none for a line entered early, below) and this one; the next line enters
       only with room for both lines in the cycle of its F2 (the registered occupancy)

State
=====

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Structure
     - Organization
   * - BTB
     - ``Cfg.btb_entries`` entries, 2-way set-associative on the line address with a
       round-robin victim, full tag; one predicted
       branch per line: target, kind (conditional, jump, call, return), offset of the
       branch's last halfword. Allocated by a resolved taken branch or jump in the line of
       its last halfword: a 32-bit branch that straddles two lines is held by the second line
       at offset 0 and predicted when that line is fetched after the first. An entry whose
       mark cut an instruction is dropped by the ``no_pred`` redirect; FENCE.I clears all.
       A stale entry on an instruction that is not a branch: when F2 predicts taken with a
       way whose last halfword h ends no branch or jump under either reading of the line's
       bits (halfword h as a 16-bit instruction: not C.J, C.JAL, C.BEQZ, C.BNEZ, C.JR or
       C.JALR; halfwords h - 1 and h as a 32-bit instruction: not BRANCH, JAL or JALR; for
       h = 0 halfword h - 1 is halfword 3 of the line presented before it, when that line is
       the previous sequential line, else the entry is kept), the entry is dropped in the
       next cycle (registered; a second invalidation port beside the ``no_pred`` one). The
       instruction still carries the prediction (it is a mispredict in E1: 3 cycles once);
       the next fetch of the line is not predicted. The line's bits reach only that
       register, never the F1 address or request
   * - bimodal table
     - ``Cfg.bht_entries`` 2-bit counters indexed by pc[log2(entries):1] of the branch's last
       halfword; reset to weakly not taken; updated by conditional branches only
   * - return stack
     - ``Cfg.ras_depth`` entries in two copies: the speculative stack (pushed and popped by
       F2 predictions, read for return targets) and the resolved stack (pushed by every
       resolved call in E1 with its return address, the call's pc plus its length, popped by
       every resolved return); push on JAL/JALR with rd in {x1, x5}; pop on JALR with rs1 in
       {x1, x5} and rd = x0. Every redirect (the registered redirect cycle) copies the
       resolved stack, entries and pointers, into the speculative one, including that
       cycle's resolution, so a wrong-path pop and push never leave a wrong entry under a
       resolved one; overflow overwrites the oldest entry

Hazards
=======

A redirect always wins over a prediction. A pc in the DTCMs or the peripheral region gives a
faulting line with zero data and no request. No path runs from the ITCM data back to the ITCM
request: the PMP result and the fill eligibility come from F1 registers, and the data of F2
only feeds the fetch queue (with the mark position of a loop end), the loop-buffer fill data,
the loop-end length record and the F1 address register. A line outside the TCMs and the
peripheral region is read through the BIU (below). The ITCM bank may be granted to the AXI slave
(starvation counter); the request is then held one more cycle.

Alignment of a fetch target
===========================

A redirect, a predicted-taken branch or a loop back edge to the last halfword of a line gives a
line with one valid halfword. A 16-bit instruction there is complete; a 32-bit one needs the
first halfword of the next line. For an ITCM line the whole next line comes with the target's
line, with its own prediction, so the target reaches D in the same cycle as a target in
halfwords 0 to 2 and pairs with the instruction after it (a mispredict costs 3 cycles, a
predicted-taken branch at most 1 bubble; timing chapter, control transfers):

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - F1 (target line L, pc in halfword 3)
     - from flops only (the F1 address, the queue occupancy): when L is an ITCM line other
       than the ITCM's last and F1 fetches it, the 64-bit word of line L + 1 is read in the same
       cycle from the other ITCM bank (``itcm_next_req_o``, the ITCM's second core read port;
       the two words of adjacent lines lie in different banks) or, when the loop buffer's second lookup (next set, same
       tag) hits, taken from the loop buffer, which suppresses that ITCM read. The line
       request itself is unchanged. The word is used only when it was read (bank granted or
       buffer hit) and L holds no hardware-loop back edge. The sequential next pc is line
       L + 1 at halfword 0
   * - F2 (line L) with F1 (line L + 1)
     - F1 looks up L + 1 from halfword 0 as for any line (BTB, bimodal table, loop ends, PMP;
       its address is the pc register). When line L ends at halfword 3 without a
       predicted-taken mark and the queue (its registered occupancy) has room for L and
       L + 1, the word enters the fetch queue as a second entry with L:
       **whole line** when that lookup finds no loop end of an active loop in L + 1 and the
       PMP does not deny its upper 4-byte half while allowing the lower one: the entry runs
       from halfword 0 to the first predicted-taken branch of L + 1 (the first BTB way whose
       branch is taken by its kind and counter), with its target (a return: the top of the
       return stack, which this cycle pops; a call pushes its return address), else to
       halfword 3. F1 continues in the next cycle with that target or with line L + 2 (an F2
       prediction: the sequential F1 fetch of this cycle is not presented), and the F1 fetch
       of L + 1 moves into F2 only as a loop-buffer fill (``f2_early_q``: not presented, no
       prediction, no loop step). **Halfword 0 only** when L + 1 holds a loop end that is not
       at halfword 0 (or the PMP case above), nothing is predicted at halfword 0 and F1
       advances with L + 1: the entry holds halfword 0 and L + 1 moves to F2 as a line from
       halfword 1, with its loop step. Otherwise the word is dropped and L + 1 is presented
       from halfword 0 with its prediction, one cycle after L (a mispredict to the target
       costs 4 cycles, a predicted-taken branch 2 bubbles)
   * - F2 (line L + 1)
     - the loop-buffer fill of the line entered whole, or the line from halfword 1 (its
       prediction, loop-end step and PMP fault as for any line entered at halfword 1)

The next line never changes an instruction's bits or bypasses a check: its data is the ITCM or
loop-buffer word of L + 1, its fault is that word's error or the PMP check of this cycle's F1
line (L + 1) in its first 4-byte half (a denied lower half marks the whole entry, which is
reached only through that half), and its prediction is the one F1's lookup of L + 1 gives any
line entered at halfword 0. Not covered (the old timing, a target in D one cycle later): AXI
code (also an instruction that straddles out of the ITCM's last line), a refused bank (the
AXI slave's forced slot or a read-merge-write there), a queue without two free entries in the
cycle of L's F2 (never after a redirect, which empties the queue), and a loop end at halfword 0
of L + 1 (the target is the last instruction of an
active loop body: the loop step of L + 1 is made only in F2). A consumed entry of the next line
marks its line executed in the loop buffer by address (loop-buffer page), also when that line
is filled in the same cycle. F1 fetches L + 1 once more after the target's line (the fill),
so a loop whose body starts at such a target spends one fetch cycle more per iteration than
one starting at halfword 0.

Timing (400 MHz): the second ITCM request and the loop buffer's second lookup depend on the F1
address flops, the queue occupancy and the lookup, like the line request (the next word's
address is the sequential line address F1 already forms). The next line's entry is formed in
the cycle F1 looks up L + 1 from the pc register: the BTB tag compare, the bimodal counter at
each way's offset, the first-taken way select, the return-stack top and the loop-end compare
select its last halfword, mark and target, the next F1 pc (the target or L + 2, which F1's
incrementer already forms) and the return-stack push or pop; the return address of a call is
the next halfword of L + 1 or halfword 0 of L + 2, so no adder follows the compare, and no
incrementer precedes it (the address is a flop). The PMP result of L + 1 selects the next pc
too (through the whole-line condition). No second BTB or bimodal read port is needed: the
next line's prediction is F1's own lookup of that line, one cycle after its word was read.
Area: the 64-bit second entry and loop-buffer word paths, one more way select and target
multiplexer, and a flop (``f2_early_q``).

AXI line prefetch
=================

``od_fetch_axi`` reads sequential lines ahead of F1 through the BIU's instruction port.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Rule
   * - stream
     - head (the line F1 takes next) and next (the next line to request), both line
       addresses in flops; a count of lines granted and not yet taken by F1 (``ahead``) and
       of lines granted and not yet given to F2 (``held``, in flight or buffered)
   * - requests
     - the next line while ``held`` < ``Cfg.axi_max_reads`` (4 at npu-control, 2 at
       sensor-hub); in a device region (``od_axi_device``) only the line F1 fetches in that
       cycle, never a line ahead of it. A line ahead of F1 is read only when the PMP allows
       its fetch under the current privilege: the stream's next line (the flop ``next``) is
       checked by a second fetch check of the PMP unit in the cycle of its request, and a
       line with a denied half is not requested ahead; F1 then reaches it with its own check
       as for any line (a denied line gives a faulting line and no bus read). Not in this
       release's RTL: the PMP unit has one fetch check, used by F1, so a line ahead is read
       without its PMP check (known issue; the PMP unit and the top level need the second
       check). The BIU's read credits, shared with data reads, bound
       the reads outstanding as well. Nothing from F2 reaches the request
   * - F1
     - an AXI line that is the stream's head is taken when it was granted earlier
       (``ahead`` != 0, a flop) or is granted in this cycle; any other AXI line restarts the
       stream: the line is requested in that cycle, ``biu_flush_o`` drops every read in flight
       (the BIU counts them into its registered discard counter, so a stale line is never
       delivered), the line buffer is emptied. A next F1 pc that is not the sequential line
       (predicted-taken branch in F2, loop back edge, boot) ends the stream; the registered
       redirect ends it in its own cycle
   * - F2
     - responses return in order; the F2 line's data is the oldest buffered line, or with the
       buffer empty the BIU response of the cycle (bypass). F1 waits only while F2 holds an
       AXI line whose data was not buffered at the start of the cycle (a registered flag, also
       in the cycle its data returns), so no bus response reaches F1 or the ITCM request in
       its own cycle. A restart happens only while F2 waits for no AXI line, so every read
       in flight then belongs to the dropped path
   * - line buffer
     - ``Cfg.axi_max_reads`` entries (``od_fifo``): data and error of responses F2 did not
       take; every response has room, since at most ``held`` lines are outstanding
   * - fetch queue
     - F1 takes a line only with room in the fetch queue (as for ITCM lines); prefetched
       lines wait in the line buffer, not in the queue

Assertions in ``od_fetch_axi``: ``held`` within the limit, the lines ahead and the buffered
lines among the held ones, room for every buffered response, no restart while F2 waits, F2
consuming only present data. SymbiYosys proves them for every reachable state
(``dv/formal/od_fetch_axi_npu.sby`` and ``od_fetch_axi_sh.sby``, ``make formal``) with a real
``od_biu`` behind the unit on each configuration's limits, free front-end inputs that follow
od_fetch's protocol (F2 holds at most one taken line, F1 wants a line only while F2 does not
wait, a taken line may be dropped in its cycle, which ends the stream), free data requests and a
free AXI slave that answers only what it accepted; the BIU's own assertions are proved in the
same run. The same assertions run in every simulation.

Verification
============

There is no unit testbench of ``od_fetch``; its prediction, redirect and loop-end behaviour is
checked by the top-level programs against the reference model (every retired instruction) and
by the align unit's and loop buffer's testbenches on its interface. The next line with a
halfword-3 target: ``timing_target_align`` (make test, both configurations) measures
mispredicts and predicted-taken jumps at every halfword offset; ``fe_target_last`` (make
test, both configurations) measures a mispredict to a 32-bit instruction at halfword 3 paired
with the C.J after it in the next line (the whole next line in the target's cycle) and a
predicted-taken loop branch to such a target; ``fe_cut_pred`` (make test, both
configurations) measures the 3-cycle refetch of a cut 32-bit instruction at halfword 3, whose
next line holds a predicted return; the align unit's testbench drives whole second entries
with their marks and the loop buffer's the second lookup and the marks by address; every
top-level program runs with it (any control transfer to halfword 3 uses it). Not measured by
a program: the halfword-0-only case (a loop end in the next line) and the fallback cases. AXI
fetch: ``axi_mem``,
``axi_errors``, ``axi_ooo_errors`` and ``axi_dev_mispredict`` (``make test``) run code in AXI
memory with the memory agent's default and random latency, backpressure, out-of-order answers
across IDs and a reset under traffic, on both configurations; the prefetch's credits and
line-buffer room are proved (above). Not in the suite: a hardware loop and a branch loop in AXI
memory (run once with a program outside the suite on both configurations, latencies 0 to 30,
ready 20 % to 90 %, out-of-order answers and a reset under traffic: every instruction compared,
all passing) and a timing program of AXI fetch bandwidth. Not yet measured by a program (the
planned programs of the timing chapter): the return stack's repair from its resolved copy
(``od_ras`` asserts in every simulation that a restore leaves the speculative stack equal to the
resolved one, entries and pointers), the drop of a stale BTB entry on a non-branch (cover point
``c_drop`` of ``od_btb``; run once with a program outside the suite on sensor-hub: a trained
C.J at halfword 1 rewritten by a store into C.LI without FENCE.I is dropped once, on its first
pass after the store, and the results are those of the new code; in the suite's programs only
``dbg_cut`` drops entries) and FENCE.I's masked BTB hit.

Synthesis
=========

``od_fetch`` with ``od_fetch_axi``, ``od_btb``, ``od_bht``, ``od_ras`` and
``od_hwloop_fetch`` synthesized on its own at npu-control (Yosys with ``read_slang``,
``synth -flatten``, ``dfflibmap`` and ABC with buffering and gate sizing to the ASAP7 RVT
slow-corner libraries; OpenROAD's ``repair_design`` and ``repair_timing`` then split the
high-fanout nets, with no placement and a negligible wire load; OpenSTA at 2.5 ns, ideal
clock; input delays of 200 ps (300 ps on the ITCM responses, 1.5 ns on the late
``redirect_i`` and ``lp_restore_i``), output delays of 500 ps (800 ps on the ITCM requests);
indicative only). This release (the whole next line, the AXI stream's incrementers in front of
the restart and grant selects): area 4,475 um2; worst path +276 ps, the address of the next
line's ITCM read (through the sequential-line incrementer); worst register-to-register path
+552 ps, from the registered redirect into the pc register; from ``redirect_i`` +946 ps; the
next line's entry (``line_next_target_o``) leaves the unit 1,660 ps after the clock. The
PMP result and the loop buffer's second hit enter this run as inputs 200 ps after the clock,
so their paths through the PMP unit and the loop buffer into the pc register (the whole-line
condition) and into the second request are not timed here. The same flow on the previous release
(halfword 0 of the
next line only): 4,354 um2, worst path +134 ps (the same ITCM address), register to register
+590 ps (the AXI stream's head incrementer behind its restart compare), from ``redirect_i``
+946 ps, ``line_next_valid_o`` at 1,566 ps. ABC's results vary by about 0.15 ns between
small changes of the RTL. The loop buffer's second lookup takes the sequential line address
where the first takes the F1 address, so the second ITCM request is decided later than the
first (timed per unit only).

``od_fetch`` with ``od_fetch_axi``, ``od_btb``, ``od_bht``, ``od_ras`` and ``od_hwloop_fetch``
synthesized on its own at npu-control, by hand (not a make target): Yosys 0.69 with
``read_slang``, ``synth -top UNIT -flatten``, ``dfflibmap`` and ``abc -D 2500`` on the ASAP7
RVT slow-corner libraries, then OpenROAD (OpenSTA) with a 2500 ps ideal clock, input delays of
200 ps (1.5 ns on ``redirect_i``, ``lp_restore_i`` and ``issue_count_i``, 300 ps on the ITCM
responses), output delays of 500 ps (800 ps on the ITCM requests), ``repair_design
-pre_placement`` with at most 16 pins per net, no placement and no wires; indicative only.
Before and after are the same flow on the RTL before and after this release's
return-stack copy and BTB drop and FENCE.I mask (a different flow from the runs above, whose figures are not comparable with
these): area 4,781 um2 before, 5,197 um2 after (the resolved return-stack copy, the drop
register and the halfword decode); worst path the next line's ITCM read address
(``itcm_next_req_o``), slack +808 ps before, +727 ps after; worst register-to-register path
+1,002 ps before, +1,146 ps after; ``itcm_req_o`` 640 ps and 642 ps after the clock; from
``redirect_i`` +869 ps in both. Not changed by this release: the next line's entry still forms
F1's next pc from the same cycle's BTB compare, way select and return-stack top, and the AXI
stream's restart still gates F2's read data through the bus interface unit's ``rvalid`` (known
issues). ``make synth`` was not run with these changes.

Configuration
=============

``btb_entries``, ``bht_entries``, ``ras_depth``, ``fq_lines``, ``itcm_base``, ``itcm_bytes``.
