==================
Programmer's model
==================

The base ISA is RV32IMFC with Zicsr, machine (M) and user (U) modes. The DSP extension (the
``misa`` X bit) is described in the DSP extension chapter. Field-level definitions, reset
values and access types of every register are in the registers chapter.

Architectural state
===================

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - State
     - Width
     - Notes
   * - x0..x31
     - 32
     - x0 reads 0
   * - f0..f31, ``fcsr``
     - 32
     - with the FPU
   * - pc
     - 32
     - bit 0 always 0
   * - accumulators a0..a3
     - 40
     - 8 guard bits above a 32-bit value
   * - static flags f0..f7; dynamic flags Z, N, V of each of x1..x31 and a0..a3
     - 1 each
     - the branch file; CSRs ``DSPFLAGS`` (static and accumulator flags), ``DSPXV`` (V of
       the integer registers)
   * - pointer registers p0..p7 with modifier m, base b, length l, mode
     - 32, 32, 32, 32, 2
     - the AGU; written by PSET, MSET, BSET, LSET, PMODE; every field read by PGET
   * - loop registers ``LPSTARTk``, ``LPENDk``, ``LPCOUNTk``, k = 0, 1
     - 32
     - loop 0 inner, loop 1 outer
   * - privilege mode
     - 2
     - ``PRIV_M`` = 3, ``PRIV_U`` = 0

Memory map
==========

Both configurations use the same bases; sizes come from ``Cfg``. Each region is aligned to
its size.

.. list-table::
   :header-rows: 1
   :widths: 26 16 14 14 30

   * - Region
     - Base
     - npu-control
     - sensor-hub
     - Access
   * - ITCM
     - ``0x8000_0000``
     - 64 KB
     - 8 KB
     - fetch; core loads and stores of any size (aligned), performed at W, behind fetch's
       port; AXI slave read/write.
   * - X DTCM
     - ``0x8010_0000``
     - 64 KB
     - 4 KB
     - core loads and stores (X port); AXI slave. Fetch: access fault.
   * - Y DTCM
     - ``0x8020_0000``
     - 64 KB
     - 4 KB
     - core loads and stores (Y port); AXI slave. Fetch: access fault.
   * - core-local peripherals
     - ``0x8030_0000``
     - 64 KB
     - 64 KB
     - interrupt controller and shadow-stack window; M-mode 32-bit loads and stores only.
   * - everything else
     - 
     - 
     - 
     - AXI master port (bus interface unit). Until that unit is built: instruction, load or
       store access fault.

Between the end of a TCM and the next base (for example ``0x8001_0000`` to ``0x800F_FFFF``)
every access faults; the AXI slave answers SLVERR there. The TCM bases lie inside the first
128 MiB above ``0x8000_0000`` so that a program linked for the core also runs unchanged on an
instruction-set simulator whose RAM starts there.

Memory attributes
-----------------

Every address has one of two attributes. *Memory* may be read speculatively and more than
once; *device* has side effects (a FIFO pops, a clear-on-read status clears) and is read and
written exactly once, in program order, by an instruction that will retire.

.. list-table::
   :header-rows: 1
   :widths: 44 14 42

   * - Region
     - Attribute
     - Access by loads and stores
   * - X DTCM, Y DTCM
     - memory
     - in E1 (loads) and from the store buffer (stores)
   * - ITCM
     - memory
     - loads: request in E2 on the ITCM's core port, which the access takes from fetch for
       that cycle; stores: through the write queue, drained to the ITCM's core port
   * - core-local peripherals (``0x8030_0000``, 64 KB)
     - device
     - loads: request in E2 or W once nothing older can flush them; stores at W when they
       retire
   * - AXI: ``0x4000_0000``-``0x7FFF_FFFF``, ``0xA000_0000``-``0xFFFF_FFFF`` (outside the
       core's own regions)
     - device
     - through the bus interface unit; loads as peripheral loads, stores through the write
       queue; AxCACHE non-bufferable, non-modifiable
   * - AXI: every other address outside the core's own regions (for example
       ``0x9000_0000``, the test memory)
     - memory
     - through the bus interface unit; loads as peripheral loads, stores through the write
       queue; AxCACHE modifiable (writes also bufferable)

