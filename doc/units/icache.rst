=================
Instruction cache
=================

Status: specified; the unit (``rtl/icache``: ``od_icache`` and its submodules) is built and
tested on its own by the unit testbench ``dv/unit/icache``. It is not yet in the fetch path:
``od_fetch`` still instantiates the AXI line prefetch ``od_fetch_axi``, and the bus interface
unit does not yet issue burst reads (section "Integration"). At ``Cfg.icache_bytes`` = 0
(sensor-hub) the cache is not instantiated: ``od_fetch_axi`` stays in the fetch path, and
``od_icache`` stops elaboration if it is given a size of 0.

Function
========

A set-associative cache of the code that the front end reads through the AXI master port
(addresses outside the TCMs and the core-local peripheral region). A line resident in the
cache is fetched with the ITCM's timing: looked up in F1, its 64-bit fetch word in F2. A miss
refills the whole line with one AXI INCR burst and streams each fetch word to F2 as its beat
arrives. Ways can be locked, so that code pinned by software (an interrupt handler in AXI
memory) has a known fetch time whatever else runs.

Organization
============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Parameter
     - Value
   * - size
     - ``Cfg.icache_bytes`` (npu-control 16 KB; sensor-hub 0: no cache)
   * - ways
     - ``Cfg.icache_ways``; the unit takes 2 ways (elaboration stops otherwise)
   * - line
     - 32 bytes: four 64-bit fetch words, one AXI burst of four 64-bit beats
   * - sets
     - ``icache_bytes`` / (32 x ways): 256 at npu-control; a power of two (checked)
   * - address split
     - word in line [4:3]; set index [12:5]; tag [31:13] (at npu-control; in general the
       index has log2(sets) bits above bit 4 and the tag is every bit above the index)
   * - data
     - per way one RAM of ``sets`` rows of one line (256 bits, eight 32-bit lanes with one
       parity bit each) behind ``od_ram_1p``; a refill writes the whole row in one cycle, so
       the one-port RAM with no write mask needs no merge. With ``OD_TECH_ASAP7`` a way
       maps onto eight ``fakeram7_256x32`` (data) and eight ``fakeram_512x8`` (parity,
       one bit used of each row, 256 of 512 rows)
   * - tags
     - flops: per set and way the tag and one even-parity bit over it, read in F1 for the
       lookup (a multiplexer over the sets)
   * - valid, lock, LRU
     - flops: a valid and a lock bit per line (set and way), one LRU bit per set. A flash
       invalidate or unlock-all clears them in one cycle
   * - refill
     - one line fill buffer: one refill or uncacheable read at a time

Pipeline placement
==================

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - F1
     - beside the ITCM address decode and the loop-buffer lookup. The fetch word address
       ``f1_line_i`` selects its set; the tags of both ways are compared with it (flops), the
       valid bits and tag parity are checked, and the address is compared with the line in
       the fill buffer (flops). Both ways' data RAMs are read at the set (the request is
       the take ``f1_take_o``, which depends on ``f1_want_i`` and flops only). The result
       (hit and way, fill-buffer hit, miss, uncacheable, tag parity error, victim way) is
       registered into F2
   * - F2
     - a hit: the fetch word of the hit way comes from the RAM output (a select by the
       registered way and word) with ``f2_ready_o`` = 1 from a flop, the ITCM's one-cycle
       latency; its two lane parity bits are checked (``f2_perr_o``). A fill-buffer hit: the
       word comes from the buffer if its beat is there at the start of the cycle
       (``f2_ready_o`` = 1), else from the beat in the cycle it arrives (``f2_present_o`` =
       1, ``f2_ready_o`` = 0). A miss: F2 waits for the refill of its line (below)
   * - after F2
     - a refill's beats are collected in the fill buffer; in the cycle after the last beat
       the line is written into its victim way (one row write) and becomes valid; F1 takes
       no lookup in that cycle

Interfaces
==========

