==========
Debug unit
==========

Status: built, unit-tested (``rtl/debug``: ``od_debug`` with ``od_debug_core``, the
memory-access router ``od_debug_mem`` and the watchpoint compare ``od_debug_watch``;
testbenches ``dv/unit/debug``) and connected in ``od_top``: APB port, ``core_halted_o``, the
core's run control (``od_dbg_ctrl`` in the core), the loop buffer's debug read port, the TCM
slave ports and the BIU's data port. Built in the core: halt from any pipeline state (also
with fetch disabled, and ``DBG_CTRL.HALT_ON_RESET``), resume (which also starts a disabled
fetch), single step, breakpoints, watchpoints with a mask, the EBREAK halt, GPR and resume-pc
access, every other register space by instruction injection (``DBG_PROGBUF`` and
``DBG_ACMD`` spaces 1, 2, 4 to 10 and 12), memory access to the three TCMs and, through the
BIU, to AXI, with abandoned AXI accesses that hold no later access, and loop-buffer
inspection. Register map version 3: an injected instruction counts in no counter, takes no
trap when it raises an exception and reports its exception code in ``DBG_STATUS`` (see
"Instruction injection"). Tested at the top level by ``debug_run`` and ``debug_features``
(see "Verification"); the halt out of reset ran on a testbench variant outside ``make test``.

Function
========

An APB slave in the ``dbg_clk_i`` domain (100 MHz) with halt (from any pipeline state, also out of
reset), resume and single step; access to GPRs, FP registers, CSRs, accumulators, pointer registers,
the flags (through their CSRs), the resume pc and memory while halted, and the execution of one
instruction from a program buffer; ``Cfg.dbg_breakpoints`` instruction breakpoints and
``Cfg.dbg_watchpoints`` data watchpoints (4 and 2 in npu-control, 2 and 1 in sensor-hub); and
loop-buffer inspection through the loop buffer's debug read port, which has no side effects. The
design is our own and follows no external debug specification.

Structure
=========

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Work
   * - ``od_debug_pkg``
     - register offsets, access spaces, halt causes, the command and response words
   * - ``od_debug`` (``dbg_clk_i``)
     - APB decode, the registers of the map below, the copies of the core-side settings,
       command sequencing (one command at a time), the crossing cells and the crossing clear
   * - ``od_debug_core`` (``clk_i``)
     - executes one command: run control, breakpoint and watchpoint registers, register,
       memory and loop-buffer accesses; reports the core's status (halted, cause, index, halt
       and step counts)
   * - ``od_debug_watch`` (``clk_i``, in the core)
     - the watchpoint compare of the E2 addresses and its register into W
   * - ``od_dbg_ctrl`` (``clk_i``, in the core)
     - run control: halt, resume, step, breakpoints, the EBREAK halt, the watchpoint halt,
       the GPR port and instruction injection
   * - crossings
     - one ``od_handshake_cdc`` for commands (debug to core: operation, write, space, address,
       data) and one for responses (core to debug: response flag, error, three data words and
       the status); one ``od_sync`` for the level ``DBG_CTRL.HALT_ON_RESET``; one
       ``od_reset_cdc`` that brings each domain's reset into the other (``od_reset_clear_sync``)
       and clears both sides of the handshakes after either reset. No other signal joins the
       two domains

Every response and every status update carries the whole status, and a status update is sent
whenever the registered status differs from the last one sent. The debug domain therefore
never holds a status older than the last response it received: after an accepted resume or
step, ``DBG_STATUS`` shows the core running or a later halt. ``DBG_STATUS`` and
``DBG_COUNT`` follow the core within about 16 debug cycles.

Registers
=========

16-bit APB address; the map uses offsets ``0x000`` to ``0x08C`` and any other address,
including ``paddr[1:0] != 0``, the holes ``0x074`` to ``0x07C`` and aliases above ``0x0FF``, is
unmapped. Reset values are 0 except ``DBG_ID``.