The package function ``od_axi_device`` gives the attribute of an AXI address. A load outside
the DTCMs is never speculative: its request leaves only when no older instruction can still
flush it. An issued load from device memory is performed exactly once and retires (an
interrupt entry or a debug halt waits for it); an issued load from memory may be abandoned by
an interrupt entry or a halt and is then performed again after the return. Stores outside
the DTCMs are posted: they retire at W and reach the bus or the ITCM in program order
through the write queue; their errors are imprecise (bus-error interrupt). Ordering: a load
from device memory is performed after every earlier store to device memory has completed
(its B response); a load from memory after every earlier store to the same 8-byte granule
has. A peripheral store acts before any later access. A load through the AXI master port
that gets no response within ``BUSTO`` cycles takes a precise load access fault. The timing
chapter gives the cycles.

Program placement (the linker scripts ``sw/link/<config>.ld``): ``.text`` in the ITCM;
``.data``, ``.bss``, ``.rodata``, the stack and ``tohost`` in X DTCM; ``.ydata`` in Y DTCM.
Constant tables may also be read from the ITCM (each load costs the timing chapter's ITCM
load; the X and Y DTCMs are read in E1 at no cost).

Code written by the core (an overlay, a patched table of jumps): a store to the ITCM is
written when it retires at W. Fetch sees it only after a FENCE.I that retires after the store:
FENCE.I empties the fetch queue and clears the loop buffer and the BTB, and the refetch reads
the ITCM after the write. Without the FENCE.I, the core may execute the old or the new
instruction at that address.

Privilege modes
===============

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Rule
   * - modes
     - M and U. ``mstatus.MPP`` is WARL with legal values M (3) and U (0); a write of 1 or 2
       keeps the old value.
   * - reset
     - M mode, pc = ``boot_addr_i``
   * - CSR access from U
     - user CSRs only (``0x000``-``0x0FF``, ``0x800``-``0x8FF``, ``0xC00``-``0xCFF``); the
       counters ``cycle(h)`` and ``instret(h)`` also need ``mcounteren.CY`` / ``.IR``.
       Anything else: illegal instruction.
   * - instructions illegal in U
     - MRET, WFI
   * - extension instructions
     - legal in both modes, including LB.LOCK and LB.UNLOCK
   * - peripheral region from U
     - load or store access fault
   * - memory protection
     - PMP, ``Cfg.pmp_regions`` regions (with the PMP unit): U accesses need a matching region
       with the permission; M accesses are checked only against locked regions.
   * - interrupts in U
     - globally enabled whatever ``mstatus.MIE`` holds (as the privileged architecture defines
       for a lower mode)

CSR map
=======

