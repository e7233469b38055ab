=========================
Tightly coupled memories
=========================

Status: in this release (``rtl/tcm/od_tcm.sv``, ``od_ram_1p`` in ``rtl/common``); the slave
ports belong to the AXI slave (``od_axi_slave``). SECDED ECC (section "ECC") is built and
tested in the TCM unit under ``Cfg.tcm_ecc`` = 1 for the next release; both shipped
configurations set ``tcm_ecc`` = 0 and the core does not yet react to its error indications.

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
   * - ``ecc_ctrl_i`` / ``ecc_o``
     - ECC control and outputs (``od_tcm_ecc_pkg``; section "ECC"). The control input
       defaults to 0; with ``Cfg.tcm_ecc`` = 0 it is ignored and ``ecc_o`` is 0. ``od_top``
       leaves the control at its default and the outputs unused in this release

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
of a SECDED code over 32 bits). With ``Cfg.tcm_ecc`` = 0 (both shipped configurations) every
write of a lane writes its check bits as zeros and they are never read; with 1 they hold the
lane's SECDED check bits (section "ECC"). A lane is always written whole: the platform's
macros have no write mask.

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
With ``Cfg.tcm_ecc`` = 0 the RAM contents are not initialized by hardware: the testbench
loads the behavioural arrays while reset holds the core. With ECC, the initialization engine
(section "ECC") writes every word after reset when enabled. The wrapper stores and returns
the check bits on both mappings: beside the data in ``fakeram7_2048x39`` (bits 32 to 38 of
each macro word) at npu-control, and in bits 0 to 6 of the ``fakeram_512x8`` check macros at
sensor-hub (bit 7 written as zero); with ``tcm_ecc`` = 0 the check bits written are zeros.

ECC
===

Built for the next release and tested in the TCM unit (``dv/unit/tcm``), selected by
``Cfg.tcm_ecc`` = 1. Both shipped configurations set 0: the TCM is then the TCM described
above, bit for bit and cycle for cycle (the ECC logic is not elaborated, the check bits are
written as zeros). The core's reactions to an error (a replay on a correctable error in a
load or fetch, a precise fault on an uncorrectable one) belong to the load-store and fetch
units and are not built; see "What is integrated".

Code
----

A (39,32) Hsiao SECDED code (odd-weight-column code) on every 32-bit lane: 32 data bits
d[31:0] and 7 check bits c[6:0]. Column j of the parity-check matrix H for data bit j is the
7-bit value below (bit i set: check bit i covers d[j]); the column of check bit i is the unit
vector with bit i set. Check bit i is the XOR of the data bits whose column has bit i set.
The data columns are the 35 weight-3 columns of 7 bits in increasing order without
``0x07``, ``0x19`` and ``0x62``, so each check bit covers 13 or 14 data bits (rows 0 and 1:
13, rows 2 to 6: 14). The table is a constant of ``rtl/tcm/od_tcm_ecc_pkg.sv``, written by
hand; the testbench's model retypes it from this page.

.. list-table:: Columns of H for the data bits (hexadecimal)
   :header-rows: 1

   * - d[j], j =
     - +0
     - +1
     - +2
     - +3
     - +4
     - +5
     - +6
     - +7
   * - 0
     - 0b
     - 0d
     - 0e
     - 13
     - 15
     - 16
     - 1a
     - 1c
   * - 8
     - 23
     - 25
     - 26
     - 29
     - 2a
     - 2c
     - 31
     - 32
   * - 16
     - 34
     - 38
     - 43
     - 45
     - 46
     - 49
     - 4a
     - 4c
   * - 24
     - 51
     - 52
     - 54
     - 58
     - 61
     - 64
     - 68
     - 70

Decoding: the syndrome is the stored check bits XOR the check bits recomputed from the
stored data. 0: no error. Equal to a column: a single-bit error at that bit, corrected (a
check-bit column leaves the data as stored). Any other nonzero value (even weight: two bits;
an unused odd-weight value: three or more) is uncorrectable. The all-zero lane is a code
word. ``od_secded_enc`` (four XOR levels) and ``od_secded_dec`` (syndrome, then 32 column
compares and the correction) are combinational.

Encoders and decoders
---------------------

