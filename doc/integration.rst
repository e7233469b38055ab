===========
Integration
===========

Top level
=========

``od_top`` (``rtl/top/od_top.sv``) takes ``Cfg`` and the six bus structs as parameters;
``od_top_sensor_hub`` fixes ``Cfg = OD_CFG_SENSOR_HUB`` with the same ports, for tools that
cannot override a struct parameter. Every port is connected and used in this release.

Ports
-----

Timing class: *sync* is synchronous to the clock of its domain (input and output delays in
``syn/od_top.sdc``); *quasi-static* must be stable for the whole time stated; *async* is
synchronized inside. Reset value: the value while the domain's synchronized reset is
asserted (every output comes from a register or from reset-state logic, and none is unknown
in reset).

.. list-table::
   :header-rows: 1
   :widths: 22 7 18 13 40

   * - Port
     - Dir
     - Type
     - Class; reset value
     - Function
   * - ``clk_i``
     - in
     - logic
     - clock
     - core and AXI clock, 400 MHz
   * - ``rst_ni``
     - in
     - logic
     - async
     - core-domain reset, active low: asserted asynchronously, released through
       ``od_reset_sync`` (two ``clk_i`` edges)
   * - ``dbg_clk_i``
     - in
     - logic
     - clock
     - debug (APB) clock, 100 MHz
   * - ``dbg_rst_ni``
     - in
     - logic
     - async
     - debug-domain reset, active low, released through ``od_reset_sync`` in ``dbg_clk_i``
   * - ``boot_addr_i``
     - in
     - [31:0]
     - quasi-static
     - first fetch address; stable from before ``fetch_enable_i`` rises until the first
       fetch has been requested (and across every later core reset), bit 0 ignored
   * - ``fetch_enable_i``
     - in
     - logic
     - sync, ``clk_i``
     - registered at the boundary, one cycle at boot: the first fetch, at ``boot_addr_i``,
       follows the register's first high output; keep it high (fetch stops while it is
       low, unless a debugger resume started it)
   * - ``axi_mst_req_o`` / ``axi_mst_resp_i``
     - out / in
     - ``od_axi_mst_req_t`` / ``_resp_t``
     - sync, ``clk_i``; every VALID and READY 0
     - AXI4 master, 64-bit data, 2-bit ID (below)
   * - ``axi_slv_req_i`` / ``axi_slv_resp_o``
     - in / out
     - ``od_axi_slv_req_t`` / ``_resp_t``
     - sync, ``clk_i``; every VALID and READY 0
     - AXI4 slave into the TCMs, 64-bit data, 4-bit ID (below)
   * - ``apb_req_i`` / ``apb_resp_o``
     - in / out
     - ``od_apb_req_t`` / ``_resp_t``
     - sync, ``dbg_clk_i``; PREADY 0
     - APB debug slave, 16-bit address, 32-bit data
   * - ``irq_i``
     - in
     - [``Cfg.irq_sources``-1:0]
     - async
     - interrupt sources, one ``od_sync`` each (interrupt wiring, below)
   * - ``core_halted_o``
     - out
     - logic
     - sync, ``clk_i``; 0
     - halted by the debug unit
   * - ``core_sleeping_o``
     - out
     - logic
     - sync, ``clk_i``; 0
     - waiting in WFI
   * - ``bus_error_o``
     - out
     - logic
     - sync, ``clk_i``; 0
     - imprecise store bus error seen: set in the second cycle after a B response with
       SLVERR or DECERR, held until reset. A sticky copy of the bus interface unit's
       one-cycle bus-error event, which is interrupt-controller source 64
   * - ``rvfi_o``
     - out
     - ``od_rvfi_t`` [2]
     - sync, ``clk_i``; valid 0
     - retirement, program order, ``rvfi_o[0]`` older; registered (reports the instructions
       that left W in the previous cycle). For verification; leave unconnected in an SoC

AXI master port
---------------