Unknown addresses, and writes to read-only CSRs (address bits [11:10] = 11), are illegal
instructions. "Status" gives the build step that adds the CSR.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 44 22

   * - Address
     - Name
     - Priv
     - Fields (summary)
     - Status
   * - ``0x001``
     - ``fflags``
     - U
     - [4:0] NV DZ OF UF NX
     - with the FPU
   * - ``0x002``
     - ``frm``
     - U
     - [2:0] rounding mode
     - with the FPU
   * - ``0x003``
     - ``fcsr``
     - U
     - [7:5] frm, [4:0] fflags
     - with the FPU
   * - ``0x800``
     - ``DSPSTAT``
     - U
     - [0] SV sticky saturation, [2:1] RND default rounding
     - with the MAC unit
   * - ``0x801``
     - ``DSPFLAGS``
     - U
     - [7:0] f0..f7; [8 + 3k] Z, [9 + 3k] N, [10 + 3k] V of ak, k = 0..3
     - with the branch file
   * - ``0x802``
     - ``DSPXV``
     - U
     - [31:1] V of x31..x1
     - with the branch file
   * - ``0x804`` ``0x805`` ``0x806``
     - ``LPSTART0`` ``LPEND0`` ``LPCOUNT0``
     - U
     - loop 0 start, last-instruction address, remaining count
     - with the hardware loops
   * - ``0x808`` ``0x809`` ``0x80A``
     - ``LPSTART1`` ``LPEND1`` ``LPCOUNT1``
     - U
     - loop 1, same layout
     - with the hardware loops
   * - ``0x80C``
     - ``LBCTL``
     - U
     - [0] LOCK, [1] UNLOCK_ALL, [2] NOFILL, [23:16] LOCKED
     - with the loop buffer
   * - ``0xC00`` ``0xC80``
     - ``cycle`` ``cycleh``
     - U
     - read-only shadows of ``mcycle(h)``
     - base core
   * - ``0xC02`` ``0xC82``
     - ``instret`` ``instreth``
     - U
     - read-only shadows of ``minstret(h)``
     - base core
   * - ``0x300``
     - ``mstatus``
     - M
     - [3] MIE, [7] MPIE, [12:11] MPP; [14:13] FS and [31] SD with the FPU; [17] MPRV with
       PMP
     - base core
   * - ``0x301``
     - ``misa``
     - M
     - ``0x4090_1124`` (MXL = 1; C, F, I, M, U, X); writes ignored
     - base core
   * - ``0x304``
     - ``mie``
     - M
     - [3] MSIE, [7] MTIE, [11] MEIE; other bits read 0
     - base core (bits 3, 7, 11 storage; MEIE the only one with an effect)
   * - ``0x305``
     - ``mtvec``
     - M
     - [31:2] BASE, [1:0] MODE (0 direct, 1 vectored)
     - base core
   * - ``0x306``
     - ``mcounteren``
     - M
     - [0] CY, [2] IR, [K] HPMK for K = 3 .. 2 + ``Cfg.hpm_counters``
     - base core
   * - ``0x310``
     - ``mstatush``
     - M
     - reads 0
     - base core
   * - ``0x340``
     - ``mscratch``
     - M
     - [31:0]
     - base core
   * - ``0x341``
     - ``mepc``
     - M
     - [31:1], bit 0 reads 0
     - base core
   * - ``0x342``
     - ``mcause``
     - M
     - [31] interrupt, [6:0] code
     - base core
   * - ``0x343``
     - ``mtval``
     - M
     - faulting address or instruction bits, else 0
     - base core
   * - ``0x344``
     - ``mip``
     - M
     - [11] MEIP (read only); other bits read 0
     - with the interrupt controller
   * - ``0x3A0`` ``0x3A1``
     - ``pmpcfg0`` ``pmpcfg1``
     - M
     - one byte per region: [0] R, [1] W, [2] X, [4:3] A, [7] L
     - with PMP
   * - ``0x3B0``-``0x3B7``
     - ``pmpaddr0``-``pmpaddr7``
     - M
     - address [33:2] of the region (bits [31:0] of the CSR)
     - with PMP
   * - ``0x7C0``
     - ``SHSTAT``
     - M
     - [3:0] DEPTH, [7:4] CAPACITY, [8] OVF, [9] REFILL, [10] HEXC, [15:12] XNEST,
       [23:16] SPILLED
     - with the shadow stack
   * - ``0xB00`` ``0xB80``
     - ``mcycle`` ``mcycleh``
     - M
     - 64-bit cycle counter
     - base core
   * - ``0xB02`` ``0xB82``
     - ``minstret`` ``minstreth``
     - M
     - 64-bit retired-instruction counter
     - base core
   * - ``0xF11``-``0xF14``
     - ``mvendorid`` ``marchid`` ``mimpid`` ``mhartid``
     - M
     - 0, 0, ``0x0001_0000``, 0
     - base core

In sensor-hub (4 PMP regions) ``pmpcfg1`` and ``pmpaddr4``-``pmpaddr7`` read 0 and ignore
writes.

Event counters
==============

