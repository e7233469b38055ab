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
  flops (divide and FDIV/FSQRT busy, the DTCMs' registered refusal, an external access in E2
  or waiting at W, a waiting WFI), its input cone checked structurally by `make elab`; a
  mispredict redirects in its first E1 cycle whatever E1 waits for.
- External accesses (loads and stores outside the X and Y DTCMs: the peripheral region, the
  ITCM, the AXI master port; timing chapter, "Accesses outside the DTCMs"): a load's request
  leaves from E2, or from W, only once nothing older can flush it (decided from flops), its
  response is loaded into the W register and it retires in the next cycle: no flush and no
  refetch; peripheral and ITCM loads back to back 3 cycles each; stores are posted (a
  peripheral store at W, AXI and ITCM stores through a write queue of `Cfg.wq_entries`
  entries), ordered against later loads by memory attribute; a device load is never
  speculative and never repeated; interrupt entry and debug halt are taken before an
  access that has not left, abandon an issued load from memory and wait only for an issued
  device load; a load's request is held in every cycle in which an entry or a halt can be
  taken before it (both decided from flops), so a grant and an abandon never share a cycle;
  an AXI load without a response ends in a precise load access fault after
  `BUSTO` cycles (CSR 0x7C4, reset 1024).
- A load partly covered by the store buffer takes its bytes per byte in E2, with the cycles of
  any DTCM load (no replay).
- The back end in stage units (od_stage_d, od_stage_e1, od_mem_pipe, od_stage_w under od_core),
  branch targets and the prediction compares formed in D.
- Fetch of 64-bit ITCM lines with a 2-way set-associative BTB, a bimodal table of 2-bit
  counters and a speculative return stack; the redirect is registered at the front-end
  boundary; branches resolve in E1 with a fixed 3-cycle mispredict penalty. A prediction never
  changes instruction bits: a BTB or loop-end mark inside a 32-bit instruction is refetched
  without prediction (or is the loop set-up exception), and FENCE.I clears the BTB and the loop
  buffer and masks the BTB hit in its flush cycle; a predicted-taken mark on an instruction
  that is not a branch drops its BTB entry; every redirect restores the return stack from a
  resolved copy, so a wrong path never overwrites a resolved return address. A taken branch that straddles two lines is predicted. A target in the last halfword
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
  32-bit instruction) is refetched from D in its issue cycle, at the 3 cycles of a mispredict;
  a 32-bit instruction whose second halfword is the end of an active loop takes the
  hardware-loop set-up exception at its own pc (fetch marks every halfword that is a loop end,
  from flops).
- Loop buffer (32 lines, 4-way; sensor-hub 8 lines, 2-way) with lock and executed bits, looked
  up beside the ITCM read: a hit suppresses the ITCM read, a miss costs no cycle; a locked line
  is never replaced, and a line held by the fetch queue, the F2 hit or its mark cycle is never a
  fill's victim, so lock-on-fill keeps a while-loop's lines from its first iteration on;
  `LBCTL` holds LOCK and NOFILL (misses do not allocate), takes UNLOCK_ALL and reads LOCKED,
  the count of locked lines. Two nested hardware loops with end-of-body detection in fetch (free back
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
  round in W), iterative divide and square root. A divide (DIV, DIVU, REM, REMU: radix 4, 18
  cycles; FDIV.S, FSQRT.S: 28) squashed by a flush or an interrupt completes in its unit, and
  its replay with the same operands takes the held result, so no interrupt entry waits for a
  divide (timing chapter, "Divide cancel and replay").
- Interrupt controller: 64 level or edge sources (16 in sensor-hub), 16 usable priority
  levels, priority morphing (held while a source is active and kept over an entry that a
  re-vector withdraws, so a morphing source is not starved by late arrivals), vectored entry, preemption and tail-chaining, a software-interrupt
  register, a per-source handler table (hardware vectoring to the handler itself), the store
  bus error of the bus interface unit as source 64 with its status and address registers, late
  arrival (a higher request re-vectors an entry under way in the same frame); a shadow stack
  (4 deep; 2 in sensor-hub) that saves the hardware-loop registers, LBCTL.LOCK, the flags and
  the accumulators on entry, with a software spill and refill on overflow.