The fetch side is the port list of ``od_fetch_axi`` with its handshake (fetch page), so that
the fetch unit takes the cache in place of the prefetch unit; the stream control ``break_i``
and the BIU flush are not used.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Protocol
   * - ``flush_i``
     - the registered redirect: the F2 line is dropped at the end of the cycle. A refill in
       flight goes on and is written into the cache; the beat of an uncacheable read in
       flight is discarded when it arrives
   * - ``f1_want_i``, ``f1_line_i[31:3]``, ``f1_priv_m_i``
     - F1 would take the AXI fetch word at ``f1_line_i`` this cycle (fetch's ``f1_axi_want``:
       from flops and the region decode); the privilege sets AxPROT[0] of a refill
   * - ``f1_take_o``
     - the lookup is taken (F1 advances): ``f1_want_i`` and no cycle reserved by the cache
       (a line write, a maintenance lookup, a preload lookup or a debug read), known from
       flops
   * - ``f2_ready_o``
     - a flop: the F2 word's data is available at the start of the cycle. While F2 holds a
       lookup with ``f2_ready_o`` = 0, the fetch unit holds F1 (as for an AXI line today)
   * - ``f2_present_o``, ``f2_data_o[63:0]``, ``f2_err_o``, ``f2_perr_o``
     - the F2 word is presented this cycle (``f2_ready_o``, or its beat arrives now), its
       data, a bus error of its beat (the fetch unit marks an instruction access fault that
       is taken only when an instruction of the word executes) and a data parity error of a
       hit (late in F2: the fetch unit writes it into the fetch queue with the word as a mark,
       never as an enable; the instruction of the word is presented cut and D redirects to
       its own pc, as for a cut instruction, which refetches it after the cache has
       invalidated the line)
   * - ``f2_consume_i``
     - F2 takes its word this cycle (fetch's ``f2_live`` for an AXI line); the F2 slot is
       free for the lookup of the same cycle. It is 1 in every cycle with ``f2_present_o`` =
       1 and ``flush_i`` = 0 (F1 takes a line only with room for it)
   * - ``fence_i_i``
     - FENCE.I: every valid bit is cleared at the end of the cycle
   * - ``csr_we_i``, ``csr_addr_i[11:0]``, ``csr_wdata_i``, ``csr_rdata_o``
     - the registers of section "Registers", forwarded by the CSR unit (addresses
       ``0x7C5`` to ``0x7CF``); a write takes effect at the end of its cycle, a read is
       combinational from flops
   * - ``biu_req_o`` (``od_icache_rd_req_t``), ``biu_rsp_i`` (``od_icache_rd_rsp_t``)
     - burst reads of the bus interface unit's fetch port (section "Bus interface"):
       ``req`` with the word address, the beat count minus one ``len`` (3: a line; 0: an
       uncacheable read), ``device`` and ``priv_m``, held from a flop until ``gnt``; beats
       ``rvalid`` with ``rdata``, ``err`` and ``last`` in order, from the BIU's flops
   * - ``ev_hit_o``, ``ev_miss_o``, ``ev_refill_o``
     - event pulses for the performance counters (section "Event counters")

Bus interface
=============

The cache reads through the fetch port of the bus interface unit, which must gain burst
reads (today it issues single beats only and can drop fetch data on a flush):

* a request carries ``len``: the BIU issues ARLEN = ``len``, ARSIZE 3, ARBURST INCR, at the
  word address (line-aligned for a line: a burst never crosses its 32-byte line, so never a
  4 KB boundary), ARCACHE 0010 for memory and 0000 for a device, AxPROT = {1, 0, ``priv_m``},
  ARID of fetch;
* a burst holds one read credit from its grant to its last beat;
* the beats return in order with RLAST as ``last``; RRESP SLVERR or DECERR as ``err`` on the
  beat;
* the cache never asks for beats to be dropped: the BIU's ``ifetch_flush_i`` is tied to 0.

The beat latency *L* of the timing chapter is the slave's (AR handshake to R beat); the BIU
adds its AR spill register and R flop, so the first beat reaches the cache L + 2 cycles after
the grant, and the refill request leaves from a flop in the cycle after the lookup.

Refill
======

A lookup that misses in F1 with the fill buffer free starts a refill: the fill buffer takes the
line address in F1 and the burst request leaves from flops in F2. With the buffer busy (an
earlier refill, a preload, an uncacheable read or the line write), F2 waits and the refill
starts in the first cycle the buffer is free. The victim way is chosen when the refill starts,
from the valid, lock and LRU flops of its set:

* lock-on-fill off: the lowest invalid unlocked way, else the LRU way if it is unlocked, else
  the other way if it is unlocked; with both ways locked the set is *fully locked* and the
  refill does not allocate: its beats go to F2 and to lookups of the line while it is in the
  fill buffer, and the line is not written;
* lock-on-fill on (``ICCTL.LOCKFILL``): the way ``ICCTL.WAY``, unless it holds a valid locked
  line (then the refill does not allocate); the line's lock bit is set when it is written.

A locked valid line is never replaced. A locked line that is invalid (after an invalidate or
a parity error) keeps its lock bit and is refilled only by lock-on-fill or a preload into
its way. The beats are written into the fill buffer as they arrive; a lookup of the fill
buffer's line hits it (from the refill's start to its line write) and takes the word from the
buffer, or from the beat in the cycle it arrives. A redirect does not stop a refill: its
beats are written and the line becomes valid. In the cycle after the last beat the line is
written into the victim way, becomes valid (unless it was invalidated meanwhile or a beat
had an error) and its way becomes the set's most recently used; F1 takes no lookup in that
cycle.

