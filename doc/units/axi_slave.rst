=============
AXI4 slave
=============

Status: implemented in this release (``rtl/axi``: ``od_axi_slave``, ``od_axi_slave_rd``,
``od_axi_slave_wr``, ``od_axi_burst``, ``od_axi_burst_check``), instanced in ``od_top``; unit testbench
``dv/unit/axi_slave`` and top-level program loading and traffic (``+load=axi``,
``+axi_traffic``) run by ``make test`` and ``make bench``.

Function
========

AXI4 slave, 64-bit data, ``AXI_SLV_ID_W`` = 4 ID bits, into the ITCM, X DTCM and Y DTCM
through each TCM's slave port. Used for program loading and for DMA of data during operation.
It never waits on the AXI master port: it reaches only the TCMs.

Protocol
========

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Item
     - Rule
   * - bursts
     - INCR, WRAP and FIXED; INCR 1 to 256 beats, WRAP 2, 4, 8 or 16 beats from an address
       aligned to the transfer size, FIXED 1 to 16 beats; AxSIZE up to 8 bytes, with WSTRB;
       narrow reads return the whole 64-bit lane
   * - refused bursts
     - every burst the AMBA AXI protocol specification forbids (sections "Burst length",
       "Burst size" and "Burst type") is answered with an error and not processed: an INCR
       burst whose last transfer lies in another 4 KB page than its first; a WRAP burst of a
       length other than 2, 4, 8 or 16 beats, or whose start address is not aligned to the
       transfer size; a FIXED burst of more than 16 beats; an AxSIZE wider than the 64-bit
       bus (16 to 128 bytes); the reserved burst type (AxBURST = ``0b11``). A refused read
       returns AxLEN + 1 beats, each SLVERR with data 0 and RLAST on the last; a refused write
       consumes all its AxLEN + 1 W beats, writes nothing and answers SLVERR on B. The check
       is made once per burst, when its address leaves the address register
       (``od_axi_burst_check``); it adds no cycle
   * - reset
     - AR, AW and W ready are low while ``rst_ni`` (the synchronized reset) is low and in
       the first cycle after it: a flop reset to 0 gates them and the valids into the
       engines. ``od_top``'s slave leaves reset two core-clock edges after ``rst_ni`` of the
       top level rises and raises its readies one edge later, so a master on the SoC's reset
       that raises VALID after the first edge is held until then; no handshake completes in
       reset (assertion ``a_no_handshake_in_reset``)
   * - outstanding
     - up to ``Cfg.slv_max_ids`` (4) read and 4 write transactions accepted; AR/AW ready low
       beyond that
   * - ordering
     - responses in acceptance order per direction (which satisfies per-ID ordering)
   * - address decode
     - per burst, from its first address: ITCM, X DTCM or Y DTCM (each holds whole 4 KB
       pages, and a burst that is not refused stays in one page, so every beat has the target
       of the first); a burst outside all three returns SLVERR on every beat (read: data 0;
       write: no write, and the burst's B response is SLVERR)
   * - exclusive access
     - not supported: AxLOCK is ignored and responses are OKAY, never EXOKAY
   * - AxCACHE, AxPROT, AxQOS, AxREGION, user
     - ignored
   * - throughput
     - one read beat and one write beat per cycle when their banks are free; a beat that
       targets a bank the core holds waits for a free cycle or for the starvation grant
   * - beat latency
     - a beat's TCM request is granted within 3 x (``slv_starve_limit`` + 2) = 30 cycles
       (timing chapter, "AXI slave traffic")
   * - coherence
     - a write into the ITCM invalidates the matching loop-buffer line

Pipeline
========

Address and write channels are registered (``od_spill_reg``); per direction a burst engine
generates one TCM request per beat; read data is returned through a FIFO with room for every
outstanding beat in flight, so R never back-pressures the TCM.

Timing
======

The engines decide a beat from registers only: the last-beat flag is a register (not a
compare of the beat count), and the burst check runs once per burst from the address
register. The TCM's combinational ``gnt`` then steps the burst registers and the address and
W registers (about 140 enables).

``od_axi_slave`` synthesized on its own (npu-control; Yosys with ``read_slang``, ABC mapping
to the ASAP7 RVT slow-corner libraries, OpenSTA at 2.5 ns, ideal clock, no placement or
wires, zero input and output delays; indicative only): 3,645 cells, 494 um2. With ABC's
plain delay-driven mapping (``abc -D 2500``) the worst register-to-register path is
2.93 ns (slack -0.45 ns): from the write engine's state through the TCM request, the port
arbiter and the grant into a 144-load enable net that the mapping leaves unbuffered
(1.5 ns in one NOR2); with ABC buffering and sizing (``buffer``, ``upsize``, ``dnsize``) the
same logic is 0.91 ns (slack +1.59 ns). The flow's resizer buffers such nets; ``make synth``
of the whole design times the path with the TCM's grant in it.

Verification
============

Unit testbench ``dv/unit/axi_slave`` (test plan, "AXI slave"): random traffic against a
byte-accurate memory model, the forbidden bursts, throughput and the worst-case beat wait,
and the reset-release sweep, on both configurations.

Configuration
=============

``slv_max_ids``, ``slv_starve_limit`` (through the TCMs).
