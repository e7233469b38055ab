========
MAC unit
========

Status: implemented in this release and in the pipeline: ``od_mac`` (with ``od_mac_mult`` and
``od_mac_acc``, ``rtl/mac``) sits in pipe 1 through ``od_dsp_pipe`` (``rtl/core``); every
custom-0 instruction executes and is checked against the reference model at the top level
(``dsp_mac``, ``dsp_corner``, ``dsp_smoke``, the ``dspcore`` random streams, ``bench_fir``),
with its timing measured (``timing_mac_b2b``, ``timing_accext_use``, ``timing_pred_off``).
The shadow-stack port (``acc_o``, ``acc_restore_i``) is wired but unused until the interrupt
unit lands.

Function
========

Two 16x16 signed products (or four 8x8, two 16x8, four absolute byte differences, a Q31 x Q15
or a Q31 x Q31 product) per cycle summed into one of four 40-bit accumulators with 8 guard
bits; Q15/Q31 fractional mode with the left shift; saturation to 32 bits; extraction with
truncation, two's-complement or convergent rounding and saturation to 32 or 16 bits, also of
two accumulators into a packed 2x16 result; rounding in the accumulator; the exactly rounded,
saturating Q31 multiply-high into a GPR, and its floor form MULH.WQ. The exact-rule forms
(``xop`` = ``rd[4:2]`` = 1: saturation on the exact 41-bit sum, V on a guard-bit overflow of
the wrapping forms, Q31 x Q31 as the floor of the full 64-bit product) and the rounded Q31 x
Q31 forms (xop 2); the ETSI Q15 forms LMAC, LMSU, LMULT (xop 5: ``L_mult`` clamped in E1,
one saturating add on the exact sum). Operations are defined in the DSP extension chapter (custom-0 and section
"Extended custom-0 operations").

Specified and not built in this release (their encodings decode as illegal): the complex
Q15 MAC and CMULR (xop 1, funct3 011 sub 6, 7), the dual-lane, exchanged and difference MACs
(xop 4), ACC.NORM and ACC.EXTV (funct3 010 sub 7). Their datapath is
given under "Planned datapath" below.

Pipeline placement
==================

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - E1
     - decode and products (``od_mac_mult``; for the ETSI forms one lane's doubled product,
       replaced by 2^31 - 1 when both halves are ``0x8000``, a compare beside the array, with
       the clamp carried to E2 as V): four 17x17 arrays (two for the lanes, two cross
       arrays for Q31 x Q31 and MULHR), four 9x9 byte arrays, four byte subtractors; the
       products are aligned into four 40-bit rows and a rounding carry-in, registered into E2
       when ``e1_en_i``
   * - E2
     - sum and accumulate: one carry-save sum and one adder over bits [71:16] of a 72-bit
       frame in which the accumulator (or its complement for MSU) sits at bit 31 (the Q31
       point of the product). The xop 0 rows and the ACC.ADD source enter at bit 31 too; the
       raw partial products of MULHR, MULH and the exact Q31 x Q31 forms enter at their own
       weights (M1 at 32, M2 and M3 at 16, M0[31:16] at 16; M0[15:0] is alone and carries
       nothing) with the rounding constant 2^30 for the rounded forms. The result is bits
       [71:31]: the exact 41-bit sum, whose 40 low bits are the wrapped value; shift, round and extract (``od_mac_acc``, two ``od_mac_ext``
       for the two halves of ACC.EXT.P), the 48-bit MULHR sum, with the accumulators read from
       the file or forwarded from the W register when W holds a write to the same
       accumulator; saturation; registered into W when ``e2_en_i`` and not ``e2_kill_i``
   * - W
     - accumulator file written at the end of the cycle unless ``w_kill_i``; ACC.EXT GPR
       result and flags Z, N, V presented. V of an exact-rule wrapping form is the overflow
       of the 41-bit sum out of 40 bits, of an exact-rule saturating form the clamp of the
       41-bit sum to 32 bits; xop 0 keeps V = 0 for wrapping forms and clamps the wrapped sum

