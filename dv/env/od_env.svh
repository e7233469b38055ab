// od_env: the top-level verification environment. Builds the retirement monitor, the
// scoreboard against the reference model, the coverage collector and the four port agents,
// connects them to the testbench's interfaces and starts their processes. A test asks the
// testbench (od_tb_top) for a reset of the core alone with core_reset_req, which the testbench
// clears when the reset is over (the debug domain's reset stays released; fetch_enable_i low
// after it with core_reset_fetch_off), or for a reset of the debug domain alone with
// dbg_reset_req (the core domain's reset stays released). A test that sets reset_time_ps (an
// absolute simulation time in ps, at least one core cycle ahead) before its request has the
// reset asserted at that time; the testbench writes the time of the assertion into
// reset_asserted_ps and clears reset_time_ps. edge_vif: the change times of the debug unit's
// crossing outputs (od_dbg_edge_if).
class od_env;
  od_scoreboard sb;
  od_coverage cov;
  od_rvfi_monitor mon;
  od_axi_slave_agent axi_mem;
  od_axi_master_agent axi_mst;
  od_apb_agent apb;
  od_irq_agent irq;
  bit core_reset_req;
  bit core_reset_fetch_off;
  bit dbg_reset_req;
  longint unsigned reset_time_ps;
  longint unsigned reset_asserted_ps;
  virtual od_dbg_edge_if edge_vif;

  function new(virtual od_rvfi_if rvfi_vif, virtual od_axi_mst_if axi_mst_vif,
               virtual od_axi_slv_if axi_slv_vif, virtual od_apb_if apb_vif,
               virtual od_irq_if irq_vif, virtual od_core_probe_if probe_vif);
    sb = new();
    cov = new();
    mon = new(rvfi_vif, probe_vif, sb, cov);
    axi_mem = new(axi_mst_vif);
    axi_mst = new(axi_slv_vif);
    apb = new(apb_vif);
    irq = new(irq_vif);
    core_reset_req = 1'b0;
    core_reset_fetch_off = 1'b0;
    dbg_reset_req = 1'b0;
    reset_time_ps = 0;
    reset_asserted_ps = 0;
  endfunction

  task run();
    fork
      mon.run();
      axi_mem.run();
      axi_mst.run();
      apb.reset();
      irq.reset();
    join_none
  endtask
endclass
