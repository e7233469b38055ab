// od_align_scoreboard: checks the align unit against od_align_model in every cycle.
// - fq_count equals the number of queue entries in use.
// - instr[1].valid implies instr[0].valid.
// - The valid count is exactly the number of complete instructions the whole queue holds, up
//   to two (no bubble), however many lines they span. Cycles whose instructions reach past
//   the line after the head are counted by the line they reach (reach[3], reach[4]).
// - Every valid slot shows the model's instruction at its position: pc, cut, fetch_fault,
//   pred_taken and pred_target (zero unless pred_taken), and instr and compressed unless cut
//   (a cut instruction's bits are not used).
// - Consumed instructions leave the model in order, so a lost or duplicated instruction shows
//   as a mismatch of the next one. The lines they came from are recorded (consumed_line) for
//   the testbench's check of the loop buffer's executed marks.
class od_align_scoreboard;
  virtual od_align_if  vif;
  od_align_model       model;
  od_align_coverage    cov;
  int unsigned         lines;
  longint unsigned     cycle;
  int unsigned         checked;        // consumed instructions compared with the model
  int unsigned         compared;       // slot presentations compared with the model
  int unsigned         mismatches;
  int unsigned         reach [5];      // cycles whose presented instructions end in line n
  int unsigned         flushed;        // instructions dropped by redirects
  int unsigned         max_print;
  bit                  consumed_line [bit [28:0]];  // lines with a consumed halfword

  function new(virtual od_align_if vif_i, int unsigned lines_i);
    vif = vif_i;
    lines = lines_i;
    model = new();
    cov = new();
    cycle = 0;
    checked = 0;
    compared = 0;
    mismatches = 0;
    foreach (reach[i]) reach[i] = 0;
    flushed = 0;
    max_print = 20;
  endfunction

  function void mismatch(string what);
    mismatches++;
    if (mismatches <= max_print) begin
      $display("MISMATCH cycle %0d: %s", cycle, what);
    end
  endfunction

  function string fmt_exp(od_align_model::instr_t e);
    return $sformatf(
        "pc %08h instr %08h c %0b ff %0b pt %0b tgt %08h cut %0d",
        e.pc,
        e.instr,
        e.compressed,
        e.fetch_fault,
        e.pred_taken,
        e.pred_target,
        e.cut
    );
  endfunction

  function string fmt_dut(od_fetch_instr_t o);
    return $sformatf(
        "pc %08h instr %08h c %0b ff %0b pt %0b tgt %08h cut %0d",
        o.pc,
        o.instr,
        o.compressed,
        o.fetch_fault,
        o.pred_taken,
        o.pred_target,
        o.cut
    );
  endfunction

  // Queue line (1..4) in which the last expected instruction of this cycle ends.
  function int unsigned expected_reach(od_align_model::instr_q_t exp);
    int unsigned r;
    r = 0;
    foreach (exp[i]) begin
      if (exp[i].span > r) begin
        r = exp[i].span;
      end
    end
    return (r > 4) ? 4 : r;
  endfunction

  // During reset: nothing valid, queue empty.
  function void check_reset();
    if (vif.instr[0].valid !== 1'b0 || vif.instr[1].valid !== 1'b0) begin
      mismatch("instruction valid during reset");
    end
    if (vif.fq_count !== 8'd0) begin
      mismatch($sformatf("fq_count %0d during reset", vif.fq_count));
    end
    model.flush();
    cycle++;
  endfunction

  // One cycle: compare the outputs, then apply this cycle's consumption and line, or the flush
  // (redirect: the cycle after a redirect, in which nothing is valid and the queue empties).
  function void check_cycle(int unsigned issue, bit redirect, od_align_line pushed,
                            od_align_line pushed_next = null);
    od_align_model::instr_q_t exp;
    od_fetch_instr_t          o;
    int unsigned              nvalid;
    int unsigned              nexp;
    int unsigned              occ;
    int unsigned              taken;
    int unsigned              lines_reached;
    bit                       half;
    exp = model.parse(2);
    occ = model.occupancy();
    half = model.half_present();
    nexp = redirect ? 0 : exp.size();
    lines_reached = redirect ? 0 : expected_reach(exp);
    nvalid = 32'(vif.instr[0].valid) + 32'(vif.instr[1].valid);
    if (32'(vif.fq_count) != occ) begin
      mismatch($sformatf("fq_count %0d, expected %0d", vif.fq_count, occ));
    end
    if (vif.instr[1].valid && !vif.instr[0].valid) begin
      mismatch("instr[1] valid without instr[0]");
    end
    if (nvalid != nexp) begin
      mismatch($sformatf(
               "%0d valid instructions, expected %0d (queue: %0d lines, %0d hw)",
               nvalid,
               nexp,
               occ,
               model.hwq.size()
               ));
    end
    reach[lines_reached]++;
    for (int unsigned s = 0; s < 2; s++) begin
      o = vif.instr[s];
      if (!o.valid || (s >= exp.size())) begin
        continue;
      end
      compared++;
      if ((o.pc !== exp[s].pc) || (o.cut !== exp[s].cut) ||
          ((exp[s].cut == CUT_NONE) &&
           ((o.instr !== exp[s].instr) || (o.compressed !== exp[s].compressed))) ||
          (o.fetch_fault !== exp[s].fetch_fault) ||
          (o.pred_taken !== exp[s].pred_taken) || (o.pred_target !== exp[s].pred_target)) begin
        mismatch($sformatf("slot %0d: %s, expected %s", s, fmt_dut(o), fmt_exp(exp[s])));
      end
    end
    cov.cg_cycle.sample(2'(issue), {2'(nvalid), 2'(issue)}, 3'((occ > 7) ? 7 : occ), occ >= lines,
                        redirect, half, pushed != null, 3'(lines_reached));
    if (issue > nvalid) begin
      mismatch($sformatf("testbench issued %0d of %0d valid", issue, nvalid));
    end
    if (!redirect) begin
      for (int unsigned s = 0; (s < issue) && (s < exp.size()); s++) begin
        cov.cg_instr.sample(exp[s].pc[2:1], exp[s].compressed, exp[s].straddle, exp[s].pred_taken,
                            exp[s].fetch_fault, s[0], 2'(exp[s].cut));
      end
      for (int unsigned s = 0; (s < issue) && (s < exp.size()); s++) begin
        logic [31:0] upper;
        upper = exp[s].pc + 32'd2;
        consumed_line[exp[s].pc[31:3]] = 1'b1;
        if (exp[s].straddle) begin
          consumed_line[upper[31:3]] = 1'b1;
        end
      end
      taken = model.consume(issue);
      if (taken != issue) begin
        mismatch($sformatf("%0d consumed, the model holds only %0d", issue, taken));
      end
      checked += taken;
      if (pushed != null) begin
        model.push_line(pushed);
        cov.cg_line.sample({pushed.first(), pushed.last}, pushed.taken ? {1'b0, pushed.last} : 3'd4,
                           pushed.fault, pushed.straddles);
      end
      if ((pushed != null) && (pushed_next != null)) begin
        model.push_line(pushed_next);
      end
    end else begin
      flushed += model.complete();
      model.flush();
    end
    cycle++;
  endfunction
endclass
