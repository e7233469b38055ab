// Initialization from random RAM contents (included in od_tcm_tb): the ECC TCM leaves reset
// with the engine enabled; its RAM holds random data with invalid check bits before. While
// the engine runs both ports are refused (a slave read is held without a grant); done rises
// BankWords + 1 cycles after reset (the TCM page); then every word is read on the core
// port, the second port and the slave port: data 0 and no error indication anywhere.
task automatic init_test();
  int unsigned invalid = 0;
  int unsigned cycles = 0;
  bit [63:0] d;
  bit [13:0] cb;
  bit [63:0] rdata;
  bit rerr;
  od_tcm_ecc_err_t err;

  // before the engine runs: the random contents are not code words
  for (int unsigned i = 0; i < Words; i++) begin
    bd_read(1, i, d, cb);
    if (cb != enc64(d)) invalid++;
  end
  check(invalid > Words / 2, "random RAM contents before initialization");

  @(negedge clk);
  rst_n = 1'b1;
  slv_req = '{req: 1'b1, we: 1'b0, addr: addr_of(3), wdata: '0, be: '1};
  forever begin
    @(posedge clk);
    cycles++;
    #1;
    if (d_ecc.stat.init_done) break;
    check(d_ecc.stat.init_busy, "engine busy until done");
    check(d_refuse == '1, "core refused while initializing");
    check(!d_slv_rsp.gnt, "slave refused while initializing");
    if (cycles > BankWords + 10) break;
  end
  check(cycles == BankWords + 1, $sformatf("initialization took %0d cycles", cycles));
  #1 check(d_slv_rsp.gnt, "slave granted after initialization");
  @(negedge clk);
  slv_req = '0;
  idle(2);
  cmp_grants = 1'b1;
  for (int unsigned i = 0; i < Words; i++) begin
    check(word_clean_zero(i), "word 0 with valid check bits after initialization");
  end
  for (int unsigned i = 0; i < Words; i++) begin
    core_access(i, 1'b0, '0, '0, rdata, err);
    check(rdata == '0 && !err.valid, "core read after initialization: 0, no error");
    next_read(i, rdata, err);
    check(rdata == '0 && !err.valid, "second-port read after initialization: 0, no error");
    slv_access(i, 1'b0, '0, '0, rdata, rerr, err);
    check(rdata == '0 && !rerr && !err.valid, "slave read after initialization: 0, no error");
  end
  idle(2);
  check(d_ecc.stat.corrected == '0 && d_ecc.stat.uncorrectable == '0 && !d_ecc.stat.first_valid,
        "no error counted after initialization");
endtask

function automatic bit word_clean_zero(int unsigned i);
  bit [63:0] d;
  bit [13:0] cb;
  bd_read(1, i, d, cb);
  return (d == '0) && (cb == '0);
endfunction