A lookup that hits a valid line makes its way the set's most recently used, also when the
word is later dropped by a redirect.

Uncacheable memory
==================

A fetch word in a device region (``od_axi_device`` of the programmer's model's memory
attributes) is never cached and never prefetched: its lookup is a miss that reads only that
word (``len`` = 0, ``device`` = 1) when the fill buffer is free, delivers it to F2 and writes
nothing. A lookup of the same word again reads it again. An uncacheable read whose F2 word
was dropped by a redirect completes and its beat is discarded.

Errors
======

* Refill bus error: a beat with ``err`` is delivered to F2 with ``f2_err_o``; the line is
  not made valid, so a later fetch of it misses and reads it again. The fault is precise and
  taken only when an instruction of the word executes; a preload's error sets
  ``ICSTAT.PLERR`` and raises no fault.
* Tag parity: a tag whose parity is wrong does not hit (a lookup of its line is a miss) and
  is not a valid line for the victim choice; every lookup of its set clears the way's valid
  bit (registered, and seen as clear by the lookups of the next cycle), sets ``ICSTAT.PERR``
  and counts in ``PERRCNT``.
* Data parity: a hit whose fetch word has a wrong lane parity raises ``f2_perr_o``; in the
  next cycle the line's valid bit is cleared, ``ICSTAT.PERR`` is set and ``PERRCNT`` counts
  it. The fetch unit refetches the instruction (section "Interfaces"); the refetch misses
  and refills the line. The status is reported like the TCMs' ECC status, in ``ICSTAT``.

Way locking and preload
=======================

Each line (set and way) has a lock bit. ``ICCTL.LOCKFILL`` locks every line a fetch refill
writes into ``ICCTL.WAY``. A preload loads the lines from ``ICPLSTART`` to ``ICPLEND``
(inclusive, line addresses) into ``ICCTL.WAY`` and locks them; writing ``ICPLEND`` starts it
and ``ICSTAT.PLBUSY`` reads 1 from the cycle after the write until its last line is
written. Each preload line takes one F1
cycle for its lookup (in a cycle in which the fill buffer is free and F2 waits for no refill)
and then a refill like a miss's, fetch misses going first: a line already in ``ICCTL.WAY`` is
only locked; a line in the other way is invalidated there and loaded into ``ICCTL.WAY``; a
line whose set holds a valid locked line of another address in ``ICCTL.WAY`` is skipped
(``ICSTAT.PLSKIP``). A preload line with a bus error is not loaded: the way keeps its line
(``ICSTAT.PLERR``). Preload lines of device regions are skipped. ``ICCTL.UNLOCKALL`` clears
every lock bit in one cycle.

Maintenance
===========

