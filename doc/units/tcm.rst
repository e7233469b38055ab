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
       read; an in-range write returns no ``rvalid``. ``gnt`` is combinational in the
       request cycle and is 0 only for a request to a bank in its forced slot, which a core
       that reads ``core_refuse_o`` never makes
   * - ``core_claim_i``
     - ``Cfg.tcm_banks`` bits from the core's flops: the banks the core may request this
       cycle, a superset of the bank it requests (checked by an assertion). The slave is
       kept off a claimed bank outside its forced slot
   * - ``core_refuse_o``
     - ``Cfg.tcm_banks`` bits, each the output of a flop: bit b high marks the slave's forced
       slot on bank b in this cycle; a core request to bank b is refused in it (``gnt`` = 0)
   * - ``slv_req_i`` / ``slv_rsp_o``
     - same protocol as the core port; ``gnt`` depends on the slave's request,
       ``core_claim_i`` and the forced-slot flops only, never on ``core_req_i``; a refused
       slave holds its request
   * - out of range
     - a request outside [Base, Base + Bytes) is granted at once, changes nothing and returns
       ``rvalid`` = 1, ``err`` = 1, ``rdata`` = 0 one cycle later
   * - backdoor
     - ``gen_bank[b].u_ram.mem_q``: bank b word w holds the TCM's 64-bit word w x banks + b
   * - ``CoreHonoursRefuse``
     - parameter, 1 by default: an assertion checks that the core never requests a bank in
       its forced slot. 0 for a core that holds a refused request on ``gnt`` instead

In this release ``od_top`` ties each TCM's ``core_claim_i`` to the bank that ``core_req_i``
addresses and sets ``CoreHonoursRefuse`` to 0: the core learns of a forced slot from ``gnt``
as before. A core that drives the claim from its flops and reads ``core_refuse_o`` never
needs the combinational ``gnt``.

Arbitration
===========

Per bank b, every cycle, from flops only:

- The slave is granted bank b when it requests b and either ``core_claim_i[b]`` is 0 or this
  cycle is its forced slot on b (``core_refuse_o[b]`` = 1).
- The core is granted every request except one to a bank in its forced slot.
- A counter counts the consecutive cycles in which the slave requests bank b and is refused;
  a grant, or a cycle in which the slave does not request b, clears it. When the
  ``Cfg.slv_starve_limit``-th consecutive refusal happens, a flop sets ``core_refuse_o[b]``
  for the next cycle: the forced slot. The slave is therefore refused at most
  ``slv_starve_limit`` consecutive cycles and granted in the next one.
- The claim is conservative: a cycle in which the core claims b and does not request it is
  not given to the slave (the bank stays idle), and counts as a refusal.

Both ports are granted in the same cycle when they use different banks. The SymbiYosys proof
(``dv/formal/od_tcm.sby``, ``make formal``) proves, with the core's side of the contract
assumed (the claim covers the requested bank; no request to a bank in its forced slot): one
grant per bank, the core granted outside the forced slot and refused in it,
``core_refuse_o`` equal to the decision registered from the slave's refused cycles, the
slave's grant a function of its request, the claim and the forced slot only, and the slave's
bound. The same properties are concurrent assertions in ``od_tcm`` and run in every
simulation.

Elaboration check: ``slv_starve_limit`` is at least 2. A dual X/Y load needs an X bank and a
Y bank in one cycle. A forced slot refuses the core one cycle on a bank and is followed by at
least ``slv_starve_limit`` cycles without one on that bank. With a limit of 0 or 1 the forced
slots of the X and Y DTCMs can alternate and refuse the dual load in every cycle; with 2 or
more, every three consecutive cycles hold one in which neither refuses.

State
=====

RAM contents (no reset); per bank a starvation counter and the forced-slot flop (reset 0);
the read-response registers.

Hazards
=======

The core's forced slot costs it at most one cycle on that bank (a fetch bubble or an E1
wait), known from ``core_refuse_o`` at the start of the cycle. The counter guarantees the
slave progress; it cannot refuse the core more than one cycle in ``slv_starve_limit`` + 1 on
one bank.

Configuration
=============

``tcm_banks``, ``slv_starve_limit`` (at least 2), the base and size of each TCM.
