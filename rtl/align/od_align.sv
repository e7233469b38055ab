// od_align: fetch queue, realignment and loop buffer of the front end (D stage).
//
// Fetch queue: Cfg.fq_lines entries of one 64-bit line each (line address, valid halfword
// range, fault, the predicted-taken branch or loop back edge that ends the line and its
// target, loop-buffer way), written at the end of F2 (line_*_i from od_fetch); fq_count_o is
// the registered occupancy. line_next_*_i: with a line that runs to its last halfword
// unmarked, the next line (from halfword 0) as a second entry. instr_o comes from flops: the
// bundle of the first unconsumed halfwords, formed at the end of the previous cycle for each
// issue count (od_align_window) and selected by issue_count_i, so a line written at the end of
// F2 is in D in the next cycle. instr[1:0] != 3 is 16-bit; a 32-bit one may straddle lines. A
// mark on its first half, or LPENDk of an active loop (line_lpend_i) on its second half, cuts a
// 32-bit instruction (cut, last of its bundle). A faulting line's halfword gives fetch_fault;
// fields other than valid are undefined in an invalid slot; pred_target is zero unless
// pred_taken. issue_count_i (0..2, same cycle) consumes that many instructions; a line leaves
// when its last valid halfword is consumed. redirect_i is registered: in the next cycle nothing
// is valid, its line is dropped and the queue emptied at its end. Loop buffer (od_loop_buffer):
// F1 lookup (lb_hit_o; the next line's with lb_next_lookup_i), F2 read; ITCM lines fetched in a
// hardware loop or with lock-on-fill filled at the end of F2 unless LBCTL.NOFILL; executed
// marks applied in the next cycle. Lock control from W, the locked-line count (registered) to
// it; invalidation by ITCM writes; FENCE.I empties it; a debug port, no side effects.
module od_align
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  localparam int unsigned LineOffW = $clog2(FETCH_BYTES),
  localparam int unsigned HwIdxW = $clog2(FETCH_HALFWORDS),
  localparam int unsigned FqCntW = od_clog2(Cfg.fq_lines + 1),
  localparam int unsigned LbWayW = od_clog2(Cfg.lb_ways),
  localparam int unsigned LbSetW = od_clog2(Cfg.lb_lines / Cfg.lb_ways),
  localparam int unsigned LbTagW = 32 - LineOffW - LbSetW,
  localparam int unsigned LbCntW = od_clog2(Cfg.lb_lines + 1)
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
  // halfwords of the line that are LPENDk of an active loop (0 when no loop unit drives it)
  input  logic [FETCH_HALFWORDS-1:0] line_lpend_i = '0,
  // second entry of the cycle, with line_valid_i: the next line, halfwords 0..line_next_last_i
  input  logic                line_next_valid_i = 1'b0,
  input  logic [FETCH_W-1:0]  line_next_data_i = '0,
  input  logic                line_next_fault_i = 1'b0,
  input  logic [HwIdxW-1:0]   line_next_last_i = '0,
  input  logic                line_next_taken_i = 1'b0,  // its mark ends at line_next_last_i
  input  logic                line_next_loop_i = 1'b0,
  input  logic [31:0]         line_next_target_i = '0,
  input  logic [FETCH_HALFWORDS-1:0] line_next_lpend_i = '0,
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
  // loop-buffer control from the back end (W): LBCTL.LOCK and LBCTL.NOFILL (flops), the
  // unlock-all pulse (W cycle); the count of locked lines back to it (a flop)
  input  logic                lb_lock_on_fill_i,
  input  logic                lb_unlock_all_i,
  input  logic                lb_nofill_i = 1'b0,
  output logic [LbCntW-1:0]   lb_locked_o,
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
  localparam int unsigned WinHw = 2 * NUM_SLOTS;  // halfwords that two instructions span
  localparam int unsigned NumCand = NUM_SLOTS + 1;  // issue counts 0..NUM_SLOTS
  localparam int unsigned LenW = 2;  // halfwords of one instruction (1 or 2)
  localparam int unsigned ConsW = $clog2(WinHw + 1);  // halfwords consumed in a cycle
  // Stream positions the next window can reach: up to WinHw halfwords consumed in this cycle,
  // then the WinHw halfwords of the next window.
  localparam int unsigned StrHw = 2 * WinHw;
  // Halfword sources: the queue entries, then the two entries written in this cycle.
  localparam int unsigned SrcWr = Lines;  // ... and the second entry at Lines + 1
  localparam int unsigned Src = Lines + 2;
  // A stream position is signed (a consumed halfword of the head entry lies before 0) and
  // exact over the queue and the two written entries: consumption subtracts, so it never
  // saturates.
  localparam int unsigned PosW = $clog2(Src * FETCH_HALFWORDS) + 1;

  typedef logic signed [PosW-1:0] pos_t;

  typedef struct packed {
    logic [31:LineOffW]  line;    // line address
    logic [HwIdxW-1:0]   first;   // first valid halfword as written
    logic [HwIdxW-1:0]   last;    // last valid halfword
    logic                taken;   // the instruction ending at last is predicted taken
    logic                loop;    // ... by a hardware-loop end (else by the BTB)
    logic [31:1]         target;  // its predicted target
    logic [FETCH_HALFWORDS-1:0] lpend;  // halfwords that are LPENDk of an active loop
    logic                fault;   // instruction access fault
    logic                lb_valid;  // the line is held in the loop buffer, in way lb_way
    logic [LbWayW-1:0]   lb_way;
    logic                by_addr;   // a second entry: marked by address while it holds no way
    logic [FETCH_W-1:0]  data;
  } fq_entry_t;

  // Halfwords from f on, and up to l, of a line.
  function automatic logic [FETCH_HALFWORDS-1:0] hw_from(input logic [HwIdxW-1:0] f);
    return {FETCH_HALFWORDS{1'b1}} << f;
  endfunction

  function automatic logic [FETCH_HALFWORDS-1:0] hw_upto(input logic [HwIdxW-1:0] l);
    return {FETCH_HALFWORDS{1'b1}} >> (HwIdxW'(FETCH_HALFWORDS - 1) - l);
  endfunction

  // Unsigned count as a stream position.
  function automatic pos_t pos_of(input logic [PosW-2:0] v);
    return pos_t'({1'b0, v});
  endfunction

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------
  logic               flush_q;           // registered redirect: drop and empty this cycle
  logic               fence_q;           // ... of FENCE.I: empty the loop buffer too
  // Queue. Entries are written at the tail and freed at the head; the stream position of an
  // entry's halfword 0 (base) moves back by the halfwords consumed in each cycle, so the
  // halfword at stream position p is the one with base + h == p, found from flops.
  fq_entry_t          fq_q    [Lines];
  logic [Lines-1:0]   ev_q;              // entry holds unconsumed halfwords
  logic [Lines-1:0]   ev_d;
  pos_t               base_q  [Lines];
  pos_t               base_d  [Lines];
  pos_t               tot_q;             // unconsumed halfwords in the queue
  pos_t               tot_d;
  logic [PtrW-1:0]    head_q;
  logic [PtrW-1:0]    head_d;
  logic [PtrW-1:0]    tail_q;
  logic [PtrW-1:0]    tail_d;
  logic [PtrW-1:0]    tail2;
  logic [FqCntW-1:0]  cnt_q;
  logic [FqCntW-1:0]  cnt_d;
  // registered bundle and the halfwords that issuing 0, 1, 2 of it consumes
  logic [NUM_SLOTS-1:0] instr_valid_q;
  od_fetch_instr_t    instr_data_q [NUM_SLOTS];
  logic [ConsW-1:0]   chw_q   [NUM_SLOTS];  // ... by issuing 1..NUM_SLOTS
  logic [ConsW-1:0]   chw     [NumCand];    // ... by issuing 0..NUM_SLOTS
  // write side
  logic               wr_valid;
  fq_entry_t          wr_entry;
  logic               wr2_valid;         // second entry: the next line
  fq_entry_t          wr2_entry;
  logic [Lines-1:0]   wr_here;           // entry e takes wr_entry
  logic [Lines-1:0]   wr2_here;          // entry e takes wr2_entry
  pos_t               wr_base;           // stream position of halfword 0 of either
  pos_t               wr2_base;
  pos_t               wr_cnt;            // halfwords written in this cycle
  // stream halfwords 0..StrHw-1 of this cycle, before consumption
  fq_entry_t          src       [Src];
  pos_t               src_base  [Src];
  logic [FETCH_HALFWORDS-1:0] src_early [Src];  // halfword present, from flops and the pc
  logic [FETCH_HALFWORDS-1:0] src_late  [Src];  // ... qualified by the late write signals
  logic [Src*FETCH_HALFWORDS-1:0] str_sel [StrHw];  // one-hot source of each position
  logic [Src-1:0]     str_ent    [StrHw];
  logic [StrHw-1:0]   str_valid;
  logic [15:0]        str_hw     [StrHw];
  logic [StrHw-1:0]   str_fault;
  logic [StrHw-1:0]   str_taken;         // last halfword of a predicted-taken instruction
  logic [StrHw-1:0]   str_loop;          // ... marked by a hardware-loop end
  logic [StrHw-1:0]   str_lpend;         // LPENDk of an active loop
  logic [31:1]        str_pc     [StrHw];
  logic [31:1]        str_target [StrHw];
  // candidates for each issue count, kept as nets (keep) so that synthesis leaves the late
  // issue-count select at the register inputs and does not push it into their logic
  (* keep *) od_fetch_instr_t    cand_instr [NumCand][NUM_SLOTS];
  logic [LenW-1:0]    cand_len   [NumCand][NUM_SLOTS];
  (* keep *) logic [Lines-1:0]   freed      [NumCand];  // the entry's last halfword is consumed
  (* keep *) logic [Lines-1:0]   marked     [NumCand];  // a halfword of the entry is consumed
  logic [PtrW:0]      nfree      [NumCand];
  (* keep *) logic [PtrW-1:0]    head_by    [NumCand];
  (* keep *) logic [FqCntW-1:0]  cnt_by     [NumCand];
  (* keep *) pos_t               tot_by     [NumCand];
  pos_t               base_cur   [Lines];   // position now, of a written entry too
  (* keep *) pos_t               base_by    [NumCand][Lines];
  (* keep *) logic [ConsW-1:0]   chw_by     [NumCand][NUM_SLOTS];
  logic [1:0]         cnt_sel;           // issue count as a select
  logic [NumCand-1:0] cnt_hot;           // ... and one-hot
  // the candidates of the issue count
  logic [PtrW-1:0]    sel_head;
  logic [FqCntW-1:0]  sel_cnt;
  pos_t               sel_tot;
  logic [Lines-1:0]   sel_freed;
  logic [Lines-1:0]   sel_marked;
  pos_t               sel_base   [Lines];
  logic [ConsW-1:0]   sel_chw    [NUM_SLOTS];
  od_fetch_instr_t    sel_instr  [NUM_SLOTS];
  // loop buffer
  logic               lb_f2_hit;
  logic [LbWayW-1:0]  lb_f2_way;
  logic               lb_f2_next_hit;    // the second lookup's registered hit
  logic [LbWayW-1:0]  lb_f2_next_way;
  logic [Lines-1:0]   lb_learn;          // a queued second entry's line is filled now
  logic               lb_held_valid [Lines];  // entry holds its line's way (never a victim)
  logic [31:LineOffW] lb_held_line  [Lines];
  logic [LbWayW-1:0]  lb_held_way   [Lines];
  logic               lb_fill_done;
  logic [LbWayW-1:0]  lb_fill_way;
  logic [Lines-1:0]   mark_q;            // entries with a halfword issued in the last cycle
  logic               mark_lock_q;       // ... while lock-on-fill was on
  logic               lb_exec_valid [Lines];
  logic [31:LineOffW] lb_exec_line  [Lines];
  logic [LbWayW-1:0]  lb_exec_way   [Lines];
  logic               lb_any_valid  [2];  // executed marks by address
  logic [31:LineOffW] lb_any_line   [2];

  // ------------------------------------------------------------------------------------------
  // Fetch-line source: od_fetch presents the ITCM line or, on a loop-buffer hit, the buffer's
  // line (lb_data_o); the queue behind this point does not see the difference.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    wr_valid          = line_valid_i && !flush_q;
    wr_entry.line     = line_pc_i[31:LineOffW];
    wr_entry.first    = line_pc_i[LineOffW-1:1];
    wr_entry.last     = line_last_i;
    wr_entry.taken    = line_taken_i;
    wr_entry.loop     = line_loop_i;
    wr_entry.target   = line_target_i[31:1];
    wr_entry.lpend    = line_lpend_i;
    wr_entry.fault    = line_fault_i;
    wr_entry.lb_valid = lb_f2_hit || lb_fill_done;
    wr_entry.lb_way   = lb_f2_hit ? lb_f2_way : lb_fill_way;
    wr_entry.by_addr  = 1'b0;
    wr_entry.data     = line_data_i;
  end

  // The second entry is the next line from halfword 0 to line_next_last_i, with its own mark.
  // It holds the way of the loop buffer's second hit when its word came from the buffer; an
  // ITCM word gives no way until the line is filled (below), and without a way a consumed
  // halfword marks its line by address.
  always_comb begin
    wr2_valid          = wr_valid && line_next_valid_i;
    wr2_entry          = '0;
    wr2_entry.line     = line_pc_i[31:LineOffW] + 1'b1;
    wr2_entry.first    = '0;
    wr2_entry.last     = line_next_last_i;
    wr2_entry.taken    = line_next_taken_i;
    wr2_entry.loop     = line_next_loop_i;
    wr2_entry.target   = line_next_target_i[31:1];
    wr2_entry.lpend    = line_next_lpend_i;
    wr2_entry.fault    = line_next_fault_i;
    wr2_entry.lb_valid = lb_f2_next_hit;
    wr2_entry.lb_way   = lb_f2_next_way;
    wr2_entry.by_addr  = 1'b1;
    wr2_entry.data     = line_next_data_i;
  end

  assign tail2 = tail_q + 1'b1;
  for (genvar e = 0; e < Lines; e++) begin : gen_wr_here
    assign wr_here[e]  = wr_valid && (tail_q == PtrW'(e));
    assign wr2_here[e] = wr2_valid && (tail2 == PtrW'(e));
  end

  // The written halfwords follow the queue's: the line's first halfword is at tot_q, and the
  // second entry (written only after a line that runs to its last halfword) right after it.
  assign wr_base  = tot_q - pos_of((PosW - 1)'(wr_entry.first));
  assign wr2_base = wr_base + pos_of((PosW - 1)'(FETCH_HALFWORDS));
  assign wr_cnt   = (wr_valid ? pos_of((PosW - 1)'(line_last_i)) -
                                pos_of((PosW - 1)'(wr_entry.first)) + pos_t'(1) : pos_t'(0)) +
                    (wr2_valid ? pos_of((PosW - 1)'(line_next_last_i)) + pos_t'(1) : pos_t'(0));

  // ------------------------------------------------------------------------------------------
  // Stream: halfword p (0 = the first unconsumed one) and its fields. Which source holds p
  // comes from flops and the written line's first halfword only; the late write signals (line
  // valid, last halfword, mark, data) qualify the selected halfword and never move one.
  // ------------------------------------------------------------------------------------------
  for (genvar j = 0; j < Src; j++) begin : gen_src
    if (j < Lines) begin : gen_queue
      assign src[j]       = fq_q[j];
      assign src_base[j]  = base_q[j];
      assign src_early[j] = {FETCH_HALFWORDS{ev_q[j]}} & hw_from(fq_q[j].first) &
                            hw_upto(fq_q[j].last);
      assign src_late[j]  = '1;
    end else if (j == SrcWr) begin : gen_wr
      assign src[j]       = wr_entry;
      assign src_base[j]  = wr_base;
      assign src_early[j] = hw_from(wr_entry.first);
      assign src_late[j]  = {FETCH_HALFWORDS{wr_valid}} & hw_upto(line_last_i);
    end else begin : gen_wr2
      assign src[j]       = wr2_entry;
      assign src_base[j]  = wr2_base;
      assign src_early[j] = '1;
      assign src_late[j]  = {FETCH_HALFWORDS{wr2_valid}} & hw_upto(line_next_last_i);
    end
  end

  for (genvar p = 0; p < StrHw; p++) begin : gen_str
    for (genvar j = 0; j < Src; j++) begin : gen_src_sel
      for (genvar h = 0; h < FETCH_HALFWORDS; h++) begin : gen_hw
        assign str_sel[p][j*FETCH_HALFWORDS+h] = src_early[j][h] && (src_base[j] == pos_t'(p - h));
      end
      assign str_ent[p][j] = |str_sel[p][j*FETCH_HALFWORDS+:FETCH_HALFWORDS];
    end

    always_comb begin
      str_valid[p]  = 1'b0;
      str_hw[p]     = '0;
      str_taken[p]  = 1'b0;
      str_pc[p]     = '0;
      str_fault[p]  = 1'b0;
      str_loop[p]   = 1'b0;
      str_lpend[p]  = 1'b0;
      str_target[p] = '0;
      for (int unsigned j = 0; j < Src; j++) begin
        for (int unsigned h = 0; h < FETCH_HALFWORDS; h++) begin
          logic sel;
          sel          = str_sel[p][j*FETCH_HALFWORDS+h];
          str_valid[p] = str_valid[p] || (sel && src_late[j][h]);
          str_hw[p]    = str_hw[p] | ({16{sel}} & src[j].data[16*h+:16]);
          str_taken[p] = str_taken[p] || (sel && src[j].taken && (src[j].last == HwIdxW'(h)));
          str_lpend[p] = str_lpend[p] || (sel && src[j].lpend[h]);
          str_pc[p]    = str_pc[p] | ({31{sel}} & {src[j].line, HwIdxW'(h)});
        end
        str_fault[p]  = str_fault[p] || (str_ent[p][j] && src[j].fault);
        str_loop[p]   = str_loop[p] || (str_ent[p][j] && src[j].loop);
        str_target[p] = str_target[p] | ({31{str_ent[p][j]}} & src[j].target);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Candidates: the next cycle's window and bundle, and the queue update, for each issue
  // count. Issuing c instructions consumes chw[c] halfwords (registered with the bundle), so
  // the next window is stream halfwords chw[c] to chw[c] + WinHw - 1.
  // ------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NumCand; c++) begin : gen_cand
    logic [WinHw-1:0] win_valid;
    logic [15:0]      win_hw     [WinHw];
    logic [WinHw-1:0] win_fault;
    logic [WinHw-1:0] win_taken;
    logic [WinHw-1:0] win_loop;
    logic [WinHw-1:0] win_lpend;
    logic [31:1]      win_pc     [WinHw];
    logic [31:1]      win_target [WinHw];

    // c instructions take c to 2c halfwords.
    always_comb begin
      for (int unsigned w = 0; w < WinHw; w++) begin
        win_valid[w]  = str_valid[c+w];
        win_hw[w]     = str_hw[c+w];
        win_fault[w]  = str_fault[c+w];
        win_taken[w]  = str_taken[c+w];
        win_loop[w]   = str_loop[c+w];
        win_lpend[w]  = str_lpend[c+w];
        win_pc[w]     = str_pc[c+w];
        win_target[w] = str_target[c+w];
        for (int unsigned l = c + 1; l <= 2 * c; l++) begin
          if (chw[c] == ConsW'(l)) begin
            win_valid[w]  = str_valid[l+w];
            win_hw[w]     = str_hw[l+w];
            win_fault[w]  = str_fault[l+w];
            win_taken[w]  = str_taken[l+w];
            win_loop[w]   = str_loop[l+w];
            win_lpend[w]  = str_lpend[l+w];
            win_pc[w]     = str_pc[l+w];
            win_target[w] = str_target[l+w];
          end
        end
      end
    end

    od_align_window u_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .win_valid_i (win_valid),
      .win_hw_i    (win_hw),
      .win_fault_i (win_fault),
      .win_taken_i (win_taken),
      .win_loop_i  (win_loop),
      .win_lpend_i (win_lpend),
      .win_pc_i    (win_pc),
      .win_target_i(win_target),
      .instr_o     (cand_instr[c]),
      .len_o       (cand_len[c])
    );

    // An entry is freed when its last halfword is consumed, marked when any halfword is.
    always_comb begin
      nfree[c] = '0;
      for (int unsigned e = 0; e < Lines; e++) begin
        freed[c][e]  = ev_q[e] && (base_q[e] + pos_of((PosW - 1)'(fq_q[e].last)) <
                                   pos_of((PosW - 1)'(chw[c])));
        marked[c][e] = ev_q[e] && (chw[c] != '0) &&
                       (base_q[e] + pos_of((PosW - 1)'(fq_q[e].first)) <
                        pos_of((PosW - 1)'(chw[c])));
        nfree[c]     = nfree[c] + (PtrW + 1)'(freed[c][e]);
      end
    end
  end

  // Issue count as a select and one-hot: 3 never occurs and is taken as 0. The bundle, the
  // freed and the marked entries are multiplexed by it; the counts and positions, formed by
  // equal arithmetic for each issue count, are combined by an AND-OR under the one-hot count,
  // which synthesis does not move behind the arithmetic as it may a multiplexer. So
  // issue_count_i passes a select and its buffer tree before the flops.
  assign cnt_sel = (issue_count_i == 2'd3) ? 2'd0 : issue_count_i;

  always_comb begin
    for (int unsigned c = 0; c < NumCand; c++) begin
      cnt_hot[c] = (cnt_sel == 2'(c));
    end
  end

  assign sel_freed  = freed[cnt_sel];
  assign sel_marked = marked[cnt_sel];
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : gen_sel_instr
    assign sel_instr[s] = cand_instr[cnt_sel][s];
  end

  always_comb begin
    sel_head = '0;
    sel_cnt  = '0;
    sel_tot  = '0;
    for (int unsigned e = 0; e < Lines; e++) begin
      sel_base[e] = '0;
    end
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      sel_chw[s] = '0;
    end
    for (int unsigned c = 0; c < NumCand; c++) begin
      sel_head = sel_head | ({PtrW{cnt_hot[c]}} & head_by[c]);
      sel_cnt  = sel_cnt | ({FqCntW{cnt_hot[c]}} & cnt_by[c]);
      sel_tot  = sel_tot | ({PosW{cnt_hot[c]}} & tot_by[c]);
      for (int unsigned e = 0; e < Lines; e++) begin
        sel_base[e] = sel_base[e] | ({PosW{cnt_hot[c]}} & base_by[c][e]);
      end
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        sel_chw[s] = sel_chw[s] | ({ConsW{cnt_hot[c]}} & chw_by[c][s]);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Next state: issue_count_i and the flush select last
  // ------------------------------------------------------------------------------------------
  // The written entries' positions and every sum are formed for each issue count; the value
  // of a free entry's position is not used.
  for (genvar e = 0; e < Lines; e++) begin : gen_base_cur
    assign base_cur[e] = wr_here[e] ? wr_base : (wr2_here[e] ? wr2_base : base_q[e]);
  end

  for (genvar c = 0; c < NumCand; c++) begin : gen_next_by
    assign head_by[c] = head_q + PtrW'(nfree[c]);
    assign cnt_by[c]  = cnt_q - FqCntW'(nfree[c]) + FqCntW'(wr_valid) + FqCntW'(wr2_valid);
    assign tot_by[c]  = tot_q - pos_of((PosW - 1)'(chw[c])) + wr_cnt;
    for (genvar e = 0; e < Lines; e++) begin : gen_base_by
      assign base_by[c][e] = base_cur[e] - pos_of((PosW - 1)'(chw[c]));
    end
    // halfwords that issuing 1..NUM_SLOTS of this candidate's bundle consumes
    always_comb begin
      logic [ConsW-1:0] sum;
      sum = '0;
      for (int unsigned k = 0; k < NUM_SLOTS; k++) begin
        sum          = sum + ConsW'(cand_len[c][k]);
        chw_by[c][k] = sum;
      end
    end
  end

  always_comb begin
    tail_d = tail_q + PtrW'(wr_valid) + PtrW'(wr2_valid);
    if (flush_q) begin
      head_d = '0;
      tail_d = '0;
      cnt_d  = '0;
      tot_d  = '0;
      ev_d   = '0;
    end else begin
      head_d = sel_head;
      cnt_d  = sel_cnt;
      tot_d  = sel_tot;
      ev_d   = (ev_q & ~sel_freed) | wr_here | wr2_here;
    end
    for (int unsigned e = 0; e < Lines; e++) begin
      base_d[e] = sel_base[e];
    end
  end

  assign fq_count_o = cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      cnt_q  <= '0;
      tot_q  <= '0;
      ev_q   <= '0;
      for (int unsigned e = 0; e < Lines; e++) begin
        base_q[e] <= '0;
      end
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      cnt_q  <= cnt_d;
      tot_q  <= tot_d;
      ev_q   <= ev_d;
      for (int unsigned e = 0; e < Lines; e++) begin
        base_q[e] <= base_d[e];
      end
    end
  end

  // Entries: written only at free entries (the tail). In place, only a queued second entry
  // without a way takes the way of its line's fill (usually the fill of the next cycle, which
  // moves that line to F2 for the buffer), so that from then on it holds that way.
  for (genvar e = 0; e < Lines; e++) begin : gen_entry
    assign lb_learn[e] = ev_q[e] && fq_q[e].by_addr && !fq_q[e].lb_valid && lb_fill_done &&
                         (fq_q[e].line == line_pc_i[31:LineOffW]);
    always_ff @(posedge clk_i) begin
      if (wr_here[e]) begin
        fq_q[e] <= wr_entry;
      end else if (wr2_here[e]) begin
        fq_q[e] <= wr2_entry;
      end else if (lb_learn[e]) begin
        fq_q[e].lb_valid <= 1'b1;
        fq_q[e].lb_way   <= lb_fill_way;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Bundle register: D sees flops. Nothing is valid in the cycle after a redirect (the flush
  // cycle) or after it (the queue is empty).
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      instr_valid_q <= '0;
      for (int unsigned c = 0; c < NUM_SLOTS; c++) begin
        chw_q[c] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        instr_valid_q[s] <= sel_instr[s].valid && !flush_q && !redirect_i.valid;
      end
      for (int unsigned c = 0; c < NUM_SLOTS; c++) begin
        chw_q[c] <= sel_chw[c];
      end
    end
  end

  assign chw[0] = '0;
  for (genvar c = 1; c < NumCand; c++) begin : gen_chw
    assign chw[c] = chw_q[c-1];
  end

  // The bundle's fields are loaded in every cycle (a pipeline register; valid says whether
  // they are used).
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      instr_data_q[s] <= sel_instr[s];
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      instr_o[s]       = instr_data_q[s];
      instr_o[s].valid = instr_valid_q[s];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Loop buffer. The executed marks of a cycle's issue are registered (mark_q, with the
  // lock-on-fill setting of that cycle) and applied in the next cycle, so issue_count_i
  // reaches no loop-buffer flop. A marked entry still holds its line then: entries are written
  // only when free, and a consumed entry is freed at the earliest at the end of its cycle.
  // ------------------------------------------------------------------------------------------
  od_loop_buffer #(
    .Cfg    (Cfg),
    .NumExec(Lines),
    .NumHeld(Lines)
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
    .f2_next_hit_o  (lb_f2_next_hit),
    .f2_next_way_o  (lb_f2_next_way),
    .f2_next_data_o (lb_next_data_o),
    .fill_valid_i   (line_itcm_i && (line_in_loop_i || lb_lock_on_fill_i)),
    .fill_line_i    (line_pc_i[31:LineOffW]),
    .fill_data_i    (line_data_i),
    .fill_done_o    (lb_fill_done),
    .fill_way_o     (lb_fill_way),
    .nofill_i       (lb_nofill_i),
    .held_valid_i   (lb_held_valid),
    .held_line_i    (lb_held_line),
    .held_way_i     (lb_held_way),
    .exec_valid_i   (lb_exec_valid),
    .exec_line_i    (lb_exec_line),
    .exec_way_i     (lb_exec_way),
    .exec_any_valid_i (lb_any_valid),
    .exec_any_line_i  (lb_any_line),
    .inv_valid_i    (lb_inv_valid_i),
    .inv_line_i     (lb_inv_line_i),
    .lock_on_fill_i (mark_lock_q),
    .unlock_all_i   (lb_unlock_all_i),
    .lock_count_o   (lb_locked_o),
    .clear_i        (flush_q && fence_q),
    .dbg_set_i      (dbg_lb_set_i),
    .dbg_way_i      (dbg_lb_way_i),
    .dbg_valid_o    (dbg_lb_valid_o),
    .dbg_lock_o     (dbg_lb_lock_o),
    .dbg_exec_o     (dbg_lb_exec_o),
    .dbg_tag_o      (dbg_lb_tag_o),
    .dbg_data_o     (dbg_lb_data_o)
  );

  // An unlock-all in the issue cycle also clears the locks of that cycle's marks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q      <= '0;
      mark_lock_q <= 1'b0;
    end else begin
      mark_q      <= flush_q ? '0 : sel_marked;
      mark_lock_q <= lb_lock_on_fill_i && !lb_unlock_all_i;
    end
  end

  // Marks by way: the loop buffer checks that the way still holds the line (its tag), so a
  // line replaced since it was fetched, also in the cycle between issue and mark, is not
  // marked and no other line is.
  // Held ways: a valid entry, and an entry in its mark cycle, keep their line's way from
  // being a fill's victim until the mark has locked it (with lock-on-fill on).
  for (genvar e = 0; e < Lines; e++) begin : gen_exec
    assign lb_exec_valid[e] = mark_q[e] && fq_q[e].lb_valid;
    assign lb_exec_line[e]  = fq_q[e].line;
    assign lb_exec_way[e]   = fq_q[e].lb_way;
    assign lb_held_valid[e] = (ev_q[e] || mark_q[e]) && fq_q[e].lb_valid;
    assign lb_held_line[e]  = fq_q[e].line;
    assign lb_held_way[e]   = fq_q[e].lb_way;
  end

  // Marks by address of the second entries. Each is written after a first entry of the same
  // cycle, so no two are consecutive in the queue and one issue (at most four consecutive
  // entries) marks at most two: the first and the last of them, in entry order.
  always_comb begin
    logic found;
    found = 1'b0;
    for (int unsigned p = 0; p < 2; p++) begin
      lb_any_valid[p] = 1'b0;
      lb_any_line[p]  = '0;
    end
    for (int unsigned e = 0; e < Lines; e++) begin
      if (mark_q[e] && fq_q[e].by_addr && !fq_q[e].lb_valid) begin
        if (!found) begin
          lb_any_valid[0] = 1'b1;
          lb_any_line[0]  = fq_q[e].line;
        end else begin
          lb_any_valid[1] = 1'b1;
          lb_any_line[1]  = fq_q[e].line;
        end
        found = 1'b1;
      end
    end
  end

  // Bit 0 of instruction addresses is always zero; a flush does not need the redirect target.
  logic unused_bits;
  assign unused_bits = ^{line_pc_i[0], line_target_i[0], line_next_target_i[0], redirect_i.pc,
                         redirect_i.no_pred, instr_data_q[0].valid, instr_data_q[1].valid};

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
  // The registered bundle: a valid younger slot has a valid older one. (Checked here on the
  // clock rather than by the issue unit's combinational checks, so that the bundle register's
  // state before the reset's first edge is not judged.)
  a_bundle_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!instr_o[1].valid || instr_o[0].valid));
  a_cnt_ptrs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((cnt_q == '0) || (cnt_q == FqCntW'(Lines)) ||
       (PtrW'(tail_q - head_q) == PtrW'(cnt_q))));
  a_cnt_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($countones(ev_q) == 32'(cnt_q)));
  // A write goes to a free entry (so a marked entry keeps its line into the next cycle).
  a_wr_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (((wr_here | wr2_here) & ev_q) == '0));
  // Stream positions: the head entry holds position 0, and tot_q counts the unconsumed
  // halfwords of the valid entries.
  pos_t tot_chk;
  always_comb begin
    tot_chk = '0;
    for (int unsigned e = 0; e < Lines; e++) begin
      if (ev_q[e]) begin
        for (int unsigned h = 0; h < FETCH_HALFWORDS; h++) begin
          if (src_early[e][h] && (base_q[e] + pos_of((PosW - 1)'(h)) >= pos_t'(0))) begin
            tot_chk = tot_chk + pos_t'(1);
          end
        end
      end
    end
  end
  a_tot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tot_chk == tot_q));
  a_head_pos0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((cnt_q == '0) || str_sel[0][32'(head_q)*FETCH_HALFWORDS+:FETCH_HALFWORDS] != '0));
  // issue_count never exceeds the valid instructions.
  a_issue_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(issue_count_i) <= 32'(instr_o[0].valid) + 32'(instr_o[1].valid)));
  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!instr_o[1].valid || instr_o[0].valid));
  // Consumption stays inside the window and the queue.
  a_cons_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (flush_q || ((32'(nfree[cnt_sel]) <= WinHw) && (32'(nfree[cnt_sel]) <= 32'(cnt_q)))));
  // At most two second entries among the marks (see the marks by address).
  logic [Lines-1:0] mark_by_addr;
  for (genvar e = 0; e < Lines; e++) begin : gen_by_addr
    assign mark_by_addr[e] = mark_q[e] && fq_q[e].by_addr;
  end
  a_by_addr_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($countones(mark_by_addr) <= 2));
  // Each stream position has at most one source.
  for (genvar p = 0; p < StrHw; p++) begin : gen_sel_assert
    a_str_sel_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(str_sel[p])));
  end
  // A line's valid halfword range is never empty.
  a_line_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!line_valid_i || (line_last_i >= line_pc_i[LineOffW-1:1])));
`endif

endmodule
