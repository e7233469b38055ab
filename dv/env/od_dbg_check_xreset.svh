// od_dbg_check_xreset: resets of one domain at swept times while a debugger access is under way,
// on dbg_xreset.S (+dbg_check=xreset), from the integration chapter ("Resets": the two domains
// may be reset independently; the debug unit answers APB accesses with PSLVERR while the core
// domain is in reset), the debug-unit chapter ("Clock-domain crossing and resets": either reset
// resets both sides of the crossings and the core-side state, the breakpoints drop, a halted
// core stays halted, the counts restart, a transfer waiting for the core ends with PSLVERR;
// "Registers": reset values 0; a GPR write takes effect at the end of its acknowledge cycle)
// and the requirements (every clock or reset crossing goes through the common cells).
//
// +xreset_domain=dbg|core: dbg_rst_ni alone (the core runs on) or rst_ni alone (the program
// restarts; DBG_CTRL.HALT_ON_RESET holds the core at the boot address). Run r of the sweep
// asserts that reset at +xreset_from_ps + r * +xreset_step_ps after the rising dbg_clk_i edge at
// which the swept transfer's setup phase starts, up to +xreset_to_ps (defaults 0, 100000, 797:
// 40 core cycles, the length of a crossing transfer and more, at steps shorter than a core
// cycle, so that the phase against either clock moves through the cycle). Its transfer, by r
// mod 3: a DBG_ACMD write of s7 (halted core), a DBG_ACMD memory write of xr_word (halted core),
// or a BP_ADDR[0] write with BP_CTRL[0].EN set (running core); breakpoints 0 and 1 are armed on
// xr_bp_a and xr_bp_b (xr_never for the swept one). Expected, from the old value O and the new
// value N of the word (N = ~O): afterwards the word reads O or N, and N when the transfer ended
// with PREADY and PSLVERR 0; a transfer under way when rst_ni fell ends with PSLVERR unless its
// write was done; a transfer under way when dbg_rst_ni fell is ended by the debugger's master;
// BP_ADDR and BP_CTRL read 0; no breakpoint halts the program after the reset; with the debug
// reset a halted core stays halted (nothing retires, DBG_COUNT 0) and a running core runs on;
// with the core reset the core halts out of reset (cause reset at the boot address, nothing
// retired, DBG_COUNT 1). od_dbg_edge_if: no control output of od_debug toward the core changes
// but at a clk_i edge or in a core reset, and PREADY and PSLVERR only at a dbg_clk_i edge, with
// the APB request or in a debug reset.
class od_dbg_check_xreset extends od_dbg_check_base;
  localparam logic [31:0] BootAddr = 32'h8000_0000;  // od_tb_top's boot_addr_i
  localparam int unsigned Gpr = 23;  // s7
  localparam int unsigned KindGpr = 0;
  localparam int unsigned KindMem = 1;
  localparam int unsigned KindBp = 2;
  localparam int unsigned LoopCycles = 20_000;  // core cycles to go round the loop or restart
  localparam int unsigned SettleCycles = 24;  // debug cycles after a reset (status update)

  bit core_domain;
  longint unsigned from_ps;
  longint unsigned to_ps;
  longint unsigned step_ps;
  longint unsigned dbg_period_ps;
  int unsigned wait_at;
  int unsigned bp_a;
  int unsigned bp_b;
  int unsigned never;
  int unsigned word_addr;
  int unsigned done_addr;
  int unsigned runs;
  int unsigned under_way;
  int unsigned new_seen;
  int unsigned edge_runs;
  string domain;

  function new(od_env env);
    super.new(env, "xreset");
    if (!$value$plusargs("xreset_domain=%s", domain)) domain = "";
    if (!$value$plusargs("xreset_from_ps=%d", from_ps)) from_ps = 0;
    if (!$value$plusargs("xreset_to_ps=%d", to_ps)) to_ps = 100_000;
    if (!$value$plusargs("xreset_step_ps=%d", step_ps)) step_ps = 797;
    core_domain = (domain == "core");
    runs = 0;
    under_way = 0;
    new_seen = 0;
    edge_runs = 0;
  endfunction

  // Waits until the reference model's pc has left the wait loop (a resume) and is in it again;
  // a halt on the way (a breakpoint) or no return within LoopCycles fails.
  task round_trip(input string what);
    int unsigned n;
    logic [31:0] st;
    n = 0;
    while (od_model_get_pc() - wait_at < 8 && n < LoopCycles) begin
      @(posedge env.axi_mst.vif.clk_i);
      n++;
    end
    while (od_model_get_pc() - wait_at >= 8 && n < LoopCycles && !env.sb.failed) begin
      @(posedge env.axi_mst.vif.clk_i);
      n++;
    end
    rd(A_STATUS, st);
    checks++;
    if (n >= LoopCycles || st[0]) begin
      fail($sformatf(
           "%s: the program did not return to its loop (model pc %08x, DBG_STATUS %08x)",
           what,
           od_model_get_pc(),
           st
           ));
    end
  endtask

  // The edge monitor's verdict on one run (its counts cleared before the run): printed; the
  // sweep fails at its end if any run had a change off its clock edge.
  function void edge_check(input string what);
    string m;
    if (env.edge_vif.ctrl_bad != 0) begin
      m = $sformatf("[dbg_check %s] %s: %0d changes toward the core off a clk_i edge,", name, what,
                    env.edge_vif.ctrl_bad);
      m = {m, $sformatf(" the first at %0t ps (last clk_i edge %0t ps) from %05x to %05x",
                        env.edge_vif.ctrl_first_t, env.edge_vif.ctrl_first_edge,
                        env.edge_vif.ctrl_first_from, env.edge_vif.ctrl_first_to)};
      $display("%s", m);
    end
    if (env.edge_vif.apb_bad != 0) begin
      m = $sformatf("[dbg_check %s] %s: %0d changes of {PREADY, PSLVERR} off a dbg_clk_i edge,",
                    name, what, env.edge_vif.apb_bad);
      m = {m, $sformatf(" the first at %0t ps (last dbg_clk_i edge %0t ps) from %02b to %02b",
                        env.edge_vif.apb_first_t, env.edge_vif.apb_first_edge,
                        env.edge_vif.apb_first_from, env.edge_vif.apb_first_to)};
      $display("%s", m);
    end
    if (env.edge_vif.ctrl_bad != 0 || env.edge_vif.apb_bad != 0) edge_runs++;
    env.edge_vif.ctrl_bad = 0;
    env.edge_vif.apb_bad = 0;
  endfunction

  // One run: the reset at phase_ps after the swept transfer's setup edge.
  task run_one(input int unsigned r, input longint unsigned phase_ps);
    int unsigned kind;
    logic [31:0] old_v;
    logic [31:0] new_v;
    logic [31:0] v;
    logic [31:0] st;
    logic [31:0] dpc;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] unused;
    bit err;
    bit aborted;
    bit was_under_way;
    longint unsigned t_done;
    longint unsigned t_reset;
    longint unsigned retired0;
    string what;
    string access;
    string ended;
    kind = r % 3;
    old_v = {16'hA5C3, 16'(r)};
    new_v = ~old_v;
    case (kind)
      KindGpr: access = "GPR write";
      KindMem: access = "TCM write";
      default: access = "breakpoint address write";
    endcase
    what = $sformatf("run %0d (%s reset %0d ps after the setup edge of a %s)", r, domain, phase_ps,
                     access);

    // The core halted in the program's loop; breakpoints armed; the old value in place.
    halt({what, ": halt in the loop"}, dpc);
    if (kind == KindBp) begin
      // the swept write moves an armed breakpoint while the core runs in the loop
      set_break(0, never, 1'b1);
      mem_write(go_addr, 1);
      resume();
      round_trip({what, ": round trip before the reset"});
      set_break(1, bp_a, 1'b1);
      addr = A_BP_ADDR0;
      data = bp_b;
    end else begin
      set_break(0, bp_a, 1'b1);
      set_break(1, bp_b, 1'b1);
      if (kind == KindGpr) begin
        reg_write("s7 (old value)", SpGpr, Gpr, old_v);
        od_model_set_reg(Gpr, old_v);
        reg_check("s7 (old value) read back", SpGpr, Gpr, old_v);
        addr = A_ACMD;
        data = AcmdWrite | {12'h000, 4'(SpGpr), 16'(Gpr)};
      end else begin
        mem_write(word_addr, old_v);
        mem_read(word_addr, v);
        check("xr_word (old value) read back", v, old_v);
        wr(A_AADDR, word_addr);
        addr = A_ACMD;
        data = AcmdWrite | {12'h000, 4'(SpMem), 16'h0000};
      end
      wr(A_ADATA, new_v);
    end

    // The swept transfer: its setup phase starts at the next debug clock edge.
    retired0 = env.mon.retired;
    @(env.apb.vif.cb);
    env.reset_time_ps = $time + dbg_period_ps + phase_ps;
    env.core_reset_fetch_off = 1'b0;
    if (core_domain) env.core_reset_req = 1'b1;
    else env.dbg_reset_req = 1'b1;
    env.apb.write(addr, data, err);
    aborted = env.apb.aborted;
    t_done = $time;
    if (core_domain) wait (!env.core_reset_req);
    else wait (!env.dbg_reset_req);
    t_reset = env.reset_asserted_ps;
    repeat (SettleCycles) @(env.apb.vif.cb);
    runs++;
    // Under way: the reset fell before the edge at which the transfer ended, or ended it.
    was_under_way = aborted || t_reset < t_done;
    if (was_under_way) under_way++;
    ended = "";
    if (aborted) ended = " (ended by the master's reset)";
    $display("[dbg_check %s] %s: reset at %0t ps, transfer ended at %0t ps, PSLVERR %0b%s", name,
             what, t_reset, t_done, err, ended);
    checks++;
    if (!was_under_way && err) fail($sformatf("%s: PSLVERR on a transfer before the reset", what));
    checks++;
    if (was_under_way && !core_domain && !aborted) begin
      fail($sformatf("%s: the transfer under way at the debug reset was not ended by it", what));
    end

    // The core's state after the reset.
    if (core_domain) begin
      wait_halt({what, ": halt out of the core reset"}, CauseReset, 0, dpc);
      check({what, ": DBG_DPC the boot address"}, dpc, BootAddr);
      rd(A_COUNT, v);
      check({what, ": DBG_COUNT (the halt out of reset)"}, v, 32'h1);
    end else if (kind == KindBp) begin
      rd(A_STATUS, st);
      check({what, ": DBG_STATUS.HALTED (the core runs on)"}, 32'(st[0]), 32'h0);
      repeat (SettleCycles) @(env.apb.vif.cb);
      check_true({what, ": the core runs on after the debug reset"},
                 env.mon.retired > retired0 + 64'(SettleCycles));
    end else begin
      rd(A_STATUS, st);
      check({what, ": DBG_STATUS.HALTED (a halted core stays halted)"}, 32'(st[0]), 32'h1);
      rd(A_COUNT, v);
      check({what, ": DBG_COUNT (restarted, the core already halted)"}, v, 32'h0);
      check({what, ": instructions retired after the halt"}, 32'(env.mon.retired - retired0), 0);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      rd(A_BP_ADDR0 + 16'(8 * k), v);
      check($sformatf("%s: BP_ADDR[%0d] after the reset", what, k), v, 32'h0);
      rd(A_BP_ADDR0 + 16'(8 * k + 4), v);
      check($sformatf("%s: BP_CTRL[%0d] after the reset", what, k), v, 32'h0);
    end

    // The word: old or new, new when the write completed without PSLVERR.
    if (kind != KindBp) begin
      if (kind == KindGpr) reg_read(SpGpr, Gpr, v);
      else mem_read(word_addr, v);
      checks++;
      if (v !== old_v && v !== new_v) begin
        fail($sformatf(
             "%s: the word reads %08x, neither the old %08x nor the new %08x", what, v, old_v, new_v
             ));
      end
      checks++;
      if (!err && v !== new_v) begin
        fail($sformatf(
             "%s: the write ended without PSLVERR, the word reads %08x, not %08x", what, v, new_v));
      end
      if (v === new_v) new_seen++;
      if (kind == KindGpr) od_model_set_reg(Gpr, v);
      else od_model_write_mem(word_addr, v);
    end
    clear_err();

    // On: no breakpoint halts the program after the reset.
    if (core_domain) begin
      resume();
      round_trip({what, ": restart to the loop"});
    end
    if (core_domain || kind == KindBp) halt({what, ": halt in the loop after the reset"}, dpc);
    mem_write(go_addr, 1);
    resume();
    round_trip({what, ": round trip through xr_bp_b after the reset"});
    edge_check(what);
  endtask

  virtual task body();
    logic [31:0] dpc;
    longint unsigned t1;
    int unsigned r;
    if (domain != "dbg" && domain != "core") begin
      fail($sformatf("+xreset_domain=%s: dbg or core", domain));
      return;
    end
    if (step_ps == 0 || to_ps < from_ps) begin
      fail("+xreset_from_ps, +xreset_to_ps, +xreset_step_ps: an empty sweep");
      return;
    end
    go_addr = sym("dbgc_go");
    wait_at = sym("dbgc_wait_1");
    bp_a = sym("xr_bp_a");
    bp_b = sym("xr_bp_b");
    never = sym("xr_never");
    word_addr = sym("xr_word");
    done_addr = sym("xr_done");
    @(env.apb.vif.cb);
    t1 = $time;
    @(env.apb.vif.cb);
    dbg_period_ps = $time - t1;
    // the monitor judges the sweep only (the values settle from the initial state at time 0)
    env.edge_vif.ctrl_bad = 0;
    env.edge_vif.apb_bad = 0;
    wait_model_pc("the program's loop", wait_at, 8);
    if (core_domain) begin
      ctrl_keep = CtrlHaltOnReset;
      ctrl(32'h0);
    end
    r = 0;
    for (longint unsigned p = from_ps; p <= to_ps && !env.sb.failed; p += step_ps) begin
      run_one(r, p);
      r++;
    end
    $display(
        "[dbg_check %s] %s resets: %0d runs, %0d with the transfer under way, new value in %0d",
        name, domain, runs, under_way, new_seen);
    checks++;
    if (under_way == 0) fail("no reset fell while its transfer was under way");
    checks++;
    if (edge_runs != 0) begin
      fail($sformatf(
           "%0d of %0d runs with a crossing output changed off its clock edge", edge_runs, runs));
    end
    // the end: the program passes
    halt("the end", dpc);
    ctrl_keep = '0;
    ctrl(32'h0);
    mem_write(done_addr, 1);
    mem_write(go_addr, 1);
    resume();
  endtask
endclass
