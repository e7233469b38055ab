=========================
Instruction trace encoder
=========================

Status: next release. Unit built and unit-tested on both configurations (``rtl/trace``,
testbench ``dv/unit/trace``, decoded by ``dv/trace``, a program on the ``riscv-etrace`` crate
from crates.io; ``make trace-test``). Not yet connected in ``od_top`` or
``od_top_sensor_hub``, and its register port is not yet in the debug unit's APB map (see
"Integration"). Known limits: "Loop rule" (loops outside the model), "Measured figures" (the
FIR goal is not met), exception causes (below).

Function
========

``od_trace`` turns the core's retirement interface (``rvfi_o``, two ``od_rvfi_t`` channels,
channel 0 the older) into an instruction trace that a standard decoder, given the ELF of the
program, turns back into the sequence of retired instructions. It never stalls the core: it
has no output towards the pipeline, so every cycle count of the timing chapter is the same
with trace on or off. When the trace port or the buffer cannot take a packet, the encoder
drops it, emits an overflow marker and resynchronizes.

* Payloads: the formats of the Efficient Trace for RISC-V specification, chapter
  "Instruction Trace Encoder Output Packets": format 1 (branch map, with or without an
  address), format 2 (address only), format 3 subformat 0 (start, the synchronization
  packet), subformat 1 (trap) and subformat 3 (support); the packet sequence is that of the
  chapter "Reference Compressed Branch Trace Encoder Algorithm" for single retirements
  (one step per instruction, instruction-trace mode ``BranchTrace``, no implicit return, no
  sequentially inferable jumps, no format 0). Subformat 2 (context) is not emitted: the
  only context is the privilege, carried by every format 3 packet; a privilege change
  emits a start packet, as that algorithm does.
