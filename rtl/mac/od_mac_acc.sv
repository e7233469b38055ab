// od_mac_acc: E2 datapath of the MAC unit: accumulate, saturate, shift, round and extract.
//
// One operation class is selected (one-hot). acc_a_i is the accumulator read on port A (the
// destination, or the source of ACC.EXT) and acc_b_i the one on port B (the source of ACC.ADD,
// the second accumulator of ACC.EXT.P), both already forwarded from the W register.
// - Accumulate: one 40-bit sum (wrapping) of the base (acc_a_i, or 0 for the MUL forms), the
//   four E1 rows, the E1 carry-in and, for ACC.ADD, acc_b_i. A subtraction uses acc - p =
//   ~(~acc + p), so the rows never need negating. With sat_i the result is clamped to the
//   32-bit signed range and sign-extended into the guard bits ("Scalable DSP Core Architecture
//   Addressing Compiler Requirements", section 2.2: guard bits that differ from the sign bit).
// - ACC.SRA, ACC.RND, ACC.EXT, ACC.EXT.P: od_mac_ext on port A (and port B for the pair):
//   shift, rounding (section 2.3 of the same document), clamp or wrap to 32 or 16 bits.
// - MULHR: the rows are the four partial products; their own 48-bit sum with the rounding
//   constant gives the exactly rounded Q31 product, clamped at +2^31.
// result_o holds an accumulator value, or a GPR value sign-extended to 40 bits. sat_o is set
// when the result was clamped. Each class has one carry chain (the 40-bit sum, the 40-bit
// rounding increment or the 48-bit product sum), followed only by multiplexers.
// Combinational (E2: forwarding mux, carry-save sum and adder, clamp, within 2.5 ns).
module od_mac_acc
  import od_pkg::*;
(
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
  // shift, rounding and extract controls
  input  logic [4:0]       shamt_i,        // ACC.EXT/EXT.P shift, ACC.SRA/SLL/RND amount
  input  logic [1:0]       rnd_i,          // 00 truncate, 01 two's complement, 10 convergent
  input  logic             ext_sat_i,      // ACC.EXT, EXT.P: clamp instead of wrap
  input  logic             ext_half_i,     // ACC.EXT: 16-bit result
  input  logic             mulh_conv_i,    // MULHRC.WQ: convergent rounding
  // operands
  input  logic [ACC_W-1:0] row_i [4],      // E1 rows
  input  logic             cin_i,          // E1 carry-in
  input  logic [31:0]      wdata_i,        // rs1 value of ACC.WLO/WHI
  input  logic [ACC_W-1:0] acc_a_i,
  input  logic [ACC_W-1:0] acc_b_i,
  // result: accumulator value, or the GPR value sign-extended
  output logic [ACC_W-1:0] result_o,
  output logic             sat_o
);

  localparam int unsigned SUM_W = ACC_W;  // the accumulate wraps in 40 bits
  localparam int unsigned MULH_W = 48;  // product bits [63:16]; bits [15:0] are row 3's

  if (ACC_W != 40) begin : gen_acc_w_check
    $fatal(1, "od_mac_acc: the guard-bit logic assumes a 40-bit accumulator");
  end

  // ------------------------------------------------------------------------------------------
  // Accumulate
  // ------------------------------------------------------------------------------------------
  logic [SUM_W-1:0] base;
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

  assign term_b = sel_add_i ? acc_b_i : '0;
  assign sum = base + row_i[0] + row_i[1] + row_i[2] + row_i[3] + term_b +
               {{(SUM_W - 1) {1'b0}}, cin_i};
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
  // MULHR: P = M1 * 2^32 + (M2 + M3) * 2^16 + M0; r = floor((P + 2^30) / 2^31). P[15:0] is
  // M0[15:0] alone, so the sum covers bits [63:16]. Convergent rounding clears bit 0 of r when
  // the discarded bits of P were exactly one half, (P + 2^30)[30:0] = 0.
  // ------------------------------------------------------------------------------------------
  logic [MULH_W-1:0] mulh_sum;
  logic              mulh_half;
  logic              mulh_ovf;
  logic [31:0]       mulh_res;

  assign mulh_sum = {row_i[0][31:0], 16'd0} + MULH_W'($signed(row_i[1])) +
                    MULH_W'($signed(row_i[2])) + MULH_W'(row_i[3][ACC_W-1:16]) +
                    MULH_W'(1 << 14);
  assign mulh_half = (mulh_sum[14:0] == '0) && (row_i[3][15:0] == '0);
  assign mulh_ovf = (mulh_sum[MULH_W-1] != mulh_sum[MULH_W-2]);

  always_comb begin
    mulh_res = mulh_sum[MULH_W-2:15];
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
    sat_o = (sel_mac_i & mac_sat) | (sel_ext_i & ext_sat_a) |
            (sel_extp_i & (ext_sat_a | ext_sat_b)) | (sel_mulh_i & mulh_ovf);
  end

  // ACC.CLR selects nothing: the AND-OR gives 0. ACC.EXT.P takes 16 bits of port B.
  logic unused_sel_clr;
  logic unused_ext_b;
  assign unused_sel_clr = sel_clr_i;
  assign unused_ext_b = ^ext_res_b[31:16];

`ifdef OD_ASSERT_ON
  // Combinational unit: immediate checks whenever an input changes. The one-hot property of
  // the select is checked by the instantiating stage together with its valid bit; here a
  // defined operation with known operands must give a known result.
  logic [10:0] sel_vec;
  logic        ctrl_known;
  logic        opnd_known;
  assign sel_vec = {sel_mac_i, sel_clr_i, sel_wlo_i, sel_whi_i, sel_sra_i, sel_sll_i, sel_add_i,
                    sel_ext_i, sel_rnd_i, sel_extp_i, sel_mulh_i};
  assign ctrl_known = !$isunknown({sel_vec, sub_i, zero_base_i, sat_i, shamt_i, rnd_i,
                                   mulh_conv_i});
  assign opnd_known = !$isunknown({ext_sat_i, ext_half_i, row_i[0], row_i[1], row_i[2],
                                   row_i[3], cin_i, wdata_i, acc_a_i, acc_b_i});
  always_comb begin
    if ($onehot(sel_vec) && ctrl_known && opnd_known) begin
      assert (!$isunknown({result_o, sat_o}))
      else $error("od_mac_acc: unknown result with known inputs");
    end
  end
`endif

endmodule
