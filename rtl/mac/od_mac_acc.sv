// od_mac_acc: E2 datapath of the MAC unit: accumulate, saturate, shift, round and extract.
//
// One operation class is selected (one-hot); acc_a_i is the accumulator of port A (destination,
// or the source of ACC.EXT), acc_b_i that of port B (ACC.ADD, ACC.EXT.P), both forwarded.
// - Accumulate: one carry-save sum and one adder over bits [71:16] of a 72-bit frame, Q31 point
//   at bit 31: the base (acc_a_i, or 0 for the MUL forms), the E1 rows and carry-in, acc_b_i
//   for ACC.ADD, or (wide_i: exact Q31 x Q31, MULHR, MULH) the raw partial products M1, M2, M3,
//   M0 at weights 32, 16, 16, 0 with the rounding constant 2^30 (rnd_half_i). Bits [71:31] are
//   the exact 41-bit result, its low 40 bits the wrapped one; acc - p = ~(~acc + p). sat_i
//   clamps to the 32-bit signed range, sign-extended into the guard bits ("Scalable DSP Core
//   Architecture Addressing Compiler Requirements", section 2.2); exact_i clamps the exact
//   41-bit result and flags a guard-bit overflow of a wrapping sum, else the 40-bit wrapped
//   result is clamped and no wrap is flagged (the base table's rule).
// - ACC.SRA, ACC.RND, ACC.EXT, ACC.EXT.P: od_mac_ext on port A (and B for the pair): shift,
//   rounding (same document, section 2.3), clamp or wrap to 32 or 16 bits. MULHR, MULH: the
//   same sum with a zero base, rounded or floored, clamped at +2^31.
// result_o: an accumulator value or a GPR value sign-extended to 40 bits; sat_o (V): clamped,
// or an exact-rule wrapping sum overflowed. One carry chain per class, then multiplexers.
// Combinational (E2: forwarding mux, carry-save sum and adder, clamp, within 2.5 ns).
module od_mac_acc
  import od_pkg::*;
