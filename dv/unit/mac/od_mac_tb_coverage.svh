// od_mac_tb_coverage: functional coverage of the MAC unit test.
//
// cg_op, one sample per committed operation: the legal combinations of operation, result
// format, rounding mode and saturation (combo, 75 values, see combo_of()) crossed with
// whether the operation depended on the accumulator written by the operation in W in the
// cycle it left E2 (forwarded). cg_ext: ACC.EXT format x rounding x saturation x forwarded,
// and every shift 0..31 with every rounding mode. cg_shift: ACC.SRA and ACC.SLL with every
// shift. cg_event: pipeline and arithmetic scenarios (od_mac_tb_event_e). Verilator records
// the bins in the coverage data file; read them with verilator_coverage.
class od_mac_tb_coverage;
  covergroup cg_op with function sample (int unsigned combo_s, bit fwd_s, int unsigned kind_s);
    combo_cp: coverpoint combo_s {bins c[] = {[0 : NumCombo - 1]};}
    fwd_cp: coverpoint fwd_s;
    kind_cp: coverpoint kind_s {bins k[] = {[0 : NumKind - 1]};}
    combo_x_fwd: cross combo_cp, fwd_cp;
  endgroup

  covergroup cg_ext with function sample (
      bit fmt_s, int unsigned rnd_s, bit sat_s, int unsigned shift_s, bit fwd_s
  );
    fmt_cp: coverpoint fmt_s;
    rnd_cp: coverpoint rnd_s {bins r[] = {[0 : 2]};}
    sat_cp: coverpoint sat_s;
    shift_cp: coverpoint shift_s {bins s[] = {[0 : 31]};}
    fwd_cp: coverpoint fwd_s;
    fmt_x_rnd_x_sat_x_fwd: cross fmt_cp, rnd_cp, sat_cp, fwd_cp;
    shift_x_rnd: cross shift_cp, rnd_cp;
  endgroup

  covergroup cg_shift with function sample (bit sll_s, int unsigned shift_s);
    op_cp: coverpoint sll_s;
    shift_cp: coverpoint shift_s {bins s[] = {[0 : 31]};}
    op_x_shift: cross op_cp, shift_cp;
  endgroup

  covergroup cg_event with function sample (int unsigned ev_s);
    ev_cp: coverpoint ev_s {bins e[] = {[0 : NumEvent - 1]};}
  endgroup

  longint unsigned events[NumEvent];

  function new();
    cg_op    = new();
    cg_ext   = new();
    cg_shift = new();
    cg_event = new();
    foreach (events[i]) events[i] = 0;
  endfunction

  // 0..15 multiply-accumulate forms of funct3 000/001 x saturation, 16..21 ACC.CLR..ACC.ADD,
  // 22..33 ACC.EXT format x rounding x saturation, 34..36 ACC.RND rounding, 37..42 ACC.EXT.P
  // rounding x saturation, 43, 44 MULHR.WQ, MULHRC.WQ, 45..74 the Q31, dot-product and SAD
  // forms x saturation.
  static function int unsigned combo_of(od_mac_tb_txn t);
    if (t.kind >= K_MACWL_Q) return 45 + 2 * (int'(t.kind) - int'(K_MACWL_Q)) + int'(t.sat);
    if (t.is_arith()) return 2 * int'(t.kind) + int'(t.sat);
    case (t.kind)
      K_ACC_EXT: return 22 + 6 * int'(t.fmt) + 2 * int'(t.rnd) + int'(t.sat);
      K_ACC_RND: return 34 + int'(t.rnd);
      K_ACC_EXTP: return 37 + 2 * int'(t.rnd) + int'(t.sat);
      K_MULHR: return 43;
      K_MULHRC: return 44;
      default: return 16 + int'(t.kind) - int'(K_ACC_CLR);
    endcase
  endfunction

  function void sample_op(od_mac_tb_txn t);
    cg_op.sample(combo_of(t), t.fwd, int'(t.kind));
    if (t.is_ext()) cg_ext.sample(t.fmt, int'(t.rnd), t.sat, int'(t.shift), t.fwd);
    if (t.kind == K_ACC_SRA || t.kind == K_ACC_SLL) begin
      cg_shift.sample(t.kind == K_ACC_SLL, int'(t.shift));
    end
  endfunction

  function void sample_event(od_mac_tb_event_e ev);
    events[ev]++;
    cg_event.sample(int'(ev));
  endfunction

  function void report();
    for (int i = 0; i < NumEvent; i++) begin
      $display("mac: event %-22s %0d", od_mac_tb_event_e'(i), events[i]);
    end
  endfunction
endclass
