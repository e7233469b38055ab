// od_simd_conv: lane conversions and rearrangements of the SIMD ALU (custom-1): absolute
// differences (ABSD.H, ABSDU.B), leading sign bits (CLS.W, CLS.H), byte-to-halfword widening
// (UNPK), saturating and unsigned-saturating narrowing (NARS, NARSU, 2x32 to 2x16 and 4x16 to
// 4x8) and the packs (PACK.H, PACKHH.H, PACKHL.H, PACKLH.H). Every result is formed; the SIMD
// ALU selects one. narrow_clamp_o flags the lanes a narrowing clamped (section 2.2,
// Saturation, of "Scalable DSP Core Architecture Addressing Compiler Requirements").
// Each path has at most one carry chain (the lane subtractors of the absolute differences).
// Combinational; no handshake.
module od_simd_conv (
  // clock and reset, used only by the assertions (no state)
  input  logic        clk_i,
  input  logic        rst_ni,
  // operands rs1 (a) and rs2 (b), and the variant field (rs2-field[1:0])
  input  logic [31:0] a_i,
  input  logic [31:0] b_i,
  input  logic [1:0]  imm_i,
  // variant selects
  input  logic [1:0]  pack_sel_i,      // 0 {b.h0, a.h0}, 1 {b.h1, a.h1}, 2 {b.h0, a.h1},
                                       // 3 {b.h1, a.h0}
  input  logic        narrow_bytes_i,  // 4x16 to 4x8 (else 2x32 to 2x16)
  input  logic        narrow_uns_i,    // unsigned saturation
  // results
  output logic [31:0] absd_h_o,        // ABSD.H
  output logic [31:0] absd_b_o,        // ABSDU.B
  output logic [31:0] cls_o,
  output logic [31:0] unpk_o,
  output logic [31:0] narrow_o,
  output logic [3:0]  narrow_clamp_o,  // per result lane: clamped
  output logic [31:0] pack_o
);

  localparam int unsigned NUM_BYTES = 4;
  localparam int unsigned NUM_HALVES = 2;
  localparam logic [1:0] PACK_HH = 2'd1;
  localparam logic [1:0] PACK_HL = 2'd2;
  localparam logic [1:0] PACK_LH = 2'd3;

  // ------------------------------------------------------------------------------------------
  // Absolute difference: both differences of every lane in parallel, the non-negative one
  // selected (ABSD.H on signed halfwords, ABSDU.B on unsigned bytes); no negation after a
  // subtraction
  // ------------------------------------------------------------------------------------------
  logic [31:0] absd_h;
  logic [31:0] absd_b;

  for (genvar h = 0; h < NUM_HALVES; h++) begin : gen_absd_h
    logic signed [16:0] d;
    logic        [15:0] rd;  // used only when non-negative: 16 bits suffice
    assign d = $signed({a_i[16*h+15], a_i[16*h+:16]}) - $signed({b_i[16*h+15], b_i[16*h+:16]});
    assign rd = b_i[16*h+:16] - a_i[16*h+:16];
    assign absd_h[16*h+:16] = d[16] ? rd : d[15:0];
  end

  for (genvar k = 0; k < NUM_BYTES; k++) begin : gen_absd_b
    logic [8:0] d;
    logic [7:0] rd;  // used only when non-negative
    assign d = {1'b0, a_i[8*k+:8]} - {1'b0, b_i[8*k+:8]};
    assign rd = b_i[8*k+:8] - a_i[8*k+:8];
    assign absd_b[8*k+:8] = d[8] ? rd : d[7:0];
  end

  // ------------------------------------------------------------------------------------------
  // Count leading sign bits: the leading zeros of rs1 XOR its sign, below the sign bit
  // ------------------------------------------------------------------------------------------
  // Leading zeros of a 31-bit value (31 for zero). A halfword lane is counted as its 15 bits
  // followed by ones, which bound the count at 15.
  function automatic logic [4:0] lead_zeros(input logic [30:0] v);
    logic [4:0] n;
    n = 5'd31;
    for (int i = 0; i <= 30; i++) begin
      if (v[i]) begin
        n = 5'(30 - i);
      end
    end
    return n;
  endfunction

  logic [31:0] cls_res;
  logic [30:0] sign_w;  // rs1 below its sign bit, XOR the sign
  logic [14:0] sign_h1;  // each halfword below its sign bit, XOR the sign
  logic [14:0] sign_h0;

  assign sign_w = a_i[30:0] ^ {31{a_i[31]}};
  assign sign_h1 = a_i[30:16] ^ {15{a_i[31]}};
  assign sign_h0 = a_i[14:0] ^ {15{a_i[15]}};

  always_comb begin
    if (imm_i[0]) begin  // CLS.H
      cls_res = {11'd0, lead_zeros({sign_h1, 16'hFFFF}), 11'd0, lead_zeros({sign_h0, 16'hFFFF})};
    end else begin  // CLS.W
      cls_res = {27'd0, lead_zeros(sign_w)};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Widening: two bytes of rs1 to halfwords, signed or unsigned (rs2-field[1:0])
  // ------------------------------------------------------------------------------------------
  logic [15:0] unpk_src;
  logic        unpk_signed;
  logic [31:0] unpk_res;

  assign unpk_src = imm_i[0] ? a_i[31:16] : a_i[15:0];
  assign unpk_signed = !imm_i[1];
  assign unpk_res = {{8{unpk_signed & unpk_src[15]}}, unpk_src[15:8],
                     {8{unpk_signed & unpk_src[7]}}, unpk_src[7:0]};

  // ------------------------------------------------------------------------------------------
  // Saturating narrowing: rs1 gives the low lanes, rs2 the high ones. A signed value fits n
  // bits when its bits above n-1 all equal bit n-1; an unsigned clamp also takes negatives to 0.
  // ------------------------------------------------------------------------------------------
  logic [31:0] narrow_res;
  logic [3:0]  narrow_clamp;
  logic [15:0] narrow_w [NUM_HALVES];
  logic [7:0]  narrow_b [NUM_BYTES];
  logic [1:0]  narrow_w_clamp;
  logic [3:0]  narrow_b_clamp;

  for (genvar h = 0; h < NUM_HALVES; h++) begin : gen_narrow_w
    logic [31:0] v;
    logic        fits_s;
    logic        fits_u;
    assign v = (h == 0) ? a_i : b_i;
    assign fits_s = (&v[31:15]) || !(|v[31:15]);
    assign fits_u = !(|v[31:16]);
    always_comb begin
      narrow_w[h] = v[15:0];
      narrow_w_clamp[h] = 1'b0;
      if (narrow_uns_i ? !fits_u : !fits_s) begin
        narrow_w_clamp[h] = 1'b1;
        if (narrow_uns_i) begin
          narrow_w[h] = v[31] ? 16'h0000 : 16'hFFFF;
        end else begin
          narrow_w[h] = v[31] ? 16'h8000 : 16'h7FFF;
        end
      end
    end
  end

  for (genvar k = 0; k < NUM_BYTES; k++) begin : gen_narrow_b
    logic [15:0] v;
    logic        fits_s;
    logic        fits_u;
    assign v = (k < 2) ? a_i[16*(k%2)+:16] : b_i[16*(k%2)+:16];
    assign fits_s = (&v[15:7]) || !(|v[15:7]);
    assign fits_u = !(|v[15:8]);
    always_comb begin
      narrow_b[k] = v[7:0];
      narrow_b_clamp[k] = 1'b0;
      if (narrow_uns_i ? !fits_u : !fits_s) begin
        narrow_b_clamp[k] = 1'b1;
        if (narrow_uns_i) begin
          narrow_b[k] = v[15] ? 8'h00 : 8'hFF;
        end else begin
          narrow_b[k] = v[15] ? 8'h80 : 8'h7F;
        end
      end
    end
  end

  always_comb begin
    if (narrow_bytes_i) begin
      narrow_res = {narrow_b[3], narrow_b[2], narrow_b[1], narrow_b[0]};
      narrow_clamp = narrow_b_clamp;
    end else begin
      narrow_res = {narrow_w[1], narrow_w[0]};
      narrow_clamp = {2'b00, narrow_w_clamp};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Packs
  // ------------------------------------------------------------------------------------------
  logic [31:0] pack_res;

  always_comb begin
    unique case (pack_sel_i)
      PACK_HH: pack_res = {b_i[31:16], a_i[31:16]};
      PACK_HL: pack_res = {b_i[15:0], a_i[31:16]};
      PACK_LH: pack_res = {b_i[31:16], a_i[15:0]};
      default: pack_res = {b_i[15:0], a_i[15:0]};
    endcase
  end

  assign absd_h_o = absd_h;
  assign absd_b_o = absd_b;
  assign cls_o = cls_res;
  assign unpk_o = unpk_res;
  assign narrow_o = narrow_res;
  assign narrow_clamp_o = narrow_clamp;
  assign pack_o = pack_res;

`ifdef OD_ASSERT_ON
  // Known inputs give known results.
  logic in_known;   // every input is known
  logic out_known;  // every output is known

  assign in_known = !$isunknown({a_i, b_i, imm_i, pack_sel_i, narrow_bytes_i, narrow_uns_i});
  assign out_known = !$isunknown({absd_h_o, absd_b_o, cls_o, unpk_o, narrow_o, narrow_clamp_o,
                                  pack_o});

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!in_known || out_known))
  else $error("od_simd_conv: unknown result with known inputs");
`endif

endmodule
