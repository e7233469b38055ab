=========
Registers
=========

Access types: RO read-only (writes ignored inside a writable CSR; a CSR instruction writing a
read-only CSR address is illegal); RW read/write; W1 write 1 to act, reads 0; W1C write 1 to
clear; WARL write any value, read a legal one. Reset values are those after ``rst_ni``
deasserts. Bits not listed read 0 and ignore writes. "Cfg" values come from the configuration.

CSRs: base core
===============

``mstatus`` (``0x300``), reset ``0x0000_1800`` (MPP = M)

.. list-table::
   :header-rows: 1
   :widths: 10 12 10 68

   * - Bits
     - Field
     - Access
     - Description
   * - 3
     - MIE
     - RW
     - machine interrupt enable
   * - 7
     - MPIE
     - RW
     - MIE before the last trap
   * - 12:11
     - MPP
     - WARL
     - mode before the last trap: 3 (M) or 0 (U); writes of 1 or 2 keep the old value
   * - 14:13
     - FS
     - RW
     - FP state: 0 Off (FP instructions and ``fflags``/``frm``/``fcsr`` illegal), 1 Initial,
       2 Clean, 3 Dirty; reset 0; every retired write of FP state sets 3 (programmer's model,
       FP state). F instructions are checked in D, the FP CSRs at W; a write that turns FS
       on or off refetches the next instruction
   * - 17
     - MPRV
     - RW
     - loads and stores use the privilege in MPP for PMP checks (fetch keeps the current
       mode); an MRET to U clears it; a write that changes the load and store privilege
       refetches the next instruction
   * - 31
     - SD
     - RO
     - FS = 3

.. list-table::
   :header-rows: 1
   :widths: 14 14 10 62

   * - CSR
     - Reset
     - Access
     - Fields
   * - ``misa`` ``0x301``
     - ``0x4090_1124``
     - WARL
     - MXL [31:30] = 1; extensions C [2], F [5], I [8], M [12], U [20], X [23]; writes ignored
   * - ``mie`` ``0x304``
     - 0
     - RW
     - [11] MEIE (all external sources and the bus error: interrupt-controller sources 0 to
       64); [3] MSIE and [7] MTIE writable, without effect (no software or timer interrupt
       of the base architecture, ``mip.MSIP`` and ``mip.MTIP`` read 0); every other bit,
       31:16 included, reserved: reads 0, writes ignored
   * - ``mtvec`` ``0x305``
     - 0
     - WARL
     - [31:2] BASE; [1:0] MODE: 0 direct (every trap to BASE), 1 vectored (interrupts to BASE
       + 4 x code, exceptions to BASE); MODE[1] reads 0
   * - ``mcounteren`` ``0x306``
     - 0
     - RW
     - [0] CY (U may read ``cycle(h)``), [2] IR (U may read ``instret(h)``), [K] HPMK for
       K = 3 .. 2 + ``Cfg.hpm_counters`` (U may read ``hpmcounterK(h)``)
   * - ``mstatush`` ``0x310``
     - 0
     - RO value
     - all zero (little-endian); writes ignored
   * - ``mscratch`` ``0x340``
     - 0
     - RW
     - [31:0]
   * - ``mepc`` ``0x341``
     - 0
     - RW
     - [31:1]; bit 0 reads 0
   * - ``mcause`` ``0x342``
     - 0
     - RW
     - [31] interrupt; [6:0] code: exceptions 0..25, interrupt-controller source i 32 + i;
       other bits 0
   * - ``mtval`` ``0x343``
     - 0
     - RW
     - address (misaligned and access faults), instruction bits (illegal), 0 or 1
       (``EXC_SHADOW_OVERFLOW``), else 0
   * - ``mip`` ``0x344``
     - 0
     - RO / RW
     - [11] MEIP RO: the interrupt controller's ``irq_pending_o`` (an enabled, pending, not
       active source above the running level and the threshold, whatever ``IC_CTRL.EN``);
       every other bit reads 0 (the bus error is controller source 64); writes are ignored
   * - ``mcycle(h)`` ``0xB00`` / ``0xB80``
     - 0
     - RW
     - 64-bit count of ``clk_i`` cycles since reset
   * - ``minstret(h)`` ``0xB02`` / ``0xB82``
     - 0
     - RW
     - 64-bit count of retired instructions (0, 1 or 2 per cycle; a trapped instruction does
       not retire; a predicated-off one does; an instruction injected by the debugger never
       counts)
   * - ``cycle(h)`` ``0xC00`` / ``0xC80``
     - 
     - RO
     - ``mcycle(h)``
   * - ``instret(h)`` ``0xC02`` / ``0xC82``
     - 
     - RO
     - ``minstret(h)``
   * - ``mcountinhibit`` ``0x320``
     - 0
     - WARL
     - [0] CY stops ``mcycle``, [2] IR stops ``minstret``, [K] stops ``mhpmcounterK`` for K = 3
       .. 2 + ``Cfg.hpm_counters`` (3..10 in npu-control, 3..6 in sensor-hub); other bits 0
   * - ``mhpmeventK`` ``0x323`` + K - 3 (K = 3..31)
     - 0
     - WARL
     - [4:0] event of ``od_hpm_event_e`` counted by ``mhpmcounterK`` (0 and 15..31 count
       nothing); other bits 0; unimplemented K: reads 0, writes ignored
   * - ``mhpmcounterK(h)`` ``0xB03`` / ``0xB83`` + K - 3
     - 0
     - RW
     - 64-bit count of the selected event; unimplemented K: reads 0, writes ignored
   * - ``hpmcounterK(h)`` ``0xC03`` / ``0xC83`` + K - 3
     - 
     - RO
     - ``mhpmcounterK(h)``; in U mode only with ``mcounteren`` bit K
   * - ``mvendorid`` ``0xF11``
     - ``0x0000_0000``
     - RO
     - 
   * - ``marchid`` ``0xF12``
     - ``0x0000_0000``
     - RO
     - 
   * - ``mimpid`` ``0xF13``
     - ``0x0001_0000``
     - RO
     - 
   * - ``mhartid`` ``0xF14``
     - 0
     - RO
     - 

