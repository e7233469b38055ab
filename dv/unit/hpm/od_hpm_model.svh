// od_hpm_model: transaction-level model of the event counters, written from the programmer's
// model ("Event counters") and the registers chapter: num_cnt 64-bit counters 3.. with their
// event selects (the low 5 bits of the written value; 0 and values without an event count
// nothing) and mcountinhibit (bits 0, 2 and those of the implemented counters). In a cycle a
// counter adds 1 when its selected event occurs and its inhibit bit is clear; a CSR write to
// a counter half replaces that cycle's increment. User views hpmcounterK(h) are read-only and
// readable in U mode only with mcounteren bit K; U mode reaches no machine CSR of the range.
// Unimplemented counters and selects read 0 and ignore writes.
class od_hpm_model;
  localparam int unsigned MaxCnt = 29;
  localparam int unsigned NumEvents = 15;

  int unsigned num_cnt;
  bit [63:0]   cnt [MaxCnt];
  bit [4:0]    sel [MaxCnt];
  bit [31:0]   inhibit;
  // events for the coverage summary
  longint unsigned n_carry;       // a low half wrapped into the high half
  longint unsigned n_counted;
  longint unsigned n_writes [5];  // counter low, counter high, select, inhibit, rejected

  function new(int unsigned num_cnt);
    this.num_cnt = num_cnt;
    reset();
    n_carry = 0;
    n_counted = 0;
    foreach (n_writes[i]) n_writes[i] = 0;
  endfunction

  function void reset();
    foreach (cnt[k]) begin
      cnt[k] = '0;
      sel[k] = '0;
    end
    inhibit = '0;
  endfunction

  // Register group of an address: 0 counter low, 1 counter high, 2 user low, 3 user high,
  // 4 select, 5 mcountinhibit, -1 none; index is the counter number.
  function int group_of(bit [11:0] addr, output int unsigned index);
    index = 32'(addr[4:0]);
    if (addr == 12'h320) return 5;
    if (index < 3) return -1;
    case (addr[11:5])
      7'h58: return 0;  // 0xB00
      7'h5C: return 1;  // 0xB80
      7'h60: return 2;  // 0xC00
      7'h64: return 3;  // 0xC80
      7'h19: return 4;  // 0x320
      default: return -1;
    endcase
  endfunction

  function bit hit(bit [11:0] addr);
    int unsigned index;
    return group_of(addr, index) >= 0;
  endfunction

  function bit illegal(bit [11:0] addr, bit we, bit user, bit [31:0] mcounteren);
    int unsigned index;
    int          g;
    g = group_of(addr, index);
    if (g < 0) return 1'b0;
    if (g == 2 || g == 3) return we || (user && !mcounteren[index]);
    return user;
  endfunction

  function bit [31:0] read(bit [11:0] addr);
    int unsigned index;
    int          g;
    int unsigned k;
    g = group_of(addr, index);
    if (g == 5) return inhibit;
    if (g < 0 || index - 3 >= num_cnt) return '0;
    k = index - 3;
    case (g)
      0, 2: return cnt[k][31:0];
      1, 3: return cnt[k][63:32];
      default: return 32'(sel[k]);
    endcase
  endfunction

  // One clock edge: counting with this cycle's state, then the write.
  function void step(bit [11:0] addr, bit we, bit [31:0] wdata, bit user, bit [31:0] mcounteren,
                     bit [NumEvents-1:0] events);
    int unsigned index;
    int          g;
    bit          write;
    g = group_of(addr, index);
    write = we && (g >= 0) && !illegal(addr, we, user, mcounteren);
    for (int unsigned k = 0; k < num_cnt; k++) begin
      bit counted;
      bit written;
      counted = (sel[k] != 0) && (int'(sel[k]) < NumEvents) && !inhibit[k+3];
      if (counted) counted = events[int'(sel[k])];
      written = write && (g == 0 || g == 1) && (index == k + 3);
      if (counted && !written) begin
        if (cnt[k][31:0] == '1) n_carry++;
        cnt[k] = cnt[k] + 64'd1;
        n_counted++;
      end
    end
    if (we && g >= 0 && !write) n_writes[4]++;
    if (!write) return;
    case (g)
      0: n_writes[0]++;
      1: n_writes[1]++;
      4: n_writes[2]++;
      5: n_writes[3]++;
      default: ;
    endcase
    if (g == 5) begin
      bit [31:0] mask;
      mask = 32'h5;
      for (int unsigned k = 0; k < num_cnt; k++) mask[k+3] = 1'b1;
      inhibit = wdata & mask;
    end else if (index - 3 < num_cnt) begin
      case (g)
        0: cnt[index-3][31:0] = wdata;
        1: cnt[index-3][63:32] = wdata;
        4: sel[index-3] = wdata[4:0];
        default: ;
      endcase
    end
  endfunction
endclass
