// od_align_stream_gen: random instruction stream cut into fetch lines, in the order od_fetch
// would fetch them. Each line is laid out from its first valid halfword: a 16-bit instruction
// (bits [1:0] != 2'b11) or a 32-bit one, which may straddle into the next sequential line.
// A predicted-taken instruction cuts the line at its last halfword; the next line is the
// target line (a straddling taken branch is marked in the line of its upper half). A mark may
// instead fall on the first half of a 32-bit instruction (a stale BTB entry or a loop end
// inside the instruction), which cuts that instruction. A mark is a loop end or a BTB
// prediction at random. A faulting line has zero data and no prediction. Halfwords outside the
// valid range hold random data.
class od_align_stream_gen;
  // knobs, in percent
  int unsigned pct_16;          // a new instruction is 16-bit
  int unsigned pct_taken;       // a line ends in a predicted-taken instruction
  int unsigned pct_fault;       // a line faults
  int unsigned pct_target_hw3;  // a taken target is at halfword 3 (else uniform)
  int unsigned pct_cut;         // a mark falls on the first half of a 32-bit instruction
  logic [31:0] pc;              // pc of the next line's first valid halfword
  bit          pending_upper;   // the previous line ended with the lower half of a 32-bit one
  int unsigned next_id;
  int unsigned made_lines;

  function new();
    pct_16 = 50;
    pct_taken = 10;
    pct_fault = 3;
    pct_target_hw3 = 10;
    pct_cut = 10;
    next_id = 0;
    made_lines = 0;
    restart(32'h8000_0000);
  endfunction

  // The next line starts at new_pc (a redirect or a reset): no instruction is pending.
  function void restart(logic [31:0] new_pc);
    pc = {new_pc[31:1], 1'b0};
    pending_upper = 1'b0;
  endfunction

  function logic [31:0] random_pc();
    logic [31:0] p;
    // mostly within one 64 KB region, sometimes anywhere in the address space
    if ($urandom_range(3) == 0) begin
      p = $urandom() & 32'hffff_fffe;
    end else begin
      p = 32'h8000_0000 | ($urandom() & 32'h0000_fffe);
    end
    if ($urandom_range(99) < pct_target_hw3) begin
      p[2:1] = 2'd3;
    end
    return p;
  endfunction

  function logic [15:0] random_hw16();
    logic [15:0] h;
    h = 16'($urandom());
    if (h[1:0] == 2'b11) begin
      h[1:0] = 2'($urandom_range(2));
    end
    return h;
  endfunction

  function logic [15:0] random_hw32_lo();
    logic [15:0] h;
    h = 16'($urandom());
    h[1:0] = 2'b11;
    return h;
  endfunction

  function od_align_line next_line();
    od_align_line l;
    int unsigned  h;
    int unsigned  starts[$];
    int unsigned  ends[$];
    int unsigned  lows[$];      // first halfwords of the 32-bit instructions of the line
    int unsigned  pick;
    bit           straddle;
    l = new();
    l.id = next_id;
    next_id++;
    made_lines++;
    l.pc = pc;
    l.fault = ($urandom_range(99) < pct_fault);
    l.data = {$urandom(), $urandom()};
    l.taken = 1'b0;
    l.loop = 1'b0;
    l.target = '0;
    l.last = 2'd3;
    if (pending_upper && (pc[2:1] != 2'd0)) begin
      $fatal(1, "stream generator: straddle pending at a line that does not start at 0");
    end
    if (l.fault) begin
      l.data = '0;
    end
    h = 32'(pc[2:1]);
    straddle = 1'b0;
    if (pending_upper) begin
      // upper half of the 32-bit instruction begun in the previous line: any value; as a
      // taken branch it is marked here
      starts.push_back(0);
      ends.push_back(0);
      h = 1;
    end
    while (h < 4) begin
      if (l.fault) begin
        starts.push_back(h);
        ends.push_back(h);
        h++;
      end else if ($urandom_range(99) < pct_16) begin
        l.data[16*h+:16] = random_hw16();
        starts.push_back(h);
        ends.push_back(h);
        h++;
      end else begin
        l.data[16*h+:16] = random_hw32_lo();
        lows.push_back(h);
        if (h == 3) begin
          straddle = 1'b1;
        end else begin
          starts.push_back(h);
          ends.push_back(h + 1);
        end
        h += 2;
      end
    end
    if (!l.fault && (lows.size() > 0) && ($urandom_range(99) < pct_cut)) begin
      // a mark on the first half of a 32-bit instruction
      starts.delete();
      ends.delete();
      pick = $urandom_range(lows.size() - 1);
      starts.push_back(lows[pick]);
      ends.push_back(lows[pick]);
    end else if ((starts.size() > 0) && ($urandom_range(99) >= pct_taken)) begin
      starts.delete();
    end
    if (!l.fault && (starts.size() > 0)) begin
      pick = $urandom_range(starts.size() - 1);
      l.taken = 1'b1;
      l.loop = 1'($urandom());
      l.last = 2'(ends[pick]);
      l.target = random_pc();
      // the discarded halfwords after the taken instruction: random, any length
      for (int unsigned k = ends[pick] + 1; k < 4; k++) begin
        l.data[16*k+:16] = 16'($urandom());
      end
      straddle = 1'b0;
      pc = l.target;
    end else begin
      pc = {pc[31:3] + 29'd1, 3'b000};
    end
    pending_upper = straddle;
    l.straddles = straddle;
    return l;
  endfunction
endclass
