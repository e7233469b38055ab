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
  buffer. A taken branch that straddles two lines is predicted. A target in the last halfword
  of an ITCM line takes the whole next line in the same F1 cycle (from the other ITCM bank
  or a second loop-buffer lookup), entered with the target's line with its own prediction,
  so a 32-bit target there keeps the 3-cycle mispredict and the one-bubble taken branch and
  pairs with the next instruction (the timing chapter lists the fallback cases).
  Code in AXI memory is fetched by sequential prefetch with up to the configuration's
  outstanding reads in flight.
- Align unit: four-line fetch queue, realignment of 16/32-bit instructions at any halfword into
  two-instruction bundles from the first four unconsumed halfwords wherever they lie in the
  queue, including instructions that straddle two lines. The bundle D sees is a register,
  formed in the cycle before for each issue count (0, 1, 2) in parallel, so the late issue
  count only selects at the register inputs; the loop buffer's executed and lock marks are
  applied from registered state. A cut instruction (a stale BTB mark on the first half of a
  32-bit instruction) is refetched from D in its issue cycle, at the 3 cycles of a mispredict.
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
  saturation, lane compares into a lane mask and a byte select under it); a branch file of
  eight static flags and Z, N, V flags per integer register and per accumulator, latched with
  every register write (base ISA included), with predication of every extension instruction
  on the flags of its own register and FGET into a static flag; eight pointer registers with
  linear, modulo (any alignment) and bit-reversed (buffer aligned to its size, wrapping to
  offset 0 after a pass) pre/post-modify and indexed modes at no extra cycle, every field
  readable with PGET; a dual X/Y load issued as one instruction.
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
- Load-store unit with precise load faults, PMP checked on the registered E2 address,
  misaligned loads anywhere inside a DTCM performed in hardware in one access at the timing of
  an aligned load, also into the next 8-byte row (read through the DTCM's second read port in
  the same cycle) and for each half of PLXY, so a sliding-window filter needs no shifted copy
  of its samples (misaligned stores, loads past a DTCM's end and misaligned accesses outside
  the DTCMs trap), loads and stores of the ITCM (performed at W, FENCE.I after a code
  rewrite), and a four-entry store buffer with load forwarding (a lookup per word a load
  touches); TCMs of two 64-bit banks each on ASAP7 RAM macros with room for SECDED check bits
  (24 macros at npu-control), sub-word writes as read-merge-write, core priority and a
  starvation counter that guarantees the slave port a grant, announced to the core one cycle
  ahead.
- AXI4 64-bit slave into the ITCM and both DTCMs: INCR, WRAP and FIXED bursts, narrow
  transfers, strobes, four IDs outstanding, SLVERR out of range and for the bursts the protocol
  forbids.
- AXI4 64-bit master (bus interface unit) for fetch and data outside the TCMs, with AxCACHE from
  the memory attribute, precise load faults and a bus-error event per failed store; PMP with 8
  regions (4 in sensor-hub), TOR, NA4 and NAPOT, lock bits and user-mode enforcement on fetch,
  load, store and the Y address of a dual load (every granule a misaligned load touches).
