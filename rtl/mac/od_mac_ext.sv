// od_mac_ext: shift, rounding and clamp of one accumulator, for ACC.EXT, ACC.EXT.P, ACC.SRA
// and ACC.RND in E2 of the MAC unit.
//
// q_o = rnd(acc >>> shamt): the arithmetic shift plus the rounding increment, which is bit
// shamt-1 of acc (two's-complement rounding) or that bit when the bits below it are not all
// zero or the shifted value is odd (convergent rounding), after "Scalable DSP Core
// Architecture Addressing Compiler Requirements", section 2.3. No overflow: the shifted value
// is at most 2^(39-shamt) - 1 when an increment applies. result_o is q_o clamped (sat_i) or
// wrapped to 32 or 16 bits (half_i), sign-extended to 32 bits; sat_o is set when it clamped.
// One carry chain: the 40-bit increment; the shifter and the clamp are multiplexers.
// Combinational; no handshake.
module od_mac_ext
  import od_pkg::*;
(
  // clock and reset, used only by the assertions (no state)
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [ACC_W-1:0] acc_i,
  input  logic [4:0]       shamt_i,
  input  logic [1:0]       rnd_i,     // 00 truncate, 01 two's complement, 10 convergent
  input  logic             sat_i,     // clamp instead of wrap
  input  logic             half_i,    // 16-bit result
  output logic [ACC_W-1:0] q_o,       // rounded and shifted, 40 bits
  output logic [31:0]      result_o,  // GPR value
  output logic             sat_o
);

  localparam logic [1:0] RND_TWOS = 2'b01;
  localparam logic [1:0] RND_CONV = 2'b10;

  logic [ACC_W-1:0] shr;
  logic [ACC_W-1:0] low_mask;    // bits below shamt
  logic             rnd_half;    // bit shamt-1
  logic             rnd_sticky;  // any bit below shamt-1
  logic             rnd_inc;

  assign shr = $unsigned($signed(acc_i) >>> shamt_i);
  assign low_mask = ~({ACC_W{1'b1}} << shamt_i);
  assign rnd_half = |(acc_i & low_mask & ~(low_mask >> 1));
  assign rnd_sticky = |(acc_i & (low_mask >> 1));

  always_comb begin
    unique case (rnd_i)
      RND_TWOS: rnd_inc = rnd_half;
      RND_CONV: rnd_inc = rnd_half & (rnd_sticky | shr[0]);
      default:  rnd_inc = 1'b0;
    endcase
  end

  assign q_o = shr + {{(ACC_W - 1) {1'b0}}, rnd_inc};

  // Clamp or wrap to 32 or 16 bits: the value fits when the bits above the result's sign bit
  // all equal it.
  logic ovf32;
  logic ovf16;

  assign ovf32 = !((&q_o[ACC_W-1:31]) || !(|q_o[ACC_W-1:31]));
  assign ovf16 = !((&q_o[ACC_W-1:15]) || !(|q_o[ACC_W-1:15]));
  assign sat_o = sat_i && (half_i ? ovf16 : ovf32);

  always_comb begin
    if (half_i) begin
      result_o = {{16{q_o[15]}}, q_o[15:0]};
      if (sat_o) begin
        result_o = q_o[ACC_W-1] ? 32'hFFFF_8000 : 32'h0000_7FFF;
      end
    end else begin
      result_o = q_o[31:0];
      if (sat_o) begin
        result_o = q_o[ACC_W-1] ? 32'h8000_0000 : 32'h7FFF_FFFF;
      end
    end
  end

`ifdef OD_ASSERT_ON
  // Known inputs give a known result.
  logic in_known;   // every input is known
  logic out_known;  // every output is known

  assign in_known = !$isunknown({acc_i, shamt_i, rnd_i, sat_i, half_i});
  assign out_known = !$isunknown({q_o, result_o, sat_o});

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!in_known || out_known))
  else $error("od_mac_ext: unknown result with known inputs");
`endif

endmodule
