// od_csr: machine and user CSRs of the base core, trap entry and return.
//
// All accesses happen at W. The CSR instruction in W (csr_valid_i, alone in its pair) reads
// csr_rdata_o combinationally; csr_illegal_o flags an unknown CSR, a write to a read-only CSR,
// an access above the current privilege (machine privilege for an injected one, csr_debug_i)
// and a user counter read not enabled in mcounteren. The write takes effect at the end of the
// cycle when the instruction is not illegal and not cancelled by an interrupt entry before it.
// Trap entry (trap_i) and mret (mret_i) update mstatus, mepc, mcause, mtval and the mode at
// the end of the cycle; trap_pc_o (an interrupt: handler_i with handler_en_i, else mtvec
// vectored by concatenation {BASE[31:9], cause, 00} or direct) and mepc_o are combinational
// from the registers for the redirect of the same cycle. An interrupt entry leaves
// mstatus.MIE unchanged (set from U mode); mret_load_i makes an mret then load mepc, mcause,
// MPIE and MPP; tail_i (an mret that tail-chains) only sets mcause and MIE = MPIE (1 with MPP
// = U); revector_i only sets mcause.
// mstatus.FS: reset Off, Dirty at the end of a cycle that writes FP state; fs_off_o makes F
// instructions illegal in D, fflags/frm/fcsr accesses are illegal here; fs_change_o (a write
// that turns FS on or off) and ls_priv_change_o (MPRV privilege) refetch the younger ones.
// mcycle counts every cycle; minstret counts the instructions retired by both slots; both
// stop while their mcountinhibit bit is set, minstret also for an injected instruction. The
// event counters, their selects and mcountinhibit are held by od_hpm, instanced here.
module od_csr
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  // hardware-loop and loop-buffer CSRs, held by the hardware-loop unit
  input  logic          hwloop_hit_i,
  input  logic [31:0]   hwloop_rdata_i,
  output logic          hwloop_we_o,
  // PMP CSRs, held by the PMP unit
  input  logic          pmp_hit_i,
  input  logic [31:0]   pmp_rdata_i,
  output logic          pmp_we_o,
  // CSR instruction in W
  input  logic          csr_valid_i,
  input  logic          csr_cancel_i,   // an interrupt entry is taken before it: no write
  input  logic          csr_debug_i,    // the debugger injected it: machine privilege
  input  od_csr_op_e    csr_op_i,
  input  logic [11:0]   csr_addr_i,
  input  logic [31:0]   csr_wdata_i,    // rs1 value or zero-extended immediate
  input  logic          csr_write_i,    // CSRRW, or CSRRS/CSRRC with a non-zero source field
  output logic [31:0]   csr_rdata_o,
  output logic          csr_illegal_o,
  // trap entry and return at W
  input  logic          trap_i,
  input  logic          trap_irq_i,     // the trap is an interrupt
  input  logic [6:0]    trap_cause_i,
  input  logic [31:0]   trap_tval_i,
  input  logic [31:0]   trap_epc_i,
  input  logic          mret_i,
  input  logic          mret_load_i,
  input  logic [31:0]   mret_mepc_i,
  input  logic [31:0]   mret_mcause_i,
  input  logic          mret_mpie_i,
  input  od_priv_e      mret_mpp_i,
  input  logic          tail_i,
  input  logic          revector_i,     // re-vector of an entry under way: mcause only
  input  logic [31:0]   handler_i,      // the interrupt's handler table entry
  input  logic          handler_en_i,
  output logic [31:0]   trap_pc_o,
  output logic [31:0]   mepc_o,
  output od_priv_e      priv_o,
  output od_priv_e      ls_priv_o,
  output logic          ls_priv_change_o,
  // mip.MEIP: the interrupt controller's pending output
  input  logic          meip_i,
  // state for the trap unit
  output logic          mstatus_mie_o,
  output logic          mpie_o,
  output od_priv_e      mpp_o,
  output logic          meie_o,
  // BUSTO: the bus interface unit's data-read timeout, in cycles
  output logic [15:0]   busto_o,
  output logic [31:0]   mcause_o,
  // shadow-stack CSRs of the trap unit
  input  logic [31:0]   shstat_i,
  input  logic [31:0]   shwsel_i,
  input  logic [31:0]   shwdata_i,
  output logic          shstat_we_o,
  output logic          shwsel_we_o,
  output logic          shwdata_we_o,
  // counters, and the events of the event counters (od_hpm)
  input  logic [1:0]    instret_inc_i,
  input  logic          instret_stop_i, // the W instructions are the debugger's: no count
  input  logic [HPM_NUM_EVENTS-1:0] hpm_event_i,
  // F extension: flag accrual at W and the dynamic rounding mode
  input  logic          fflags_acc_valid_i,
  input  logic [4:0]    fflags_acc_i,
  input  logic          fp_reg_we_i,    // an FP register is written at W
  output logic          fs_off_o,
  output logic          fs_change_o,
  output logic [2:0]    frm_o,
  // DSP-extension CSRs of the branch file
  input  logic [31:0]   dspstat_i,
  input  logic [31:0]   dspflags_i,
  input  logic [31:0]   dspxv_i,
  output logic          dspstat_we_o,
  output logic          dspflags_we_o,
  output logic          dspxv_we_o,
  output logic [31:0]   dsp_wdata_o
);

  // FP, DSP-extension, hardware-loop and PMP CSRs:
  // (instret_inc_i). A CSR write to a counter takes precedence over its increment.
  // fflags, frm and fcsr are held here. The FP instruction retiring in W accrues its exception
  // flags (fflags_acc_valid_i, fflags_acc_i) into fflags at the end of the cycle, in program
  // order; it never shares W with a CSR instruction (CSR instructions issue alone). frm_o is the
  // dynamic rounding mode, read by the FP instruction in E1 and checked in D (issue holds an FP
  // instruction with dynamic rounding while a CSR instruction on frm or fcsr is in flight).
  // DSPSTAT, DSPFLAGS and DSPXV of the DSP extension are held by the branch file: read
  // through dspstat_i/dspflags_i/dspxv_i, written at the end of the cycle through dsp*_we_o
  // and dsp_wdata_o.
  // The hardware-loop and loop-buffer CSRs (LPSTART0..LPCOUNT1, LBCTL) are held by the
  // hardware-loop unit: read through hwloop_rdata_i when hwloop_hit_i names one, written at the
  // end of the cycle through hwloop_we_o and dsp_wdata_o. The PMP CSRs (pmpcfg0..3,
  // pmpaddr0..15) are held by the PMP unit: read through pmp_rdata_i when pmp_hit_i names one,
  // written at the end of the cycle through pmp_we_o and dsp_wdata_o (the final value).

  // mstatus fields
  localparam int unsigned MstatusMie = 3;
  localparam int unsigned MstatusMpie = 7;
  localparam int unsigned MstatusMppLo = 11;
  localparam int unsigned MstatusMppHi = 12;
  localparam int unsigned MstatusFsLo = 13;
  localparam int unsigned MstatusFsHi = 14;
  localparam int unsigned MstatusMprv = 17;
  localparam int unsigned MstatusSd = 31;
  localparam logic [1:0] FsOff = 2'd0;
  localparam logic [1:0] FsDirty = 2'd3;
  // mie bits that exist: MSIE, MTIE, MEIE; bits 31:16 and the others read zero
  localparam logic [31:0] MieMask = 32'h0000_0888;
  localparam int unsigned MieMeie = 11;
  // mcause bits that exist: [31] interrupt, [6:0] code; bits 30:7 read zero
  localparam logic [31:0] McauseMask = 32'h8000_007F;
  // mcounteren bits: CY and IR (there is no time CSR)
  localparam logic [31:0] McounterenMask = 32'h0000_0005 |
                                          (((32'h1 << Cfg.hpm_counters) - 32'h1) << 3);
  localparam int unsigned CntCy = 0;
  localparam int unsigned CntIr = 2;

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  od_priv_e    priv_q;
  od_priv_e    priv_d;
  logic        mie_bit_q;
  logic        mie_bit_d;
  logic        mpie_q;
  logic        mpie_d;
  od_priv_e    mpp_q;
  od_priv_e    mpp_d;
  logic        mprv_q;
  logic        mprv_d;
  logic [1:0]  fs_q;
  logic [1:0]  fs_d;
  logic [31:0] mie_q;
  logic [15:0] busto_q;
  logic [31:0] mie_d;
  logic [31:0] mtvec_q;
  logic [31:0] mtvec_d;
  logic [31:0] mscratch_q;
  logic [31:0] mscratch_d;
  logic [31:0] mepc_q;
  logic [31:0] mepc_d;
  logic [31:0] mcause_q;
  logic [31:0] mcause_d;
  logic [31:0] mtval_q;
  logic [31:0] mtval_d;
  logic [31:0] mcounteren_q;
  logic [31:0] mcounteren_d;
  logic [63:0] mcycle_q;
  logic [63:0] mcycle_d;
  logic [63:0] minstret_q;
  logic [63:0] minstret_d;
  logic [4:0]  fflags_q;
  logic [4:0]  fflags_d;
  logic [2:0]  frm_q;
  logic [2:0]  frm_d;

  // ------------------------------------------------------------------------------------------
  // Read and access checks
  // ------------------------------------------------------------------------------------------
  logic        exists;
  logic        hpm_hit;
  logic [31:0] hpm_rdata;
  logic        hpm_illegal;
  logic        inhibit_cycle;
  logic        inhibit_instret;
  logic        read_only;
  logic        priv_fail;
  od_priv_e    csr_priv;     // the privilege the access is checked at
  logic        counter_fail;
  logic        fp_csr;
  logic [31:0] mstatus_value;

  assign mstatus_value = (32'(mie_bit_q) << MstatusMie) | (32'(mpie_q) << MstatusMpie) |
                         (32'(mpp_q) << MstatusMppLo) | (32'(fs_q) << MstatusFsLo) |
                         (32'(mprv_q) << MstatusMprv) | (32'(fs_q == FsDirty) << MstatusSd);
  assign fp_csr = (csr_addr_i == CSR_FFLAGS) || (csr_addr_i == CSR_FRM) ||
                  (csr_addr_i == CSR_FCSR);

  always_comb begin
    exists = 1'b1;
    counter_fail = 1'b0;
    csr_rdata_o = '0;
    unique case (csr_addr_i)
      CSR_FFLAGS:     csr_rdata_o = 32'(fflags_q);
      CSR_FRM:        csr_rdata_o = 32'(frm_q);
      CSR_FCSR:       csr_rdata_o = 32'({frm_q, fflags_q});
      CSR_DSPSTAT:    csr_rdata_o = dspstat_i;
      CSR_DSPFLAGS:   csr_rdata_o = dspflags_i;
      CSR_DSPXV:      csr_rdata_o = dspxv_i;
      CSR_CYCLE: begin
        csr_rdata_o = mcycle_q[31:0];
        counter_fail = !mcounteren_q[CntCy];
      end
      CSR_CYCLEH: begin
        csr_rdata_o = mcycle_q[63:32];
        counter_fail = !mcounteren_q[CntCy];
      end
      CSR_INSTRET: begin
        csr_rdata_o = minstret_q[31:0];
        counter_fail = !mcounteren_q[CntIr];
      end
      CSR_INSTRETH: begin
        csr_rdata_o = minstret_q[63:32];
        counter_fail = !mcounteren_q[CntIr];
      end
      CSR_MSTATUS:    csr_rdata_o = mstatus_value;
      CSR_MSTATUSH:   csr_rdata_o = '0;
      CSR_MISA:       csr_rdata_o = MISA_VALUE;
      CSR_MIE:        csr_rdata_o = mie_q;
      CSR_MIP:        csr_rdata_o = 32'(meip_i) << MieMeie;
      CSR_MTVEC:      csr_rdata_o = mtvec_q;
      CSR_MCOUNTEREN: csr_rdata_o = mcounteren_q;
      CSR_MSCRATCH:   csr_rdata_o = mscratch_q;
      CSR_MEPC:       csr_rdata_o = mepc_q;
      CSR_MCAUSE:     csr_rdata_o = mcause_q;
      CSR_MTVAL:      csr_rdata_o = mtval_q;
      CSR_MCYCLE:     csr_rdata_o = mcycle_q[31:0];
      CSR_MCYCLEH:    csr_rdata_o = mcycle_q[63:32];
      CSR_MINSTRET:   csr_rdata_o = minstret_q[31:0];
      CSR_MINSTRETH:  csr_rdata_o = minstret_q[63:32];
      CSR_MVENDORID:  csr_rdata_o = MVENDORID_VALUE;
      CSR_MARCHID:    csr_rdata_o = MARCHID_VALUE;
      CSR_MIMPID:     csr_rdata_o = MIMPID_VALUE;
      CSR_MHARTID:    csr_rdata_o = '0;
      CSR_SHSTAT:     csr_rdata_o = shstat_i;
      CSR_SHWSEL:     csr_rdata_o = shwsel_i;
      CSR_SHWDATA:    csr_rdata_o = shwdata_i;
      CSR_BUSTO:      csr_rdata_o = {16'h0, busto_q};
      default: begin
        exists      = hwloop_hit_i || pmp_hit_i || hpm_hit;
        csr_rdata_o = hpm_hit ? hpm_rdata : (pmp_hit_i ? pmp_rdata_i : hwloop_rdata_i);
      end
    endcase
  end

  // addr[11:10] = 11: read-only; addr[9:8]: lowest privilege allowed.
  assign read_only = (csr_addr_i[11:10] == 2'b11);
  assign csr_priv = csr_debug_i ? PRIV_M : priv_q;
  assign priv_fail = (csr_priv == PRIV_U) && (csr_addr_i[9:8] != 2'b00);
  assign csr_illegal_o = csr_valid_i &&
                         (!exists || (read_only && csr_write_i) || priv_fail ||
                          ((csr_priv == PRIV_U) && counter_fail) || (hpm_hit && hpm_illegal) ||
                          (fp_csr && (fs_q == FsOff)));

  // ------------------------------------------------------------------------------------------
  // Write value
  // ------------------------------------------------------------------------------------------
  logic        wr_en;
  logic [31:0] wr_value;

  assign wr_en = csr_valid_i && csr_write_i && !csr_illegal_o && !csr_cancel_i;

  always_comb begin
    unique case (csr_op_i)
      CSR_RS: wr_value = csr_rdata_o | csr_wdata_i;
      CSR_RC: wr_value = csr_rdata_o & ~csr_wdata_i;
      default: wr_value = csr_wdata_i;
    endcase
  end

  function automatic logic wr_hit(input logic [11:0] addr);
    return wr_en && (csr_addr_i == addr);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Next state: status, trap entry and return
  // ------------------------------------------------------------------------------------------
  always_comb begin
    priv_d = priv_q;
    mie_bit_d = mie_bit_q;
    mpie_d = mpie_q;
    mpp_d = mpp_q;
    mprv_d = mprv_q;
    mepc_d = mepc_q;
    mcause_d = mcause_q;
    mtval_d = mtval_q;
    if (trap_i) begin
      priv_d = PRIV_M;
      // An interrupt keeps MIE, so a higher level preempts its handler; from U mode, where
      // the request is taken whatever MIE holds, it sets MIE (MPIE keeps the U-mode value).
      mie_bit_d = trap_irq_i && (mie_bit_q || (priv_q == PRIV_U));
      mpie_d = mie_bit_q;
      mpp_d = priv_q;
      mepc_d = trap_epc_i & ~32'h1;
      mcause_d = {trap_irq_i, 24'h0, trap_cause_i};
      mtval_d = trap_tval_i;
    end else if (revector_i) begin
      // The entry under way serves another source: mepc, mstatus and the mode stay.
      mcause_d = {1'b1, 24'h0, trap_cause_i};
      mtval_d = '0;
    end else if (tail_i) begin
      // MRET followed by the entry of the next handler: mepc, MPIE, MPP and the mode stay;
      // MIE as after an entry from the mode being returned to.
      mie_bit_d = mpie_q || (mpp_q == PRIV_U);
      mcause_d = {1'b1, 24'h0, trap_cause_i};
      mtval_d = '0;
    end else if (mret_i) begin
      priv_d = mpp_q;
      mie_bit_d = mpie_q;
      mpie_d = 1'b1;
      mpp_d = PRIV_U;
      // an MRET to a mode below M clears MPRV (privileged architecture, mstatus)
      if (mpp_q != PRIV_M) begin
        mprv_d = 1'b0;
      end
      if (mret_load_i) begin
        mepc_d = mret_mepc_i & ~32'h1;
        mcause_d = mret_mcause_i & McauseMask;  // a frame word SHWDATA may have written
        mpie_d = mret_mpie_i;
        mpp_d = mret_mpp_i;
      end
    end else begin
      if (wr_hit(CSR_MSTATUS)) begin
        mie_bit_d = wr_value[MstatusMie];
        mpie_d = wr_value[MstatusMpie];
        mprv_d = wr_value[MstatusMprv];
        // WARL: only M and U exist; another encoding leaves the field unchanged.
        if (wr_value[MstatusMppHi:MstatusMppLo] == PRIV_M) begin
          mpp_d = PRIV_M;
        end else if (wr_value[MstatusMppHi:MstatusMppLo] == PRIV_U) begin
          mpp_d = PRIV_U;
        end
      end
      if (wr_hit(CSR_MEPC)) begin
        mepc_d = {wr_value[31:1], 1'b0};
      end
      if (wr_hit(CSR_MCAUSE)) begin
        mcause_d = wr_value & McauseMask;
      end
      if (wr_hit(CSR_MTVAL)) begin
        mtval_d = wr_value;
      end
    end
  end

  // mstatus.FS: a CSR write of mstatus sets the written value; otherwise every retired write
  // of FP state (register, non-zero flag accrual, fflags/frm/fcsr write) makes it Dirty.
  always_comb begin
    fs_d = fs_q;
    if (wr_hit(CSR_MSTATUS)) begin
      fs_d = wr_value[MstatusFsHi:MstatusFsLo];
    end else if (fp_reg_we_i || (fflags_acc_valid_i && (fflags_acc_i != '0)) ||
                 (wr_en && fp_csr)) begin
      fs_d = FsDirty;
    end
  end

  // Plain read/write registers
  always_comb begin
    mie_d = wr_hit(CSR_MIE) ? (wr_value & MieMask) : mie_q;
    // mtvec: modes 0 (direct) and 1 (vectored); bit 1 reads as zero.
    mtvec_d = wr_hit(CSR_MTVEC) ? {wr_value[31:2], 1'b0, wr_value[0]} : mtvec_q;
    mscratch_d = wr_hit(CSR_MSCRATCH) ? wr_value : mscratch_q;
    mcounteren_d = wr_hit(CSR_MCOUNTEREN) ? (wr_value & McounterenMask) : mcounteren_q;
    fflags_d = fflags_q;
    frm_d = frm_q;
    if (fflags_acc_valid_i) begin
      fflags_d = fflags_q | fflags_acc_i;
    end
    if (wr_hit(CSR_FFLAGS)) begin
      fflags_d = wr_value[4:0];
    end
    if (wr_hit(CSR_FRM)) begin
      frm_d = wr_value[2:0];
    end
    if (wr_hit(CSR_FCSR)) begin
      fflags_d = wr_value[4:0];
      frm_d = wr_value[7:5];
    end
  end

  assign dspstat_we_o = wr_hit(CSR_DSPSTAT);
  assign shstat_we_o = wr_hit(CSR_SHSTAT);
  assign shwsel_we_o = wr_hit(CSR_SHWSEL);
  assign shwdata_we_o = wr_hit(CSR_SHWDATA);
  assign dspflags_we_o = wr_hit(CSR_DSPFLAGS);
  assign dspxv_we_o = wr_hit(CSR_DSPXV);
  assign dsp_wdata_o = wr_value;
  assign hwloop_we_o = wr_en && hwloop_hit_i;
  assign pmp_we_o = wr_en && pmp_hit_i;

  od_hpm #(
    .Cfg(Cfg)
  ) u_hpm (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .csr_addr_i        (csr_addr_i),
    .csr_hit_o         (hpm_hit),
    .csr_rdata_o       (hpm_rdata),
    .csr_we_i          (csr_valid_i && csr_write_i && hpm_hit),
    .csr_cancel_i      (csr_cancel_i),
    .csr_wdata_i       (wr_value),
    .priv_i            (csr_priv),
    .mcounteren_i      (mcounteren_q),
    .csr_illegal_o     (hpm_illegal),
    .event_i           (hpm_event_i),
    .inhibit_cycle_o   (inhibit_cycle),
    .inhibit_instret_o (inhibit_instret)
  );

  // Counters
  always_comb begin
    mcycle_d = inhibit_cycle ? mcycle_q : (mcycle_q + 64'd1);
    if (wr_hit(CSR_MCYCLE)) begin
      mcycle_d[31:0] = wr_value;
    end
    if (wr_hit(CSR_MCYCLEH)) begin
      mcycle_d[63:32] = wr_value;
    end
    // The stop is a flop, so it selects after the adder rather than gating its input.
    minstret_d = (inhibit_instret || instret_stop_i) ? minstret_q :
                 (minstret_q + 64'(instret_inc_i));
    if (wr_hit(CSR_MINSTRET)) begin
      minstret_d = {minstret_q[63:32], wr_value};
    end
    if (wr_hit(CSR_MINSTRETH)) begin
      minstret_d = {wr_value, minstret_q[31:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_q <= PRIV_M;
      mie_bit_q <= 1'b0;
      mpie_q <= 1'b0;
      mpp_q <= PRIV_M;
      mprv_q <= 1'b0;
      fs_q <= FsOff;
      mie_q <= '0;
      mtvec_q <= '0;
      mscratch_q <= '0;
      mepc_q <= '0;
      mcause_q <= '0;
      mtval_q <= '0;
      mcounteren_q <= '0;
      mcycle_q <= '0;
      minstret_q <= '0;
      fflags_q <= '0;
      frm_q <= '0;
    end else begin
      priv_q <= priv_d;
      mie_bit_q <= mie_bit_d;
      mpie_q <= mpie_d;
      mpp_q <= mpp_d;
      mprv_q <= mprv_d;
      fs_q <= fs_d;
      mie_q <= mie_d;
      mtvec_q <= mtvec_d;
      mscratch_q <= mscratch_d;
      mepc_q <= mepc_d;
      mcause_q <= mcause_d;
      mtval_q <= mtval_d;
      mcounteren_q <= mcounteren_d;
      mcycle_q <= mcycle_d;
      minstret_q <= minstret_d;
      fflags_q <= fflags_d;
      frm_q <= frm_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------
  // An interrupt enters at its handler table entry when that enables hardware vectoring, else
  // at its vectored table word, formed by concatenation (the table is 512-byte aligned, so no
  // adder follows the controller's winner flops); exceptions enter at the base.
  always_comb begin
    if (trap_irq_i && handler_en_i) begin
      trap_pc_o = handler_i;
    end else if (trap_irq_i && mtvec_q[0]) begin
      trap_pc_o = {mtvec_q[31:9], trap_cause_i, 2'b00};
    end else begin
      trap_pc_o = {mtvec_q[31:2], 2'b00};
    end
  end
  assign mepc_o = mepc_q;
  assign priv_o = priv_q;
  assign ls_priv_o = mprv_q ? mpp_q : priv_q;
  // Loads and stores behind the mstatus write were checked under the old privilege in E1.
  // The refetching flushes compare the written mstatus value with the current flops, not the
  // next-state multiplexers (a write of mstatus never coincides with a trap or an MRET: it
  // retires, and the privilege stays): no trap logic reaches the flush.
  od_priv_e ls_priv_wr;
  od_priv_e mpp_wr;

  always_comb begin
    mpp_wr = mpp_q;
    if (wr_value[MstatusMppHi:MstatusMppLo] == PRIV_M) begin
      mpp_wr = PRIV_M;
    end else if (wr_value[MstatusMppHi:MstatusMppLo] == PRIV_U) begin
      mpp_wr = PRIV_U;
    end
  end

  assign ls_priv_wr = wr_value[MstatusMprv] ? mpp_wr : priv_q;
  assign ls_priv_change_o = wr_hit(CSR_MSTATUS) && (ls_priv_wr != ls_priv_o);
  // F instructions behind the mstatus write were checked in D under the old FS.
  assign fs_change_o = wr_hit(CSR_MSTATUS) &&
                       ((wr_value[MstatusFsHi:MstatusFsLo] == FsOff) != (fs_q == FsOff));
  assign fs_off_o = (fs_q == FsOff);
  assign frm_o = frm_q;
  assign mstatus_mie_o = mie_bit_q;
  assign mpie_o = mpie_q;
  assign mpp_o = mpp_q;
  assign meie_o = mie_q[MieMeie];

  // BUSTO [15:0]: a write below the minimum timeout sets the minimum.
  localparam logic [15:0] BustoMin = 16'd16;
  localparam logic [15:0] BustoReset = 16'(Cfg.bus_timeout);

  if ((Cfg.bus_timeout < 16) || (Cfg.bus_timeout > 65535)) begin : gen_busto_check
    $fatal(1, "od_csr: Cfg.bus_timeout must lie in 16 to 65535");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busto_q <= BustoReset;
    end else if (wr_hit(CSR_BUSTO)) begin
      busto_q <= (wr_value[15:0] < BustoMin) ? BustoMin : wr_value[15:0];
    end
  end

  assign busto_o = busto_q;
  assign mcause_o = mcause_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  // The PMP regions are CSRs pmpcfg0..3 and pmpaddr0..15.
  if (Cfg.pmp_regions > 16) begin : gen_cfg_check
    $fatal(1, "od_csr: Cfg.pmp_regions must be at most 16");
  end

`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // Trap entry and return are exclusive; neither coincides with a CSR write.
  a_trap_mret_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(trap_i && mret_i)));
  a_tail_with_mret :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!tail_i || (mret_i && !trap_i)));
  a_trap_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(trap_i && wr_en)));
  // FP flag accrual and a CSR instruction never share W.
  // The PMP and hardware-loop CSR address ranges are disjoint.
  a_pmp_hwloop_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(pmp_hit_i && hwloop_hit_i)));
  a_accrue_no_csr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(fflags_acc_valid_i && csr_valid_i)));
  // Only the two implemented modes are ever held.
  a_priv_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((priv_q == PRIV_M) || (priv_q == PRIV_U)));
  a_mpp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((mpp_q == PRIV_M) || (mpp_q == PRIV_U)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
