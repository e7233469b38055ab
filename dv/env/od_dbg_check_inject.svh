// od_dbg_check_inject: the counter and exception rules of instruction injection on
// dbg_inject.S (+dbg_check=inject), from the debug-unit chapter ("Instruction injection",
// register map version 3): minstret and every event counter keep their values from the halt
// to the resume, except where an injected CSR write sets one; mcycle counts the halted cycles;
// an injected instruction that raises an exception takes no trap (mepc, mcause, mtval,
// mstatus unchanged), writes nothing (no register, no DBG_ADATA, no memory), leaves the core
// halted at its pc, ends with PSLVERR and sets DBG_STATUS.ERR, INJ_EXC and INJ_CODE (the
// exception code of the programmer's model's trap-cause table) until a DBG_STATUS write with
// bit 9; a DBG_STATUS write without bit 9, a later access that succeeds, and a later
// exception (which replaces INJ_CODE) behave as the chapter says. JAL's link is DBG_DPC + 4.
class od_dbg_check_inject extends od_dbg_check_base;
  localparam logic [31:0] DivX1X1X24 = 32'h0380_C0B3;  // DIV x1, x1, x24 (x24 = 7)
  localparam logic [31:0] LwX1X1 = 32'h0000_A083;  // LW x1, 0(x1)
  localparam logic [31:0] LwX25X1 = 32'h0000_AC83;  // LW x25, 0(x1)
  localparam logic [31:0] SwX24X1 = 32'h0180_A023;  // SW x24, 0(x1)
  localparam logic [31:0] BeqTaken = 32'h0000_0463;  // BEQ x0, x0, +8
  localparam logic [31:0] JalX1 = 32'h0100_00EF;  // JAL x1, +16
  localparam logic [31:0] FenceI = 32'h0000_100F;
  localparam logic [31:0] Ecall = 32'h0000_0073;
  localparam logic [31:0] Ebreak = 32'h0010_0073;
  localparam logic [31:0] Mret = 32'h3020_0073;
  localparam logic [31:0] Illegal16 = 32'h0000_0000;  // the 16-bit all-zero encoding
  localparam logic [31:0] Wfi = 32'h1050_0073;
  // exception codes (programmer's model, trap causes)
  localparam int unsigned ExcIllegal = 2;
  localparam int unsigned ExcBreakpoint = 3;
  localparam int unsigned ExcLoadMisaligned = 4;
  localparam int unsigned ExcLoadAccess = 5;
  localparam int unsigned ExcStoreMisaligned = 6;
  localparam int unsigned ExcEcallU = 8;
  localparam int unsigned ExcEcallM = 11;
  localparam logic [31:0] NoWindow = 32'hB000_0000;  // AXI: SLVERR (testbench)
  localparam int unsigned NumCounters = 4;  // mhpmcounter3..6, in both configurations
  localparam int unsigned TrapCsr[4] = '{32'h341, 32'h342, 32'h343, 32'h300};  // mepc .. mstatus

  logic [31:0] dpc;

  function new(od_env env);
    super.new(env, "inject");
  endfunction

  function logic [31:0] status_with(int unsigned code);
    return 32'h0000_0003 | StatusErr | 32'h400 | (32'(code) << 16);
  endfunction

  // An injection that must raise exception code: PSLVERR, DBG_ADATA still din (the value
  // written into it before), the core halted at DBG_DPC, DBG_STATUS with INJ_EXC and the code.
  task fault(input string what, input int unsigned space, input int unsigned num,
             input logic [31:0] instr, input bit we, input logic [31:0] din,
             input int unsigned code, input bit clear = 1'b1);
    logic [31:0] v;
    logic [31:0] d;
    bit err;
    wr(A_ADATA, din);
    if (verbose) $display("[dbg_check %s] %s: %08x", name, what, instr);
    if (space == SpProg) wr(A_PROGBUF, instr);
    write_bounded(A_ACMD, (we ? AcmdWrite : 32'h0) | {12'h000, 4'(space), 16'(num)}, err);
    check_true({what, ": no PSLVERR"}, err);
    rd(A_ADATA, v);
    check({what, ": DBG_ADATA not written"}, v, din);
    rd(A_STATUS, v);
    check({what, ": DBG_STATUS (halted, cause request, ERR, INJ_EXC, INJ_CODE)"}, v, status_with(
          code));
    rd(A_DPC, d);
    check({what, ": DBG_DPC"}, d, dpc);
    if (clear) begin
      clear_err();
      rd(A_STATUS, v);
      check({what, ": DBG_STATUS after the write with bit 9"}, v, 32'h3);
    end
  endtask

  task read_counters(output logic [31:0] c[6]);
    reg_read(SpCsr, 32'hB02, c[0]);  // minstret
    reg_read(SpCsr, 32'hB82, c[1]);  // minstreth
    for (int unsigned k = 0; k < NumCounters; k++) reg_read(SpCsr, 32'hB03 + k, c[2+k]);
  endtask

  virtual task body();
    logic [31:0] c0[6];
    logic [31:0] c1[6];
    logic [31:0] v;
    logic [31:0] cyc0;
    logic [31:0] cyc1;
    logic [31:0] trap_csr[4];
    bit err;
    int unsigned csr_tab;
    int unsigned row;
    int unsigned axi;
    csr_tab = sym("inj_csr");
    row = sym("inj_row");
    axi = sym("inj_axi");

    sync(1);
    rd(A_DPC, dpc);
    read_counters(c0);
    reg_read(SpCsr, 32'hB00, cyc0);
    // the trap CSRs as the program read them back
    foreach (trap_csr[k]) begin
      reg_read(SpCsr, TrapCsr[k], trap_csr[k]);
      check($sformatf("trap CSR %0d before the injections", k), trap_csr[k], word(csr_tab + 4 * k));
    end

    // injections that retire
    progbuf(DivX1X1X24, 1'b1, 32'd1000, v, err);
    check_true("DIV: refused", !err);
    check("DIV 1000 / 7", v, 32'd142);
    progbuf(LwX1X1, 1'b1, axi, v, err);
    check_true("LW from AXI: refused", !err);
    check("LW from AXI", v, word(axi));
    progbuf(BeqTaken, 1'b0, 32'h0, v, err);
    check_true("taken BEQ: refused", !err);
    progbuf(JalX1, 1'b0, 32'h0, v, err);
    check_true("JAL: refused", !err);
    check("JAL link", v, dpc + 32'd4);
    progbuf(FenceI, 1'b0, 32'h0, v, err);
    check_true("FENCE.I: refused", !err);
    rd(A_DPC, v);
    check("DBG_DPC after the jumps and FENCE.I", v, dpc);
    rd(A_STATUS, v);
    check("DBG_STATUS after the injections that retire", v, 32'h3);

    // injections that raise exceptions
    fault("absent CSR 0x5C0 read", SpCsr, 32'h5C0, '0, 1'b0, 32'hDEAD_0001, ExcIllegal);
    fault("read-only mvendorid write", SpCsr, 32'hF11, '0, 1'b1, 32'hDEAD_0002, ExcIllegal);
    // a word load across two rows of a DTCM is performed (load-store unit, misaligned loads);
    // a misaligned word load from the ITCM (at the halted pc's word + 2) still faults
    progbuf(LwX1X1, 1'b1, row + 6, v, err);
    check_true("LW across two DTCM rows: refused", !err);
    check("LW across two DTCM rows", v, (word(row + 8) << 16) | (word(row + 4) >> 16));
    fault("LW x25 misaligned in the ITCM", SpProg, 0, LwX25X1, 1'b1, (dpc & ~32'h3) + 32'd2,
          ExcLoadMisaligned, 1'b0);
    // a DBG_STATUS write without bit 9 changes nothing; an access that succeeds leaves
    // INJ_EXC and INJ_CODE; the next exception replaces the code
    wr(A_STATUS, 32'h001F_0400);
    rd(A_STATUS, v);
    check("DBG_STATUS after a write without bit 9", v, status_with(ExcLoadMisaligned));
    reg_check("x25 not written by the faulting load", SpGpr, 25, 32'h0BAD_F00D);
    rd(A_STATUS, v);
    check("DBG_STATUS after an access that succeeds", v, status_with(ExcLoadMisaligned));
    fault("LW from an AXI address without a window", SpProg, 0, LwX1X1, 1'b1, NoWindow,
          ExcLoadAccess);
    fault("ECALL", SpProg, 0, Ecall, 1'b0, 32'hDEAD_0003, ExcEcallM);
    fault("EBREAK", SpProg, 0, Ebreak, 1'b0, 32'hDEAD_0004, ExcBreakpoint);
    fault("MRET", SpProg, 0, Mret, 1'b0, 32'hDEAD_0005, ExcIllegal);
    fault("the 16-bit all-zero encoding", SpProg, 0, Illegal16, 1'b0, 32'hDEAD_0006, ExcIllegal);

    // no trap taken: mepc, mcause, mtval, mstatus as before
    foreach (trap_csr[k]) begin
      reg_read(SpCsr, TrapCsr[k], v);
      check($sformatf("trap CSR %0d after the faulting injections", k), v, trap_csr[k]);
    end
    // minstret and the event counters kept their values over the halt; mcycle counted
    read_counters(c1);
    check("minstret over the halt", c1[0], c0[0]);
    check("minstreth over the halt", c1[1], c0[1]);
    for (int unsigned k = 0; k < NumCounters; k++) begin
      check($sformatf("mhpmcounter%0d over the halt", 3 + k), c1[2+k], c0[2+k]);
    end
    reg_read(SpCsr, 32'hB00, cyc1);
    check_true($sformatf("mcycle did not count the halted cycles (%08x, then %08x)", cyc0, cyc1),
               cyc1 - cyc0 > 32'd100);
    // minstret written: it keeps the value while halted and continues from it
    reg_write("minstret", SpCsr, 32'hB02, 32'h100);
    reg_check("minstret written", SpCsr, 32'hB02, 32'h100);
    rd(A_STATUS, v);
    check("DBG_STATUS after the machine-mode part", v, 32'h3);
    resume();

    // user mode: injections run with the halted program's privilege, but a CSR access is
    // checked at machine privilege (debug-unit chapter): mstatus reads, MPP = U after the
    // program's MRET to user mode
    sync(2);
    rd(A_DPC, dpc);
    acmd(SpCsr, 32'h300, 1'b0, '0, v, err);
    check_true("user mode: mstatus read refused", !err);
    check("user mode: mstatus.MPP", {30'h0, v[12:11]}, 32'h0);
    fault("user mode: ECALL", SpProg, 0, Ecall, 1'b0, 32'hDEAD_0012, ExcEcallU);
    fault("user mode: WFI", SpProg, 0, Wfi, 1'b0, 32'hDEAD_0013, ExcIllegal);
    progbuf(LwX1X1, 1'b1, row, v, err);
    check_true("user mode: LW refused", !err);
    check("user mode: LW", v, word(row));
    // a misaligned store (last: on a design that never answers it, the rest has run)
    fault("SW across two rows", SpProg, 0, SwX24X1, 1'b1, row + 6, ExcStoreMisaligned);
    mem_read(row + 4, v);
    check("the faulting store: memory +4", v, word(row + 4));
    mem_read(row + 8, v);
    check("the faulting store: memory +8", v, word(row + 8));
    rd(A_STATUS, v);
    check("DBG_STATUS at the end", v, 32'h3);
    resume();
  endtask
endclass
