// od_dbg_check_ebreak: the EBREAK halt on dbg_ebreak.S (+dbg_check=ebreak), from the debug-unit
// chapter: with DBG_CTRL.EBREAK_HALT an EBREAK (32-bit or C.EBREAK) halts with cause EBREAK at
// its own pc, never issued, so a resume at its pc halts again; a step executes it (the
// breakpoint exception: the halt with cause step at the handler); without EBREAK_HALT it traps
// as in a program. Expected values: the program's labels eb_1, eb_2, eb_3 and eb_handler, the
// breakpoint exception's mcause 3, and DBG_COUNT's halt entries.
class od_dbg_check_ebreak extends od_dbg_check_base;
  function new(od_env env);
    super.new(env, "ebreak");
  endfunction

  virtual task body();
    logic [31:0] dpc;
    logic [31:0] v;
    logic [31:0] count0;
    int unsigned eb_1;
    int unsigned eb_2;
    int unsigned eb_3;
    eb_1 = sym("eb_1");
    eb_2 = sym("eb_2");
    eb_3 = sym("eb_3");

    sync(1);
    ctrl_keep = CtrlEbreakHalt;
    ctrl(32'h0);
    rd(A_CTRL, v);
    check("DBG_CTRL.EBREAK_HALT read back", v & CtrlEbreakHalt, CtrlEbreakHalt);
    rd(A_COUNT, count0);
    resume();
    wait_halt("EBREAK halt", CauseEbreak, 0, dpc);
    check("EBREAK halt: DBG_DPC at the EBREAK", dpc, eb_1);
    reg_check("EBREAK halt: no trap taken (s9)", SpGpr, 25, 32'h0);
    // a resume at the EBREAK's pc halts there again
    resume();
    wait_halt("EBREAK halt after a resume at its pc", CauseEbreak, 0, dpc);
    check("EBREAK halt again: DBG_DPC", dpc, eb_1);
    rd(A_COUNT, v);
    check("DBG_COUNT halt entries over the two EBREAK halts", 32'(v[15:0] - count0[15:0]), 32'd2);
    // a step executes it: the breakpoint exception, halted at the handler with cause step
    step("step of the EBREAK", dpc);
    check("step of the EBREAK: DBG_DPC at the handler", dpc, sym("eb_handler"));
    reg_check("step of the EBREAK: mcause", SpCsr, 32'h342, 32'd3);
    reg_check("step of the EBREAK: mepc", SpCsr, 32'h341, eb_1);
    // the handler skips it; the C.EBREAK halts
    resume();
    wait_halt("C.EBREAK halt", CauseEbreak, 0, dpc);
    check("C.EBREAK halt: DBG_DPC at the C.EBREAK", dpc, eb_2);
    reg_check("C.EBREAK halt: one trap so far (s9)", SpGpr, 25, 32'h1);
    // EBREAK_HALT off: the C.EBREAK and the EBREAK at eb_3 trap as in a program
    ctrl_keep = '0;
    ctrl(32'h0);
    rd(A_CTRL, v);
    check("DBG_CTRL.EBREAK_HALT cleared", v & CtrlEbreakHalt, 32'h0);
    resume();
    sync(2);
    reg_check("EBREAK_HALT off: traps taken (s9)", SpGpr, 25, 32'h3);
    // the handler has moved mepc past the EBREAK before its MRET
    reg_check("EBREAK_HALT off: mepc of the last trap", SpCsr, 32'h341, eb_3 + 4);
    reg_check("EBREAK_HALT off: mcause", SpCsr, 32'h342, 32'd3);
    resume();
  endtask
endclass
