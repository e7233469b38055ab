// od_agu: pointer registers p0..p7 of the DSP extension (p, m, b, l, mode) and the address
// generation of the pointer loads and stores and of the dual X/Y load, in pipe 0.
// E1: the pointer instruction reads the speculative pointer file, forms its addresses
// ([p], [p] then modify, modify then [p], [p + rs2]; the Y pointer of a dual load) and its
// update (post/pre-modify in the pointer's mode: linear p + m; modulo: t = p + m, minus l
// when t >= b + l, plus l when t < b; bit-reversed: bits [k-1:e] of p, k from the top bit of
// l, e the access size, replaced by their reversed-carry sum with m; l = 0 is linear).
// PSET..PMODE write one field from rs1; PGET returns the field e1_pget_field_i of the record
// E1 reads; the debugger reads a field through the same selects (dbg_ptr_*: halted, E1 and E2
// hold no update, so the record is the architectural one). The update is written into the E2
// register in every cycle E1 advances (e1_adv_i, from flops); whether it counts (e1_fire_i,
// late: predicate and kill) is its valid bit only. The speculative file applies the E2 update
// one cycle later and E1 reads through a bypass of it: the next pointer instruction uses it
// with no stall and the E1 address is a select of flops.
// E2, W: the update travels with the instruction and is written into the architectural file
// at the end of W when it retires (w_retire_i), also after an access held at W (w_hold_i keeps
// it with the W registers). A flush at W (flush_i) drops the updates in E2 and reloads the
// speculative file from the architectural one, with that cycle's commit. Reset: zero. E1
// outputs combinational, no handshake; the next 8-byte row (e1_next_row_*_o) beside the
// address: an incrementer of the flops' select, or p + rs2 + 8 by carry-save and one adder.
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
  input  logic        e1_half_i,     // halfword access (PLH, PSH): element of 2 bytes, else 4
  input  logic [2:0]  e1_ptr_x_i,
  input  logic [2:0]  e1_ptr_y_i,
  input  logic [31:0] e1_rs1_i,      // set-up value
  input  logic [31:0] e1_rs2_i,      // index of [p + rs2]
  input  logic        e1_adv_i,      // E1 moves to E2 at the end of the cycle (from flops)
  input  logic        e1_fire_i,     // ... enabled and not squashed (late)
  output logic [31:0] e1_addr_x_o,
  output logic [31:0] e1_addr_x_early_o,  // [p] or the pre-modify address: a select of flops
  output logic [31:0] e1_addr_y_o,
  output logic [28:0] e1_next_row_x_o,    // bits [31:3] of e1_addr_x_o + 8
  output logic [28:0] e1_next_row_y_o,    // bits [31:3] of e1_addr_y_o + 8 (from flops)
  input  logic [2:0]  e1_pget_field_i,  // PGET field: 0 p, 1 m, 2 b, 3 l, 4 mode
  output logic [31:0] e1_pget_o,
  // debugger read of a pointer field (while halted)
  input  logic        dbg_ptr_req_i,     // from flops: the debugger reads this cycle
  input  logic [2:0]  dbg_ptr_idx_i,
  input  logic [2:0]  dbg_ptr_field_i,
  output logic [31:0] dbg_ptr_rdata_o,
  // W
  input  logic        w_retire_i,    // the pipe-0 instruction in W retires
  input  logic        w_hold_i,      // ... stays in W (access at W, WFI; late: an enable)
  input  logic        flush_i
);

  localparam logic [2:0] SubPget = 3'd5;
  localparam logic [2:0] SubPmode = 3'd4;

  // n is the pointer after one modify (modify of p, m, b, l, mode), kept with the fields so
  // that a pre-modify address and a post/pre-modify update are a register read: the modify
  // of a new value is formed when the value is written (at the end of E1, off the LSU path).
  typedef struct packed {
    logic [31:0] p;
    logic [31:0] m;
    logic [31:0] b;
    logic [31:0] l;
    logic [1:0]  mode;
    logic [31:0] n;
  } ptr_t;

  // The update with the modify of each new pointer record, so that both files keep n.
  typedef struct packed {
    od_ptr_upd_t u;
    logic [31:0] nxt_x;
    logic [31:0] nxt_y;
  } upd_t;

  ptr_t spec_q [NUM_PTR];
  ptr_t spec_d [NUM_PTR];
  ptr_t arch_q [NUM_PTR];
  ptr_t arch_d [NUM_PTR];

  // ------------------------------------------------------------------------------------------
  // Modify by the modifier in the pointer's mode
  // ------------------------------------------------------------------------------------------
  // Modulo: t = p + m; t -= l when t >= b + l; then t += l when t < b (32-bit wrapping sums
  // and unsigned compares). Written as add-then-compare this is five carry chains in series;
  // here the three candidates (p + m, p + m - l, p + m + l) and the three compares are formed
  // in parallel from the operands, and the compares of wrapped sums are read from the upper
  // bits of exact sums (36-bit signed) corrected by the carries of the wrapped ones:
  // for A = sum mod 2^32 and B = sum' mod 2^32, A - B lies in (-2^32, 2^32), so A >= B exactly
  // when floor((sum - sum') / 2^32) equals floor(sum / 2^32) - floor(sum' / 2^32).
  function automatic logic [31:0] modulo(input logic [31:0] p, input logic [31:0] m,
                                         input logic [31:0] b, input logic [31:0] l);
    logic signed [35:0] pm;       // p + m
    logic signed [35:0] pml;      // p + m - l
    logic [31:0]        pmpl;     // p + m + l, wrapped
    logic signed [3:0]  k_pm;     // floor(sum / 2^32) of the sums
    logic signed [3:0]  k_bl;
    logic signed [3:0]  k_pml;
    logic signed [3:0]  k_pmb;
    logic signed [3:0]  k_pmlb;
    logic               ge_end;   // (p + m) >= (b + l)
    logic               lt_b;     // (p + m) < b
    logic               lt_b_sub; // (p + m - l) < b
    pm = 36'(p) + 36'(m);
    pml = 36'(p) + 36'(m) - 36'(l);
    pmpl = p + m + l;
    k_pm = pm[35:32];
    k_pml = pml[35:32];
    k_bl = 4'((36'(b) + 36'(l)) >> 32);
    k_pmb = 4'((36'(p) + 36'(m) - 36'(b)) >> 32);
    k_pmlb = 4'((36'(p) + 36'(m) - 36'(l) - 36'(b)) >> 32);
    ge_end = (k_pmlb == (k_pm - k_bl));
    lt_b = (k_pmb != k_pm);
    lt_b_sub = (k_pmlb != k_pml);
    if (ge_end) begin
      return lt_b_sub ? pm[31:0] : pml[31:0];
    end
    return lt_b ? pmpl : pm[31:0];
  endfunction

  // Bit-reversed: the buffer starts at a multiple of 2^k (the specification's rule), so the
  // update reads neither b nor a subtract: bits [k-1:0] of p are the offset. The carry of the
  // masked sum runs from bit k-1 down to bit 0, which is an ordinary sum of the bit-reversed
  // masked operands: one carry chain. This is the byte-granular sum (e = 0), kept as the
  // record's n; an access of 2^e bytes takes bits [k-1:e] of it and its own bits [e-1:0]
  // (elem_adjust): the bits of a reversed sum above a position do not depend on the bits
  // below it in reversed order, and dropping them discards the carry out of bit e.
  function automatic logic [31:0] bitrev(input logic [31:0] p, input logic [31:0] m,
                                         input logic [31:0] l);
    logic [31:0] mask;
    logic [31:0] rev_p;
    logic [31:0] rev_m;
    logic [31:0] rev_sum;
    logic [31:0] sum;
    // mask: the bits below the highest set bit of l.
    for (int i = 0; i < 32; i++) begin
      mask[i] = (i < 31) ? |(l >> (i + 1)) : 1'b0;
    end
    for (int i = 0; i < 32; i++) begin
      rev_p[i] = p[31-i] && mask[31-i];
      rev_m[i] = m[31-i] && mask[31-i];
    end
    rev_sum = rev_p + rev_m;
    for (int i = 0; i < 32; i++) begin
      sum[i] = mask[i] ? rev_sum[31-i] : p[i];
    end
    return sum;
  endfunction

  // The b operand is read by the modulo update only.
  function automatic logic [31:0] modify(input logic [31:0] p, input logic [31:0] m,
                                         input logic [31:0] b, input logic [31:0] l,
                                         input logic [1:0] mode);
    if ((mode == PMODE_MODULO) && (l != '0)) begin
      return modulo(p, m, b, l);
    end else if ((mode == PMODE_BITREV) && (l != '0)) begin
      return bitrev(p, m, l);
    end
    return p + m;
  endfunction

  // The modified pointer for an access of 2 (half) or 4 bytes: in bit-reversed mode the bits
  // below the element come from p, so the carry out of bit e is discarded and a pass of
  // 2^(k-e) updates returns to offset 0. A select of flops.
  function automatic logic [31:0] elem_adjust(input logic [31:0] n, input logic [1:0] p_lo,
                                              input logic [1:0] mode, input logic l_zero,
                                              input logic half);
    logic [31:0] v;
    v = n;
    if ((mode == PMODE_BITREV) && !l_zero) begin
      v[0] = p_lo[0];
      if (!half) begin
        v[1] = p_lo[1];
      end
    end
    return v;
  endfunction

  function automatic ptr_t apply(input ptr_t r, input logic [2:0] idx, input upd_t w);
    ptr_t t;
    t = r;
    if (w.u.we_x && (w.u.idx_x == idx)) begin
      unique case (w.u.field_x)
        PF_M: t.m = w.u.val_x;
        PF_B: t.b = w.u.val_x;
        PF_L: t.l = w.u.val_x;
        PF_MODE: t.mode = w.u.val_x[1:0];
        default: t.p = w.u.val_x;
      endcase
      t.n = w.nxt_x;
    end
    if (w.u.we_y && (w.u.idx_y == idx)) begin
      t.p = w.u.val_y;
      t.n = w.nxt_y;
    end
    return t;
  endfunction

  // ------------------------------------------------------------------------------------------
  // E1: addresses and update
  // ------------------------------------------------------------------------------------------
  logic        e2_valid_q;
  logic        w_valid_q;
  upd_t        e2_upd_q;
  upd_t        w_upd_q;
  ptr_t        rec_x;
  ptr_t        rec_y;
  ptr_t        sel_x;
  ptr_t        sel_y;
  logic [31:0] mod_x;
  logic [31:0] mod_y;
  logic [31:0] cfg_val;
  logic [31:0] cfg_p;    // X record after the set-up write
  logic [31:0] cfg_m;
  logic [31:0] cfg_b;
  logic [31:0] cfg_l;
  logic [1:0]  cfg_mode;
  logic [31:0] nxt_step_x;
  logic [31:0] nxt_step_y;
  logic [31:0] nxt_cfg_x;
  upd_t        e1_upd;

  // The pointer records are read through a decoded (one-hot) select: each select line then
  // drives one record rather than the many multiplexers of an index, which keeps its fanout
  // and buffering short.
  // The debugger's read takes the X record select while the core is halted.
  logic [2:0] idx_x;
  assign idx_x = dbg_ptr_req_i ? dbg_ptr_idx_i : e1_ptr_x_i;

  always_comb begin
    sel_x = '0;
    sel_y = '0;
    for (int unsigned i = 0; i < NUM_PTR; i++) begin
      sel_x = sel_x | ({$bits(ptr_t){idx_x == 3'(i)}} & spec_q[i]);
      sel_y = sel_y | ({$bits(ptr_t){e1_ptr_y_i == 3'(i)}} & spec_q[i]);
    end
  end

  // Bypass of the update in E2, which the speculative file applies at the end of this cycle.
  assign rec_x = e2_valid_q ? apply(sel_x, idx_x, e2_upd_q) : sel_x;
  assign rec_y = e2_valid_q ? apply(sel_y, e1_ptr_y_i, e2_upd_q) : sel_y;
  // A dual load reads words through both pointers.
  assign mod_x = elem_adjust(rec_x.n, rec_x.p[1:0], rec_x.mode, rec_x.l == '0,
                             e1_half_i && !e1_dual_i);
  assign mod_y = elem_adjust(rec_y.n, rec_y.p[1:0], rec_y.mode, rec_y.l == '0, 1'b0);

  always_comb begin
    unique case (e1_amode_i)
      AMODE_PTR_PRE: e1_addr_x_o = mod_x;
      AMODE_PTR_IDX: e1_addr_x_o = rec_x.p + e1_rs2_i;
      default: e1_addr_x_o = rec_x.p;
    endcase
  end

  assign e1_addr_x_early_o = (e1_amode_i == AMODE_PTR_PRE) ? mod_x : rec_x.p;
  assign e1_addr_y_o = rec_y.p;

  // The next row: p + rs2 + 8 beside the adder p + rs2 (od_row_after_sum), or an incrementer
  // of the flops' select.
  assign e1_next_row_x_o = (e1_amode_i == AMODE_PTR_IDX) ? od_row_after_sum(rec_x.p, e1_rs2_i) :
                           (e1_addr_x_early_o[31:3] + 29'd1);
  assign e1_next_row_y_o = rec_y.p[31:3] + 29'd1;

  // PGET and the debugger: one field of the X record.
  logic [2:0]  field_sel;
  logic [31:0] field_val;

  assign field_sel = dbg_ptr_req_i ? dbg_ptr_field_i : e1_pget_field_i;

  always_comb begin
    unique case (od_ptr_field_e'(field_sel))
      PF_M:    field_val = rec_x.m;
      PF_B:    field_val = rec_x.b;
      PF_L:    field_val = rec_x.l;
      PF_MODE: field_val = {30'h0, rec_x.mode};
      default: field_val = rec_x.p;
    endcase
  end

  assign e1_pget_o = field_val;
  assign dbg_ptr_rdata_o = field_val;

  // Set-up value; mode 3 is reserved and taken as linear.
  assign cfg_val = (e1_sub_i == SubPmode) ?
                   {30'h0, (e1_rs1_i[1:0] == 2'd3) ? PMODE_LINEAR : e1_rs1_i[1:0]} : e1_rs1_i;

  // The modify of each record the instruction may write: after a post/pre-modify (from the
  // registered n through the element select, early in the cycle) and after a set-up write
  // (from rs1).
  always_comb begin
    cfg_p = rec_x.p;
    cfg_m = rec_x.m;
    cfg_b = rec_x.b;
    cfg_l = rec_x.l;
    cfg_mode = rec_x.mode;
    unique case (od_ptr_field_e'(e1_sub_i))
      PF_M: cfg_m = cfg_val;
      PF_B: cfg_b = cfg_val;
      PF_L: cfg_l = cfg_val;
      PF_MODE: cfg_mode = cfg_val[1:0];
      default: cfg_p = cfg_val;
    endcase
  end

  assign nxt_step_x = modify(mod_x, rec_x.m, rec_x.b, rec_x.l, rec_x.mode);
  assign nxt_step_y = modify(mod_y, rec_y.m, rec_y.b, rec_y.l, rec_y.mode);
  assign nxt_cfg_x = modify(cfg_p, cfg_m, cfg_b, cfg_l, cfg_mode);

  always_comb begin
    e1_upd = '0;
    e1_upd.u.idx_x = e1_ptr_x_i;
    e1_upd.u.idx_y = e1_ptr_y_i;
    e1_upd.u.field_x = PF_P;
    e1_upd.u.val_x = mod_x;
    e1_upd.u.val_y = mod_y;
    e1_upd.nxt_x = nxt_step_x;
    e1_upd.nxt_y = nxt_step_y;
    if (e1_access_i) begin
      e1_upd.u.we_x = (e1_amode_i == AMODE_PTR_POST) || (e1_amode_i == AMODE_PTR_PRE);
      e1_upd.u.we_y = e1_dual_i && e1_sub_i[1];
    end else if (e1_cfg_i && (e1_sub_i != SubPget)) begin
      e1_upd.u.we_x = 1'b1;
      e1_upd.u.field_x = od_ptr_field_e'(e1_sub_i);
      e1_upd.u.val_x = cfg_val;
      e1_upd.nxt_x = nxt_cfg_x;
    end
  end

  // ------------------------------------------------------------------------------------------
  // E2 and W: the update travels with its instruction
  // ------------------------------------------------------------------------------------------
  logic e1_write;

  assign e1_write = e1_fire_i && (e1_upd.u.we_x || e1_upd.u.we_y);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= e1_write && !flush_i;
      // The update of an instruction held at W stays with it (as the W registers do): the
      // flush of its first held cycle drops the younger updates only, and it commits in the
      // cycle the access completes and retires.
      if (!w_hold_i) begin
        w_valid_q <= e2_valid_q && !flush_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (e1_adv_i) begin
      e2_upd_q <= e1_upd;
    end
    if (e2_valid_q && !flush_i) begin
      w_upd_q <= e2_upd_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Pointer files
  // ------------------------------------------------------------------------------------------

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
      end else if (e2_valid_q) begin
        spec_d[i] = apply(spec_q[i], 3'(i), e2_upd_q);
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
    (!(e1_upd.u.we_x && e1_upd.u.we_y) || (e1_upd.u.idx_x != e1_upd.u.idx_y)));
  // The debugger reads only while no pointer instruction is in E1 or E2.
  a_dbg_read_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(dbg_ptr_req_i && (e1_access_i || e1_cfg_i || e2_valid_q))));
  // An instruction held at W does not retire; its update waits with it.
  a_no_retire_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(w_hold_i && w_retire_i)));
  // The update pipeline is always known.
  a_known_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown({e2_valid_q, w_valid_q})));
  // Cover points of the test plan (doc/test_plan.rst, make coverage): an access whose next
  // modulo step wraps above (minus l) and below (plus l), on X and on the Y pointer of a dual
  // load, and a bit-reversed step whose reversed carry leaves the buffer (back to b).
  logic cov_fire;
  logic cov_mod_x;
  logic cov_mod_y;
  logic cov_brev_x;
  assign cov_fire = e1_access_i && e1_fire_i;
  assign cov_mod_x = cov_fire && (rec_x.mode == PMODE_MODULO) && (rec_x.l != '0);
  assign cov_mod_y = cov_fire && e1_dual_i && (rec_y.mode == PMODE_MODULO) && (rec_y.l != '0);
  assign cov_brev_x = cov_fire && (rec_x.mode == PMODE_BITREV) && (rec_x.l != '0);
  c_mod_above :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (cov_mod_x && (rec_x.l != rec_x.m) && (nxt_step_x == rec_x.n + rec_x.m - rec_x.l)));
  c_mod_below :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (cov_mod_x && (nxt_step_x == rec_x.n + rec_x.m + rec_x.l)));
  c_mod_y_above :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (cov_mod_y && (rec_y.l != rec_y.m) && (nxt_step_y == rec_y.n + rec_y.m - rec_y.l)));
  c_mod_y_below :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (cov_mod_y && (nxt_step_y == rec_y.n + rec_y.m + rec_y.l)));
  c_bitrev :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cov_brev_x));
  c_bitrev_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cov_brev_x && (nxt_step_x == rec_x.b)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
