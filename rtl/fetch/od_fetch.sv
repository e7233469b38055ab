// od_fetch: F1 and F2 of the front end, with branch prediction and hardware-loop back edges.
// F1: address (the registered redirect pc in the cycle after a redirect, else the pc register),
// ITCM read request for the 64-bit line (none when the loop buffer hits, lb_hit_i in the same
// cycle), BTB and bimodal lookup, PMP check and loop-buffer fill eligibility (registered), and
// the hardware-loop end check (od_hwloop_fetch): a line holding the last instruction of an
// active loop with iterations left makes the loop start the next F1 line, at no fetch cycle.
// F2: the ITCM data (or the loop-buffer line) returns and the line, with its prediction, goes
// to the align unit (line_*_o, written into the fetch queue at the end of F2). A predicted-
// taken BTB hit in F2 loads its target (a return: the return stack's) into F1 for the next
// cycle and drops the sequential F1 fetch of its cycle: one fetch bubble. Redirect: redirect_i
// (late in cycle t) and lp_restore_i are registered; in t+1 F1 addresses the redirect pc, F2 is
// dropped, the return stack (from its resolved copy) and loop state are restored; the target
// line is in D in t+3. no_pred: the first line at pc is fetched unpredicted and the BTB entry
// that marked pc dropped; fence_i clears the BTB (no hit in its cycle); a BTB mark no branch
// can end (F2 bits) drops its entry a cycle later. itcm_req_o is held while gnt is low until a
// redirect or a prediction replaces it. An F1 pc in halfword 3 also reads the next line's word
// (itcm_next_req_o, other bank, or the loop buffer): in F2 a second queue entry (line_next_*_o),
// whole with F1's prediction of it, or its halfword 0 only (a loop end in it). Outside the
// TCMs and peripherals: bus interface unit, sequential prefetch (od_fetch_axi), F2 waiting on
// a registered flag; biu_flush_o drops reads in flight.
module od_fetch
  import od_pkg::*;
  import od_hwloop_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type tcm_req_t = od_tcm_req_t,
  parameter type tcm_rsp_t = od_tcm_rsp_t,
  localparam int unsigned LineOffW = $clog2(FETCH_BYTES),
  localparam int unsigned HwIdxW = $clog2(FETCH_HALFWORDS),
  localparam int unsigned FqCntW = od_clog2(Cfg.fq_lines + 1)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  // start-up
  input  logic                fetch_enable_i,
  input  logic [31:0]         boot_addr_i,
  // back end: redirect (mispredict from E1, trap entry and return from W) and resolution (E1)
  input  od_redirect_t        redirect_i,
  input  od_bp_update_t       bp_update_i,
  input  od_lp_set_t          lp_restore_i,     // loop state, loaded with every redirect
  // ITCM read port: gnt in the request cycle, rdata in the next
  output tcm_req_t            itcm_req_o,
  input  tcm_rsp_t            itcm_rsp_i,
  // ITCM second read port: the next line's word (other bank) with an F1 pc in halfword 3
  output tcm_req_t            itcm_next_req_o,
  input  tcm_rsp_t            itcm_next_rsp_i,
  // bus interface unit, instruction side: 64-bit line reads, in-order responses
  output tcm_req_t            biu_req_o,
  input  tcm_rsp_t            biu_rsp_i,
  output logic                biu_flush_o,
  // PMP check of the line in F1 (same cycle)
  output logic [31:0]         pmp_addr_o,
  input  logic [1:0]          pmp_fault_i,
  // fetch line to the align unit (F2), and the fetch-queue occupancy it returns
  output logic                line_valid_o,
  output logic [31:0]         line_pc_o,
  output logic [FETCH_W-1:0]  line_data_o,
  output logic                line_fault_o,
  output logic                line_taken_o,
  output logic                line_loop_o,      // the mark of line_taken_o is a loop end
  output logic [HwIdxW-1:0]   line_last_o,
  output logic [31:0]         line_target_o,
  output logic [FETCH_HALFWORDS-1:0] line_lpend_o,  // halfwords that are LPENDk of an active loop
  // the next line as a second fetch-queue entry after a line entered at its last halfword:
  // halfwords 0 to line_next_last_o, with its prediction (the whole line), or halfword 0 only
  output logic                line_next_valid_o,
  output logic [FETCH_W-1:0]  line_next_data_o,
  output logic                line_next_fault_o,
  output logic [HwIdxW-1:0]   line_next_last_o,
  output logic                line_next_taken_o,  // a predicted-taken branch ends at last
  output logic                line_next_loop_o,   // ... a loop end (never: such a line waits)
  output logic [31:0]         line_next_target_o,
  output logic [FETCH_HALFWORDS-1:0] line_next_lpend_o,  // ... that are LPENDk of an active loop
  input  logic [FqCntW-1:0]   fq_count_i,
  // loop buffer in the align unit: F1 lookup and hit, F2 data, fill marking
  output logic                lb_lookup_valid_o,
  output logic [31:LineOffW]  lb_lookup_line_o,
  output logic                lb_advance_o,
  input  logic                lb_hit_i,
  input  logic [FETCH_W-1:0]  lb_data_i,
  output logic                lb_next_lookup_o,  // F1: look up the next line too
  output logic [31:LineOffW]  lb_next_line_o,
  input  logic                lb_next_hit_i,
  input  logic [FETCH_W-1:0]  lb_next_data_i,    // F2: its line
  output logic                line_itcm_o,
  output logic                line_in_loop_o
);

  // Bus interface unit, PMP, fetch queue and the line to the align unit:
  // A pc in the DTCMs or the peripheral region gives a line with line_fault_o and zero data.
  // PMP: the line is checked in F1 (pmp_addr_o, pmp_fault_i: one bit per 4-byte half, from the
  // PMP unit in the same cycle) and the result registered; in F2 the line faults when a half
  // it presents (from the fetch pc to line_last_o) is denied. Fill eligibility is decided in F1
  // and registered: an ITCM line that missed the loop buffer with no denied half at or after
  // the fetch pc; no ITCM data reaches the F1 request through it.
  // Fetch queue: F1 requests only when fq_count_i plus the line in F2 leaves room for one more.
  // Start: the first request, for boot_addr_i, goes out one cycle after fetch_enable_i is seen.
  // Line to the align unit: halfwords from line_pc_o's offset to line_last_o are valid;
  // line_taken_o marks a predicted-taken branch or a loop back edge ending at line_last_o, with
  // target line_target_o. line_itcm_o and line_in_loop_o feed the loop buffer's fill rule.

  // Next-pc sources, one-hot, highest priority first.
  localparam int unsigned NpcBoot = 0;  // before the first fetch: boot address
  localparam int unsigned NpcPredict = 1;  // predicted-taken branch in F2, or F2 correction
  localparam int unsigned NpcLoop = 2;  // hardware-loop back edge: the F1 line holds a loop end
  localparam int unsigned NpcSeq = 3;  // next sequential line after an F1 fetch
  localparam int unsigned NpcHold = 4;  // F1 stalls (no space, refused, disabled)
  localparam int unsigned NpcSrcs = 5;
  localparam int unsigned BtbWays = 2;
  localparam int unsigned PeriphBytes = 64 * 1024;

  // Halfwords of a line at which no branch or jump can end: halfword h is neither a 16-bit
  // C.J, C.JAL, C.BEQZ, C.BNEZ, C.JR or C.JALR, nor the upper half of a 32-bit BRANCH, JAL or
  // JALR starting at h - 1 (halfword 3 of the line before for h = 0, when prev_ok). Only the
  // opcode fields are read (C.JR and C.JALR differ in bit 12, both jumps).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FETCH_HALFWORDS-1:0] no_branch_end(
      input logic [FETCH_W-1:0] line, input logic [15:0] prev_hw, input logic prev_ok);
    logic [FETCH_HALFWORDS-1:0] r;
    for (int unsigned h = 0; h < FETCH_HALFWORDS; h++) begin
      logic [15:0] hw;
      logic [15:0] lo;
      logic        c_br;
      logic        br32;
      hw   = line[16*h+:16];
      lo   = (h == 0) ? prev_hw : line[16*(h-1)+:16];
      c_br = ((hw[1:0] == 2'b01) && (hw[15:13] inside {3'b001, 3'b101, 3'b110, 3'b111})) ||
             ((hw[1:0] == 2'b10) && (hw[15:13] == 3'b100) && (hw[6:2] == '0) &&
              (hw[11:7] != '0));
      br32 = (lo[1:0] == 2'b11) && (lo[6:2] inside {5'b11000, 5'b11011, 5'b11001});
      r[h] = !c_br && !br32 && ((h != 0) || prev_ok);
    end
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------
  // registered redirect: in the cycle after redirect_i, F1 fetches its pc and F2 is dropped
  od_redirect_t       rd_q;
  od_lp_set_t         lp_restore_q;
  logic               flush;       // rd_q.valid: this cycle's F2 and fetch-queue work is dropped
  logic [31:1]        f1_pc;
  logic               f1_nopred;
  // F1
  logic               started_q;
  logic               started_d;
  logic [31:1]        pc_q;
  logic [31:1]        pc_d;
  logic [31:1]        f1_seq_pc;
  logic               f1_active;
  logic               f1_in_itcm;
  logic               f1_in_axi;
  logic               f1_axi_want; // F1 would take an AXI line this cycle
  logic               f1_axi_take; // ... and takes it (granted earlier or now)
  logic               f1_block;    // F2 waits for an AXI line's data (registered): F1 waits
  logic               f2_hold;     // ... which has not returned: F2 keeps it
  logic               axi_break;   // the next F1 pc is not the sequential line
  logic               axi_ready;   // the F2 line's AXI data is buffered (a flop)
  logic               axi_present; // the F2 line's AXI data is here this cycle
  logic [FETCH_W-1:0] axi_data;
  logic               axi_err;
  logic               f2_live;     // F2 holds a line whose data is present this cycle
  logic               f2_axi_q;    // the line in F2 is read through the bus interface unit
  logic               f1_space;
  logic               f1_req;
  logic               f1_advance;
  logic [NpcSrcs-1:0] npc_sel;
  // F1 lookups
  logic [BtbWays-1:0]                   btb_hit;
  logic [BtbWays-1:0]                   btb_cond;
  logic [BtbWays-1:0]                   btb_call;
  logic [BtbWays-1:0]                   btb_ret;
  logic [HwIdxW-1:0]                    btb_last   [BtbWays];
  logic [31:1]                          btb_target [BtbWays];
  logic [FETCH_HALFWORDS-1:0]           bht_taken;
  // F2 registers
  logic                                 f2_valid_q;
  logic                                 f2_valid_d;
  logic                                 f2_oor_q;    // outside the ITCM: no request was made
  logic                                 f2_lb_q;     // loop-buffer hit: no request was made
  logic [31:1]                          f2_pc_q;
  logic [BtbWays-1:0]                   f2_btb_hit_q;
  logic [BtbWays-1:0]                   f2_btb_cond_q;
  logic [BtbWays-1:0]                   f2_btb_call_q;
  logic [BtbWays-1:0]                   f2_btb_ret_q;
  logic [HwIdxW-1:0]                    f2_btb_last_q   [BtbWays];
  logic [31:1]                          f2_btb_target_q [BtbWays];
  logic [FETCH_HALFWORDS-1:0]           f2_bht_taken_q;
  // F2 prediction
  logic               f2_fault;
  logic               f2_pmp_fault;
  logic [1:0]         f2_pmp_q;       // PMP result of the F1 check, per 4-byte half
  logic               f1_fill_ok;
  logic               f2_fill_ok_q;   // the F2 line may be filled into the loop buffer
  logic               lp_f2_upper;    // the loop end is the upper half of a straddler
  logic [FETCH_HALFWORDS-1:0] f2_hw32;
  logic [HwIdxW-1:0]  f2_first;
  logic [BtbWays-1:0] f2_way_taken;   // way predicts a taken branch at or after the fetch pc
  logic [BtbWays-1:0] f2_way_sel;     // one-hot: the first of them in the line
  logic               f2_btb_taken;   // a BTB way predicts a taken branch in the line
  logic               f2_taken;       // the BTB prediction is followed
  logic               f2_redirect;    // F2 replaces this cycle's F1 fetch with f2_npc
  logic [31:1]        f2_npc;
  logic [FETCH_W-1:0] f2_data;
  logic               f2_sel_call;
  logic               f2_sel_ret;
  logic [HwIdxW-1:0]  f2_sel_last;
  logic [31:1]        f2_sel_target;
  logic [31:1]        f2_target;
  logic [31:1]        f2_link;
  // stale BTB entries: no branch or jump can end at a halfword (either reading of the bits)
  logic [FETCH_HALFWORDS-1:0] f2_no_br;      // ... of the F2 line
  logic [FETCH_HALFWORDS-1:0] nx_no_br;      // ... of the next line's word
  logic [15:0]        prev_hw3_q;     // halfword 3 of the line F2 held last
  logic [31:LineOffW] prev_seq_q;     // ... and the line after it
  logic               prev_loaded_q;
  logic               prev_seq;       // the F2 line follows it
  logic               drop_d;
  logic               drop_q;         // drop the BTB entry whose branch ends at drop_pc_q
  logic [31:1]        drop_pc_d;
  logic [31:1]        drop_pc_q;
  // return stack
  logic               ras_spec_push;
  logic               ras_spec_pop;
  logic [31:1]        ras_top;
  logic               ras_empty;
  logic [31:1]        res_link;
  // hardware loop
  logic               lp_f1_back;
  logic [31:1]        lp_f1_target;
  logic               lp_f2_hit;
  logic               lp_f2_back;
  logic [HwIdxW-1:0]  lp_f2_back_off;
  logic [HwIdxW-1:0]  lp_f2_first_off;
  logic [31:1]        lp_f2_target;
  logic               lp_f2_active;
  logic               lp_btb_first;   // a followed BTB branch lies before the first loop end
  logic               lp_use_back;    // the F2 line takes the loop back edge
  logic               lp_is32;        // the instruction taking it is 32-bit
  logic               lp_cancel;      // ... and straddles into the next line: not marked
  logic               lp_take;
  logic               lp_accept;
  // next line's halfword 0 with an F1 pc in the last halfword of its line
  logic               f1_last_hw;     // the F1 pc is in halfword 3
  logic               f1_next_itcm;   // the next line is in the ITCM too
  logic               f1_next_want;   // read the next line's word in this F1 cycle
  logic               f1_next_ok;     // ... it is read (ITCM grant or loop-buffer hit)
  logic               next_room;      // the queue has room for the F2 line and the next line
  logic               f1_pred0;       // the F1 line's lookup predicts at its halfword 0
  logic               f2_next_q;      // F2 line has the next line's word
  logic               f2_next_lb_q;   // ... from the loop buffer
  logic               f2_entries;     // the F2 line may write two entries
  logic               next_base;      // the F2 line may take the next line as a second entry
  logic               next_whole;     // ... the whole next line, with its prediction
  logic               next_hw0;       // ... its halfword 0 only (a loop end in the next line)
  logic               next_use;       // either
  logic               f2_early_q;     // the F2 line was entered early: fill only
  logic               f2_present;     // the F2 line is presented to the align unit
  logic               lp_f1_end;      // a loop end in the F1 line
  logic [FETCH_HALFWORDS-1:0] lp_f1_lpend;  // LPENDk of an active loop in the F1 line
  logic [FETCH_HALFWORDS-1:0] lp_f2_lpend;  // ... in the F2 line
  // prediction of the next line from the F1 lookup, while F1 fetches it (next_whole)
  logic [BtbWays-1:0] nx_way_taken;
  logic [BtbWays-1:0] nx_way_sel;
  logic               nx_taken;
  logic               nx_sel_call;
  logic               nx_sel_ret;
  logic [HwIdxW-1:0]  nx_sel_last;
  logic [31:1]        nx_sel_target;
  logic [31:1]        nx_target;
  logic [31:1]        nx_link;
  logic [31:1]        nx_npc;
  logic               f2_redirect_all; // F2 replaces this cycle's F1 fetch (f2_npc_all)
  logic [31:1]        f2_npc_all;
  logic [BtbWays-1:0] btb_at0;        // way predicts taken at halfword 0 of the F1 line
  logic               lp_f1_end0;
  // fetch without prediction after a redirect with no_pred
  logic               nopred_q;       // the F1 line is fetched with every prediction off
  logic               nopred_d;
  logic               f2_nopred_q;

  // ------------------------------------------------------------------------------------------
  // F1: fetch request
  // ------------------------------------------------------------------------------------------
  // Nothing in the front end uses redirect_i beyond these registers: the back end's redirect
  // is late in its cycle (a branch compare).
  assign flush     = rd_q.valid;
  assign f1_pc     = flush ? rd_q.pc[31:1] : pc_q;
  assign f1_nopred = flush ? rd_q.no_pred : nopred_q;

  assign f1_active  = started_q && fetch_enable_i;
  assign f1_in_itcm = od_in_region({f1_pc, 1'b0}, Cfg.itcm_base, Cfg.itcm_bytes);
  // Room for this line counts the occupied entries and the line now in F2 (written at the end
  // of this cycle); entries freed by D this cycle are not counted, which keeps issue_count out
  // of this path. The queue is emptied at the end of a flush cycle.
  // A line in F2 with the next line's word writes two entries; a line entered early (its
  // halfwords already queued as a second entry, f2_early_q) writes none.
  assign f2_present = f2_valid_q && !f2_early_q;
  assign f2_entries = f2_valid_q && f2_next_q;
  assign f1_space   = flush ||
                      ((32'(fq_count_i) + 32'(f2_present) + 32'(f2_entries)) < Cfg.fq_lines);
  assign f1_in_axi  = !f1_in_itcm &&
                      !od_in_region({f1_pc, 1'b0}, Cfg.xdtcm_base, Cfg.xdtcm_bytes) &&
                      !od_in_region({f1_pc, 1'b0}, Cfg.ydtcm_base, Cfg.ydtcm_bytes) &&
                      !od_in_region({f1_pc, 1'b0}, Cfg.periph_base, PeriphBytes);
  // F1 waits on a registered flag, never on the bus response of the same cycle: while F2
  // holds an AXI line whose data was not buffered at the start of the cycle, F1 holds, also in
  // the cycle its data returns.
  assign f1_block    = f2_valid_q && f2_axi_q && !flush && !axi_ready;
  assign f2_hold     = f1_block && !axi_present;
  assign f2_live     = f2_valid_q && !flush && (!f2_axi_q || axi_present);
  assign f1_req      = f1_active && f1_space && !f1_block && f1_in_itcm && !lb_hit_i;
  assign f1_axi_want = f1_active && f1_space && !f1_block && f1_in_axi;
  assign f1_advance  = f1_active && f1_space && !f1_block &&
                       (f1_in_itcm ? (lb_hit_i || itcm_rsp_i.gnt) :
                                     (!f1_in_axi || f1_axi_take));

  // The loop-buffer lookup does not depend on the grant, so the hit can gate the request.
  assign lb_lookup_valid_o = f1_active && f1_in_itcm;
  assign lb_lookup_line_o  = f1_pc[31:LineOffW];
  assign pmp_addr_o        = {f1_pc[31:LineOffW], {LineOffW{1'b0}}};
  assign f1_fill_ok        = f1_in_itcm && !lb_hit_i &&
                             !((pmp_fault_i[0] && !f1_pc[LineOffW-1]) || pmp_fault_i[1]);
  assign lb_advance_o      = f1_advance;
  assign f1_seq_pc  = {f1_pc[31:LineOffW] + 1'b1, {(LineOffW - 1) {1'b0}}};

  // Next line's halfword 0 (section "Alignment of a fetch target" of the fetch page). With
  // the F1 pc in halfword 3 of an ITCM line that is not the ITCM's last, the next line's
  // word is read in the same cycle from the other bank (itcm_next_req_o) or taken from the
  // loop buffer's second lookup. Its use is decided in F2 (next_use, below), also whether the
  // queue then has room for both lines; the request depends on flops and the loop-buffer
  // lookup only.
  assign f1_last_hw   = (f1_pc[LineOffW-1:1] == HwIdxW'(FETCH_HALFWORDS - 1));
  assign f1_next_itcm = (f1_pc[$clog2(Cfg.itcm_bytes)-1:LineOffW] != '1);
  assign f1_next_want = f1_active && f1_space && !f1_block && f1_in_itcm &&
                        f1_last_hw && f1_next_itcm;
  assign lb_next_lookup_o = f1_last_hw && f1_next_itcm;
  assign lb_next_line_o   = f1_seq_pc[31:LineOffW];
  assign f1_next_ok   = f1_next_want && !lp_f1_back &&
                        (lb_next_hit_i || itcm_next_rsp_i.gnt);

  always_comb begin
    itcm_next_req_o       = '0;
    itcm_next_req_o.req   = f1_next_want && !lb_next_hit_i;
    itcm_next_req_o.we    = 1'b0;
    itcm_next_req_o.addr  = {f1_seq_pc[31:LineOffW], {LineOffW{1'b0}}};
    itcm_next_req_o.wdata = '0;
    itcm_next_req_o.be    = '1;
  end

  // Sequential prefetch through the bus interface unit. A line F1 takes and F2 then drops (a
  // predicted-taken branch in F2) ends the stream with the non-sequential next pc; the next
  // AXI line F1 fetches restarts it, dropping every read in flight.
  assign axi_break = !(npc_sel[NpcSeq] || npc_sel[NpcHold]);

  od_fetch_axi #(
    .Cfg      (Cfg),
    .tcm_req_t(tcm_req_t),
    .tcm_rsp_t(tcm_rsp_t)
  ) u_fetch_axi (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush),
    .break_i      (axi_break),
    .f1_want_i    (f1_axi_want),
    .f1_line_i    (f1_pc[31:LineOffW]),
    .f1_take_o    (f1_axi_take),
    .f2_wait_i    (f1_block),
    .f2_ready_o   (axi_ready),
    .f2_present_o (axi_present),
    .f2_data_o    (axi_data),
    .f2_err_o     (axi_err),
    .f2_consume_i (f2_live && f2_axi_q),
    .biu_req_o    (biu_req_o),
    .biu_rsp_i    (biu_rsp_i),
    .biu_flush_o  (biu_flush_o)
  );

  always_comb begin
    itcm_req_o       = '0;
    itcm_req_o.req   = f1_req;
    itcm_req_o.we    = 1'b0;
    itcm_req_o.addr  = {f1_pc[31:LineOffW], {LineOffW{1'b0}}};
    itcm_req_o.wdata = '0;
    itcm_req_o.be    = '1;
  end

  od_btb #(
    .Cfg (Cfg),
    .Ways(BtbWays)
  ) u_btb (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lookup_line_i (f1_pc[31:LineOffW]),
    .hit_o         (btb_hit),
    .cond_o        (btb_cond),
    .call_o        (btb_call),
    .ret_o         (btb_ret),
    .last_o        (btb_last),
    .target_o      (btb_target),
    .update_i      (bp_update_i),
    .inv_valid_i   (flush && rd_q.no_pred),
    .inv_pc_i      (rd_q.pc[31:1]),
    .drop_valid_i  (drop_q),
    .drop_pc_i     (drop_pc_q),
    .clear_i       (flush && rd_q.fence_i)
  );

  od_bht #(
    .Cfg(Cfg)
  ) u_bht (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lookup_line_i (f1_pc[31:LineOffW]),
    .taken_o       (bht_taken),
    .update_i      (bp_update_i)
  );

  od_hwloop_fetch u_hwloop_fetch (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .restore_i       (flush),
    .restore_state_i (lp_restore_q),
    .f1_line_i       (f1_pc[31:LineOffW]),
    .f1_first_i      (f1_pc[LineOffW-1:1]),
    .f1_nopred_i     (f1_nopred),
    .f1_advance_i    (f1_advance),
    .f1_back_o       (lp_f1_back),
    .f1_target_o     (lp_f1_target),
    .f1_end0_o       (lp_f1_end0),
    .f1_end_o        (lp_f1_end),
    .f1_lpend_o      (lp_f1_lpend),
    .f2_valid_i      (f2_live),
    .f2_accept_i     (lp_accept),
    .f2_hit_o        (lp_f2_hit),
    .f2_back_o       (lp_f2_back),
    .f2_back_off_o   (lp_f2_back_off),
    .f2_first_off_o  (lp_f2_first_off),
    .f2_target_o     (lp_f2_target),
    .f2_active_o     (lp_f2_active),
    .f2_back_upper_o (lp_f2_upper),
    .f2_lpend_o      (lp_f2_lpend),
    .f2_learn_i      (f2_live && !f2_fault && (f2_pmp_q == '0)),
    .f2_hw32_i       (f2_hw32)
  );

  for (genvar h = 0; h < FETCH_HALFWORDS; h++) begin : gen_hw32
    assign f2_hw32[h] = (f2_data[16*h+:2] == 2'b11);
  end

  // ------------------------------------------------------------------------------------------
  // F1: next pc. Sources in priority order; the hardware-loop back edge (loop start when the
  // F1 line holds the loop end) enters between the prediction and the sequential line. The
  // redirect is not a source: a registered redirect replaces pc_q at the F1 address.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    npc_sel = '0;
    if (!started_q) begin
      npc_sel[NpcBoot] = 1'b1;
    end else if (f2_redirect_all) begin
      npc_sel[NpcPredict] = 1'b1;
    end else if (f1_advance && lp_f1_back) begin
      npc_sel[NpcLoop] = 1'b1;
    end else if (f1_advance) begin
      npc_sel[NpcSeq] = 1'b1;
    end else begin
      npc_sel[NpcHold] = 1'b1;
    end
  end

  always_comb begin
    pc_d = ({31{npc_sel[NpcBoot]}} & boot_addr_i[31:1]) |
           ({31{npc_sel[NpcPredict]}} & f2_npc_all) |
           ({31{npc_sel[NpcLoop]}} & lp_f1_target) |
           ({31{npc_sel[NpcSeq]}} & f1_seq_pc) |
           ({31{npc_sel[NpcHold]}} & f1_pc);
  end

  assign started_d = started_q || fetch_enable_i;

  // A redirect with no_pred (the back end's answer to an instruction cut by a BTB mark) makes
  // the first line at its pc a fetch without BTB, return-stack or loop-end prediction; the
  // BTB entry that made the mark is dropped in the same cycle.
  assign nopred_d = f1_nopred && !f1_advance;

  // ------------------------------------------------------------------------------------------
  // F2: the line in F2 is dropped by a registered redirect; the F1 fetch of a cycle is dropped
  // by a predicted-taken branch in F2.
  // ------------------------------------------------------------------------------------------
  assign f2_valid_d = f2_hold || (f1_advance && !f2_redirect);

  assign f2_data  = f2_axi_q ? axi_data : (f2_lb_q ? lb_data_i : itcm_rsp_i.rdata);
  assign f2_fault = f2_oor_q || (f2_axi_q && axi_err) ||
                    (!f2_lb_q && !f2_axi_q && itcm_rsp_i.rvalid && itcm_rsp_i.err);
  assign f2_first = f2_pc_q[LineOffW-1:1];
  // A way predicts when its branch lies at or after the fetch pc in the line (an entry into
  // the line past the branch does not predict) and is unconditional or its counter says taken.
  for (genvar w = 0; w < BtbWays; w++) begin : gen_way_pred
    logic dir_taken;
    assign dir_taken       = !f2_btb_cond_q[w] || f2_bht_taken_q[f2_btb_last_q[w]];
    assign f2_way_taken[w] = f2_live && !f2_early_q && !f2_fault && !f2_nopred_q &&
                             f2_btb_hit_q[w] &&
                             (f2_btb_last_q[w] >= f2_first) && dir_taken;
  end

  // The first predicted-taken branch of the line wins; the lower way wins a tie.
  always_comb begin
    logic [HwIdxW-1:0] best_last;
    f2_way_sel = '0;
    best_last  = '1;
    for (int w = 0; w < BtbWays; w++) begin
      if (f2_way_taken[w] && ((f2_way_sel == '0) || (f2_btb_last_q[w] < best_last))) begin
        f2_way_sel = BtbWays'(1) << w;
        best_last  = f2_btb_last_q[w];
      end
    end
  end

  always_comb begin
    f2_sel_call   = 1'b0;
    f2_sel_ret    = 1'b0;
    f2_sel_last   = '0;
    f2_sel_target = '0;
    for (int w = 0; w < BtbWays; w++) begin
      f2_sel_call   = f2_sel_call || (f2_way_sel[w] && f2_btb_call_q[w]);
      f2_sel_ret    = f2_sel_ret || (f2_way_sel[w] && f2_btb_ret_q[w]);
      f2_sel_last   = f2_sel_last | ({HwIdxW{f2_way_sel[w]}} & f2_btb_last_q[w]);
      f2_sel_target = f2_sel_target | ({31{f2_way_sel[w]}} & f2_btb_target_q[w]);
    end
  end

  assign f2_btb_taken = |f2_way_sel;
  assign f2_target    = (f2_sel_ret && !ras_empty) ? ras_top : f2_sel_target;
  // Return address of a predicted call: the halfword after the call's last halfword.
  assign f2_link      = {f2_pc_q[31:LineOffW], f2_sel_last} + 1'b1;

  // Hardware-loop back edge against the BTB prediction of the same line. The back edge was
  // already chosen in F1 (the loop start is in F1 now); a BTB branch before the first loop end
  // overrides it, and a straddling last instruction is fetched sequentially instead.
  assign lp_btb_first = f2_btb_taken && lp_f2_hit && (f2_sel_last < lp_f2_first_off);
  assign lp_use_back  = f2_live && lp_f2_hit && lp_f2_back && !lp_btb_first;
  // The upper half of a straddler ends the instruction where it is; otherwise the length of
  // the instruction at the loop end comes from the line data (into the queue and the F2
  // correction only: F1 does not see it).
  assign lp_is32      = f2_hw32[lp_f2_back_off] && !f2_fault && !lp_f2_upper;
  assign lp_cancel    = lp_use_back && lp_is32 && (lp_f2_back_off == HwIdxW'(FETCH_HALFWORDS - 1));
  assign lp_take      = lp_use_back && !lp_cancel;
  assign lp_accept    = f2_live && lp_f2_hit && !lp_btb_first &&
                        !lp_cancel;

  assign f2_taken    = f2_btb_taken && !lp_use_back;
  assign f2_redirect = f2_taken || lp_cancel;
  assign f2_npc      = lp_cancel ? {f2_pc_q[31:LineOffW] + 1'b1, {(LineOffW - 1) {1'b0}}} :
                                   f2_target;

  always_comb begin
    line_last_o = HwIdxW'(FETCH_HALFWORDS - 1);
    if (lp_take) begin
      line_last_o = lp_f2_back_off + HwIdxW'(lp_is32);
    end else if (f2_taken) begin
      line_last_o = f2_sel_last;
    end
  end

  // The next line enters the queue with the F2 line (a second entry) when the F2 line ends at
  // its halfword 3 unmarked and holds the next line's word: F1 now fetches that line (the
  // sequential pc after the F2 line, asserted below), whose lookup of this cycle (BTB, bimodal,
  // return stack, loop ends, PMP; the F1 address is a flop) gives the prediction of the entry.
  // Whole line (next_whole): no loop end of an active loop in it, and its upper 4-byte half not
  // denied while the lower one is allowed (the entry has one fault bit). The entry ends at the
  // first predicted-taken branch (its target from the BTB or the return stack, which this
  // cycle pushes or pops for it: the F2 line makes no prediction), else at halfword 3, and F1
  // continues with the target or the line after; the F1 fetch of the line goes on into F2
  // only as a loop-buffer fill (f2_early_q), presented to nobody. Halfword 0 only (next_hw0,
  // a loop end in the line): when F1 advances and nothing is predicted at halfword 0, F1
  // fetches the rest from halfword 1 (the F2 register takes offset 1). Otherwise the word is
  // dropped and the line comes from halfword 0 one cycle later.
  for (genvar w = 0; w < BtbWays; w++) begin : gen_at0
    assign btb_at0[w] = btb_hit[w] && (btb_last[w] == '0) && (!btb_cond[w] || bht_taken[0]);
    assign nx_way_taken[w] = btb_hit[w] && (!btb_cond[w] || bht_taken[btb_last[w]]);
  end
  assign f1_pred0 = !f1_nopred && ((btb_at0 != '0) || lp_f1_end0);

  // The first predicted-taken branch of the next line; the lower way wins a tie.
  always_comb begin
    logic [HwIdxW-1:0] best_last;
    nx_way_sel = '0;
    best_last  = '1;
    for (int w = 0; w < BtbWays; w++) begin
      if (nx_way_taken[w] && ((nx_way_sel == '0) || (btb_last[w] < best_last))) begin
        nx_way_sel = BtbWays'(1) << w;
        best_last  = btb_last[w];
      end
    end
  end

  always_comb begin
    nx_sel_call   = 1'b0;
    nx_sel_ret    = 1'b0;
    nx_sel_last   = '0;
    nx_sel_target = '0;
    for (int w = 0; w < BtbWays; w++) begin
      nx_sel_call   = nx_sel_call || (nx_way_sel[w] && btb_call[w]);
      nx_sel_ret    = nx_sel_ret || (nx_way_sel[w] && btb_ret[w]);
      nx_sel_last   = nx_sel_last | ({HwIdxW{nx_way_sel[w]}} & btb_last[w]);
      nx_sel_target = nx_sel_target | ({31{nx_way_sel[w]}} & btb_target[w]);
    end
  end

  assign nx_taken  = (nx_way_sel != '0);
  assign nx_target = (nx_sel_ret && !ras_empty) ? ras_top : nx_sel_target;
  // Return address of a call in the next line, without an adder behind the BTB compare: the
  // halfword after the call's last one, or halfword 0 of the line after (F1's incrementer).
  assign nx_link   = (nx_sel_last == HwIdxW'(FETCH_HALFWORDS - 1)) ? f1_seq_pc :
                     {f1_pc[31:LineOffW], nx_sel_last + 1'b1};
  assign nx_npc    = nx_taken ? nx_target : f1_seq_pc;

  // Room for the F2 line and the next line, from the registered occupancy of this cycle
  // (entries D frees in this cycle are not counted; the queue is empty after a redirect).
  assign next_room  = ((32'(fq_count_i) + 2) <= Cfg.fq_lines);
  assign next_base  = f2_live && !f2_early_q && f2_next_q && !f2_redirect && next_room;
  assign next_whole = next_base && !lp_f1_end && (!pmp_fault_i[1] || pmp_fault_i[0]);
  assign next_hw0   = next_base && !next_whole && f1_advance && !f1_pred0;
  assign next_use   = next_whole || next_hw0;

  assign f2_redirect_all = f2_redirect || next_whole;
  assign f2_npc_all      = next_whole ? nx_npc : f2_npc;

  assign line_next_valid_o  = next_use;
  assign line_next_fault_o  = pmp_fault_i[0] || (!f2_next_lb_q && itcm_next_rsp_i.err);
  assign line_next_data_o   = line_next_fault_o ? '0 :
                              (f2_next_lb_q ? lb_next_data_i : itcm_next_rsp_i.rdata);
  assign line_next_last_o   = !next_whole ? '0 :
                              (nx_taken ? nx_sel_last : HwIdxW'(FETCH_HALFWORDS - 1));
  assign line_next_taken_o  = next_whole && nx_taken;
  assign line_next_loop_o   = 1'b0;
  assign line_next_target_o = {nx_target, 1'b0};
  // The F1 line is the next line (from its halfword 0): its LPENDk halfwords come from F1.
  assign line_next_lpend_o  = lp_f1_lpend;

  // A BTB mark that no branch or jump can end (a stale entry, for example after code was
  // rewritten without FENCE.I): the prediction stays (the back end's mispredict corrects it,
  // at the cost of one), and the entry is dropped in the next cycle, so that the line is not
  // predicted again. The line's bits reach only the drop register, never the F1 address or
  // the request. Halfword 0 takes halfword 3 of the line before it for the 32-bit reading: the
  // previous F2 line when it is the line before, the F2 line for the next line's word.
  assign prev_seq = prev_loaded_q && (prev_seq_q == f2_pc_q[31:LineOffW]);
  assign f2_no_br = no_branch_end(f2_data, prev_hw3_q, prev_seq);
  assign nx_no_br = no_branch_end(f2_next_lb_q ? lb_next_data_i : itcm_next_rsp_i.rdata,
                                     f2_data[FETCH_W-16+:16], 1'b1);

  always_comb begin
    drop_d    = 1'b0;
    drop_pc_d = {f2_pc_q[31:LineOffW], f2_sel_last};
    if (f2_btb_taken && f2_no_br[f2_sel_last]) begin
      drop_d = 1'b1;
    end else if (line_next_taken_o && !line_next_fault_o && nx_no_br[nx_sel_last]) begin
      drop_d    = 1'b1;
      drop_pc_d = {f1_pc[31:LineOffW], nx_sel_last};
    end
  end

  // The PMP fault does not feed the prediction above: it only marks the line.
  assign f2_pmp_fault   = (f2_pmp_q[0] && !f2_first[HwIdxW-1]) ||
                          (f2_pmp_q[1] && line_last_o[HwIdxW-1]);
  assign line_valid_o   = f2_live && !f2_early_q;
  assign line_pc_o      = {f2_pc_q, 1'b0};
  assign line_data_o    = (f2_fault || f2_pmp_fault) ? '0 : f2_data;
  assign line_fault_o   = f2_fault || f2_pmp_fault;
  assign line_taken_o   = f2_taken || lp_take;
  assign line_loop_o    = lp_take;
  assign line_target_o  = lp_take ? {lp_f2_target, 1'b0} : {f2_target, 1'b0};
  assign line_lpend_o   = lp_f2_lpend;
  assign line_itcm_o    = f2_valid_q && f2_fill_ok_q && itcm_rsp_i.rvalid && !itcm_rsp_i.err;
  assign line_in_loop_o = lp_f2_active;

  // ------------------------------------------------------------------------------------------
  // Return stack: speculative in F2, resolved from E1, restored on a redirect
  // ------------------------------------------------------------------------------------------
  assign ras_spec_push = (f2_taken && f2_sel_call) || (line_next_taken_o && nx_sel_call);
  assign ras_spec_pop  = (f2_taken && f2_sel_ret) || (line_next_taken_o && nx_sel_ret);
  assign res_link      = bp_update_i.pc[31:1] + (bp_update_i.compressed ? 31'd1 : 31'd2);

  od_ras #(
    .Cfg(Cfg)
  ) u_ras (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .spec_push_i      (ras_spec_push),
    .spec_push_addr_i (next_whole ? nx_link : f2_link),
    .spec_pop_i       (ras_spec_pop),
    .top_o            (ras_top),
    .empty_o          (ras_empty),
    .res_push_i       (bp_update_i.valid && bp_update_i.is_call),
    .res_push_addr_i  (res_link),
    .res_pop_i        (bp_update_i.valid && bp_update_i.is_ret),
    .restore_i        (flush)
  );

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q     <= 1'b0;
      f2_valid_q    <= 1'b0;
      nopred_q      <= 1'b0;
      rd_q          <= '0;
      drop_q        <= 1'b0;
      prev_loaded_q <= 1'b0;
    end else begin
      rd_q          <= redirect_i;
      started_q     <= started_d;
      f2_valid_q    <= f2_valid_d;
      nopred_q      <= nopred_d;
      drop_q        <= drop_d;
      prev_loaded_q <= prev_loaded_q || f2_valid_q;
    end
  end

  // The last halfword of the line F2 holds, for the next line's 32-bit reading at halfword 0
  // (an F2 line that waits for its AXI data is loaded again when the data is there).
  always_ff @(posedge clk_i) begin
    if (f2_valid_q) begin
      prev_hw3_q <= f2_data[FETCH_W-16+:16];
      prev_seq_q <= f2_pc_q[31:LineOffW] + 1'b1;
    end
    if (drop_d) begin
      drop_pc_q <= drop_pc_d;
    end
  end

  // The pc is loaded from boot_addr_i before the first fetch, so it needs no reset value.
  always_ff @(posedge clk_i) begin
    pc_q <= pc_d;
  end

  always_ff @(posedge clk_i) begin
    if (redirect_i.valid) begin
      lp_restore_q <= lp_restore_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f1_advance) begin
      f2_oor_q        <= !f1_in_itcm && !f1_in_axi;
      f2_axi_q        <= f1_in_axi;
      f2_lb_q         <= f1_in_itcm && lb_hit_i;
      f2_pmp_q        <= pmp_fault_i;
      f2_fill_ok_q    <= f1_fill_ok;
      f2_pc_q         <= next_hw0 ? {f1_pc[31:LineOffW], HwIdxW'(1)} : f1_pc;
      f2_early_q      <= next_whole;
      f2_next_q       <= f1_next_ok;
      f2_next_lb_q    <= lb_next_hit_i;
      f2_nopred_q     <= f1_nopred;
      f2_btb_hit_q    <= btb_hit;
      f2_btb_cond_q   <= btb_cond;
      f2_btb_call_q   <= btb_call;
      f2_btb_ret_q    <= btb_ret;
      f2_btb_last_q   <= btb_last;
      f2_btb_target_q <= btb_target;
      f2_bht_taken_q  <= bht_taken;
    end
  end

  // Bit 0 of instruction addresses is always zero.
  logic unused_bits;
  assign unused_bits = ^{boot_addr_i[0], rd_q.pc[0]};

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if (Cfg.fq_lines < 2) begin : gen_cfg_check
    $fatal(1, "od_fetch: Cfg.fq_lines must be at least 2");
  end

`ifdef OD_ASSERT_ON
  a_npc_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot(npc_sel)));
  // No request before fetch is enabled, and none outside the ITCM.
  a_req_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!itcm_req_o.req || (started_q && fetch_enable_i)));
  a_req_in_itcm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!itcm_req_o.req || f1_in_itcm));
  a_req_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!itcm_req_o.req || !itcm_req_o.we));
  // A refused request is presented again with the same address unless a redirect or a
  // prediction replaced the fetch address, or fetch was disabled.
  logic        req_refused;
  logic [31:1] f1_seq_pc_of_f2;
  assign f1_seq_pc_of_f2 = {f2_pc_q[31:LineOffW] + 1'b1, {(LineOffW - 1) {1'b0}}};
  logic        req_refused_q;
  logic [31:0] req_addr_q;
  assign req_refused = itcm_req_o.req && !itcm_rsp_i.gnt && !redirect_i.valid && !f2_redirect_all;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_refused_q <= 1'b0;
      req_addr_q    <= '0;
    end else begin
      req_refused_q <= req_refused;
      req_addr_q    <= itcm_req_o.addr;
    end
  end
  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(req_refused_q && fetch_enable_i) || lb_hit_i ||
       (itcm_req_o.req && (itcm_req_o.addr == req_addr_q))));
  // The ITCM returns data in the cycle after every grant.
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(f2_valid_q && !f2_oor_q && !f2_lb_q && !f2_axi_q) || itcm_rsp_i.rvalid));
  // An AXI line enters F2 only when F1 takes it from the prefetch stream.
  a_axi_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(f1_advance && f1_in_axi) || f1_axi_take));
  // A loop-buffer hit makes no ITCM request.
  a_lb_hit_no_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(lb_hit_i && itcm_req_o.req)));
  // Fill protocol: only an ITCM line read after a loop-buffer miss is offered for a fill, and
  // never one with a denied half that it presents.
  a_fill_itcm_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!line_itcm_o || (!f2_lb_q && !f2_axi_q && !f2_oor_q)));
  a_fill_no_pmp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!line_itcm_o || !f2_pmp_fault));
  // The fetch queue never overflows: a line is presented only when an entry is free.
  a_fq_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!line_valid_o || (32'(fq_count_i) < Cfg.fq_lines)));
  a_fq_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(fq_count_i) <= Cfg.fq_lines));
  // A predicted-taken branch lies at or after the first valid halfword.
  a_taken_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!line_taken_o || (line_last_o >= line_pc_o[LineOffW-1:1])));
  for (genvar w = 0; w < BtbWays; w++) begin : gen_way_assert
    a_btb_kind_excl :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!f2_valid_q || !f2_btb_hit_q[w] ||
         ($countones(
        {f2_btb_cond_q[w], f2_btb_call_q[w], f2_btb_ret_q[w]}
    ) <= 1)));
  end
  // A line with the next line's word is followed in F1 by that line from halfword 0, whose
  // word came from the ITCM's second port when not from the loop buffer.
  a_next_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(f2_valid_q && f2_next_q && !flush) ||
       ((pc_q == f1_seq_pc_of_f2) && (f2_first == HwIdxW'(FETCH_HALFWORDS - 1)))));
  a_next_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(f2_valid_q && f2_next_q && !f2_next_lb_q && !f2_oor_q) || itcm_next_rsp_i.rvalid));
  a_next_req_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!itcm_next_req_o.req || (itcm_req_o.req && (itcm_next_req_o.addr[3] != itcm_req_o.addr[3]))
       || lb_hit_i));
  a_way_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(f2_way_sel)));
  a_nx_way_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(nx_way_sel)));
  // A line entered early holds no loop end (its F1 check found none) and is an ITCM line.
  a_early_no_loop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(f2_valid_q && f2_early_q) || (!lp_f2_hit && !f2_axi_q && !f2_oor_q)));
  // The whole next line is entered only with the line F1 fetches in the same cycle.
  a_whole_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!next_whole || ((f1_pc == f1_seq_pc_of_f2) && !f1_nopred)));
`endif

endmodule