(
  // clock and reset, used only by the assertions (no state)
  input  logic             clk_i,
  input  logic             rst_ni,
  // operation class, one-hot while the operation is valid
  input  logic             sel_mac_i,      // multiply-accumulate, dot product, SAD families
  input  logic             sel_clr_i,      // ACC.CLR
  input  logic             sel_wlo_i,      // ACC.WLO
  input  logic             sel_whi_i,      // ACC.WHI
  input  logic             sel_sra_i,      // ACC.SRA
  input  logic             sel_sll_i,      // ACC.SLL
  input  logic             sel_add_i,      // ACC.ADD
  input  logic             sel_ext_i,      // ACC.EXT
  input  logic             sel_rnd_i,      // ACC.RND
  input  logic             sel_extp_i,     // ACC.EXT.P
  input  logic             sel_mulh_i,     // MULHR.WQ, MULHRC.WQ
  // accumulate controls
  input  logic             sub_i,          // acc - rows
  input  logic             zero_base_i,    // 0 + rows
  input  logic             sat_i,          // saturating accumulate
  input  logic             exact_i,        // exact rules: 41-bit clamp, wrap flagged in V
  input  logic             wide_i,         // rows are raw Q31 x Q31 partial products
  input  logic             rnd_half_i,     // wide_i: add 2^30 (rounding to nearest, half up)
  // shift, rounding and extract controls
  input  logic [4:0]       shamt_i,        // ACC.EXT/EXT.P shift, ACC.SRA/SLL/RND amount
  input  logic [1:0]       rnd_i,          // 00 truncate, 01 two's complement, 10 convergent
  input  logic             ext_sat_i,      // ACC.EXT, EXT.P: clamp instead of wrap
  input  logic             ext_half_i,     // ACC.EXT: 16-bit result
  input  logic             mulh_conv_i,    // MULHRC.WQ: convergent rounding (rnd_half_i set)
  // operands
  input  logic [ACC_W-1:0] row_i [4],      // E1 rows
  input  logic             cin_i,          // E1 carry-in
  input  logic             psat_i,         // E1 product clamp (ETSI L_mult): V
  input  logic [31:0]      wdata_i,        // rs1 value of ACC.WLO/WHI
  input  logic [ACC_W-1:0] acc_a_i,
  input  logic [ACC_W-1:0] acc_b_i,
  // result: accumulator value, or the GPR value sign-extended
  output logic [ACC_W-1:0] result_o,
  output logic             sat_o
);

  localparam int unsigned FRAME_LO = 16;  // frame bits [15:0] hold M0[15:0] alone: no carry
  localparam int unsigned SUM_W = 72 - FRAME_LO;  // the adder: frame bits [71:16]
  localparam int unsigned Q31_POS = 31 - FRAME_LO;  // the Q31 point in the adder
  localparam int unsigned EXACT_W = ACC_W + 1;  // exact result: frame bits [71:31]

  if (ACC_W != 40) begin : gen_acc_w_check
    $fatal(1, "od_mac_acc: the guard-bit logic assumes a 40-bit accumulator");
  end

  // ------------------------------------------------------------------------------------------
  // Accumulate: terms of the adder (frame bits [71:16]); the selects come from E2 flops
  // ------------------------------------------------------------------------------------------
  logic [ACC_W-1:0]   base;
  logic [SUM_W-1:0]   term [7];
  logic [SUM_W-1:0]   sum;
  logic [EXACT_W-1:0] sum_q31;     // frame bits [71:31]
  logic [EXACT_W-1:0] acc_exact;   // exact 41-bit result, signed
  logic [ACC_W-1:0]   acc_res;     // 40-bit wrapped result
  logic               acc_ovf40;   // the exact result does not fit 40 bits
  logic               ovf32_exact; // the exact result lies outside [-2^31, 2^31 - 1]
  logic               ovf32_wrap;  // the wrapped result lies outside that range
  logic               acc_ovf32;
  logic               clamp_neg;   // rail of the clamp
  logic [ACC_W-1:0]   mac_res;
  logic               mac_sat;
  logic               mac_v;

  function automatic logic [SUM_W-1:0] at_q31(input logic [ACC_W-1:0] v);
    return {{(SUM_W - ACC_W - Q31_POS) {v[ACC_W-1]}}, v, {Q31_POS{1'b0}}};
  endfunction

  always_comb begin
    base = zero_base_i ? '0 : acc_a_i;
    if (sub_i) begin
      base = ~base;
    end
  end

  always_comb begin
    term[0] = at_q31(base);
    term[5] = sel_add_i ? at_q31(acc_b_i) : '0;
    if (wide_i) begin
      term[1] = {row_i[0], {FRAME_LO{1'b0}}};  // M1 x 2^32
      term[2] = SUM_W'($signed(row_i[1]));  // M2 x 2^16
      term[3] = SUM_W'($signed(row_i[2]));  // M3 x 2^16
      term[4] = SUM_W'(row_i[3][ACC_W-1:FRAME_LO]);  // M0[31:16] x 2^16, unsigned
      term[6] = rnd_half_i ? (SUM_W'(1) << (Q31_POS - 1)) : '0;
    end else begin
      term[1] = at_q31(row_i[0]);
      term[2] = at_q31(row_i[1]);
      term[3] = at_q31(row_i[2]);
      term[4] = at_q31(row_i[3]);
      term[6] = SUM_W'(cin_i) << Q31_POS;
    end
  end

  assign sum = term[0] + term[1] + term[2] + term[3] + term[4] + term[5] + term[6];
  assign sum_q31 = sum[SUM_W-1:Q31_POS];
  assign acc_exact = sub_i ? ~sum_q31 : sum_q31;
  assign acc_res = acc_exact[ACC_W-1:0];

  // A signed value fits n bits when its bits [top:n-1] are all equal.
  assign acc_ovf40 = (acc_exact[EXACT_W-1] != acc_exact[ACC_W-1]);
  assign ovf32_exact = !((&acc_exact[EXACT_W-1:31]) || !(|acc_exact[EXACT_W-1:31]));
  assign ovf32_wrap = !((&acc_res[ACC_W-1:31]) || !(|acc_res[ACC_W-1:31]));
  assign acc_ovf32 = exact_i ? ovf32_exact : ovf32_wrap;
  assign clamp_neg = exact_i ? acc_exact[EXACT_W-1] : acc_res[ACC_W-1];
  assign mac_sat = sat_i && acc_ovf32;
  assign mac_v = mac_sat || (exact_i && !sat_i && acc_ovf40);

  always_comb begin
    mac_res = acc_res;
    if (mac_sat) begin
      mac_res = clamp_neg ? {{(ACC_W - 31) {1'b1}}, 31'd0} : {{(ACC_W - 31) {1'b0}}, {31{1'b1}}};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Shift, round, extract: port A for every class, port B for the second half of ACC.EXT.P
  // ------------------------------------------------------------------------------------------
  logic [ACC_W-1:0] shl;
  logic [ACC_W-1:0] ext_q_a;
  logic [ACC_W-1:0] ext_q_b;
  logic [31:0]      ext_res_a;
  logic [31:0]      ext_res_b;
  logic             ext_sat_a;
  logic             ext_sat_b;
  logic [ACC_W-1:0] rnd_res;     // ACC.RND: rounded, low bits cleared

  assign shl = acc_a_i << shamt_i;

  od_mac_ext u_ext_a (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .acc_i    (acc_a_i),
    .shamt_i  (shamt_i),
    .rnd_i    (rnd_i),
    .sat_i    (ext_sat_i),
    .half_i   (ext_half_i),
    .q_o      (ext_q_a),
    .result_o (ext_res_a),
    .sat_o    (ext_sat_a)
  );

  od_mac_ext u_ext_b (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .acc_i    (acc_b_i),
    .shamt_i  (shamt_i),
    .rnd_i    (rnd_i),
    .sat_i    (ext_sat_i),
    .half_i   (1'b1),
    .q_o      (ext_q_b),
    .result_o (ext_res_b),
    .sat_o    (ext_sat_b)
  );

  assign rnd_res = ext_q_a << shamt_i;

  // The second extractor's 40-bit value serves no class.
  logic unused_ext_q_b;
  assign unused_ext_q_b = ^ext_q_b;

  // ------------------------------------------------------------------------------------------
  // MULHR, MULH: the sum above with a zero base is P + 2^30 (or P) for the product
  // P = M1 * 2^32 + (M2 + M3) * 2^16 + M0; r = frame bits [62:31]. Convergent rounding clears
  // bit 0 of r when the discarded bits were exactly one half, (P + 2^30)[30:0] = 0.
  // ------------------------------------------------------------------------------------------
  logic        mulh_half;
  logic        mulh_ovf;
  logic [31:0] mulh_res;

  assign mulh_half = (sum[Q31_POS-1:0] == '0) && (row_i[3][FRAME_LO-1:0] == '0);
  assign mulh_ovf = (sum_q31[32] != sum_q31[31]);

  always_comb begin
    mulh_res = sum_q31[31:0];
    if (mulh_conv_i && mulh_half) begin
      mulh_res[0] = 1'b0;
    end
    if (mulh_ovf) begin
      mulh_res = 32'h7FFF_FFFF;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Result select (one-hot AND-OR)
  // ------------------------------------------------------------------------------------------
  always_comb begin
    result_o = ({ACC_W{sel_mac_i}} & mac_res) |
               ({ACC_W{sel_wlo_i}} & ACC_W'($signed(wdata_i))) |
               ({ACC_W{sel_whi_i}} & {wdata_i[7:0], acc_a_i[31:0]}) |
               ({ACC_W{sel_sra_i}} & ext_q_a) |
               ({ACC_W{sel_sll_i}} & shl) |
               ({ACC_W{sel_add_i}} & acc_res) |
               ({ACC_W{sel_ext_i}} & ACC_W'($signed(ext_res_a))) |
               ({ACC_W{sel_rnd_i}} & rnd_res) |
               ({ACC_W{sel_extp_i}} & ACC_W'($signed({ext_res_b[15:0], ext_res_a[15:0]}))) |
               ({ACC_W{sel_mulh_i}} & ACC_W'($signed(mulh_res)));
    sat_o = (sel_mac_i & (mac_v | psat_i)) | (sel_ext_i & ext_sat_a) |
            (sel_extp_i & (ext_sat_a | ext_sat_b)) | (sel_mulh_i & mulh_ovf);
  end

  // ACC.CLR selects nothing: the AND-OR gives 0. ACC.EXT.P takes 16 bits of port B.
  logic unused_sel_clr;
  logic unused_ext_b;
  assign unused_sel_clr = sel_clr_i;
  assign unused_ext_b = ^ext_res_b[31:16];

`ifdef OD_ASSERT_ON
  // The one-hot property of the select is checked by the instantiating stage together with its
  // valid bit; here a defined operation with known operands must give a known result.
  logic [10:0] sel_vec;
  logic        ctrl_known;
  logic        opnd_known;
  logic        out_known;
  logic        defined;     // one operation class with known controls and operands
  assign sel_vec = {sel_mac_i, sel_clr_i, sel_wlo_i, sel_whi_i, sel_sra_i, sel_sll_i, sel_add_i,
                    sel_ext_i, sel_rnd_i, sel_extp_i, sel_mulh_i};
  assign ctrl_known = !$isunknown({sel_vec, sub_i, zero_base_i, sat_i, exact_i, wide_i,
                                   rnd_half_i, shamt_i, rnd_i, mulh_conv_i});
  assign opnd_known = !$isunknown({ext_sat_i, ext_half_i, row_i[0], row_i[1], row_i[2],
                                   row_i[3], cin_i, psat_i, wdata_i, acc_a_i, acc_b_i});
  assign out_known = !$isunknown({result_o, sat_o});
  assign defined = $onehot(sel_vec) && ctrl_known && opnd_known;

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!defined || out_known))
  else $error("od_mac_acc: unknown result with known inputs");
`endif

endmodule
