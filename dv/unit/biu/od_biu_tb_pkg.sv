// od_biu_tb_pkg: shared definitions of the bus interface unit test.
//
// The address pools, the initial memory pattern and the error map of the random AXI slave
// (both functions of the address, so the reference model knows every expected value), the
// expected AXI size and address of a data access written from the unit's specification, the
// two memories (reference and slave), and the check counters with the coverage counts.
package od_biu_tb_pkg;

  // Each pool has a line window in a memory region and one in a device region of the
  // specification's memory map (doc/units/biu.rst, "attributes").
  localparam logic [31:0] FETCH_BASE = 32'h2000_0000;  // memory
  localparam logic [31:0] FETCH_DEV_BASE = 32'hA000_0000;  // device
  localparam int unsigned FETCH_LINES = 64;
  localparam logic [31:0] DATA_BASE = 32'h4000_0000;  // device
  localparam logic [31:0] DATA_MEM_BASE = 32'h9000_0000;  // memory
  localparam int unsigned DATA_LINES = 16;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  function automatic logic [31:0] mix(logic [31:0] x);
    logic [31:0] h;
    h = x * 32'h9E37_79B1;
    h = h ^ (h >> 15);
    h = h * 32'h85EB_CA6B;
    h = h ^ (h >> 13);
    return h;
  endfunction

  function automatic logic [7:0] init_byte(logic [31:0] addr);
    logic [31:0] h;
    h = mix(addr ^ 32'h5A5A_0F0F);
    return h[7:0];
  endfunction

  // Response of the slave for every access to the double word holding addr: about one line
  // in eight answers SLVERR and one in sixteen DECERR.
  function automatic logic [1:0] line_resp(logic [31:0] addr);
    logic [31:0] h;
    h = mix({3'b000, addr[31:3]});
    if (h[3:0] < 4'd2) return RESP_SLVERR;
    if (h[3:0] == 4'd2) return RESP_DECERR;
    return RESP_OKAY;
  endfunction

  // AXI size of a data access: one byte, an aligned half word, an aligned word, or else the
  // whole double word.
  function automatic logic [2:0] exp_size(logic [7:0] be);
    case (be)
      8'h01, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20, 8'h40, 8'h80: return 3'd0;
      8'h03, 8'h0C, 8'h30, 8'hC0: return 3'd1;
      8'h0F, 8'hF0: return 3'd2;
      default: return 3'd3;
    endcase
  endfunction

  // AXI address of a data access: the first enabled byte, or the double word for size 3.
  function automatic logic [31:0] exp_addr(logic [31:0] addr, logic [7:0] be);
    int unsigned first;
    first = 0;
    if (exp_size(be) == 3'd3) return {addr[31:3], 3'b000};
    for (int i = 7; i >= 0; i--) begin
      if (be[i]) first = i;
    end
    return {addr[31:3], 3'(first)};
  endfunction

  // Device regions of the specification: 0x4000_0000 to 0x7FFF_FFFF and 0xA000_0000 to
  // 0xFFFF_FFFF; every other address is memory.
  function automatic bit is_device(logic [31:0] addr);
    return ((addr >= 32'h4000_0000) && (addr <= 32'h7FFF_FFFF)) || (addr >= 32'hA000_0000);
  endfunction

  // AxCACHE of the specification: device non-bufferable (0000); memory modifiable (0010),
  // and bufferable for writes (0011).
  function automatic logic [3:0] exp_cache(logic [31:0] addr, bit write);
    if (is_device(addr)) return 4'b0000;
    return write ? 4'b0011 : 4'b0010;
  endfunction

  // AxPROT of the specification: [0] privileged (machine mode), [1] 0 (secure), [2]
  // instruction (fetch).
  function automatic logic [2:0] exp_prot(bit priv_m, bit fetch);
    return {fetch, 1'b0, priv_m};
  endfunction

  function automatic logic [63:0] lane_mask(logic [7:0] be);
    logic [63:0] m;
    for (int unsigned i = 0; i < 8; i++) m[8*i+:8] = {8{be[i]}};
    return m;
  endfunction

  `include "od_biu_tb_mem.svh"

  // the reference memory, updated in grant order, and the slave's storage
  od_biu_tb_mem ref_mem;
  od_biu_tb_mem slave_mem;

  longint unsigned checks = 0;
  longint unsigned mismatches = 0;
  // stimulus coverage
  longint unsigned cov_r_out_of_order = 0;  // R beats sent before an older read of another ID
  longint unsigned cov_fetch_err = 0;
  longint unsigned cov_data_rd_err = 0;
  longint unsigned cov_wr_err = 0;
  longint unsigned cov_discarded = 0;
  longint unsigned cov_err_events = 0;
  longint unsigned cov_gnt_in_flush = 0;  // fetch grants in a flush cycle (kept)
  longint unsigned cov_resets = 0;
  longint unsigned cov_attr[2][2][2];  // AXI requests by [write][device][priv_m]
  longint unsigned cov_fetch_attr[2][2];  // fetch AR by [device][priv_m]
  int unsigned cov_rd_peak = 0;
  int unsigned cov_wr_peak = 0;

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      mismatches++;
      $display("MISMATCH %0t: %s", $time, msg);
      if (mismatches >= 20) begin
        $display("biu: %0d checks, %0d mismatches", checks, mismatches);
        $fatal(1, "biu: FAIL (too many mismatches)");
      end
    end
  endfunction

endpackage