With no stall an operation in E1 at t commits at the end of t + 2.

In the core (``od_dsp_pipe``): ``e1_valid_i`` is a custom-0 instruction of pipe 1 in E1 with
no exception from D, a true predicate, not squashed by an older mispredict in E1 and not in a
flush cycle; ``e1_en_i`` is the core's E1 advance (E1 may hold for the LSU of the partner);
``e2_en_i`` is 1 (E2 and W of the core never stall); ``e2_kill_i`` is the flush at W;
``w_kill_i`` is set when the pipe-1 instruction in W does not retire (which happens only with
a flush, so E2 is killed too). The operands are the forwarded E1 operands of pipe 1. The W
outputs feed the W result of pipe 1 (``w_gpr_result_o`` for ACC.EXT, also forwarded to E1
consumers from W) and its branch-file write (``w_z_o``, ``w_n_o``, ``w_v_o``).

Interfaces
==========

The port list fixed in the design contract: ``e1_valid_i`` (only for executed, predicate-true
custom-0 instructions), ``e1_op_i``, accumulator indices, field values and operands; stage
enables and kills; ``w_gpr_valid_o`` / ``w_gpr_result_o``; ``w_acc_we_o``; ``w_z_o``,
``w_n_o``, ``w_v_o``; ``acc_o`` (architectural accumulators for the shadow stack and debug);
``acc_restore_i`` / ``acc_restore_data_i`` (shadow-stack return, priority over a W commit).

State
=====

Four 40-bit accumulators (reset to 0); the E2 and W pipeline registers.

Hazards
=======

Back-to-back MACs into one accumulator issue every cycle (forwarding from W): the accumulator
rows of the scoreboard are never busy, because every accumulator reader is a custom-0
instruction that reads in E2. ACC.EXT to a GPR consumer: 1 stall at distance 1 (ACC.EXT in E1
is a late writer of its GPR in the scoreboard). The flags of an accumulator (``w_z_o``, ``w_n_o``, ``w_v_o``,
kept per accumulator in the branch file) to a predicate on that accumulator or an FGET of it:
1 stall at distance 1 (accumulator-flag row of the scoreboard); for ACC.EXT, ACC.EXT.P and
MULHR.WQ the branch file takes Z and N of the GPR from the value written and V from
``w_v_o``, with the GPR's latency; a predicate on a static flag does not wait for a MAC. A predicated-off custom-0 instruction never enters the unit; the next
operation on the same accumulator reads the file or the W register of the last executed one.
A kill in W also kills every younger operation; forwarding from W ignores the kill because the
younger operation is killed too. Interrupt entry with a MAC in E2 (shadow-stack push) waits
for the interrupt unit.

Measured (make test, npu-control and sensor-hub): ``timing_mac_b2b``: back-to-back MACs into
one accumulator, one per cycle, alone or paired with an ALU instruction; ``timing_accext_use``:
ACC.EXT to a dependent instruction, 1 stall; MAC then ACC.EXT, no stall.

Timing
======

E1 holds one 17x17 multiplier array (about 1.5 ns) after a two-level operand multiplexer;
its outputs are aligned by wiring and one row multiplexer. Q31 x Q15 splits the Q31 operand
into its halves on the two lane arrays; the rounding carry uses only the low 16 bits of one
product, so E1 has no adder after the arrays. The exact Q31 x Q31 forms, MULHR and MULH use
the four raw partial products (no shift in E1). E2 holds one carry-save sum of seven terms and
one adder over frame bits [71:16] (56 bits; the accumulator at bit 31, the rows at bit 31 or
at their own weights by a mux whose select is an E2 flop), then the 41-bit overflow and clamp
checks and the saturation mux; ACC.EXT, ACC.EXT.P and ACC.RND one 40-bit rounding increment.
MULHR no longer has an adder of its own. No stage has two carry chains in series.

