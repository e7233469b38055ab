// od_mac_tb_gen: stimulus generator of the MAC unit test, one operation per call of next().
//
// Operations come in bursts of one kind, chosen at random:
// - random: any custom-0 operation on any accumulator, operands biased to lane corners;
// - chain: operations on one accumulator only, so that back-to-back operations forward;
// - guard: 140 to 320 multiply-accumulates of full-scale operands into one accumulator, in
//   one direction, passing 2^31 (guard bits) and 2^39 (40-bit wrap), with extractions and
//   saturating forms in between;
// - extract after MAC: a multiply-accumulate into an accumulator followed at once by an
//   ACC.EXT of it;
// - extract sweep: an accumulator set by ACC.WLO and ACC.WHI, then ACC.EXT with every shift
//   0..31, the discarded bits at, just below or just above one half;
// - accumulator operations: ACC.CLR, WLO, WHI, SRA, SLL, ADD with every shift;
// - the worked examples of the DSP extension chapter (ACC.EXT rounding, MULHR.WQ and
//   MULHRC.WQ), whose values the scoreboard also checks as given there;
// - Q31: the Q31 x Q15 and Q31 x Q31 forms and the multiply-high with products exactly one
//   half of the discarded unit (and random neighbours), (-1) x (-1), ACC.RND and ACC.EXT.P of
//   accumulators whose discarded bits are exactly, just below or just above one half.
class od_mac_tb_gen;
  od_mac_tb_txn pending_q [$];
  int unsigned  next_id;
  longint unsigned bursts [NumBurst];

  function new();
    next_id = 0;
    foreach (bursts[i]) bursts[i] = 0;
  endfunction

  function od_mac_tb_txn next();
    if (pending_q.size() == 0) refill();
    return pending_q.pop_front();
  endfunction

  // ------------------------------------------------------------------------------------------
  // Operands
  // ------------------------------------------------------------------------------------------
  static function bit [15:0] corner_h();
    int unsigned select;
    select = urand(0, 9);
    case (select)
      0: return 16'h0000;
      1: return 16'h0001;
      2: return 16'h7fff;
      3: return 16'h8000;
      4: return 16'hffff;
      5: return 16'h8001;
      default: return 16'($urandom());
    endcase
  endfunction

  static function bit [7:0] corner_b();
    int unsigned select;
    select = urand(0, 9);
    case (select)
      0: return 8'h00;
      1: return 8'h01;
      2: return 8'h7f;
      3: return 8'h80;
      4: return 8'hff;
      5: return 8'h81;
      default: return 8'($urandom());
    endcase
  endfunction

  static function bit [31:0] corner_w();
    int unsigned select;
    select = urand(0, 9);
    case (select)
      0: return 32'h8000_0000;
      1: return 32'h7fff_ffff;
      2: return 32'h4000_0000;
      3: return 32'hc000_0000;
      4: return 32'h0000_4000;
      5: return 32'hffff_ffff;
      6: return 32'h8000_0001;
      default: return $urandom();
    endcase
  endfunction

  static function bit [31:0] rand_operand(od_mac_tb_kind_e kind);
    if (urand(0, 2) == 0) return $urandom();
    case (kind)
      K_DOT4_B, K_DOT4_BSU, K_DOT4_BUU, K_SADA_BU: begin
        return {corner_b(), corner_b(), corner_b(), corner_b()};
      end
      K_DOT2_HBL, K_DOT2_HBH: begin
        return (urand(0, 1) == 0) ?
            {corner_b(), corner_b(), corner_b(), corner_b()} : {corner_h(), corner_h()};
      end
      K_MULHR, K_MULHRC, K_MACWW_Q, K_MSUWW_Q, K_MULWW_Q: return corner_w();
      default: begin
        // Q31 x Q15: a Q31 corner or two lane corners
        if (kind >= K_MACWL_Q && kind <= K_MACCWH_Q && urand(0, 1) == 0) return corner_w();
        return {corner_h(), corner_h()};
      end
    endcase
  endfunction

  // 40-bit accumulator value with corners: zero, the 32-bit and 40-bit limits, random.
  static function bit [ACC_W-1:0] rand_acc_value();
    int unsigned select;
    select = urand(0, 11);
    case (select)
      0: return '0;
      1: return 40'h7f_ffff_ffff;
      2: return 40'h80_0000_0000;
      3: return 40'h00_7fff_ffff;
      4: return 40'hff_8000_0000;
      5: return 40'h00_8000_0000;
      6: return 40'hff_7fff_ffff;
      7: return {{8{1'b0}}, 32'($urandom())};
      default: return {8'($urandom()), 32'($urandom())};
    endcase
  endfunction

  // ------------------------------------------------------------------------------------------
  // Operation builders
  // ------------------------------------------------------------------------------------------
  function od_mac_tb_txn make(od_mac_tb_kind_e kind, bit [1:0] acc);
    od_mac_tb_txn t = new(next_id);
    next_id++;
    t.kind  = kind;
    t.acc   = acc;
    t.src   = 2'(urand(0, 3));
    t.sat   = 1'(urand(0, 1));
    t.fmt   = 1'(urand(0, 1));
    t.rnd   = 2'(urand(0, 2));
    t.shift = 5'(urand(0, 31));
    t.a     = rand_operand(kind);
    t.b     = rand_operand(kind);
    t.set_fields();
    t.fix_operands();
    return t;
  endfunction

  function void push(od_mac_tb_txn t);
    t.set_fields();
    t.fix_operands();
    pending_q.push_back(t);
  endfunction

  function od_mac_tb_txn make_ext(bit [1:0] src, bit [4:0] shift, bit [1:0] rnd, bit sat, bit fmt);
    od_mac_tb_txn t = make(K_ACC_EXT, 2'(urand(0, 3)));
    t.src   = src;
    t.shift = shift;
    t.rnd   = rnd;
    t.sat   = sat;
    t.fmt   = fmt;
    t.set_fields();
    t.fix_operands();
    return t;
  endfunction

  // ACC.WLO then ACC.WHI: the accumulator holds value afterwards.
  function void push_set_acc(bit [1:0] acc, bit [ACC_W-1:0] value);
    od_mac_tb_txn lo = make(K_ACC_WLO, acc);
    od_mac_tb_txn hi = make(K_ACC_WHI, acc);
    lo.rs1 = 5'(urand(1, 31));
    lo.a   = value[31:0];
    hi.rs1 = 5'(urand(1, 31));
    hi.a   = {(urand(0, 1) != 0) ? 24'($urandom()) : 24'd0, value[39:32]};
    pending_q.push_back(lo);
    pending_q.push_back(hi);
  endfunction

  static function od_mac_tb_kind_e rand_kind();
    return od_mac_tb_kind_e'(urand(0, NumKind - 1));
  endfunction

  // Any multiply-accumulate form: the eight of funct3 000 and the fifteen of funct3 100, 110.
  static function od_mac_tb_kind_e rand_arith();
    int unsigned i = urand(0, 22);
    return (i < 8) ? od_mac_tb_kind_e'(i) : od_mac_tb_kind_e'(int'(K_MACWL_Q) + i - 8);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Bursts
  // ------------------------------------------------------------------------------------------
  function void refill();
    int unsigned sel = urand(0, 99);
    if (sel < 30) burst_random();
    else if (sel < 50) burst_chain();
    else if (sel < 60) burst_guard();
    else if (sel < 75) burst_ext_after_mac();
    else if (sel < 85) burst_ext_sweep();
    else if (sel < 92) burst_acc_ops();
    else if (sel < 97) burst_q31();
    else burst_spec();
  endfunction

  function void burst_random();
    int unsigned n = urand(8, 64);
    bursts[B_RANDOM]++;
    repeat (n) pending_q.push_back(make(rand_kind(), 2'(urand(0, 3))));
  endfunction

  function void burst_chain();
    int unsigned  n = urand(8, 64);
    bit     [1:0] k = 2'(urand(0, 3));
    bursts[B_CHAIN]++;
    repeat (n) begin
      od_mac_tb_txn t = make(rand_kind(), k);
      // stay on one accumulator: ACC.EXT and ACC.ADD read it too (ACC.ADD sometimes another)
      if (t.kind == K_ACC_EXT || urand(0, 3) != 0) t.src = k;
      push(t);
    end
  endfunction

  function void burst_guard();
    int unsigned  n = urand(140, 320);
    bit     [1:0] k = 2'(urand(0, 3));
    bit           down = 1'(urand(0, 1));
    bit           use_sat = (urand(0, 3) == 0);
    bursts[B_GUARD]++;
    if (urand(0, 1) == 0) pending_q.push_back(make(K_ACC_CLR, k));
    else push_set_acc(k, rand_acc_value());
    for (int unsigned i = 0; i < n; i++) begin
      od_mac_tb_txn t;
      od_mac_tb_kind_e kind;
      int unsigned select;
      select = urand(0, 5);
      case (select)
        0: kind = down ? K_MSU2_H : K_MAC2_H;
        1: kind = K_DOT4_B;
        2: kind = down ? K_MSUWW_Q : K_MACWW_Q;
        3: kind = down ? K_MSUWL_Q : K_MACWH_Q;
        default: kind = down ? K_MSU2_HQ : K_MAC2_HQ;
      endcase
      t = make(kind, k);
      // full-scale operands: (-1) x (-1) in both lanes gives +2^32 per Q15 operation, +2^31
      // per Q31 operation
      if (kind == K_DOT4_B) begin
        t.a = 32'h8080_8080;
        t.b = down ? 32'h7f7f_7f7f : 32'h8080_8080;
      end else begin
        t.a = 32'h8000_8000;
        t.b = (urand(0, 7) == 0) ? 32'h8001_8000 : 32'h8000_8000;
      end
      t.sat = use_sat && (urand(0, 7) == 0);
      if (t.rs1 == 5'd0) t.rs1 = 5'd1;
      if (t.rs2 == 5'd0) t.rs2 = 5'd2;
      if (t.rs1 == t.rs2) t.rs2 = t.rs1 ^ 5'd1;
      if (t.rs2 == 5'd0) t.rs2 = 5'd3;
      pending_q.push_back(t);
      if (urand(0, 15) == 0) begin
        pending_q.push_back(
            make_ext(k, 5'(urand(0, 31)), 2'(urand(0, 2)), 1'(urand(0, 1)), 1'(urand(0, 1))));
      end
    end
  endfunction

  function void burst_ext_after_mac();
    int unsigned n = urand(4, 32);
    bursts[B_EXT_AFTER_MAC]++;
    repeat (n) begin
      bit [1:0] k = 2'(urand(0, 3));
      pending_q.push_back(make(rand_arith(), k));
      pending_q.push_back(make_ext(
                          k, 5'(urand(0, 31)), 2'(urand(0, 2)), 1'(urand(0, 1)), 1'(urand(0, 1))));
    end
  endfunction

  function void burst_ext_sweep();
    bit [1:0] k = 2'(urand(0, 3));
    bursts[B_EXT_SWEEP]++;
    for (int unsigned s = 0; s < 32; s++) begin
      bit [ACC_W-1:0] v = rand_acc_value();
      bit [ACC_W-1:0] half = (s == 0) ? '0 : (40'd1 << (s - 1));
      bit [ACC_W-1:0] low_mask = (40'd1 << s) - 40'd1;
      int unsigned select;
      select = urand(0, 4);
      case (select)
        0: v = (v & ~low_mask) | half;                        // exactly one half
        1: v = (v & ~low_mask) | ((half - 40'd1) & low_mask); // just below one half
        2: v = (v & ~low_mask) | ((half + 40'd1) & low_mask); // just above one half
        default: ;
      endcase
      push_set_acc(k, v);
      select = urand(0, 3);
      case (select)
        0: pending_q.push_back(make_rnd(k, 5'(s), 2'(urand(0, 2))));
        1: begin
          push_set_acc(k ^ 2'd1, v ^ (40'(urand(0, 1)) << s));
          pending_q.push_back(make_ext_p(k, 5'(s), 2'(urand(0, 2)), 1'(urand(0, 1))));
        end
        default: ;
      endcase
      pending_q.push_back(make_ext(k, 5'(s), 2'(urand(0, 2)), 1'(urand(0, 1)), 1'(urand(0, 1))));
    end
  endfunction

  function od_mac_tb_txn make_rnd(bit [1:0] k, bit [4:0] shift, bit [1:0] rnd);
    od_mac_tb_txn t = make(K_ACC_RND, k);
    t.shift = shift;
    t.rnd   = rnd;
    t.set_fields();
    return t;
  endfunction

  function od_mac_tb_txn make_ext_p(bit [1:0] k, bit [4:0] shift, bit [1:0] rnd, bit sat);
    od_mac_tb_txn t = make(K_ACC_EXTP, 2'(urand(0, 3)));
    t.src   = k & 2'b10;
    t.shift = shift;
    t.rnd   = rnd;
    t.sat   = sat;
    t.set_fields();
    return t;
  endfunction

  // Operands whose product a * b (b: the lane c of a Q31 x Q15 form) is an odd multiple of
  // one half of the unit the form discards: 2^14 (Q31 x Q15, 15 bits dropped) or 2^30
  // (multiply-high, 31 bits dropped), split between the operands at a random point.
  static function void half_operands(bit q15, bit high_lane, output bit [31:0] a,
                                     output bit [31:0] b);
    int unsigned      e = q15 ? 14 : 30;
    int unsigned      j = urand(0, q15 ? 14 : 30);
    bit        [31:0] oa = $urandom() | 32'd1;
    bit        [31:0] ob = $urandom() | 32'd1;
    a = oa << (e - j);
    b = ob << j;
    if (q15) b = high_lane ? {b[15:0], 16'($urandom())} : {16'($urandom()), b[15:0]};
  endfunction

  function void burst_q31();
    int unsigned n = urand(8, 32);
    bursts[B_Q31]++;
    repeat (n) begin
      bit [1:0] k = 2'(urand(0, 3));
      int unsigned select = urand(0, 5);
      od_mac_tb_txn t;
      case (select)
        0, 1: begin
          t = make(od_mac_tb_kind_e'(urand(K_MACWL_Q, K_MACCWH_Q)), k);
          half_operands(1'b1, 1'((int'(t.kind) - int'(K_MACWL_Q)) & 1), t.a, t.b);
          if (urand(0, 3) == 0) t.a = t.a + ((urand(0, 1) != 0) ? 32'd1 : 32'hffff_ffff);
        end
        2: begin
          t = make(od_mac_tb_kind_e'(urand(K_MULHR, K_MULHRC)), k);
          half_operands(1'b0, 1'b0, t.a, t.b);
          if (urand(0, 3) == 0) t.b = t.b + ((urand(0, 1) != 0) ? 32'd1 : 32'hffff_ffff);
        end
        3: begin
          // (-1) x (-1): 2^31 exactly, or the saturating clamp
          t = make(od_mac_tb_kind_e'(urand(K_MACWW_Q, K_MULWW_Q)), k);
          if (urand(0, 1) == 0) t.kind = od_mac_tb_kind_e'(urand(K_MACWL_Q, K_MACCWH_Q));
          if (urand(0, 1) == 0) t.kind = od_mac_tb_kind_e'(urand(K_MULHR, K_MULHRC));
          t.set_fields();
          t.a = 32'h8000_0000;
          t.b = (t.kind >= K_MACWL_Q && t.kind <= K_MACCWH_Q) ? 32'h8000_8000 : 32'h8000_0000;
        end
        default: begin
          t = make(rand_arith(), k);
        end
      endcase
      // two different registers, neither x0: the operands stand as chosen
      t.rs1 = 5'(urand(1, 15));
      t.rs2 = t.rs1 + 5'd16;
      pending_q.push_back(t);
      if (urand(0, 3) == 0) pending_q.push_back(make_rnd(k, 5'(urand(0, 31)), 2'(urand(0, 2))));
      if (urand(0, 3) == 0) begin
        pending_q.push_back(make_ext_p(k, 5'(urand(0, 31)), 2'(urand(0, 2)), 1'(urand(0, 1))));
      end
    end
  endfunction

  function void burst_acc_ops();
    int unsigned n = urand(8, 48);
    bursts[B_ACC_OPS]++;
    repeat (n) begin
      od_mac_tb_kind_e kind = od_mac_tb_kind_e'(urand(K_ACC_CLR, K_ACC_EXTP));
      pending_q.push_back(make(kind, 2'(urand(0, 3))));
    end
  endfunction

  // Worked examples of the ACC.EXT rounding table (acc to Q15 with rounding, s = 16, 16-bit
  // result, saturation on).
  function void push_spec_ext(bit [1:0] k, bit [ACC_W-1:0] acc_value, bit [1:0] rnd,
                              bit [31:0] expect_gpr, bit expect_v);
    od_mac_tb_txn t = make_ext(k, 5'd16, rnd, 1'b1, 1'b1);
    t.has_spec = 1'b1;
    t.spec_acc = acc_value;
    t.spec_gpr = expect_gpr;
    t.spec_v   = expect_v;
    pending_q.push_back(t);
  endfunction

  function void burst_spec();
    bit [1:0] k = 2'(urand(0, 3));
    bursts[B_SPEC]++;
    push_set_acc(k, 40'h00_4000_8000);
    push_spec_ext(k, 40'h00_4000_8000, 2'b01, 32'h0000_4001, 1'b0);
    push_spec_ext(k, 40'h00_4000_8000, 2'b10, 32'h0000_4000, 1'b0);
    push_spec_ext(k, 40'h00_4000_8000, 2'b00, 32'h0000_4000, 1'b0);
    push_set_acc(k, 40'h00_4001_8000);
    push_spec_ext(k, 40'h00_4001_8000, 2'b10, 32'h0000_4002, 1'b0);
    push_set_acc(k, 40'h01_0000_0000);
    push_spec_ext(k, 40'h01_0000_0000, 2'(urand(0, 2)), 32'h0000_7fff, 1'b1);
    // section "Q31 fractional mode", multiply-high: one half, 1.5 ulp, -0.5, (-1) x (-1)
    push_spec_mulhr(1'b0, 32'h4000_0000, 32'h0000_0001, 32'h0000_0001, 1'b0);
    push_spec_mulhr(1'b1, 32'h4000_0000, 32'h0000_0001, 32'h0000_0000, 1'b0);
    push_spec_mulhr(1'b0, 32'h4000_0000, 32'h0000_0003, 32'h0000_0002, 1'b0);
    push_spec_mulhr(1'b1, 32'h4000_0000, 32'h0000_0003, 32'h0000_0002, 1'b0);
    push_spec_mulhr(1'b0, 32'hc000_0000, 32'h0000_0001, 32'h0000_0000, 1'b0);
    push_spec_mulhr(1'b1, 32'hc000_0000, 32'h0000_0001, 32'h0000_0000, 1'b0);
    push_spec_mulhr(1'(urand(0, 1)), 32'h8000_0000, 32'h8000_0000, 32'h7fff_ffff, 1'b1);
  endfunction

  // Worked examples of MULHR.WQ (conv = 0) and MULHRC.WQ (conv = 1); they read no
  // accumulator.
  function void push_spec_mulhr(bit conv, bit [31:0] a, bit [31:0] b, bit [31:0] expect_gpr,
                                bit expect_v);
    od_mac_tb_txn t = make(conv ? K_MULHRC : K_MULHR, 2'(urand(0, 3)));
    t.rs1 = 5'(urand(1, 15));
    t.rs2 = (a == b) ? t.rs1 : t.rs1 + 5'd16;
    t.a = a;
    t.b = b;
    t.has_spec     = 1'b1;
    t.spec_any_acc = 1'b1;
    t.spec_gpr     = expect_gpr;
    t.spec_v       = expect_v;
    pending_q.push_back(t);
  endfunction
endclass
