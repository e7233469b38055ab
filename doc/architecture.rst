============
Architecture
============

Overview
========

The core complex ``od_top`` holds one core, three tightly coupled memories (ITCM, X DTCM, Y
DTCM), an interrupt controller, an AXI4 slave port into the TCMs, an AXI4 master port (bus
interface unit) for everything outside them, and an APB debug port in its own clock domain.
The organization is a modified dual-Harvard load-store architecture: one instruction memory
and two data memories that a single instruction can read in the same cycle ("Scalable DSP Core
Architecture Addressing Compiler Requirements", section 2.7, Multiple Memory Banks).

Block diagram
=============

::

                     irq_i[N]                      dbg APB (dbg_clk_i, 100 MHz)
                        |                                 |
                  +-----v----------------+        +-------v--------+
                  | interrupt controller |        |   debug unit   |
                  | priority + morphing  |        | (sync cells)   |
                  +-----------+----------+        +-------+--------+
                              | irq request               | halt/step/access
   +--------------------------v---------------------------v-------------------------+
   | core                                                                          |
   |  F1/F2                 D                     E1 ........ E2 ........ W          |
   | +--------+  lines  +--------+  instr[2] +-----------------------------------+   |
   | |od_fetch|-------->|od_align|---------->| od_decoder x2, issue, scoreboard  |   |
   | |BTB BHT |<--------|fetch q.|<----------| slot 0: ALU BRANCH LSU/AGU CSR SYS|   |
   | |RAS     | redirect|loop buf|issue_count| slot 1: ALU MUL DIV MAC SIMD FPU  |   |
   | |hw-loop |         +--------+           | branch file, shadow stack, traps  |   |
   | |end det.|                              +--+-------------+-------------+----+   |
   | +---+----+                                 | X port      | Y port      | AXI    |
   +-----|-------------------------------------|-------------|-------------|--------+
         | ITCM port                           |             |             |
   +-----v-----+                         +-----v-----+ +-----v-----+ +-----v------+
   | od_tcm    |                         | od_tcm    | | od_tcm    | | bus        |
   | ITCM      |                         | X DTCM    | | Y DTCM    | | interface  |
   | 2 banks   |                         | 2 banks   | | 2 banks   | | unit (BIU) |
   +-----^-----+                         +-----^-----+ +-----^-----+ +-----+------+
         |          slave port (per TCM)       |             |             |
   +-----+-------------------------------------+-------------+----+  AXI4 master
   |                     AXI4 slave port (od_axi_slave)            |  64-bit
   +---------------------------------^-----------------------------+
                                     | AXI4 slave, 64-bit, 4 IDs

Pipeline
========

Six stages. Every stage boundary is a register; the pipeline advances as a whole (a stall in
E1 holds D, F2 and F1 behind it through the fetch queue's back-pressure).

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Stage
     - Owner
     - Work
   * - F1
     - ``od_fetch``, loop buffer, hardware-loop end detection
     - Next-pc select (sequential, predicted target, loop back edge, redirect); ITCM request for
       the line containing pc (address registered into the RAM at the end of F1); BTB and
       bimodal lookup; loop-buffer tag compare (a hit suppresses the ITCM request).
   * - F2
     - ``od_fetch``
     - ITCM or loop-buffer data returns; BTB hit evaluated; a predicted-taken hit redirects F1
       in the next cycle; the line and its prediction are written into the fetch queue at the
       end of F2.
   * - D
     - ``od_align``, ``od_decoder`` x2, ``od_issue``
     - Up to two instructions realigned at any halfword; RVC expansion and decode; register
       file read with write-through from W; pairing and scoreboard; issue count returned to the
       align unit in the same cycle.
   * - E1
     - ``od_alu`` x2, ``od_branch_unit``, ``od_mul`` stage 1, ``od_div``, MAC stage 1, AGU,
       LSU
     - Operand forwarding from the E2 and W registers; ALU; branch resolution; predicate
       evaluation; address generation and pointer update; DTCM request; store-buffer
       allocation; multiplier partial products; MAC products.
   * - E2
     - LSU, ``od_mul`` stage 2, MAC stage 2, FPU
     - DTCM data returns; load alignment, sign extension and store-buffer forwarding; product
       summation; accumulate, saturation, accumulator extraction; FPU stage 2.
   * - W
     - ``od_core`` (commit), ``od_csr``, trap unit, shadow stack
     - Register-file write; commit in program order; exceptions and interrupts taken
       (precise); stores committed in the store buffer; CSR reads and writes; hardware-loop
       count decrement; accumulator file write; FPU rounding stage.

Issue slots and pairing
=======================

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Slot
     - Units
   * - 0
     - LSU (loads, stores, pointer loads and stores, dual X/Y load, FP loads and stores),
       BRANCH (branches, JAL, JALR), ALU, CSR, SYS, FLAG, AGU, LOOP
   * - 1
     - ALU, MUL, DIV, MAC, SIMD, FLAG, FPU (arithmetic, moves, compares, conversions)

Two instructions presented in D issue together when all of these hold:

#. both are valid, and one can go to slot 0 and the other to slot 1 (the older instruction
   may take either slot; a program-order bit travels with the pair);
#. neither is CSR or SYS (these issue alone);
#. the younger does not read a register written by the older, in any class (integer, FP,
   accumulator, branch-file flags);
