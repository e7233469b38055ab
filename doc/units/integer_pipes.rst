==============
Integer pipes
==============

Status: in this release (``od_alu`` x2, ``od_branch_unit``, ``od_mul``, ``od_div`` in
``rtl/core``, instanced in the E1 stage module ``od_stage_e1`` with the forwarding network
and the E2 registers; the SIMD ALU ``od_simd_alu`` in pipe 1 through ``od_dsp_pipe``).

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 18 10 14 58

   * - Unit
     - Pipe
     - Stages
     - Function and interface
   * - ``od_alu`` (two)
     - 0 and 1
     - E1
     - RV32I arithmetic, logic, shifts, compares, LUI (``ALU_PASS_B``), AUIPC; combinational
   * - ``od_branch_unit``
     - 0
     - E1
     - condition and next-pc select; combinational. The sequential pc (pc + 2/4, also the
       link address), the taken target pc + imm and the compares of the predicted pc with
       both come from D (branch resolution below); JALR adds rs1 + imm here (bit 0 cleared)
       and compares the sum with the sequential and the predicted pc
   * - ``od_mul``
     - 1
     - E1, E2
     - 16x16 partial products registered in E1 (``valid_i && en_i``), summed and the half
       selected in E2; MUL, MULH, MULHSU, MULHU
   * - ``od_div``
     - 1
     - E1 (18 cycles)
     - radix 4: ``start_i`` in t (set-up), 16 iterations of two quotient bits in
       t+1..t+16, ``done_o`` in t+17 with the result; ``kill_i`` detaches the operation
       from E1 and the unit completes it and holds the result with its tag (section
       "Divide cancel and replay"); RISC-V results for divide by zero and overflow; no
       early out
   * - ``od_simd_alu``
     - 1
     - E1
     - custom-1 operations: the decode, one 35-bit adder split into lanes by separator bits
       (with a subtract and a rounding carry per lane, saturation, minimum and maximum,
       halving) and the one-hot result select; SEL.B, a byte multiplexer under the lane mask
       f4..f7 that the branch file forwards into E1 (``lmask_i``); ``sat_o`` for V;
       combinational. It instances two submodules, combinational too, whose results it
       selects: ``od_simd_shift`` (the lane shifts SLL, SRL, SRA, SLLS of halfwords and
       bytes, SLLS.W, CLIP.W and CLIPU.W, and the rs1 >>> n operand and rounding increment
       of SRAR.W, SRARC.W, SRARI.H and SRARCI.H, which the adder sums; barrel shifters and
       equality compares, no adder of operand width) and ``od_simd_conv`` (lane conversions, absolute
       differences and packs). Standalone synthesis of an earlier form of the unit (before
       SEL.B, one module with the shifts; not rerun since) (Yosys and OpenROAD, ASAP7 slow
       corner, before placement, indicative): 3,248 cells, operands to result 1.66 ns,
       operation to result 1.79 ns

Hazards
=======

Forwarding from the E2 and W result registers into E1 operands of both pipes; load and MUL
results are not forwardable to a consumer at distance 1 (1 stall). A divide holds E1 (and its
younger partner) for 18 cycles; a flush or interrupt squashes it and it is replayed, taking
the result its unit completed meanwhile when the tag matches (below).

Divide cancel and replay
========================

``od_div`` keeps, besides the iteration registers, which hold the result from the end of the
iterations (state ``ItDone``) until the next set-up or the divide's retirement, a tag
(operation, ``rs1`` and ``rs2`` values, captured at every start) and the state of the divide in
E1: attached (it owns the unit), comparing (its first cycle found a squashed operation). The rules and cycle counts are the timing chapter's (section "Divide
cancel and replay"); the unit's side:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Unit
   * - ``start_i``, unit idle, or done with its divide in E2 or W (``take_i`` marks them)
     - set-up (operand magnitudes, 3 x divisor, result signs) and tag registered; attached
   * - ``start_i``, a squashed operation iterating or done
     - no set-up; the tag compare is registered and the tag rewritten with the new values;
       in t+1 a match attaches the divide to that operation (``done_o`` in t+1 when it is
       done), a miss sets up from the E1 operands (the values the compare saw)
   * - ``kill_i``
     - the divide in E1 is detached; the iteration goes on to ``ItDone``
   * - ``retire_i`` (a DIV or REM retires at W)
     - the done state is left: a divide in program order never reuses a result

The tag compare (66 bits of equality after the E1 forwarding) ends in a flop; the set-up
cycle has one carry chain after the forwarding network (the divisor's magnitude times three,
``~b + ~2b + 2`` or ``b + 2b``, as one carry-save step and an add); an iteration has three
35-bit subtractions in parallel (remainder minus 1, 2 and 3 times the divisor) and a 4:1
select; the result cycle one 32-bit negation. A mispredict in E1 redirects the front end in the same cycle.

Branch resolution
=================

D forms, for each instruction, the sequential pc, the taken target pc + imm (branches and
JAL), the predicted next pc, and three compares: predicted pc equals the sequential pc,
predicted pc equals the taken target, taken target equals the sequential pc (the immediate
equals the instruction length). They travel in the E1 registers (``od_e1_t``). In E1 the
branch unit evaluates the condition on the forwarded operands and selects the next pc and
its compares; a taken JALR uses its own adder and compares. The hardware-loop back edge
(``od_hwloop``) replaces a next pc that equals the sequential pc and is compared with the
predicted pc in E1. A mispredict is the selected compare false, a refetch, or an LP.SETUP;
the resolution is the same, cycle for cycle, as a compare of the resolved next pc with the
predicted one.

Timing
======

ALU and SIMD results meet 2.5 ns with the forwarding muxes (a 32-bit add is about 1.1 ns on
ASAP7); the multiplier splits its 32x32 product over E1 and E2 (a 16x16 multiply is about
1.5 ns). Branch resolution after the forwarding muxes is one compare chain (the condition)
and a select; only JALR has an adder there, followed by an equality compare, which is not a
carry chain. The D-stage adders for the targets run in parallel with issue.

Unit synthesis of ``od_div`` alone (Yosys ``read_slang``, ``synth -flatten``, ``dfflibmap``
and ``abc -D 2500`` on the ASAP7 RVT slow-corner libraries, then OpenROAD with a 2500 ps
clock, ports at zero delay, ``set_max_fanout 16`` and ``repair_design -pre_placement``; no
placement, no wires; indicative only, ``make synth`` not run): 2,032 cells, 222 um2 (34 % in
flops). Worst register-to-register path +1221 ps of slack (an iteration: a trial
subtraction and the digit select into the remainder); operand inputs to registers +1294 ps
(``b_i`` through 3 x divisor, 1206 ps, to which the E1 forwarding network adds its delay, as
for the ALU); ``result_o`` 1109 ps after the clock. As mapped by ABC before buffering the
register-to-register slack is +771 ps and ``start_i`` misses by 21 ps on an unbuffered
load enable of the iteration registers.

Configuration
=============

None.
