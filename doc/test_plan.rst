=========
Test plan
=========

The tests and the reference model are written from this specification. Expected values come
from the reference model, from QEMU, or from figures of this specification, never from the
design. "Exists" means the test is in the repository; "planned" means it is not written yet.
This plan records no results (the README has the measured ones).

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
       memory access, trap. ``mcycle``/``minstret`` reads are copied from the design (the
       registers chapter names them the only values a model cannot predict). The first
       mismatch fails the test.
   * - interrupt prediction
     - the model holds a transaction-level interrupt controller (``dv/model/od_model_irq.h``:
       pending state of level and edge sources, enables, trigger, threshold, morphing, the
       two-cycle resolution and the acknowledge suppression, active state, the register map)
       and the trap unit's entry rule (``mie.MEIE``, ``mstatus.MIE`` or U mode, running level,
       W-stage rule, overflow). Only the cycle of each entry and the synchronized inputs come
       from the design (``od_core_probe_if``). An entry, tail-chain or overflow the model does
       not allow fails; so does a request the model allows that is not entered within the
       timing chapter's entry bound. The model takes the entry itself and the handler's first
       instruction must report the model's cause and level. Loads of the controller's
       registers are predicted (the state of the read's response cycle), the handler table
       ``SRC_VEC``, ``IC_SWI`` and the bus-error source included: the bus interface unit's
       failed-write pulse comes from the probe and must be a store the model saw fail. The
       model applies every rule of the trap unit's chapter: ``mstatus.FS``, the 5-bit running
       level with the handler table, the concatenated vector and ``LBCTL.LOCK`` in the frame,
       late arrival with the entry before a CSR instruction, the divide-only forward-progress
       wait, the bus-error source, the exceptions inside a handler (``SH_SAVE``, ``HEXC``,
       ``XNEST``) and ``mstatus.MPRV``
   * - interrupt timing at the pins
     - ``od_irq_latency_meter`` (a program that defines ``irq_lat_go``): a store of the
       program asks the interrupt agent for a pin pulse after a delay; the meter takes c0 at
       the synchronizer's output and the D cycles from the decode probe and times entry (to
       the table word and to the handler's own first instruction), late arrival, tail-chain
       and return against the requirement's bounds (12, 12, 8, 8); ``make bench`` prints the
       figures. An entry that retires next after an MRET is a tail-chain only if its table
       word is the first instruction in D after the MRET's W cycle; otherwise the MRET
       returned (timed to the first instruction in D) and the entry squashed that instruction
       before it retired, as it does a replayed divide still waiting in E1
       (``irq_div_period10``)
   * - initial state
     - the specification leaves the registers and the TCM content undefined after reset; at
       reset release the testbench gives the model the design's integer and FP registers and
       every TCM word the ELF file does not cover, so any legal program passes
       (``nocrt_prologue``: start-up code of its own, prologues saving unwritten registers)
   * - QEMU comparison
     - base-ISA and F programs and the constrained-random streams are also compared with
       ``qemu-system-riscv32`` (``-d cpu,fpu,nochain``, one instruction per block), the
       nearest served substitute for ``spike --log-commits`` at rv32imfc; QEMU does not know
       the extension, so only programs without it are compared
   * - agents
     - plain classes (transaction, driver, monitor, agent), no external methodology library
   * - random streams
     - ``dv/scripts/gen_random.py``: a body of 500 static instructions run 60 times in an
       outer loop (20,000 to 50,000 retired instructions per stream), 14 fixed seeds of
       thirteen kinds on both configurations: mixed, hazard, branch, mem, compressed, fp, trap (ECALL,
       illegal instructions, CSRs), full (integer, FP and DSP instructions, hardware loops,
       ECALL, illegal, misaligned and access-fault traps, user-mode sections, CSRs and
       ``mstatus.MIE`` toggling, AXI and controller accesses, interrupts from the agent on two
       edge and one level source with morphing, and pair templates aimed at both slots), dsp,
       dspcore, ext (accesses outside the DTCMs), dspx and dspxcore (dsp and dspcore with the
       exact-rule and ETSI MAC forms). QEMU compares the first seed of each kind it executes
       (all but full, dsp, dspcore, ext, dspx, dspxcore) on both configurations. ``make test`` prints the number of instructions
       compared with the model and fails below 10,000,000
   * - program checks
     - each program checks its own results and ends by writing to ``tohost``; timing programs
       (``od_timing.h``) measure blocks with ``mcycle`` against this specification's figures
   * - random initial state
     - Verilator ``--x-initial unique --x-assign unique``, ``+verilator+rand+reset+2``
   * - formal
     - SymbiYosys on small control blocks (``dv/formal``); the same properties run as SVA in
       simulation
   * - protocol checkers
     - ``dv/assertions/od_axi_checker.sv`` on the AXI master and slave ports and
       ``dv/assertions/od_apb_checker.sv`` on the debug port, bound in ``od_tb_top`` in every
       top-level run: concurrent assertions written from the AMBA AXI and ACE Protocol
       Specification and the AMBA APB Protocol Specification (sections named in each header),
       independent of the ports' own assertions. AXI: handshake stability, valids low in reset
       and in the first cycle after it, forbidden bursts (a master error on the master port;
       SLVERR on every beat of such a burst on the slave port), AxCACHE encodings, R beats only
       for an outstanding read of their ID with RLAST on the last beat of the oldest one, W
       bursts against AWLEN, a B only for a write whose address and data were accepted, a
       response within 4096 cycles on the slave port. APB: setup then access, PENABLE only
       with PSEL, a stable transfer until PREADY, PSTRB zero in reads, PREADY within 4096
       debug cycles. Not checked: X values (Verilator is two-state), write strobes against the
       beat's lanes, same-ID reordering of equal-length responses (it needs the data). Shown
       to fail, each on a copy of the RTL built without the RTL's own assertions: RLAST on
       every beat of the slave's reads (``a_r_last``, ``loads_stores +load=axi``); AWLEN 1 on
       the master's single-beat writes (``a_w_length``, ``axi_mem``, ``loads_stores``); the APB
       agent starting a transfer without its setup phase (``a_access_entry``, ``alu_reg
       +load=apb``). Their first run found the testbench's own agents with valids high in the
       first cycle of reset and FIXED slave-port traffic of 64 beats (AXI allows 16): both
       agents now drive their valids low in reset and the traffic sends 16-beat FIXED bursts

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
       deep), ``mut_btb_cut`` (a stale BTB mark on the first half of a 32-bit instruction:
       cut once, one redirect, mark dropped), ``timing_target_align`` (16-bit and 32-bit
       targets at every halfword offset of their line: the mispredict penalty, the
       predicted-taken cost and the latency to a target that reads ``mcycle``) (exist, both
       configurations, make test)
     - ``cg_insn``; ``cg_bp`` (exists): resolution taken / not taken x predicted /
       mispredicted, returns; cover properties of ``od_btb``: a hit in each way, a new
       entry, a replacement of the round-robin victim, a straddling branch, invalidation,
       clear; of ``od_ras``: a push onto the full stack, a pop of the empty one, a restore
   * - M extension
     - ``muldiv`` (exists; QEMU)
     - ``cg_insn``; divide by zero, overflow
   * - front end: rewritten code, stale predictions, target alignment
     - ``fe_smc_axi`` and ``fe_smc_store`` (a predicted JAL, a line locked in the loop buffer
       and a branch target rewritten through the AXI slave port or by core stores into the
       ITCM, then FENCE.I: the new code runs),
       ``fe_cut_pred`` (rewritten with no FENCE.I under stale BTB marks: a mark on the first
       half of a 32-bit instruction that straddles two lines is refetched with no_pred, timed
       against the mispredict penalty; marks on a 16-bit and on a 32-bit non-branch resolve
       as mispredicts; a known failure on sensor-hub, whose 8-entry BTB evicts the trained
       mark before the rewrite), ``fe_target_align`` and
       ``fe_target_last`` (32-bit targets at halfword offsets 0..2 and 3: a predicted-taken
       loop costs at most one bubble, a mispredict the fixed penalty)
       (exist, both configurations; the rewrite through ``od_axi_patch_sequence``);
       ``fe_straddle`` (a taken 32-bit branch and a 32-bit hardware-loop end straddling two
       lines, timed against the same bodies without the straddle), ``fe_lpend_mid`` (LPEND0
       on the second halfword of a 32-bit instruction, whose upper half reads as a 32-bit or
       a 16-bit start: that instruction raises EXC_HWLOOP_SETUP at its own pc, mepc and mtval
       its pc, before it does anything), ``fe_lb_while_irq`` (a
       while-loop under LB.LOCK with interrupts inside it whose handlers run other loops: no
       ITCM read of its lines after its first iteration),
       ``fe_axi_code`` (a loop linked into the AXI memory and into the ITCM, results equal,
       with the default latency, random latency and backpressure, and out-of-order responses
       required with ``+expect_reorder``; its throughput printed by make bench) (exist)
     - 
   * - bit-reversed addressing
     - ``mem_bitrev`` (two passes of the 256-point reorder with no reload, PLH over a buffer
       whose length is not a power of two, a quarter-buffer modifier from a non-zero start,
       PLXY with both pointers bit-reversed; each index checked against a software bit
       reversal; exists), ``lsu_bitrev_wrap`` (bit-reversed updates wrapping to offset 0 over
       consecutive passes with no reload: PLW post-modify, PLH pre-modify, PSH post-modify
       and a dual X/Y load with a bit-reversed X pointer; the orders of the specification's
       worked example; exists), ``cov_brev_wrap`` (the worked example with b set by BSET:
       PLW and PLH passes whose last update returns the pointer to b, also with m3 = 19 and
       17, whose bits below the element are not added; exists)
     - cover properties of ``od_agu``: a bit-reversed step, one returning to the base
   * - data accesses to the ITCM
     - ``mem_itcm_code`` (a constant table in the ITCM through a modulo PLW pointer over two
       passes, PLH pre-modify and FLW; a function of 16-bit and 32-bit instructions copied
       into the ITCM by SH, SB and PSW post-modify, run after FENCE.I against the original;
       exists), ``lsu_itcm_data`` (loads of every size and FLW from an ITCM table, stores and
       FSW read back, a load right after a store to the same word, an instruction rewritten
       by the core and run after FENCE.I; exists), ``lsu_itcm_timing`` (back-to-back ITCM
       loads at 3 cycles each, a word store read back; exists), ``fe_smc_store``
     - 
   * - C extension, realignment, straddling
     - ``compressed`` (exists; QEMU); ``od_align`` unit testbench (exists: throughput with
       32-bit instructions at halfwords 0, 1 and 3, 16-bit and mixed streams, random traffic
       with redirects and a reset under traffic, executed marks of the loop buffer; checked
       in every cycle against a model)
     - ``cg_align`` (exists): 32-bit at each halfword offset of its line (offset 3 straddles);
       ``cg_rvc_pair``: bundle of two 16-bit
   * - dual issue and pairing
     - ``dual_issue_hazards`` (exists; QEMU), ``timing_dual_issue`` (exists); ``cov_pairs``
       (exists: each of the 119 older and younger class pairs the pairing rules allow, dual
       issued once; ``HPM_DUAL_RETIRE`` must count 119)
     - ``cg_pair`` older class, younger class and the pair (the pairs the rules forbid are
       ignore bins, each group with its rule); ``cg_cycle`` 0/1/2 retired
   * - hazards and forwarding
     - ``timing_alu_alu``, ``timing_load_use``, ``timing_mul_use``, ``timing_div`` (exist)
     - ``cg_stall`` stall lengths
   * - loads, stores, store buffer
     - ``loads_stores``, ``misaligned`` (exist); ``timing_sb_partial`` (exists: SB, SH then
       LW or LH of the covering word take the cycles of the same pair on another word of the
       row, full coverage forwards with no stall; the model checks every value); ``lsu_misaligned_q15`` (exists: misaligned loads
       in and across 8-byte DTCM rows at the timing of an aligned load, loads past a DTCM's
       end trapping with cause 4, PLW and PLH at odd addresses, loads behind buffered stores,
       a two-tap Q15 filter over an unshifted buffer at every halfword); ``lsu_cross``
       (exists: every load size and both PLXY halves at every byte offset of four rows of each
       DTCM, both bank crossings, each DTCM's last row, store-buffer coverage of either word,
       also under AXI slave bursts), ``lsu_cross_pmp`` (exists: PMP boundaries between the
       granules of a crossing load in user mode), ``lsu_cross_timing`` (exists: a crossing
       load and its use at the cycles of an aligned one); ``cov_sb_full`` (exists: byte, halfword
       and word stores into one Y DTCM bank, one per cycle, under FIXED AXI slave bursts at
       that bank, whose forced slots refuse drains, fill the buffer: ``HPM_SB_FULL`` must
       count; the bytes read back)
     - ``cg_sb`` (exists): occupancy 0..4; cover properties of ``od_store_buffer``: full,
       forwarding full and partial to either load of a dual load, drain refused, squash of
       uncommitted entries
   * - CSRs, counters
     - ``csr`` (exists); ``hpm_events`` (exists, npu-control: event selects, inhibit, exact
       counts of load-use stalls, mispredicts, divide busy cycles and dual retirements over
       n and 2n copies of a block); ``od_hpm`` unit testbench (exists: random events and CSR
       accesses against a model in every cycle, resets under traffic);
       ``timing_csr_fence`` (planned)
     - every CSR read and written
   * - traps and privilege
     - ``traps``, ``user_mode`` (exist); ``cov_traps`` (exists: a trap from every instruction
       class that has one, a LUI, a JAL and a BEQ cut by a loop end on their second halfword
       included, each checked by cause, mepc and count)
     - ``cg_trap`` class (MUL and DIV, which raise no exception, are ignore bins)
   * - programs
     - ``sort``, ``crc``, ``matmul``, ``fir`` (exist; QEMU)
     - 
   * - random streams
     - ``random_<kind>_<seed>`` (exist; both configurations with the model, the first seed of
       each QEMU kind with QEMU too); listed in ``tests.list`` as well: ``random_dspcore_11``,
       ``random_dspcore_12``, ``random_dspcore_13``, ``random_dsp_14`` (both configurations)
       and ``random_fp_9`` (sensor-hub), compared with the model (exist)
     - ``cg_insn``, ``cg_pair``
   * - mispredict and taken-branch timing
     - ``timing_mispredict``, ``timing_taken_branch`` (exist); the return is timed by
       ``timing_ras`` (exists); ``timing_branch`` (planned: not-taken)
     - 
   * - predication and branch file
     - ``dsp_pred`` (compares and flag logic into the static flags, every predicate code true
       and false, a predicated-off instruction of every kind retiring with no change; exists),
       ``dsp_regflags`` (Z, N, V latched by every kind of register write and seen at distance
       1 and 2 and by FGET, V only from saturating forms, x0's constant flags, DSPFLAGS,
       PGET of every pointer field; exists), ``dsp_corner`` (a MAC in E2 feeding a predicated
       instruction or an FGET in the paired slot, MAC chains with a predicated-off MAC;
       exists), ``timing_flags`` (flag to predicate or FGET stalls of ALU, load, MUL, MAC and
       FGET producers; exists), ``timing_pred_off`` (a predicated-off instruction keeps its
       timing; exists); per-register flags: ``pred_regflags`` (a
       base-ISA, load, MUL, ACC.EXT, MAC or PLXY result tested by a later predicated
       instruction with other instructions between, each of Z, N, V, NZ, NN, NV true and
       false, V set by the saturating forms and cleared by base-ISA writes, loads and CSR
       reads, DSPXV and DSPFLAGS layouts, x0's constant flags, FGET of integer and accumulator
       flags, accumulator flags apart from their value, PGET of every pointer field),
       ``pred_timing`` (flags to FGET or a predicate at distances 1, 2, 3, the stall
       max(0, L - d) with L from the timing table, npu-control), ``pred_frame`` (static,
       accumulator and integer V flags and SV saved in the shadow-stack frame and restored by
       MRET over a handler that overwrites them and restores registers with loads) (exist); the
       random streams generate FGET, DSPXV accesses, PGET fields and predicates on the flags
       of base-ISA, load and saturating results
     - planned ``cg_pred``: predicate 0..14 x true/false x unit; flag forwarding distance
   * - SIMD ALU
     - ``dsp_simd`` (exists; every lane edge value, saturation, back-to-back dependent SIMD
       operations, V and SV); ``dsp_simd2`` (the added custom-1 forms: CLS, UNPK, NARS/NARSU,
       rounding shifts at one half, ASX/SAX, HADD/HSUB, unsigned byte forms, packs; exists);
       ``dsp_sel`` (CMPL.cond.B/H into the lane mask and SEL.B under it at distances 1, 2 and
       later, reserved CMPL encodings; exists); ``dsp_smoke`` (the ``od_dsp.h`` intrinsics
       from C; exists); ``mut_slls_w`` (SLLS.W by amounts 16 to 31, exists)
     - planned ``cg_simd``: op x saturated
   * - MAC unit
     - ``dsp_mac`` (every multiply-accumulate, plain and saturating, the accumulator
       operations, ACC.EXT with each rounding, back-to-back chains, guard-bit overflow, flags
       and SV), ``dsp_q31`` (Q31 fractional mode and the added accumulator forms),
       ``dsp_ext_hazards`` (hazards of the Q31 and added forms), ``dsp_ext_illegal`` (their
       reserved encodings trap, also under a false predicate), ``dsp_ext_sweep`` (16 x 16
       operand sweep of the added forms with the flags after each), ``timing_mac_b2b``
       (back-to-back MACs into one accumulator, one per cycle), ``timing_accext_use``
       (ACC.EXT result to a GPR consumer: one stall), ``timing_q31`` (timing of the Q31 and
       added forms) (exist); ``od_mac`` unit testbench (exists: every operation, W output and
       accumulator against the C++ reference model in every cycle)
     - ``cg_mac`` (exists): funct3 x operation; ``cg_mac_b2b``: back-to-back MACs into one
       accumulator; cover properties of ``od_mac`` in E2: ACC.EXT with each rounding, with
       the 16-bit result, clamped, clamped with convergent rounding and clamped 16-bit,
       ACC.RND convergent, a clamped saturating multiply-accumulate, a clamped MULHR
   * - AGU and addressing modes
     - ``dsp_agu`` (the pointer registers and every address mode in linear, modulo and
       bit-reversed modes, pointer stores through the store buffer, address faults),
       ``dsp_plxy`` (every pointer pair, modify forms, both pointers wrapping, forwarding,
       the X and Y faults), ``timing_plxy`` (PLXY one per cycle with post-modify, paired with
       a MAC), ``mem_axi_ptr`` (pointer loads and stores through the AXI master port,
       post/pre-modify, a modulo wrap, an error response as a precise load access fault;
       also with random latency and backpressure) (exist)
     - ``cg_amode`` (exists): pointer load, store, dual load, set-up x mode; cover
       properties of ``od_agu``: a modulo step that wraps above and below, on the X pointer
       and on the Y pointer of a dual load, a bit-reversed step, one whose reversed carry
       returns to the base
   * - hardware loops
     - ``hwloop_basic`` (nested loops, a one-instruction body, 16-bit ends at every
       halfword, a straddling 32-bit end, nested loops sharing their last instruction),
       ``hwloop_random`` (bodies and counts drawn once), ``hwloop_mispredict`` (branches and
       calls inside the body, a branch out of it), ``hwloop_csr`` (loop CSR reads and writes
       inside the body, a loop set up by CSR writes), ``hwloop_setup_trap`` (illegal LP.SETUP
       raises EXC_HWLOOP_SETUP), ``hwloop_trap_body`` (precise exceptions in the body),
       ``dsp_hwloop`` (LP.SETUP of both loops, the loop CSRs, LB.LOCK, LB.UNLOCK, LBCTL),
       ``timing_hwloop`` (back edge 0, set-up 3, exit 0, a shared end 0) (exist);
       ``cov_lp_csr_end`` (a loop-CSR write as the last instruction of a body, stepped at W
       after its write: the body runs its count; exists)
     - ``cg_loop`` (exists): back edge by slot, 16-bit end, straddling end; cover properties
       of ``od_hwloop``: a set-up error, a back edge at commit, a loop CSR written, the loops
       cleared by an interrupt entry and restored by its return, both loops active, both
       with one shared last instruction; planned: early exit
   * - loop buffer
     - ``lb_itcm_reads`` (no ITCM read of a fitting loop body after its first iteration, the
       same cycle count on hits and misses), ``lb_locked_while`` (a branch while-loop under
       LB.LOCK: no ITCM read of its lines after the first back branch, LBCTL), ``lbctl_bits``
       (the ``LBCTL`` fields, ``LOCKED``, ``UNLOCK_ALL`` and ``NOFILL``; below) (exist);
       ``cov_lb_inval`` (exists: AXI slave writes of a line's own word, with random valid
       delays, while a loop of 47 lines, more than the buffer holds, refills every line in
       each iteration, so invalidations meet fills of that line; the loop's sums exact);
       ``od_loop_buffer`` unit testbench (exists: lookups, fills, executed marks,
       invalidations, lock-on-fill, held ways, the fill written in the cycle after F2 and
       debug reads against a model in every cycle; it fails unless a held way moved some
       victim; run against a copy of the RTL whose held ways were ignored, it reported
       fill-way, lookup and debug-tag mismatches)
     - ``cg_lb`` (exists): lookup hit, miss, fill, fill with lock; cover properties of
       ``od_loop_buffer``: a fill into an invalid way, replacing a never-executed line,
       replacing an executed line, a fill refused (every way locked), a lock, invalidation
       by the AXI slave, also of the line being filled, unlock, clear, a victim choice with a
       held way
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
       ``mut_fcvt_rs2`` (FCVT.W[U].S not held by a result in flight to f0 or f1),
       random ``fp`` streams (exist; all but ``fp_misaligned`` and ``timing_fpu`` also against
       QEMU); ``od_fpu`` unit test (exists); ``irq_fpdiv`` (FDIV/FSQRT cancelled by an
       interrupt entry and replayed after MRET, the replay taking the unit's held result
       when its tag matches; exists)
     - planned ``cg_fpu``: op x rounding mode x flags x subnormal/NaN/infinity
   * - interrupt controller and trap unit
     - ``irq_periph``, ``irq_vectored``, ``irq_nested``, ``irq_shadow``, ``irq_overflow``,
       ``irq_random``, ``irq_fpdiv``, ``irq_hwloop``, ``irq_latency``, ``irq_enable`` (each
       enable blocks a pending source: ``mstatus.MIE``, ``mie.MEIE``, ``IC_CTRL.EN``, the
       threshold, ``IE``), ``corner_mac_pred_irq``, the full random streams (exist; every
       entry predicted by the model); ``irq_exc_nested`` (ECALL and an emulated misaligned
       load in handlers at depths 1 and 2, an exception by a handler's first instruction),
       ``irq_div_progress`` (a divide under back-to-back entries), ``irq_div_periodic`` (24
       divides under a pin request every 20 cycles from the interrupt agent),
       ``irq_wfi``, ``mprv``; ``cov_morph_down`` (a waiting source morphed down by one
       every 8 cycles to its limit and back to PRIO when no longer pending, read in
       ``IC_EFFPRIO``); ``cov_irq_levels`` (an entry from thread code at each of the 16
       levels, sources 0 to 15);
       ``irq_latency_pin`` (entry over the combined worst case, a hardware-loop body with the
       store buffer draining, MACs and a divide in flight swept over 48 request points,
       through the vector table and the handler table; return; tail-chain),
       ``irq_late_arrival`` (late arrival timed), ``irq_csr_stream`` (the entry before a CSR
       instruction, timed over a stream of CSR reads), ``irq_levels`` (16 levels and the
       5-bit running level, ``SRC_VEC`` with ``HWV``, ``LBCTL.LOCK`` in the frame),
       ``berr_store`` (failed AXI stores through the bus-error source, ``IC_BERR`` and
       ``IC_BERR_ADDR``, re-entry while the flag stays set), ``fs_state`` (``mstatus.FS`` and
       SD, the illegal F instructions and FP CSRs with FS = Off) (exist; ``irq_latency_pin``
       on npu-control only); ``od_irq_ctrl`` unit testbench (``od_irq_tb``, exists: latency
       and morph step times, random traffic with a reset under it, against a model in every
       cycle)
     - ``cg_irq`` (exists): source, level, shadow-stack depth at entry; cover properties of
       ``od_trap``: tail-chain, pop, shadow-stack overflow and refill; of ``od_irq_morph``: a
       morphing step up, down and held at its limit; of ``od_irq_ctrl``: a winner held back
       by the threshold, by the running level, and with IC_CTRL.EN off
   * - shadow stack
     - ``irq_overflow``, ``irq_hwloop`` (exist, ``make test``)
     - overflow, refill, DEPTH 0..capacity
   * - TCM arbitration
     - ``od_tcm`` formal (exists); ``corner_plxy_axi_wrap`` (slave requests for a Y DTCM bank
       that the core's dual loads hold in consecutive cycles; exists);
       ``tcm_starvation`` (planned)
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
       ``cov_axi_narrow`` (``+axi_traffic=incr +axi_traffic_narrow``, also with backpressure:
       INCR transfers of 1, 2 and 4 bytes and WRAP bursts of 8- and 4-byte beats on one slot
       before the core starts and after each slot write of one writer, each byte checked
       against an image of the slot by the AXI address rules, while the program updates the
       lower half of the Y DTCM; exists). ``od_axi_slave`` unit testbench (exists; both
       configurations; the slave, ``od_debug_mem`` and the TCMs on the synchronized reset, the
       master on the raw one): random traffic with bank conflicts and debugger reads, every
       burst the protocol forbids directed (INCR across 4 KB, WRAP of 3 and 12 beats, WRAP
       from an unaligned address, FIXED of 17 and 256 beats, AxSIZE of 16 and 128 bytes, the
       reserved type; read and write) and at random, each answered SLVERR with nothing
       written; the worst-case beat wait (a read and a write burst and debugger reads on one
       bank the core reads every cycle), every beat's wait checked against the timing
       chapter's bound; the reset-release sweep (first VALID after each of edges 1 to 6 of
       the raw reset, a write and a read in each order). Faults applied once to a copy of
       the RTL, npu-control, seed 1: the ready gate reset to 1 (ready in reset) is caught by
       ``a_no_handshake_in_reset`` at the first edge and, with assertions off, by the sweep
       (the write accepted in the slave's reset never answers: timeout); each refusal term
       of ``od_axi_burst_check`` removed in turn (FIXED over 16 beats, unaligned WRAP,
       AxSIZE wider than the bus served) is caught by the R and B response and data checks
       of the random traffic
     - ``cg_axi`` (exists): master read and write, slave write and read, SLVERR;
       ``cg_axi_slv``: burst type, length; cover properties of ``od_axi_slave_rd`` and
       ``od_axi_slave_wr``: each beat size, every transaction slot and as many IDs as slots
       outstanding at once, R and B backpressure
   * - bus interface unit
     - top level (exist, make test): ``axi_mem``, ``axi_errors`` with random latency and
       backpressure and with out-of-order responses across IDs (``+axi_mem_ooo``;
       ``+expect_reorder`` requires one); ``axi_ooo_errors`` (SLVERR load faults while code
       runs from the AXI memory, in and out of order). Device window at ``0xA000_0000`` with
       per-address read and write counts checked against the program's table
       (``+axi_counts``): ``axi_dev_mispredict`` (device loads on wrong paths never reach the
       bus), ``axi_dev_irq`` (an interrupt during a delayed device read, ``+axi_dev_latency``,
       does not repeat it), ``timing_mispredict_axi`` (3 cycles with a wrong-path AXI load);
       peripheral loads and stores ``timing_periph_load``, ``timing_periph_store``. Known
       failures: ``axi_mem`` with ``+axi_mem_ooo +expect_reorder`` on both configurations (at
       most one external load is in flight and its code is in the ITCM, so no two reads are
       outstanding to reorder; the sensor-hub run passed before external loads were limited
       to one in flight). ``od_biu`` unit
       testbench (exists: random fetch and data requests against a random AXI slave with
       out-of-order R beats and errors, checked against a byte-accurate model)
     - outstanding 1..max, latency, SLVERR and DECERR per traffic type
   * - PMP
     - ``pmp`` (CSR WARL rules; NA4, NAPOT and TOR entries in user mode, a denial by a
       lower-numbered entry, a read-only store, unmatched load and fetch; machine mode and
       lock bits), ``pmp_plxy_user`` (PMP on the Y address of a dual X/Y load) (exist);
       ``od_pmp`` unit testbench (exists: random CSR accesses, privileges, fetches, loads and
       stores against a model in every cycle, locked regions, resets under traffic)
     - mode x permission x privilege x lock
   * - debug
     - ``debug_run`` (exists); ``dbg_axi_mem`` (debugger AXI reads and writes compared with
       the model, a read past the memory timeout failing after 1024 to 1152 core cycles, TCM
       reads after the abandoned access and under AXI slave traffic within 36 core cycles;
       exists); ``alu_reg`` and ``fir`` with ``+load=apb`` (the debugger halts the core out of
       reset with fetch disabled, writes the program into the TCMs, reads it back and
       resumes; exist); ``debug_features`` (FP registers, CSRs, accumulators and pointer
       registers read and written, program-buffer instructions by instruction injection,
       watchpoints on an X load, the Y word of a dual load and a masked store address,
       debugger AXI accesses, the EBREAK halt; exists, also with random latency and
       out-of-order responses of the AXI memory); unit testbenches ``od_debug_tb`` (the debug
       unit across its clock crossing with random debugger sequences and resets) and
       ``od_debug_mem_tb`` (the debugger's memory-access router against a byte-accurate
       memory) (exist); from this chapter by another author than the design's,
       ``od_dbg_check_sequence`` with ``+dbg_check=NAME`` (exist): ``dbg_watch`` (X load,
       each PLXY half, store, masked address, access kinds), ``dbg_ebreak`` (halt enabled and
       not), ``dbg_regs`` (every register space and the program buffer, writes checked by the
       program), ``dbg_inject`` (counters unchanged by injections, faulting injections take no
       trap and report their code, user-mode injections), ``dbg_reset`` (HALT_ON_RESET with
       core resets, program load with fetch disabled), ``dbg_cut`` (halt requests and steps
       swept around a cut instruction's redirect), ``dbg_pprot`` (refused PPROT values),
       ``dbg_tcm`` (debugger TCM accesses under slave traffic within the bound)
     - halt cause, step over each instruction class, access space
   * - reset under traffic
     - ``axi_dev_mispredict`` with ``+reset_at=400 +axi_traffic=both`` (exists, make test):
       reset asserted in a cycle with bursts in flight on both AXI ports; the program runs
       again with the model restarted; after the reset no slave-port response is lost or
       unexpected, the slave traffic's data are exact and the device counts are those of the
       run after the reset; ``axi_mem`` with ``+reset_at=600 +axi_traffic=both`` and
       out-of-order responses (exists)
     - 
   * - performance
     - ``bench_fir``, ``bench_fir_rv32``, ``bench_fir`` with AXI slave traffic into the Y
       DTCM, ``bench_control`` (exist, make bench)
     - ``bench_fir`` runs its kernel in the two nested hardware loops: the testbench fails it
       unless no line of the outer loop body is read from the ITCM after the first outer
       iteration (also in make test)
   * - DSP kernels against plain C
     - ``bench_biquad`` (four Q31 biquad sections over 256 samples: MULWW.Q, MACWW.Q,
       MSUWW.Q, ACC.SLL, ACC.EXT), ``bench_requant`` (256 int32 values to int8 with a Q31
       scale, a rounding shift and a zero point: MULHR.WQ, SRAR.W, NARS.WH, NARS.HB),
       ``bench_fft`` (256-point radix-2 complex FFT in Q15: bit-reversed PLW post-modify,
       MUL2.HQ, ACC.EXT.P, HADD.H, HSUB.H) and their plain builds ``bench_biquad_rv32``,
       ``bench_requant_rv32``, ``bench_fft_rv32`` (exist; make bench on npu-control, make test
       on both configurations)
     - one C source per kernel built twice, with the intrinsics and as plain RV32IMC, whose
       operations are the specification's arithmetic in C; the DSP build runs both kernels
       and fails on the first differing result; make bench prints cycles per section-sample,
       per element and per FFT and fails if the two builds' result checksums differ (no
       requirement figure)

Front end and interrupt control: exact figures and faults caught
================================================================

Programs of ``make test`` (``tests.list``, block "Front end and interrupt control") written
from the timing chapter and the fetch, loop-buffer, trap-unit and debug pages. Each was run
once against a copy of the RTL with its feature's fault applied (never a switch in the
product), or, where this release's RTL lacks the rule, against this release's RTL, whose
behaviour is then the fault; the last column says which and what the run showed. Fault runs
were made on sensor-hub unless named otherwise.

.. list-table::
   :header-rows: 1
   :widths: 20 46 34

   * - Feature
     - Programs and what they check
     - Fault and result
   * - predicted-taken cost at every target alignment
     - ``fe_target_exact`` (``fe_tight.h``: a trained loop of a 32-bit target at halfword 0,
       1, 2, five paired ADDIs and a C.BNEZ: exactly ``4 + OD_SPEC_TAKEN`` cycles per
       iteration), ``fe_target_hw3`` (the same at halfword 3: exactly 4, the issue time, as
       the whole next line comes with the target's line and is not fetched again); both also
       under FIXED AXI slave bursts into the ITCM's free half aimed at bank 0 and bank 1,
       like the mispredict equalities of ``fe_target_align`` and ``fe_target_last``
     - this release's RTL (a second fetch of the next line for the loop buffer):
       ``fe_target_hw3`` fails, 5 cycles per iteration; ``fe_target_exact`` passes. No fault
       of the one-bubble path was built for ``fe_target_exact``
   * - loop end at the next line's halfword 0
     - ``fe_lpend_hw0``: a predicted-taken BEQ to the last instruction of an active loop
       body, a 32-bit ADDI at halfword 0 to 3 (at 3 the loop end is at the next line's
       halfword 0): the same cycles at every halfword, 3 per iteration at halfword 0
     - this release's RTL (the two-line fallback for that case): fails at halfword 3
   * - full fetch queue
     - ``fe_queue_full``: a DIV stalls issue while fetch fills the queue with P = 2 to 6 lines
       before a trained JAL to a 32-bit target at halfword 0 or 3, two tails: the same
       iteration cost at both halfwords
     - this release's RTL (the fallback with fewer than two free entries): fails at its
       first case, P = 2 with the 32-bit tail (check 12: 100 cycles for 4 iterations at
       halfword 3, 96 at halfword 0); the later cases are not reached
   * - loop-buffer lock under pressure
     - ``lb_lock_pressure`` (the table ``lb_lines`` and ``od_lb_line_monitor``): a locked
       two-line while-loop in one buffer set, whose first line waits for a DIV while fetch
       fills both lines into a set of executed unlocked lines, interrupts every 601 cycles
       whose handlers run a 40-line hardware loop, and AXI slave traffic into the ITCM: no
       ITCM read of either line on either core read port after the first iteration, 8,000
       iterations counted
     - lock-on-fill removed (no line locked): 120 ITCM reads of the loop's lines after the
       first iteration, fails; ``lb_locked_while`` passes under the same fault. The victim
       race of a filled but not yet marked line did not show on this release's RTL
   * - self-modifying code through the AXI slave
     - ``fe_smc_axi_lb``: the locked hardware-loop line of ``fe_smc.h`` rewritten through the
       slave port and run with no FENCE.I (the slave write invalidates the line); then
       FENCE.I and the BTB and fetch-queue sites
     - slave-write invalidation of the loop buffer removed: fails (the stale locked line's
       old ADDI runs; the scoreboard's instruction differs); ``fe_smc_axi`` passes under the
       same fault
   * - return-stack repair
     - ``fe_ras_repair``: a wrong-path early return and call while a branch waits for a
       DIV; event counter 3 (``OD_HPM_MISPREDICT``) counts exactly 1 mispredict in the call
       (0 in the trained call before it); every taken branch in its own sensor-hub BTB way
     - this release's RTL (pointers restored only): 2 mispredicts, fails; without the
       wrong-path call (a copy of the program) 1, so the push is the cause
   * - loop buffer and cycle counts
     - ``lb_itcm_refill``: one hardware loop timed with its first iteration from the ITCM,
       entirely from the buffer, and after a 40-line loop refilled the buffer: equal counts
     - no fault run
   * - entry after a return to a cancelled divide
     - ``irq_div_window``: requests through the pins and the synchronizer at K = 0 to 60
       cycles after the store before an MRET that returns to a cancelled DIV, FDIV.S or
       FSQRT.S in a hardware loop with four stores and MACs; the meter fails any entry above
       12 cycles and, with ``irq_lat_count``, unless it measured exactly 366 entries
     - this release's RTL (the forward-progress wait): fails, 38 cycles to the table word;
       with the meter's bounds raised to 100 in a copy of the testbench the sweep ran to its
       end: 366 entries, 6 to 38 cycles
   * - forward progress of a cancelled divide
     - ``irq_div_period10``: 24 integer and 12 FP divides and square roots under a request
       10 cycles after every return: every result right, at least 36 entries
     - passes on this release's RTL; no fault run (the divide tag compare is in the divide
       design of the interrupt-timing change)
   * - exceptions in an exception handler in an interrupt handler
     - ``irq_exc_in_exc``: ECALLs nested 15 deep, then 17 deep, inside the handler of an
       interrupt: XNEST and HEXC at every depth on entry and after every nested MRET,
       ``mepc``, ``mcause`` and MPIE/MPP of every level and of the interrupt handler, the
       frame popped at its MRET; XNEST stays at 15
     - XNEST frozen: fails (the reference model's SHSTAT read differs in XNEST);
       ``irq_exc_nested`` and ``irq_overflow`` pass under the same fault
   * - tail-chain state
     - ``irq_tail_state``: tail-chains into an equal and a lower level, and after a spill and
       refill of the thread's frame, whose chained handler reads DSPFLAGS, DSPSTAT and every
       accumulator: the interrupted code's values
     - the flag and accumulator restore of a tail-chain removed: fails (the chained handler
       reads the first handler's DSPFLAGS, 0x155, where the model has the thread's 0x7d5);
       ``irq_overflow``, ``irq_nested`` and ``irq_shadow`` pass under the same fault
   * - the masking sequence
     - ``irq_mask_race``: a pin request d = 0 to 24 cycles after a store, then IE = 0 (or
       ``IC_CTRL.THRESH`` = 15) and a load of ``IC_STATUS``: no entry with ``mepc`` after
       that load
     - this release's RTL (the presented winner two cycles stale): an entry with ``mepc``
       after the load, fails at d = 2
   * - morph-step timing
     - ``dv/unit/irq`` (``od_irq_morph_check``): every source's effective priority compared
       with the model in every cycle, so the cycle of every morph step
     - morph period of one cycle (``period_done`` always 1), built without the RTL's
       assertions: fails, first at cycle 138 (source 1 at 5, the model at 3) in the directed
       morph phase; the directed morph-time checks alone were not run against it
   * - an entry withdrawn by a re-vector is no service (registers chapter, morphing)
     - ``irq_withdrawn_morph`` (``od_irq_device``: source 26, sensor-hub 10, edge, SRC_CFG
       0x0025_25D3, behind source 57, sensor-hub 9, level, PRIO 12, whose pin the device
       raises again 5 cycles after each clear by its handler, which takes about 50 cycles;
       both pins rise in one cycle;
       ``+expect_corner=withdrawn_entry``): raised, the withdrawn source keeps its counter
       and level, preempts 57's handler at 13 and reads mcycle within 106 cycles of the go
       store (the bound the program derives from MPERIOD and the entry bound), reads 13 in
       57's masked handler after two periods and in its own handler; lowered (PRIO 13,
       MLIMIT 3), it stays at 3 over six withdrawals and is entered only after 57's last
       return. ``dv/unit/irq`` ``check_withdraw``: ack at level 8, re-vector (done with
       repend), the source presented at 13 over the running handler exactly at c0 + 3 + 2 x
       37 + the held cycles, and the level of every source compared with the model in every
       cycle (also over the random dones that withdraw an entry)
     - this release's RTL (morphing restarts at the acknowledge and does not count while
       active): ``irq_withdrawn_morph`` fails on both configurations at the first withdrawal
       (the model has source 26, sensor-hub 10, takeable at level 13 at cycle 230, sensor-hub
       227, and the design does not enter it within the entry bound). ``od_irq_tb`` (seed 1,
       both configurations): the level of source 26 (sensor-hub 10) is 3 from the cycle after
       its acknowledge, where the model holds 8 (first error at cycle 626), and the withdrawn
       source is presented at 13 at cycle 709, the rule's cycle being 664 (the counter
       restarted at the withdrawal); the random phase fails as well at its withdrawals. With
       the controller's morphing change merged both pass (the program with 8 withdrawn
       entries; the bench at cycle 664, seeds 1 and 2 on npu-control, 1 on sensor-hub)
   * - a loop end on the second halfword of a 32-bit instruction
     - ``fe_lpend_inside``: ``li x5, 3``, ``LP.SETUP k, x5, n = 7`` at A, three 32-bit ADDIs
       at A + 4, A + 8, A + 12, so LPENDk = A + 14; loops 0 and 1, A + 12 at byte 0, 2, 4 and
       6 of its fetch line (at 6 it straddles two lines): EXC_HWLOOP_SETUP at A + 12 with
       mepc and mtval A + 12, x13 = 2 and LPCOUNTk = 3 in the handler, nothing after it retired;
       ``fe_lpend_mid`` as above
     - this release's RTL (a loop-end mark on the second halfword makes the instruction an
       ordinary predicted last one): the instruction at A + 12 retires with no trap (the
       scoreboard: "trap 0, model 1" at pc 0x8000_0140, both configurations);
       ``fe_lpend_mid`` the same at its first ADDI (pc 0x8000_0114). With this release's
       reference model the programs' own checks fail too (``fe_lpend_inside`` check 10: no
       trap; ``fe_lpend_mid`` check 3: the trap at the next instruction). With the front end's
       cut merged both pass on both configurations
   * - debugger access in user mode; single steps across loops
     - ``dbg_hpm_user`` (``od_dbg_check_hpm_user``): injected writes and reads of
       ``mcountinhibit`` and every ``mhpmeventK``, ``mhpmcounterK`` and ``mhpmcounterKh``
       while halted in user mode, then checked by the program; ``dbg_step_loops``
       (``od_dbg_check_step_loops``): single steps through two nested hardware loops, each
       at the reference model's next pc
     - ``dbg_hpm_user``: this release's RTL refuses the injected event-counter accesses in
       user mode (fails at the ``mcountinhibit`` write); ``dbg_step_loops``: passes, no fault
       run

