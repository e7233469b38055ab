// od_mac_tb_driver: drives the MAC unit one cycle at a time and tracks which operation is in
// E1, E2 and W from the unit's stated timing:
// - an operation offered with e1_valid_i stays in E1, inputs held, until a cycle with
//   e1_en_i; it is in E2 from the next cycle until a cycle with e2_en_i or e2_kill_i; it is
//   in W exactly one cycle after it leaves E2 with e2_en_i and no kill, and commits there
//   unless w_kill_i;
// - the rules of the caller: e1_en_i never advances E1 into an occupied E2 that neither
//   advances nor is killed; a kill in W with operations in W and E2 also kills E2; a restore
//   (acc_restore_i) never meets a W commit and is applied only with E2 empty or killed.
// Random stall and kill rates change every few hundred cycles between profiles (no stalls,
// light, heavy, long E2 stalls). Operations in E1 are also squashed at random (e1_valid_i
// dropped), more often after a W kill. Unused inputs carry random values. Reset is asserted
// (asynchronously, at the falling edge) when requested and at random, with operations in
// flight; after every reset the accumulators are restored with random data.
class od_mac_tb_driver;
  virtual od_mac_tb_if vif;
  od_mac_tb_gen        gen;
  od_mac_tb_coverage   cov;

  // stage occupancy (null: bubble)
  od_mac_tb_txn e1_q;
  od_mac_tb_txn e2_q;
  od_mac_tb_txn w_q;

  // current profile, percentages (restore in per mille)
  int unsigned p_issue;
  int unsigned p_e1_en;
  int unsigned p_e2_en;
  int unsigned p_e2_kill;
  int unsigned p_w_kill;
  int unsigned p_e1_squash;
  int unsigned p_restore;
  int unsigned profile_left;
  bit          allow_stimulus;  // false while draining

  int unsigned reset_left;
  bit          reset_req;
  int unsigned reset_per_100k;  // random reset rate, per 100000 cycles
  bit          restore_req;

  longint unsigned issued;
  longint unsigned profiles [4];

  function new(virtual od_mac_tb_if vif_i, od_mac_tb_gen gen_i, od_mac_tb_coverage cov_i);
    vif                 = vif_i;
    gen                 = gen_i;
    cov                 = cov_i;
    e1_q                = null;
    e2_q                = null;
    w_q                 = null;
    profile_left        = 0;
    allow_stimulus      = 1'b1;
    reset_left          = 0;
    reset_req           = 1'b1;
    reset_per_100k = 20;
    restore_req         = 1'b0;
    issued              = 0;
    foreach (profiles[i]) profiles[i] = 0;
  endfunction

  static function bit pct(int unsigned p);
    return urand(0, 99) < p;
  endfunction

  function void pick_profile();
    int unsigned sel = urand(0, 99);
    profile_left = urand(100, 400);
    if (sel < 35) begin
      // no stall, no kill: back-to-back operations every cycle
      profiles[0]++;
      {p_issue, p_e1_en, p_e2_en, p_e2_kill, p_w_kill, p_e1_squash, p_restore} = {
        32'd100, 32'd100, 32'd100, 32'd0, 32'd0, 32'd0, 32'd0
      };
    end else if (sel < 70) begin
      profiles[1]++;
      {p_issue, p_e1_en, p_e2_en, p_e2_kill, p_w_kill, p_e1_squash, p_restore} = {
        32'd90, 32'd90, 32'd90, 32'd2, 32'd2, 32'd1, 32'd3
      };
    end else if (sel < 85) begin
      profiles[2]++;
      {p_issue, p_e1_en, p_e2_en, p_e2_kill, p_w_kill, p_e1_squash, p_restore} = {
        32'd60, 32'd55, 32'd55, 32'd6, 32'd6, 32'd3, 32'd10
      };
    end else begin
      // long E2 stalls with E1 waiting behind them
      profiles[3]++;
      {p_issue, p_e1_en, p_e2_en, p_e2_kill, p_w_kill, p_e1_squash, p_restore} = {
        32'd100, 32'd95, 32'd35, 32'd1, 32'd1, 32'd0, 32'd2
      };
    end
  endfunction

  // Random values on the E1 inputs (no operation offered).
  function void drive_e1_idle();
    vif.e1_valid     = 1'b0;
    vif.e1_op        = od_dsp_op_t'($urandom());
    vif.e1_acc_dst   = 2'($urandom());
    vif.e1_acc_src   = 2'($urandom());
    vif.e1_rs1_field = 5'($urandom());
    vif.e1_rs2_field = 5'($urandom());
    vif.e1_a         = $urandom();
    vif.e1_b         = $urandom();
  endfunction

  function void drive_e1(od_mac_tb_txn t);
    vif.e1_valid     = 1'b1;
    vif.e1_op.funct3 = t.funct3();
    vif.e1_op.sub    = t.sub();
    vif.e1_op.xop    = t.is_gpr() ? 3'd0 : t.rd[4:2];  // xop field: 0 in every generated form
    vif.e1_acc_dst   = t.is_gpr() ? t.rd[1:0] : t.acc;
    vif.e1_acc_src   = t.acc_src_idx();
    vif.e1_rs1_field = t.rs1;
    vif.e1_rs2_field = t.rs2;
    vif.e1_a         = t.a;
    vif.e1_b         = t.b;
  endfunction

  function void drive_restore_data(od_mac_tb_ctrl c);
    foreach (c.restore_data[i]) begin
      c.restore_data[i]        = c.restore ? od_mac_tb_gen::rand_acc_value()
                                           : {8'($urandom()), 32'($urandom())};
      vif.acc_restore_data[i]  = c.restore_data[i];
    end
    vif.acc_restore = c.restore;
  endfunction

  // Applies the inputs of one cycle (called at the falling edge) and advances the stage
  // occupancy to the next cycle.
  function od_mac_tb_ctrl drive(longint unsigned cycle);
    od_mac_tb_ctrl c = new();
    bit e1_valid;
    bit e1_en;
    bit e2_en;
    bit e2_kill;
    bit w_kill;
    bit e2_stalled;
    bit leaving;
    od_mac_tb_txn e2_next;
    c.cycle = cycle;

    if (reset_left == 0 && (reset_req || (urand(0, 99_999) < reset_per_100k))) begin
      reset_req  = 1'b0;
      reset_left = urand(1, 3);
      if (e1_q != null || e2_q != null || w_q != null) cov.sample_event(EV_RESET_TRAFFIC);
    end
    if (reset_left > 0) begin
      reset_left--;
      vif.rst_n = 1'b0;
      drive_e1_idle();
      vif.e1_valid = 1'($urandom());
      vif.e1_en    = 1'($urandom());
      vif.e2_en    = 1'($urandom());
      vif.e2_kill  = 1'($urandom());
      vif.w_kill   = 1'($urandom());
      c.restore    = 1'b0;
      drive_restore_data(c);
      vif.acc_restore = 1'($urandom());
      c.in_reset   = 1'b1;
      e1_q         = null;
      e2_q         = null;
      w_q          = null;
      restore_req  = 1'b1;
      return c;
    end
    vif.rst_n = 1'b1;

    if (profile_left == 0) pick_profile();
    profile_left--;

    if (e1_q == null && allow_stimulus && pct(p_issue)) begin
      e1_q = gen.next();
      issued++;
    end
    w_kill  = (w_q != null) ? pct(p_w_kill) : pct(1);
    e2_kill = (e2_q != null) ? pct(p_e2_kill) : pct(1);
    if (w_kill && w_q != null && e2_q != null) begin
      // a kill in W kills every younger operation; forwarding from W ignores the kill
      e2_kill = 1'b1;
      cov.sample_event(EV_W_KILL_E2_KILL);
    end
    if (e1_q != null && (pct(p_e1_squash) || (w_kill && w_q != null && pct(50)))) begin
      e1_q = null;
      cov.sample_event(EV_E1_SQUASH);
    end
    e1_valid   = (e1_q != null);
    e2_en      = pct(p_e2_en);
    e2_stalled = (e2_q != null) && !e2_en && !e2_kill;
    e1_en      = e2_stalled ? 1'b0 : pct(p_e1_en);
    leaving    = (e2_q != null) && e2_en && !e2_kill;
    c.restore  = (w_q == null || w_kill) && (e2_q == null || e2_kill) &&
                 (restore_req || (urand(0, 999) < p_restore) ||
                 (w_q != null && w_kill && pct(15)));
    if (c.restore) restore_req = 1'b0;

    if (e1_valid) drive_e1(e1_q);
    else drive_e1_idle();
    vif.e1_en   = e1_en;
    vif.e2_en   = e2_en;
    vif.e2_kill = e2_kill;
    vif.w_kill  = w_kill;
    drive_restore_data(c);

    // scenario coverage
    if (e1_valid && !e1_en) cov.sample_event(EV_E1_STALL);
    if (e2_stalled) cov.sample_event(EV_E2_STALL);
    if (e2_q != null && e2_kill) cov.sample_event(EV_E2_KILL);
    if (w_q != null && w_kill) cov.sample_event(EV_W_KILL);
    if (e2_kill && e1_valid && e1_en) cov.sample_event(EV_KILL_E2_ENTER);
    if (c.restore) cov.sample_event(EV_RESTORE);
    if (c.restore && e1_valid) cov.sample_event(EV_RESTORE_E1_BUSY);
    if (c.restore && w_q != null) cov.sample_event(EV_RESTORE_W_KILLED);

    // forwarding: the operation leaving E2 reads the value written by the operation in W
    if (leaving) begin
      e2_q.fwd            = e2_q.depends_on(w_q);
      e2_q.fwd_from_arith = e2_q.fwd && w_q.is_arith();
      if (e2_q.fwd && (e2_q.reads_dst() || e2_q.reads_src())) cov.sample_event(EV_FORWARD);
    end

    c.w_txn    = w_q;
    c.w_commit = (w_q != null) && !w_kill;

    // next cycle
    if (e1_en) e2_next = e1_valid ? e1_q : null;
    else e2_next = (e2_en || e2_kill) ? null : e2_q;
    w_q  = leaving ? e2_q : null;
    e2_q = e2_next;
    if (e1_valid && e1_en) e1_q = null;
    return c;
  endfunction

  function bit idle();
    return e1_q == null && e2_q == null && w_q == null;
  endfunction

  // No new operations, no stalls and no kills: the operations in flight commit.
  function void drain();
    allow_stimulus      = 1'b0;
    reset_per_100k = 0;
    profile_left        = 1_000_000;
    {p_issue, p_e1_en, p_e2_en, p_e2_kill, p_w_kill, p_e1_squash, p_restore} =
        {32'd0, 32'd100, 32'd100, 32'd0, 32'd0, 32'd0, 32'd0};
  endfunction
endclass
