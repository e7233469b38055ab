// od_icache_tb_mem: the bus interface unit's fetch port as the cache sees it, with burst reads
// (instruction-cache page, section "Bus interface"): a request is granted with probability
// gnt_pct in the cycle it is presented; the first beat of a burst comes lat cycles after its
// grant at the earliest, later beats one per cycle at the earliest, each delayed by a gap
// with probability gap_pct; beats of successive bursts in order. The data of a word is a
// function of its address and of the version of its line (a store changes the version);
// it is read when the beat is sent. A beat has an error with probability err_pct, and every
// beat of a line in err_lines has one.
class od_icache_tb_mem;
  typedef struct {
    bit [31:3]   addr;
    int unsigned beats;
    longint      ready;  // earliest cycle of the next beat
  } burst_t;

  int unsigned      lat = 6;
  int unsigned      gnt_pct = 100;
  int unsigned      gap_pct = 0;
  int unsigned      err_pct = 0;
  int unsigned      version[bit [31:5]];
  bit               err_lines[bit [31:5]];
  burst_t           bursts[$];

  function automatic bit [63:0] word(bit [31:3] a);
    int unsigned v = version.exists(a[31:5]) ? version[a[31:5]] : 0;
    return {32'({a, 3'b000}) ^ (v * 32'h01234567), ~32'({a, 3'b000}) + v};
  endfunction

  function void store(bit [31:5] line);
    version[line] = (version.exists(line) ? version[line] : 0) + 1;
  endfunction

  // Grant decision for a request presented this cycle.
  function bit grant(bit req);
    return req && (($urandom % 100) < gnt_pct);
  endfunction

  function void push(bit [31:3] addr, int unsigned len, longint now);
    burst_t b;
    b.addr  = addr;
    b.beats = len + 1;
    b.ready = now + longint'(lat);
    bursts.push_back(b);
  endfunction

  // The beat of this cycle, if any.
  function bit beat(longint now, output bit [63:0] d, output bit err, output bit last);
    d = '0;
    err = 0;
    last = 0;
    if (bursts.size() == 0) return 0;
    if (bursts[0].ready > now) return 0;
    if (($urandom % 100) < gap_pct) return 0;
    d = word(bursts[0].addr);
    err = err_lines.exists(bursts[0].addr[31:5]) || (($urandom % 100) < err_pct);
    bursts[0].addr++;
    bursts[0].beats--;
    bursts[0].ready = now + 1;
    last = (bursts[0].beats == 0);
    if (last) void'(bursts.pop_front());
    return 1;
  endfunction

  function bit idle();
    return bursts.size() == 0;
  endfunction
endclass
