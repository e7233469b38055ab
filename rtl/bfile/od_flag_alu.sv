// od_flag_alu: value written to a static flag of the branch file by a custom-2 instruction.
//
// funct3 000 CMP.cond compares rs1 with rs2; funct3 001 CMPI.cond compares rs1 with the
// rs2 field as a sign-extended 5-bit immediate (zero-extended for TST); cond (sub) is
// 0 EQ, 1 NE, 2 LT, 3 GE, 4 LTU, 5 GEU, 6 TST (rs1 & rs2 != 0). funct3 010 combines flags:
// sub 0 FAND, 1 FOR, 2 FXOR of f[rs1 field] and f[rs2 field], 3 FNOT of f[rs1 field],
// 4 FSET, 5 FCLR. funct3 011 FGET copies Z (sub 0, 3), N (1, 4) or V (2, 5) of the flag
// register (a GPR or an accumulator, chosen in decode). funct3 100 CMPL.cond.B and 101
// CMPL.cond.H compare byte or halfword lanes with the same conditions into lmask_o (f4..f7,
// lane i of bytes in bit i, lane i of halfwords in bits 2i and 2i + 1), each lane with its
// own narrow comparator. Reserved encodings are illegal in decode and give flag_o = 0 here.
// One unsigned comparator serves both orderings (signed order flips the sign bits); equality
// and TST use their own reduction trees so that they do not wait for the carry chain. The
// caller writes flag_o to f[rd field].
//
// Combinational (E1, one cycle); no handshake.
module od_flag_alu
  import od_pkg::*;