* Encapsulation: the Unformatted Trace & Diagnostic Data Packet Encapsulation for RISC-V
  specification, chapter "Packet Encapsulation": a header byte (length of the payload in
  bytes [4:0], flow [6:5] = 0, extend [7] = 0), no source ID and no encapsulation timestamp
  (widths 0), then the payload with the trailing bytes that are only sign extension dropped
  (sign-based compression: a decoder extends the last byte's bit 7). The type field has
  width 0: the stream carries instruction trace only. A byte 0x00 is a null (idle) packet;
  the word drained at the end of qualification is padded with them (section "Trace port and
  buffer").

Encoder parameters, as a decoder needs them (Efficient Trace for RISC-V, chapter
"Parameters and Discovery"): ``iaddress_width_p`` 32, ``iaddress_lsb_p`` 1, ``ecause_width_p``
7 (interrupt causes go up to 32 + 64), ``privilege_width_p`` 2, ``nocontext_p`` 1,
``notime_p`` 1, or 0 with ``time_width_p`` 32 when ``TRACE_CTRL.TS`` is set (the time field of
format 3 packets carries the unit's cycle counter), ``return_stack_size_p`` and
``call_counter_size_p`` 0, ``sijump_p`` 0; addresses in format 1 and 2 packets differential
(``full_address`` 0 in the support packet), the addresses of format 3 packets full.

Structure
=========

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Work
   * - ``od_trace``
     - the unit: registers, encoder, packer, sink select (trace port or buffer)
   * - ``od_trace_regs``
     - control and status registers on the register port; qualification (enable, start and
       stop inputs, privilege and address filter)
   * - ``od_trace_encoder``
     - two retirements per cycle: the input register of ``rvfi_i`` (with pc + length and the
       LP.SETUP loop end added before it), then the class of each instruction in program
       order (conditional branch, hardware-loop step of the loop model, uninferable
       discontinuity, trap, interrupt entry, qualification, begin, lost state, sync period)
   * - ``od_trace_pkt_stage``
     - holds the youngest instruction until its successor is known; decides the packet of
       up to two instructions a cycle with the branch map; packet descriptors (at most two a
       cycle) into an 8-entry descriptor FIFO with two write ports; drops a cycle's
       descriptors when they do not fit
   * - ``od_trace_packer``
     - one descriptor per cycle: payload bits, differential address, sign-based
       compression, encapsulation; bytes packed into 64-bit words for the sink
   * - ``od_trace_buf``
     - the trace buffer: ``Cfg.trace_buf_entries`` 64-bit entries in ``od_ram_1p``,
       circular or stop-when-full, read through the register port while the core runs

Latency: a descriptor is written 2 cycles after the retirement that follows its instruction
is on ``rvfi_i`` (input register, class register, decision at the FIFO's write); the packer
forms the packet in the cycle it takes the descriptor and appends it to its byte
accumulator one cycle later; a full word is offered from the accumulator register. The path
from ``rvfi_o`` is registered at the unit's input, so the core sees only flop loads, and no
signal of the unit goes back into the core.

Packets
=======

Each retired instruction is one step. Its class is taken from ``insn`` (16 or 32 bits by
``insn[1:0]``) and the event fields:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Class
     - Encoding
   * - conditional branch (BEQ..BGEU, C.BEQZ, C.BNEZ)
     - one branch-map bit: 0 taken (``pc_wdata`` != pc + length), 1 not taken
   * - hardware-loop step (see "Loop rule")
     - one branch-map bit, as a branch to ``LPSTARTk``
   * - inferable jump (JAL, C.J, C.JAL)
     - nothing: the decoder takes the target from the ELF
   * - uninferable discontinuity (JALR, C.JR, C.JALR, MRET)
     - the next instruction's address is reported (format 1 with the pending branch map,
       or format 2)
   * - trapped instruction (``trap``)
     - nothing for itself; the instruction before it is reported if not yet; the handler's
       first instruction carries a trap packet
   * - first handler instruction (``intr``)
     - format 3 subformat 1: ``thaddr`` 1, handler address, ``interrupt`` =
       ``intr_cause[31]``, ``ecause`` = ``intr_cause[5:0]`` for an interrupt, ``tval`` 0.
       An interrupt entry is a trap step with no retirement between the interrupted
       instruction and this one; a tail-chain is the same after the MRET
   * - privilege change, first traced instruction, sync period expired
     - format 3 subformat 0 (start) at this instruction, with its privilege; with
       ``TRACE_CTRL.TS`` the time field holds the unit's cycle counter when the instruction
       was classified (start and trap packets)

Block end (Efficient Trace for RISC-V, "Reference Compressed Branch Trace Encoder
Algorithm"): when an instruction has emitted no packet and the next step is a trap (trapped
instruction or interrupt entry), or the next instruction changes privilege with branches
pending, or the next instruction is a resynchronization with branches pending, the
instruction's own address is reported (format 1 or 2). When the branch map holds 31 bits it
is sent as format 1 with no address (``branches`` = 0). An instruction emits at most one
payload of its own; a support packet may precede it (overflow marker) or follow it (end of
qualification, loop resynchronization).

Exception causes are not on the retirement interface (``intr_cause`` is 0 after an
exception): the trap packet of an exception carries ``ecause`` 0 and ``tval`` 0 until the core
adds the field ``trap_cause[5:0]`` (the mcause of the exception, valid with ``trap``) to
``od_rvfi_t``. The decoder rebuilds the instruction flow without it. Shadow-stack overflow and
refill traps are exceptions and are traced as such.

Loop rule
=========

A hardware-loop back edge costs at most one branch-map bit per iteration and never an
address. The decoder learns the loop set-up from the ELF and from the trace itself:

* A retired LP.SETUP with ``pred`` = 0 (``insn[31:28]``) that did not trap sets the loop
  model of loop k = ``insn[7]``: active, ``start`` = pc + 4, ``end`` = pc + 2n with n =
  ``insn[27:20]`` (DSP-extension chapter, "LP.SETUP encoding"). Both the encoder and the
  decoder apply this rule to the same instruction sequence, the decoder reading the LP.SETUP
  from the ELF.
* A retired instruction whose pc is the ``end`` of an active model loop (loop 0 checked
  first) is a hardware-loop step: its branch-map bit is 0 when it continues at ``start``
  (back edge), 1 when it falls through; a fall-through makes the model loop inactive.
* Interrupt entry (the first handler instruction with ``intr`` and ``intr_cause[31]``) and
  every begin of tracing (a start packet after a support packet) clear the model of both
  loops: the decoder knows no loop it has not seen set up. The shadow stack restores the
  interrupted loops at the MRET; the model does not (no model stack in this release): the
  first back edge after the return is learned as in the next point.
* A retired instruction that is not a branch, jump, MRET or trapped instruction and whose
  next pc is not the one the model gives (a loop set up by a CSR write, a predicated
  LP.SETUP, a loop continued after an interrupt return, the exit of loop 0 into loop 1's
  back edge at a shared last instruction, a loop of one instruction) is reported with its
  address and followed by a support packet (``qual_status`` ``ended_rep``); the next
  instruction starts with a start packet and no support packet before it. A decoder that
  sees a start packet right after a support packet with ``ended_rep`` or ``ended_ntr`` learns
  the discontinuity: after clearing the model it sets loop 0 active with ``start`` = the
  start packet's address and ``end`` = the last instruction it traced (unless they are
  equal); the encoder does the same. So such a loop costs an address and two format 3
  packets once, then one bit per iteration; a learned loop that was no loop costs one
  not-taken bit when its end instruction runs again, which deactivates it.
* A loop body of one instruction (LP.SETUP n = 2) is neither modelled nor learned: its
  loop-end step would be a branch to itself, which a decoder takes for the end of the trace.
  Each of its iterations costs an address and two format 3 packets, which overflows the
  descriptor FIFO when iterations retire back to back.

So a loop set up by LP.SETUP costs one bit per iteration: a full format 1 packet (1 header
and 5 payload bytes) per 31 iterations, about 1.55 bits per iteration, whatever the body. A
loop costs nothing per iteration only if the decoder knows its count; the count is a
register value (``rs1_rdata`` of the LP.SETUP) that no standard payload carries, so this
release does not do it (see "Measured figures").

Overflow
========

The encoder writes at most two packet descriptors per cycle into a descriptor FIFO of 8
entries; the FIFO's free count is registered, so the decision to drop uses only flops. When a
cycle's descriptors do not fit, they are dropped, the branch map is cleared, and the encoder
enters the lost state, in which it drops every instruction. It leaves it at the first
qualified instruction classified while the FIFO has at least four free entries: that
instruction carries a support packet with ``qual_status`` = ``trace_lost`` (the overflow
marker) followed by a start packet, and the loop model is cleared. ``TRACE_STATUS.OVERFLOW`` is
set (sticky) and ``TRACE_LOST`` counts the overflow events. A decoder resumes at the start
packet; the instructions between the last packet before the drop and the start packet are
not in the trace. An overflow after which no instruction retires (the end of a program) leaves
no marker; ``TRACE_LOST`` then exceeds the markers by one.

Trace port and buffer
=====================

The packer writes the encapsulated packets as a byte stream, least significant byte first,
into 64-bit words. ``TRACE_CTRL.SINK`` selects the sink:

* Trace port (``SINK`` = 0): ``trace_valid_o``, ``trace_ready_i``, ``trace_data_o[63:0]``,
  ``trace_bytes_o[3:0]`` (valid bytes in the word, 1 to 8, from byte 0; a word is partial
  only at the drain below). A word is
  transferred in a cycle with both valid and ready; valid, once high, stays high with its
  data until ready. Same clock as the core (``clk_i``); an SoC trace funnel in another
  domain takes it through an asynchronous FIFO.
* Trace buffer (``SINK`` = 1): words written into ``Cfg.trace_buf_entries`` 64-bit entries
  (512 in npu-control, 4 KB; 128 in sensor-hub, 1 KB) behind ``od_ram_1p``. Circular
  (``BUFMODE`` = 0): the write pointer wraps and ``TRACE_STATUS.WRAPPED`` is set (the oldest
  words are overwritten; a debugger reads from the write pointer on and resynchronizes at
  the first start packet, so a sync period should be set); stop-when-full (``BUFMODE`` = 1):
  the buffer refuses words while ``Cfg.trace_buf_entries`` words are unread, which the
  packer sees as backpressure and the encoder turns into an overflow; a debugger frees
  entries by reading them (``TBUF_DATA_HI`` advances the read pointer) or by setting
  ``TBUF_RPTR``. A read through ``TBUF_DATA_LO`` or ``TBUF_DATA_HI`` takes the RAM's only
  port in that cycle, in which the buffer refuses a write; the packer's accumulator holds the
  word. The core is never halted to read the buffer.

Drain at the end of qualification, for both sinks: when no qualified instruction waits for
its packet decision and no packet descriptor is left, the packer offers the bytes that do not
fill a word as a partial word: on the trace port with ``trace_bytes_o`` below 8 (the bytes
above are 0), into the trace buffer as one entry padded with null bytes. So the drain follows
the packet of the last qualified instruction before an unqualified one (or before EN is
cleared) and its support packet (section "Registers"). The partial word stays offered until
the sink takes it; a qualification that begins again before the drain continues the same
word. A qualified instruction's packet is decided when its successor retires or EN is cleared: with
no retirement after the end of qualification, the packet and the drain wait for the next
retirement or the disable.

Registers
=========

Register port of the unit (``od_trace_regs``): ``reg_req_i``, ``reg_we_i``,
``reg_addr_i[7:0]`` (byte offset), ``reg_wdata_i[31:0]``; ``reg_rvalid_o`` with
``reg_rdata_o[31:0]`` and ``reg_err_o`` in the next cycle (one access per cycle, no wait
state). Same clock as the core; the debug unit maps it into its APB space through its
crossing (integration). Reset values are 0. Offsets not listed, unaligned offsets and writes
of the read-only registers answer ``reg_err_o``.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``TRACE_CTRL``
     - RW
     - [0] EN; [1] SINK (0 port, 1 buffer); [2] BUFMODE (0 circular, 1 stop-when-full);
       [3] TS (time field in format 3 start and trap packets: the decoder's ``notime_p``
       must be 0); [4] START_BP (``start_i`` starts
       tracing; else EN starts it); [5] STOP_BP (``stop_i`` stops tracing); [6] FILT_ADDR
       (trace only pc in [``TRACE_ADDR_LO``, ``TRACE_ADDR_HI``)); [8] PRIV_U, [9] PRIV_M
       (privileges traced; both 0 trace all)
   * - 0x04
     - ``TRACE_STATUS``
     - RO/W1C
     - [0] ACTIVE (qualified); [1] OVERFLOW (sticky, write 1 clears); [2] WRAPPED (sticky,
       write 1 clears); [3] FULL (stop-when-full buffer full)
   * - 0x08
     - ``TRACE_SYNC``
     - RW
     - [15:0] sync period: a start packet after this many packets (0: only the required
       ones)
   * - 0x0C
     - ``TRACE_ADDR_LO``
     - RW
     - lowest traced pc (bit 0 ignored)
   * - 0x10
     - ``TRACE_ADDR_HI``
     - RW
     - first pc above the traced range
   * - 0x14
     - ``TRACE_LOST``
     - RO
     - overflow events, saturating at 0xFFFF_FFFF
   * - 0x18
     - ``TBUF_WPTR``
     - RW
     - write pointer (entry index); a write sets it and clears WRAPPED and FULL
   * - 0x1C
     - ``TBUF_RPTR``
     - RW
     - read pointer (entry index)
   * - 0x20
     - ``TBUF_DATA_LO``
     - RO
     - entry at ``TBUF_RPTR``, bits [31:0]
   * - 0x24
     - ``TBUF_DATA_HI``
     - RO
     - entry at ``TBUF_RPTR``, bits [63:32]; the read advances ``TBUF_RPTR`` by one
       (wrapping) and, in stop-when-full mode, frees that entry

``start_i`` and ``stop_i`` are one-cycle pulses (a breakpoint or watchpoint match of the debug
unit; integration). The qualification of an instruction is EN, the start/stop state, the
privilege filter and the address filter, taken at the instruction; the first qualified
instruction carries a support packet (``qual_status`` ``no_change``) and a start packet, and
the last qualified instruction before an unqualified one is reported with its address and a
support packet (``qual_status`` ``ended_rep``, or ``ended_ntr`` when that packet is sent
anyway: a format 3 packet, or the address after an uninferable discontinuity).

Limitations of this release
===========================

* Loops outside the model (continued after an interrupt return, set up by a CSR write or a
  predicated LP.SETUP, loop 0's exit into loop 1's back edge at a shared last instruction)
  cost an address and two format 3 packets before they are learned; one-instruction bodies
  cost that on every iteration and overflow the FIFO. Nested loops continued after an
  interrupt are learned one at a time into loop 0, so the outer one is relearned after each
  inner exit.
* A FIR-like loop costs one branch-map bit per iteration (0.098 bits per instruction on
  ``bench_fir`` against the goal of 0.05). Meeting the goal needs the decoder to know the loop
  count (for example the branch-count payload of the specification's optional branch
  prediction, format 0, with a predictor model on both sides); not built.
* Exception causes and ``mtval`` are not on the retirement interface: trap packets of
  exceptions carry ``ecause`` 0 and ``tval`` 0 until the core adds ``trap_cause``.
* After a wrap of the circular buffer the oldest word starts inside a packet; the
  encapsulation has no synchronization pattern, so a debugger must find a packet boundary
  itself (a sync period bounds the instructions it loses).
* The sensor-hub buffer depth (128) has no ASAP7 mapping in ``od_ram_1p``.

Integration
===========

Not yet done in this release: ``od_trace`` in ``od_top`` and ``od_top_sensor_hub`` with
``rvfi_i`` = ``rvfi_o``, ``cycle_i`` from the core's cycle counter, ``start_i`` and ``stop_i``
from the debug unit's matches, the register port in the debug unit's APB map, and the trace
port on new top-level ports. The unit has no path into the core.

Verification
============

``make trace-test`` (both configurations): ``dv/scripts/trace_test.py`` runs each program of
``TRACE_PROGS`` (npu-control) and ``TRACE_PROGS_SH`` (sensor-hub) at the top level with
``+rvfi_log`` (the testbench-only monitor ``dv/tb/od_rvfi_log.sv``, bound into ``od_tb_top``,
writes every retirement with its cycle); the unit testbench ``od_trace_tb`` replays the log into
``od_trace`` cycle for cycle, and ``dv/trace`` decodes the trace with the program's ELF and
compares the rebuilt instruction sequence with the log instruction by instruction. Run variants:
``port`` (port always ready), ``bp`` (port ready half of the cycles and not at all in the first
half of the program's cycles, for the programs with enough packets: an overflow marker
required), ``full`` (stop-when-full buffer read one word per 400 cycles through the register
port, for the programs whose trace exceeds the buffer: an overflow marker required), ``sync`` (a
start packet every 16 packets, time field on), ``filt`` (the address filter on the 256 bytes
from the symbol ``main``: each qualification interval decodes to a run of the log's instructions
in the range, and all of them are decoded unless an overflow dropped some), ``circ`` (the
circular buffer read one word per 8 cycles, which keeps up: no overflow and no overwritten
word), ``window`` (``START_BP`` and ``STOP_BP`` with a ``start_i`` pulse at a quarter and a
``stop_i`` pulse at half of the program's cycles: the decoded instructions are runs of the log
in order, not all of it). Not tested: the privilege filter, a wrapped circular buffer and
register errors. After an overflow marker each decoded segment must continue the log at a later
point, and the markers must equal ``TRACE_LOST``. Results: test plan, "Instruction trace".

``make lint`` lints ``od_trace`` (npu-control, behavioural and ASAP7 RAM mapping); Yosys
(``read_slang``, ``proc``, ``check``) found no problem and no latch in ``od_trace`` (run by hand;
``make elab`` reads only the top levels).

The decoder is the ``riscv-etrace`` crate (0.10.0) with two additions in ``dv/trace``,
written from this page and the two specifications, not from the RTL: the loop model above
(the tracer's view of an instruction at a model loop end is a branch to the loop start) and,
at an interrupt trap packet, a support and a start packet in its place: the crate keeps a
branch-map bit across an interrupt trap packet (the specification's reference decoder clears
the branch map at every format 3 packet), which would give the handler's first branch the
outcome of the interrupted instruction's.

Measured figures
================

Trace bits per retired instruction on npu-control (all bytes of the encapsulated packets,
headers included; measured by ``make trace-test``, the figure at the end of each ``port``
line):

.. list-table::
   :header-rows: 1
   :widths: 30 18 18 34

   * - Program
     - Retired
     - Bits/instr.
     - Goal
   * - ``bench_control`` (control code)
     - 193,724
     - 0.421
     - 0.5 or fewer: met
   * - ``bench_fir`` (FIR, hardware loops)
     - 157,958
     - 0.098
     - 0.05 or fewer: not met (one bit per iteration; see "Loop rule")
   * - ``irq_latency`` (32 interrupts)
     - 1,515
     - 2.260
     - none
   * - ``irq_hwloop`` (320 interrupts in loops)
     - 72,461
     - 1.855
     - none
   * - ``irq_random`` (40 interrupts)
     - 47,362
     - 0.431
     - none

Integration
===========

Not yet done in this release: ``od_trace`` in ``od_top`` and ``od_top_sensor_hub`` with
``rvfi_i`` = ``rvfi_o``, ``start_i`` and ``stop_i`` from the debug unit's breakpoint and
watchpoint matches, the register port in the debug unit's APB map, and the trace port on new
top-level ports. The unit has no path into the core, so the timing chapter's cycle counts do
not depend on it; that was not measured at the top level in this release. The sensor-hub
buffer (128 entries of 64 bits) has no ASAP7 mapping in ``od_ram_1p`` (its depth is not a
multiple of 256); the behavioural model simulates it.

Synthesis
=========

``od_trace_encoder`` (with ``od_trace_pkt_stage``) on its own: ``sh syn/unit_timing.sh
od_trace_encoder build/syn_trace_enc rtl/pkg/od_pkg.sv rtl/trace/od_trace_pkg.sv
rtl/trace/od_trace_pkt_stage.sv rtl/trace/od_trace_encoder.sv`` (Yosys ``read_slang``,
``synth -flatten``, ``dfflibmap``, ``abc -D 2500`` on the ASAP7 RVT slow-corner libraries;
OpenROAD ``repair_design`` with a fanout limit of 16 before placement, a 2500 ps clock, ports
at 0 ps, no wires: indicative only): worst setup slack +418 ps (the worst register-to-register
path arrives at 2039 ps at a control register of the packet stage, 36 cells deep); 1286 um2 of
cells, 51 % of it flops. The asynchronous reset's recovery check is left to the placed
design.
