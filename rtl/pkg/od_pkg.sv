// od_pkg: shared definitions of the Omaha-DSP core complex.
//
// Holds the one configuration struct (od_cfg_t) with the two shipped configurations,
// functions that derive dependent sizes from it, the memory map, the decoded-instruction
// struct passed from decode to issue, the fetch-bundle and redirect structs between the
// front end and the back end, the retirement (RVFI layout) struct, and the named encodings
// of opcodes, CSR addresses and trap causes. No logic; no latency.
package od_pkg;

  // ------------------------------------------------------------------------------------------
  // Architectural widths
  // ------------------------------------------------------------------------------------------
  localparam int unsigned XLEN = 32;
  localparam int unsigned ILEN = 32;
  localparam int unsigned NUM_SLOTS = 2;  // issue slots
  localparam int unsigned FETCH_W = 64;  // fetch line width in bits
  localparam int unsigned FETCH_BYTES = FETCH_W / 8;
  localparam int unsigned FETCH_HALFWORDS = FETCH_W / 16;
  localparam int unsigned NUM_ACC = 4;  // MAC accumulators
  localparam int unsigned ACC_W = 40;  // accumulator width, 8 guard bits
  localparam int unsigned NUM_SFLAGS = 8;  // static flags of the branch file
  localparam int unsigned NUM_PTR = 8;  // address (pointer) registers
  localparam int unsigned NUM_HWLOOPS = 2;  // nested hardware loops
  localparam int unsigned IRQ_PRIO_W = 4;  // 16 priority levels

  // ------------------------------------------------------------------------------------------
  // Bus widths (the AXI and APB structs are built from these by od_typedef.svh)
  // ------------------------------------------------------------------------------------------
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_MST_ID_W = 2;  // master port: fetch and data IDs
  localparam int unsigned AXI_SLV_ID_W = 4;  // slave port
  localparam int unsigned AXI_USER_W = 1;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // ------------------------------------------------------------------------------------------
  // Configuration
  // ------------------------------------------------------------------------------------------
  // Every size of the core complex. Modules take one parameter of this type and derive their
  // dimensions from it with the functions below.
  typedef struct packed {
    logic [31:0] boot_addr_default;  // reset value used when boot_addr_i is not driven
    logic [31:0] itcm_base;          // ITCM base address, aligned to itcm_bytes
    int unsigned itcm_bytes;         // ITCM size in bytes, power of two
    logic [31:0] xdtcm_base;         // X DTCM base address, aligned to xdtcm_bytes
    int unsigned xdtcm_bytes;        // X DTCM size in bytes, power of two
    logic [31:0] ydtcm_base;         // Y DTCM base address, aligned to ydtcm_bytes
    int unsigned ydtcm_bytes;        // Y DTCM size in bytes, power of two
    logic [31:0] periph_base;        // core-local peripheral region (interrupt controller)
    int unsigned tcm_banks;          // banks per TCM, interleaved on 64-bit words
    int unsigned fq_lines;           // fetch-queue lines of FETCH_W bits
    int unsigned lb_lines;           // loop-buffer lines
    int unsigned lb_ways;            // loop-buffer ways
    int unsigned btb_entries;        // branch target buffer entries
    int unsigned bht_entries;        // bimodal table entries (2-bit counters)
    int unsigned ras_depth;          // return-address stack entries
    int unsigned sb_entries;         // store-buffer entries
    int unsigned irq_sources;        // external interrupt sources
    int unsigned shadow_depth;       // shadow-stack depth
    int unsigned pmp_regions;        // PMP regions
    int unsigned dbg_breakpoints;    // hardware breakpoints
    int unsigned dbg_watchpoints;    // hardware watchpoints
    int unsigned axi_max_reads;      // AXI master outstanding reads
    int unsigned axi_max_writes;     // AXI master outstanding writes
    int unsigned slv_max_ids;        // AXI slave IDs outstanding
    int unsigned slv_starve_limit;   // core-priority cycles before the slave is granted a bank
    int unsigned hpm_counters;       // event counters mhpmcounter3 and up (0 to 29)
    int unsigned wq_entries;         // write queue of stores outside the DTCMs (AXI, ITCM)
    int unsigned bus_timeout;        // reset value of the data-read timeout, in cycles
    int unsigned tcm_ecc;            // 1: SECDED check bits on every 32-bit TCM lane
    int unsigned icache_bytes;       // instruction cache on the AXI fetch path (0: none)
    int unsigned icache_ways;        // instruction-cache ways
    int unsigned trace_buf_entries;  // on-chip trace buffer, 64-bit entries (0: none)
  } od_cfg_t;

  // Memory map shared by both configurations. The TCMs sit inside the first 128 MiB above
  // 0x8000_0000 so that a program linked for the core also runs unchanged on an instruction-set
  // simulator whose RAM starts there.
  localparam logic [31:0] ITCM_BASE = 32'h8000_0000;
  localparam logic [31:0] XDTCM_BASE = 32'h8010_0000;
  localparam logic [31:0] YDTCM_BASE = 32'h8020_0000;
  localparam logic [31:0] PERIPH_BASE = 32'h8030_0000;

  localparam od_cfg_t OD_CFG_NPU_CONTROL = '{
      boot_addr_default: ITCM_BASE,
      itcm_base: ITCM_BASE,
      itcm_bytes: 64 * 1024,
      xdtcm_base: XDTCM_BASE,
      xdtcm_bytes: 64 * 1024,
      ydtcm_base: YDTCM_BASE,
      ydtcm_bytes: 64 * 1024,
      periph_base: PERIPH_BASE,
      tcm_banks: 2,
      fq_lines: 4,
      lb_lines: 32,
      lb_ways: 4,
      btb_entries: 64,
      bht_entries: 512,
      ras_depth: 4,
      sb_entries: 4,
      irq_sources: 64,
      shadow_depth: 4,
      pmp_regions: 8,
      dbg_breakpoints: 4,
      dbg_watchpoints: 2,
      axi_max_reads: 4,
      axi_max_writes: 4,
      slv_max_ids: 4,
      slv_starve_limit: 8,
      hpm_counters: 8,
      wq_entries: 4,
      bus_timeout: 1024,
      tcm_ecc: 0,
      icache_bytes: 16 * 1024,
      icache_ways: 2,
      trace_buf_entries: 512
  };

  localparam od_cfg_t OD_CFG_SENSOR_HUB = '{
      boot_addr_default: ITCM_BASE,
      itcm_base: ITCM_BASE,
      itcm_bytes: 8 * 1024,
      xdtcm_base: XDTCM_BASE,
      xdtcm_bytes: 4 * 1024,
      ydtcm_base: YDTCM_BASE,
      ydtcm_bytes: 4 * 1024,
      periph_base: PERIPH_BASE,
      tcm_banks: 2,
      fq_lines: 4,
      lb_lines: 8,
      lb_ways: 2,
      btb_entries: 8,
      bht_entries: 64,
      ras_depth: 2,
      sb_entries: 4,
      irq_sources: 16,
      shadow_depth: 2,
      pmp_regions: 4,
      dbg_breakpoints: 2,
      dbg_watchpoints: 1,
      axi_max_reads: 2,
      axi_max_writes: 2,
      slv_max_ids: 4,
      slv_starve_limit: 8,
      hpm_counters: 4,
      wq_entries: 2,
      bus_timeout: 1024,
      tcm_ecc: 0,
      icache_bytes: 0,
      icache_ways: 2,
      trace_buf_entries: 128
  };

  // Derived sizes. Each returns at least 1 so that a port width never collapses to zero.
  function automatic int unsigned od_clog2(input int unsigned value);
    return (value <= 1) ? 1 : $clog2(value);
  endfunction

  function automatic int unsigned od_itcm_aw(input od_cfg_t cfg);
    return od_clog2(cfg.itcm_bytes);
  endfunction

  function automatic int unsigned od_xdtcm_aw(input od_cfg_t cfg);
    return od_clog2(cfg.xdtcm_bytes);
  endfunction

  function automatic int unsigned od_ydtcm_aw(input od_cfg_t cfg);
    return od_clog2(cfg.ydtcm_bytes);
  endfunction

  // Words of FETCH_W bits in one TCM bank.
  function automatic int unsigned od_bank_words(input int unsigned tcm_bytes,
                                                input int unsigned banks);
    return tcm_bytes / (FETCH_BYTES * banks);
  endfunction

  function automatic int unsigned od_irq_id_w(input od_cfg_t cfg);
    return od_clog2(cfg.irq_sources);
  endfunction

  function automatic int unsigned od_shadow_ptr_w(input od_cfg_t cfg);
    return od_clog2(cfg.shadow_depth + 1);
  endfunction

  // True where addr falls inside a region of 2**aw bytes at base.
  function automatic logic od_in_region(input logic [31:0] addr, input logic [31:0] base,
                                        input int unsigned bytes);
    return (addr & ~(bytes - 1)) == base;
  endfunction

  // Memory attribute of an address outside the TCMs and the core-local peripheral region (the
  // AXI master port). Device regions: 0x4000_0000 to 0x7FFF_FFFF and 0xA000_0000 to
  // 0xFFFF_FFFF (outside the core's own regions); everything else is memory. A device access
  // is never speculative, never repeated and never merged; the attribute also sets AxCACHE.
  // Takes the address bits [31:29].
  function automatic logic od_axi_device(input logic [2:0] region);
    return (region[2:1] == 2'b01) || (region == 3'b101) || (region[2:1] == 2'b11);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Privilege modes
  // ------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PRIV_U = 2'b00,
    PRIV_M = 2'b11
  } od_priv_e;

  // ------------------------------------------------------------------------------------------
  // Major opcodes (instr[6:0])
  // ------------------------------------------------------------------------------------------
  typedef enum logic [6:0] {
    OPC_LOAD     = 7'b000_0011,
    OPC_LOAD_FP  = 7'b000_0111,
    OPC_CUSTOM0  = 7'b000_1011,  // DSP extension: MAC unit
    OPC_MISC_MEM = 7'b000_1111,
    OPC_OP_IMM   = 7'b001_0011,
    OPC_AUIPC    = 7'b001_0111,
    OPC_STORE    = 7'b010_0011,
    OPC_STORE_FP = 7'b010_0111,
    OPC_CUSTOM1  = 7'b010_1011,  // DSP extension: packed SIMD and saturating ALU
    OPC_OP       = 7'b011_0011,
    OPC_LUI      = 7'b011_0111,
    OPC_MADD     = 7'b100_0011,
    OPC_MSUB     = 7'b100_0111,
    OPC_NMSUB    = 7'b100_1011,
    OPC_NMADD    = 7'b100_1111,
    OPC_OP_FP    = 7'b101_0011,
    OPC_CUSTOM2  = 7'b101_1011,  // DSP extension: branch file (compares and flag logic)
    OPC_BRANCH   = 7'b110_0011,
    OPC_JALR     = 7'b110_0111,
    OPC_JAL      = 7'b110_1111,
    OPC_SYSTEM   = 7'b111_0011,
    OPC_CUSTOM3  = 7'b111_1011   // DSP extension: address generation, hardware loops, loop buffer
  } od_opcode_e;

  // ------------------------------------------------------------------------------------------
  // Execution units and their operations
  // ------------------------------------------------------------------------------------------
  // Slot rules: slot 0 takes LSU, BRANCH, ALU, CSR, SYS, FLAG, LOOP; slot 1 takes ALU, MUL,
  // DIV, MAC, SIMD, FLAG, FPU. CSR and SYS issue alone.
  typedef enum logic [3:0] {
    UNIT_NONE   = 4'd0,   // no operation (invalid slot, or a predicated-off instruction)
    UNIT_ALU    = 4'd1,   // integer ALU, either slot
    UNIT_BRANCH = 4'd2,   // conditional branches, JAL, JALR; slot 0
    UNIT_LSU    = 4'd3,   // loads and stores, pointer loads and stores, dual X/Y load; slot 0
    UNIT_MUL    = 4'd4,   // MUL, MULH, MULHSU, MULHU; slot 1
    UNIT_DIV    = 4'd5,   // DIV, DIVU, REM, REMU, iterative; slot 1
    UNIT_CSR    = 4'd6,   // Zicsr; slot 0, alone
    UNIT_SYS    = 4'd7,   // ECALL, EBREAK, MRET, WFI, FENCE, FENCE.I; slot 0, alone
    UNIT_MAC    = 4'd8,   // custom-0; slot 1
    UNIT_SIMD   = 4'd9,   // custom-1; slot 1
    UNIT_FLAG   = 4'd10,  // custom-2; either slot
    UNIT_AGU    = 4'd11,  // custom-3 pointer configuration; slot 0
    UNIT_LOOP   = 4'd12,  // custom-3 hardware-loop set-up and loop-buffer control; slot 0
    UNIT_FPU    = 4'd13   // F extension arithmetic, moves and compares; slot 1
  } od_unit_e;

  typedef enum logic [3:0] {
    ALU_ADD  = 4'd0,
    ALU_SUB  = 4'd1,
    ALU_SLL  = 4'd2,
    ALU_SLT  = 4'd3,
    ALU_SLTU = 4'd4,
    ALU_XOR  = 4'd5,
    ALU_SRL  = 4'd6,
    ALU_SRA  = 4'd7,
    ALU_OR   = 4'd8,
    ALU_AND  = 4'd9,
    ALU_PASS_B = 4'd10  // LUI: result is operand b
  } od_alu_op_e;

  typedef enum logic [2:0] {
    BR_BEQ  = 3'd0,
    BR_BNE  = 3'd1,
    BR_BLT  = 3'd2,
    BR_BGE  = 3'd3,
    BR_BLTU = 3'd4,
    BR_BGEU = 3'd5,
    BR_JAL  = 3'd6,
    BR_JALR = 3'd7
  } od_br_op_e;

  typedef enum logic [1:0] {
    MEM_B = 2'd0,
    MEM_H = 2'd1,
    MEM_W = 2'd2
  } od_mem_size_e;

  // Address modes of the LSU. AMODE_BASE_IMM is the base ISA's rs1 + imm; the others use a
  // pointer register of the AGU.
  typedef enum logic [2:0] {
    AMODE_BASE_IMM = 3'd0,  // rs1 + imm
    AMODE_PTR      = 3'd1,  // [p]
    AMODE_PTR_POST = 3'd2,  // [p], then p += m (modulo or bit-reversed per pointer mode)
    AMODE_PTR_PRE  = 3'd3,  // p += m, then [p]
    AMODE_PTR_IDX  = 3'd4   // [p + rs2]
  } od_amode_e;

  typedef enum logic [1:0] {
    MUL_MUL    = 2'd0,
    MUL_MULH   = 2'd1,
    MUL_MULHSU = 2'd2,
    MUL_MULHU  = 2'd3
  } od_mul_op_e;

  typedef enum logic [1:0] {
    DIV_DIV  = 2'd0,
    DIV_DIVU = 2'd1,
    DIV_REM  = 2'd2,
    DIV_REMU = 2'd3
  } od_div_op_e;

  typedef enum logic [1:0] {
    CSR_RW = 2'd1,
    CSR_RS = 2'd2,
    CSR_RC = 2'd3
  } od_csr_op_e;

  typedef enum logic [2:0] {
    SYS_ECALL   = 3'd0,
    SYS_EBREAK  = 3'd1,
    SYS_MRET    = 3'd2,
    SYS_WFI     = 3'd3,
    SYS_FENCE   = 3'd4,
    SYS_FENCE_I = 3'd5
  } od_sys_op_e;

  typedef enum logic [4:0] {
    FPU_ADD     = 5'd0,
    FPU_SUB     = 5'd1,
    FPU_MUL     = 5'd2,
    FPU_DIV     = 5'd3,
    FPU_SQRT    = 5'd4,
    FPU_MADD    = 5'd5,
    FPU_MSUB    = 5'd6,
    FPU_NMSUB   = 5'd7,
    FPU_NMADD   = 5'd8,
    FPU_SGNJ    = 5'd9,
    FPU_SGNJN   = 5'd10,
    FPU_SGNJX   = 5'd11,
    FPU_MIN     = 5'd12,
    FPU_MAX     = 5'd13,
    FPU_CVT_W_S  = 5'd14,
    FPU_CVT_WU_S = 5'd15,
    FPU_CVT_S_W  = 5'd16,
    FPU_CVT_S_WU = 5'd17,
    FPU_MV_X_W  = 5'd18,
    FPU_MV_W_X  = 5'd19,
    FPU_EQ      = 5'd20,
    FPU_LT      = 5'd21,
    FPU_LE      = 5'd22,
    FPU_CLASS   = 5'd23
  } od_fpu_op_e;

  // DSP-extension operation: the custom opcode's funct3 and the 3-bit sub-operation field
  // (instr[27:25]). The unit (MAC, SIMD, FLAG, AGU, LOOP, LSU) tells which table applies; the
  // tables are in the programmer's model of the specification. xop is rd[4:2] of the custom-0
  // multiply-accumulate families (the extended custom-0 tables), 0 for every other instruction.
  typedef struct packed {
    logic [2:0] xop;
    logic [2:0] funct3;
    logic [2:0] sub;
  } od_dsp_op_t;

  // Predicate of an extension instruction, instr[31:28].
  typedef enum logic [3:0] {
    PRED_ALWAYS = 4'd0,
    PRED_F0     = 4'd1,
    PRED_F1     = 4'd2,
    PRED_F2     = 4'd3,
    PRED_F3     = 4'd4,
    PRED_F4     = 4'd5,
    PRED_F5     = 4'd6,
    PRED_F6     = 4'd7,
    PRED_F7     = 4'd8,
    PRED_Z      = 4'd9,    // zero flag set
    PRED_N      = 4'd10,   // sign flag set
    PRED_V      = 4'd11,   // saturation flag set
    PRED_NZ     = 4'd12,   // zero flag clear
    PRED_NN     = 4'd13,   // sign flag clear
    PRED_NV     = 4'd14,   // saturation flag clear
    PRED_RSVD   = 4'd15    // reserved: illegal instruction
  } od_pred_e;

  // Register classes the scoreboard tracks.
  typedef enum logic [1:0] {
    RC_INT = 2'd0,
    RC_FP  = 2'd1,
    RC_ACC = 2'd2
  } od_reg_class_e;

  // A front-end prediction that does not fall on an instruction boundary. The align unit never
  // builds an instruction from bits of a predicted target line: the instruction whose first
  // halfword carries the mark is presented with its own pc, its bits are not used, and cut
  // says why. D turns CUT_PRED into a redirect to its own pc with prediction suppressed (the
  // front end drops the stale BTB entry) and CUT_LOOP into the hardware-loop set-up exception.
  typedef enum logic [1:0] {
    CUT_NONE = 2'd0,  // the instruction is whole
    CUT_PRED = 2'd1,  // a predicted-taken mark (BTB) falls inside the instruction
    CUT_LOOP = 2'd2   // the end of an active hardware-loop body falls inside the instruction
  } od_cut_e;

  // ------------------------------------------------------------------------------------------
  // Decoded instruction (output of decode in D, input of issue)
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;         // slot holds an instruction
    logic [31:0]       pc;
    logic [31:0]       instr;         // raw encoding; a 16-bit one in [15:0], upper half zero
    logic              compressed;    // 16-bit encoding (pc advances by 2)
    logic              illegal;       // illegal-instruction trap in D
    logic              fetch_fault;   // instruction access fault from fetch
    od_cut_e           cut;           // a prediction cut the instruction (its bits are unused)
    logic              pred_taken;    // front end predicted this instruction taken
    logic [31:0]       pred_target;   // predicted next pc when pred_taken
    od_unit_e          unit;
    logic              slot0_ok;      // may issue in slot 0
    logic              slot1_ok;      // may issue in slot 1
    logic              issue_alone;   // CSR, SYS: issues with no partner
    // integer and FP register operands
    logic [4:0]        rs1;
    logic [4:0]        rs2;
    logic [4:0]        rs3;           // FMA third source
    logic [4:0]        rd;
    logic              rs1_used;
    logic              rs2_used;
    logic              rs3_used;
    logic              rd_we;         // writes rd (never set for rd = x0 of class RC_INT)
    od_reg_class_e     rs1_class;
    od_reg_class_e     rs2_class;
    od_reg_class_e     rd_class;
    logic [4:0]        rd2;           // second destination (dual X/Y load: Y data)
    logic              rd2_we;
    // immediate and operand selection
    logic [31:0]       imm;
    logic              use_imm;       // operand b is imm
    logic              use_pc;        // operand a is pc (AUIPC)
    // integer operations
    od_alu_op_e        alu_op;
    od_br_op_e         br_op;
    od_mul_op_e        mul_op;
    od_div_op_e        div_op;
    // memory
    logic              mem_store;
    od_mem_size_e      mem_size;
    logic              mem_unsigned;
    logic              mem_dual;      // dual X/Y load
    od_amode_e         amode;
    logic [2:0]        ptr_x;         // pointer register for the (X) access
    logic [2:0]        ptr_y;         // pointer register for the Y access of a dual load
    // system
    od_csr_op_e        csr_op;
    logic [11:0]       csr_addr;
    od_sys_op_e        sys_op;
    // FP
    od_fpu_op_e        fpu_op;
    logic [2:0]        fp_rm;         // rounding-mode field (7 = dynamic)
    // DSP extension
    od_dsp_op_t        dsp_op;
    od_pred_e          pred;          // predicate (PRED_ALWAYS for all non-extension instructions)
    logic [1:0]        acc_dst;       // accumulator written
    logic [1:0]        acc_src;       // accumulator read (ACC.EXT, ACC.ADD source)
    logic              acc_rd;        // reads an accumulator
    logic              acc_we;        // writes an accumulator
    logic [2:0]        flag_dst;      // static flag written by a compare or flag operation
    logic              flag_we;       // writes a static flag
    logic              flag_lanes;    // ... the lane mask f4..f7 (CMPL; flag_dst = 4)
    logic              freg_acc;      // flag register (dynamic predicate, FGET): accumulator
    logic [4:0]        freg;          // ... its index: GPR x[freg] or accumulator a[freg[1:0]]
    logic              flags_rd;      // reads the branch file (predicate or flag operand)
    logic              hwloop_idx;    // hardware loop set up by LP.SETUP
  } od_decoded_t;

  // ------------------------------------------------------------------------------------------
  // Front end to back end
  // ------------------------------------------------------------------------------------------

  // One instruction presented by the align unit to decode.
  typedef struct packed {
    logic        valid;
    logic [31:0] pc;
    logic [31:0] instr;          // 16-bit encodings in [15:0], upper half zero
    logic        compressed;
    logic        fetch_fault;    // the fetch of any part of this instruction faulted
    logic        pred_taken;
    logic [31:0] pred_target;
    od_cut_e     cut;            // CUT_NONE unless a prediction cut the instruction
  } od_fetch_instr_t;

  // Redirect of the front end: mispredict from E1, trap entry and return from W, fence.i.
  // The front end registers it at its boundary: F1 addresses pc in the next cycle.
  typedef struct packed {
    logic        valid;
    logic [31:0] pc;
    logic        no_pred;        // fetch the instruction at pc with every prediction
                                 // suppressed and drop the BTB entry that cut it
    logic        fence_i;        // FENCE.I: clear the BTB valid bits and the loop buffer
  } od_redirect_t;

  // Predictor update from branch resolution in E1.
  typedef struct packed {
    logic        valid;          // a branch, JAL or JALR resolved
    logic [31:0] pc;
    logic        compressed;
    logic        is_cond;        // conditional branch (bimodal table update)
    logic        is_call;        // JAL/JALR with rd = x1 or x5
    logic        is_ret;         // JALR with rs1 = x1 or x5, rd = x0
    logic        taken;
    logic [31:0] target;
    logic        mispredict;
  } od_bp_update_t;

  // ------------------------------------------------------------------------------------------
  // TCM port (core or slave side): one request per cycle, data one cycle after the grant.
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                   req;
    logic                   we;
    logic [31:0]            addr;   // byte address; bits [2:0] select lanes through be
    logic [FETCH_W-1:0]     wdata;
    logic [FETCH_BYTES-1:0] be;
  } od_tcm_req_t;

  typedef struct packed {
    logic               gnt;     // request accepted this cycle
    logic               rvalid;  // read data of the request granted in the previous cycle
    logic [FETCH_W-1:0] rdata;
    logic               err;     // with rvalid: address outside the TCM
  } od_tcm_rsp_t;

  // Request of the bus interface unit (fetch and data sides): a TCM-port request and the
  // privilege of the access, which sets AxPROT[0]. The response is od_tcm_rsp_t.
  typedef struct packed {
    logic                   req;
    logic                   we;
    logic [31:0]            addr;
    logic [FETCH_W-1:0]     wdata;
    logic [FETCH_BYTES-1:0] be;
    logic                   priv_m;  // access made in machine mode
  } od_biu_req_t;

  // ------------------------------------------------------------------------------------------
  // Instruction cache: burst reads of the bus interface unit's fetch port. A request is held
  // until gnt; its beats return in order, from the BIU's flops.
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic        req;
    logic [31:3] addr;    // first beat's word address (line-aligned for a line)
    logic [1:0]  len;     // beats minus one: 3 for a 32-byte line, 0 for an uncacheable word
    logic        device;  // device region: ARCACHE 0000
    logic        priv_m;  // access made in machine mode (AxPROT[0])
  } od_icache_rd_req_t;

  typedef struct packed {
    logic               gnt;     // request accepted this cycle
    logic               rvalid;  // one beat of the oldest granted burst
    logic [FETCH_W-1:0] rdata;
    logic               err;     // with rvalid: SLVERR or DECERR on the beat
    logic               last;    // with rvalid: the burst's last beat (RLAST)
  } od_icache_rd_rsp_t;

  // ------------------------------------------------------------------------------------------
  // Retirement interface, in the layout of the RISC-V Formal Interface, one per slot, with the
  // extension's second destination and FP write.
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic        valid;
    logic [63:0] order;
    logic [31:0] insn;
    logic        trap;
    logic        halt;
    logic        intr;        // first instruction of a trap handler
    logic [1:0]  mode;
    logic [4:0]  rs1_addr;
    logic [4:0]  rs2_addr;
    logic [31:0] rs1_rdata;
    logic [31:0] rs2_rdata;
    logic [4:0]  rd_addr;     // 0 when no integer register is written
    logic [31:0] rd_wdata;
    logic [4:0]  rd2_addr;    // second integer destination (dual X/Y load), 0 when none
    logic [31:0] rd2_wdata;
    logic        frd_we;      // FP register written
    logic [4:0]  frd_addr;
    logic [31:0] frd_wdata;
    logic [31:0] pc_rdata;
    logic [31:0] pc_wdata;
    logic [31:0] mem_addr;
    logic [3:0]  mem_rmask;
    logic [3:0]  mem_wmask;
    logic [31:0] mem_rdata;
    logic [31:0] mem_wdata;
    // a load that runs past its word: bytes (bit k: byte mem_addr + 4 + k) and data of the
    // next word, 0 otherwise (the access's 8-byte mask is {mem_rmask_hi, mem_rmask})
    logic [3:0]  mem_rmask_hi;
    logic [31:0] mem_rdata_hi;
    // interrupt entry before this instruction (valid with intr): mcause of the interrupt,
    // 0x8000_0000 | (IRQ_EXT_BASE + source), 0 after an exception; and its effective priority
    logic [31:0] intr_cause;
    logic [3:0]  intr_level;
  } od_rvfi_t;

  // ------------------------------------------------------------------------------------------
  // CSR addresses
  // ------------------------------------------------------------------------------------------
  typedef enum logic [11:0] {
    CSR_FFLAGS    = 12'h001,
    CSR_FRM       = 12'h002,
    CSR_FCSR      = 12'h003,
    // DSP extension, user read/write
    CSR_DSPSTAT   = 12'h800,  // sticky saturation, default rounding
    CSR_DSPFLAGS  = 12'h801,  // static flags [7:0], accumulator Z, N, V [19:8]
    CSR_DSPXV     = 12'h802,  // V of the integer registers x31..x1 [31:1]
    CSR_LPSTART0  = 12'h804,
    CSR_LPEND0    = 12'h805,
    CSR_LPCOUNT0  = 12'h806,
    CSR_LPSTART1  = 12'h808,
    CSR_LPEND1    = 12'h809,
    CSR_LPCOUNT1  = 12'h80A,
    CSR_LBCTL     = 12'h80C,  // loop-buffer lock control
    CSR_CYCLE     = 12'hC00,
    CSR_INSTRET   = 12'hC02,
    CSR_CYCLEH    = 12'hC80,
    CSR_INSTRETH  = 12'hC82,
    CSR_MSTATUS   = 12'h300,
    CSR_MISA      = 12'h301,
    CSR_MIE       = 12'h304,
    CSR_MTVEC     = 12'h305,
    CSR_MCOUNTEREN = 12'h306,
    CSR_MSTATUSH  = 12'h310,
    CSR_MSCRATCH  = 12'h340,
    CSR_MEPC      = 12'h341,
    CSR_MCAUSE    = 12'h342,
    CSR_MTVAL     = 12'h343,
    CSR_MIP       = 12'h344,
    CSR_MCOUNTINHIBIT = 12'h320,
    CSR_MHPMEVENT3 = 12'h323,   // event selects of mhpmcounter3 and up: 0x323 + k - 3
    CSR_MHPMCOUNTER3 = 12'hB03, // event counters: 0xB03 + k - 3, upper halves 0xB83 + k - 3
    CSR_MHPMCOUNTER3H = 12'hB83,
    CSR_HPMCOUNTER3 = 12'hC03,  // user read-only views, per mcounteren
    CSR_HPMCOUNTER3H = 12'hC83,
    CSR_PMPCFG0   = 12'h3A0,
    CSR_PMPCFG1   = 12'h3A1,
    CSR_PMPADDR0  = 12'h3B0,
    // DSP extension, machine only
    CSR_SHSTAT    = 12'h7C0,  // shadow-stack depth and overflow
    CSR_SHWSEL    = 12'h7C1,  // shadow-stack window: word select
    CSR_SHWDATA   = 12'h7C2,  // shadow-stack window: word of the oldest frame
    CSR_BUSTO     = 12'h7C4,  // data-read timeout of the AXI master port, in cycles
    CSR_MCYCLE    = 12'hB00,
    CSR_MINSTRET  = 12'hB02,
    CSR_MCYCLEH   = 12'hB80,
    CSR_MINSTRETH = 12'hB82,
    CSR_MVENDORID = 12'hF11,
    CSR_MARCHID   = 12'hF12,
    CSR_MIMPID    = 12'hF13,
    CSR_MHARTID   = 12'hF14
  } od_csr_addr_e;

  // Events that mhpmeventK selects for mhpmcounterK. Each counts cycles lost to one cause, or
  // events where stated; the programmer's model defines each one exactly.
  typedef enum logic [4:0] {
    HPM_NONE         = 5'd0,   // counter does not count
    HPM_FETCH_EMPTY  = 5'd1,   // D holds no instruction and nothing else stops issue
    HPM_LOAD_USE     = 5'd2,   // issue waits for a load result
    HPM_MUL_USE      = 5'd3,   // issue waits for a multiply or ACC.EXT result
    HPM_OTHER_DEP    = 5'd4,   // issue waits for an FPU, CSR, flag or frm dependency
    HPM_PAIR_REFUSED = 5'd5,   // two presented, one issued (slot rules or pair dependency)
    HPM_MISPREDICT   = 5'd6,   // E1 redirects (events; each costs the fixed penalty)
    HPM_TCM_REFUSED  = 5'd7,   // E1 stalls on a registered TCM refusal
    HPM_SB_FULL      = 5'd8,   // a store waits in D for a store-buffer entry
    HPM_DIV_BUSY     = 5'd9,   // E1 stalls on an integer divide
    HPM_FDIV_BUSY    = 5'd10,  // E1 stalls on FDIV.S or FSQRT.S
    HPM_REPLAY       = 5'd11,  // instructions replayed from W (events)
    HPM_SERIAL_WAIT  = 5'd12,  // E1 stalls while an access outside the TCMs completes at W
    HPM_FLUSH_W      = 5'd13,  // flushes from W: traps, MRET, FENCE.I, refetching CSR writes
    HPM_DUAL_RETIRE  = 5'd14   // cycles in which two instructions retire
  } od_hpm_event_e;
  localparam int unsigned HPM_NUM_EVENTS = 15;

  // ------------------------------------------------------------------------------------------
  // Trap causes (mcause)
  // ------------------------------------------------------------------------------------------
  typedef enum logic [4:0] {
    EXC_INSTR_MISALIGNED = 5'd0,
    EXC_INSTR_ACCESS     = 5'd1,
    EXC_ILLEGAL          = 5'd2,
    EXC_BREAKPOINT       = 5'd3,
    EXC_LOAD_MISALIGNED  = 5'd4,
    EXC_LOAD_ACCESS      = 5'd5,
    EXC_STORE_MISALIGNED = 5'd6,
    EXC_STORE_ACCESS     = 5'd7,
    EXC_ECALL_U          = 5'd8,
    EXC_ECALL_M          = 5'd11,
    EXC_SHADOW_OVERFLOW  = 5'd24,  // custom: shadow stack full on interrupt entry
    EXC_HWLOOP_SETUP     = 5'd25   // custom: illegal hardware-loop set-up
  } od_exc_cause_e;

  // Interrupt causes (mcause with bit 31 set). External sources of the interrupt controller
  // enter with cause IRQ_EXT_BASE + source.
  localparam logic [4:0] IRQ_M_SOFT = 5'd3;
  localparam logic [4:0] IRQ_M_TIMER = 5'd7;
  localparam logic [4:0] IRQ_M_EXT = 5'd11;
  localparam logic [6:0] IRQ_EXT_BASE = 7'd32;  // cause of interrupt-controller source 0
  localparam int unsigned IRQ_ID_W = 7;  // source numbers: external 0..63, bus error 64

  localparam logic [31:0] MVENDORID_VALUE = 32'h0;
  localparam logic [31:0] MARCHID_VALUE = 32'h0;
  localparam logic [31:0] MIMPID_VALUE = 32'h0001_0000;
  // RV32 I M F C and the custom extension bit X
  localparam logic [31:0] MISA_VALUE = (32'h1 << 30) | (32'h1 << 8) | (32'h1 << 12) |
                                       (32'h1 << 5) | (32'h1 << 2) | (32'h1 << 23) |
                                       (32'h1 << 20);

endpackage
