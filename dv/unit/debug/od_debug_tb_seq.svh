// od_debug_tb_seq: random debugger sequences for the debug-unit testbench.
//
// Each operation is one of: halt (CTRL.HALT_REQ, then STATUS polled until HALTED), resume,
// single step (CTRL.RESUME_REQ with STEP, then polled), register read or write through ACMD
// in every space (numbers mostly valid, some just beyond the space or anywhere, CSRs whose
// injected access raises an exception, program-buffer words that raise one with various
// codes), memory read or write (addresses mostly inside the core model's memory, some
// outside or misaligned), DPC read or write, breakpoint and watchpoint set-up and read-back
// (addresses from the core model's pc and data sets, so that they hit), loop-buffer entry
// reads, STATUS/COUNT reads, ERR clear, reads of any register without a write before (values
// kept across resets), and faulty accesses (unmapped, misaligned or aliased addresses, partial
// strobes, writes to read-only registers, numbers beyond the configured breakpoints and
// watchpoints). The choice depends on whether the debugger last saw the core halted, so that
// accesses meet both states.
class od_debug_tb_seq;
  od_debug_tb_scoreboard sb;
  int unsigned           num_bp;
  int unsigned           num_wp;
  int unsigned           lb_lines;
  bit                    seen_halted;

  function new(od_debug_tb_scoreboard sb, int unsigned num_bp, int unsigned num_wp,
               int unsigned lb_lines);
    this.sb = sb;
    this.num_bp = num_bp;
    this.num_wp = num_wp;
    this.lb_lines = lb_lines;
    seen_halted = 0;
  endfunction

  function bit [3:0] strobe();
    return ($urandom_range(19) == 0) ? 4'($urandom_range(14)) : 4'hF;
  endfunction

  task wr(bit [15:0] a, bit [31:0] d, output bit ok);
    bit [31:0] r;
    sb.access(a, 1'b1, d, strobe(), r, ok);
  endtask

  task wr_full(bit [15:0] a, bit [31:0] d, output bit ok);
    bit [31:0] r;
    sb.access(a, 1'b1, d, 4'hF, r, ok);
  endtask

  task rd(bit [15:0] a, output bit [31:0] r, output bit ok);
    sb.access(a, 1'b0, 32'($urandom()), ($urandom_range(3) == 0) ? 4'($urandom()) : 4'h0, r, ok);
  endtask

  task poll_halted(int unsigned max_polls);
    bit [31:0] r;
    bit        ok;
    for (int i = 0; i < max_polls; i++) begin
      rd(A_STATUS, r, ok);
      if (ok && r[0]) begin
        seen_halted = 1;
        return;
      end
    end
    seen_halted = 0;
  endtask

  function bit [31:0] ctrl_bits(bit halt, bit resume, bit step);
    return {27'b0, 1'($urandom_range(1)), 1'($urandom_range(1)), step, resume, halt};
  endfunction

  // A program-buffer word: random, or one the core model answers with an exception.
  function bit [31:0] progbuf_word();
    int pick;
    pick = $urandom_range(9);
    case (pick)
      0: return INSN_ECALL;
      1: return INSN_EBREAK;
      2: return INSN_MRET;
      3: return {16'($urandom()), INSN_C_EBREAK};
      4: return {20'($urandom()), 5'($urandom()), 7'h7F};
      default: return $urandom();
    endcase
  endfunction

  function bit [31:0] acmd_word(int space, bit we);
    int num;
    int limit;
    case (space)
      S_GPR, S_FPR: limit = 32;
      S_CSR: limit = 4096;
      S_ACC_LO, S_ACC_HI: limit = 4;
      default: limit = 8;
    endcase
    num = $urandom_range(limit - 1);
    // numbers just beyond the space, or anywhere
    if ($urandom_range(11) == 0) num = limit + $urandom_range(40);
    if ($urandom_range(23) == 0) num = $urandom_range(65535);
    return {7'b0, we, 4'($urandom()), 4'(space), 16'(num)};
  endfunction

  task op_reg();
    bit [31:0] r;
    bit        ok;
    int        space;
    bit        we;
    space = $urandom_range(10);
    if (space == S_MEM) space = S_GPR;
    if ($urandom_range(7) == 0) space = S_PROG;
    if ($urandom_range(30) == 0) space = $urandom_range(11, 15);
    we = 1'($urandom_range(1));
    if (we) wr_full(A_ADATA, $urandom(), ok);
    if (space == S_PROG && $urandom_range(1) == 0) wr(A_PROGBUF, progbuf_word(), ok);
    wr(A_ACMD, acmd_word(space, we), ok);
    rd(A_ADATA, r, ok);
    if ($urandom_range(3) == 0) rd(A_ACMD, r, ok);
  endtask

  task op_mem();
    bit [31:0] r;
    bit [31:0] addr;
    bit        ok;
    bit        we;
    addr = MEM_BASE + 4 * $urandom_range(MEM_WORDS - 1);
    if ($urandom_range(9) == 0) addr = $urandom() & 32'hFFFF_FFFC;
    if ($urandom_range(39) == 0) addr = HANG_BASE + 4 * $urandom_range(HANG_BYTES / 4 - 1);
    if ($urandom_range(19) == 0) addr = addr + $urandom_range(1, 3);
    we = 1'($urandom_range(1));
    wr_full(A_AADDR, addr, ok);
    if (we) wr_full(A_ADATA, $urandom(), ok);
    wr(A_ACMD, acmd_word(S_MEM, we), ok);
    rd(A_ADATA, r, ok);
    if ($urandom_range(3) == 0) rd(A_AADDR, r, ok);
  endtask

  task op_bp();
    bit [31:0] r;
    bit        ok;
    bit [15:0] a;
    int        k;
    k = $urandom_range(num_bp - 1);
    a = A_BP + 16'(8 * k);
    wr(a, ($urandom_range(3) == 0) ? $urandom() : PC_BASE + 4 * $urandom_range(PC_SET - 1), ok);
    wr(a + 4, 32'($urandom_range(1)) | ($urandom() & 32'hFFFF_FFF0), ok);
    rd(a, r, ok);
    rd(a + 4, r, ok);
  endtask

  task op_wp();
    bit [31:0] r;
    bit        ok;
    bit [15:0] a;
    int        k;
    k = $urandom_range(num_wp - 1);
    a = A_WP + 16'(8 * k);
    wr(a, DATA_BASE + 4 * $urandom_range(DATA_SET - 1) + $urandom_range(3), ok);
    wr(a + 4, 32'($urandom_range(7)) | ($urandom() & 32'hFFFF_FFF0), ok);
    rd(a, r, ok);
    rd(a + 4, r, ok);
    if ($urandom_range(1) == 0) begin
      a = A_WPM + 16'(4 * k);
      wr(a, ($urandom_range(1) == 0) ? 32'h0 : ($urandom() & 32'h0000_00FF), ok);
      rd(a, r, ok);
    end
  endtask

  task op_lb();
    bit [31:0] r;
    bit        ok;
    bit [31:0] idx;
    idx = $urandom_range(lb_lines - 1);
    if ($urandom_range(9) == 0) idx = $urandom_range(255);
    if ($urandom_range(29) == 0) idx = $urandom();
    wr(A_LB_INDEX, idx, ok);
    rd(A_LB_TAG, r, ok);
    rd(A_LB_DATA0, r, ok);
    rd(A_LB_DATA1, r, ok);
    if ($urandom_range(1) == 0) rd(A_LB_INDEX, r, ok);
  endtask

  // Reads of any register without writing it first (values kept across resets are checked).
  task op_readback();
    bit [31:0] r;
    bit        ok;
    bit [15:0] a;
    int        sel;
    sel = $urandom_range(6);
    case (sel)
      5: a = A_PROGBUF;
      6: a = A_WPM + 16'(4 * $urandom_range(num_wp - 1));
      0: a = A_BP + 16'(8 * $urandom_range(num_bp - 1)) + 16'(4 * $urandom_range(1));
      1: a = A_WP + 16'(8 * $urandom_range(num_wp - 1)) + 16'(4 * $urandom_range(1));
      2: a = A_LB_INDEX + 16'(4 * $urandom_range(3));
      3: a = 16'(4 * $urandom_range(7));
      default: a = A_CTRL;
    endcase
    rd(a, r, ok);
  endtask

  task op_fault();
    bit [31:0] r;
    bit        ok;
    bit [15:0] a;
    int        sel;
    sel = $urandom_range(6);
    case (sel)
      0: a = 16'($urandom());
      6: a = 16'(4 * $urandom_range(27)) | (16'h100 << $urandom_range(7));  // alias above
      1: a = 16'($urandom_range(8'h6F)) | 16'($urandom_range(1, 3));
      2: a = A_BP + 16'(8 * $urandom_range(num_bp, 3)) + 16'(4 * $urandom_range(1));
      3: a = A_WP + 16'(8 * $urandom_range(num_wp, 3)) + 16'(4 * $urandom_range(1));
      4: a = 16'h070 + 16'(4 * $urandom_range(35));
      default: a = ($urandom_range(1) == 0) ? A_ID : A_COUNT;
    endcase
    if ($urandom_range(1) == 0) begin
      // a write here must fail; keep it from halting or resuming when the address is valid
      if (a == A_CTRL || a == A_DPC || a == A_ACMD) a = A_ID;
      sb.access(a, 1'b1, $urandom(), 4'($urandom()), r, ok);
    end else begin
      rd(a, r, ok);
    end
  endtask

  task run(int unsigned ops);
    bit [31:0] r;
    bit        ok;
    for (int unsigned i = 0; i < ops; i++) begin
      int unsigned c;
      c = $urandom_range(99);
      if (seen_halted) begin
        if (c < 7) begin
          wr(A_CTRL, ctrl_bits(0, 1, 0), ok);
          seen_halted = !ok;
        end else if (c < 16) begin
          wr(A_CTRL, ctrl_bits(0, 1, 1), ok);
          poll_halted(20);
        end else if (c < 40) begin
          op_reg();
        end else if (c < 56) begin
          op_mem();
        end else if (c < 62) begin
          rd(A_DPC, r, ok);
          if ($urandom_range(1) == 0) wr(A_DPC, PC_BASE + 4 * $urandom_range(PC_SET - 1), ok);
        end else if (c < 67) begin
          op_bp();
        end else if (c < 72) begin
          op_wp();
        end else if (c < 78) begin
          op_lb();
        end else if (c < 82) begin
          op_fault();
        end else if (c < 86) begin
          op_readback();
        end else if (c < 92) begin
          rd(A_STATUS, r, ok);
          rd(A_COUNT, r, ok);
          if (ok) seen_halted = r[0] || seen_halted;
        end else if (c < 95) begin
          wr(A_STATUS, 32'($urandom_range(1)) << 9, ok);
        end else begin
          rd(A_CTRL, r, ok);
          wr(A_CTRL, ctrl_bits(1, 1'($urandom_range(1)), 0), ok);
        end
      end else begin
        if (c < 14) begin
          wr(A_CTRL, ctrl_bits(1, 0, 1'($urandom_range(1))), ok);
          poll_halted(30);
        end else if (c < 22) begin
          op_reg();
        end else if (c < 28) begin
          op_mem();
        end else if (c < 32) begin
          rd(A_DPC, r, ok);
        end else if (c < 44) begin
          op_bp();
        end else if (c < 52) begin
          op_wp();
        end else if (c < 60) begin
          op_lb();
        end else if (c < 64) begin
          op_fault();
        end else if (c < 68) begin
          op_readback();
        end else if (c < 72) begin
          wr(A_CTRL, ctrl_bits(0, 1, 1'($urandom_range(1))), ok);
        end else begin
          rd(A_STATUS, r, ok);
          if (ok) seen_halted = r[0];
          rd(A_COUNT, r, ok);
        end
      end
    end
  endtask

endclass