External accesses
=================

Loads and stores outside the DTCMs (timing chapter, "Accesses outside the DTCMs"; programmer's
model, "Memory attributes"; ``BUSTO`` in the registers chapter). Expected counts come from the
timing chapter's rows through ``od_timing_spec.h`` (``dv/scripts/timing_spec.py`` reads the
figures from the rows' text: ``OD_SPEC_PERIPH_*``, ``OD_SPEC_ITCM_*``, ``OD_SPEC_AXI_LOAD``,
``OD_SPEC_AXI_ERR_FAULT``, ``OD_SPEC_BUSTO_*``, ``OD_SPEC_STORE_EXT_WAIT``), the values from
the reference model. The AXI memory agent serves fixed latencies and AW holds that the programs
set through their simulation registers ``axi_slave_ctl``, silent windows (``0xA000_2000``
device, ``0x9800_0000`` memory: reads never answered) and a late window (``0xA000_3000``: reads
answered after 2,000 cycles), and counts reads and writes per address (``+axi_counts``). The
reference model holds ``BUSTO`` (reset 1024, a write below 16 sets 16, bits 31:16 read 0) and
takes a load access fault for a load from a silent window, or from the late window while
``BUSTO`` is below its latency. A read that a silent window never answers holds back every
later AXI read of its ID (AXI4 orders them), so it is the last AXI read of its program; the
late window's beat is dropped by the bus interface unit and later reads are served. Programs:
``dv/tests/cases/ext_*.S``, ``dbg_ext.S``,
``bench_poll.S``, ``bench_engine.S``; the random kind ``ext``.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Row or rule
     - Program and check
     - Fault applied to a copy of the RTL, and result
   * - load from the peripheral region: back to back, with a paired instruction, to a
       consumer; load after a peripheral store
     - ``ext_periph_timing``: each block's cycles exactly (``OD_SPEC_PERIPH_B2B``,
       ``OD_SPEC_PERIPH_NEXT``, ``OD_SPEC_STORE_EXT_WAIT``), a DTCM block as calibration
     - not applied yet: no fault run of this row's RTL was made
   * - load from the ITCM, with and without a refused bank
     - ``ext_itcm_timing``: ``OD_SPEC_ITCM_B2B`` per load; a byte store to the load's bank
       costs ``OD_SPEC_ITCM_WAIT`` cycle more than a word store, one to the other bank none
     - not applied yet: no fault run of this row's RTL was made
   * - load through the AXI master port, L = 1, 4, 16, device and memory, to a consumer
     - ``ext_axi_timing``: (``OD_SPEC_AXI_LOAD`` + L) per load; each device read once
     - not applied yet: no fault run of this row's RTL was made
   * - load after a store outside the DTCMs (device and memory attribute, same and other
       granule)
     - ``ext_axi_order``: each store-load pair timed at two write-response latencies: the
       load that must wait takes exactly their difference more, the others the same
     - ``od_biu``: a data read from device memory no longer ordered behind the writes to device
       memory awaiting B (the device arm of the ordering compare set to 0), on the RTL of the
       external-access pipeline: caught, the device load after a device store takes the same
       cycles at both write-response latencies (check 2)
   * - store through the AXI master port: no stall with room, a full write queue
       (``Cfg.wq_entries``)
     - ``ext_wq``: with AW held, ``wq_entries`` device stores one cycle each; with the write
       credits used up, the queue's last entry taken behind a DTCM store, one cycle each;
       ``wq_entries`` + 2 stall until the hold ends (asserted as a stall of more than half the
       hold: the cycle an entry leaves the queue is not a figure of the timing chapter); every
       word read back, one write per address
     - ``od_ext_access``: the E2 room estimate one entry short (``wq_room`` against
       ``wq_entries`` - 1), on the RTL of the external-access pipeline: survived the program's
       first version (stores only back to back, the bus interface unit taking the first one
       from the queue); caught by block 1b (write credits used up, a DTCM store before the
       queue's last entry): the assertion ``a_hold_e2_empty`` of ``od_stage_w`` fails
   * - data-read timeout, ``BUSTO``
     - ``ext_busto``: the CSR's reset value, minimum and width; the fault cycle against an
       error response's, exactly, at ``BUSTO`` = 16, 40 and 1024 (late window), then at 40 in
       both silent windows; the late beat dropped and the next AXI load served; accesses
       after the silent reads
     - ``od_biu``: the timeout one cycle late (its compare against BUSTO + 1), on the RTL of
       the external-access pipeline: caught, the fault at BUSTO = 16 one cycle after its figure
       (check 23)
   * - mispredict behind an external load that traps at W (the W flush must win)
     - ``ext_mispredict``: misaligned, peripheral-error and SLVERR loads with a mispredicting
       branch next, behind a pair partner, and one and two DTCM loads behind (its first E1
       cycle in the load's first W cycle and after it); the reference model checks every
       trap and instruction
     - ``od_pipe_ctrl``: the E1 mispredict's redirect ahead of the W flush (the first two arms
       of the redirect multiplexer swapped; the multiplexer is the same before and with the
       external-access pipeline), applied before it: caught, the branch one DTCM load behind a
       misaligned device load redirects over the load's trap (reference model mismatch); a
       version of the program with the branch only next to the load and behind a pair partner
       passed it
   * - interrupt entry with an issued device or memory load
     - ``ext_irq``: entry moves with the slave latency for a device load (mepc after it, read
       once), not for a memory load (mepc the load, read twice)
     - ``od_ext_access``: an issued memory load no longer abandonable (``w_abandonable_o``
       without its memory term), on the RTL of the external-access pipeline: caught, the memory
       load's entry waits for it (mepc after the load, check 86)
   * - debug halt with an issued device, memory or silent load
     - ``dbg_ext`` (``+dbg_check=ext``, ``od_dbg_check_ext``): halt requested while the AR is
       outstanding; ``DBG_DPC`` after the device load, at the memory load, at the trap
       handler after the timeout
     - not applied yet: no fault run of this row's RTL was made
   * - store errors under a full write queue
     - ``ext_berr_wq`` (``+expect_berr_each``): every failing store's bus-error pulse with its
       address (reference model), the handler's first record
     - ``od_biu``: the bus-error pulse suppressed in the cycle after another one (back-to-back
       errors merged), applied before the external-access pipeline: caught, three failing
       stores without their pulse
   * - random streams
     - kind ``ext`` (both configurations, 14 seeds): device, memory and SLVERR AXI accesses of
       every size, store-load pairs, peripheral and ITCM accesses, interrupts
     - not applied
   * - ``make bench``
     - ``bench_poll`` (cycles per iteration, goal 3), ``bench_engine`` (cycles per command and
       per store at slave latency 4, goal one cycle per store); printed, not asserted
     - not applied

Resets of one domain and assertions in a C++-driven model: faults caught
=========================================================================

.. list-table::
   :header-rows: 1
   :widths: 20 46 34

   * - Feature
     - Test and what it checks
     - Fault and result
   * - the debug crossing under a reset of one domain (integration chapter, "Resets"; debug
       unit chapter, "Clock-domain crossing and resets"; every reset crossing through the
       common cells)
     - ``dbg_xreset`` (``+dbg_check=xreset``, ``od_dbg_check_xreset``, both configurations,
       one row per domain): ``dbg_rst_ni`` alone or ``rst_ni`` alone asserted 0 to 100 ns
       after the setup edge of a swept transfer, in steps of 797 ps (126 runs, every phase
       against both clocks): a ``DBG_ACMD`` GPR write or memory write into the Y DTCM on a
       halted core, or a ``BP_ADDR`` write of an armed breakpoint on a running core, with two
       breakpoints armed on code that runs after the reset. The word reads its old or its new
       value (new = old inverted), the new one when the transfer ended without PSLVERR; a
       transfer under way at a core reset ends with PSLVERR unless its write took effect; the
       breakpoint registers read 0 and no breakpoint halts afterwards; after a debug reset a
       halted core stays halted (nothing retires, ``DBG_COUNT`` 0) and a running core runs on;
       after a core reset the core halts out of reset (``HALT_ON_RESET``) at the boot address.
       ``od_dbg_edge_if``: no request or enable output of ``od_debug`` toward the core changes
       but at a ``clk_i`` edge or in a core reset, and PREADY and PSLVERR only at a
       ``dbg_clk_i`` edge, with the APB request or in a debug reset
     - the RTL before the synchronous crossing clears (the crossing reset asserted at once
       into both domains): the words,
       PSLVERR, breakpoints and run state are as specified at every phase (a zero-delay
       simulation shows no partial write: an asynchronous clear between two edges acts as a
       clear at the earlier edge for every flop of the same clock), and the edge check fails:
       debug reset, 126 of 126 runs on both configurations (the armed breakpoints' enables
       fall at the reset, off the ``clk_i`` edge); core reset, 59 of 126 runs on both
       configurations (every run whose reset falls in the transfer's access phase: PREADY and
       PSLVERR rise together at the reset, off the ``dbg_clk_i`` edge). With each domain's
       reset reaching the other as a synchronous clear: all four runs pass
   * - assertions in an integrator's C++-driven model (the checks of combinational blocks
       judged at the clock, not on unsettled values of a time step)
     - ``dv/unit/cmodel/od_top_cmodel.cc`` (``units.list``, ``cmodel``; both configurations): the
       top built by Verilator without ``--timing``, with ``--assert`` and ``-DOD_ASSERT_ON``,
       stepped from C++ (clock set, model evaluated, inputs driven after the edge, evaluated
       again), the program loaded into the ITCM and X DTCM RAM models through VPI while the
       resets are held; ``cmodel_loop``: ``li x10, 5; l: addi x10, x10, -1; nop; bne x10, x0,
       l`` with ``l`` 8-byte aligned, in compressed and in 32-bit forms, then mixed ALU,
       multiply, divide, load, store, call, branch and FP instructions, each result checked.
       Passes only at the program's tohost pass with no assertion fired, the first retirement
       at the boot address and at least 150 instructions retired (counted on ``rvfi_o``)
     - the RTL before the concurrent form of those checks: not caught. The model passed on
       both configurations with seeds 1 to 6 of the random initial state, also built with
       ``-O0`` (which gives the UNOPTFLAT loop through the issue count) and with four other
       orders of clock edges, input drives and evaluations; the failing evaluation of
       ``a_count_le_valid`` was not reproduced. It passes with the concurrent form. The model
       does stop at a failing assertion (``a_src_ready_low_after_push`` of the handshake
       crossing at the first clock edge, from a random initial state, before the harness
       started the reset synchronizers out of reset)

