# Omaha-DSP core complex

An in-order, dual-issue RV32IMFC DSP core complex in hand-written SystemVerilog, with a
fixed-point SIMD extension in the RISC-V custom opcode space, two nested zero-overhead loops,
a set-associative loop buffer, X/Y tightly coupled memories, an interrupt controller with
bounded entry latency and AXI4/APB ports. It is built for deterministic timing: every loop and
every interrupt takes a known number of cycles (doc/timing.rst).

This file says what the current release does. The specification is in doc/ (reStructuredText);
each unit page starts with its status in this release.

## Set-up on a fresh machine

The EDA tools (Verilator 5.052, slang, Verible, Yosys with read_slang, SymbiYosys, and for
`make synth` and `make pnr` the OpenROAD flow with ASAP7 in `$FLOW_HOME`) are taken from the
machine; everything else comes from Debian's packages.

```
bash .ci/install && make sim    # installs the RISC-V toolchain, picolibc, QEMU and Python venv,
                                # checks the EDA tools, then runs a shipped program on npu-control
make test                       # the regression: every unit and top-level test (what CI runs,
                                # with make lint elab formal, through .ci/run)
```

## Block diagram

```
                irq_i[N]                               APB debug (dbg_clk_i, 100 MHz)
                   |                                     |  od_debug
 +-----------------v---------------------------------------v-------------------------------+
 | od_top    +---------------+                                                             |
 |           | od_irq_ctrl   |  priority resolution, morphing, registers at 0x8030_0000    |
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
- Pipeline control from registered state (doc/units/pipe_ctrl.rst): the E1 stall is an OR of
  flops (divide and FDIV/FSQRT busy, the DTCMs' registered refusal, an access held at W),
  checked structurally by `make elab`; a mispredict redirects in its first E1 cycle whatever E1
  waits for; a load partly covered by the store buffer replays from W; loads outside the TCMs
  and AXI stores are performed at W, never speculative and never repeated (memory attributes:
  doc/programmers_model.rst).
- The back end in stage units (od_stage_d, od_stage_e1, od_mem_pipe, od_stage_w under od_core),
  branch targets and the prediction compares formed in D.
- Fetch of 64-bit ITCM lines with a 2-way set-associative BTB, a bimodal table of 2-bit
  counters and a speculative return stack; the redirect is registered at the front-end
  boundary; branches resolve in E1 with a fixed 3-cycle mispredict penalty. A prediction never
  changes instruction bits: a BTB or loop-end mark inside a 32-bit instruction is refetched
  without prediction (or is the loop set-up exception), and FENCE.I clears the BTB and the loop
  buffer. A taken branch that straddles two lines is predicted.
- Align unit: four-line fetch queue, realignment of 16/32-bit instructions at any halfword into
  two-instruction bundles, including instructions that straddle two lines.
- Loop buffer (32 lines, 4-way; sensor-hub 8 lines, 2-way) with lock and executed bits, looked
  up beside the ITCM read: a hit suppresses the ITCM read, a miss costs no cycle; a locked line
  is never replaced. Two nested hardware loops with end-of-body detection in fetch (free back
  edge, also for a last instruction that straddles two lines) and the count decremented at
  commit.
- The DSP extension (doc/dsp_extension.rst): a two-stage MAC unit with 2x16 SIMD
  multiply-accumulate and 4x8, u8xu8 and 16x8 dot products and a sum of absolute differences
  into four 40-bit accumulators, Q15 and Q31 fractional modes (Q31xQ15 and Q31xQ31
  multiply-accumulate, a rounding saturating Q31 multiply-high into a register), saturation,
  two's-complement and convergent rounding, accumulator forwarding, packed extraction and
  in-accumulator rounding; packed 2x16 and 4x8 SIMD and saturating ALU operations (count
  leading sign bits, narrowing, widening, packs, halving add and subtract, absolute
  differences, add-subtract with exchange, per-lane rounding shifts, unsigned byte
  saturation); a branch file of eight static flags and the Z, N, V flags with predication of
  every extension instruction; eight pointer registers with linear, modulo (any alignment) and
  bit-reversed pre/post-modify and indexed modes at no extra cycle; a dual X/Y load issued as
  one instruction.
- FPU: IEEE 754 single precision per the F extension, a pipelined fused multiply-add path
  (carry-save multiply in E1, one adder with a leading-zero anticipator in E2, normalize and
  round in W), iterative divide and square root that a flush cancels.
- Interrupt controller: 64 level or edge sources (16 in sensor-hub), 16 usable priority
  levels, priority morphing, vectored entry, preemption and tail-chaining, a software-interrupt
  register, a per-source handler table (hardware vectoring to the handler itself), the store
  bus error of the bus interface unit as source 64 with its status and address registers, late
  arrival (a higher request re-vectors an entry under way in the same frame); a shadow stack
  (4 deep; 2 in sensor-hub) that saves the hardware-loop registers, LBCTL.LOCK, the flags and
  the accumulators on entry, with a software spill and refill on overflow.
- Trap unit: machine and user modes, precise exceptions, exceptions inside interrupt handlers
  (the handler's trap state saved in hardware, nested exceptions counted), an entry taken
  before a CSR, FENCE or loop-unit instruction in W, WFI held at W until an interrupt with
  `core_sleeping_o`, forward progress of a divide cancelled by an interrupt, mstatus.FS (F
  instructions illegal while Off), MPRV, event counters mhpmcounter3 and up with their
  selects (8 in npu-control, 4 in sensor-hub).
- Load-store unit with precise load faults, misaligned-access traps and a four-entry store
  buffer with load forwarding; TCMs of two 64-bit banks each on ASAP7 RAM macros with room for
  SECDED check bits (24 macros at npu-control), sub-word writes as read-merge-write, core
  priority and a starvation counter that guarantees the slave port a grant, announced to the
  core one cycle ahead.
- AXI4 64-bit slave into the ITCM and both DTCMs: INCR, WRAP and FIXED bursts, narrow
  transfers, strobes, four IDs outstanding, SLVERR out of range and for the bursts the protocol
  forbids.
- AXI4 64-bit master (bus interface unit) for fetch and data outside the TCMs, with AxCACHE from
  the memory attribute, precise load faults and a bus-error event per failed store; PMP with 8
  regions (4 in sensor-hub), TOR, NA4 and NAPOT, lock bits and user-mode enforcement on fetch,
  load, store and the Y address of a dual load.
- RVFI retirement interface, one channel per slot.
- Debug unit: an APB slave in its own 100 MHz clock domain with halt from any pipeline state
  (also out of reset with fetch disabled, or by HALT_ON_RESET), resume, single step,
  breakpoints, watchpoints with an address mask on loads, stores and both words of a dual load,
  the EBREAK halt, register access to every space (GPRs directly; FP registers, CSRs,
  accumulators, pointer registers and a one-instruction program buffer by instruction
  injection), memory access to the TCMs and through the bus interface unit with a timeout that
  blocks no later access, PPROT checks and loop-buffer inspection, every crossing through the
  common cells.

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
make pnr                                  # layout of sensor-hub unit by unit (not in CI)
make gates                                # gate-level test of the sensor-hub netlist (not in CI)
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
stated, on the design of this release. The timing programs fail unless the measured count
equals the timing table (doc/timing.rst).

| what | figure | make target |
|---|---|---|
| regression | 578 passed, 24 failed (the reference model does not yet follow the trap unit's new rules: listed below), 7 known failures; counted from one full run (572 passed, 30 failed) and a rerun of the 28 `random_full` streams after their vector table was aligned to 512 bytes | `make test` |
| instructions compared with the reference model | every retired instruction of every program up to its first mismatch: 10,858,239 in one run, most of them in 280 random streams of 20,000 to 50,000 retired instructions (14 seeds of 10 kinds, both configurations) | `make test` |
| interrupt entries | every entry, tail-chain and overflow judged by the model's interrupt controller, none outside the entry bound | `make test` |
| QEMU commit-log comparison | base-ISA and F programs and the first seed of 7 random-stream kinds, both configurations, 0 mismatches | `make test` |
| E1 stall from registered state | the stall's input cone, up to the flip-flops, holds no adder, compare or multiplier and no top-level input, on both configurations | `make elab` |
| ALU to dependent ALU / load-use / multiply-use | 0 / 1 / 1 stall cycles (both configurations) | `make test` |
| two independent ALU instructions | 2 per cycle | `make test` |
| mispredict penalty, also with a younger load waiting on AXI / predicted-taken branch | 3 cycles / 1 bubble | `make test` |
| device loads behind mispredicts and under interrupts | never read on the wrong path, never read twice (the AXI agent's counts per address) | `make test` |
| load partly covered by the store buffer / peripheral load / peripheral store | replay 6 cycles / 7 cycles back to back / no stall | `make test` |
| return stack, nesting up to its depth / one deeper | every return predicted / one 3-cycle mispredict | `make test` |
| DIV/REM | 34 cycles in E1 | `make test` |
| FADD, FMUL, FMA to dependent / FDIV, FSQRT | latency 3 / 28 cycles in E1, result at 30 | `make test` |
| hardware loop back edge / set-up and exit | 0 / 3 cycles | `make test` |
| loop-buffer miss | 0 cycles (same loop time hit or miss) | `make test` |
| back-to-back MACs into one accumulator / ACC.EXT-use / MULHR.WQ-use | 1 per cycle / 1 stall / 1 stall | `make test` |
| PLXY with post-modify; predicated-off instruction | no extra cycle; same timing as executed | `make test` |
| event counters | exact load-use, mispredict, divide-busy and dual-retire counts | `make test` (`hpm_events`) |
| Q15 FIR, 64 taps x 256 samples, inner loop | IPC 2.00, 2.00 MACs per cycle (requirement: 2 MACs, IPC >= 1.9) | `make bench` |
| Q15 FIR in two nested hardware loops, ITCM reads after the first iteration | 0 (also with AXI slave traffic) | `make bench` |
| Q15 FIR kernel, whole | 16384 MACs in 9610 cycles: IPC 1.92, 1.70 MACs per cycle | `make bench` |
| same FIR in plain RV32IMC | 100628 cycles, IPC 1.17: 10.5 times the DSP kernel | `make bench` |
| AXI slave bursts into Y DTCM during the FIR | 0.95 beats per cycle, 0.0 % core slow-down (requirement: >= 0.5, <= 10 %) | `make bench` |
| table-driven control code (decoder state machine and interpreter) | IPC 1.156 (measured pass: 45899 instructions in 39710 cycles) (requirement: 1.1) | `make bench` |
| its cycles by cause (event counters) | pairing refused 41.8 %, load use 9.1 %, fetch empty 5.9 %, multiply use 0.1 % of the cycles; 969 mispredicts; 33.9 % of the cycles retire two instructions | `make bench` |
| interrupt entry, synchronized request to first handler instruction in D | 6 cycles, min = max over idle, divide in flight, MAC in E2 and store-buffer drain (requirement: <= 12) | `make bench` |
| interrupt return | 6 cycles (requirement: <= 8) | `make bench` |
| AXI slave, 64-beat INCR burst, unit testbench | 1.00 read / 0.98 write beats per cycle | `make test` (dv/unit/axi_slave) |
| unit testbenches (align, loop buffer, MAC with the Q31 forms, FPU against SoftFloat on 838,610 vectors, interrupt controller, AXI slave, bus interface unit, PMP, debug, debugger memory router, event counters) | 0 mismatches on every seed run | `make test` (dv/unit) |
| formal proofs: FIFO, spill register, both arbiters, TCM arbitration with the registered refusal, BIU credit counters | 6 of 6 PASS | `make formal` |
| mutation testing: 30 one-line RTL faults drawn once across the 16 units (15 control, 15 datapath), each on a copy of the RTL against its test on sensor-hub | 28 killed (3 by directed programs written for them), 1 proved equivalent by eqy, 1 waived (unreachable behind the decoder), 0 survived, 0 errors; 31 minutes | `make mutants` |
| synthesis of npu-control, ASAP7, before placement | worst setup slack -1705 ps at a 2500 ps clock (slow corner; was -3864 ps before the pipeline-control redesign); 333,068 cells with 24 fakeram7_2048x39 macros; 121,700 um2. Run on the release RTL before the connection of the AxPROT privilege (two mode decodes to the bus interface unit) | `make synth` |
| layout of sensor-hub, unit by unit (table below) | ITCM, AXI slave and bus interface unit laid out on the release RTL and RAM mapping: every net routed, 0 router DRC violations, setup met at both corners; hold met but for the ITCM at the fast corner (-0.7 ps); the other units not laid out (known issues) | `make pnr` |
| gate-level test of the sensor-hub netlist (the flow's synthesis with the hierarchy kept; TCM data on fakeram7_256x32, check bits on fakeram_512x8) | `alu_reg` passes from X in Icarus, every control output known in each of its 191 cycles after reset | `make gates` |
| line and branch coverage of rtl/ | lines 97.5 % (1189 of 1220 lines), branches 97.4 % (1485 of 1524 arms) (both configurations, 500 runs of make test's top-level programs and random streams, 0 failed, 12,026,257 instructions compared; exclusions, each with its reason, in dv/tb/coverage_exclusions.txt) | `make coverage` |
| cover points | covergroup bins 340 of 506 (67.2 %); cover properties of the RTL 62 of 73 (84.9 %) | `make coverage` |

Layout of sensor-hub by `make pnr` (the stock OpenROAD flow on ASAP7, one flow configuration
syn/pnr.mk and one SDC syn/pnr.sdc, 2500 ps core clock, port delays of 30 % of the period;
slack in ps after detailed routing and extraction, WC slow and BC fast corner; cells are the
flow's standard-cell count after the final step, tap cells and repair buffers included; the
ITCM ran with a hold-repair margin of 5 ps, the others with the 12 ps of syn/pnr.mk):

| unit | cells | macros | area um2 | util % | setup WC | hold WC | setup BC | hold BC | DRC | unrouted |
|---|---|---|---|---|---|---|---|---|---|---|
| itcm (od_tcm, 8 KB) | 11,671 | 12 | 4,092.6 | 7.6 | 343.2 | 70.6 | 653.4 | -0.7 | 0 | 0 |
| axi_slave (od_axi_slave) | 5,947 | 0 | 708.9 | 47.3 | 898.9 | 72.2 | 1340.0 | 8.1 | 0 | 0 |
| biu (od_biu) | 3,292 | 0 | 404.8 | 48.1 | 622.9 | 76.5 | 805.4 | 9.2 | 0 | 0 |

## Known issues

Features not yet built, missed targets, failing test cases and known weaknesses; a line and a
reason each. A release needs all of them closed except the missed targets.

Missed targets:
- 400 MHz is not met after two attempts at the RTL: `make synth` (npu-control, slow corner,
  before placement) reports a worst setup slack of -1705 ps at 2500 ps. The redesign of the
  pipeline control took it from -3864 ps to -1945 ps (first attempt: the E1 stall from flops,
  the registered redirect and refusal, accesses at W, the pointer E2 register) and to
  -1698 ps (second attempt: the divider's stall from its state, claims without the indexed
  adder, branch compares in D, the FPU multiply-add rebalanced); cutting the TCM grant from the
  store-buffer drain and the access data from integer forwarding left -1705 ps. Worst path:
  the interrupt controller's register read data, through the W view of the access at W and the
  FP operand bypass (which still takes the W view), into the pointer-indexed address adder (a
  32-bit ripple chain of 1.3 ns), the DTCM region decode, the store-buffer lookup and the drain
  decision, into the read-merge-write address register of the X DTCM. Remaining fixes: the FP
  bypass from the W registers, the indexed address add in D or split from the store-buffer
  lookup, and the drain decision from the bank claims.
- A peripheral register load costs 7 cycles and an AXI load its bus latency plus 4 (every
  access outside the TCMs is performed at W with a flush and refetch, AXI memory regions
  included); code that polls device registers in a loop runs slowly.

Features not yet built:
- Trap unit: late arrival (re-vector), the entry before a CSR, FENCE or loop-unit instruction
  in W, the WFI hold, hardware vectoring through the handler table, the bus-error interrupt
  and the cancelled-divide forward-progress wait have no directed top-level program yet, and
  the reference model does not yet follow mstatus.FS, the frame's word-2 layout (5-bit level,
  7-bit source, DIVC) or the bus-error source (see the failures below); the WFI wake-up and
  the 46-cycle bound after a return to a cancelled divide are not measured.
- Debug: the halt out of reset with fetch disabled, the program load over APB and
  HALT_ON_RESET ran only on a testbench variant outside `make test` (the testbench holds
  `fetch_enable_i` low only while it loads a program over AXI); PPROT other than secure
  privileged is tested at unit level only.
- Debug: an injected instruction counts in `minstret` and the event counters, which the
  reference model does not follow; one that traps has changed `mepc`, `mcause`, `mtval`,
  `mstatus` and the privilege when its access fails; the injection multiplexer adds a 2:1 level to
  D's issue path, not yet timed by `make synth`.
- Fetch from AXI memory (sequential prefetch, up to the configuration's outstanding reads) has
  no timing program in make test: its bandwidth figures were measured with a program outside
  the suite.
- DSP extension: the bit-reversed update is three carry chains in series; misaligned Q15
  loads trap; the debug unit does not yet use the pointer unit's read port (debug pointer
  space); the Q31xQ31 multiply-accumulate truncates each
  partial product (up to 2 LSB below the exact floor); `make bench` has no biquad,
  requantization or FFT benchmark.
- Front end: a mispredict costs 4 cycles and a predicted-taken branch 2 bubbles when the target
  is a 32-bit instruction in the last halfword of a fetch line and the next line's halfword 0
  does not come with it: a 32-bit predicted-taken branch or jump there, a loop end at the next
  line's halfword 0, AXI code, the ITCM's last line, a refused ITCM bank; a loop whose body
  starts in a line's last halfword still fetches one line more per iteration; the refetch of a
  cut instruction, `no_pred` and the FENCE.I clear have unit tests but no top-level test.
- Data accesses to the ITCM are not supported (access fault); misaligned loads and stores trap.
- A base + offset load claims every bank of both DTCMs in its E1 cycle (its address is late),
  so the AXI slave is granted those banks only in its starvation slot while such loads run.
- `make pnr` is not complete: of the sensor-hub units only the ITCM, the AXI slave and the bus
  interface unit have been laid out on this release (one at a time, on a machine shared with
  seven other builds, a unit took 27 to 90 minutes); the interrupt controller was in detailed
  routing at the end (after global routing, an estimate: setup +360 ps, hold +12 ps), and the
  X/Y DTCM, the debug unit, fetch, align and the 19 units of the core back end have not been
  started, so `make pnr` fails on their missing reports.
- ITCM layout (od_tcm, 8 fakeram7_256x32 and 4 fakeram_512x8 on the macro grid, first
  attempt): hold -0.7 ps at the fast corner, from `gen_bank[1].rmw_wdata_q[20]` to `wd_in[20]`
  of `gen_bank[1].u_ram.gen_asap7_256x32.gen_lane[0].gen_data_row[0].u_macro` (the macro's
  50 ps hold time of its typical-corner Liberty); it ran with a 5 ps hold-repair margin, which
  the detailed route's wires ate. syn/pnr.mk now repairs hold with 12 ps (the AXI slave and
  the bus interface unit: +8.1 and +9.2 ps at the fast corner); the ITCM has not been laid out
  again with it.
- `make coverage`: cover points below 90 %. Covergroup bins 340 of 506 (67.2 %): 139 of the
  166 bins not hit are class pairs of `cg_pair.x_pair`, many of which the pairing rules
  forbid but which carry no illegal or ignore bins; also 7 trap classes of `cg_trap`,
  store-buffer occupancy 4 of `cg_sb`, 3 interrupt levels of `cg_irq`, WRAP bursts of
  `cg_axi_slv`, 5 class-slot and 2 amode-mode crosses. Cover properties of the RTL 62 of 73
  (84.9 %): not hit are AXI slave reads and writes of 8, 16 and 32-bit beats (six), a full
  store buffer, a morphing step down, a BTB invalidation, a loop-buffer invalidation of the
  line being filled and a bit-reversed step whose carry returns to the base.
- `make coverage` builds `od_dbg_ctrl` without line counters (dv/tb/coverage.vlt) and
  excludes its lines: with counters Verilator keeps its state-machine block whole, which closes
  a combinational loop through the issue unit (issue count, D blocking, decoded instructions)
  that Verilator scheduled with a stale issue count (`a_count_le_valid` fired in every run;
  the deferred form `assert final` fails alike, since the count itself is wrong). Two smaller
  loops of the coverage build remain (the BIU's AR record, the ITCM response through fetch and
  the BIU) and are scheduled the same way; every run passed with them. The `-asap7`
  simulation variants are not part of `make coverage`.

Failing in make test because the reference model does not yet follow the specification:
- `user_mode` (both configurations): reads mstatus with FS = Initial (the model keeps no FS).
- `irq_overflow` (both configurations): reads frame word 2 in its new layout (the model keeps
  the 4-bit level and 6-bit source at [7:4] and [13:8]).
- `random_full` seeds 1, 2, 3, 5, 6, 7, 8, 9, 11 and 13 (both configurations): mstatus reads
  with FS set, and entries the model's earlier rules do not allow or expect sooner (the entry
  before a CSR instruction, late arrival, the wait after a return to a cancelled divide).

Known failures kept in make test (listed in the test lists, not counted):
- `irq_exc_nested`: the reference model decides an interrupt return by mcause[31] and keeps
  no saved handler trap state.
- `mprv`: the reference model keeps no MPRV bit.
- `axi_mem` with `+axi_mem_ooo,+expect_reorder`: with its loads performed at W one at a time
  and its code in the ITCM, the program never has two reads outstanding to reorder.

Weaknesses:
- `od_axi_slave` alone misses 2.5 ns by 0.54 ns under plain ABC mapping without buffering (a
  144-load enable of the W register of its write engine); laid out (`make pnr`), where the
  flow buffers it, it meets with 899 ps to spare.
- The fakeram Liberty views are characterized at the typical corner only and are used at both
  corners.
- The check bits of the TCM words are written as zeros and never read.
- After as many abandoned debugger AXI reads as the bus interface unit has read credits, all
  never answered, every later debugger AXI read times out too (TCM accesses are not affected).

## Repository

| folder | content |
|---|---|
| rtl/ | the design, a folder per unit: pkg (shared definitions), common (cells, RAM wrappers), tcm, axi, fetch, align, hwloop, core, mac, simd, bfile, fpu, irq, biu, pmp, debug, top; `rtl/od_top.f` is the file list |
| dv/ | testbench (tb), environment classes (env), reference model (model), unit testbenches (unit), formal proofs (formal), gate-level bench (gates), test programs (tests/cases), scripts |
| doc/ | specification: architecture, programmer's model, DSP extension, timing, units, registers, integration, test plan |
| syn/ | timing constraints and flow settings for ASAP7: synthesis of npu-control, the unit-by-unit layout of sensor-hub and its report script |
| lint/ | Verilator waivers with their reasons, Verible format settings |
| sw/ | start-up code, linker scripts, DSP intrinsics, CSR and interrupt-controller headers |
