# Omaha-DSP core complex

An in-order, dual-issue RV32IMFC DSP core complex in hand-written SystemVerilog, with a
fixed-point SIMD extension in the RISC-V custom opcode space, two nested zero-overhead loops,
a set-associative loop buffer, X/Y tightly coupled memories, an interrupt controller with
bounded entry latency and AXI4/APB ports. It is built for deterministic timing: every loop and
every interrupt takes a known number of cycles (doc/timing.rst).

This file says what the current release does. The specification is in doc/ (reStructuredText);
each unit page starts with its status in this release.

## Block diagram

```
                irq_i[N]                               APB debug (dbg_clk_i, 100 MHz)
                   |                                     |  od_debug
 +-----------------v---------------------------------------v-------------------------------+
 | od_top    +---------------+                                                             |
 |           | od_irq_ctrl   |  priority tree, morphing, registers at 0x8030_0000          |
 |           +-------+-------+                                                             |
 |  F1/F2            | D                      E1 ............ E2 ............ W            |
 | +----------+ line +-----------+ instr[2] +-----v--------------------------------------+ |
 | | od_fetch |----->| od_align  |--------->| od_core: 2 decoders, issue, scoreboard     | |
 | | BTB, BHT |<-----| fetch q., |<---------| slot 0: ALU, branch, load/store, AGU,      | |
 | | RAS, loop|redir.| loop      | issue cnt|   dual X/Y load, CSR, loop set-up          | |
 | | end det. |      | buffer    |          | slot 1: ALU, MUL, DIV, MAC, SIMD, FPU      | |
 | +----+-----+      +-----------+          | branch file, trap unit, shadow stack,      | |
 |      |                                   | hardware loops, store buffer, RVFI         | |
 |      |                                   +--------+--------------------+--------------+ |
 |      | ITCM port                                  | X port             | Y port         |
 | +----v-----+                              +-------v----+        +------v-----+         |
 | | od_tcm   |                              | od_tcm     |        | od_tcm     |         |
 | | ITCM     |                              | X DTCM     |        | Y DTCM     |         |
 | | 2 banks  |                              | 2 banks    |        | 2 banks    |         |
 | +----^-----+                              +-------^----+        +------^-----+         |
 |      +------------------- slave ports: od_axi_slave --------------------+              |
 +-----------------------------------------------------------------------------------------+
   AXI4 master 64-bit (od_biu)                         AXI4 slave 64-bit, 4 IDs
```

## Features of this release

- Six-stage pipeline F1, F2, D, E1, E2, W; in-order dual issue with slot steering (slot 0:
  load/store, branch, ALU, CSR, system, address generation, loop set-up; slot 1: ALU, multiply,
  divide, MAC, SIMD, FPU), full forwarding, one-cycle load-use and multiply-use interlocks.
- Fetch of 64-bit ITCM lines with a 2-way set-associative BTB, a bimodal table of 2-bit
  counters and a speculative return stack; branches resolve in E1 with a fixed 3-cycle
  mispredict penalty.
- Align unit: four-line fetch queue, realignment of 16/32-bit instructions at any halfword into
  two-instruction bundles, including instructions that straddle two lines.
- Loop buffer (32 lines, 4-way; sensor-hub 8 lines, 2-way) with lock and executed bits, looked
  up beside the ITCM read: a hit suppresses the ITCM read, a miss costs no cycle. Two nested
  hardware loops with end-of-body detection in fetch (free back edge) and the count decremented
  at commit.
- The DSP extension (doc/dsp_extension.rst): a two-stage MAC unit with 2x16 SIMD
  multiply-accumulate and 4x8 dot products into four 40-bit accumulators, Q15 fractional mode,
  saturation, two's-complement and convergent rounding, accumulator forwarding; packed 2x16 and
  4x8 SIMD and saturating ALU operations; a branch file of eight static flags and the Z, N, V
  flags with predication of every extension instruction; eight pointer registers with linear,
  modulo (any alignment) and bit-reversed pre/post-modify and indexed modes at no extra cycle;
  a dual X/Y load issued as one instruction.
- FPU: IEEE 754 single precision per the F extension, a pipelined fused multiply-add path,
  iterative divide and square root that a flush cancels.
- Interrupt controller: 64 level or edge sources (16 in sensor-hub), 16 priority levels,
  priority morphing, vectored entry, preemption and tail-chaining; a shadow stack (4 deep; 2 in
  sensor-hub) that saves the hardware-loop registers, the flags and the accumulators on entry,
  with a software spill and refill on overflow.
- Machine and user modes, the machine CSRs, precise exceptions.
- Load-store unit with precise load faults, misaligned-access traps and a four-entry store
  buffer with load forwarding; TCMs of two 64-bit banks each with core priority and a
  starvation counter that guarantees the slave port a grant.