A write to ``mcycle``, ``minstret`` or an event counter takes effect at W; the counter then
continues from the written value (a write to either half of an event counter replaces that
cycle's count). ``mcycle``, ``minstret``, the event counters and their user views are the only
values of this section that a reference model cannot predict; the scoreboard copies them from
the design (``LBCTL.LOCKED``, below, cannot be predicted either). The
event counters, their selects and ``mcountinhibit`` are held by ``od_hpm`` (programmer's
model, "Event counters"); U mode reaches none of the machine CSRs of that range, and a write
to a user view is illegal.

CSRs: DSP extension
===================

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - CSR
     - Reset
     - Access
     - Fields
   * - ``DSPSTAT`` ``0x800``
     - 0
     - RW
     - [0] SV: sticky OR of every V written (set by hardware, cleared by a write of 0); [2:1]
       RND: default rounding for software (00 truncate, 01 two's-complement, 10 convergent, 11
       reads back as written); no instruction of this release reads RND, and only a
       ``DSPSTAT`` write changes it (a shadow-stack frame holds SV, not RND: an entry and
       its MRET leave RND as it is)
   * - ``DSPFLAGS`` ``0x801``
     - 0
     - RW
     - [7:0] static flags f7..f0 (bit i = fi); for k = 0..3: [8 + 3k] Z, [9 + 3k] N,
       [10 + 3k] V of accumulator ak; [31:20] read 0
   * - ``DSPXV`` ``0x802``
     - 0
     - RW
     - [31:1] V of x31..x1 (bit k = V(xk)); [0] reads 0. Z and N of xk follow its value
   * - ``LPSTART0`` ``0x804``
     - 0
     - RW
     - [31:1] first instruction of loop 0's body; bit 0 reads 0
   * - ``LPEND0`` ``0x805``
     - 0
     - RW
     - [31:1] first halfword of the last instruction of loop 0's body
   * - ``LPCOUNT0`` ``0x806``
     - 0
     - RW
     - [31:0] iterations left including the current one; 0 = inactive
   * - ``LPSTART1`` ``LPEND1`` ``LPCOUNT1`` ``0x808``-``0x80A``
     - 0
     - RW
     - loop 1, same layout
   * - ``LBCTL`` ``0x80C``
     - 0
     - RW / W1 / RO
     - [0] LOCK RW: lock-on-fill; [1] UNLOCK_ALL W1: clears every line's lock bit; [2] NOFILL RW:
       misses do not allocate (hits are still served); [23:16] LOCKED RO: number of lines with the
       lock bit set. Other bits read 0. A write takes effect at W and refetches the next
       instruction. UNLOCK_ALL reads 0; a write with it set clears every lock bit in its W cycle, as
       LB.UNLOCK does, and LOCK then takes the write's bit 0 (``0x3``: every line unlocked,
       lock-on-fill on; ``0x2``: as LB.UNLOCK). NOFILL: an ITCM line that misses is not filled (no
       line written, no victim chosen); hits are served and executed lines held in the buffer still
       lock. NOFILL changes only by a CSR write: LB.LOCK, LB.UNLOCK, an interrupt entry and its
       return leave it as it is (the frame holds LOCK only; the entry clears LOCK for the handler,
       the return restores it). LOCKED counts the valid lines whose lock bit is set (the entries
       whose ``LB_TAG`` reads VALID and LOCKED), one cycle behind the lock bits: a line locked by
       its executed mark in cycle m (the cycle after an instruction of it issues) is counted from
       cycle m + 2, an unlock in cycle u from u + 2; a read at W counts the lines locked by every
       instruction issued up to and including the reading one (and a younger one's only when the
       read waited in E1 or E2). LOCKED follows the buffer's contents, which the architectural state
       does not determine: a reference model cannot predict it
   * - ``SHSTAT`` ``0x7C0`` (M)
     - see fields
     - RO / W
     - [3:0] DEPTH RO: frames held (reset 0); [7:4] CAPACITY RO: ``Cfg.shadow_depth``; [8]
       OVF RO: an overflow or refill exception is being handled (set when it is taken,
       cleared by its MRET); [9] REFILL RO: it is a refill; [10] HEXC RO: the running
       handler's ``mepc``, ``mcause``, ``MPIE`` and ``MPP`` are held in ``SH_SAVE`` because a
       synchronous exception other than the overflow and refill exceptions was taken in it
       (set when it is taken, cleared by the matching MRET; no interrupt is taken
       meanwhile); [11] XSAT RO: an exception was taken while OVF or HEXC was 1 and XNEST was
       15, and not counted (cleared with OVF and HEXC); [15:12] XNEST RO: exceptions taken
       while OVF or HEXC is 1 whose MRET has not executed, at most 15 (trap unit page,
       exceptions inside a handler); [23:16] SPILLED RO: frames
       dropped minus frames inserted (reset 0, stops at 255); write [31:30] = CMD: 1 DROP the
       oldest frame (SPILLED + 1; ignored at DEPTH = 0), 2 INSERT a zero frame below the
       oldest (SPILLED - 1; ignored at DEPTH = CAPACITY or SPILLED = 0), 0 and 3 nothing;
       other written bits are ignored and [31:30] read 0 (shadow-stack chapter)
   * - ``SHWSEL`` ``0x7C1`` (M)
     - 0
     - RW
     - [4:0] word of the oldest frame that ``SHWDATA`` accesses (0..18)
   * - ``SHWDATA`` ``0x7C2`` (M)
     - 
     - RW
     - word ``SHWSEL`` of the oldest frame (0 when DEPTH = 0 or ``SHWSEL`` > 18); a write
       changes it (ignored when DEPTH = 0); frame layout in the shadow-stack chapter
   * - ``BUSTO`` ``0x7C4`` (M)
     - ``Cfg.bus_timeout`` (1024)
     - RW
     - [15:0] CYCLES: data-read timeout of the AXI master port, in cycles from the grant of a
       load's read; a write below 16 sets 16; [31:16] read 0, writes ignored. An AXI load
       without an R beat after CYCLES cycles takes a precise load access fault (timing
       chapter, accesses outside the DTCMs)
   * - ``ICCTL`` ... ``ICDBGDATA`` ``0x7C5``-``0x7CF`` (M)
     - see fields
     - see fields
     - instruction-cache control, maintenance, preload, status, event counters and debug read
       (instruction-cache page, section "Registers"); absent at ``Cfg.icache_bytes`` = 0.
       Specified for the next release: the CSR unit of this release does not forward them
   * - ``fflags`` ``0x001``
     - 0
     - RW
     - [4] NV, [3] DZ, [2] OF, [1] UF, [0] NX; accrued at W. With the FPU.
   * - ``frm`` ``0x002``
     - 0
     - RW
     - [2:0] RNE 0, RTZ 1, RDN 2, RUP 3, RMM 4; 5..7 make dynamic-rounding FP instructions
       illegal. With the FPU.
   * - ``fcsr`` ``0x003``
     - 0
     - RW
     - [7:5] frm, [4:0] fflags. With the FPU.

