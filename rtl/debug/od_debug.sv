// od_debug: debug unit; APB slave and register file in dbg_clk_i, od_debug_core in clk_i.
//
// APB (dbg_clk_i): setup, then access phase until pready. Registers held here (ID, CTRL.STEP,
// EBREAK_HALT, HALT_ON_RESET, STATUS, COUNT, ACMD, AADDR, ADATA, PROGBUF, BP/WP copies, LB_*)
// answer in the first access cycle (2 cycles per transfer). Accesses that need the core domain
// (CTRL write, DPC, ACMD write, BP/WP write, LB_INDEX write) send one command through
// od_handshake_cdc and hold pready low until the response has crossed back: 5 to 8 cycles at
// 400/100 and 400/70 MHz with a core answering within 4 clk_i cycles, plus any longer core
// time (up to DBG_MEM_TIMEOUT for memory). pslverr: unmapped address, paddr[1:0] != 0, an
// absent breakpoint or watchpoint, strobe other than 4'hF, a read-only register written, a
// non-secure or unprivileged access to any register but ID, STATUS and COUNT, invalid ACMD
// space or number or unaligned memory address, LB_INDEX beyond the loop buffer, CTRL with
// HALT_REQ and RESUME_REQ, a command the core side rejects, any access while the crossing is
// cleared; each sets STATUS.ERR, an injected exception also INJ_EXC and INJ_CODE (a write of
// ERR = 1 clears the three). Resets: rst_ni (clk_i) and dbg_rst_ni (dbg_clk_i), synchronized,
// reset their own domain's flops; either one clears both sides of the crossings synchronously
// in each clock (od_reset_cdc: a waiting transfer ends with pslverr), dbg_rst_ni also
// od_debug_core (od_reset_clear_sync). ACMD, AADDR, ADATA, PROGBUF, CTRL.HALT_ON_RESET, STATUS
// ERR/INJ_EXC/INJ_CODE and the APB state reset with dbg_rst_ni only. HALT_ON_RESET reaches
// clk_i through od_sync (halt_on_reset_o).
module od_debug
  import od_pkg::*;
  import od_debug_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type apb_req_t = od_bus_pkg::od_apb_req_t,
  parameter type apb_resp_t = od_bus_pkg::od_apb_resp_t,
  parameter type mem_req_t = od_tcm_req_t,
  parameter type mem_rsp_t = od_tcm_rsp_t,
  localparam int unsigned NumBp = Cfg.dbg_breakpoints,
  localparam int unsigned NumWp = Cfg.dbg_watchpoints,
  localparam int unsigned LbWayW = od_clog2(Cfg.lb_ways),
  localparam int unsigned LbSetW = od_clog2(Cfg.lb_lines / Cfg.lb_ways),
  localparam int unsigned LbTagW = 32 - $clog2(FETCH_BYTES) - LbSetW
) (
  // core clock domain
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // debug clock domain
  input  logic                 dbg_clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                 dbg_rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // APB slave (dbg_clk_i)
  input  apb_req_t             apb_req_i,
  output apb_resp_t            apb_resp_o,
  // run control (clk_i; protocol in od_debug_core)
  output logic                 halt_req_o,
  output logic                 resume_req_o,
  output logic                 step_req_o,
  input  logic                 halted_i,
  input  logic [31:0]          halted_pc_i,
  input  od_dbg_cause_e        halt_cause_i,
  input  logic [DBG_IDX_W-1:0] halt_index_i,
  // register access (clk_i)
  output logic                 reg_req_o,
  output logic                 reg_we_o,
  output od_dbg_space_e        reg_space_o,
  output logic [11:0]          reg_addr_o,
  output logic [31:0]          reg_instr_o,   // DBG_PROGBUF for SPACE_PROG
  output logic [31:0]          reg_wdata_o,
  input  logic [31:0]          reg_rdata_i,
  input  logic                 reg_ack_i,
  input  logic                 reg_err_i,
  // memory access (clk_i)
  output mem_req_t             mem_req_o,
  input  mem_rsp_t             mem_rsp_i,
  // breakpoints and watchpoints (clk_i)
  output logic [31:0]          bp_addr_o [NumBp],
  output logic [NumBp-1:0]     bp_en_o,
  output logic [31:0]          wp_addr_o [NumWp],
  output logic [31:0]          wp_mask_o [NumWp],
  output logic [NumWp-1:0]     wp_en_o,
  output logic [1:0]           wp_kind_o [NumWp],
  output logic                 ebreak_halt_o,
  output logic                 halt_on_reset_o,  // DBG_CTRL.HALT_ON_RESET, synchronized
  // loop-buffer debug read port (clk_i)
  output logic                 lb_dbg_req_o,
  output logic [LbSetW-1:0]    lb_dbg_set_o,
  output logic [LbWayW-1:0]    lb_dbg_way_o,
  input  logic                 lb_dbg_valid_i,
  input  logic                 lb_dbg_lock_i,
  input  logic                 lb_dbg_exec_i,
  input  logic [LbTagW-1:0]    lb_dbg_tag_i,
  input  logic [FETCH_W-1:0]   lb_dbg_data_i
);

  typedef enum logic {
    ST_IDLE,
    ST_WAIT
  } state_e;

  if (NumBp < 1 || NumBp > DBG_MAX_BP) begin : gen_bp_check
    $fatal(1, "od_debug: Cfg.dbg_breakpoints must be 1..4");
  end
  if (NumWp < 1 || NumWp > DBG_MAX_WP) begin : gen_wp_check
    $fatal(1, "od_debug: Cfg.dbg_watchpoints must be 1..4");
  end

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------
  logic               xclr_core;     // crossing clear, core side (clk_i)
  logic               xclr_dbg;      // crossing clear, APB side (dbg_clk_i)
  logic               dbg_clr_core;  // the debug domain's reset, synchronous to clk_i
  logic               unused_core_rst_dbg;  // the core's reset in dbg_clk_i (in xclr_dbg)
  state_e             state_q;
  state_e             state_d;
  logic               cmd_valid;
  logic               cmd_ready;
  od_dbg_cmd_t        cmd;
  logic               core_cmd_valid;
  logic               core_cmd_ready;
  od_dbg_cmd_t        core_cmd;
  logic               core_rsp_valid;
  logic               core_rsp_ready;
  od_dbg_rsp_t        core_rsp;
  logic               rsp_valid;
  od_dbg_rsp_t        rsp;
  logic               rsp_done;
  // APB decode
  logic               access;
  logic [7:0]         off;
  logic               in_window;
  logic [1:0]         idx;
  logic               is_bp;
  logic               is_wp;
  logic               is_wpm;
  logic               mapped;
  logic               read_only;
  logic               bad_strobe;
  logic               run_ctrl;
  logic               prot_bad;
  logic               bad_field;
  logic               need_cmd;
  logic               local_err;
  logic               local_done;
  logic [31:0]        local_rdata;
  logic [15:0]        acmd_regno;
  od_dbg_space_e      acmd_space;
  logic               acmd_ok;
  logic               start;
  // pending command
  logic [7:0]         pend_off_q;
  logic               pend_write_q;
  logic [31:0]        pend_wdata_q;
  // registers
  logic               ctrl_step_q;
  logic               ctrl_ebreak_q;
  logic               ctrl_hor_q;
  logic [31:0]        progbuf_q;
  od_dbg_status_t     status_q;
  logic               err_q;
  logic               inj_exc_q;   // an injected instruction raised an exception
  logic [DBG_EXC_CODE_W-1:0] inj_code_q;
  logic               inj_exc_set;
  logic               err_clear;
  logic [24:0]        acmd_q;
  logic [31:0]        aaddr_q;
  logic [31:0]        adata_q;
  logic [31:0]        bp_addr_q [NumBp];
  logic [NumBp-1:0]   bp_en_q;
  logic [31:0]        wp_addr_q [NumWp];
  logic [2:0]         wp_ctrl_q [NumWp];
  logic [31:0]        wp_mask_q [NumWp];
  logic [7:0]         lb_index_q;
  // the copies padded to the size of the register map, for the read multiplexer
  logic [31:0]        bp_addr_rd [DBG_MAX_BP];
  logic               bp_en_rd [DBG_MAX_BP];
  logic [31:0]        wp_addr_rd [DBG_MAX_WP];
  logic [2:0]         wp_ctrl_rd [DBG_MAX_WP];
  logic [31:0]        wp_mask_rd [DBG_MAX_WP];
  logic [31:0]        lb_tag_q;
  logic [31:0]        lb_data0_q;
  logic [31:0]        lb_data1_q;
  // completion
  logic               done;
  logic               done_err;
  logic               cmd_ok;

  // ------------------------------------------------------------------------------------------
  // Resets: each domain's own reset acts asynchronously on its own flops only; the other
  // domain's reset reaches a domain as a synchronous clear
  // ------------------------------------------------------------------------------------------
  // Either reset clears both sides of both handshakes and holds them until both are clear
  // (xclr_core, xclr_dbg); the debug domain's reset also clears od_debug_core (dbg_clr_core),
  // from the second or third clk_i edge after dbg_rst_ni falls to the fourth or fifth after it
  // rises.
  od_reset_cdc u_xclr (
    .a_clk_i      (clk_i),
    .a_rst_ni     (rst_ni),
    .a_clr_o      (xclr_core),
    .a_peer_rst_o (dbg_clr_core),
    .b_clk_i      (dbg_clk_i),
    .b_rst_ni     (dbg_rst_ni),
    .b_clr_o      (xclr_dbg),
    .b_peer_rst_o (unused_core_rst_dbg)
  );

  // ------------------------------------------------------------------------------------------
  // APB decode (first access cycle)
  // ------------------------------------------------------------------------------------------
  assign access = apb_req_i.psel && apb_req_i.penable;
  assign off = apb_req_i.paddr[7:0];
  assign in_window = (apb_req_i.paddr[$bits(apb_req_i.paddr)-1:8] == '0) &&
                     (apb_req_i.paddr[1:0] == 2'b00);
  assign idx = off[4:3];
  assign is_bp = (off[7:5] == REG_BP_BASE[7:5]) && (32'(idx) < NumBp);
  assign is_wp = (off[7:5] == REG_WP_BASE[7:5]) && (32'(idx) < NumWp);
  assign is_wpm = (off[7:4] == REG_WP_MASK_BASE[7:4]) && (32'(off[3:2]) < NumWp);
  assign acmd_regno = apb_req_i.pwdata[15:0];
  assign acmd_space = od_dbg_space_e'(apb_req_i.pwdata[19:16]);

  always_comb begin
    unique case (acmd_space)
      SPACE_GPR, SPACE_FPR: acmd_ok = (acmd_regno < 16'd32);
      SPACE_CSR: acmd_ok = (acmd_regno < 16'd4096);
      SPACE_MEM: acmd_ok = (aaddr_q[1:0] == 2'b00);
      SPACE_ACC_LO, SPACE_ACC_HI: acmd_ok = (acmd_regno < 16'(NUM_ACC));
      // every pointer field: read by PGET with its field, written by PSET..PMODE
      SPACE_PTR, SPACE_MOD, SPACE_BASE, SPACE_LEN, SPACE_PMODE: begin
        acmd_ok = (acmd_regno < 16'(NUM_PTR));
      end
      SPACE_PROG: acmd_ok = 1'b1;
      default: acmd_ok = 1'b0;
    endcase
  end

  always_comb begin
    mapped = 1'b0;
    read_only = 1'b0;
    need_cmd = 1'b0;
    bad_field = 1'b0;
    local_rdata = '0;
    if (is_bp) begin
      mapped = 1'b1;
      need_cmd = apb_req_i.pwrite;
      local_rdata = off[2] ? 32'(bp_en_rd[idx]) : bp_addr_rd[idx];
    end else if (is_wp) begin
      mapped = 1'b1;
      need_cmd = apb_req_i.pwrite;
      local_rdata = off[2] ? 32'(wp_ctrl_rd[idx]) : wp_addr_rd[idx];
    end else if (is_wpm) begin
      mapped = 1'b1;
      need_cmd = apb_req_i.pwrite;
      local_rdata = wp_mask_rd[off[3:2]];
    end else begin
      unique case (off)
        REG_ID: begin
          mapped = 1'b1;
          read_only = 1'b1;
          local_rdata = DBG_ID_VALUE;
        end
        REG_CTRL: begin
          mapped = 1'b1;
          need_cmd = apb_req_i.pwrite;
          bad_field = apb_req_i.pwdata[CTRL_HALT] && apb_req_i.pwdata[CTRL_RESUME];
          local_rdata = 32'({ctrl_hor_q, ctrl_ebreak_q, ctrl_step_q, 2'b00});
        end
        REG_STATUS: begin
          mapped = 1'b1;
          local_rdata = '0;
          local_rdata[STATUS_INJ_CODE_LO+:DBG_EXC_CODE_W] = inj_code_q;
          local_rdata[STATUS_INJ_EXC] = inj_exc_q;
          local_rdata[STATUS_ERR:0] = {err_q, 3'b000, status_q.index, status_q.cause,
                                       status_q.halted};
        end
        REG_DPC: begin
          mapped = 1'b1;
          need_cmd = 1'b1;
        end
        REG_ACMD: begin
          mapped = 1'b1;
          need_cmd = apb_req_i.pwrite;
          bad_field = !acmd_ok;
          local_rdata = 32'(acmd_q);
        end
        REG_AADDR: begin
          mapped = 1'b1;
          local_rdata = aaddr_q;
        end
        REG_ADATA: begin
          mapped = 1'b1;
          local_rdata = adata_q;
        end
        REG_COUNT: begin
          mapped = 1'b1;
          read_only = 1'b1;
          local_rdata = {status_q.step_count, status_q.halt_count};
        end
        REG_LB_INDEX: begin
          mapped = 1'b1;
          need_cmd = apb_req_i.pwrite;
          bad_field = (apb_req_i.pwdata >= 32'(Cfg.lb_lines));
          local_rdata = 32'(lb_index_q);
        end
        REG_LB_TAG: begin
          mapped = 1'b1;
          read_only = 1'b1;
          local_rdata = lb_tag_q;
        end
        REG_LB_DATA0: begin
          mapped = 1'b1;
          read_only = 1'b1;
          local_rdata = lb_data0_q;
        end
        REG_LB_DATA1: begin
          mapped = 1'b1;
          read_only = 1'b1;
          local_rdata = lb_data1_q;
        end
        REG_PROGBUF: begin
          mapped = 1'b1;
          local_rdata = progbuf_q;
        end
        default: begin
          mapped = 1'b0;
        end
      endcase
    end
  end

  // Protection: every register but ID, STATUS and COUNT controls or reaches the core (run
  // control, register and memory access, breakpoints, loop-buffer inspection) and takes only
  // a secure (PPROT[1] = 0), privileged (PPROT[0] = 1) access. PPROT[2] is not checked.
  assign run_ctrl = !((off == REG_ID) || (off == REG_STATUS) || (off == REG_COUNT));
  assign prot_bad = apb_req_i.pprot[1] || !apb_req_i.pprot[0];
  logic unused_pprot;
  assign unused_pprot = apb_req_i.pprot[2];

  assign bad_strobe = apb_req_i.pwrite && (apb_req_i.pstrb != '1);
  assign local_err = xclr_dbg || !in_window || !mapped || bad_strobe ||
                     (run_ctrl && prot_bad) || (apb_req_i.pwrite && (read_only || bad_field));

  // ------------------------------------------------------------------------------------------
  // Command to the core domain
  // ------------------------------------------------------------------------------------------
  always_comb begin
    cmd.op = CMD_CFG;
    cmd.we = apb_req_i.pwrite;
    cmd.space = SPACE_PC;
    cmd.addr = 32'(off);
    cmd.wdata = apb_req_i.pwdata;
    unique case (off)
      REG_CTRL: cmd.op = CMD_CTRL;
      REG_DPC: cmd.op = apb_req_i.pwrite ? CMD_REG : CMD_PC_RD;
      REG_ACMD: begin
        cmd.op = (acmd_space == SPACE_MEM) ? CMD_MEM : CMD_REG;
        cmd.we = apb_req_i.pwdata[24];
        cmd.space = acmd_space;
        unique case (acmd_space)
          SPACE_MEM: cmd.addr = aaddr_q;
          SPACE_PROG: cmd.addr = progbuf_q;
          default: cmd.addr = 32'(acmd_regno);
        endcase
        cmd.wdata = adata_q;
      end
      REG_LB_INDEX: begin
        cmd.op = CMD_LB;
        cmd.addr = 32'(apb_req_i.pwdata[7:0]);
      end
      default: begin
        cmd.op = CMD_CFG;
      end
    endcase
  end

  // A command is offered in the first access cycle; while the previous crossing is still being
  // acknowledged (cmd_ready low) the offer repeats with pready low.
  assign local_done = (state_q == ST_IDLE) && access && (local_err || !need_cmd);
  assign cmd_valid = (state_q == ST_IDLE) && access && !local_err && need_cmd;
  assign start = cmd_valid && cmd_ready;

  od_handshake_cdc #(
    .dtype(od_dbg_cmd_t)
  ) u_cmd_cdc (
    .src_clk_i   (dbg_clk_i),
    .src_rst_ni  (dbg_rst_ni),
    .src_clr_i   (xclr_dbg),
    .src_valid_i (cmd_valid),
    .src_ready_o (cmd_ready),
    .src_data_i  (cmd),
    .dst_clk_i   (clk_i),
    .dst_rst_ni  (rst_ni),
    .dst_clr_i   (xclr_core),
    .dst_valid_o (core_cmd_valid),
    .dst_ready_i (core_cmd_ready),
    .dst_data_o  (core_cmd)
  );

  od_handshake_cdc #(
    .dtype(od_dbg_rsp_t)
  ) u_rsp_cdc (
    .src_clk_i   (clk_i),
    .src_rst_ni  (rst_ni),
    .src_clr_i   (xclr_core),
    .src_valid_i (core_rsp_valid),
    .src_ready_o (core_rsp_ready),
    .src_data_i  (core_rsp),
    .dst_clk_i   (dbg_clk_i),
    .dst_rst_ni  (dbg_rst_ni),
    .dst_clr_i   (xclr_dbg),
    .dst_valid_o (rsp_valid),
    .dst_ready_i (1'b1),
    .dst_data_o  (rsp)
  );

  // ------------------------------------------------------------------------------------------
  // Completion
  // ------------------------------------------------------------------------------------------
  // The response of the pending command ends the transfer; the crossing clear (either domain's
  // reset) ends it with an error: the command's response is lost, whether or not the core side
  // had performed it. Both terms come from flops (the clear's and the response crossing's), so
  // pready and pslverr change only at dbg_clk_i edges.
  assign rsp_done = (state_q == ST_WAIT) && rsp_valid && rsp.is_rsp;
  assign done = local_done || (state_q == ST_WAIT && (rsp_done || xclr_dbg));
  assign done_err = local_done ? local_err : (xclr_dbg || rsp.err);
  assign cmd_ok = rsp_done && !rsp.err;

  always_comb begin
    state_d = state_q;
    if (start) begin
      state_d = ST_WAIT;
    end else if (state_q == ST_WAIT && (rsp_done || xclr_dbg)) begin
      state_d = ST_IDLE;
    end
  end

  always_comb begin
    apb_resp_o = '0;
    apb_resp_o.pready = done;
    apb_resp_o.pslverr = done && done_err;
    if (local_done && !local_err && !apb_req_i.pwrite) begin
      apb_resp_o.prdata = local_rdata;
    end else if (rsp_done && !rsp.err && !pend_write_q) begin
      apb_resp_o.prdata = rsp.data0;
    end
  end

  // STATUS: a write of 1 to ERR clears ERR, INJ_EXC and INJ_CODE. An injected instruction's
  // exception comes as a failed register response with bit REG_RSP_EXC set (a register
  // access, not a memory access, of DBG_ACMD).
  assign err_clear = local_done && !local_err && apb_req_i.pwrite && (off == REG_STATUS) &&
                     apb_req_i.pwdata[STATUS_ERR];
  assign inj_exc_set = rsp_done && rsp.err && (pend_off_q == REG_ACMD) &&
                       (pend_wdata_q[19:16] != SPACE_MEM) && rsp.data0[REG_RSP_EXC];

  // ------------------------------------------------------------------------------------------
  // Registers of the APB side
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge dbg_clk_i or negedge dbg_rst_ni) begin
    if (!dbg_rst_ni) begin
      state_q <= ST_IDLE;
      err_q <= 1'b0;
      inj_exc_q <= 1'b0;
      inj_code_q <= '0;
      acmd_q <= '0;
      aaddr_q <= '0;
      adata_q <= '0;
      progbuf_q <= '0;
      ctrl_hor_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (done && done_err) begin
        err_q <= 1'b1;
      end else if (err_clear) begin
        err_q <= 1'b0;
      end
      if (inj_exc_set) begin
        inj_exc_q <= 1'b1;
        inj_code_q <= rsp.data0[DBG_EXC_CODE_W-1:0];
      end else if (err_clear) begin
        inj_exc_q <= 1'b0;
        inj_code_q <= '0;
      end
      if (start && (off == REG_ACMD)) begin
        acmd_q <= {apb_req_i.pwdata[24], 4'b0, apb_req_i.pwdata[19:0]};
      end
      if (local_done && !local_err && apb_req_i.pwrite && (off == REG_AADDR)) begin
        aaddr_q <= apb_req_i.pwdata;
      end
      if (local_done && !local_err && apb_req_i.pwrite && (off == REG_ADATA)) begin
        adata_q <= apb_req_i.pwdata;
      end else if (cmd_ok && (pend_off_q == REG_ACMD) &&
                   (!pend_wdata_q[24] || (pend_wdata_q[19:16] == SPACE_PROG))) begin
        // a read, or the program buffer (the core answers DBG_ADATA itself when the
        // instruction wrote no integer register)
        adata_q <= rsp.data0;
      end
      if (local_done && !local_err && apb_req_i.pwrite && (off == REG_PROGBUF)) begin
        progbuf_q <= apb_req_i.pwdata;
      end
      if (cmd_ok && (pend_off_q == REG_CTRL)) begin
        ctrl_hor_q <= pend_wdata_q[CTRL_HALT_ON_RESET];
      end
    end
  end

  always_ff @(posedge dbg_clk_i) begin
    if (start) begin
      pend_off_q <= off;
      pend_write_q <= apb_req_i.pwrite;
      pend_wdata_q <= apb_req_i.pwdata;
    end
  end

  // Copies of core-side state, reset with either domain (the crossing clear) and written when
  // the core side has acknowledged the change.
  always_ff @(posedge dbg_clk_i or negedge dbg_rst_ni) begin
    if (!dbg_rst_ni) begin
      ctrl_step_q <= 1'b0;
      ctrl_ebreak_q <= 1'b0;
      status_q <= '0;
      lb_index_q <= '0;
      lb_tag_q <= '0;
      lb_data0_q <= '0;
      lb_data1_q <= '0;
    end else if (xclr_dbg) begin
      ctrl_step_q <= 1'b0;
      ctrl_ebreak_q <= 1'b0;
      status_q <= '0;
      lb_index_q <= '0;
      lb_tag_q <= '0;
      lb_data0_q <= '0;
      lb_data1_q <= '0;
    end else begin
      if (rsp_valid) begin
        status_q <= rsp.status;
      end
      if (cmd_ok && (pend_off_q == REG_CTRL)) begin
        ctrl_step_q <= pend_wdata_q[CTRL_STEP];
        ctrl_ebreak_q <= pend_wdata_q[CTRL_EBREAK];
      end
      if (cmd_ok && (pend_off_q == REG_LB_INDEX)) begin
        lb_index_q <= pend_wdata_q[7:0];
        lb_tag_q <= rsp.data0;
        lb_data0_q <= rsp.data1;
        lb_data1_q <= rsp.data2;
      end
    end
  end

  for (genvar k = 0; k < NumBp; k++) begin : gen_bp
    logic sel;
    assign sel = cmd_ok && (pend_off_q[7:5] == REG_BP_BASE[7:5]) && (pend_off_q[4:3] == 2'(k));
    always_ff @(posedge dbg_clk_i or negedge dbg_rst_ni) begin
      if (!dbg_rst_ni) begin
        bp_addr_q[k] <= '0;
        bp_en_q[k] <= 1'b0;
      end else if (xclr_dbg) begin
        bp_addr_q[k] <= '0;
        bp_en_q[k] <= 1'b0;
      end else if (sel) begin
        if (pend_off_q[2]) begin
          bp_en_q[k] <= pend_wdata_q[0];
        end else begin
          bp_addr_q[k] <= pend_wdata_q;
        end
      end
    end
  end

  for (genvar k = 0; k < NumWp; k++) begin : gen_wp
    logic sel;
    assign sel = cmd_ok && (pend_off_q[7:5] == REG_WP_BASE[7:5]) && (pend_off_q[4:3] == 2'(k));
    always_ff @(posedge dbg_clk_i or negedge dbg_rst_ni) begin
      if (!dbg_rst_ni) begin
        wp_addr_q[k] <= '0;
        wp_ctrl_q[k] <= '0;
      end else if (xclr_dbg) begin
        wp_addr_q[k] <= '0;
        wp_ctrl_q[k] <= '0;
      end else if (sel) begin
        if (pend_off_q[2]) begin
          wp_ctrl_q[k] <= pend_wdata_q[2:0];
        end else begin
          wp_addr_q[k] <= pend_wdata_q;
        end
      end
    end
  end

  for (genvar k = 0; k < NumWp; k++) begin : gen_wpm
    logic sel;
    assign sel = cmd_ok && (pend_off_q[7:4] == REG_WP_MASK_BASE[7:4]) && (pend_off_q[3:2] == 2'(k));
    always_ff @(posedge dbg_clk_i or negedge dbg_rst_ni) begin
      if (!dbg_rst_ni) begin
        wp_mask_q[k] <= '0;
      end else if (xclr_dbg) begin
        wp_mask_q[k] <= '0;
      end else if (sel) begin
        wp_mask_q[k] <= pend_wdata_q;
      end
    end
  end

  for (genvar k = 0; k < DBG_MAX_BP; k++) begin : gen_bp_rd
    if (k < NumBp) begin : gen_used
      assign bp_addr_rd[k] = bp_addr_q[k];
      assign bp_en_rd[k] = bp_en_q[k];
    end else begin : gen_unused
      assign bp_addr_rd[k] = '0;
      assign bp_en_rd[k] = 1'b0;
    end
  end

  for (genvar k = 0; k < DBG_MAX_WP; k++) begin : gen_wp_rd
    if (k < NumWp) begin : gen_used
      assign wp_addr_rd[k] = wp_addr_q[k];
      assign wp_ctrl_rd[k] = wp_ctrl_q[k];
      assign wp_mask_rd[k] = wp_mask_q[k];
    end else begin : gen_unused
      assign wp_addr_rd[k] = '0;
      assign wp_ctrl_rd[k] = '0;
      assign wp_mask_rd[k] = '0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Core-domain side
  // ------------------------------------------------------------------------------------------
  // HALT_ON_RESET: a level that changes only by an APB write, synchronized into clk_i by flops
  // reset with the core (the core side samples it after its own reset, od_dbg_ctrl).
  od_sync #(
    .Width      (1),
    .ResetValue (1'b0)
  ) u_hor_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .d_i    (ctrl_hor_q),
    .q_o    (halt_on_reset_o)
  );

  od_debug_core #(
    .Cfg       (Cfg),
    .mem_req_t (mem_req_t),
    .mem_rsp_t (mem_rsp_t)
  ) u_core (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clr_i          (dbg_clr_core),
    .cmd_valid_i    (core_cmd_valid),
    .cmd_ready_o    (core_cmd_ready),
    .cmd_i          (core_cmd),
    .rsp_valid_o    (core_rsp_valid),
    .rsp_ready_i    (core_rsp_ready),
    .rsp_o          (core_rsp),
    .halt_req_o     (halt_req_o),
    .resume_req_o   (resume_req_o),
    .step_req_o     (step_req_o),
    .halted_i       (halted_i),
    .halted_pc_i    (halted_pc_i),
    .halt_cause_i   (halt_cause_i),
    .halt_index_i   (halt_index_i),
    .reg_req_o      (reg_req_o),
    .reg_we_o       (reg_we_o),
    .reg_space_o    (reg_space_o),
    .reg_addr_o     (reg_addr_o),
    .reg_instr_o    (reg_instr_o),
    .reg_wdata_o    (reg_wdata_o),
    .reg_rdata_i    (reg_rdata_i),
    .reg_ack_i      (reg_ack_i),
    .reg_err_i      (reg_err_i),
    .mem_req_o      (mem_req_o),
    .mem_rsp_i      (mem_rsp_i),
    .bp_addr_o      (bp_addr_o),
    .bp_en_o        (bp_en_o),
    .wp_addr_o      (wp_addr_o),
    .wp_mask_o      (wp_mask_o),
    .wp_en_o        (wp_en_o),
    .wp_kind_o      (wp_kind_o),
    .ebreak_halt_o  (ebreak_halt_o),
    .lb_dbg_req_o   (lb_dbg_req_o),
    .lb_dbg_set_o   (lb_dbg_set_o),
    .lb_dbg_way_o   (lb_dbg_way_o),
    .lb_dbg_valid_i (lb_dbg_valid_i),
    .lb_dbg_lock_i  (lb_dbg_lock_i),
    .lb_dbg_exec_i  (lb_dbg_exec_i),
    .lb_dbg_tag_i   (lb_dbg_tag_i),
    .lb_dbg_data_i  (lb_dbg_data_i)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  logic   setup_q;
  logic   wait_q;
  logic [$bits(apb_req_i.paddr)-1:0]  paddr_q;
  logic                               pwrite_q;
  logic [$bits(apb_req_i.pwdata)-1:0] pwdata_q;
  logic [$bits(apb_req_i.pstrb)-1:0]  pstrb_q;

  always_ff @(posedge dbg_clk_i or negedge dbg_rst_ni) begin
    if (!dbg_rst_ni) begin
      setup_q <= 1'b0;
      wait_q <= 1'b0;
    end else begin
      setup_q <= apb_req_i.psel && !apb_req_i.penable;
      wait_q <= access && !apb_resp_o.pready;
    end
  end

  always_ff @(posedge dbg_clk_i) begin
    paddr_q <= apb_req_i.paddr;
    pwrite_q <= apb_req_i.pwrite;
    pwdata_q <= apb_req_i.pwdata;
    pstrb_q <= apb_req_i.pstrb;
  end

  // APB: the access phase follows a setup phase or extends an access that had no pready; a
  // setup phase is followed by the access phase; the transfer is stable while pready is low.
  a_apb_penable_after_setup :
  assert property (@(posedge dbg_clk_i) disable iff (!dbg_rst_ni) (!access || setup_q || wait_q));
  a_apb_setup_then_access :
  assert property (@(posedge dbg_clk_i) disable iff (!dbg_rst_ni) (!setup_q || access));
  a_apb_stable_while_waiting :
  assert property (@(posedge dbg_clk_i) disable iff (!dbg_rst_ni)
    (!wait_q || (access && (apb_req_i.paddr == paddr_q) && (apb_req_i.pwrite == pwrite_q) &&
                 (apb_req_i.pwdata == pwdata_q) && (apb_req_i.pstrb == pstrb_q))));
  // pready and pslverr only in the access phase; pslverr only with pready.
  a_apb_pready_in_access :
  assert property (@(posedge dbg_clk_i) disable iff (!dbg_rst_ni) (!apb_resp_o.pready || access));
  a_apb_pslverr_with_pready :
  assert property (@(posedge dbg_clk_i) disable iff (!dbg_rst_ni)
    (!apb_resp_o.pslverr || apb_resp_o.pready));
  // One command at a time: a response arrives only for the pending command, a command is
  // offered only from the idle state.
  a_rsp_only_when_waiting :
  assert property (@(posedge dbg_clk_i) disable iff (!dbg_rst_ni)
    (!(rsp_valid && rsp.is_rsp) || (state_q == ST_WAIT)));
  a_cmd_only_when_idle :
  assert property (@(posedge dbg_clk_i) disable iff (!dbg_rst_ni)
    (!cmd_valid || (state_q == ST_IDLE)));
  a_done_onehot :
  assert property (@(posedge dbg_clk_i) disable iff (!dbg_rst_ni)
    (!(local_done && (state_q == ST_WAIT))));
`endif

endmodule