- AXI4 64-bit slave into the ITCM and both DTCMs: INCR, WRAP and FIXED bursts, narrow
  transfers, strobes, four IDs outstanding, SLVERR out of range.
- AXI4 64-bit master (bus interface unit) for fetch and data outside the TCMs, with precise
  load faults and an imprecise store-error flag; PMP with 8 regions (4 in sensor-hub), TOR, NA4
  and NAPOT, lock bits and user-mode enforcement on fetch, load and store.
- RVFI retirement interface, one channel per slot.
- Debug unit: an APB slave in its own 100 MHz clock domain with halt, resume, single step,
  breakpoints, integer register access, TCM memory access and loop-buffer inspection, every
  crossing through the common-cell handshake cells.

See the known-issues list for what is not yet built.

## Configurations

| | npu-control (`od_top`) | sensor-hub (`od_top_sensor_hub`) |
|---|---|---|
| ITCM / X DTCM / Y DTCM | 64 KB / 64 KB / 64 KB | 8 KB / 4 KB / 4 KB |
| loop buffer | 32 lines, 4-way | 8 lines, 2-way |
| BTB / bimodal / return stack | 64 / 512 / 4 | 8 / 64 / 2 |
| interrupt sources / shadow stack / PMP | 64 / 4 / 8 | 16 / 2 / 4 |
| breakpoints / watchpoints | 4 / 2 | 2 / 1 |
| AXI outstanding per direction | 4 | 2 |

One configuration struct `od_cfg_t` (rtl/pkg/od_pkg.sv) holds every size; the two shipped
configurations are the constants `OD_CFG_NPU_CONTROL` and `OD_CFG_SENSOR_HUB`.

## Use

```
make sim                                  # runs a shipped program on npu-control
make sim PROG=my.elf CONFIG=sensor-hub    # runs any ELF linked with sw/link/<config>.ld
make lint elab formal test                # the checks CI runs (.ci/run)
make bench                                # acceptance figures
make synth                                # npu-control synthesized for ASAP7, slow-corner timing
make formal                               # SymbiYosys proofs
make coverage                             # line, branch and cover-point coverage (not in CI)
```

Programs link with `sw/crt0.S` and `sw/link/<config>.ld` and end by writing `tohost`
(1 passes; any other odd value fails with code value >> 1); a program named `nocrt_*` brings
its own start-up code. The testbench prints cycles, retired instructions and the number of
instructions compared with the reference model. Registers and TCM content are undefined after
reset: the testbench gives the model the design's initial registers and every TCM word the ELF
file does not cover, so any ELF with any start-up code runs with `make sim PROG=`.

`make test` compares every retired instruction of both slots with the C++ reference model
(dv/model) over DPI-C. The model predicts interrupts: its transaction-level interrupt
controller decides which entry, tail-chain or overflow is legal at the cycle the design takes
it, fails a request it allows that is not entered within the entry bound, and predicts reads
of the controller's registers. Spike is not served by this machine's package registries; the
nearest served equivalent, QEMU (`qemu-system-riscv32 -d cpu`), stands in for
`spike --log-commits`: dv/scripts/qemu_cmp.py compares the design's commit trace with QEMU's
per-instruction state for the base-ISA and F programs and the first seed of every random
stream kind QEMU executes, on both configurations. The FPU unit test takes its
expected values from Berkeley SoftFloat (PyPI package softfloatpy, installed by the Makefile
into a virtual environment of the build folder).

## Measured results

Every figure below was measured by the make target named with it, on npu-control unless
stated. The timing programs fail unless the measured count equals the timing table
(doc/timing.rst).

