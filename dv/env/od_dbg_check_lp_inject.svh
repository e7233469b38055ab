// od_dbg_check_lp_inject: injected writes of the loop registers and other CSRs that refetch
// into a running hardware loop, on dbg_lp_inject.S (+dbg_check=lp_inject), from the debug-unit
// chapter ("Instruction injection": a retired injected instruction's CSR writes are those of
// the instruction in a program, loop and loop-buffer CSRs among the writes that refetch; no
// hardware-loop step) and the registers chapter (LPSTARTk and LPENDk [31:1], LPCOUNTk [31:0],
// LBCTL, mtvec, pmpaddr0, BUSTO). Once the reference model's pc is in the loop body and the
// loop has run LoopCycles more cycles, the debugger halts the core (DBG_DPC the model's next
// pc), reads LPSTART0, LPEND0 (the program's labels) and LPCOUNT0 (the model's count, inside
// the loop's range), then writes through DBG_ACMD space 2 with WRITE and reads back each loop
// register: LPSTART1, LPEND1 (the program's LP1_START, LP1_END), LPCOUNT1 (5, then 0),
// LPSTART0 and LPEND0 (another address, then their own again), LPCOUNT0 (3); then LBCTL
// (LOCK and NOFILL, then 0), mscratch (the program's MSCRATCH, kept), mtvec, pmpaddr0 and BUSTO
// (another value, then their own). Every write is told to the model. s2 (the program's
// iteration count) is written 0 and the core resumed; the program checks that the loop ends
// after three more loop ends.
class od_dbg_check_lp_inject extends od_dbg_check_base;
  // CSR numbers (registers chapter)
  localparam int unsigned CsrLpStart0 = 32'h804;
  localparam int unsigned CsrLpEnd0 = 32'h805;
  localparam int unsigned CsrLpCount0 = 32'h806;
  localparam int unsigned CsrLpStart1 = 32'h808;
  localparam int unsigned CsrLpEnd1 = 32'h809;
  localparam int unsigned CsrLpCount1 = 32'h80A;
  localparam int unsigned CsrLbctl = 32'h80C;
  localparam int unsigned CsrMscratch = 32'h340;
  localparam int unsigned CsrMtvec = 32'h305;
  localparam int unsigned CsrPmpaddr0 = 32'h3B0;
  localparam int unsigned CsrBusto = 32'h7C4;
  // LOCK [0], NOFILL [2]; LOCKED [23:16] reads 0 (the program locks no line, none is filled
  // while halted)
  localparam logic [31:0] LbctlLockNofill = 32'h0000_0005;
  // the program's constants (dbg_lp_inject.S)
  localparam logic [31:0] LpCount = 32'd400_000;
  localparam logic [31:0] Lp1Start = 32'h8000_0040;
  localparam logic [31:0] Lp1End = 32'h8000_0080;
  localparam logic [31:0] Mscratch = 32'h5A5A_C3C3;
  localparam int unsigned RegS2 = 18;
  localparam int unsigned BodyBytes = 36;  // nine 32-bit instructions
  localparam int unsigned LoopCycles = 3000;

  function new(od_env env);
    super.new(env, "lp_inject");
  endfunction

  // A write told to the model, then read back: want.
  task write_check(input string what, input int unsigned num, input logic [31:0] v,
                   input logic [31:0] want);
    csr_write(what, num, v);
    reg_check({what, " read back"}, SpCsr, num, want);
  endtask

  // Another value, read back, then the CSR's own value again, read back.
  task write_restore(input string what, input int unsigned num, input logic [31:0] v);
    logic [31:0] own;
    reg_read(SpCsr, num, own);
    write_check(what, num, v, v);
    write_check({what, " restored"}, num, own, own);
  endtask

  virtual task body();
    logic [31:0] dpc;
    logic [31:0] v;
    int unsigned lp_body;
    int unsigned lp_last;
    lp_body = sym("lp_body");
    lp_last = sym("lp_last");

    wait_model_pc("loop running", lp_body, BodyBytes);
    repeat (LoopCycles) @(posedge env.axi_mst.vif.clk_i);
    halt("halt in the loop", dpc);
    checks++;
    if (dpc - lp_body >= BodyBytes) begin
      fail($sformatf("halted at %08x, outside the loop body at %08x", dpc, lp_body));
    end
    reg_check("LPSTART0 at the halt", SpCsr, CsrLpStart0, lp_body);
    reg_check("LPEND0 at the halt", SpCsr, CsrLpEnd0, lp_last);
    reg_read(SpCsr, CsrLpCount0, v);
    check("LPCOUNT0 at the halt against the model", v, od_model_get_csr(CsrLpCount0));
    check_true($sformatf("LPCOUNT0 at the halt (%0d) inside 1 .. %0d", v, LpCount),
               v >= 1 && v <= LpCount);

    // loop 1 (inactive): start and end kept, count 5 and then 0 again
    write_check("LPSTART1", CsrLpStart1, Lp1Start, Lp1Start);
    write_check("LPEND1", CsrLpEnd1, Lp1End, Lp1End);
    write_check("LPCOUNT1 = 5", CsrLpCount1, 32'd5, 32'd5);
    write_check("LPCOUNT1 = 0", CsrLpCount1, 32'd0, 32'd0);
    // loop 0 (running): start and end moved and put back, the count set to 3
    write_restore("LPSTART0", CsrLpStart0, lp_body + 4);
    write_restore("LPEND0", CsrLpEnd0, lp_last - 4);
    write_check("LPCOUNT0 = 3", CsrLpCount0, 32'd3, 32'd3);

    // the other CSRs that refetch or that a debugger writes
    write_check("LBCTL LOCK NOFILL", CsrLbctl, LbctlLockNofill, LbctlLockNofill);
    write_check("LBCTL = 0", CsrLbctl, 32'h0, 32'h0);
    write_check("mscratch", CsrMscratch, Mscratch, Mscratch);
    write_restore("mtvec", CsrMtvec, 32'h8000_0201);
    write_restore("pmpaddr0", CsrPmpaddr0, 32'h2000_1234);
    write_restore("BUSTO", CsrBusto, 32'h0000_0200);
    reg_check("LPCOUNT0 after the other writes", SpCsr, CsrLpCount0, 32'd3);

    reg_write("s2 = 0", SpGpr, RegS2, 32'h0);
    od_model_set_reg(RegS2, 32'h0);
    rd(A_DPC, v);
    check("DBG_DPC unchanged by the accesses", v, dpc);
    rd(A_STATUS, v);
    check("DBG_STATUS.ERR after the accesses", v & StatusErr, 32'h0);
    resume();
  endtask
endclass