- Trap unit: machine and user modes, precise exceptions, exceptions inside interrupt handlers
  (the handler's trap state saved in hardware, nested exceptions counted), an entry taken
  before a CSR, FENCE or loop-unit instruction in W, WFI held at W until an interrupt with
  `core_sleeping_o`, MIE set on an entry from user mode, XNEST saturating with SHSTAT.XSAT,
  mstatus.FS (F
  instructions illegal while Off), MPRV, event counters mhpmcounter3 and up with their
  selects (8 in npu-control, 4 in sensor-hub).
- Load-store unit with precise load faults, PMP checked on the registered E2 address,
  misaligned loads anywhere inside a DTCM performed in hardware in one access at the timing of
  an aligned load, also into the next 8-byte row (read through the DTCM's second read port in
  the same cycle) and for each half of PLXY, so a sliding-window filter needs no shifted copy
  of its samples (misaligned stores, loads past a DTCM's end and misaligned accesses outside
  the DTCMs trap), loads and stores of the ITCM (external accesses, FENCE.I after a code
  rewrite), and a four-entry store buffer with load forwarding (a lookup per word a load
  touches); TCMs of two 64-bit banks each on ASAP7 RAM macros with room for SECDED check bits
  (24 macros at npu-control), sub-word writes as read-merge-write, core priority and a
  starvation counter that guarantees the slave port a grant, announced to the core one cycle
  ahead.
- AXI4 64-bit slave into the ITCM and both DTCMs: INCR, WRAP and FIXED bursts, narrow
  transfers, strobes, four IDs outstanding, SLVERR out of range and for every burst the
  protocol forbids (4 KB crossing, WRAP length or alignment, reserved type, FIXED over 16
  beats, AxSIZE wider than the bus); its readies stay low until one cycle after its reset is
  released, so no handshake completes in reset.
- AXI4 64-bit master (bus interface unit) for fetch and data outside the TCMs, with AxCACHE from
  the memory attribute, precise load faults and a bus-error event per failed store; PMP with 8
  regions (4 in sensor-hub), TOR, NA4 and NAPOT, lock bits and user-mode enforcement on fetch,
  load, store and the Y address of a dual load (every granule a misaligned load touches).
- RVFI retirement interface, one channel per slot.
- AXI and APB protocol checkers (dv/assertions), written from the AMBA specifications, on the
  three ports of every top-level run.
- Debug unit: an APB slave in its own 100 MHz clock domain with halt from any pipeline state
  (also out of reset with fetch disabled, or by HALT_ON_RESET), resume, single step,
  breakpoints, watchpoints with an address mask on loads, stores and both words of a dual load,
  the EBREAK halt, register access to every space (GPRs directly; FP registers, CSRs,
  accumulators, pointer registers and a one-instruction program buffer by instruction
  injection, which counts in neither `minstret` nor the event counters, takes no trap on an
  exception but reports its code in `DBG_STATUS`, and checks a CSR access at machine
  privilege), memory access to the TCMs and through the bus interface unit with a timeout that
  blocks no later access, PPROT checks and loop-buffer inspection, every crossing through the
  common cells; either domain may be reset alone: its reset reaches the other domain only as
  a synchronous clear (od_reset_cdc), so no output toward the core changes off a clk_i edge
  and an APB transfer under way ends with PREADY and PSLVERR from flops (PSLVERR = 1 unless
  its response had already crossed before the reset).

Built for the next release as units with their own testbenches, not yet in `od_top`: SECDED
ECC of the TCMs (rtl/tcm, `Cfg.tcm_ecc`), an instruction trace encoder in the Efficient Trace
for RISC-V formats with an on-chip buffer that drains its last word at the end of
qualification (rtl/trace), a 16 KB 2-way instruction cache with way
locking (rtl/icache). In the MAC unit, the exact-rule forms (saturation on the exact 41-bit
sum, V on a guard-bit overflow, Q31 x Q31 floor and rounded from the full product) and the
ETSI Q15 forms (DSP extension chapter, extended custom-0 operations).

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
| write queue (AXI and ITCM stores) / data-read timeout reset value | 4 / 1024 cycles | 2 / 1024 cycles |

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
make synth CONFIG=sensor-hub              # the same for sensor-hub
make trace-test                           # instruction trace unit against the riscv-etrace decoder
make formal                               # SymbiYosys proofs
make coverage                             # line, branch and cover-point coverage (not in CI)
```

A program of one's own (C or assembly) is compiled and run like this:

```
riscv64-unknown-elf-gcc -march=rv32imfc_zicsr -mabi=ilp32f -O2 -g -static -nostdlib \
  -nostartfiles -ffreestanding -fno-builtin -Isw/include -Lsw/link \
  -T sw/link/npu-control.ld sw/crt0.S my_prog.c -o my_prog.elf -lgcc
make sim PROG=my_prog.elf CONFIG=npu-control SIM_PLUSARGS='+watchdog=2000000'
```

`main` returns 0 for a pass; `crt0.S` reports it through `tohost`. Use `sw/link/sensor-hub.ld`
for sensor-hub; `-Lsw/link` finds the shared section file; `-Wl,--defsym=__stack_size=N`
changes the stack (a multiple of 16; the linker script checks that data, bss and stack fit the
X DTCM); `.ydata` goes to the Y DTCM and `.itcmconst` to the ITCM. Programs end by writing
`tohost` (1 passes; any other odd value fails with code value >> 1); a program named
`nocrt_*` brings its own start-up code. `make sim` prints cycles, retired instructions (both
slots), the instructions compared with the reference model, IPC, and PASS or FAIL, and exits
non-zero on a failure or when the ELF has bytes outside the memories. Plusargs:
`+watchdog=N` (cycles), `+trace=FILE` (commit trace for dv/scripts/qemu_cmp.py),
`+load=backdoor|axi|apb`, `+axi_readback`, `+axi_traffic=incr|fixed|both` with
`+axi_traffic_base`, `_bytes`, `_beats` (16 at most for FIXED) and `_bank`,
`+axi_slv_ready=PCT`, `+axi_slv_valid=PCT`, `+reset_at=N`. Registers and TCM content are undefined after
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
| regression | 935 passed, 0 failed, 19 known failures (listed below, each failing with its expected failure only): every program of the test list on its configurations (both shipped configurations and the `-asap7` RAM-mapping variants), the random streams, the unit testbenches, the C++-driven models of both tops and the QEMU comparisons, with the AXI and APB protocol checkers on; `.ci/run` (lint, elab, formal, test) on a clean clone with an empty HOME: exit 0 in 21 minutes on 8 cores | `make test`, `.ci/run` |
| instructions compared with the reference model | every retired instruction of every program: 19,034,421 in one run, most of them in 364 random streams of 20,000 to 50,000 retired instructions (14 seeds of 13 kinds, both configurations) | `make test` |
| interrupt entries | every entry, tail-chain and overflow judged by the model's interrupt controller, none outside the entry bound | `make test` |
| QEMU commit-log comparison | base-ISA and F programs and the first seed of 7 random-stream kinds, both configurations, 0 mismatches | `make test` |
| E1 stall from registered state | the stall's input cone, up to the flip-flops, holds no adder, compare or multiplier and no top-level input, on both configurations | `make elab` |
| ALU to dependent ALU / load-use / multiply-use | 0 / 1 / 1 stall cycles (both configurations) | `make test` |
| two independent ALU instructions | 2 per cycle | `make test` |
| mispredict penalty, also with a younger load waiting on AXI / predicted-taken branch | 3 cycles / 1 bubble, for 16- and 32-bit targets at every halfword of an ITCM line (`timing_target_align`; the fallback cases of a 32-bit target in a line's last halfword are in the known issues) | `make test` |
| refetch of a cut instruction (a stale BTB mark on the first half of a 32-bit instruction) | 3 cycles, the mispredict penalty (`fe_cut_pred`, npu-control; on sensor-hub the program's premise does not hold, known failures) | `make test` |
| misaligned DTCM load, also into the next 8-byte row, and misaligned PLXY halves | the cycles of an aligned load: no extra cycle, load-use 1 stall, PLXY with both halves crossing one per cycle (`lsu_cross_timing`) | `make test` |
| device loads behind mispredicts and under interrupts | never read on the wrong path, never read twice (the AXI agent's counts per address) | `make test` |
| load partly covered by the store buffer | the cycles of the same stores with the load on an uncovered word of the row (no replay), at ten byte overlaps in both DTCMs (`timing_sb_merge`, `timing_sb_partial`) | `make test` |
| peripheral or ITCM load (external access) | 3 cycles back to back; a load and its consumer 5 (`ext_periph_timing`, `ext_itcm_timing`, `timing_periph_load`, `lsu_itcm_timing`) | `make test` |
| AXI load, slave latency *L* from AR to R | *L* + 4 cycles at *L* = 1, 4, 16, device and memory (`ext_axi_timing`) | `make test` |
| posted stores: peripheral, AXI and ITCM | no stall while the write queue has room; a full queue stalls E1 (`ext_wq`); every failing store raises its own bus-error interrupt under a full queue (`ext_berr_wq`) | `make test` |
| data-read timeout (`BUSTO` = 16, 40, 1024) | a precise load access fault in the timing chapter's cycle on a silent and on a late slave (`ext_busto`) | `make test` |
| interrupt entry and debug halt with an issued load | a device load performed exactly once and waited for, a memory load abandoned and performed again (the AXI agent's counts per address; `ext_irq`, `dbg_ext`) | `make test` |
| polling loop `lw; andi; bnez` on a peripheral register | 6.00 cycles per iteration (goal 3 or fewer: not met, known issues) | `make bench` (`bench_poll`) |
| engine command through the AXI master port (4 descriptor stores, a doorbell store, a status poll; slave latency 4) | 28.6 cycles per command; stores 1.00 cycle each (goal 1: met) | `make bench` (`bench_engine`) |
| return stack, nesting up to its depth / one deeper | every return predicted / one 3-cycle mispredict | `make test` |
| DIV/REM | 18 cycles in E1 (radix 4) | `make test` |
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
| late arrival: a higher request during an entry, to its re-vectored handler's first instruction in D / tail-chain / return | 8 cycles (requirement: <= 12) / 6 to 7 cycles (7 with the MRET in D's slot 1, a timing-chapter row) / 6 to 7 cycles (requirement: <= 8) | `make bench` (`irq_latency_pin`, `irq_late_arrival`) |
| interrupt requests at every cycle 0 to 60 after a return to a squashed DIV, FDIV.S or FSQRT.S, with a MAC in E2, a loop end and a store-buffer drain | every entry within 12 cycles (the meter requires its count of entries) | `make test` (`irq_div_window`) |
| Q31 biquad cascade, 4 sections x 256 samples | 13.09 cycles per sample per section (plain RV32IMC of the same C source: 130.26, 9.9 times), results of both builds equal | `make bench` |
| requantization of 256 int32 values to int8 with a Q31 scale | 5.29 cycles per element (plain RV32IMC: 31.30, 5.9 times), results equal | `make bench` |
| 256-point radix-2 complex FFT in Q15, bit reversal included | 16363 cycles (plain RV32IMC: 49670, 3.0 times), results equal | `make bench` |
| code running from AXI memory (sequential prefetch, default latency) | IPC 1.16 on a loop of mixed 16- and 32-bit instructions | `make bench` (`fe_axi_code`) |
| AXI and APB protocol checkers on the three ports | no violation in any top-level run of `make test`; each shown to fail on a planted fault (test plan) | `make test` |
| AXI slave, 64-beat INCR burst, unit testbench | 1.00 read / 0.98 write beats per cycle | `make test` (dv/unit/axi_slave) |
| unit testbenches (align, loop buffer, MAC with the Q31 forms, FPU against SoftFloat on 838,610 vectors, interrupt controller with a per-cycle model of every morph step, AXI slave with the reset-release sweep and every forbidden burst, bus interface unit, PMP, debug, debugger memory router, event counters; next release: the TCM with ECC against an ECC-off TCM and a model of the code, the instruction trace unit, the instruction cache against a model written from its page) | 0 mismatches on every seed run | `make test` (dv/unit) |
| instruction trace unit (next release, not in `od_top`): every top-level program's retirement log through `od_trace`, decoded by the `riscv-etrace` crate with the trace page's loop model | 115 runs on both configurations decode to their logs (overflow runs resynchronize); 0.421 trace bits per instruction on control code (goal 0.5), 0.098 on the FIR (goal 0.05: not met) | `make trace-test` (not in CI) |
| formal proofs: FIFO, spill register, both arbiters, TCM arbitration with the registered refusal, BIU credit counters, AXI line prefetch credits and line-buffer room with the BIU behind it (both configurations) | 8 of 8 PASS | `make formal` |
| mutation testing: 30 one-line RTL faults drawn once across the 16 units (15 control, 15 datapath), each on a copy of the RTL against its test on sensor-hub | 28 killed (3 by directed programs written for them), 1 proved equivalent by eqy, 1 waived (unreachable behind the decoder), 0 survived, 0 errors, in 1915 s; run on an earlier RTL, before this release's align, fetch, load-store and debug changes (the table's rows follow the lines of their old text in the current RTL; M08, M11, M17 and M30 mutate their statements in their current form; not rerun) | `make mutants` |
| synthesis of npu-control, ASAP7, before placement | worst setup slack -578.9 ps at a 2500 ps clock (slow corner, 50 ps clock uncertainty, input drive and output load); worst path: the LSU's E2 address through the PMP check, the external load's request and the bus interface unit's arbitration into the AXI fetch unit and the align unit's bundle register (known issues); worst hold -39.7 ps with ideal clocks and the ports' 25 ps hold budget (hold is repaired in placement); 381,699 cells, 127,316 um2 | `make synth` |
| layout of sensor-hub, unit by unit (table below) | on this release's RTL and constraints (the 25 ps port hold budget): the debug unit, the ITCM and the interrupt controller: every net routed, 0 router DRC violations, setup met at both corners, hold met at the slow corner and missed at the fast one (debug -3.7 ps, ITCM -52.4 ps, interrupt controller -13.0 ps; known issues); the other units not laid out on this RTL (known issues) | `make pnr` |
| gate-level test of the sensor-hub netlist (this release's RTL; the flow's synthesis with the hierarchy kept; TCM data on fakeram7_256x32, check bits on fakeram_512x8) | `alu_reg` passes from X in Icarus, every control output known in each of its 188 cycles after reset | `make gates` |
| line and branch coverage of rtl/ (an earlier RTL: this release's SIMD split, before its align, fetch, load-store and debug changes) | lines 97.1 % (1288 of 1326 lines), branches 98.1 % (1597 of 1628 arms) (both configurations, 618 runs of make test's top-level programs and random streams: 613 passed, 0 failed, 5 known failures; 14,180,793 instructions compared; exclusions, each with its reason, in dv/tb/coverage_exclusions.txt) | `make coverage` |
| cover points (the same RTL) | covergroup bins 355 of 355 (100.0 %; the combinations the specification rules out are ignore bins, not counted, none hit); cover properties of the RTL 72 of 73 (98.6 %) | `make coverage` |

Layout of sensor-hub by `make pnr` (the stock OpenROAD flow on ASAP7, one flow configuration
syn/pnr.mk and one SDC syn/pnr.sdc, 2500 ps core clock; port delays of 30 % of the period for
setup and the 25 ps hold budget for hold, both against the clock edge at the unit's registers
(syn/pnr_io_latency.tcl); slack in ps after detailed routing and extraction, WC slow and BC fast
corner, from syn/pnr_report.py; cells are the flow's standard-cell count after the final step,
tap cells and repair buffers included; hold repaired with the 12 ps margin of syn/pnr.mk).
Only the units below have been laid out on the RTL and constraints of this release (the
others: known issues):

| unit | cells | macros | area um2 | util % | setup WC | hold WC | setup BC | hold BC | DRC | unrouted |
|---|---|---|---|---|---|---|---|---|---|---|
| debug (od_debug) | 8,579 | 0 | 1,023.0 | 51.4 | 1072.9 | 16.4 | 1329.2 | -3.7 | 0 | 0 |
| itcm (od_tcm, 8 KB ITCM) | 13,178 | 12 | 4,209.0 | 7.7 | 238.3 | 81.0 | 578.8 | -52.4 | 0 | 0 |
| irq_ctrl (od_irq_ctrl, 16 sources) | 17,429 | 0 | 2,057.3 | 46.2 | 498.3 | 36.1 | 705.9 | -13.0 | 0 | 0 |

## Known issues

Features not yet built, missed targets, failing test cases and known weaknesses; a line and a
reason each. A release needs all of them closed except the missed targets. This list is not
empty, so this is not release 1.0.

Missed targets:
- 400 MHz is not met: `make synth` (npu-control, slow corner, before placement, on this
  release's RTL) reports a worst setup slack of -578.9 ps at 2500 ps (381,699 cells,
  127,316 um2), with the SDC's 50 ps clock uncertainty, input drive and output load. Worst
  path: the LSU's registered E2 address through the PMP check into an external load's
  request (`od_ext_access`), the debugger-memory router and the bus interface unit's
  arbitration, into the AXI fetch unit and the align unit's bundle register: a compare result
  that reaches another unit's request and grant in its cycle (the README's weakness of the
  PMP result gating the ITCM request, now the worst path). Earlier attempts: the
  pipeline-control redesign (-3864 to -1698 ps), the memory pipe's requests from flops
  (-1215 ps), the ITCM data grant from the ITCM's refusal flop (-1317 ps), the bundle of D
  from a register (-924 ps: the access at W and its combinational bus grant into the
  flush), external accesses issued from E2 or W (-891.4 ps: the AGU's next-pointer
  recurrence). The MAC unit synthesized alone without buffering misses 2.5 ns in its E2 sum
  (-463 ps with the exact forms; not the worst path in `make synth`).
- Polling loop `lw; andi; bnez` on a peripheral register: 6.00 cycles per iteration
  (`make bench`, `bench_poll`; goal 3 or fewer). The timing chapter's own rows put the floor
  at about 5: the load's consumer is in E1 4 cycles after the load (a DTCM load's consumer:
  2), ANDI and BNEZ do not pair, and the loop branch costs its taken-branch bubble.
- A peripheral or ITCM load's consumer is in E1 two cycles later than a DTCM load's, not one
  (timing chapter, accesses outside the DTCMs): E1 stalls in the load's E2 cycle and in its
  wait at W, and D issues nothing while E1 stalls.
- An AXI load costs its bus latency plus 4 cycles (AR one cycle after the grant, the R beat
  registered, the data into the W register, retirement the cycle after), not plus 1.
- Trace cost of the FIR: 0.098 bits per retired instruction (goal 0.05; `make trace-test`):
  one branch-map bit per hardware-loop iteration; the control code's 0.421 meets its goal of
  0.5.

Features not yet built:
- Loads from normal AXI memory are not issued speculatively or overlapped: at most one
  external load is in flight, so a sequence of AXI loads pays each latency in turn, and
  `axi_mem`'s reordering runs cannot see two data reads outstanding (known failures below).
  An AXI load waits for every AXI store in the write queue, not only those to its 8-byte
  granule (the bus interface unit compares granules only for the stores awaiting B).
- The datapath registers and the iterative units still load on the flush and kill terms in
  their cycle (not on a registered kill); the debugger's injected instruction does not enter
  the D bundle flops a cycle earlier; `make synth` does not print the worst path ending at the
  stall, the W hold, the flush and the redirect; `make elab`'s structural check covers the E1
  stall net only (extended to the W hold it fails on the WFI wake term, which passes the
  interrupt controller's level compare).
- Front end: the remaining fallback cases of a 32-bit target in a line's last halfword (a
  loop end at the next line's halfword 0, AXI code, a refused ITCM bank, fewer than two free
  queue entries: 4 cycles and 2 bubbles; known failures `fe_target_hw3`, `fe_lpend_hw0`,
  `fe_queue_full`); F1's next pc still passes the same-cycle BTB compare, way select and
  return-stack top, and ITCM data reaches it through the loop-end cancel; an AXI fetch
  restart still gates F2's read data through the bus interface unit's `rvalid` (the one-line
  fix waits on the BIU testbench's flush-cycle check); AXI sequential prefetch reads ahead of
  F1 without a PMP check (it needs a second PMP fetch check).
- Interrupts: the controller's acknowledge is not registered (timed at 64 sources alone with
  1,185 ps of slack; the core's side not timed); the winner presented to the trap unit can be
  up to two cycles stale, which the specification states with a masking sequence
  (`irq_mask_race` checks the sequence) rather than the RTL qualifying it.
- Debug: after as many abandoned debugger AXI reads as the bus interface unit has read
  credits, all never answered, every later debugger AXI read times out too; an abandoned core
  load answered with one error response could meet a stale debugger read ahead of it in
  `od_debug_mem`'s response-owner order (not exercised by a test). The resume sets the trap
  unit's next pc but no top-level program checks it. Watchpoints compare the first word of an
  access only. Clearing `DBG_STATUS.ERR` also clears `INJ_EXC` and `INJ_CODE`.
- AXI slave bandwidth depends on the core's addressing mode: a base + offset or indexed load
  claims every bank of both DTCMs, so under such code the slave gets its starvation slot only
  (not measured by `make bench`).
- Next release, built as units and not integrated in `od_top`: SECDED ECC of the TCMs
  (`Cfg.tcm_ecc`, 0 in both shipped configurations; the core's replay and faults, the
  interrupt sources, registers and reference model are not built; `dv/unit/tcm`); the
  instruction trace encoder (`rtl/trace`; not instantiated, its registers not in the debug
  map, exception trap packets carry cause 0 because RVFI has no cause, one-instruction loops
  overflow its descriptor FIFO, the sensor-hub buffer has no ASAP7 RAM mapping;
  `make trace-test` is not part of `make test` or CI); the instruction cache (`rtl/icache`,
  unit testbench only: the BIU has no burst reads, the CSRs 0x7C5-0x7CF are not forwarded, one
  fill buffer and no next-line prefetch). Not built: BF16 dot products, complex
  multiply-accumulate and its packed multiply, the dual-lane, exchanged and difference MACs,
  ACC.NORM and ACC.EXTV (specified; `dsp_cmac` and `dsp_dualx` are known failures); MULH.WQ is
  built in the MAC unit but decodes as illegal (`dsp_mulh_wq`, `timing_mulh_wq` known
  failures); the old custom-0 forms keep their rules (wrapped-sum saturation, floored partial
  products of MACWW.Q) beside the exact-rule forms.
- Release checks: registers are still described by hand in the RTL, sw/include and
  doc/registers.rst (no SystemRDL source); `make coverage` and `make mutants` are not in CI and
  were not run on this release's RTL (their last runs were on an earlier RTL); `make pnr` is
  incomplete (below).
- `make pnr` is not complete: on this release's RTL and constraints only the debug unit, the
  ITCM and the interrupt controller were laid out (table above), so `make pnr` fails on the
  other units' missing reports. All three miss
  hold at the fast corner, after two attempts at the port constraints: the virtual port clocks
  carry one latency per early/late path, not per corner (OpenSTA's `set_clock_latency`), so a
  port's hold check at the fast corner takes the slow corner's register clock latency for its
  capture edge, pessimistic by the difference of the two trees (debug: an output register
  through its hold buffers, -3.7 ps; interrupt controller: an output, -13.0 ps; ITCM: a
  read-data output, -52.4 ps, and its
  read-merge-write registers into the fakeram7_256x32 data inputs, -2.6 ps, the internal
  path of the earlier layouts; the first attempt, with the slow corner's latency for both
  edges, left the debug unit at -4.8 ps). The earlier layouts of the ITCM, DTCM, FPU,
  decoder, issue unit and interrupt controller were of an earlier RTL under an SDC whose port
  hold checks could not fail.

Known failures kept in make test (listed in the test lists, each with its expected failure;
a run counts as a known failure only if it fails with that failure and nothing else):
- `fe_cut_pred` on sensor-hub, check 6: the 8-entry BTB evicts the trained jump before the
  rewrite, so no instruction is cut and the program's timing premise does not hold there.
- `axi_mem` with `+axi_mem_ooo,+expect_reorder` on both configurations: at most one external
  load is in flight and its code is in the ITCM, so no two reads are outstanding to reorder
  (the sensor-hub run passed before this release).
- `fe_target_hw3`, `fe_lpend_hw0`, `fe_queue_full` (both configurations): the front end's
  fallback cases above.
- `dsp_mulh_wq`, `timing_mulh_wq`, `dsp_cmac`, `dsp_dualx` (both configurations): DSP forms
  specified for the next release and not yet decoded (above).

Weaknesses:
- A younger MAC or FPU instruction paired behind an external access (its W stage cannot
  wait) is refetched when the access retires (the timing chapter states it).
- The E2 issue condition of an external load in U mode with `mstatus.MIE` = 0 (where an
  entry is taken) is checked only by the assertion `a_e2_ext_no_flush`, by no program.
- A jump to LPENDk + 2 of an active loop whose halfword at LPENDk reads as the start of a
  32-bit instruction finds the fetch's loop-end mark on the first halfword of its target,
  which is then cut (the set-up exception at the target). The align unit's testbench does not
  drive the per-halfword loop-end flag; only top-level programs exercise it.
- Trace (next release): when the last qualified instruction traps, the trace ends with the
  previous instruction's address and no ended support packet; when nothing retires after a
  stop (the core halts), the last packet and the drain wait for the next retirement or the
  disable.
- Debug resets: after a reset of either domain, accesses answer PSLVERR for up to 7 debug
  cycles after the later reset rises; a response that crossed before a core reset may still
  complete its transfer without PSLVERR; the word tags of `od_handshake_cdc` guard against a
  one-cycle skew of two synchronizers that zero-delay simulation cannot show, and the
  debug core's drop of a register response acknowledged after a debug-domain clear is reached
  by no test; `od_pulse_cdc` (unused) still needs both domains reset together. A model built
  from random initial state whose reset synchronizers are not started in reset can fire
  `od_handshake_cdc`'s `a_src_ready_low_after_push` at its first edge (seen with the
  C++-driven model; `od_tb_top` and that model start them in reset).
- The concurrent forms of the combinational modules' assertions were not run against a
  planted fault, and the C++-driven model (`dv/unit/cmodel`) did not reproduce the unsettled
  evaluation of `a_count_le_valid` on the RTL before that change, so it is not shown to
  catch that fault. The units `make pnr` lays out on their own among them (`od_decoder`,
  `od_issue`, `od_alu`, `od_branch_unit`) carry `clk_i`/`rst_ni` ports used only by their
  assertions.
- `LBCTL.NOFILL` across an interrupt entry and return is exercised by no program and has no
  cover point; `LBCTL.LOCKED` is taken from the design by the reference model (the program
  checks it); the CSR unlock pulse from W to the loop buffer is timed only inside single
  units.
- A silent AXI slave holds back every later AXI read of the core (one ID, responses in
  order): each later read ends on its own timeout.
- A handler that divides on the same unit drops a squashed divide, which is recomputed at its
  replay: forward progress needs handlers that leave that unit alone; a replay takes 2 to 18
  cycles after a tag hit, 19 (FP: 29) after a miss.
- Back-to-back sub-word store drains to alternating banks can stall a load once per drain
  (seen in a probe program; the timing chapter's sub-word drain row says 1 cycle).
- `ext_wq` asserts that a full write queue stalls, not for how long (the timing chapter gives
  no cycle for an entry leaving the queue); the refused-bank case of `ext_itcm_timing` assumes
  an ITCM store leaves the queue in its drain cycle.
- The slave's worst-case beat wait of 30 cycles (timing chapter) assumes at most one debugger
  access per window; the real spacing through the debug clock domain is not measured.
  `corner_plxy_axi_wrap`'s grant check was not shown to fail on an RTL fault.
- The protocol checkers do not check X values (Verilator is two-state), write strobes
  against a beat's lanes, or same-ID reordering of equal-length responses.
- `od_trap` meets 2.5 ns alone only after buffering its shadow-stack select; `od_axi_slave`
  alone misses by 0.54 ns under plain ABC mapping without buffering.
- The predicate enable of E1 includes a 32-bit zero test of the forwarded value.
- The TCM proof does not exercise the ITCM's second read port; F1 claims both ITCM banks in a
  last-halfword cycle, so the AXI slave gets fewer free ITCM slots.
- RVFI: the memory fields of PLXY describe its X half only.
- A one-line loop body reads the ITCM in its first two iterations (a fill is written in the
  cycle after its F2); a stale BTB entry whose mark is at halfword 0 is dropped only when the
  previous fetched line was the sequential one.
- The fakeram Liberty views are characterized at the typical corner only and are used at both
  corners.
- The replay path of the commit unit is kept but never used (no load replays).
- `lsu_cross` fills 7,966 bytes of the 8 KB sensor-hub ITCM.
- An ITCM load's request in E2 is gated by the PMP check of the registered E2 address, so a
  compare result reaches the ITCM macro's request and the port's address select in its cycle
  (met in `make synth`: no failing path through od_ext_access but into the align unit); the
  divider and the FP divide and square-root unit start on the E1 kill of their cycle.
- Modules past about 600 lines of logic (non-blank lines without comments): od_tcm (810 with
  ECC), od_core (758), od_fetch (666), od_top (650), od_align (627), od_debug (622), od_icache
  (616), od_irq_ctrl (613); the ECC logic of od_tcm should move into a module of its own, the
  APB register file of od_debug into one of its own. od_decoder_dsp has no assertion section.
- Written twice: the squashed-divide tag and replay logic of od_div and od_fpu_divsqrt (one
  protocol, two units), the per-slot classification of od_trace_encoder, and the two sides of
  od_reset_cdc (one cell per side would serve both).
- Tests never run against a fault on a copy of the RTL: `fe_target_exact`, `lb_itcm_refill`,
  `dbg_step_loops`, `irq_div_period10`, `timing_sb_merge`, `timing_q31x`; the new assertion
  sections of od_axi_burst, od_axi_burst_check and od_secded_enc were not shown to fire.

## Repository

| folder | content |
|---|---|
| rtl/ | the design, a folder per unit: pkg (shared definitions), common (cells, RAM wrappers), tcm, axi, fetch, align, hwloop, core, mac, simd, bfile, fpu, irq, biu, pmp, debug, top; `rtl/od_top.f` is the file list |
| dv/ | testbench (tb), environment classes (env), reference model (model), unit testbenches (unit), formal proofs (formal), gate-level bench (gates), test programs (tests/cases), scripts |
| doc/ | specification: architecture, programmer's model, DSP extension, timing, units, registers, integration, test plan |
| syn/ | timing constraints and flow settings for ASAP7: synthesis of npu-control, the unit-by-unit layout of sensor-hub and its report script |
| lint/ | Verilator waivers with their reasons, Verible format settings |
| sw/ | start-up code, linker scripts, DSP intrinsics, CSR and interrupt-controller headers |