``mhpmcounter3`` to ``mhpmcounter(2 + Cfg.hpm_counters)`` (8 in npu-control, 4 in
sensor-hub) are 64-bit counters, each with an event select ``mhpmeventK`` (``0x323`` + K - 3;
values of ``od_hpm_event_e``, other values count nothing) and an inhibit bit K in
``mcountinhibit`` (``0x320``; bits 0 and 2 inhibit ``mcycle`` and ``minstret``). Unimplemented
counters and selects read 0 and ignore writes. ``hpmcounterK(h)`` are the user read-only views,
readable in U mode when ``mcounteren`` bit K is set. A counter adds 1 in every cycle in which
its event occurs, one cycle after that cycle (the events are registered); no event of a
cycle in which the core is halted by the debugger counts (debug-unit chapter, "Instruction
injection"); a CSR write to a counter takes effect at W, and the counter continues from the
written value. Counter values are not predicted by the reference model (like ``mcycle``).

"D stalls" below means: E1 accepts (no E1 stall), D presents at least one instruction, and
the older D instruction does not issue. Each cycle counts in at most one of events 1 to 5 and
8, the first that applies in the order 8, 2, 3, 4, 1, 5.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Value
     - Event
     - Counts
   * - 1
     - ``HPM_FETCH_EMPTY``
     - cycles with no E1 stall in which D presents no instruction (fetch starvation, including
       the cycles after a redirect)
   * - 2
     - ``HPM_LOAD_USE``
     - cycles D stalls because an operand is the result of a load in E1
   * - 3
     - ``HPM_MUL_USE``
     - cycles D stalls because an operand is the result of a multiply or ACC.EXT in E1
   * - 4
     - ``HPM_OTHER_DEP``
     - cycles D stalls for any other reason of the scoreboard or the issue rules (FPU
       results in E1 or E2, CSR reads, flags, ``frm``, FENCE waiting for the store buffer)
   * - 5
     - ``HPM_PAIR_REFUSED``
     - cycles in which D presents two instructions and only the older issues
   * - 6
     - ``HPM_MISPREDICT``
     - redirects from E1 (mispredicts, LP.SETUP) and from D (refetch of a cut instruction):
       one per redirect; each costs the fixed penalty of the timing chapter
   * - 7
     - ``HPM_TCM_REFUSED``
     - cycles E1 stalls on a registered DTCM refusal
   * - 8
     - ``HPM_SB_FULL``
     - cycles D stalls because the older D instruction is a store and the store buffer has
       no free entry
   * - 9
     - ``HPM_DIV_BUSY``
     - cycles E1 stalls on DIV, DIVU, REM or REMU
   * - 10
     - ``HPM_FDIV_BUSY``
     - cycles E1 stalls on FDIV.S or FSQRT.S
   * - 11
     - ``HPM_REPLAY``
     - loads replayed from W: one per replay (no load replays in this release: the event
       never counts)
   * - 12
     - ``HPM_SERIAL_WAIT``
     - cycles E1 stalls for a load or store outside the DTCMs (in E2 or waiting at W) or a
       WFI waiting at W
   * - 13
     - ``HPM_FLUSH_W``
     - flushes from W (traps, interrupt entries, MRET, FENCE.I, refetching CSR and loop-unit
       instructions, the refetch of a MAC or FPU instruction paired behind an external
       access): one per flush; replays count as event 11
   * - 14
     - ``HPM_DUAL_RETIRE``
     - cycles in which two instructions retire

Trap causes
===========

Exceptions (``mcause[31]`` = 0), from ``od_exc_cause_e``:

.. list-table::
   :header-rows: 1
   :widths: 8 26 36 30

   * - Code
     - Name
     - Raised by
     - ``mtval``
   * - 0
     - ``EXC_INSTR_MISALIGNED``
     - never (C extension: every target is 2-aligned; JALR clears bit 0)
     - 
   * - 1
     - ``EXC_INSTR_ACCESS``
     - fetch outside the ITCM (until the BIU), PMP, AXI error on fetch
     - pc; pc + 2 when only the second half of a straddling instruction faults
   * - 2
     - ``EXC_ILLEGAL``
     - unknown encoding, reserved predicate 15, non-zero must-be-zero field, CSR rule,
       privilege, extension unit not yet built
     - instruction bits (16-bit encodings zero-extended)
   * - 3
     - ``EXC_BREAKPOINT``
     - EBREAK, C.EBREAK (unless the debug unit claims it)
     - 0
   * - 4
     - ``EXC_LOAD_MISALIGNED``
     - halfword load not 2-aligned, word load not 4-aligned (also FLW, PLW, PLH, PLXY),
       except a LH, LHU, LW, FLW, PLW, PLH or PLXY half whose bytes all lie in one DTCM (X or
       Y; for a PLXY half, the X half in the X DTCM, the Y half in the Y DTCM), which is
       performed at any alignment, also across an 8-byte row, and returns the bytes at its
       address; so a misaligned load traps when its first byte is in a DTCM and its last
       byte past that DTCM's end, when it is in the ITCM, the peripheral region or the AXI
       space, and when it is a PLXY half whose first byte is not in its own DTCM
     - address (PLXY: the faulting half's, X checked first)
   * - 5
     - ``EXC_LOAD_ACCESS``
     - PLXY X address not in X DTCM or Y address not in Y DTCM, PMP, AXI read error,
       U-mode peripheral access, peripheral load other than 32-bit or at an unmapped offset
     - address (PLXY: the faulting one; the DTCM range checks X first, the PMP checks Y
       first: X misaligned, X outside X DTCM, Y misaligned, Y outside Y DTCM, Y PMP, X PMP)
   * - 6
     - ``EXC_STORE_MISALIGNED``
     - halfword store not 2-aligned, word store not 4-aligned (also FSW, PSW, PSH), in every
       region
     - address
   * - 7
     - ``EXC_STORE_ACCESS``
     - PMP, U-mode peripheral access, peripheral store other than 32-bit
     - address
   * - 8
     - ``EXC_ECALL_U``
     - ECALL in U mode
     - 0
   * - 11
     - ``EXC_ECALL_M``
     - ECALL in M mode
     - 0
   * - 24
     - ``EXC_SHADOW_OVERFLOW``
     - interrupt entry with the shadow stack full (``mtval`` = 0); interrupt return with the
       shadow stack empty while frames are spilled (``mtval`` = 1)
     - 0 overflow, 1 refill
   * - 25
     - ``EXC_HWLOOP_SETUP``
     - illegal LP.SETUP; forbidden instruction at an active loop end; a 32-bit instruction
       of an active loop whose second halfword is ``LPENDk`` (``LPENDk`` inside the
       instruction, DSP extension chapter, hardware loops; a 32-bit last instruction that
       merely crosses two fetch lines executes)
     - 0; the instruction's pc when ``LPENDk`` is inside it

Within one instruction the priority is: instruction access fault, illegal instruction
(including ``EXC_HWLOOP_SETUP`` of a forbidden loop-end instruction), breakpoint / ECALL,
``EXC_HWLOOP_SETUP`` of LP.SETUP, misaligned, load/store access fault.

Interrupts (``mcause[31]`` = 1):

.. list-table::
   :header-rows: 1
   :widths: 12 22 26 40

   * - Code
     - Name
     - ``mie`` / ``mip`` bit
     - Source
   * - 3
     - ``IRQ_M_SOFT``
     - 3 (MSIE / MSIP)
     - not used: ``mip.MSIP`` reads 0; a software interrupt is a controller source raised
       through the controller register ``IC_SWI`` (cause 32 + source)
   * - 7
     - ``IRQ_M_TIMER``
     - 7 (MTIE / MTIP)
     - not used: the complex has no machine timer and ``mip.MTIP`` reads 0; a SoC timer is
       wired to an external source
   * - 32 + *i*
     - external source *i*, 0 <= *i* < ``Cfg.irq_sources``
     - 11 (MEIE / MEIP, summary)
     - ``irq_i[i]`` through the interrupt controller
   * - 96
     - interrupt-controller source 64 (``OD_IRQ_SRC_BUS_ERROR``)
     - 11 (MEIE / MEIP, summary)
     - the imprecise AXI store error from the BIU (``IC_BERR`` registers); mie bit 16 does
       not exist (reads 0)

Code 11 is not used as an entry cause; ``mip.MEIP`` reads 1 when an external source is
eligible. The base of the external causes (32) is not yet a named constant in the package.

Trap entry and return
=====================

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Event
     - Effect (taken at W, precise)
   * - exception
     - ``mepc`` = pc of the faulting instruction; ``mcause``; ``mtval``; ``MPIE`` = ``MIE``;
       ``MIE`` = 0; ``MPP`` = mode; mode = M; pc = ``mtvec.BASE``. The shadow stack is not
       used; hardware loops stay active.
   * - interrupt
     - ``mepc`` = the pc at which execution continues after the last committed instruction
       (``LPSTARTk`` after a loop end with count left); the shadow stack pushes a frame
       (previous ``mepc``, ``mcause``, ``MPIE``, ``MPP``, level, loop registers, flags,
       ``DSPSTAT``, accumulators); ``mcause`` = code with bit 31; ``MPIE`` = ``MIE``;
       ``MIE`` keeps its value on an entry from M mode and is set on an entry from U mode,
       so a higher-priority source can preempt; ``MPP`` = mode;
       mode = M; level = the source's effective priority; both hardware loops are made
       inactive and ``LBCTL.LOCK`` reads 0 (``LBCTL.NOFILL`` and the lines' lock bits are
       kept); pc = the source's ``SRC_VEC.HANDLER`` when its
       ``HWV`` bit is set, else ``mtvec.BASE`` (direct) or ``{mtvec.BASE[31:9], code[6:0],
       2'b00}`` (vectored: the table is 512-byte aligned). A CSR, FENCE, FENCE.I or
       loop-unit instruction in W does not delay the entry: it is taken before
       that instruction, which is replayed (``mepc`` = its pc). A higher request during an
       entry re-vectors it (trap unit page, late arrival).
   * - exception in an interrupt handler
     - as an exception; before it, when the running level is not 0 and no handler trap
       state is saved (``SAVED`` = 0), ``mepc``, ``mcause``, ``MPIE`` and ``MPP`` are
       copied to ``SH_SAVE`` and ``SAVED`` = 1; with ``SAVED`` = 1 already, ``XNEST`` + 1
       and no copy (nested exceptions as the privileged specification defines; at
       ``XNEST`` = 15 the exception is not counted and ``SHSTAT.XSAT`` is set). No
       interrupt is taken while ``SAVED`` = 1
   * - MRET, ``SAVED`` = 1
     - pc = ``mepc``; ``MIE`` = ``MPIE``; ``MPIE`` = 1; mode = ``MPP``; ``MPP`` = U. With
       ``XNEST`` > 0: ``XNEST`` - 1. With ``XNEST`` = 0: ``mepc``, ``mcause``, ``MPIE`` and
       ``MPP`` are then reloaded from ``SH_SAVE``, ``SAVED`` = 0 (the overflow and refill
       exceptions use the same save)
   * - MRET, ``SAVED`` = 0, thread mode
     - pc = ``mepc``; ``MIE`` = ``MPIE``; ``MPIE`` = 1; mode = ``MPP``; ``MPP`` = U
   * - MRET, ``SAVED`` = 0, in a handler
     - as above, and the shadow stack pops the frame, restoring everything it saved; or,
       when an eligible source outranks the level being returned to, tail-chains into it
       (interrupt-return details in the trap unit page). ``mcause`` is not consulted: the
       trap unit's state decides

FP state
========

``mstatus.FS`` follows the privileged specification (section on the extension context
status in ``mstatus``). The FP state is ``f0``..``f31`` and ``fcsr`` (``fflags``, ``frm``).

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Item
     - Rule
   * - encoding
     - FS = 0 Off, 1 Initial, 2 Clean, 3 Dirty; ``SD`` (``mstatus[31]``, read-only) = 1
       exactly when FS = 3. FS is written by CSR writes of ``mstatus`` with any of the four
       values (no write is refused)
   * - reset
     - FS = 0 (Off); the start-up code writes Initial before the first FP instruction
   * - FS = 0
     - every F instruction (FLW, FSW, the FP arithmetic, conversion, move, compare and
       classify instructions, C.FLW, C.FSW, C.FLWSP, C.FSWSP) raises the illegal-instruction
       exception (``mtval`` = the instruction bits), and every CSR instruction on
       ``fflags``, ``frm`` or ``fcsr`` is illegal, read or write. The F instructions are
       checked in D with the FS of the issue cycle, the CSR instructions at W with the other
       CSR rules; a CSR write of ``mstatus`` that turns FS from 0 to another value or back
       refetches the instructions after it, so the next instruction sees the new FS
   * - Dirty
     - FS becomes 3 at the end of the W cycle of every instruction that retires and writes
       FP state: an FP register write (FLW, C.FLW, C.FLWSP, every FP instruction with an FP
       destination, FMV.W.X, FCVT.S.W(U)), a non-zero flag accrual into ``fflags``, and a
       CSR write of ``fflags``, ``frm`` or ``fcsr``. FSW, FP compares, FCLASS, FMV.X.W and
       FCVT.W(U).S that raise no flag leave FS unchanged. An instruction that traps changes
       nothing. A CSR write of ``mstatus`` in the same cycle sets FS to the written value
   * - Initial, Clean
     - behave as Dirty for execution; only software writes Clean
   * - traps and the shadow stack
     - an exception or an interrupt entry and MRET leave FS unchanged. The shadow-stack frame
       holds no FP state: neither ``f`` registers nor ``fcsr`` nor FS. A handler that uses
       FP instructions saves and restores the FP registers and ``fcsr`` it changes; it may
       read FS to skip the save when FS is not 3 in the interrupted context, and restores
       FS by writing ``mstatus`` before its MRET
   * - status in this release
     - built as above (``od_csr`` holds FS and SD and sets Dirty at W; the decoders raise
       the illegal-instruction exception for F instructions with FS = 0); ``sw/crt0.S`` and
       every program with its own start-up code that uses the FPU write FS = Initial
