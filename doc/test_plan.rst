=========
Test plan
=========

The tests and the reference model are written from this specification. Expected values come
from the reference model, from QEMU, or from figures of this specification, never from the
design. "Exists" means the test is in the repository; "planned" means it is not written yet.
This plan records no results: it was written without running the tests.

Environment
===========

::

   dv/tests/cases/*.S, *.c ---> gcc-riscv64-unknown-elf (rv32imfc_zicsr, .insn for the
                                extension) ---> ELF
                                                  |
   +----------------- od_tb_top ------------------v-----------------------------------+
   |  clocks 400 / 100 MHz, resets, ELF load (od_tb_elf): backdoor or AXI, watchdog    |
   |                                                                                   |
   |  od_env                                                                           |
   |   +- od_rvfi_monitor ---> od_scoreboard <---DPI---> C++ reference model (dv/model)|
   |   |        |                                                                      |
   |   |        +----------> od_coverage (covergroups)                                 |
   |   +- od_axi_master_agent  (drives the AXI slave port: bursts, backpressure)        |
   |   +- od_axi_slave_agent   (memory behind the AXI master port: latency, SLVERR)    |
   |   +- od_apb_agent         (debug port, dbg_clk_i domain)                          |
   |   +- od_irq_agent         (levels and edges on irq_i)                             |
   |                                                                                   |
   |  DUT: od_top or od_top_sensor_hub, assertions on (OD_ASSERT_ON)                   |
   +-----------------------------------------------------------------------------------+
   commit trace ---> dv/scripts/qemu_cmp.py <--- qemu-system-riscv32 -d cpu,fpu,nochain

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Part
     - Role
   * - reference model (``dv/model``)
     - transaction-level C++ model of the programmer's model (RV32IMFC, Zicsr, M/U, precise
       traps, the DSP extension); one instruction per DPI call; no timing
   * - scoreboard
     - every retired instruction, in program order: pc, encoding, destinations and data,
       memory access, trap. ``mcycle``/``minstret`` reads are copied from the design. The
       first mismatch fails the test.
   * - QEMU comparison
     - base-ISA and F programs and the constrained-random streams are also compared with
       ``qemu-system-riscv32`` (``-d cpu,fpu,nochain``, one instruction per block), the
       nearest served substitute for ``spike --log-commits`` at rv32imfc; QEMU does not know
       the extension, so only programs without it are compared
   * - agents
     - plain classes (transaction, driver, monitor, agent), no external methodology library
   * - random streams
     - ``dv/scripts/gen_random.py``: constrained-random streams of several kinds (mixed,
       hazards, branches, memory, compressed) on fixed seeds (``RANDOM_STREAMS`` in the
       Makefile)
   * - program checks
     - each program checks its own results and ends by writing to ``tohost``; timing programs
       (``od_timing.h``) measure blocks with ``mcycle`` against this specification's figures
   * - random initial state
     - Verilator ``--x-initial unique --x-assign unique``, ``+verilator+rand+reset+2``
   * - formal
     - SymbiYosys on small control blocks (``dv/formal``); the same properties run as SVA in
       simulation

Both configurations run every applicable test.

Feature list
============

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Feature
     - Tests
     - Cover points
   * - RV32I arithmetic, logic, shifts
     - ``alu_reg``, ``shifts``, ``lui_auipc`` (exist; QEMU)
     - ``cg_insn`` class x slot
   * - branches, jumps, prediction
     - ``branches``, ``jumps`` (exist; QEMU); ``timing_btb_alias`` (BTB set aliasing within
       and beyond the two ways), ``timing_ras`` (return stack nested 1 to ``ras_depth`` + 1
       deep) (exist, both configurations, make test)
     - ``cg_insn``; planned ``cg_bp``: BTB hit/miss, direction, RAS push/pop/overflow,
       straddling branch
   * - M extension
     - ``muldiv`` (exists; QEMU)
     - ``cg_insn``; divide by zero, overflow
   * - C extension, realignment, straddling
     - ``compressed`` (exists; QEMU)
     - planned ``cg_align``: 32-bit at each halfword offset, straddle, bundle of two 16-bit
   * - dual issue and pairing
     - ``dual_issue_hazards`` (exists; QEMU), ``timing_dual_issue`` (exists)
     - ``cg_pair`` class x class; ``cg_cycle`` 0/1/2 retired
   * - hazards and forwarding
     - ``timing_alu_alu``, ``timing_load_use``, ``timing_mul_use``, ``timing_div`` (exist)
     - ``cg_stall`` stall lengths
   * - loads, stores, store buffer
     - ``loads_stores``, ``misaligned`` (exist); ``timing_sb_partial`` (exists, known failure:
       SB, SH then LW or LH of the covering word replay at 6 cycles, full coverage forwards
       with no stall; the model checks every value); ``sb_full`` (planned)
     - planned ``cg_sb``: occupancy 0..4, full, forward full/partial, drain blocked
   * - CSRs, counters
     - ``csr`` (exists); ``hpm_events`` (exists, known failure: event selects, inhibit, exact
       counts of load-use stalls, mispredicts, divide busy cycles and dual retirements over
       n and 2n copies of a block); ``timing_csr_fence`` (planned)
     - every CSR read and written
   * - traps and privilege
     - ``traps``, ``user_mode`` (exist)
     - ``cg_trap`` cause x class
   * - programs
     - ``sort``, ``crc``, ``matmul``, ``fir`` (exist; QEMU)
     - 
   * - random streams
     - ``random_<kind>_<seed>`` (exist; npu-control with QEMU and the model, sensor-hub with
       the model)
     - ``cg_insn``, ``cg_pair``
   * - mispredict and taken-branch timing
     - ``timing_mispredict``, ``timing_taken_branch`` (exist); ``timing_branch`` (planned:
       not-taken, return)
     - 
   * - predication and branch file
     - ``dsp_pred``, ``dsp_flags`` (planned)
     - planned ``cg_pred``: predicate 0..14 x true/false x unit; flag forwarding distance
   * - SIMD ALU
     - ``dsp_simd`` (planned; every lane edge value, saturation)
     - planned ``cg_simd``: op x saturated
   * - MAC unit
     - ``dsp_mac``, ``dsp_acc_ext``, ``timing_dsp`` (planned); ``od_mac`` unit test (planned)
     - planned ``cg_mac``: op x saturating x rnd x fmt x clamped; back-to-back same
       accumulator
   * - AGU and addressing modes
     - ``dsp_agu_modes``, ``dsp_plxy`` (planned)
     - planned ``cg_amode``: amode x pointer mode x wrap (above, below) x bit-reverse carry
   * - hardware loops
     - ``hwloop_basic``, ``hwloop_corners``, ``hwloop_nested_shared_end``, ``timing_hwloop``
       (planned)
     - planned ``cg_loop``: set-up error kind, one-instruction body, compressed end,
       straddling end, shared end, early exit, trap and interrupt in body, CSR read in body
   * - loop buffer
     - ``lb_hit_miss``, ``lb_lock`` (planned)
     - planned ``cg_lb``: hit, miss, fill, replacement of non-executed, all-locked set,
       slave invalidation
   * - FPU
     - ``fp_arith`` (every arithmetic, sign-injection, min/max, compare, classify and move
       instruction), ``fp_round`` (five static modes and the dynamic mode; conversions at the
       integer limits), ``fp_special`` (canonical NaN, infinities, overflow, subnormals and
       underflow, fused multiply-add rounding once), ``fp_csr`` (fflags accrual, fcsr, reserved
       static and dynamic rounding modes trap), ``fp_ldst`` (FLW, FSW and the four compressed
       forms), ``fp_misaligned``, ``fp_hazards`` (FP load-use, FMA chains, FDIV/FSQRT with
       dependents and independents, FP operation right after a write of frm or fcsr, FP and
       integer cross-class hazards, write after write, FDIV/FSQRT cancelled on the wrong path
       of an older mispredicted branch), ``timing_fpu`` (latencies of the timing table),
       random ``fp`` streams (exist; all but ``fp_misaligned`` and ``timing_fpu`` also against
       QEMU); ``od_fpu`` unit test (exists); FDIV/FSQRT cancelled and replayed by an
       interrupt (planned, with the interrupt unit)
     - planned ``cg_fpu``: op x rounding mode x flags x subnormal/NaN/infinity
   * - interrupt controller and trap unit
     - ``irq_basic``, ``irq_preempt``, ``irq_tail_chain``, ``irq_morph``, ``irq_return``,
       ``irq_latency_worst`` (planned)
     - planned ``cg_irq``: source, priority, level/edge, nesting depth, tail-chain, morph up
       and down, threshold
   * - shadow stack
     - ``irq_overflow``, ``irq_hwloop`` (``make test``)
     - overflow, refill, DEPTH 0..capacity
   * - TCM arbitration
     - ``od_tcm`` formal (exists); ``tcm_starvation`` (planned)
     - planned ``cg_bank``: core/slave conflict per bank, starvation grant
   * - AXI slave
     - top level (exist, make test): programs loaded through the AXI slave port
       (``+load=axi``: INCR bursts of 1 to 32 beats, four IDs outstanding, before
       ``fetch_enable_i``) and read back against the ELF with SLVERR just past the ITCM and
       the Y DTCM (``+axi_readback``): ``alu_reg``, ``loads_stores``, ``fir``, ``dsp_plxy`` on
       both configurations; DMA traffic during a program (``+axi_traffic``): ``bench_fir``
       (make bench), ``corner_plxy_axi_wrap``, ``plxy_axi_both`` (``+axi_traffic=both``: FIXED
       bursts into bank 0 of both DTCMs under dual X/Y loads; data exact, stall within
       2 * ceil(C / 9) of the timing chapter). R and B backpressure and delayed valids on the
       slave port (``+axi_slv_ready=PCT``, ``+axi_slv_valid=PCT``): ``loads_stores`` with
       ``+load=axi +axi_readback``, ``plxy_axi_both``, ``corner_plxy_axi_wrap``.
       ``od_axi_slave`` unit testbench (exists)
     - planned ``cg_axi``: burst type x length x size x ID, SLVERR, 4 outstanding
   * - bus interface unit
     - top level (exist, make test): ``axi_mem``, ``axi_errors`` with random latency and
       backpressure and with out-of-order responses across IDs (``+axi_mem_ooo``;
       ``+expect_reorder`` requires one); ``axi_ooo_errors`` (SLVERR load faults while code
       runs from the AXI memory, in and out of order). Device window at ``0xA000_0000`` with
       per-address read and write counts checked against the program's table
       (``+axi_counts``): ``axi_dev_mispredict`` (device loads on wrong paths never reach the
       bus), ``axi_dev_irq`` (an interrupt during a delayed device read, ``+axi_dev_latency``,
       does not repeat it; known failure), ``timing_mispredict_axi`` (3 cycles with a
       wrong-path AXI load); peripheral loads and stores ``timing_periph_load`` (known
       failure), ``timing_periph_store``
     - outstanding 1..max, latency, SLVERR and DECERR per traffic type
   * - PMP
     - ``pmp_modes`` (planned)
     - mode x permission x privilege x lock
   * - debug
     - ``dbg_halt_step``, ``dbg_access``, ``dbg_bp_wp``, ``dbg_lb_read`` (planned)
     - halt cause, step over each instruction class, access space
   * - reset under traffic
     - ``axi_dev_mispredict`` with ``+reset_at=400 +axi_traffic=both`` (exists, make test):
       reset asserted in a cycle with bursts in flight on both AXI ports; the program runs
       again with the model restarted; after the reset no slave-port response is lost or
       unexpected, the slave traffic's data are exact and the device counts are those of the
       run after the reset
     - 
   * - performance
     - ``bench_fir``, ``bench_fir_rv32``, ``bench_fir`` with AXI slave traffic into the Y
       DTCM, ``bench_control`` (exist, make bench)
     - ``bench_fir`` runs its kernel in the two nested hardware loops: the testbench fails it
       unless no line of the outer loop body is read from the ITCM after the first outer
       iteration (also in make test)

Mandatory corner cases
======================

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Case
     - Test (planned unless marked)
     - Check
   * - interrupt on the last instruction of a loop body while the loop buffer refills after a
       mispredict inside it
     - ``irq_hwloop``
     - ``mepc`` = ``LPSTART`` or fall-through as specified; count exact; entry latency within
       12 cycles; results equal the model
   * - dual X/Y load and an AXI burst hitting one bank in the cycle a modulo pointer wraps
     - ``corner_plxy_axi_wrap`` (exists, make test, both configurations, with
       ``+axi_traffic=fixed +axi_traffic_bank=0 +expect_wrap_conflict``)
     - both loads and the burst data exact; starvation bound respected; pointer wraps to the
       specified value; the testbench requires a slave request for the bank in a wrap cycle
   * - MAC in E2 feeding a predicated instruction in the paired slot, with an interrupt
       between them
     - ``corner_mac_pred_irq``
     - the MAC commits before entry; the predicated instruction replays after return with
       the restored flags; model equality
   * - shadow-stack overflow while morphing raises a pending source
     - ``corner_shadow_morph``
     - overflow exception, spill, then the raised source is taken first; frames restored in
       order
   * - single step across a loop end
     - ``corner_step_loop_end``
     - ``DBG_DPC`` = ``LPSTART`` (count left) or fall-through; count decremented once

Targets
=======

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Metric
     - Target
   * - line and branch coverage
     - 90 % of the RTL, every exclusion with a reason
   * - functional coverage
     - every cover point of this plan hit; read from the Verilator coverage data file
   * - formal
     - SymbiYosys proofs of ``od_fifo``, ``od_spill_reg``, ``od_arb_fixed``, ``od_arb_rr`` and
       the ``od_tcm`` arbiter (exist in ``dv/formal``); planned: store-buffer pointers, AXI
       slave outstanding counters, BIU credit counters
   * - mutation
     - 30 one-line RTL faults drawn once with ``shuf`` across the units, half in control
       logic, kept in one table (old text, new text, catching test); each run against its
       test in the smallest configuration that has the line; survivors get a test or an
       equivalence proof; at most two waived with a reason

CI targets
==========

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Target
     - State
     - Content
   * - ``make lint``
     - exists
     - Verilator ``--lint-only -Wall`` and slang on both configurations; Verible format check
   * - ``make elab``
     - exists
     - Yosys (``read_slang``) on both configurations: no unintended latch, combinational
       loop, undriven or multiply driven net
   * - ``make test``
     - exists
     - every program of ``dv/tests/cases/tests.list`` on its configurations with the
       scoreboard, the QEMU comparisons and the random streams
   * - ``make bench``
     - exists
     - the performance programs on npu-control (``bench_fir``, ``bench_fir_rv32``,
       ``bench_fir`` with AXI slave traffic into the Y DTCM, ``bench_control``), printing the
       measured figures and whether each target is met; it fails if a figure is missing or the
       FIR inner-loop target (2 MACs and IPC >= 1.9, no ITCM read after the first iteration)
       is not met
   * - ``make coverage``
     - planned
     - the test suite with coverage collection and the 90 % check
   * - ``make formal``
     - planned
     - every ``dv/formal/*.sby``
   * - ``make mutants``
     - planned
     - the mutation table

A test that has passed keeps passing; a failing new test stays in the list as
``known-fail`` with its reason.
