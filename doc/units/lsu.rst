==========================================
Load-store unit and address generation
==========================================

Status: implemented in this release: base-ISA loads and stores, the store buffer with two
lookup ports and the X and Y DTCM ports (``od_lsu``, ``od_store_buffer``), the pointer
registers and address modes (``od_agu``), the pointer loads and stores and the dual X/Y load
PLXY, all in ``rtl/core``. Checked against the reference model at the top level (``dsp_agu``,
``dsp_plxy``, ``dsp_pred``, the ``dspcore`` random streams, ``bench_fir``) and timed
(``timing_plxy``, ``timing_pred_off``). The peripheral region and the AXI master port are not
reached yet (access fault).

Function
========

Slot-0 loads and stores to X and Y DTCM (later the peripheral region and the AXI master
port), a dual X/Y load as one instruction, the pointer registers with post/pre-modify,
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
       two adders and a compare; bit-reversed: a reversed-carry adder); misalignment and range
       checks; store-buffer lookup; DTCM read request registered into the RAM, or store-buffer
       allocation. A request is raised only when no other unit holds E1, so a granted read
       always moves to E2.
   * - E2
     - TCM word returns; forwarded bytes merged; lane aligned and extended; ``err`` is a
       precise load access fault
   * - W
     - oldest uncommitted store marked committed; pointer registers committed; flush drops
       uncommitted entries; committed entries always drain

Interfaces
==========

``xdtcm_req_o`` / ``xdtcm_rsp_i`` and ``ydtcm_req_o`` / ``ydtcm_rsp_i`` (``od_tcm_req_t`` /
``od_tcm_rsp_t``, 64-bit, ``gnt`` in the request cycle, data one cycle after the grant). PLXY
drives both ports in the same cycle; an ordinary access uses the port of its address.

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
       order from the head in cycles where the load path does not use that TCM
   * - forwarding
     - per requested byte, the youngest entry of the same TCM and word that writes it; full
       coverage forwards with no TCM read; partial coverage holds the load in E1 until those
       entries drain
   * - pointer file
     - p, m, b, l (32 bits) and mode (2 bits) for p0..p7, twice: a speculative file read and
       written in E1 (the update of a pointer instruction is written at the end of its E1, so
       the next pointer instruction uses it with no stall) and an architectural file written
       at W when the instruction retires; a flush at W reloads the speculative file from the
       architectural one (including that cycle's commit). Both reset to zero

Hazards
=======

Address modes (``od_agu``): [p]; [p] then p += m; p += m then [p]; [p + rs2]. The modify
follows the pointer's mode: linear p + m; modulo (l != 0): t = p + m, minus l when
t >= b + l, plus l when t < b (unsigned compares, any alignment of b and l); bit-reversed
(l != 0): b + the reversed-carry sum of p - b and m over the bits below the highest set bit
of l (the carry runs from that bit down to bit 0 and leaves at bit 0, so it also reaches the
byte-offset bits). Mode 3 written by PMODE is taken as linear. A pre-modify address is the
modified pointer, formed in the same E1 cycle. PLXY: X word through p0..p3, Y word through
p4..p7, each post-modified or not; both reads are issued in the same cycle on the two ports,
each with its own store-buffer lookup (the X lookup on the X DTCM, the Y lookup on the Y
DTCM); E1 holds until both ports grant in the same cycle. Fault order of PLXY: X misaligned,
X outside the X DTCM, Y misaligned, Y outside the Y DTCM; mtval is the faulting address.

Full store buffer: the store waits in D. TCM not granting (AXI slave starvation grant): the
access holds E1. PLXY X address outside X DTCM or Y address outside Y DTCM: load access fault,
no register or pointer written. Pointers have no scoreboard row: only pipe-0 instructions
read or write them. Load data of either PLXY destination is forwarded from W: a consumer at
distance 1 stalls once; in the FIR inner loop each MAC2.HQ reads the registers of the PLXY
two pairs earlier and pairs with the PLXY that reloads them.

Measured (make test): ``timing_plxy``: PLXY with post-modify of both pointers, one per cycle,
the same as without modify; MAC2.HQ paired with PLXY, one pair per cycle. A dual X/Y load and
an AXI slave burst hitting one bank in the cycle a modulo pointer wraps waits for the AXI
slave port at the top level (not yet tested). Data accesses to the ITCM fault. Misaligned accesses trap.

Configuration
=============

``sb_entries``, ``xdtcm_base``, ``xdtcm_bytes``, ``ydtcm_base``, ``ydtcm_bytes``.
