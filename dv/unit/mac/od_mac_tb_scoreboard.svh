// od_mac_tb_scoreboard: checks every cycle of the MAC unit against the reference model.
//
// The predicted architectural accumulators live in the reference model (od_mac_ref.cc).
// In each cycle, in this order:
// - acc_o must equal the model's accumulators: the state after every commit, restore and
//   reset of the earlier cycles (in a reset cycle: zero);
// - an operation in W that commits (no w_kill_i) is executed by the model on that state;
//   w_acc_we_o, w_gpr_valid_o, w_gpr_result_o (ACC.EXT, ACC.EXT.P, MULHR.WQ, MULHRC.WQ) and
//   w_z_o, w_n_o, w_v_o must equal
//   what the model wrote; without a commit w_acc_we_o and w_gpr_valid_o must be low;
// - a restore loads the model's accumulators with the restore data.
// Operations with a value from the specification's worked examples are also checked against
// that value where the source accumulator holds the example's value (the operations that set
// it may have been squashed) or the example reads no accumulator, which checks the model as
// well. Mismatches are counted and the
// first ones printed with the operation.
class od_mac_tb_scoreboard;
  od_mac_tb_coverage cov;
  longint unsigned   checked;
  longint unsigned   mismatches;
  longint unsigned   cycles_checked;
  longint unsigned   spec_checked;
  longint unsigned   per_kind [NumKind];
  int unsigned       max_print;
  int unsigned       printed;

  function new(od_mac_tb_coverage cov_i);
    cov            = cov_i;
    checked        = 0;
    mismatches     = 0;
    cycles_checked = 0;
    spec_checked   = 0;
    max_print      = 30;
    printed        = 0;
    foreach (per_kind[i]) per_kind[i] = 0;
    if (od_mac_ref_init() != 0) $fatal(1, "od_mac_tb: reference model initialisation failed");
  endfunction

  function void mismatch(longint unsigned cycle, string msg);
    mismatches++;
    if (printed < max_print) begin
      printed++;
      $display("mac: MISMATCH cycle %0d: %s", cycle, msg);
    end
  endfunction

  static function longint sx40(bit [ACC_W-1:0] v);
    return longint'({{24{v[ACC_W-1]}}, v});
  endfunction

  function void arith_events(od_mac_tb_txn t, bit [ACC_W-1:0] old_v, bit [ACC_W-1:0] new_v, bit v);
    longint o = sx40(old_v);
    longint n = sx40(new_v);
    longint lim31 = longint'(1) << 31;
    longint lim38 = longint'(1) << 38;
    if (!t.is_arith()) return;
    if (!t.sat && (o >= -lim31) && (o < lim31) && ((n < -lim31) || (n >= lim31))) begin
      cov.sample_event(EV_GUARD_31);
    end
    // one operation changes an accumulator by at most 2^32: a jump between the two ends of
    // the 40-bit range is a wrap
    if (((o >= lim38) && (n < -lim38)) || ((o < -lim38) && (n >= lim38))) begin
      cov.sample_event(EV_WRAP_39);
    end
    if (t.sat && v) cov.sample_event(EV_SAT_CLAMP);
  endfunction

  function void check(od_mac_tb_ctrl c, od_mac_tb_obs o);
    cycles_checked++;
    if (c.in_reset) begin
      for (int unsigned i = 0; i < NUM_ACC; i++) od_mac_ref_set_acc(i, 64'd0);
    end
    for (int unsigned i = 0; i < NUM_ACC; i++) begin
      bit [ACC_W-1:0] exp_acc = ACC_W'(od_mac_ref_get_acc(i));
      if (o.acc[i] !== exp_acc) begin
        mismatch(c.cycle, $sformatf("acc_o[%0d] = %010x, expected %010x", i, o.acc[i], exp_acc));
      end
    end
    if (!c.in_reset && c.w_txn != null && c.w_commit) begin
      od_mac_tb_txn   t = c.w_txn;
      int unsigned    gpr;
      int unsigned    z;
      int unsigned    n;
      int unsigned    v;
      int             st;
      bit [ACC_W-1:0] old_v = ACC_W'(od_mac_ref_get_acc(32'(t.acc)));
      bit [ACC_W-1:0] old_src = ACC_W'(od_mac_ref_get_acc(32'(t.src)));
      bit [ACC_W-1:0] new_v;
      bit             spec_holds;
      st = od_mac_ref_exec(t.encode(), t.a, t.b, gpr, z, n, v);
      if (st != 0 || z > 1 || n > 1 || v > 1) begin
        $fatal(1, "od_mac_tb: the model did not execute %s (status %0d)", t.sprint(), st);
      end
      new_v = ACC_W'(od_mac_ref_get_acc(32'(t.acc)));
      checked++;
      per_kind[t.kind]++;
      if (o.w_acc_we !== t.writes_acc() || o.w_gpr_valid !== t.is_gpr() ||
          (t.is_gpr() && o.w_gpr_result !== gpr) ||
          o.w_z !== 1'(z) || o.w_n !== 1'(n) || o.w_v !== 1'(v)) begin
        mismatch(c.cycle, $sformatf(
                 {
                   "%s fwd=%0d: acc_we=%0d gpr_valid=%0d gpr=%08x z=%0d",
                   " n=%0d v=%0d, expected acc_we=%0d gpr_valid=%0d",
                   " gpr=%08x z=%0d n=%0d v=%0d (acc a%0d before %010x,",
                   " model after %010x)"
                 },
                 t.sprint(),
                 t.fwd,
                 o.w_acc_we,
                 o.w_gpr_valid,
                 o.w_gpr_result,
                 o.w_z,
                 o.w_n,
                 o.w_v,
                 t.writes_acc(),
                 t.is_gpr(),
                 gpr,
                 z,
                 n,
                 v,
                 t.acc,
                 old_v,
                 new_v
                 ));
      end
      spec_holds = t.has_spec && (t.spec_any_acc || old_src == t.spec_acc);
      if (spec_holds) spec_checked++;
      if (spec_holds && (gpr != t.spec_gpr || v != 32'(t.spec_v))) begin
        mismatch(c.cycle, $sformatf(
                 "%s: model gives %08x v=%0d, the specification %08x v=%0d",
                 t.sprint(),
                 gpr,
                 v,
                 t.spec_gpr,
                 t.spec_v
                 ));
      end
      cov.sample_op(t);
      arith_events(t, old_v, new_v, 1'(v));
      if (t.is_ext() && v != 0) cov.sample_event(EV_EXT_CLAMP);
      if (t.is_ext() && t.fwd_from_arith) cov.sample_event(EV_EXT_AFTER_MAC);
    end else if (o.w_acc_we !== 1'b0 || o.w_gpr_valid !== 1'b0) begin
      mismatch(c.cycle, $sformatf(
               "no commit expected (%s), acc_we=%0d gpr_valid=%0d",
               c.in_reset ? "reset" : (c.w_txn == null) ? "W empty" : $sformatf(
                   "killed %s", c.w_txn.sprint()
               ),
               o.w_acc_we,
               o.w_gpr_valid
               ));
    end
    if (c.restore) begin
      for (int unsigned i = 0; i < NUM_ACC; i++) od_mac_ref_set_acc(i, 64'(c.restore_data[i]));
    end
  endfunction

  function void report();
    $display("mac: %0d worked examples of the specification checked", spec_checked);
    for (int i = 0; i < NumKind; i++) begin
      $display("mac: checked %-11s %0d", od_mac_tb_kind_e'(i), per_kind[i]);
      if (per_kind[i] == 0) begin
        mismatches++;
        $display("mac: FAIL: no %s operation was checked", od_mac_tb_kind_e'(i));
      end
    end
  endfunction
endclass
