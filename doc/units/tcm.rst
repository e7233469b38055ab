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
     - ``od_tcm_req_t`` / ``od_tcm_rsp_t``: ``gnt`` combinational in the request cycle; a
       refused requester holds its request; ``rvalid``/``rdata`` one cycle after a granted
       read; an in-range write returns no ``rvalid``
   * - ``slv_req_i`` / ``slv_rsp_o``
     - same protocol
   * - out of range
     - a request outside [Base, Base + Bytes) is granted at once, changes nothing and returns
       ``rvalid`` = 1, ``err`` = 1, ``rdata`` = 0 one cycle later
   * - backdoor
     - ``gen_bank[b].u_ram.mem_q``: bank b word w holds the TCM's 64-bit word w x banks + b

Arbitration
===========

Per bank: the core has priority. A counter counts consecutive cycles in which the slave's
request for the bank is refused; after ``Cfg.slv_starve_limit`` such cycles the slave is
granted and a core request for the same bank is refused that cycle. Both ports are granted in
the same cycle when they use different banks. The slave waits at most ``slv_starve_limit``
cycles.

State
=====

RAM contents (no reset); one starvation counter per bank (reset 0); the read-response
registers.

Hazards
=======

The core's refused request costs it one cycle (fetch bubble or E1 hold). The counter guarantees
the slave progress; it cannot starve the core for more than one cycle in
``slv_starve_limit`` + 1.

Configuration
=============

``tcm_banks``, ``slv_starve_limit``, the base and size of each TCM.