* Invalidate all: FENCE.I (``fence_i_i``) or ``ICCTL.INVALL``: every valid bit is cleared at
  the end of the cycle; lock bits are kept.
* Invalidate by address (``ICINVA``): the line holding the address is invalidated in the way
  that holds it; the compare takes one F1 cycle, the cycle after the write.
* Invalidate by set and way (``ICINVSW``): cleared at the end of the write cycle.
* A lookup in the cycle of an invalidate sees the state before it. A refill in flight whose
  line is invalidated (all, by its address, or by its set and way) is written but stays
  invalid, and lookups no longer hit the fill buffer; an F2 word waiting for its beat still
  receives it. A refill that starts in the cycle of an invalidate may become valid or stay
  invalid.

Registers
=========

Machine-mode CSRs in the custom range; absent at ``Cfg.icache_bytes`` = 0 (illegal
instruction, as any absent CSR).

.. list-table::
   :header-rows: 1
   :widths: 22 12 10 56

   * - Register
     - Reset
     - Access
     - Fields
   * - ``ICCTL`` ``0x7C5``
     - 0
     - RW / W1
     - [0] LOCKFILL RW: lock-on-fill; [1] WAY RW: way of lock-on-fill and preload; [8]
       INVALL W1: invalidate all; [9] UNLOCKALL W1: clear every lock bit; W1 bits read 0
   * - ``ICINVA`` ``0x7C6``
     - 0
     - W
     - write an address: invalidate the line that holds it; reads 0
   * - ``ICINVSW`` ``0x7C7``
     - 0
     - W
     - [0] WAY, [index bits] SET at the address positions of the set index (a line address
       of the set); reads 0
   * - ``ICPLSTART`` ``0x7C8``
     - 0
     - RW
     - [31:5] first line of a preload; [4:0] read 0
   * - ``ICPLEND`` ``0x7C9``
     - 0
     - RW
     - [31:5] last line of a preload; a write starts the preload; [4:0] read 0
   * - ``ICSTAT`` ``0x7CA``
     - 0
     - RO / W1C
     - [0] PLBUSY RO; [1] PLERR W1C; [2] PLSKIP W1C; [3] PERR W1C; [4] DBGBUSY RO; [15:8]
       PERRCNT RO: parity errors, saturating at 255
   * - ``ICHIT`` ``0x7CB``
     - 0
     - RW
     - lookups taken that hit a valid line or the fill buffer's line (32 bits, wraps)
   * - ``ICMISS`` ``0x7CC``
     - 0
     - RW
     - refills started for fetch misses (preloads and uncacheable reads not counted)
   * - ``ICRFCYC`` ``0x7CD``
     - 0
     - RW
     - cycles in which a refill or preload burst is outstanding (request to last beat)
   * - ``ICDBGSEL`` ``0x7CE``
     - 0
     - RW
     - [31] TAG: read the tag word, else a data word; [0] WAY; [index bits] SET; [4:2]
       WORD: 32-bit word of the line. A write starts a debug read
   * - ``ICDBGDATA`` ``0x7CF``
     - 0
     - RO
     - result of the last debug read (valid when ``ICSTAT.DBGBUSY`` = 0): a data word, or
       the tag word [31] valid, [30] lock, [29] the set's LRU way, [28] tag parity bit,
       [tag width - 1:0] tag

Debug read port
===============

``ICDBGSEL`` and ``ICDBGDATA`` read the tags and data without side effects: no valid, lock,
LRU, counter or fill-buffer state changes. The read takes one F1 cycle (the lookup port
and the RAM), two cycles after the write when no line write, invalidate compare or preload
lookup uses the port (else later); ``ICDBGDATA`` holds a tag word from the third cycle
after the write, a data word from the fourth, and ``ICSTAT.DBGBUSY`` reads 1 from the cycle
after the write until then. The debug unit reaches the pair through its CSR
access while the core is halted, as for the loop-buffer inspection.

Event counters
==============

