===========================
Physical memory protection
===========================

Status: unit built, unit-tested and connected in the core (see "Integration in the core").

Function
========

RISC-V physical memory protection as the RISC-V privileged architecture defines it (section
"Physical Memory Protection"), in ``od_pmp`` (``rtl/pmp/``): ``Cfg.pmp_regions`` regions (8 in
npu-control, 4 in sensor-hub; the unit accepts 0 to 16), granularity 4 bytes (G = 0), address
modes OFF, TOR, NA4 and NAPOT, permissions R, W and X, and the lock bit L. It checks an
instruction fetch line, a load, the Y word of a dual X/Y load and a store in the same cycle,
the fetch under ``priv_i`` and the data accesses under ``ls_priv_i``.
The checks are combinational from registers and the address inputs: no pipeline stage is
added; the core uses them in F2 (fetch) and E2 (load, store and the Y word of a dual X/Y
load, on registered addresses). All sizes come from
``Cfg``; the configuration check at elaboration rejects more than 16 regions.

Interface
=========

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Dir
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - clock; asynchronous active-low reset (every region OFF, unlocked, ``pmpaddr`` 0)
   * - ``csr_addr_i[11:0]``
     - in
     - CSR address of the instruction in the CSR stage
   * - ``csr_hit_o``
     - out
     - the address is a PMP CSR of the unit (``0x3A0``-``0x3A3``, ``0x3B0``-``0x3BF``);
       combinational; the core raises illegal instruction for every other address (and for
       any CSR access from U mode, by its own privilege rule)
   * - ``csr_rdata_o[31:0]``
     - out
     - value of the addressed CSR, combinational; 0 when ``csr_hit_o`` = 0
   * - ``csr_we_i``, ``csr_wdata_i[31:0]``
     - in
     - write of the final value (the core applies CSRRS/CSRRC to ``csr_rdata_o`` first);
       takes effect at the end of the cycle; ignored when the address does not hit
   * - ``priv_i``
     - in
     - ``od_priv_e`` privilege of the three accesses being checked
   * - ``if_addr_i[31:0]``
     - in
     - address of a 64-bit fetch line; bits [2:0] are ignored
   * - ``if_fault_o[1:0]``
     - out
     - bit k: instruction access fault for the 4 bytes at line + 4k (X permission)
   * - ``ld_addr_i[31:0]``, ``ld_size_i``
     - in
     - load address and ``od_mem_size_e`` size
   * - ``ld_fault_o``
     - out
     - load access fault (R permission)
   * - ``st_addr_i[31:0]``, ``st_size_i``
     - in
     - store address and size
   * - ``st_fault_o``
     - out
     - store access fault (W permission)

CSRs
====

Sixteen entries are architectural, as the privileged architecture requires of an
implementation with PMP (it implements 0, 16 or 64 entries; the unimplemented ones are
read-only zero): ``pmpcfg0``-``pmpcfg3`` (``0x3A0``-``0x3A3``, one byte per entry) and
``pmpaddr0``-``pmpaddr15`` (``0x3B0``-``0x3BF``). Entries at or above ``Cfg.pmp_regions`` read 0
and ignore writes: in npu-control ``pmpcfg2``, ``pmpcfg3`` and ``pmpaddr8``-``pmpaddr15``; in
sensor-hub also ``pmpcfg1`` and ``pmpaddr4``-``pmpaddr7``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Rule
   * - ``pmpcfg`` byte
     - [0] R, [1] W, [2] X, [4:3] A (0 OFF, 1 TOR, 2 NA4, 3 NAPOT), [6:5] read 0, [7] L
   * - ``pmpaddr``
     - [31:0] = physical address [33:2]; all 32 bits are held (G = 0), including [31:30],
       which place a region above the 32-bit address space
   * - reserved R = 0, W = 1
     - WARL: a written byte with R = 0 and W = 1 is ignored and the byte keeps its old
       value; the other bytes of the same write are written
   * - lock
     - a byte with L = 1 and its ``pmpaddr`` ignore writes until reset; when entry i is
       locked and in TOR mode, ``pmpaddr(i-1)`` ignores writes too (``pmpcfg(i-1)`` stays
       writable); L = 1 locks an OFF entry as well
   * - write visibility
     - a write at the end of cycle t is seen by the checks from cycle t+1 (the core flushes
       and refetches after a PMP CSR write, timing chapter)

