==========================================
Load-store unit and address generation
==========================================

Status: implemented in this release: base-ISA loads and stores, the store buffer with two
lookup ports and the X and Y DTCM ports with bank claims (``od_lsu``, ``od_store_buffer``),
the pointer registers and address modes (``od_agu``), the pointer loads and stores and the
dual X/Y load PLXY, and the accesses outside the TCMs performed at W (``od_serial_access``),
all in ``rtl/core``. Checked against the reference model at the top level (``dsp_agu``,
``dsp_plxy``, ``dsp_pred``, ``axi_mem``, ``axi_errors``, ``irq_periph``, the ``dspcore``
random streams, ``bench_fir``, ``lsu_bitrev_wrap``) and timed (``timing_plxy``,
``timing_pred_off``).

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
     - address (rs1 + imm, or pointer, pointer + m, pointer + rs2); pointer update (modulo:
       three candidate sums and compares in parallel, one select; bit-reversed: one
       reversed-carry adder on the offset bits); misalignment and range checks, the PMP check
       of a dual load's Y address (from flops);
       store-buffer lookup; the DTCM read registered into the RAM, or the store-buffer
       allocation. The read is made in every cycle E1 advances (the stall comes from flops)
       for a live load on every DTCM port whose banks it claims, whatever its predicate, a
       kill by an older mispredict, its late address, alignment or store-buffer hit: a TCM
       read has no side effect, an address outside that TCM is answered with an error the
       load ignores, and the data is dropped with the instruction or replaced by the
       forwarded bytes in E2. A load partly covered by the store buffer is marked for replay;
       an access outside the TCMs is marked for W
   * - E2
     - TCM row returns; forwarded words merged; the bytes at the address shifted down (a
       funnel shift of the row's two words for a misaligned load) and extended; ``err`` is a
       precise load access fault; the PMP check of the registered address (``od_pmp`` in
       ``od_core``): a denied load, store or access at W becomes a precise access fault in W,
       writes nothing and is not performed (a denied store's entry is dropped by the trap's
       flush)
   * - W
     - oldest uncommitted store marked committed; pointer registers committed; a replay
       flushes and refetches the load; an access outside the TCMs is performed
       (``od_serial_access``); a flush drops uncommitted entries; committed entries always
       drain

Interfaces
==========

``xdtcm_req_o`` / ``xdtcm_rsp_i`` and ``ydtcm_req_o`` / ``ydtcm_rsp_i`` (``od_tcm_req_t`` /
``od_tcm_rsp_t``, 64-bit, data one cycle after the request). ``xclaim_o`` / ``yclaim_o``: the
banks the core may request this cycle, from flops: the banks of a pointer load's addresses
([p], pre- and post-modify, PLXY: the pointer registers are read from flops at the start of
E1), every bank of both DTCMs for a base + offset or indexed load, and the bank of the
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
uncommitted entry. The peripheral port and the data side of the bus interface unit are driven
by ``od_serial_access`` at W.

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
     - per requested byte, the youngest entry of the same TCM and word that writes it; full
       coverage forwards with no TCM read; partial coverage replays the load from W
   * - pointer file
     - p, m, b, l (32 bits), mode (2 bits) and the pointer after one modify for p0..p7,
       twice: a speculative file and an architectural file. The update of a pointer
       instruction is written into the E2 register in every cycle E1 advances, with a valid
       bit from its predicate and kill; the speculative file applies it one cycle later and
       E1 reads through a bypass of it, so the next pointer instruction uses it with no stall
       and a [p], pre- or post-modify address is a select of flops. The architectural file is
       written at W when the instruction retires; a flush at W reloads the speculative file
       from it (including that cycle's commit). An access performed at W keeps its update
       in the W register while it is held (the flush of its first held cycle drops only the
       younger updates) and commits it once, in the cycle it completes and retires; the
       flush of that cycle gives the refetched instructions the new pointer. A faulting
       access commits nothing. Both reset to zero
   * - access at W
     - ``od_serial_access``: a flop for "held" and one for "issued, waiting for data"; the
       request leaves from the W registers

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
each post-modified or not; both reads are made in the same cycle on the two ports, each with
its own store-buffer lookup (the X lookup on the X DTCM, the Y lookup on the Y DTCM); a
partial overlap of either replays. Fault order of PLXY: X misaligned, X outside the X DTCM,
Y misaligned, Y outside the Y DTCM or denied by PMP (E1), X denied by PMP (E2); mtval is the
faulting address.

Full store buffer: the store waits in D. PLXY X address outside X DTCM or Y address outside
Y DTCM: load access fault, no register or pointer written. Pointers have no scoreboard row:
only pipe-0 instructions read or write them. Load data of either PLXY destination is
forwarded from W: a consumer at distance 1 stalls once; in the FIR inner loop each MAC2.HQ
reads the registers of the PLXY two pairs earlier and pairs with the PLXY that reloads them.

Accesses outside the TCMs (peripheral region: 32-bit only; AXI: any size) follow the memory
attributes of the programmer's model and the timing chapter's "Accesses outside the TCMs":
performed at W, never speculative, never repeated. An AXI read error or a peripheral error is
a precise load access fault at the load (mtval its address); an AXI write error is the
imprecise bus error.

Data accesses to the ITCM (any size, aligned; not PLXY) are performed at W like those through
the AXI master port: ``od_serial_access`` drives them on its data port, and ``od_top`` steers a
request whose address is in the ITCM to the ITCM's core port, which fetch does not get in
that cycle (programmer's model, memory map; timing chapter, accesses outside the TCMs). A
store to the ITCM is not buffered: it is written when it retires.

Measured (make test): ``timing_plxy``: PLXY with post-modify of both pointers, one per cycle,
the same as without modify; MAC2.HQ paired with PLXY, one pair per cycle.

Misaligned loads. A TCM read returns a 64-bit row of one bank (``od_tcm``: banks interleaved
on address bit 3), so a LH, LHU, LW, FLW, PLW or PLH whose bytes lie in one row of the X or
the Y DTCM (a halfword at a row offset other than 7, a word at 0 to 4) is performed with the
read an aligned load makes: the request, the bank claims and the refusal stall do not change
(they never read the late address), and E2 takes the bytes at the address from the row by a
byte shift of its two words ``{upper, lower} >> 8 * addr[1:0]``, the lower one selected by
``addr[2]``. The store-buffer lookup of a load that runs past its word (``addr[2]`` = 0 then)
covers both words: the first lookup the word at ``addr[31:2]``, the second (the Y lookup of a
dual load) the upper word of the row with the bytes past the first; each word forwards when
fully covered and is read from the DTCM when not covered, and partial coverage of either
replays. ``od_pmp`` checks both granules of such a load on the registered E2 address. In E1
the misaligned exception (cause 4) is raised for every other misaligned load: one that runs
into the next row (the next row is in the other bank, or in the next row of bank 0, which one
read of one port cannot reach), a PLXY half, and any load outside the DTCMs (ITCM, peripheral
region, AXI: performed at W without splitting); misaligned stores raise cause 6 in every
region. A load that leaves a DTCM crosses a row first, so it traps as misaligned. Measured
(make test): ``misaligned`` and ``lsu_misaligned_q15`` (every size at every byte offset of
four X DTCM rows across the bank and row boundaries and of two Y DTCM rows against byte
loads, PLW and PLH with post- and pre-modify, store-buffer overlap of either word, a two-tap
Q15 filter over an unshifted sample buffer); ``fp_misaligned``, ``dsp_agu``: the traps.

Timing
======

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

Configuration
=============

``sb_entries``, ``xdtcm_base``, ``xdtcm_bytes``, ``ydtcm_base``, ``ydtcm_bytes``.