- One encoder per lane per bank on the RAM's write data, after the write multiplexer: every
  write path passes through it (core write, slave write, the merged word of a
  read-merge-write, the write-back of a corrected word, the initialization engine).
- One decoder per lane per bank on the RAM's read data. A bank performs one access per
  cycle, so the decoder of a bank serves whichever read the bank performed in the previous
  cycle: the core port, the second read port, the slave port, the read of a merge or a
  scrub read; a per-bank register records the source and word of each read.
- Core port and second read port: ``rdata`` is the stored data, uncorrected, at the
  unchanged latency (the decoder is beside the read data, not in its path). The error
  indication is registered: ``ecc_o.core`` and ``ecc_o.next`` are valid in the cycle after
  ``rvalid``, two cycles after the grant, for that cycle only.
- Slave port: corrected inline, ``rdata`` is the corrected word at the unchanged latency. An
  uncorrectable error in either lane answers ``err`` = 1 with ``rdata`` = 0 (the AXI slave
  turns ``err`` into SLVERR). ``ecc_o.slv`` indicates the error a cycle later.
- Read-merge-write: the merge takes the corrected read data. It writes the touched lanes
  and every other lane in which a single error was corrected. A lane with an uncorrectable
  error is not written (the write to it is refused, its old code word stays, never
  re-encoded) and is reported in the indication of the port that made the write
  (``ecc_o.core`` or ``ecc_o.slv``) with its ``refused`` bit.

Error indication (``od_tcm_ecc_err_t``, one per port): ``valid``, per lane ``corr``
(corrected), ``uncorr`` (uncorrectable), ``refused`` (merge only) and the 7-bit syndrome,
and the byte address of the 64-bit word. No cycle count of the ports changes.

Write-back and scrubbing
------------------------

- Write-back: a corrected error found by a core, second-port, slave or scrub read loads the
  bank's write-back register (the corrected word and the lanes to write) when it is empty.
  The write-back is performed in the first cycle the bank is free: no core claim
  (``core_claim_i``), no slave request to the bank, no merge write, no initialization. A port
  write to the word before that drops the lanes it writes, so a write-back never
  overwrites newer data. A correction found while the register is full is counted but not
  written back; the scrubber finds it again.
- Background scrubber (``od_tcm_scrub``): reads every word of the TCM in turn (word index i
  is bank i mod banks, so successive reads alternate banks). With
  ``ecc_ctrl_i.scrub_interval`` = N (0: off) it requests the next read N + 1 cycles after the
  previous one was issued and holds the request until a free cycle of that bank (free as for
  the write-back, and no write-back pending there): reads at least N + 1 cycles apart, N + 1
  cycles per word on an idle TCM. A corrected word goes to the write-back register; an
  uncorrectable one is counted.
  Progress: ``ecc_o.stat.scrub_addr`` (the byte address read next) and ``scrub_passes``
  (completed passes, wrapping at 16 bits).
- Neither takes a cycle a port claims, so the grants, refusals (``core_refuse_o``), response
  timing and the slave's starvation count are those of ``tcm_ecc`` = 0 (the unit test
  compares them with an ECC-off TCM in every cycle under traffic). A core that claims a bank
  in every cycle leaves no cycle for them there.

Initialization
--------------

``od_tcm_init`` refuses both ports in the first cycle after reset and samples
``ecc_ctrl_i.init_en`` (a configuration input, static). With it set, the engine writes word
0 to the last of every bank at once, one word per cycle, with data 0 and its check bits (0),
while both ports are refused (``core_refuse_o`` all ones; the slave holds its request); it is
busy for bank words + 1 cycles from reset (4,097 at npu-control, 513 for the sensor-hub ITCM,
257 for its DTCMs) and then sets ``ecc_o.stat.init_done``. With ``init_en`` 0 the ports are
refused for the first cycle only and ``init_done`` stays 0: every word must then be written
(by the slave, for example) before it is read, or its read reports a spurious error. After the
engine no read, speculative or not, reports an error on a word not written since.

Reporting
---------

``ecc_o.stat`` (``od_tcm_ecc_stat_t``): the counts of corrected and of uncorrectable lanes
(16 bits each, saturating; every lane of every read is counted, also repeated reads of one
word), and the first failing lane since reset or the last ``ecc_ctrl_i.clear`` (a one-cycle
pulse that also clears the counts): ``first_valid``, ``first_uncorr``, the byte address of
the lane and its syndrome (among errors of one cycle, the lowest bank and lane). All are
registered from the per-bank decoder results, one cycle after the read data.

