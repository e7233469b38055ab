// od_debug_pkg: encodings of the debug unit shared by its two clock-domain halves and the core.
//
// Holds the APB register offsets, the register-access spaces (DBG_ACMD.SPACE and the core-side
// reg_space_o), the halt causes (DBG_STATUS.CAUSE and halt_cause_i), and the two words that
// cross between the debug clock domain and the core clock domain: the command (debug to core)
// and the response/status word (core to debug). No logic; no latency.
package od_debug_pkg;

  // APB register offsets (byte addresses within the 16-bit APB window; bits above 7 are zero).
  localparam logic [7:0] REG_ID = 8'h00;
  localparam logic [7:0] REG_CTRL = 8'h04;
  localparam logic [7:0] REG_STATUS = 8'h08;
  localparam logic [7:0] REG_DPC = 8'h0C;
  localparam logic [7:0] REG_ACMD = 8'h10;
  localparam logic [7:0] REG_AADDR = 8'h14;
  localparam logic [7:0] REG_ADATA = 8'h18;
  localparam logic [7:0] REG_COUNT = 8'h1C;
  localparam logic [7:0] REG_BP_BASE = 8'h20;  // BP_ADDR[k] at + 8k, BP_CTRL[k] at + 8k + 4
  localparam logic [7:0] REG_WP_BASE = 8'h40;  // WP_ADDR[k] at + 8k, WP_CTRL[k] at + 8k + 4
  localparam logic [7:0] REG_LB_INDEX = 8'h60;
  localparam logic [7:0] REG_LB_TAG = 8'h64;
  localparam logic [7:0] REG_LB_DATA0 = 8'h68;
  localparam logic [7:0] REG_LB_DATA1 = 8'h6C;
  localparam logic [7:0] REG_PROGBUF = 8'h70;
  localparam logic [7:0] REG_WP_MASK_BASE = 8'h80;  // WP_MASK[k] at + 4k

  localparam logic [31:0] DBG_ID_VALUE = 32'h4F44_0003;
  // Core-clock cycles a memory access may take from its request to its response; a longer
  // one is abandoned and answers PSLVERR.
  localparam int unsigned DBG_MEM_TIMEOUT = 1024;
  localparam int unsigned DBG_MAX_BP = 4;  // room in the register map
  localparam int unsigned DBG_MAX_WP = 4;
  localparam int unsigned DBG_IDX_W = 2;  // breakpoint or watchpoint number

  // DBG_CTRL fields
  localparam int unsigned CTRL_HALT = 0;
  localparam int unsigned CTRL_RESUME = 1;
  localparam int unsigned CTRL_STEP = 2;
  localparam int unsigned CTRL_EBREAK = 3;
  localparam int unsigned CTRL_HALT_ON_RESET = 4;

  // DBG_STATUS fields held in the debug domain (the others come with the core's status)
  localparam int unsigned STATUS_ERR = 9;
  localparam int unsigned STATUS_INJ_EXC = 10;
  localparam int unsigned STATUS_INJ_CODE_LO = 16;
  localparam int unsigned DBG_EXC_CODE_W = 5;  // exception code of an injected instruction
  // Core's register-port read data with an error: bit 31 set for an injected instruction's
  // exception, its code in the low bits; 0 for a refused register.
  localparam int unsigned REG_RSP_EXC = 31;

  // Register-access spaces (DBG_ACMD.SPACE, reg_space_o). SPACE_MEM is served by the memory
  // port; SPACE_PC (the resume pc, DBG_DPC) only through DBG_DPC.
  typedef enum logic [3:0] {
    SPACE_GPR    = 4'd0,   // x0..x31
    SPACE_FPR    = 4'd1,   // f0..f31
    SPACE_CSR    = 4'd2,   // CSR address 0..4095
    SPACE_MEM    = 4'd3,   // 32-bit word at DBG_AADDR
    SPACE_ACC_LO = 4'd4,   // accumulator a0..a3 bits [31:0]
    SPACE_ACC_HI = 4'd5,   // accumulator a0..a3 bits [39:32] in [7:0]
    SPACE_PTR    = 4'd6,   // pointer p0..p7
    SPACE_MOD    = 4'd7,   // modifier m0..m7
    SPACE_BASE   = 4'd8,   // modulo base b0..b7
    SPACE_LEN    = 4'd9,   // modulo length l0..l7
    SPACE_PMODE  = 4'd10,  // pointer mode 0..7
    SPACE_PC     = 4'd11,  // resume pc (DBG_DPC)
    SPACE_PROG   = 4'd12   // the program-buffer instruction (DBG_PROGBUF)
  } od_dbg_space_e;

  // Halt causes (DBG_STATUS.CAUSE, halt_cause_i).
  typedef enum logic [2:0] {
    CAUSE_NONE   = 3'd0,
    CAUSE_REQ    = 3'd1,  // halt request
    CAUSE_STEP   = 3'd2,  // single step completed
    CAUSE_BP     = 3'd3,  // breakpoint halt_index_i
    CAUSE_WP     = 3'd4,  // watchpoint halt_index_i
    CAUSE_EBREAK = 3'd5,  // EBREAK with ebreak_halt_o
    CAUSE_RESET  = 3'd6   // out of reset with DBG_CTRL.HALT_ON_RESET
  } od_dbg_cause_e;

  // Commands from the debug domain to the core domain.
  typedef enum logic [2:0] {
    CMD_CTRL  = 3'd0,  // wdata: DBG_CTRL value (halt, resume, step, EBREAK halt)
    CMD_CFG   = 3'd1,  // addr[7:0]: offset of BP_*, WP_ADDR, WP_CTRL, WP_MASK; wdata
    CMD_REG   = 3'd2,  // space, addr register number (SPACE_PROG: instruction), we, wdata
    CMD_MEM   = 3'd3,  // addr byte address (word aligned), we, wdata
    CMD_PC_RD = 3'd4,  // read the halted pc
    CMD_LB    = 3'd5   // addr[7:0] loop-buffer entry (set x ways + way)
  } od_dbg_cmd_e;

  typedef struct packed {
    od_dbg_cmd_e   op;
    logic          we;
    od_dbg_space_e space;
    logic [31:0]   addr;
    logic [31:0]   wdata;
  } od_dbg_cmd_t;

  // Status of the core as seen by the core side of the debug unit.
  typedef struct packed {
    logic                 halted;
    od_dbg_cause_e        cause;       // CAUSE_NONE while running
    logic [DBG_IDX_W-1:0] index;       // breakpoint or watchpoint number, else 0
    logic [15:0]          halt_count;  // entries into the halted state since reset
    logic [15:0]          step_count;  // halts with cause step since reset
  } od_dbg_status_t;

  // Core-to-debug word: a command response (is_rsp) or a status update; both carry the
  // status. data0 is the read data; a loop-buffer read returns LB_TAG, LB_DATA0, LB_DATA1 in
  // data0, data1, data2.
  typedef struct packed {
    logic           is_rsp;
    logic           err;
    logic [31:0]    data0;
    logic [31:0]    data1;
    logic [31:0]    data2;
    od_dbg_status_t status;
  } od_dbg_rsp_t;

endpackage