| what | figure | make target |
|---|---|---|
| regression | 535 passed, 0 failed, 1 known failure (listed below) | `make test` |
| instructions compared with the reference model | every retired instruction of every program: 11,754,982 in one run, 10.1 million of them in 280 random streams (14 seeds of 10 kinds, both configurations) | `make test` |
| interrupt entries | every entry, tail-chain and overflow judged by the model's interrupt controller, none outside the entry bound | `make test` |
| QEMU commit-log comparison | base-ISA and F programs and the first seed of 7 random-stream kinds, both configurations, 0 mismatches | `make test` |
| coverage of rtl/ (merge of 257 of the 470 coverage runs: every directed program and 103 random streams, both configurations; the one `make coverage` run was stopped from outside after 40 minutes on the shared machine, and that run now fails the target) | lines 97.6 % (1034 of 1059 line points), branches 97.7 % (1298 of 1328 arms), one exclusion (the RAM macro model); cover points 294 of 506 bins, every non-cross bin but AXI WRAP bursts and entry levels 9, 12, 13 | `make coverage` |
| make test wall time | 15 min 9 s including every build (2 simulation models, 18 unit testbenches, all programs), on the 8 shared cores at a load average of 33 (other work running); not measured on an idle machine | `make -j8 test` |
| ALU to dependent ALU / load-use / multiply-use | 0 / 1 / 1 stall cycles (both configurations) | `make test` |
| two independent ALU instructions | 2 per cycle | `make test` |
| mispredict penalty / predicted-taken branch | 3 cycles / 1 bubble | `make test` |
| return stack, nesting up to its depth / one deeper | every return predicted / one 3-cycle mispredict | `make test` |
| DIV/REM | 34 cycles in E1 | `make test` |
| FADD, FMUL, FMA to dependent / FDIV, FSQRT | latency 3 / 28 cycles in E1, result at 30 | `make test` |
| hardware loop back edge / set-up and exit | 0 / 3 cycles | `make test` |
| loop-buffer miss | 0 cycles (same loop time hit or miss) | `make test` |
| back-to-back MACs into one accumulator / ACC.EXT-use | 1 per cycle / 1 stall | `make test` |
| PLXY with post-modify; predicated-off instruction | no extra cycle; same timing as executed | `make test` |
| Q15 FIR, 64 taps x 256 samples, inner loop | IPC 2.00, 2.00 MACs per cycle (requirement: 2 MACs, IPC >= 1.9) | `make bench` |
| Q15 FIR in two nested hardware loops, ITCM reads after the first iteration | 0 (also with AXI slave traffic) | `make bench` |
| Q15 FIR kernel, whole | 16384 MACs in 9610 cycles: IPC 1.92, 1.70 MACs per cycle | `make bench` |
| same FIR in plain RV32IMC | 100628 cycles, IPC 1.17: 10.5 times the DSP kernel | `make bench` |
| AXI slave bursts into Y DTCM during the FIR | 0.95 beats per cycle, 0.0 % core slow-down (requirement: >= 0.5, <= 10 %) | `make bench` |
| table-driven control code (decoder state machine and interpreter) | IPC 1.107 (requirement: 1.1) | `make bench` |
| interrupt entry, synchronized request to first handler instruction in D | 6 cycles, min = max over idle, divide in flight, MAC in E2 and store-buffer drain (requirement: <= 12) | `make bench` |
| interrupt return | 6 cycles (requirement: <= 8) | `make bench` |
| AXI slave, 64-beat INCR burst, unit testbench | 1.00 read / 0.98 write beats per cycle | `make test` (dv/unit/axi_slave) |
| unit testbenches (align, loop buffer, MAC, FPU against SoftFloat, interrupt controller, AXI slave, bus interface unit, PMP, debug) | 0 mismatches on every seed run | `make test` (dv/unit) |
| formal proofs: FIFO, spill register, both arbiters, TCM starvation bound | 5 of 5 PASS | `make formal` |
| synthesis of npu-control, ASAP7, before placement | worst setup slack -3864 ps at a 2500 ps clock; 288,256 cells with 384 fakeram_512x8 macros; 101,862 um2 | `make synth` |

## Known issues

Features not yet connected, missed targets, failing test cases and known weaknesses; a line
and a reason each. A release needs all of them closed except the missed targets.

- Bus interface unit: fetch from AXI keeps one line read outstanding at a time (the
  requirement allows four), so code in AXI memory runs slowly; `bus_error_o` stays set until
  reset, and the bus-error interrupt (`mip` bit 16, cause 16) and the error-address register
  are not connected; a load squashed while its AXI read is outstanding is executed again
  later, so an AXI read can repeat.
- PMP: the fetch check is per 64-bit line, so an allowed instruction in a line whose other
  4-byte half is denied faults too; the Y address of a dual X/Y load is not checked.
- Debug unit: watchpoints and the EBREAK halt are not acted on by the core; register access
  covers the integer registers and the resume pc only (FP, CSR, accumulator and pointer
  spaces answer PSLVERR); debugger memory and resume-pc writes are not tested and the
  reference model is not told of them; a halt completes only once the next instruction
  reaches D.
- 400 MHz is not met after two attempts at the RTL: `make synth` reports a worst setup slack
  of -3864 ps at the slow corner before placement on the full design. The two attempts took
  the design as it stood (without the bus interface unit, PMP and debug connections) from
  -2954 ps to -2730 ps, and the base core of the first synthesis run was at -1127 ps. The worst
  path runs from the FPU's W-stage register through operand forwarding, the pointer-indexed
  address adder (a ripple chain after technology mapping), the load-address checks and
  store-buffer lookup, the TCM and bus-interface grants and the E1 hold into fetch, the loop
  buffer and the hardware-loop fetch counters. Remaining fixes: a registered refusal from the
  TCM and the bus interface unit so the hold does not wait for the grant, speed-mapped address
  adders, and breaking the combinational path from the E1 hold into fetch.
