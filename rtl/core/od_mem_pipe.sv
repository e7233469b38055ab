// od_mem_pipe: memory pipe of pipe 0: the address generator (od_agu) and the load-store unit
// (od_lsu, with the store buffer and the DTCM ports).
//
// E1: pointer-register address modes, the base + offset address and the next row's address
// beside it, the DTCM requests (core port and, for a load into the next row, the second read
// port) or the store-buffer allocation and the choice of an access at W for addresses
// outside the DTCMs. E2: load data (od_mem_e2_t, with the next word of a load that runs past
// its word; store-buffer bytes merged per byte, no load replays); od_pmp checks every granule
// on the E2 addresses. W: a store commits into the store buffer (w_commit_i), which drains
// into the DTCMs.
//
// Latency: a DTCM load returns in E2 (one stall at distance 1, od_issue); the pointer update
// of an access commits at W when it retires, also after a hold at W. Handshakes: the DTCM
// claims come from flops; a refused bank (refuse flops) holds E1 through refused_o; the
// store-buffer fill levels go to issue.
module od_mem_pipe
  import od_pkg::*;
  import od_core_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type tcm_req_t = od_tcm_req_t,
  parameter type tcm_rsp_t = od_tcm_rsp_t
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  // E1 instruction of pipe 0 and its forwarded operands; the decoded struct carries the fields
  // of every unit, the memory pipe uses those of its own.
  /* verilator lint_off UNUSEDSIGNAL */
  input  od_decoded_t e1_dec_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic        e1_ok_i,          // valid, no exception from D
  input  logic        e1_en_i,          // ... and a true predicate
  input  logic [31:0] e1_rs1_i,
  input  logic [31:0] e1_rs2_i,
  // pipeline control
  input  logic        e1_stall_i,
  input  logic        e1_kill_i,        // killed by the older instruction of its pair
  input  logic        flush_i,          // flush from W
  output logic        refused_o,        // a claimed DTCM bank is refused: E1 stalls
  // E1 and E2 results
  output logic        e1_valid_o,       // an executing load or store in E1
  output od_mem_e1_t  e1_o,
  output od_mem_e2_t  e2_o,
  output logic [3:0]  e2_rmask_hi_o,     // bytes of the next word read (RVFI)
  output logic [31:0] e2_word_hi_o,      // the next word (RVFI)
  // addresses for the PMP checks of E2 and the debugger's watchpoints
  output logic [31:0] e1_addr_y_o,       // Y address of a dual load in E1
  output logic [29:0] e2_waddr_hi_o,     // word after the (X) access's word
  output logic        e2_dual_o,         // a dual load's Y half is in E2
  output logic [31:0] e2_addr_y_o,
  output logic [29:0] e2_waddr_y_hi_o,
  // W: commit of the pipe-0 instruction and of a store
  input  logic        w_retire_i,
  input  logic        w_hold_i,         // the pipe-0 instruction stays in W this cycle
  input  logic        w_commit_i,
  // store buffer
  input  logic        biu_wr_pending_i,
  output logic        sb_empty_o,
  output logic        sb_full_o,
  output logic        sb_almost_full_o,
  // data TCMs
  output tcm_req_t    xdtcm_req_o,
  input  tcm_rsp_t    xdtcm_rsp_i,
  output tcm_req_t    xdtcm_next_req_o,  // second read port: the next row
  input  tcm_rsp_t    xdtcm_next_rsp_i,
  output logic [Cfg.tcm_banks-1:0] xdtcm_claim_o,
  input  logic [Cfg.tcm_banks-1:0] xdtcm_refuse_i,
  output tcm_req_t    ydtcm_req_o,
  input  tcm_rsp_t    ydtcm_rsp_i,
  output tcm_req_t    ydtcm_next_req_o,
  input  tcm_rsp_t    ydtcm_next_rsp_i,
  output logic [Cfg.tcm_banks-1:0] ydtcm_claim_o,
  input  logic [Cfg.tcm_banks-1:0] ydtcm_refuse_i
);

  logic        e1_adv;
  logic        lsu_live;
  logic        lsu_ptr;
  logic [31:0] agu_addr_x;
  logic [31:0] agu_addr_x_early;
  logic [31:0] agu_addr_y;
  logic [28:0] agu_next_row_x;
  logic [28:0] agu_next_row_y;

  assign e1_addr_y_o = agu_addr_y;

  assign e1_adv = !e1_stall_i;
  assign e1_valid_o = e1_en_i && (e1_dec_i.unit == UNIT_LSU);
  assign lsu_live = e1_ok_i && (e1_dec_i.unit == UNIT_LSU);
  assign lsu_ptr = (e1_dec_i.amode != AMODE_BASE_IMM);

  // Pointer registers and address modes
  // The debugger's pointer read port of the AGU is not connected in this release.
  logic [31:0] agu_dbg_rdata;
  logic        unused_agu_dbg;
  assign unused_agu_dbg = ^agu_dbg_rdata;

  od_agu u_agu (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .e1_access_i (e1_valid_o && lsu_ptr),
    .e1_cfg_i    (e1_en_i && (e1_dec_i.unit == UNIT_AGU)),
    .e1_sub_i    (e1_dec_i.dsp_op.sub),
    .e1_amode_i  (e1_dec_i.amode),
    .e1_dual_i   (e1_dec_i.mem_dual),
    .e1_half_i   (e1_dec_i.mem_size == MEM_H),
    .e1_ptr_x_i  (e1_dec_i.ptr_x),
    .e1_ptr_y_i  (e1_dec_i.ptr_y),
    .e1_rs1_i    (e1_rs1_i),
    .e1_rs2_i    (e1_rs2_i),
    .e1_adv_i    (e1_adv),
    .e1_fire_i   (e1_adv && !flush_i && !e1_kill_i),
    .e1_addr_x_o (agu_addr_x),
    .e1_addr_x_early_o (agu_addr_x_early),
    .e1_addr_y_o (agu_addr_y),
    .e1_next_row_x_o (agu_next_row_x),
    .e1_next_row_y_o (agu_next_row_y),
    .e1_pget_field_i (e1_dec_i.rs2[2:0]),
    .e1_pget_o   (e1_o.pget),
    .dbg_ptr_req_i   (1'b0),
    .dbg_ptr_idx_i   (3'd0),
    .dbg_ptr_field_i (3'd0),
    .dbg_ptr_rdata_o (agu_dbg_rdata),
    .w_retire_i  (w_retire_i),
    .w_hold_i    (w_hold_i),
    .flush_i     (flush_i)
  );

  od_lsu #(
    .Cfg       (Cfg),
    .tcm_req_t (tcm_req_t),
    .tcm_rsp_t (tcm_rsp_t)
  ) u_lsu (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .e1_live_i        (lsu_live),
    .e1_valid_i       (e1_valid_o),
    .e1_stall_i       (e1_stall_i),
    .e1_kill_i        (flush_i || e1_kill_i),
    .e1_store_i       (e1_dec_i.mem_store),
    .e1_size_i        (e1_dec_i.mem_size),
    .e1_unsigned_i    (e1_dec_i.mem_unsigned),
    .e1_base_i        (e1_rs1_i),
    .e1_imm_i         (e1_dec_i.imm),
    .e1_ptr_i         (lsu_ptr),
    .e1_ptr_early_i   (lsu_ptr && (e1_dec_i.amode != AMODE_PTR_IDX)),
    .e1_ptr_addr_i    (agu_addr_x),
    .e1_ptr_early_addr_i (agu_addr_x_early),
    .e1_dual_i        (e1_dec_i.mem_dual),
    .e1_addr_y_i      (agu_addr_y),
    .e1_ptr_next_row_i (agu_next_row_x),
    .e1_y_next_row_i  (agu_next_row_y),
    .e1_store_data_i  (e1_rs2_i),
    .e1_refused_o     (refused_o),
    .e1_exc_o         (e1_o.exc),
    .e1_cause_o       (e1_o.cause),
    .e1_addr_o        (e1_o.addr),
    .e1_tval_o        (e1_o.tval),
    .e1_be_o          (e1_o.be),
    .e1_lane_data_o   (e1_o.lane_data),
    .e1_serial_o      (e1_o.serial),
    .e1_periph_o      (e1_o.periph),
    .e1_itcm_o        (e1_o.itcm),
    .e1_device_o      (e1_o.device),
    .e2_rdata_o       (e2_o.rdata),
    .e2_word_o        (e2_o.word),
    .e2_err_o         (e2_o.err),
    .e2_word_y_o      (e2_o.word_y),
    .e2_rmask_hi_o    (e2_rmask_hi_o),
    .e2_word_hi_o     (e2_word_hi_o),
    .e2_waddr_hi_o    (e2_waddr_hi_o),
    .e2_dual_o        (e2_dual_o),
    .e2_addr_y_o      (e2_addr_y_o),
    .e2_waddr_y_hi_o  (e2_waddr_y_hi_o),
    .w_commit_i       (w_commit_i),
    .flush_i          (flush_i),
    .biu_wr_pending_i (biu_wr_pending_i),
    .sb_empty_o       (sb_empty_o),
    .sb_full_o        (sb_full_o),
    .sb_almost_full_o (sb_almost_full_o),
    .xdtcm_req_o      (xdtcm_req_o),
    .xdtcm_rsp_i      (xdtcm_rsp_i),
    .xdtcm_next_req_o (xdtcm_next_req_o),
    .xdtcm_next_rsp_i (xdtcm_next_rsp_i),
    .xclaim_o         (xdtcm_claim_o),
    .xrefuse_i        (xdtcm_refuse_i),
    .ydtcm_req_o      (ydtcm_req_o),
    .ydtcm_rsp_i      (ydtcm_rsp_i),
    .ydtcm_next_req_o (ydtcm_next_req_o),
    .ydtcm_next_rsp_i (ydtcm_next_rsp_i),
    .yclaim_o         (ydtcm_claim_o),
    .yrefuse_i        (ydtcm_refuse_i)
  );

  // A load partly covered by the store buffer merges its bytes in E2 (od_lsu) and is never
  // replayed from W.
  assign e1_o.replay = 1'b0;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // A store that commits at W holds the entry it allocated in E1: the buffer is not empty.
  a_commit_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!w_commit_i || !sb_empty_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