- RVFI retirement interface, one channel per slot.
- Debug unit: an APB slave in its own 100 MHz clock domain with halt from any pipeline state
  (also out of reset with fetch disabled, or by HALT_ON_RESET), resume, single step,
  breakpoints, watchpoints with an address mask on loads, stores and both words of a dual load,
  the EBREAK halt, register access to every space (GPRs directly; FP registers, CSRs,
  accumulators, pointer registers and a one-instruction program buffer by instruction
  injection, which counts in neither `minstret` nor the event counters, takes no trap on an
  exception but reports its code in `DBG_STATUS`, and checks a CSR access at machine
  privilege), memory access to the TCMs and through the bus interface unit with a timeout that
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
| regression | 747 passed, 0 failed, 2 known failures (listed below): every program of the test list on its configurations (both shipped configurations and the `-asap7` RAM-mapping variants), the random streams, the unit testbenches and the QEMU comparisons | `make test` |
| instructions compared with the reference model | every retired instruction of every program: 14,928,639 in one run, most of them in 280 random streams of 20,000 to 50,000 retired instructions (14 seeds of 10 kinds, both configurations) | `make test` |
| interrupt entries | every entry, tail-chain and overflow judged by the model's interrupt controller, none outside the entry bound | `make test` |
| QEMU commit-log comparison | base-ISA and F programs and the first seed of 7 random-stream kinds, both configurations, 0 mismatches | `make test` |
| E1 stall from registered state | the stall's input cone, up to the flip-flops, holds no adder, compare or multiplier and no top-level input, on both configurations | `make elab` |
| ALU to dependent ALU / load-use / multiply-use | 0 / 1 / 1 stall cycles (both configurations) | `make test` |
| two independent ALU instructions | 2 per cycle | `make test` |
| mispredict penalty, also with a younger load waiting on AXI / predicted-taken branch | 3 cycles / 1 bubble, for 16- and 32-bit targets at every halfword of an ITCM line (`timing_target_align`; the fallback cases of a 32-bit target in a line's last halfword are in the known issues) | `make test` |
| refetch of a cut instruction (a stale BTB mark on the first half of a 32-bit instruction) | 3 cycles, the mispredict penalty (`fe_cut_pred`, npu-control; on sensor-hub the program's premise does not hold, known failures) | `make test` |
| misaligned DTCM load, also into the next 8-byte row, and misaligned PLXY halves | the cycles of an aligned load: no extra cycle, load-use 1 stall, PLXY with both halves crossing one per cycle (`lsu_cross_timing`) | `make test` |
| device loads behind mispredicts and under interrupts | never read on the wrong path, never read twice (the AXI agent's counts per address) | `make test` |
| load partly covered by the store buffer / peripheral or ITCM load / peripheral store | replay 6 cycles / 7 cycles back to back / no stall | `make test` |
| return stack, nesting up to its depth / one deeper | every return predicted / one 3-cycle mispredict | `make test` |
| DIV/REM | 34 cycles in E1 | `make test` |
| FADD, FMUL, FMA to dependent / FDIV, FSQRT | latency 3 / 28 cycles in E1, result at 30 | `make test` |
| hardware loop back edge / set-up and exit | 0 / 3 cycles | `make test` |
| loop-buffer miss | 0 cycles (same loop time hit or miss) | `make test` |
| back-to-back MACs into one accumulator / ACC.EXT-use / MULHR.WQ-use | 1 per cycle / 1 stall / 1 stall | `make test` |
| PLXY with post-modify; predicated-off instruction | no extra cycle; same timing as executed | `make test` |
| event counters | exact load-use, mispredict, divide-busy and dual-retire counts | `make test` (`hpm_events`) |
| Q15 FIR, 64 taps x 256 samples, inner loop | IPC 2.00, 2.00 MACs per cycle (requirement: 2 MACs, IPC >= 1.9); the sliding window over one unshifted sample buffer (PLXY X halves at halfword offsets, into the next DTCM row) | `make bench` |
| Q15 FIR in two nested hardware loops, ITCM reads after the first iteration | 0 (also with AXI slave traffic) | `make bench` |
| Q15 FIR kernel, whole | 16384 MACs in 9610 cycles: IPC 1.92, 1.70 MACs per cycle | `make bench` |
| same FIR in plain RV32IMC | 100627 cycles, IPC 1.17: 10.5 times the DSP kernel | `make bench` |
| AXI slave bursts into Y DTCM during the FIR | 0.95 beats per cycle, 0.0 % core slow-down (requirement: >= 0.5, <= 10 %) | `make bench` |
| table-driven control code (decoder state machine and interpreter) | IPC 1.169 (measured pass: 45899 instructions in 39261 cycles) (requirement: 1.1) | `make bench` |
| its cycles by cause (event counters) | pairing refused 42.4 %, load use 9.2 %, fetch empty 5.9 %, multiply use 0.1 % of the cycles; 969 mispredicts; 35.2 % of the cycles retire two instructions | `make bench` |
| interrupt entry, synchronized request to first handler instruction in D | 6 cycles, min = max over idle, divide in flight, MAC in E2 and store-buffer drain (requests set by IPSET stores) (requirement: <= 12) | `make bench` |
| interrupt return | 6 cycles (requirement: <= 8) | `make bench` |
| interrupt entry from the pin (synchronizer, interrupt agent) over the combined worst case: divide in flight, MAC in E2, loop end in fetch, store buffer draining, swept over 104 request points | to the vector table word in D: 6 cycles; to the handler's own first instruction in D: 6 to 10 cycles (hardware vectoring or the table's jump) (requirement: <= 12) | `make bench` (`irq_latency_pin`) |
| late arrival: a higher request during an entry, to its re-vectored handler's first instruction in D / tail-chain / return | 8 cycles (requirement: <= 12) / 6 to 7 cycles / 6 to 7 cycles (requirement: <= 8) | `make bench` (`irq_latency_pin`, `irq_late_arrival`) |
| Q31 biquad cascade, 4 sections x 256 samples | 13.09 cycles per sample per section (plain RV32IMC of the same C source: 130.26, 9.9 times), results of both builds equal | `make bench` |
| requantization of 256 int32 values to int8 with a Q31 scale | 5.29 cycles per element (plain RV32IMC: 31.30, 5.9 times), results equal | `make bench` |
| 256-point radix-2 complex FFT in Q15, bit reversal included | 16363 cycles (plain RV32IMC: 49670, 3.0 times), results equal | `make bench` |
| code running from AXI memory (sequential prefetch, default latency) | IPC 0.90 on a loop of mixed 16- and 32-bit instructions | `make bench` (`fe_axi_code`) |
| AXI slave, 64-beat INCR burst, unit testbench | 1.00 read / 0.98 write beats per cycle | `make test` (dv/unit/axi_slave) |
| unit testbenches (align, loop buffer, MAC with the Q31 forms, FPU against SoftFloat on 838,610 vectors, interrupt controller, AXI slave, bus interface unit, PMP, debug, debugger memory router, event counters) | 0 mismatches on every seed run | `make test` (dv/unit) |
| formal proofs: FIFO, spill register, both arbiters, TCM arbitration with the registered refusal, BIU credit counters, AXI line prefetch credits and line-buffer room with the BIU behind it (both configurations) | 8 of 8 PASS | `make formal` |
| mutation testing: 30 one-line RTL faults drawn once across the 16 units (15 control, 15 datapath), each on a copy of the RTL against its test on sensor-hub | 28 killed (3 by directed programs written for them), 1 proved equivalent by eqy, 1 waived (unreachable behind the decoder), 0 survived, 0 errors, in 1915 s; run on an earlier RTL, before this release's align, fetch, load-store and debug changes (the table's rows follow the lines of their old text in the current RTL; M08, M11, M17 and M30 mutate their statements in their current form; not rerun) | `make mutants` |
| synthesis of npu-control, ASAP7, before placement | worst setup slack -924 ps at a 2500 ps clock (slow corner; -1317 ps before this release's align and fetch changes, -3864 ps before the pipeline-control redesign); worst path: `fetch_enable_i` through the AXI fetch request, the BIU's arbitration and the grant of the access at W into the commit unit's flush and the FPU's E1 enables; D's issue count into the align unit's consumed-halfword count -854 ps; 366,809 cells, 125,535 um2 | `make synth` |
| layout of sensor-hub, unit by unit (table below) | on this release's RTL: the ITCM, the DTCM, the FPU, the decoder, the issue unit and the interrupt controller: every net routed, 0 router DRC violations, setup met at both corners, hold met but for the TCMs at the fast corner (ITCM -1.1 ps, DTCM -4.7 ps); the other units not laid out on this RTL (known issues) | `make pnr` |
| gate-level test of the sensor-hub netlist (this release's RTL before the next-row sum of the AGU and the LSU moved into one package function; the flow's synthesis with the hierarchy kept; TCM data on fakeram7_256x32, check bits on fakeram_512x8) | `alu_reg` passes from X in Icarus, every control output known in each of its 187 cycles after reset | `make gates` |
| line and branch coverage of rtl/ (an earlier RTL: this release's SIMD split, before its align, fetch, load-store and debug changes) | lines 97.1 % (1288 of 1326 lines), branches 98.1 % (1597 of 1628 arms) (both configurations, 618 runs of make test's top-level programs and random streams: 613 passed, 0 failed, 5 known failures; 14,180,793 instructions compared; exclusions, each with its reason, in dv/tb/coverage_exclusions.txt) | `make coverage` |
| cover points (the same RTL) | covergroup bins 355 of 355 (100.0 %; the combinations the specification rules out are ignore bins, not counted, none hit); cover properties of the RTL 72 of 73 (98.6 %) | `make coverage` |

Layout of sensor-hub by `make pnr` (the stock OpenROAD flow on ASAP7, one flow configuration
syn/pnr.mk and one SDC syn/pnr.sdc, 2500 ps core clock, port delays of 30 % of the period;
slack in ps after detailed routing and extraction, WC slow and BC fast corner; cells are the
flow's standard-cell count after the final step, tap cells and repair buffers included; hold
repaired with the 12 ps margin of syn/pnr.mk). Only the units below have been laid out on the
RTL of this release (the others: known issues):

| unit | cells | macros | area um2 | util % | setup WC | hold WC | setup BC | hold BC | DRC | unrouted |
|---|---|---|---|---|---|---|---|---|---|---|
| itcm (od_tcm, 8 KB ITCM) | 12,167 | 12 | 4,140.8 | 7.6 | 394.5 | 81.0 | 708.0 | -1.1 | 0 | 0 |
| dtcm (od_tcm, 4 KB, once for the X and Y DTCMs) | 8,949 | 8 | 2,621.0 | 7.7 | 429.8 | 78.1 | 718.0 | -4.7 | 0 | 0 |
| fpu (od_fpu) | 11,522 | 0 | 1,345.0 | 40.9 | 70.5 | 73.9 | 770.8 | 9.9 | 0 | 0 |
| decoder (od_decoder) | 1,359 | 0 | 121.2 | 41.2 | 27.3 | 1459.7 | 528.9 | 1454.6 | 0 | 0 |
| irq_ctrl (od_irq_ctrl) | 16,182 | 0 | 1,958.9 | 45.1 | 470.4 | 74.3 | 818.7 | 6.8 | 0 | 0 |
| issue (od_issue) | 2,833 | 0 | 254.0 | 28.6 | 99.5 | 1536.5 | 561.3 | 1491.2 | 0 | 0 |

## Known issues

Features not yet built, missed targets, failing test cases and known weaknesses; a line and a
reason each. A release needs all of them closed except the missed targets.

Missed targets:
- 400 MHz is not met: `make synth` (npu-control, slow corner, before placement) reports a
  worst setup slack of -924 ps at 2500 ps. Attempts: the pipeline-control redesign (-3864 to
  -1945 and -1698 ps), then the memory pipe's requests and drains from flops, E1 forwarding
  from the W registers, the PMP check on the registered E2 address and the interrupt
  controller's resolution (-1215 ps), then the ITCM data grant from the ITCM's registered
  refusal (-1317 ps, the align unit's window select, the decoder and the issue count in one D
  cycle), then the bundle of D from a register formed the cycle before and the loop buffer's
  marks from registered state (-924 ps). Worst paths now: the top-level input `fetch_enable_i`
  (750 ps external delay) through the AXI fetch stream's request, the bus interface unit's
  arbitration and the grant of an access held at W into the commit unit's flush and on to the
  FPU's E1 register enables (-924 ps; the grant of the access at W must come from flops, or the
  flush be registered); D's issue count into the align unit's count of consumed halfwords
  (-854 ps); the FPU's E1 registers behind the same flush (-834 ps).
- The interrupt entry bound: after an MRET that pops a frame whose entry cancelled a divide,
  FDIV.S or FSQRT.S, no entry is taken until such an instruction retires (forward progress),
  so a request that arrives in that window can wait up to 46 cycles (the specification's bound
  for that case, timing chapter), not the requirement's 12; not measured by a program.
- Control transfers to a 32-bit target in the last halfword of a fetch line keep the 3-cycle
  mispredict and one-bubble taken branch when the next line comes with the target's line
  (the whole line with its prediction, or its halfword 0 with a loop end in it); they cost 4
  cycles and 2 bubbles when it does not: a loop end at the next line's halfword 0, AXI code
  (also an instruction straddling out of the ITCM's last line), a refused ITCM bank, fewer
  than two free queue entries (timing chapter). A loop whose body starts in a line's last
  halfword still spends one fetch cycle more per iteration (not measured).
- A peripheral register load or an ITCM data load costs 7 cycles and an AXI load its bus
  latency plus 4 (every access outside the DTCMs is performed at W with a flush and refetch);
  an ITCM store takes the ITCM port from fetch for a cycle (its cost to fetch is not measured
  by a program of `make test`).

Features not yet built:
- A base + offset or indexed load reads both DTCMs in its E1 cycle (its address is late), and
  with any size but a byte also their next rows through the second read ports, and holds back
  store-buffer drains on both ports; the AXI slave is granted the banks such a load claims only
  in its starvation slot. A pointer load that runs into the next row (a PLXY half of a
  sliding-window filter) claims both banks of its DTCM, so the slave gets fewer free cycles
  there (not measured).
- Debug: the resume now sets the trap unit's next pc (an interrupt pending at a resume after a
  `DBG_DPC` write saved the old pc); no top-level program checks it, since the reference model
  cannot be given a new pc. Watchpoints compare the first word of an access only, so a watch
  on the second word of a load into the next word or row is missed. Clearing `DBG_STATUS.ERR`
  also clears `INJ_EXC` and `INJ_CODE`. An injected taken jump makes the front end fetch at its
  target until the resume, and an injected flush refetches from the halted pc's next
  instruction (both discarded by the resume's redirect).
- `make pnr` is not complete: of the sensor-hub units, the ITCM, the DTCM, the FPU, the
  decoder, the issue unit and the interrupt controller have been laid out on this release's
  RTL (three or four at a time on a machine shared with the regression: 40 minutes for the
  decoder, about 3 hours for each TCM, whose detailed routing around the macros took over two
  hours); the integer and FP register files (whose detailed routing still had 5,500 to 6,100
  violations to repair), the LSU, the AGU, the align and fetch units, the debug units and the
  rest of the core's units were running or queued when the release was cut, so `make pnr`
  fails on their missing reports. The AXI slave and the bus interface unit were laid
  out on an earlier RTL (both met every figure: setup +899 / +623 ps, hold +8.1 / +9.2 ps at
  the fast corner) and have changed since. The issue unit's first run stopped at pin placement
  (1,157 pins need a die perimeter of 111 um at 40 % utilisation); the Makefile lays it out at
  25 %, which routes. Hold at the fast corner misses in both TCMs after the second
  attempt (the first ITCM run, with a 5 ps repair margin on an earlier RTL: -0.7 ps; now, with
  12 ps: ITCM -1.1 ps on 2 paths, DTCM -4.7 ps on 16 paths): the read-merge-write data and
  byte-enable registers into the data inputs of the fakeram7_256x32 macros, whose clock pins
  are reached about 18 ps after the registers' through the clock tree, with the 50 ps clock
  uncertainty and the macro's 50 ps hold time of its typical-corner Liberty view.
- `make coverage` was not rerun on this release's final RTL (its run on the RTL before the
  align, fetch, load-store and debug changes: lines 97.1 %, branches 98.1 %, covergroup bins
  355 of 355, cover properties 72 of 73): the cover property `c_w_back` of `od_hwloop` (a
  loop-register CSR write as the last instruction of a loop body, stepped at W after its write)
  was not hit by any program of that run; `cov_lp_csr_end`, written after the run, hits it on
  both configurations (run alone on the coverage builds), but `make coverage` has not been run
  again with it. The figures count no ignore bin: the class pairs and the class in slot 1 that
  the pairing rules forbid, traps of MUL and DIV, and amode 3 of PSW and PSH are ignore bins of
  `dv/env/od_coverage.svh`, each group with its rule (none was hit). The five runs of the known
  failures end with a fatal error and write no coverage data.
- `make coverage` builds `od_dbg_ctrl` without line counters (dv/tb/coverage.vlt) and excludes
  its lines: with counters Verilator keeps its state-machine block whole, which closes a
  combinational loop through the issue unit that Verilator scheduled with a stale issue count
  (the issue unit's `a_count_le_valid` fired in every run); the `-asap7` simulation variants
  are not part of `make coverage`.
- `make mutants` is not in CI (about 32 minutes); its last run was on an earlier RTL, before
  this release's align, fetch, load-store and debug changes (not rerun on this RTL). M19 is
  waived: a MAC default arm for sub-operations the decoder turns into illegal instructions.
- The Q31xQ31 multiply-accumulate truncates each partial product (up to 2 LSB below the exact
  floor).
- The timing chapter's AXI fetch bandwidth figures (line reads in flight against slave
  latency) were measured with a program outside the suite, so no make target measures them
  (`make bench` prints only the IPC of `fe_axi_code`); the WFI wake-up time and the 46-cycle
  forward-progress bound are not measured by any program.

Known failures kept in make test (listed in the test lists, not counted):
- `fe_cut_pred` on sensor-hub, check 6: the 8-entry BTB (4 sets of 2 ways) evicts the
  trained jump at halfword 3 of `cut_fn` before the rewrite (its set also holds three other
  taken branches of the training loop), so no instruction is cut and the program's timing
  premise does not hold there; the results are correct (npu-control passes: the refetch of
  the cut instruction costs the 3 cycles of a mispredict).
- `axi_mem` with `+axi_mem_ooo,+expect_reorder` on npu-control: with its data loads performed
  at W one at a time and its code in the ITCM, the program never has two reads outstanding to
  reorder (the sensor-hub run passes; `fe_axi_code` has reordered fetch responses).

Weaknesses:
- `od_trap` meets 2.5 ns alone only after the flow buffers its shadow-stack select (1,291
  loads; +5 ps after repair); `od_axi_slave` alone misses by 0.54 ns under plain ABC mapping
  without buffering (a 144-load enable), and meets with 899 ps to spare when laid out.
- The predicate enable of E1 includes a 32-bit zero test of the forwarded value for the
  per-register Z flag, and a load completing at W sends its Z and N flags into predicate
  forwarding; the second loop-buffer lookup of the next-line fetch runs about 0.5 ns after the
  first (timed per unit only).
- The TCM proof does not exercise the ITCM's second read port (simulation assertions check its
  arbitration); F1 claims both ITCM banks in a last-halfword cycle, so the AXI slave gets fewer
  free ITCM slots.
