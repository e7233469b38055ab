// od_align: fetch queue, realignment and loop buffer of the front end (D stage).
//
// Fetch queue: Cfg.fq_lines entries of one 64-bit line each (line address, valid halfword
// range, fault, the predicted-taken branch or loop back edge that ends the line and its
// target, loop-buffer way), written at the end of F2 (line_*_i from od_fetch), visible in D
// the next cycle; fq_count_o is the registered occupancy. line_next_*_i: with a line that runs
// to its last halfword unmarked, the next line (from halfword 0) as a second entry. The
// window spans as many lines as its four halfwords need, so D sees two instructions whenever
// the queue holds them; instr_o[0] starts at the first unconsumed halfword. instr[1:0] != 3 is
// 16-bit; a 32-bit one may straddle two lines. A mark on the first half of a 32-bit
// instruction cuts it (cut, one halfword, last of its bundle). A faulting line's halfword gives
// fetch_fault; fields other than valid are undefined in an invalid slot; pred_target is zero
// unless pred_taken. issue_count_i (0..2, same cycle) consumes that many instructions; a line
// leaves when its last valid halfword is consumed. redirect_i is registered: in the next cycle
// nothing is valid, that cycle's line is dropped and the queue emptied at its end.
// Loop buffer (od_loop_buffer): F1 lookup (lb_hit_o, same cycle, and the next line's with
// lb_next_lookup_i), F2 read; an ITCM line fetched in a hardware loop or with lock-on-fill is
// filled at the end of F2; lines of issued instructions get their executed bit. Lock control
// from W; invalidation by ITCM writes; FENCE.I empties it; a debug read port, no side effects.
module od_align
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  localparam int unsigned LineOffW = $clog2(FETCH_BYTES),
  localparam int unsigned HwIdxW = $clog2(FETCH_HALFWORDS),
  localparam int unsigned FqCntW = od_clog2(Cfg.fq_lines + 1),
  localparam int unsigned LbWayW = od_clog2(Cfg.lb_ways),
  localparam int unsigned LbSetW = od_clog2(Cfg.lb_lines / Cfg.lb_ways),
  localparam int unsigned LbTagW = 32 - LineOffW - LbSetW
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  // flush from the back end
  input  od_redirect_t        redirect_i,
  // fetch line from od_fetch (end of F2) and the occupancy returned to it
  input  logic                line_valid_i,
  input  logic [31:0]         line_pc_i,
  input  logic [FETCH_W-1:0]  line_data_i,
  input  logic                line_fault_i,
  input  logic                line_taken_i,
  input  logic                line_loop_i,      // the mark of line_taken_i is a loop end
  input  logic [HwIdxW-1:0]   line_last_i,
  input  logic [31:0]         line_target_i,
  // second entry of the cycle, with line_valid_i: the next line, halfwords 0..line_next_last_i
  input  logic                line_next_valid_i = 1'b0,
  input  logic [FETCH_W-1:0]  line_next_data_i = '0,
  input  logic                line_next_fault_i = 1'b0,
  input  logic [HwIdxW-1:0]   line_next_last_i = '0,
  input  logic                line_next_taken_i = 1'b0,  // its mark ends at line_next_last_i
  input  logic                line_next_loop_i = 1'b0,
  input  logic [31:0]         line_next_target_i = '0,
  output logic [FqCntW-1:0]   fq_count_o,
  // loop buffer: F1 lookup and hit, F2 data and fill marking, from and to od_fetch
  input  logic                lb_lookup_valid_i,
  input  logic [31:LineOffW]  lb_lookup_line_i,
  input  logic                lb_advance_i,
  output logic                lb_hit_o,
  output logic [FETCH_W-1:0]  lb_data_o,
  input  logic                lb_next_lookup_i = 1'b0,   // also look up the next line (F1)
  input  logic [31:LineOffW]  lb_next_line_i = '0,
  output logic                lb_next_hit_o,
  output logic [FETCH_W-1:0]  lb_next_data_o,            // its line (F2)
  input  logic                line_itcm_i,      // F2 line read from the ITCM without error
  input  logic                line_in_loop_i,   // F2 line fetched with a hardware loop active
  // loop-buffer invalidation: a write into the ITCM by the AXI slave
  input  logic                lb_inv_valid_i,
  input  logic [31:LineOffW]  lb_inv_line_i,
  // loop-buffer lock control from the back end (W)
  input  logic                lb_lock_on_fill_i,
  input  logic                lb_unlock_all_i,
  // loop-buffer debug read port (debug unit): one entry, no side effects
  input  logic [LbSetW-1:0]   dbg_lb_set_i,
  input  logic [LbWayW-1:0]   dbg_lb_way_i,
  output logic                dbg_lb_valid_o,
  output logic                dbg_lb_lock_o,
  output logic                dbg_lb_exec_o,
  output logic [LbTagW-1:0]   dbg_lb_tag_o,
  output logic [FETCH_W-1:0]  dbg_lb_data_o,
  // D stage: two instructions in program order and the number issued this cycle
  output od_fetch_instr_t     instr_o [NUM_SLOTS],
  input  logic [1:0]          issue_count_i
);

  localparam int unsigned Lines = Cfg.fq_lines;
  localparam int unsigned PtrW = od_clog2(Lines);
  localparam int unsigned HwCntW = HwIdxW + 1;  // a count of 0..FETCH_HALFWORDS
  localparam int unsigned WinHw = 2 * NUM_SLOTS;  // halfwords that two instructions span
  // Entries the window may reach: every valid entry holds at least one halfword, so window
  // halfword w lies in one of the first w + 1 entries.
  localparam int unsigned WinEnt = (Lines < WinHw) ? Lines : WinHw;
  localparam int unsigned SrcHw = WinEnt * FETCH_HALFWORDS;  // halfwords of those entries
  // Halfword counts before an entry saturate at CumMax, one past the window: a count of
  // CumMax means "beyond every halfword that two instructions consume".
  localparam int unsigned CumMax = WinHw + 1;
  localparam int unsigned CumW = $clog2(CumMax + 1);
  localparam int unsigned WinCntW = $clog2(WinHw + 1);  // a count of 0..WinHw

  typedef struct packed {
    logic [31:LineOffW]  line;    // line address
    logic [HwIdxW-1:0]   last;    // last valid halfword
    logic                taken;   // the instruction ending at last is predicted taken
    logic                loop;    // ... by a hardware-loop end (else by the BTB)
    logic [31:1]         target;  // its predicted target
    logic                fault;   // instruction access fault
    logic                lb_valid;  // the line is held in the loop buffer, in way lb_way
    logic [LbWayW-1:0]   lb_way;
    logic                by_addr;   // a second entry: no loop-buffer way held, marked by address
    logic [FETCH_W-1:0]  data;
  } fq_entry_t;

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------
  logic               flush_q;           // registered redirect: drop and empty this cycle
  logic               fence_q;           // ... of FENCE.I: empty the loop buffer too
  fq_entry_t          fq_q    [Lines];
  logic [HwIdxW-1:0]  first_q [Lines];   // first unconsumed halfword of each entry
  logic [PtrW-1:0]    head_q;
  logic [PtrW-1:0]    head_d;
  logic [PtrW-1:0]    tail_q;
  logic [PtrW-1:0]    tail_d;
  logic [FqCntW-1:0]  cnt_q;
  logic [FqCntW-1:0]  cnt_d;
  // write side
  logic               wr_valid;
  fq_entry_t          wr_entry;
  logic [HwIdxW-1:0]  wr_first;
  logic               wr2_valid;         // second entry: halfword 0 of the next line
  fq_entry_t          wr2_entry;
  logic [PtrW-1:0]    tail2;
  // window: the queue entries from the head (relative entry k is fq_q[head_q + k])
  fq_entry_t          ent      [WinEnt];
  logic [HwIdxW-1:0]  ent_first[WinEnt];
  logic [WinEnt-1:0]  ent_valid;
  logic [HwCntW-1:0]  ent_cnt  [WinEnt];  // valid halfwords left in the entry (1..4)
  logic [CumW-1:0]    cum      [WinEnt+1];  // halfwords before entry k, saturated at CumMax
  logic [15:0]        src_hw   [SrcHw];
  logic [SrcHw-1:0]   win_sel  [WinHw];  // one-hot source of each window halfword
  logic [WinEnt-1:0]  win_ent  [WinHw];  // one-hot entry of each window halfword
  logic [15:0]        win_hw   [WinHw];
  logic [WinHw-1:0]   win_valid;
  logic [WinHw-1:0]   win_fault;
  logic [WinHw-1:0]   win_taken;         // last halfword of a predicted-taken instruction
  logic [WinHw-1:0]   win_loop;          // ... marked by a hardware-loop end
  logic [31:1]        win_pc     [WinHw];
  logic [31:1]        win_target [WinHw];  // predicted target of the halfword's entry
  // instructions
  logic [NUM_SLOTS-1:0] slot_valid;
  logic [NUM_SLOTS-1:0] slot_is32;
  logic [NUM_SLOTS-1:0] slot_cut;        // a mark falls on the first half of a 32-bit one
  logic [HwCntW-1:0]    slot_len [NUM_SLOTS];
  // consumption
  // Outcome of consuming a number of halfwords; issue_count_i arrives late (it carries the E1
  // hold of this cycle), so the outcomes of one and two instructions are formed beforehand
  // and issue_count_i only selects.
  typedef struct packed {
    logic [PtrW:0]     free_lines;
    logic [WinEnt-1:0] upd;        // entry k stays and its first halfword moves to upd_first
    logic [HwIdxW-1:0] upd_first;
    logic [WinEnt-1:0] exec;       // a halfword of entry k is consumed
  } cons_t;
  cons_t              cons_one;
  cons_t              cons_two;
  cons_t              cons_by [3];       // outcome for an issue count of 0, 1, 2
  logic [1:0]         cnt_sel;           // issue count as a select
  logic [PtrW:0]      free_lines;
  logic [WinEnt-1:0]  upd;
  // loop buffer
  logic               lb_f2_hit;
  logic [LbWayW-1:0]  lb_f2_way;
  logic               lb_fill_done;
  logic [LbWayW-1:0]  lb_fill_way;
  logic               lb_exec_valid [WinEnt];
  logic [31:LineOffW] lb_exec_line  [WinEnt];
  logic [LbWayW-1:0]  lb_exec_way   [WinEnt];
  logic               lb_any_valid  [2];  // executed marks by address
  logic [31:LineOffW] lb_any_line   [2];

  // ------------------------------------------------------------------------------------------
  // Fetch-line source: od_fetch presents the ITCM line or, on a loop-buffer hit, the buffer's
  // line (lb_data_o); the queue behind this point does not see the difference.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    wr_valid          = line_valid_i && !flush_q;
    wr_entry.line     = line_pc_i[31:LineOffW];
    wr_entry.last     = line_last_i;
    wr_entry.taken    = line_taken_i;
    wr_entry.loop     = line_loop_i;
    wr_entry.target   = line_target_i[31:1];
    wr_entry.fault    = line_fault_i;
    wr_entry.lb_valid = lb_f2_hit || lb_fill_done;
    wr_entry.lb_way   = lb_f2_hit ? lb_f2_way : lb_fill_way;
    wr_entry.by_addr  = 1'b0;
    wr_entry.data     = line_data_i;
    wr_first          = line_pc_i[LineOffW-1:1];
  end

  // The second entry is the next line from halfword 0 to line_next_last_i, with its own mark.
  // It is not a line of the loop buffer's F2 read or fill, so the entry holds no way: a
  // consumed halfword marks its line by address (below).
  always_comb begin
    wr2_valid          = wr_valid && line_next_valid_i;
    wr2_entry          = '0;
    wr2_entry.line     = line_pc_i[31:LineOffW] + 1'b1;
    wr2_entry.last     = line_next_last_i;
    wr2_entry.taken    = line_next_taken_i;
    wr2_entry.loop     = line_next_loop_i;
    wr2_entry.target   = line_next_target_i[31:1];
    wr2_entry.fault    = line_next_fault_i;
    wr2_entry.by_addr  = 1'b1;
    wr2_entry.data     = line_next_data_i;
  end

  assign tail2 = tail_q + 1'b1;

  od_loop_buffer #(
    .Cfg    (Cfg),
    .NumExec(WinEnt)
  ) u_loop_buffer (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lookup_valid_i (lb_lookup_valid_i),
    .lookup_line_i  (lb_lookup_line_i),
    .lookup_hit_o   (lb_hit_o),
    .lookup_next_i  (lb_next_lookup_i),
    .lookup_next_line_i (lb_next_line_i),
    .lookup_next_hit_o (lb_next_hit_o),
    .advance_i      (lb_advance_i),
    .f2_hit_o       (lb_f2_hit),
    .f2_way_o       (lb_f2_way),
    .f2_data_o      (lb_data_o),
    .f2_next_data_o (lb_next_data_o),
    .fill_valid_i   (line_itcm_i && (line_in_loop_i || lb_lock_on_fill_i)),
    .fill_line_i    (line_pc_i[31:LineOffW]),
    .fill_data_i    (line_data_i),
    .fill_done_o    (lb_fill_done),
    .fill_way_o     (lb_fill_way),
    .exec_valid_i   (lb_exec_valid),
    .exec_line_i    (lb_exec_line),
    .exec_way_i     (lb_exec_way),
    .exec_any_valid_i (lb_any_valid),
    .exec_any_line_i  (lb_any_line),
    .inv_valid_i    (lb_inv_valid_i),
    .inv_line_i     (lb_inv_line_i),
    .lock_on_fill_i (lb_lock_on_fill_i),
    .unlock_all_i   (lb_unlock_all_i),
    .clear_i        (flush_q && fence_q),
    .dbg_set_i      (dbg_lb_set_i),
    .dbg_way_i      (dbg_lb_way_i),
    .dbg_valid_o    (dbg_lb_valid_o),
    .dbg_lock_o     (dbg_lb_lock_o),
    .dbg_exec_o     (dbg_lb_exec_o),
    .dbg_tag_o      (dbg_lb_tag_o),
    .dbg_data_o     (dbg_lb_data_o)
  );

  // Executed marks: every entry of which a halfword issues.
  for (genvar k = 0; k < WinEnt; k++) begin : gen_exec
    assign lb_exec_valid[k] = !flush_q && ent_valid[k] && ent[k].lb_valid &&
                              cons_by[cnt_sel].exec[k];
    assign lb_exec_line[k]  = ent[k].line;
    assign lb_exec_way[k]   = ent[k].lb_way;
  end

  // Executed marks by address of the second entries. Each is written after a first entry of
  // the same cycle, so no two are adjacent and the window holds at most two: the first and
  // the last of them, chosen from flops; the issue count only qualifies the marks.
  always_comb begin
    logic found;
    found = 1'b0;
    for (int unsigned p = 0; p < 2; p++) begin
      lb_any_valid[p] = 1'b0;
      lb_any_line[p]  = '0;
    end
    for (int unsigned k = 0; k < WinEnt; k++) begin
      if (ent_valid[k] && ent[k].by_addr) begin
        if (!found) begin
          lb_any_valid[0] = !flush_q && cons_by[cnt_sel].exec[k];
          lb_any_line[0]  = ent[k].line;
        end else begin
          lb_any_valid[1] = !flush_q && cons_by[cnt_sel].exec[k];
          lb_any_line[1]  = ent[k].line;
        end
        found = 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Window: the entries from the head, each with its valid halfword count and the count of
  // valid halfwords before it (small saturating sums of flops)
  // ------------------------------------------------------------------------------------------
  assign cum[0] = '0;
  for (genvar k = 0; k < WinEnt; k++) begin : gen_ent
    logic [PtrW-1:0] idx;
    logic [CumW:0]   sum;
    assign idx          = head_q + PtrW'(k);
    assign ent[k]       = fq_q[idx];
    assign ent_first[k] = first_q[idx];
    assign ent_valid[k] = (cnt_q > FqCntW'(k));
    assign ent_cnt[k]   = HwCntW'(ent[k].last) - HwCntW'(ent_first[k]) + 1'b1;
    assign sum          = (CumW + 1)'(cum[k]) + (ent_valid[k] ? (CumW + 1)'(ent_cnt[k]) : '0);
    assign cum[k+1]     = (sum > (CumW + 1)'(CumMax)) ? CumW'(CumMax) : CumW'(sum);
    for (genvar h = 0; h < FETCH_HALFWORDS; h++) begin : gen_src
      assign src_hw[k*FETCH_HALFWORDS+h] = ent[k].data[16*h+:16];
    end
  end

  // Window halfword w is halfword first + (w - cum[k]) of the entry k with
  // cum[k] <= w < cum[k + 1]; only entries 0..w can hold it.
  for (genvar w = 0; w < WinHw; w++) begin : gen_win
    for (genvar k = 0; k < WinEnt; k++) begin : gen_in
      logic [HwCntW-1:0] pos;
      if (k <= w) begin : gen_reach
        assign win_ent[w][k] = ent_valid[k] && (cum[k] <= CumW'(w)) && (CumW'(w) < cum[k+1]);
        assign pos = HwCntW'(ent_first[k]) + HwCntW'(CumW'(w) - cum[k]);
      end else begin : gen_beyond
        assign win_ent[w][k] = 1'b0;
        assign pos = '0;
      end
      for (genvar h = 0; h < FETCH_HALFWORDS; h++) begin : gen_sel
        assign win_sel[w][k*FETCH_HALFWORDS+h] = win_ent[w][k] && (pos == HwCntW'(h));
      end
    end

    always_comb begin
      win_hw[w]     = '0;
      win_fault[w]  = 1'b0;
      win_taken[w]  = 1'b0;
      win_loop[w]   = 1'b0;
      win_pc[w]     = '0;
      win_target[w] = '0;
      for (int unsigned k = 0; k < WinEnt; k++) begin
        for (int unsigned h = 0; h < FETCH_HALFWORDS; h++) begin
          logic sel;
          sel          = win_sel[w][k*FETCH_HALFWORDS+h];
          win_hw[w]    = win_hw[w] | ({16{sel}} & src_hw[k*FETCH_HALFWORDS+h]);
          win_pc[w]    = win_pc[w] | ({31{sel}} & {ent[k].line, HwIdxW'(h)});
          win_taken[w] = win_taken[w] || (sel && ent[k].taken && (ent[k].last == HwIdxW'(h)));
        end
      end
      for (int unsigned k = 0; k < WinEnt; k++) begin
        win_fault[w]  = win_fault[w] || (win_ent[w][k] && ent[k].fault);
        win_loop[w]   = win_loop[w] || (win_ent[w][k] && ent[k].loop);
        win_target[w] = win_target[w] | ({31{win_ent[w][k]}} & ent[k].target);
      end
    end

    assign win_valid[w] = (win_ent[w] != '0);
  end

  // ------------------------------------------------------------------------------------------
  // Instructions: slot 0 starts at window halfword 0, slot 1 right after slot 0
  // ------------------------------------------------------------------------------------------
  // A prediction never changes instruction bits: a mark on the first halfword of a 32-bit
  // instruction (a stale BTB entry, or a loop end inside the instruction) cuts it. The cut
  // instruction is presented alone with its own pc and cut set, takes one halfword and ends
  // the bundle; its bits are not used (the next halfword belongs to the target line).
  always_comb begin
    int unsigned b;  // first window halfword of the slot
    b = 0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      slot_is32[s]  = (win_hw[b][1:0] == 2'b11);
      slot_cut[s]   = slot_is32[s] && win_taken[b];
      slot_len[s]   = (slot_is32[s] && !slot_cut[s]) ? HwCntW'(2) : HwCntW'(1);
      slot_valid[s] = win_valid[b] && (!slot_is32[s] || slot_cut[s] || win_valid[b+1]);
      if (s > 0) begin
        slot_valid[s] = slot_valid[s] && slot_valid[s-1] && !slot_cut[s-1];
      end
      instr_o[s].valid       = slot_valid[s] && !flush_q;
      instr_o[s].pc          = {win_pc[b], 1'b0};
      instr_o[s].instr       = (slot_is32[s] && !slot_cut[s]) ? {win_hw[b+1], win_hw[b]} :
                                                                 {16'h0, win_hw[b]};
      instr_o[s].compressed  = !slot_is32[s];
      instr_o[s].fetch_fault = win_fault[b] || (slot_is32[s] && !slot_cut[s] && win_fault[b+1]);
      instr_o[s].pred_taken  = !slot_cut[s] && (win_taken[b] || (slot_is32[s] && win_taken[b+1]));
      if (!slot_cut[s]) begin
        instr_o[s].cut = CUT_NONE;
      end else if (win_loop[b]) begin
        instr_o[s].cut = CUT_LOOP;
      end else begin
        instr_o[s].cut = CUT_PRED;
      end
      // The target is that of the line holding the predicted instruction's last halfword.
      if (!instr_o[s].pred_taken) begin
        instr_o[s].pred_target = '0;
      end else if (win_taken[b]) begin
        instr_o[s].pred_target = {win_target[b], 1'b0};
      end else begin
        instr_o[s].pred_target = {win_target[b+1], 1'b0};
      end
      b = b + 32'(slot_len[s]);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Consumption: lines freed and the new first halfword
  // ------------------------------------------------------------------------------------------
  // Consuming hw halfwords (1..WinHw) frees every entry that ends within them; the entry they
  // end in, if any, keeps the rest.
  function automatic cons_t consume(input logic [WinCntW-1:0] hw);
    cons_t c;
    c = '0;
    for (int unsigned k = 0; k < WinEnt; k++) begin
      if (ent_valid[k] && (cum[k+1] <= CumW'(hw))) begin
        c.free_lines = c.free_lines + 1'b1;
      end
      if (ent_valid[k] && (cum[k] < CumW'(hw)) && (CumW'(hw) < cum[k+1])) begin
        c.upd[k]    = 1'b1;
        c.upd_first = ent_first[k] + HwIdxW'(CumW'(hw) - cum[k]);
      end
      c.exec[k] = ent_valid[k] && (cum[k] < CumW'(hw));
    end
    return c;
  endfunction

  assign cons_one = consume(WinCntW'(slot_len[0]));
  assign cons_two = consume(WinCntW'(slot_len[0]) + WinCntW'(slot_len[1]));

  // Issue count as a select: 3 never occurs and is taken as 0.
  assign cnt_sel = (issue_count_i == 2'd3) ? 2'd0 : issue_count_i;
  assign cons_by[0] = '0;
  assign cons_by[1] = cons_one;
  assign cons_by[2] = cons_two;

  assign free_lines = cons_by[cnt_sel].free_lines;
  assign upd        = cons_by[cnt_sel].upd;

  // ------------------------------------------------------------------------------------------
  // Pointers and occupancy; a flush overrides consumption and the write
  // ------------------------------------------------------------------------------------------
  // The head and the count are formed for each issue count; issue_count_i and the flush
  // select last.
  logic [PtrW-1:0]   head_by [3];
  logic [FqCntW-1:0] cnt_by  [3];

  for (genvar c = 0; c < 3; c++) begin : gen_ptr_by
    assign head_by[c] = head_q + PtrW'(cons_by[c].free_lines);
    assign cnt_by[c]  = cnt_q - FqCntW'(cons_by[c].free_lines) + FqCntW'(wr_valid) +
                        FqCntW'(wr2_valid);
  end

  always_comb begin
    if (flush_q) begin
      head_d = '0;
      tail_d = '0;
      cnt_d  = '0;
    end else begin
      head_d = head_by[cnt_sel];
      tail_d = tail_q + PtrW'(wr_valid) + PtrW'(wr2_valid);
      cnt_d  = cnt_by[cnt_sel];
    end
  end

  assign fq_count_o = cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      cnt_q  <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      cnt_q  <= cnt_d;
    end
  end

  // Entries: the write goes to the free tail entry; the first-halfword update goes to an
  // occupied entry, so the two never meet.
  for (genvar e = 0; e < Lines; e++) begin : gen_entry
    always_ff @(posedge clk_i) begin
      if (wr_valid && (tail_q == PtrW'(e))) begin
        fq_q[e] <= wr_entry;
      end else if (wr2_valid && (tail2 == PtrW'(e))) begin
        fq_q[e] <= wr2_entry;
      end
    end

    // The entry's next first halfword for each issue count; issue_count_i selects.
    logic [HwIdxW-1:0] first_by[3];

    for (genvar c = 0; c < 3; c++) begin : gen_first_by
      logic upd_here;
      always_comb begin
        upd_here = 1'b0;
        for (int unsigned k = 0; k < WinEnt; k++) begin
          upd_here = upd_here || (cons_by[c].upd[k] && (PtrW'(head_q + PtrW'(k)) == PtrW'(e)));
        end
      end
      always_comb begin
        if (wr_valid && (tail_q == PtrW'(e))) begin
          first_by[c] = wr_first;
        end else if (wr2_valid && (tail2 == PtrW'(e))) begin
          first_by[c] = '0;
        end else if (upd_here) begin
          first_by[c] = cons_by[c].upd_first;
        end else begin
          first_by[c] = first_q[e];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      first_q[e] <= first_by[cnt_sel];
    end
  end

  // Bit 0 of instruction addresses is always zero; a flush does not need the redirect target.
  logic unused_bits;
  assign unused_bits = ^{line_pc_i[0], line_target_i[0], line_next_target_i[0], redirect_i.pc,
                         redirect_i.no_pred};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
      fence_q <= 1'b0;
    end else begin
      flush_q <= redirect_i.valid;
      fence_q <= redirect_i.fence_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if ((Lines < 2) || ((Lines & (Lines - 1)) != 0)) begin : gen_cfg_check
    $fatal(1, "od_align: Cfg.fq_lines must be a power of two, at least 2");
  end

`ifdef OD_ASSERT_ON
  // The queue never overflows: a line arrives only when an entry is free.
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!line_valid_i || flush_q || (cnt_q < FqCntW'(Lines))));
  a_no_overflow_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(line_valid_i && line_next_valid_i) || flush_q ||
       (32'(cnt_q) + 2 <= Lines)));
  // The second entry is the sequential next line: the first runs to its last halfword
  // unmarked.
  a_next_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(line_valid_i && line_next_valid_i) ||
       ((line_last_i == HwIdxW'(FETCH_HALFWORDS - 1)) && !line_taken_i)));
  a_cnt_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cnt_q <= FqCntW'(Lines)));
  a_cnt_ptrs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((cnt_q == '0) || (cnt_q == FqCntW'(Lines)) ||
       (PtrW'(tail_q - head_q) == PtrW'(cnt_q))));
  // issue_count never exceeds the valid instructions.
  a_issue_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(issue_count_i) <= 32'(instr_o[0].valid) + 32'(instr_o[1].valid)));
  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!instr_o[1].valid || instr_o[0].valid));
  // Consumption stays inside the window and the queue.
  a_cons_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (flush_q || ((32'(free_lines) <= WinEnt) && (32'(free_lines) <= 32'(cnt_q)))));
  // At most two second entries in the window (see the executed marks).
  logic [WinEnt-1:0] ent_by_addr;
  for (genvar k = 0; k < WinEnt; k++) begin : gen_by_addr
    assign ent_by_addr[k] = ent_valid[k] && ent[k].by_addr;
  end
  a_by_addr_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($countones(ent_by_addr) <= 2));
  a_upd_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(upd)));
  // Each window halfword has at most one source and one entry.
  for (genvar w = 0; w < WinHw; w++) begin : gen_sel_assert
    a_win_sel_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(win_sel[w])));
    a_win_ent_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(win_ent[w])));
  end
  // The write and the first-halfword update never address the same entry.
  for (genvar k = 0; k < WinEnt; k++) begin : gen_upd_assert
    a_wr_upd_excl :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!(wr_valid && upd[k] && (tail_q == PtrW'(head_q + PtrW'(k))))));
    a_wr2_upd_excl :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!(wr2_valid && upd[k] && (tail2 == PtrW'(head_q + PtrW'(k))))));
  end
  // A line's valid halfword range is never empty.
  a_line_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!line_valid_i || (line_last_i >= line_pc_i[LineOffW-1:1])));
`endif

endmodule
