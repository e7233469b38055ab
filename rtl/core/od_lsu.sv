// od_lsu: load-store unit of slot 0 with the store buffer and the X and Y DTCM ports.
//
// E1: address (rs1 + imm, or the pointer address formed by od_agu), misalignment and range
// checks, store-buffer lookup, DTCM read request (the address is registered into the RAM at
// the end of E1) or store-buffer allocation. A dual X/Y load reads one word from the X DTCM
// on the X port and one from the Y DTCM on the Y port in the same cycle, each with its own
// store-buffer lookup; the X address outside the X DTCM or the Y address outside the Y DTCM
// is a load access fault (checked X first, then Y; misalignment before range). A dual load
// holds E1 until both ports grant in one cycle (a read granted alone is dropped and repeated).
// A load whose bytes are all in the store buffer takes them from there and does not read the
// TCM; one that finds only some there holds E1 until those entries drain, and one whose TCM
// does not grant holds E1. The request is raised only when no other unit holds E1
// (e1_hold_other_i), so a granted read always moves to E2 next cycle.
// E2: the TCM word returns (rvalid one cycle after the grant), forwarded bytes are merged,
// the lane is aligned and sign or zero extended (e2_rdata_o); rvalid with err is a precise
// load access fault (e2_err_o), taken at W.
// W: w_commit_i marks the oldest uncommitted store committed; flush_i squashes the rest.
// Committed stores drain in order to their TCM in cycles where the load path does not use it.
module od_lsu
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type tcm_req_t = od_tcm_req_t,
  parameter type tcm_rsp_t = od_tcm_rsp_t
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  // E1: operation of slot 0 (valid only for an LSU instruction with no earlier exception)
  input  logic           e1_valid_i,
  input  logic           e1_store_i,
  input  od_mem_size_e   e1_size_i,
  input  logic           e1_unsigned_i,
  input  logic [31:0]    e1_base_i,       // rs1, forwarded
  input  logic [31:0]    e1_imm_i,
  input  logic           e1_ptr_i,        // pointer access: the address is e1_ptr_addr_i
  input  logic [31:0]    e1_ptr_addr_i,
  input  logic           e1_dual_i,       // dual X/Y load: e1_ptr_addr_i is the X address
  input  logic [31:0]    e1_addr_y_i,     // Y address of a dual load
  input  logic [31:0]    e1_store_data_i, // rs2, forwarded
  input  logic           e1_hold_other_i, // another unit holds E1 this cycle
  input  logic           e1_adv_i,        // E1 moves to E2 at the end of this cycle
  input  logic           e1_kill_i,       // the instruction in E1 is squashed this cycle
  output logic           e1_hold_o,       // the LSU holds E1 this cycle
  output logic           e1_exc_o,
  output od_exc_cause_e  e1_cause_o,
  output logic [31:0]    e1_addr_o,       // byte address of the (X) access
  output logic [31:0]    e1_tval_o,       // faulting address (mtval)
  output logic [3:0]     e1_be_o,         // bytes of the word accessed
  output logic [31:0]    e1_lane_data_o,  // store data in its byte lanes, other bytes zero
  // E2: load result
  output logic [31:0]    e2_rdata_o,      // aligned and extended
  output logic [31:0]    e2_word_o,       // the 32-bit word after forwarding
  output logic           e2_err_o,
  output logic [31:0]    e2_word_y_o,     // Y word of a dual load
  // W: commit and flush
  input  logic           w_commit_i,
  input  logic           flush_i,
  // store-buffer status for issue
  output logic           sb_empty_o,
  output logic           sb_full_o,
  output logic           sb_almost_full_o,
  // X and Y DTCM ports
  output tcm_req_t       xdtcm_req_o,
  input  tcm_rsp_t       xdtcm_rsp_i,
  output tcm_req_t       ydtcm_req_o,
  input  tcm_rsp_t       ydtcm_rsp_i,
  // core-local peripheral registers
  output tcm_req_t       periph_req_o,
  input  tcm_rsp_t       periph_rsp_i,
  // bus interface unit, data side: in-order read responses, posted writes
  output tcm_req_t       biu_req_o,
  input  tcm_rsp_t       biu_rsp_i,
  input  logic           biu_wr_pending_i,
  // PMP checks of this cycle's address (combinational from e1_addr_o and the size)
  input  logic           pmp_ld_fault_i,
  input  logic           pmp_st_fault_i
);

  // Peripheral region, bus interface unit and PMP:
  // Core-local peripheral region (Cfg.periph_base, 64 KB: the interrupt controller's registers):
  // 32-bit accesses only (a byte or halfword access there is an access fault). A load reads the
  // register port from E1 (response in E2, err is a load access fault); it waits in E1 while an
  // older peripheral store is in E2 or W, so that it sees that write. A store bypasses the store
  // buffer and is written from W when it commits (the register acts one cycle later).
  // Everything outside the ITCM, the DTCMs and the peripheral region goes to the bus interface
  // unit (biu_*). An AXI load requests from E1 once no AXI store is in E2, W or waiting for its
  // grant and no earlier read is outstanding, holds E1 until its response returns (captured in
  // a register; E1 advances in the cycle after rvalid) and reads the captured beat in E2; err is
  // a precise load access fault. A load squashed while its read is outstanding leaves the read to
  // complete and its response is dropped. An AXI store bypasses the store buffer, waits in E1
  // while another AXI store is in E2, W or waiting, and is posted to the unit when it commits at
  // W (held in a register until granted). sb_empty_o also covers AXI stores not yet answered by
  // their B response, so a fence waits for them. PMP: a load or store that the PMP denies is an
  // access fault (after the misaligned check, before the region checks); the Y address of a
  // dual load is not checked.

  localparam int unsigned PeriphBytes = 64 * 1024;

  localparam logic TcmX = 1'b0;
  localparam logic TcmY = 1'b1;

  // ------------------------------------------------------------------------------------------
  // E1: address, byte enables, checks
  // ------------------------------------------------------------------------------------------
  logic [31:0] addr;
  logic [3:0]  be;
  logic        misaligned;
  logic        in_x;
  logic        in_y;
  logic        tcm_sel;

  logic        y_in_y;
  logic        y_misaligned;
  logic        in_p;
  logic        in_p_region;
  logic        in_itcm;
  logic        in_a;

  assign addr = e1_ptr_i ? e1_ptr_addr_i : (e1_base_i + e1_imm_i);
  assign in_x = od_in_region(addr, Cfg.xdtcm_base, Cfg.xdtcm_bytes);
  assign in_y = od_in_region(addr, Cfg.ydtcm_base, Cfg.ydtcm_bytes);
  assign in_p = od_in_region(addr, Cfg.periph_base, PeriphBytes) && !e1_dual_i &&
                (e1_size_i == MEM_W);
  assign in_p_region = od_in_region(addr, Cfg.periph_base, PeriphBytes);
  assign in_itcm = od_in_region(addr, Cfg.itcm_base, Cfg.itcm_bytes);
  // Data accesses to the ITCM fault; a dual load reaches the DTCMs only.
  assign in_a = !in_x && !in_y && !in_p_region && !in_itcm && !e1_dual_i;
  assign tcm_sel = (in_y && !e1_dual_i) ? TcmY : TcmX;
  assign y_in_y = od_in_region(e1_addr_y_i, Cfg.ydtcm_base, Cfg.ydtcm_bytes);
  assign y_misaligned = (e1_addr_y_i[1:0] != 2'b00);

  always_comb begin
    unique case (e1_size_i)
      MEM_B: begin
        be = 4'b0001 << addr[1:0];
        misaligned = 1'b0;
        e1_lane_data_o = {4{e1_store_data_i[7:0]}};
      end
      MEM_H: begin
        be = 4'b0011 << {addr[1], 1'b0};
        misaligned = addr[0];
        e1_lane_data_o = {2{e1_store_data_i[15:0]}};
      end
      default: begin
        be = 4'b1111;
        misaligned = (addr[1:0] != 2'b00);
        e1_lane_data_o = e1_store_data_i;
      end
    endcase
    for (int unsigned b = 0; b < 4; b++) begin
      if (!be[b]) begin
        e1_lane_data_o[8*b+:8] = 8'h00;
      end
    end
  end

  // Misalignment is reported before the access fault, as on the reference simulator.
  always_comb begin
    e1_exc_o = 1'b0;
    e1_cause_o = EXC_LOAD_ACCESS;
    e1_tval_o = addr;
    if (misaligned) begin
      e1_exc_o = e1_valid_i;
      e1_cause_o = e1_store_i ? EXC_STORE_MISALIGNED : EXC_LOAD_MISALIGNED;
    end else if (e1_store_i ? pmp_st_fault_i : pmp_ld_fault_i) begin
      e1_exc_o = e1_valid_i;
      e1_cause_o = e1_store_i ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
    end else if (!in_x && (!in_y || e1_dual_i) && !in_p && !in_a) begin
      e1_exc_o = e1_valid_i;
      e1_cause_o = e1_store_i ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
    end else if (e1_dual_i && y_misaligned) begin
      e1_exc_o = e1_valid_i;
      e1_cause_o = EXC_LOAD_MISALIGNED;
      e1_tval_o = e1_addr_y_i;
    end else if (e1_dual_i && !y_in_y) begin
      e1_exc_o = e1_valid_i;
      e1_cause_o = EXC_LOAD_ACCESS;
      e1_tval_o = e1_addr_y_i;
    end
  end

  assign e1_addr_o = addr;
  assign e1_be_o = be;

  // ------------------------------------------------------------------------------------------
  // Store buffer
  // ------------------------------------------------------------------------------------------
  logic        load_ok;
  logic        store_ok;
  logic        sb_alloc;
  logic        sb_drain_valid;
  logic        sb_drain_tcm;
  logic [29:0] sb_drain_waddr;
  logic [3:0]  sb_drain_be;
  logic [31:0] sb_drain_wdata;
  logic        sb_drain_ack;
  logic        sb_hit;
  logic        sb_partial;
  logic [31:0] sb_fwd_data;
  logic        sb_hit_y;
  logic        sb_partial_y;
  logic [31:0] sb_fwd_data_y;

  logic        pload_ok;
  logic        pstore_ok;
  logic        pload_wait;
  logic        pload_req;
  logic        pst_e2_q;
  logic        pst_w_q;
  logic [31:0] pst_e2_addr_q;
  logic [31:0] pst_e2_data_q;
  logic [31:0] pst_w_addr_q;
  logic [31:0] pst_w_data_q;
  logic        pst_commit;
  logic        sb_tcm_empty;

  // AXI accesses through the bus interface unit
  logic        aload_ok;
  logic        astore_ok;
  logic        aload_wait;
  logic        aload_req;
  logic        aload_gnt;
  logic        ast_wait;
  logic        ast_e2_q;
  logic        ast_w_q;
  logic        ast_pend_q;
  logic        ast_pend_d;
  logic        ast_req;
  logic [31:2] ast_e2_addr_q;
  logic [3:0]  ast_e2_be_q;
  logic [31:0] ast_e2_data_q;
  logic [31:2] ast_w_addr_q;
  logic [3:0]  ast_w_be_q;
  logic [31:0] ast_w_data_q;
  logic        ald_busy_q;    // a data read is outstanding at the bus interface unit
  logic        ald_busy_d;
  logic        ald_drop_q;    // ... and its load was squashed: drop the response
  logic        ald_drop_d;
  logic        ald_done_q;    // the response of the load in E1 is captured
  logic        ald_done_d;
  logic [63:0] ald_data_q;
  logic        ald_err_q;

  assign load_ok = e1_valid_i && !e1_store_i && !e1_exc_o && !in_p && !in_a;
  assign store_ok = e1_valid_i && e1_store_i && !e1_exc_o && !in_p && !in_a;
  assign sb_alloc = store_ok && e1_adv_i && !e1_kill_i;
  assign pload_ok = e1_valid_i && !e1_store_i && !e1_exc_o && in_p;
  assign pstore_ok = e1_valid_i && e1_store_i && !e1_exc_o && in_p;

  od_store_buffer #(
    .Cfg(Cfg)
  ) u_store_buffer (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .alloc_i          (sb_alloc),
    .alloc_tcm_i      (tcm_sel),
    .alloc_waddr_i    (addr[31:2]),
    .alloc_be_i       (be),
    .alloc_wdata_i    (e1_lane_data_o),
    .commit_i         (w_commit_i && !pst_w_q && !ast_w_q),
    .squash_i         (flush_i),
    .drain_valid_o    (sb_drain_valid),
    .drain_tcm_o      (sb_drain_tcm),
    .drain_waddr_o    (sb_drain_waddr),
    .drain_be_o       (sb_drain_be),
    .drain_wdata_o    (sb_drain_wdata),
    .drain_ack_i      (sb_drain_ack),
    .lookup_tcm_i     (tcm_sel),
    .lookup_waddr_i   (addr[31:2]),
    .lookup_be_i      (be),
    .lookup_hit_o     (sb_hit),
    .lookup_partial_o (sb_partial),
    .lookup_wdata_o   (sb_fwd_data),
    .lookup2_tcm_i    (TcmY),
    .lookup2_waddr_i  (e1_addr_y_i[31:2]),
    .lookup2_be_i     (4'b1111),
    .lookup2_hit_o    (sb_hit_y),
    .lookup2_partial_o(sb_partial_y),
    .lookup2_wdata_o  (sb_fwd_data_y),
    .empty_o          (sb_tcm_empty),
    .full_o           (sb_full_o),
    .almost_full_o    (sb_almost_full_o)
  );

  // ------------------------------------------------------------------------------------------
  // TCM requests. The load of E1 has priority over the drain on its TCM.
  // ------------------------------------------------------------------------------------------
  logic load_req;
  logic load_partial;
  logic load_req_x;
  logic load_req_y;
  logic drain_req_x;
  logic drain_req_y;
  logic load_gnt;

  // The Y access of a dual load uses the second lookup; a single load uses the first only.
  assign load_partial = sb_partial || (e1_dual_i && sb_partial_y);
  assign load_req = load_ok && !load_partial && !e1_hold_other_i;
  assign load_req_x = load_req && !sb_hit && (tcm_sel == TcmX);
  assign load_req_y = load_req && (e1_dual_i ? !sb_hit_y : (!sb_hit && (tcm_sel == TcmY)));
  assign drain_req_x = sb_drain_valid && (sb_drain_tcm == TcmX) && !load_req_x;
  assign drain_req_y = sb_drain_valid && (sb_drain_tcm == TcmY) && !load_req_y;
  assign load_gnt = (!load_req_x || xdtcm_rsp_i.gnt) && (!load_req_y || ydtcm_rsp_i.gnt);
  assign sb_drain_ack = (drain_req_x && xdtcm_rsp_i.gnt) || (drain_req_y && ydtcm_rsp_i.gnt);

  assign e1_hold_o = (load_ok && !e1_hold_other_i && (load_partial || !load_gnt)) ||
                     (pload_ok && !e1_hold_other_i && pload_wait) ||
                     (aload_ok && !ald_done_q) ||
                     (astore_ok && ast_wait);

  // ------------------------------------------------------------------------------------------
  // Bus interface unit: AXI loads from E1, committed AXI stores from W
  // ------------------------------------------------------------------------------------------
  assign aload_ok = e1_valid_i && !e1_store_i && !e1_exc_o && in_a;
  assign astore_ok = e1_valid_i && e1_store_i && !e1_exc_o && in_a;
  assign ast_wait = ast_e2_q || ast_w_q || ast_pend_q;
  // A load waits for every older AXI store to be granted (the unit orders a read after the
  // writes it has granted) and for any earlier read, so responses match one load at a time.
  assign aload_wait = ast_wait || ald_busy_q || ald_done_q;
  assign aload_req = aload_ok && !aload_wait;
  assign aload_gnt = aload_req && biu_rsp_i.gnt;
  assign ast_req = (ast_w_q && w_commit_i) || ast_pend_q;

  always_comb begin
    biu_req_o = '0;
    biu_req_o.req = ast_req || aload_req;
    biu_req_o.we = ast_req;
    if (ast_req) begin
      biu_req_o.addr = {ast_w_addr_q, 2'b00};
      biu_req_o.wdata = {2{ast_w_data_q}};
      biu_req_o.be = ast_w_addr_q[2] ? {ast_w_be_q, 4'b0000} : {4'b0000, ast_w_be_q};
    end else begin
      biu_req_o.addr = {addr[31:2], 2'b00};
      biu_req_o.be = addr[2] ? {be, 4'b0000} : {4'b0000, be};
    end
  end

  // A store committed at W and not granted stays in the W registers until it is: no other
  // AXI store can reach W meanwhile (it waits in E1).
  always_comb begin
    ast_pend_d = ast_pend_q;
    if (ast_req) begin
      ast_pend_d = !biu_rsp_i.gnt;
    end
  end

  always_comb begin
    ald_busy_d = ald_busy_q;
    ald_drop_d = ald_drop_q;
    ald_done_d = ald_done_q;
    if (ald_busy_q && biu_rsp_i.rvalid) begin
      ald_busy_d = 1'b0;
      ald_drop_d = 1'b0;
      ald_done_d = !ald_drop_q;
    end
    if (aload_gnt) begin
      ald_busy_d = 1'b1;
      ald_drop_d = 1'b0;
    end
    if (e1_kill_i || e1_adv_i) begin
      ald_done_d = 1'b0;
    end
    // Squashed with its read outstanding (granted now or earlier): the response is dropped.
    if (e1_kill_i && ald_busy_d) begin
      ald_drop_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ast_e2_q <= 1'b0;
      ast_w_q <= 1'b0;
      ast_pend_q <= 1'b0;
      ald_busy_q <= 1'b0;
      ald_drop_q <= 1'b0;
      ald_done_q <= 1'b0;
    end else begin
      ast_e2_q <= astore_ok && !ast_wait && e1_adv_i && !e1_kill_i;
      ast_w_q <= ast_e2_q && !flush_i;
      ast_pend_q <= ast_pend_d;
      ald_busy_q <= ald_busy_d;
      ald_drop_q <= ald_drop_d;
      ald_done_q <= ald_done_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (astore_ok && e1_adv_i) begin
      ast_e2_addr_q <= addr[31:2];
      ast_e2_be_q <= be;
      ast_e2_data_q <= e1_lane_data_o;
    end
    if (ast_e2_q) begin
      ast_w_addr_q <= ast_e2_addr_q;
      ast_w_be_q <= ast_e2_be_q;
      ast_w_data_q <= ast_e2_data_q;
    end
    if (ald_busy_q && biu_rsp_i.rvalid) begin
      ald_data_q <= biu_rsp_i.rdata;
      ald_err_q <= biu_rsp_i.err;
    end
  end

  assign sb_empty_o = sb_tcm_empty && !ast_wait && !biu_wr_pending_i;

  // ------------------------------------------------------------------------------------------
  // Peripheral port: loads from E1, committed stores from W (E2 and W always advance; a
  // flush squashes the store in E2 and, unless it commits, the one in W).
  // ------------------------------------------------------------------------------------------
  assign pload_wait = pst_e2_q || pst_w_q;
  assign pload_req = pload_ok && !pload_wait && !e1_hold_other_i;
  assign pst_commit = pst_w_q && w_commit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pst_e2_q <= 1'b0;
      pst_w_q <= 1'b0;
    end else begin
      pst_e2_q <= pstore_ok && e1_adv_i && !e1_kill_i;
      pst_w_q <= pst_e2_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pstore_ok && e1_adv_i) begin
      pst_e2_addr_q <= addr;
      pst_e2_data_q <= e1_store_data_i;
    end
    if (pst_e2_q) begin
      pst_w_addr_q <= pst_e2_addr_q;
      pst_w_data_q <= pst_e2_data_q;
    end
  end

  always_comb begin
    periph_req_o = '0;
    periph_req_o.req = pload_req || pst_commit;
    periph_req_o.we = pst_commit;
    periph_req_o.addr = pst_commit ? pst_w_addr_q : addr;
    periph_req_o.wdata = pst_commit ? {2{pst_w_data_q}} : '0;
    if (pst_commit) begin
      periph_req_o.be = pst_w_addr_q[2] ? 8'hF0 : 8'h0F;
    end else begin
      periph_req_o.be = '1;
    end
  end

  // The store buffer holds a 32-bit word; the TCM word is 64 bits with byte enables.
  function automatic tcm_req_t tcm_request(
      input logic load, input logic drain, input logic [29:0] load_waddr,
      input logic [29:0] drain_waddr, input logic [3:0] drain_be, input logic [31:0] drain_wdata);
    tcm_req_t req;
    req = '0;
    req.req = load || drain;
    req.we = !load && drain;
    req.addr = load ? {load_waddr, 2'b00} : {drain_waddr, 2'b00};
    req.wdata = {2{drain_wdata}};
    if (load) begin
      req.be = '1;
    end else begin
      req.be = drain_waddr[0] ? {drain_be, 4'b0000} : {4'b0000, drain_be};
    end
    return req;
  endfunction

  assign xdtcm_req_o = tcm_request(load_req_x, drain_req_x, addr[31:2], sb_drain_waddr,
                                   sb_drain_be, sb_drain_wdata);
  assign ydtcm_req_o = tcm_request(load_req_y, drain_req_y,
                                   e1_dual_i ? e1_addr_y_i[31:2] : addr[31:2], sb_drain_waddr,
                                   sb_drain_be, sb_drain_wdata);

  // ------------------------------------------------------------------------------------------
  // E2 registers: what the load in E2 needs to pick and align its data
  // ------------------------------------------------------------------------------------------
  logic         e2_read_q;   // a TCM read was granted for the load now in E2
  logic         e2_pread_q;  // a peripheral read was made for the load now in E2
  logic         e2_aread_q;  // the load now in E2 read through the bus interface unit
  logic         e2_read_y_q; // the Y read of a dual load was granted
  logic         e2_offset_y_q;
  logic         e2_fwd_y_q;
  logic [31:0]  e2_fwd_data_y_q;
  logic         e2_tcm_q;
  logic [2:0]   e2_offset_q;
  od_mem_size_e e2_size_q;
  logic         e2_unsigned_q;
  logic         e2_fwd_q;
  logic [31:0]  e2_fwd_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_read_q <= 1'b0;
      e2_read_y_q <= 1'b0;
      e2_pread_q <= 1'b0;
      e2_aread_q <= 1'b0;
    end else begin
      e2_pread_q <= pload_req;
      e2_aread_q <= aload_ok && ald_done_q && e1_adv_i && !e1_kill_i;
      // The read of the (X) access: X or Y port for a single load, X port for a dual load.
      e2_read_q <= (e1_dual_i ? load_req_x : (load_req_x || load_req_y)) && load_gnt;
      e2_read_y_q <= e1_dual_i && load_req_y && load_gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e1_adv_i && (load_ok || pload_ok || aload_ok)) begin
      e2_tcm_q <= tcm_sel;
      e2_offset_q <= addr[2:0];
      e2_size_q <= e1_size_i;
      e2_unsigned_q <= e1_unsigned_i;
      e2_fwd_q <= sb_hit && !pload_ok && !aload_ok;
      e2_fwd_data_q <= sb_fwd_data;
      e2_offset_y_q <= e1_addr_y_i[2];
      e2_fwd_y_q <= sb_hit_y;
      e2_fwd_data_y_q <= sb_fwd_data_y;
    end
  end

  // ------------------------------------------------------------------------------------------
  // E2: data return, merge, alignment, extension
  // ------------------------------------------------------------------------------------------
  logic [63:0] rdata64;
  logic        rvalid;
  logic        rerr;
  logic [31:0] word;
  logic [31:0] shifted;

  assign rdata64 = e2_aread_q ? ald_data_q :
                   e2_pread_q ? periph_rsp_i.rdata :
                   ((e2_tcm_q == TcmY) ? ydtcm_rsp_i.rdata : xdtcm_rsp_i.rdata);
  assign rvalid = (e2_tcm_q == TcmY) ? ydtcm_rsp_i.rvalid : xdtcm_rsp_i.rvalid;
  assign rerr = (e2_tcm_q == TcmY) ? ydtcm_rsp_i.err : xdtcm_rsp_i.err;

  assign word = e2_fwd_q ? e2_fwd_data_q : (e2_offset_q[2] ? rdata64[63:32] : rdata64[31:0]);
  assign shifted = word >> {e2_offset_q[1:0], 3'b000};
  assign e2_word_o = word;
  assign e2_err_o = (e2_aread_q && ald_err_q) ||
                    (e2_pread_q && periph_rsp_i.rvalid && periph_rsp_i.err) ||
                    (e2_read_q && rvalid && rerr) ||
                    (e2_read_y_q && ydtcm_rsp_i.rvalid && ydtcm_rsp_i.err);
  assign e2_word_y_o = e2_fwd_y_q ? e2_fwd_data_y_q :
                       (e2_offset_y_q ? ydtcm_rsp_i.rdata[63:32] : ydtcm_rsp_i.rdata[31:0]);

  always_comb begin
    unique case (e2_size_q)
      MEM_B: e2_rdata_o = {{24{shifted[7] && !e2_unsigned_q}}, shifted[7:0]};
      MEM_H: e2_rdata_o = {{16{shifted[15] && !e2_unsigned_q}}, shifted[15:0]};
      default: e2_rdata_o = shifted;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // A granted read returns its data in the next cycle.
  a_read_returns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!e2_read_q || rvalid));
  a_pread_returns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!e2_pread_q || periph_rsp_i.rvalid));
  // A peripheral load never meets a committing peripheral store on the port.
  a_periph_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!periph_req_o.req || periph_rsp_i.gnt));
  a_periph_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(pload_req && pst_commit)));
  a_read_y_returns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!e2_read_y_q || ydtcm_rsp_i.rvalid));
  // A granted read always moves to E2 with the pipeline.
  a_gnt_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(load_req && load_gnt) || e1_adv_i || flush_i || e1_kill_i));
  // A dual load's two accesses are in the X and the Y DTCM respectively.
  a_dual_regions :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(load_ok && e1_dual_i) || (in_x && y_in_y)));
  // A load and a drain never share one TCM port in a cycle.
  a_port_x_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(load_req_x && drain_req_x)));
  a_port_y_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(load_req_y && drain_req_y)));
  // Drains never reach an address outside the TCMs, so a write never returns an error.
  a_no_alloc_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!sb_alloc || in_x || in_y));
  // The data port carries one access at a time: AXI loads wait for every AXI store.
  a_biu_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(ast_req && aload_req)));
  // Only one AXI store is between E2 and its grant.
  a_ast_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(ast_e2_q && (ast_w_q || ast_pend_q))));
  // A load's captured response belongs to a live AXI load in E1.
  a_ald_done_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!ald_done_q || aload_ok));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
