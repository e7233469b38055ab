==============
Integer pipes
==============

Status: in this release (``od_alu`` x2, ``od_branch_unit``, ``od_mul``, ``od_div`` in
``rtl/core``; the SIMD ALU ``od_simd_alu`` in pipe 1 through ``od_dsp_pipe``).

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
     - condition, target (JALR clears bit 0), link pc + 2/4; combinational; mispredict
       compares target and direction with the prediction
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
     - custom-1 operations; one 35-bit adder split into lanes by separator bits; ``sat_o``
       for V; combinational

Hazards
=======

Forwarding from the E2 and W result registers into E1 operands of both pipes; load and MUL
results are not forwardable to a consumer at distance 1 (1 stall). A divide holds E1 (and its
younger partner) for 34 cycles; a flush or interrupt kills it and it is replayed from the
start. A mispredict in E1 redirects the front end in the same cycle.

Timing
======

ALU and SIMD results meet 2.5 ns with the forwarding muxes (a 32-bit add is about 1.1 ns on
ASAP7); the multiplier splits its 32x32 product over E1 and E2 (a 16x16 multiply is about
1.5 ns).

Configuration
=============

None.
