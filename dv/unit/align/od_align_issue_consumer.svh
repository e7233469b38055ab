// od_align_issue_consumer: the issue stage as seen by the align unit. In each cycle it takes
// 0..2 instructions, never more than are valid, and returns the count in the same cycle.
// Counts in script are used first, one per cycle (directed sequences), capped at the valid
// count.
class od_align_issue_consumer;
  int unsigned pct_max;    // take every valid instruction
  int unsigned pct_none;   // take nothing (back-end stall)
  int unsigned script[$];

  function new();
    pct_max = 60;
    pct_none = 15;
  endfunction

  function int unsigned pick(int unsigned nvalid);
    int unsigned r;
    if (script.size() > 0) begin
      r = script.pop_front();
      return (r < nvalid) ? r : nvalid;
    end
    if (nvalid == 0) begin
      return 0;
    end
    r = $urandom_range(99);
    if (r < pct_none) begin
      return 0;
    end
    if (r < pct_none + pct_max) begin
      return nvalid;
    end
    return $urandom_range(nvalid);
  endfunction
endclass