Matching and permission
=======================

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Rule
   * - TOR
     - entry i matches addresses y with ``pmpaddr(i-1)`` x 4 <= y < ``pmpaddr(i)`` x 4
       (bottom 0 for entry 0), whatever ``pmpcfg(i-1)`` holds; nothing when bottom >= top
   * - NA4
     - the 4 bytes at ``pmpaddr`` x 4
   * - NAPOT
     - ``pmpaddr`` with t trailing ones: 2^(t+3) bytes, naturally aligned; all ones covers
       the whole 34-bit space
   * - priority
     - the lowest-numbered matching entry decides, and must contain every byte of the access
   * - U mode
     - allowed only by a deciding entry with the permission; no match: fault (when at least
       one region is implemented)
   * - M mode
     - an unlocked deciding entry allows; a locked one needs the permission; no match:
       allowed
   * - MPRV
     - the load, Y-load and store checks use ``ls_priv_i``, the effective privilege of data
       accesses (``mstatus.MPP`` when ``mstatus.MPRV`` = 1, else the current mode); the fetch
       checks use ``priv_i``
   * - Y word of a dual X/Y load
     - ``ld2_addr_i``, a word at any alignment: R permission under ``ls_priv_i``; when it
       crosses a 4-byte boundary, also the next granule (``ld2_hi_waddr_i``), with the rule
       of a crossing load below; ``ld2_fault_o``
   * - fetch line
     - the two 4-byte halves of the line are checked as separate accesses, one fault bit
       each. Regions are 4-byte granular, so each half is either wholly inside or wholly
       outside every region. An instruction faults when any half it occupies faults; a
       32-bit instruction that straddles two halves, or two lines, is thereby checked as two
       accesses, the decomposition the privileged architecture allows for a misaligned
       fetch (``mtval`` as the programmer's model states: pc, or pc + 2 when only the second half
       faults)
   * - load and store
     - checked at the 4-byte granule of the first byte; a naturally aligned access and a
       halfword at offset 1 lie inside one granule, so this is the exact rule. A load that
       crosses a 4-byte boundary inside its 8-byte row (address bit 2 = 0: a halfword at
       offset 3, a word at offset 1 to 3) is also checked at the next granule; a load that
       crosses into the next 8-byte row too. The next granule is ``ld_hi_waddr_i`` when
       ``ld_hi_valid_i`` is set (the core sets it: the LSU registers the word after the
       load's word in E2, formed in E1 beside the address adder, so no adder follows the E2
       register here), else ``{granule[31:1], 1}`` inside the row (no adder), a load into
       the next row then always faulting. One more compare per region beside the first, in
       parallel; the load faults unless both granules are allowed and the same region
       decides both: the lowest-numbered region matching any byte must hold every byte, the
       privileged architecture's rule. A store crossing a 4-byte boundary always faults: the
       LSU raises the misaligned exception for every such store, which has the higher
       priority, so the fault is never reported

Microarchitecture
=================

Per region the unit holds ``pmpcfg`` (6 bits), ``pmpaddr`` (32 bits), and two values derived
from them at write time and registered with them: the NAPOT mask (``~(a ^ (a + 1))`` for
NAPOT, all ones for NA4) and the masked base (``a & mask``). A write of either CSR of an
entry recomputes them from the value after the write, so the check path has no adder. Each
check forms the granule index (address bits [33:2], [33:32] = 0) and compares it, for every
region, with the masked base (one masked equality) and with ``pmpaddr(i)`` and
``pmpaddr(i-1)`` (two magnitude compares for TOR); the region's mode selects the result. A
priority select keeps the lowest-numbered match; the permission of each region for the
check's kind and ``priv_i`` is formed from the registers in parallel; the fault is one AND-OR
of the two. Depth: a 32-bit compare, a mode select, an 8-input (16 at most) priority prefix
and an AND-OR. The five checks (two fetch halves, load, Y load, store) are independent
copies.

Assertions (with ``OD_ASSERT_ON``): the priority select is one-hot or zero and non-zero
exactly when a region matches; every fault output is known; a locked entry's ``pmpcfg`` and
``pmpaddr`` never change, nor the ``pmpaddr`` below a locked TOR entry; R = 0 with W = 1 is
never held; the masked base has no bit outside its mask.

Verification
============

Unit testbench ``dv/unit/pmp/`` (top ``od_pmp_tb``, parameter ``CfgSel``: 0 npu-control, 1
sensor-hub; file list ``od_pmp_tb.f``). Its reference model is written from the privileged
architecture: regions as byte ranges on the 34-bit address, an access as a list of bytes, the
CSR write rules as stated above. Every cycle it drives a random CSR access (writes to the
implemented and unimplemented entries and to addresses outside the map; every mode, random
permissions including the reserved one, random reserved bits, locks), a random privilege, a
fetch line, a load and a store with addresses near region boundaries, in a few address
windows and anywhere, and checks ``csr_hit_o``, ``csr_rdata_o`` and every fault bit. Epochs
begin with a reset under traffic, then a burst of CSR writes, then mixed traffic; the lock
probability rises from epoch to epoch. It prints ``pmp: N checks, M mismatches`` and fails on
a mismatch, on fewer than 300,000 checks, or when a class of stimulus (each mode deciding an
allowed and a denied access, U and M accesses matching nothing, partial matches, locked
entries deciding M accesses, writes to locked bytes, to locked ``pmpaddr``, below a locked TOR
entry, reserved writes, loads crossing a granule inside their row allowed and denied) was
never exercised. A load crossing a granule inside its 8-byte row is checked against the
model's access of all its bytes; a load into the next row and a crossing store must fault.

