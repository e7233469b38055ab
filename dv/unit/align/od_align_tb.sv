// od_align_tb: unit testbench of the align unit (od_align), self-checking in every cycle
// against the transaction-level model od_align_model (see od_align_scoreboard).
//
// Phases: reset from random state; throughput at one line per cycle and issue_count 2 with
// 32-bit instructions from halfword 0, 1 and 3 (every instruction after the first straddles;
// the first in D three cycles after the redirect, from halfword 3 with the next line's
// halfword 0), 16-bit only and a 16/32-bit mix (each then exactly two instructions per
// cycle); random traffic in epochs of changing mix (16/32-bit, predicted-taken cuts and
// targets at any halfword, faulting lines, second entries of halfword 0 or whole with a mark,
// fetch stalls, issue counts, redirects at any time, more often while the queue is full or a
// straddling instruction is half present) with a reset under traffic half-way; executed marks
// of the loop buffer (rounds from an empty buffer: fetched lines are offered for fills, then
// every entry is read through the debug port and its executed bit compared with whether an
// instruction of that line issued); drain.
// Inputs change at the falling edge of clk; issue_count is chosen 1 ns later from the valid
// outputs, and outputs are checked 2 ns after the falling edge.
// Plusargs: +seed=n or +SEED=n (default 1), +CYCLES=n random cycles (default 200000),
// +TRACE (one line per cycle).
// Parameter CfgSel: 0 npu-control, 1 sensor-hub. Prints
// "align: N instructions checked, M mismatches" and fails on a mismatch or too few checks.
`timescale 1ns / 1ps
module od_align_tb
  import od_pkg::*;
  import od_align_tb_pkg::*;
#(
  parameter int unsigned CfgSel = 0
);
  localparam od_cfg_t Cfg = (CfgSel == 0) ? OD_CFG_NPU_CONTROL : OD_CFG_SENSOR_HUB;
  localparam int unsigned Lines = Cfg.fq_lines;
  localparam int unsigned FqCntW = od_clog2(Lines + 1);
  localparam int unsigned LbWayW = od_clog2(Cfg.lb_ways);
  localparam int unsigned LbSetW = od_clog2(Cfg.lb_lines / Cfg.lb_ways);
  localparam int unsigned LbTagW = 32 - $clog2(FETCH_BYTES) - LbSetW;
  localparam int unsigned ThroughputCycles = 256;
  localparam int unsigned EpochCycles = 2000;

  logic              clk;
  logic              rst_n;
  logic [FqCntW-1:0] fq_count;
  od_fetch_instr_t   instr [NUM_SLOTS];
  // loop buffer: no lookups; outside the executed-mark rounds no fills, and lock control,
  // invalidation and debug reads at random, which must not change the instruction stream
  logic              lb_lookup_valid;
  logic [31:3]       lb_lookup_line;
  logic              lb_advance;
  logic              lb_hit;
  logic [63:0]       lb_data;
  logic              lb_next_lookup;
  logic              lb_next_hit;
  logic [63:0]       lb_next_data;
  logic              line_itcm;
  logic              line_in_loop;
  logic              lb_lock_on_fill;
  logic              lb_unlock_all;
  logic              lb_inv_valid;
  logic [31:3]       lb_inv_line;
  logic [LbSetW-1:0] dbg_lb_set;
  logic [LbWayW-1:0] dbg_lb_way;
  logic              dbg_lb_valid;
  logic              dbg_lb_lock;
  logic              dbg_lb_exec;
  logic [LbTagW-1:0] dbg_lb_tag;
  logic [63:0]       dbg_lb_data;

  od_align_if vif ();

  od_align #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .redirect_i       (vif.redirect),
    .line_valid_i     (vif.line_valid),
    .line_pc_i        (vif.line_pc),
    .line_data_i      (vif.line_data),
    .line_fault_i     (vif.line_fault),
    .line_taken_i     (vif.line_taken),
    .line_loop_i      (vif.line_loop),
    .line_last_i      (vif.line_last),
    .line_target_i    (vif.line_target),
    .line_next_valid_i(vif.line_next_valid),
    .line_next_data_i (vif.line_next_data),
    .line_next_fault_i(vif.line_next_fault),
    .line_next_last_i (vif.line_next_last),
    .line_next_taken_i(vif.line_next_taken),
    .line_next_loop_i (vif.line_next_loop),
    .line_next_target_i(vif.line_next_target),
    .fq_count_o       (fq_count),
    .lb_lookup_valid_i(lb_lookup_valid),
    .lb_lookup_line_i (lb_lookup_line),
    .lb_advance_i     (lb_advance),
    .lb_hit_o         (lb_hit),
    .lb_data_o        (lb_data),
    .lb_next_lookup_i (lb_next_lookup),
    .lb_next_line_i   (lb_lookup_line + 1'b1),
    .lb_next_hit_o    (lb_next_hit),
    .lb_next_data_o   (lb_next_data),
    .line_itcm_i      (line_itcm),
    .line_in_loop_i   (line_in_loop),
    .lb_lock_on_fill_i(lb_lock_on_fill),
    .lb_unlock_all_i  (lb_unlock_all),
    .lb_inv_valid_i   (lb_inv_valid),
    .lb_inv_line_i    (lb_inv_line),
    .dbg_lb_set_i     (dbg_lb_set),
    .dbg_lb_way_i     (dbg_lb_way),
    .dbg_lb_valid_o   (dbg_lb_valid),
    .dbg_lb_lock_o    (dbg_lb_lock),
    .dbg_lb_exec_o    (dbg_lb_exec),
    .dbg_lb_tag_o     (dbg_lb_tag),
    .dbg_lb_data_o    (dbg_lb_data),
    .instr_o          (instr),
    .issue_count_i    (vif.issue_count)
  );

  assign vif.fq_count = 8'(fq_count);
  assign vif.instr[0] = instr[0];
  assign vif.instr[1] = instr[1];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  od_align_stream_gen     gen;
  od_align_fetch_driver   drv;
  od_align_issue_consumer cons;
  od_align_flush_gen      flush;
  od_align_scoreboard     sb;

  bit          force_redirect;
  logic [31:0] force_pc;
  int unsigned meas_consumed;
  int unsigned meas_full;
  int unsigned tput_errors;
  int unsigned redirects;
  int unsigned last_nvalid;
  bit          trace;
  bit          rd_q;           // a redirect in the previous cycle: this is its flush cycle
  // executed-mark rounds
  bit          exec_phase;     // lines are offered to the loop buffer for fills
  bit          exec_fill_on;   // ... from a few cycles after the clearing redirect
  bit          force_fence;    // the forced redirect is a FENCE.I (empties the loop buffer)
  logic [31:0] exec_region;    // next unused 64 KB region for a redirect target
  bit          exec_cand [bit [28:0]];  // lines offered for a fill (each line once)
  int unsigned exec_set_cnt [int unsigned];
  int unsigned exec_checked;
  int unsigned exec_marked;
  int unsigned exec_errors;

  function automatic void drive_loop_buffer();
    lb_lookup_valid = 1'b0;
    lb_lookup_line = 29'($urandom());
    lb_advance = 1'b0;
    lb_next_lookup = 1'($urandom());
    line_itcm = 1'b0;
    line_in_loop = 1'b0;
    lb_lock_on_fill = ($urandom_range(99) == 0);
    lb_unlock_all = ($urandom_range(99) == 0);
    lb_inv_valid = ($urandom_range(19) == 0);
    lb_inv_line = 29'($urandom());
    dbg_lb_set = LbSetW'($urandom());
    dbg_lb_way = LbWayW'($urandom());
    if (exec_phase) begin
      lb_lock_on_fill = 1'b0;
      lb_unlock_all = 1'b0;
      lb_inv_valid = 1'b0;
      line_in_loop = 1'b1;
    end
  endfunction

  // Executed-mark rounds: the line presented this cycle is offered for a fill when its set
  // has a free way left, so every offered line is filled and none is replaced.
  function automatic void offer_fill();
    bit [28:0]   line;
    int unsigned set;
    line_itcm = 1'b0;
    if (!exec_phase || !exec_fill_on || (drv.presented == null)) begin
      return;
    end
    line = drv.presented.pc[31:3];
    set = 32'(line) & (Cfg.lb_lines / Cfg.lb_ways - 1);
    if (!exec_set_cnt.exists(set)) begin
      exec_set_cnt[set] = 0;
    end
    if (!exec_cand.exists(line) && (exec_set_cnt[set] < Cfg.lb_ways)) begin
      exec_cand[line] = 1'b1;
      exec_set_cnt[set]++;
      line_itcm = 1'b1;
    end
  endfunction

  // One clock cycle: redirect, fetch line, issue count, check and model update.
  task automatic run_cycle();
    bit          rd;
    logic [31:0] rd_pc;
    int unsigned nvalid;
    int unsigned issue;
    @(negedge clk);
    if (force_redirect) begin
      rd = 1'b1;
      rd_pc = force_pc;
      force_redirect = 1'b0;
    end else begin
      flush.decide(sb.model.occupancy() >= Lines, sb.model.half_present(), rd, rd_pc);
      if (exec_phase && rd) begin
        // a target in a fresh region, so that no line is fetched twice in a round
        rd_pc = exec_region | (rd_pc & 32'h0000_0ffe);
        exec_region += 32'h0001_0000;
      end
    end
    if (rd) begin
      redirects++;
    end
    drv.step(rd, rd_pc, rd_q, sb.model.occupancy());
    vif.redirect.valid = rd;
    vif.redirect.pc = rd ? rd_pc : $urandom();
    vif.redirect.fence_i = rd && force_fence;
    force_fence = 1'b0;
    vif.issue_count = 2'd0;
    drive_loop_buffer();
    offer_fill();
    #1;
    nvalid = vif.instr[0].valid ? (vif.instr[1].valid ? 2 : 1) : 0;
    issue = cons.pick(nvalid);
    vif.issue_count = 2'(issue);
    #1;
    if (trace) begin
      $display(
          "cycle %0d: rd %0b fl %0b fq %0d line %s | i0 %0b %08h %08h | i1 %0b %08h %08h | %0d",
          sb.cycle, rd, rd_q, vif.fq_count, (drv.presented != null) ? drv.presented.sprint() : "-",
          vif.instr[0].valid, vif.instr[0].pc, vif.instr[0].instr, vif.instr[1].valid,
          vif.instr[1].pc, vif.instr[1].instr, issue);
    end
    sb.check_cycle(issue, rd_q, drv.presented, drv.presented_next);
    rd_q = rd;
    last_nvalid = nvalid;
    meas_consumed += issue;
    if (nvalid == 2) begin
      meas_full++;
    end
  endtask

  task automatic reset_cycles(int unsigned n);
    @(negedge clk);
    rst_n = 1'b0;
    drv.reset(gen.random_pc());
    vif.redirect = '0;
    rd_q = 1'b0;
    vif.issue_count = 2'd0;
    repeat (n) begin
      @(negedge clk);
      #2;
      sb.check_reset();
    end
    rst_n = 1'b1;
  endtask

  // Throughput: redirect to start_pc, one line per cycle, issue everything valid; from the
  // cycle the first line is in D on, exactly two instructions per cycle.
  task automatic throughput(string name, logic [31:0] start_pc, int unsigned pct_16);
    gen.pct_16 = pct_16;
    gen.pct_taken = 0;
    gen.pct_fault = 0;
    gen.pct_cut = 0;
    drv.pct_stall = 0;
    cons.pct_max = 100;
    cons.pct_none = 0;
    flush.permille = 0;
    flush.permille_full = 0;
    flush.permille_half = 0;
    drv.pct_next = 100;
    drv.pct_next_whole = 0;
    force_redirect = 1'b1;
    force_pc = start_pc;
    // redirect in t, line presented in t+2 (a halfword-3 line with the next line's halfword 0),
    // first instruction in D in t+3 at every offset; the first line may hold only one
    // complete instruction, and from halfword 3 the second one too (the next line comes from
    // its halfword 1), so the rate is measured from t+4 on, from t+5 after halfword 3
    repeat (3) run_cycle();
    meas_full = 0;
    run_cycle();
    if (last_nvalid == 0) begin
      tput_errors++;
      $display("MISMATCH throughput %s: no instruction in D three cycles after the redirect", name);
    end
    if (start_pc[2:1] == 2'd3) begin
      run_cycle();
    end
    drv.pct_next = 70;
    meas_consumed = 0;
    meas_full = 0;
    repeat (ThroughputCycles) run_cycle();
    $display("throughput %s: %0d instructions in %0d cycles, %0d cycles with two valid", name,
             meas_consumed, ThroughputCycles, meas_full);
    if (meas_consumed != 2 * ThroughputCycles) begin
      tput_errors++;
      $display("MISMATCH throughput %s: %0d instructions, expected %0d", name, meas_consumed,
               2 * ThroughputCycles);
    end
  endtask

  function automatic od_align_line make_line(logic [31:0] pc, logic [63:0] data, bit taken,
                                             bit [1:0] last, logic [31:0] target);
    od_align_line l;
    l = new();
    l.id = gen.next_id;
    gen.next_id++;
    l.pc = pc;
    l.data = data;
    l.fault = 1'b0;
    l.taken = taken;
    l.loop = 1'b0;
    l.last = last;
    l.target = target;
    l.straddles = (data[16*last+:2] == 2'b11) && !taken;
    return l;
  endfunction

  // Directed: instructions that span more lines than the head line and the next. The
  // scoreboard requires two valid instructions whenever the queue holds them.
  // Case 1: instr[0] is the predicted-taken last instruction of its line and instr[1] a 32-bit
  // instruction at halfword 3 of the target line, straddling into the line after it (three
  // lines). Case 2: instr[0] is a 32-bit predicted-taken branch that straddles two lines
  // (its line ends at halfword 0) and instr[1] a 32-bit instruction at halfword 3 of its
  // target line, straddling into the line after it (four lines).
  task automatic directed_wide_window();
    int unsigned  reach3_before;
    int unsigned  reach4_before;
    drv.pct_stall = 0;
    flush.permille = 0;
    flush.permille_full = 0;
    flush.permille_half = 0;
    reach3_before = sb.reach[3];
    reach4_before = sb.reach[4];
    force_redirect = 1'b1;
    force_pc = 32'h8000_6000;
    // line A: four 16-bit instructions, the last predicted taken to 0x8000_7006
    drv.script.push_back(make_line(32'h8000_6000, 64'h0005_0004_0001_0000, 1'b1, 2'd3, 32'h8000_7006
                         ));
    // line B: halfword 3 is the lower half of a 32-bit instruction (halfwords 0..2 not valid)
    drv.script.push_back(make_line(32'h8000_7006, 64'h0073_ffff_ffff_ffff, 1'b0, 2'd3, '0));
    // line C: its upper half, then three 16-bit instructions
    drv.script.push_back(make_line(32'h8000_7008, 64'h0009_0008_0004_1234, 1'b0, 2'd3, '0));
    // redirect t; A in D t+3 (take 2), t+4 (take 1), B in t+5 (take 0), C in t+6 (take 2)
    cons.script = '{0, 0, 0, 2, 1, 0, 2, 2, 2, 2, 2};
    run_cycle();
    gen.restart(32'h8000_7010);
    repeat (11) run_cycle();
    force_redirect = 1'b1;
    force_pc = 32'h8000_6800;
    // line D: three 16-bit instructions and the lower half of a 32-bit branch
    drv.script.push_back(make_line(32'h8000_6800, 64'h0063_0004_0001_0000, 1'b0, 2'd3, '0));
    // line E: the branch's upper half, predicted taken to 0x8000_7806 (halfwords 1..3 not
    // valid)
    drv.script.push_back(make_line(32'h8000_6808, 64'hffff_ffff_ffff_1234, 1'b1, 2'd0, 32'h8000_7806
                         ));
    // line F: halfword 3 is the lower half of a 32-bit instruction
    drv.script.push_back(make_line(32'h8000_7806, 64'h0073_ffff_ffff_ffff, 1'b0, 2'd3, '0));
    // line G: its upper half, then three 16-bit instructions
    drv.script.push_back(make_line(32'h8000_7808, 64'h0009_0008_0004_5678, 1'b0, 2'd3, '0));
    // hold until the four lines are queued, then the first three instructions of D, then the
    // branch and the instruction at F and G together
    cons.script = '{0, 0, 0, 0, 0, 0, 2, 1, 2, 2, 2, 2, 2};
    run_cycle();
    gen.restart(32'h8000_7810);
    repeat (13) run_cycle();
    $display("directed wide window: %0d cycle(s) reaching a third line, %0d a fourth",
             sb.reach[3] - reach3_before, sb.reach[4] - reach4_before);
    if ((sb.reach[3] == reach3_before) || (sb.reach[4] == reach4_before)) begin
      sb.mismatch("directed wide window: the third or the fourth queue line was never reached");
    end
  endtask

  // Drain: no more fetch, no redirect, issue everything.
  task automatic drain_queue();
    int unsigned n;
    drv.enable = 1'b0;
    flush.permille = 0;
    flush.permille_full = 0;
    flush.permille_half = 0;
    cons.pct_max = 100;
    cons.pct_none = 0;
    n = 0;
    while ((sb.model.complete() != 0) && (n < 64)) begin
      run_cycle();
      n++;
    end
    repeat (4) run_cycle();
  endtask

  // One executed-mark round: a FENCE.I redirect empties the buffer; random traffic with lines
  // offered for fills until the buffer is full or the round ends; no more fills, drain; then
  // every entry is read through the debug port. A valid entry must be an offered line, every
  // offered line must be held, and its executed bit must say whether an instruction with a
  // halfword in the line issued.
  task automatic exec_round(int unsigned cycles);
    int unsigned n;
    int unsigned valid_seen;
    bit [28:0]   line;
    exec_cand.delete();
    exec_set_cnt.delete();
    sb.consumed_line.delete();
    exec_phase = 1'b1;
    exec_fill_on = 1'b0;
    drv.enable = 1'b1;
    force_redirect = 1'b1;
    force_fence = 1'b1;
    force_pc = exec_region | 32'(($urandom() & 32'h3ff) << 1);
    exec_region += 32'h0001_0000;
    repeat (3) run_cycle();
    exec_fill_on = 1'b1;
    n = 0;
    while ((n < cycles) && (exec_cand.size() < Cfg.lb_lines)) begin
      run_cycle();
      n++;
    end
    exec_fill_on = 1'b0;
    drain_queue();
    exec_phase = 1'b0;
    valid_seen = 0;
    for (int unsigned st = 0; st < Cfg.lb_lines / Cfg.lb_ways; st++) begin
      for (int unsigned w = 0; w < Cfg.lb_ways; w++) begin
        @(negedge clk);
        dbg_lb_set = LbSetW'(st);
        dbg_lb_way = LbWayW'(w);
        #1;
        if (!dbg_lb_valid) begin
          continue;
        end
        valid_seen++;
        line = 29'({dbg_lb_tag, LbSetW'(st)});
        exec_checked++;
        if (!exec_cand.exists(line)) begin
          exec_errors++;
          $display("MISMATCH executed marks: set %0d way %0d holds line %08h, never offered", st,
                   w, {line, 3'b000});
        end else if (dbg_lb_exec !== sb.consumed_line.exists(line)) begin
          exec_errors++;
          $display("MISMATCH executed marks: line %08h executed %0b, expected %0b", {line, 3'b000},
                   dbg_lb_exec, sb.consumed_line.exists(line));
        end
        if (dbg_lb_exec === 1'b1) begin
          exec_marked++;
        end
        if (dbg_lb_lock !== 1'b0) begin
          exec_errors++;
          $display("MISMATCH executed marks: line %08h locked with lock-on-fill off", {line, 3'b000
                   });
        end
      end
    end
    if (valid_seen != exec_cand.size()) begin
      exec_errors++;
      $display("MISMATCH executed marks: %0d lines held, %0d offered", valid_seen,
               exec_cand.size());
    end
  endtask

  function automatic int unsigned pick_of(int unsigned a, int unsigned b, int unsigned c,
                                          int unsigned d);
    int unsigned r;
    r = $urandom_range(3);
    case (r)
      0: return a;
      1: return b;
      2: return c;
      default: return d;
    endcase
  endfunction

  // New stimulus mix for an epoch of random traffic.
  function automatic void new_epoch();
    int unsigned c;
    gen.pct_16 = pick_of(0, 30, 60, 100);
    gen.pct_taken = pick_of(0, 10, 30, 70);
    gen.pct_fault = pick_of(0, 2, 5, 20);
    gen.pct_target_hw3 = pick_of(0, 10, 30, 60);
    gen.pct_cut = pick_of(0, 5, 20, 50);
    drv.pct_stall = pick_of(0, 5, 20, 50);
    drv.pct_next_whole = pick_of(0, 30, 60, 100);
    c = $urandom_range(3);
    cons.pct_max = (c == 0) ? 100 : (c == 1) ? 60 : (c == 2) ? 30 : 5;
    cons.pct_none = (c == 0) ? 0 : (c == 1) ? 15 : (c == 2) ? 40 : 80;
    flush.permille = pick_of(0, 3, 10, 30);
    flush.permille_full = pick_of(0, 30, 100, 300);
    flush.permille_half = pick_of(0, 30, 100, 300);
  endfunction

  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned min_checked;
    bit          fail;
    if (!$value$plusargs("seed=%d", seed) && !$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("CYCLES=%d", cycles)) begin
      cycles = 200000;
    end
    void'($urandom(seed));
    gen = new();
    drv = new(vif, gen, Lines);
    cons = new();
    flush = new(gen);
    sb = new(vif, Lines);
    trace = $test$plusargs("TRACE");
    last_nvalid = 0;
    rd_q = 1'b0;
    exec_phase = 1'b0;
    exec_fill_on = 1'b0;
    force_fence = 1'b0;
    exec_checked = 0;
    exec_marked = 0;
    exec_errors = 0;
    force_redirect = 1'b0;
    force_pc = '0;
    tput_errors = 0;
    redirects = 0;
    meas_consumed = 0;
    meas_full = 0;
    $display("od_align_tb: config %s, seed %0d, %0d random cycles, %0d queue lines",
             (CfgSel == 0) ? "npu-control" : "sensor-hub", seed, cycles, Lines);
    rst_n = 1'b1;
    drv.idle_outputs();
    drive_loop_buffer();
    vif.redirect = '0;
    vif.issue_count = 2'd0;
    #1;
    rst_n = 1'b0;
    reset_cycles(3);

    throughput("32-bit aligned", 32'h8000_1000, 0);
    throughput("32-bit from halfword 1", 32'h8000_2002, 0);
    throughput("32-bit from halfword 3", 32'h8000_3006, 0);
    throughput("16-bit", 32'h8000_4000, 100);
    throughput("16/32-bit mix", 32'h8000_5004, 50);
    directed_wide_window();

    // executed marks of the loop buffer
    exec_region = 32'h4000_0000;
    for (int unsigned r = 0; r < 24; r++) begin
      new_epoch();
      gen.pct_taken = 0;
      gen.pct_cut = 0;
      gen.pct_fault = 0;
      exec_round(400);
    end
    $display("executed marks: %0d entries checked, %0d marked", exec_checked, exec_marked);
    if ((exec_checked < 8 * Cfg.lb_lines) || (exec_marked == 0) || (exec_marked == exec_checked))
    begin
      exec_errors++;
      $display("MISMATCH executed marks: too few entries or no variety checked");
    end
    drv.enable = 1'b1;

    for (int unsigned c = 0; c < cycles; c++) begin
      if ((c % EpochCycles) == 0) begin
        new_epoch();
      end
      if (c == cycles / 2) begin
        reset_cycles(2);
      end
      run_cycle();
    end

    drain_queue();
    if (sb.model.complete() != 0) begin
      sb.mismatch($sformatf("%0d instructions left after the drain", sb.model.complete()));
    end

    min_checked = cycles / 5;
    $display("lines %0d, redirects %0d, flushed instructions %0d", gen.made_lines, redirects,
             sb.flushed);
    $display("cycles whose instructions end in queue line 1, 2, 3, 4: %0d %0d %0d %0d",
             sb.reach[1], sb.reach[2], sb.reach[3], sb.reach[4]);
    $display("align: %0d instructions checked, %0d mismatches", sb.checked,
             sb.mismatches + tput_errors + drv.flow_errors + exec_errors);
    $display("second entries (next line): %0d, of them %0d whole lines", drv.next_count,
             drv.next_whole_count);
    fail = (sb.mismatches != 0) || (tput_errors != 0) || (drv.flow_errors != 0) ||
           (exec_errors != 0) || (drv.next_whole_count == 0) ||
           (drv.next_count == drv.next_whole_count) || (sb.checked < min_checked);
    if ((drv.next_whole_count == 0) || (drv.next_count == drv.next_whole_count)) begin
      $display("FAIL: no line was presented with the next line's halfword 0, or none whole");
    end
    if (drv.flow_errors != 0) begin
      $display("MISMATCH: %0d lines presented to a full queue", drv.flow_errors);
    end
    if (sb.checked < min_checked) begin
      $display("FAIL: fewer than %0d instructions checked", min_checked);
    end
    if (fail) begin
      $fatal(1, "align: FAILED");
    end
    $display("align: PASSED");
    $finish;
  end
endmodule