CSRs: PMP
=========

With PMP (status: specified, not yet implemented in this release).

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - CSR
     - Reset
     - Access
     - Fields
   * - ``pmpcfg0`` ``0x3A0``
     - 0
     - WARL
     - byte i (bits [8i+7:8i]) configures region i = 0..3: [0] R, [1] W, [2] X, [4:3] A (0 OFF,
       1 TOR, 2 NA4, 3 NAPOT), [7] L (locked until reset: the byte and its ``pmpaddr`` ignore
       writes; M accesses are checked too). R = 0 with W = 1 is stored as R = W = 0.
   * - ``pmpcfg1`` ``0x3A1``
     - 0
     - WARL
     - regions 4..7 (npu-control); reads 0 in sensor-hub
   * - ``pmpaddr0``-``pmpaddr7`` ``0x3B0``-``0x3B7``
     - 0
     - WARL
     - [31:0] = address [33:2]; entries at or above ``Cfg.pmp_regions`` read 0

Interrupt controller (memory-mapped)
====================================

Base ``Cfg.periph_base`` (``0x8030_0000``), 64 KB. Aligned 32-bit loads and stores only: a
byte or halfword access is a load or store access fault, a misaligned word a misaligned fault,
and an unmapped offset answers with an error (load access fault on a load; a store is
ignored). A write to a read-only register is ignored without error. A write acts one cycle
after the store's W cycle; a load issued after it reads the new value. Source numbers are 7
bits: 0 to ``Cfg.irq_sources`` - 1 are the external sources, 64 is the internal bus-error
source in every configuration. Word w of a banked vector holds external sources
32w..32w+31; bits and registers of external sources i >= ``Cfg.irq_sources`` read 0 and
ignore writes. The bus-error source has its pending, enable and active bits in the
``IC_BERR`` registers, and entry 64 of ``EFFPRIO``, ``SRC_CFG`` and ``SRC_VEC``. This map is
the one in the register-map comment of ``od_irq_ctrl``.