Build and run (from the repository root)::

  verilator --binary --timing --assert -DOD_ASSERT_ON -j 0 --x-initial unique \
    --x-assign unique --timescale 1ps/1ps lint/verilator.vlt -CFLAGS "-O1 -std=c++17" \
    -GCfgSel=N +incdir+rtl/pkg +incdir+dv/unit/pmp +incdir+dv/model \
    -f dv/unit/pmp/od_pmp_tb.f --top-module od_pmp_tb
  obj_dir/Vod_pmp_tb +verilator+rand+reset+2 +verilator+seed+S +seed=S

Run for this release: seeds 1, 2, 3, 7, 11 and 42 on both configurations, each about 730,000
checks with no mismatch; with the check of both granules of a load inside its row, seeds 1
and 2 on both configurations (about 850,000 checks each, no mismatch, about 1,000 denied and
1,500 allowed such loads each), and the RTL without the same-region condition on the two
granules fails seed 1 (71 mismatches). Verilator ``-Wall`` lint and slang of ``od_pmp`` in both
configurations (through a wrapper that instantiates it) are clean. Seventeen single-line faults
planted in the RTL by hand (compare bounds, NAPOT and NA4 masks, TOR lock, lock and reserved
write rules, M-mode rule, no-match rule, priority, reserved bits, fetch half index, crossing
rule, derived-value update, permission select, read-back) were each caught by the testbench
without the assertions. Not yet run: the unit in the core (integration, the fault causes and
``mtval``), coverage measurement, formal proof.

Integration in the core
=======================

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Rule
   * - instance
     - ``od_core`` holds ``od_pmp``; ``priv_i`` is the current privilege of the CSR file,
       ``ls_priv_i`` its load and store privilege (``od_commit`` ``ls_priv_o``: ``MPP`` when
       ``mstatus.MPRV`` = 1). A write of ``mstatus`` that changes the load and store
       privilege flushes and refetches the next instruction, like a PMP CSR write, so no
       access checked under the old privilege executes; an MRET to U clears MPRV
   * - CSRs
     - through the CSR file at W, like the other CSRs (``csr_hit_o`` makes the address
       exist; from U mode every PMP CSR is illegal by the privilege rule); a write flushes
       E2, E1, D and the front end and refetches the next instruction, so no instruction
       fetched or checked under the old setting executes after it
   * - load and store
     - E2: ``ld_addr_i`` and ``st_addr_i`` are the registered address of the slot-0 access in
       E2 with its size, so the magnitude compares of TOR regions never follow the E1 address
       adder in one cycle; a denied access (a DTCM load or store, or an access performed at W,
       which is then not performed) is a load or store access fault with ``mtval`` the
       address, after the misaligned and range checks of E1, raised from E2 into W. The Y
       half of a dual X/Y load (``ld2_addr_i`` and ``ld2_hi_waddr_i``, registered by the
       LSU in E2) is checked in E2 too: a denied Y word is a load access fault with
       ``mtval`` the Y address, after the X and Y misaligned and range checks of E1, and
       before the X PMP check (``od_core`` gives the Y fault priority)
   * - fetch
     - F2: ``if_addr_i`` is the line in F2 (from the ITCM, the loop buffer or AXI); the line
       is marked faulting when a half it presents is denied: half 0 when the fetch pc lies
       in it, half 1 when the line's last valid halfword does. The align unit marks every
       instruction of a faulting line, so when only half 1 is denied an instruction in an
       allowed half 0 of the same line faults too (a region boundary that is 4 mod 8 inside
       code is not exact); ``mtval`` is the pc of the instruction. A faulting line is never
       filled into the loop buffer. Fetch granularity, the specification's: X permission is
       exact for regions whose code boundaries are 8-byte aligned; at a boundary that is 4 mod
       8, the instructions of the allowed half of the line that holds the boundary fault too
       (deterministically, every time they are fetched). Code regions for user mode are
       therefore placed on 8-byte boundaries

Top-level test ``pmp`` (both configurations, against the reference model's PMP, written from
the privileged architecture): WARL rules, user mode under NA4, NAPOT and TOR entries (allowed
and denied loads and stores, priority of a lower-numbered entry, no match for a load and for
a fetch), machine mode with unlocked and locked entries, lock rules for ``pmpcfg``,
``pmpaddr`` and the ``pmpaddr`` below a locked TOR entry. The user-mode test opens the whole
address space with entry 0 (NAPOT), since user mode with no matching entry now faults.
``pmp_plxy_user``: a user-mode dual X/Y load whose Y word is in a machine-only region faults
with ``mtval`` the Y address and changes nothing; an allowed Y word loads. ``mprv``: loads
and stores under ``MPRV`` = 1 with ``MPP`` = U checked as user accesses right after the
``mstatus`` write, ``MPP`` = M, and MPRV cleared by an MRET to U (a known failure until the
reference model applies MPRV). The unit testbench drives ``ls_priv_i`` independently of
``priv_i`` and checks ``ld2_fault_o`` against its model.

Configuration
=============

``pmp_regions`` (0..16; shipped 8 and 4).
