// od_pmp_model: transaction-level reference model of physical memory protection, written from
// the PMP section of the RISC-V privileged architecture and the PMP unit page of the
// specification (16 architectural entries, 4-byte granularity, the first num_regions
// implemented). Regions are byte ranges on the 34-bit physical address: TOR [pmpaddr(i-1) * 4,
// pmpaddr(i) * 4), NA4 [pmpaddr * 4, + 4), NAPOT of 2^(t+3) bytes for t trailing ones. An
// access is a list of bytes: the lowest-numbered entry matching any byte decides and must
// match all of them; no match succeeds in M and fails in U when an entry is implemented.
// CSR writes follow the WARL rules: locked bytes and their pmpaddr (and pmpaddr(i-1) under a
// locked TOR entry i) ignore writes, R = 0 with W = 1 keeps the old byte, bits [6:5] read 0.
class od_pmp_model;
  localparam int unsigned NumEntries = 16;
  localparam int unsigned CfgCsr0 = 'h3A0;
  localparam int unsigned AddrCsr0 = 'h3B0;
  localparam bit [1:0] ModeOff = 2'd0;
  localparam bit [1:0] ModeTor = 2'd1;
  localparam bit [1:0] ModeNa4 = 2'd2;
  localparam bit [1:0] ModeNapot = 2'd3;

  // Kinds of access, valued as the position of the permission bit each needs in pmpcfg.
  typedef enum int {
    ACC_R = 0,
    ACC_W = 1,
    ACC_X = 2
  } acc_e;

  int unsigned num_regions;
  bit [7:0]    cfg [NumEntries];
  bit [31:0]   addr [NumEntries];

  // Write events, for the coverage summary.
  longint unsigned n_cfg_locked_writes;
  longint unsigned n_addr_locked_writes;
  longint unsigned n_addr_tor_locked_writes;
  longint unsigned n_reserved_writes;

  function new(int unsigned num_regions);
    this.num_regions = num_regions;
    n_cfg_locked_writes = 0;
    n_addr_locked_writes = 0;
    n_addr_tor_locked_writes = 0;
    n_reserved_writes = 0;
    reset();
  endfunction

  function void reset();
    foreach (cfg[i]) begin
      cfg[i]  = 8'h00;
      addr[i] = 32'h0;
    end
  endfunction

  function bit locked(int unsigned i);
    return cfg[i][7];
  endfunction

  function bit [1:0] mode(int unsigned i);
    return cfg[i][4:3];
  endfunction

  function bit is_cfg_csr(bit [11:0] a);
    return (32'(a) >= CfgCsr0) && (32'(a) < CfgCsr0 + NumEntries / 4);
  endfunction

  function bit is_addr_csr(bit [11:0] a);
    return (32'(a) >= AddrCsr0) && (32'(a) < AddrCsr0 + NumEntries);
  endfunction

  function bit hit(bit [11:0] a);
    return is_cfg_csr(a) || is_addr_csr(a);
  endfunction

  function bit [31:0] read(bit [11:0] a);
    bit [31:0] v;
    v = 32'h0;
    if (is_cfg_csr(a)) begin
      for (int j = 0; j < 4; j++) begin
        int unsigned e;
        e = 4 * (32'(a) - CfgCsr0) + j;
        if (e < num_regions) v[8*j+:8] = cfg[e];
      end
    end else if (is_addr_csr(a)) begin
      int unsigned e;
      e = (32'(a) - AddrCsr0);
      if (e < num_regions) v = addr[e];
    end
    return v;
  endfunction

  function void write(bit [11:0] a, bit [31:0] data);
    if (is_cfg_csr(a)) begin
      for (int j = 0; j < 4; j++) begin
        int unsigned e;
        bit [7:0]    b;
        e = 4 * (32'(a) - CfgCsr0) + j;
        b = data[8*j+:8];
        if (e >= num_regions) continue;
        if (locked(e)) begin
          n_cfg_locked_writes++;
          continue;
        end
        if (!b[0] && b[1]) begin
          n_reserved_writes++;
          continue;
        end
        cfg[e] = b & 8'b1001_1111;
      end
    end else if (is_addr_csr(a)) begin
      int unsigned e;
      e = (32'(a) - AddrCsr0);
      if (e >= num_regions) return;
      if (locked(e)) begin
        n_addr_locked_writes++;
        return;
      end
      if ((e + 1 < num_regions) && locked(e + 1) && (mode(e + 1) == ModeTor)) begin
        n_addr_tor_locked_writes++;
        return;
      end
      addr[e] = data;
    end
  endfunction

  // Trailing ones of a pmpaddr value (32 for all ones).
  static function int unsigned trailing_ones(bit [31:0] v);
    int unsigned t;
    t = 0;
    while ((t < 32) && v[t]) t++;
    return t;
  endfunction

  // Byte range [lo, hi) of entry i on the 34-bit address; empty for OFF.
  function void bounds(int unsigned i, output longint unsigned lo, output longint unsigned hi);
    longint unsigned size;
    int unsigned     t;
    bit [1:0]        md;
    lo = 0;
    hi = 0;
    md = mode(i);
    unique case (md)
      ModeTor: begin
        lo = (i == 0) ? 0 : longint'(addr[i-1]) * 4;
        hi = longint'(addr[i]) * 4;
      end
      ModeNa4: begin
        lo = longint'(addr[i]) * 4;
        hi = lo + 4;
      end
      ModeNapot: begin
        t    = trailing_ones(addr[i]);
        size = longint'(1) << (t + 3);
        lo   = (longint'(addr[i]) * 4) & ~(size - 1);
        hi   = lo + size;
      end
      default: ;
    endcase
  endfunction

  function bit byte_match(int unsigned i, longint unsigned a);
    longint unsigned lo;
    longint unsigned hi;
    bounds(i, lo, hi);
    return (a >= lo) && (a < hi);
  endfunction

  // One access of nbytes bytes at a (byte address): 1 when allowed. who is the deciding entry
  // (-1: none); partial is set when it matched only some of the bytes.
  function bit access_ok(bit [31:0] a, int unsigned nbytes, acc_e kind, bit priv_m, output int who,
                         output bit partial);
    who = -1;
    partial = 1'b0;
    for (int unsigned i = 0; i < num_regions; i++) begin
      int unsigned cnt;
      cnt = 0;
      for (int unsigned b = 0; b < nbytes; b++) begin
        if (byte_match(i, longint'(a) + longint'(b))) cnt++;
      end
      if (cnt == 0) continue;
      who = i;
      if (cnt != nbytes) begin
        partial = 1'b1;
        return 1'b0;
      end
      if (priv_m && !locked(i)) return 1'b1;
      return cfg[i][int'(kind)];
    end
    return priv_m || (num_regions == 0);
  endfunction
endclass
