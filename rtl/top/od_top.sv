// od_top: the Omaha-DSP core complex.
//
// Instances every unit at its final boundary: the front end (od_fetch: F1, F2; od_align: fetch
// queue and realignment for D), the back end (od_core: D issue, E1, E2, W), the ITCM and the
// X and Y DTCMs (od_tcm, each with its core/slave bank arbiter) and the AXI4 slave into them
// (od_axi_slave), and the interrupt controller (od_irq_ctrl) on irq_i, whose registers the
// core's load-store unit reaches in the core-local peripheral region, and the bus interface
// unit (od_biu) on the AXI4 master port, which carries instruction fetch outside the ITCM and
// data accesses outside the TCMs and the peripheral region (the core's data accesses to the
// ITCM are steered to the ITCM's core port, ahead of fetch); its imprecise store error raises
// the controller's bus-error source and the sticky bus_error_o. The debug unit (od_debug) is
// the APB slave in dbg_clk_i; its run control, register port, breakpoints, watchpoints and
// EBREAK halt reach the core (whose debugger resume also enables fetch, with fetch_enable_i),
// its loop-buffer read port the align unit, and its memory port (od_debug_mem) the slave ports
// of the three TCMs, each shared with the AXI slave by round robin, and every other address
// through the BIU's data port. core_halted_o is the core's halted state.
//
// Clocks and resets: clk_i (core and AXI, 400 MHz) with rst_ni; dbg_clk_i (APB, 100 MHz) with
// dbg_rst_ni. Both resets are active low, asserted asynchronously and released through a
// reset synchronizer in their own clock domain.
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
  od_tcm_req_t     itcm_next_req;
  od_tcm_rsp_t     itcm_next_rsp;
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
  logic               line_loop;
  logic [HwIdxW-1:0]  line_last;
  logic [31:0]        line_target;
  logic [FETCH_HALFWORDS-1:0] line_lpend;  // halfwords that are LPENDk of an active loop
  logic [FqCntW-1:0]  fq_count;
  // the line after a fetch line entered at its last halfword (same F2 cycle): the whole line
  // with its prediction, or halfword 0
  logic               line_next_valid;
  logic [FETCH_W-1:0] line_next_data;
  logic               line_next_fault;
  logic [HwIdxW-1:0]  line_next_last;
  logic               line_next_taken;
  logic               line_next_loop;
  logic [31:0]        line_next_target;
  logic [FETCH_HALFWORDS-1:0] line_next_lpend;
  // loop buffer (in the align unit) and hardware loops: front end to back end
  logic                       lb_lookup_valid;
  logic [31:3]                lb_lookup_line;
  logic                       lb_advance;
  logic                       lb_hit;
  logic [FETCH_W-1:0]         lb_data;
  logic                       lb_next_lookup;
  logic [31:3]                lb_next_line;
  logic                       lb_next_hit;
  logic [FETCH_W-1:0]         lb_next_data;
  logic                       line_itcm;
  logic                       line_in_loop;
  logic                       lb_inv_valid;
  logic [31:3]                lb_inv_line;
  logic                       lb_lock_on_fill;
  logic                       lb_unlock_all;
  logic                       lb_nofill;
  localparam int unsigned LbCntW = od_clog2(Cfg.lb_lines + 1);
  logic [LbCntW-1:0]          lb_locked;    // valid locked lines (LBCTL.LOCKED)
  od_hwloop_pkg::od_lp_set_t  lp_restore;
  // loop-buffer debug read port (debug unit)
  localparam int unsigned LbSetW = od_clog2(Cfg.lb_lines / Cfg.lb_ways);
  localparam int unsigned LbWayW = od_clog2(Cfg.lb_ways);
  logic                       dbg_lb_req;
  logic [LbSetW-1:0]          dbg_lb_set;
  logic [LbWayW-1:0]          dbg_lb_way;
  logic                       dbg_lb_valid;
  logic                       dbg_lb_lock;
  logic                       dbg_lb_exec;
  logic [31-3-LbSetW:0]       dbg_lb_tag;
  logic [FETCH_W-1:0]         dbg_lb_data;
  logic                       unused_dbg_lb;
  assign unused_dbg_lb = dbg_lb_req;

  // fetch runs while fetch_enable_i is high, or once a debugger resume has started it; the pin
  // is registered at the boundary (fetch starts one cycle later at boot), so it reaches no
  // fetch path in its own cycle
  logic            dbg_fetch_en;
  logic            fetch_enable;
  logic            fetch_enable_q;

  always_ff @(posedge clk_i or negedge rst_core_n) begin
    if (!rst_core_n) begin
      fetch_enable_q <= 1'b0;
    end else begin
      fetch_enable_q <= fetch_enable_i;
    end
  end

  assign fetch_enable = fetch_enable_q || dbg_fetch_en;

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
    .fetch_enable_i (fetch_enable),
    .boot_addr_i    (boot_addr_i),
    .redirect_i     (redirect),
    .bp_update_i    (bp_update),
    .lp_restore_i   (lp_restore),
    .itcm_req_o     (itcm_req),
    .itcm_rsp_i     (itcm_rsp),
    .itcm_next_req_o (itcm_next_req),
    .itcm_next_rsp_i (itcm_next_rsp),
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
    .line_loop_o    (line_loop),
    .line_last_o    (line_last),
    .line_target_o  (line_target),
    .line_lpend_o   (line_lpend),
    .line_next_valid_o (line_next_valid),
    .line_next_data_o  (line_next_data),
    .line_next_fault_o (line_next_fault),
    .line_next_last_o  (line_next_last),
    .line_next_taken_o (line_next_taken),
    .line_next_loop_o  (line_next_loop),
    .line_next_target_o(line_next_target),
    .line_next_lpend_o (line_next_lpend),
    .fq_count_i     (fq_count),
    .lb_lookup_valid_o (lb_lookup_valid),
    .lb_lookup_line_o  (lb_lookup_line),
    .lb_advance_o      (lb_advance),
    .lb_hit_i          (lb_hit),
    .lb_data_i         (lb_data),
    .lb_next_lookup_o  (lb_next_lookup),
    .lb_next_line_o    (lb_next_line),
    .lb_next_hit_i     (lb_next_hit),
    .lb_next_data_i    (lb_next_data),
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
    .line_loop_i   (line_loop),
    .line_last_i   (line_last),
    .line_target_i (line_target),
    .line_lpend_i  (line_lpend),
    .line_next_valid_i (line_next_valid),
    .line_next_data_i  (line_next_data),
    .line_next_fault_i (line_next_fault),
    .line_next_last_i  (line_next_last),
    .line_next_taken_i (line_next_taken),
    .line_next_loop_i  (line_next_loop),
    .line_next_target_i(line_next_target),
    .line_next_lpend_i (line_next_lpend),
    .fq_count_o    (fq_count),
    .lb_lookup_valid_i (lb_lookup_valid),
    .lb_lookup_line_i  (lb_lookup_line),
    .lb_advance_i      (lb_advance),
    .lb_hit_o          (lb_hit),
    .lb_data_o         (lb_data),
    .lb_next_lookup_i  (lb_next_lookup),
    .lb_next_line_i    (lb_next_line),
    .lb_next_hit_o     (lb_next_hit),
    .lb_next_data_o    (lb_next_data),
    .line_itcm_i       (line_itcm),
    .line_in_loop_i    (line_in_loop),
    .lb_inv_valid_i    (lb_inv_valid),
    .lb_inv_line_i     (lb_inv_line),
    .lb_lock_on_fill_i (lb_lock_on_fill),
    .lb_unlock_all_i   (lb_unlock_all),
    .lb_nofill_i       (lb_nofill),
    .lb_locked_o       (lb_locked),
    .dbg_lb_set_i      (dbg_lb_set),
    .dbg_lb_way_i      (dbg_lb_way),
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
  od_tcm_req_t xdtcm_next_req;  // the next row of a load that runs into it
  od_tcm_rsp_t xdtcm_next_rsp;
  od_tcm_req_t ydtcm_next_req;
  od_tcm_rsp_t ydtcm_next_rsp;
  od_tcm_req_t periph_req;
  od_tcm_rsp_t periph_rsp;
  od_tcm_req_t core_itcm_req;   // the core's data accesses to the ITCM
  od_tcm_rsp_t core_itcm_rsp;
  od_biu_req_t biu_data_req_p;  // the core's data requests to the bus interface unit
  od_tcm_rsp_t biu_data_rsp_ext;  // ... and the unit's responses
  logic        core_fetch_priv_m;
  logic        biu_abandon;
  logic [15:0] busto;
  logic        biu_wr_pending;
  logic                  irq_valid;
  logic [IRQ_ID_W-1:0]   irq_id;
  logic [IRQ_PRIO_W-1:0] irq_level;
  logic [IRQ_PRIO_W:0]   irq_cur_level;
  logic                  irq_ack;
  logic [IRQ_ID_W-1:0]   irq_ack_id;
  logic                  irq_done;
  logic [IRQ_ID_W-1:0]   irq_done_id;
  logic                  irq_done_repend;
  // handler table entry of the request, for the trap unit's hardware vectoring
  logic [31:0]           irq_handler;
  logic                  irq_handler_en;
  // a source waits above the running level, for mip.MEIP and the WFI wake-up
  logic                  irq_pending;
  // debug unit to core
  localparam int unsigned NumBp = Cfg.dbg_breakpoints;
  localparam int unsigned NumWp = Cfg.dbg_watchpoints;
  logic                  dbg_halt_req;
  logic                  dbg_resume_req;
  logic                  dbg_step_req;
  logic                  dbg_halted;
  logic [31:0]           dbg_halted_pc;
  od_debug_pkg::od_dbg_cause_e dbg_halt_cause;
  logic [od_debug_pkg::DBG_IDX_W-1:0] dbg_halt_index;
  logic                  dbg_reg_req;
  logic                  dbg_reg_we;
  od_debug_pkg::od_dbg_space_e dbg_reg_space;
  logic [11:0]           dbg_reg_addr;
  logic [31:0]           dbg_reg_wdata;
  logic [31:0]           dbg_reg_rdata;
  logic                  dbg_reg_ack;
  logic                  dbg_reg_err;
  logic [31:0]           dbg_bp_addr [NumBp];
  logic [NumBp-1:0]      dbg_bp_en;
  logic [31:0]           dbg_wp_addr [NumWp];
  logic [31:0]           dbg_wp_mask [NumWp];
  logic [31:0]           dbg_reg_instr;
  logic                  dbg_halt_on_reset;
  logic [NumWp-1:0]      dbg_wp_en;
  logic [1:0]            dbg_wp_kind [NumWp];
  logic                  dbg_ebreak_halt;
  od_tcm_req_t           dbg_mem_req;
  od_tcm_rsp_t           dbg_mem_rsp;
  logic [Cfg.tcm_banks-1:0] xdtcm_claim;
  logic [Cfg.tcm_banks-1:0] xdtcm_refuse;
  logic [Cfg.tcm_banks-1:0] ydtcm_claim;
  logic [Cfg.tcm_banks-1:0] ydtcm_refuse;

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
    .lb_nofill_o       (lb_nofill),
    .lb_locked_i       (lb_locked),
    .xdtcm_req_o   (xdtcm_req),
    .xdtcm_rsp_i   (xdtcm_rsp),
    .xdtcm_next_req_o (xdtcm_next_req),
    .xdtcm_next_rsp_i (xdtcm_next_rsp),
    .xdtcm_claim_o (xdtcm_claim),
    .xdtcm_refuse_i(xdtcm_refuse),
    .ydtcm_req_o   (ydtcm_req),
    .ydtcm_rsp_i   (ydtcm_rsp),
    .ydtcm_next_req_o (ydtcm_next_req),
    .ydtcm_next_rsp_i (ydtcm_next_rsp),
    .ydtcm_claim_o (ydtcm_claim),
    .ydtcm_refuse_i(ydtcm_refuse),
    .periph_req_o  (periph_req),
    .periph_rsp_i  (periph_rsp),
    .itcm_req_o       (core_itcm_req),
    .itcm_rsp_i       (core_itcm_rsp),
    .biu_req_o        (biu_data_req_p),
    .fetch_priv_m_o   (core_fetch_priv_m),
    .biu_rsp_i        (biu_data_rsp_ext),
    .biu_wr_pending_i (biu_wr_pending),
    .biu_abandon_o    (biu_abandon),
    .busto_o          (busto),
    .pmp_if_addr_i    (pmp_if_addr),
    .pmp_if_fault_o   (pmp_if_fault),
    .irq_valid_i       (irq_valid),
    .irq_id_i          (irq_id),
    .irq_level_i       (irq_level),
    .irq_handler_i     (irq_handler),
    .irq_handler_en_i  (irq_handler_en),
    .irq_pending_i     (irq_pending),
    .irq_cur_level_o   (irq_cur_level),
    .irq_ack_o         (irq_ack),
    .irq_ack_id_o      (irq_ack_id),
    .irq_done_o        (irq_done),
    .irq_done_id_o     (irq_done_id),
    .irq_done_repend_o (irq_done_repend),
    .dbg_halt_req_i   (dbg_halt_req),
    .dbg_resume_req_i (dbg_resume_req),
    .dbg_step_req_i   (dbg_step_req),
    .dbg_halted_o     (dbg_halted),
    .dbg_halted_pc_o  (dbg_halted_pc),
    .dbg_halt_cause_o (dbg_halt_cause),
    .dbg_halt_index_o (dbg_halt_index),
    .dbg_reg_req_i    (dbg_reg_req),
    .dbg_reg_we_i     (dbg_reg_we),
    .dbg_reg_space_i  (dbg_reg_space),
    .dbg_reg_addr_i   (dbg_reg_addr),
    .dbg_reg_wdata_i  (dbg_reg_wdata),
    .dbg_reg_rdata_o  (dbg_reg_rdata),
    .dbg_reg_ack_o    (dbg_reg_ack),
    .dbg_reg_err_o    (dbg_reg_err),
    .dbg_reg_instr_i  (dbg_reg_instr),
    .dbg_bp_addr_i    (dbg_bp_addr),
    .dbg_bp_en_i      (dbg_bp_en),
    .dbg_wp_addr_i    (dbg_wp_addr),
    .dbg_wp_mask_i    (dbg_wp_mask),
    .dbg_wp_en_i      (dbg_wp_en),
    .dbg_wp_kind_i    (dbg_wp_kind),
    .dbg_ebreak_halt_i   (dbg_ebreak_halt),
    .dbg_halt_on_reset_i (dbg_halt_on_reset),
    .dbg_boot_addr_i     (boot_addr_i),
    .dbg_fetch_en_o      (dbg_fetch_en),
    .sleeping_o    (core_sleeping_o),
    .rvfi_o        (rvfi_o)
  );

  // ------------------------------------------------------------------------------------------
  // Interrupt controller: sources irq_i, registers at Cfg.periph_base
  // ------------------------------------------------------------------------------------------
  // Store bus errors: bus_err is one pulse per failing write of the core (od_debug_mem keeps
  // the debugger's own write errors off it), bus_err_addr its address, from the bus interface
  // unit; they raise the controller's bus-error source 64.
  logic                  bus_err;
  logic [31:0]           bus_err_addr;

  od_irq_ctrl #(
    .Cfg       (Cfg),
    .reg_req_t (od_tcm_req_t),
    .reg_rsp_t (od_tcm_rsp_t)
  ) u_irq_ctrl (
    .clk_i         (clk_i),
    .rst_ni        (rst_core_n),
    .irq_i         (irq_i),
    .bus_err_i      (bus_err),
    .bus_err_addr_i (bus_err_addr),
    .reg_req_i     (periph_req),
    .reg_rsp_o     (periph_rsp),
    .irq_valid_o   (irq_valid),
    .irq_id_o      (irq_id),
    .irq_level_o   (irq_level),
    .irq_handler_o    (irq_handler),
    .irq_handler_en_o (irq_handler_en),
    .irq_pending_o    (irq_pending),
    .cur_level_i   (irq_cur_level),
    .irq_ack_i     (irq_ack),
    .irq_ack_id_i  (irq_ack_id),
    .irq_done_i    (irq_done),
    .irq_done_id_i (irq_done_id),
    .irq_done_repend_i (irq_done_repend)
  );

  // ------------------------------------------------------------------------------------------
  // Bus interface unit: AXI4 master for fetch and data outside the TCMs
  // ------------------------------------------------------------------------------------------
  logic        biu_bus_err;
  logic        bus_error_q;
  od_biu_req_t biu_fetch_req_p;
  od_biu_req_t biu_port_req;
  od_tcm_rsp_t biu_port_rsp;

  // The privilege of each access sets AxPROT[0]: the core gives the mode of fetch (its data
  // requests carry their own).
  function automatic od_biu_req_t biu_req(input od_tcm_req_t r, input logic priv_m);
    return '{req: r.req, we: r.we, addr: r.addr, wdata: r.wdata, be: r.be, priv_m: priv_m};
  endfunction

  // The core's data accesses to the ITCM (a load's request from the core's E2 or W registers,
  // a store drained from its write queue) take the ITCM's core port in their request cycle;
  // fetch is refused that cycle (its grant low) and holds its request. The core names the
  // ITCM from its E2 flops, so no address is decoded here; the data access's grant is the
  // bank's registered refusal (the ITCM's flop), never fetch's late request or the slave's
  // arbitration (asserted below against the ITCM's own grant). The response of the cycle after
  // a granted data read is the data port's. A later fetch sees a stored word from the cycle
  // after the store's write; FENCE.I clears what the front end holds (programmer's model,
  // memory map).
  logic        data_itcm;
  logic        itcm_data_gnt;  // the data access's grant, from flops
  logic [Cfg.tcm_banks-1:0] itcm_refuse;
  logic        data_itcm_rd_q;  // this cycle's ITCM response answers a data read
  od_tcm_req_t itcm_core_req;
  od_tcm_rsp_t itcm_core_rsp;

  assign data_itcm = core_itcm_req.req;
  assign itcm_data_gnt = !itcm_refuse[(core_itcm_req.addr >> 3) & (Cfg.tcm_banks - 1)];
  assign itcm_core_req = data_itcm ? core_itcm_req : itcm_req;

  always_comb begin
    itcm_rsp = itcm_core_rsp;
    itcm_rsp.gnt = itcm_core_rsp.gnt && !data_itcm;
    if (data_itcm_rd_q) begin
      itcm_rsp.rvalid = 1'b0;
      itcm_rsp.rdata = '0;
      itcm_rsp.err = 1'b0;
    end
  end

  always_comb begin
    core_itcm_rsp = '0;
    core_itcm_rsp.gnt = data_itcm && itcm_data_gnt;
    core_itcm_rsp.rvalid = data_itcm_rd_q && itcm_core_rsp.rvalid;
    core_itcm_rsp.rdata = itcm_core_rsp.rdata;
    core_itcm_rsp.err = itcm_core_rsp.err;
  end

  always_ff @(posedge clk_i or negedge rst_core_n) begin
    if (!rst_core_n) begin
      data_itcm_rd_q <= 1'b0;
    end else begin
      data_itcm_rd_q <= data_itcm && itcm_data_gnt && !core_itcm_req.we;
    end
  end

  assign biu_fetch_req_p = biu_req(biu_fetch_req, core_fetch_priv_m);

  od_biu #(
    .Cfg        (Cfg),
    .axi_req_t  (axi_mst_req_t),
    .axi_resp_t (axi_mst_resp_t),
    .req_t      (od_biu_req_t),
    .rsp_t      (od_tcm_rsp_t)
  ) u_biu (
    .clk_i             (clk_i),
    .rst_ni            (rst_core_n),
    .ifetch_req_i      (biu_fetch_req_p),
    .ifetch_rsp_o      (biu_fetch_rsp),
    .ifetch_flush_i    (biu_fetch_flush),
    .data_req_i        (biu_port_req),
    .data_rsp_o        (biu_port_rsp),
    .data_abandon_i    (biu_abandon),
    .busto_i           (busto),
    .bus_err_o         (biu_bus_err),
    .bus_err_addr_o    (bus_err_addr),
    .wr_pending_o      (biu_wr_pending),
    .axi_req_o         (axi_mst_req_o),
    .axi_resp_i        (axi_mst_resp_i)
  );

  // bus_error_o is a sticky copy of the store bus-error event, set by the first failing write
  // and cleared only by reset.
  always_ff @(posedge clk_i or negedge rst_core_n) begin
    if (!rst_core_n) begin
      bus_error_q <= 1'b0;
    end else if (bus_err) begin
      bus_error_q <= 1'b1;
    end
  end

  assign bus_error_o = bus_error_q;

  // ------------------------------------------------------------------------------------------
  // AXI4 slave into the TCMs, and the TCMs
  // ------------------------------------------------------------------------------------------
  od_tcm_req_t itcm_slv_req;
  od_tcm_rsp_t itcm_slv_rsp;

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

  // The debugger's memory accesses (od_debug_mem): the TCM slave ports shared with the AXI
  // slave by round robin, and the BIU's data port behind the core's requests.
  localparam int unsigned NumTcm = 3;
  od_tcm_req_t axi_tcm_req [NumTcm];
  od_tcm_rsp_t axi_tcm_rsp [NumTcm];
  od_tcm_req_t tcm_slv_req [NumTcm];
  od_tcm_rsp_t tcm_slv_rsp [NumTcm];

  assign axi_tcm_req[0] = itcm_slv_req;
  assign axi_tcm_req[1] = xdtcm_slv_req;
  assign axi_tcm_req[2] = ydtcm_slv_req;
  assign itcm_slv_rsp = axi_tcm_rsp[0];
  assign xdtcm_slv_rsp = axi_tcm_rsp[1];
  assign ydtcm_slv_rsp = axi_tcm_rsp[2];

  od_debug_mem #(
    .Cfg       (Cfg),
    .tcm_req_t (od_tcm_req_t),
    .tcm_rsp_t (od_tcm_rsp_t),
    .biu_req_t (od_biu_req_t)
  ) u_debug_mem (
    .clk_i            (clk_i),
    .rst_ni           (rst_core_n),
    .dbg_req_i        (dbg_mem_req),
    .dbg_rsp_o        (dbg_mem_rsp),
    .axi_tcm_req_i    (axi_tcm_req),
    .axi_tcm_rsp_o    (axi_tcm_rsp),
    .tcm_req_o        (tcm_slv_req),
    .tcm_rsp_i        (tcm_slv_rsp),
    .core_biu_req_i   (biu_data_req_p),
    .core_biu_rsp_o   (biu_data_rsp_ext),
    .biu_req_o        (biu_port_req),
    .biu_rsp_i        (biu_port_rsp),
    .biu_wr_pending_i (biu_wr_pending),
    .biu_bus_err_i    (biu_bus_err),
    .bus_err_o        (bus_err)
  );

  // A slave write into the ITCM (AXI slave or debugger) invalidates that line in the loop
  // buffer in every cycle it is requested (the grant is not waited for: it depends on the
  // fetch request, which depends on the loop-buffer hit), so a fill of the line read before
  // the write is dropped.
  assign lb_inv_valid = tcm_slv_req[0].req && tcm_slv_req[0].we;
  assign lb_inv_line  = tcm_slv_req[0].addr[31:3];

  // ECC of the three TCMs: control at its default (off), outputs unused (Cfg.tcm_ecc = 0)
  /* verilator lint_off UNUSEDSIGNAL */
  od_tcm_ecc_pkg::od_tcm_ecc_out_t tcm_ecc[3];
  /* verilator lint_on UNUSEDSIGNAL */

  od_tcm #(
    .Cfg   (Cfg),
    .Base  (Cfg.itcm_base),
    .Bytes (Cfg.itcm_bytes),
    .req_t (od_tcm_req_t),
    .rsp_t (od_tcm_rsp_t),
    .CoreHonoursRefuse (1'b0)
  ) u_itcm (
    .clk_i      (clk_i),
    .rst_ni     (rst_core_n),
    .core_req_i (itcm_core_req),
    .core_rsp_o (itcm_core_rsp),
    // the claim is the banks the core port (fetch line or the core's data access at W) and the
    // fetch's next word address: fetch and the data access hold a refused request on gnt; a
    // refused next-word read is not repeated
    .core_claim_i  ((Cfg.tcm_banks'(itcm_core_req.req) <<
                     ((itcm_core_req.addr >> 3) & (Cfg.tcm_banks - 1))) |
                    (Cfg.tcm_banks'(itcm_next_req.req) <<
                     ((itcm_next_req.addr >> 3) & (Cfg.tcm_banks - 1)))),
    // read by the core's data access only; fetch learns of a forced slot from gnt
    .core_refuse_o (itcm_refuse),
    .core_next_req_i (itcm_next_req),
    .core_next_rsp_o (itcm_next_rsp),
    .slv_req_i  (tcm_slv_req[0]),
    .slv_rsp_o  (tcm_slv_rsp[0]),
    .ecc_o      (tcm_ecc[0])
  );

  od_tcm #(
    .Cfg   (Cfg),
    .Base  (Cfg.xdtcm_base),
    .Bytes (Cfg.xdtcm_bytes),
    .req_t (od_tcm_req_t),
    .rsp_t (od_tcm_rsp_t),
    .CoreHonoursRefuse (1'b1)
  ) u_xdtcm (
    .clk_i      (clk_i),
    .rst_ni     (rst_core_n),
    .core_req_i (xdtcm_req),
    .core_rsp_o (xdtcm_rsp),
    // the core's claim comes from its flops; it stalls E1 on the registered refusal
    .core_claim_i  (xdtcm_claim),
    .core_refuse_o (xdtcm_refuse),
    // second read port: the next row of a load that runs into it, in the other bank (the
    // core claims both banks for it)
    .core_next_req_i (xdtcm_next_req),
    .core_next_rsp_o (xdtcm_next_rsp),
    .slv_req_i  (tcm_slv_req[1]),
    .slv_rsp_o  (tcm_slv_rsp[1]),
    .ecc_o      (tcm_ecc[1])
  );

  od_tcm #(
    .Cfg   (Cfg),
    .Base  (Cfg.ydtcm_base),
    .Bytes (Cfg.ydtcm_bytes),
    .req_t (od_tcm_req_t),
    .rsp_t (od_tcm_rsp_t),
    .CoreHonoursRefuse (1'b1)
  ) u_ydtcm (
    .clk_i      (clk_i),
    .rst_ni     (rst_core_n),
    .core_req_i (ydtcm_req),
    .core_rsp_o (ydtcm_rsp),
    // the core's claim comes from its flops; it stalls E1 on the registered refusal
    .core_claim_i  (ydtcm_claim),
    .core_refuse_o (ydtcm_refuse),
    // second read port: the next row of a load that runs into it, in the other bank (the
    // core claims both banks for it)
    .core_next_req_i (ydtcm_next_req),
    .core_next_rsp_o (ydtcm_next_rsp),
    .slv_req_i  (tcm_slv_req[2]),
    .slv_rsp_o  (tcm_slv_rsp[2]),
    .ecc_o      (tcm_ecc[2])
  );

  // ------------------------------------------------------------------------------------------
  // Debug unit: APB in dbg_clk_i, everything else in clk_i
  // ------------------------------------------------------------------------------------------
  od_debug #(
    .Cfg        (Cfg),
    .apb_req_t  (apb_req_t),
    .apb_resp_t (apb_resp_t),
    .mem_req_t  (od_tcm_req_t),
    .mem_rsp_t  (od_tcm_rsp_t)
  ) u_debug (
    .clk_i          (clk_i),
    .rst_ni         (rst_core_n),
    .dbg_clk_i      (dbg_clk_i),
    .dbg_rst_ni     (rst_dbg_n),
    .apb_req_i      (apb_req_i),
    .apb_resp_o     (apb_resp_o),
    .halt_req_o     (dbg_halt_req),
    .resume_req_o   (dbg_resume_req),
    .step_req_o     (dbg_step_req),
    .halted_i       (dbg_halted),
    .halted_pc_i    (dbg_halted_pc),
    .halt_cause_i   (dbg_halt_cause),
    .halt_index_i   (dbg_halt_index),
    .reg_req_o      (dbg_reg_req),
    .reg_we_o       (dbg_reg_we),
    .reg_space_o    (dbg_reg_space),
    .reg_addr_o     (dbg_reg_addr),
    .reg_instr_o    (dbg_reg_instr),
    .reg_wdata_o    (dbg_reg_wdata),
    .reg_rdata_i    (dbg_reg_rdata),
    .reg_ack_i      (dbg_reg_ack),
    .reg_err_i      (dbg_reg_err),
    .mem_req_o      (dbg_mem_req),
    .mem_rsp_i      (dbg_mem_rsp),
    .bp_addr_o      (dbg_bp_addr),
    .bp_en_o        (dbg_bp_en),
    .wp_addr_o      (dbg_wp_addr),
    .wp_mask_o      (dbg_wp_mask),
    .wp_en_o        (dbg_wp_en),
    .wp_kind_o      (dbg_wp_kind),
    .ebreak_halt_o  (dbg_ebreak_halt),
    .halt_on_reset_o(dbg_halt_on_reset),
    .lb_dbg_req_o   (dbg_lb_req),
    .lb_dbg_set_o   (dbg_lb_set),
    .lb_dbg_way_o   (dbg_lb_way),
    .lb_dbg_valid_i (dbg_lb_valid),
    .lb_dbg_lock_i  (dbg_lb_lock),
    .lb_dbg_exec_i  (dbg_lb_exec),
    .lb_dbg_tag_i   (dbg_lb_tag),
    .lb_dbg_data_i  (dbg_lb_data)
  );

  assign core_halted_o = dbg_halted;


  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  if (Cfg.irq_sources < 1 || Cfg.irq_sources > 64) begin : gen_check_irq_sources
    $fatal(1, "od_top: Cfg.irq_sources must be 1 to 64");
  end

`ifdef OD_ASSERT_ON

  // The ITCM answers a granted data read in the next cycle, and fetch is never granted in the
  // cycle of a data request.
  a_itcm_data_rvalid :
  assert property (@(posedge clk_i) disable iff (!rst_core_n)
      (!data_itcm_rd_q || itcm_core_rsp.rvalid));
  a_itcm_fetch_refused :
  assert property (@(posedge clk_i) disable iff (!rst_core_n) (!(data_itcm && itcm_rsp.gnt)));
  // The data access's grant from flops is the ITCM's own grant of its request.
  a_itcm_data_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_core_n)
      (!data_itcm || (itcm_data_gnt == itcm_core_rsp.gnt)));

  // The retirement channels are filled in program order: slot 1 never retires alone.
  a_rvfi_order :
  assert property (@(posedge clk_i) disable iff (!rst_core_n)
      (!rvfi_o[1].valid || rvfi_o[0].valid));
`endif

endmodule