``ev_hit_o`` (a lookup taken that hits), ``ev_miss_o`` (a fetch refill starts) and
``ev_refill_o`` (a refill cycle) count in ``ICHIT``, ``ICMISS`` and ``ICRFCYC`` and go to the
performance counters' event inputs.

Timing
======

The figures are in the timing chapter, section "Instruction cache". A hit has the ITCM's
timing in every row. A miss delivers word *k* of its line (0 to 3) L + 2 + k cycles after a
hit would have, with beats back to back.

Integration
===========

Not done in this release. The steps, all mechanical: in ``od_fetch``, with
``Cfg.icache_bytes`` > 0, instantiate ``od_icache`` in place of ``od_fetch_axi`` on the same
signals (``break_i`` unused, ``biu_flush_o`` replaced by 0), write ``f2_perr_o`` into the fetch
queue as a cut mark; in the BIU, the burst reads of section "Bus interface"; in the CSR unit,
forward ``0x7C5``-``0x7CF`` and FENCE.I; the three events to the performance counters.

Verification
============

``dv/unit/icache`` (``od_icache_tb``, npu-control; test plan, section "Instruction cache (unit
testbench)"): a reference model written from this page before the RTL (the data returned for
each fetch word and its error, which lines the cache holds and which a locked way keeps,
victim and LRU choice, the line write, invalidates racing refills, preload), random fetch
streams with redirects over a pool of lines in six sets with five tags each, device words and
a line whose beats always fail, a BIU model with 60 % grants, 30 % beat gaps and 2 % beat
errors, stores followed by FENCE.I, ``ICCTL.INVALL``, ``ICINVA`` or ``ICINVSW``, lock-on-fill,
unlock-all, data parity errors injected into the RAM model, a preload into a random way under
random thrash, the debug read port, the counters, and the miss and hit timing at a fixed
latency. Tag parity errors are injected by inverting a bit of a tag flop from the
testbench. sensor-hub has no cache: its build of the testbench stops with an error and
``units.list`` names no run. Not covered: a reset under traffic.

The unit is not in ``od_top.f``, so ``make lint`` and ``make elab`` do not read it; it was
linted by direct calls (``verilator --lint-only -Wall -DOD_ASSERT_ON lint/verilator.vlt`` and
``slang -DOD_ASSERT_ON``, with and without ``OD_TECH_ASAP7``, on ``rtl/pkg/od_pkg.sv``,
``rtl/common/od_ram_1p.sv`` and ``od_icache.f``, top ``od_icache``) and elaborated with
Yosys (``read_slang``, ``hierarchy -check``, ``proc``, ``check -assert``, no latch), all
clean. At sensor-hub (``Cfg.icache_bytes`` = 0) it stops elaboration by design.

Synthesis
=========

``od_icache`` synthesized on its own at npu-control with the ASAP7 macro mapping
(``OD_TECH_ASAP7``: per way eight ``fakeram7_256x32`` and eight ``fakeram_512x8``, read as
Liberty black boxes): Yosys ``read_slang``, ``synth -top od_icache -flatten``, ``dfflibmap``
and ``abc -D 2500`` on the ASAP7 RVT slow-corner Liberty files (SIMPLE, AO, OA, INVBUF,
SEQ); then OpenROAD with the ASAP7 technology and cell LEFs, a 2500 ps ideal clock, input
delays of 200 ps (400 ps on ``f1_line_i`` and ``f1_want_i``, which come from F1's pc select
and region decode), output delays of 500 ps, ``set_max_fanout 16`` and ``repair_design
-pre_placement`` (no placement, no wires; indicative only). 55,929 cells before buffering,
12,182 flip-flops (10,496 of them the tags), Yosys cell area 8,286 um2. Worst path +1,006 ps
slack: ``f1_line_i`` through the 256-way tag select, the tag compare and parity, the victim
choice into the fill buffer's way flop (1,051 ps after the input arrives); worst
register-to-register path 1,213 ps (+1,244 ps), the same cone from the preload line
register; no negative slack (TNS 0). Before buffering the unbuffered index nets gave
-96,769 ps, which is why the flow's fanout repair is part of the run. ``make synth`` does
not include the unit (it is not in ``od_top``).
