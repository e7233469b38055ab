// od_mac_acc: E2 datapath of the MAC unit: accumulate, saturate, shift and extract.
//
// One operation class is selected (one-hot): the multiply-accumulate family, the accumulator
// loads ACC.CLR/WLO/WHI, the shifts ACC.SRA/SLL, ACC.ADD and ACC.EXT. acc_a_i is the
// accumulator read on port A (the destination, or the source of ACC.EXT) and acc_b_i the one
// on port B (the source of ACC.ADD), both already forwarded from the W register.
// - Accumulate: one 40-bit sum (wrapping) of the base (acc_a_i, or 0 for MUL2), the two E1
//   products and, for ACC.ADD, acc_b_i. A subtraction uses acc - p = ~(~acc + p), so the
//   products never need negating. With sat_i the 40-bit result is clamped to the 32-bit signed
//   range and sign-extended into the guard bits ("Scalable DSP Core Architecture Addressing
//   Compiler Requirements", section 2.2: guard bits that differ from the sign bit).
// - ACC.EXT: q = acc >>> shamt plus the rounding increment, which is bit shamt-1 of acc
//   (two's-complement rounding) or that bit when the rest is non-zero or q is odd (convergent
//   rounding), section 2.3 of the same document; then clamped (ext_sat_i) or wrapped to 32 or
//   16 bits. result_o holds the GPR value sign-extended to 40 bits.
// sat_o is set when the result was clamped. Z and N are derived from result_o by the caller.
//
// Combinational (E2: forwarding mux, 40-bit carry-save sum and adder, clamp, within 2.5 ns).
module od_mac_acc
  import od_pkg::*;