Mandatory corner cases
======================

Each case is checked to have happened as named, not only that the program passed: the
reference model counts it (``od_model_corner_count``, printed by the testbench as
``corners ...``) and ``+expect_corner=NAME`` in ``tests.list`` fails the run unless it
happened.

.. list-table::
   :header-rows: 1
   :widths: 36 22 42

   * - Case
     - Test
     - Check
   * - interrupt on the last instruction of a loop body while the loop buffer refills after a
       mispredict inside it
     - ``irq_hwloop`` (exists, npu-control with ``+expect_corner=irq_loop_end_refill``)
     - an entry in the W cycle of a loop's last body instruction, at most 16 cycles after a
       mispredict inside an active loop body followed by a loop-buffer fill; results equal the
       model. On sensor-hub the sweep does not produce the meeting (run without the check)
   * - dual X/Y load and an AXI burst hitting one bank in the cycle a modulo pointer wraps
     - ``corner_plxy_axi_wrap`` (exists, make test, both configurations, with
       ``+axi_traffic=fixed +axi_traffic_bank=0 +expect_wrap_conflict``)
     - both loads and the burst data exact; the testbench requires a slave request for the
       bank in a wrap cycle (the core's Y request at the wrap address) and a slave grant of
       that bank while the dual load of the wrap address is in E1 (the slave's forced slot
       taking the bank from the wrap load, which is refused and waits a cycle); it prints
       both counts (``modulo_wrap``) and fails if either is 0. With the grant counted only in
       cycles where the core's request itself is presented, the check failed (no grant: a
       refused core request is not presented), which is how the condition was chosen
   * - MAC in E2 feeding a predicated instruction in the paired slot, with an interrupt
       between them
     - ``corner_mac_pred_irq`` (exists, both configurations, ``+expect_corner=mac_pred_irq``)
     - an entry whose youngest retiring instruction is a MAC and whose next instruction is an
       extension instruction predicated on Z, N or V; the replayed instruction equals the
       model
   * - shadow-stack overflow while morphing raises a pending source
     - ``irq_overflow`` (exists, both configurations, ``+expect_corner=shadow_morph``)
     - a morphing step of a pending source while the overflow or refill exception is handled;
       every instruction and entry equals the model
   * - single step across a loop end
     - ``debug_run`` (exists, both configurations, ``+expect_corner=step_loop_end``)
     - a debug step whose one instruction is a loop end