Standalone synthesis of ``od_mac``, before and after the exact-rule forms, both run the same
way (not a make target): Yosys 0.69 ``read_slang`` of ``od_pkg`` and the four MAC files,
``synth -top od_mac -flatten``, ``dfflibmap`` and ``abc -D 2500`` on the ASAP7 RVT slow-corner
libraries (AO, INVBUF, OA, SIMPLE, SEQ ``_RVT_SS``); OpenROAD ``link_design``, a 2,500 ps clock,
inputs and outputs at the clock edge, ``set_max_fanout 16`` and ``repair_design`` with no
floorplan (which resized cells but inserted no buffers), ideal clocks, no wires;
``report_checks -path_delay max``. Indicative only.

.. list-table::
   :header-rows: 1
   :widths: 22 16 31 31

   * - RTL
     - Cells, area
     - Worst register to register
     - Worst input to register
   * - before (base table only)
     - 13,103 cells, 1,295 um2
     - -150 ps: E2 control flop through the ACC.EXT rounding into ``w_res_q``
     - -487 ps: ``e1_en_i`` as the enable of the E2 registers (unbuffered fanout)
   * - after (exact-rule forms, one 56-bit sum)
     - 13,374 cells, 1,294 um2
     - -336 ps: E2 control flop (``wide`` select) through the 56-bit sum, the 41-bit clamp
       check and the saturation mux into ``w_res_q[32]``
     - -967 ps: ``e1_en_i`` as above
   * - after, with the ETSI forms (the RTL of this page)
     - 13,361 cells, 1,293 um2
     - -463 ps: the same E2 path into ``w_res_q[18]``
     - -1,227 ps: ``e1_en_i`` as above (a NAND2xp33 driving the E2 enables, 1.7 ns)

In this run the first two gates after the E2 control flop (unbuffered fanout, 420 ps) and the
clamp select (290 ps) take about 0.7 ns of the worst path; the carry chain about 1.5 ns. The
wider sum costs 186 ps on the worst E2 path against the previous worst (ACC.EXT), 313 ps in
the run with the ETSI forms (which add no gate to that path: the difference is the mapping of
one abc run against another). The earlier
figure of this page (+0.64 ns, ``repair_design`` before placement, 13,049 cells) came from a
run whose settings are not recorded and that this run does not reproduce: the same RTL gives
-150 ps here. A run with a floorplan, global placement and wire parasitics gave -1.73 ns
before and -2.00 ns after, dominated by wires at 40 % utilisation; neither figure shows
whether E2 closes at 2.5 ns in ``make synth``, which has not been run on this RTL.

Planned datapath (specified forms not built)
============================================

- Complex MAC (xop 1): the four arrays give rr = M0 (h0 x h0), ii = M1 (h1 x h1), ir = M2 and
  ri = M3 with both halves sign-extended (the cross arrays extend by the sign instead of
  zero). E1 rows: real part 2 M0 and the complement of 2 M1 (plus carry-in 1), imaginary part
  2 M2 and 2 M3 (complemented for the conjugate form). E2: a second carry-save sum and 40-bit
  adder for a[k+1] on read port B (which serves ACC.ADD and ACC.EXT.P); each sum with its own
  exact-rule V and clamp. W: a second result register, two accumulator writes and a second
  flag triple (``w_z2_o``, ``w_n2_o``, ``w_v2_o``, destination ``w_dst_q`` + 1) for the branch
  file; forwarding from W compares each E2 read with both W destinations. CMULR uses the two
  adders with 2^14 as the rounding constant and a 16-bit clamp per lane.
- Dual-lane MAC (xop 4 sub 0..2): the two adders of the complex MAC, one row each; exchanged and
  difference forms: M2/M3 (sign-extended) or a complemented M1 row into the one sum.
- ACC.NORM: a 40-bit leading-sign count of port A in E2 (no carry chain); ACC.EXTV: the GPR
  shift amount registered into E2 with the operands, a left shifter beside od_mac_ext.
- Core: the decoded bit ``acc_pair`` and the scoreboard rule of the DSP extension chapter
  (``od_issue``), the second accumulator-flag write of the branch file.

Configuration
=============

Fixed: ``NUM_ACC`` = 4, ``ACC_W`` = 40.
