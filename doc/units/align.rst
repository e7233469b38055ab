==========
Align unit
==========

Status: in this release (``rtl/align/od_align.sv``, with the loop buffer
``od_loop_buffer``); unit testbench ``dv/unit/align`` run by ``make test``.

Function
========

Holds the fetch queue and realigns 16-bit and 32-bit instructions at any halfword into a
bundle of up to two instructions in program order, including instructions that straddle two
lines. Only the instruction length is found here (``instr[1:0]`` != 3 is 16-bit); expansion
is in decode.

Pipeline placement
==================

End of F2 (line written) and D (bundle presented; consumption in the same cycle).

Interfaces
==========

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Protocol
   * - ``line_*_i``
     - one line per cycle from fetch; never presented when the queue is full
   * - ``fq_count_o``
     - registered number of occupied entries
   * - ``instr_o[2]`` (``od_fetch_instr_t``)
     - ``instr_o[0]`` older; ``instr_o[1].valid`` implies ``instr_o[0].valid``; fields other
       than valid are undefined in an invalid slot; ``pred_target`` is 0 unless
       ``pred_taken``
   * - ``issue_count_i``
     - 0..2 in the same cycle, never more than the valid count; removes that many
       instructions
   * - ``redirect_i``
     - empties the queue at the end of the cycle; consumption in that cycle has no effect

State
=====

``Cfg.fq_lines`` (4) entries: line address, data, first and last valid halfword, fault flag,
predicted-taken flag and target. After a predicted-taken instruction the rest of its line is
invalid. An instruction with any halfword in a faulting line has ``fetch_fault`` set.

Hardware-loop duties (with the hardware-loop unit)
==================================================

The instruction at ``LPENDk`` of an active loop closes the line (the remaining halfwords are
invalid, as after a predicted-taken branch) and the next instruction comes from the
``LPSTARTk`` line. A 32-bit instruction at ``LPENDk`` with address bits [2:1] = 3 is marked to
raise ``EXC_HWLOOP_SETUP``.

Configuration
=============

``fq_lines``.
