// od_mac: MAC unit of the DSP extension (custom-0): two 16x16 products, four 8x8, Q31 x Q15
// and Q31 x Q31 products, four 40-bit accumulators with 8 guard bits, saturation, rounding,
// extraction, the Q31 multiply-high into a GPR (rounded or floored); the exact-rule forms.
//
// Pipeline, for an op entering with e1_valid_i in cycle t (E1):
// - E1 (t): decode and products as four rows and a carry-in (od_mac_mult), registered into
//   E2 when e1_en_i. While e1_en_i is low the op stays in E1 and the caller holds the inputs.
// - E2 (first cycle u >= t+1 with e2_en_i): accumulate, shift, round or extract (od_mac_acc)
//   on the accumulators read from the file, or from the W register when W holds a write to
//   the same one (back-to-back MACs every cycle); registered into W when e2_en_i and not
//   e2_kill_i. With e2_en_i low the op stays in E2 and W takes a bubble.
// - W (u+1, always one cycle): w_acc_we_o / w_gpr_valid_o with the result and the flags Z, N,
//   V; the accumulator file is written at the end of the cycle unless w_kill_i. Forwarding
//   from W ignores w_kill_i: a kill in W also kills every younger op (e2_kill_i).
// With no stall, an op in E1 at t commits at the end of t+2; GPR results are in W at t+2.
// The caller squashes an op in E1 by not asserting e1_valid_i (there is no E1 kill), and never
// advances E1 into an occupied, stalled E2. acc_restore_i loads every accumulator (shadow-stack
// return) at the end of the cycle and takes priority over a W commit. Accumulators reset to 0.
module od_mac
  import od_pkg::*;
