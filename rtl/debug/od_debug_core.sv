// od_debug_core: core-clock-domain side of the debug unit; executes one command at a time.
//
// cmd_*_i (destination of od_handshake_cdc): taken when idle with no response pending. CTRL: halt
// sets halt_req_o (unless halted_i) and answers at once; resume or step (rejected unless halted_i)
// pulses resume_req_o or step_req_o for one cycle and answers once halted_i has fallen. CFG writes
// a breakpoint or watchpoint register (one cycle). REG (rejected unless halted_i) holds reg_req_o
// with stable fields (reg_instr_o: the program buffer) until reg_ack_i (same cycle allowed);
// reg_err_i with the acknowledge rejects it. MEM (rejected unless halted_i): one 32-bit access,
// req held until gnt, ending with rvalid (err: failed); DBG_MEM_TIMEOUT cycles after the command
// without it, the request is withdrawn and the command fails (a late rvalid is ignored). PC_RD
// returns halted_pc_i. LB registers the entry and samples the loop buffer's debug outputs in the
// next cycle (lb_dbg_req_o), answering in 2 cycles. rsp_*_o (source of od_handshake_cdc): a
// response, or the status (halted, cause, index, halt and step counts) whenever it differs from
// the last sent; every word carries it, so the debug domain never sees a response older than its
// status. halt_req_o: a level from a halt command until halted_i. The core halts only at an
// instruction boundary; halted_* are valid while halted_i. rst_ni: the core's reset. clr_i: the
// debug domain's reset, synchronous to clk_i: it clears every register at a clk_i edge as rst_ni
// does (halt_req_o, pulses, breakpoints, watchpoints, EBREAK setting drop, counts restart, no
// response is sent; a halted core stays); a register access already presented is held until its
// acknowledge, a memory request withdrawn as at the timeout.
module od_debug_core
  import od_pkg::*;
  import od_debug_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type mem_req_t = od_tcm_req_t,
  parameter type mem_rsp_t = od_tcm_rsp_t,
  localparam int unsigned NumBp = Cfg.dbg_breakpoints,
  localparam int unsigned NumWp = Cfg.dbg_watchpoints,
  localparam int unsigned LbWayW = od_clog2(Cfg.lb_ways),
  localparam int unsigned LbSetW = od_clog2(Cfg.lb_lines / Cfg.lb_ways),
  localparam int unsigned LbTagW = 32 - $clog2(FETCH_BYTES) - LbSetW
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 clr_i,   // synchronous clear: the debug domain's reset
  // command from the debug domain
  input  logic                 cmd_valid_i,
  output logic                 cmd_ready_o,
  input  od_dbg_cmd_t          cmd_i,
  // response and status to the debug domain
  output logic                 rsp_valid_o,
  input  logic                 rsp_ready_i,
  output od_dbg_rsp_t          rsp_o,
  // run control
  output logic                 halt_req_o,    // level: halt at the next instruction boundary
  output logic                 resume_req_o,  // pulse: leave the halted state
  output logic                 step_req_o,    // pulse: execute one instruction, halt again
  input  logic                 halted_i,      // halted at a boundary, nothing in flight
  input  logic [31:0]          halted_pc_i,   // pc of the next instruction
  input  od_dbg_cause_e        halt_cause_i,
  input  logic [DBG_IDX_W-1:0] halt_index_i,  // breakpoint or watchpoint number
  // register access while halted
  output logic                 reg_req_o,
  output logic                 reg_we_o,
  output od_dbg_space_e        reg_space_o,
  output logic [11:0]          reg_addr_o,
  output logic [31:0]          reg_instr_o,  // SPACE_PROG: the instruction to inject
  output logic [31:0]          reg_wdata_o,
  input  logic [31:0]          reg_rdata_i,
  input  logic                 reg_ack_i,
  input  logic                 reg_err_i,     // with reg_ack_i: no such register, or read-only
  // memory access while halted (TCM-style port, 32-bit accesses)
  output mem_req_t             mem_req_o,
  input  mem_rsp_t             mem_rsp_i,
  // breakpoints and watchpoints
  output logic [31:0]          bp_addr_o [NumBp],
  output logic [NumBp-1:0]     bp_en_o,
  output logic [31:0]          wp_addr_o [NumWp],
  output logic [31:0]          wp_mask_o [NumWp],  // address bits left out of the compare
  output logic [NumWp-1:0]     wp_en_o,
  output logic [1:0]           wp_kind_o [NumWp],  // [0] loads, [1] stores
  output logic                 ebreak_halt_o,      // EBREAK halts instead of trapping
  // loop-buffer debug read port
  output logic                 lb_dbg_req_o,
  output logic [LbSetW-1:0]    lb_dbg_set_o,
  output logic [LbWayW-1:0]    lb_dbg_way_o,
  input  logic                 lb_dbg_valid_i,
  input  logic                 lb_dbg_lock_i,
  input  logic                 lb_dbg_exec_i,
  input  logic [LbTagW-1:0]    lb_dbg_tag_i,
  input  logic [FETCH_W-1:0]   lb_dbg_data_i
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_REG,
    ST_MEM_REQ,
    ST_MEM_RSP,
    ST_LB,
    ST_RUN_WAIT
  } state_e;

  localparam int unsigned TmoW = $clog2(DBG_MEM_TIMEOUT);

  if (NumBp < 1 || NumBp > DBG_MAX_BP) begin : gen_bp_check
    $fatal(1, "od_debug_core: Cfg.dbg_breakpoints must be 1..4");
  end
  if (NumWp < 1 || NumWp > DBG_MAX_WP) begin : gen_wp_check
    $fatal(1, "od_debug_core: Cfg.dbg_watchpoints must be 1..4");
  end
  if ((DBG_MEM_TIMEOUT < 4) || ((DBG_MEM_TIMEOUT & (DBG_MEM_TIMEOUT - 1)) != 0))
  begin : gen_tmo_check
    $fatal(1, "od_debug_core: DBG_MEM_TIMEOUT must be a power of two of at least 4");
  end
  if (LbWayW + LbSetW > 8) begin : gen_lb_check
    $fatal(1, "od_debug_core: loop-buffer entry index must fit LB_INDEX[7:0]");
  end

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------
  state_e               state_q;
  state_e               state_d;
  logic                 cmd_we_q;
  od_dbg_space_e        cmd_space_q;
  logic [31:0]          cmd_addr_q;
  logic [31:0]          cmd_wdata_q;
  logic                 accept;
  logic                 rsp_pending_q;
  logic                 drain_q;    // a register access from before the clear: no response
  logic                 rsp_set;
  logic                 rsp_err_q;
  logic                 rsp_err_d;
  logic [31:0]          rsp_data0_q;
  logic [31:0]          rsp_data0_d;
  logic [31:0]          rsp_data1_q;
  logic [31:0]          rsp_data1_d;
  logic [31:0]          rsp_data2_q;
  logic [31:0]          rsp_data2_d;
  logic                 ctrl_halt;
  logic                 ctrl_resume;
  logic                 ctrl_step;
  logic                 ctrl_ok;
  logic                 halt_req_q;
  logic                 halt_req_d;
  logic                 resume_q;
  logic                 step_q;
  logic                 ebreak_halt_q;
  logic                 cfg_we;
  logic                 cfg_is_bp;
  logic                 cfg_is_wp;
  logic                 cfg_is_wpm;
  logic                 cfg_is_ctrl;
  logic [1:0]           cfg_idx;
  logic [31:0]          bp_addr_q [NumBp];
  logic [NumBp-1:0]     bp_en_q;
  logic [31:0]          wp_addr_q [NumWp];
  logic [NumWp-1:0]     wp_en_q;
  logic [1:0]           wp_kind_q [NumWp];
  logic [31:0]          wp_mask_q [NumWp];
  logic [LbSetW-1:0]    lb_set_q;
  logic [LbWayW-1:0]    lb_way_q;
  logic                 primed_q;
  logic                 halted_q;
  logic                 halt_rise;
  od_dbg_status_t       status_q;
  od_dbg_status_t       status_d;
  od_dbg_status_t       sent_q;
  logic                 sent_valid_q;
  logic                 rsp_fire;
  logic [TmoW-1:0]      tmo_q;      // cycles of the current memory access
  logic                 tmo_hit;

  // ------------------------------------------------------------------------------------------
  // Command sequencing
  // ------------------------------------------------------------------------------------------
  assign cmd_ready_o = !clr_i && (state_q == ST_IDLE) && !rsp_pending_q;
  assign accept = cmd_valid_i && cmd_ready_o;

  assign ctrl_halt = cmd_i.wdata[CTRL_HALT];
  assign ctrl_resume = cmd_i.wdata[CTRL_RESUME];
  assign ctrl_step = cmd_i.wdata[CTRL_STEP];
  // A resume or step needs a halted core; a halt together with a resume is contradictory.
  assign ctrl_ok = !(ctrl_halt && ctrl_resume) && (!ctrl_resume || halted_i);

  always_comb begin
    state_d = state_q;
    rsp_set = 1'b0;
    rsp_err_d = 1'b0;
    rsp_data0_d = '0;
    rsp_data1_d = '0;
    rsp_data2_d = '0;
    unique case (state_q)
      ST_IDLE: begin
        if (accept) begin
          unique case (cmd_i.op)
            CMD_CTRL: begin
              if (ctrl_ok && ctrl_resume) begin
                state_d = ST_RUN_WAIT;
              end else begin
                rsp_set = 1'b1;
                rsp_err_d = !ctrl_ok;
              end
            end
            CMD_REG: begin
              if (halted_i) begin
                state_d = ST_REG;
              end else begin
                rsp_set = 1'b1;
                rsp_err_d = 1'b1;
              end
            end
            CMD_MEM: begin
              if (halted_i) begin
                state_d = ST_MEM_REQ;
              end else begin
                rsp_set = 1'b1;
                rsp_err_d = 1'b1;
              end
            end
            CMD_PC_RD: begin
              rsp_set = 1'b1;
              rsp_err_d = !halted_i;
              rsp_data0_d = halted_pc_i;
            end
            CMD_LB: begin
              state_d = ST_LB;
            end
            default: begin  // CMD_CFG
              rsp_set = 1'b1;
              rsp_err_d = !cfg_we;
            end
          endcase
        end
      end
      ST_REG: begin
        if (reg_ack_i) begin
          state_d = ST_IDLE;
          rsp_set = 1'b1;
          rsp_err_d = reg_err_i;
          rsp_data0_d = reg_rdata_i;
        end
      end
      ST_MEM_REQ: begin
        if (mem_rsp_i.gnt) begin
          state_d = ST_MEM_RSP;
        end else if (tmo_hit) begin
          state_d = ST_IDLE;
          rsp_set = 1'b1;
          rsp_err_d = 1'b1;
        end
      end
      ST_MEM_RSP: begin
        if (mem_rsp_i.rvalid) begin
          state_d = ST_IDLE;
          rsp_set = 1'b1;
          rsp_err_d = mem_rsp_i.err;
          rsp_data0_d = cmd_addr_q[2] ? mem_rsp_i.rdata[63:32] : mem_rsp_i.rdata[31:0];
        end else if (tmo_hit) begin
          state_d = ST_IDLE;
          rsp_set = 1'b1;
          rsp_err_d = 1'b1;
        end
      end
      ST_LB: begin
        state_d = ST_IDLE;
        rsp_set = 1'b1;
        rsp_data0_d = {lb_dbg_tag_i, lb_set_q, lb_dbg_exec_i, lb_dbg_lock_i, lb_dbg_valid_i};
        rsp_data1_d = lb_dbg_data_i[31:0];
        rsp_data2_d = lb_dbg_data_i[63:32];
      end
      ST_RUN_WAIT: begin
        // answer once the core has left the halted state (the pulse went out a cycle before)
        if (!halted_i && !resume_q && !step_q) begin
          state_d = ST_IDLE;
          rsp_set = 1'b1;
        end
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
    // The clear ends every command without a response; a register access stays presented
    // until the core acknowledges it (the register port has no withdrawal), also after the
    // clear has ended, and is answered to no one.
    if (clr_i || drain_q) begin
      rsp_set = 1'b0;
    end
    if (clr_i && ((state_q != ST_REG) || reg_ack_i)) begin
      state_d = ST_IDLE;
    end
  end

  // Memory timeout: counts the cycles from the command's acceptance; the count is a register,
  // so the withdrawal does not depend on the port's combinational gnt.
  assign tmo_hit = (tmo_q == TmoW'(DBG_MEM_TIMEOUT - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmo_q <= '0;
    end else if (!clr_i && ((state_q == ST_MEM_REQ) || (state_q == ST_MEM_RSP))) begin
      tmo_q <= tmo_q + 1'b1;
    end else begin
      tmo_q <= '0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Run control and configuration
  // ------------------------------------------------------------------------------------------
  always_comb begin
    halt_req_d = halt_req_q && !halted_i;
    if (accept && (cmd_i.op == CMD_CTRL) && ctrl_ok && ctrl_halt && !halted_i) begin
      halt_req_d = 1'b1;
    end
  end

  assign cfg_is_bp = (cmd_i.addr[7:5] == REG_BP_BASE[7:5]) && (32'(cfg_idx) < NumBp);
  assign cfg_is_wp = (cmd_i.addr[7:5] == REG_WP_BASE[7:5]) && (32'(cfg_idx) < NumWp);
  assign cfg_is_wpm = (cmd_i.addr[7:4] == REG_WP_MASK_BASE[7:4]) &&
                      (32'(cmd_i.addr[3:2]) < NumWp);
  assign cfg_is_ctrl = cmd_i.addr[2];
  assign cfg_idx = cmd_i.addr[4:3];
  assign cfg_we = (cmd_i.addr[31:8] == '0) && (cmd_i.addr[1:0] == 2'b00) &&
                  (cfg_is_bp || cfg_is_wp || cfg_is_wpm);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_req_q <= 1'b0;
      resume_q <= 1'b0;
      step_q <= 1'b0;
      ebreak_halt_q <= 1'b0;
    end else if (clr_i) begin
      halt_req_q <= 1'b0;
      resume_q <= 1'b0;
      step_q <= 1'b0;
      ebreak_halt_q <= 1'b0;
    end else begin
      halt_req_q <= halt_req_d;
      resume_q <= accept && (cmd_i.op == CMD_CTRL) && ctrl_ok && ctrl_resume && !ctrl_step;
      step_q <= accept && (cmd_i.op == CMD_CTRL) && ctrl_ok && ctrl_resume && ctrl_step;
      if (accept && (cmd_i.op == CMD_CTRL) && ctrl_ok) begin
        ebreak_halt_q <= cmd_i.wdata[CTRL_EBREAK];
      end
    end
  end

  for (genvar k = 0; k < NumBp; k++) begin : gen_bp
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bp_addr_q[k] <= '0;
        bp_en_q[k] <= 1'b0;
      end else if (clr_i) begin
        bp_addr_q[k] <= '0;
        bp_en_q[k] <= 1'b0;
      end else if (accept && (cmd_i.op == CMD_CFG) && cfg_we && cfg_is_bp &&
                   (cfg_idx == 2'(k))) begin
        if (cfg_is_ctrl) begin
          bp_en_q[k] <= cmd_i.wdata[0];
        end else begin
          bp_addr_q[k] <= cmd_i.wdata;
        end
      end
    end
  end

  for (genvar k = 0; k < NumWp; k++) begin : gen_wp
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wp_addr_q[k] <= '0;
        wp_en_q[k] <= 1'b0;
        wp_kind_q[k] <= '0;
      end else if (clr_i) begin
        wp_addr_q[k] <= '0;
        wp_en_q[k] <= 1'b0;
        wp_kind_q[k] <= '0;
      end else if (accept && (cmd_i.op == CMD_CFG) && cfg_we && cfg_is_wp &&
                   (cfg_idx == 2'(k))) begin
        if (cfg_is_ctrl) begin
          wp_en_q[k] <= cmd_i.wdata[0];
          wp_kind_q[k] <= cmd_i.wdata[2:1];
        end else begin
          wp_addr_q[k] <= cmd_i.wdata;
        end
      end
    end
  end

  for (genvar k = 0; k < NumWp; k++) begin : gen_wpm
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wp_mask_q[k] <= '0;
      end else if (clr_i) begin
        wp_mask_q[k] <= '0;
      end else if (accept && (cmd_i.op == CMD_CFG) && cfg_we && cfg_is_wpm &&
                   (cmd_i.addr[3:2] == 2'(k))) begin
        wp_mask_q[k] <= cmd_i.wdata;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Status: registered every cycle; counts of halt entries seen after reset
  // ------------------------------------------------------------------------------------------
  // primed_q skips the first cycle after reset, so a core that is already halted then is not
  // counted as a new entry.
  assign halt_rise = primed_q && halted_i && !halted_q;

  always_comb begin
    status_d.halted = halted_i;
    status_d.cause = halted_i ? halt_cause_i : CAUSE_NONE;
    status_d.index = (halted_i && ((halt_cause_i == CAUSE_BP) || (halt_cause_i == CAUSE_WP))) ?
                     halt_index_i : '0;
    status_d.halt_count = status_q.halt_count + 16'(halt_rise);
    status_d.step_count = status_q.step_count + 16'(halt_rise && (halt_cause_i == CAUSE_STEP));
  end

  // ------------------------------------------------------------------------------------------
  // Response and status word to the debug domain
  // ------------------------------------------------------------------------------------------
  assign rsp_valid_o = !clr_i && (rsp_pending_q || !sent_valid_q || (status_q != sent_q));
  assign rsp_fire = rsp_valid_o && rsp_ready_i;

  always_comb begin
    rsp_o.is_rsp = rsp_pending_q;
    rsp_o.err = rsp_err_q;
    rsp_o.data0 = rsp_data0_q;
    rsp_o.data1 = rsp_data1_q;
    rsp_o.data2 = rsp_data2_q;
    rsp_o.status = status_q;
  end

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      rsp_pending_q <= 1'b0;
      drain_q <= 1'b0;
      primed_q <= 1'b0;
      halted_q <= 1'b0;
      status_q <= '0;
      sent_q <= '0;
      sent_valid_q <= 1'b0;
    end else if (clr_i) begin
      state_q <= state_d;
      rsp_pending_q <= 1'b0;
      drain_q <= (state_d == ST_REG);
      primed_q <= 1'b0;
      halted_q <= 1'b0;
      status_q <= '0;
      sent_q <= '0;
      sent_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      drain_q <= drain_q && (state_d == ST_REG);
      if (rsp_set) begin
        rsp_pending_q <= 1'b1;
      end else if (rsp_fire) begin
        rsp_pending_q <= 1'b0;
      end
      primed_q <= 1'b1;
      halted_q <= halted_i;
      status_q <= status_d;
      if (rsp_fire) begin
        sent_q <= status_q;
        sent_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cmd_we_q <= cmd_i.we;
      cmd_space_q <= cmd_i.space;
      cmd_addr_q <= cmd_i.addr;
      cmd_wdata_q <= cmd_i.wdata;
    end
    if (rsp_set) begin
      rsp_err_q <= rsp_err_d;
      rsp_data0_q <= rsp_data0_d;
      rsp_data1_q <= rsp_data1_d;
      rsp_data2_q <= rsp_data2_d;
    end
    if (accept && (cmd_i.op == CMD_LB)) begin
      lb_set_q <= cmd_i.addr[LbWayW+:LbSetW];
      lb_way_q <= cmd_i.addr[LbWayW-1:0];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------
  assign halt_req_o = halt_req_q;
  assign resume_req_o = resume_q;
  assign step_req_o = step_q;
  assign ebreak_halt_o = ebreak_halt_q;

  assign reg_req_o = (state_q == ST_REG);
  assign reg_we_o = cmd_we_q;
  assign reg_space_o = cmd_space_q;
  assign reg_addr_o = cmd_addr_q[11:0];
  assign reg_instr_o = cmd_addr_q;
  assign reg_wdata_o = cmd_wdata_q;

  always_comb begin
    mem_req_o = '0;
    mem_req_o.req = (state_q == ST_MEM_REQ);
    mem_req_o.we = cmd_we_q;
    mem_req_o.addr = {cmd_addr_q[31:2], 2'b00};
    mem_req_o.wdata = {cmd_wdata_q, cmd_wdata_q};
    mem_req_o.be = cmd_addr_q[2] ? 8'hF0 : 8'h0F;
  end

  assign bp_addr_o = bp_addr_q;
  assign bp_en_o = bp_en_q;
  assign wp_addr_o = wp_addr_q;
  assign wp_mask_o = wp_mask_q;
  assign wp_en_o = wp_en_q;
  assign wp_kind_o = wp_kind_q;

  assign lb_dbg_req_o = (state_q == ST_LB);
  assign lb_dbg_set_o = lb_set_q;
  assign lb_dbg_way_o = lb_way_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  logic reg_hold_q;
  logic mem_hold_q;
  logic [43:0] reg_fields_q;
  logic [63:0] mem_fields_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_hold_q <= 1'b0;
      mem_hold_q <= 1'b0;
    end else begin
      reg_hold_q <= reg_req_o && !reg_ack_i;
      mem_hold_q <= mem_req_o.req && !mem_rsp_i.gnt && !tmo_hit && !clr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    reg_fields_q <= {reg_we_o, reg_space_o, reg_addr_o, reg_wdata_o[26:0]};
    mem_fields_q <= {mem_req_o.we, mem_req_o.addr[31:2], mem_req_o.wdata[32:0]};
  end

  // A register or memory request is held, unchanged, until it is acknowledged or granted (a
  // memory request also until its timeout or the clear withdraws it).
  a_reg_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!reg_hold_q || reg_req_o));
  a_reg_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!reg_hold_q || (reg_fields_q == {reg_we_o, reg_space_o, reg_addr_o, reg_wdata_o[26:0]})));
  a_mem_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!mem_hold_q || mem_req_o.req));
  a_mem_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!mem_hold_q ||
     (mem_fields_q == {mem_req_o.we, mem_req_o.addr[31:2], mem_req_o.wdata[32:0]})));
  // Register and memory accesses are made only while the core is halted.
  a_reg_while_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!reg_req_o || halted_i));
  a_mem_while_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!mem_req_o.req || halted_i));
  // Resume and step pulses: one at a time, one cycle, only from the halted state.
  a_run_pulse_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(resume_req_o && step_req_o)));
  a_run_pulse_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(resume_req_o || step_req_o) || halted_i));
  a_run_pulse_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(resume_req_o || step_req_o) || (state_q == ST_RUN_WAIT)));
  // A register access is drained only while it is presented.
  a_drain_in_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!drain_q || (state_q == ST_REG)));
  // A command is taken only when no response is waiting to be sent.
  a_cmd_no_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!accept || !rsp_pending_q));
  a_halt_cause_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!halted_i || (halt_cause_i != CAUSE_NONE)));
`endif

endmodule
