==========
Align unit
==========

Status: in this release (``rtl/align/od_align.sv``, with ``od_align_window`` and the loop buffer
``od_loop_buffer``); unit testbench ``dv/unit/align`` run by ``make test``.

Function
========

Holds the fetch queue and realigns 16-bit and 32-bit instructions at any halfword into a
bundle of up to two instructions in program order, including instructions that straddle two
lines. Only the instruction length is found here (``instr[1:0]`` != 3 is 16-bit); expansion
is in decode.

Window
======

The bundle is read from a window of four halfwords, the first four unconsumed valid
halfwords of the queue in program order, wherever they lie: a queue line may hold a single
valid halfword (a target in the last halfword of its line, or a line that ends at halfword 0
with the upper half of a predicted-taken branch), so the window reaches as many lines as the
four halfwords need, up to ``min(4, fq_lines)``. D is presented two instructions whenever the
queue holds two complete instructions, at any alignment.

The bundle D sees comes from flops (``instr_o`` is a register of this unit, module
``od_align_window`` forms a bundle from a window). It is formed at the end of the cycle
before, for each issue count 0, 1 and 2 in parallel, from the queue as that issue count
leaves it together with the line or lines written in that cycle; ``issue_count_i`` only
selects among the three candidates at the register inputs, and the registered redirect
clears their valid bits (nothing is valid in the flush cycle). The positions come from
flops:

* every valid entry holds the stream position of its halfword 0 (a signed count; stream
  position 0 is the first unconsumed halfword), moved back in each cycle by the halfwords
  consumed, so stream halfword p is the entry halfword h with position + h = p, found by
  comparing flops with constants, not by a walk along the queue; a register holds the
  number of unconsumed halfwords;
* the halfwords that issuing one and two instructions consumes are registered with the
  bundle, so the candidate window for issue count c is stream halfwords L(c) to L(c) + 3 of
  the first eight; L(0) = 0;
* the line written in the cycle follows the queue (its first halfword at the number of
  unconsumed halfwords) and a second entry follows it at the line's halfword 3 (it is only
  written after a line that runs to its last halfword); only the line's first halfword,
  from fetch's F2 pc register, places a halfword. The late write signals (line valid, the
  second entry's valid, the last halfwords, the marks, the data) select nothing: they
  qualify and fill the halfwords already placed;
* the entries each issue count frees (its last halfword consumed) and marks (a halfword
  consumed) come from the same registered positions.

The cycle figures are those of a window formed in D: a line written at the end of F2 is in
the bundle of the next cycle, and the bundle of each cycle is the one the queue holds then.

Pipeline placement
==================

End of F2 (line written, and the next cycle's bundle formed with it) and D (bundle presented
from flops; consumption in the same cycle). The executed marks of the loop buffer are applied
in the cycle after the issue (loop-buffer page).