- RVFI: the memory fields of PLXY describe its X half only (the Y half is reported through
  the second destination); a load past its word reports the next word in `mem_rmask_hi` and
  `mem_rdata_hi`, and the scoreboard compares read data of misaligned loads only.
- The loop buffer's executed and lock marks take effect one cycle after the issue (registered
  for timing): a fill in that cycle can choose the just-executed line as a never-executed
  victim, so a line executed with lock-on-fill on may be replaced and read from the ITCM again;
  no test exercises that cycle.
- Data accesses to the ITCM take the ITCM port ahead of fetch (fetch's request is late, so the
  access could not wait for it).
- The fakeram Liberty views are characterized at the typical corner only and are used at both
  corners; the check bits of the TCM words are written as zeros and never read.
- After as many abandoned debugger AXI reads as the bus interface unit has read credits, all
  never answered, every later debugger AXI read times out too (TCM accesses are not affected).
- Tail-chaining in `irq_late_arrival` takes 7 cycles where the timing chapter gives 6 (within
  the 8-cycle bound); the cause is not found.
- Front end: `timing_target_align` still bounds the chain of predicted 32-bit jumps at
  halfword 3 by 2 bubbles, the figure of the fallback row, where the whole next line now gives
  1 (checked only by a run outside the suite); no program times the remaining fallback cases.
  The choice to enter the whole next line uses the next line's PMP fetch check and the loop
  buffer's second hit of the same cycle, paths the unit timing of od_fetch took as early
  inputs.
- `lsu_cross` fills 7,966 bytes of the 8 KB sensor-hub ITCM, so it has no room for more cases
  there; no probe shows a slave refusal meeting a row-crossing load's bank claims (the AXI
  traffic rows pass, but the meeting is not counted).

## Repository

| folder | content |
|---|---|
| rtl/ | the design, a folder per unit: pkg (shared definitions), common (cells, RAM wrappers), tcm, axi, fetch, align, hwloop, core, mac, simd, bfile, fpu, irq, biu, pmp, debug, top; `rtl/od_top.f` is the file list |
| dv/ | testbench (tb), environment classes (env), reference model (model), unit testbenches (unit), formal proofs (formal), gate-level bench (gates), test programs (tests/cases), scripts |
| doc/ | specification: architecture, programmer's model, DSP extension, timing, units, registers, integration, test plan |
| syn/ | timing constraints and flow settings for ASAP7: synthesis of npu-control, the unit-by-unit layout of sensor-hub and its report script |
| lint/ | Verilator waivers with their reasons, Verible format settings |
| sw/ | start-up code, linker scripts, DSP intrinsics, CSR and interrupt-controller headers |
