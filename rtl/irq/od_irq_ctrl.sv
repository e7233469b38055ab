// od_irq_ctrl: interrupt controller: Cfg.irq_sources level or edge sources (0..) and the
// internal bus-error source (number 64), 16 priority levels, morphing, handler table.
// Latency, fixed: a source whose synchronized input (od_sync output) rises in cycle c0 (for
// the bus-error source: a bus_err_i pulse in c0) is pending in c1, resolved in c1 and c2,
// presented in c3 (irq_valid_o), and shown on irq_pending_o in c4.
// Outputs in cycle t: irq_id_o, irq_level_o and the SRC_VEC entry (irq_handler_o,
// irq_handler_en_o) of the winner (highest effective priority, lowest number on a tie) of
// the sources eligible (pending, enabled, not active) in t-2, zero with none; registered.
// irq_valid_o is combinational from cur_level_i only: a winner not acknowledged in t-1 or
// t-2, IC_CTRL.EN = 1, its level passes THRESH (0: none) and {1, level} > cur_level_i (5
// bits: 0 thread mode, below level 0; {1, L} a handler of level L). irq_pending_o in t+1:
// the same condition of t without EN. Cause = 32 + id.
// Trap unit: irq_ack_i with irq_ack_id_i = irq_id_o only in a cycle with irq_valid_o (entry,
// preemption, tail-chain; at an MRET cur_level_i is the level returned to); an ack makes the
// source active (not presented, morphing held) and clears an edge source's pending bit;
// irq_done_i names an active source whose handler returned (done and ack may share a cycle);
// with irq_done_repend_i its entry was withdrawn (re-vector): an edge source is pending again.
// Register port: gnt = req; a request of cycle t is performed in t+1: a read returns rvalid
// and rdata (the word in both lanes) with the state of t+1; a write acts at the end of t+1,
// without rvalid; an error (unmapped offset, misaligned, not 32 bits) gives rvalid and err.
module od_irq_ctrl
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type reg_req_t = od_tcm_req_t,
  parameter type reg_rsp_t = od_tcm_rsp_t,
  // source numbers: 0..63 external, 64 the bus-error source
  localparam int unsigned IdW = 7
) (
  input  logic                  clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // interrupt sources, asynchronous, active high
  input  logic [Cfg.irq_sources-1:0] irq_i,
  // bus-error source, from the bus interface unit (clk_i domain)
  input  logic                  bus_err_i,       // one-cycle pulse per failed write
  input  logic [31:0]           bus_err_addr_i,  // that write's address
  // register port from the load-store unit (core-local peripheral region)
  input  reg_req_t              reg_req_i,
  output reg_rsp_t              reg_rsp_o,
  // request to the trap unit
  output logic                  irq_valid_o,
  output logic [IdW-1:0]        irq_id_o,
  output logic [IRQ_PRIO_W-1:0] irq_level_o,
  output logic [31:0]           irq_handler_o,     // winner's handler address, 4-byte aligned
  output logic                  irq_handler_en_o,  // winner's hardware vectoring enable
  // for mip.MEIP: registered request condition of the previous cycle without IC_CTRL.EN
  output logic                  irq_pending_o,
  // state of the trap unit
  input  logic [IRQ_PRIO_W:0]   cur_level_i,   // running level: 0 thread, {1, L} level L
  input  logic                  irq_ack_i,     // irq_id_o taken this cycle
  input  logic [IdW-1:0]        irq_ack_id_i,
  input  logic                  irq_done_i,    // handler of an active source finished
  input  logic [IdW-1:0]        irq_done_id_i,
  input  logic                  irq_done_repend_i  // ... or its entry was withdrawn
);

  // ------------------------------------------------------------------------------------------
  // Register map (offsets from Cfg.periph_base; every register 32 bits; word w of a banked
  // vector holds external sources 32w..32w+31; bits and registers of external sources >=
  // Cfg.irq_sources read 0 and ignore writes; a write to a read-only register is ignored
  // without error; the bus-error source 64 has its pending, enable and active bits in the
  // IC_BERR registers, its priority in SRC_CFG[64] and its entry in SRC_VEC[64])
  //   0x0000 IC_INFO      RO  [7:0] sources, [11:8] priority bits (4), [15:12] resolution
  //                           latency in cycles (3)
  //   0x0004 IC_CTRL      RW  [0] EN presentation enable, [7:4] THRESH (0: no threshold;
  //                           t: only levels above t requested); reset 0
  //   0x0008 IC_STATUS    RO  [6:0] ID irq_id_o, [11:8] LEVEL irq_level_o, [30] PRESENT (a
  //                           winner, not suppressed), [31] REQ (PRESENT, EN and LEVEL passes
  //                           THRESH: irq_valid_o in thread mode)
  //   0x000C IC_SWI       WO  [6:0] SRC, [31] SET: 1 sets, 0 clears the pending bit of edge
  //                           source SRC (a level source, source 64 or no source: ignored)
  //   0x0010 IC_BERR      RW1C [0] FLAG: a write failed (pending bit of source 64); write 1
  //                           clears it (an error in the same cycle wins)
  //   0x0014 IC_BERR_ADDR RO  address of the first failed write since FLAG was clear
  //   0x0018 IC_BERR_CTRL RW  [0] IE enable of source 64; [1] ACTIVE (RO)
  //   0x0100 + 4w IE[w]     RW  enable
  //   0x0108 + 4w IP[w]     RW  pending; write: edge sources take the written bit, level
  //                             sources ignore it (their bit follows the synchronized input)
  //   0x0110 + 4w IPSET[w]  WO  write 1: set an edge source's pending bit; reads 0
  //   0x0118 + 4w IPCLR[w]  WO  write 1: clear an edge source's pending bit; reads 0
  //   0x0120 + 4w TRIG[w]   RW  0 level (high), 1 rising edge
  //   0x0128 + 4w ACTIVE[w] RO  acknowledged, handler not yet done
  //   0x0200 + 4k EFFPRIO[k] RO source 8k+j's effective priority in [4j+3:4j], k = 0..7;
  //                             EFFPRIO[8] [3:0]: source 64
  //   0x1000 + 4i SRC_CFG[i] RW i = 0..64: [3:0] PRIO (0..15), [7:4] MLIMIT, [11:8] MSTEP,
  //                             [12] MDIR (0 raise, 1 lower), [13] MEN, [31:16] MPERIOD
  //                             (cycles per step, 0 = no morphing); [15:14] read 0
  //   0x2000 + 4i SRC_VEC[i] RW i = 0..64: [31:2] HANDLER (handler address [31:2]), [0] HWV
  //                             hardware vectoring enable; [1] reads 0; reset 0
  // Pending in cycle t+1: source 64: IC_BERR.FLAG; level source: its synchronized input of
  // cycle t; edge source:
  // set by a rising synchronized input in t or a software set, else cleared by an ack of the
  // source or a software clear in t, else held (a rising edge wins over a clear). Morphing
  // (od_irq_morph): the counter runs while the source is pending, enabled and not active;
  // counter and effective priority hold from the cycle of the source's ack until its entry
  // ends; they restart with the programmed priority at a done that does not withdraw the
  // entry, a write of SRC_CFG[i] (first), or any cycle the source is neither waiting nor
  // active; a withdrawn entry keeps them. A write acts at the end of the cycle after its
  // request (the response cycle); a read returns the state of the response cycle, so a read
  // right after a write sees it.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned NumSrc = Cfg.irq_sources;  // external sources
  localparam int unsigned NumAll = NumSrc + 1;  // and the bus-error source, index NumSrc
  localparam int unsigned BerrIdx = NumSrc;
  localparam logic [IdW-1:0] BerrId = IdW'(64);
  localparam int unsigned MaxSrc = 64;
  localparam int unsigned PeriodW = 16;
  localparam int unsigned ResolveLatency = 3;
  localparam int unsigned OffsetW = 16;

  localparam logic [OffsetW-1:0] OffInfo = 16'h0000;
  localparam logic [OffsetW-1:0] OffCtrl = 16'h0004;
  localparam logic [OffsetW-1:0] OffStatus = 16'h0008;
  localparam logic [OffsetW-1:0] OffSwi = 16'h000C;
  localparam logic [OffsetW-1:0] OffBerr = 16'h0010;
  localparam logic [OffsetW-1:0] OffBerrAddr = 16'h0014;
  localparam logic [OffsetW-1:0] OffBerrCtrl = 16'h0018;
  localparam logic [OffsetW-1:0] OffVecBase = 16'h0100;  // 0x0100..0x013F: banked vectors
  localparam logic [OffsetW-1:0] OffEffBase = 16'h0200;  // 0x0200..0x0223: EFFPRIO
  localparam logic [OffsetW-1:0] OffCfgBase = 16'h1000;  // 0x1000..0x1103: SRC_CFG
  localparam logic [OffsetW-1:0] OffHvecBase = 16'h2000;  // 0x2000..0x2103: SRC_VEC
  localparam int unsigned EffWords = 9;  // EFFPRIO[0..8]
  localparam int unsigned HandlerW = 30;  // handler address bits [31:2]
  localparam int unsigned EntryW = HandlerW + 1;  // SRC_VEC entry: handler and HWV

  // Banked vector registers: offset bits [5:3] inside 0x0100..0x013F.
  typedef enum logic [2:0] {
    VEC_IE     = 3'd0,
    VEC_IP     = 3'd1,
    VEC_IPSET  = 3'd2,
    VEC_IPCLR  = 3'd3,
    VEC_TRIG   = 3'd4,
    VEC_ACTIVE = 3'd5
  } vec_reg_e;

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_INFO,
    SEL_CTRL,
    SEL_STATUS,
    SEL_SWI,
    SEL_BERR,
    SEL_BERR_ADDR,
    SEL_BERR_CTRL,
    SEL_VEC,
    SEL_EFF,
    SEL_CFG,
    SEL_HVEC
  } reg_sel_e;

  // SRC_CFG[i] fields, in register order from bit 31 down (bits [15:14] are not stored).
  typedef struct packed {
    logic [PeriodW-1:0]    period;
    logic                  men;
    logic                  dir;
    logic [IRQ_PRIO_W-1:0] step;
    logic [IRQ_PRIO_W-1:0] limit;
    logic [IRQ_PRIO_W-1:0] prio;
  } src_cfg_t;

  // The register word without its reserved bits [15:14].
  function automatic src_cfg_t cfg_from_word(input logic [29:0] word);
    src_cfg_t cfg;
    cfg.period = word[29:14];
    cfg.men = word[13];
    cfg.dir = word[12];
    cfg.step = word[11:8];
    cfg.limit = word[7:4];
    cfg.prio = word[3:0];
    return cfg;
  endfunction

  function automatic logic [31:0] word_from_cfg(input src_cfg_t cfg);
    return {cfg.period, 2'b00, cfg.men, cfg.dir, cfg.step, cfg.limit, cfg.prio};
  endfunction

  // ------------------------------------------------------------------------------------------
  // Signals
  // ------------------------------------------------------------------------------------------
  logic [NumSrc-1:0]     irq_sync;
  logic [NumSrc-1:0]     irq_sync_prev_q;
  logic [NumSrc-1:0]     irq_rise;
  logic [NumSrc-1:0]     ie_q;
  logic [NumSrc-1:0]     ie_d;
  logic [NumSrc-1:0]     trig_q;
  logic [NumSrc-1:0]     trig_d;
  logic [NumSrc-1:0]     pend_q;
  logic [NumSrc-1:0]     pend_d;
  logic [NumSrc-1:0]     sw_set;
  logic [NumSrc-1:0]     sw_clr;
  // indexed 0..NumAll-1: the external sources, then the bus-error source
  logic [NumAll-1:0]     all_pend;
  logic [NumAll-1:0]     all_ie;
  logic [NumAll-1:0]     active_q;
  logic [NumAll-1:0]     active_d;
  logic [NumAll-1:0]     ack_hit;
  logic [NumAll-1:0]     done_hit;
  logic [NumAll-1:0]     cfg_we;
  logic [NumAll-1:0]     eligible;
  logic [NumAll-1:0]     count_en;
  logic [NumAll-1:0]     morph_hold;
  logic [NumAll-1:0]     morph_restart;
  src_cfg_t              cfg_q      [NumAll];
  logic [IRQ_PRIO_W-1:0] eff_prio   [NumAll];
  // bus-error source
  logic                  berr_flag;
  logic [31:0]           berr_addr;
  logic                  berr_clear;
  logic                  berr_ie_q;
  logic                  ctrl_en_q;
  logic [IRQ_PRIO_W-1:0] ctrl_thresh_q;

  logic [HandlerW-1:0]   hvec_addr_q [NumAll];
  logic [NumAll-1:0]     hvec_en_q;
  logic [EntryW-1:0]     hvec_entry  [NumAll];
  logic [IdW-1:0]        src_id      [NumAll];
  logic [NumAll-1:0]     hvec_we;
  logic [NumAll-1:0]     hvec_we_d;

  logic                  win_valid;
  logic [IdW-1:0]        win_id;
  logic [IRQ_PRIO_W-1:0] win_level;
  logic [EntryW-1:0]     win_entry;
  logic                  ack_q1;
  logic                  ack_q2;
  logic [IdW-1:0]        ack_id_q1;
  logic [IdW-1:0]        ack_id_q2;
  logic                  suppress;
  logic                  present;
  logic                  thresh_pass;
  logic                  level_pass;
  logic                  pending_q;

  logic                  lane_hi;
  logic [3:0]            lane_be;
  logic [3:0]            other_be;
  logic                  size_ok;
  logic                  req_q;
  logic                  req_we_q;
  logic                  req_size_ok_q;
  logic [6:0]            reg_word;    // word index inside the register's block
  logic [31:0]           reg_wdata;
  logic [OffsetW-1:0]    req_off;
  reg_sel_e              req_sel;
  reg_sel_e              reg_sel;
  logic [NumAll-1:0]     cfg_we_d;
  vec_reg_e              vec_reg;
  logic                  vec_word;
  logic [3:0]            eff_word;
  logic [6:0]            cfg_index;
  logic                  reg_err;
  logic                  reg_wr;
  logic                  reg_rd;
  logic [31:0]           rdata;
  logic                  req_status;
  logic [MaxSrc-1:0]     ie_wide;
  logic [MaxSrc-1:0]     pend_wide;
  logic [MaxSrc-1:0]     trig_wide;
  logic [MaxSrc-1:0]     active_wide;
  logic [NumSrc-1:0]     vec_wmask;
  logic [NumSrc-1:0]     vec_wdata;
  logic                  swi_wr;
  logic [IdW-1:0]        swi_src;
  logic                  swi_set;
  logic                  table_index_ok;

  // ------------------------------------------------------------------------------------------
  // Synchronizer and edge detection
  // ------------------------------------------------------------------------------------------
  od_sync #(
    .Width     (NumSrc),
    .ResetValue('0)
  ) u_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (irq_i),
    .q_o   (irq_sync)
  );

  assign irq_rise = irq_sync & ~irq_sync_prev_q;

  // ------------------------------------------------------------------------------------------
  // Register port: the request is decoded and registered, and performed in the next cycle,
  // so no path runs from the port to the per-source state.
  // ------------------------------------------------------------------------------------------
  assign lane_hi = reg_req_i.addr[2];
  assign lane_be = lane_hi ? reg_req_i.be[7:4] : reg_req_i.be[3:0];
  assign other_be = lane_hi ? reg_req_i.be[3:0] : reg_req_i.be[7:4];
  // A read needs its lane whole (the load-store unit reads 64-bit words); a write exactly it.
  assign size_ok = (reg_req_i.addr[1:0] == 2'b00) && (lane_be == 4'hF) &&
                   (!reg_req_i.we || (other_be == 4'h0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
    end else begin
      req_q <= reg_req_i.req;
    end
  end

  // Request fields: datapath, loaded by a request.
  always_ff @(posedge clk_i) begin
    if (reg_req_i.req) begin
      req_we_q <= reg_req_i.we;
      req_size_ok_q <= size_ok;
      reg_word <= reg_req_i.addr[8:2];
      reg_wdata <= lane_hi ? reg_req_i.wdata[63:32] : reg_req_i.wdata[31:0];
    end
  end

  assign vec_reg = vec_reg_e'(reg_word[3:1]);
  assign vec_word = reg_word[0];
  assign eff_word = reg_word[3:0];
  assign cfg_index = reg_word;

  // The register is decoded in the request cycle; the source of a SRC_CFG write is
  // registered one-hot so that the per-source write enables leave flops directly.
  assign req_off = reg_req_i.addr[OffsetW-1:0];
  // SRC_CFG and SRC_VEC hold entries 0..64: the first 64 words and word 64 of their block
  assign table_index_ok = !req_off[8] || (req_off[7:2] == '0);

  always_comb begin
    req_sel = SEL_NONE;
    if (req_off == OffInfo) begin
      req_sel = SEL_INFO;
    end else if (req_off == OffCtrl) begin
      req_sel = SEL_CTRL;
    end else if (req_off == OffStatus) begin
      req_sel = SEL_STATUS;
    end else if (req_off == OffSwi) begin
      req_sel = SEL_SWI;
    end else if (req_off == OffBerr) begin
      req_sel = SEL_BERR;
    end else if (req_off == OffBerrAddr) begin
      req_sel = SEL_BERR_ADDR;
    end else if (req_off == OffBerrCtrl) begin
      req_sel = SEL_BERR_CTRL;
    end else if ((req_off[OffsetW-1:6] == OffVecBase[OffsetW-1:6]) &&
                 (req_off[5:3] <= VEC_ACTIVE)) begin
      req_sel = SEL_VEC;
    end else if ((req_off[OffsetW-1:6] == OffEffBase[OffsetW-1:6]) &&
                 (32'(req_off[5:2]) < EffWords)) begin
      req_sel = SEL_EFF;
    end else if ((req_off[OffsetW-1:9] == OffCfgBase[OffsetW-1:9]) && table_index_ok) begin
      req_sel = SEL_CFG;
    end else if ((req_off[OffsetW-1:9] == OffHvecBase[OffsetW-1:9]) && table_index_ok) begin
      req_sel = SEL_HVEC;
    end
  end

  for (genvar i = 0; i < NumAll; i++) begin : gen_cfg_we
    localparam logic [IdW-1:0] SrcId = (i == BerrIdx) ? BerrId : IdW'(i);
    logic index_hit;
    assign index_hit = reg_req_i.req && reg_req_i.we && size_ok && (req_off[8:2] == SrcId);
    assign cfg_we_d[i] = index_hit && (req_sel == SEL_CFG);
    assign hvec_we_d[i] = index_hit && (req_sel == SEL_HVEC);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_sel <= SEL_NONE;
      cfg_we <= '0;
      hvec_we <= '0;
    end else begin
      reg_sel <= req_sel;
      cfg_we <= cfg_we_d;
      hvec_we <= hvec_we_d;
    end
  end

  assign reg_err = req_q && ((reg_sel == SEL_NONE) || !req_size_ok_q);
  assign reg_wr = req_q && req_we_q && !reg_err;
  assign reg_rd = req_q && !req_we_q && !reg_err;

  // Write of a banked vector register: source i is bit i mod 32 of word i / 32.
  for (genvar i = 0; i < NumSrc; i++) begin : gen_vec_write
    localparam logic VecWord = 1'(i / 32);
    assign vec_wmask[i] = reg_wr && (reg_sel == SEL_VEC) && (vec_word == VecWord);
    assign vec_wdata[i] = reg_wdata[i%32];
  end

  // Software interrupt: one source by number (all 7 bits compared, so that a number above the
  // external sources, the bus-error source included, is ignored rather than aliased).
  assign swi_wr = reg_wr && (reg_sel == SEL_SWI);
  assign swi_src = reg_wdata[IdW-1:0];
  assign swi_set = reg_wdata[31];

  // ------------------------------------------------------------------------------------------
  // Global control
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_en_q <= 1'b0;
      ctrl_thresh_q <= '0;
    end else if (reg_wr && (reg_sel == SEL_CTRL)) begin
      ctrl_en_q <= reg_wdata[0];
      ctrl_thresh_q <= reg_wdata[7:4];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Per-source state: enable, trigger, pending, active, configuration, morphing
  // ------------------------------------------------------------------------------------------
  for (genvar i = 0; i < NumSrc; i++) begin : gen_src
    localparam logic [IdW-1:0] SrcId = IdW'(i);

    // Software set and clear of an edge source's pending bit: banked vectors or IC_SWI (one
    // register access per cycle, so at most one of them acts).
    always_comb begin
      sw_set[i] = 1'b0;
      sw_clr[i] = 1'b0;
      if (swi_wr && (swi_src == SrcId)) begin
        sw_set[i] = swi_set;
        sw_clr[i] = !swi_set;
      end
      if (vec_wmask[i]) begin
        unique case (vec_reg)
          VEC_IP: begin
            sw_set[i] = vec_wdata[i];
            sw_clr[i] = !vec_wdata[i];
          end
          VEC_IPSET: sw_set[i] = vec_wdata[i];
          VEC_IPCLR: sw_clr[i] = vec_wdata[i];
          default: ;
        endcase
      end
    end

    assign ie_d[i] = (vec_wmask[i] && (vec_reg == VEC_IE)) ? vec_wdata[i] : ie_q[i];
    assign trig_d[i] = (vec_wmask[i] && (vec_reg == VEC_TRIG)) ? vec_wdata[i] : trig_q[i];

    // A rising edge, and the withdrawal of the source's entry, win over an ack or a software
    // clear in the same cycle.
    always_comb begin
      if (trig_q[i]) begin
        pend_d[i] = (pend_q[i] && !ack_hit[i] && !sw_clr[i]) || sw_set[i] || irq_rise[i] ||
                    (done_hit[i] && irq_done_repend_i);
      end else begin
        pend_d[i] = irq_sync[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_sync_prev_q <= '0;
      ie_q <= '0;
      trig_q <= '0;
      pend_q <= '0;
    end else begin
      irq_sync_prev_q <= irq_sync;
      ie_q <= ie_d;
      trig_q <= trig_d;
      pend_q <= pend_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Bus-error source: IC_BERR.FLAG is its pending bit (a level source on the flag, cleared by
  // software, not by the ack); IC_BERR_CTRL.IE its enable.
  // ------------------------------------------------------------------------------------------
  assign berr_clear = reg_wr && (reg_sel == SEL_BERR) && reg_wdata[0];

  od_irq_berr u_berr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .err_i     (bus_err_i),
    .err_addr_i(bus_err_addr_i),
    .clear_i   (berr_clear),
    .flag_o    (berr_flag),
    .addr_o    (berr_addr)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      berr_ie_q <= 1'b0;
    end else if (reg_wr && (reg_sel == SEL_BERR_CTRL)) begin
      berr_ie_q <= reg_wdata[0];
    end
  end

  assign all_pend = {berr_flag, pend_q};
  assign all_ie = {berr_ie_q, ie_q};

  // ------------------------------------------------------------------------------------------
  // State of every source, external and bus error: active, configuration, morphing, handler
  // table entry
  // ------------------------------------------------------------------------------------------
  for (genvar i = 0; i < NumAll; i++) begin : gen_entry
    localparam logic [IdW-1:0] SrcId = (i == BerrIdx) ? BerrId : IdW'(i);

    assign ack_hit[i] = irq_ack_i && (irq_ack_id_i == SrcId);
    assign done_hit[i] = irq_done_i && (irq_done_id_i == SrcId);

    // An ack in the cycle of a done of the same source leaves it active.
    assign active_d[i] = (active_q[i] && !done_hit[i]) || ack_hit[i];

    assign count_en[i] = all_pend[i] && all_ie[i] && !active_q[i];
    assign eligible[i] = count_en[i];
    // Morphing holds from the acknowledge until the entry ends; only a done that returns from
    // the handler restarts it: an entry withdrawn by a re-vector was no service, and an edge
    // source withdrawn in cycle c is active in c and pending in c + 1, so it never passes a
    // cycle neither waiting nor active on its way back.
    assign morph_hold[i] = ack_hit[i] || active_q[i];
    assign morph_restart[i] = done_hit[i] && !irq_done_repend_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[i] <= '0;
      end else if (cfg_we[i]) begin
        cfg_q[i] <= cfg_from_word({reg_wdata[31:16], reg_wdata[13:0]});
      end
    end

    // Handler table entry: travels with the source through the resolution.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hvec_addr_q[i] <= '0;
        hvec_en_q[i] <= 1'b0;
      end else if (hvec_we[i]) begin
        hvec_addr_q[i] <= reg_wdata[31:2];
        hvec_en_q[i] <= reg_wdata[0];
      end
    end

    assign hvec_entry[i] = {hvec_addr_q[i], hvec_en_q[i]};
    assign src_id[i] = SrcId;

    od_irq_morph #(
      .PeriodW(PeriodW)
    ) u_morph (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .prio_i    (cfg_q[i].prio),
      .limit_i   (cfg_q[i].limit),
      .step_i    (cfg_q[i].step),
      .dir_i     (cfg_q[i].dir),
      .men_i     (cfg_q[i].men),
      .period_i  (cfg_q[i].period),
      .cfg_we_i  (cfg_we[i]),
      .cfg_prio_i(reg_wdata[IRQ_PRIO_W-1:0]),
      .count_i   (count_en[i]),
      .hold_i    (morph_hold[i]),
      .restart_i (morph_restart[i]),
      .eff_o     (eff_prio[i])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else begin
      active_q <= active_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Resolution and presentation
  // ------------------------------------------------------------------------------------------
  od_irq_resolve #(
    .NumSrc(NumAll),
    .IdW   (IdW),
    .DataW (EntryW)
  ) u_resolve (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .eligible_i(eligible),
    .level_i   (eff_prio),
    .id_i      (src_id),
    .data_i    (hvec_entry),
    .valid_o   (win_valid),
    .id_o      (win_id),
    .level_o   (win_level),
    .data_o    (win_entry)
  );

  // The winner presented in t was sampled in t-2, before an ack in t-1 or t-2 reached the
  // source state: such a winner is hidden until the resolution has seen the ack.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q1 <= 1'b0;
      ack_q2 <= 1'b0;
      ack_id_q1 <= '0;
      ack_id_q2 <= '0;
    end else begin
      ack_q1 <= irq_ack_i;
      ack_q2 <= ack_q1;
      ack_id_q1 <= irq_ack_id_i;
      ack_id_q2 <= ack_id_q1;
    end
  end

  assign suppress = (ack_q1 && (ack_id_q1 == win_id)) || (ack_q2 && (ack_id_q2 == win_id));
  assign present = win_valid && !suppress;
  // THRESH = 0 lets level 0 through; thread mode (cur_level_i[4] = 0) is below every level.
  assign thresh_pass = (ctrl_thresh_q == '0) || (win_level > ctrl_thresh_q);
  assign level_pass = {1'b1, win_level} > cur_level_i;
  assign irq_valid_o = present && ctrl_en_q && thresh_pass && level_pass;

  // Pending state for mip.MEIP: the winner is the highest eligible source, so it beats the
  // running level exactly when some eligible source does; one compare, then a flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= present && thresh_pass && level_pass;
    end
  end

  assign irq_pending_o = pending_q;
  assign irq_id_o = win_id;
  assign irq_level_o = win_level;
  assign irq_handler_o = {win_entry[EntryW-1:1], 2'b00};
  assign irq_handler_en_o = win_entry[0];

  // ------------------------------------------------------------------------------------------
  // Register port: read data and response
  // ------------------------------------------------------------------------------------------
  assign ie_wide = MaxSrc'(ie_q);
  assign pend_wide = MaxSrc'(pend_q);
  assign trig_wide = MaxSrc'(trig_q);
  assign active_wide = MaxSrc'(active_q[NumSrc-1:0]);

  assign req_status = present && ctrl_en_q && thresh_pass;

  always_comb begin
    rdata = '0;
    unique case (reg_sel)
      SEL_INFO: begin
        rdata[7:0] = 8'(NumSrc);
        rdata[11:8] = 4'(IRQ_PRIO_W);
        rdata[15:12] = 4'(ResolveLatency);
      end
      SEL_CTRL: begin
        rdata[0] = ctrl_en_q;
        rdata[7:4] = ctrl_thresh_q;
      end
      SEL_STATUS: begin
        rdata[6:0] = win_id;
        rdata[11:8] = win_level;
        rdata[30] = present;
        rdata[31] = req_status;
      end
      SEL_BERR: rdata[0] = berr_flag;
      SEL_BERR_ADDR: rdata = berr_addr;
      SEL_BERR_CTRL: begin
        rdata[0] = berr_ie_q;
        rdata[1] = active_q[BerrIdx];
      end
      SEL_VEC: begin
        unique case (vec_reg)
          VEC_IE: rdata = vec_word ? ie_wide[63:32] : ie_wide[31:0];
          VEC_IP: rdata = vec_word ? pend_wide[63:32] : pend_wide[31:0];
          VEC_TRIG: rdata = vec_word ? trig_wide[63:32] : trig_wide[31:0];
          VEC_ACTIVE: rdata = vec_word ? active_wide[63:32] : active_wide[31:0];
          default: rdata = '0;
        endcase
      end
      SEL_EFF: begin
        for (int unsigned j = 0; j < NumSrc; j++) begin
          if (32'(eff_word) == (j / 8)) begin
            rdata[4*(j%8)+:4] = eff_prio[j];
          end
        end
        if (32'(eff_word) == (EffWords - 1)) begin
          rdata[IRQ_PRIO_W-1:0] = eff_prio[BerrIdx];
        end
      end
      SEL_CFG: begin
        for (int unsigned j = 0; j < NumAll; j++) begin
          if (cfg_index == src_id[j]) begin
            rdata = word_from_cfg(cfg_q[j]);
          end
        end
      end
      SEL_HVEC: begin
        for (int unsigned j = 0; j < NumAll; j++) begin
          if (cfg_index == src_id[j]) begin
            rdata = {hvec_addr_q[j], 1'b0, hvec_en_q[j]};
          end
        end
      end
      default: rdata = '0;
    endcase
  end

  // Response in the cycle after the request: read data from the registers of this cycle
  // through the read multiplexer, zero with an error or a write.
  always_comb begin
    reg_rsp_o = '0;
    reg_rsp_o.gnt = reg_req_i.req;
    reg_rsp_o.rvalid = reg_rd || reg_err;
    reg_rsp_o.err = reg_err;
    reg_rsp_o.rdata = reg_rd ? {2{rdata}} : '0;
  end

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if ((NumSrc < 1) || (NumSrc > MaxSrc)) begin : gen_param_check
    $fatal(1, "od_irq_ctrl: Cfg.irq_sources must be 1..%0d", MaxSrc);
  end

`ifdef OD_ASSERT_ON
  logic prev_read_q;

  // A source number names a source: an external one or the bus-error source.
  function automatic logic is_source(input logic [IdW-1:0] id);
    return (32'(id) < NumSrc) || (id == BerrId);
  endfunction

  function automatic logic is_active(input logic [IdW-1:0] id);
    logic hit;
    hit = 1'b0;
    for (int unsigned j = 0; j < NumAll; j++) begin
      hit |= (id == src_id[j]) && active_q[j];
    end
    return hit;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_read_q <= 1'b0;
    end else begin
      prev_read_q <= reg_req_i.req && !reg_req_i.we;
    end
  end

  // A presented request beats the running level and the threshold, and names a real source.
  a_valid_beats_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!irq_valid_o || (({1'b1, irq_level_o} > cur_level_i) &&
                      ((ctrl_thresh_q == '0) || (irq_level_o > ctrl_thresh_q)))));
  a_valid_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!irq_valid_o || is_source(irq_id_o)));
  // The trap unit takes only the request presented in the same cycle.
  a_ack_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!irq_ack_i || (irq_valid_o && (irq_ack_id_i == irq_id_o))));
  a_ack_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!irq_ack_i || is_source(irq_ack_id_i)));
  // A done names an active source.
  a_done_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!irq_done_i || (is_source(
      irq_done_id_i
  ) && is_active(
      irq_done_id_i
  ))));
  // A source acknowledged in the last two cycles is never presented again from stale state.
  a_no_double_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!irq_valid_o || !((ack_q1 && (ack_id_q1 == irq_id_o)) ||
                       (ack_q2 && (ack_id_q2 == irq_id_o)))));
  // Register port: grant in the request cycle; a response only in the cycle after a request,
  // always after a read; outputs known.
  a_reg_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reg_rsp_o.gnt == reg_req_i.req));
  a_reg_rvalid_after_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!reg_rsp_o.rvalid || req_q));
  a_reg_read_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!prev_read_q || reg_rsp_o.rvalid));
  a_reg_err_with_rvalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!reg_rsp_o.err || reg_rsp_o.rvalid));
  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(
      {
        irq_valid_o,
        irq_id_o,
        irq_level_o,
        irq_handler_o,
        irq_handler_en_o,
        irq_pending_o,
        reg_rsp_o.gnt,
        reg_rsp_o.rvalid
      }
  )));

  // An eligible source is never lost by the resolution: some winner is registered two cycles
  // later (it may be another source of the same or a higher level).
  logic any_eligible_q1;
  logic any_eligible_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_eligible_q1 <= 1'b0;
      any_eligible_q2 <= 1'b0;
    end else begin
      any_eligible_q1 <= |eligible;
      any_eligible_q2 <= any_eligible_q1;
    end
  end

  // The handler outputs are zero with no winner (they belong to the winner only).
  a_handler_with_winner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (win_valid || ((irq_handler_o == '0) && !irq_handler_en_o)));
  // An edge source whose entry is withdrawn is pending in the next cycle (so its morphing
  // goes on from the held state rather than restarting).
  logic [NumSrc-1:0] withdrawn_edge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      withdrawn_edge_q <= '0;
    end else begin
      withdrawn_edge_q <= done_hit[NumSrc-1:0] & trig_q & {NumSrc{irq_done_repend_i}};
    end
  end

  a_withdrawn_edge_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((withdrawn_edge_q & ~pend_q) == '0));
  a_eligible_resolved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (win_valid == any_eligible_q2));
  // Cover points of the test plan (doc/test_plan.rst, make coverage): a winner held back by the
  // threshold, by the running level, and presented while IC_CTRL.EN is off.
  c_thresh_block :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (present && ctrl_en_q && !thresh_pass));
  c_level_block :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (present && ctrl_en_q && thresh_pass && !level_pass));
  c_disabled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (present && !ctrl_en_q));
`endif

endmodule