TCM ECC (unit test)
===================

SECDED ECC of the TCMs (TCM page, section "ECC") is built for the next release with
``Cfg.tcm_ecc`` = 1 and tested in its unit only: ``od_tcm_tb`` (``dv/unit/tcm``, in
``make test`` through ``dv/unit/units.list``, seeds 1 and 2 on both configurations' X DTCM
size). The bench sets ``tcm_ecc`` = 1 on the shipped configuration; a second ``od_tcm`` with
``tcm_ecc`` = 0 takes the same port traffic and serves as the reference for grants, refusals,
response timing and data; expected check bits and syndromes come from
``od_tcm_tb_secded``, a model of the code written from the table of the TCM page.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test (task of ``od_tcm_tb``)
     - Checks
   * - ``init_test``
     - random RAM contents before the engine (more than half the words not code words);
       both ports refused while it runs, done after bank words + 1 cycles; then every word
       read on the core port, the second port and the slave port: data 0, no indication, no
       count
   * - ``single_test``
     - on the core, second, slave, core-merge, slave-merge and scrub reads, every bit (32
       data, 7 check) of both lanes planted by the RAM backdoor: indication (lane, syndrome
       equal to the model's, address), slave data corrected, merge data, the word written
       back (equal to the reference with the model's check bits), corrected count 1, first
       failing lane and syndrome
   * - ``double_test``
     - on the same six reads, the 38 adjacent pairs and 38 random pairs of each lane:
       uncorrectable indication and syndrome, nothing written back, SLVERR without data on
       the slave, the touched lane of a merge refused and the other lane of a merge written,
       uncorrectable count 1, first record
   * - ``inject_test``
     - injection through ``ecc_ctrl_i`` of every data and check bit into a core or slave
       write of the whole word or a core or slave merge (in turn), and 16 double injections:
       the stored code word is the model's with those bits inverted, applied once, the next
       write unchanged, the read reports it and the single error is written back
   * - ``traffic_test``
     - single errors planted in one word of every 8 (at most 256), random core, second-port
       and slave traffic (30,000 cycles; reads anywhere, writes to the lower half only, so
       the upper half's errors are removed only by the scrubber and by the write-back of
       reads) with the scrubber at a random interval of 1 to 4:
       every grant, refusal, ``rvalid`` and ``err`` equal to the reference TCM's in every
       cycle, slave data equal to the reference's, core data within one bit; the scrubber
       progresses under traffic; after two more passes every word equals the reference's
       with valid check bits

Faults applied once to a copy of the RTL (``/tmp/ecc_mut``, never a switch in the product),
each run against ``od_tcm_tb`` seed 1 on both configurations:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Fault
     - Caught by
   * - one check bit left out of the encoder (``od_secded_enc``: check bit 6 always 0)
     - killed (sensor-hub: 5,539 mismatches in 553,970 checks): first by ``single_test`` on the
       core port, lane 0 (indication, syndrome, word in the RAM); also by ``double_test``,
       ``inject_test`` (stored code word) and ``traffic_test`` (slave and core data)
   * - two syndrome bits swapped (``od_secded_dec``: bits 0 and 1)
     - killed (3,029 mismatches): first by ``single_test``, core port, lane 0, bit 1
       (syndrome, word in the RAM, first record); also by ``double_test``, ``inject_test`` and
       ``traffic_test`` (core and slave data, words left wrong after scrubbing)
   * - write-back disabled (``od_tcm``: the bank's write-back never issued)
     - killed (2,310 mismatches): first by ``single_test``, core port, lane 0, bit 0 (word
       corrected in the RAM); also by ``inject_test`` and ``traffic_test`` (the scrubber
       stalls behind the pending write-back: no progress, 75 words wrong after the passes)

Each fault was also run on npu-control (killed). Without ECC the design is unchanged for
these tests: the top-level programs ``fir`` (also ``+load=axi``), ``lsu_cross`` (also under
``+axi_traffic=both`` on either bank), ``lsu_cross_timing``, ``plxy_axi_both``,
``corner_plxy_axi_wrap``, ``cov_axi_narrow``, ``loads_stores`` (``+load=axi
+axi_readback``) and ``bench_fir`` gave the cycle counts of the design before ECC on
npu-control, and ``fir``, ``lsu_cross``, ``plxy_axi_both`` and ``loads_stores`` on
sensor-hub (one run each, not part of a make target).

Instruction trace
=================

``make trace-test`` (both configurations; the unit page is ``doc/units/trace.rst``). Each
program's retirement log (``+rvfi_log``) is replayed into ``od_trace`` by
``dv/unit/trace/od_trace_tb``; ``dv/trace`` (the ``riscv-etrace`` crate with the trace page's
loop model) rebuilds the instruction sequence from the trace and the ELF; it must equal the log
instruction by instruction, or, after each overflow marker, continue the log at a later point,
with as many markers as ``TRACE_LOST`` counts. Run variants (trace page, "Verification"):
``port``, ``bp`` (backpressure), ``full`` (stop-when-full buffer), ``sync`` (sync period and
time field), ``filt`` (address filter), ``circ`` (circular buffer), ``window`` (start and stop
inputs). Last run: 115 runs, all passing (69 on npu-control over 12 programs: ``bench_control``,
``bench_fir``, ``irq_latency``, ``irq_nested``, ``irq_hwloop``, ``irq_random``,
``irq_overflow``, ``hwloop_basic``, ``hwloop_random``, ``hwloop_mispredict``, ``debug_run``,
``random_mixed_1``; 46 on sensor-hub over the 8 of them that run there), 2 minutes with the
simulators built and the top-level logs of an earlier ``make trace-test`` (``--reuse-logs``; the
logs do not depend on the trace RTL). The ``full`` runs: ``bench_control`` and ``irq_hwloop`` on
npu-control (4 KB buffer), ``irq_random`` and ``irq_hwloop`` on sensor-hub (1 KB). Every
``port`` run decodes to its whole log except ``hwloop_basic`` (two overflows from its
one-instruction loops, outside the loop model); every ``bp`` and ``full`` run shows overflow
markers and resynchronizes. The ``bp`` runs of ``hwloop_random`` and ``hwloop_mispredict`` are
not in the list (60 and 19 packets never fill the FIFO), nor the ``filt``, ``circ`` and
``window`` runs of ``hwloop_basic``. Not run: the other random streams, interrupt, loop and
debug programs of ``tests.list``; the privilege filter; a wrapped circular buffer; register
errors. ``make trace-test`` is not part of ``make test``.

The unit testbench also checks itself on a random flow (``+flow=N``, ``od_trace_flow``, in
``make test`` through the unit list): N retirements of 32-bit ADDI, C.ADDI and taken and not
taken BEQ, one or two a cycle or none, traced with EN and STOP_BP; then the end of
qualification (a ``stop_i`` pulse with the unit still enabled, or EN cleared), 40 unqualified
retirements and 4,000 idle cycles with ``trace_ready_i`` high. The bench's own decoder of the
trace page's formats (start, support, format 1 and 2 with differential addresses) requires
the byte stream taken from the port, or the circular buffer read the way a debugger reads it
after a stop trigger (``TRACE_STATUS``, then the words from ``TBUF_RPTR`` to ``TBUF_WPTR``),
to hold every qualified branch outcome in order, the address of the last qualified
instruction and then the ``ended_rep`` support packet, with no packet cut short and
``TRACE_LOST`` 0. Runs: N = 3,000, stop with both sinks and disable on each configuration.
On this release's RTL (a partial word drains only when the unit is disabled) the stop runs
fail ("the stream ends inside a packet", the last word still in the packer; seeds 1 to 5 of
npu-control, both sinks); the disable runs pass, which checks the bench's decoder against the
same stream. Seed 6 passes also with stop, its stream ending on a word boundary. With the
drain at the end of qualification merged every run passes (the six of the unit list, and
seeds 1 to 6 of npu-control with stop and both sinks).

Instruction cache (unit testbench)
==================================

``dv/unit/icache`` (``od_icache_tb``, npu-control, seeds 1 to 3 with ``+CYCLES=50000`` in
``dv/unit/units.list``; sensor-hub has no cache and no run). The reference model
(``od_icache_model``) was written from the instruction-cache page before the RTL; the data
it expects for a refilled word is the beat the BIU model returned for it. Checked in every
cycle: each burst request against the model's refill (a request the model does not expect
is a line the cache should have held), each F2 word's data, bus error and parity flag, a hit
presented in the cycle after its lookup, the miss timing of word *k* (1 + (L + 2) + k cycles
from the take), the line state through the debug read port (tag, valid, lock, LRU, data),
and ``ICHIT``/``ICMISS`` against the model's counts; data parity errors are injected into the
RAM model's check bits, tag parity errors by inverting a bit of a tag flop. Not yet covered:
a reset under traffic, uncacheable reads with errors racing
redirects beyond what random traffic gives, and the pass-through of the fetch unit (the
cache is not integrated).

Faults applied once each to a copy of ``rtl/icache/od_icache.sv`` and run with seed 1,
``+CYCLES=50000`` (a build of the copy with the make rule of the unit testbenches); every
one fails the bench by its model or timing check (cycle of the first mismatch):

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Fault (applied once to a copy of the RTL, unit testbench rebuilt from the copy)
     - Change
     - Caught by (``port`` run on the programs' logs; others not run)
   * - a dropped branch-map bit
     - ``od_trace_pkt_stage``: ``if (f.branch)`` becomes ``if (f.branch && (cnt != 5'd7))``
       (the eighth bit of every map is not recorded)
     - ``bench_control``, ``bench_fir``, ``irq_latency``, ``irq_hwloop`` (the tracer runs out
       of branch bits)
   * - a wrong differential address
     - ``od_trace_packer``: the last reported address is not updated by a trap packet
     - ``irq_latency``, ``irq_hwloop`` (``bench_control`` and ``bench_fir`` have no trap and
       pass)
   * - a missing loop back-edge bit
     - ``od_trace_encoder``: a hardware-loop step records its bit only when it falls
       through (``branch = !taken``)
     - ``bench_fir``, ``irq_hwloop`` (``bench_control`` and ``irq_latency`` have no modelled
       loop and pass)
   * - Fault
     - Change
     - Result
   * - a locked way replaced
     - the victim choice takes the LRU way whether it is locked or not
       (``if (!l[lru])`` becomes ``if (1'b1)``)
     - killed: a line went into the locked way instead of the unlocked one, and a later
       lookup hit where the model missed (cycle 3166)
   * - a stale line after FENCE.I
     - ``fence_i_i`` no longer clears the valid bits
     - killed: a lookup after a store and FENCE.I hit the old line (cycle 492)
   * - a stale line after an invalidate by address
     - the ``ICINVA`` compare clears no way
     - killed (cycle 9698)
   * - a refill that an invalidate overtook made valid (invalidate racing a refill)
     - the fill buffer's kill flag is never set
     - killed (cycle 524)
   * - tag parity ignored
     - ``port_tperr`` tied to 0 (a bad tag neither invalidated nor excluded from the victim)
     - killed (cycle 15404)
   * - a refill beat written to the wrong way
     - the line write enables the data RAM of the other way
     - killed: wrong data on the first hit (cycle 20)

MAC datapath, next-release forms
================================

The extended custom-0 operations of the DSP extension chapter (section "Extended custom-0
operations"): the exact-rule forms (xop 3), Q31 x Q31 rounded (xop 2) and the ETSI forms
(xop 5), built; MULH.WQ (built in the MAC unit, its encoding not enabled), the complex MAC and
CMULR (xop 1), the dual-lane, exchanged and difference MACs (xop 4), ACC.NORM and ACC.EXTV,
whose encodings are illegal in this release. The reference model
(``dv/model/od_model_dsp.cc``) implements every form from the chapter; those illegal in this
release are illegal instructions there as in the chapter unless ``od_iss --dsp-planned-forms``
asks the model to execute them. Expected values come from the model through the scoreboard
and, in each program's checks, from values worked out by hand from the chapter's definitions
(the arithmetic is in the programs' comments). The programs name the groups by
``XOP_EXACT``, ``XOP_RND``, ``XOP_CPLX``, ``XOP_DUAL``, ``XOP_ETSI`` (``od_dsp_x_asm.h``).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Program
     - Checks
   * - ``dsp_q31x``
     - MULWW.Q.X and MULWWR.Q.X at every row of the chapter's corner table (``0x7FFF_FFFF``
       and ``0x8000_0000`` squared, ``0x8000_0000 x 0x7FFF_FFFF``, -1 x 2^-31, both ties,
       3 x 2^30) and two more pairs, the saturating forms of 2^31, the MSU forms; three
       MACWW.Q.X back to back on one accumulator; the exact 41-bit sum across the guard bits
       without V, with V (above and below the 40-bit range), clamped by the saturating form
       on the exact sum beside the xop 0 form that clamps the wrapped sum to the other rail
       (also the chapter's MAC2S.HQ.X example); V read by FGET, PRED_V, PRED_NV, DSPFLAGS
       and DSPSTAT.SV and replaced by the next write; the exact rule on MUL2.H, MAC2.HQ,
       DOT4.B and the Q31 x Q15 forms; each form under a false and a true predicate; the
       reserved xop combinations (illegal, also predicated off)
   * - ``timing_q31x``
     - the timing chapter's row of the exact-rule forms: six xop 3 and xop 2 forms on one
       accumulator, each paired with an ALU instruction, one per cycle (count asserted
       exactly)
   * - ``dsp_mulh_wq``
     - MULH.WQ at the corner operands, its one saturating case with V, a dependent at d = 1,
       a write into x0, a false and a true predicate
   * - ``timing_mulh_wq``
     - the row "MULH.WQ to GPR consumer" (one stall to a dependent at d = 1) and its flags to
       a predicate on V of its destination (one stall)
   * - ``dsp_cmac``
     - every complex sub-form, plain and saturating, on operands whose results tell each
       cross product's sign apart (x y, x conj(y), y conj(x)); the (-1 - i) corners; V of the
       real and the imaginary accumulator apart; back to back on one pair interleaved with
       the other pair; MAC2.H, ACC.ADD and ACC.EXT.P reading either accumulator of the pair
       at once; the flag register a[k] of a dynamic predicate; CMULR.HQ and CMULRJ.HQ with
       both rounding ties of each lane and both clamps; the reserved encodings (``rd[0]`` =
       1, sub 6, 7, funct3 100)
   * - ``dsp_etsi``
     - LMULT, LMAC, LMSU with the product clamp, the add clamp above and below, an
       accumulator outside the 32-bit range, V of each (not sticky), the case where two L_mac
       differ from one MAC2S.HQ, a false predicate, the reserved xop 5 encodings
   * - ``dsp_dualx``
     - the dual-lane pair forms (integer and Q15, plain and saturating, V on each
       accumulator apart, read at once by a MAC2.H), MACX2, MSD2 and MSDX2 on four products
       that differ; ACC.NORM of 0, -1, 1, +-2^30, +-2^39 and a block-floating-point ACC.EXTV by
       ``8 - n``; ACC.EXTV right with each rounding, left (wrapping and saturating), the bits
       above rs1[5:0] ignored, s = -32; each under a false predicate; the reserved encodings
   * - random ``dspx``, ``dspxcore``
     - ``gen_random.py`` kinds: dsp and dspcore with the built extended forms (``--mac-ext
       built``); ``--mac-ext all`` adds the forms illegal in this release. The dsp, dspcore
       and full streams without the option are unchanged (the generated files of seeds 1
       and 7 compared). Not in ``make test``'s ``RANDOM_KINDS_MODEL``.

``dsp_mulh_wq``, ``timing_mulh_wq``, ``dsp_cmac`` and ``dsp_dualx`` are known failures in
this release: their forms decode as illegal instructions in the design and in the model, so
the scoreboard agrees and their first check of such a form fails. ``dsp_q31x``,
``dsp_etsi``, ``dsp_mulh_wq``, ``dsp_cmac`` and ``dsp_dualx`` pass on the model alone with ``od_iss
--dsp-planned-forms`` (the ELFs of both configurations), which cross-checks the hand-worked
values against the model.

No existing program's expectation changes: the chapter keeps the xop 0 results bit for bit
(``dsp_q31``'s ``0x7FFF_FFFD`` for ``0x7FFF_FFFF`` squared among them) and keeps the reserved
encodings ``dsp_ext_illegal`` checks reserved. Every npu-control program built from
``tests.list`` and the dsp, dspcore and full random streams of seeds 1 to 14 give the same
commit trace on ``od_iss`` before and after the model change, except the new programs.

Run on a scratch merge of this branch with the MAC unit's RTL of the exact-rule, rounded and
ETSI forms (npu-control, one run each, ``+verilator+rand+reset+2``): ``dsp_q31x``,
``timing_q31x`` and ``dsp_etsi`` pass; ``dsp_mulh_wq``,
``timing_mulh_wq``, ``dsp_cmac`` and ``dsp_dualx`` fail as listed (illegal in this release);
``dsp_q31``, ``dsp_ext_illegal``, ``dsp_mac``, ``dsp_ext_sweep``, ``timing_q31``,
``timing_mac_b2b``, ``dsp_corner``, ``dsp_pred`` and the random streams ``dspx`` and
``dspxcore`` seeds 1 to 3 pass (``corner_mac_pred_irq`` passed on the merge before the ETSI
RTL, where the faults below were applied). On sensor-hub ``dsp_etsi``, ``dsp_q31x``,
``timing_q31x``, ``dsp_q31`` and ``dsp_ext_illegal`` pass and ``dsp_dualx`` fails as listed;
on the merge before the ETSI RTL ``dsp_mulh_wq``, ``timing_mulh_wq``, ``dsp_cmac``, ``dsp_mac``
and ``timing_q31`` gave the npu-control results and ``dspx``, ``dspxcore`` seeds 1 and 2
passed. Without that RTL (this branch alone) ``dsp_q31x``
and ``timing_q31x`` fail at their first xop 3 instruction (the design traps, the model does
not).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Fault (applied once to a copy of the merged RTL, never a switch in the product)
     - Caught by
   * - one dropped partial product of the exact Q31 x Q31 sum: ``od_mac_acc``, the wide rows'
       ``term[4]`` (M0[31:16] x 2^16) replaced by 0
     - killed: ``dsp_q31x`` (scoreboard at its first check, MULWW.Q.X of ``0x7FFF_FFFF``
       squared read as ``0x7FFF_FFFC``, model ``0x7FFF_FFFE``), ``dsp_ext_sweep`` (MULHR.WQ,
       which shares the rows) and random ``dspx`` seed 1; ``dsp_q31``, ``dsp_mac``,
       ``timing_q31x`` and ``dspxcore`` seed 1 pass with it (npu-control)
   * - the guard-bit overflow flag never set: ``od_mac_acc``, ``mac_v`` = ``mac_sat`` (the
       exact-rule wrapping forms' V left out)
     - killed: ``dsp_q31x`` (scoreboard at the DSPFLAGS read after MACWW.Q.X of 2^31 onto
       2^39 - 1); ``dsp_q31``, ``dsp_ext_sweep``, ``timing_q31x`` and the random ``dspx``
       and ``dspxcore`` seed 1 pass with it (npu-control)
   * - a swapped conjugate sign
     - not applied: the complex forms have no RTL in this release (they decode as illegal);
       ``dsp_cmac`` tells the sign of each cross product of the conjugate forms apart (x
       conj(y) against y conj(x)) for when they are built

Store-buffer forwarding per byte
================================

``timing_sb_merge`` (both configurations) measures the timing chapter's row "load partially
covered by the store buffer": in each DTCM, ten cases of stores and one partly covered load
(SB of byte 0 and of byte 3, SH of the upper half under LW; SB under LH; two SB entries; SH
then SB on the same byte, the younger winning; SB under a misaligned LHU; SB of the second
word under an LW that runs into it inside its row, and into the next row; SB, LW and a
dependent ADD at d = 1), each block timed against the same stores with the load moved to an
uncovered word of the same bank: the two counts must be equal (0 cycles difference over N
copies), the row's figure. The absolute count is not asserted (the sub-word drains' refused
cycles and a full store buffer set it for both). Each case's last loaded value is checked
against the value worked out from the buffer's bytes; the scoreboard compares every load.
``timing_sb_partial`` (the replay rule before the per-byte merge: 6 cycles more per copy)
encodes the replaced rule and fails with the merge. Run on a scratch merge of this branch
with the per-byte merge RTL (npu-control, one run): ``timing_sb_merge`` passes, and
``timing_sb_partial`` fails at its check 8; ``loads_stores``, ``misaligned``,
``lsu_cross_timing`` and ``cov_sb_full`` pass. On the replaying RTL ``timing_sb_merge``
fails at its check 1 (both configurations). Not run: sensor-hub on the merge; no fault was
applied to the merge RTL.

Load grant against an entry, injected loop-register writes, CSR write masks
===========================================================================

Top-level programs written from the programmer's model ("Memory attributes"), the timing
chapter ("Accesses outside the DTCMs"), the debug-unit chapter ("Instruction injection") and
the registers chapter, each run on both configurations. The reference model follows the
registers chapter for these CSRs: ``mcause`` keeps bits [31] and [6:0] of a write (and of a
restored frame), ``DSPSTAT`` stores RND [2:1] beside SV, and a return restores SV only (the
frame holds no RND); ``irq_tail_state``'s snapshot takes ``DSPSTAT.SV`` for that reason.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Program
     - What it checks
     - Fault it caught on the RTL before the mend
   * - ``ext_irq_race`` (``+axi_counts``)
     - an interrupt entry (edge source 3, priority 5, vectored) swept across the grant of an
       external load that waits for an older store's B: the store's B delay 1 to 20 cycles
       (``axi_slave_ctl`` word 1), 0 to 3 NOPs between the IPSET store and the load. Device
       window (``0xA000_0000``, the testbench's AXI device window): every device word read
       exactly once, the load's value and its consumer's, one entry per case, the handler's
       first instruction (a device load) given its own word. AXI memory (reads answered 30
       cycles after AR, store and load in one 8-byte granule): the same data checks, the
       handler's load given its own word, not the abandoned load's
     - ``od_ext_access``'s grant in the cycle the entry abandons the W load: device loads
       at ``0xA000_0000``, ``0xA000_00A0``, ``0xA000_0140``, ``0xA000_01E0`` (B delay 1 at
       each NOP count) read twice (``+axi_counts``); memory case at B delay 1, no NOP: the
       handler's ``lw x5, 0x3F0(x21)`` retires ``0x3C00_0000``, the abandoned load's word,
       for its own ``0x2E46_8926`` (scoreboard). On the mended RTL with its fault applied
       once to a copy (the W request's interrupt hold removed, npu-control): the run stops at
       ``od_ext_access``'s ``a_no_gnt_abandon`` (a grant in an abandon cycle)
   * - ``dbg_lp_inject`` (``+dbg_check=lp_inject``, ``od_dbg_check_lp_inject``)
     - halt inside a running loop (count 400,000, nine-instruction body); ``LPSTART0``,
       ``LPEND0`` and ``LPCOUNT0`` read at the halt (the labels, the model's count); each of
       the six loop registers written with DBG_ACMD space 2 and WRITE and read back;
       ``LPCOUNT0`` = 3, and after the resume the loop ends after exactly three more loop
       ends (the program's iteration count, which the debugger set to 0); ``LBCTL``,
       ``mscratch``, ``mtvec``, ``pmpaddr0`` and ``BUSTO`` written and read back
     - the loop unit's CSR write gated by the injected instruction's retirement: the first
       write, ``LPSTART1`` = ``0x8000_0040``, completes without PSLVERR and reads back
       ``0x0000_0000`` ("LPSTART1 read back")
   * - ``csr_wmask``
     - a table of machine CSRs each written with all ones, read back and restored: ``mcause``
       ``0x8000_007F``; ``mstatus``, ``misa``, ``mie``, ``mtvec``, ``mcounteren``,
       ``mstatush``, ``mepc``, ``mip``, ``mcountinhibit``, ``mhpmevent3``, an unimplemented
       ``mhpmevent31`` and ``mhpmcounter31``, ``SHSTAT``, ``SHWSEL``, ``BUSTO`` against the
       chapter's bits; then an ECALL's ``mcause`` 11
     - ``od_csr`` storing every bit of an ``mcause`` write: reads ``0xFFFF_FFFF`` (check 1;
       scoreboard against the model's ``0x8000_007F``); the other rows pass on that RTL
   * - ``dspstat_rnd``
     - ``DSPSTAT`` written with 7 reads 7; every RND value with SV 0 and 1; RND set and
       cleared by CSRRSI and CSRRCI; RND kept when a saturating ADDS.H sets SV
     - the branch file holding SV only: 7 reads back 1 (check 1; scoreboard against the
       model's 7)

All four fail on the RTL before the mend as the table says (npu-control and sensor-hub, one
run each, ``+verilator+rand+reset+2``); with the model's ``DSPSTAT`` rule, ``irq_tail_state``
fails there too (scoreboard at the thread's first ``DSPSTAT`` read: 1, model 5). On the RTL
with the mend (the external load's request held in every cycle an entry can be taken, the
injected loop-CSR write committed, the ``mcause`` mask, RND stored) all four and
``irq_tail_state`` pass on both configurations (one run each at the seeds of ``make test``),
and so do ``ext_irq``, ``dbg_ext``, ``dbg_regs``, ``dbg_inject``, ``irq_shadow``,
``irq_random`` and ``pred_frame``. ``dbg_lp_inject`` writes ``LBCTL`` with LOCK and NOFILL
(``0x5``) by injection and reads it back, then 0.

Loop-buffer control register LBCTL
==================================

``lbctl_bits`` (both configurations) is written from the registers chapter (``LBCTL``: [0]
LOCK RW, [1] UNLOCK_ALL W1, [2] NOFILL RW, [23:16] LOCKED RO) and the DSP-extension chapter
("Loop-buffer lock and unlock"). The reference model stores LOCK and NOFILL, reads UNLOCK_ALL
as 0, and takes the design's LOCKED field of an ``LBCTL`` read (the model does not hold the
buffer's contents) while comparing every other bit, so the program's own checks judge
LOCKED. The testbench's ``od_lb_pass_monitor`` (table ``lb_passes``) counts the ITCM reads of
given lines between two retirements, on both ITCM core read ports, since hits and misses
take the same cycles.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Program
     - What it checks
     - Fault it caught on the RTL before the mend
   * - ``lbctl_bits``
     - with the buffer empty: NOFILL and LOCK read back after CSRRW, CSRRS and CSRRC; LB.LOCK
       and LB.UNLOCK change LOCK only; a write of all ones reads ``0x5`` (UNLOCK_ALL and the
       unlisted bits 0, LOCKED not written), a write of its complement 0. A hardware loop of
       four iterations over four 8-byte lines, run with LOCK from a write right before its
       LP.SETUP (its last iteration clears LOCK by a CSR write with eight body instructions
       after it): LOCKED = 4 in the last iteration and after it. An ``LBCTL`` write of
       UNLOCK_ALL, and LB.UNLOCK on a second copy: LBCTL reads 0, and a pass without LOCK
       reads none of the loop's lines from the ITCM. A third copy locked (LOCKED = 4), then
       with NOFILL a fourth copy, run with LOCK: LOCKED stays 4 and each of its lines is read
       from the ITCM in every iteration, in two passes; the third copy still reads none
     - the design holding LOCK alone: the read after the write of NOFILL reads 0 (scoreboard,
       model 4, before check 2; npu-control and sensor-hub); with the read-back part left
       out (a scratch copy of the program), check 11: the locked pass's LBCTL read in its last
       iteration is ``0x1`` for ``0x0004_0001`` (LOCKED reads 0), both configurations

On the RTL with ``NOFILL``, ``LOCKED`` and ``UNLOCK_ALL`` (npu-control and sensor-hub, one run
each at the seeds of ``make test``) ``lbctl_bits`` passes: the locked passes read each line
once, the passes after UNLOCK_ALL and LB.UNLOCK and the locked loop under NOFILL read none,
and the loop under NOFILL reads each of its four lines 8 or 9 times per pass of four
iterations. On that RTL ``dbg_lp_inject``, ``lb_itcm_reads``, ``lb_itcm_refill``,
``lb_lock_pressure`` (all five rows), ``fe_lb_while_irq``, ``cov_lb_inval`` and
``irq_levels`` pass. ``lb_locked_while``, ``dsp_hwloop`` and ``hwloop_csr`` read ``LBCTL``
right after turning LOCK on and expect ``0x0001_0001``: LOCK and the reading instruction's
own line, the only one executed since (a read at W counts the lines locked by every
instruction issued up to and including it); ``hwloop_csr`` then checks that clearing LOCK
leaves ``LOCKED`` non-zero and every other bit 0, and that a write of UNLOCK_ALL reads 0.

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
     - SymbiYosys proofs of ``od_fifo``, ``od_spill_reg``, ``od_arb_fixed``, ``od_arb_rr``,
       the ``od_tcm`` arbiter, the ``od_biu`` credit counters and grants, and the
       ``od_fetch_axi`` line prefetch with its credits on both configurations (exist in
       ``dv/formal``); planned: store-buffer pointers, AXI slave outstanding counters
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
       measured figures and whether each target is met; it fails if a figure is missing or
       any requirement figure is missed (FIR inner loop, AXI slave during the FIR,
       control-code IPC, interrupt entry and return); the biquad, requantization and FFT
       kernels with the DSP extension and as plain RV32IMC, printed, failing if the two
       builds' results differ; the fetch throughput of code in the AXI memory, printed
   * - ``make coverage``
     - exists (not in CI)
     - a coverage build of each configuration (``--coverage-line --coverage-user``, split
       output, the settings of ``dv/tb/coverage.vlt``), every top-level simulation
       of ``make test`` with its data file (unit testbenches, QEMU and the ``-asap7``
       variants, which differ only in the RAM macro models, not included), merged
       with ``verilator_coverage``; ``dv/scripts/coverage.py`` prints line, branch and
       cover-point figures (covergroup bins and the cover properties at the end of the RTL
       modules) of rtl/ with the exclusions of ``dv/tb/coverage_exclusions.txt`` (each with
       its reason) and fails below 90 % of lines or branches. With line counters Verilator
       keeps an always block whole instead of splitting it by the variables it assigns; the
       debug run control's state-machine block then closes a combinational loop through the
       issue unit that Verilator mis-schedules (the issue count keeps an old value and
       ``a_count_le_valid`` fails), so ``od_dbg_ctrl`` is built without line counters and
       excluded
   * - ``make formal``
     - exists
     - every ``dv/formal/*.sby``
   * - ``make mutants``
     - exists (not in CI)
     - the 30 one-line RTL faults of ``dv/mutants/mutants.tsv``, marked there as deliberate
       test bugs: lines drawn once with ``shuf`` (seed 2026, command in the table) over the
       logic lines of the 16 units, 15 control and 15 datapath, each row with its old text,
       new text and the test that catches it; ``dv/scripts/mutants.py`` applies each to a
       copy of the sources under ``build/mutants`` (a row whose old text is not found on its
       line fails), builds the test's simulator there with the Makefile's Verilator command
       (unit testbench where the unit has one, otherwise ``od_tb_top``; sensor-hub, which has
       every line; ``-j 2``, one build at a time) and runs it. Killed only by the test's own
       check, an assertion or its cycle watchdog; a build error, crash or wall-clock time-out
       fails the target, as does a test that fails on an unmodified copy (each is run there
       first). A survivor gets a directed test or an eqy proof of equivalence; at most two are
       waived, with the reason in the table. Run outside CI, like ``make coverage``. Last run:
       28 killed (three by the directed programs ``mut_fcvt_rs2``, ``mut_slls_w`` and
       ``mut_btb_cut``, written for faults that no earlier program caught), 1 proved
       equivalent by eqy (the default of an always_comb block whose every field is assigned
       after it), 1 waived (a MAC default arm for sub-operations the decoder makes illegal), 0
       survived, 0 errors; 31 minutes on the loaded machine, unmodified-copy runs included.

A test that has passed keeps passing; a failing new test stays in the list as
``known-fail`` with its expected failure and its reason. The expected failure is a quoted
field of the row, ``"failure code N"`` for a program's failing check N or the testbench's
message otherwise; ``dv/scripts/run_tests.py`` counts a run of the row as a known failure
only if every failure report of its log carries that text (the simulator's stop after the
failed test aside), and as FAIL on any other failure: another check, a mismatch with the
reference model, an RTL assertion, a protocol checker, the watchdog, a crash or a time-out.
Shown on a copy of the RTL outside the repository, with the one-line fault
``ALU_SUB: result_o = diff[31:0] ^ 32'd1;`` in ``od_alu`` (bit 0 of every SUB result
inverted) and a list of the ``fe_cut_pred`` sensor-hub row alone: FAIL, "not the expected
failure: [scoreboard] MISMATCH: order 991 pc 800001a8 insn 414a8a33: rd x20=00000008, model
x20=00000009" (the runner before this rule reported that run as KNOWN-FAIL); on the
unmodified RTL the same row gives KNOWN-FAIL, check 6.
