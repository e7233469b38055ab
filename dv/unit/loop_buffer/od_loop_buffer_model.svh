// od_loop_buffer_model: transaction-level reference model of the loop buffer, written from
// the loop-buffer unit page of the specification: lookup with forwarding of the fill being
// written (a fill chosen in F2 is written in the next cycle), victim choice
// among unlocked ways that are not held by a queued line or the F2 line (lowest invalid way,
// else the lowest never-executed way, else the next executed way after the set's round-robin
// pointer, else no allocation), the lock taken with
// the executed mark while lock-on-fill is on, unlock-all,
// the FENCE.I clear, executed marks with a tag check, and a debug read with no side effects.
class od_loop_buffer_model #(
  int unsigned Sets = 8,
  int unsigned Ways = 4,
  int unsigned TagW = 26
);
  bit              valid [Sets][Ways];
  bit              lock  [Sets][Ways];
  bit              exec  [Sets][Ways];
  bit [TagW-1:0]   tag   [Sets][Ways];
  bit [63:0]       data  [Sets][Ways];
  int unsigned     rr    [Sets];
  // the write in progress (chosen in the previous cycle)
  bit              pend_v;
  int unsigned     pend_s;
  int unsigned     pend_w;
  bit [TagW-1:0]   pend_t;
  bit [63:0]       pend_d;
  bit              pend_exec;
  bit              pend_lock;

  function void reset();
    foreach (valid[s, w]) begin
      valid[s][w] = 1'b0;
      lock[s][w]  = 1'b0;
      exec[s][w]  = 1'b0;
    end
    foreach (rr[s]) rr[s] = 0;
    pend_v = 1'b0;
  endfunction

  // The way of set s that the write in progress takes.
  function bit pend_at(int unsigned s, int unsigned w);
    return pend_v && (pend_s == s) && (pend_w == w);
  endfunction

  // FENCE.I: every line invalid and unlocked.
  function void clear();
    foreach (valid[s, w]) begin
      valid[s][w] = 1'b0;
      lock[s][w]  = 1'b0;
    end
  endfunction

  // Victim way of a fill into set s, never a held way (held[w]: way w of set s holds a queued
  // line or the F2 line) unless it is invalid; -1 when the set does not allocate.
  function int victim(int unsigned s, bit held[Ways]);
    for (int w = 0; w < Ways; w++) begin
      if (!valid[s][w] && !pend_at(s, w)) return w;
    end
    for (int w = 0; w < Ways; w++) begin
      if (!exec[s][w] && !lock[s][w] && !held[w]) return w;
    end
    for (int i = 0; i < Ways; i++) begin
      int w;
      w = (rr[s] + i) % Ways;
      if (!lock[s][w] && exec[s][w] && !held[w]) return w;
    end
    return -1;
  endfunction

  // Way holding (s, t) before this cycle's fill, or -1.
  function int find(int unsigned s, bit [TagW-1:0] t);
    for (int w = 0; w < Ways; w++) begin
      if (valid[s][w] && tag[s][w] == t) return w;
    end
    return -1;
  endfunction

  // Lookup in the cycle of the write in progress: returns the way that hits or -1. A way being
  // written does not hit; the written line itself does.
  function int lookup(int unsigned s, bit [TagW-1:0] t);
    int w;
    if (pend_v && pend_s == s && pend_t == t) return pend_w;
    w = find(s, t);
    if (w >= 0 && pend_at(s, w)) return -1;
    return w;
  endfunction

  // End-of-cycle update: executed marks with their locks while lock-on-fill is on (before the
  // write, which sets its way's mark and lock from its own marks), the invalidation of a line
  // written into the ITCM, the write in progress (wr_marked: its line marked now; left invalid
  // when the ITCM write hits it), the new write (fw: the chosen way of a new fill, -1 for none),
  // then unlock-all.
  function void update(bit exec_v[2], int unsigned exec_s[2], bit [TagW-1:0] exec_t[2],
                       int unsigned exec_w[2], int fw, int unsigned fs, bit [TagW-1:0] ft,
                       bit [63:0] fd, bit fill_marked, bit wr_marked, bit lock_on_fill,
                       bit unlock_all, bit inv_v, int unsigned inv_s, bit [TagW-1:0] inv_t);
    if (inv_v) begin
      for (int w = 0; w < Ways; w++) begin
        if (tag[inv_s][w] == inv_t) valid[inv_s][w] = 1'b0;
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (exec_v[k] && valid[exec_s[k]][exec_w[k]] && tag[exec_s[k]][exec_w[k]] == exec_t[k]) begin
        exec[exec_s[k]][exec_w[k]] = 1'b1;
        if (lock_on_fill) lock[exec_s[k]][exec_w[k]] = 1'b1;
      end
    end
    if (pend_v) begin
      valid[pend_s][pend_w] = !(inv_v && inv_s == pend_s && inv_t == pend_t);
      lock[pend_s][pend_w]  = pend_lock || (wr_marked && lock_on_fill);
      exec[pend_s][pend_w]  = pend_exec || wr_marked;
      tag[pend_s][pend_w]   = pend_t;
      data[pend_s][pend_w]  = pend_d;
      rr[pend_s]            = (pend_w + 1) % Ways;
    end
    pend_v = (fw >= 0);
    if (fw >= 0) begin
      pend_s    = fs;
      pend_w    = fw;
      pend_t    = ft;
      pend_d    = fd;
      pend_exec = fill_marked;
      pend_lock = fill_marked && lock_on_fill;
    end
    if (unlock_all) begin
      foreach (lock[s, w]) lock[s][w] = 1'b0;
    end
  endfunction
endclass
