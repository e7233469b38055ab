// od_align_fetch_driver: line source acting as od_fetch. F1 requests a line only when the
// registered fq_count plus the line in F2 leaves room for one more (the od_fetch flow
// control); the requested line is presented in the next cycle (F2). A predicted-taken line in
// F2 drops the sequential F1 request of its cycle (one fetch bubble). The redirect is
// registered at the boundary: a redirect in cycle t leaves the work of t alone (its F1 line is
// a wrong-path line); t+1 is the flush cycle, in which F1 fetches the redirect pc (whatever the
// queue holds) and the F2 line is presented or not at random (the align unit drops it); the
// target line is presented in t+2. Random grant stalls hold F1 for a cycle. Lines in script
// are fetched before the generator's (directed sequences). Second entry: with a presented
// line that starts at halfword 3 and is not taken, at random (pct_next), when the queue has
// room for two entries and F1 now fetches the sequential line from the generator, that line
// is presented as a second entry (presented_next): either its halfword 0 only, the line
// itself then fetched from halfword 1, as od_fetch does (not when the line ends at halfword
// 0), or, with pct_next_whole, the whole line with its own mark, F1 then fetching the line
// after it.
class od_align_fetch_driver;
  virtual od_align_if  vif;
  od_align_stream_gen  gen;
  int unsigned         lines;       // fetch-queue capacity
  int unsigned         pct_stall;   // F1 request not granted this cycle
  bit                  enable;      // fetch enabled
  od_align_line        f2_line;     // line in F2 (presented this cycle), or null
  od_align_line        presented;   // line presented this cycle, or null
  od_align_line        presented_next;  // second entry presented this cycle, or null
  int unsigned         pct_next;    // a halfword-3 line is presented with the next halfword 0
  int unsigned         pct_next_whole;  // ... as the whole line with its mark
  int unsigned         next_count;  // second entries presented
  int unsigned         next_whole_count;  // ... of them whole lines
  od_align_line        script[$];   // lines to fetch before the generator's
  int unsigned         flow_errors;

  function new(virtual od_align_if vif_i, od_align_stream_gen gen_i, int unsigned lines_i);
    vif = vif_i;
    gen = gen_i;
    lines = lines_i;
    pct_stall = 10;
    enable = 1'b1;
    f2_line = null;
    presented = null;
    presented_next = null;
    pct_next = 70;
    pct_next_whole = 0;
    next_count = 0;
    next_whole_count = 0;
    flow_errors = 0;
  endfunction

  function void idle_outputs();
    vif.line_valid = 1'b0;
    vif.line_pc = '0;
    vif.line_data = '0;
    vif.line_fault = 1'b0;
    vif.line_taken = 1'b0;
    vif.line_loop = 1'b0;
    vif.line_last = '0;
    vif.line_target = '0;
    vif.line_next_valid = 1'b0;
    vif.line_next_data = {$urandom(), $urandom()};
    vif.line_next_fault = 1'($urandom());
    vif.line_next_last = 2'($urandom());
    vif.line_next_taken = 1'($urandom());
    vif.line_next_loop = 1'($urandom());
    vif.line_next_target = $urandom();
  endfunction

  // Reset: F1 and F2 empty; fetch restarts at start_pc.
  function void reset(logic [31:0] start_pc);
    f2_line = null;
    presented = null;
    presented_next = null;
    gen.restart(start_pc);
    idle_outputs();
  endfunction

  // One cycle, called at the start of the cycle with this cycle's redirect. Drives line_*
  // for this cycle and advances F1 into F2 for the next one.
  function void step(bit redirect, logic [31:0] redirect_pc, bit flush, int unsigned occupancy);
    bit          room;
    bit          room2;
    bit          request;
    bit          early;
    bit          whole;
    int unsigned f2_busy;
    idle_outputs();
    presented = null;
    presented_next = null;
    if ((f2_line != null) && (!flush || ((occupancy < lines) && ($urandom_range(1) == 1)))) begin
      presented = f2_line;
      vif.line_valid = 1'b1;
      vif.line_pc = f2_line.pc;
      vif.line_data = f2_line.data;
      vif.line_fault = f2_line.fault;
      vif.line_taken = f2_line.taken;
      vif.line_loop = f2_line.taken ? f2_line.loop : 1'($urandom());
      vif.line_last = f2_line.last;
      vif.line_target = f2_line.taken ? f2_line.target : 32'($urandom());
      if (occupancy >= lines) begin
        flow_errors++;
      end
    end
    f2_busy = (f2_line != null) ? 1 : 0;
    room = flush || ((32'(vif.fq_count) + f2_busy + 1) <= lines);
    // A second entry needs room for it too, also in the next cycle's check.
    room2 = (32'(vif.fq_count) + 3) <= lines;
    early = (presented != null) && (presented.first() == 2'd3) && !presented.taken && !flush &&
            !redirect && room2 && (script.size() == 0) && ($urandom_range(99) < pct_next);
    whole = ($urandom_range(99) < pct_next_whole);
    request = enable && room && ($urandom_range(99) >= pct_stall);
    if (!flush && (f2_line != null) && f2_line.taken) begin
      request = 1'b0;
    end
    if (redirect) begin
      // the F1 line of the redirect cycle is on the dropped path
      f2_line = request ? gen.next_line() : null;
      gen.restart(redirect_pc);
    end else if (request && (script.size() > 0)) begin
      f2_line = script.pop_front();
    end else if (request) begin
      f2_line = gen.next_line();
      if (early && (f2_line.first() == 2'd0) &&
          (f2_line.pc[31:3] == presented.pc[31:3] + 29'd1) && whole) begin
        // the whole line with its mark; F1 goes on with the line after it
        presented_next = f2_line;
        vif.line_next_valid = 1'b1;
        vif.line_next_data = f2_line.data;
        vif.line_next_fault = f2_line.fault;
        vif.line_next_last = f2_line.last;
        vif.line_next_taken = f2_line.taken;
        vif.line_next_loop = f2_line.taken ? f2_line.loop : 1'($urandom());
        vif.line_next_target = f2_line.taken ? f2_line.target : $urandom();
        f2_line = gen.next_line();
        next_count++;
        next_whole_count++;
      end else if (early && (f2_line.first() == 2'd0) && (f2_line.last != 2'd0) &&
                   (f2_line.pc[31:3] == presented.pc[31:3] + 29'd1)) begin
        presented_next = new();
        presented_next.id = gen.next_id;
        gen.next_id++;
        presented_next.pc = {f2_line.pc[31:3], 3'b000};
        presented_next.data = {48'h0, f2_line.data[15:0]};
        presented_next.fault = f2_line.fault;
        presented_next.taken = 1'b0;
        presented_next.loop = 1'b0;
        presented_next.last = 2'd0;
        presented_next.target = '0;
        presented_next.straddles = 1'b0;
        f2_line.pc = {f2_line.pc[31:3], 3'b010};
        vif.line_next_valid = 1'b1;
        vif.line_next_data[15:0] = f2_line.data[15:0];
        vif.line_next_fault = f2_line.fault;
        vif.line_next_last = 2'd0;
        vif.line_next_taken = 1'b0;
        next_count++;
      end
    end else begin
      f2_line = null;
    end
  endfunction
endclass