.. list-table::
   :header-rows: 1
   :widths: 14 14 8 8 56

   * - Offset
     - Name
     - Reset
     - Access
     - Fields
   * - ``0x0000``
     - ``IC_INFO``
     - Cfg
     - RO
     - [7:0] number of sources, [11:8] priority bits (4), [15:12] resolution latency in
       cycles (3)
   * - ``0x0004``
     - ``IC_CTRL``
     - 0
     - RW
     - [0] EN: presentation enable; [7:4] THRESH: 0 no threshold (every level is
       requested); t = 1..15: a source is requested only if its effective priority > t
   * - ``0x0008``
     - ``IC_STATUS``
     - 0
     - RO
     - [6:0] ID and [11:8] LEVEL of the resolved winner; [30] PRESENT: a winner, not
       suppressed; [31] REQ: PRESENT, EN and LEVEL passes THRESH (a request in thread mode)
   * - ``0x000C``
     - ``IC_SWI``
     - 
     - WO
     - software interrupt: a write with [31] SET = 1 sets, with SET = 0 clears, the pending
       bit of source [6:0] SRC if it is an edge source; a level source or a number without a
       source (the bus-error source included) ignores it; reads 0. A set acts as an
       ``IPSET`` of that source
   * - ``0x0010``
     - ``IC_BERR``
     - 0
     - RW1C
     - [0] FLAG: a write on the AXI master port failed (the pending bit of the bus-error
       source 64); a write with bit 0 = 1 clears it, except when an error arrives in the same
       cycle (the error wins)
   * - ``0x0014``
     - ``IC_BERR_ADDR``
     - 0
     - RO
     - address of the first failed write since FLAG was last clear (taken with the error that
       sets FLAG, or with an error in the cycle of a clear)
   * - ``0x0018``
     - ``IC_BERR_CTRL``
     - 0
     - RW
     - [0] IE: enable of the bus-error source; [1] ACTIVE (read only): the bus-error source
       has been entered and its handler has not returned
   * - ``0x0100`` + 4w, w = 0..1
     - ``IE[w]``
     - 0
     - RW
     - enable per source
   * - ``0x0108`` + 4w
     - ``IP[w]``
     - 0
     - RW
     - pending; a write sets or clears the bits of edge sources; level sources ignore it (their
       bit follows the synchronized input)
   * - ``0x0110`` + 4w
     - ``IPSET[w]``
     - 
     - WO
     - write 1: set an edge source's pending bit; reads 0
   * - ``0x0118`` + 4w
     - ``IPCLR[w]``
     - 
     - WO
     - write 1: clear an edge source's pending bit; reads 0
   * - ``0x0120`` + 4w
     - ``TRIG[w]``
     - 0
     - RW
     - 0 level (high), 1 rising edge
   * - ``0x0128`` + 4w
     - ``ACTIVE[w]``
     - 0
     - RO
     - acknowledged (entered), handler not yet returned
   * - ``0x0200`` + 4k, k = 0..8
     - ``EFFPRIO[k]``
     - 0
     - RO
     - effective priority of source 8k + j in [4j+3:4j] (``EFFPRIO[8]``: [3:0] the bus-error
       source, other bits 0)
   * - ``0x1000`` + 4i, i = 0..64
     - ``SRC_CFG[i]``
     - 0
     - RW
     - [3:0] PRIO (0..15, every level usable), [7:4] MLIMIT, [11:8] MSTEP, [12] MDIR (0
       raise, 1 lower), [13] MEN, [31:16] MPERIOD (cycles per step, 0: no morphing); [15:14]
       read 0
   * - ``0x2000`` + 4i, i = 0..64
     - ``SRC_VEC[i]``
     - 0
     - RW
     - handler table entry: [31:2] HANDLER, bits [31:2] of the address of source i's handler;
       [0] HWV: hardware vectoring (1: the entry goes to HANDLER; 0: to the ``mtvec`` table);
       [1] reads 0

