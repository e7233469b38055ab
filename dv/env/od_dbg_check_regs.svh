// od_dbg_check_regs: register access through every DBG_ACMD space on dbg_regs.S
// (+dbg_check=regs), from the debug-unit chapter ("Registers", DBG_ACMD spaces 0, 1, 2, 4 to
// 10 and 12, and "Instruction injection"). Expected values are the program's constants
// (rg_gpr, rg_fpr, rg_acc, rg_ptr, rg_csr, rg_new) and the rules of the chapter: space 5 reads
// the guard bits zero-extended, ACC.WLO makes the accumulator sext40(data), PMODE writes the
// value 3 as 0 (DSP-extension chapter), an injected instruction's integer result goes to
// DBG_ADATA and not to its rd, an instruction without an integer destination leaves DBG_ADATA
// unchanged. Writes are read back, told to the reference model and checked by the program
// after the resume; the accumulator, mscratch and DSPFLAGS writes, which the model cannot be
// told, are read back and restored (the program checks the restored CSRs).
class od_dbg_check_regs extends od_dbg_check_base;
  // program-buffer encodings
  localparam logic [31:0] LwX1X9_8 = 32'h0084_A083;  // LW x1, 8(x9)
  localparam logic [31:0] CLwX10X9_4 = 32'h0000_40C8;  // C.LW x10, 4(x9)
  localparam logic [31:0] FaddF5F1F2 = 32'h0020_F2D3;  // FADD.S f5, f1, f2 (rm = dynamic)
  localparam logic [31:0] SwX10X1 = 32'h00A0_A023;  // SW x10, 0(x1)

  function new(od_env env);
    super.new(env, "regs");
  endfunction

  virtual task body();
    int unsigned g;
    int unsigned f;
    int unsigned a;
    int unsigned p;
    int unsigned c;
    int unsigned n;
    int unsigned st;
    logic [31:0] v;
    logic [31:0] dpc;
    logic [31:0] dpc_after;
    bit err;
    g = sym("rg_gpr");
    f = sym("rg_fpr");
    a = sym("rg_acc");
    p = sym("rg_ptr");
    c = sym("rg_csr");
    n = sym("rg_new");
    st = sym("rg_store");

    sync(1);
    rd(A_DPC, dpc);
    // space 0: x0 reads 0, x8..x31 the program's constants
    reg_check("x0", SpGpr, 0, 32'h0);
    for (int unsigned r = 8; r < 32; r++) begin
      reg_check($sformatf("x%0d", r), SpGpr, r, word(g + 4 * (r - 8)));
    end
    // space 1: f0..f31
    for (int unsigned r = 0; r < 32; r++) begin
      reg_check($sformatf("f%0d", r), SpFpr, r, word(f + 4 * r));
    end
    // spaces 4 and 5: [31:0] and the guard bits [39:32] zero-extended
    for (int unsigned k = 0; k < 4; k++) begin
      reg_check($sformatf("a%0d[31:0]", k), SpAccLo, k, word(a + 8 * k));
      reg_check($sformatf("a%0d[39:32]", k), SpAccHi, k, word(a + 8 * k + 4) & 32'hFF);
    end
    // spaces 6 to 10: p, m, b, l, mode of p0..p7
    for (int unsigned k = 0; k < 8; k++) begin
      for (int unsigned fld = 0; fld < 5; fld++) begin
        reg_check($sformatf("p%0d field %0d", k, fld), SpPtrP + fld, k, word(p + 20 * k + 4 * fld));
      end
    end
    // space 2: the flags through DSPFLAGS, mscratch
    reg_check("DSPFLAGS", SpCsr, 32'h801, word(c));
    reg_check("mscratch", SpCsr, 32'h340, word(c + 4));
    // space 12 with its own operands: LW x1, 8(x9) (x9 = rg_fpr): f2's constant into
    // DBG_ADATA; C.LW x10, 4(x9): f1's constant, x10 unchanged
    progbuf(LwX1X9_8, 1'b0, 32'h0, v, err);
    check_true("program buffer LW: refused", !err);
    check("program buffer LW: DBG_ADATA", v, word(f + 8));
    progbuf(CLwX10X9_4, 1'b0, 32'h0, v, err);
    check_true("program buffer C.LW: refused", !err);
    check("program buffer C.LW: DBG_ADATA", v, word(f + 4));
    reg_check("program buffer C.LW: x10 not written", SpGpr, 10, word(g + 8));
    // FADD.S f5 = f1 + f2 = 1.5 + 2.25: no integer destination, DBG_ADATA keeps its value
    wr(A_ADATA, 32'h1234_5678);
    progbuf(FaddF5F1F2, 1'b0, 32'h0, v, err);
    check_true("program buffer FADD.S: refused", !err);
    check("program buffer FADD.S: DBG_ADATA unchanged", v, 32'h1234_5678);
    reg_check("program buffer FADD.S: f5", SpFpr, 5, 32'h4070_0000);
    od_model_set_freg(5, 32'h4070_0000);
    // SW x10, 0(x1) with rs1 = DBG_ADATA = rg_store: x10's constant in memory
    progbuf(SwX10X1, 1'b1, st, v, err);
    check_true("program buffer SW: refused", !err);
    mem_read(st, v);
    check("program buffer SW: memory", v, word(g + 8));
    od_model_write_mem(st, word(g + 8));

    // writes, read back, told to the model
    reg_write("x20", SpGpr, 20, word(n));
    reg_check("x20 written", SpGpr, 20, word(n));
    od_model_set_reg(20, word(n));
    reg_write("f7", SpFpr, 7, word(n + 4));
    reg_write("f20", SpFpr, 20, word(n + 8));
    reg_check("f7 written", SpFpr, 7, word(n + 4));
    reg_check("f20 written", SpFpr, 20, word(n + 8));
    od_model_set_freg(7, word(n + 4));
    od_model_set_freg(20, word(n + 8));
    // CSRs: the reference model cannot be told of a CSR write, so mscratch and DSPFLAGS are
    // written, read back and restored; the program checks the restored values
    reg_write("mscratch", SpCsr, 32'h340, word(n + 12));
    reg_check("mscratch written", SpCsr, 32'h340, word(n + 12));
    reg_write("mscratch restored", SpCsr, 32'h340, word(c + 4));
    reg_check("mscratch restored", SpCsr, 32'h340, word(c + 4));
    // a1: ACC.WLO of a negative word sign-extends into the guard bits, ACC.WHI sets them;
    // then the program's value again
    reg_write("a1[31:0]", SpAccLo, 1, 32'h8000_00C3);
    reg_check("a1[39:32] after a negative ACC.WLO", SpAccHi, 1, 32'hFF);
    reg_write("a1[39:32]", SpAccHi, 1, 32'h0000_0136);
    reg_check("a1[31:0] after ACC.WHI", SpAccLo, 1, 32'h8000_00C3);
    reg_check("a1[39:32] written (data[7:0])", SpAccHi, 1, 32'h36);
    reg_write("a1[31:0] restored", SpAccLo, 1, word(a + 8));
    reg_write("a1[39:32] restored", SpAccHi, 1, word(a + 12));
    reg_check("a1[31:0] restored", SpAccLo, 1, word(a + 8));
    reg_check("a1[39:32] restored", SpAccHi, 1, word(a + 12) & 32'hFF);
    // the flags last (the accumulator writes set a1's flags)
    reg_write("DSPFLAGS", SpCsr, 32'h801, word(n + 16));
    reg_check("DSPFLAGS written", SpCsr, 32'h801, word(n + 16));
    reg_write("DSPFLAGS restored", SpCsr, 32'h801, word(c));
    reg_check("DSPFLAGS restored", SpCsr, 32'h801, word(c));
    // p3: mode 3 is written as 0, then every field
    reg_write("p3 mode 3", SpPtrP + 4, 3, 32'h3);
    reg_check("p3 mode after writing 3", SpPtrP + 4, 3, 32'h0);
    for (int unsigned fld = 0; fld < 5; fld++) begin
      reg_write($sformatf("p3 field %0d", fld), SpPtrP + fld, 3, word(n + 20 + 4 * fld));
    end
    for (int unsigned fld = 0; fld < 5; fld++) begin
      reg_check($sformatf("p3 field %0d written", fld), SpPtrP + fld, 3, word(n + 20 + 4 * fld));
      od_model_set_ptr(fld, 3, word(n + 20 + 4 * fld));
    end
    // the other pointers unchanged by the writes to p3
    reg_check("p2 p", SpPtrP, 2, word(p + 40));
    reg_check("p4 p", SpPtrP, 4, word(p + 80));
    rd(A_DPC, dpc_after);
    check("DBG_DPC unchanged by the accesses", dpc_after, dpc);
    rd(A_STATUS, v);
    check("DBG_STATUS.ERR after the accesses", v & StatusErr, 32'h0);
    resume();
    sync(2);
    resume();
  endtask
endclass
