// od_debug_tb_pkg: the debug-unit testbench's register map, stimulus functions and classes.
//
// The register offsets, fields and access rules here are typed from the debug unit's register
// chapter, not taken from the design's package. The core model's register, memory and
// loop-buffer contents are functions of the address (and a loop-buffer epoch) so that the
// scoreboard knows every value that was never written.
package od_debug_tb_pkg;

  // Register offsets
  localparam bit [15:0] A_ID = 16'h000;
  localparam bit [15:0] A_CTRL = 16'h004;
  localparam bit [15:0] A_STATUS = 16'h008;
  localparam bit [15:0] A_DPC = 16'h00C;
  localparam bit [15:0] A_ACMD = 16'h010;
  localparam bit [15:0] A_AADDR = 16'h014;
  localparam bit [15:0] A_ADATA = 16'h018;
  localparam bit [15:0] A_COUNT = 16'h01C;
  localparam bit [15:0] A_BP = 16'h020;  // + 8k address, + 8k + 4 control
  localparam bit [15:0] A_WP = 16'h040;
  localparam bit [15:0] A_LB_INDEX = 16'h060;
  localparam bit [15:0] A_LB_TAG = 16'h064;
  localparam bit [15:0] A_LB_DATA0 = 16'h068;
  localparam bit [15:0] A_LB_DATA1 = 16'h06C;
  localparam bit [15:0] A_PROGBUF = 16'h070;
  localparam bit [15:0] A_WPM = 16'h080;  // + 4k
  localparam bit [31:0] ID_VALUE = 32'h4F44_0003;

  // DBG_ACMD spaces and halt causes
  localparam int S_GPR = 0;
  localparam int S_FPR = 1;
  localparam int S_CSR = 2;
  localparam int S_MEM = 3;
  localparam int S_ACC_LO = 4;
  localparam int S_ACC_HI = 5;
  localparam int S_PTR = 6;
  localparam int S_PMODE = 10;
  localparam int S_PC = 11;  // core-side space of DBG_DPC writes
  localparam int S_PROG = 12;
  localparam int C_NONE = 0;
  localparam int C_REQ = 1;
  localparam int C_STEP = 2;
  localparam int C_BP = 3;
  localparam int C_WP = 4;
  localparam int C_EBREAK = 5;
  localparam int C_RESET = 6;


  // Core model memory: one word-addressed region; everything else faults.
  localparam bit [31:0] MEM_BASE = 32'h8010_0000;
  localparam int unsigned MEM_WORDS = 256;
  // A window where the core model's memory port does not answer within the specification's
  // memory timeout: below HANG_BASE + HANG_BYTES / 2 it never grants; above it grants and
  // returns rvalid only HANG_LATE cycles later (after the timeout).
  localparam bit [31:0] HANG_BASE = 32'h9000_0000;
  localparam int unsigned HANG_BYTES = 256;
  localparam int unsigned MEM_TIMEOUT = 1024;  // core cycles, from the debug-unit chapter
  localparam int unsigned HANG_LATE = MEM_TIMEOUT + 300;
  // Instruction addresses the core model executes from, and data addresses it accesses.
  localparam bit [31:0] PC_BASE = 32'h8000_0000;
  localparam int unsigned PC_SET = 16;
  localparam bit [31:0] DATA_BASE = 32'h8010_0000;
  localparam int unsigned DATA_SET = 8;

  function automatic bit [31:0] mix32(bit [31:0] a, bit [31:0] b);
    bit [31:0] x;
    x = a * 32'h9E37_79B1 ^ (b + 32'h7F4A_7C15);
    x = x ^ (x >> 15);
    x = x * 32'h85EB_CA6B;
    x = x ^ (x >> 13);
    return x;
  endfunction

  // The core model's answer to an injected program-buffer instruction: a function of the
  // instruction and the data register, so that the scoreboard knows it.
  function automatic bit [31:0] prog_result(bit [31:0] instr, bit [31:0] data);
    return mix32(instr ^ 32'h5052_4F47, data);
  endfunction

  // Exception code an injected instruction raises in the core model, -1 for none. An absent
  // CSR (address bits [7:4] = 0xF) and a write of a read-only CSR ([11:10] = 2'b11) are
  // illegal instructions (2); in the program buffer ECALL (M mode, 11), EBREAK and C.EBREAK
  // (3), MRET (refused: 2), and any word with [6:0] = 7'h7F raises the code in its [11:7].
  localparam bit [31:0] INSN_ECALL = 32'h0000_0073;
  localparam bit [31:0] INSN_EBREAK = 32'h0010_0073;
  localparam bit [31:0] INSN_MRET = 32'h3020_0073;
  localparam bit [15:0] INSN_C_EBREAK = 16'h9002;

  function automatic int reg_exc_code(bit we, int space, int num, bit [31:0] instr);
    if (space == S_CSR && num[7:4] == 4'hF) return 2;
    if (space == S_CSR && we && num[11:10] == 2'b11) return 2;
    if (space != S_PROG) return -1;
    if (instr[1:0] != 2'b11) return (instr[15:0] == INSN_C_EBREAK) ? 3 : -1;
    if (instr == INSN_ECALL) return 11;
    if (instr == INSN_EBREAK) return 3;
    if (instr == INSN_MRET) return 2;
    if (instr[6:0] == 7'h7F) return int'(instr[11:7]);
    return -1;
  endfunction

  // Reset value of a core register (space, number) in the core model.
  function automatic bit [31:0] reg_init(int space, int num);
    bit [31:0] v;
    v = mix32(32'(space), 32'(num));
    if (space == S_GPR && num == 0) v = 0;
    if (space == S_ACC_HI) v = v & 32'hFF;
    if (space == S_PMODE) v = v & 32'h3;
    return v;
  endfunction

  function automatic bit [31:0] mem_init(bit [31:0] addr);
    return mix32(addr, 32'h0000_0D06);
  endfunction

  // Loop-buffer entry of the model: valid, lock, executed, tag and 64-bit data.
  typedef struct packed {
    bit        valid;
    bit        lock;
    bit        exec;
    bit [31:0] tag;
    bit [63:0] data;
  } lb_entry_t;

  function automatic lb_entry_t lb_entry(int epoch, int set, int way, int tag_w);
    lb_entry_t e;
    bit [31:0] h;
    h = mix32(32'(epoch * 256 + set * 16 + way), 32'h0000_00B1);
    e.valid = h[0];
    e.lock = h[1];
    e.exec = h[2];
    e.tag = mix32(h, 32'd1) & ((32'd1 << tag_w) - 1);
    e.data = {mix32(h, 32'd2), mix32(h, 32'd3)};
    return e;
  endfunction

  // One status of the core as the debug unit reports it, with the time it began.
  typedef struct {
    longint  t;
    bit      halted;
    int      cause;
    int      index;
    int      halts;
    int      steps;
  } status_t;

  `include "od_debug_tb_core_model.svh"
  `include "od_debug_tb_apb_master.svh"
  `include "od_debug_tb_scoreboard.svh"
  `include "od_debug_tb_seq.svh"

endpackage