Pending in cycle t + 1: the bus-error source's flag (set by a failed write in t, cleared by
an ``IC_BERR`` write acting in t without an error in t); a level source's synchronized input
of cycle t; an edge source is set
by a rising synchronized input or a software set (``IP``, ``IPSET``, ``IC_SWI``) in t, else
cleared by its acknowledge or a software clear (``IP``, ``IPCLR``, ``IC_SWI``), else held (a
rising edge wins over a clear).

Morphing: while the source is pending, enabled and not active the counter runs, and every
MPERIOD cycles the effective priority moves by MSTEP towards MLIMIT (raise: at most MLIMIT,
never down; lower: at least MLIMIT, never up). From the cycle of its acknowledge until its
entry ends, the counter and the effective priority hold. They restart with PRIO in the cycle
its handler is done (a done that does not withdraw the entry), on a write of ``SRC_CFG[i]``
(which takes precedence), and in any cycle the source is neither waiting (pending and
enabled) nor active. An entry withdrawn by a re-vector (a done with repend) is not a service:
the source keeps its counter and effective priority and morphs on from them when it waits
again.

A ``SRC_VEC[i]`` entry travels with
source i through the resolution: the handler presented with a request is the entry of the
cycle the winner was sampled in, so change an entry only while its source is disabled or not
pending.

Debug unit (APB)
================

APB slave, 16-bit address, 32-bit data, clock ``dbg_clk_i``. PREADY is held low until the
access has completed in the core clock domain. An unmapped address, a register or memory
access while the core is not halted, a memory access that faults or does not answer within
1024 ``clk_i`` cycles, or any access while the core domain is in reset returns PSLVERR = 1
and sets ``DBG_STATUS.ERR`` (the full list is in the debug-unit chapter). Protection: every
register except ``DBG_ID``, ``DBG_STATUS`` and ``DBG_COUNT`` takes only a secure, privileged
access; PPROT[1] = 1 (non-secure) or PPROT[0] = 0 (unprivileged) returns PSLVERR and changes
nothing. Memory accesses (``DBG_ACMD`` space 3) reach the ITCM, the X and Y DTCMs and, through
the bus interface unit, every AXI address; the core-local peripheral region answers PSLVERR.
Every other ``DBG_ACMD`` space but GPR executes one instruction injected into the halted core
(the debug-unit chapter, "Instruction injection"): it counts in neither ``minstret`` nor an
event counter, and one that raises an exception takes no trap, changes no state, fails with
PSLVERR and leaves its exception code in ``DBG_STATUS``. Status: register map version 3; the debug-unit chapter's
status says what of it is built.