(
  // clock and reset, used only by the assertions (no state)
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // operation: funct3 and sub of the custom-2 encoding
  input  od_dsp_op_t            op_i,
  // register operands rs1 and rs2 (after forwarding)
  input  logic [31:0]           a_i,
  input  logic [31:0]           b_i,
  // encoding fields: flag indices (flag ops) and the 5-bit immediate (CMPI)
  input  logic [4:0]            rs1_field_i,
  input  logic [4:0]            rs2_field_i,
  // static flags and the flag register's Z, N, V seen by the instruction (after forwarding)
  input  logic [NUM_SFLAGS-1:0] sflags_i,
  input  logic                  z_i,
  input  logic                  n_i,
  input  logic                  v_i,
  // value for f[rd field]; lane mask of CMPL for f4..f7
  output logic                  flag_o,
  output logic [3:0]            lmask_o
);

  // funct3 of the custom-2 table.
  localparam logic [2:0] F3_CMP = 3'b000;
  localparam logic [2:0] F3_CMPI = 3'b001;
  localparam logic [2:0] F3_FLOP = 3'b010;
  localparam logic [2:0] F3_FGET = 3'b011;
  localparam logic [2:0] F3_CMPL_B = 3'b100;
  localparam logic [2:0] F3_CMPL_H = 3'b101;

  // Compare conditions (sub field).
  localparam logic [2:0] COND_EQ = 3'd0;
  localparam logic [2:0] COND_NE = 3'd1;
  localparam logic [2:0] COND_LT = 3'd2;
  localparam logic [2:0] COND_GE = 3'd3;
  localparam logic [2:0] COND_LTU = 3'd4;
  localparam logic [2:0] COND_GEU = 3'd5;
  localparam logic [2:0] COND_TST = 3'd6;

  // Flag operations (sub field).
  localparam logic [2:0] FOP_AND = 3'd0;
  localparam logic [2:0] FOP_OR = 3'd1;
  localparam logic [2:0] FOP_XOR = 3'd2;
  localparam logic [2:0] FOP_NOT = 3'd3;
  localparam logic [2:0] FOP_SET = 3'd4;
  localparam logic [2:0] FOP_CLR = 3'd5;

  logic [31:0] opd_b;         // second compare operand: rs2 or the immediate
  logic        cmp_signed;    // LT, GE order the operands as signed numbers
  logic [31:0] ord_a;         // operands mapped so that unsigned order is the selected order
  logic [31:0] ord_b;
  logic        less;          // a < b in the selected order
  logic        equal;
  logic        test;          // a & b != 0
  logic        cmp_flag;
  logic        flag_a;        // f[rs1 field]
  logic        flag_b;        // f[rs2 field]
  logic        flop_flag;
  logic        fget_flag;     // Z, N or V of the flag register

  // Second operand. TST zero-extends the immediate; every other condition sign-extends it.
  always_comb begin
    opd_b = b_i;
    if (op_i.funct3 == F3_CMPI) begin
      if (op_i.sub == COND_TST) begin
        opd_b = {27'd0, rs2_field_i};
      end else begin
        opd_b = {{27{rs2_field_i[4]}}, rs2_field_i};
      end
    end
  end

  assign cmp_signed = (op_i.sub == COND_LT) || (op_i.sub == COND_GE);
  assign ord_a = {a_i[31] ^ cmp_signed, a_i[30:0]};
  assign ord_b = {opd_b[31] ^ cmp_signed, opd_b[30:0]};
  assign less = (ord_a < ord_b);
  assign equal = (a_i == opd_b);
  assign test = |(a_i & opd_b);

  always_comb begin
    unique case (op_i.sub)
      COND_EQ:  cmp_flag = equal;
      COND_NE:  cmp_flag = !equal;
      COND_LT:  cmp_flag = less;
      COND_GE:  cmp_flag = !less;
      COND_LTU: cmp_flag = less;
      COND_GEU: cmp_flag = !less;
      COND_TST: cmp_flag = test;
      default:  cmp_flag = 1'b0;
    endcase
  end

  // Decode checks that the upper bits of a flag index field are zero.
  logic unused_rs1_field_hi;
  assign unused_rs1_field_hi = ^rs1_field_i[4:3];

  assign flag_a = sflags_i[rs1_field_i[2:0]];
  assign flag_b = sflags_i[rs2_field_i[2:0]];

  always_comb begin
    unique case (op_i.sub)
      FOP_AND: flop_flag = flag_a & flag_b;
      FOP_OR:  flop_flag = flag_a | flag_b;
      FOP_XOR: flop_flag = flag_a ^ flag_b;
      FOP_NOT: flop_flag = !flag_a;
      FOP_SET: flop_flag = 1'b1;
      FOP_CLR: flop_flag = 1'b0;
      default: flop_flag = 1'b0;
    endcase
  end

  // FGET: sub 0..2 name Z, N, V of a GPR and sub 3..5 of an accumulator.
  always_comb begin
    unique case (op_i.sub)
      3'd0, 3'd3: fget_flag = z_i;
      3'd1, 3'd4: fget_flag = n_i;
      3'd2, 3'd5: fget_flag = v_i;
      default:    fget_flag = 1'b0;
    endcase
  end

  always_comb begin
    unique case (op_i.funct3)
      F3_CMP,
      F3_CMPI: flag_o = cmp_flag;
      F3_FLOP: flag_o = flop_flag;
      F3_FGET: flag_o = fget_flag;
      default: flag_o = 1'b0;
    endcase
  end

  // Lane compares of CMPL: one condition per lane on 8-bit or 16-bit values.
  function automatic logic lane_cond(input logic [2:0] cond, input logic sgn_a,
                                     input logic [15:0] a, input logic [15:0] b, input logic sgn_b);
    logic [16:0] oa;
    logic [16:0] ob;
    logic        lt;
    // sgn_a/sgn_b: the lane's sign bits, moved to bit 16 and flipped for signed order.
    oa = {sgn_a ^ ((cond == COND_LT) || (cond == COND_GE)), a};
    ob = {sgn_b ^ ((cond == COND_LT) || (cond == COND_GE)), b};
    lt = (oa < ob);
    unique case (cond)
      COND_EQ:  return (a == b) && (sgn_a == sgn_b);
      COND_NE:  return (a != b) || (sgn_a != sgn_b);
      COND_LT:  return lt;
      COND_GE:  return !lt;
      COND_LTU: return lt;
      COND_GEU: return !lt;
      COND_TST: return (|(a & b)) || (sgn_a && sgn_b);
      default:  return 1'b0;
    endcase
  endfunction

  logic [3:0] lane_b;  // byte lanes
  logic [1:0] lane_h;  // halfword lanes

  for (genvar i = 0; i < 4; i++) begin : gen_lane_b
    assign lane_b[i] = lane_cond(
        op_i.sub, a_i[8*i+7], {9'd0, a_i[8*i+6:8*i]}, {9'd0, b_i[8*i+6:8*i]}, b_i[8*i+7]
    );
  end
  for (genvar i = 0; i < 2; i++) begin : gen_lane_h
    assign lane_h[i] = lane_cond(
        op_i.sub, a_i[16*i+15], {1'b0, a_i[16*i+14:16*i]}, {1'b0, b_i[16*i+14:16*i]}, b_i[16*i+15]
    );
  end

  always_comb begin
    unique case (op_i.funct3)
      F3_CMPL_B: lmask_o = lane_b;
      F3_CMPL_H: lmask_o = {lane_h[1], lane_h[1], lane_h[0], lane_h[0]};
      default:   lmask_o = 4'b0000;
    endcase
  end

`ifdef OD_ASSERT_ON
  // Known inputs give a known flag.
  logic in_known;   // every input is known
  logic out_known;  // every output is known

  assign in_known = !$isunknown({op_i, a_i, b_i, rs1_field_i, rs2_field_i, sflags_i, z_i, n_i,
                                 v_i});
  assign out_known = !$isunknown({flag_o, lmask_o});

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!in_known || out_known))
  else $error("od_flag_alu: unknown flag with known inputs");
`endif

endmodule