(
  input  logic               clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic               rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // E1: operation entry (valid only for UNIT_MAC instructions whose predicate is true)
  input  logic               e1_valid_i,
  input  od_dsp_op_t         e1_op_i,
  input  logic [1:0]         e1_acc_dst_i,
  input  logic [1:0]         e1_acc_src_i,
  input  logic [4:0]         e1_rs1_field_i,
  input  logic [4:0]         e1_rs2_field_i,
  input  logic [31:0]        e1_a_i,
  input  logic [31:0]        e1_b_i,
  // pipeline control: advance enables and squashes per stage
  input  logic               e1_en_i,     // E1 -> E2 register enable
  input  logic               e2_en_i,     // E2 -> W register enable
  input  logic               e2_kill_i,   // squash the op in E2
  input  logic               w_kill_i,    // squash the op in W (no commit)
  // W: commit and results
  output logic               w_gpr_valid_o,   // ACC.EXT result in W
  output logic [31:0]        w_gpr_result_o,
  output logic               w_acc_we_o,      // accumulator written at the end of this cycle
  output logic               w_z_o,            // dynamic flags of the W op
  output logic               w_n_o,
  output logic               w_v_o,
  // architectural accumulators (after commit), for the shadow stack and debug
  output logic [ACC_W-1:0]   acc_o [NUM_ACC],
  input  logic               acc_restore_i,   // load all accumulators (shadow-stack return)
  input  logic [ACC_W-1:0]   acc_restore_data_i [NUM_ACC]
);

  localparam int unsigned NUM_ROWS = 4;
  localparam int unsigned RSEL_W = NUM_ACC + 1;  // read select: W register, then a3..a0

  // funct3 of the custom-0 table.
  localparam logic [2:0] F3_MAC = 3'b000;
  localparam logic [2:0] F3_MACS = 3'b001;  // saturating accumulate
  localparam logic [2:0] F3_ACC = 3'b010;
  localparam logic [2:0] F3_EXT = 3'b011;  // GPR results
  localparam logic [2:0] F3_WH = 3'b100;  // Q31 x Q15
  localparam logic [2:0] F3_WHS = 3'b101;
  localparam logic [2:0] F3_DOT = 3'b110;  // dot products, SAD, Q31 x Q31
  localparam logic [2:0] F3_DOTS = 3'b111;

  // sub of the multiply-accumulate family (sub 0 is MAC2.H).
  localparam logic [2:0] MOP_MSU = 3'd1;
  localparam logic [2:0] MOP_MUL = 3'd2;
  localparam logic [2:0] MOP_MACQ = 3'd3;
  localparam logic [2:0] MOP_MSUQ = 3'd4;
  localparam logic [2:0] MOP_MULQ = 3'd5;
  localparam logic [2:0] MOP_DOT = 3'd6;
  localparam logic [2:0] MOP_DOTSU = 3'd7;

  // sub of funct3 110/111.
  localparam logic [2:0] DOP_BUU = 3'd0;
  localparam logic [2:0] DOP_HBL = 3'd1;
  localparam logic [2:0] DOP_HBH = 3'd2;
  localparam logic [2:0] DOP_SAD = 3'd3;
  localparam logic [2:0] DOP_MACWW = 3'd4;
  localparam logic [2:0] DOP_MSUWW = 3'd5;
  localparam logic [2:0] DOP_MULWW = 3'd6;

  // sub of the accumulator operations and of funct3 011.
  localparam logic [2:0] AOP_CLR = 3'd0;
  localparam logic [2:0] AOP_WLO = 3'd1;
  localparam logic [2:0] AOP_WHI = 3'd2;
  localparam logic [2:0] AOP_SRA = 3'd3;
  localparam logic [2:0] AOP_SLL = 3'd4;
  localparam logic [2:0] AOP_ADD = 3'd5;
  localparam logic [2:0] AOP_RND = 3'd6;
  localparam logic [2:0] XOP_W32 = 3'd0;
  localparam logic [2:0] XOP_W16 = 3'd1;
  localparam logic [2:0] XOP_PAIR = 3'd2;
  localparam logic [2:0] XOP_MULHR = 3'd3;
  localparam logic [2:0] XOP_MULHRC = 3'd4;
  localparam logic [2:0] XOP_MULH = 3'd5;

  // xop (rd[4:2]) of the multiply-accumulate families: 0 the base table; every other value
  // that decodes is an exact-rule form (3), 2 the rounded Q31 x Q31 forms.
  localparam logic [2:0] XO_BASE = 3'd0;
  localparam logic [2:0] XO_WWR = 3'd2;
  localparam logic [2:0] XO_ETSI = 3'd5;  // funct3 001 only: LMAC.L/H, LMSU.L/H, LMULT.L
  localparam logic [2:0] EOP_LMSU_L = 3'd2;
  localparam logic [2:0] EOP_LMSU_H = 3'd3;
  localparam logic [2:0] EOP_LMULT = 3'd4;

  // Multiplier modes and b-operand forms (od_mac_mult).
  localparam logic [2:0] MODE_H = 3'd0;
  localparam logic [2:0] MODE_DOT = 3'd1;
  localparam logic [2:0] MODE_SAD = 3'd2;
  localparam logic [2:0] MODE_WH = 3'd3;
  localparam logic [2:0] MODE_WW = 3'd4;
  localparam logic [2:0] MODE_MULH = 3'd5;
  localparam logic [2:0] MODE_ETSI = 3'd6;
  localparam logic [2:0] MODE_NONE = 3'd7;  // rows zero (accumulator operations)
  localparam logic [1:0] BSEL_HALVES = 2'd0;
  localparam logic [1:0] BSEL_BYTES_LO = 2'd1;
  localparam logic [1:0] BSEL_BYTES_HI = 2'd2;
  localparam logic [1:0] BSEL_ONE_HALF = 2'd3;
  localparam logic [1:0] RND_TWOS = 2'b01;
  localparam logic [1:0] RND_CONV = 2'b10;

  // Operation class, one-hot for a defined operation.
  typedef enum logic [10:0] {
    CLS_NONE = 11'b000_0000_0000,
    CLS_MAC  = 11'b000_0000_0001,
    CLS_CLR  = 11'b000_0000_0010,
    CLS_WLO  = 11'b000_0000_0100,
    CLS_WHI  = 11'b000_0000_1000,
    CLS_SRA  = 11'b000_0001_0000,
    CLS_SLL  = 11'b000_0010_0000,
    CLS_ADD  = 11'b000_0100_0000,
    CLS_EXT  = 11'b000_1000_0000,
    CLS_RND  = 11'b001_0000_0000,
    CLS_EXTP = 11'b010_0000_0000,
    CLS_MULH = 11'b100_0000_0000
  } cls_e;

  // Control carried from E1 into E2.
  typedef struct packed {
    cls_e       cls;
    logic       sub;        // MSU forms
    logic       zero_base;  // MUL forms
    logic       sat;        // saturating accumulate
    logic       exact;      // exact rules (xop 2, 3): 41-bit clamp, wrap flagged in V
    logic       wide;       // raw Q31 x Q31 partial products (exact forms, MULHR, MULH)
    logic       rnd_half;   // wide: rounding constant 2^30
    logic [1:0] dst;        // accumulator written
    logic [1:0] idx_a;      // read port A: destination, or the source of ACC.EXT
    logic [1:0] idx_b;      // read port B: source of ACC.ADD, second one of ACC.EXT.P
    logic [4:0] shamt;
    logic [1:0] rnd;
    logic       ext_sat;
    logic       ext_half;
    logic       mulh_conv;
  } e2_ctrl_t;

  // Multiplier control, used in E1 only.
  typedef struct packed {
    logic [2:0] mode;
    logic       frac;
    logic [1:0] bsel;
    logic       half;
    logic       a_unsigned;
    logic       b_unsigned;
    logic [1:0] rnd;
    logic       lane;
  } mult_ctrl_t;

  // ------------------------------------------------------------------------------------------
  // E1: decode
  // ------------------------------------------------------------------------------------------
  e2_ctrl_t   e1_ctrl;
  mult_ctrl_t e1_mult;
  logic [2:0] e1_sub;

  assign e1_sub = e1_op_i.sub;

  logic e1_exact;

  assign e1_exact = (e1_op_i.xop != XO_BASE);

  // Accumulator operations and GPR results (funct3 010, 011).
  always_comb begin
    e1_ctrl = '0;
    e1_ctrl.cls = CLS_NONE;
    e1_ctrl.dst = e1_acc_dst_i;
    e1_ctrl.idx_a = e1_acc_dst_i;
    e1_ctrl.idx_b = e1_acc_src_i;
    e1_ctrl.shamt = e1_rs2_field_i;
    e1_ctrl.ext_sat = e1_rs2_field_i[2];
    e1_mult = '0;
    e1_mult.mode = MODE_NONE;
    e1_mult.bsel = BSEL_HALVES;
    unique case (e1_op_i.funct3)
      F3_MAC, F3_MACS: begin
        e1_ctrl.cls = CLS_MAC;
        e1_ctrl.sat = e1_op_i.funct3[0];
        e1_ctrl.exact = e1_exact;
        e1_mult.mode = MODE_H;
        e1_ctrl.sub = (e1_sub == MOP_MSU) || (e1_sub == MOP_MSUQ);
        e1_ctrl.zero_base = (e1_sub == MOP_MUL) || (e1_sub == MOP_MULQ);
        e1_mult.frac = (e1_sub == MOP_MACQ) || (e1_sub == MOP_MSUQ) || (e1_sub == MOP_MULQ);
        if ((e1_sub == MOP_DOT) || (e1_sub == MOP_DOTSU)) begin
          e1_mult.mode = MODE_DOT;
          e1_mult.a_unsigned = (e1_sub == MOP_DOTSU);
        end
        if (e1_op_i.xop == XO_ETSI) begin  // one lane per instruction, L_mult then L_add
          e1_mult.mode = MODE_ETSI;
          e1_mult.frac = 1'b0;
          e1_mult.lane = e1_sub[0];
          e1_ctrl.sub = (e1_sub == EOP_LMSU_L) || (e1_sub == EOP_LMSU_H);
          e1_ctrl.zero_base = (e1_sub == EOP_LMULT);
        end
      end
      F3_WH, F3_WHS: begin  // sub[0] half of rs2; sub[2:1] MAC, MSU, MAC two's, MAC conv.
        e1_ctrl.cls = CLS_MAC;
        e1_ctrl.sat = e1_op_i.funct3[0];
        e1_ctrl.exact = e1_exact;
        e1_ctrl.sub = (e1_sub[2:1] == 2'b01);
        e1_mult.mode = MODE_WH;
        e1_mult.bsel = BSEL_ONE_HALF;
        e1_mult.half = e1_sub[0];
        e1_mult.rnd = !e1_sub[2] ? 2'b00 : (e1_sub[1] ? RND_CONV : RND_TWOS);
      end
      F3_DOT, F3_DOTS: begin
        e1_ctrl.cls = CLS_MAC;
        e1_ctrl.sat = e1_op_i.funct3[0];
        e1_ctrl.exact = e1_exact;
        e1_ctrl.sub = (e1_sub == DOP_MSUWW);
        e1_ctrl.zero_base = (e1_sub == DOP_MULWW);
        e1_mult.mode = MODE_H;
        unique case (e1_sub)
          DOP_BUU: begin
            e1_mult.mode = MODE_DOT;
            e1_mult.a_unsigned = 1'b1;
            e1_mult.b_unsigned = 1'b1;
          end
          DOP_HBL: e1_mult.bsel = BSEL_BYTES_LO;
          DOP_HBH: e1_mult.bsel = BSEL_BYTES_HI;
          DOP_SAD: e1_mult.mode = MODE_SAD;
          DOP_MACWW, DOP_MSUWW, DOP_MULWW: begin
            // xop 0: each partial product floored on its own (MODE_WW); xop 2, 3: the raw
            // partial products, summed exactly in E2 (floor, or rounded for xop 2).
            e1_mult.mode = e1_exact ? MODE_MULH : MODE_WW;
            e1_ctrl.wide = e1_exact;
            e1_ctrl.rnd_half = (e1_op_i.xop == XO_WWR);
          end
          default: begin
            e1_ctrl.cls = CLS_NONE;
            e1_mult.mode = MODE_NONE;
          end
        endcase
      end
      F3_ACC: begin
        unique case (e1_sub)
          AOP_CLR: e1_ctrl.cls = CLS_CLR;
          AOP_WLO: e1_ctrl.cls = CLS_WLO;
          AOP_WHI: e1_ctrl.cls = CLS_WHI;
          AOP_SRA: e1_ctrl.cls = CLS_SRA;
          AOP_SLL: e1_ctrl.cls = CLS_SLL;
          AOP_ADD: e1_ctrl.cls = CLS_ADD;
          AOP_RND: begin
            e1_ctrl.cls = CLS_RND;
            e1_ctrl.rnd = e1_rs1_field_i[1:0];
          end
          default: e1_ctrl.cls = CLS_NONE;
        endcase
      end
      F3_EXT: begin
        e1_ctrl.idx_a = e1_acc_src_i;
        e1_ctrl.idx_b = {e1_acc_src_i[1], 1'b1};
        e1_ctrl.shamt = e1_rs1_field_i;
        e1_ctrl.rnd = e1_rs2_field_i[4:3];
        e1_ctrl.ext_half = (e1_sub == XOP_W16) || (e1_sub == XOP_PAIR);
        unique case (e1_sub)
          XOP_W32, XOP_W16: e1_ctrl.cls = CLS_EXT;
          XOP_PAIR: e1_ctrl.cls = CLS_EXTP;
          XOP_MULHR, XOP_MULHRC, XOP_MULH: begin
            e1_ctrl.cls = CLS_MULH;
            e1_ctrl.zero_base = 1'b1;
            e1_ctrl.wide = 1'b1;
            e1_ctrl.rnd_half = (e1_sub != XOP_MULH);
            e1_ctrl.mulh_conv = (e1_sub == XOP_MULHRC);
            e1_mult.mode = MODE_MULH;
          end
          default: e1_ctrl.cls = CLS_NONE;
        endcase
      end
      default: e1_ctrl.cls = CLS_NONE;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // E1: products
  // ------------------------------------------------------------------------------------------
  logic [ACC_W-1:0] e1_row [NUM_ROWS];
  logic             e1_cin;
  logic             e1_psat;

  od_mac_mult #(
    .RowW(ACC_W)
  ) u_mult (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .mode_i       (e1_mult.mode),
    .frac_i       (e1_mult.frac),
    .bsel_i       (e1_mult.bsel),
    .half_i       (e1_mult.half),
    .a_unsigned_i (e1_mult.a_unsigned),
    .b_unsigned_i (e1_mult.b_unsigned),
    .rnd_i        (e1_mult.rnd),
    .lane_i       (e1_mult.lane),
    .a_i          (e1_a_i),
    .b_i          (e1_b_i),
    .row_o        (e1_row),
    .cin_o        (e1_cin),
    .psat_o       (e1_psat)
  );

  // ------------------------------------------------------------------------------------------
  // E1 -> E2 register
  // ------------------------------------------------------------------------------------------
  logic              e2_valid_d;
  logic              e2_valid_q;
  logic              e2_load;     // E2 data registers take the E1 op
  e2_ctrl_t          e2_ctrl_q;
  logic [ACC_W-1:0]  e2_row_q [NUM_ROWS];
  logic              e2_cin_q;
  logic              e2_psat_q;
  logic [31:0]       e2_wdata_q;

  // An op leaves E2 when e2_en_i is set or when it is killed; E1 fills E2 when e1_en_i is set.
  always_comb begin
    if (e1_en_i) begin
      e2_valid_d = e1_valid_i;
    end else if (e2_en_i || e2_kill_i) begin
      e2_valid_d = 1'b0;
    end else begin
      e2_valid_d = e2_valid_q;
    end
  end

  assign e2_load = e1_en_i && e1_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= e2_valid_d;
    end
  end

  // Datapath: loaded only with a valid op, no reset.
  always_ff @(posedge clk_i) begin
    if (e2_load) begin
      e2_ctrl_q <= e1_ctrl;
      e2_row_q <= e1_row;
      e2_cin_q <= e1_cin;
      e2_psat_q <= e1_psat;
      e2_wdata_q <= e1_a_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // E2: accumulator read with forwarding from W
  // ------------------------------------------------------------------------------------------
  // The read selects are one-hot over {W register, a3..a0} and registered, so that no index
  // compare sits in front of the E2 adder. An op entering E2 forwards from W when the op now
  // in E2 writes its accumulator and moves to W in the same cycle (w_valid_d). While an op
  // waits in E2, W takes bubbles and the file holds every older write: its selects turn to
  // the file. Forwarding ignores w_kill_i: a kill in W also kills every younger op.
  logic [ACC_W-1:0]  acc_q [NUM_ACC];
  logic              w_valid_d;
  logic              w_valid_q;
  logic              w_acc_q;      // W op writes an accumulator
  logic              w_gpr_q;      // W op is ACC.EXT
  logic [1:0]        w_dst_q;
  logic [ACC_W-1:0]  w_res_q;
  logic              w_sat_q;
  logic              e2_writes_acc;
  logic              e2_gpr;       // E2 op writes a GPR (ACC.EXT, ACC.EXT.P, MULHR)
  logic [RSEL_W-1:0] e1_rsel_a;
  logic [RSEL_W-1:0] e1_rsel_b;
  logic [RSEL_W-1:0] e2_rsel_a_d;
  logic [RSEL_W-1:0] e2_rsel_b_d;
  logic [RSEL_W-1:0] e2_rsel_a_q;
  logic [RSEL_W-1:0] e2_rsel_b_q;
  logic              e2_rsel_en;
  logic [ACC_W-1:0]  e2_acc_a;
  logic [ACC_W-1:0]  e2_acc_b;

  function automatic logic [RSEL_W-1:0] read_sel(input logic from_w, input logic [1:0] idx);
    return from_w ? {1'b1, {NUM_ACC{1'b0}}} : {1'b0, NUM_ACC'(1) << idx};
  endfunction

  assign w_valid_d = e2_en_i && e2_valid_q && !e2_kill_i;
  assign e2_gpr = (e2_ctrl_q.cls == CLS_EXT) || (e2_ctrl_q.cls == CLS_EXTP) ||
                  (e2_ctrl_q.cls == CLS_MULH);
  assign e2_writes_acc = !e2_gpr && (e2_ctrl_q.cls != CLS_NONE);
  assign e1_rsel_a = read_sel(w_valid_d && e2_writes_acc && (e2_ctrl_q.dst == e1_ctrl.idx_a),
                              e1_ctrl.idx_a);
  assign e1_rsel_b = read_sel(w_valid_d && e2_writes_acc && (e2_ctrl_q.dst == e1_ctrl.idx_b),
                              e1_ctrl.idx_b);
  assign e2_rsel_a_d = e2_load ? e1_rsel_a : read_sel(1'b0, e2_ctrl_q.idx_a);
  assign e2_rsel_b_d = e2_load ? e1_rsel_b : read_sel(1'b0, e2_ctrl_q.idx_b);
  assign e2_rsel_en = e2_load || (e2_valid_q && !e2_en_i);

  always_ff @(posedge clk_i) begin
    if (e2_rsel_en) begin
      e2_rsel_a_q <= e2_rsel_a_d;
      e2_rsel_b_q <= e2_rsel_b_d;
    end
  end

  always_comb begin
    e2_acc_a = {ACC_W{e2_rsel_a_q[NUM_ACC]}} & w_res_q;
    e2_acc_b = {ACC_W{e2_rsel_b_q[NUM_ACC]}} & w_res_q;
    for (int unsigned i = 0; i < NUM_ACC; i++) begin
      e2_acc_a |= {ACC_W{e2_rsel_a_q[i]}} & acc_q[i];
      e2_acc_b |= {ACC_W{e2_rsel_b_q[i]}} & acc_q[i];
    end
  end

  // ------------------------------------------------------------------------------------------
  // E2: accumulate, shift, extract
  // ------------------------------------------------------------------------------------------
  logic [ACC_W-1:0] e2_res;
  logic             e2_sat;

  od_mac_acc u_acc (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .sel_mac_i   (e2_ctrl_q.cls[0]),
    .sel_clr_i   (e2_ctrl_q.cls[1]),
    .sel_wlo_i   (e2_ctrl_q.cls[2]),
    .sel_whi_i   (e2_ctrl_q.cls[3]),
    .sel_sra_i   (e2_ctrl_q.cls[4]),
    .sel_sll_i   (e2_ctrl_q.cls[5]),
    .sel_add_i   (e2_ctrl_q.cls[6]),
    .sel_ext_i   (e2_ctrl_q.cls[7]),
    .sel_rnd_i   (e2_ctrl_q.cls[8]),
    .sel_extp_i  (e2_ctrl_q.cls[9]),
    .sel_mulh_i  (e2_ctrl_q.cls[10]),
    .sub_i       (e2_ctrl_q.sub),
    .zero_base_i (e2_ctrl_q.zero_base),
    .sat_i       (e2_ctrl_q.sat),
    .exact_i     (e2_ctrl_q.exact),
    .wide_i      (e2_ctrl_q.wide),
    .rnd_half_i  (e2_ctrl_q.rnd_half),
    .shamt_i     (e2_ctrl_q.shamt),
    .rnd_i       (e2_ctrl_q.rnd),
    .ext_sat_i   (e2_ctrl_q.ext_sat),
    .ext_half_i  (e2_ctrl_q.ext_half),
    .mulh_conv_i (e2_ctrl_q.mulh_conv),
    .row_i       (e2_row_q),
    .cin_i       (e2_cin_q),
    .psat_i      (e2_psat_q),
    .wdata_i     (e2_wdata_q),
    .acc_a_i     (e2_acc_a),
    .acc_b_i     (e2_acc_b),
    .result_o    (e2_res),
    .sat_o       (e2_sat)
  );

  // ------------------------------------------------------------------------------------------
  // E2 -> W register
  // ------------------------------------------------------------------------------------------
  logic w_load;

  assign w_load = w_valid_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else begin
      w_valid_q <= w_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_acc_q <= e2_writes_acc;
      w_gpr_q <= e2_gpr;
      w_dst_q <= e2_ctrl_q.dst;
      w_res_q <= e2_res;
      w_sat_q <= e2_sat;
    end
  end

  // ------------------------------------------------------------------------------------------
  // W: commit and outputs
  // ------------------------------------------------------------------------------------------
  assign w_acc_we_o = w_valid_q && w_acc_q && !w_kill_i;
  assign w_gpr_valid_o = w_valid_q && w_gpr_q && !w_kill_i;
  assign w_gpr_result_o = w_res_q[31:0];
  // An ACC.EXT result is held sign-extended, so bit 39 and the 40-bit zero test serve both.
  assign w_z_o = (w_res_q == '0);
  assign w_n_o = w_res_q[ACC_W-1];
  assign w_v_o = w_sat_q;

  // Accumulator file: architectural state, reset to zero.
  for (genvar i = 0; i < NUM_ACC; i++) begin : gen_acc
    logic acc_we;
    assign acc_we = w_acc_we_o && (w_dst_q == 2'(i));
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_q[i] <= '0;
      end else if (acc_restore_i) begin
        acc_q[i] <= acc_restore_data_i[i];
      end else if (acc_we) begin
        acc_q[i] <= w_res_q;
      end
    end
    assign acc_o[i] = acc_q[i];
  end

`ifdef OD_ASSERT_ON
  // Only defined custom-0 operations enter.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!e1_valid_i || (e1_ctrl.cls != CLS_NONE)))
  else $error("od_mac: reserved operation entered E1");
  // The source index of ACC.EXT and ACC.ADD comes from the fields the specification names.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!e1_valid_i || (e1_ctrl.cls != CLS_EXT) ||
                    (e1_acc_src_i == e1_rs2_field_i[1:0])))
  else $error("od_mac: ACC.EXT source is not rs2 field [1:0]");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!e1_valid_i || (e1_ctrl.cls != CLS_ADD) ||
                    (e1_acc_src_i == e1_rs1_field_i[1:0])))
  else $error("od_mac: ACC.ADD source is not rs1 field [1:0]");
  // E1 never advances into an occupied E2 that does not advance.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(e1_en_i && e2_valid_q && !e2_en_i && !e2_kill_i)))
  else $error("od_mac: E1 advanced into a stalled E2");
  // A kill in W also kills the younger op in E2 (forwarding from W ignores the kill).
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(w_kill_i && w_valid_q && e2_valid_q) || e2_kill_i))
  else $error("od_mac: W killed without killing E2");
  // Accumulator write only for a valid, un-killed op that writes an accumulator.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!w_acc_we_o || (w_valid_q && w_acc_q && !w_kill_i)))
  else $error("od_mac: accumulator write without a valid op");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(w_acc_we_o && w_gpr_valid_o)))
  else $error("od_mac: W op writes both a GPR and an accumulator");
  // A restore and a commit never coincide (the restore would drop the commit).
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(acc_restore_i && w_acc_we_o)))
  else $error("od_mac: accumulator restore during a commit");
  // One-hot operation class and accumulator read selects in E2.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!e2_valid_q || $onehot(e2_ctrl_q.cls)))
  else $error("od_mac: E2 operation class is not one-hot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!e2_valid_q || $onehot(e2_rsel_a_q)))
  else $error("od_mac: E2 read select A is not one-hot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!e2_valid_q || $onehot(e2_rsel_b_q)))
  else $error("od_mac: E2 read select B is not one-hot");
  // The registered forwarding select matches the W register contents.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!e2_valid_q || (e2_rsel_a_q[NUM_ACC] ==
                                    (w_valid_q && w_acc_q && (w_dst_q == e2_ctrl_q.idx_a)))))
  else $error("od_mac: E2 forwarding select A does not match W");
  // Known outputs when valid.
  logic w_result_known;
  logic w_valid_known;
  logic acc_known;
  assign w_result_known = !$isunknown({w_gpr_result_o, w_z_o, w_n_o, w_v_o, w_dst_q});
  assign w_valid_known = !$isunknown({w_acc_we_o, w_gpr_valid_o});
  assign acc_known = !$isunknown({acc_o[0], acc_o[1], acc_o[2], acc_o[3]});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(w_acc_we_o || w_gpr_valid_o) || w_result_known))
  else $error("od_mac: unknown W result");
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_known)
  else $error("od_mac: unknown W valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_known)
  else $error("od_mac: unknown accumulator");
  // Cover points of the test plan (doc/test_plan.rst, make coverage): in E2, ACC.EXT with each
  // rounding (rnd: 00 truncate, 01 two's complement, 10 convergent), with the 16-bit result and
  // clamped, ACC.RND convergent, a clamped saturating multiply-accumulate and MULHR.
  c_ext_trunc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (e2_valid_q && e2_en_i && (e2_ctrl_q.cls == CLS_EXT) && (e2_ctrl_q.rnd == 2'b00)));
  c_ext_twos :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (e2_valid_q && e2_en_i && (e2_ctrl_q.cls == CLS_EXT) && (e2_ctrl_q.rnd == 2'b01)));
  c_ext_conv :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (e2_valid_q && e2_en_i && (e2_ctrl_q.cls == CLS_EXT) && (e2_ctrl_q.rnd == 2'b10)));
  c_ext_half :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (e2_valid_q && e2_en_i && (e2_ctrl_q.cls == CLS_EXT) && e2_ctrl_q.ext_half));
  c_ext_clamped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (e2_valid_q && e2_en_i && (e2_ctrl_q.cls == CLS_EXT) && e2_sat));
  c_ext_half_clamped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (e2_valid_q && e2_en_i && (e2_ctrl_q.cls == CLS_EXT) && e2_ctrl_q.ext_half && e2_sat));
  c_ext_conv_clamped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (e2_valid_q && e2_en_i && (e2_ctrl_q.cls == CLS_EXT) && (e2_ctrl_q.rnd == 2'b10) && e2_sat));
  c_rnd_conv :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (e2_valid_q && e2_en_i && (e2_ctrl_q.cls == CLS_RND) && (e2_ctrl_q.rnd == 2'b10)));
  c_mac_clamped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (e2_valid_q && e2_en_i && (e2_ctrl_q.cls == CLS_MAC) && e2_ctrl_q.sat && e2_sat));
  c_mulh_clamped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (e2_valid_q && e2_en_i && (e2_ctrl_q.cls == CLS_MULH) && e2_sat));
`endif

endmodule
