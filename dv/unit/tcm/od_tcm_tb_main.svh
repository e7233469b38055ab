// Test sequence of od_tcm_tb (included in it).
initial begin
  automatic int unsigned seed;
  automatic int unsigned traffic = 30000;
  if (CfgSel > 1) $fatal(1, "od_tcm_tb: CfgSel must be 0 or 1");
  if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
  void'($value$plusargs("TRAFFIC=%d", traffic));
  if (!code_t::table_ok()) $fatal(1, "FAIL: the model's column table is not a Hsiao code");
  rst_n = 1'b0;
  core_req = '0;
  next_req = '0;
  slv_req = '0;
  claim = '0;
  ctrl = '0;
  ctrl.init_en = 1'b1;
  repeat (3) @(negedge clk);
  init_test();
  // both TCMs the same random contents, the ECC TCM with valid check bits
  for (int unsigned i = 0; i < Words; i++) begin
    put_word(i, {$urandom, $urandom});
  end
  single_test();
  double_test();
  inject_test();
  traffic_test(traffic);
  $display("tcm: %0d checks, %0d mismatches", checks, mismatches);
  if (mismatches != 0) $fatal(1, "FAIL: %0d mismatches", mismatches);
  if (checks < 10000) $fatal(1, "FAIL: only %0d checks", checks);
  $display("PASS");
  $finish;
end
