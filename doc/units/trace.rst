=========================
Instruction trace encoder
=========================

Status: next release. Unit built and unit-tested (``rtl/trace``, testbench ``dv/unit/trace``,
decoded by ``dv/trace``, a program on the ``riscv-etrace`` crate). Not yet connected in
``od_top`` or ``od_top_sensor_hub``, and its register port is not yet in the debug unit's APB
map (see "Integration").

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
  bytes [4:0], flow [6:5] = 0, extend [7]), no source ID (width 0), an optional 4-byte
  timestamp when extend = 1, then the payload with the trailing bytes that are only sign
  extension dropped (sign-based compression: a decoder extends the last byte's bit 7).
  The type field has width 0: the stream carries instruction trace only.

Encoder parameters, as a decoder needs them (Efficient Trace for RISC-V, chapter
"Parameters and Discovery"): ``iaddress_width_p`` 32, ``iaddress_lsb_p`` 1, ``ecause_width_p``
6, ``privilege_width_p`` 2, ``nocontext_p`` and ``notime_p`` 1 (the optional timestamp is in
the encapsulation header), ``return_stack_size_p`` and ``call_counter_size_p`` 0, ``sijump_p``
0; addresses in format 1 and 2 packets differential (``full_address`` 0 in the support
packet), the addresses of format 3 packets full.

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
   * - ``od_trace_step``
     - per retired instruction: its class for the trace (conditional branch, hardware-loop
       step, uninferable discontinuity, trap, interrupt entry), the loop model
   * - ``od_trace_encoder``
     - two retirements per cycle: branch map, packet decisions, packet descriptors (at
       most two per cycle) into the descriptor FIFO; drop and overflow marker when it is
       full; resynchronization
   * - ``od_trace_packer``
     - one descriptor per cycle: payload bits, differential address, sign-based
       compression, encapsulation; bytes packed into 64-bit words for the sink
   * - ``od_trace_buf``
     - the trace buffer: ``Cfg.trace_buf_entries`` 64-bit entries in ``od_ram_1p``,
       circular or stop-when-full, read through the register port while the core runs

Latency: a retired instruction's packet leaves the packer 4 cycles after ``rvfi_o`` shows it
at the earliest (retirement register, encoder register, descriptor FIFO, packer register);
an instruction whose packet depends on the next retirement (block end) waits for it. The
path from ``rvfi_o`` is registered at the unit's input, so the core sees only flop loads.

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
     - format 3 subformat 0 (start) at this instruction, with its privilege; the optional
       timestamp (``TRACE_CTRL.TS``) is the cycle counter's low 32 bits at encoding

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
* Interrupt entry pushes the model of both loops (with the interrupted pc) onto a model
  stack of ``Cfg.shadow_depth`` entries, the oldest dropped when full, and clears both; an
  MRET whose target is the pc saved on top of the model stack pops it. This follows the
  shadow stack (both loops inactive in a handler, restored by the MRET).
* A retired instruction that is not a branch, jump, MRET or trapped instruction and whose
  next pc is not the one the model gives (a loop set up by a CSR write, a predicated
  LP.SETUP, the exit of loop 0 into loop 1's back edge at a shared last instruction, a model
  entry dropped from a full model stack) is reported with its address and followed by a
  support packet (``qual_status`` ``ended_rep``); the next instruction starts with a start
  packet. The trace stays exact; such a loop costs an address and two format 3 packets per
  iteration, and is outside the loop rule.

So a loop set up by LP.SETUP costs one bit per iteration; a FIR inner loop of b
instructions costs about 1/b bit per instruction plus one format 1 packet (6 bytes) per 31
iterations.

Overflow
========

The encoder writes at most two packet descriptors per cycle into a descriptor FIFO of 8
entries; the FIFO's free count is registered, so the decision to drop uses only flops. When a
cycle's descriptors do not fit, they are dropped, the branch map is cleared, and the encoder
enters the lost state. It leaves it at the first retired instruction of a cycle with room for
two descriptors: that instruction carries a support packet with ``qual_status`` =
``trace_lost`` (the overflow marker) followed by a start packet. ``TRACE_STATUS.OVERFLOW`` is
set (sticky) and ``TRACE_LOST`` counts the overflow events. A decoder resumes at the start
packet; the instructions between the last packet before the drop and the start packet are
not in the trace.

Trace port and buffer
=====================

The packer writes the encapsulated packets as a byte stream, least significant byte first,
into 64-bit words. ``TRACE_CTRL.SINK`` selects the sink:

* Trace port (``SINK`` = 0): ``trace_valid_o``, ``trace_ready_i``, ``trace_data_o[63:0]``,
  ``trace_bytes_o[3:0]`` (valid bytes in the word, 1 to 8, from byte 0; a word is partial
  only when the unit is disabled or drains at the end of qualification). A word is
  transferred in a cycle with both valid and ready; valid, once high, stays high with its
  data until ready. Same clock as the core (``clk_i``); an SoC trace funnel in another
  domain takes it through an asynchronous FIFO.
* Trace buffer (``SINK`` = 1): words written into ``Cfg.trace_buf_entries`` 64-bit entries
  (512 in npu-control, 4 KB; 128 in sensor-hub, 1 KB) behind ``od_ram_1p``. Circular
  (``BUFMODE`` = 0): the write pointer wraps and ``TRACE_STATUS.WRAPPED`` is set; stop-when-
  full (``BUFMODE`` = 1): the buffer refuses words when full, which the encoder sees as
  backpressure (overflow marker when it resumes after the debugger frees it by rewriting
  ``TBUF_RPTR``... see the register below). A read through ``TBUF_DATA_LO`` and
  ``TBUF_DATA_HI`` takes the RAM's port in one cycle, in which the buffer refuses a write;
  the packer's word FIFO absorbs it. The core is never halted to read the buffer.

Registers
=========

Register port of the unit (``od_trace_regs``): ``reg_req_i``, ``reg_we_i``,
``reg_addr_i[7:0]`` (byte offset), ``reg_wdata_i[31:0]``; ``reg_rvalid_o`` with
``reg_rdata_o[31:0]`` and ``reg_err_o`` in the next cycle (one access per cycle, no wait
state). Same clock as the core; the debug unit maps it into its APB space through its
crossing (integration). Reset values are 0. Offsets not listed and unaligned offsets answer
``reg_err_o``.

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
       [3] TS (timestamp in start and trap packets); [4] START_BP (``start_i`` starts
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
support packet (``qual_status`` ``ended_rep``).

Integration
===========

Not yet done in this release: ``od_trace`` in ``od_top`` and ``od_top_sensor_hub`` with
``rvfi_i`` = ``rvfi_o``, ``cycle_i`` from the core's cycle counter, ``start_i`` and ``stop_i``
from the debug unit's matches, the register port in the debug unit's APB map, and the trace
port on new top-level ports. The unit has no path into the core.

Verification
============

``make trace-test`` (``dv/unit/trace``, both configurations): the unit testbench replays
retirement logs captured from top-level programs (``+rvfi_log`` of the testbench-only
monitor ``dv/tb/od_rvfi_log.sv``) into ``od_trace``, collects the trace from the port (with
random backpressure in one run) or reads the buffer through the register port, and
``dv/trace`` (``riscv-etrace``, from crates.io) decodes it with the program's ELF; the
decoded instruction sequence is compared with the log instruction by instruction, and
after an overflow marker the decoded segment must continue the log at the resynchronized
instruction. See the test plan's trace section.

Timing
======

``od_trace_encoder`` alone: see "Synthesis" below.

Synthesis
=========

Not yet run.
