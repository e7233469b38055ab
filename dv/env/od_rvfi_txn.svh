// od_rvfi_txn: one retired instruction as seen on od_top's retirement channel.
//
// Carries the channel fields plus the slot it retired from and the cycle number (counted
// from reset release), and decodes the instruction class for coverage.
class od_rvfi_txn;
  od_pkg::od_rvfi_t rvfi;
  int unsigned slot;
  longint unsigned cycle;

  // Instruction classes of the test plan.
  typedef enum int {
    CLS_ALU,
    CLS_LUI_AUIPC,
    CLS_BRANCH,
    CLS_JUMP,
    CLS_LOAD,
    CLS_STORE,
    CLS_MUL,
    CLS_DIV,
    CLS_CSR,
    CLS_SYS,
    CLS_FP,
    CLS_DSP_MAC,
    CLS_DSP_SIMD,
    CLS_DSP_FLAG,
    CLS_DSP_AGU,
    CLS_OTHER
  } cls_e;

  function new(od_pkg::od_rvfi_t rvfi, int unsigned slot, longint unsigned cycle);
    this.rvfi = rvfi;
    this.slot = slot;
    this.cycle = cycle;
  endfunction

  function bit is_compressed();
    return rvfi.insn[1:0] != 2'b11;
  endfunction

  // Class of a 32-bit encoding or of a 16-bit one (by its quadrant and funct3).
  function cls_e cls();
    logic [31:0] i;
    i = rvfi.insn;
    if (is_compressed()) return cls16(i[15:0]);
    case (i[6:0])
      7'h13, 7'h0F: return (i[6:0] == 7'h0F) ? CLS_SYS : CLS_ALU;
      7'h33: begin
        if (i[31:25] == 7'h01) return i[14] ? CLS_DIV : CLS_MUL;
        return CLS_ALU;
      end
      7'h37, 7'h17: return CLS_LUI_AUIPC;
      7'h63: return CLS_BRANCH;
      7'h6F, 7'h67: return CLS_JUMP;
      7'h03: return CLS_LOAD;
      7'h23: return CLS_STORE;
      7'h73: return (i[14:12] == 3'b000) ? CLS_SYS : CLS_CSR;
      7'h07, 7'h27, 7'h43, 7'h47, 7'h4B, 7'h4F, 7'h53: return CLS_FP;
      7'h0B: return CLS_DSP_MAC;
      7'h2B: return CLS_DSP_SIMD;
      7'h5B: return CLS_DSP_FLAG;
      7'h7B: return CLS_DSP_AGU;
      default: return CLS_OTHER;
    endcase
  endfunction

  function cls_e cls16(logic [15:0] c);
    case ({
      c[1:0], c[15:13]
    })
      5'b00_000, 5'b01_000, 5'b01_010, 5'b01_011, 5'b01_100, 5'b10_000: return CLS_ALU;
      5'b00_010, 5'b10_010: return CLS_LOAD;
      5'b00_110, 5'b10_110: return CLS_STORE;
      5'b00_011, 5'b10_011, 5'b00_111, 5'b10_111, 5'b00_001, 5'b10_001, 5'b00_101, 5'b10_101:
        return CLS_FP;
      5'b01_001, 5'b01_101: return CLS_JUMP;
      5'b01_110, 5'b01_111: return CLS_BRANCH;
      5'b10_100: begin
        // c.jr/c.jalr/c.mv/c.add/c.ebreak
        if (c[6:2] != 5'd0) return CLS_ALU;
        if (c[11:7] == 5'd0) return CLS_SYS;
        return CLS_JUMP;
      end
      default: return CLS_OTHER;
    endcase
  endfunction

  // CSR address of a Zicsr instruction, or -1.
  function int csr_addr();
    if (is_compressed()) return -1;
    if (rvfi.insn[6:0] != 7'h73 || rvfi.insn[14:12] == 3'b000 || rvfi.insn[14:12] == 3'b100) begin
      return -1;
    end
    return int'(rvfi.insn[31:20]);
  endfunction

  function string sprint();
    return $sformatf(
        {
          "order=%0d slot=%0d pc=%08x insn=%08x rd=x%0d:%08x rd2=x%0d:%08x f%0d(%0b):%08x ",
          "mem=%08x r%01x%01x:%08x_%08x w%01x:%08x trap=%0b intr=%0b"
        },
        rvfi.order,
        slot,
        rvfi.pc_rdata,
        rvfi.insn,
        rvfi.rd_addr,
        rvfi.rd_wdata,
        rvfi.rd2_addr,
        rvfi.rd2_wdata,
        rvfi.frd_addr,
        rvfi.frd_we,
        rvfi.frd_wdata,
        rvfi.mem_addr,
        rvfi.mem_rmask_hi,
        rvfi.mem_rmask,
        rvfi.mem_rdata_hi,
        rvfi.mem_rdata,
        rvfi.mem_wmask,
        rvfi.mem_wdata,
        rvfi.trap,
        rvfi.intr
    );
  endfunction
endclass
