// od_agu: pointer registers p0..p7 of the DSP extension (pointer p, modifier m, base b,
// length l, mode) and the address generation of the pointer loads and stores and of the
// dual X/Y load, in pipe 0.
//
// E1: the pointer instruction reads the speculative pointer file, forms its addresses
// ([p], [p] then modify, modify then [p], [p + rs2]; the Y pointer of a dual load) and its
// update (post/pre-modify in the pointer's mode: linear p + m; modulo: t = p + m, minus l
// when t >= b + l, plus l when t < b; bit-reversed: b + reversed-carry sum of p - b and m
// over the bits below the highest set bit of l; modulo and bit-reversed with l = 0 are
// linear). PSET..PMODE write one field from rs1; PGET returns p. The speculative file takes
// the update at the end of E1 (e1_fire_i), so the next pointer instruction uses it with no
// stall: pre- and post-modify take no extra cycle.
// E2, W: the update travels with the instruction and is written into the architectural file
// at the end of W when the instruction retires (w_retire_i). A flush at W (flush_i) drops the
// updates in E2 and reloads the speculative file from the architectural one, including the
// commit of that cycle. The pointer file resets to zero.
// Combinational E1 outputs; no handshake.
module od_agu
  import od_pkg::*;
  import od_core_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  // E1: pointer instruction of pipe 0
  input  logic        e1_access_i,   // pointer load, store or dual load
  input  logic        e1_cfg_i,      // PSET, MSET, BSET, LSET, PMODE, PGET
  input  logic [2:0]  e1_sub_i,      // sub field: set-up field, Y post-modify
  input  od_amode_e   e1_amode_i,
  input  logic        e1_dual_i,
  input  logic [2:0]  e1_ptr_x_i,
  input  logic [2:0]  e1_ptr_y_i,
  input  logic [31:0] e1_rs1_i,      // set-up value
  input  logic [31:0] e1_rs2_i,      // index of [p + rs2]
  input  logic        e1_fire_i,     // the instruction leaves E1 enabled and not squashed
  output logic [31:0] e1_addr_x_o,
  output logic [31:0] e1_addr_y_o,
  output logic [31:0] e1_pget_o,
  // W
  input  logic        w_retire_i,    // the pipe-0 instruction in W retires
  input  logic        flush_i
);

  localparam logic [2:0] SubPget = 3'd5;
  localparam logic [2:0] SubPmode = 3'd4;

  typedef struct packed {
    logic [31:0] p;
    logic [31:0] m;
    logic [31:0] b;
    logic [31:0] l;
    logic [1:0]  mode;
  } ptr_t;

  ptr_t spec_q [NUM_PTR];
  ptr_t spec_d [NUM_PTR];
  ptr_t arch_q [NUM_PTR];
  ptr_t arch_d [NUM_PTR];

  // ------------------------------------------------------------------------------------------
  // Modify by the modifier in the pointer's mode
  // ------------------------------------------------------------------------------------------
  function automatic logic [31:0] modify(input ptr_t r);
    logic [31:0] t;
    logic [31:0] off;
    logic [31:0] mask;
    logic [31:0] sum;
    logic        carry;
    t = r.p + r.m;
    if ((r.mode == PMODE_MODULO) && (r.l != '0)) begin
      if (t >= r.b + r.l) begin
        t = t - r.l;
      end
      if (t < r.b) begin
        t = t + r.l;
      end
    end else if ((r.mode == PMODE_BITREV) && (r.l != '0)) begin
      // mask: the bits below the highest set bit of l. The carry runs from the top bit of
      // the mask down to bit 0 and leaves at bit 0.
      off = r.p - r.b;
      for (int i = 0; i < 32; i++) begin
        mask[i] = (i < 31) ? |(r.l >> (i + 1)) : 1'b0;
      end
      carry = 1'b0;
      sum = off;
      for (int i = 31; i >= 0; i--) begin
        if (mask[i]) begin
          sum[i] = off[i] ^ r.m[i] ^ carry;
          carry = (off[i] & r.m[i]) | (off[i] & carry) | (r.m[i] & carry);
        end else begin
          carry = 1'b0;
        end
      end
      t = r.b + sum;
    end
    return t;
  endfunction

  // ------------------------------------------------------------------------------------------
  // E1: addresses and update
  // ------------------------------------------------------------------------------------------
  ptr_t        rec_x;
  ptr_t        rec_y;
  logic [31:0] mod_x;
  logic [31:0] mod_y;
  od_ptr_upd_t e1_upd;

  assign rec_x = spec_q[e1_ptr_x_i];
  assign rec_y = spec_q[e1_ptr_y_i];
  assign mod_x = modify(rec_x);
  assign mod_y = modify(rec_y);

  always_comb begin
    unique case (e1_amode_i)
      AMODE_PTR_PRE: e1_addr_x_o = mod_x;
      AMODE_PTR_IDX: e1_addr_x_o = rec_x.p + e1_rs2_i;
      default: e1_addr_x_o = rec_x.p;
    endcase
  end

  assign e1_addr_y_o = rec_y.p;
  assign e1_pget_o = rec_x.p;

  always_comb begin
    e1_upd = '0;
    e1_upd.idx_x = e1_ptr_x_i;
    e1_upd.idx_y = e1_ptr_y_i;
    e1_upd.field_x = PF_P;
    e1_upd.val_x = mod_x;
    e1_upd.val_y = mod_y;
    if (e1_access_i) begin
      e1_upd.we_x = (e1_amode_i == AMODE_PTR_POST) || (e1_amode_i == AMODE_PTR_PRE);
      e1_upd.we_y = e1_dual_i && e1_sub_i[1];
    end else if (e1_cfg_i && (e1_sub_i != SubPget)) begin
      e1_upd.we_x = 1'b1;
      e1_upd.field_x = od_ptr_field_e'(e1_sub_i);
      e1_upd.val_x = e1_rs1_i;
      if (e1_sub_i == SubPmode) begin
        // Mode 3 is reserved and taken as linear.
        e1_upd.val_x = {30'h0, (e1_rs1_i[1:0] == 2'd3) ? PMODE_LINEAR : e1_rs1_i[1:0]};
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // E2 and W: the update travels with its instruction
  // ------------------------------------------------------------------------------------------
  logic        e2_valid_q;
  logic        w_valid_q;
  od_ptr_upd_t e2_upd_q;
  od_ptr_upd_t w_upd_q;
  logic        e1_write;

  assign e1_write = e1_fire_i && (e1_upd.we_x || e1_upd.we_y);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= e1_write && !flush_i;
      w_valid_q <= e2_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e1_write) begin
      e2_upd_q <= e1_upd;
    end
    if (e2_valid_q) begin
      w_upd_q <= e2_upd_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Pointer files
  // ------------------------------------------------------------------------------------------
  function automatic ptr_t apply(input ptr_t r, input logic [2:0] idx, input od_ptr_upd_t u);
    ptr_t t;
    t = r;
    if (u.we_x && (u.idx_x == idx)) begin
      unique case (u.field_x)
        PF_M: t.m = u.val_x;
        PF_B: t.b = u.val_x;
        PF_L: t.l = u.val_x;
        PF_MODE: t.mode = u.val_x[1:0];
        default: t.p = u.val_x;
      endcase
    end
    if (u.we_y && (u.idx_y == idx)) begin
      t.p = u.val_y;
    end
    return t;
  endfunction

  for (genvar i = 0; i < NUM_PTR; i++) begin : gen_ptr
    always_comb begin
      arch_d[i] = arch_q[i];
      if (w_valid_q && w_retire_i) begin
        arch_d[i] = apply(arch_q[i], 3'(i), w_upd_q);
      end
    end

    always_comb begin
      spec_d[i] = spec_q[i];
      if (flush_i) begin
        spec_d[i] = arch_d[i];
      end else if (e1_write) begin
        spec_d[i] = apply(spec_q[i], 3'(i), e1_upd);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_PTR; i++) begin
        spec_q[i] <= '0;
        arch_q[i] <= '0;
      end
    end else begin
      spec_q <= spec_d;
      arch_q <= arch_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // A dual load uses an X pointer p0..p3 and a Y pointer p4..p7.
  a_dual_ptrs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(e1_access_i && e1_dual_i) || (!e1_ptr_x_i[2] && e1_ptr_y_i[2])));
  // An access and a set-up never share E1 (one pipe-0 instruction).
  a_one_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(e1_access_i && e1_cfg_i)));
  // The two pointers of a dual-load update differ.
  a_dual_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(e1_upd.we_x && e1_upd.we_y) || (e1_upd.idx_x != e1_upd.idx_y)));
  // The update pipeline is always known.
  a_known_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown({e2_valid_q, w_valid_q})));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
