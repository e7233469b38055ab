// od_dbg_check_base: register map and helpers of the top-level debug-unit checks
// (od_dbg_check_sequence), on the APB agent, written from the debug-unit chapter.
//
// Every check compares a value read through the debug port with the value the specification
// or the program under test gives (the program's constants, read from its image in the
// reference model's memory, or the reference model's next pc); each mismatch is printed and
// counted, and the first one fails the scoreboard (which ends the test). The program
// synchronizes with the debugger at polling loops: sync(n) waits until the reference model's
// pc is in the loop at symbol dbgc_wait_<n> (the program has reached it), halts the core by
// request there, and writes n into the program's word dbgc_go (told to the model), which lets
// the program leave the loop after the next resume.
class od_dbg_check_base;
  // Register offsets (debug-unit chapter, "Registers").
  localparam logic [15:0] A_ID = 16'h000;
  localparam logic [15:0] A_CTRL = 16'h004;
  localparam logic [15:0] A_STATUS = 16'h008;
  localparam logic [15:0] A_DPC = 16'h00C;
  localparam logic [15:0] A_ACMD = 16'h010;
  localparam logic [15:0] A_AADDR = 16'h014;
  localparam logic [15:0] A_ADATA = 16'h018;
  localparam logic [15:0] A_COUNT = 16'h01C;
  localparam logic [15:0] A_BP_ADDR0 = 16'h020;  // BP_ADDR[k] at + 8k, BP_CTRL[k] at + 8k + 4
  localparam logic [15:0] A_WP_ADDR0 = 16'h040;  // WP_ADDR[k] at + 8k, WP_CTRL[k] at + 8k + 4
  localparam logic [15:0] A_LB_INDEX = 16'h060;
  localparam logic [15:0] A_PROGBUF = 16'h070;
  localparam logic [15:0] A_WP_MASK0 = 16'h080;  // WP_MASK[k] at + 4k
  // DBG_CTRL bits
  localparam logic [31:0] CtrlHalt = 32'h01;
  localparam logic [31:0] CtrlResume = 32'h02;
  localparam logic [31:0] CtrlStep = 32'h04;
  localparam logic [31:0] CtrlEbreakHalt = 32'h08;
  localparam logic [31:0] CtrlHaltOnReset = 32'h10;
  // DBG_STATUS fields
  localparam logic [31:0] StatusErr = 32'h200;
  // DBG_ACMD spaces and the WRITE bit
  localparam int unsigned SpGpr = 0;
  localparam int unsigned SpFpr = 1;
  localparam int unsigned SpCsr = 2;
  localparam int unsigned SpMem = 3;
  localparam int unsigned SpAccLo = 4;
  localparam int unsigned SpAccHi = 5;
  localparam int unsigned SpPtrP = 6;  // 6 p, 7 m, 8 b, 9 l, 10 mode
  localparam int unsigned SpProg = 12;
  localparam logic [31:0] AcmdWrite = 32'h0100_0000;
  // DBG_STATUS causes
  localparam int unsigned CauseNone = 0;
  localparam int unsigned CauseRequest = 1;
  localparam int unsigned CauseStep = 2;
  localparam int unsigned CauseBreakpoint = 3;
  localparam int unsigned CauseWatchpoint = 4;
  localparam int unsigned CauseEbreak = 5;
  localparam int unsigned CauseReset = 6;
  localparam int unsigned HaltPolls = 4000;  // DBG_STATUS reads before "no halt"
  localparam int unsigned SyncCycles = 400_000;  // core cycles to reach a polling loop
  localparam int unsigned AccessBound = 2000;  // debug cycles of a DBG_ACMD access (timeout 1024)

  od_env env;
  string name;
  int unsigned checks;
  int unsigned mismatches;
  logic [31:0] ctrl_keep;  // DBG_CTRL setting bits (EBREAK_HALT, HALT_ON_RESET) of every write
  int unsigned go_addr;
  bit verbose;  // +dbg_check_verbose: every DBG_ACMD access is printed

  function new(od_env env, string name);
    this.env = env;
    this.name = name;
    checks = 0;
    mismatches = 0;
    ctrl_keep = '0;
    go_addr = 0;
    verbose = $test$plusargs("dbg_check_verbose");
  endfunction

  // ------------------------------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------------------------------
  function void fail(string msg);
    mismatches++;
    $display("[dbg_check %s] MISMATCH: %s", name, msg);
    if (!env.sb.failed) env.sb.fail({"debug check ", name, ": ", msg});
  endfunction

  function void check(string what, logic [31:0] got, logic [31:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: %08x, expected %08x", what, got, want));
  endfunction

  function void check_true(string what, bit cond);
    checks++;
    if (!cond) fail(what);
  endfunction

  function int unsigned sym(string s);
    int unsigned a;
    if (od_model_elf_symbol(s, a) == 0) begin
      fail($sformatf("the program has no symbol %s", s));
      return 0;
    end
    return a;
  endfunction

  // A word of the program's image (its constants), from the reference model's memory.
  function logic [31:0] word(int unsigned addr);
    return od_model_read_mem(addr);
  endfunction

  // ------------------------------------------------------------------------------------------
  // APB transfers
  // ------------------------------------------------------------------------------------------
  task wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    env.apb.write(addr, data, err);
    checks++;
    if (err != expect_err) begin
      fail($sformatf("write %03x = %08x: PSLVERR %0b, expected %0b", addr, data, err, expect_err));
    end
  endtask

  task rd(input logic [15:0] addr, output logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    env.apb.read(addr, data, err);
    checks++;
    if (err != expect_err) begin
      fail($sformatf("read %03x: PSLVERR %0b, expected %0b", addr, err, expect_err));
    end
  endtask

  // An APB write that must complete within AccessBound debug cycles (a hung access fails the
  // test instead of waiting for the watchdog).
  task write_bounded(input logic [15:0] addr, input logic [31:0] data, output bit err);
    bit done;
    done = 1'b0;
    err = 1'b1;
    fork
      begin
        env.apb.write(addr, data, err);
        done = 1'b1;
      end
    join_none
    for (int unsigned n = 0; n < AccessBound && !done; n++) @(env.apb.vif.cb);
    checks++;
    if (!done) begin
      fail($sformatf("write %03x = %08x: no PREADY within %0d debug cycles", addr, data, AccessBound
           ));
      wait (0);
    end
  endtask

  task ctrl(input logic [31:0] bits, input bit expect_err = 1'b0);
    wr(A_CTRL, bits | ctrl_keep, expect_err);
  endtask

  task clear_err();
    wr(A_STATUS, StatusErr);
  endtask

  // DBG_ACMD access of space/num; with we the data comes from din. dout is DBG_ADATA after it.
  task acmd(input int unsigned space, input int unsigned num, input bit we, input logic [31:0] din,
            output logic [31:0] dout, output bit err);
    if (we) wr(A_ADATA, din);
    if (verbose) begin
      $display("[dbg_check %s] %0t: DBG_ACMD space %0d number %0d write %0b data %08x", name,
               $time, space, num, we, din);
    end
    write_bounded(A_ACMD, (we ? AcmdWrite : 32'h0) | {12'h000, 4'(space), 16'(num)}, err);
    rd(A_ADATA, dout);
    if (verbose) $display("[dbg_check %s] %0t: PSLVERR %0b DBG_ADATA %08x", name, $time, err, dout);
  endtask

  // A register read that must succeed and return want.
  task reg_check(input string what, input int unsigned space, input int unsigned num,
                 input logic [31:0] want);
    logic [31:0] v;
    bit err;
    acmd(space, num, 1'b0, '0, v, err);
    checks++;
    if (err) fail($sformatf("%s: read refused", what));
    else check(what, v, want);
  endtask

  // A register write that must succeed.
  task reg_write(input string what, input int unsigned space, input int unsigned num,
                 input logic [31:0] v);
    logic [31:0] unused;
    bit err;
    acmd(space, num, 1'b1, v, unused, err);
    checks++;
    if (err) fail($sformatf("%s: write refused", what));
  endtask

  task reg_read(input int unsigned space, input int unsigned num, output logic [31:0] v);
    bit err;
    acmd(space, num, 1'b0, '0, v, err);
    checks++;
    if (err) fail($sformatf("space %0d register %0d: read refused", space, num));
  endtask

  // The program buffer: instr with (we) rs1 = din; dout is DBG_ADATA afterwards.
  task progbuf(input logic [31:0] instr, input bit we, input logic [31:0] din,
               output logic [31:0] dout, output bit err);
    if (verbose) $display("[dbg_check %s] DBG_PROGBUF %08x", name, instr);
    wr(A_PROGBUF, instr);
    acmd(SpProg, 0, we, din, dout, err);
  endtask

  // Debugger memory word access (space 3); a write is told to the reference model.
  task mem_write(input logic [31:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    wr(A_AADDR, addr);
    acmd(SpMem, 0, 1'b1, data, unused, err);
    checks++;
    if (err) fail($sformatf("memory write %08x refused", addr));
    od_model_write_mem(addr, data);
  endtask

  // Debugger CSR write (space 2) that must succeed; it is told to the reference model, which
  // applies the CSR's write rules.
  task csr_write(input string what, input int unsigned num, input logic [31:0] v);
    reg_write(what, SpCsr, num, v);
    checks++;
    if (od_model_write_csr(num, v) == 0) fail($sformatf("%s: the model has no writable CSR", what));
  endtask

  task mem_read(input logic [31:0] addr, output logic [31:0] data);
    bit err;
    wr(A_AADDR, addr);
    acmd(SpMem, 0, 1'b0, '0, data, err);
    checks++;
    if (err) fail($sformatf("memory read %08x refused", addr));
  endtask

  // Watchpoint k: address, mask (1: bit not compared), kind [0] loads, [1] stores; 0 disables.
  task set_watch(input int unsigned k, input logic [31:0] addr, input logic [31:0] mask,
                 input logic [1:0] kind);
    wr(A_WP_ADDR0 + 16'(8 * k), addr);
    wr(A_WP_MASK0 + 16'(4 * k), mask);
    wr(A_WP_ADDR0 + 16'(8 * k + 4), {29'b0, kind, (kind != 2'b00)});
  endtask

  task set_break(input int unsigned k, input logic [31:0] addr, input bit en);
    wr(A_BP_ADDR0 + 16'(8 * k), addr);
    wr(A_BP_ADDR0 + 16'(8 * k + 4), {31'b0, en});
  endtask

  // ------------------------------------------------------------------------------------------
  // Run control
  // ------------------------------------------------------------------------------------------
  // Polls DBG_STATUS until HALTED; returns the status (0 when the core did not halt).
  task poll_halted(output logic [31:0] st);
    int unsigned n;
    bit err;
    n = 0;
    do begin
      env.apb.read(A_STATUS, st, err);
      n++;
    end while (!st[0] && n < HaltPolls && !env.sb.failed);
    if (!st[0]) st = '0;
  endtask

  // Waits for a halt with the given cause and index; dpc is DBG_DPC. With model_pc, DBG_DPC
  // must be the reference model's next pc (every older instruction retired, none younger).
  task wait_halt(input string what, input int unsigned cause, input int unsigned index,
                 output logic [31:0] dpc, input bit model_pc = 1'b1);
    logic [31:0] st;
    dpc = '0;
    poll_halted(st);
    checks++;
    if (!st[0]) begin
      fail($sformatf("%s: no halt", what));
      return;
    end
    check({what, ": DBG_STATUS.CAUSE"}, 32'(st[3:1]), 32'(cause));
    check({what, ": DBG_STATUS.INDEX"}, 32'(st[5:4]), 32'(index));
    rd(A_DPC, dpc);
    if (model_pc) check({what, ": DBG_DPC against the model's next pc"}, dpc, od_model_get_pc());
  endtask

  task halt(input string what, output logic [31:0] dpc);
    ctrl(CtrlHalt);
    wait_halt(what, CauseRequest, 0, dpc);
  endtask

  task resume();
    ctrl(CtrlResume);
  endtask

  // One single step: exactly one instruction retires, then the halt with cause step at the
  // model's next pc.
  task step(input string what, output logic [31:0] dpc);
    longint unsigned r0;
    r0 = env.mon.retired;
    ctrl(CtrlResume | CtrlStep);
    wait_halt(what, CauseStep, 0, dpc);
    check({what, ": instructions retired by the step"}, 32'(env.mon.retired - r0), 32'd1);
  endtask

  // Waits until the reference model's pc lies in [lo, lo + bytes).
  task wait_model_pc(input string what, input int unsigned lo, input int unsigned bytes);
    int unsigned n;
    n = 0;
    while (od_model_get_pc() - lo >= bytes && n < SyncCycles && !env.sb.failed) begin
      @(posedge env.axi_mst.vif.clk_i);
      n++;
    end
    checks++;
    if (n >= SyncCycles) fail($sformatf("%s: the program did not reach %08x", what, lo));
  endtask

  // Meets the program at its polling loop dbgc_wait_<n>: halted there, dbgc_go = n written.
  task sync(input int unsigned n);
    logic [31:0] dpc;
    int unsigned at;
    string what;
    what = $sformatf("sync %0d", n);
    if (go_addr == 0) go_addr = sym("dbgc_go");
    at = sym($sformatf("dbgc_wait_%0d", n));
    wait_model_pc(what, at, 8);
    halt(what, dpc);
    checks++;
    if (dpc - at >= 8) begin
      fail($sformatf("%s: halted at %08x, outside the loop at %08x", what, dpc, at));
    end
    mem_write(go_addr, n);
  endtask

  // The scenario; returns when the debugger's part is done (the program then runs to its end).
  virtual task body();
  endtask

  task run();
    body();
    $display("[dbg_check %s] %0d checks, %0d mismatches", name, checks, mismatches);
  endtask
endclass
