=====================================
Omaha-DSP core complex: specification
=====================================

Omaha-DSP is an in-order, dual-issue RV32IMFC DSP core complex with a fixed-point SIMD
extension in the custom opcode space, two 16-bit multiply-accumulates per cycle, two nested
zero-overhead loops, a loop buffer with lockable lines, 192 KB of tightly coupled memory
(npu-control configuration) and a 64-source interrupt controller with bounded entry latency.

This specification is written for the SoC integrator and the verification engineer. It
describes the design as specified. Each unit page carries a status line; a unit marked
"specified, not yet implemented in this release" is defined here but not present in the RTL.

.. toctree::
   :maxdepth: 2
   :caption: Contents

   architecture
   programmers_model
   dsp_extension
   timing
   registers
   integration
   test_plan
   units/fetch
   units/icache
   units/align
   units/loop_buffer
   units/hwloop
   units/decode_issue
   units/pipe_ctrl
   units/integer_pipes
   units/lsu
   units/mac
   units/branch_file
   units/fpu
   units/irq_trap
   units/shadow_stack
   units/tcm
   units/axi_slave
   units/biu
   units/pmp
   units/debug
   units/trace

Conventions
===========

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Term
     - Meaning
   * - cycle
     - one period of the core clock ``clk_i`` (400 MHz, 2.5 ns)
   * - F1, F2, D, E1, E2, W
     - the six pipeline stages: fetch 1, fetch 2, decode/issue, execute 1, execute 2,
       write-back/commit
   * - slot 0, slot 1
     - the two issue slots (execution pipes); they are not program order
   * - line
     - one 64-bit fetch word, aligned to 8 bytes
   * - distance *n*
     - a consumer issued *n* issue cycles after its producer
   * - stall
     - a cycle in which an instruction that is ready in D does not issue
   * - bubble
     - a cycle in which D has no instruction to present
   * - RO, RW, W1C, WARL
     - read-only; read/write; write 1 to clear; write any, read legal
   * - Cfg
     - the configuration constant (``od_cfg_t``) the design is built with

Reference document
==================

The addressing modes, saturation, rounding and fractional arithmetic follow the treatment in
"Scalable DSP Core Architecture Addressing Compiler Requirements", chapter 2: section 2.2,
Saturation; section 2.3, Rounding; section 2.5, Hardware Loops; section 2.6, Addressing
Modes; section 2.7, Multiple Memory Banks; section 2.10, Real-Time Requirements. Its
instruction encoding, sizes and benchmarks are not used.