- `make pnr` (layout of sensor-hub) and the gate-level test have not been run.
- The mutation target of the requirements is not built (no mutant table).
- RTL files with no coverage point are not counted in the coverage figures: od_clk_gate,
  od_pulse_cdc, od_ram_2p, od_dsp_pipe (no simulation instantiates them or they hold
  continuous assignments only), od_top_sensor_hub (the testbench instantiates od_top with the
  sensor-hub configuration) and the packages; `make coverage` prints the list.
- `make coverage` covers the top-level tests only (the unit testbenches and QEMU runs write no
  coverage data); several cover points of the test plan are still planned (BTB hit and miss,
  RAS overflow, store-buffer forwarding, morphing up and down, tail-chain bins).
- The corner case "interrupt on the last instruction of a loop body while the loop buffer
  refills after a mispredict" is shown to happen on npu-control only: `irq_hwloop`'s sweep
  does not produce it on sensor-hub.
- Only the load-use, multiply-use, divide, mispredict, FDIV/FSQRT and LP.SETUP counts of the
  timing programs are taken from the timing chapter (dv/scripts/timing_spec.py); the other
  timing programs still write their expected counts as numbers derived from it by hand.
- The 10-minute CI budget of `make test` was not measured on an idle 8-core machine: the one
  measured run (15 min, builds included) shared the cores with other work at four times their
  number.
- A mispredict costs 4 cycles instead of 3, and a predicted-taken branch 2 bubbles instead of 1,
  when the target is a 32-bit instruction in the last halfword of a fetch line (fetch reads one
  64-bit line per cycle).
- A taken branch whose encoding straddles two fetch lines is never allocated in the BTB and
  mispredicts (3 cycles) every time it is taken; a hardware-loop body whose last instruction
  straddles two lines costs a mispredict per back edge.
- FENCE.I does not clear the BTB: after code in the ITCM is rewritten (for example through the
  AXI slave), a stale entry can cut a 32-bit instruction at the old branch position and the core
  executes an instruction with a wrong upper half. Data corruption; blocks a release.
- Align unit: when the head line ends in a predicted-taken instruction and the target line
  starts with a 32-bit instruction in its last halfword, D presents one instruction for a cycle
  though three lines are queued. Known failure: the align unit testbench run with
  `+STRICT_WINDOW` (dv/unit/units.list).
- Loop buffer replacement: when no unlocked executed line is free, a line never executed is
  replaced even if locked (lines fetched on a wrong path would otherwise block a set); the
  requirement replaces only unlocked, executed lines.
- Interrupt entry is measured for software-set requests; a request that arrives during another
  entry can wait up to 5 more cycles, and with a CSR instruction in W and an AXI slave grant on
  the vector fetch the derived worst case is 13 cycles, over the 12-cycle bound (not measured).
- WFI retires as a no-op; `core_sleeping_o` stays 0. `mip` reads 0.
- Data accesses to the ITCM are not supported (access fault); misaligned loads and stores trap.
- A dual X/Y load holds E1 until both DTCM ports grant in the same cycle; with AXI slave traffic
  on both DTCMs it can stall (not measured).
- MAC unit testbench: 3 of 47 blind one-line faults in a copy of the MAC RTL were not detected
  and are not yet classified (equivalent or a missing check).
- od_core.sv is past the coding standard's split guideline of about 600 lines of logic.
- Eleven small modules have no assertion section: the combinational FPU sub-blocks
  (od_fpu_fma, od_fpu_round, od_fpu_misc, od_fpu_lzc, od_fpu_f2i), od_axi_burst, od_sync,
  od_reset_sync, od_clk_gate, the RAM macro model and od_top_sensor_hub.
- mstatus.FS is not implemented (the FPU is always on); PMP ignores mstatus.MPRV.
- The testbench releases od_top's two reset synchronizers for 1 ps at time 0, so that under a
  random initial state the asynchronous reset of the debug crossing sees an edge in simulation.

## Repository

| folder | content |
|---|---|
| rtl/ | the design, a folder per unit: pkg (shared definitions), common (cells, RAM wrappers), tcm, axi, fetch, align, hwloop, core, mac, simd, bfile, fpu, irq, biu, pmp, debug, top; `rtl/od_top.f` is the file list |
| dv/ | testbench (tb), environment classes (env), reference model (model), unit testbenches (unit), formal proofs (formal), test programs (tests/cases), scripts |
| doc/ | specification: architecture, programmer's model, DSP extension, timing, units, registers, integration, test plan |
| syn/ | timing constraints and flow settings for ASAP7 |
| lint/ | Verilator waivers with their reasons, Verible format settings |
| sw/ | start-up code, linker scripts, DSP intrinsics, CSR and interrupt-controller headers |
