==========================================
Load-store unit and address generation
==========================================

Status: implemented in this release: base-ISA loads and stores, the store buffer with
lookup ports and the X and Y DTCM ports with bank claims (``od_lsu``, ``od_store_buffer``),
the pointer registers and address modes (``od_agu``), the pointer loads and stores and the
dual X/Y load PLXY, and the accesses outside the DTCMs with the write queue
(``od_ext_access``), all in ``rtl/core``. Checked against the reference model at the top level (``dsp_agu``,
``dsp_plxy``, ``dsp_pred``, ``axi_mem``, ``axi_errors``, ``irq_periph``, the ``dspcore``
random streams, ``bench_fir``, ``lsu_bitrev_wrap``) and timed (``timing_plxy``,
``timing_pred_off``). Misaligned DTCM loads at any alignment, also into the next row, and
misaligned PLXY halves (section "Misaligned loads") are implemented; see that section for
what has been run against them.

Function
========

Slot-0 loads and stores to X and Y DTCM (and, at W, to the ITCM, the peripheral region and
the AXI master port), a dual X/Y load as one instruction, the pointer registers with post/pre-modify,
indexed, modulo and bit-reversed updates, and a store buffer with load forwarding. The X/Y
organization follows "Scalable DSP Core Architecture Addressing Compiler Requirements",
section 2.7, Multiple Memory Banks; the addressing modes its section 2.6, Addressing Modes.

