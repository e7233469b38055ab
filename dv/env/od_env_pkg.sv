// od_env_pkg: the class-based verification environment of od_top, one class per file.
//
// Holds the DPI-C imports of the reference model and of the ELF loader, then the classes
// in dependency order: transaction, scoreboard, coverage, monitor, the four port agents,
// environment and tests.
`include "od_typedef.svh"

package od_env_pkg;
  timeunit 1ps; timeprecision 1ps;

  // Features of the specification the design builds, as the reference model's
  // od_model_set_features mask (od_model.h): 1 mstatus.FS, 2 the 5-bit running level with the
  // handler table and LBCTL in the frame, 4 late arrival with the entry before a CSR
  // instruction and the divide-only forward-progress wait, 8 the bus-error source. The model
  // applies a rule only when the design builds it; a run may override the mask with
  // +model_features=HEX.
  localparam int unsigned DesignFeatures = 32'hF;

  `include "od_model_dpi.svh"
  `include "od_tb_elf_dpi.svh"
  `include "od_rvfi_txn.svh"
  `include "od_scoreboard.svh"
  `include "od_coverage.svh"
  `include "od_rvfi_monitor.svh"
  `include "od_axi_slave_agent.svh"
  `include "od_axi_master_agent.svh"
  `include "od_axi_loader.svh"
  `include "od_axi_traffic.svh"
  `include "od_apb_agent.svh"
  `include "od_irq_agent.svh"
  `include "od_irq_latency_meter.svh"
  `include "od_env.svh"
  `include "od_test_base.svh"
  `include "od_dbg_sequence.svh"
  `include "od_dbg_mem_sequence.svh"
  `include "od_axi_patch_sequence.svh"
  `include "od_dbg_loader.svh"
  `include "od_test_program.svh"
endpackage
