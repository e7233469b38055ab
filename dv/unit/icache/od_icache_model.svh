// od_icache_model: reference model of the instruction cache's architectural behaviour,
// written from the instruction-cache unit page of the specification before the RTL existed,
// and not changed to follow the RTL. It keeps per set and way the valid, lock and tag bits and
// the line's words, one LRU way per set, and the one fill buffer. It tells for each lookup
// whether it hits a valid line (its word), hits the fill buffer's line or misses (then the
// next burst request must be for its line), chooses the victim when a refill starts (lowest
// invalid unlocked way, else the LRU way if unlocked, else the other unlocked way; with
// lock-on-fill the chosen way unless it holds a valid locked line; a fully locked set does not
// allocate), writes the line in the cycle after its last beat (not valid after an error or an
// invalidate that came after its start), and applies FENCE.I, invalidate all, by address (one
// cycle after the write), by set and way, unlock-all and a preload (applied when the preload
// ends, from the bursts it made). Events within a cycle are applied in the specification's
// order: the scheduled line write, a waiting refill's start, the invalidate-by-address
// compare, the lookup, then the register writes at the end of the cycle.
class od_icache_model #(
  int unsigned Sets = 256
);
  localparam int unsigned Ways = 2;

  typedef enum int {
    K_HIT,
    K_FILL,
    K_MISS
  } kind_e;

  // what the F2 word of a lookup must be
  typedef struct {
    kind_e       kind;
    bit [63:0]   data;     // K_HIT: the line's word
    bit          perr;     // K_HIT: a parity error was injected into the word
    int unsigned fill_id;  // K_FILL, K_MISS: the fill whose beat gives the word
    int unsigned word;
  } expect_t;

  typedef struct {
    bit          active;     // started, its line not yet written
    int unsigned id;
    bit [31:5]   line;
    bit [31:3]   waddr;      // device: the word address
    bit          device;
    bit          alloc;
    int unsigned way;
    bit          lock;       // set the lock bit when written
    bit          kill;
    longint      start;      // cycle it started
    bit          requested;
  } fill_t;

  bit          valid [Sets][Ways];
  bit          lock  [Sets][Ways];
  bit [31:0]   tag   [Sets][Ways];
  bit [63:0]   data  [Sets][Ways][4];
  bit          perr  [Sets][Ways][4];
  bit          tperr [Sets][Ways];  // the way's tag parity is wrong
  int unsigned lru   [Sets];  // the set's least recently used way

  // beats of every fill, by fill id
  bit [63:0]   fill_data [int unsigned][4];
  bit          fill_err  [int unsigned][4];
  int unsigned fill_beats[int unsigned];
  bit          fill_any_err[int unsigned];

  fill_t       fill;
  int unsigned next_id;
  longint      now;
  longint      write_at;      // cycle of the scheduled line write (-1: none)
  bit          pend;          // a miss waits for the fill buffer
  bit [31:3]   pend_waddr;
  bit          pend_device;
  bit          inva_pend;
  bit [31:0]   inva_addr;
  longint      inva_at;
  // control register, as written (effective from the next cycle)
  bit          lockfill;
  int unsigned ctl_way;
  // preload
  bit          pl_active;
  bit [31:5]   pl_start;
  bit [31:5]   pl_end;
  bit [31:5]   pl_lines[$];
  int unsigned pl_ids[$];
  bit          plerr;
  bit          plskip;

  int unsigned errors;
  int unsigned n_hit;   // lookups that hit a valid line or the fill buffer's line
  int unsigned n_miss;  // refills started for fetch misses
  int unsigned n_pend;  // ... of them after waiting for the fill buffer
  int unsigned n_kill;  // refills invalidated in flight
  int unsigned n_noalloc;  // refills of fully locked sets (or lock-on-fill way locked)

  function new();
    reset();
  endfunction

  function void reset();
    foreach (valid[s, w]) begin
      valid[s][w] = 0;
      lock[s][w]  = 0;
      tag[s][w]   = 0;
      tperr[s][w] = 0;
      foreach (perr[s][w][k]) perr[s][w][k] = 0;
    end
    foreach (lru[s]) lru[s] = 0;
    fill      = '{default: 0};
    next_id   = 1;
    now       = 0;
    write_at  = -1;
    pend      = 0;
    inva_pend = 0;
    lockfill  = 0;
    ctl_way   = 0;
    pl_active = 0;
    plerr     = 0;
    plskip    = 0;
    pl_lines.delete();
    pl_ids.delete();
  endfunction

  function automatic int unsigned set_of(bit [31:5] line);
    return int'(line) % Sets;
  endfunction

  function automatic bit [31:0] tag_of(bit [31:5] line);
    return 32'(line) / Sets;
  endfunction

  function automatic bit is_device(bit [31:3] waddr);
    return od_pkg::od_axi_device(waddr[31:29]);
  endfunction

  function void report(string msg);
    errors++;
    $display("icache model: cycle %0d: %s", now, msg);
  endfunction

  // The way holding line in its set, -1 if none.
  function automatic int find(bit [31:5] line);
    int unsigned s = set_of(line);
    for (int w = 0; w < Ways; w++) begin
      if (valid[s][w] && !tperr[s][w] && (tag[s][w] == tag_of(line))) return w;
    end
    return -1;
  endfunction

  function automatic bit fill_hit(bit [31:5] line);
    return fill.active && !fill.device && !fill.kill && (fill.line == line);
  endfunction

  // Victim of a fetch refill of a line of set s: the way, or -1 (no allocation); lock tells
  // whether the written line is locked.
  function automatic int victim(int unsigned s, output bit lock_it);
    lock_it = 0;
    if (lockfill) begin
      if (valid[s][ctl_way] && lock[s][ctl_way]) return -1;
      lock_it = 1;
      return ctl_way;
    end
    for (int w = 0; w < Ways; w++) begin
      if (!lock[s][w] && !valid[s][w]) return w;
    end
    if (!lock[s][lru[s]]) return lru[s];
    if (!lock[s][1-lru[s]]) return 1 - lru[s];
    return -1;
  endfunction

  function void start_fill(bit [31:3] waddr, bit device);
    bit lock_it;
    int v;
    fill = '{default: 0};
    fill.active = 1;
    fill.id = next_id++;
    fill.line = waddr[31:5];
    fill.waddr = waddr;
    fill.device = device;
    fill.start = now;
    fill_beats[fill.id] = 0;
    fill_any_err[fill.id] = 0;
    if (!device) n_miss++;
    if (!device) begin
      v = victim(set_of(waddr[31:5]), lock_it);
      fill.alloc = (v >= 0);
      if (v < 0) n_noalloc++;
      fill.way = (v >= 0) ? v : 0;
      fill.lock = lock_it;
    end
  endfunction

  // Start of a cycle: the scheduled line write, a waiting refill, the invalidate compare.
  function void cycle_start(longint cycle);
    now = cycle;
    if (write_at == now) begin
      write_line();
      write_at = -1;
    end else if (pend && !fill.active && (write_at < 0)) begin
      // the fill buffer is free: the line write was in the previous cycle or earlier
      pend = 0;
      n_pend++;
      start_fill(pend_waddr, pend_device);
    end
    if (inva_pend && (inva_at == now)) begin
      int w;
      inva_pend = 0;
      w = find(inva_addr[31:5]);
      if (w >= 0) valid[set_of(inva_addr[31:5])][w] = 0;
      if (fill.active && (fill.start < now) && !fill.device && (fill.line == inva_addr[31:5])) begin
        fill.kill = 1;
        n_kill++;
      end
    end
  endfunction

  function void write_line();
    int unsigned s = set_of(fill.line);
    int unsigned id = fill.id;
    if (fill.alloc && !fill.kill && !fill_any_err[id] && !fill.device) begin
      valid[s][fill.way] = 1;
      tag[s][fill.way] = tag_of(fill.line);
      for (int k = 0; k < 4; k++) begin
        data[s][fill.way][k] = fill_data[id][k];
        perr[s][fill.way][k] = 0;
      end
      if (fill.lock) lock[s][fill.way] = 1;
      tperr[s][fill.way] = 0;
      lru[s] = 1 - fill.way;
    end
    fill.active = 0;
  endfunction

  // A lookup taken this cycle (after cycle_start). Returns the F2 expectation.
  function expect_t lookup(bit [31:3] waddr);
    expect_t e;
    bit [31:5] line = waddr[31:5];
    int w;
    e.kind = K_MISS;
    e.data = '0;
    e.perr = 0;
    e.fill_id = 0;
    e.word = 32'(waddr[4:3]);
    // every lookup of a set invalidates its ways whose tag parity is wrong
    for (int w = 0; w < Ways; w++) begin
      if (tperr[set_of(line)][w]) begin
        valid[set_of(line)][w] = 0;
        tperr[set_of(line)][w] = 0;
      end
    end
    if (is_device(waddr)) begin
      e.kind = K_MISS;
    end else if (fill_hit(line)) begin
      e.kind = K_FILL;
      e.fill_id = fill.id;
      n_hit++;
      return e;
    end else begin
      w = find(line);
      if (w >= 0) begin
        e.kind = K_HIT;
        e.data = data[set_of(line)][w][waddr[4:3]];
        e.perr = perr[set_of(line)][w][waddr[4:3]];
        lru[set_of(line)] = 1 - w;
        n_hit++;
        return e;
      end
      e.kind = K_MISS;
    end
    if (!fill.active && (write_at < 0) && !pend) begin
      start_fill(waddr, is_device(waddr));
      e.fill_id = fill.id;
    end else begin
      pend = 1;
      pend_waddr = waddr;
      pend_device = is_device(waddr);
      e.fill_id = next_id;  // the id the waiting refill will take
    end
    return e;
  endfunction

  // The F2 slot was dropped by a redirect: a waiting miss no longer starts a refill.
  function void drop_f2();
    pend = 0;
  endfunction

  // A data parity error seen on a hit (f2_perr_o): the line's valid bit is cleared in the next
  // cycle (applied here; no lookup can hit it in between without the error being expected).
  function void parity_error(bit [31:5] line);
    int w = find(line);
    if (w >= 0) valid[set_of(line)][w] = 0;
  endfunction

  // Injected corruption of the tag of set s, way w.
  function void corrupt_tag(int unsigned s, int unsigned w);
    if (valid[s][w]) tperr[s][w] = 1;
  endfunction

  // Injected corruption of a word held in set s, way w.
  function void corrupt(int unsigned s, int unsigned w, int unsigned k);
    perr[s][w][k] = 1;
  endfunction

  // A burst request granted: it must be the fill's.
  function void request(bit [31:3] addr, int unsigned len, bit device);
    bit [31:0] got = {addr, 3'b000};
    bit [31:0] dev_exp = {fill.waddr, 3'b000};
    bit [31:0] line_exp = {fill.line, 5'b00000};
    if (!fill.active) begin
      report($sformatf("burst request at %h with no refill due", got));
      return;
    end
    if (fill.requested) report("second burst request for one refill");
    fill.requested = 1;
    if (fill.device) begin
      if ((got != dev_exp) || (len != 0) || !device)
        report($sformatf(
               "uncacheable read %h len %0d dev %0d, expected %h len 0 dev 1",
               got,
               len,
               device,
               dev_exp
               ));
    end else if ((got != line_exp) || (len != 3) || device) begin
      report($sformatf(
             "refill %h len %0d dev %0d, expected %h len 3 dev 0", got, len, device, line_exp));
    end
  endfunction

  // A beat of the current fill arrives this cycle.
  function void beat(bit [63:0] d, bit err, bit last);
    int unsigned id = fill.id;
    int unsigned k = fill_beats[id];
    int unsigned lastk = fill.device ? 0 : 3;
    if (fill.device) k = 32'(fill.waddr[4:3]);
    fill_data[id][k] = d;
    fill_err[id][k] = err;
    fill_any_err[id] |= err;
    fill_beats[id]++;
    if (last != (fill_beats[id] == lastk + 1)) report("RLAST on the wrong beat");
    if (last) begin
      if (fill.device) begin
        fill.active = 0;
      end else begin
        write_at = now + 1;
      end
      if (pl_active) begin
        pl_ids.push_back(id);
      end
    end
  endfunction

  // Register writes and FENCE.I at the end of the cycle.
  function void fence_i();
    foreach (valid[s, w]) valid[s][w] = 0;
    if (fill.active && (fill.start < now)) begin
      fill.kill = 1;
      n_kill++;
    end
  endfunction

  function void unlock_all();
    foreach (lock[s, w]) lock[s][w] = 0;
  endfunction

  function void inv_set_way(int unsigned s, int unsigned w);
    bit same_line = fill.alloc && !fill.device && (set_of(fill.line) == s) && (fill.way == w);
    valid[s][w] = 0;
    if (fill.active && (fill.start < now) && same_line) begin
      fill.kill = 1;
      n_kill++;
    end
  endfunction

  function void inv_addr(bit [31:0] addr);
    inva_pend = 1;
    inva_addr = addr;
    inva_at   = now + 1;
  endfunction

  function void write_ctl(bit lf, int unsigned way);
    lockfill = lf;
    ctl_way  = way;
  endfunction

  // A preload from ICPLSTART to ICPLEND into the way ctl_way; the testbench fetches nothing
  // while it runs. Its bursts are recorded by request and beat; its effect is applied by
  // preload_end, in line order, from the state before it.
  function void preload_begin(bit [31:5] first, bit [31:5] last);
    pl_active = 1;
    pl_start = first;
    pl_end = last;
    pl_ids.delete();
  endfunction

  // Called for a preload line's burst request, which starts a fill with no victim choice.
  function void preload_request(bit [31:3] addr, int unsigned len);
    fill = '{default: 0};
    fill.active = 1;
    fill.id = next_id++;
    fill.line = addr[31:5];
    fill.requested = 1;
    fill.start = now;
    fill.alloc = 0;  // the preload is applied by preload_end
    fill_beats[fill.id] = 0;
    fill_any_err[fill.id] = 0;
    pl_lines.push_back(addr[31:5]);
    if ((addr[4:3] != 0) || (len != 3)) report("preload burst not a whole line");
  endfunction

  function void preload_end();
    int unsigned wy = ctl_way;
    bit [31:5] line;
    int unsigned i = 0;
    pl_active = 0;
    for (line = pl_start; line <= pl_end; line++) begin
      int unsigned s = set_of(line);
      int w;
      if (is_device({line, 2'b00})) begin
        if (line == pl_end) break;
        continue;
      end
      w = find(line);
      if (w == int'(wy)) begin
        lock[s][wy] = 1;
      end else if (valid[s][wy] && lock[s][wy]) begin
        plskip = 1;
      end else begin
        if (w >= 0) valid[s][w] = 0;
        if ((i >= pl_lines.size()) || (pl_lines[i] != line)) begin
          report($sformatf("preload line %h not read", {line, 5'b0}));
        end else begin
          int unsigned id = pl_ids[i];
          if (fill_any_err[id]) begin
            plerr = 1;
          end else begin
            valid[s][wy] = 1;
            lock[s][wy] = 1;
            tag[s][wy] = tag_of(line);
            for (int k = 0; k < 4; k++) begin
              data[s][wy][k] = fill_data[id][k];
              perr[s][wy][k] = 0;
            end
            lru[s] = 1 - wy;
          end
        end
        i++;
      end
      if (line == pl_end) break;
    end
    if (i != pl_lines.size()) report("preload read lines outside its rules");
    pl_lines.delete();
  endfunction

  // Check an F2 word against its expectation.
  function void check_f2(expect_t e, bit [31:3] waddr, bit [63:0] d, bit err, bit pe);
    bit [63:0] xd;
    bit xerr;
    if (e.kind == K_HIT) begin
      xd = e.data;
      xerr = 0;
      if (pe != e.perr)
        report($sformatf("%h: parity error %0d, expected %0d", {waddr, 3'b0}, pe, e.perr));
      if (e.perr) return;
    end else begin
      if (!fill_beats.exists(e.fill_id) || (e.word >= 4)) begin
        report($sformatf("%h: F2 word with no beat of its fill", {waddr, 3'b0}));
        return;
      end
      xd = fill_data[e.fill_id][e.word];
      xerr = fill_err[e.fill_id][e.word];
      if (pe) report($sformatf("%h: parity error on a refill word", {waddr, 3'b0}));
    end
    if (err != xerr) report($sformatf("%h: err %0d, expected %0d", {waddr, 3'b0}, err, xerr));
    if (!xerr && (d != xd)) report($sformatf("%h: data %h, expected %h", {waddr, 3'b0}, d, xd));
  endfunction
endclass