.. list-table::
   :header-rows: 1
   :widths: 12 16 8 10 54

   * - Offset
     - Name
     - Reset
     - Access
     - Fields
   * - ``0x000``
     - ``DBG_ID``
     - ``0x4F44_0003``
     - RO
     - identification and version (register map version 3)
   * - ``0x004``
     - ``DBG_CTRL``
     - 0
     - W1 / RW
     - [0] HALT_REQ W1; [1] RESUME_REQ W1; [2] STEP RW (a resume executes one instruction,
       then halts); [3] EBREAK_HALT RW (EBREAK halts instead of trapping); [4] HALT_ON_RESET
       RW (reset by the debug reset only: the core halts out of each reset before its first
       instruction)
   * - ``0x008``
     - ``DBG_STATUS``
     - 0
     - RO / W1C
     - [0] HALTED; [3:1] CAUSE: 0 none, 1 request, 2 step, 3 breakpoint, 4 watchpoint, 5
       EBREAK, 6 reset; [5:4] INDEX (breakpoint or watchpoint number); [8] BUSY; [9] ERR W1C;
       [10] INJ_EXC: an injected instruction raised an exception; [20:16] INJ_CODE: its
       exception code (the ``mcause`` code it would have had); a write with [9] = 1 clears
       ERR, INJ_EXC and INJ_CODE
   * - ``0x00C``
     - ``DBG_DPC``
     - 0
     - RW
     - pc of the next instruction; writable when halted
   * - ``0x010``
     - ``DBG_ACMD``
     - 0
     - RW
     - [15:0] REGNO, [19:16] SPACE (0 GPR, 1 FPR, 2 CSR, 3 memory word at ``DBG_AADDR``, 4
       accumulator [31:0], 5 accumulator [39:32], 6 p, 7 m, 8 b, 9 l, 10 pointer mode, 12
       program buffer; spaces 6 to 10 read and write), [24] WRITE; a write starts the access (BUSY
       until done)
   * - ``0x014``
     - ``DBG_AADDR``
     - 0
     - RW
     - byte address of a memory access (word aligned)
   * - ``0x018``
     - ``DBG_ADATA``
     - 0
     - RW
     - write data, or read data after the access; data register of an injected instruction
   * - ``0x020`` + 8k
     - ``BP_ADDR[k]``
     - 0
     - RW
     - instruction address of breakpoint k < ``Cfg.dbg_breakpoints``
   * - ``0x024`` + 8k
     - ``BP_CTRL[k]``
     - 0
     - RW
     - [0] EN: halt before executing the instruction at BP_ADDR
   * - ``0x040`` + 8k
     - ``WP_ADDR[k]``
     - 0
     - RW
     - data word address of watchpoint k < ``Cfg.dbg_watchpoints`` (bits [31:2] compared,
       except those set in ``WP_MASK[k]``)
   * - ``0x044`` + 8k
     - ``WP_CTRL[k]``
     - 0
     - RW
     - [0] EN, [1] LOAD, [2] STORE: halt after the matching access retires (both words of a
       dual X/Y load are compared)
   * - ``0x060``
     - ``LB_INDEX``
     - 0
     - RW
     - [7:0] loop-buffer entry = set x ways + way; a write reads the entry through the debug
       port (no side effects; allowed while running)
   * - ``0x064``
     - ``LB_TAG``
     - 0
     - RO
     - [31:3] line address, [2] EXECUTED, [1] LOCKED, [0] VALID
   * - ``0x068``
     - ``LB_DATA0``
     - 0
     - RO
     - line bits [31:0]
   * - ``0x06C``
     - ``LB_DATA1``
     - 0
     - RO
     - line bits [63:32]
   * - ``0x070``
     - ``DBG_PROGBUF``
     - 0
     - RW
     - instruction executed by ``DBG_ACMD`` space 12 (16-bit encodings in [15:0])
   * - ``0x080`` + 4k
     - ``WP_MASK[k]``
     - 0
     - RW
     - address bits of watchpoint k left out of the compare (1: don't care)