#(
  parameter int unsigned ProdW = 33
) (
  // operation class, one-hot while the operation is valid
  input  logic             sel_mac_i,      // MAC2/MSU2/MUL2 (.H, .HQ), DOT4.B, DOT4.BSU
  input  logic             sel_clr_i,      // ACC.CLR
  input  logic             sel_wlo_i,      // ACC.WLO
  input  logic             sel_whi_i,      // ACC.WHI
  input  logic             sel_sra_i,      // ACC.SRA
  input  logic             sel_sll_i,      // ACC.SLL
  input  logic             sel_add_i,      // ACC.ADD
  input  logic             sel_ext_i,      // ACC.EXT
  // accumulate controls
  input  logic             sub_i,          // MSU2: acc - products
  input  logic             zero_base_i,    // MUL2: 0 + products
  input  logic             sat_i,          // saturating accumulate (funct3 001)
  // extract and shift controls
  input  logic [4:0]       shamt_i,        // ACC.EXT shift (rs1 field), ACC.SRA/SLL amount
  input  logic [1:0]       rnd_i,          // ACC.EXT: 00 truncate, 01 two's compl., 10 convergent
  input  logic             ext_sat_i,      // ACC.EXT: clamp instead of wrap
  input  logic             ext_half_i,     // ACC.EXT: 16-bit result
  // operands
  input  logic [ProdW-1:0] prod_i [2],     // E1 products
  input  logic [31:0]      wdata_i,        // rs1 value of ACC.WLO/WHI
  input  logic [ACC_W-1:0] acc_a_i,
  input  logic [ACC_W-1:0] acc_b_i,
  // result: accumulator value, or the GPR value of ACC.EXT sign-extended
  output logic [ACC_W-1:0] result_o,
  output logic             sat_o
);

  localparam int unsigned SUM_W = ACC_W;  // the accumulate wraps in 40 bits
  localparam logic [1:0] RND_TRUNC = 2'b00;
  localparam logic [1:0] RND_TWOS = 2'b01;
  localparam logic [1:0] RND_CONV = 2'b10;

  if (ACC_W != 40) begin : gen_acc_w_check
    $fatal(1, "od_mac_acc: the guard-bit logic assumes a 40-bit accumulator");
  end

  // ------------------------------------------------------------------------------------------
  // Accumulate
  // ------------------------------------------------------------------------------------------
  logic [SUM_W-1:0] base;
  logic [SUM_W-1:0] term_p0;
  logic [SUM_W-1:0] term_p1;
  logic [SUM_W-1:0] term_b;
  logic [SUM_W-1:0] sum;
  logic [SUM_W-1:0] acc_res;     // 40-bit result
  logic             acc_ovf32;   // outside [-2^31, 2^31 - 1]
  logic [ACC_W-1:0] mac_res;
  logic             mac_sat;

  always_comb begin
    base = zero_base_i ? '0 : acc_a_i;
    if (sub_i) begin
      base = ~base;
    end
  end

  assign term_p0 = sel_mac_i ? SUM_W'($signed(prod_i[0])) : '0;
  assign term_p1 = sel_mac_i ? SUM_W'($signed(prod_i[1])) : '0;
  assign term_b = sel_add_i ? acc_b_i : '0;

  assign sum = base + term_p0 + term_p1 + term_b;
  assign acc_res = sub_i ? ~sum : sum;

  // Fits in 32 bits when bits [39:31] are all equal.
  assign acc_ovf32 = !((&acc_res[SUM_W-1:31]) || !(|acc_res[SUM_W-1:31]));
  assign mac_sat = sat_i && acc_ovf32;

  always_comb begin
    mac_res = acc_res;
    if (mac_sat) begin
      mac_res = acc_res[ACC_W-1] ? {{(ACC_W - 31) {1'b1}}, 31'd0} :
                                   {{(ACC_W - 31) {1'b0}}, {31{1'b1}}};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Shifts: one arithmetic right shifter serves ACC.SRA and ACC.EXT
  // ------------------------------------------------------------------------------------------
  logic [ACC_W-1:0] shr;
  logic [ACC_W-1:0] shl;
  logic [ACC_W-1:0] low_mask;   // bits below shamt
  logic             rnd_half;   // bit shamt-1
  logic             rnd_sticky; // any bit below shamt-1
  logic             rnd_inc;
  logic [ACC_W-1:0] ext_q;      // rounded and shifted; no overflow, as shamt > 0 when rounding

  assign shr = $unsigned($signed(acc_a_i) >>> shamt_i);
  assign shl = acc_a_i << shamt_i;
  assign low_mask = ~({ACC_W{1'b1}} << shamt_i);
  assign rnd_half = |(acc_a_i & low_mask & ~(low_mask >> 1));
  assign rnd_sticky = |(acc_a_i & (low_mask >> 1));

  always_comb begin
    unique case (rnd_i)
      RND_TRUNC: rnd_inc = 1'b0;
      RND_TWOS:  rnd_inc = rnd_half;
      RND_CONV:  rnd_inc = rnd_half & (rnd_sticky | shr[0]);
      default:   rnd_inc = 1'b0;
    endcase
  end

  assign ext_q = shr + {{(ACC_W - 1) {1'b0}}, rnd_inc};

  // ------------------------------------------------------------------------------------------
  // ACC.EXT: clamp or wrap to 32 or 16 bits
  // ------------------------------------------------------------------------------------------
  logic        ext_ovf32;
  logic        ext_ovf16;
  logic        ext_sat;
  logic [31:0] ext_res;

  assign ext_ovf32 = !((&ext_q[ACC_W-1:31]) || !(|ext_q[ACC_W-1:31]));
  assign ext_ovf16 = !((&ext_q[ACC_W-1:15]) || !(|ext_q[ACC_W-1:15]));
  assign ext_sat = ext_sat_i && (ext_half_i ? ext_ovf16 : ext_ovf32);

  always_comb begin
    if (ext_half_i) begin
      ext_res = {{16{ext_q[15]}}, ext_q[15:0]};
      if (ext_sat) begin
        ext_res = ext_q[ACC_W-1] ? 32'hFFFF_8000 : 32'h0000_7FFF;
      end
    end else begin
      ext_res = ext_q[31:0];
      if (ext_sat) begin
        ext_res = ext_q[ACC_W-1] ? 32'h8000_0000 : 32'h7FFF_FFFF;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Result select (one-hot AND-OR)
  // ------------------------------------------------------------------------------------------
  always_comb begin
    result_o = ({ACC_W{sel_mac_i}} & mac_res) |
               ({ACC_W{sel_wlo_i}} & ACC_W'($signed(wdata_i))) |
               ({ACC_W{sel_whi_i}} & {wdata_i[7:0], acc_a_i[31:0]}) |
               ({ACC_W{sel_sra_i}} & shr) |
               ({ACC_W{sel_sll_i}} & shl) |
               ({ACC_W{sel_add_i}} & acc_res) |
               ({ACC_W{sel_ext_i}} & ACC_W'($signed(ext_res)));
    sat_o = (sel_mac_i & mac_sat) | (sel_ext_i & ext_sat);
  end

  // ACC.CLR selects nothing: the AND-OR gives 0.
  logic unused_sel_clr;
  assign unused_sel_clr = sel_clr_i;

`ifdef OD_ASSERT_ON
  // Combinational unit: immediate checks whenever an input changes. The one-hot property of
  // the select is checked by the instantiating stage together with its valid bit; here a
  // defined operation with known operands must give a known result.
  logic [7:0] sel_vec;
  logic       ctrl_known;
  logic       opnd_known;
  assign sel_vec = {sel_mac_i, sel_clr_i, sel_wlo_i, sel_whi_i, sel_sra_i, sel_sll_i, sel_add_i,
                    sel_ext_i};
  assign ctrl_known = !$isunknown({sel_vec, sub_i, zero_base_i, sat_i, shamt_i, rnd_i});
  assign opnd_known = !$isunknown({ext_sat_i, ext_half_i, prod_i[0], prod_i[1], wdata_i,
                                   acc_a_i, acc_b_i});
  always_comb begin
    if ($onehot(sel_vec) && ctrl_known && opnd_known) begin
      assert (!$isunknown({result_o, sat_o}))
      else $error("od_mac_acc: unknown result with known inputs");
    end
  end
`endif

endmodule