Pipeline placement
==================

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - E1
     - address (rs1 + imm, or pointer, pointer + m, pointer + rs2) and, beside it, the next
       row's address (section "Misaligned loads"); pointer update (modulo:
       three candidate sums and compares in parallel, one select; bit-reversed: one
       reversed-carry adder on the offset bits); misalignment and range checks;
       store-buffer lookup of every word the access touches (up to four); the DTCM read
       (and the next row's read on the DTCM's second port) registered into the RAM, or the
       store-buffer
       allocation. The read is made in every cycle E1 advances (the stall comes from flops)
       for a live load on every DTCM port whose banks it claims, whatever its predicate, a
       kill by an older mispredict, its late address, alignment or store-buffer hit: a TCM
       read has no side effect, an address outside that TCM is answered with an error the
       load ignores, and the data is dropped with the instruction or replaced by the
       forwarded bytes in E2. The lookup's per-byte choice (entry or DTCM) and the entries'
       bytes are registered into E2; an access outside the TCMs is marked for W
   * - E2
     - TCM rows return (the row at the address and, for a load into the next row, that row);
       each byte of each word taken from the store buffer (registered in E1) or the row, a
       2:1 select per byte; the bytes at the address shifted down (a funnel shift of the
       access's two words) and extended; ``err`` is a precise load access fault; the PMP check
       of every granule on the registered addresses, the Y half of a dual load included
       (``od_pmp`` in
       ``od_core``): a denied load, store or access at W becomes a precise access fault in W,
       writes nothing and is not performed (a denied store's entry is dropped by the trap's
       flush)
   * - W
     - oldest uncommitted store marked committed; pointer registers committed; an external
       load waits for its response (loaded into the W register), an external store retires
       (a peripheral store is written, an AXI or ITCM store enters the write queue); a flush
       drops uncommitted entries; committed entries always drain

Interfaces
==========

``xdtcm_req_o`` / ``xdtcm_rsp_i`` and ``ydtcm_req_o`` / ``ydtcm_rsp_i`` (``od_tcm_req_t`` /
``od_tcm_rsp_t``, 64-bit, data one cycle after the request) and the second read ports
``xdtcm_next_req_o`` / ``xdtcm_next_rsp_i``, ``ydtcm_next_req_o`` / ``ydtcm_next_rsp_i``
(the next row of a load that may run into it; ``od_tcm``'s ``core_next_req_i`` /
``core_next_rsp_o``, read only). ``xclaim_o`` / ``yclaim_o``: the
banks the core may request this cycle, from flops: the banks of a pointer load's addresses
([p], pre- and post-modify, PLXY: the pointer registers are read from flops at the start of
E1; both banks of its DTCM for one that runs into the next row), every bank of both DTCMs
for a base + offset or indexed load, and the bank of the
store-buffer entry at the head. ``xrefuse_i`` / ``yrefuse_i``: the TCMs' refusal flops (the
slave's starvation slot). A load whose claimed banks include a refused one stalls E1 for that
cycle (``e1_refused_o``) before it reads, so a read is always granted and PLXY reads both
halves in one cycle; a drain never requests a refused bank.

Every request decision is made from flops: a port's read request is the E1 load's claim on
that port (so a base + offset or indexed load reads both DTCMs with its address and keeps the
answer of the one its address selects), and the drain goes on a port that the E1 load does
not read. The E1 address, its region decode and the store-buffer lookup therefore reach only
the RAM address and the E2 registers, never a request, a drain decision or the TCM's
read-merge-write registers. A store allocates its entry on the region decode alone, whatever
its misalignment or PMP check: a faulting store never retires, and its trap's flush drops the
uncommitted entry. The peripheral port, the ITCM's core port (data side) and the data side
of the bus interface unit are driven by ``od_ext_access`` from the E2 or W registers and its
write queue; E1 decodes the region and the memory attribute (``e1_periph_o``, ``e1_itcm_o``,
``e1_device_o``) into the E2 registers only.

State
=====

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Structure
     - Organization
   * - store buffer
     - ``Cfg.sb_entries`` (power of two) entries of one 32-bit word: target TCM, word
       address, byte enables, lane-aligned data; allocated in E1, committed at W, drained in
       order from the head in cycles where the load does not use that DTCM port
   * - forwarding
     - four lookup ports (first and second word of the (X) access, first and second word of
       the Y half of PLXY); per byte of each word, the youngest entry of the same TCM and
       word that writes it gives the byte, else the DTCM's byte: full, partial and no
       coverage take the same cycles, no replay (section "Store-buffer forwarding")
   * - pointer file
     - p, m, b, l (32 bits), mode (2 bits) and the pointer after one modify for p0..p7,
       twice: a speculative file and an architectural file. The update of a pointer
       instruction is written into the E2 register in every cycle E1 advances, with a valid
       bit from its predicate and kill; the speculative file applies it one cycle later and
       E1 reads through a bypass of it, so the next pointer instruction uses it with no stall
       and a [p], pre- or post-modify address is a select of flops. The architectural file is
       written at W when the instruction retires; a flush at W reloads the speculative file
       from it (including that cycle's commit). An external access updates the speculative file
       like a DTCM access and commits its update when it retires (there is no flush). A faulting
       access commits nothing. Both reset to zero
   * - external accesses
     - ``od_ext_access``: a pending flop (a load's request has left), a done flop (its
       response is in the W register), a flop for the abandon notice to the bus interface
       unit, one for a peripheral store of the last cycle; the write queue (``od_fifo``,
       ``Cfg.wq_entries`` entries of word-aligned address, 8 byte enables, 64-bit data, ITCM
       flag and privilege) and its count of ITCM stores

Hazards
=======

Address modes (``od_agu``): [p]; [p] then p += m; p += m then [p]; [p + rs2]. The modify
follows the pointer's mode: linear p + m; modulo (l != 0): t = p + m, minus l when
t >= b + l, plus l when t < b (unsigned compares, any alignment of b and l); bit-reversed
(l != 0, buffer aligned to 2^k): bits [k-1:e] of p replaced by the reversed-carry sum of
those bits of p and m, k from the highest set bit of l, e the access size (1 for halfwords,
2 for words), the carry out of bit e discarded. The record keeps the byte-granular sum
(e = 0, one reversed-carry adder when the record is written); an access takes its bits
[k-1:e] and its own bits [e-1:0] of p, a select of flops: the bits of a reversed-carry sum at
and above a position do not depend on the bits below it. Mode 3 written by PMODE is taken as
linear. A pre-modify address is the modified pointer kept in the record, through that
select. PLXY: X word through p0..p3, Y word through p4..p7,
each post-modified or not, each at any alignment inside its own DTCM (section "Misaligned
loads"); both reads are made in the same cycle on the two DTCMs, each half with its own two
store-buffer lookups (the X words on the X DTCM, the Y words on the Y DTCM), each merged per
byte. Fault order of PLXY: X misaligned, X outside the X
DTCM, Y misaligned, Y outside the Y DTCM (E1), Y denied by PMP, X denied by PMP (E2); mtval
is the faulting address.

Full store buffer: the store waits in D. PLXY X address outside X DTCM or Y address outside
Y DTCM: load access fault, no register or pointer written. Pointers have no scoreboard row:
only pipe-0 instructions read or write them. Load data of either PLXY destination is
forwarded from W: a consumer at distance 1 stalls once; in the FIR inner loop each MAC2.HQ
reads the registers of the PLXY two pairs earlier and pairs with the PLXY that reloads them.

Accesses outside the DTCMs (peripheral region: 32-bit only; ITCM and AXI: any size,
aligned; not PLXY) follow the memory attributes of the programmer's model and the timing
chapter's "Accesses outside the DTCMs": a load's request leaves from E2 or W once nothing
older can flush it, never speculatively, and never in a cycle in which an interrupt entry or
a debug halt can be taken before it (``od_ext_access`` holds it back on the trap unit's entry
condition and the halt request, both from flops), so a grant and an abandon never share a
cycle; an issued device load is never repeated; the load
waits at W until its response is in the W register and retires in the next cycle. An AXI
read error, a data-read timeout or a peripheral error is a precise load access fault at the
load (mtval its address); an AXI write error is the imprecise bus error. Stores retire at W:
a peripheral store is written in that cycle, an AXI or ITCM store enters the write queue,
which drains in order (AXI stores on a write grant of the bus interface unit, ITCM stores on
the ITCM's core port when its bank is not refused; fetch does not get the port in that
cycle). ``od_top`` routes the core's ITCM requests (named from the E2 flops, no address
decode) to the ITCM's core port. A store outside the DTCMs that is queued or awaits its B
keeps the store buffer's empty status low, so FENCE, FENCE.I and the debugger's idle wait
for it.

Timing of ``od_ext_access`` on its own: see section "Timing" below.

Measured (make test): ``timing_plxy``: PLXY with post-modify of both pointers, one per cycle,
the same as without modify; MAC2.HQ paired with PLXY, one pair per cycle.

Store-buffer forwarding
=======================

A load takes each byte from the youngest older store to it: from the store buffer when an entry
writes the byte, else from the DTCM. Timing chapter, row "load partially covered by the store
buffer": full, partial and no coverage take the same cycles (*L* = 2), with no replay.

- E1: each of the four lookup ports (the (X) access's word and the word after it, the Y half's
  word and the word after it) compares its word address and TCM with every entry, qualified by
  the entry's valid bit (from the registered head and count). Per byte, ``od_store_buffer``
  gives a cover bit (some valid entry of the same TCM and word writes the byte) and the byte of
  the youngest such entry (the entries visited from the head, the oldest, to the tail). Both
  are registered into E2 with the load (``e2_fwd_be_q``, ``e2_fwd_data_q``), in the cycle E1
  advances; the registers' enable is the E1 advance of a live load, a flop condition: no
  compare result reaches an enable, a stall, a request or a drain decision.
- E2: each word is ``cover[b] ? buffer byte b : DTCM byte b`` for b = 0..3, a 2:1 select per
  byte behind the row select, in front of the funnel shift. The select bits are flops, so the
  path from the DTCM read data is the one of a load with no buffered store.
- Why the bytes agree: every store older than the load is either still an entry, seen by the
  lookup of the cycle in which the load reads, or has drained and been written to the DTCM
  before that read. No entry of the DTCM a load reads drains in the cycle of the read (a drain
  goes only on a port the E1 load does not read); a 32-bit drain writes in its drain cycle, and
  a sub-word drain writes in the next cycle, a refused cycle in which a load claiming that
  bank stalls before it reads (and registers nothing). Entries drain in program order, so a
  byte that no entry writes has its youngest older store in the DTCM.
- The RVFI words ``mem_rdata`` and ``mem_rdata_hi`` are the merged words.

Run (both configurations, every retired instruction compared with the reference model):
``lsu_cross`` (row-crossing loads with their first, second or both words covered wholly or in
part, PLW, PLH and PLXY halves among them; also under AXI slave traffic), ``lsu_cross_pmp``,
``lsu_cross_timing``, ``lsu_misaligned_q15``, ``lsu_bitrev_wrap``, ``lsu_itcm_data``,
``lsu_itcm_timing``, ``cov_sb_full``, ``loads_stores``, ``misaligned``, ``fp_misaligned``,
``dsp_agu``, ``dsp_plxy``, ``fir``, ``bench_fir`` (npu-control) and the ``mem``, ``full`` and
``dspcore`` random streams, seeds 1 to 3: all pass. ``timing_sb_partial`` passes its data
checks and fails its cycle checks, which count the replay this page no longer has (a pair SB,
LW of the covered word takes 3 cycles in its loop, as a pair SB, LW of another word of the
bank: read from the retirement log, ``+rvfi_log``, of that program and of a copy with the SB
moved to the other word). A fault applied once to a copy of the RTL, a word-wide select (a word
takes all of the buffer's bytes when any byte is covered), is caught by ``lsu_cross``,
``lsu_misaligned_q15``, ``timing_sb_partial`` and ``random_mem_1`` (a load value differs from
the model's), not by ``dsp_plxy``.

Misaligned loads
================

Scope: LH, LHU, LW, FLW, PLW, PLH and each half of PLXY (the X half in the X DTCM, the Y half
in the Y DTCM), at the address the instruction accesses (after pre-modify, indexed,
modulo or bit-reversed forms). A row is the 64-bit word of one TCM bank at address bits
[31:3]; rows are interleaved on address bit 3, so the row after row r is in the other bank.

Rules:

- A load whose bytes all lie in one DTCM (X or Y; for a PLXY half, its own DTCM) is
  performed in hardware at any byte alignment, in one access with the timing of an aligned
  load: no extra cycle, no replay of its own, load-use 1 (timing chapter). That includes a
  load that runs into the next row (a word at row offsets 5 to 7, a halfword at offset 7):
  the row at the address is read on the DTCM's core port (``core_req_i``) and the next row,
  in the other bank, on its second read port (``core_next_req_i``) in the same cycle, and
  E2 merges the two.
- A load whose first byte is in a DTCM and whose last byte is past that DTCM's end (a
  misaligned load in the DTCM's last row that runs into the next row) traps with cause 4,
  mtval = the load address. A misaligned load whose first byte is outside the DTCMs (ITCM,
  peripheral region, AXI), and a misaligned PLXY half whose first byte is not in its own
  DTCM, trap with cause 4 (misalignment is reported before the access fault). A misaligned
  store (SH, SW, FSW, PSH, PSW) traps with cause 6 in every region.
- PLXY fault order (each fault precise: no register and no pointer written, mtval the
  faulting half's address): X misaligned (an unaligned X address whose bytes are not all in
  the X DTCM), X outside the X DTCM, Y misaligned (likewise in the Y DTCM), Y outside the Y
  DTCM (these four in E1); then Y denied by PMP (either granule), X denied by PMP (either
  granule) (both in E2). This is the order of the release before misaligned halves: the Y
  PMP check came before the X PMP check there too.

Second row address, without an adder in series with the address adder of E1. The next row
(address bits [31:3] plus one) is formed beside the access address:

- base + offset: a three-input sum rs1 + imm + 8 as one carry-save row and one 32-bit adder
  beside the two-input adder rs1 + imm (``od_lsu``);
- ``[p + rs2]``: likewise p + rs2 + 8 beside p + rs2 (``od_agu``);
- ``[p]``, pre- and post-modify, both PLXY halves: the address is a select of flops (the
  pointer or the record of its update), so the next row is an incrementer of its bits
  [31:3] from those flops (``od_agu``).

The word after the address's word (for the store-buffer lookup, the PMP check and RVFI) is
``{addr[31:3], 1}`` when ``addr[2]`` = 0 and ``{next row, 0}`` when ``addr[2]`` = 1: a
select, no adder.

Requests and claims, from flops as before. A DTCM's second read port is requested in every
cycle E1 advances with a live load that claims both banks of that DTCM: a base + offset or
``[p + rs2]`` load (it claims every bank of both DTCMs already) of any size but a byte, and a
pointer load or a PLXY half whose address, known from flops at the start of E1, runs into the
next row (such a load claims both banks of its DTCM: its own bank and the other one). The
request carries the next row's address (late, the RAM address only). As for the core port, the
read has no side effect and is made whatever the load's late address, predicate, kill or
store-buffer hit: a read outside the DTCM is refused by ``od_tcm`` and never answered, a row
the load does not need is dropped in E2. A claimed bank refused by the TCM's refusal flop
stalls E1 one cycle before the read (``e1_refused_o``), so both rows are always granted in the
same cycle; the AXI slave is kept off both banks of a row-crossing pointer load except in its
starvation slot. The store-buffer drain goes on a port whose core port the E1 load does not
read, as before (the second port only reads).

E2 merge. The core port returns row r (bytes ``addr[31:3]`` x 8 + 0..7), the second port
row r + 1. The first word is row r's word ``addr[2]``; the second word is row r's upper word
when ``addr[2]`` = 0 and row r + 1's lower word when ``addr[2]`` = 1. Each word is replaced by
the store buffer's bytes where its lookup found a writer (per byte, section "Store-buffer
forwarding"); the result is the funnel shift
``{second, first} >> 8 * addr[1:0]``, then extended. A PLXY half is merged the same way from
its own DTCM's two rows; a PLXY half is a word, so no extension.

Store-buffer rule: every word a load touches is looked up and merged per byte (section
"Store-buffer forwarding"), the two words of a load that runs past its word and the four
words of a PLXY each on its own lookup port. A load that does not run past its word requests
no byte of its second word; its second word then takes no byte from the buffer.

PMP: ``od_pmp`` checks every granule (4 bytes) the load touches on registered E2 addresses:
the X (or single) access at ``e2`` ``mem_addr`` and its second word (registered in E2 from the
select above), and the Y half of a PLXY at its registered E2 address and second word. For each
access that crosses a granule, the lowest-numbered region matching either granule must match
and allow both. A fault is a precise load access fault in W (cause 5), mtval the load's (X)
address or, for a Y fault, the Y address; the Y check is taken before the X check.

RVFI convention (``od_retire``): for every load, ``mem_addr`` = the address with bits [1:0]
cleared, ``mem_rmask`` = the requested bytes of that word (bit k: byte ``mem_addr`` + k) and
``mem_rdata`` = that word as read (forwarded bytes included), as before. Two fields report the
next word: ``mem_rmask_hi`` = the requested bytes of the word at ``mem_addr`` + 4 (bit k: byte
``mem_addr`` + 4 + k), ``mem_rdata_hi`` = that word; both are 0 for a load that does not run
past its word, for a store and for an instruction without a memory access. The 8-byte mask of
the access is ``{mem_rmask_hi, mem_rmask}``. For PLXY the memory fields describe the X half
only (the Y half is reported through ``rd2_addr`` / ``rd2_wdata``, as before).
``mem_rdata`` and ``mem_rdata_hi`` are meaningful only in the bytes of their masks.

Measured (make test, both configurations, every retired instruction compared with the
reference model): ``lsu_cross`` (every load size at every byte offset of four rows of each
DTCM, both bank crossings, each DTCM's last row with the loads past its end trapping, the
store-buffer cases, also under AXI slave bursts into both DTCMs), ``lsu_cross_pmp`` (PMP
boundaries between the two granules of a load in user mode), ``lsu_cross_timing`` (a crossing
load and its use take the cycles of an aligned one), ``misaligned``, ``lsu_misaligned_q15``,
``fp_misaligned``, ``dsp_agu``, ``dsp_plxy`` (loads into the next row performed, the trap
checks on loads past a DTCM's end and misaligned loads outside the DTCMs), the random streams
of the ``mem``, ``dsp`` and ``dspcore`` kinds (misaligned DTCM loads in and across rows) and
``bench_fir`` over one unshifted sample buffer.

Timing
======

``od_ext_access`` synthesized on its own (npu-control: 4-entry write queue; Yosys
``read_slang``, ``synth -flatten``, ``dfflibmap`` and ``abc -D 2500`` on the ASAP7 RVT
slow-corner libraries; OpenROAD ``report_checks`` with a 2500 ps ideal clock and zero port
delays; no placement or wires; indicative only): 244 um2; worst setup slack -49.8 ps with
ABC's mapping alone, on a path from a write-queue pointer flop whose fanout (the read
multiplexer of the queue's entries) is not buffered; +2021.0 ps after OpenROAD's
``repair_design -pre_placement`` with a maximum fanout of 16. Every port decision of the unit
comes from its flops and the E2 and W registers; its grants only load flops. The RTL with
the W load's request held on the trap unit's entry condition (``syn/unit_timing.sh
od_ext_access`` with ``od_pkg`` and ``od_fifo``, the flow above with ``repair_design``): 244
um2, worst setup slack +2006.9 ps, on a path from a write-queue count flop.


Unit synthesis of ``od_core`` at npu-control (the stock flow's synthesis as ``make synth``,
hierarchical; OpenSTA at the slow corner with the unit SDC of ``make pnr``: 30 % of the period
on the far side of every port, 50 ps clock uncertainty; no placement; indicative):

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - RTL
     - worst path
     - worst register to register
     - memory pipe
   * - before the changes of this page's request, drain, bypass and bit-reversed rules
     - -2415 ps (``periph_rsp_i`` to ``ydtcm_req_o``)
     - -1407 ps (W register to a store-buffer address register)
     - W view, FP and integer forwarding, indexed adder, region decode, store-buffer lookup,
       drain decision, DTCM request
   * - requests and drains from the claims, FP bypass from the W register, bit-reversed
       update in one chain
     - -1591 ps (``lp_restore_o``, hardware-loop unit)
     - -1077 ps (W register to the E2 exception register)
     - W view, forwarding, indexed adder, PMP compares, exception
   * - and forwarding from the W registers
     - -1554 ps (``lp_restore_o``)
     - -804 ps (W register to the E2 exception register)
     - forwarding, indexed adder, PMP compares, exception

The PMP check on the E2 address (this page's E2 row) takes the PMP compares off that path; it
has not been synthesized yet. What stays in E1 after the address adder is the region decode,
the store-buffer lookup into the E2 registers and the RAM address.

``od_mem_pipe`` alone (``od_agu``, ``od_lsu``, ``od_store_buffer``) at npu-control, before and
after the loads into the next row: Yosys ``read_slang``, ``synth -flatten``, ``dfflibmap`` and
``abc -D 2500`` with a driving cell BUFx2 and a load of 3.9 fF on the ASAP7 RVT slow-corner
NLDM libraries, then OpenROAD ``repair_design`` and ``report_checks`` at a 2500 ps clock,
every input arriving at the clock edge and every output required at the next (so the E1
inputs count as flops and the forwarding network in front of them is not included); no
placement, no wires; indicative only.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - worst slack (ps)
     - before
     - after
     - path
   * - register to register
     - -277
     - -369
     - ``od_agu``: the E2 bypass select of the pointer record, the modify adder, into the
       E2 update register (unchanged logic; the next-row incrementer and carry-save adder
       load the record select)
   * - DTCM core-port requests (X / Y)
     - +540 / +508
     - +781 / +663
     - address adder, region decode, request
   * - DTCM second-port requests (X / Y)
     - none
     - +733 / +696
     - the next row's carry-save adder or incrementer, request
   * - bank claims (X / Y), E1 refusal
     - +1135 / +1152, +1043
     - +962 / +942, +884
     - pointer record select, row offset and crossing, claims
   * - E1 results (exception, replay, store data)
     - -1
     - +224
     - address adder, four store-buffer lookups, replay (before: the E1 PMP check of the Y
       address, now in E2)

``od_lsu`` alone (with ``od_store_buffer``) at npu-control, before and after the per-byte
store-buffer merge: ``sh syn/unit_timing.sh od_lsu DIR rtl/pkg/od_pkg.sv
rtl/hwloop/od_hwloop_pkg.sv rtl/core/od_core_pkg.sv rtl/core/od_store_buffer.sv
rtl/core/od_lsu.sv`` (no make target: Yosys ``read_slang``, ``synth -flatten``, ``dfflibmap``,
``abc -D 2500`` on the ASAP7 RVT slow-corner libraries; OpenROAD ``repair_design`` and
``report_checks`` at a 2500 ps clock, every input at the clock edge and every output required
at the next edge, so the DTCM read data counts as arriving at the edge, without the RAM's
access time), then ``report_checks`` from and to the ports and registers named below; no
placement, no wires; indicative only.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - worst slack (ps)
     - before
     - after
     - path
   * - E2 data path: DTCM read data (``*dtcm_rsp_i.rdata``) to the E2 load result
       (``e2_rdata_o``, ``e2_word_o``, ``e2_word_hi_o``, ``e2_word_y_o``)
     - +2161
     - +2106
     - row select, forwarded select (before: per word; after: per byte), funnel shift,
       extension
   * - E2 registers to the E2 load result
     - +2027
     - +1964
     - offset and select flops to the same outputs
   * - E1 inputs to the E2 forwarding registers
     - +1024
     - +959
     - address adder, entry compares, youngest-entry byte select (before: into
       ``e2_fwd_data_q``; after: the same register)
   * - E1 inputs to any register
     - +1024
     - +908
     - before: the forwarding register; after: address adder into the store-buffer
       allocation address (logic unchanged)
   * - E1 inputs to the E1 outputs
     - +1075 (``e1_replay_o``)
     - +1130 (``e1_exc_o``)
     - the replay output is gone; the lookup reaches E2 registers only
   * - cell area (square micrometres)
     - 704.5
     - 682.9
     - Yosys ``stat`` on the Liberty libraries

Configuration
=============

``sb_entries``, ``xdtcm_base``, ``xdtcm_bytes``, ``ydtcm_base``, ``ydtcm_bytes``.
