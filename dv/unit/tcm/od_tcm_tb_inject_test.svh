// Error injection through ecc_ctrl_i (included in od_tcm_tb): for every data bit (64) and
// check bit (14) of a word, injection is armed with that bit and the next write is a core
// or slave write of the whole word or a core or slave merge into the bit's lane (in turn).
// Expected: inj_pending while armed and cleared by the write; the RAM holds the written
// code word (from the model) with that one bit inverted; a second write is not changed; a
// core read of the word reports the single error with the bit's column as syndrome and the
// word is written back. Then pairs of bits of one lane: the read reports uncorrectable.
task automatic inject_test();
  bit [63:0] rdata;
  bit [63:0] stored;
  bit [63:0] ref_data;
  bit [13:0] cb;
  bit [13:0] unused;
  bit rerr;
  od_tcm_ecc_err_t err;

  for (int unsigned t = 0; t < 64 + 14 + 16; t++) begin
    int unsigned i = $urandom_range(Words - 1);
    int unsigned j = (i + 1 + $urandom_range(Words - 2)) % Words;
    bit dbl = (t >= 78);
    int unsigned b1 = dbl ? $urandom_range(38) : ((t < 64) ? t % 32 : 32 + (t - 64) % 7);
    int unsigned b2 = (b1 + 1 + $urandom_range(37)) % 39;
    int unsigned l = dbl ? $urandom_range(1) : ((t < 64) ? t / 32 : (t - 64) / 7);
    bit [63:0] mask_d = '0;
    bit [13:0] mask_c = '0;
    bit [63:0] wdata = {$urandom, $urandom};
    bit [7:0] be = (t % 4 < 2) ? 8'hff : 8'(1 << (l * 4 + $urandom_range(3)));
    if (b1 < 32) mask_d[l*32+b1] = 1'b1;
    else mask_c[l*7+b1-32] = 1'b1;
    if (dbl) begin
      if (b2 < 32) mask_d[l*32+b2] = 1'b1;
      else mask_c[l*7+b2-32] = 1'b1;
    end
    clear_status();
    @(negedge clk);
    ctrl.inj_arm = 1'b1;
    ctrl.inj_data = mask_d;
    ctrl.inj_check = mask_c;
    @(negedge clk);
    ctrl.inj_arm = 1'b0;
    ctrl.inj_data = '0;
    ctrl.inj_check = '0;
    check(d_ecc.stat.inj_pending, "injection armed");
    if (t % 2 == 0) core_access(i, 1'b1, wdata, be, rdata, err);
    else slv_access(i, 1'b1, wdata, be, rdata, rerr, err);
    idle(2);
    check(!d_ecc.stat.inj_pending, "injection applied once");
    bd_read(1, i, stored, cb);
    bd_read(0, i, ref_data, unused);
    check(stored == (ref_data ^ mask_d) && cb == (enc64(ref_data) ^ mask_c), $sformatf(
          "injection %0d: code word with the chosen bits inverted", t));
    core_access(j, 1'b1, {$urandom, $urandom}, 8'hff, rdata, err);
    idle(1);
    check(word_clean(j), "the write after the injected one is not changed");
    core_access(i, 1'b0, '0, '0, rdata, err);
    check(err.valid && err.addr == addr_of(i), "injected error reported");
    if (!dbl) begin
      check(err.corr == 2'(1 << l) && err.uncorr == '0 && err.syndrome[l*7+:7] == code_t::column(b1
            ), "injected single error: syndrome");
      idle(4);
      check(word_clean(i), "injected single error written back");
    end else begin
      check(err.uncorr == 2'(1 << l) && err.corr == '0, "injected double error: uncorrectable");
      put_word(i, ref_data);
    end
  end
endtask
