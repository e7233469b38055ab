// od_pmp: physical memory protection (RISC-V privileged architecture, PMP section).
// Cfg.pmp_regions regions (0..16) with 4-byte granularity: modes OFF, TOR, NA4 and NAPOT, the
// R, W, X permissions and the lock bit. CSR port: sixteen entries are architectural
// (pmpcfg0..3, pmpaddr0..15); csr_hit_o flags them, combinationally from csr_addr_i, and
// csr_rdata_o returns the addressed one (0 when there is no hit). Entries at or above
// Cfg.pmp_regions read 0 and ignore writes. A write (csr_we_i, the final value after any set
// or clear) takes effect at the end of the cycle and is seen by the checks from the next
// cycle. WARL: pmpcfg bits [6:5] read 0; a byte with R = 0 and W = 1 (reserved) keeps its old
// value; a locked byte and its pmpaddr ignore writes, and so does pmpaddr(i-1) when region i
// is locked and in TOR mode. Locks clear only at reset.
// The NAPOT mask and masked base of every region are computed from the written value and
// registered with it, so each check is one compare per region (a masked equality, or two
// magnitude compares against pmpaddr for TOR) and a priority select of the lowest-numbered
// matching region. Checks are combinational: a 64-bit fetch line under priv_i gives one X
// fault bit per 4-byte half; a load (R), the Y word of a dual X/Y load (R) and a store (W)
// are checked under ls_priv_i (MPP when mstatus.MPRV is set) at the granule of their first
// byte. A load (or Y word) that crosses into the next granule is also checked there: the
// granule ld*_hi_waddr_i when ld*_hi_valid_i is set (registered by the LSU, no adder here),
// else {granule[31:1], 1}; the lowest-numbered region matching either must match both (the
// LSU traps a crossing store as misaligned first). No match: M succeeds, U fails if any region.
module od_pmp
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  localparam int unsigned GrainBytes = 4,
  localparam int unsigned IfGrains = FETCH_BYTES / GrainBytes
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  // CSR access (the core decodes the instruction and its privilege; this port holds the state)
  input  logic [11:0]         csr_addr_i,
  input  logic                csr_we_i,
  input  logic [31:0]         csr_wdata_i,
  output logic [31:0]         csr_rdata_o,
  output logic                csr_hit_o,
  // privilege of the fetch checks, and of the load and store checks (mstatus.MPRV applied)
  input  od_priv_e            priv_i,
  input  od_priv_e            ls_priv_i,
  // instruction fetch of a 64-bit line (bits [2:0] ignored): fault bit k for bytes 4k..4k+3
  input  logic [31:0]         if_addr_i,
  output logic [IfGrains-1:0] if_fault_o,
  // load
  input  logic [31:0]         ld_addr_i,
  input  od_mem_size_e        ld_size_i,
  output logic                ld_fault_o,
  // the granule after the load's first one (the word after its word), when given
  input  logic                ld_hi_valid_i = 1'b0,
  input  logic [29:0]         ld_hi_waddr_i = '0,
  // Y word of a dual X/Y load (any alignment) and the granule after its first one
  input  logic [31:0]         ld2_addr_i,
  input  logic                ld2_hi_valid_i = 1'b0,
  input  logic [29:0]         ld2_hi_waddr_i = '0,
  output logic                ld2_fault_o,
  // store
  input  logic [31:0]         st_addr_i,
  input  od_mem_size_e        st_size_i,
  output logic                st_fault_o
);

  localparam int unsigned NumRegions = Cfg.pmp_regions;
  localparam int unsigned RegN = (NumRegions > 0) ? NumRegions : 1;  // array size
  localparam int unsigned NumEntries = 16;  // architectural pmpaddr CSRs
  localparam int unsigned CfgPerCsr = 4;  // pmpcfg bytes per CSR (RV32)
  localparam int unsigned GrainW = $clog2(GrainBytes);
  localparam int unsigned PmpAddrW = 32;  // pmpaddr holds address bits [33:2]
  localparam int unsigned NumChecks = IfGrains + 5;
  localparam int unsigned ChkLd = IfGrains;
  localparam int unsigned ChkSt = IfGrains + 1;
  localparam int unsigned ChkLd2 = IfGrains + 2;
  localparam int unsigned ChkLdHi = IfGrains + 3;  // next granule of a crossing load
  localparam int unsigned ChkLd2Hi = IfGrains + 4;  // next granule of a crossing Y word
  localparam logic [11:0] CfgBase = CSR_PMPCFG0;
  localparam logic [11:0] AddrBase = CSR_PMPADDR0;
  localparam logic [7:0] CfgWarlMask = 8'b1001_1111;  // bits [6:5] read 0

  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NA4   = 2'd2,
    PMP_NAPOT = 2'd3
  } pmp_mode_e;

  typedef struct packed {
    logic      lock;
    logic [1:0] rsvd;  // reads 0
    pmp_mode_e mode;
    logic      x;
    logic      w;
    logic      r;
  } pmp_cfg_t;

  // Permission each check needs.
  typedef enum logic [1:0] {
    NEED_X = 2'd0,
    NEED_R = 2'd1,
    NEED_W = 2'd2
  } need_e;

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------
  if (NumRegions > NumEntries) begin : gen_regions_check
    $fatal(1, "od_pmp: Cfg.pmp_regions must be at most 16");
  end
  if ((CfgBase[1:0] != 2'b00) || (AddrBase[3:0] != 4'h0)) begin : gen_csr_map_check
    $fatal(1, "od_pmp: pmpcfg0 must be 4-aligned and pmpaddr0 16-aligned in the CSR map");
  end
  if (IfGrains != 2) begin : gen_fetch_check
    $fatal(1, "od_pmp: the fetch line must be two 4-byte granules");
  end

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  pmp_cfg_t            cfg_q      [RegN];
  logic [PmpAddrW-1:0] addr_q     [RegN];
  // NA4/NAPOT compare: granule index & mask == base (mask all ones for NA4)
  logic [PmpAddrW-1:0] nap_mask_q [RegN];
  logic [PmpAddrW-1:0] nap_base_q [RegN];

  // ------------------------------------------------------------------------------------------
  // CSR decode
  // ------------------------------------------------------------------------------------------
  logic       cfg_sel;
  logic       addr_sel;
  logic [1:0] cfg_idx;
  logic [3:0] addr_idx;

  assign cfg_sel   = (csr_addr_i[11:2] == CfgBase[11:2]);
  assign addr_sel  = (csr_addr_i[11:4] == AddrBase[11:4]);
  assign cfg_idx   = csr_addr_i[1:0];
  assign addr_idx  = csr_addr_i[3:0];
  assign csr_hit_o = cfg_sel || addr_sel;

  // Read: unimplemented entries read 0.
  always_comb begin
    csr_rdata_o = '0;
    for (int unsigned i = 0; i < RegN; i++) begin
      if (cfg_sel && (cfg_idx == 2'(i / CfgPerCsr))) begin
        csr_rdata_o[8*(i%CfgPerCsr)+:8] = cfg_q[i];
      end
      if (addr_sel && (addr_idx == 4'(i))) begin
        csr_rdata_o = addr_q[i];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // CSR write: lock and WARL rules, then the derived compare values of the written region
  // ------------------------------------------------------------------------------------------
  for (genvar i = 0; i < NumRegions; i++) begin : gen_region
    pmp_cfg_t            cfg_d;
    logic                cfg_we;
    logic [PmpAddrW-1:0] addr_d;
    logic                addr_we;
    logic [PmpAddrW-1:0] nap_mask_d;
    logic [PmpAddrW-1:0] nap_base_d;
    logic                derive_we;
    logic                wr_reserved;
    logic                addr_locked;
    logic                next_na4;
    logic [PmpAddrW-1:0] addr_next;
    logic [PmpAddrW-1:0] addr_inc;

    assign cfg_d    = pmp_cfg_t'(csr_wdata_i[8*(i%CfgPerCsr)+:8] & CfgWarlMask);
    assign wr_reserved = !cfg_d.r && cfg_d.w;
    if (i + 1 < NumRegions) begin : gen_tor_lock
      // A locked TOR region above also freezes this region's pmpaddr (its bottom).
      assign addr_locked = cfg_q[i].lock || (cfg_q[i+1].lock && (cfg_q[i+1].mode == PMP_TOR));
    end else begin : gen_top_region
      assign addr_locked = cfg_q[i].lock;
    end

    assign cfg_we  = csr_we_i && cfg_sel && (cfg_idx == 2'(i / CfgPerCsr)) &&
                        !cfg_q[i].lock && !wr_reserved;
    assign addr_we = csr_we_i && addr_sel && (addr_idx == 4'(i)) && !addr_locked;
    assign addr_d  = csr_wdata_i;

    // The derived values follow the register values after this cycle's write.
    assign next_na4  = cfg_we ? (cfg_d.mode == PMP_NA4) : (cfg_q[i].mode == PMP_NA4);
    assign addr_next = addr_we ? addr_d : addr_q[i];
    assign addr_inc  = addr_next + PmpAddrW'(1);
    // NAPOT: the trailing ones of pmpaddr and the zero above them are the don't-care bits
    // (addr ^ (addr + 1)); all ones covers the whole 34-bit space (mask 0).
    assign nap_mask_d = next_na4 ? '1 : ~(addr_next ^ addr_inc);
    assign nap_base_d = addr_next & nap_mask_d;
    assign derive_we  = cfg_we || addr_we;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[i] <= '0;
      end else if (cfg_we) begin
        cfg_q[i] <= cfg_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        addr_q[i] <= '0;
      end else if (addr_we) begin
        addr_q[i] <= addr_d;
      end
    end

    // Reset values match pmpaddr = 0 in OFF mode: NAPOT mask of 0 is ~1.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        nap_mask_q[i] <= ~PmpAddrW'(1);
        nap_base_q[i] <= '0;
      end else if (derive_we) begin
        nap_mask_q[i] <= nap_mask_d;
        nap_base_q[i] <= nap_base_d;
      end
    end
  end

  if (NumRegions == 0) begin : gen_no_regions
    // No region: the CSRs read 0, writes have no effect, nothing matches.
    logic unused_csr_write;
    assign cfg_q[0]         = '0;
    assign addr_q[0]        = '0;
    assign nap_mask_q[0]    = '0;
    assign nap_base_q[0]    = '0;
    assign unused_csr_write = csr_we_i ^ (^csr_wdata_i);
  end

  // ------------------------------------------------------------------------------------------
  // Checks: per check port, the granule index, the needed permission and the crossing flag
  // ------------------------------------------------------------------------------------------
  logic [PmpAddrW-1:0] chk_grain  [NumChecks];  // address bits [33:2], [33:32] = 0
  need_e               chk_need   [NumChecks];
  logic                chk_cross  [NumChecks];  // access crosses a 4-byte boundary
  od_priv_e            chk_priv   [NumChecks];
  logic [RegN-1:0]     chk_match  [NumChecks];
  logic [RegN-1:0]     chk_first  [NumChecks];  // lowest-numbered matching region, one-hot
  logic [RegN-1:0]     chk_allow  [NumChecks];  // region grants this check's access
  logic                chk_fault  [NumChecks];

  logic ld_cross;   // the load crosses into the next granule
  logic ld2_cross;  // the Y word does

  // Crossing: a halfword at offset 3 or a word at a non-zero offset.
  function automatic logic crosses_grain(input logic [GrainW-1:0] offset, input od_mem_size_e size);
    unique case (size)
      MEM_H:   return (offset == 2'd3);
      MEM_W:   return (offset != 2'd0);
      default: return 1'b0;
    endcase
  endfunction

  assign ld_cross = crosses_grain(ld_addr_i[GrainW-1:0], ld_size_i);
  assign ld2_cross = crosses_grain(ld2_addr_i[GrainW-1:0], MEM_W);

  for (genvar k = 0; k < IfGrains; k++) begin : gen_if_chk
    assign chk_grain[k] = PmpAddrW'({if_addr_i[31:$clog2(FETCH_BYTES)], 1'(k)});
    assign chk_need[k]  = NEED_X;
    assign chk_cross[k] = 1'b0;
    assign chk_priv[k]  = priv_i;
  end
  assign chk_grain[ChkLd] = PmpAddrW'(ld_addr_i[31:GrainW]);
  assign chk_need[ChkLd]  = NEED_R;
  assign chk_cross[ChkLd] = ld_cross && ld_addr_i[GrainW] && !ld_hi_valid_i;
  assign chk_grain[ChkSt] = PmpAddrW'(st_addr_i[31:GrainW]);
  assign chk_need[ChkSt]  = NEED_W;
  assign chk_cross[ChkSt] = crosses_grain(st_addr_i[GrainW-1:0], st_size_i);
  assign chk_priv[ChkSt]  = ls_priv_i;
  assign chk_priv[ChkLd]  = ls_priv_i;
  // The next granule of a crossing load: given by the LSU, or the one within its row (without
  // it, a crossing load with ld_addr_i[2] = 1 runs into the next row and faults through
  // chk_cross of ChkLd).
  assign chk_grain[ChkLdHi] = ld_hi_valid_i ? PmpAddrW'(ld_hi_waddr_i) :
                                              PmpAddrW'({ld_addr_i[31:GrainW+1], 1'b1});
  assign chk_need[ChkLdHi] = NEED_R;
  assign chk_cross[ChkLdHi] = 1'b0;
  assign chk_priv[ChkLdHi] = ls_priv_i;
  assign chk_grain[ChkLd2] = PmpAddrW'(ld2_addr_i[31:GrainW]);
  assign chk_need[ChkLd2]  = NEED_R;
  assign chk_cross[ChkLd2] = ld2_cross && ld2_addr_i[GrainW] && !ld2_hi_valid_i;
  assign chk_priv[ChkLd2]  = ls_priv_i;
  assign chk_grain[ChkLd2Hi] = ld2_hi_valid_i ? PmpAddrW'(ld2_hi_waddr_i) :
                                                PmpAddrW'({ld2_addr_i[31:GrainW+1], 1'b1});
  assign chk_need[ChkLd2Hi] = NEED_R;
  assign chk_cross[ChkLd2Hi] = 1'b0;
  assign chk_priv[ChkLd2Hi] = ls_priv_i;

  logic unused_if_offset;
  assign unused_if_offset = ^if_addr_i[$clog2(FETCH_BYTES)-1:0];

  for (genvar c = 0; c < NumChecks; c++) begin : gen_chk
    // Region match: one compare per region, from the registers only.
    for (genvar i = 0; i < RegN; i++) begin : gen_match
      logic tor_below_top;
      logic tor_above_bottom;
      logic nap_hit;
      logic match;
      logic allow;

      assign tor_below_top = (chk_grain[c] < addr_q[i]);
      if (i == 0) begin : gen_bottom_zero
        assign tor_above_bottom = 1'b1;
      end else begin : gen_bottom_prev
        assign tor_above_bottom = (chk_grain[c] >= addr_q[i-1]);
      end
      assign nap_hit = ((chk_grain[c] & nap_mask_q[i]) == nap_base_q[i]);

      always_comb begin
        unique case (cfg_q[i].mode)
          PMP_TOR:            match = tor_below_top && tor_above_bottom;
          PMP_NA4, PMP_NAPOT: match = nap_hit;
          default:            match = 1'b0;
        endcase
      end
      assign chk_match[c][i] = match;

      // Permission, independent of the address: an unlocked region grants M everything.
      always_comb begin
        unique case (chk_need[c])
          NEED_X:  allow = cfg_q[i].x;
          NEED_R:  allow = cfg_q[i].r;
          default: allow = cfg_q[i].w;
        endcase
        if ((chk_priv[c] == PRIV_M) && !cfg_q[i].lock) begin
          allow = 1'b1;
        end
      end
      assign chk_allow[c][i] = allow;
    end

    // Priority select: the lowest-numbered matching region decides.
    always_comb begin
      logic lower_match;
      lower_match = 1'b0;
      for (int unsigned i = 0; i < RegN; i++) begin
        chk_first[c][i] = chk_match[c][i] && !lower_match;
        lower_match     = lower_match || chk_match[c][i];
      end
    end

    // No match: M succeeds; U fails when at least one region is implemented.
    always_comb begin
      if (|chk_match[c]) begin
        chk_fault[c] = !(|(chk_first[c] & chk_allow[c]));
      end else begin
        chk_fault[c] = (chk_priv[c] != PRIV_M) && (NumRegions > 0);
      end
      if (chk_cross[c]) begin
        chk_fault[c] = 1'b1;
      end
    end
  end

  for (genvar k = 0; k < IfGrains; k++) begin : gen_if_fault
    assign if_fault_o[k] = chk_fault[k];
  end
  // A load into the next granule of its row: both granules are checked, and the region that
  // decides one (the lowest-numbered matching it) must decide the other, or the lowest region
  // matching either does not hold every byte.
  // (Without the next granule given, a load into the next row faults through chk_cross.)
  assign ld_fault_o = chk_fault[ChkLd] ||
                      (ld_cross && (!ld_addr_i[GrainW] || ld_hi_valid_i) &&
                       (chk_fault[ChkLdHi] || (chk_first[ChkLd] != chk_first[ChkLdHi])));
  assign st_fault_o = chk_fault[ChkSt];
  assign ld2_fault_o = chk_fault[ChkLd2] ||
                       (ld2_cross && (!ld2_addr_i[GrainW] || ld2_hi_valid_i) &&
                        (chk_fault[ChkLd2Hi] || (chk_first[ChkLd2] != chk_first[ChkLd2Hi])));

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar c = 0; c < NumChecks; c++) begin : gen_chk_asserts
    // The priority select picks at most one region, and one whenever any region matches.
    a_first_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(chk_first[c])));
    a_first_any :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((chk_first[c] != '0) == (chk_match[c] != '0)));
    a_fault_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(chk_fault[c])));
  end

  for (genvar i = 0; i < NumRegions; i++) begin : gen_lock_asserts
    logic                locked_prev_q;
    logic                tor_locked_prev_q;
    pmp_cfg_t            cfg_prev_q;
    logic [PmpAddrW-1:0] addr_prev_q;
    logic                tor_locked;

    if (i + 1 < NumRegions) begin : gen_tor_above
      assign tor_locked = cfg_q[i+1].lock && (cfg_q[i+1].mode == PMP_TOR);
    end else begin : gen_no_tor_above
      assign tor_locked = 1'b0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        locked_prev_q     <= 1'b0;
        tor_locked_prev_q <= 1'b0;
      end else begin
        locked_prev_q     <= cfg_q[i].lock;
        tor_locked_prev_q <= tor_locked;
      end
    end

    always_ff @(posedge clk_i) begin
      cfg_prev_q  <= cfg_q[i];
      addr_prev_q <= addr_q[i];
    end

    // A locked region's pmpcfg and pmpaddr never change, whatever is written (the lock only
    // clears at reset); a locked TOR region above freezes this pmpaddr too.
    a_locked_cfg_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!locked_prev_q || (cfg_q[i] == cfg_prev_q)));
    a_locked_addr_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(locked_prev_q || tor_locked_prev_q) || (addr_q[i] == addr_prev_q)));
    // The reserved permission R = 0, W = 1 is never held.
    a_no_reserved_rw :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (cfg_q[i].r || !cfg_q[i].w));
    // The derived compare base carries no bits outside its mask.
    a_nap_base_masked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((nap_base_q[i] & ~nap_mask_q[i]) == '0));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
