// od_icache_csr: the instruction cache's machine-mode registers ICCTL to ICDBGDATA
// (0x7C5-0x7CF) and its event counters.
//
// A write (csr_we_i) takes effect at the end of its cycle; the maintenance pulses
// (invalidate all, unlock all, invalidate by set and way) act on the cache at the end of the
// same cycle, the invalidate by address, the preload start and the debug read are requests
// that od_icache takes from the registered pulses of the next cycle. A read is combinational
// from flops. The counters count the cache's registered event pulses; a counter write in the
// cycle of an event takes the written value.
module od_icache_csr #(
  parameter int unsigned IdxW = 8,
  localparam int unsigned SetHi = 5 + IdxW - 1
) (
  input  logic             clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic             rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // register access
  input  logic             csr_we_i,
  input  logic [     11:0] csr_addr_i,
  input  logic [     31:0] csr_wdata_i,
  output logic [     31:0] csr_rdata_o,
  // control fields and maintenance pulses (end of the write cycle)
  output logic             lockfill_o,
  output logic             way_o,
  output logic             invall_o,
  output logic             unlockall_o,
  output logic             invsw_o,
  output logic [SetHi:5]   invsw_set_o,
  output logic             invsw_way_o,
  // requests taken by the cache from the next cycle
  output logic             inva_o,
  output logic [     31:5] inva_line_o,
  output logic             pl_start_o,
  output logic [     31:5] pl_first_o,
  output logic [     31:5] pl_last_o,
  output logic             dbg_start_o,
  output logic             dbg_tag_o,
  output logic             dbg_way_o,
  output logic [SetHi:5]   dbg_set_o,
  output logic [      4:2] dbg_word_o,
  // status from the cache
  input  logic             pl_busy_i,
  input  logic             pl_err_i,
  input  logic             pl_skip_i,
  input  logic             perr_i,
  input  logic             dbg_busy_i,
  input  logic             dbg_done_i,
  input  logic [     31:0] dbg_data_i,
  // registered event pulses
  input  logic             ev_hit_i,
  input  logic             ev_miss_i,
  input  logic             ev_refill_i
);

  localparam logic [11:0] AddrCtl = 12'h7C5;
  localparam logic [11:0] AddrInva = 12'h7C6;
  localparam logic [11:0] AddrInvsw = 12'h7C7;
  localparam logic [11:0] AddrPlStart = 12'h7C8;
  localparam logic [11:0] AddrPlEnd = 12'h7C9;
  localparam logic [11:0] AddrStat = 12'h7CA;
  localparam logic [11:0] AddrHit = 12'h7CB;
  localparam logic [11:0] AddrMiss = 12'h7CC;
  localparam logic [11:0] AddrRfCyc = 12'h7CD;
  localparam logic [11:0] AddrDbgSel = 12'h7CE;
  localparam logic [11:0] AddrDbgData = 12'h7CF;

  logic        we_ctl;
  logic        we_stat;
  logic        lockfill_q;
  logic        way_q;
  logic [31:5] pl_first_q;
  logic [31:5] pl_last_q;
  logic        plerr_q;
  logic        plskip_q;
  logic        perr_q;
  logic [ 7:0] perrcnt_q;
  logic [31:0] hit_q;
  logic [31:0] miss_q;
  logic [31:0] rfcyc_q;
  logic [31:0] dbgsel_q;
  logic [31:0] dbgdata_q;
  logic        inva_q;
  logic [31:5] inva_line_q;
  logic        pl_start_q;
  logic        dbg_start_q;

  assign we_ctl  = csr_we_i && (csr_addr_i == AddrCtl);
  assign we_stat = csr_we_i && (csr_addr_i == AddrStat);

  // ------------------------------------------------------------------------------------------
  // Maintenance pulses at the end of the write cycle
  // ------------------------------------------------------------------------------------------
  assign invall_o    = we_ctl && csr_wdata_i[8];
  assign unlockall_o = we_ctl && csr_wdata_i[9];
  assign invsw_o     = csr_we_i && (csr_addr_i == AddrInvsw);
  assign invsw_set_o = csr_wdata_i[SetHi:5];
  assign invsw_way_o = csr_wdata_i[0];

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lockfill_q  <= 1'b0;
      way_q       <= 1'b0;
      pl_first_q  <= '0;
      pl_last_q   <= '0;
      dbgsel_q    <= '0;
      inva_q      <= 1'b0;
      inva_line_q <= '0;
      pl_start_q  <= 1'b0;
      dbg_start_q <= 1'b0;
    end else begin
      inva_q      <= csr_we_i && (csr_addr_i == AddrInva);
      pl_start_q  <= csr_we_i && (csr_addr_i == AddrPlEnd);
      dbg_start_q <= csr_we_i && (csr_addr_i == AddrDbgSel);
      if (we_ctl) begin
        lockfill_q <= csr_wdata_i[0];
        way_q      <= csr_wdata_i[1];
      end
      if (csr_we_i && (csr_addr_i == AddrInva)) begin
        inva_line_q <= csr_wdata_i[31:5];
      end
      if (csr_we_i && (csr_addr_i == AddrPlStart)) begin
        pl_first_q <= csr_wdata_i[31:5];
      end
      if (csr_we_i && (csr_addr_i == AddrPlEnd)) begin
        pl_last_q <= csr_wdata_i[31:5];
      end
      if (csr_we_i && (csr_addr_i == AddrDbgSel)) begin
        dbgsel_q <= csr_wdata_i;
      end
    end
  end

  // Sticky status: W1C; an event in the write cycle sets the bit again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plerr_q   <= 1'b0;
      plskip_q  <= 1'b0;
      perr_q    <= 1'b0;
      perrcnt_q <= '0;
    end else begin
      plerr_q  <= pl_err_i || (plerr_q && !(we_stat && csr_wdata_i[1]));
      plskip_q <= pl_skip_i || (plskip_q && !(we_stat && csr_wdata_i[2]));
      perr_q   <= perr_i || (perr_q && !(we_stat && csr_wdata_i[3]));
      if (perr_i && (perrcnt_q != '1)) begin
        perrcnt_q <= perrcnt_q + 8'd1;
      end
    end
  end

  // Event counters and the debug read result.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q     <= '0;
      miss_q    <= '0;
      rfcyc_q   <= '0;
      dbgdata_q <= '0;
    end else begin
      if (csr_we_i && (csr_addr_i == AddrHit)) begin
        hit_q <= csr_wdata_i;
      end else if (ev_hit_i) begin
        hit_q <= hit_q + 32'd1;
      end
      if (csr_we_i && (csr_addr_i == AddrMiss)) begin
        miss_q <= csr_wdata_i;
      end else if (ev_miss_i) begin
        miss_q <= miss_q + 32'd1;
      end
      if (csr_we_i && (csr_addr_i == AddrRfCyc)) begin
        rfcyc_q <= csr_wdata_i;
      end else if (ev_refill_i) begin
        rfcyc_q <= rfcyc_q + 32'd1;
      end
      if (dbg_done_i) begin
        dbgdata_q <= dbg_data_i;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outputs and read multiplexer
  // ------------------------------------------------------------------------------------------
  assign lockfill_o  = lockfill_q;
  assign way_o       = way_q;
  assign inva_o      = inva_q;
  assign inva_line_o = inva_line_q;
  assign pl_start_o  = pl_start_q;
  assign pl_first_o  = pl_first_q;
  assign pl_last_o   = pl_last_q;
  assign dbg_start_o = dbg_start_q;
  assign dbg_tag_o   = dbgsel_q[31];
  assign dbg_way_o   = dbgsel_q[0];
  assign dbg_set_o   = dbgsel_q[SetHi:5];
  assign dbg_word_o  = dbgsel_q[4:2];

  always_comb begin
    unique case (csr_addr_i)
      AddrCtl:     csr_rdata_o = {30'd0, way_q, lockfill_q};
      AddrPlStart: csr_rdata_o = {pl_first_q, 5'd0};
      AddrPlEnd:   csr_rdata_o = {pl_last_q, 5'd0};
      AddrStat:
      csr_rdata_o = {16'd0, perrcnt_q, 3'd0, dbg_busy_i, perr_q, plskip_q, plerr_q, pl_busy_i};
      AddrHit:     csr_rdata_o = hit_q;
      AddrMiss:    csr_rdata_o = miss_q;
      AddrRfCyc:   csr_rdata_o = rfcyc_q;
      AddrDbgSel:  csr_rdata_o = dbgsel_q;
      AddrDbgData: csr_rdata_o = dbgdata_q;
      default:     csr_rdata_o = '0;
    endcase
  end

`ifdef OD_ASSERT_ON
  // A debug read result arrives only for a debug read in progress.
  a_dbg_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!dbg_done_i || dbg_busy_i));
  // The status inputs are known out of reset.
  a_status_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {pl_busy_i, pl_err_i, pl_skip_i, perr_i, ev_hit_i, ev_miss_i, ev_refill_i}
  ));
`endif

endmodule
