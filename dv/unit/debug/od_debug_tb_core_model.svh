// od_debug_tb_core_model: behavioural core on the core side of the debug unit (clk domain).
//
// Runs instructions of 1 to 6 cycles at random pcs (mostly from PC_SET), each with an optional load
// or store to a random DATA_SET word and a rare EBREAK. At a boundary it halts: before an
// instruction whose pc matches an enabled breakpoint (not the first instruction after a resume or
// step), after an instruction whose access matches an enabled watchpoint of that kind, at an EBREAK
// when ebreak_halt is set (pc of the EBREAK), after the one instruction of a step, and on halt_req
// after a random drain of 0 to 5 cycles. Priority at the end of an instruction: EBREAK, watchpoint,
// step. A resume or step pulse drops halted 1 to 3 cycles later. Register port: acknowledge 1 to 4
// cycles after the request; an injected instruction that raises an exception (reg_exc_code) fails
// with {1, code} as read data. Memory port: grant after 0 to 3 cycles, rvalid (read data) 1 to 3
// cycles after the grant of a read or a write, with err for a fault (outside MEM_BASE..MEM_WORDS);
// in the hang window (HANG_BASE) no grant, or rvalid only HANG_LATE cycles after the grant, beyond
// the memory timeout. Halt entries wait while a reset is low and for 8 cycles after both are high,
// so that the debug unit's counts are defined. Every status change is logged with its time for the
// scoreboard, which also reads the pulse counts.
class od_debug_tb_core_model;
  virtual od_debug_tb_core_if vif;
  int unsigned num_bp;
  int unsigned num_wp;

  // architectural state
  bit        halted;
  bit [31:0] pc;
  int        cause;
  int        index;
  int        halts;
  int        steps;
  bit [31:0] regs [bit [15:0]];
  bit [31:0] mem [bit [31:0]];
  // execution
  bit        in_instr;
  int        busy;
  bit [31:0] instr_pc;
  bit [31:0] next_pc;
  bit [1:0]  instr_kind;  // [0] load, [1] store
  bit [31:0] instr_addr;
  bit        instr_ebreak;
  bit        skip_bp;
  bit        stepping;
  int        leave_delay;
  bit        leave_step;
  int        drain;
  int        settle;
  // ports
  int        reg_delay;
  bit        reg_ack_q;
  bit [31:0] last_instr;  // reg_instr_o of the last program-buffer access
  int        gnt_delay;
  bit        gnt_q;
  bit        gnt_we;
  bit [31:0] gnt_addr;
  bit [31:0] gnt_wdata;
  int        rd_delay;
  bit        rd_pending;
  bit        rd_err;
  bit [31:0] rd_data;
  bit        rd_hi;
  bit        rsp_clear;
  // observations
  int unsigned resume_pulses;
  int unsigned step_pulses;
  int unsigned late_rsps;  // grants in the hang window answered after the timeout
  int unsigned halt_changes;  // counts changes of halted, for ambiguity checks
  int unsigned cause_hits [6];  // halt entries per cause, for the coverage goal
  longint unsigned errors;
  longint unsigned checks;
  status_t     hist[$];

  function new(virtual od_debug_tb_core_if vif, int unsigned num_bp, int unsigned num_wp);
    this.vif = vif;
    this.num_bp = num_bp;
    this.num_wp = num_wp;
    errors = 0;
    checks = 0;
    resume_pulses = 0;
    step_pulses = 0;
    halt_changes = 0;
    foreach (cause_hits[i]) cause_hits[i] = 0;
    reset_state();
  endfunction

  function void error(string msg);
    errors++;
    $display("%0t core model: ERROR %s", $time, msg);
  endfunction

  function void log_status();
    status_t s;
    s.t = $time;
    s.halted = halted;
    s.cause = halted ? cause : C_NONE;
    s.index = halted ? index : 0;
    s.halts = halts & 32'hFFFF;
    s.steps = steps & 32'hFFFF;
    if (hist.size() > 0) begin
      status_t l;
      l = hist[$];
      if (l.halted == s.halted && l.cause == s.cause && l.index == s.index &&
          l.halts == s.halts && l.steps == s.steps)
        return;
    end
    hist.push_back(s);
    if (hist.size() > 4000) void'(hist.pop_front());
  endfunction

  function void reset_state();
    if (halted) halt_changes++;
    halted = 1'b0;
    pc = PC_BASE;
    cause = C_NONE;
    index = 0;
    halts = 0;
    steps = 0;
    regs.delete();
    in_instr = 1'b0;
    busy = 0;
    skip_bp = 1'b0;
    stepping = 1'b0;
    leave_delay = -1;
    drain = -1;
    settle = 0;
    reg_delay = -1;
    reg_ack_q = 1'b0;
    gnt_delay = -1;
    gnt_q = 1'b0;
    rd_pending = 1'b0;
    rsp_clear = 1'b0;
  endfunction

  function bit [31:0] reg_read(int space, int num);
    bit [15:0] key;
    key = 16'(space * 4096 + num);
    if (space == S_GPR && num == 0) return 0;
    if (regs.exists(key)) return regs[key];
    return reg_init(space, num);
  endfunction

  // Register access as the core answers it: returns 1 on error.
  function bit reg_access(bit we, int space, int num, bit [31:0] instr, bit [31:0] wdata,
                          output bit [31:0] rdata);
    bit [15:0] key;
    int        code;
    key = 16'(space * 4096 + num);
    rdata = 0;
    if (space == S_PROG) last_instr = instr;
    code = reg_exc_code(we, space, num, instr);
    if (code >= 0) begin
      // the injected instruction raised an exception: no effect, its code to the debugger
      rdata = {1'b1, 26'h0, 5'(code)};
      return 1'b1;
    end
    if (space == S_PROG) begin
      rdata = prog_result(instr, wdata);
      return 1'b0;
    end
    if (space == S_PC) begin
      if (we) pc = wdata;
      rdata = pc;
      return 1'b0;
    end
    if (space == S_ACC_HI) wdata = wdata & 32'hFF;
    if (space == S_PMODE) wdata = wdata & 32'h3;
    if (we) begin
      if (!(space == S_GPR && num == 0)) regs[key] = wdata;
    end else begin
      rdata = reg_read(space, num);
    end
    return 1'b0;
  endfunction

  function bit mem_in_range(bit [31:0] addr);
    return addr >= MEM_BASE && addr < MEM_BASE + 4 * MEM_WORDS;
  endfunction

  function bit in_hang(bit [31:0] addr);
    return addr >= HANG_BASE && addr < HANG_BASE + HANG_BYTES;
  endfunction

  function bit [31:0] mem_read(bit [31:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return mem_init(addr);
  endfunction

  function bit [31:0] random_pc();
    if ($urandom_range(3) == 0) return $urandom() & 32'h8000_FFFE;
    return PC_BASE + 4 * $urandom_range(PC_SET - 1);
  endfunction

  function void enter_halt(int c, int idx, bit [31:0] p);
    halted = 1'b1;
    halt_changes++;
    cause = c;
    index = idx;
    pc = p;
    halts++;
    if (c == C_STEP) steps++;
    cause_hits[c]++;
    in_instr = 1'b0;
    stepping = 1'b0;
    drain = -1;
  endfunction

  // Instruction boundary while running: end the instruction that finished, then start the next.
  function void boundary(bit may_halt);
    if (in_instr) begin
      int wp_hit;
      wp_hit = -1;
      for (int k = num_wp - 1; k >= 0; k--) begin
        if (vif.wp_en[k] && ((vif.wp_kind[k] & instr_kind) != 0) &&
            (vif.wp_addr[k][31:2] == instr_addr[31:2]))
          wp_hit = k;
      end
      // a step holds at this boundary until a halt may be entered
      if (stepping && !may_halt) return;
      in_instr = 1'b0;
      if (instr_ebreak && vif.ebreak_halt && may_halt) begin
        enter_halt(C_EBREAK, 0, instr_pc);
        return;
      end
      pc = next_pc;
      if (wp_hit >= 0 && may_halt) begin
        enter_halt(C_WP, wp_hit, pc);
        return;
      end
      if (stepping) begin
        enter_halt(C_STEP, 0, pc);
        return;
      end
    end
    if (!skip_bp && may_halt) begin
      for (int k = 0; k < num_bp; k++) begin
        if (vif.bp_en[k] && vif.bp_addr[k] == pc) begin
          enter_halt(C_BP, k, pc);
          return;
        end
      end
    end
    if (vif.halt_req && may_halt && !stepping) begin
      if (drain < 0) drain = $urandom_range(5);
      if (drain == 0) begin
        enter_halt(C_REQ, 0, pc);
        return;
      end
      drain--;
      return;
    end
    // start the next instruction
    skip_bp = 1'b0;
    in_instr = 1'b1;
    busy = $urandom_range(5);
    instr_pc = pc;
    next_pc = random_pc();
    instr_kind = 2'($urandom_range(3));
    instr_addr = DATA_BASE + 4 * $urandom_range(DATA_SET - 1) + $urandom_range(3);
    if ($urandom_range(3) == 0) instr_kind = 2'b00;
    instr_ebreak = ($urandom_range(39) == 0);
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle();
    end
  endtask

  function void cycle();
    bit may_halt;
    if (!vif.rst_n) begin
      reset_state();
      vif.halted <= 1'b0;
      vif.halted_pc <= '0;
      vif.halt_cause <= '0;
      vif.halt_index <= '0;
      vif.reg_ack <= 1'b0;
      vif.reg_err <= 1'b0;
      vif.reg_rdata <= '0;
      vif.mem_rsp <= '0;
      log_status();
      return;
    end
    if (!vif.dbg_rst_n) begin
      settle = 0;
      halts = 0;
      steps = 0;
    end else if (settle < 100) begin
      settle++;
    end
    may_halt = vif.dbg_rst_n && settle >= 8;
    ports();
    // run control
    if (halted) begin
      if (vif.resume_req || vif.step_req) begin
        checks++;
        if (vif.resume_req && vif.step_req) error("resume and step pulses together");
        if (leave_delay >= 0) error("second resume/step pulse while leaving the halted state");
        if (vif.resume_req) resume_pulses++;
        else step_pulses++;
        leave_step = vif.step_req;
        leave_delay = $urandom_range(2);
      end else if (leave_delay == 0) begin
        halted = 1'b0;
        halt_changes++;
        leave_delay = -1;
        skip_bp = 1'b1;
        stepping = leave_step;
        in_instr = 1'b0;
        busy = 0;
      end else if (leave_delay > 0) begin
        leave_delay--;
      end
    end else begin
      if (vif.resume_req || vif.step_req) error("resume or step pulse while running");
      if (busy > 0) busy--;
      else boundary(may_halt);
    end
    log_status();
    vif.halted <= halted;
    vif.halted_pc <= halted ? pc : $urandom();
    vif.halt_cause <= halted ? 3'(cause) : 3'($urandom_range(7));
    vif.halt_index <= halted ? 2'(index) : 2'($urandom_range(3));
  endfunction

  // Register and memory ports.
  function void ports();
    bit [31:0] rdata;
    bit        err;
    // register port
    if (reg_ack_q) begin
      vif.reg_ack <= 1'b0;
      reg_ack_q = 1'b0;
    end else if (!vif.reg_req) begin
      reg_delay = -1;  // a request withdrawn by a reset of the debug unit
    end else begin
      checks++;
      if (!halted) error("register request while running");
      if (reg_delay < 0) reg_delay = $urandom_range(3);
      if (reg_delay == 0) begin
        err = reg_access(vif.reg_we, int'(vif.reg_space), int'(vif.reg_addr), vif.reg_instr,
                         vif.reg_wdata, rdata);
        vif.reg_ack <= 1'b1;
        vif.reg_err <= err;
        vif.reg_rdata <= rdata;
        reg_ack_q = 1'b1;
        reg_delay = -1;
      end else begin
        reg_delay--;
      end
    end
    // memory port: responses
    if (rsp_clear) begin
      vif.mem_rsp.rvalid <= 1'b0;
      vif.mem_rsp.err <= 1'b0;
      rsp_clear = 1'b0;
    end
    if (rd_pending) begin
      if (rd_delay == 0) begin
        vif.mem_rsp.rvalid <= 1'b1;
        vif.mem_rsp.err <= rd_err;
        vif.mem_rsp.rdata <= rd_hi ? {rd_data, 32'($urandom())} : {32'($urandom()), rd_data};
        rd_pending = 1'b0;
        rsp_clear = 1'b1;
      end else begin
        rd_delay--;
      end
    end
    // memory port: requests
    if (gnt_q) begin
      // the debug unit takes the grant at this edge, unless a reset withdrew the request
      vif.mem_rsp.gnt <= 1'b0;
      gnt_q = 1'b0;
      if (!vif.mem_req.req) begin
        gnt_delay = -1;
      end else begin
        if (gnt_we && mem_in_range(gnt_addr)) mem[gnt_addr] = gnt_wdata;
        rd_pending = 1'b1;
        rd_delay = in_hang(gnt_addr) ? HANG_LATE : $urandom_range(2);
        rd_err = !mem_in_range(gnt_addr);
        rd_data = mem_read(gnt_addr);
        rd_hi = gnt_addr[2];
        if (in_hang(gnt_addr)) late_rsps++;
      end
    end else if (!vif.mem_req.req) begin
      gnt_delay = -1;
    end else if (!rd_pending) begin
      checks++;
      if (!halted) error("memory request while running");
      if (vif.mem_req.addr[1:0] != 2'b00) error("memory request not word aligned");
      if (vif.mem_req.be != (vif.mem_req.addr[2] ? 8'hF0 : 8'h0F)) error("memory byte enables");
      if (vif.mem_req.we && vif.mem_req.wdata[63:32] != vif.mem_req.wdata[31:0]) begin
        error("memory write data not in both lanes");
      end
      if (gnt_delay < 0) gnt_delay = $urandom_range(3);
      if (in_hang(vif.mem_req.addr) && (vif.mem_req.addr < HANG_BASE + HANG_BYTES / 2)) begin
        gnt_delay = 1;  // never granted
      end
      if (gnt_delay == 0) begin
        vif.mem_rsp.gnt <= 1'b1;
        gnt_q = 1'b1;
        gnt_we = vif.mem_req.we;
        gnt_addr = vif.mem_req.addr;
        gnt_wdata = vif.mem_req.wdata[31:0];
        gnt_delay = -1;
      end else begin
        gnt_delay--;
      end
    end
  endfunction

endclass
