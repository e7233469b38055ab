// od_top: the Omaha-DSP core complex.
//
// Instances every unit at its final boundary: the front end (od_fetch: F1, F2; od_align: fetch
// queue and realignment for D), the back end (od_core: D issue, E1, E2, W), the ITCM and the
// X and Y DTCMs (od_tcm, each with its core/slave bank arbiter) and the AXI4 slave into them
// (od_axi_slave), and the interrupt controller (od_irq_ctrl) on irq_i, whose registers the
// core's load-store unit reaches in the core-local peripheral region, and the bus interface
// unit (od_biu) on the AXI4 master port, which carries instruction fetch outside the ITCM and
// data accesses outside the TCMs and the peripheral region; its imprecise store error is
// bus_error_o. The APB debug port is a final port of the complex whose unit is not in this
// release; it is driven to the idle values listed below (integration guide, "Ports not yet
// connected").
//
// Clocks and resets: clk_i (core and AXI, 400 MHz) with rst_ni; dbg_clk_i (APB, 100 MHz) with
// dbg_rst_ni. Both resets are active low, asserted asynchronously and released through a
// reset synchronizer in their own clock domain.
//
// Idle values of the ports whose units are not in this release: APB: pready = 1 with
// pslverr = 1 and prdata = 0 for every access; core_halted_o = 0.
module od_top
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type axi_mst_req_t = od_bus_pkg::od_axi_mst_req_t,
  parameter type axi_mst_resp_t = od_bus_pkg::od_axi_mst_resp_t,
  parameter type axi_slv_req_t = od_bus_pkg::od_axi_slv_req_t,
  parameter type axi_slv_resp_t = od_bus_pkg::od_axi_slv_resp_t,
  parameter type apb_req_t = od_bus_pkg::od_apb_req_t,
  parameter type apb_resp_t = od_bus_pkg::od_apb_resp_t
) (
  // core and AXI clock domain
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // debug clock domain
  input  logic                       dbg_clk_i,
  input  logic                       dbg_rst_ni,
  // boot
  input  logic [31:0]                boot_addr_i,     // first fetch address after reset
  input  logic                       fetch_enable_i,  // fetch starts when high
  // AXI4 master: fetch and data outside the TCMs
  output axi_mst_req_t               axi_mst_req_o,
  input  axi_mst_resp_t              axi_mst_resp_i,
  // AXI4 slave: access to the ITCM and the X and Y DTCMs
  input  axi_slv_req_t               axi_slv_req_i,
  output axi_slv_resp_t              axi_slv_resp_o,
  // APB debug slave, dbg_clk_i domain
  input  apb_req_t                   apb_req_i,
  output apb_resp_t                  apb_resp_o,
  // interrupt sources, asynchronous to clk_i
  input  logic [Cfg.irq_sources-1:0] irq_i,
  // status
  output logic                       core_halted_o,    // halted by the debug unit
  output logic                       core_sleeping_o,  // waiting in WFI
  output logic                       bus_error_o,      // imprecise store bus error pending
  // retirement, one channel per slot, program order
  output od_rvfi_t                   rvfi_o [NUM_SLOTS]
);

  // ------------------------------------------------------------------------------------------
  // Resets
  // ------------------------------------------------------------------------------------------
  logic rst_core_n;
  logic rst_dbg_n;

  od_reset_sync u_rst_sync_core (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_core_n)
  );

  od_reset_sync u_rst_sync_dbg (
    .clk_i  (dbg_clk_i),
    .rst_ni (dbg_rst_ni),
    .rst_no (rst_dbg_n)
  );

  // ------------------------------------------------------------------------------------------
  // Front end: F1, F2 and the align unit (D)
  // ------------------------------------------------------------------------------------------
  od_tcm_req_t     itcm_req;
  od_tcm_rsp_t     itcm_rsp;
  od_fetch_instr_t instr [NUM_SLOTS];
  logic [1:0]      issue_count;
  od_redirect_t    redirect;
  od_bp_update_t   bp_update;

  localparam int unsigned HwIdxW = $clog2(FETCH_HALFWORDS);
  localparam int unsigned FqCntW = od_clog2(Cfg.fq_lines + 1);

  // fetch line from F2 into the fetch queue
  logic               line_valid;
  logic [31:0]        line_pc;
  logic [FETCH_W-1:0] line_data;
  logic               line_fault;
  logic               line_taken;
  logic [HwIdxW-1:0]  line_last;
  logic [31:0]        line_target;
  logic [FqCntW-1:0]  fq_count;
  // loop buffer (in the align unit) and hardware loops: front end to back end
  logic                       lb_lookup_valid;
  logic [31:3]                lb_lookup_line;
  logic                       lb_advance;
  logic                       lb_hit;
  logic [FETCH_W-1:0]         lb_data;
  logic                       line_itcm;
  logic                       line_in_loop;
  logic                       lb_inv_valid;
  logic [31:3]                lb_inv_line;
  logic                       lb_lock_on_fill;
  logic                       lb_unlock_all;
  od_hwloop_pkg::od_lp_set_t  lp_restore;
  // loop-buffer debug read port: the debug unit is not in this release
  logic                       dbg_lb_valid;
  logic                       dbg_lb_lock;
  logic                       dbg_lb_exec;
  logic [31-3-od_clog2(Cfg.lb_lines / Cfg.lb_ways):0] dbg_lb_tag;
  logic [FETCH_W-1:0]         dbg_lb_data;
  logic                       unused_dbg_lb;
  assign unused_dbg_lb = ^{dbg_lb_valid, dbg_lb_lock, dbg_lb_exec, dbg_lb_tag, dbg_lb_data};

  logic [31:0]     pmp_if_addr;
  logic [1:0]      pmp_if_fault;
  od_tcm_req_t     biu_fetch_req;
  od_tcm_rsp_t     biu_fetch_rsp;
  logic            biu_fetch_flush;

  od_fetch #(
    .Cfg       (Cfg),
    .tcm_req_t (od_tcm_req_t),
    .tcm_rsp_t (od_tcm_rsp_t)
  ) u_fetch (
    .clk_i          (clk_i),
    .rst_ni         (rst_core_n),
    .fetch_enable_i (fetch_enable_i),
    .boot_addr_i    (boot_addr_i),
    .redirect_i     (redirect),
    .bp_update_i    (bp_update),
    .lp_restore_i   (lp_restore),
    .itcm_req_o     (itcm_req),
    .itcm_rsp_i     (itcm_rsp),
    .biu_req_o      (biu_fetch_req),
    .biu_rsp_i      (biu_fetch_rsp),
    .biu_flush_o    (biu_fetch_flush),
    .pmp_addr_o     (pmp_if_addr),
    .pmp_fault_i    (pmp_if_fault),
    .line_valid_o   (line_valid),
    .line_pc_o      (line_pc),
    .line_data_o    (line_data),
    .line_fault_o   (line_fault),
    .line_taken_o   (line_taken),
    .line_last_o    (line_last),
    .line_target_o  (line_target),
    .fq_count_i     (fq_count),
    .lb_lookup_valid_o (lb_lookup_valid),
    .lb_lookup_line_o  (lb_lookup_line),
    .lb_advance_o      (lb_advance),
    .lb_hit_i          (lb_hit),
    .lb_data_i         (lb_data),
    .line_itcm_o       (line_itcm),
    .line_in_loop_o    (line_in_loop)
  );

  od_align #(
    .Cfg(Cfg)
  ) u_align (
    .clk_i         (clk_i),
    .rst_ni        (rst_core_n),
    .redirect_i    (redirect),
    .line_valid_i  (line_valid),
    .line_pc_i     (line_pc),
    .line_data_i   (line_data),
    .line_fault_i  (line_fault),
    .line_taken_i  (line_taken),
    .line_last_i   (line_last),
    .line_target_i (line_target),
    .fq_count_o    (fq_count),
    .lb_lookup_valid_i (lb_lookup_valid),
    .lb_lookup_line_i  (lb_lookup_line),
    .lb_advance_i      (lb_advance),
    .lb_hit_o          (lb_hit),
    .lb_data_o         (lb_data),
    .line_itcm_i       (line_itcm),
    .line_in_loop_i    (line_in_loop),
    .lb_inv_valid_i    (lb_inv_valid),
    .lb_inv_line_i     (lb_inv_line),
    .lb_lock_on_fill_i (lb_lock_on_fill),
    .lb_unlock_all_i   (lb_unlock_all),
    .dbg_lb_set_i      ('0),
    .dbg_lb_way_i      ('0),
    .dbg_lb_valid_o    (dbg_lb_valid),
    .dbg_lb_lock_o     (dbg_lb_lock),
    .dbg_lb_exec_o     (dbg_lb_exec),
    .dbg_lb_tag_o      (dbg_lb_tag),
    .dbg_lb_data_o     (dbg_lb_data),
    .instr_o       (instr),
    .issue_count_i (issue_count)
  );

  // ------------------------------------------------------------------------------------------
  // Back end: issue, E1, E2, W
  // ------------------------------------------------------------------------------------------
  od_tcm_req_t xdtcm_req;
  od_tcm_rsp_t xdtcm_rsp;
  od_tcm_req_t ydtcm_req;
  od_tcm_rsp_t ydtcm_rsp;
  od_tcm_req_t periph_req;
  od_tcm_rsp_t periph_rsp;
  od_tcm_req_t biu_data_req;
  od_tcm_rsp_t biu_data_rsp;
  logic        biu_wr_pending;
  logic                  irq_valid;
  logic [5:0]            irq_id;
  logic [IRQ_PRIO_W-1:0] irq_level;
  logic [IRQ_PRIO_W-1:0] irq_cur_level;
  logic                  irq_ack;
  logic [5:0]            irq_ack_id;
  logic                  irq_done;
  logic [5:0]            irq_done_id;

  od_core #(
    .Cfg       (Cfg),
    .tcm_req_t (od_tcm_req_t),
    .tcm_rsp_t (od_tcm_rsp_t)
  ) u_core (
    .clk_i         (clk_i),
    .rst_ni        (rst_core_n),
    .instr_i       (instr),
    .issue_count_o (issue_count),
    .redirect_o    (redirect),
    .bp_update_o   (bp_update),
    .lp_restore_o      (lp_restore),
    .lb_lock_on_fill_o (lb_lock_on_fill),
    .lb_unlock_all_o   (lb_unlock_all),
    .xdtcm_req_o   (xdtcm_req),
    .xdtcm_rsp_i   (xdtcm_rsp),
    .ydtcm_req_o   (ydtcm_req),
    .ydtcm_rsp_i   (ydtcm_rsp),
    .periph_req_o  (periph_req),
    .periph_rsp_i  (periph_rsp),
    .biu_req_o        (biu_data_req),
    .biu_rsp_i        (biu_data_rsp),
    .biu_wr_pending_i (biu_wr_pending),
    .pmp_if_addr_i    (pmp_if_addr),
    .pmp_if_fault_o   (pmp_if_fault),
    .irq_valid_i     (irq_valid),
    .irq_id_i        (irq_id),
    .irq_level_i     (irq_level),
    .irq_cur_level_o (irq_cur_level),
    .irq_ack_o       (irq_ack),
    .irq_ack_id_o    (irq_ack_id),
    .irq_done_o      (irq_done),
    .irq_done_id_o   (irq_done_id),
    .sleeping_o    (core_sleeping_o),
    .rvfi_o        (rvfi_o)
  );

  // ------------------------------------------------------------------------------------------
  // Interrupt controller: sources irq_i, registers at Cfg.periph_base
  // ------------------------------------------------------------------------------------------
  od_irq_ctrl #(
    .Cfg       (Cfg),
    .reg_req_t (od_tcm_req_t),
    .reg_rsp_t (od_tcm_rsp_t)
  ) u_irq_ctrl (
    .clk_i         (clk_i),
    .rst_ni        (rst_core_n),
    .irq_i         (irq_i),
    .reg_req_i     (periph_req),
    .reg_rsp_o     (periph_rsp),
    .irq_valid_o   (irq_valid),
    .irq_id_o      (irq_id),
    .irq_level_o   (irq_level),
    .cur_level_i   (irq_cur_level),
    .irq_ack_i     (irq_ack),
    .irq_ack_id_i  (irq_ack_id),
    .irq_done_i    (irq_done),
    .irq_done_id_i (irq_done_id)
  );

  // ------------------------------------------------------------------------------------------
  // Bus interface unit: AXI4 master for fetch and data outside the TCMs
  // ------------------------------------------------------------------------------------------
  logic [31:0] bus_error_addr;

  od_biu #(
    .Cfg        (Cfg),
    .axi_req_t  (axi_mst_req_t),
    .axi_resp_t (axi_mst_resp_t),
    .req_t      (od_tcm_req_t),
    .rsp_t      (od_tcm_rsp_t)
  ) u_biu (
    .clk_i             (clk_i),
    .rst_ni            (rst_core_n),
    .ifetch_req_i      (biu_fetch_req),
    .ifetch_rsp_o      (biu_fetch_rsp),
    .ifetch_flush_i    (biu_fetch_flush),
    .data_req_i        (biu_data_req),
    .data_rsp_o        (biu_data_rsp),
    .bus_error_o       (bus_error_o),
    .bus_error_addr_o  (bus_error_addr),
    .bus_error_clear_i (1'b0),
    .wr_pending_o      (biu_wr_pending),
    .axi_req_o         (axi_mst_req_o),
    .axi_resp_i        (axi_mst_resp_i)
  );

  // ------------------------------------------------------------------------------------------
  // AXI4 slave into the TCMs, and the TCMs
  // ------------------------------------------------------------------------------------------
  od_tcm_req_t itcm_slv_req;
  od_tcm_rsp_t itcm_slv_rsp;

  // A slave write into the ITCM invalidates that line in the loop buffer in every cycle it is
  // requested (the grant is not waited for: it depends on the fetch request, which depends on
  // the loop-buffer hit), so a fill of the line read before the write is dropped.
  assign lb_inv_valid = itcm_slv_req.req && itcm_slv_req.we;
  assign lb_inv_line  = itcm_slv_req.addr[31:3];
  od_tcm_req_t xdtcm_slv_req;
  od_tcm_rsp_t xdtcm_slv_rsp;
  od_tcm_req_t ydtcm_slv_req;
  od_tcm_rsp_t ydtcm_slv_rsp;

  od_axi_slave #(
    .Cfg       (Cfg),
    .axi_req_t (axi_slv_req_t),
    .axi_resp_t(axi_slv_resp_t),
    .tcm_req_t (od_tcm_req_t),
    .tcm_rsp_t (od_tcm_rsp_t)
  ) u_axi_slave (
    .clk_i      (clk_i),
    .rst_ni     (rst_core_n),
    .axi_req_i  (axi_slv_req_i),
    .axi_resp_o (axi_slv_resp_o),
    .itcm_req_o (itcm_slv_req),
    .itcm_rsp_i (itcm_slv_rsp),
    .xdtcm_req_o(xdtcm_slv_req),
    .xdtcm_rsp_i(xdtcm_slv_rsp),
    .ydtcm_req_o(ydtcm_slv_req),
    .ydtcm_rsp_i(ydtcm_slv_rsp)
  );

  od_tcm #(
    .Cfg   (Cfg),
    .Base  (Cfg.itcm_base),
    .Bytes (Cfg.itcm_bytes),
    .req_t (od_tcm_req_t),
    .rsp_t (od_tcm_rsp_t)
  ) u_itcm (
    .clk_i      (clk_i),
    .rst_ni     (rst_core_n),
    .core_req_i (itcm_req),
    .core_rsp_o (itcm_rsp),
    .slv_req_i  (itcm_slv_req),
    .slv_rsp_o  (itcm_slv_rsp)
  );

  od_tcm #(
    .Cfg   (Cfg),
    .Base  (Cfg.xdtcm_base),
    .Bytes (Cfg.xdtcm_bytes),
    .req_t (od_tcm_req_t),
    .rsp_t (od_tcm_rsp_t)
  ) u_xdtcm (
    .clk_i      (clk_i),
    .rst_ni     (rst_core_n),
    .core_req_i (xdtcm_req),
    .core_rsp_o (xdtcm_rsp),
    .slv_req_i  (xdtcm_slv_req),
    .slv_rsp_o  (xdtcm_slv_rsp)
  );

  od_tcm #(
    .Cfg   (Cfg),
    .Base  (Cfg.ydtcm_base),
    .Bytes (Cfg.ydtcm_bytes),
    .req_t (od_tcm_req_t),
    .rsp_t (od_tcm_rsp_t)
  ) u_ydtcm (
    .clk_i      (clk_i),
    .rst_ni     (rst_core_n),
    .core_req_i (ydtcm_req),
    .core_rsp_o (ydtcm_rsp),
    .slv_req_i  (ydtcm_slv_req),
    .slv_rsp_o  (ydtcm_slv_rsp)
  );

  // ------------------------------------------------------------------------------------------
  // Ports whose units are not in this release: documented idle values
  // ------------------------------------------------------------------------------------------
  // The debug domain answers every APB access with an error until the debug unit lands.
  always_comb begin
    apb_resp_o = '0;
    apb_resp_o.pready = 1'b1;
    apb_resp_o.pslverr = 1'b1;
  end

  assign core_halted_o = 1'b0;

  // Inputs of the units not in this release; the bus-error address has no register yet.
  logic unused_inputs;
  assign unused_inputs = ^{apb_req_i, rst_dbg_n, bus_error_addr};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  if (Cfg.irq_sources < 1 || Cfg.irq_sources > 64) begin : gen_check_irq_sources
    $fatal(1, "od_top: Cfg.irq_sources must be 1 to 64");
  end

`ifdef OD_ASSERT_ON

  // The retirement channels are filled in program order: slot 1 never retires alone.
  a_rvfi_order :
  assert property (@(posedge clk_i) disable iff (!rst_core_n)
      (!rvfi_o[1].valid || rvfi_o[0].valid));
`endif

endmodule
