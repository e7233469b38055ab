// od_pmp_stim: random stimulus of the PMP unit testbench. CSR writes: mostly the PMP CSRs of
// the architectural map (implemented and not), sometimes their neighbours; pmpcfg bytes with
// every mode, random permissions including the reserved R = 0, W = 1, random reserved bits
// and occasional locks; pmpaddr values in a few address windows (so that regions overlap each
// other and the checked addresses), NAPOT values of every size up to all ones, and values
// above 4 GiB. Check addresses: near a boundary of an implemented region (from the model's
// current state), inside a window, or anywhere; loads and stores mostly aligned.
class od_pmp_stim;
  localparam int unsigned NumWindows = 4;

  od_pmp_model m;
  bit [31:0]   window [NumWindows];
  int unsigned lock_permille;  // probability of L in a written pmpcfg byte

  function new(od_pmp_model m);
    this.m = m;
    window[0] = 32'h8000_0000;  // ITCM
    window[1] = 32'h8010_0000;  // X DTCM
    window[2] = 32'h0000_0000;
    window[3] = 32'hFFFF_0000;  // top of the 32-bit space
    lock_permille = 60;
  endfunction

  // A byte address inside one of the windows (64 KiB each).
  function bit [31:0] window_addr();
    return window[$urandom_range(0, NumWindows-1)] + ($urandom() & 32'h0000_FFFF);
  endfunction

  function bit [11:0] csr_addr();
    int unsigned p;
    p = $urandom_range(0, 99);
    if (p < 35) return 12'h3A0 + 12'($urandom_range(0, 3));
    if (p < 85) return 12'h3B0 + 12'($urandom_range(0, 15));
    if (p < 90) return 12'h3A4 + 12'($urandom_range(0, 11));  // pmpcfg4..15 of newer maps
    if (p < 95) return 12'h3C0 + 12'($urandom_range(0, 47));  // pmpaddr16..63 of newer maps
    return 12'($urandom());
  endfunction

  function bit [7:0] cfg_byte();
    bit [7:0] b;
    b = 8'($urandom());
    b[7] = ($urandom_range(0, 999) < lock_permille);
    return b;
  endfunction

  function bit [31:0] pmpaddr_value();
    int unsigned p;
    bit [31:0]   v;
    int unsigned t;
    p = $urandom_range(0, 99);
    v = window_addr() >> 2;
    if (p < 40) begin
      // NAPOT-shaped: t trailing ones, mostly small regions
      t = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 32) : $urandom_range(0, 14);
      if (t >= 32) return 32'hFFFF_FFFF;
      v = (v & ~((32'h1 << (t + 1)) - 1)) | ((32'h1 << t) - 1);
      return v;
    end
    if (p < 85) return v;
    if (p < 92) return v | (32'($urandom_range(1, 3)) << 30);  // above 4 GiB
    if (p < 96) return 32'h0;
    return $urandom();
  endfunction

  // Write data for a CSR address: four cfg bytes or one pmpaddr value.
  function bit [31:0] csr_wdata(bit [11:0] a);
    if ((a >= 12'h3A0) && (a <= 12'h3AF)) begin
      return {cfg_byte(), cfg_byte(), cfg_byte(), cfg_byte()};
    end
    return pmpaddr_value();
  endfunction

  // A 32-bit byte address near a boundary of an implemented region, or elsewhere.
  function bit [31:0] check_addr();
    int unsigned     p;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned bound;
    p = $urandom_range(0, 99);
    if ((p < 50) && (m.num_regions > 0)) begin
      m.bounds($urandom_range(0, m.num_regions - 1), lo, hi);
      if (lo == hi) begin
        // OFF entry: its pmpaddr may still be a TOR bottom
        lo = longint'(m.addr[$urandom_range(0, m.num_regions - 1)]) * 4;
        hi = lo;
      end
      bound = ($urandom_range(0, 1) != 0) ? lo : hi;
      if ($urandom_range(0, 3) == 0) bound = lo + ((hi - lo) >> 1);
      return 32'(bound + longint'($urandom_range(0, 23)) - 12);
    end
    if (p < 85) return window_addr();
    return $urandom();
  endfunction

  // A load or store: size and address, aligned with probability 7/8.
  function void data_access(output bit [31:0] a, output od_mem_size_e size);
    size = od_mem_size_e'($urandom_range(0, 2));
    a = check_addr();
    if ($urandom_range(0, 7) != 0) begin
      unique case (size)
        MEM_H: a[0] = 1'b0;
        MEM_W: a[1:0] = 2'b00;
        default: ;
      endcase
    end
  endfunction
endclass
