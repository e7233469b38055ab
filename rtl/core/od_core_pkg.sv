// od_core_pkg: types shared by the back-end modules of the core (od_core and its stages,
// od_agu, od_flag_pipe, od_retire, od_trap, od_shadow_stack): branch-file writes and
// pointer-register updates carried through the E2 and W pipeline registers, the E1 and the
// E2/W pipeline registers, the E1 and E2 results of the memory pipe and the shadow-stack
// frame. No logic; no latency.
package od_core_pkg;

  // Integer register-file write ports of W: one per pipe and the second destination of the
  // dual X/Y load (the debugger's port comes after them).
  localparam int unsigned W_RF_PORTS = od_pkg::NUM_SLOTS + 1;

  // Write of the branch file by one instruction, besides the Z and N of its integer
  // destinations (formed from the values written): a static flag (compares, flag logic, FGET),
  // V of its integer destination rd (saturating extension forms) and the flags of an
  // accumulator destination (custom-0; Z and N from the MAC unit at W). Applied at W; the
  // static flags are forwarded to E1 from E2 and W, the accumulator flags from W.
  typedef struct packed {
    logic       sflag_we;
    logic [2:0] sflag_idx;
    logic       sflag_val;
    logic       lmask_we;   // lane mask f4..f7 written (CMPL)
    logic [3:0] lmask;      // ... its value, f4 in bit 0
    logic       v;          // V of rd or of the accumulator
    logic       acc_we;     // accumulator flags written
    logic [1:0] acc_idx;
    logic       z;          // accumulator Z (40-bit value = 0)
    logic       n;          // accumulator N (bit 39)
  } od_flag_wr_t;

  // Branch-file state a shadow-stack frame saves: the static flags, Z, N, V of each
  // accumulator (a0 in [2:0] as {V, N, Z}), DSPSTAT.SV and V of x31..x1. Z and N of the
  // integer registers are state of the registers.
  localparam int unsigned BF_AFLAGS_W = 3 * od_pkg::NUM_ACC;
  typedef struct packed {
    logic [31:1]                   xv;
    logic                          sv;
    logic [BF_AFLAGS_W-1:0]        aflags;
    logic [od_pkg::NUM_SFLAGS-1:0] sflags;
  } od_bf_save_t;

  // Field of a pointer register written by an update.
  typedef enum logic [2:0] {
    PF_P    = 3'd0,  // pointer
    PF_M    = 3'd1,  // modifier
    PF_B    = 3'd2,  // base
    PF_L    = 3'd3,  // length
    PF_MODE = 3'd4   // addressing mode
  } od_ptr_field_e;

  // Pointer-register update of one instruction: one field of pointer idx_x (pointer set-up,
  // post/pre-modify of a pointer access, X pointer of a dual load) and the Y pointer of a
  // dual load (post-modify only).
  typedef struct packed {
    logic          we_x;
    logic [2:0]    idx_x;
    od_ptr_field_e field_x;
    logic [31:0]   val_x;
    logic          we_y;
    logic [2:0]    idx_y;
    logic [31:0]   val_y;
  } od_ptr_upd_t;

  // Addressing modes of a pointer register (PMODE).
  localparam logic [1:0] PMODE_LINEAR = 2'd0;
  localparam logic [1:0] PMODE_MODULO = 2'd1;
  localparam logic [1:0] PMODE_BITREV = 2'd2;

  // E1 pipeline register of one pipe, written by D. The branch targets and the compares of the
  // prediction with them are formed in D, so that E1 only evaluates the condition and
  // selects (JALR adds rs1 + imm in E1).
  typedef struct packed {
    od_pkg::od_decoded_t   dec;
    logic [31:0]           rs1;           // operands as read in D (re-captured while E1 stalls)
    logic [31:0]           rs2;
    logic [31:0]           rs3;           // FP rs3 (fused multiply-add)
    logic                  exc;           // exception taken in D
    logic                  refetch;       // cut instruction (CUT_PRED): refetched from E1
    od_pkg::od_exc_cause_e cause;
    logic [31:0]           tval;
    logic [31:0]           seq_pc;        // pc + 2 or 4, also the link address
    logic [31:0]           taken_pc;      // pc + imm: target of a taken branch or JAL
    logic [31:0]           pred_pc;       // next pc the front end predicted
    logic                  seq_ok;        // pred_pc == seq_pc
    logic                  taken_ok;      // pred_pc == taken_pc
    logic                  taken_is_seq;  // taken_pc == seq_pc
  } od_e1_t;

  // E1 result of the load-store unit and the address generator (pipe 0).
  typedef struct packed {
    logic                  exc;
    od_pkg::od_exc_cause_e cause;
    logic [31:0]           addr;
    logic [31:0]           tval;
    logic [3:0]            be;
    logic [31:0]           lane_data;     // store data in its byte lanes
    logic                  replay;        // load partly covered by the store buffer
    logic                  serial;        // access outside the DTCMs (external access)
    logic                  periph;        // ... in the core-local peripheral region
    logic                  itcm;          // ... in the ITCM
    logic                  device;        // ... with the device attribute
    logic [31:0]           pget;          // pointer-register read (PGET)
  } od_mem_e1_t;

  // E2 result of the load-store unit: load data, its word, the Y word of a dual load and the
  // precise access fault.
  typedef struct packed {
    logic [31:0] rdata;
    logic [31:0] word;
    logic [31:0] word_y;
    logic        err;
  } od_mem_e2_t;

  // State of an instruction after E1 (E2 and W pipeline registers of od_core).
  typedef struct packed {
    logic [31:0]          pc;
    logic [31:0]          insn;
    od_pkg::od_unit_e     unit;
    logic                 load;
    logic                 store;
    logic                 rd_we;        // integer register rd written
    logic                 frd_we;       // FP register rd written (FLW, FPU)
    logic [4:0]           rd;
    logic [31:0]          result;
    logic                 rd2_we;       // second destination of a dual X/Y load
    logic [4:0]           rd2;
    logic [31:0]          result2;
    od_flag_wr_t          fwr;          // branch-file write
    logic                 exc;
    od_pkg::od_exc_cause_e cause;
    logic [31:0]          tval;
    logic [31:0]          next_pc;
    logic                 loop_act;     // LP.SETUP, LB.LOCK or LB.UNLOCK with a true predicate
    logic [od_pkg::NUM_HWLOOPS-1:0] lp_dec;  // loops its E1 loop-end step decremented
    od_pkg::od_sys_op_e   sys_op;
    od_pkg::od_csr_op_e   csr_op;
    logic [11:0]          csr_addr;
    logic [31:0]          csr_wdata;
    logic                 csr_write;
    logic [4:0]           rs1_addr;
    logic [4:0]           rs2_addr;
    logic [31:0]          rs1_rdata;
    logic [31:0]          rs2_rdata;
    logic [31:0]          mem_addr;
    logic [3:0]           mem_rmask;
    logic [3:0]           mem_wmask;
    logic [31:0]          mem_wdata;
    logic [31:0]          mem_rdata;
    logic                 replay;       // load partly covered by the store buffer: replay at W
    logic                 serial;       // access outside the DTCMs (external access)
    logic                 periph;       // ... in the core-local peripheral region
    logic                 itcm;         // ... in the ITCM (else the AXI master port)
    logic                 device;       // ... with the device attribute
    od_pkg::od_mem_size_e mem_size;
    logic                 mem_unsigned;
  } od_ex_t;

  // Shadow-stack frame, trap part: the trap state of the interrupted context, saved in the W
  // cycle of the interrupt entry.
  typedef struct packed {
    logic [31:0]                   mepc;
    logic [31:0]                   mcause;
    logic                          mpie;
    logic                          mpp_m;    // MPP = M (else U)
    logic [od_pkg::IRQ_PRIO_W:0]   level;    // running level: 0 thread mode, {1, L} level L
    logic [6:0]                    id;       // source of the running handler
  } od_sh_trap_t;

  // Shadow-stack frame, DSP part: the architectural state after the commits of the entry
  // cycle (captured one cycle later, when no instruction is in E2 or W).
  typedef struct packed {
    od_hwloop_pkg::od_lp_set_t                      lp;
    logic                                           lbctl;  // LBCTL.LOCK (lock-on-fill)
    od_bf_save_t                                    flags;  // branch file
    logic [od_pkg::NUM_ACC-1:0][od_pkg::ACC_W-1:0]  acc;
  } od_sh_dsp_t;

  typedef struct packed {
    od_sh_trap_t trap;
    od_sh_dsp_t  dsp;
  } od_sh_frame_t;

  // Bytes of a TCM row (one 64-bit word of one bank).
  localparam logic [31:0] TCM_ROW_BYTES = 32'd8;

  // The row after the one a + b lies in (address bits [31:3] of a + b + 8), formed beside the
  // adder a + b, not after it: one carry-save row of a, b and the constant, then one adder.
  function automatic logic [28:0] od_row_after_sum(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] csa_sum;
    logic [31:0] csa_carry;
    // the sum's bits [2:0] only carry into the row bits
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    csa_sum = a ^ b ^ TCM_ROW_BYTES;
    csa_carry = ((a & b) | (a & TCM_ROW_BYTES) | (b & TCM_ROW_BYTES)) << 1;
    total = csa_sum + csa_carry;
    return total[31:3];
  endfunction

endpackage
