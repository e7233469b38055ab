// od_debug_tb_scoreboard: predicts and checks every APB transfer of the debug-unit testbench.
//
// access() runs one transfer through the APB master. Before it, the expected pslverr and read
// data come from a model of the register chapter: a copy of every register of the unit, the
// contents of the core model's registers and memory as written through the port (initial
// values from reg_init/mem_init), and the core model's run state. After it, the scoreboard
// checks pslverr and prdata, the sticky ERR bit, STATUS and COUNT against the core model's
// status log (a value the core had within the crossing window before the read, and none from
// before the core left the halted state for an accepted resume or step), DPC against
// the core's pc, the exact number of resume and step pulses per accepted command, and the
// core-side breakpoint, watchpoint and EBREAK outputs after each accepted write. Where the
// core's halted state changed during the transfer, a register, memory, DPC, resume or step
// command may legally pass or fail; the outcome then decides the model update. A transfer that
// overlaps a reset, or starts within the settling margin after one, is not predicted: the
// state it may have changed becomes unknown, and the next read adopts the value (registers
// and memory are taken from the core model). A transfer started while the core domain is held
// in reset must fail. Counts: checks, mismatches, and the access-cycle histogram per kind.
class od_debug_tb_scoreboard;
  od_debug_tb_apb_master      apb;
  od_debug_tb_core_model      core;
  virtual od_debug_tb_core_if cvif;
  int unsigned num_bp;
  int unsigned num_wp;
  int unsigned lb_lines;
  int unsigned lb_way_w;
  int unsigned lb_tag_w;
  int          lb_epoch;
  longint      window;         // crossing window for status checks, in time units
  bit          prot_random;    // some transfers with a random PPROT
  longint      floor_t;        // no status older than this may be reported (after a resume)
  // reset monitor, written by the testbench top
  int unsigned rst_events;
  longint      last_rst_t;
  bit          core_rst_n;
  bit          dbg_rst_n;
  // model of the unit's registers; *_known = 0 where a reset made the value uncertain
  bit          step;
  bit          ebreak;
  bit          hor;           // CTRL.HALT_ON_RESET (debug domain)
  bit [31:0]   progbuf;
  bit [31:0]   wp_mask [4];
  bit          err;
  bit          err_known;
  bit          inj_exc;       // STATUS.INJ_EXC and INJ_CODE
  bit [4:0]    inj_code;
  bit          inj_known;
  bit [31:0]   acmd;
  bit [31:0]   aaddr;
  bit [31:0]   adata;
  bit [31:0]   bp_addr [4];
  bit          bp_en [4];
  bit [31:0]   wp_addr [4];
  bit [2:0]    wp_ctrl [4];
  bit [31:0]   lb_regs [4];    // index, tag, data0, data1
  bit          unknown [bit [15:0]];  // registers (by offset) whose value is uncertain
  // model of the core contents written through the port
  bit [31:0]   regs [bit [15:0]];
  bit          regs_unknown [bit [15:0]];
  bit [31:0]   mem [bit [31:0]];
  bit          mem_unknown [bit [31:0]];
  // results
  longint unsigned checks;
  longint unsigned mismatches;
  longint unsigned unpredicted;
  int unsigned     cyc_min [string];  // access cycles (setup included) per kind of transfer
  int unsigned     cyc_max [string];
  int unsigned     n_err_kind [string];

  function new(od_debug_tb_apb_master apb, od_debug_tb_core_model core,
               virtual od_debug_tb_core_if cvif, int unsigned num_bp, int unsigned num_wp,
               int unsigned lb_lines, int unsigned lb_ways);
    this.apb = apb;
    this.core = core;
    this.cvif = cvif;
    this.num_bp = num_bp;
    this.num_wp = num_wp;
    this.lb_lines = lb_lines;
    this.lb_way_w = $clog2(lb_ways);
    this.lb_tag_w = 32 - 3 - $clog2(lb_lines / lb_ways);
    lb_epoch = 0;
    window = 0;
    floor_t = 0;
    rst_events = 0;
    last_rst_t = 0;
    checks = 0;
    mismatches = 0;
    unpredicted = 0;
    reset_crossing();
    reset_debug();
  endfunction

  function void mismatch(string msg);
    mismatches++;
    if (mismatches <= 20) $display("%0t scoreboard: MISMATCH %s", $time, msg);
  endfunction

  function void check(bit ok, string msg);
    checks++;
    if (!ok) mismatch(msg);
  endfunction

  // Reset of either domain: the copies of core-side state return to zero.
  function void reset_crossing();
    step = 0;
    ebreak = 0;
    unknown.delete(A_CTRL);
    for (int k = 0; k < 4; k++) begin
      bp_addr[k] = 0;
      bp_en[k] = 0;
      wp_addr[k] = 0;
      wp_ctrl[k] = 0;
      wp_mask[k] = 0;
      lb_regs[k] = 0;
      unknown.delete(A_WPM + 16'(4 * k));
      unknown.delete(A_BP + 16'(8 * k));
      unknown.delete(A_BP + 16'(8 * k + 4));
      unknown.delete(A_WP + 16'(8 * k));
      unknown.delete(A_WP + 16'(8 * k + 4));
      unknown.delete(A_LB_INDEX + 16'(4 * k));
    end
  endfunction

  // Reset of the debug domain: the debugger's own registers and ERR.
  function void reset_debug();
    err = 0;
    err_known = 1;
    inj_exc = 0;
    inj_code = 0;
    inj_known = 1;
    acmd = 0;
    aaddr = 0;
    adata = 0;
    hor = 0;
    progbuf = 0;
    unknown.delete(A_PROGBUF);
    unknown.delete(A_ACMD);
    unknown.delete(A_AADDR);
    unknown.delete(A_ADATA);
  endfunction

  // Reset of the core domain: the core model's registers return to their initial values.
  function void reset_core();
    regs.delete();
    regs_unknown.delete();
  endfunction

  function bit [31:0] reg_value(int space, int num);
    bit [15:0] key;
    key = 16'(space * 4096 + num);
    if (regs_unknown.exists(key)) begin
      regs_unknown.delete(key);
      regs[key] = core.reg_read(space, num);
    end
    if (space == S_GPR && num == 0) return 0;
    if (regs.exists(key)) return regs[key];
    return reg_init(space, num);
  endfunction

  function bit [31:0] mem_value(bit [31:0] addr);
    if (mem_unknown.exists(addr)) begin
      mem_unknown.delete(addr);
      mem[addr] = core.mem_read(addr);
    end
    if (mem.exists(addr)) return mem[addr];
    return mem_init(addr);
  endfunction

  function bit is_bp(bit [15:0] a, output int k);
    k = int'(a[4:3]);
    return a[15:5] == A_BP[15:5] && a[1:0] == 0 && k < num_bp;
  endfunction

  function bit is_wp(bit [15:0] a, output int k);
    k = int'(a[4:3]);
    return a[15:5] == A_WP[15:5] && a[1:0] == 0 && k < num_wp;
  endfunction

  function bit is_wpm(bit [15:0] a, output int k);
    k = int'(a[3:2]);
    return a[15:4] == A_WPM[15:4] && a[1:0] == 0 && k < num_wp;
  endfunction

  function bit mapped(bit [15:0] a);
    int k;
    if (is_bp(a, k) || is_wp(a, k) || is_wpm(a, k)) return 1;
    return a inside {A_ID, A_CTRL, A_STATUS, A_DPC, A_ACMD, A_AADDR, A_ADATA, A_COUNT,
                     A_LB_INDEX, A_LB_TAG, A_LB_DATA0, A_LB_DATA1, A_PROGBUF};
  endfunction

  function bit read_only(bit [15:0] a);
    return a inside {A_ID, A_COUNT, A_LB_TAG, A_LB_DATA0, A_LB_DATA1};
  endfunction

  function bit acmd_fields_ok(bit [31:0] v);
    int space;
    int num;
    space = int'(v[19:16]);
    num = int'(v[15:0]);
    case (space)
      S_GPR, S_FPR: return num < 32;
      S_CSR: return num < 4096;
      S_MEM: return aaddr[1:0] == 0;
      S_ACC_LO, S_ACC_HI: return num < 4;
      S_PTR, 7, 8, 9, S_PMODE: return num < 8;  // every pointer field: read and write
      S_PROG: return 1;
      default: return 0;
    endcase
  endfunction

  // Core-side verdict of a register access on the core model: 1 = rejected.
  // An injected instruction's exception (code >= 0) on a command that reached a halted core
  // (run verdict 0) fails it and sets INJ_EXC and INJ_CODE; where the core's state changed
  // during the command (verdict 2), a failure leaves them uncertain.
  function void inj_note(int run_v, bit err_o, int code);
    if (code < 0 || !err_o) return;
    if (run_v == 0) begin
      inj_exc = 1;
      inj_code = 5'(code);
      n_err_kind["inj_exc"]++;
    end else if (run_v == 2) begin
      inj_known = 0;
    end
  endfunction

  // A value of STATUS or COUNT must be one the core had within the window before t.
  function bit status_seen(bit [31:0] v, bit is_count, longint t);
    for (int i = core.hist.size() - 1; i >= 0; i--) begin
      longint t_end;
      status_t s;
      s = core.hist[i];
      t_end = (i == core.hist.size() - 1) ? t : core.hist[i + 1].t;
      if (t_end < t - window || t_end <= floor_t) break;
      if (is_count) begin
        if (v == {16'(s.steps), 16'(s.halts)}) return 1;
      end else begin
        if (v[5:0] == {2'(s.index), 3'(s.cause), s.halted}) return 1;
      end
    end
    return 0;
  endfunction

  // Writes whose outcome is unknown after an unpredicted transfer.
  function void forget(bit [15:0] a, bit write, bit [31:0] wdata);
    int k;
    bit point;
    err_known = 0;
    if (!write) return;
    if (a inside {A_ACMD, A_STATUS}) inj_known = 0;
    point = is_bp(a, k) || is_wp(a, k) || is_wpm(a, k);
    if (point || (a inside {A_CTRL, A_AADDR, A_ADATA, A_PROGBUF})) begin
      unknown[a] = 1;
    end
    case (a)
      A_LB_INDEX: begin
        for (int i = 0; i < 4; i++) unknown[A_LB_INDEX+16'(4*i)] = 1;
      end
      A_ACMD: begin
        unknown[A_ACMD] = 1;
        unknown[A_ADATA] = 1;
        if (int'(wdata[19:16]) == S_MEM) begin
          for (int i = 0; i < MEM_WORDS; i++) mem_unknown[MEM_BASE+4*i] = 1;
        end else begin
          regs_unknown[16'(int'(wdata[19:16])*4096+int'(wdata[11:0]))] = 1;
        end
      end
      default: ;
    endcase
  endfunction

  task access (input bit [15:0] a, input bit write, input bit [31:0] wdata, input bit [3:0] strb,
               output bit [31:0] rdata, output bit ok);
    longint      t0;
    int unsigned ev0;
    int unsigned hc0;
    int unsigned r0;
    int unsigned s0;
    bit          core_rst0;
    bit          err_o;
    bit          aborted;
    bit          clean;
    bit          local_err;
    bit          need_cmd;
    bit [2:0]    pprot;
    int          k;
    t0 = $time;
    ev0 = rst_events;
    hc0 = core.halt_changes;
    r0 = core.resume_pulses;
    s0 = core.step_pulses;
    core_rst0 = core_rst_n;
    // PPROT: a secure privileged debugger (PPROT[2] either way), now and then anything
    pprot = {1'($urandom()), 2'b01};
    if (prot_random && ($urandom_range(9) == 0)) pprot = 3'($urandom());
    apb.xfer(a, write, wdata, strb, pprot, rdata, err_o, aborted);
    ok = !err_o && !aborted;
    if (aborted) begin
      forget(a, write, wdata);
      return;
    end
    if (ev0 == rst_events && !core_rst0) begin
      // the core domain was held in reset for the whole transfer
      check(err_o, $sformatf("access to %h during core reset did not fail", a));
      err = 1;
      return;
    end
    clean = (ev0 == rst_events) && core_rst_n && dbg_rst_n && (t0 - last_rst_t > 2 * window);
    if (!clean) begin
      unpredicted++;
      forget(a, write, wdata);
      return;
    end
    // local verdict; the protection check covers every register but ID, STATUS and COUNT
    local_err = !mapped(a) || (write && (strb != 4'hF || read_only(a)));
    if (mapped(a) && !(a inside {A_ID, A_STATUS, A_COUNT}) && (pprot[1] || !pprot[0])) begin
      local_err = 1;
      n_err_kind[pprot[1]?"non-secure" : "unprivileged"]++;
    end
    need_cmd = 0;
    if (mapped(a) && write) begin
      need_cmd = is_bp(a, k) || is_wp(a, k) || is_wpm(a, k) ||
          (a inside {A_CTRL, A_DPC, A_ACMD, A_LB_INDEX});
      if (a == A_CTRL && wdata[0] && wdata[1]) local_err = 1;
      if (a == A_ACMD && unknown.exists(A_AADDR)) begin
        unpredicted++;
        forget(a, write, wdata);
        return;
      end
      if (a == A_ACMD && !acmd_fields_ok(wdata)) local_err = 1;
      if (a == A_LB_INDEX && wdata >= lb_lines) local_err = 1;
    end
    if (mapped(a) && !write && a == A_DPC) need_cmd = 1;
    if (local_err) begin
      check(err_o, $sformatf(
            "access %h write %0d strb %h data %h did not fail", a, write, strb, wdata));
      n_err_kind["local"]++;
      err = 1;
      check(core.resume_pulses == r0 && core.step_pulses == s0, "pulse on a failed access");
      return;
    end
    if (!err_o) begin
      string kind;
      kind = "local";
      if (need_cmd) begin
        kind = "bp/wp write";
        if (a == A_ACMD) kind = (int'(wdata[19:16]) == S_MEM) ? "memory" : "register";
        if (a == A_LB_INDEX) kind = "loop buffer";
        if (a == A_DPC) kind = "DPC";
        if (a == A_CTRL) kind = wdata[1] ? (wdata[2] ? "step" : "resume") : "halt/ctrl";
      end
      if (!cyc_min.exists(kind) || apb.last_cycles < cyc_min[kind]) begin
        cyc_min[kind] = apb.last_cycles;
      end
      if (!cyc_max.exists(kind) || apb.last_cycles > cyc_max[kind]) begin
        cyc_max[kind] = apb.last_cycles;
      end
    end
    if (!need_cmd) begin
      check(apb.last_cycles == 2, $sformatf("local access %h took %0d cycles", a, apb.last_cycles));
    end
    // A memory access the core side does not answer fails after the specification's timeout
    // (MEM_TIMEOUT core cycles from the command), not before and not much later.
    if (write && a == A_ACMD && int'(wdata[19:16]) == S_MEM && core.in_hang(
            aaddr
        ) && core.halted && run_verdict(
            hc0
        ) == 0) begin
      longint dt;
      dt = $time - t0;
      check(err_o, $sformatf("memory access to %h without an answer did not fail", aaddr));
      check(dt >= longint'(MEM_TIMEOUT) * 2500 && dt <= longint'(MEM_TIMEOUT) * 2500 + 4 * window,
            $sformatf("memory timeout after %0d ps", dt));
      n_err_kind["timeout"]++;
    end
    if (write) predict_write(a, wdata, err_o, hc0, r0, s0);
    else predict_read(a, rdata, err_o, hc0, t0);
    if (err_o) err = 1;
  endtask

  // Expected outcome of a command that needs a halted core: 0 must pass, 1 must fail, 2 either.
  function int run_verdict(int unsigned hc0);
    if (core.halt_changes != hc0) return 2;
    return core.halted ? 0 : 1;
  endfunction

  function void expect_err(int verdict, bit err_o, string what);
    if (verdict == 2) begin
      checks++;
      return;
    end
    check(err_o == (verdict == 1), $sformatf("%s: pslverr %0d, expected %0d", what, err_o, verdict
          ));
  endfunction

  function void predict_write(bit [15:0] a, bit [31:0] wdata, bit err_o, int unsigned hc0,
                              int unsigned r0, int unsigned s0);
    int k;
    int verdict;
    if (is_bp(a, k)) begin
      check(!err_o, "breakpoint write failed");
      if (a[2]) bp_en[k] = wdata[0];
      else bp_addr[k] = wdata;
      unknown.delete(a);
      if (a[2]) check(cvif.bp_en[k] == bp_en[k], $sformatf("bp_en_o[%0d]", k));
      else
        check(cvif.bp_addr[k] == bp_addr[k], $sformatf(
              "bp_addr_o[%0d] = %h, expected %h", k, cvif.bp_addr[k], bp_addr[k]));
      return;
    end
    if (is_wp(a, k)) begin
      check(!err_o, "watchpoint write failed");
      if (a[2]) wp_ctrl[k] = wdata[2:0];
      else wp_addr[k] = wdata;
      unknown.delete(a);
      if (a[2])
        check(cvif.wp_en[k] == wp_ctrl[k][0] && cvif.wp_kind[k] == wp_ctrl[k][2:1], $sformatf(
              "wp_en_o/wp_kind_o[%0d]", k));
      else check(cvif.wp_addr[k] == wp_addr[k], $sformatf("wp_addr_o[%0d]", k));
      return;
    end
    if (is_wpm(a, k)) begin
      check(!err_o, "watchpoint mask write failed");
      wp_mask[k] = wdata;
      unknown.delete(a);
      check(cvif.wp_mask[k] == wp_mask[k], $sformatf("wp_mask_o[%0d]", k));
      return;
    end
    case (a)
      A_CTRL: begin
        verdict = wdata[1] ? run_verdict(hc0) : 0;
        expect_err(verdict, err_o, "CTRL write");
        if (!err_o) begin
          step = wdata[2];
          ebreak = wdata[3];
          hor = wdata[4];
          unknown.delete(A_CTRL);
          check(cvif.ebreak_halt == ebreak, "ebreak_halt output");
        end
        if (wdata[1]) begin
          bit stepped;
          stepped = wdata[2];
          check(
              core.resume_pulses == r0 + int'(!err_o && !stepped) &&
                core.step_pulses == s0 + int'(!err_o && stepped),
              $sformatf(
              "resume/step pulses %0d/%0d after CTRL %h (err %0d), before %0d/%0d",
              core.resume_pulses,
              core.step_pulses,
              wdata,
              err_o,
              r0,
              s0
              ));
          if (!err_o) begin
            n_err_kind[stepped?"step" : "resume"]++;
            // the response follows the core leaving the halted state: later STATUS and COUNT
            // reads show that state or a newer one
            for (int i = core.hist.size() - 1; i >= 0; i--) begin
              if (!core.hist[i].halted) begin
                floor_t = core.hist[i].t;
                break;
              end
            end
          end
        end else begin
          check(core.resume_pulses == r0 && core.step_pulses == s0, "pulse without resume");
        end
      end
      A_STATUS: begin
        check(!err_o, "STATUS write failed");
        if (wdata[9]) begin
          err = 0;
          err_known = 1;
          inj_exc = 0;
          inj_code = 0;
          inj_known = 1;
        end
      end
      A_DPC: begin
        verdict = run_verdict(hc0);
        expect_err(verdict, err_o, "DPC write");
        if (!err_o) check(core.pc == wdata, "DPC write did not reach the core");
      end
      A_ACMD: begin
        int space;
        int num;
        int code;
        int run_v;
        bit we;
        space = int'(wdata[19:16]);
        num = int'(wdata[15:0]);
        we = wdata[24];
        acmd = {7'b0, wdata[24], 4'b0, wdata[19:0]};
        unknown.delete(A_ACMD);
        verdict = run_verdict(hc0);
        run_v = verdict;
        if (space == S_PROG && verdict == 0 && unknown.exists(A_PROGBUF)) begin
          // written by a transfer a reset overlapped: adopt the value the core side got
          progbuf = core.last_instr;
          unknown.delete(A_PROGBUF);
        end
        code = (space == S_MEM) ? -1 : reg_exc_code(we, space, num, progbuf);
        if (space == S_PROG && unknown.exists(A_PROGBUF)) code = -1;
        if (verdict == 0) begin
          if (space == S_MEM) verdict = core.mem_in_range(aaddr) ? 0 : 1;
          else verdict = (code >= 0) ? 1 : 0;
        end
        inj_note(run_v, err_o, code);
        if (space == S_PROG && unknown.exists(A_PROGBUF) && err_o) inj_known = 0;
        if (space == S_PROG) begin
          // the core model answers prog_result(instruction, DBG_ADATA) for either direction
          expect_err(verdict, err_o, $sformatf("ACMD %h", wdata));
          if (err_o) begin
            n_err_kind["acmd_rejected"]++;
            return;
          end
          n_err_kind["prog"]++;
          if (unknown.exists(A_PROGBUF)) begin
            progbuf = core.last_instr;
            unknown.delete(A_PROGBUF);
          end
          check(core.last_instr == progbuf, $sformatf(
                "reg_instr_o %h, DBG_PROGBUF %h", core.last_instr, progbuf));
          if (unknown.exists(A_ADATA)) begin
            unknown[A_ADATA] = 1;
          end else begin
            adata = prog_result(progbuf, adata);
          end
          return;
        end
        if (we && unknown.exists(A_ADATA) && !err_o) begin
          // data of unknown value written: take the core's copy at the next read
          if (space == S_MEM) mem_unknown[aaddr] = 1;
          else regs_unknown[16'(space*4096+num)] = 1;
          checks++;
          return;
        end
        if (verdict == 2 && !err_o) begin
          // passed although the core was halting: the core model has it
          if (space == S_MEM && !core.mem_in_range(aaddr)) mismatch("memory fault passed");
        end
        expect_err(verdict, err_o, $sformatf("ACMD %h", wdata));
        if (err_o) begin
          n_err_kind["acmd_rejected"]++;
          return;
        end
        n_err_kind[space==S_MEM?"mem" : "reg"]++;
        if (we) begin
          if (space == S_MEM) begin
            mem[aaddr] = adata;
            mem_unknown.delete(aaddr);
          end else begin
            bit [31:0] v;
            v = adata;
            if (space == S_ACC_HI) v = v & 32'hFF;
            if (space == S_PMODE) v = v & 32'h3;
            if (!(space == S_GPR && num == 0)) regs[16'(space*4096+num)] = v;
            regs_unknown.delete(16'(space * 4096 + num));
          end
        end else begin
          adata = (space == S_MEM) ? mem_value(aaddr) : reg_value(space, num);
          unknown.delete(A_ADATA);
        end
      end
      A_AADDR: begin
        check(!err_o, "AADDR write failed");
        aaddr = wdata;
        unknown.delete(A_AADDR);
      end
      A_ADATA: begin
        check(!err_o, "ADATA write failed");
        adata = wdata;
        unknown.delete(A_ADATA);
      end
      A_PROGBUF: begin
        check(!err_o, "PROGBUF write failed");
        progbuf = wdata;
        unknown.delete(A_PROGBUF);
      end
      A_LB_INDEX: begin
        lb_entry_t e;
        int set;
        int way;
        check(!err_o, "LB_INDEX write failed");
        set = int'(wdata) >> lb_way_w;
        way = int'(wdata) & ((1 << lb_way_w) - 1);
        e = lb_entry(lb_epoch, set, way, lb_tag_w);
        lb_regs[0] = wdata;
        lb_regs[1] = ((e.tag << (32 - 3 - lb_tag_w)) | 32'(set)) << 3 |
                     {29'b0, e.exec, e.lock, e.valid};
        lb_regs[2] = e.data[31:0];
        lb_regs[3] = e.data[63:32];
        for (int i = 0; i < 4; i++) unknown.delete(A_LB_INDEX + 16'(4 * i));
        n_err_kind["lb"]++;
      end
      default: mismatch($sformatf("unexpected write prediction %h", a));
    endcase
  endfunction

  function void predict_read(bit [15:0] a, bit [31:0] rdata, bit err_o, int unsigned hc0,
                             longint t0);
    int k;
    bit [31:0] exp;
    bit known;
    known = 1;
    if (a == A_DPC) begin
      int verdict;
      verdict = run_verdict(hc0);
      expect_err(verdict, err_o, "DPC read");
      if (!err_o && verdict == 0)
        check(rdata == core.pc, $sformatf("DPC %h, core pc %h", rdata, core.pc));
      return;
    end
    check(!err_o, $sformatf("read of %h failed", a));
    known = !unknown.exists(a);
    if (is_bp(a, k)) begin
      exp = a[2] ? 32'(bp_en[k]) : bp_addr[k];
    end else if (is_wp(a, k)) begin
      exp = a[2] ? 32'(wp_ctrl[k]) : wp_addr[k];
    end else if (is_wpm(a, k)) begin
      exp = wp_mask[k];
    end else begin
      case (a)
        A_ID: exp = ID_VALUE;
        A_CTRL: exp = {27'b0, hor, ebreak, step, 2'b00};
        A_PROGBUF: exp = progbuf;
        A_STATUS: begin
          check(status_seen(rdata, 0, $time), $sformatf("STATUS %h not a recent core status",
                                                         rdata));
          check(rdata[31:21] == 0 && rdata[15:11] == 0 && rdata[8:6] == 0,
                $sformatf("STATUS %h reserved bits", rdata));
          check(rdata[10] || rdata[20:16] == 0, "STATUS.INJ_CODE without INJ_EXC");
          if (err_known) check(rdata[9] == err, $sformatf("STATUS.ERR %0d expected %0d",
                                                          rdata[9], err));
          if (inj_known) begin
            check(rdata[10] == inj_exc && rdata[20:16] == inj_code, $sformatf(
                  "STATUS.INJ_EXC/INJ_CODE %0d/%0d expected %0d/%0d", rdata[10], rdata[20:16],
                  inj_exc, inj_code));
          end
          err = rdata[9];
          err_known = 1;
          inj_exc = rdata[10];
          inj_code = rdata[20:16];
          inj_known = 1;
          return;
        end
        A_COUNT: begin
          check(status_seen(rdata, 1, $time), $sformatf("COUNT %h not a recent core count",
                                                         rdata));
          return;
        end
        A_ACMD: exp = acmd;
        A_AADDR: exp = aaddr;
        A_ADATA: exp = adata;
        A_LB_INDEX: exp = lb_regs[0];
        A_LB_TAG: exp = lb_regs[1];
        A_LB_DATA0: exp = lb_regs[2];
        A_LB_DATA1: exp = lb_regs[3];
        default: begin
          mismatch($sformatf("unexpected read prediction %h", a));
          return;
        end
      endcase
    end
    if (known) begin
      check(rdata == exp, $sformatf("read %h = %h, expected %h", a, rdata, exp));
      return;
    end
    // adopt the value once after a reset made it uncertain (not counted as a check)
    unknown.delete(a);
    if (is_bp(a, k)) begin
      if (a[2]) bp_en[k] = rdata[0];
      else bp_addr[k] = rdata;
    end else if (is_wp(a, k)) begin
      if (a[2]) wp_ctrl[k] = rdata[2:0];
      else wp_addr[k] = rdata;
    end else if (is_wpm(a, k)) begin
      wp_mask[k] = rdata;
    end else begin
      case (a)
        A_CTRL: begin
          step = rdata[2];
          ebreak = rdata[3];
          hor = rdata[4];
        end
        A_PROGBUF: progbuf = rdata;
        A_ACMD: acmd = rdata;
        A_AADDR: aaddr = rdata;
        A_ADATA: adata = rdata;
        A_LB_INDEX: lb_regs[0] = rdata;
        A_LB_TAG: lb_regs[1] = rdata;
        A_LB_DATA0: lb_regs[2] = rdata;
        A_LB_DATA1: lb_regs[3] = rdata;
        default: ;
      endcase
    end
  endfunction

endclass
