// od_coverage: functional coverage of the test plan's cover points.
//
// Sampled by the retirement monitor: instruction class per slot, the classes of the two
// instructions retiring together (dual-issue pairs), cycles without retirement (stall
// lengths), traps by the class of the trapping instruction; realignment (a 32-bit instruction
// at each halfword of its line, two 16-bit instructions in one bundle), hardware-loop back
// edges, MAC operations and back-to-back MACs into one accumulator, addressing modes,
// interrupt entries (source, level, nesting depth); and once per cycle, from the design's
// probes (sample_probe, coverage builds only): branch prediction, store-buffer occupancy,
// loop-buffer lookups, AXI address handshakes. Read the results from the simulator's
// coverage data file (make coverage).
//
// The simulator (Verilator 5.052) ignores binsof in a cross, so a point with combinations that
// the specification rules out is a coverpoint of one combined value with named bins and
// ignore_bins (the combinations ruled out, each group with its rule); dv/scripts/coverage.py
// does not count ignore bins and names any that was hit.

class od_coverage;
  // Instruction classes (od_rvfi_txn::cls_e) as constants of the bins.
  localparam int NUM_CLS = 16;
  localparam int CLS_ALU = od_rvfi_txn::CLS_ALU;
  localparam int CLS_LUI_AUIPC = od_rvfi_txn::CLS_LUI_AUIPC;
  localparam int CLS_BRANCH = od_rvfi_txn::CLS_BRANCH;
  localparam int CLS_JUMP = od_rvfi_txn::CLS_JUMP;
  localparam int CLS_LOAD = od_rvfi_txn::CLS_LOAD;
  localparam int CLS_STORE = od_rvfi_txn::CLS_STORE;
  localparam int CLS_MUL = od_rvfi_txn::CLS_MUL;
  localparam int CLS_DIV = od_rvfi_txn::CLS_DIV;
  localparam int CLS_CSR = od_rvfi_txn::CLS_CSR;
  localparam int CLS_SYS = od_rvfi_txn::CLS_SYS;
  localparam int CLS_FP = od_rvfi_txn::CLS_FP;
  localparam int CLS_DSP_MAC = od_rvfi_txn::CLS_DSP_MAC;
  localparam int CLS_DSP_SIMD = od_rvfi_txn::CLS_DSP_SIMD;
  localparam int CLS_DSP_FLAG = od_rvfi_txn::CLS_DSP_FLAG;
  localparam int CLS_DSP_AGU = od_rvfi_txn::CLS_DSP_AGU;
  localparam int CLS_OTHER = od_rvfi_txn::CLS_OTHER;
  int cls_v;
  int slot_v;
  int cls_slot_v;
  int cls0_v;
  int cls1_v;
  int pair_v;
  int retired_v;
  int stall_len_v;
  int trap_cls_v;
  int stall_run;

  // Class by retirement slot (16 * slot + class; slot 0 the older or a lone instruction, slot
  // 1 the younger of a dual-issue pair: a lone instruction always retires in slot 0).
  covergroup cg_insn;
    cp_cls: coverpoint cls_v {bins cls[] = {[0 : 15]};}
    cp_slot: coverpoint slot_v {bins slot[] = {0, 1};}
    cp_cls_slot: coverpoint cls_slot_v {
      bins slot0[] = {[CLS_ALU : CLS_OTHER]};
      bins slot1_alu = {NUM_CLS + CLS_ALU};
      bins slot1_lui = {NUM_CLS + CLS_LUI_AUIPC};
      bins slot1_branch = {NUM_CLS + CLS_BRANCH};
      bins slot1_jump = {NUM_CLS + CLS_JUMP};
      bins slot1_load = {NUM_CLS + CLS_LOAD};
      bins slot1_store = {NUM_CLS + CLS_STORE};
      bins slot1_mul = {NUM_CLS + CLS_MUL};
      bins slot1_fp = {NUM_CLS + CLS_FP};
      bins slot1_mac = {NUM_CLS + CLS_DSP_MAC};
      bins slot1_simd = {NUM_CLS + CLS_DSP_SIMD};
      bins slot1_flag = {NUM_CLS + CLS_DSP_FLAG};
      bins slot1_agu = {NUM_CLS + CLS_DSP_AGU};
      // Never the younger of a pair (architecture chapter, "Issue slots and pairing": CSR
      // and SYS issue alone; decode and issue page, "Pairing": an instruction that traps in
      // D issues alone, which every instruction of class OTHER does as an illegal
      // instruction, and a DIV pairs only as the older instruction).
      ignore_bins slot1_alone = {
        NUM_CLS + CLS_CSR, NUM_CLS + CLS_SYS, NUM_CLS + CLS_OTHER, NUM_CLS + CLS_DIV
      };
    }
  endgroup

  // Dual-issue pairs (16 * older class + younger class). Legal pairs (architecture chapter,
  // "Issue slots and pairing"; decode and issue page, "Pairing"): one instruction of each
  // pair fits pipe 0 and the other pipe 1, in either order; pipe 0 takes classes BRANCH,
  // JUMP, LOAD, STORE, DSP_AGU (LSU, branch, AGU and loop units), pipe 1 takes MUL, DIV,
  // DSP_MAC, DSP_SIMD, and both pipes take ALU, LUI_AUIPC, FP (loads and stores in pipe 0,
  // FPU operations in pipe 1) and DSP_FLAG; CSR, SYS and an instruction that traps in D
  // (class OTHER: no such opcode) issue alone; a DIV pairs only as the older.
  covergroup cg_pair;
    cp_cls0: coverpoint cls0_v {
      bins alu = {CLS_ALU};
      bins lui = {CLS_LUI_AUIPC};
      bins branch = {CLS_BRANCH};
      bins jump = {CLS_JUMP};
      bins load = {CLS_LOAD};
      bins store = {CLS_STORE};
      bins mul = {CLS_MUL};
      bins div = {CLS_DIV};
      bins fp = {CLS_FP};
      bins mac = {CLS_DSP_MAC};
      bins simd = {CLS_DSP_SIMD};
      bins flag = {CLS_DSP_FLAG};
      bins agu = {CLS_DSP_AGU};
      // CSR, SYS and instructions that trap in D issue alone.
      ignore_bins alone = {CLS_CSR, CLS_SYS, CLS_OTHER};
    }
    cp_cls1: coverpoint cls1_v {
      bins alu = {CLS_ALU};
      bins lui = {CLS_LUI_AUIPC};
      bins branch = {CLS_BRANCH};
      bins jump = {CLS_JUMP};
      bins load = {CLS_LOAD};
      bins store = {CLS_STORE};
      bins mul = {CLS_MUL};
      bins fp = {CLS_FP};
      bins mac = {CLS_DSP_MAC};
      bins simd = {CLS_DSP_SIMD};
      bins flag = {CLS_DSP_FLAG};
      bins agu = {CLS_DSP_AGU};
      // CSR, SYS and instructions that trap in D issue alone; a DIV pairs only as the older.
      ignore_bins alone = {CLS_CSR, CLS_SYS, CLS_OTHER};
      ignore_bins younger_div = {CLS_DIV};
    }
    cp_pair: coverpoint pair_v {
      bins alu_alu = {NUM_CLS * CLS_ALU + CLS_ALU};
      bins alu_lui = {NUM_CLS * CLS_ALU + CLS_LUI_AUIPC};
      bins alu_branch = {NUM_CLS * CLS_ALU + CLS_BRANCH};
      bins alu_jump = {NUM_CLS * CLS_ALU + CLS_JUMP};
      bins alu_load = {NUM_CLS * CLS_ALU + CLS_LOAD};
      bins alu_store = {NUM_CLS * CLS_ALU + CLS_STORE};
      bins alu_mul = {NUM_CLS * CLS_ALU + CLS_MUL};
      bins alu_fp = {NUM_CLS * CLS_ALU + CLS_FP};
      bins alu_mac = {NUM_CLS * CLS_ALU + CLS_DSP_MAC};
      bins alu_simd = {NUM_CLS * CLS_ALU + CLS_DSP_SIMD};
      bins alu_flag = {NUM_CLS * CLS_ALU + CLS_DSP_FLAG};
      bins alu_agu = {NUM_CLS * CLS_ALU + CLS_DSP_AGU};
      bins lui_alu = {NUM_CLS * CLS_LUI_AUIPC + CLS_ALU};
      bins lui_lui = {NUM_CLS * CLS_LUI_AUIPC + CLS_LUI_AUIPC};
      bins lui_branch = {NUM_CLS * CLS_LUI_AUIPC + CLS_BRANCH};
      bins lui_jump = {NUM_CLS * CLS_LUI_AUIPC + CLS_JUMP};
      bins lui_load = {NUM_CLS * CLS_LUI_AUIPC + CLS_LOAD};
      bins lui_store = {NUM_CLS * CLS_LUI_AUIPC + CLS_STORE};
      bins lui_mul = {NUM_CLS * CLS_LUI_AUIPC + CLS_MUL};
      bins lui_fp = {NUM_CLS * CLS_LUI_AUIPC + CLS_FP};
      bins lui_mac = {NUM_CLS * CLS_LUI_AUIPC + CLS_DSP_MAC};
      bins lui_simd = {NUM_CLS * CLS_LUI_AUIPC + CLS_DSP_SIMD};
      bins lui_flag = {NUM_CLS * CLS_LUI_AUIPC + CLS_DSP_FLAG};
      bins lui_agu = {NUM_CLS * CLS_LUI_AUIPC + CLS_DSP_AGU};
      bins branch_alu = {NUM_CLS * CLS_BRANCH + CLS_ALU};
      bins branch_lui = {NUM_CLS * CLS_BRANCH + CLS_LUI_AUIPC};
      bins branch_mul = {NUM_CLS * CLS_BRANCH + CLS_MUL};
      bins branch_fp = {NUM_CLS * CLS_BRANCH + CLS_FP};
      bins branch_mac = {NUM_CLS * CLS_BRANCH + CLS_DSP_MAC};
      bins branch_simd = {NUM_CLS * CLS_BRANCH + CLS_DSP_SIMD};
      bins branch_flag = {NUM_CLS * CLS_BRANCH + CLS_DSP_FLAG};
      bins jump_alu = {NUM_CLS * CLS_JUMP + CLS_ALU};
      bins jump_lui = {NUM_CLS * CLS_JUMP + CLS_LUI_AUIPC};
      bins jump_mul = {NUM_CLS * CLS_JUMP + CLS_MUL};
      bins jump_fp = {NUM_CLS * CLS_JUMP + CLS_FP};
      bins jump_mac = {NUM_CLS * CLS_JUMP + CLS_DSP_MAC};
      bins jump_simd = {NUM_CLS * CLS_JUMP + CLS_DSP_SIMD};
      bins jump_flag = {NUM_CLS * CLS_JUMP + CLS_DSP_FLAG};
      bins load_alu = {NUM_CLS * CLS_LOAD + CLS_ALU};
      bins load_lui = {NUM_CLS * CLS_LOAD + CLS_LUI_AUIPC};
      bins load_mul = {NUM_CLS * CLS_LOAD + CLS_MUL};
      bins load_fp = {NUM_CLS * CLS_LOAD + CLS_FP};
      bins load_mac = {NUM_CLS * CLS_LOAD + CLS_DSP_MAC};
      bins load_simd = {NUM_CLS * CLS_LOAD + CLS_DSP_SIMD};
      bins load_flag = {NUM_CLS * CLS_LOAD + CLS_DSP_FLAG};
      bins store_alu = {NUM_CLS * CLS_STORE + CLS_ALU};
      bins store_lui = {NUM_CLS * CLS_STORE + CLS_LUI_AUIPC};
      bins store_mul = {NUM_CLS * CLS_STORE + CLS_MUL};
      bins store_fp = {NUM_CLS * CLS_STORE + CLS_FP};
      bins store_mac = {NUM_CLS * CLS_STORE + CLS_DSP_MAC};
      bins store_simd = {NUM_CLS * CLS_STORE + CLS_DSP_SIMD};
      bins store_flag = {NUM_CLS * CLS_STORE + CLS_DSP_FLAG};
      bins mul_alu = {NUM_CLS * CLS_MUL + CLS_ALU};
      bins mul_lui = {NUM_CLS * CLS_MUL + CLS_LUI_AUIPC};
      bins mul_branch = {NUM_CLS * CLS_MUL + CLS_BRANCH};
      bins mul_jump = {NUM_CLS * CLS_MUL + CLS_JUMP};
      bins mul_load = {NUM_CLS * CLS_MUL + CLS_LOAD};
      bins mul_store = {NUM_CLS * CLS_MUL + CLS_STORE};
      bins mul_fp = {NUM_CLS * CLS_MUL + CLS_FP};
      bins mul_flag = {NUM_CLS * CLS_MUL + CLS_DSP_FLAG};
      bins mul_agu = {NUM_CLS * CLS_MUL + CLS_DSP_AGU};
      bins div_alu = {NUM_CLS * CLS_DIV + CLS_ALU};
      bins div_lui = {NUM_CLS * CLS_DIV + CLS_LUI_AUIPC};
      bins div_branch = {NUM_CLS * CLS_DIV + CLS_BRANCH};
      bins div_jump = {NUM_CLS * CLS_DIV + CLS_JUMP};
      bins div_load = {NUM_CLS * CLS_DIV + CLS_LOAD};
      bins div_store = {NUM_CLS * CLS_DIV + CLS_STORE};
      bins div_fp = {NUM_CLS * CLS_DIV + CLS_FP};
      bins div_flag = {NUM_CLS * CLS_DIV + CLS_DSP_FLAG};
      bins div_agu = {NUM_CLS * CLS_DIV + CLS_DSP_AGU};
      bins fp_alu = {NUM_CLS * CLS_FP + CLS_ALU};
      bins fp_lui = {NUM_CLS * CLS_FP + CLS_LUI_AUIPC};
      bins fp_branch = {NUM_CLS * CLS_FP + CLS_BRANCH};
      bins fp_jump = {NUM_CLS * CLS_FP + CLS_JUMP};
      bins fp_load = {NUM_CLS * CLS_FP + CLS_LOAD};
      bins fp_store = {NUM_CLS * CLS_FP + CLS_STORE};
      bins fp_mul = {NUM_CLS * CLS_FP + CLS_MUL};
      bins fp_fp = {NUM_CLS * CLS_FP + CLS_FP};
      bins fp_mac = {NUM_CLS * CLS_FP + CLS_DSP_MAC};
      bins fp_simd = {NUM_CLS * CLS_FP + CLS_DSP_SIMD};
      bins fp_flag = {NUM_CLS * CLS_FP + CLS_DSP_FLAG};
      bins fp_agu = {NUM_CLS * CLS_FP + CLS_DSP_AGU};
      bins mac_alu = {NUM_CLS * CLS_DSP_MAC + CLS_ALU};
      bins mac_lui = {NUM_CLS * CLS_DSP_MAC + CLS_LUI_AUIPC};
      bins mac_branch = {NUM_CLS * CLS_DSP_MAC + CLS_BRANCH};
      bins mac_jump = {NUM_CLS * CLS_DSP_MAC + CLS_JUMP};
      bins mac_load = {NUM_CLS * CLS_DSP_MAC + CLS_LOAD};
      bins mac_store = {NUM_CLS * CLS_DSP_MAC + CLS_STORE};
      bins mac_fp = {NUM_CLS * CLS_DSP_MAC + CLS_FP};
      bins mac_flag = {NUM_CLS * CLS_DSP_MAC + CLS_DSP_FLAG};
      bins mac_agu = {NUM_CLS * CLS_DSP_MAC + CLS_DSP_AGU};
      bins simd_alu = {NUM_CLS * CLS_DSP_SIMD + CLS_ALU};
      bins simd_lui = {NUM_CLS * CLS_DSP_SIMD + CLS_LUI_AUIPC};
      bins simd_branch = {NUM_CLS * CLS_DSP_SIMD + CLS_BRANCH};
      bins simd_jump = {NUM_CLS * CLS_DSP_SIMD + CLS_JUMP};
      bins simd_load = {NUM_CLS * CLS_DSP_SIMD + CLS_LOAD};
      bins simd_store = {NUM_CLS * CLS_DSP_SIMD + CLS_STORE};
      bins simd_fp = {NUM_CLS * CLS_DSP_SIMD + CLS_FP};
      bins simd_flag = {NUM_CLS * CLS_DSP_SIMD + CLS_DSP_FLAG};
      bins simd_agu = {NUM_CLS * CLS_DSP_SIMD + CLS_DSP_AGU};
      bins flag_alu = {NUM_CLS * CLS_DSP_FLAG + CLS_ALU};
      bins flag_lui = {NUM_CLS * CLS_DSP_FLAG + CLS_LUI_AUIPC};
      bins flag_branch = {NUM_CLS * CLS_DSP_FLAG + CLS_BRANCH};
      bins flag_jump = {NUM_CLS * CLS_DSP_FLAG + CLS_JUMP};
      bins flag_load = {NUM_CLS * CLS_DSP_FLAG + CLS_LOAD};
      bins flag_store = {NUM_CLS * CLS_DSP_FLAG + CLS_STORE};
      bins flag_mul = {NUM_CLS * CLS_DSP_FLAG + CLS_MUL};
      bins flag_fp = {NUM_CLS * CLS_DSP_FLAG + CLS_FP};
      bins flag_mac = {NUM_CLS * CLS_DSP_FLAG + CLS_DSP_MAC};
      bins flag_simd = {NUM_CLS * CLS_DSP_FLAG + CLS_DSP_SIMD};
      bins flag_flag = {NUM_CLS * CLS_DSP_FLAG + CLS_DSP_FLAG};
      bins flag_agu = {NUM_CLS * CLS_DSP_FLAG + CLS_DSP_AGU};
      bins agu_alu = {NUM_CLS * CLS_DSP_AGU + CLS_ALU};
      bins agu_lui = {NUM_CLS * CLS_DSP_AGU + CLS_LUI_AUIPC};
      bins agu_mul = {NUM_CLS * CLS_DSP_AGU + CLS_MUL};
      bins agu_fp = {NUM_CLS * CLS_DSP_AGU + CLS_FP};
      bins agu_mac = {NUM_CLS * CLS_DSP_AGU + CLS_DSP_MAC};
      bins agu_simd = {NUM_CLS * CLS_DSP_AGU + CLS_DSP_SIMD};
      bins agu_flag = {NUM_CLS * CLS_DSP_AGU + CLS_DSP_FLAG};
      // CSR and SYS issue alone, and so does an instruction that traps in D (class OTHER).
      ignore_bins alone = {
        [NUM_CLS * CLS_CSR + CLS_ALU : NUM_CLS * CLS_SYS + CLS_OTHER],
        [NUM_CLS * CLS_OTHER + CLS_ALU : NUM_CLS * CLS_OTHER + CLS_OTHER],
        NUM_CLS * CLS_ALU + CLS_CSR, NUM_CLS * CLS_ALU + CLS_SYS, NUM_CLS * CLS_ALU + CLS_OTHER,
        NUM_CLS * CLS_LUI_AUIPC + CLS_CSR, NUM_CLS * CLS_LUI_AUIPC + CLS_SYS,
        NUM_CLS * CLS_LUI_AUIPC + CLS_OTHER, NUM_CLS * CLS_BRANCH + CLS_CSR,
        NUM_CLS * CLS_BRANCH + CLS_SYS, NUM_CLS * CLS_BRANCH + CLS_OTHER,
        NUM_CLS * CLS_JUMP + CLS_CSR, NUM_CLS * CLS_JUMP + CLS_SYS,
        NUM_CLS * CLS_JUMP + CLS_OTHER, NUM_CLS * CLS_LOAD + CLS_CSR,
        NUM_CLS * CLS_LOAD + CLS_SYS, NUM_CLS * CLS_LOAD + CLS_OTHER,
        NUM_CLS * CLS_STORE + CLS_CSR, NUM_CLS * CLS_STORE + CLS_SYS,
        NUM_CLS * CLS_STORE + CLS_OTHER, NUM_CLS * CLS_MUL + CLS_CSR, NUM_CLS * CLS_MUL + CLS_SYS,
        NUM_CLS * CLS_MUL + CLS_OTHER, NUM_CLS * CLS_DIV + CLS_CSR, NUM_CLS * CLS_DIV + CLS_SYS,
        NUM_CLS * CLS_DIV + CLS_OTHER, NUM_CLS * CLS_FP + CLS_CSR, NUM_CLS * CLS_FP + CLS_SYS,
        NUM_CLS * CLS_FP + CLS_OTHER, NUM_CLS * CLS_DSP_MAC + CLS_CSR,
        NUM_CLS * CLS_DSP_MAC + CLS_SYS, NUM_CLS * CLS_DSP_MAC + CLS_OTHER,
        NUM_CLS * CLS_DSP_SIMD + CLS_CSR, NUM_CLS * CLS_DSP_SIMD + CLS_SYS,
        NUM_CLS * CLS_DSP_SIMD + CLS_OTHER, NUM_CLS * CLS_DSP_FLAG + CLS_CSR,
        NUM_CLS * CLS_DSP_FLAG + CLS_SYS, NUM_CLS * CLS_DSP_FLAG + CLS_OTHER,
        NUM_CLS * CLS_DSP_AGU + CLS_CSR, NUM_CLS * CLS_DSP_AGU + CLS_SYS,
        NUM_CLS * CLS_DSP_AGU + CLS_OTHER
      };
      // Both only in pipe 0: one of them would have to take pipe 1.
      ignore_bins both_pipe0 = {
        NUM_CLS * CLS_BRANCH + CLS_BRANCH, NUM_CLS * CLS_BRANCH + CLS_JUMP,
        NUM_CLS * CLS_BRANCH + CLS_LOAD, NUM_CLS * CLS_BRANCH + CLS_STORE,
        NUM_CLS * CLS_BRANCH + CLS_DSP_AGU, NUM_CLS * CLS_JUMP + CLS_BRANCH,
        NUM_CLS * CLS_JUMP + CLS_JUMP, NUM_CLS * CLS_JUMP + CLS_LOAD,
        NUM_CLS * CLS_JUMP + CLS_STORE, NUM_CLS * CLS_JUMP + CLS_DSP_AGU,
        NUM_CLS * CLS_LOAD + CLS_BRANCH, NUM_CLS * CLS_LOAD + CLS_JUMP,
        NUM_CLS * CLS_LOAD + CLS_LOAD, NUM_CLS * CLS_LOAD + CLS_STORE,
        NUM_CLS * CLS_LOAD + CLS_DSP_AGU, NUM_CLS * CLS_STORE + CLS_BRANCH,
        NUM_CLS * CLS_STORE + CLS_JUMP, NUM_CLS * CLS_STORE + CLS_LOAD,
        NUM_CLS * CLS_STORE + CLS_STORE, NUM_CLS * CLS_STORE + CLS_DSP_AGU,
        NUM_CLS * CLS_DSP_AGU + CLS_BRANCH, NUM_CLS * CLS_DSP_AGU + CLS_JUMP,
        NUM_CLS * CLS_DSP_AGU + CLS_LOAD, NUM_CLS * CLS_DSP_AGU + CLS_STORE,
        NUM_CLS * CLS_DSP_AGU + CLS_DSP_AGU
      };
      // Both only in pipe 1.
      ignore_bins both_pipe1 = {
        NUM_CLS * CLS_MUL + CLS_MUL, NUM_CLS * CLS_MUL + CLS_DIV, NUM_CLS * CLS_MUL + CLS_DSP_MAC,
        NUM_CLS * CLS_MUL + CLS_DSP_SIMD, NUM_CLS * CLS_DIV + CLS_MUL,
        NUM_CLS * CLS_DIV + CLS_DIV, NUM_CLS * CLS_DIV + CLS_DSP_MAC,
        NUM_CLS * CLS_DIV + CLS_DSP_SIMD, NUM_CLS * CLS_DSP_MAC + CLS_MUL,
        NUM_CLS * CLS_DSP_MAC + CLS_DIV, NUM_CLS * CLS_DSP_MAC + CLS_DSP_MAC,
        NUM_CLS * CLS_DSP_MAC + CLS_DSP_SIMD, NUM_CLS * CLS_DSP_SIMD + CLS_MUL,
        NUM_CLS * CLS_DSP_SIMD + CLS_DIV, NUM_CLS * CLS_DSP_SIMD + CLS_DSP_MAC,
        NUM_CLS * CLS_DSP_SIMD + CLS_DSP_SIMD
      };
      // A DIV pairs only as the older instruction (here with an older that can take pipe 0;
      // with an older of pipe 1 only, the pair is in both_pipe1).
      ignore_bins younger_div = {
        NUM_CLS * CLS_ALU + CLS_DIV, NUM_CLS * CLS_LUI_AUIPC + CLS_DIV,
        NUM_CLS * CLS_BRANCH + CLS_DIV, NUM_CLS * CLS_JUMP + CLS_DIV,
        NUM_CLS * CLS_LOAD + CLS_DIV, NUM_CLS * CLS_STORE + CLS_DIV, NUM_CLS * CLS_FP + CLS_DIV,
        NUM_CLS * CLS_DSP_FLAG + CLS_DIV, NUM_CLS * CLS_DSP_AGU + CLS_DIV
      };
    }
  endgroup

  covergroup cg_cycle;
    cp_retired: coverpoint retired_v {bins none = {0}; bins one = {1}; bins two = {2};}
  endgroup

  covergroup cg_stall;
    cp_len: coverpoint stall_len_v {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins mid_run = {[4 : 33]};
      bins div = {34};
      bins long_run = {[35 : $]};
    }
  endgroup

  // Traps by the class of the trapping instruction.
  covergroup cg_trap;
    cp_cls: coverpoint trap_cls_v {
      bins alu = {CLS_ALU};
      bins lui = {CLS_LUI_AUIPC};
      bins branch = {CLS_BRANCH};
      bins jump = {CLS_JUMP};
      bins load = {CLS_LOAD};
      bins store = {CLS_STORE};
      bins csr = {CLS_CSR};
      bins sys = {CLS_SYS};
      bins fp = {CLS_FP};
      bins mac = {CLS_DSP_MAC};
      bins simd = {CLS_DSP_SIMD};
      bins flag = {CLS_DSP_FLAG};
      bins agu = {CLS_DSP_AGU};
      bins other = {CLS_OTHER};
      // The M extension raises no exception and has no reserved encoding in RV32IMFC, so a
      // MUL or DIV traps only by a fault of its fetch or a loop end inside it (the hardware-
      // loop set-up exception), and such an instruction is reported by the halfwords fetched
      // before the trap (0, or the first halfword alone: funct7 0, class ALU), never as MUL
      // or DIV.
      ignore_bins no_exception = {CLS_MUL, CLS_DIV};
    }
  endgroup

  // Align unit: halfword offset of a 32-bit instruction in its 64-bit line (3: it straddles
  // two lines), and bundles of two 16-bit instructions.
  int align_off_v;
  int rvc_pair_v;
  covergroup cg_align;
    cp_off: coverpoint align_off_v {bins off[] = {[0 : 3]};}
  endgroup
  covergroup cg_rvc_pair;
    cp_pair: coverpoint rvc_pair_v {bins two_16 = {1};}
  endgroup

  // Hardware loops: a back edge (a non-branch instruction whose next pc is not sequential),
  // by slot, by a 16-bit end instruction and by an end that straddles two lines.
  int loop_slot_v;
  int loop_end_kind_v;
  covergroup cg_loop;
    cp_slot: coverpoint loop_slot_v {bins slot[] = {0, 1};}
    cp_end: coverpoint loop_end_kind_v {bins w32 = {0}; bins w16 = {1}; bins straddle = {2};}
  endgroup

  // MAC unit: operation (funct3 x sub) and back-to-back MACs into one accumulator.
  int mac_f3_v;
  int mac_sub_v;
  int mac_b2b_v;
  covergroup cg_mac;
    cp_f3: coverpoint mac_f3_v {bins plain = {0}; bins sat = {1}; bins acc = {2}; bins ext = {3};}
    cp_sub: coverpoint mac_sub_v {bins sub[] = {[0 : 7]};}
    x_op: cross cp_f3, cp_sub;
  endgroup
  covergroup cg_mac_b2b;
    cp_b2b: coverpoint mac_b2b_v {bins same_acc = {1};}
  endgroup

  // Addressing modes: pointer load, store, dual load and pointer set-up (funct3) x mode (sub).
  int amode_f3_v;
  int amode_sub_v;
  int amode_v;
  covergroup cg_amode;
    cp_f3: coverpoint amode_f3_v {
      bins plw = {0};
      bins plh = {1};
      bins psw = {2};
      bins psh = {3};
      bins plxy = {4};
      bins pset = {5};
    }
    cp_mode: coverpoint amode_sub_v {bins mode[] = {[0 : 3]};}
    // 4 * funct3 + mode; bins name the mode (or PLXY post-modify bits, set-up field) by index.
    cp_f3_mode: coverpoint amode_v {
      bins plw[] = {[0 : 3]};
      bins plh[] = {[4 : 7]};
      bins psw[] = {[8 : 10]};
      bins psh[] = {[12 : 14]};
      bins plxy[] = {[16 : 19]};
      bins pset[] = {[20 : 23]};
      // PSW and PSH have amode 0..2 only (DSP-extension chapter, custom-3 table): amode 3
      // (indexed) of a store is a reserved encoding, an illegal instruction.
      ignore_bins store_indexed = {11, 15};
    }
  endgroup

  // Interrupts: entries by source (below 8), level (all 16 levels are usable, level 0
  // included: interrupt controller and trap unit page) and shadow-stack depth after the entry.
  int irq_src_v;
  int irq_level_v;
  int irq_depth_v;
  covergroup cg_irq;
    cp_src: coverpoint irq_src_v {bins src[] = {[0 : 7]}; bins high = {[8 : 63]};}
    cp_level: coverpoint irq_level_v {bins level[] = {[0 : 15]};}
    cp_depth: coverpoint irq_depth_v {bins depth[] = {[1 : 4]};}
  endgroup

  // Per cycle, from the probes.
  int bp_kind_v;
  int sb_count_v;
  int lb_v;
  int axi_v;
  int slv_burst_v;
  int slv_len_v;
  covergroup cg_bp;
    cp_kind: coverpoint bp_kind_v {
      bins not_taken_ok = {0};
      bins taken_ok = {1};
      bins not_taken_miss = {2};
      bins taken_miss = {3};
      bins ret_ok = {5};
      bins ret_miss = {7};
    }
  endgroup
  covergroup cg_sb;
    cp_count: coverpoint sb_count_v {bins count[] = {[0 : 4]};}
  endgroup
  covergroup cg_lb;
    cp_lb: coverpoint lb_v {
      bins miss = {0}; bins hit = {1}; bins fill = {2}; bins fill_locked = {3};
    }
  endgroup
  covergroup cg_axi;
    cp_kind: coverpoint axi_v {
      bins mst_read = {0};
      bins mst_write = {1};
      bins slv_write = {2};
      bins slv_read = {3};
      bins slv_err = {4};
    }
  endgroup
  covergroup cg_axi_slv;
    cp_burst: coverpoint slv_burst_v {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    cp_len: coverpoint slv_len_v {
      bins single = {0}; bins short_run = {[1 : 7]}; bins long_run = {[8 : 255]};
    }
  endgroup

  int last_mac_acc;

  function new();
    cg_insn = new();
    cg_pair = new();
    cg_cycle = new();
    cg_stall = new();
    cg_trap = new();
    cg_align = new();
    cg_rvc_pair = new();
    cg_loop = new();
    cg_mac = new();
    cg_mac_b2b = new();
    cg_amode = new();
    cg_irq = new();
    cg_bp = new();
    cg_sb = new();
    cg_lb = new();
    cg_axi = new();
    cg_axi_slv = new();
    stall_run = 0;
    last_mac_acc = -1;
  endfunction

  function void sample_insn(od_rvfi_txn t);
    cls_v = int'(t.cls());
    slot_v = int'(t.slot);
    cls_slot_v = 16 * slot_v + cls_v;
    cg_insn.sample();
    if (t.rvfi.trap) begin
      trap_cls_v = cls_v;
      cg_trap.sample();
    end
`ifdef OD_COVERAGE
    sample_detail(t);
`endif
  endfunction

  // The instruction-level points of the test plan beyond the class.
  function void sample_detail(od_rvfi_txn t);
    logic [31:0] i;
    logic [31:0] len;
    bit control;
    i = t.rvfi.insn;
    len = t.is_compressed() ? 32'd2 : 32'd4;
    if (!t.is_compressed()) begin
      align_off_v = int'(t.rvfi.pc_rdata[2:1]);
      cg_align.sample();
    end
    control = t.cls() inside {CLS_BRANCH, CLS_JUMP, CLS_SYS};
    if (!t.rvfi.trap && !control && !t.rvfi.intr && t.rvfi.pc_wdata != t.rvfi.pc_rdata + len) begin
      loop_slot_v = int'(t.slot);
      loop_end_kind_v = t.is_compressed() ? 1 : ((t.rvfi.pc_rdata[2:1] == 2'd3) ? 2 : 0);
      cg_loop.sample();
    end
    if (!t.is_compressed() && i[6:0] == 7'h0B) begin
      mac_f3_v = int'(i[14:12]);
      mac_sub_v = int'(i[27:25]);
      cg_mac.sample();
      if (i[14:12] <= 3'd1) begin
        if (last_mac_acc == int'(i[8:7])) begin
          mac_b2b_v = 1;
          cg_mac_b2b.sample();
        end
        last_mac_acc = int'(i[8:7]);
      end else begin
        last_mac_acc = -1;
      end
    end else begin
      last_mac_acc = -1;
    end
    if (!t.is_compressed() && i[6:0] == 7'h7B && i[14:12] <= 3'd5) begin
      amode_f3_v = int'(i[14:12]);
      amode_sub_v = int'(i[26:25]);
      amode_v = 4 * amode_f3_v + amode_sub_v;
      cg_amode.sample();
    end
    if (t.rvfi.intr && t.rvfi.intr_cause[31]) begin
      irq_src_v = int'(t.rvfi.intr_cause[6:0]) - 32;
      irq_level_v = int'(t.rvfi.intr_level);
      irq_depth_v = int'(od_model_get_csr(32'h7C0) & 32'hF);
      cg_irq.sample();
    end
  endfunction

  // Once per cycle in coverage builds, with the design's probes of that cycle.
  function void sample_probe(bit bp_valid, bit bp_taken, bit bp_miss, bit bp_ret,
                             logic [2:0] sb_count, bit lb_lookup, bit lb_hit, bit lb_fill,
                             bit lb_lock, bit mst_ar, bit mst_aw, bit slv_aw, bit slv_ar,
                             logic [1:0] slv_burst, logic [7:0] slv_len, bit slv_err);
    if (bp_valid) begin
      bp_kind_v = int'(bp_taken) + 2 * int'(bp_miss) + 4 * int'(bp_ret);
      cg_bp.sample();
    end
    sb_count_v = int'(sb_count);
    cg_sb.sample();
    if (lb_lookup) begin
      lb_v = int'(lb_hit);
      cg_lb.sample();
    end
    if (lb_fill) begin
      lb_v = lb_lock ? 3 : 2;
      cg_lb.sample();
    end
    if (mst_ar) begin
      axi_v = 0;
      cg_axi.sample();
    end
    if (mst_aw) begin
      axi_v = 1;
      cg_axi.sample();
    end
    if (slv_aw || slv_ar) begin
      axi_v = slv_aw ? 2 : 3;
      cg_axi.sample();
      slv_burst_v = int'(slv_burst);
      slv_len_v = int'(slv_len);
      cg_axi_slv.sample();
    end
    if (slv_err) begin
      axi_v = 4;
      cg_axi.sample();
    end
  endfunction

  // Once per cycle after reset, with the instructions that retired in it (null if none).
  function void sample_cycle(od_rvfi_txn t0, od_rvfi_txn t1);
    retired_v = int'(t0 != null) + int'(t1 != null);
    cg_cycle.sample();
    if (t0 != null && t1 != null) begin
      cls0_v = int'(t0.cls());
      cls1_v = int'(t1.cls());
      pair_v = 16 * cls0_v + cls1_v;
      cg_pair.sample();
      if (t0.is_compressed() && t1.is_compressed()) begin
        rvc_pair_v = 1;
        cg_rvc_pair.sample();
      end
    end
    if (retired_v == 0) begin
      stall_run++;
    end else if (stall_run != 0) begin
      stall_len_v = stall_run;
      cg_stall.sample();
      stall_run = 0;
    end
  endfunction
endclass
