===================
Bus interface unit
===================

Status: built, unit-tested and connected in ``od_top``: instruction fetch outside the ITCM
and loads and stores outside the TCMs and the peripheral region go through it. Fetch from
the X or Y DTCM or the peripheral region still faults; data accesses to the ITCM never reach
the unit (``od_top`` steers them to the ITCM). The
differences between this release and the protocol below are listed under "Integration in
this release".

Function
========

AXI4 master, 64-bit data, ``AXI_MST_ID_W`` = 2 ID bits, for instruction fetch, loads and
stores outside the TCMs and the peripheral region.

Protocol
========

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Traffic
     - Rule
   * - fetch
     - single-beat 64-bit reads, ARID 0, AxPROT[2] = 1; up to ``Cfg.axi_max_reads`` line
       reads outstanding to fill the fetch queue sequentially; lines of a flushed path are
       discarded when they return; SLVERR or DECERR marks the line faulting (instruction
       access fault when an instruction from it reaches W). ``ifetch_flush_i``: every fetch
       read granted before the flush cycle is counted into a registered discard counter and
       its response dropped (the next fetch R beats, which return in grant order); a fetch
       read granted in the flush cycle itself belongs to the new path and is delivered
   * - load
     - single-beat read of the addressed bytes, ARID 1; the request comes from the core's E2
       or W registers (``od_ext_access``) and the grant is formed from the request and the
       unit's flops only; the response is presented one cycle after the R handshake and the
       core loads it into its W register. SLVERR or DECERR is a precise load access fault.
       Data-read timeout: a data read without its R beat ``busto_i`` cycles (the ``BUSTO``
       CSR) after its grant ends with a response with ``err`` in the next cycle;
       ``data_abandon_i`` (a flop of the core: an interrupt entry or a halt abandoned a load
       from memory) ends the outstanding data read the same way (the core ignores that
       response). An ended read gives back its read credit; its R beat, when it comes, is
       dropped (``ddisc_q`` counts the data beats to drop: one ID, responses in order, so
       the next load's beat is told apart by its order)
   * - store
     - stores drain from the core's write queue as single-beat writes, AWID 1, with WSTRB;
       up to ``Cfg.axi_max_writes`` outstanding; a B response with SLVERR or DECERR gives
       one bus-error event (below), which the interrupt controller takes as its internal
       source 64 (imprecise; mcause 96)
   * - bus-error event
     - ``bus_err_o``: a one-cycle pulse in the cycle after each B handshake with SLVERR or
       DECERR (one pulse per failing write, never merged: at most one B arrives per cycle),
       with ``bus_err_addr_o`` the failing write's AXI address (its first enabled byte, or
       the double word for an 8-byte or irregular access) in that cycle only. The unit keeps
       no flag: the interrupt controller holds the write-1-to-clear status with the first
       failing address
   * - ordering
     - a data read from device memory is not granted while a write to device memory waits
       for its B, a data read from memory not while a write to its 8-byte granule does (a
       ring of the outstanding writes' granules and attributes, in AW order); a write is not
       granted while a live data read waits for its R beat (the core's stores never overtake
       its loads). Fetch and data reads share AR: the data read wins unless fetch lost the
       last conflict (``fetch_prio_q``), so the data grant does not depend on fetch's request.
       FENCE waits for all B responses and for the core's write queue
   * - attributes
     - AxPROT[0] = 1 for an access made in machine mode (the request's ``priv_m``), 0 in
       user mode; AxPROT[1] = 0 (secure); AxPROT[2] = 1 for a fetch, 0 for a load or store.
       AxCACHE from the region's memory attribute (``od_axi_device`` of address bits
       [31:29]): in a device region (``0x4000_0000`` to ``0x7FFF_FFFF`` and ``0xA000_0000``
       to ``0xFFFF_FFFF``) ``0b0000`` (device, non-bufferable, non-modifiable), so that the
       response, and an error, comes from the device itself; elsewhere (memory) ``0b0010``
       (modifiable) for loads and fetch and ``0b0011`` (modifiable, bufferable) for stores.
       AxLEN = 0; AxBURST = INCR; AxSIZE from the access

Interrupt latency does not cover an issued AXI load from device memory (timing chapter); an
issued load from memory is abandoned by an entry.

Integration in this release
===========================

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Side
     - Behaviour
   * - fetch (``od_fetch``)
     - sequential prefetch (``od_fetch_axi``, fetch page): up to ``Cfg.axi_max_reads``
       line reads outstanding (4 at npu-control, 2 at sensor-hub), shared with the data reads
       through the unit's read credits. A redirect, and every restart of the prefetch stream
       (the first AXI line after a taken branch, a loop back edge or a return to AXI code),
       raises ``ifetch_flush_i``, which drops every fetch read in flight; the restart's own
       line is requested in the same cycle. An error response marks the line faulting
       (instruction access fault, ``mtval`` the pc). Lines read over AXI never fill the loop
       buffer.
   * - load (``od_ext_access``)
     - requested from the core's E2 registers, or from its W registers, once nothing older
       can flush the load, no interrupt entry can be taken and no debug halt is requested
       (all from flops), after the write queue's AXI stores; at most one data read is
       outstanding. The response, one cycle after the R handshake, is loaded into the W
       register and the load retires in the next cycle. An error is a precise load access
       fault (``mtval`` the address). A load's request never leaves in the cycle an
       interrupt entry or a halt is taken before the load, so every granted read belongs to
       the load in W: a read from device memory, once granted, is waited for and performed
       once (an entry or halt waits for it); a read from memory may be abandoned by an entry
       or a halt after its grant (``data_abandon_i`` one cycle later), its beat is dropped
       when it comes and never given to a later load, and the load runs again after the
       return, which reads that memory address again
   * - store (``od_ext_access``)
     - bypasses the store buffer: retires at W into the core's write queue
       (``Cfg.wq_entries`` entries), which drains to the unit in program order, one store per
       write grant. The bus-error event ``bus_err_o`` is connected to a signal of ``od_top``
       that waits for the interrupt controller's input; ``od_top`` keeps the top-level
       ``bus_error_o`` as a sticky copy (set by the first event, cleared by reset only)
   * - ordering
     - an AXI load's request waits while the write queue holds an AXI store; the unit then
       applies the protocol's read ordering against the writes awaiting B. FENCE and FENCE.I
       issue only when the write queue is empty and every B response has returned
       (``wr_pending_o`` low), so a program that writes code into AXI memory runs it after
       FENCE.I
   * - privilege
     - the requests are ``od_biu_req_t`` (``od_tcm_req_t`` and ``priv_m``). ``od_top`` takes
       ``priv_m`` from the core: for fetch the current mode, for data the load and store
       privilege (MPP under ``mstatus.MPRV``) of the access performed at W
   * - PMP
     - the PMP check applies to AXI accesses as to TCM accesses (E1 for data, F2 for fetch)

Verification in this release: ``od_biu`` unit testbench (``dv/unit/biu/``); a SymbiYosys
proof (``dv/formal/od_biu.sby``, run by ``make formal``; with the timeout and abandon inputs free,
the proof took 19 minutes of wall-clock time on a loaded machine) of the assertions written in the
unit, on both shipped configurations' limits, with the slave assumed to answer only what it
accepted: the read, fetch, data-read and write credit counters never above
``Cfg.axi_max_reads`` / ``Cfg.axi_max_writes`` and never below zero, a grant only with a
free credit, the read and write ordering rules (the data read's ordering ring of
outstanding writes in step with the write count), the data beats to drop never above their
limit, the write-address FIFO in step with the write count and AXI valid/payload stability (the same assertions run in every simulation);
and top-level
programs against the reference model, whose memory map holds the testbench's AXI memory
(64 KB at ``0x9000_0000``, linker section ``.axidata``; every other AXI address answers
SLVERR): ``axi_mem`` (word, halfword and byte loads and stores, a function linked into AXI
memory, a function copied there at run time and called after FENCE.I, a mixed AXI and DTCM
loop) and ``axi_errors`` (SLVERR on a load: precise fault; on a store: no trap and
``bus_error_o``, which the testbench checks against the model's count of store errors; on a
fetch: instruction access fault; an AXI load squashed behind an ECALL with its read
outstanding, whose response is dropped), each on both configurations with the memory's default
latency and with random latency (up to 20 and 15 cycles) and 40% or 60% ready
(backpressure).

Timing
======

``od_biu`` synthesized on its own (npu-control; Yosys with ``read_slang``, ABC mapping to
the ASAP7 RVT slow-corner libraries, OpenSTA at 2.5 ns, ideal clock, no placement or wires,
zero input and output delays; indicative only): 2,395 cells, 324 um2. Worst
register-to-register path 2.05 ns (slack +0.41 ns) with ABC's plain delay-driven mapping,
from a flop with 148 loads through the grant logic into a spill register; 1.09 ns (slack
+1.40 ns) with ABC buffering and sizing. Grants come from the requests and the credit
registers only, never from an AXI input.

With the data-read timeout, the abandon input, the ordering ring and the data grant
independent of fetch's request (same flow as the load-store unit page's ``od_ext_access``
figure: Yosys ``read_slang``, ``synth -flatten``, ``abc -D 2500``, ASAP7 RVT slow corner,
OpenROAD ``report_checks`` at 2500 ps, ideal clock, zero port delays): 430 um2, worst setup
slack +292.3 ps with ABC's mapping alone (a flop through an unbuffered high-fanout gate into
a spill register), +1895.4 ps after ``repair_design -pre_placement`` with a maximum fanout
of 16.

Configuration
=============

``axi_max_reads``, ``axi_max_writes``.