Interfaces
==========

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Protocol
   * - ``line_*_i``
     - one line per cycle from fetch; never presented when the queue is full
   * - ``line_lpend_i``, ``line_next_lpend_i``
     - per halfword of the line (of the second entry): the halfword is ``LPENDk`` of a loop
       that is active when fetch reaches it (fetch page); not a prediction, and independent
       of the line's mark. Default 0 (no loop unit)
   * - ``line_next_valid_i``, ``line_next_data_i``, ``line_next_fault_i``,
       ``line_next_last_i``, ``line_next_taken_i``, ``line_next_loop_i``,
       ``line_next_target_i``
     - with a line that runs to its last halfword and is not predicted taken: the next
       sequential line, written as a second entry after it in the same cycle, valid from
       halfword 0 to ``line_next_last_i`` (default 0), with its own mark (predicted-taken
       flag, its kind and target; the mark ends at ``line_next_last_i``, as ``line_taken_i``
       does for the first entry). The entry holds the loop-buffer way of the second lookup's
       hit when its word came from the buffer, else no way until its line is filled while
       it is queued (the fill's way is then written into it); without a way its consumption
       marks its line in the loop buffer by address. Presented only with two free entries. The
       fetch unit of this release presents halfword 0 only (last = 0, no mark) with a line
       that starts at halfword 3, and then fetches that line from halfword 1 (fetch page,
       section "Alignment of a fetch target")
   * - ``lb_next_data_o``
     - the loop buffer's line for the second lookup (F2), all four halfwords
   * - ``fq_count_o``
     - registered number of occupied entries
   * - ``instr_o[2]`` (``od_fetch_instr_t``)
     - registered (flops); ``instr_o[0]`` older; ``instr_o[1].valid`` implies ``instr_o[0].valid``; fields other
       than valid are undefined in an invalid slot; ``pred_target`` is 0 unless
       ``pred_taken``
   * - ``issue_count_i``
     - 0..2 in the same cycle, never more than the valid count; removes that many
       instructions
   * - ``redirect_i``
     - registered: in the next cycle (the flush cycle) no instruction is valid, the line of
       that cycle is dropped and the queue is empty at its end; consumption in the redirect
       cycle itself takes effect. With ``fence_i`` the loop buffer is emptied in the flush
       cycle too (valid and lock bits), before the F1 lookup of the redirect pc

State
=====

``Cfg.fq_lines`` (4) entries, written one or two per cycle at the tail: line address, data,
first and last valid halfword, fault flag,
predicted-taken flag, its kind (BTB or loop end) and target, the halfwords that are
``LPENDk`` of an active loop, and the loop-buffer way of the
line (for a second entry: the second lookup's way, or the way of a later fill of its line, or
none). Every valid entry and every entry in its mark cycle holds its way in the loop buffer:
the buffer never chooses that way as a fill's victim (loop-buffer page, "Replacement"), so a
queued line is still in its way when its executed mark is applied. After a predicted-taken
instruction the rest of its line is invalid. An instruction with any halfword in a faulting
line has ``fetch_fault`` set.

Cut instructions
================

A prediction never changes instruction bits. A 32-bit instruction is presented with its own
pc and ``cut`` set, as the last instruction of its bundle (``instr_o[1]`` is invalid after a
cut ``instr_o[0]``), with ``pred_taken`` 0 and ``instr`` and ``compressed`` not to be used, in
two cases:

* the mark that ends a line (a BTB branch or a loop end) falls on its first halfword, so that
  it would take its upper half from the target line: ``CUT_PRED`` for a BTB mark (a stale
  entry), ``CUT_LOOP`` for a loop end (fetch read the halfword at ``LPENDk`` as the start
  of a 32-bit last instruction and put the mark one halfword after it; the instruction
  before, whose second halfword is ``LPENDk``, is cut first by the next case, so this one
  is reached only when that one is not executed). It is valid as soon as its first
  halfword is in the queue, and issuing it consumes that one halfword;
* its second halfword is ``LPENDk`` of an active loop (``line_lpend_i``), in one line or in
  the next: ``CUT_LOOP``. It is valid when both halfwords are in the queue, and issuing it
  consumes both (the next instruction presented is the one after it, or the mark's target).
  A fault on either halfword wins: the instruction is presented uncut with ``fetch_fault``.
  The flag does not depend on the mark: it is there whether or not fetch predicted a back
  edge at ``LPENDk`` (also in the iteration that exits, and in a line fetched with
  ``no_pred``), and whatever the halfword at ``LPENDk`` reads as.

The back end turns ``CUT_PRED`` into a redirect to its pc with ``no_pred`` (fetch page) and
``CUT_LOOP`` into the hardware-loop set-up exception at the instruction's pc (``mepc`` and
``mtval`` its pc; decode and issue page): nothing after it retires.

Hardware-loop duties (with the hardware-loop unit)
==================================================

The instruction at ``LPENDk`` of an active loop closes the line (the remaining halfwords are
invalid, as after a predicted-taken branch) and the next instruction comes from the
``LPSTARTk`` line. A 32-bit instruction whose second halfword is ``LPENDk``, and one whose
first halfword carries a loop-end mark, give a ``CUT_LOOP`` instruction (above).

Verification
============

``dv/unit/align`` (``make test``: npu-control with four seeds, sensor-hub with one) checks
every cycle against a model written from this page: the valid count (exactly the number of
complete instructions the whole queue holds, up to two), pc, bits, fault, prediction and cut
of each slot, the queue occupancy, the registered redirect (nothing valid in the flush
cycle), and throughput phases of exactly two instructions per cycle. The fetch driver
presents the next line as a second entry with most lines that start at halfword 3 and are not
taken (with two free entries and a sequential next line): either its halfword 0 (not for a
line that ends at halfword 0), and then that line from halfword 1, or, in the random phases,
the whole line with its own mark (taken, cut or straddling), and then the line after it; the
run fails unless both happened. Directed
sequences put
the two instructions of a bundle across three lines (a predicted-taken last instruction, then
a 32-bit target in the last halfword of its line) and across four lines (a straddling
predicted-taken branch whose line ends at halfword 0, then such a target); the run fails
unless both occur, and prints how many cycles ended in each queue line. Executed-mark rounds
start from a buffer emptied by a FENCE.I redirect, offer fetched lines for fills (as many as
the buffer holds without a replacement), drain, and read every entry through the debug port:
each held line must be an offered one and its executed bit must say whether an instruction
with a halfword in it issued (a fault that loses a mark fails the run). The testbench does
not drive ``line_lpend_i`` or ``line_next_lpend_i`` (they stay 0), so it does not check the
cut of an instruction whose second halfword is ``LPENDk``; the top-level program
``fe_lpend_mid`` exercises it (test plan).

Synthesis
=========

``od_align`` synthesized on its own at npu-control (Yosys with ``read_slang``, ``synth
-flatten``, ABC mapping to the ASAP7 RVT slow-corner libraries, then OpenROAD's static timing
at 2.5 ns before placement, after buffering nets of more than 16 pins, ideal clock, no wires;
input delays of 200 ps, 1.5 ns on the late ``redirect_i`` and ``issue_count_i``, 900 ps on
``line_next_valid_i``, output delays of 500 ps; indicative only). With the registered bundle:
area 4,198 um2; ``instr_o`` is flop outputs (98 ps from the clock); ``issue_count_i`` reaches
a flop 399 ps after it arrives (+576 ps slack), the bundle register through the select of the
three candidates and its buffer tree (the candidates are kept as nets, so that synthesis does
not move the select into their logic), and no flop of the loop buffer; worst
register-to-register path 1,063 ps (+1,417 ps); ``line_next_valid_i`` reaches a flop 629 ps
after it arrives (+930 ps), since it now qualifies the second entry's halfwords in the next
bundle; the written line's pc, which places its halfwords, 971 ps (+1,309 ps). The same
run on the design before the registered bundle gave: area 3,411 um2, the window select
1,513 ps from the queue flops to ``instr_o``, ``issue_count_i`` 709 ps to a flop (+248 ps;
by the earlier report on this page, a loop-buffer lock bit through the marks by address),
worst register-to-register path 1,660 ps (+799 ps), ``line_next_valid_i`` 238 ps
(+1,319 ps). ``make synth`` was not run with this change.

``od_align`` with its loop buffer synthesized on its own at npu-control, by hand (not a make target): Yosys 0.69 with
``read_slang``, ``synth -top UNIT -flatten``, ``dfflibmap`` and ``abc -D 2500`` on the ASAP7
RVT slow-corner libraries, then OpenROAD (OpenSTA) with a 2500 ps ideal clock, input delays of
200 ps (1.5 ns on ``redirect_i``, ``lp_restore_i`` and ``issue_count_i``, 300 ps on the ITCM
responses), output delays of 500 ps (800 ps on the ITCM requests), ``repair_design
-pre_placement`` with at most 16 pins per net, no placement and no wires; indicative only.
Before and after are the same flow on the RTL before and after this release's loop-buffer
changes (held ways, the registered fill write, the second entries' ways) (the earlier runs above used another flow, so their figures are not comparable
with these): area 4,940 um2 before, 5,062 um2 after; worst path ``issue_count_i`` to a flop,
slack +657 ps before, +694 ps after; worst register-to-register path +1,417 ps before,
+1,260 ps after (the queue entries' held ways and line compares now feed the loop buffer's
victim choice, which ends in F2 flops and in the queue write). ``make synth`` was not run with
these changes.

``od_align`` with its loop buffer at npu-control by ``syn/unit_timing.sh`` (the flow above,
but every input and output delay 0 ps), before and after the ``LPENDk`` halfword flags (the
queue entries' flags and the cut of an instruction whose second halfword is ``LPENDk``, in the
candidate windows ahead of the issue-count select): worst setup slack +1,260 ps before,
+1,343 ps after, register to register both times; ``issue_count_i`` reaches a flop 282 ps
after it arrives before, 285 ps after; area 4,307 um2 before, 4,300 um2 after. ``make
synth`` was not run with this change.

Configuration
=============

``fq_lines``.
