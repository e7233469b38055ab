// od_loop_buffer_tb: unit testbench of the loop buffer (od_loop_buffer), self-checking in
// every cycle against od_loop_buffer_model, which is written from the specification.
//
// Each cycle (inputs at the falling edge, checks 1 ns later): an F1 lookup of a line from a
// pool of more tags than ways per set (so that sets overflow and lines are replaced), moved to
// F2 with probability 3/4; a fill of the F2 line when it missed; executed marks of resident
// lines (and of stale tags); invalidations of pool lines (an ITCM write), sometimes of the
// line being filled; lock-on-fill toggling and unlock-all pulses; a debug read of a random
// entry. Checked: lookup hit and the next line's lookup (the line after the F1 line, no
// forwarding, a way being overwritten does not hit), F2 hit, way and data and the next
// line, fill allocation and way, executed marks by line address (of a held line, or of
// the line being filled, which then starts executed and, with lock-on-fill, locked), and all
// debug-port fields. Phases: random traffic; a reset under traffic; a debug-only phase that
// reads every entry repeatedly and then proves, by a full debug-port dump before and after
// and by the replacement decisions that follow, that debug reads change no state.
// Plusargs: +CYCLES=n random cycles per phase (default 20000); the seed is the simulator's
// (+verilator+seed+N). Parameter CfgSel: 0 npu-control, 1 sensor-hub. Prints
// "loop_buffer: N checks, M mismatches" and fails on a mismatch or too few checks.
`timescale 1ns / 1ps
module od_loop_buffer_tb
  import od_pkg::*;
  import od_loop_buffer_tb_pkg::*;
#(
  parameter int unsigned CfgSel = 0
);
  localparam od_cfg_t Cfg = (CfgSel == 0) ? OD_CFG_NPU_CONTROL : OD_CFG_SENSOR_HUB;
  localparam int unsigned Ways = Cfg.lb_ways;
  localparam int unsigned Sets = Cfg.lb_lines / Cfg.lb_ways;
  localparam int unsigned WayW = od_clog2(Ways);
  localparam int unsigned SetW = od_clog2(Sets);
  localparam int unsigned LineOffW = 3;
  localparam int unsigned TagW = 32 - LineOffW - SetW;
  localparam int unsigned PoolTags = Ways + 2;
  localparam longint unsigned MinChecks = 100000;

  typedef od_loop_buffer_model#(Sets, Ways, TagW) model_t;

  logic               clk;
  logic               rst_n;
  logic               lookup_valid;
  logic [31:LineOffW] lookup_line;
  logic               lookup_hit;
  logic               lookup_next;
  logic               lookup_next_hit;
  logic [FETCH_W-1:0] f2_next_data;
  logic               f2_next_hit;
  logic [WayW-1:0]    f2_next_way;
  logic               advance;
  logic               f2_hit;
  logic [WayW-1:0]    f2_way;
  logic [FETCH_W-1:0] f2_data;
  logic               fill_valid;
  logic [31:LineOffW] fill_line;
  logic [FETCH_W-1:0] fill_data;
  logic               fill_done;
  logic [WayW-1:0]    fill_way;
  logic               held_valid [2];
  logic [31:LineOffW] held_line  [2];
  logic [WayW-1:0]    held_way   [2];
  logic               exec_valid [NUM_SLOTS];
  logic [31:LineOffW] exec_line  [NUM_SLOTS];
  logic [WayW-1:0]    exec_way   [NUM_SLOTS];
  logic               any_valid  [2];
  logic [31:LineOffW] any_line   [2];
  logic               lock_on_fill;
  logic               inv_valid;
  logic [31:LineOffW] inv_line;
  logic               unlock_all;
  logic               clear;       // FENCE.I
  logic [SetW-1:0]    dbg_set;
  logic [WayW-1:0]    dbg_way;
  logic               dbg_valid;
  logic               dbg_lock;
  logic               dbg_exec;
  logic [TagW-1:0]    dbg_tag;
  logic [FETCH_W-1:0] dbg_data;

  od_loop_buffer #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .lookup_valid_i (lookup_valid),
    .lookup_line_i  (lookup_line),
    .lookup_hit_o   (lookup_hit),
    .lookup_next_i  (lookup_next),
    .lookup_next_line_i (lookup_line + 1'b1),
    .lookup_next_hit_o (lookup_next_hit),
    .advance_i      (advance),
    .f2_hit_o       (f2_hit),
    .f2_way_o       (f2_way),
    .f2_data_o      (f2_data),
    .f2_next_hit_o  (f2_next_hit),
    .f2_next_way_o  (f2_next_way),
    .f2_next_data_o (f2_next_data),
    .fill_valid_i   (fill_valid),
    .fill_line_i    (fill_line),
    .fill_data_i    (fill_data),
    .fill_done_o    (fill_done),
    .fill_way_o     (fill_way),
    .held_valid_i   (held_valid),
    .held_line_i    (held_line),
    .held_way_i     (held_way),
    .exec_valid_i   (exec_valid),
    .exec_line_i    (exec_line),
    .exec_way_i     (exec_way),
    .exec_any_valid_i (any_valid),
    .exec_any_line_i  (any_line),
    .inv_valid_i    (inv_valid),
    .inv_line_i     (inv_line),
    .lock_on_fill_i (lock_on_fill),
    .unlock_all_i   (unlock_all),
    .clear_i        (clear),
    .dbg_set_i      (dbg_set),
    .dbg_way_i      (dbg_way),
    .dbg_valid_o    (dbg_valid),
    .dbg_lock_o     (dbg_lock),
    .dbg_exec_o     (dbg_exec),
    .dbg_tag_o      (dbg_tag),
    .dbg_data_o     (dbg_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  model_t          m;
  longint unsigned checks;
  longint unsigned mismatches;
  longint unsigned held_moved;  // fills whose victim a held way changed
  // F2 state as the model sees it
  bit              f2_valid_m;
  bit              f2_hit_m;
  int unsigned     f2_set_m;
  int unsigned     f2_way_m;
  bit [31:LineOffW] f2_line_m;
  bit              f2_next_hit_m;
  int unsigned     f2_next_set_m;
  int unsigned     f2_next_way_m;
  // the DUT's registered F2 hits, loaded only when F1 advances (they hold the F2 ways)
  bit              f2_hit_reg_m;
  int unsigned     f2_set_reg_m;
  int unsigned     f2_way_reg_m;
  bit              f2_nx_reg_m;
  int unsigned     f2_nx_set_reg_m;
  int unsigned     f2_nx_way_reg_m;

  function automatic bit [31:LineOffW] make_line(int unsigned s, int unsigned t);
    // Tag values spread over the upper bits so that they differ in more than one bit.
    bit [TagW-1:0] tag;
    tag = TagW'(t * 32'h0001_0013);
    return {tag, SetW'(s)};
  endfunction

  function automatic int unsigned set_of(bit [31:LineOffW] line);
    return int'(line[LineOffW+:SetW]);
  endfunction

  function automatic bit [TagW-1:0] tag_of(bit [31:LineOffW] line);
    return line[31-:TagW];
  endfunction

  task automatic check(string what, logic [63:0] got, logic [63:0] exp);
    checks++;
    if (got !== exp) begin
      mismatches++;
      if (mismatches <= 20) begin
        $display("[%0t] MISMATCH %s: got %0h expected %0h", $time, what, got, exp);
      end
    end
  endtask

  // One cycle. debug_only: lookups and debug reads only (no fill, mark or lock change).
  task automatic cycle(bit debug_only);
    int          fw;
    int          hw;
    int          nw;
    bit [31:LineOffW] nl;
    int unsigned fs;
    bit [TagW-1:0] ft;
    bit          held [Ways];
    bit          fl_same;
    bit          fill_marked;
    bit          wr_marked;
    bit          ev [2];
    int unsigned es [2];
    bit [TagW-1:0] et [2];
    int unsigned ew [2];
    @(negedge clk);
    // F1 lookup
    lookup_valid = ($urandom_range(0, 9) != 0);
    lookup_line  = make_line($urandom_range(0, Sets - 1), $urandom_range(0, PoolTags - 1));
    advance      = ($urandom_range(0, 3) != 0);
    lookup_next  = ($urandom_range(0, 1) == 0);
    // F2 fill of a line that missed
    fill_valid = !debug_only && f2_valid_m && !f2_hit_m && ($urandom_range(0, 9) < 8);
    fill_line  = f2_line_m;
    fill_data  = {$urandom(), $urandom()};
    // held ways (queued lines): resident lines in their way mostly, else any set and way
    for (int k = 0; k < 2; k++) begin
      int unsigned s;
      int unsigned w;
      s = ($urandom_range(0, 1) == 0) ? set_of(fill_line) : $urandom_range(0, Sets - 1);
      w = $urandom_range(0, Ways - 1);
      held_valid[k] = ($urandom_range(0, 2) != 0);
      held_line[k]  = ($urandom_range(0, 4) != 0) ? {m.tag[s][w], SetW'(s)} :
                                                    make_line(s, $urandom_range(0, PoolTags - 1));
      held_way[k]   = WayW'(w);
    end
    // executed marks: resident lines mostly, stale tags sometimes
    for (int k = 0; k < 2; k++) begin
      int unsigned s;
      int unsigned w;
      s = $urandom_range(0, Sets - 1);
      w = $urandom_range(0, Ways - 1);
      exec_valid[k] = !debug_only && ($urandom_range(0, 2) == 0);
      exec_line[k]  = ($urandom_range(0, 4) != 0) ? {m.tag[s][w], SetW'(s)} :
                                                    make_line(s, $urandom_range(0, PoolTags - 1));
      exec_way[k]   = WayW'(w);
    end
    // marks by address: a resident line, the line being filled, or a pool line
    for (int k = 0; k < 2; k++) begin
      int unsigned s;
      int unsigned w;
      s = $urandom_range(0, Sets - 1);
      w = $urandom_range(0, Ways - 1);
      any_valid[k] = !debug_only && ($urandom_range(0, 3) == 0);
      case ($urandom_range(
          0, 2
      ))
        0: any_line[k] = {m.tag[s][w], SetW'(s)};
        1: any_line[k] = fill_line;
        default: any_line[k] = make_line(s, $urandom_range(0, PoolTags - 1));
      endcase
    end
    if (!debug_only && $urandom_range(0, 99) == 0) lock_on_fill = !lock_on_fill;
    unlock_all = !debug_only && ($urandom_range(0, 299) == 0);
    clear      = !debug_only && ($urandom_range(0, 999) == 0);
    inv_valid  = !debug_only && ($urandom_range(0, 19) == 0);
    inv_line   = ($urandom_range(0, 1) == 0) ? fill_line :
                 make_line($urandom_range(0, Sets - 1), $urandom_range(0, PoolTags - 1));
    dbg_set    = SetW'($urandom_range(0, Sets - 1));
    dbg_way    = WayW'($urandom_range(0, Ways - 1));
    #1;
    // model of this cycle
    fs = set_of(fill_line);
    ft = tag_of(fill_line);
    foreach (held[w]) held[w] = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (held_valid[k] && (set_of(held_line[k]) == fs)) held[held_way[k]] = 1'b1;
    end
    if (f2_hit_reg_m && (f2_set_reg_m == fs)) held[f2_way_reg_m] = 1'b1;
    if (f2_nx_reg_m && (f2_nx_set_reg_m == fs)) held[f2_nx_way_reg_m] = 1'b1;
    // the write in progress, and lines marked by address now (locked at the end of the cycle)
    if (m.pend_v && (m.pend_s == fs)) held[m.pend_w] = 1'b1;
    for (int k = 0; k < 2; k++) begin
      if (exec_valid[k] && (set_of(exec_line[k]) == fs)) held[exec_way[k]] = 1'b1;
      for (int w = 0; w < Ways; w++) begin
        if (any_valid[k] && (set_of(any_line[k]) == fs) && (m.tag[fs][w] == tag_of(any_line[k])))
          held[w] = 1'b1;
      end
    end
    // the F2 line that is being written takes that write's way
    fl_same = m.pend_v && (m.pend_s == fs) && (m.pend_t == ft);
    fw = !fill_valid ? -1 : (fl_same ? m.pend_w : m.victim(fs, held));
    begin
      bit none[Ways];
      foreach (none[w]) none[w] = 1'b0;
      if (fill_valid && !fl_same && (fw != m.victim(fs, none))) held_moved++;
    end
    if ((inv_valid && inv_line == fill_line) || clear) fw = -1;
    hw = clear ? -1 : m.lookup(set_of(lookup_line), tag_of(lookup_line));
    check("lookup_hit", 64'(lookup_hit), 64'(lookup_valid && hw >= 0));
    // next line: the next set with the same tag, never from the last set; no forwarding
    nl = lookup_line + 1'b1;
    nw = -1;
    if (!clear) nw = m.lookup(set_of(nl), tag_of(nl));
    check("lookup_next_hit", 64'(lookup_next_hit), 64'(lookup_valid && lookup_next && nw >= 0));
    check("f2_next_hit", 64'(f2_next_hit), 64'(f2_nx_reg_m));
    if (f2_nx_reg_m) check("f2_next_way", 64'(f2_next_way), 64'(f2_nx_way_reg_m));
    if (f2_next_hit_m) begin
      check("f2_next_data", 64'(f2_next_data), 64'(m.data[f2_next_set_m][f2_next_way_m]));
    end
    check("f2_hit", 64'(f2_hit), 64'(f2_hit_m));
    if (f2_hit_m) begin
      check("f2_way", 64'(f2_way), 64'(f2_way_m));
      check("f2_data", 64'(f2_data), 64'(m.data[f2_set_m][f2_way_m]));
    end
    if (fill_valid) begin
      check("fill_done", 64'(fill_done), 64'(fw >= 0));
      if (fw >= 0) check("fill_way", 64'(fill_way), 64'(fw));
    end
    check("dbg_valid", 64'(dbg_valid), 64'(m.valid[dbg_set][dbg_way]));
    if (m.valid[dbg_set][dbg_way]) begin
      check("dbg_lock", 64'(dbg_lock), 64'(m.lock[dbg_set][dbg_way]));
      check("dbg_exec", 64'(dbg_exec), 64'(m.exec[dbg_set][dbg_way]));
      check("dbg_tag", 64'(dbg_tag), 64'(m.tag[dbg_set][dbg_way]));
      check("dbg_data", 64'(dbg_data), 64'(m.data[dbg_set][dbg_way]));
    end
    // end of cycle
    for (int k = 0; k < 2; k++) begin
      ev[k] = exec_valid[k];
      es[k] = set_of(exec_line[k]);
      et[k] = tag_of(exec_line[k]);
      ew[k] = 32'(exec_way[k]);
    end
    // A line that was not looked up (outside the ITCM in the front end) is never filled.
    if (advance) begin
      f2_valid_m = lookup_valid;
      f2_hit_m   = lookup_valid && hw >= 0;
      f2_set_m   = set_of(lookup_line);
      f2_way_m   = (hw >= 0) ? hw : 0;
      f2_line_m  = lookup_line;
      f2_next_hit_m = lookup_valid && lookup_next && nw >= 0;
      f2_next_set_m = set_of(nl);
      f2_next_way_m = (nw >= 0) ? nw : 0;
      f2_hit_reg_m    = f2_hit_m;
      f2_set_reg_m    = f2_set_m;
      f2_way_reg_m    = f2_way_m;
      f2_nx_reg_m     = f2_next_hit_m;
      f2_nx_set_reg_m = f2_next_set_m;
      f2_nx_way_reg_m = f2_next_way_m;
    end else begin
      f2_valid_m = 1'b0;
      f2_next_hit_m = 1'b0;
    end
    // marks by address, on the state before this cycle's updates
    for (int k = 0; k < 2; k++) begin
      int unsigned s;
      s = set_of(any_line[k]);
      for (int w = 0; w < Ways; w++) begin
        if (any_valid[k] && m.valid[s][w] && (m.tag[s][w] == tag_of(any_line[k]))) begin
          m.exec[s][w] = 1'b1;
          if (lock_on_fill) m.lock[s][w] = 1'b1;
        end
      end
    end
    // marks of the line being written (by address, or by the way of the write) and of the line
    // chosen now (by address) go into their writes
    fill_marked = 1'b0;
    wr_marked   = 1'b0;
    for (int k = 0; k < 2; k++) begin
      fill_marked |= any_valid[k] && (any_line[k] == fill_line);
      wr_marked |= m.pend_v && any_valid[k] && (set_of(
          any_line[k]
      ) == m.pend_s) && (tag_of(
          any_line[k]
      ) == m.pend_t);
      wr_marked |= m.pend_v && ev[k] && (es[k] == m.pend_s) && (et[k] == m.pend_t) &&
                   (ew[k] == m.pend_w);
    end
    m.update(ev, es, et, ew, fl_same ? -1 : fw, fs, ft, fill_data, fill_marked, wr_marked,
             lock_on_fill, unlock_all, inv_valid, set_of(inv_line), tag_of(inv_line));
    if (clear) m.clear();
  endtask

  // Inputs of a cycle with no lookup, fill, mark or state change.
  task automatic idle_inputs();
    lookup_valid = 1'b0;
    lookup_next  = 1'b0;
    advance      = 1'b0;
    fill_valid   = 1'b0;
    unlock_all   = 1'b0;
    clear        = 1'b0;
    inv_valid    = 1'b0;
    for (int k = 0; k < 2; k++) exec_valid[k] = 1'b0;
    for (int k = 0; k < 2; k++) any_valid[k] = 1'b0;
  endtask

  // Every entry through the debug port, as a string (one dump compares the whole state).
  task automatic dump(output string s);
    bit ev0 [2];
    int unsigned z [2];
    bit [TagW-1:0] zt [2];
    s = "";
    // one idle cycle first: the write in progress lands
    @(negedge clk);
    idle_inputs();
    for (int k = 0; k < 2; k++) begin
      ev0[k] = 1'b0;
      z[k]   = 0;
      zt[k]  = '0;
    end
    m.update(ev0, z, zt, z, -1, 0, '0, '0, 1'b0, 1'b0, lock_on_fill, 1'b0, 1'b0, 0, '0);
    for (int st = 0; st < Sets; st++) begin
      for (int w = 0; w < Ways; w++) begin
        @(negedge clk);
        idle_inputs();
        dbg_set = SetW'(st);
        dbg_way = WayW'(w);
        #1;
        s = {
          s,
          $sformatf(
              "%0b%0b%0b:%0h:%0h ",
              dbg_valid,
              dbg_lock,
              dbg_exec,
              dbg_valid ? dbg_tag : '0,
              dbg_valid ? dbg_data : '0
          )
        };
      end
    end
    f2_valid_m = 1'b0;
  endtask

  initial begin
    int unsigned cycles;
    string       state_before;
    string       state_after;
    if (CfgSel > 1) $fatal(1, "od_loop_buffer_tb: CfgSel must be 0 or 1");
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    m = new();
    m.reset();
    checks = 0;
    mismatches = 0;
    f2_valid_m = 1'b0;
    f2_hit_m = 1'b0;
    f2_next_hit_m = 1'b0;
    f2_hit_reg_m = 1'b0;
    f2_nx_reg_m = 1'b0;
    lookup_next = 1'b0;
    lookup_valid = 1'b0;
    advance = 1'b0;
    fill_valid = 1'b0;
    lock_on_fill = 1'b0;
    unlock_all = 1'b0;
    clear = 1'b0;
    inv_valid = 1'b0;
    for (int k = 0; k < 2; k++) exec_valid[k] = 1'b0;
    for (int k = 0; k < 2; k++) any_valid[k] = 1'b0;
    for (int k = 0; k < 2; k++) held_valid[k] = 1'b0;
    held_moved = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    // random traffic
    repeat (cycles) cycle(1'b0);
    // reset under traffic
    @(negedge clk);
    rst_n = 1'b0;
    lookup_valid = 1'b0;
    advance = 1'b0;
    fill_valid = 1'b0;
    unlock_all = 1'b0;
    clear = 1'b0;
    inv_valid = 1'b0;
    for (int k = 0; k < 2; k++) exec_valid[k] = 1'b0;
    for (int k = 0; k < 2; k++) any_valid[k] = 1'b0;
    m.reset();
    f2_valid_m = 1'b0;
    f2_hit_m = 1'b0;
    f2_next_hit_m = 1'b0;
    f2_hit_reg_m = 1'b0;
    f2_nx_reg_m = 1'b0;
    lookup_next = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (cycles) cycle(1'b0);
    // debug reads change no state
    dump(state_before);
    repeat (cycles / 4) cycle(1'b1);
    dump(state_after);
    checks++;
    if (state_before != state_after) begin
      mismatches++;
      $display("MISMATCH: loop-buffer state changed by debug reads");
    end
    repeat (cycles / 4) cycle(1'b0);
    $display("loop_buffer: %0d fills with a victim moved by a held way", held_moved);
    checks++;
    if (held_moved == 0) begin
      mismatches++;
      $display("MISMATCH: no fill met a held way");
    end
    $display("loop_buffer: %0d checks, %0d mismatches", checks, mismatches);
    if (mismatches != 0) $fatal(1, "FAIL: %0d mismatches", mismatches);
    if (checks < MinChecks) $fatal(1, "FAIL: only %0d checks", checks);
    $display("PASS");
    $finish;
  end

endmodule
