// od_env_pkg: the class-based verification environment of od_top, one class per file.
//
// Holds the DPI-C imports of the reference model and of the ELF loader, then the classes
// in dependency order: transaction, scoreboard, coverage, monitor, the four port agents,
// environment and tests.
`include "od_typedef.svh"

package od_env_pkg;
  timeunit 1ps; timeprecision 1ps;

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
  `include "od_irq_device.svh"
  `include "od_lb_line_monitor.svh"
  `include "od_lb_pass_monitor.svh"
  `include "od_env.svh"
  `include "od_test_base.svh"
  `include "od_dbg_sequence.svh"
  `include "od_dbg_mem_sequence.svh"
  `include "od_axi_patch_sequence.svh"
  `include "od_dbg_loader.svh"
  `include "od_dbg_check_base.svh"
  `include "od_dbg_check_watch.svh"
  `include "od_dbg_check_ebreak.svh"
  `include "od_dbg_check_regs.svh"
  `include "od_dbg_check_inject.svh"
  `include "od_dbg_check_pprot.svh"
  `include "od_dbg_check_cut.svh"
  `include "od_dbg_check_reset.svh"
  `include "od_dbg_check_tcm.svh"
  `include "od_dbg_check_hpm_user.svh"
  `include "od_dbg_check_step_loops.svh"
  `include "od_dbg_check_ext.svh"
  `include "od_dbg_check_lp_inject.svh"
  `include "od_dbg_check_xreset.svh"
  `include "od_dbg_check_sequence.svh"
  `include "od_test_program.svh"
endpackage
