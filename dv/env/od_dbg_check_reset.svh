// od_dbg_check_reset: DBG_CTRL.HALT_ON_RESET on dbg_reset.S (+dbg_check=reset), from the
// debug-unit chapter (DBG_CTRL [4], DBG_COUNT, the HALT_ON_RESET row of the core-side
// integration, the clock-domain crossing and resets) and the timing chapter: the bit is held
// in the debug domain and reset by the debug reset only, takes effect at the core's next
// reset, and then the core halts out of each core reset before its first instruction, cause
// reset, index 0, DBG_DPC the boot address, minstret 0, whatever fetch_enable_i; the halt counts
// once in DBG_COUNT, whose counts restart with the crossing's reset, as the breakpoint,
// watchpoint and EBREAK settings drop; with the bit clear the core runs out of reset. Also
// DBG_DPC writes (bit 0 cleared) and a program part loaded through DBG_ACMD space 3 with
// fetch disabled, which the resume starts. The core resets are the testbench's
// (env.core_reset_req).
class od_dbg_check_reset extends od_dbg_check_base;
  localparam logic [31:0] BootAddr = 32'h8000_0000;  // od_tb_top's boot_addr_i
  localparam int unsigned Words = 4;  // rs_code

  function new(od_env env);
    super.new(env, "reset");
  endfunction

  // The core's reset alone; returns when the crossing is out of reset again (it follows the
  // core reset and leaves it in cycle 2; the debug side's reset synchronizer takes two debug
  // cycles more: 8 debug cycles are enough).
  task core_reset(input bit fetch_off);
    env.core_reset_fetch_off = fetch_off;
    env.core_reset_req = 1'b1;
    wait (!env.core_reset_req);
    repeat (8) @(env.apb.vif.cb);
  endtask

  // The halt out of reset: cause reset at the boot address before any instruction retires,
  // still halted after a wait.
  task halted_out_of_reset(input string what, input longint unsigned retired0);
    logic [31:0] dpc;
    logic [31:0] v;
    wait_halt({what, ": halt out of reset"}, CauseReset, 0, dpc);
    check({what, ": DBG_DPC the boot address"}, dpc, BootAddr);
    check({what, ": instructions retired since the reset"}, 32'(env.mon.retired - retired0), 0);
    rd(A_COUNT, v);
    check({what, ": DBG_COUNT (one halt entry since the crossing's reset)"}, v, 32'h1);
    reg_check({what, ": minstret"}, SpCsr, 32'hB02, 32'h0);
    repeat (100) @(env.apb.vif.cb);
    rd(A_STATUS, v);
    check({what, ": DBG_STATUS after a wait"}, v, 32'h1 | (CauseReset << 1));
    check({what, ": instructions retired after a wait"}, 32'(env.mon.retired - retired0), 0);
    rd(A_CTRL, v);
    check({what, ": DBG_CTRL (HALT_ON_RESET kept, EBREAK_HALT dropped)"}, v, CtrlHaltOnReset);
  endtask

  task halt_at(input int unsigned n, input string what);
    logic [31:0] dpc;
    int unsigned at;
    at = sym($sformatf("dbgc_wait_%0d", n));
    wait_model_pc(what, at, 8);
    halt(what, dpc);
  endtask

  virtual task body();
    logic [31:0] v;
    logic [31:0] dpc;
    longint unsigned r0;
    int unsigned loaded;
    int unsigned code;
    int unsigned want;
    loaded = sym("rs_loaded");
    code = sym("rs_code");
    want = sym("rs_want");

    // run 1: HALT_ON_RESET set while running changes nothing until the next core reset
    sync(1);
    ctrl_keep = CtrlHaltOnReset | CtrlEbreakHalt;
    ctrl(32'h0);
    rd(A_CTRL, v);
    check("DBG_CTRL with HALT_ON_RESET and EBREAK_HALT", v, CtrlHaltOnReset | CtrlEbreakHalt);
    set_break(0, BootAddr + 32'h10, 1'b1);  // never reached in this run (start-up code)
    set_watch(0, 32'h8010_0000, 32'h0, 2'b11);  // tohost, not accessed before the end
    resume();
    halt_at(2, "run 1 at point 2");
    reg_check("run 1: rs_loaded's result", SpGpr, 21, 32'h1);
    ctrl_keep = CtrlHaltOnReset;
    r0 = env.mon.retired;
    core_reset(1'b0);
    halted_out_of_reset("core reset 1", r0);
    rd(A_BP_ADDR0 + 16'h4, v);
    check("core reset 1: BP_CTRL[0] dropped", v, 32'h0);
    rd(A_WP_ADDR0 + 16'h4, v);
    check("core reset 1: WP_CTRL[0] dropped", v, 32'h0);
    // DBG_DPC writes: bit 0 cleared; the boot address again for the model
    wr(A_DPC, BootAddr + 32'h101);
    rd(A_DPC, v);
    check("DBG_DPC written with bit 0 set", v, BootAddr + 32'h100);
    wr(A_DPC, BootAddr);
    rd(A_DPC, v);
    check("DBG_DPC written back", v, BootAddr);
    resume();

    // run 2, then a core reset with fetch_enable_i low
    sync(1);
    resume();
    halt_at(2, "run 2 at point 2");
    reg_check("run 2: rs_loaded's result", SpGpr, 21, 32'h1);
    r0 = env.mon.retired;
    core_reset(1'b1);
    halted_out_of_reset("core reset 2, fetch disabled", r0);
    for (int unsigned k = 0; k < Words; k++) mem_write(loaded + 4 * k, word(code + 4 * k));
    for (int unsigned k = 0; k < Words; k++) begin
      mem_read(loaded + 4 * k, v);
      check($sformatf("loaded word %0d read back", k), v, word(code + 4 * k));
    end
    ctrl_keep = '0;
    ctrl(32'h0);
    rd(A_CTRL, v);
    check("DBG_CTRL with HALT_ON_RESET cleared", v, 32'h0);
    resume();
    rd(A_STATUS, v);
    check("after the resume with fetch disabled: DBG_STATUS (running)", v, 32'h0);

    // run 3: the loaded code; then a core reset with HALT_ON_RESET clear: no halt
    sync(1);
    resume();
    halt_at(2, "run 3 at point 2");
    reg_check("run 3: the loaded code's result", SpGpr, 21, 32'h600D);
    r0 = env.mon.retired;
    core_reset(1'b0);
    for (int k = 0; k < 50; k++) begin
      rd(A_STATUS, v);
      check($sformatf("core reset 3 (HALT_ON_RESET clear): DBG_STATUS poll %0d", k), v, 32'h0);
    end
    check_true("core reset 3: the core did not run", env.mon.retired > r0 + 50);

    // run 4: the reloaded program; the program passes with rs_want = 1
    sync(1);
    resume();
    halt_at(2, "run 4 at point 2");
    reg_check("run 4: rs_loaded's result", SpGpr, 21, 32'h1);
    mem_write(want, 32'h1);
    mem_write(go_addr, 32'd2);
    resume();
  endtask
endclass
