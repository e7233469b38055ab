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
     - E1 (34 cycles)
     - ``start_i`` in t, ``busy_o`` t+1..t+33, ``done_o`` pulse in t+33 with the result;
       ``kill_i`` aborts at once; RISC-V results for divide by zero and overflow; no early
       out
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
younger partner) for 34 cycles; a flush or interrupt kills it and it is replayed from the
start. A mispredict in E1 redirects the front end in the same cycle.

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

Configuration
=============

None.
