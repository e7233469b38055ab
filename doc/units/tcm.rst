=========================
Tightly coupled memories
=========================

Status: in this release (``rtl/tcm/od_tcm.sv``, ``od_ram_1p`` in ``rtl/common``); the slave
ports belong to the AXI slave (``od_axi_slave``).

Function
========

Three instances: ITCM, X DTCM, Y DTCM. Each has ``Cfg.tcm_banks`` (2) banks of 64-bit words
interleaved on address bit 3, a core port and a slave port, and a per-bank arbiter. Splitting
data memory into independent X and Y memories, each in banks, follows "Scalable DSP Core
Architecture Addressing Compiler Requirements", section 2.7, Multiple Memory Banks.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Instance
     - npu-control (words per bank)
     - sensor-hub (words per bank)
   * - ITCM
     - 64 KB (4096)
     - 8 KB (512)
   * - X DTCM
     - 64 KB (4096)
     - 4 KB (256)
   * - Y DTCM
     - 64 KB (4096)
     - 4 KB (256)

Interfaces
==========

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Port
     - Protocol
   * - ``core_req_i`` / ``core_rsp_o``
     - ``od_tcm_req_t`` / ``od_tcm_rsp_t``: ``rvalid``/``rdata`` one cycle after a granted
       read; ``rdata`` is 0 in every cycle without ``rvalid``; a write returns no ``rvalid``.
       ``gnt`` is combinational in the request cycle and is 0 only for a request to a bank in
       a refused cycle, which a core that reads ``core_refuse_o`` never makes
   * - ``core_claim_i``
     - ``Cfg.tcm_banks`` bits from the core's flops: the banks the core may request this
       cycle, a superset of the bank it requests (checked by an assertion). The slave is
       kept off a claimed bank outside its forced slot
   * - ``core_refuse_o``
     - ``Cfg.tcm_banks`` bits, each the output of a flop: bit b high marks a refused cycle on
       bank b (the slave's forced slot, or the write cycle of a read-merge-write), decided at
       the end of the previous cycle; a core request to bank b is refused in it (``gnt`` = 0)
   * - ``core_next_req_i`` / ``core_next_rsp_o``
     - second core read (tied off when unused): a read of another bank than
       ``core_req_i``'s in the same cycle, granted like the core port (not in a refused
       cycle, not on a bank the slave wins), never held; ``rvalid``/``rdata`` one cycle after
       the grant. A request outside the TCM, or to the core port's bank, is refused. The ITCM
       uses it for fetch's next-line word (fetch page, section "Alignment of a fetch
       target"); the claim covers both banks then
   * - ``slv_req_i`` / ``slv_rsp_o``
     - same protocol as the core port; ``gnt`` depends on the slave's request,
       ``core_claim_i`` and the refused-cycle flops only, never on ``core_req_i``; a refused
       slave holds its request
   * - out of range
     - a request outside [Base, Base + Bytes) is granted at once, changes nothing and returns
       ``rvalid`` = 1, ``err`` = 1, ``rdata`` = 0 one cycle later
   * - backdoor
     - behavioural RAM model only: ``gen_bank[b].u_ram.mem_q`` holds the data (bank b word w
       is the TCM's 64-bit word w x banks + b) and ``gen_bank[b].u_ram.check_q`` the check
       bits. The ASAP7 macro mapping has no backdoor
   * - ``CoreHonoursRefuse``
     - parameter, 1 by default: an assertion checks that the core never requests a bank in a
       refused cycle. 0 for a core that holds a refused request on ``gnt`` instead

In this release the X and Y DTCMs take the claim from the load-store unit's flops and set
``CoreHonoursRefuse`` to 1: the core never requests a refused bank and never needs the
combinational ``gnt``. The ITCM's core port carries fetch and the core's data accesses to the
ITCM, which are performed at W (load-store unit page): ``od_top`` gives the port to the data
access in its request cycle (the steering decodes the W registers' address) and refuses fetch
then, and returns the response of the cycle after a granted data read to the data port. The
ITCM's ``core_claim_i`` is the bank its core request addresses and the bank of
``core_next_req_i`` (fetch's next word), and ``CoreHonoursRefuse`` is 0: fetch learns of a
refused cycle from ``gnt`` and holds its request; the data access, whose bank is claimed,
takes its grant from ``core_refuse_o`` of its bank (a flop), which equals ``gnt`` for a
claimed request (asserted in ``od_top``), so no late signal reaches the access at W; the
next-word read takes a bank the core port leaves free and is not repeated when refused.

Words, lanes and check bits
===========================

A bank word is 64 data bits in two 32-bit lanes, each with 7 check bits beside it (the width
of a SECDED code over 32 bits). In this release every write of a lane writes its check bits
as zeros; they are reserved for SECDED and never read. A lane is always written whole: the
platform's macros have no write mask.

- A write whose byte enables cover each lane fully or not at all (a 32-bit or 64-bit store,
  a full AXI beat) writes the covered lanes in its grant cycle.
- A write with a lane partly covered (a byte or halfword store, a narrow or strobed AXI
  beat) is a read-merge-write: the word is read in the grant cycle, and in the next cycle
  the read data, with the enabled bytes replaced, is written to the touched lanes. That
  write cycle takes the bank: neither port is granted it, and ``core_refuse_o`` announces it
  from a flop set in the grant cycle, so the core never sees a late refusal.
- The bank takes no access between the read and the write of a merge, so no write is ever
  pending on a word that another access reads: no bypass is needed. The merge uses the RAM's
  read data in the one cycle it is valid.

Arbitration
===========

Per bank b, every cycle, from flops only:

- In the write cycle of a read-merge-write the bank takes that write and nothing else.
- Otherwise the slave is granted bank b when it requests b and either ``core_claim_i[b]`` is
  0 or this cycle is its forced slot on b.
- The core is granted every request except one to a bank in a refused cycle.
- A counter counts the consecutive cycles in which the slave requests bank b and is refused;
  a grant, or a cycle in which the slave does not request b, clears it, and the write cycle
  of the slave's own read-merge-write does not count. The cycle after the
  ``Cfg.slv_starve_limit``-th refusal is the forced slot. If that cycle is the write cycle of
  a core read-merge-write granted in the previous cycle, the write takes the bank and the
  next cycle is the forced slot. The slave is therefore refused at most
  ``slv_starve_limit`` + 1 consecutive cycles (``slv_starve_limit`` without a core sub-word
  write at the limit) and granted in the next one.
- The claim is conservative: a cycle in which the core claims b and does not request it is
  not given to the slave (the bank stays idle), and counts as a refusal.

Both ports are granted in the same cycle when they use different banks. The SymbiYosys proof
(``dv/formal/od_tcm.sby``, ``make formal``) proves, with the core's side of the contract
assumed (the claim covers the requested bank; no request to a bank in a refused cycle): one
grant per bank and none in a merge's write cycle, the core granted outside refused cycles and
refused in them, ``core_refuse_o`` equal to the forced slot or write cycle registered from
the port traffic, the slave's grant a function of its request, the claim and the refused-cycle
flops only, and the slave's bound. The same properties are concurrent assertions in
``od_tcm`` and run in every simulation. The merged data is checked by simulation: the AXI
slave's unit test compares every byte against a model under random strobes, and the top-level
tests retire every sub-word store and later load against the reference model.

Elaboration check: ``slv_starve_limit`` is at least 3. A dual X/Y load needs an X bank and a
Y bank in one cycle. On one bank the slave refuses the core in bursts of at most two cycles
(a forced slot and, for a sub-word slave write, its write cycle), each followed by at least
``slv_starve_limit`` cycles without one. With a limit of 2 or less the bursts of the X and Y
DTCMs can alternate and refuse the dual load in every cycle; with 3 or more, every five
consecutive cycles hold one in which neither refuses. The write cycles of the core's own
sub-word stores are left out of this bound: the core chooses when to drain a store. (Without
read-merge-writes a limit of 2 would do: bursts of one cycle.)

RAM macros
==========

Each bank is one ``od_ram_1p``; the technology wrapper chooses the macros by depth
(``OD_TECH_ASAP7``; the behavioural model otherwise):

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Configuration
     - Macros per bank
     - Per TCM
   * - npu-control (4096 words)
     - per lane two ``fakeram7_2048x39`` (32 data and 7 check bits side by side): 4
     - 8 (24 in all, against 384 ``fakeram_512x8`` before)
   * - sensor-hub ITCM (512 words)
     - per lane two ``fakeram7_256x32`` (data) and one ``fakeram_512x8`` (check bits): 6
     - 12
   * - sensor-hub DTCM (256 words)
     - per lane one ``fakeram7_256x32`` and one ``fakeram_512x8`` (half its depth used): 4
     - 8

In sensor-hub the data of a lane sits in its own 32-bit macros, so a 32-bit store needs no
merge in either configuration. The macros have no simulation model in the platform; the
project's models (``rtl/common/tech``) give read data only in the cycle after a read, and the
behavioural model follows the same read-data contract (X in every other cycle). The
top-level tests listed with the configurations ``npu-control-asap7`` and
``sensor-hub-asap7`` run on the macro models, loading the program through the AXI slave.
The RAM contents are not initialized by hardware: the testbench loads the behavioural arrays
while reset holds the core, which an initialization sequence after reset would overwrite.
SECDED will need the check bits of every word written before its first read.

State
=====

RAM contents (no reset); per bank a starvation counter, the forced-slot, merge and refused
flops (reset 0) and the merge's address, data and byte enables (no reset, loaded with the
grant); the read-response registers.

Hazards
=======

A refused cycle costs the core at most one cycle on that bank (a fetch bubble or an E1
wait), known from ``core_refuse_o`` at the start of the cycle. A sub-word store takes its
bank for two cycles. The counter guarantees the slave progress; without sub-word slave
writes it cannot refuse the core more than one cycle in ``slv_starve_limit`` + 1 on one bank,
with them two cycles in ``slv_starve_limit`` + 2.

Timing (standalone synthesis of ``od_tcm`` at npu-control with the macros, Yosys and
OpenSTA at the slow corner, high-fanout nets buffered, no placement or wires; indicative):
2,038 cells besides the 8 macros; worst internal path 0.48 ns (a control flop to a macro
address); the merge path from the macro's read data to its write data 0.42 ns including the
218 ps macro access (the macros' Liberty views are typical-corner only); with the core
address arriving 1.5 ns into the cycle, 0.57 ns of slack remain at the macro enables.

Configuration
=============

``tcm_banks``, ``slv_starve_limit`` (at least 3), the base and size of each TCM.