#. they do not write the same register;
#. neither is blocked by the scoreboard or by a structural hazard (busy divider, full store
   buffer).

Issue is in order: if the older instruction cannot issue, neither issues. If only the older
issues, the issue count is 1. Retirement (``rvfi_o``) is in program order, ``rvfi_o[0]`` the
older.

Units and interfaces
====================

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Unit (module)
     - Stages
     - Interfaces
   * - fetch (``od_fetch``)
     - F1, F2
     - ``redirect_i`` (``od_redirect_t``), ``bp_update_i`` (``od_bp_update_t``),
       ``fetch_enable_i``, ``boot_addr_i``; ITCM port ``itcm_req_o`` / ``itcm_rsp_i``
       (``od_tcm_req_t`` / ``od_tcm_rsp_t``); lines to the align unit.
   * - align (``od_align``)
     - F2/D
     - ``instr_o[2]`` (``od_fetch_instr_t``, ``instr_o[0]`` older), ``issue_count_i``,
       ``redirect_i``.
   * - core (``od_core``)
     - D to W
     - ``instr_i[2]``, ``issue_count_o``, ``redirect_o``, ``bp_update_o``; X and Y DTCM ports;
       ``sleeping_o``; ``rvfi_o[2]`` (``od_rvfi_t``); interrupt, peripheral, bus-interface,
       PMP and debug ports. The back-end top: it instances the four stage modules below and
       the units that span stages (``od_pipe_ctrl``, ``od_hwloop``, ``od_pmp``,
       ``od_dbg_ctrl``), connected by name.
   * - D stage (``od_stage_d``)
     - D
     - decoders, integer and FP register files, ``od_issue``; the E1 registers
       (``od_e1_t``: decoded instruction, operands, sequential and taken target pc, and the
       compares of the prediction with both).
   * - E1 stage (``od_stage_e1``)
     - E1
     - forwarding (``od_fwd``), ALUs, branch file (``od_flag_pipe``), branch resolution,
       ``od_mul``, ``od_div``, ``od_fpu``, ``od_dsp_pipe``; the E2 registers (``od_ex_t``).
   * - memory pipe (``od_mem_pipe``)
     - E1, E2, W
     - ``od_agu`` and ``od_lsu`` of pipe 0: E1 result ``od_mem_e1_t``, E2 load data
       ``od_mem_e2_t``, store commit at W, DTCM ports.
   * - W stage (``od_stage_w``)
     - E2, W
     - the E2-to-W step, the W registers, ``od_ext_access``, ``od_commit``, the flush from
       W, the register-file write ports and ``od_retire``.
   * - decoder (``od_decoder``, ``od_rvc_expander``)
     - D
     - ``od_fetch_instr_t`` in, ``od_decoded_t`` out; combinational.
   * - issue and scoreboard (``od_issue``)
     - D
     - decoded pair in; per-slot issue enables and operand-forwarding selects out.
   * - register file (``od_regfile``)
     - D, W
     - 4 read ports in D, 3 write ports at W (two slots and the dual-load second
       destination), write-through.
   * - LSU (``od_lsu``) and store buffer (``od_store_buffer``)
     - E1, E2, W
     - X and Y DTCM requests; 4-entry store buffer (``Cfg.sb_entries``) allocated in E1,
       committed at W, drained in order; load forwarding.
   * - CSR file (``od_csr``)
     - W
     - CSR read and write at W; trap entry and return state; counters.
   * - ALU (``od_alu``) x2
     - E1
     - combinational, one per slot.
   * - multiplier (``od_mul``)
     - E1, E2
     - 16x16 partial products in E1, sum in E2; ``valid_i``, ``en_i``.
   * - divider (``od_div``)
     - E1
     - ``start_i``, ``kill_i``, ``retire_i``, ``done_o``; radix 4, 18 cycles; a killed
       operation completes in the unit for its replay.
   * - branch unit (``od_branch_unit``)
     - E1
     - combinational; condition, next pc (targets formed in D, JALR's rs1 + imm in E1),
       whether it equals the sequential and the predicted pc.
   * - TCM (``od_tcm``) x3
     - F1/F2 or E1/E2
     - core port and slave port (``od_tcm_req_t`` / ``od_tcm_rsp_t``); two banks each,
       interleaved on address bit 3; per-bank arbiter with starvation counter.
   * - loop buffer (in the front end)
     - F1, F2
     - tag lookup in F1, data in F2; fill from the ITCM line in F2; lock control from the
       LOOP unit and ``LBCTL``; debug read port.
   * - hardware-loop unit
     - F1 (end detection), W (count)
     - loop registers from LP.SETUP (E1) and CSR writes (W); speculative counts in fetch,
       committed counts at W.
   * - MAC unit (``od_mac``)
     - E1, E2, W
     - operation entry in E1, accumulate in E2, accumulator file written at W; flags to the
       branch file; accumulators to the shadow stack.
   * - SIMD ALU (``od_simd_alu``)
     - E1
     - combinational, slot 1; saturation flag out.
   * - branch file (``od_flag_alu``, ``od_pred_eval``)
     - E1, W
     - static flags f0..f7, dynamic Z, N, V; predicate evaluation for every extension
       instruction in E1.
   * - AGU (in the LSU)
     - E1
     - eight pointer registers with modifier, base, length and mode; post/pre-modify,
       indexed, modulo, bit-reversed.
   * - FPU
     - E1, E2, W
     - IEEE 754 single precision; pipelined add, multiply, fused multiply-add; iterative
       divide and square root holding E1.
   * - interrupt controller
     - before F1
     - ``irq_i``, memory-mapped registers at ``Cfg.periph_base``; resolved request to the
       trap unit after a 2-cycle priority pipeline.
   * - trap unit and shadow stack
     - W
     - exception and interrupt entry, return, tail-chaining; frame push and pop.
   * - AXI slave (``od_axi_slave``)
     - own pipeline
     - AXI4 slave port in; one ``od_tcm`` slave port per TCM out.
   * - bus interface unit (``od_biu``)
     - F1/F2 and E1/E2
     - fetch and data requests outside the TCMs; AXI4 master port out; imprecise store
       error to the interrupt controller.
   * - PMP
     - F1, E1
     - ``Cfg.pmp_regions`` regions; checks fetch, load and store addresses.
   * - debug unit
     - own clock domain
     - APB slave; halt, resume, step, register, memory and loop-buffer access to the core
       through synchronizers.

Build status of this release
============================

The build order is: base core (fetch, align, decode and issue, integer pipes, LSU with store
buffer, CSR file and exceptions, TCMs, top level); then the loop buffer and hardware loops,
the MAC unit, the shadow stack and the interrupt timing, the FPU; then the AXI ports, PMP and
debug. Each unit page states its status.