.. list-table::
   :header-rows: 1
   :widths: 12 14 10 64

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x000``
     - ``DBG_ID``
     - RO
     - ``0x4F44_0003`` (register map version 3: this page)
   * - ``0x004``
     - ``DBG_CTRL``
     - W1 / RW
     - [0] HALT_REQ W1; [1] RESUME_REQ W1; [2] STEP RW (with RESUME_REQ: execute one
       instruction, then halt); [3] EBREAK_HALT RW (EBREAK halts instead of trapping); [4]
       HALT_ON_RESET RW (held in the debug domain and reset by ``dbg_rst_ni`` only: each time
       the core leaves reset, it halts before its first instruction issues, cause reset). A
       write with both HALT_REQ and RESUME_REQ fails. A resume while the core is not halted
       fails and changes nothing. A write completes when the core side has taken it: for a
       resume or step, once the core has left the halted state. HALT_ON_RESET takes effect at
       the core's next reset; a write that changes only [4] still crosses to the core side
   * - ``0x008``
     - ``DBG_STATUS``
     - RO / W1C
     - [0] HALTED; [3:1] CAUSE: 0 none (running), 1 request, 2 step, 3 breakpoint, 4
       watchpoint, 5 EBREAK, 6 reset (HALT_ON_RESET); [5:4] INDEX (breakpoint or watchpoint
       number, else 0); [8] BUSY, reads 0 (an access holds PREADY until it is done); [9] ERR,
       sticky, set by every PSLVERR, write 1 to clear; [10] INJ_EXC, sticky: an injected
       instruction raised an exception (its ``DBG_ACMD`` access ended with PSLVERR); [20:16]
       INJ_CODE: the exception code of the last injected instruction that raised one (the
       ``mcause`` code it would have had in a program), 0 while INJ_EXC is 0. A write with
       [9] = 1 clears ERR, INJ_EXC and INJ_CODE together; a write with [9] = 0 changes
       nothing. INJ_EXC and INJ_CODE reset with ``dbg_rst_ni`` only, like ERR; a later
       access that succeeds, or fails for another reason, leaves them unchanged; a later
       injected exception sets INJ_EXC again and replaces INJ_CODE. Other bits read 0
   * - ``0x00C``
     - ``DBG_DPC``
     - RW
     - pc of the next instruction; read and write only while halted (else PSLVERR)
   * - ``0x010``
     - ``DBG_ACMD``
     - RW
     - [15:0] REGNO, [19:16] SPACE, [24] WRITE; a write starts the access (read: the result
       goes to ``DBG_ADATA``; write: the data comes from ``DBG_ADATA``) and completes with
       it; only while halted. Spaces and numbers: 0 GPR (0..31), 1 FPR (0..31), 2 CSR
       (0..4095), 3 memory word at ``DBG_AADDR`` (REGNO ignored), 4 accumulator [31:0]
       (0..3), 5 accumulator [39:32] in [7:0] (0..3), 6 pointer p, 7 modifier m, 8 base b, 9
       length l, 10 pointer mode (0..7), 12 program buffer (REGNO ignored; see "Instruction
       injection"); spaces 6 to 10 read and write. Other spaces, a number out of range or an unaligned ``DBG_AADDR`` fail without an
       access. Reads back the last command started
   * - ``0x014``
     - ``DBG_AADDR``
     - RW
     - byte address of a memory access (word aligned)
   * - ``0x018``
     - ``DBG_ADATA``
     - RW
     - write data, or read data after an accepted read; the data register of an injected
       instruction (spaces 1, 2, 4 to 10 and 12)
   * - ``0x01C``
     - ``DBG_COUNT``
     - RO
     - [15:0] halt entries, [31:16] halts with cause step, counted since the last reset of
       the core domain or of the debug domain (a core already halted then is not counted);
       both wrap
   * - ``0x020`` + 8k
     - ``BP_ADDR[k]``
     - RW
     - instruction address of breakpoint k < ``Cfg.dbg_breakpoints`` (32 bits compared with the
       pc); writable while running
   * - ``0x024`` + 8k
     - ``BP_CTRL[k]``
     - RW
     - [0] EN: halt before executing the instruction at ``BP_ADDR[k]``
   * - ``0x040`` + 8k
     - ``WP_ADDR[k]``
     - RW
     - data address of watchpoint k < ``Cfg.dbg_watchpoints``; bits [31:2] are compared,
       except those set in ``WP_MASK[k]``; writable while running
   * - ``0x044`` + 8k
     - ``WP_CTRL[k]``
     - RW
     - [0] EN, [1] LOAD, [2] STORE: halt after a matching access of a selected kind retires
       (LOAD and STORE both set: either kind)
   * - ``0x060``
     - ``LB_INDEX``
     - RW
     - [7:0] loop-buffer entry = set x ways + way (below ``Cfg.lb_lines``, else PSLVERR); a
       write reads the entry through the debug read port into the three registers below;
       allowed while running
   * - ``0x064``
     - ``LB_TAG``
     - RO
     - [31:3] line address, [2] EXECUTED, [1] LOCKED, [0] VALID
   * - ``0x068``
     - ``LB_DATA0``
     - RO
     - line bits [31:0]
   * - ``0x06C``
     - ``LB_DATA1``
     - RO
     - line bits [63:32]
   * - ``0x070``
     - ``DBG_PROGBUF``
     - RW
     - the instruction that ``DBG_ACMD`` space 12 executes: a 32-bit encoding, or a 16-bit
       one in [15:0] ([1:0] != ``2'b11``, [31:16] ignored); held in the debug domain
   * - ``0x080`` + 4k
     - ``WP_MASK[k]``
     - RW
     - address bits of watchpoint k < ``Cfg.dbg_watchpoints`` left out of the compare (1:
       don't care; bits [1:0] are never compared); writable while running

PSLVERR (and ``DBG_STATUS.ERR``) for: an unmapped address, a breakpoint or watchpoint number
not configured, a write strobe other than ``4'hF`` (the strobe of a read is ignored), a write
to a read-only register, a protection fault (below), the ``DBG_CTRL``, ``DBG_ACMD`` and
``LB_INDEX`` cases above, a command the core side rejects (register, memory, ``DBG_DPC``,
resume or step while the core is not halted; a register the core refuses; an injected
instruction that raised an exception, which also sets ``DBG_STATUS.INJ_EXC`` and
``INJ_CODE``; a memory fault or a memory timeout), and any access while the crossing is cleared
(after a reset of either domain, "Clock-domain crossing and resets"). A failed write changes nothing but ``DBG_STATUS`` (ERR,
and INJ_EXC and INJ_CODE for an injected exception) and, for a command the core side rejects,
``DBG_ACMD`` (the last command started); an injected instruction that raised an exception
took no trap and changed no state (below).

Protection: every register except ``DBG_ID``, ``DBG_STATUS`` and ``DBG_COUNT`` (that is the
run-control registers ``DBG_CTRL`` and ``DBG_DPC``, the access registers ``DBG_ACMD``,
``DBG_AADDR``, ``DBG_ADATA`` and ``DBG_PROGBUF``, the breakpoint and watchpoint registers and
the loop-buffer registers) takes only a secure, privileged access: a read or write with
PPROT[1] = 1 (non-secure) or PPROT[0] = 0 (unprivileged) answers PSLVERR in the first access
cycle, changes nothing and sets ``DBG_STATUS.ERR``. PPROT[2] (instruction or data) is not
checked. ``DBG_ID``, ``DBG_STATUS`` (including the write that clears ``ERR``) and
``DBG_COUNT`` take any PPROT.

Memory timeout: a memory access (``DBG_ACMD`` space 3) that has not answered
``DBG_MEM_TIMEOUT`` = 1024 ``clk_i`` cycles (2.56 us at 400 MHz) after the core side took the
command is abandoned: the request is withdrawn if not yet granted, a response that comes later
is ignored, and the APB transfer ends with PSLVERR. An abandoned access does not hold the
memory router: the next access, to a TCM or to AXI, is routed at once; the late read data or
write response of the abandoned AXI access is dropped when it comes (read data returns in
order, so the router counts the abandoned reads still outstanding and drops that many debugger
read responses). An AXI access still needs a free credit of the bus interface unit, so after
as many abandoned reads as the BIU has read credits (``Cfg.axi_max_reads``) that never answer,
every further AXI read times out too; TCM accesses are not affected.

Instruction injection
---------------------

``DBG_ACMD`` spaces 1, 2, 4 to 10 and 12 execute one instruction in the halted core, injected
into D slot 0 at the halted pc with slot 1 empty, through the ordinary datapaths. The core
side forms it from the space and number, or takes ``DBG_PROGBUF`` (space 12). Operands and
results: with WRITE = 1 the instruction's rs1 operand is ``DBG_ADATA`` instead of the register
named by its rs1 field; the value it writes to an integer destination register (the first
destination, rd) goes to ``DBG_ADATA`` and not to the register file (a read with WRITE = 0
returns it; an instruction with no integer destination leaves ``DBG_ADATA`` unchanged), and
the flags of that register in the branch file (Z, N and V, which the instruction writes in a
program) are not written either. The other architectural effects of an instruction that
retires are those of the instruction in a program: FP register, CSR, accumulator, pointer,
static and accumulator flag and memory writes, the second destination of PLXY, ``fflags``
accrual and ``mstatus.FS``. It executes in the halted program's state: with its privilege
(``mstatus.MPRV`` and ``MPP`` for loads and stores), its PMP regions, its ``mstatus.FS`` (an
FP instruction with FS = Off raises the illegal-instruction exception) and its ``frm``; its
CSR access alone is checked at machine privilege, so that space 2 reaches every machine CSR
while the program is halted in user mode (``od_csr``, ``csr_debug_i``). The
injected instruction is not reported on the retirement port (``rvfi_o``), takes no
hardware-loop step (its pc is never a loop end for the loop unit), is not checked against
breakpoints, watchpoints or the EBREAK halt, is never interrupted (interrupts are not taken
while halted), updates no branch predictor (BTB, bimodal table, return stack), and leaves the
halted pc unchanged. The access completes when the instruction has left W and the pipeline is
idle again (timing below).

Counters. ``minstret`` and ``minstreth`` never count an injected instruction. The event
counters (``mhpmcounter3`` and up, whatever their ``mhpmeventK`` select) count no event of a
cycle in which the core is halted (``halted_i`` high: from the first halted cycle to the
resume or step pulse; the cycles of an injected instruction are halted cycles), so no event
of an injected instruction counts, and minstret and every event counter keep their values
from the halt to the resume except where an injected CSR instruction writes one (the write
takes effect as in a program; the counter continues from the written value after the
resume). ``mcycle`` and ``mcycleh`` count every ``clk_i`` cycle, halted cycles and the cycles
of an injected instruction included (unless ``mcountinhibit.CY`` is set), as the registers
chapter defines them. The cycles before the halt (the drain of a halt request, breakpoint,
step or watchpoint) and from the resume's or step's redirect cycle on are not halted cycles:
their events count as in a program; in them D issues nothing, so ``HPM_FETCH_EMPTY`` counts
each of them in which E1 does not stall.

Exceptions. An injected instruction that raises an exception (any exception of the programmer's
model's trap-cause table its execution can raise: the illegal instruction, including an absent
or read-only CSR, a ``WFI`` above the privilege, an FP instruction with FS = Off and an
injected MRET (below); the breakpoint of EBREAK and C.EBREAK; ECALL, code 8 in U mode and 11 in
M mode; misaligned and access faults of loads and stores, PMP faults and bus errors of loads
outside the TCMs included) takes no trap: ``mepc``, ``mcause``, ``mtval``, ``mstatus`` (MIE,
MPIE, MPP, MPRV, FS), the privilege, the trap unit's state (running interrupt level, the shadow
stack and ``SHSTAT``, the saved trap state of a handler and its nested-exception count, the
next pc an interrupt entry saves) and the interrupt controller stay
unchanged, and the front end is not redirected to a handler: the exception flushes the pipeline
as any injected flush does (to the instruction's next pc, which the resume redirects again), which
drops the store-buffer entry a faulting DTCM store allocated in E1 and the speculative pointer
update of a faulting pointer access. The instruction is precise and writes nothing: no integer or FP register, ``DBG_ADATA``, CSR, ``fflags``, accumulator, pointer,
flag, loop or memory state (a load outside the TCMs that fails has made its bus read, as in a
program). The core stays halted at its halted pc; the APB access ends with PSLVERR;
``DBG_STATUS.ERR`` and ``INJ_EXC`` are set and ``INJ_CODE`` is the exception code, which
``mcause`` would have held in a program, until the debugger writes ``DBG_STATUS`` with bit 9
set. A store to AXI whose write response is an error has retired (the store bus error is
imprecise): its access completes without PSLVERR and the bus error reaches the interrupt
controller (source 64) as in a program.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Space
     - Read (WRITE = 0): instruction, ``DBG_ADATA`` from
     - Write (WRITE = 1): instruction, with rs1 = ``DBG_ADATA``
   * - 1 FPR k
     - ``FMV.X.W x1, fk``
     - ``FMV.W.X fk, x1``
   * - 2 CSR a
     - ``CSRRS x1, a, x0`` (an absent CSR: the illegal-instruction exception, PSLVERR)
     - ``CSRRW x0, a, x1`` (a read-only or absent CSR: the illegal-instruction exception,
       PSLVERR); flags through the branch-file CSRs (``DSPFLAGS``, ``DSPSTAT``)
   * - 4 accumulator k [31:0]
     - ``ACC.EXT x1, ak`` with shift 0, no rounding, no saturation
     - ``ACC.WLO ak, x1``: the whole accumulator becomes sext40(data); write space 5 after it
       to set the guard bits
   * - 5 accumulator k [39:32]
     - ``ACC.EXT x1, ak`` with shift 8; ``DBG_ADATA`` = result[31:24], zero-extended
     - ``ACC.WHI ak, x1``: guard bits = data[7:0]
   * - 6 to 10 pointer k: p, m, b, l, mode
     - ``PGET x1, pk, field`` with field = space - 6 (0 p, 1 m, 2 b, 3 l, 4 mode, the mode
       zero-extended)
     - ``PSET``, ``MSET``, ``BSET``, ``LSET``, ``PMODE`` of pk with x1
   * - 12 program buffer
     - ``DBG_PROGBUF`` with its own operands
     - ``DBG_PROGBUF`` with rs1 = ``DBG_ADATA``

``x1`` in the table is only a field value: the register file's x1 is neither read nor
written; an absent or read-only CSR raises the illegal-instruction exception (INJ_CODE 2).

Control transfers and system instructions in ``DBG_PROGBUF``: a branch, JAL or JALR executes
(the link value of JAL and JALR is the result in ``DBG_ADATA``; the BTB, the bimodal table and
the return stack are not updated); a taken one redirects the front end to its target, which then
fetches there (through the bus interface unit for a target outside the TCMs, and into the loop
buffer) until the resume or step redirects it to the halted pc again; nothing fetched there
issues, so the program continues at ``DBG_DPC`` whatever the jump's target (the debugger moves
the program only through ``DBG_DPC``). An injected MRET is refused by the core: it raises the
illegal-instruction exception (INJ_CODE 2) and so changes neither ``mstatus``, the privilege,
``mepc`` nor the shadow stack or the interrupt controller. WFI retires at once in M mode (a
halted core is a wake-up condition) and raises the illegal-instruction exception in U mode;
ECALL and EBREAK raise their exceptions (no trap, above); ``FENCE.I`` behaves as in a program
(it clears the BTB and the loop buffer; the front end refetches, and the resume redirects it); a
store goes through the store buffer, which drains before the access completes.

Timing
======

In debug cycles per accepted APB transfer, setup phase included, measured by the unit
testbench (seeds 1 to 3, both configurations) with a core model that acknowledges a register
in 1 to 4 ``clk_i`` cycles, grants memory in 0 to 3 and returns read data 1 to 3 cycles after
the grant:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Access
     - 400/100 MHz
     - 400/70 MHz
   * - registers held in the debug domain (reads of every register except ``DBG_DPC``;
       writes of ``DBG_STATUS``, ``DBG_AADDR``, ``DBG_ADATA``), and every access that fails
       in the debug domain
     - 2 (no wait state)
     - 2
   * - ``DBG_CTRL`` (halt, settings), ``BP_*``/``WP_*`` writes, ``DBG_DPC``
     - 5 to 8
     - 5 to 8
   * - ``DBG_ACMD`` register or memory access, ``LB_INDEX`` write
     - 5 to 8
     - 5 to 8
   * - resume, step (completes when the core has left the halted state)
     - 6 to 8
     - 6 to 8

A command adds the core's time beyond that: the register acknowledge, the memory grant and
response (for AXI, the read data or, for a write, every B; at most the memory timeout), the
fall of ``halted_i``. After a reset of either domain, accesses answer PSLVERR until the
crossing has restarted, at most 7 debug cycles after the later reset rises ("Clock-domain
crossing and resets"). A halt request completes at once; the debugger polls
``DBG_STATUS`` for the halt. The loop-buffer read takes 2 ``clk_i`` cycles in the core domain.

Core-side times, in ``clk_i`` cycles, from the cycle the core side presents the request (or,
for a halt, raises ``halt_req_o``):

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Cycles
   * - halt request in cycle t, pipeline idle (nothing in E1, E2, W, the store buffer, the
       posted AXI writes), with or without an instruction in D, also with fetch disabled
     - ``halted_i`` in t + 2; with instructions in flight, 2 cycles after the W cycle of the
       last of them (or the store buffer's last drain)
   * - HALT_ON_RESET
     - ``halted_i`` in cycle 4, cycle 0 being the first after the core reset's synchronized
       release; nothing issues before
   * - watchpoint: the matching access retires in W in cycle t
     - the younger instructions are flushed in t; ``halted_i`` in t + 3, later when the
       store buffer or the posted AXI writes are not empty yet
   * - EBREAK in D slot 0 with EBREAK_HALT
     - as a breakpoint: 2 cycles after the W cycle of the last older instruction
   * - GPR and resume-pc access
     - acknowledge in the request cycle
   * - injected instruction (spaces 1, 2, 4 to 10, 12), requested in cycle t
     - acknowledge after the instruction has left W and the pipeline is idle: in t + 5 for an
       instruction with a one-cycle result (CSR, pointer and accumulator accesses, ``PGET``,
       ``FMV``), also when it raises an exception (no trap, no flush: the instruction is in
       W in t + 4, the pipeline idle in t + 5) and for a taken branch or jump (its E1
       redirect is over by then); t + 6 when it flushes at W as it retires (``FENCE.I``, a
       CSR write that refetches: PMP CSRs, loop and loop-buffer CSRs, an ``mstatus`` write
       that changes FS or the load privilege); plus its E1 stall cycles (divide, FP divide
       and square root) and, for a store, the store-buffer drain; an access outside the
       TCMs its bus latency

Unit synthesis, indicative only (Yosys ``synth -flatten``, ABC on the ASAP7 RVT slow-corner
libraries, OpenSTA at 2500 ps with 750 ps input and output delays on every core-domain port,
no placement or wires), npu-control, register map version 3: ``od_dbg_ctrl`` 1855 cells,
185.0 um2, worst path from ``reg_space_i`` to ``inj_instr_o``, slack 331 ps (the acknowledge of
an injected instruction is formed from flops only; the exception report of W reaches only
flops; the late redirect reaches only its state registers, and the late issue count only
selects between the two slots' next pcs and the step's end); with the same script the
version 2 block had 1678 cells, 166.4 um2 and 124 ps from ``idle_regs_i`` to ``reg_rdata_o``.
``od_debug`` 5599 cells, 792.0 um2: core-domain flop to flop slack 462 ps; APB side at
100 MHz with 3000 ps port delays, slack 2845 ps (``apb_req_i`` to ``apb_resp_o``, the read
multiplexer). ``syn/unit_timing.sh`` (``clk_i`` only: the script does not clock ``dbg_clk_i``;
0 ps port delays) on ``od_debug`` with the resets of "Clock-domain crossing and resets": 5,573
cells, 805.1 um2, worst setup slack 1,819 ps (before them 5,546 cells, 793.3 um2, 1,804 ps); the
same netlists with both clocks as asynchronous groups give 9,423 ps on ``dbg_clk_i`` (before:
9,431 ps). ``od_debug_watch`` 411 cells, 40.3 um2, slack 801 ps (its inputs are E2
registers; not rerun). Not yet measured: the D-stage path through the injection multiplexer
of ``od_stage_d``. ``od_commit`` (with ``od_csr``, ``od_hpm``, ``od_trap``) gives no usable
figure under plain ABC mapping (unbuffered fan-out of its shadow-stack selects: tens of ns);
buffered by OpenROAD (``repair_design`` at a fan-out of 16, then ``repair_timing``, no
placement) its worst path, from the W instruction port with the 750 ps input delay (a flop in
the core) into a CSR register, has a slack of -529 ps with version 3 and -632 ps with version
2 under the same script: the injection's gating is not on it.

Core-side interface
===================

All in ``clk_i``, on ``od_debug``; od_top connects them to the core, the load-store unit or
a TCM slave-port arbiter, and the align unit.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Ports
     - Protocol
   * - ``halt_req_o``
     - level, from a halt command until ``halted_i``; the core halts at the next instruction
       boundary (nothing in flight)
   * - ``halted_i``, ``halted_pc_i``, ``halt_cause_i`` (``od_dbg_cause_e``),
       ``halt_index_i`` [1:0]
     - the core is halted; pc of the next instruction, cause, breakpoint or watchpoint number;
       cause and pc valid while ``halted_i``
   * - ``resume_req_o``, ``step_req_o``
     - one-cycle pulses, only while ``halted_i``, one at a time; the core drops ``halted_i``
       afterwards (a step: executes exactly one instruction, then halts with cause step)
   * - ``reg_req_o``, ``reg_we_o``, ``reg_space_o`` (``od_dbg_space_e``), ``reg_addr_o``
       [11:0], ``reg_instr_o`` [31:0], ``reg_wdata_o``; ``reg_rdata_i``, ``reg_ack_i``,
       ``reg_err_i``
     - one port with a space selector (GPR, FPR, CSR, accumulator halves, p, m, b, l, pointer
       mode, the program buffer, and the resume pc for ``DBG_DPC`` writes); request only while
       halted, held with stable fields until ``reg_ack_i`` (same cycle allowed); ``reg_err_i``
       with the acknowledge refuses the access (no such register, or the injected instruction
       did not retire); ``reg_instr_o`` is ``DBG_PROGBUF`` for space 12. ``reg_rdata_i``
       with ``reg_err_i``: bit 31 set when the injected instruction raised an exception,
       with its exception code in [4:0] (bits [30:5] 0); 0 for a refused register. The
       debug domain sets ``DBG_STATUS.INJ_EXC`` and ``INJ_CODE`` from a failed ``DBG_ACMD``
       response of a space other than 3 with bit 31 set
   * - ``mem_req_o``, ``mem_rsp_i`` (type parameters, default ``od_tcm_req_t`` /
       ``od_tcm_rsp_t``)
     - TCM-port protocol, 32-bit accesses on the 64-bit port (byte enables ``0x0F`` or
       ``0xF0`` by address bit 2, write data in both halves); request held until ``gnt`` or
       the timeout; a read or a write ends with one ``rvalid`` (with ``err`` for a fault) one
       or more cycles after the grant (``od_debug_mem`` gives TCM writes their ``rvalid``)
   * - ``bp_addr_o[N]``, ``bp_en_o``, ``wp_addr_o[M]``, ``wp_mask_o[M]``, ``wp_en_o``,
       ``wp_kind_o[M]`` ([0] loads, [1] stores), ``ebreak_halt_o``
     - settings, changed only by accepted APB writes
   * - ``halt_on_reset_o``
     - ``DBG_CTRL.HALT_ON_RESET`` through an ``od_sync`` in ``clk_i`` (reset with ``rst_ni``
       to 0, so it is valid from cycle 2 after the core reset's release); a level
   * - ``lb_dbg_req_o``, ``lb_dbg_set_o``, ``lb_dbg_way_o``; ``lb_dbg_valid_i``,
       ``lb_dbg_lock_i``, ``lb_dbg_exec_i``, ``lb_dbg_tag_i``, ``lb_dbg_data_i``
     - set and way from registers; the loop buffer's combinational outputs are sampled one
       cycle later, while ``lb_dbg_req_o`` is high (the align unit's ``dbg_lb_*`` ports)

Core-side integration
=====================

``od_top`` connects the core-side interface: run control, the register port and the
breakpoints to ``od_dbg_ctrl`` in the core, the memory port to the TCM slave ports (below),
the loop-buffer port to the align unit's ``dbg_lb_*`` ports; ``rst_ni`` and ``dbg_rst_ni``
are the outputs of ``od_top``'s two reset synchronizers, and ``core_halted_o`` is
``halted_i``. The table lists the required behaviour; the last column says what is built.

.. list-table::
   :header-rows: 1
   :widths: 16 40 44

   * - Event
     - Effect
     - Built
   * - halt request
     - issue stops at the next instruction boundary; E1, E2 and W drain (a divide in E1
       completes); ``halted_pc_i`` = next pc; interrupts are not taken while halted
     - D issues nothing from the request on; halted once E1, E2, W, the store buffer and the
       posted AXI writes are empty and no redirect is in flight, whether or not an
       instruction is in D: the halted pc is the pc of the instruction in D or, with D empty,
       the pc the front end fetches next (the last redirect's target, or the predicted next pc
       of the last instruction issued; the boot address before any). The interrupt request
       is masked from the halt request to the resume. So a core whose fetch is disabled
       (``fetch_enable_i`` low out of reset) or that waits for an instruction fetch halts too.
       Cut instructions (``cut`` of ``od_fetch_instr_t``, align-unit page) always end in a
       redirect: a ``CUT_PRED`` instruction (a 32-bit instruction under a stale BTB mark) is
       not executed: in its first E1 cycle E1 redirects the front end to its own pc with
       ``no_pred`` (the BTB entry is dropped, the instruction is fetched again without
       prediction); a ``CUT_LOOP`` instruction raises the hardware-loop set-up exception at
       W, which traps as in a program. From the cut instruction's issue to that redirect
       (``cut_wait_q`` of ``od_dbg_ctrl``) the front end continues on the path it predicted
       (for ``CUT_PRED`` the mark's target): the instructions D presents are on a wrong path,
       they do not update the tracked pc, one that issues in the redirect's cycle is killed by
       it, a breakpoint or EBREAK halt on one
       of them is cancelled by the redirect, and the pipeline is not idle, so the core does not
       halt before the redirect. A halt requested in that window halts at the redirect's
       target, with every instruction older than the cut one retired: for ``CUT_PRED`` the cut
       instruction's own pc (not executed; D presents it again, without prediction); for
       ``CUT_LOOP`` the trap handler's first instruction (``mepc`` the cut instruction's pc,
       ``mcause`` 25), cause request
   * - HALT_ON_RESET
     - the core halts out of reset before any instruction issues, cause reset, halted pc the
       boot address
     - cycle 0 is the first ``clk_i`` cycle after the release of the core's synchronized
       reset. ``od_dbg_ctrl`` blocks issue in cycles 0 to 2 whatever HALT_ON_RESET (no
       instruction issues before cycle 3) and samples ``halt_on_reset_i`` in cycle 2 (the
       ``od_sync`` output, reset to 0, is valid from cycle 2). High: D stays blocked, cycle 3
       is the drain (nothing is in flight) and ``halted_i`` is high from cycle 4, cause reset
       (6), index 0, halted pc (``DBG_DPC``) ``boot_addr_i``, whatever ``fetch_enable_i`` and
       whatever the front end has fetched meanwhile; no instruction has retired (``minstret``
       0) and the trap unit takes no interrupt entry before the first instruction retires
       after the resume. Low: the core runs from cycle 3. The halt counts in ``DBG_COUNT``
       (halt entries) when the debug domain is out of reset: ``od_debug_core`` leaves reset
       with the core in cycle 0, and halt entries count from cycle 1. The bit
       is held in the debug domain (reset by ``dbg_rst_ni`` only), so every core reset while
       it is set halts the core; while ``dbg_rst_ni`` is asserted it is 0 and the core runs
   * - resume
     - fetch restarts at the halted pc (as written through ``DBG_DPC``), also when
       ``fetch_enable_i`` is low
     - the cycle after the pulse redirects the front end to the halted pc (loop state
       restored as for any redirect); ``DBG_DPC`` writes go to the halted pc (bit 0
       cleared); the first resume or step sets ``dbg_fetch_en_o``, which ``od_top`` ORs into
       the front end's fetch enable until the core is reset. The redirect also sets the trap
       unit's next pc, the ``mepc`` of an interrupt entry taken before an instruction retires
       (W empty), to the halted pc, so an interrupt pending at the resume after a
       ``DBG_DPC`` write returns to the written pc (before register map version 3 it saved
       the pc after the last instruction retired before the halt)
   * - step
     - exactly one instruction executes and retires (or traps: then the halted pc is the
       handler), interrupts masked during the step, then halt with cause step
     - after the redirect, slot 0 alone may issue; the first issue that is neither a
       ``CUT_PRED`` instruction nor on the wrong path behind one is the step's instruction,
       then the drain above. A ``CUT_PRED`` instruction at the resume pc (a stale BTB mark
       inside it) issues, E1 refetches it without prediction and it issues again: that second
       issue is the step, so the step still executes exactly one instruction (3 cycles of
       refetch longer). A ``CUT_LOOP`` instruction is the step's instruction: it traps, and
       the core halts at the handler's first instruction, cause step
   * - step across a loop end
     - the stepped last instruction commits with its back edge or exit; the halted pc is
       ``LPSTARTk`` or the fall-through
     - yes (the front end's end-of-body detection; tested with the back edge)
   * - breakpoint
     - halt before the instruction at ``BP_ADDR[k]`` executes, every time it is reached (also
       inside loops); the first instruction after a resume or step is not checked, so
       stepping off a breakpoint executes it (also when that instruction is cut by a stale BTB
       mark: the check is skipped until the first issue that is neither a ``CUT_PRED``
       instruction nor on the wrong path behind one)
     - compared with the pcs of both D instructions (not in the cycle after a redirect, when
       D holds squashed instructions); a match in slot 1 lets slot 0 issue alone first; the
       lowest matching breakpoint number is the index. A redirect during the drain (an older
       instruction mispredicted or trapped: the instruction was on a wrong path) cancels the
       halt
   * - watchpoint
     - halt after a load or store whose address matches ``WP_ADDR[k]`` under ``WP_MASK[k]``,
       of a kind ``WP_CTRL[k]`` selects, retires; both words of a dual X/Y load are compared
     - ``od_debug_watch`` compares the E2 addresses of pipe 0 (the X or only address and the
       Y address of PLXY, the Y address registered at the E1-to-E2 step) with every enabled
       watchpoint and registers the hits into W (no compare on an E1 address, nothing into the
       stall); when the access retires in W with a hit, W flushes the younger instructions and
       refetches after the W pair (as for a refetching CSR write, the loop back edge
       included), and the core halts with cause watchpoint, the lowest matching number as the
       index, and the halted pc the next instruction. A trap or interrupt entry taken in the
       same W cycle has priority: the core then halts at the handler's first instruction,
       cause watchpoint. A hit during a step or a halt request's drain makes the cause
       watchpoint
   * - EBREAK
     - with ``ebreak_halt_o``: halt with cause EBREAK and the pc of the EBREAK; otherwise the
       breakpoint exception
     - an EBREAK (``0x0010_0073`` or C.EBREAK) in D is handled as a breakpoint on its pc, with
       no skip after a resume: it is never issued, so a resume at its pc halts again (the
       debugger writes ``DBG_DPC`` past it); a step is not checked, so a step at an EBREAK
       executes it (the breakpoint exception: the core halts at the handler, cause step)
   * - register and memory access
     - only while halted; a refused register or a memory fault fails the APB access
     - GPRs (a dedicated read port and write port of the register file; a write takes
       effect at the end of its acknowledge cycle, one-cycle acknowledge), the resume pc, and
       every other space by instruction injection (above): ``od_dbg_ctrl`` presents the
       instruction to ``od_stage_d`` in place of D slot 0, with the rs1 operand override and
       the capture of the integer register-file writes of W, masks the retirement port and
       the loop unit's E1 and W inputs while it runs. Memory: through ``od_debug_mem``
       (below), the three TCMs, the peripheral region (refused) and AXI. A debugger write into
       the ITCM invalidates its loop-buffer line like an AXI write

Memory-access router
--------------------

``od_debug_mem`` (core clock domain, in ``od_top`` between the debug unit's memory port, the
AXI slave, the TCM slave ports and the BIU's data port) routes each debugger access by its
address:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Address
     - Path
   * - ITCM, X DTCM, Y DTCM
     - the TCM's slave port, shared with the AXI slave by a round-robin arbiter per port
       (``od_arb_rr``): on a conflict the requester that was not served last wins, so the AXI
       slave waits for at most one debugger access per port and the debugger for at most one
       AXI beat; a requester the TCM refused (core priority) keeps the port until the TCM's
       starvation counter grants it. Read data and a write's ``rvalid`` one cycle after the
       grant
   * - core-local peripheral region (``Cfg.periph_base``, 64 KB)
     - not reachable: granted at once, ``rvalid`` with ``err`` in the next cycle (PSLVERR)
   * - any other address
     - the BIU's data port (AXI4 master), as a privileged data access (AxPROT[0] = 1) with
       the BIU's attributes for the address. The core's requests have priority (the core is
       halted, so it does not compete); data reads are answered in order, and a FIFO of the
       owner of each outstanding data read hands a core read's data that returns after the
       halt to the core. A read ends with the R beat (SLVERR or DECERR: PSLVERR); a write is
       offered only when no write is pending and ends when every B has returned, failing
       when a bus-error event came meanwhile; that event is kept from the interrupt
       controller, which sees only the core's failing writes
   * - an AXI access of the debugger abandoned at the timeout
     - no longer holds the router: the next debugger access is routed at once; the router
       takes the next request while the access is open as its abandonment, counts the
       abandoned reads whose data has not returned and drops that many debugger read
       responses (the BIU returns data reads in order), and drops an abandoned write's B and
       bus-error event until ``wr_pending`` falls. A late response that comes before the next
       request reaches ``od_debug_core``, which ignores it (no access open)

Latency: a TCM access 1 cycle after its grant; an AXI read the BIU's read latency; an AXI
write its B latency plus one cycle.

Clock-domain crossing and resets
================================

The two handshake crossings carry one word at a time; their data registers are stable while
the other side samples them, so the data paths need one destination period and no
synchronizer. Each word carries a tag, the request toggle value that presents it: the
destination takes a word only when its synchronized request differs from its acknowledge and
equals the tag, so a request toggle that a reset of the source returned to 0 is never taken
for a word (the source's reset and its toggle reach the destination through two synchronizers,
which may resolve one cycle apart). The SDC (``syn/od_cdc.tcl``, sourced by
``syn/od_top.sdc`` and ``syn/pnr.sdc``) constrains each crossing on its own: each data word and
its tag, request toggle and acknowledge toggle of the two handshakes, the ``HALT_ON_RESET``
level and the four levels of the crossing clear to one destination period
(``set_max_delay -ignore_clock_latency`` from its source flops to its destination, no hold
check), and the path of each reset into the capture stage that brings it into the other clock
as false; any other path between the clocks is timed as a path of one clock, so a crossing
outside the common cells shows as a violation.

``rst_ni`` and ``dbg_rst_ni`` are the synchronized resets of the two domains. Each resets its
own domain's flops asynchronously and reaches the other domain only through synchronizers, as
a synchronous clear at that domain's clock edges:

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Reset
     - core side (``clk_i``)
     - APB side (``dbg_clk_i``)
   * - ``rst_ni``
     - resets ``od_debug_core`` and the core's halves of the handshakes with the core:
       ``halt_req_o``, the resume and step pulses, the register, memory and loop-buffer
       requests, the breakpoints, watchpoints and EBREAK setting drop; the counts restart (halt
       entries count from the first cycle after the reset). The crossing stays cleared (no
       command taken, no response or status sent) until the APB side has cleared too
     - from the second or third ``dbg_clk_i`` edge after ``rst_ni`` falls, the crossing clear:
       a transfer waiting for the core ends with PSLVERR, every access answers PSLVERR in its
       first access cycle, and the copies of core-side state (``DBG_CTRL`` STEP and
       EBREAK_HALT, ``BP_*``, ``WP_*``, ``WP_MASK``, ``LB_*``, ``DBG_STATUS`` HALTED, CAUSE and
       INDEX, ``DBG_COUNT``) read 0. PREADY and PSLVERR come from flops: they change only at
       ``dbg_clk_i`` edges
   * - ``dbg_rst_ni``
     - from the second or third ``clk_i`` edge after ``dbg_rst_ni`` falls to the fourth or
       fifth after it rises, ``od_debug_core`` is cleared at ``clk_i`` edges as by ``rst_ni``,
       so ``halt_req_o`` and the breakpoint, watchpoint and EBREAK outputs change only at an
       edge, no response is sent and a halted core stays halted; two exceptions keep its
       ports' protocols: a register access already presented (``reg_req_o``) stays presented
       with unchanged fields until its acknowledge (a GPR write or an injected instruction is
       done whole or not at all; its response is dropped), and a memory request not yet
       granted is withdrawn as at the memory timeout (one granted in that cycle is performed,
       its response dropped). The crossing stays cleared until the APB side has restarted
     - resets the APB side: its state (the bus abandons a transfer), every register of the
       map and the copies; ``DBG_ACMD``, ``DBG_AADDR``, ``DBG_ADATA``, ``DBG_PROGBUF``,
       ``DBG_CTRL.HALT_ON_RESET`` and ``DBG_STATUS`` ERR, INJ_EXC and INJ_CODE reset with
       ``dbg_rst_ni`` only. After its release, accesses answer PSLVERR until the crossing has
       restarted

The crossing clear (``od_reset_cdc``): after a reset of either domain, the other domain clears
its side of both handshakes (from the second or third edge of its clock, whatever the reset's
length), and the domain that was reset keeps its side cleared until the other has
acknowledged and then ended its clear, so both restart with equal toggles and neither takes a
word from before the reset. A command in flight when either domain resets is performed by the
core side at most once; its transfer ends with PSLVERR, unless the core side had sent the
response before the reset (that response, taken before the clear reaches the APB side,
completes the transfer as sent); under ``dbg_rst_ni`` the bus abandons it. After the later of
the two synchronized resets rises, the APB side answers accesses again after at most 7 debug
cycles at 400/100 and 400/70 MHz (measured on ``od_reset_cdc`` alone, in a testbench outside
``make test``, under 4,000 random resets of either domain or both, from shorter than a clock
period to 200 ns long, some before the previous clear had ended). ``DBG_CTRL.HALT_ON_RESET``
reaches the core domain as a level through one ``od_sync`` (two flops reset by ``rst_ni``); it
changes only by an APB write, and the core samples it only in cycle 2 after its reset (the
synchronizer's output is valid from then on).

Configuration
=============

``dbg_breakpoints`` and ``dbg_watchpoints`` (1 to 4 each, the room in the map),
``lb_lines`` and ``lb_ways`` (the ``LB_INDEX`` range and the set and way widths).

Verification
============

``dv/unit/debug``, ``od_debug_tb``: an APB master in the debug clock domain with random idle
cycles and back-to-back transfers, a secure privileged PPROT and, in one transfer in ten during
the random phases, a random PPROT; a behavioural core model in the core clock domain with the
protocol above (instructions of random length at random pcs, halts after a random drain, steps
of one instruction, register file and memory with random acknowledge, grant and data delays,
injected instructions that raise an exception (absent and read-only CSRs, and program-buffer
ECALL, EBREAK, C.EBREAK, MRET and words of a reserved opcode carrying any code: answered with
bit 31 and the code), memory faults, breakpoint, watchpoint and EBREAK halts when a pc or data
address matches); a loop-buffer model behind the debug read port; random sequences of halt,
resume, step, register (every space, the program buffer among them, with ``DBG_PROGBUF`` writes;
the core model answers a program-buffer access with a function of ``reg_instr_o`` and the data,
and the scoreboard checks ``reg_instr_o`` and the ``DBG_ADATA`` it gives), memory, DPC,
breakpoint, watchpoint (with ``WP_MASK``) and loop-buffer accesses and faulty accesses
(unmapped, misaligned and aliased addresses, partial strobes, read-only writes, invalid spaces
and numbers, non-secure and unprivileged accesses); memory accesses to a window where the core
model never grants or answers only after the timeout (PSLVERR checked, with the transfer's time
between the timeout and the timeout plus 4 crossing windows, and the late response ignored); a
scoreboard that predicts the PSLVERR and read data of every transfer from a model of this page
(``DBG_STATUS.INJ_EXC`` and ``INJ_CODE`` included, with their clearing by a write of ERR),
checks ``DBG_STATUS`` and ``DBG_COUNT`` against the core model's status log (and never older
than a completed resume or step), the exact number of resume and step pulses per accepted
command, and the core-side settings after each accepted write; resets of either domain at random
times under traffic (a transfer that overlaps a reset is not predicted; resets at swept phases
of a GPR write, a TCM write and an armed breakpoint, against the rules of "Clock-domain
crossing and resets", are not yet tested). Each run alternates phases at 400/100 MHz and 400/70 MHz, ends with exact
``DBG_STATUS`` and ``DBG_COUNT`` checks on a halted core, requires a halt of every cause and an
injected exception, and prints ``debug: N checks, M mismatches`` (about 80,000 checks per run),
and fails unless PPROT refusals of both kinds and timeouts of both kinds occurred.

``od_debug_mem_tb``: the router between models of the three TCM slave ports (random refusals,
at most 8 in a row as the starvation counter guarantees), an AXI-slave requester per TCM, a
BIU data port (credits, read-after-write ordering, in-order read data after 1 to 10 cycles,
posted writes with ``wr_pending`` and a bus-error pulse per failing B), a core requester and a
debugger requester that abandons an access after 60 cycles; running phases (core traffic)
alternate with halted phases (debugger accesses to the TCMs, the peripheral region, AXI
memory, an AXI error window and a window slower than the debugger's timeout, started while
core reads are still outstanding). It checks every debugger response against one memory
model, every AXI-slave and core response, the AXI slave's wait (at most two starvation
limits), a late response of an abandoned access never taken for the next, TCM and
peripheral accesses answered while an abandoned AXI access is still outstanding (an AXI access
behind it may time out in turn, as the in-order BIU holds it), ``bus_err_o`` for
each failing core write and never for the debugger's, and ``priv_m`` on every BIU request.
Build and run (``od_debug_tb``; ``od_debug_mem_tb`` likewise)::

  verilator --binary --timing --assert -DOD_ASSERT_ON -j 0 --x-initial unique \
    --x-assign unique --timescale 1ps/1ps lint/verilator.vlt -CFLAGS "-O1 -std=c++17" \
    -GCfgSel=0 +incdir+rtl/pkg +incdir+dv/unit/debug +incdir+dv/model \
    -f dv/unit/debug/od_debug_tb.f --top-module od_debug_tb --Mdir build/unit/debug
  build/unit/debug/Vod_debug_tb +verilator+rand+reset+2 +verilator+seed+1 +seed=1

Top level (``make test``): ``dv/tests/cases/debug_run.S`` with the sequence
``dv/env/od_dbg_sequence.svh`` on the APB agent, both configurations, every retired instruction
compared with the reference model: a halt request while a hardware loop runs (cause, ``DBG_DPC``
equal to the model's next pc, GPR reads equal to the model's), a register access while running
refused, a resume; a breakpoint on the loop's last instruction; GPR reads, a GPR write (the
sequence tells the model with ``od_model_set_reg``; the program checks the value), a memory read
of a data word in the X DTCM; five single steps, across the loop end (the halted pc becomes the
loop start) and through the body, each checked against the model's next pc; every loop-buffer
entry read twice with equal results and the loop's line present; ``DBG_COUNT``; resume, and the
program checks the loop's full count and completes. ``dv/tests/cases/debug_features.S`` with the
same sequence's ``run_features``, both configurations, every retired instruction compared with
the reference model: a halt while the program polls a flag; FP register, CSR, accumulator,
pointer and program-buffer accesses by instruction injection (reads compared with the model,
writes told to the model or restored; every field of a pointer register, p, m, b, l and mode,
read against the model, written with values the program checks after the resume by PGET, and
read back; the flags of x1 unchanged by the injections, which the program checks by a PGET
predicated on Z(x1); an absent CSR and an ECALL failing with PSLVERR, ``DBG_DPC`` unchanged); a
memory write of the flag (told to the model); watchpoints on an X load, on the Y word of a dual
X/Y load (the last watchpoint) and on a store through a masked address, each halting with cause
watchpoint and its index at the model's next pc; debugger AXI accesses (a write and read-back in
the AXI memory, a read outside every window failing, a device read slower than the memory
timeout failing after 2.62 us, the next TCM read completing in 70 ns, and an AXI read once the
late response has come); the EBREAK halt at the EBREAK's pc, then the EBREAK's breakpoint
exception once the halt is turned off; also with random AXI latency, backpressure and
reordering. Not yet tested at the top level: the halt out of reset with fetch disabled and
``HALT_ON_RESET`` (the testbench holds ``fetch_enable_i`` low only while it loads a program over
AXI; ``od_dbg_sequence.halt_load_run`` is the debugger's side; both ran, with a program loaded
over APB and compared with the model, on a testbench variant outside ``make test``), PPROT other
than secure privileged, ``DBG_DPC`` writes, a step into a trap, a breakpoint in slot 1, the
rules of register map version 3 (``minstret``, the event counters and the trap state unchanged
by injected instructions, ``INJ_EXC`` and ``INJ_CODE``, the injected MRET and jumps) and a halt,
step or breakpoint at a cut instruction. Of these, ran once on npu-control (and on sensor-hub,
but for the step and halt at a cut instruction: its 8-entry BTB kept no stale mark for them) in
testbench variants outside ``make test`` (a probe of ``od_dbg_ctrl`` and extra debugger steps):
injected ECALL, EBREAK, C.EBREAK, MRET, the all-zero word, a misaligned load and an absent CSR
each failed with INJ_CODE 11, 3, 3, 2, 2, 4 and 2 and left ``mepc``, ``mcause``, ``mtval``,
``mstatus``, ``minstret`` and ``mhpmcounter3`` (selecting ``HPM_FETCH_EMPTY``) unchanged and
``DBG_ADATA`` unchanged while ``mcycle`` counted (at the next halt ``mhpmcounter3`` had counted
while the program ran and, like ``minstret``, read the same twice 50 debug cycles apart); JAL
answered the halted pc + 4; a breakpoint on a ``CUT_PRED`` instruction, a step from it (the cut
issue and the refetched issue seen by the probe; the step halted after the refetched
instruction, at the model's next pc) and a resume from another such breakpoint (no second halt);
HALT_ON_RESET on a core reset alone (halted in cycle 4, cause reset, ``DBG_DPC`` the boot
address, ``DBG_COUNT`` 1, ``minstret`` 0; resumed, then compared with the model to the end). A
halt request inside the window of a cut instruction (forced on the core side, the cycle after
the cut instruction issued, in the same variant): halted at the cut instruction, not executed,
cause request, at the model's next pc; resumed, the program completed.

Unit runs in this release: ``make test`` runs both testbenches on both configurations
(``dv/unit/units.list``). Verilator ``-Wall`` and slang are clean on both
configurations (sensor-hub through a wrapper), and Yosys elaboration finds no latch.
