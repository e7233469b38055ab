// od_loop_buffer: set-associative buffer of 64-bit fetch lines beside the ITCM (front end).
//
// Cfg.lb_lines lines in Cfg.lb_ways ways, in flops; each line has a tag (line address above
// the set index), data, and valid, lock and executed bits. F1: lookup_line_i is compared with
// every way of its set in parallel; lookup_hit_o (combinational) lets fetch suppress the ITCM
// request. The fill being written (registered) is forwarded: its line hits in its way, which
// does not hit otherwise. F2: with advance_i the hits and ways of lookup_line_i and (with
// lookup_next_i) lookup_next_line_i are registered; f2_data_o, f2_next_data_o are their lines.
// Fill: F2 chooses (fill_done_o, fill_way_o) a victim of the ITCM line's set that is neither
// locked nor held (held_*_i: ways of queued lines; the F2 hits; the write in progress; a line
// marked now): the lowest invalid way, else the lowest never executed, else the next executed
// one after the set's round-robin pointer; else none. Written in the next cycle. exec_valid_i
// marks the line at (set of exec_line_i, exec_way_i) if its tag matches, exec_any_valid_i the
// line exec_any_line_i in its way or as it is filled; a mark locks while lock_on_fill_i is on.
// unlock_all_i clears every lock bit, also one set in its cycle. nofill_i (LBCTL.NOFILL, a
// flop) refuses every new fill: no write, no victim change. inv_valid_i (an AXI-slave ITCM
// write) invalidates the line inv_line_i, locked or not, and drops its fill of the same cycle.
// clear_i (FENCE.I) clears every valid and lock bit, drops a fill and gives no hit.
// lock_count_o: the valid locked lines of the previous cycle, registered. Debug port: dbg_*_o.
module od_loop_buffer
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  // executed-mark ports: the fetch-queue entries an issue cycle can consume from
  parameter int unsigned NumExec = NUM_SLOTS,
  // executed-mark ports by line address (lines whose way the fetch queue does not hold)
  parameter int unsigned ExecAny = 2,
  // held-way ports: the fetch-queue entries that hold a way
  parameter int unsigned NumHeld = NUM_SLOTS,
  localparam int unsigned Ways = Cfg.lb_ways,
  localparam int unsigned Sets = Cfg.lb_lines / Cfg.lb_ways,
  localparam int unsigned WayW = od_clog2(Ways),
  localparam int unsigned SetW = od_clog2(Sets),
  localparam int unsigned LineOffW = $clog2(FETCH_BYTES),
  localparam int unsigned TagW = 32 - LineOffW - SetW,
  localparam int unsigned CntW = od_clog2(Cfg.lb_lines + 1)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  // F1 lookup and the move of the F1 line to F2
  input  logic                lookup_valid_i,
  input  logic [31:LineOffW]  lookup_line_i,
  output logic                lookup_hit_o,
  input  logic                lookup_next_i = 1'b0,  // also look up the next line
  input  logic [31:LineOffW]  lookup_next_line_i = '0,
  output logic                lookup_next_hit_o,
  input  logic                advance_i,
  // F2: the registered hit and its line
  output logic                f2_hit_o,
  output logic [WayW-1:0]     f2_way_o,
  output logic [FETCH_W-1:0]  f2_data_o,
  output logic                f2_next_hit_o,   // the next line's registered hit
  output logic [WayW-1:0]     f2_next_way_o,
  output logic [FETCH_W-1:0]  f2_next_data_o,  // ... and its line
  // F2: fill with the ITCM line
  input  logic                fill_valid_i,
  input  logic [31:LineOffW]  fill_line_i,
  input  logic [FETCH_W-1:0]  fill_data_i,
  output logic                fill_done_o,
  output logic [WayW-1:0]     fill_way_o,
  input  logic                nofill_i = 1'b0,  // no new fill (LBCTL.NOFILL, from a flop)
  // ways held by queued lines (fetch-queue entries, also in their mark cycle): never victims
  input  logic                held_valid_i [NumHeld] = '{default: 1'b0},
  input  logic [31:LineOffW]  held_line_i  [NumHeld] = '{default: '0},
  input  logic [WayW-1:0]     held_way_i   [NumHeld] = '{default: '0},
  // D: lines of issued instructions
  input  logic                exec_valid_i [NumExec],
  input  logic [31:LineOffW]  exec_line_i  [NumExec],
  input  logic [WayW-1:0]     exec_way_i   [NumExec],
  // D: lines marked wherever their set holds them, or as they are filled in this cycle
  input  logic                exec_any_valid_i [ExecAny] = '{default: 1'b0},
  input  logic [31:LineOffW]  exec_any_line_i  [ExecAny] = '{default: '0},
  // invalidation by a write into the ITCM
  input  logic                inv_valid_i,
  input  logic [31:LineOffW]  inv_line_i,
  // lock control from the back end (W)
  input  logic                lock_on_fill_i,
  input  logic                unlock_all_i,
  output logic [CntW-1:0]     lock_count_o,  // valid locked lines, one cycle behind
  // FENCE.I: empty the buffer, locked lines included
  input  logic                clear_i,
  // debug read port: no side effects
  input  logic [SetW-1:0]     dbg_set_i,
  input  logic [WayW-1:0]     dbg_way_i,
  output logic                dbg_valid_o,
  output logic                dbg_lock_o,
  output logic                dbg_exec_o,
  output logic [TagW-1:0]     dbg_tag_o,
  output logic [FETCH_W-1:0]  dbg_data_o
);

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------
  logic [Ways-1:0]     valid_q  [Sets];
  logic [Ways-1:0]     valid_d  [Sets];
  logic [Ways-1:0]     lock_q   [Sets];
  logic [Ways-1:0]     lock_d   [Sets];
  logic [Ways-1:0]     exec_q   [Sets];
  logic [Ways-1:0]     exec_d   [Sets];
  logic [WayW-1:0]     rr_q     [Sets];
  logic [WayW-1:0]     rr_d     [Sets];
  logic [TagW-1:0]     tag_q    [Sets][Ways];
  logic [FETCH_W-1:0]  data_q   [Sets][Ways];
  // lookup
  logic [SetW-1:0]     lk_set;
  logic [TagW-1:0]     lk_tag;
  logic [Ways-1:0]     lk_match;
  logic                lk_fwd;
  logic [Ways-1:0]     lk_hit_way;
  logic [WayW-1:0]     lk_way;
  // F2
  logic                f2_hit_q;
  logic [SetW-1:0]     f2_set_q;
  logic [WayW-1:0]     f2_way_q;
  // next-line lookup
  logic [SetW-1:0]     nx_set;
  logic [TagW-1:0]     nx_tag;
  logic [Ways-1:0]     nx_match;
  logic                f2_nx_hit_q;
  logic [SetW-1:0]     f2_nx_set_q;
  logic [WayW-1:0]     f2_nx_way_q;
  // fill
  logic [SetW-1:0]     fl_set;
  logic [TagW-1:0]     fl_tag;
  logic [Ways-1:0]     fl_invalid;
  logic [Ways-1:0]     fl_held;     // held by a queued line or by the F2 line
  logic [Ways-1:0]     fl_old;      // unlocked and executed
  logic [Ways-1:0]     fl_unused;   // never executed (never locked)
  logic [Ways-1:0]     fl_old_rot;  // fl_old rotated so that the pointer's way is bit 0
  logic                fl_any;
  logic [WayW-1:0]     fl_way;
  logic                fill_marked;  // the chosen line is marked by address in this cycle
  logic [Ways-1:0]     fl_marking;   // ways whose line is marked in this cycle
  logic                fl_same;      // the F2 line is the one being written
  logic                fl_new;       // a new write is chosen
  // locked-line count
  logic [CntW-1:0]     lock_cnt_set [Sets];  // valid locked lines of each set
  logic [CntW-1:0]     lock_cnt_d;
  logic [CntW-1:0]     lock_cnt_q;
  // the write in progress (the fill chosen in the previous cycle)
  logic                wr_q;
  logic [31:LineOffW]  wr_line_q;
  logic [SetW-1:0]     wr_set_q;
  logic [WayW-1:0]     wr_way_q;
  logic [FETCH_W-1:0]  wr_data_q;
  logic                wr_exec_q;    // marked by address when it was chosen
  logic                wr_lock_q;    // ... while lock-on-fill was on
  logic                wr_marked;    // marked by address in the write cycle
  logic                wr_dropped;   // invalidated by an ITCM write in the write cycle
  logic [TagW-1:0]     wr_tag;

  // Set index and tag of a line address: each function reads only its own field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SetW-1:0] set_of(input logic [31:LineOffW] line);
    return (Sets > 1) ? SetW'(line[LineOffW+:SetW]) : '0;
  endfunction

  function automatic logic [TagW-1:0] tag_of(input logic [31:LineOffW] line);
    return line[31-:TagW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest set bit of a way vector.
  function automatic logic [WayW-1:0] lowest(input logic [Ways-1:0] v);
    logic [WayW-1:0] r;
    r = '0;
    for (int i = Ways - 1; i >= 0; i--) begin
      if (v[i]) begin
        r = WayW'(i);
      end
    end
    return r;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Fill: victim selection in the set of the F2 line
  // ------------------------------------------------------------------------------------------
  assign fl_set = set_of(fill_line_i);
  assign fl_tag = tag_of(fill_line_i);

  // Held ways: a line between its fill (or hit) and its executed mark is still queued, or in
  // F2, so it is never replaced before the mark can lock it. Every input is a flop (the queue
  // entries' line and way, the F2 hit registers); only the set is compared.
  always_comb begin
    fl_held = '0;
    for (int unsigned k = 0; k < NumHeld; k++) begin
      if (held_valid_i[k] && (set_of(held_line_i[k]) == fl_set)) begin
        fl_held[held_way_i[k]] = 1'b1;
      end
    end
    if (f2_hit_q && (f2_set_q == fl_set)) begin
      fl_held[f2_way_q] = 1'b1;
    end
    if (f2_nx_hit_q && (f2_nx_set_q == fl_set)) begin
      fl_held[f2_nx_way_q] = 1'b1;
    end
    // The write in progress, and a line that a mark by address locks at the end of this cycle
    // (the write of the next cycle must not replace it).
    if (wr_q && (wr_set_q == fl_set)) begin
      fl_held[wr_way_q] = 1'b1;
    end
    fl_held = fl_held | fl_marking;
  end

  always_comb begin
    fl_marking = '0;
    for (int unsigned k = 0; k < NumExec; k++) begin
      if (exec_valid_i[k] && (set_of(exec_line_i[k]) == fl_set)) begin
        fl_marking[exec_way_i[k]] = 1'b1;
      end
    end
    for (int unsigned k = 0; k < ExecAny; k++) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        if (exec_any_valid_i[k] && (set_of(
                exec_any_line_i[k]
            ) == fl_set) && (tag_q[fl_set][w] == tag_of(
                exec_any_line_i[k]
            ))) begin
          fl_marking[w] = 1'b1;
        end
      end
    end
  end

  for (genvar w = 0; w < Ways; w++) begin : gen_fl_cand
    assign fl_invalid[w] = !valid_q[fl_set][w] && !(wr_q && (wr_set_q == fl_set) &&
                                                   (wr_way_q == WayW'(w)));
    assign fl_old[w]     = valid_q[fl_set][w] && !lock_q[fl_set][w] && exec_q[fl_set][w] &&
                           !fl_held[w];
    assign fl_unused[w]  = valid_q[fl_set][w] && !exec_q[fl_set][w] && !fl_held[w];
    assign fl_old_rot[w] = fl_old[WayW'(32'(w) + 32'(rr_q[fl_set]))];
  end

  always_comb begin
    fl_any = 1'b1;
    if (fl_invalid != '0) begin
      fl_way = lowest(fl_invalid);
    end else if (fl_unused != '0) begin
      fl_way = lowest(fl_unused);
    end else if (fl_old != '0) begin
      fl_way = WayW'(32'(lowest(fl_old_rot)) + 32'(rr_q[fl_set]));
    end else begin
      fl_way = '0;
      fl_any = 1'b0;
    end
  end

  always_comb begin
    fill_marked = 1'b0;
    for (int unsigned k = 0; k < ExecAny; k++) begin
      fill_marked = fill_marked || (exec_any_valid_i[k] && (exec_any_line_i[k] == fill_line_i));
    end
  end
  // The F2 line that is being written already (a line fetched twice in a row) takes the way
  // of that write and starts no new one; it allocates nothing, so NOFILL lets it join the
  // write (as a hit). NOFILL refuses every new write.
  assign fl_same     = wr_q && (wr_line_q == fill_line_i);
  assign fill_done_o = fill_valid_i && (fl_same || (fl_any && !nofill_i)) && !clear_i &&
                       !(inv_valid_i && (inv_line_i == fill_line_i));
  assign fill_way_o  = fl_same ? wr_way_q : fl_way;
  assign fl_new      = fill_done_o && !fl_same;

  // The write of the chosen fill, in the next cycle: the F1 lookups compare only flops with it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= 1'b0;
    end else begin
      wr_q <= fl_new;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fl_new) begin
      wr_line_q <= fill_line_i;
      wr_set_q  <= fl_set;
      wr_way_q  <= fl_way;
      wr_data_q <= fill_data_i;
      wr_exec_q <= fill_marked;
      wr_lock_q <= fill_marked && lock_on_fill_i;
    end
  end

  assign wr_tag = tag_of(wr_line_q);
  // A mark of the line being written, by address or by the way a queue entry learned for it
  // in the cycle its write was chosen, goes into the write.
  always_comb begin
    wr_marked = 1'b0;
    for (int unsigned k = 0; k < ExecAny; k++) begin
      wr_marked = wr_marked || (exec_any_valid_i[k] && (exec_any_line_i[k] == wr_line_q));
    end
    for (int unsigned k = 0; k < NumExec; k++) begin
      wr_marked = wr_marked || (exec_valid_i[k] && (exec_line_i[k] == wr_line_q) &&
                                (exec_way_i[k] == wr_way_q));
    end
  end
  assign wr_dropped = inv_valid_i && (inv_line_i == wr_line_q);

  // ------------------------------------------------------------------------------------------
  // F1 lookup
  // ------------------------------------------------------------------------------------------
  assign lk_set = set_of(lookup_line_i);
  assign lk_tag = tag_of(lookup_line_i);
  assign lk_fwd = wr_q && (wr_line_q == lookup_line_i);

  for (genvar w = 0; w < Ways; w++) begin : gen_lookup
    logic overwritten;
    assign overwritten = wr_q && (wr_set_q == lk_set) && (wr_way_q == WayW'(w));
    assign lk_match[w] = valid_q[lk_set][w] && (tag_q[lk_set][w] == lk_tag) && !overwritten;
  end

  always_comb begin
    lk_hit_way = lk_match;
    if (lk_fwd) begin
      lk_hit_way = '0;
      lk_hit_way[wr_way_q] = 1'b1;
    end
  end

  assign lk_way = lowest(lk_hit_way);
  assign lookup_hit_o = lookup_valid_i && !clear_i && (lk_hit_way != '0);

  // Second lookup: the line after the F1 line (its address is fetch's sequential line).
  assign nx_set = set_of(lookup_next_line_i);
  assign nx_tag = tag_of(lookup_next_line_i);

  for (genvar w = 0; w < Ways; w++) begin : gen_lookup_next
    logic overwritten;
    logic fwd;
    assign overwritten = wr_q && (wr_set_q == nx_set) && (wr_way_q == WayW'(w));
    assign fwd         = wr_q && (wr_line_q == lookup_next_line_i) && (wr_way_q == WayW'(w));
    assign nx_match[w] = (valid_q[nx_set][w] && (tag_q[nx_set][w] == nx_tag) && !overwritten) ||
                         fwd;
  end

  assign lookup_next_hit_o = lookup_valid_i && lookup_next_i && !clear_i && (nx_match != '0);

  // ------------------------------------------------------------------------------------------
  // F2 read
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_hit_q    <= 1'b0;
      f2_nx_hit_q <= 1'b0;
    end else if (advance_i) begin
      f2_hit_q    <= lookup_hit_o;
      f2_nx_hit_q <= lookup_next_hit_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      f2_set_q <= lk_set;
      f2_way_q <= lk_way;
      f2_nx_set_q <= nx_set;
      f2_nx_way_q <= lowest(nx_match);
    end
  end

  assign f2_hit_o  = f2_hit_q;
  assign f2_way_o  = f2_way_q;
  assign f2_data_o = data_q[f2_set_q][f2_way_q];
  assign f2_next_hit_o  = f2_nx_hit_q;
  assign f2_next_way_o  = f2_nx_way_q;
  assign f2_next_data_o = data_q[f2_nx_set_q][f2_nx_way_q];

  // ------------------------------------------------------------------------------------------
  // State update: fill, executed marks, locks, replacement pointers
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned s = 0; s < Sets; s++) begin
      valid_d[s] = valid_q[s];
      lock_d[s]  = lock_q[s];
      exec_d[s]  = exec_q[s];
      rr_d[s]    = rr_q[s];
    end
    for (int unsigned k = 0; k < NumExec; k++) begin
      logic [SetW-1:0] es;
      es = set_of(exec_line_i[k]);
      if (exec_valid_i[k] && valid_q[es][exec_way_i[k]] && (tag_q[es][exec_way_i[k]] == tag_of(
              exec_line_i[k]
          ))) begin
        exec_d[es][exec_way_i[k]] = 1'b1;
        if (lock_on_fill_i) begin
          lock_d[es][exec_way_i[k]] = 1'b1;
        end
      end
    end
    // A mark by line address: the way of its set holding it (at most one).
    for (int unsigned k = 0; k < ExecAny; k++) begin
      logic [SetW-1:0] as;
      as = set_of(exec_any_line_i[k]);
      for (int unsigned w = 0; w < Ways; w++) begin
        if (exec_any_valid_i[k] && valid_q[as][w] && (tag_q[as][w] == tag_of(
                exec_any_line_i[k]
            ))) begin
          exec_d[as][w] = 1'b1;
          if (lock_on_fill_i) begin
            lock_d[as][w] = 1'b1;
          end
        end
      end
    end
    if (inv_valid_i) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        if (tag_q[set_of(inv_line_i)][w] == tag_of(inv_line_i)) begin
          valid_d[set_of(inv_line_i)][w] = 1'b0;
        end
      end
    end
    // The write: a line marked by address when it was chosen or now starts executed. An ITCM
    // write to the line in this cycle leaves it invalid (its data is still written, for a
    // lookup that this cycle's forwarding answered).
    if (wr_q) begin
      valid_d[wr_set_q][wr_way_q] = !wr_dropped;
      lock_d[wr_set_q][wr_way_q]  = wr_lock_q || (wr_marked && lock_on_fill_i);
      exec_d[wr_set_q][wr_way_q]  = wr_exec_q || wr_marked;
      rr_d[wr_set_q]              = wr_way_q + 1'b1;
    end
    if (unlock_all_i || clear_i) begin
      for (int unsigned s = 0; s < Sets; s++) begin
        lock_d[s] = '0;
      end
    end
    if (clear_i) begin
      for (int unsigned s = 0; s < Sets; s++) begin
        valid_d[s] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Sets; s++) begin
        valid_q[s] <= '0;
        lock_q[s]  <= '0;
        exec_q[s]  <= '0;
        rr_q[s]    <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < Sets; s++) begin
        valid_q[s] <= valid_d[s];
        lock_q[s]  <= lock_d[s];
        exec_q[s]  <= exec_d[s];
        rr_q[s]    <= rr_d[s];
      end
    end
  end

  for (genvar s = 0; s < Sets; s++) begin : gen_set
    for (genvar w = 0; w < Ways; w++) begin : gen_way
      always_ff @(posedge clk_i) begin
        if (wr_q && (wr_set_q == SetW'(s)) && (wr_way_q == WayW'(w))) begin
          tag_q[s][w]  <= wr_tag;
          data_q[s][w] <= wr_data_q;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Locked-line count (LBCTL.LOCKED): the valid locked lines of lock_q, counted per set and
  // summed over the sets, registered, so the CSR read at W takes a flop. It is one cycle behind
  // lock_q: a lock set in cycle m is counted from m + 2.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned s = 0; s < Sets; s++) begin
      lock_cnt_set[s] = '0;
      for (int unsigned w = 0; w < Ways; w++) begin
        lock_cnt_set[s] = lock_cnt_set[s] + CntW'(valid_q[s][w] && lock_q[s][w]);
      end
    end
    lock_cnt_d = '0;
    for (int unsigned s = 0; s < Sets; s++) begin
      lock_cnt_d = lock_cnt_d + lock_cnt_set[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_cnt_q <= '0;
    end else begin
      lock_cnt_q <= lock_cnt_d;
    end
  end

  assign lock_count_o = lock_cnt_q;

  // ------------------------------------------------------------------------------------------
  // Debug read port
  // ------------------------------------------------------------------------------------------
  assign dbg_valid_o = valid_q[dbg_set_i][dbg_way_i];
  assign dbg_lock_o  = lock_q[dbg_set_i][dbg_way_i];
  assign dbg_exec_o  = exec_q[dbg_set_i][dbg_way_i];
  assign dbg_tag_o   = tag_q[dbg_set_i][dbg_way_i];
  assign dbg_data_o  = data_q[dbg_set_i][dbg_way_i];

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if ((Ways < 2) || ((Ways & (Ways - 1)) != 0) || (Sets < 2) || ((Sets & (Sets - 1)) != 0) ||
      (Cfg.lb_lines != Sets * Ways)) begin : gen_cfg_check
    $fatal(1, "od_loop_buffer: lb_ways and lb_lines / lb_ways must be powers of two, >= 2");
  end

`ifdef OD_ASSERT_ON
  // Fill forwarding: a lookup of the line being written hits in the write's way.
  a_fwd_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(lookup_valid_i && lk_fwd && !clear_i) || (lookup_hit_o && (lk_way == wr_way_q))));
  // Overwritten lines: a way being written in this cycle hits only as the written line.
  a_no_hit_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(lookup_hit_o && wr_q && (lk_set == wr_set_q) && (lk_way == wr_way_q)) || lk_fwd));
  // The write never replaces a locked line (nothing locks the chosen way in between).
  a_write_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!wr_q || !valid_q[wr_set_q][wr_way_q] || !lock_q[wr_set_q][wr_way_q]));
  // The F2 read (the cycle after the lookup): the way that hit in F1 still holds that line (no
  // fill overwrote it between the lookup and the read).
  logic [TagW-1:0] f2_tag_q;
  logic [TagW-1:0] f2_lk_tag;
  logic            f2_new_q;
  assign f2_lk_tag = lk_fwd ? wr_tag : lk_tag;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_new_q <= 1'b0;
    end else begin
      f2_new_q <= advance_i;
    end
  end
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      f2_tag_q <= f2_lk_tag;
    end
  end
  a_f2_line_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(f2_new_q && f2_hit_q) || (tag_q[f2_set_q][f2_way_q] == f2_tag_q)));
  // Lock guarantee: only executed lines are locked, and a fill never replaces a locked line.
  for (genvar ls = 0; ls < Sets; ls++) begin : gen_assert_lock
    a_lock_exec :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ((lock_q[ls] & valid_q[ls] & ~exec_q[ls]) == '0));
  end
  a_fill_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!fl_new || !valid_q[fl_set][fl_way] || !lock_q[fl_set][fl_way]));
  // NOFILL: no new write is chosen while it is set, so none is made in the next cycle (no
  // line, tag, valid bit or replacement pointer changes by a fill).
  logic nofill_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nofill_q <= 1'b0;
    end else begin
      nofill_q <= nofill_i;
    end
  end
  a_nofill_no_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!nofill_i || !fl_new));
  a_nofill_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!nofill_q || !wr_q));
  // The locked-line count is the number of valid lines with the lock bit set in the previous
  // cycle.
  logic [Sets*Ways-1:0] locked_lines;
  logic [Sets*Ways-1:0] locked_lines_q;
  for (genvar ls = 0; ls < Sets; ls++) begin : gen_locked_lines
    assign locked_lines[ls*Ways+:Ways] = valid_q[ls] & lock_q[ls];
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_lines_q <= '0;
    end else begin
      locked_lines_q <= locked_lines;
    end
  end
  a_lock_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(lock_count_o) == $countones(
      locked_lines_q
  )));
  // ... nor a held one (a queued line, or the line in F2).
  a_fill_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!fl_new || !valid_q[fl_set][fl_way] || !fl_held[fl_way]));
  // A line is held in at most one way of its set.
  a_hit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(lk_hit_way)));
  a_next_hit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!lookup_next_hit_o || $onehot(
      nx_match
  )));
  // A fill is only requested for a line that missed: it never duplicates a line.
  for (genvar w = 0; w < Ways; w++) begin : gen_assert_nodup
    a_fill_no_dup :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!fl_new || !valid_q[fl_set][w] || (tag_q[fl_set][w] != fl_tag) ||
         (fl_way == WayW'(w))));
  end
  // Cover points of the test plan (doc/test_plan.rst, make coverage): fill into an invalid
  // way, of a never-executed line, of an executed line, a fill refused (every way locked), a lock,
  // invalidation by the AXI slave (also of a line being filled), unlock and clear.
  c_fill_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (fill_done_o && (fl_invalid != '0)));
  c_fill_unused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (fill_done_o && (fl_invalid == '0) && (fl_unused != '0)));
  c_fill_executed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (fill_done_o && (fl_invalid == '0) && (fl_unused == '0)));
  c_fill_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (fill_valid_i && !fl_any));
  c_fill_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (fill_done_o && (fl_invalid == '0) && (fl_held != '0)));
  c_lock :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (lock_on_fill_i && exec_valid_i[0]));
  c_invalidate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (inv_valid_i));
  c_invalidate_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (inv_valid_i && fill_valid_i && (inv_line_i == fill_line_i)));
  c_unlock_all :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (unlock_all_i));
  c_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (clear_i));
`endif

endmodule
