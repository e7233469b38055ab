// od_align_model: transaction-level model of the fetch queue and realignment, from the
// specification. The queue is kept as the valid halfwords of the accepted lines in program
// order, each tagged with its line. Instructions are parsed from the head: a halfword with
// bits [1:0] != 2'b11 is a 16-bit instruction, any other starts a 32-bit one that takes the
// next halfword of the stream, which may be in the next line; it is complete only when both
// halves are present. An instruction is faulting when any of its halfwords is in a faulting
// line, and carries the prediction when its last halfword ends a predicted-taken line. A
// 32-bit instruction whose first halfword ends a marked line is cut: it is complete with that
// halfword alone, carries cut (CUT_LOOP for a loop-end mark, else CUT_PRED) and no
// prediction, takes one halfword and is the last instruction of its bundle.
// A line occupies a queue entry until its last valid halfword is consumed.
// The updates of a cycle: consumption (skipped in a redirect cycle), then the line written
// at the end of F2 (dropped in a redirect cycle), or the flush of a redirect.
class od_align_model;
  typedef struct {
    logic [31:0] pc;
    logic [15:0] data;
    bit          fault;
    bit          taken_end;  // last valid halfword of a line cut by a predicted-taken instruction
    bit          loop_end;   // ... where the mark is a hardware-loop end
    logic [31:0] target;
    int unsigned line_id;
  } hw_t;

  typedef struct {
    logic [31:0] pc;
    logic [31:0] instr;
    bit          compressed;
    bit          fetch_fault;
    bit          pred_taken;
    logic [31:0] pred_target;
    bit          straddle;
    od_pkg::od_cut_e cut;
    int unsigned span;       // queue lines from the head up to this instruction's last halfword
  } instr_t;

  typedef instr_t instr_q_t[$];

  hw_t         hwq[$];
  int unsigned pushed_instrs;

  function new();
    pushed_instrs = 0;
  endfunction

  function void flush();
    hwq.delete();
  endfunction

  function void push_line(od_align_line l);
    hw_t h;
    for (int unsigned k = 32'(l.first()); k <= 32'(l.last); k++) begin
      h.pc = {l.pc[31:3], 2'(k), 1'b0};
      h.data = l.data[16*k+:16];
      h.fault = l.fault;
      h.taken_end = l.taken && (k == 32'(l.last));
      h.loop_end = h.taken_end && l.loop;
      h.target = l.target;
      h.line_id = l.id;
      hwq.push_back(h);
    end
  endfunction

  // Number of queue entries in use.
  function int unsigned occupancy();
    int unsigned n;
    n = 0;
    foreach (hwq[i]) begin
      if ((i == 0) || (hwq[i].line_id != hwq[i-1].line_id)) begin
        n++;
      end
    end
    return n;
  endfunction

  // Length in halfwords of the instruction starting at hwq[i] (a cut one takes one).
  function int unsigned len_at(int unsigned i);
    return ((hwq[i].data[1:0] != 2'b11) || hwq[i].taken_end) ? 1 : 2;
  endfunction

  // Up to max_n complete instructions from the head, oldest first; with bundle, a cut
  // instruction is the last one returned.
  function instr_q_t parse(int unsigned max_n, bit bundle = 1'b1);
    instr_q_t    q;
    instr_t      e;
    int unsigned i;
    int unsigned span;
    hw_t         lo;
    hw_t         hi;
    hw_t         tail;
    i = 0;
    span = 0;
    while ((q.size() < max_n) && (i < hwq.size())) begin
      lo = hwq[i];
      if ((i == 0) || (hwq[i].line_id != hwq[i-1].line_id)) begin
        span++;
      end
      e.pc = lo.pc;
      e.straddle = 1'b0;
      e.cut = od_pkg::CUT_NONE;
      if (lo.data[1:0] != 2'b11) begin
        e.instr = {16'h0000, lo.data};
        e.compressed = 1'b1;
        e.fetch_fault = lo.fault;
        tail = lo;
        i += 1;
      end else if (lo.taken_end) begin
        e.instr = {16'h0000, lo.data};
        e.compressed = 1'b0;
        e.fetch_fault = lo.fault;
        e.cut = lo.loop_end ? od_pkg::CUT_LOOP : od_pkg::CUT_PRED;
        tail = lo;
        i += 1;
      end else begin
        if (i + 1 >= hwq.size()) begin
          break;
        end
        hi = hwq[i+1];
        if (hi.line_id != lo.line_id) begin
          span++;
          e.straddle = 1'b1;
        end
        e.instr = {hi.data, lo.data};
        e.compressed = 1'b0;
        e.fetch_fault = lo.fault || hi.fault;
        tail = hi;
        i += 2;
      end
      e.pred_taken = tail.taken_end && (e.cut == od_pkg::CUT_NONE);
      e.pred_target = e.pred_taken ? tail.target : 32'h0;
      e.span = span;
      q.push_back(e);
      if (bundle && (e.cut != od_pkg::CUT_NONE)) begin
        break;
      end
    end
    return q;
  endfunction

  // Number of complete instructions in the queue.
  function int unsigned complete();
    instr_q_t q;
    q = parse(hwq.size(), 1'b0);
    return q.size();
  endfunction

  // The queue ends with the first half of a 32-bit instruction.
  function bit half_present();
    int unsigned i;
    i = 0;
    while (i < hwq.size()) begin
      if (len_at(i) == 1) begin
        i += 1;
      end else if (i + 1 >= hwq.size()) begin
        return 1'b1;
      end else begin
        i += 2;
      end
    end
    return 1'b0;
  endfunction

  // Removes the n oldest instructions; returns how many there were.
  function int unsigned consume(int unsigned n);
    int unsigned done;
    done = 0;
    while ((done < n) && (hwq.size() > 0)) begin
      if (len_at(0) == 1) begin
        void'(hwq.pop_front());
      end else begin
        if (hwq.size() < 2) begin
          break;
        end
        void'(hwq.pop_front());
        void'(hwq.pop_front());
      end
      done++;
    end
    return done;
  endfunction
endclass