Instruction fetch outside the ITCM, loads and stores outside the TCMs and the core-local
peripheral region, and the debugger's memory accesses outside the TCMs (bus interface unit,
its unit page). Single-beat transfers; up to ``Cfg.axi_max_reads`` reads and
``Cfg.axi_max_writes`` writes outstanding (4 and 4 at npu-control, 2 and 2 at sensor-hub).
AxPROT = {instruction, non-secure 0, privileged}: AxPROT[2] is 1 for a fetch, AxPROT[0] is 1
for an access in M mode (the debugger's accesses are privileged data accesses); AxPROT[1] is
0 on every access (the core has no secure state; an SoC that needs secure accesses sets it in
its interconnect). AxCACHE ``0b0000`` in the device regions (``0x4000_0000`` to
``0x7FFF_FFFF``, ``0xA000_0000`` to ``0xFFFF_FFFF``), else ``0b0010`` (reads) or ``0b0011``
(writes). AxLOCK 0: the core issues no exclusive accesses (no A extension). A load answered
SLVERR or DECERR is a precise load access fault; a store answered so raises the imprecise
bus-error interrupt (source 64) and ``bus_error_o``.

AXI slave port
--------------

Into the ITCM, X DTCM and Y DTCM (AXI slave unit page): INCR, WRAP and FIXED bursts, narrow
transfers and strobes, up to ``Cfg.slv_max_ids`` read and as many write transactions
accepted (4 in both shipped configurations), responses in acceptance order per direction.
The slave never waits on the master port.

- Reset rule: AR, AW and W READY are 0 while the slave's reset is asserted and in the first
  cycle after it. The slave runs on ``rst_ni`` synchronized (released two ``clk_i`` edges
  after ``rst_ni`` rises) and raises READY one edge later, so a master on the SoC's reset
  that raises VALID from the first edge after ``rst_ni`` rises (the earliest the AMBA AXI
  protocol specification, "Reset", allows) keeps it until the fourth edge; no handshake
  completes in reset. When ``rst_ni`` is asserted while the master is not in reset, every
  transaction in flight is lost: the master must be reset with the slave, or stop issuing
  and drain first.
- Refused bursts: every burst the protocol forbids answers SLVERR on every beat (read, data
  0) or on B (write, after all its W beats) and writes nothing: INCR across a 4 KB boundary,
  WRAP of a length other than 2, 4, 8 or 16 or from an address not aligned to the transfer
  size, FIXED of more than 16 beats, AxSIZE wider than 8 bytes, the reserved burst type.
- Out of range: a burst whose first address is in none of the three TCMs answers SLVERR on
  every beat (DECERR is not used).
- Exclusive accesses: not supported. AxLOCK is ignored: an exclusive read is served as a
  normal read and answers OKAY (never EXOKAY), which tells the master that the slave has no
  exclusive monitor (AMBA AXI protocol specification, "Exclusive accesses"); an exclusive
  write is performed as a normal write and answers OKAY. Software must not rely on exclusive
  accesses into the TCMs.
- AxPROT, AxCACHE, AxQOS, AxREGION and the user signals are ignored: every access has the
  same rights (the PMP checks the core's accesses only).
- Latency: AR handshake to the first R beat 4 cycles, last W beat to B valid 2 cycles, when
  the bank is free; a beat's TCM request is granted within 30 cycles in the worst case
  (timing chapter, "AXI slave traffic").

Memory map
----------

.. list-table::
   :header-rows: 1
   :widths: 30 22 24 24

   * - Region
     - Address (npu-control; sensor-hub)
     - From the AXI slave port
     - From the core (and the debugger)
   * - ITCM
     - ``0x8000_0000``, 64 KB; 8 KB
     - read and write
     - fetch, loads and stores (performed at W)
   * - X DTCM
     - ``0x8010_0000``, 64 KB; 4 KB
     - read and write
     - loads and stores
   * - Y DTCM
     - ``0x8020_0000``, 64 KB; 4 KB
     - read and write
     - loads and stores
   * - core-local peripheral region (interrupt controller)
     - ``0x8030_0000``, 64 KB
     - SLVERR
     - loads and stores (the debugger: PSLVERR)
   * - the rest of each TCM's address window and everything else
     - any other address
     - SLVERR
     - the AXI master port (fetch, loads, stores, the debugger's accesses)

Debug port
----------

``apb_req_i``/``apb_resp_o`` reach the debug unit (register map and timing in the debug-unit
chapter): halt, resume and single step, breakpoints, GPR and resume-pc access, memory
access to the ITCM, the X and Y DTCMs and AXI, and loop-buffer inspection. ``core_halted_o``
is high while the core is halted by the debug unit. The debugger must drive PPROT = ``0b001``
or ``0b101`` (secure, privileged): any other PPROT answers PSLVERR on every register but
``DBG_ID``, ``DBG_STATUS`` and ``DBG_COUNT``. The debugger's memory accesses share each TCM's
slave port with the AXI slave by round robin (each waits for at most one access of the
other), and reach every other address, except the core-local peripheral region, through the
bus interface unit's data port as privileged data accesses on the AXI master; a memory access
that gets no answer within 1024 ``clk_i`` cycles answers PSLVERR and does not hold later
accesses. Watchpoints, the EBREAK halt and register access to every space (through an
instruction injected into the halted core) are in the debug-unit chapter, whose status says
what this release builds.

Halting out of reset: hold ``fetch_enable_i`` low; the debugger halts the idle core
(``DBG_CTRL.HALT_REQ``: halted pc the boot address), loads code through ``DBG_ACMD`` memory
writes into the ITCM, writes ``DBG_DPC`` and resumes; the resume starts fetch at ``DBG_DPC``
whatever ``fetch_enable_i`` (until the next core reset). Alternatively ``DBG_CTRL.HALT_ON_RESET``
(kept through core resets, cleared by ``dbg_rst_ni``) halts the core before its first
instruction each time ``rst_ni`` is released.

Clocks
======

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Clock
     - Frequency
     - Domain
   * - ``clk_i``
     - 400 MHz
     - core, TCMs, interrupt controller, AXI master and slave ports (synchronous to the
       SoC's AXI clock), the core side of the debug unit
   * - ``dbg_clk_i``
     - 100 MHz
     - APB port and the APB side of the debug unit

The two clocks are asynchronous. Clock gating cells, where used, are ``od_clk_gate``.
Synthesis constraints are in ``syn/od_top.sdc``; every port has an input or output delay, and
the crossings below are the only paths between the domains. Setup: the SoC side of a port
takes 30% of its clock's period (maximum input and output delay). Hold: the hold budget is
25 ps at the fast corner: an output of the core complex changes no earlier than 25 ps after
its clock edge (minimum output delay of the 50 ps clock uncertainty less 25 ps, so the
uncertainty is counted once, on the receiving side), and an input is timed for hold with the
SoC's signal changing 25 ps after the edge (minimum input delay 25 ps). The SoC's side of each
port must meet the same budget.

Resets
======

Both resets are active low, asserted asynchronously and deasserted synchronously through
``od_reset_sync`` in their own domain: the core domain leaves reset on the second ``clk_i``
edge after ``rst_ni`` rises, the debug domain on the second ``dbg_clk_i`` edge after
``dbg_rst_ni`` rises. Every control register resets; datapath registers and RAM contents do
not (the TCMs keep their contents through a reset). The outputs' values in reset are in the
port table. The two domains may be reset independently: each reset acts asynchronously on its
own domain only and reaches the other through the debug unit's crossing clear, as a
synchronous clear at that domain's clock edges (debug-unit chapter, "Clock-domain crossing and
resets"); the debug unit answers APB accesses
with PSLVERR while the core domain is in reset. After ``rst_ni`` rises, the core waits for
``fetch_enable_i``; the AXI slave port takes its first handshake on the fourth ``clk_i`` edge
(AXI slave port, reset rule). A reset of the core domain loses every AXI transaction in
flight on both ports: reset the SoC's masters and slaves on those ports with it.

Clock-domain crossings
======================

.. list-table::
   :header-rows: 1
   :widths: 30 24 46

   * - Crossing
     - Cell
     - Protocol
   * - APB access, debug to core
     - ``od_handshake_cdc``
     - one access at a time; the request word (address, data, write) held stable until
       acknowledged; ``pready`` low meanwhile
   * - APB response, core to debug
     - ``od_handshake_cdc``
     - read data and error, same protocol
   * - debug status (halted, cause, counts)
     - ``od_handshake_cdc``
     - the response crossing above, also sent whenever the status changes; halt, resume
       and step are commands on the request crossing
   * - debug crossing clear
     - ``od_reset_cdc`` (an ``od_reset_clear_sync`` per domain)
     - each domain's reset brought into the other as a synchronous clear; both sides of the
       debug handshakes cleared after either reset until each has seen the other cleared: APB
       accesses answer PSLVERR from the second or third debug cycle after ``rst_ni`` falls
       until at most 7 debug cycles after the later reset rises
   * - ``irq_i`` into ``clk_i``
     - ``od_sync`` per source
     - level; an edge-configured source must stay high for at least two ``clk_i`` cycles
   * - resets
     - ``od_reset_sync``
     - asynchronous assertion, synchronous deassertion

The multi-bit data of a handshake crossing has no synchronizer. The SDC constrains each
crossing on its own (``syn/od_cdc.tcl``, sourced by both SDC files): each data word and its
tag, request toggle and acknowledge toggle, the ``HALT_ON_RESET`` level and the levels of the
crossing clear, to one destination period on
the data path (``set_max_delay -ignore_clock_latency``, no hold check), the inputs of the
reset synchronizers (also each reset's path into the capture stage that brings it into the
other clock) as false paths; any other path between the clocks is timed as a path of
one clock and shows as a violation. An integrator's SDC must keep these constraints (or the
equivalent of the SoC's tools). Interrupt latency figures start at the synchronized request
(after ``od_sync``).

Boot sequence
=============

#. Hold ``rst_ni`` and ``dbg_rst_ni`` low; drive ``boot_addr_i`` (normally ``0x8000_0000``,
   the ITCM base) and ``fetch_enable_i`` = 0.
#. Release the resets. The core stays idle; the AXI slave port takes handshakes from the
   fourth ``clk_i`` edge after ``rst_ni`` rises.
#. Load the program through the AXI slave port: ``.text`` into the ITCM, data into X DTCM
   and ``.ydata`` into Y DTCM (INCR bursts, 64-bit beats). Wait for every B response.
#. Drive ``fetch_enable_i`` = 1 (registered at the boundary, one cycle at boot). The first
   fetch, at ``boot_addr_i``, follows in M mode with ``mstatus.MIE`` = 0 and ``mtvec`` = 0.
#. The start-up code (``sw/crt0.S``) sets ``mtvec``, ``sp``, ``gp``, clears ``.bss`` and calls
   ``main``.

With the behavioural RAM model a testbench may load the TCMs through the backdoor instead,
while reset holds the core: the array ``mem_q`` of each ``od_ram_1p``, where bank b word w
holds the TCM's 64-bit word w x banks + b (``u_itcm.gen_bank[b].u_ram.mem_q`` and the same for
``u_xdtcm`` and ``u_ydtcm``). The ASAP7 macro mapping has no backdoor.

Interrupt wiring
================

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Rule
   * - sources
     - ``irq_i[i]``, i < ``Cfg.irq_sources`` (64 or 16), each level high or rising edge
       (``SRC_CFG.EDGE``); asynchronous inputs, synchronized inside
   * - level sources
     - the device holds the line until the handler clears the cause
   * - edge sources
     - a rising edge sets the pending bit; entry to the handler clears it
   * - timer
     - no machine timer inside the complex: connect the SoC timer to an external source
   * - bus error
     - interrupt-controller source 64 (``OD_IRQ_SRC_BUS_ERROR``, mcause ``0x8000_0060``),
       always present whatever ``Cfg.irq_sources``; also visible on ``bus_error_o``
   * - entry cause
     - ``mcause`` = ``0x8000_0000`` + 32 + i for source i

Configuration
=============

One parameter ``Cfg`` of type ``od_pkg::od_cfg_t`` sets every size. The two shipped constants:

.. list-table::
   :header-rows: 1
   :widths: 22 40 19 19

   * - Field
     - Meaning
     - ``OD_CFG_NPU_CONTROL``
     - ``OD_CFG_SENSOR_HUB``
   * - ``boot_addr_default``
     - reset value used when ``boot_addr_i`` is not driven
     - ``0x8000_0000``
     - ``0x8000_0000``
   * - ``itcm_base``, ``itcm_bytes``
     - ITCM base and size (power of two, base aligned)
     - ``0x8000_0000``, 64 KB
     - ``0x8000_0000``, 8 KB
   * - ``xdtcm_base``, ``xdtcm_bytes``
     - X DTCM
     - ``0x8010_0000``, 64 KB
     - ``0x8010_0000``, 4 KB
   * - ``ydtcm_base``, ``ydtcm_bytes``
     - Y DTCM
     - ``0x8020_0000``, 64 KB
     - ``0x8020_0000``, 4 KB
   * - ``periph_base``
     - core-local peripheral region
     - ``0x8030_0000``
     - ``0x8030_0000``
   * - ``tcm_banks``
     - banks per TCM, interleaved on 64-bit words
     - 2
     - 2
   * - ``fq_lines``
     - fetch-queue lines
     - 4
     - 4
   * - ``lb_lines``, ``lb_ways``
     - loop-buffer lines and ways
     - 32, 4
     - 8, 2
   * - ``btb_entries``
     - branch target buffer entries
     - 64
     - 8
   * - ``bht_entries``
     - bimodal counters
     - 512
     - 64
   * - ``ras_depth``
     - return-stack entries
     - 4
     - 2
   * - ``sb_entries``
     - store-buffer entries
     - 4
     - 4
   * - ``irq_sources``
     - external interrupt sources (1..64)
     - 64
     - 16
   * - ``shadow_depth``
     - shadow-stack frames
     - 4
     - 2
   * - ``pmp_regions``
     - PMP regions
     - 8
     - 4
   * - ``dbg_breakpoints``, ``dbg_watchpoints``
     - debug comparators
     - 4, 2
     - 2, 1
   * - ``axi_max_reads``, ``axi_max_writes``
     - AXI master outstanding transactions
     - 4, 4
     - 2, 2
   * - ``slv_max_ids``
     - AXI slave transactions outstanding
     - 4
     - 4
   * - ``slv_starve_limit``
     - refused cycles before the slave is granted a bank
     - 8
     - 8
   * - ``hpm_counters``
     - event counters ``mhpmcounter3`` and up
     - 8
     - 4
   * - ``wq_entries``
     - write queue of stores outside the DTCMs (AXI master port, ITCM)
     - 4
     - 2
   * - ``bus_timeout``
     - reset value of the data-read timeout (``BUSTO``), in cycles
     - 1024
     - 1024
   * - ``tcm_ecc``
     - SECDED check bits on every 32-bit TCM lane (1) or check bits written as zeros (0);
       next release, 0 in both shipped configurations in this release
     - 0
     - 0
   * - ``icache_bytes``, ``icache_ways``
     - instruction cache on the AXI fetch path (0 bytes: none); next release, not built in
       this release
     - 16 KB, 2
     - 0, 2
   * - ``trace_buf_entries``
     - on-chip trace buffer of ``od_trace``, 64-bit entries (a power of two, at least 2);
       the unit is built (``rtl/trace``) but not yet instantiated in the top levels
     - 512
     - 128

Parameters are checked at elaboration; an illegal value stops elaboration with a fatal
error.

File lists
==========

``rtl/od_top.f`` lists every source in dependency order, with paths from the repository root
and ``+incdir+rtl/pkg``: the packages (``od_pkg.sv``, ``od_bus_pkg.sv``), then
``rtl/common/od_common.f`` (RAM, clock-gate and synchronizer wrappers, FIFOs, arbiters),
then one ``.f`` per unit (TCM, fetch, align, core, and later units), then ``od_top.sv`` and
``od_top_sensor_hub.sv``. Define ``OD_ASSERT_ON`` to compile the assertions (simulation and
lint).

Tightly coupled memories
========================

Each ``od_tcm`` arbitrates its banks from flops only. The core's side drives
``core_claim_i`` (the banks it may request this cycle, from its flops, a superset of the
bank it requests) and reads ``core_refuse_o`` (a flop per bank: a refused cycle, either the
slave's forced slot or the write cycle of a sub-word read-merge-write, in which a core
request to that bank is refused). A core that honours ``core_refuse_o`` never sees
``gnt`` = 0 and sets ``CoreHonoursRefuse`` = 1 so that an assertion checks it. In this
release ``od_top`` sets ``CoreHonoursRefuse`` = 1 for the X and Y DTCMs (the load-store unit
reads ``core_refuse_o``) and 0 for the ITCM (fetch and the ITCM data access hold a refused
request on ``gnt``).
``Cfg.slv_starve_limit`` must be at least 3 (elaboration check: with less, the refused
cycles of the X and Y DTCMs can refuse a dual X/Y load in every cycle). Each 64-bit TCM word
carries 14 check bits, written as zeros and reserved for SECDED; the RAM contents are not
initialized by hardware.

RAM technology wrapper
======================

Every RAM is an ``od_ram_1p`` (one port) or ``od_ram_2p`` (one read, one write port):
synchronous, read data in the next cycle and only then (unknown in every other cycle), no
reset of the contents. ``od_ram_1p`` words are lanes, each with its check bits, written whole
(the platform's macros have no write mask; a sub-lane write is a read-merge-write of the
user, as in ``od_tcm``). The rest of the design never names a library cell. The behavioural
model is used for simulation and for lint. Defining ``OD_TECH_ASAP7`` selects the ASAP7
mapping, which chooses the macros by depth: ``fakeram7_2048x39`` for the 64 KB TCMs,
``fakeram7_256x32`` for the data and ``fakeram_512x8`` for the check bits of the smaller
ones. ``syn/flow.mk`` defines it and lists the three macros' LEF and Liberty views; the
macros' simulation models are ``rtl/common/tech/od_tech_asap7.f``, for simulation only. With
the mapping the TCMs have no backdoor: load programs through the AXI slave port.

Synthesis and layout
====================

``make synth`` (``CONFIG=npu-control``, the default, or ``CONFIG=sensor-hub``: ``od_top`` or
``od_top_sensor_hub``) synthesizes one configuration with the stock OpenROAD flow on ASAP7
(``syn/flow.mk``, ``syn/od_top.sdc``) and times it at the slow corner before placement, with
the layout's clock uncertainty (50 ps), port driving cell (``BUFx2_ASAP7_75t_R``) and port
load (3 fF).

``make pnr`` lays out the sensor-hub configuration. Its synthesis gives about 203,000 cells,
past what one layout routes in 24 GB of memory, so the flow takes it unit by unit, each unit
elaborated with ``Cfg = OD_CFG_SENSOR_HUB`` as ``od_top`` instantiates it, all from one flow
configuration (``syn/pnr.mk``, given the unit's module, file lists and parameters by the
Makefile) and one SDC (``syn/pnr.sdc``). Sizes from a hierarchical synthesis of
``od_top_sensor_hub``:

.. list-table::
   :header-rows: 1
   :widths: 40 16 44

   * - Unit
     - Cells
     - Layout
   * - ``od_tcm`` (ITCM 8 KB; X and Y DTCM 4 KB)
     - 940 each; 12 macros (ITCM), 8 (each DTCM)
     - ITCM and X DTCM; the Y DTCM differs from the X DTCM only in its base address
   * - ``od_axi_slave``, ``od_biu``, ``od_irq_ctrl``, ``od_debug``
     - 5,200; 2,200; 9,400; 4,300
     - each a unit
   * - ``od_fetch``, ``od_align``
     - 9,400; 11,500
     - each a unit
   * - ``od_core``
     - 157,000
     - its parts, each a unit: AGU, integer and FP register files, DSP pipe, FPU, commit
       (trap unit, CSRs, shadow stack), hardware loops, multiplier, load-store unit,
       retirement, PMP, ALU and decoder (each once, of two), issue, divider, forwarding,
       flag pipe, branch unit, debug control
   * - ``od_top``'s own logic (reset synchronizers, TCM arbiters)
     - 930
     - not laid out
   * - ``od_core``'s own pipeline registers and selects
     - 13,800
     - not laid out

The SDC gives every port of a unit a maximum delay of 30% of its clock's period: the share of
a unit-to-unit path that the other unit and the top-level wiring take, the same share that
``od_top.sdc`` gives the SoC side. For hold, every port has the 25 ps hold budget of
``od_top.sdc`` (minimum input delay 25 ps; minimum output delay 25 ps, the clock uncertainty
less the budget): each unit's outputs change no earlier than 25 ps after the edge and each
unit's inputs are timed with that arrival, so the two halves of a path between two units
laid out separately, such as the core's E1 address into the TCM macros, compose into its hold
check, with the top-level wiring adding delay only. Port delays refer to the clock edge at the
unit's registers (the top-level clock tree balances the registers of all units): they are
given against virtual clocks whose latency ``syn/pnr_io_latency.tcl`` sets, after the unit's
clock tree is built, to the mean of the smallest and largest register clock latency (the
slow corner's for the late edge, the fast corner's for the early one); the step's setup and
hold repair runs after that. A port's hold check at the fast corner therefore takes the slow
corner's latency for its capture edge, which makes the output hold checks pessimistic by the
difference of the two trees. Ports are driven by a ``BUFx2`` cell and loaded with 3 fF;
the clocks carry 50 ps of uncertainty. The resets of a unit come from ``od_reset_sync`` and are
timed (recovery and removal), except the paths into the debug unit's crossing-reset
synchronizers, which are false; the interrupt sources go to ``od_sync`` first and their paths
are false. The clock-domain crossings of the debug unit have one constraint each
(``syn/od_cdc.tcl``, as in ``od_top.sdc``).

Each TCM bank is a set of macros, per 32-bit lane: at sensor-hub two ``fakeram7_256x32``
(data) and one ``fakeram_512x8`` (check bits) in each 4 KB bank of the 8 KB ITCM (12 macros),
one of each in each 2 KB bank of a 4 KB DTCM (8 macros); at npu-control two
``fakeram7_2048x39`` in each 32 KB bank (8 per TCM, 24 in all). The macros are
placed on a fixed grid (``syn/pnr_macros.tcl``) with the platform's halo and on the pitch of
the platform's M5 power straps, so that every macro's power pins meet a strap. Units with
macros use a 7% core utilisation, the others 40% (the issue unit 25%, for its pins).

Every unit is routed and then timed after extraction at the slow (WC) and fast (BC) corners.
``syn/pnr_report.py`` prints, per unit, cells, area, utilisation, worst setup and hold slack
at each corner, router DRC violations and unrouted nets from the flow's reports (the per-corner
slack and the unrouted nets are written by ``syn/pnr_corners.tcl`` after the final report); it
fails on a missing report and on any negative slack, violation or unrouted net. The fakeram
Liberty views are characterized at the typical corner only and are used unchanged at both
corners, which is optimistic for paths through a macro.

``make gates`` synthesizes ``od_top_sensor_hub`` with the same configuration, its hierarchy kept
(a flat synthesis of the whole configuration takes over 40 minutes), and runs the netlist in
Icarus with the platform's RVT cell models and a model of ``fakeram_512x8`` of
``dv/gates``, which reads and writes the test bench's image of the three TCMs. Every flop
starts unknown; the program (``GATES_PROG``, default ``alu_reg``) runs from reset to its
tohost pass, and every control output of ``od_top_sensor_hub`` (AXI valid and ready, APB
ready and error, status outputs, retirement valid) must be 0 or 1 in each cycle after reset.
Memory the program does not cover reads as zero.

Results of ``make pnr``: the README's table of the units laid out on this release's RTL
(sensor-hub, ASAP7, routed and extracted; slack in ps; WC slow, BC fast corner):

.. list-table::
   :header-rows: 1
   :widths: 22 8 7 9 7 8 8 8 8 6 9

   * - Unit
     - Cells
     - Macros
     - Area um2
     - Util %
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted
   * - itcm (``od_tcm``, 8 KB ITCM)
     - 12,167
     - 12
     - 4,140.8
     - 7.6
     - 394.5
     - 81.0
     - 708.0
     - -1.1
     - 0
     - 0
   * - dtcm (``od_tcm``, 4 KB, once for the X and Y DTCMs)
     - 8,949
     - 8
     - 2,621.0
     - 7.7
     - 429.8
     - 78.1
     - 718.0
     - -4.7
     - 0
     - 0
   * - fpu (``od_fpu``)
     - 11,522
     - 0
     - 1,345.0
     - 40.9
     - 70.5
     - 73.9
     - 770.8
     - 9.9
     - 0
     - 0
   * - decoder (``od_decoder``)
     - 1,359
     - 0
     - 121.2
     - 41.2
     - 27.3
     - 1459.7
     - 528.9
     - 1454.6
     - 0
     - 0
   * - irq_ctrl (``od_irq_ctrl``)
     - 16,182
     - 0
     - 1,958.9
     - 45.1
     - 470.4
     - 74.3
     - 818.7
     - 6.8
     - 0
     - 0
   * - issue (``od_issue``)
     - 2,833
     - 0
     - 254.0
     - 28.6
     - 99.5
     - 1536.5
     - 561.3
     - 1491.2
     - 0
     - 0

The other units have not been laid out on this release's RTL (README, known issues); the
hold misses of the two TCMs at the fast corner are listed there.