Injection
---------

A one-cycle pulse of ``ecc_ctrl_i.inj_arm`` arms injection with the masks ``inj_data`` (64
data bits) and ``inj_check`` (7 check bits per lane, lane l at bits 7l to 7l + 6); from the
next cycle the first cycle with a port write (core, slave or a merge, on any bank) writes the
code word with the masked bits inverted, in the lanes it writes, and disarms it
(``ecc_o.stat.inj_pending``). Write-backs and initialization writes are never changed.

What is integrated
------------------

Built and tested in the unit: all of the above, on both configurations' sizes
(``dv/unit/tcm``, test plan). Not built or not integrated in this release: ``od_top`` leaves
``ecc_ctrl_i`` at 0 and ``ecc_o`` unused, and both configurations keep ``tcm_ecc`` = 0; the
core's replay on a corrected load or fetch and its precise load and instruction access
faults on an uncorrectable one, with their mcause values; the interrupt-controller sources,
status registers and event counter; the software-visible registers for the interval,
injection, initialization enable and status; the core's wait for ``init_done``. The AXI
slave and the debugger's memory port, which share the slave ports, already answer a TCM's
``err`` with SLVERR and an error status, but the AXI slave asserts that a TCM never answers
``err`` (true only without ECC), and neither path has run with ECC. The reference model has
no check bits. The unit has not been laid out with ECC and no top-level program runs with
it.

Timing with ECC
---------------

Standalone synthesis of ``od_tcm`` with ``tcm_ecc`` = 1 (the X DTCM of npu-control, 8
``fakeram7_2048x39`` macros, OD_TECH_ASAP7) through a wrapper that sets the field: Yosys
``read_slang``, ``synth -flatten``, ``dfflibmap`` and ``abc -D 2500`` on the ASAP7 RVT
slow-corner Liberty files, then OpenROAD with a 2500 ps clock, 750 ps input and output
delays on every data port (30 % of the period, as ``syn/pnr.sdc``), ``set_max_fanout 12`` and
``repair_design``; no placement or wires, the macros' typical-corner Liberty (indicative,
not a ``make`` target):

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Path (npu-control X DTCM, ``tcm_ecc`` = 1)
     - arrival (ps)
     - slack (ps)
   * - decode and correct of a merge: macro read data (218 ps access), syndrome, correction,
       merge, encoder, macro write data
     - 1,084
     - +1,366
   * - decode to the macro chip enable (a refused lane of a merge)
     - 998
     - +1,452
   * - slave read: macro read data, syndrome, correction, bank select, ``slv_rsp_o``
       (``rdata``, ``err``), 750 ps output delay
     - 1,035
     - +715
   * - core read data: macro to ``core_rsp_o.rdata`` (no decoder in the path)
     - 359
     - +1,391
   * - worst path of the unit: the core request (750 ps input delay) to ``core_rsp_o.gnt``
     - 1,147
     - +603

6,673 cells after Yosys, the 8 macros included (27,547 um2, of it 26,800 the macros), and
748 buffers added by ``repair_design``; no path fails. The decoder
and the correction are not in the core's read-data path. Without ``repair_design``'s buffering
the same netlist misses by 871 ps on unbuffered high-fanout selects (the initialization
busy flop and the bank selects of the write multiplexer); a layout would buffer them.

State
=====

RAM contents (no reset); per bank a starvation counter, the forced-slot, merge and refused
flops (reset 0) and the merge's address, data and byte enables (no reset, loaded with the
grant); the read-response registers. With ECC, per bank: the read's source (reset) and word, the
write-back lanes (reset), word and data, the registered decoder results (source and lanes
reset, syndromes and word loaded with a read); per TCM: the initialization engine's state,
word and busy flop, the scrubber's timer, request, index and pass count, the injection flag
(reset) and masks, the two counters and the first record (reset: valid).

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

``tcm_banks``, ``slv_starve_limit`` (at least 3), the base and size of each TCM, ``tcm_ecc``
(0 or 1, elaboration check).
