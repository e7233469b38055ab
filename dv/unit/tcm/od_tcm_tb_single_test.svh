// Single-bit errors (included in od_tcm_tb): on every read port, at every bit of both lanes,
// an error planted by the RAM backdoor. Expected from the code model: the syndrome is the
// bit's column; the port's indication (two cycles after the grant) gives the lane, no
// uncorrectable lane, the syndrome and the word address; the slave's data is the corrected
// word; a merge writes the corrected word with its byte; afterwards the word equals the
// reference TCM's with valid check bits (written back, or rewritten by the merge), one lane
// is counted corrected and the first record holds the lane's address and syndrome.
task automatic single_test();
  bit [63:0] rdata;
  bit [63:0] planted;
  bit [63:0] orig;
  bit [13:0] cb;
  bit [13:0] unused;
  bit rerr;
  int pos;
  od_tcm_ecc_err_t err;

  for (int unsigned p = 0; p < NumPorts; p++) begin
    if (p == PortScrub) set_scrub(1);
    for (int unsigned l = 0; l < 2; l++) begin
      for (int unsigned k = 0; k < 39; k++) begin
        int unsigned i = test_word(p);
        bit [6:0] syn;
        clear_status();
        bd_read(0, i, orig, unused);
        flip_bit(i, l, k);
        bd_read(1, i, planted, cb);
        syn = code_t::syndrome(planted[l*32+:32], cb[l*7+:7]);
        check(code_t::classify(syn, pos) == 1 && pos == int'(k), "model: single error located");
        port_op(p, i, $urandom_range(1), rdata, rerr, err);
        case (p)
          PortCore, PortNext: check(rdata == planted, "core port data is the stored word");
          PortSlv: check(rdata == orig && !rerr, "slave data corrected");
          default: ;
        endcase
        if (p != PortScrub) begin
          check(err.valid && err.corr == 2'(1 << l) && err.uncorr == '0 && err.refused == '0,
                $sformatf("port %0d lane %0d bit %0d: single error indicated", p, l, k));
          check(err.syndrome[l*7+:7] == syn && err.syndrome[(1-l)*7+:7] == '0, $sformatf(
                "port %0d lane %0d bit %0d: syndrome", p, l, k));
          check(err.addr == addr_of(i), "indication address");
        end
        idle(4);
        check(word_clean(i), $sformatf(
              "port %0d lane %0d bit %0d: word corrected in the RAM", p, l, k));
        check(d_ecc.stat.corrected == 1 && d_ecc.stat.uncorrectable == 0, "counted corrected");
        check(
            d_ecc.stat.first_valid && !d_ecc.stat.first_uncorr && d_ecc.stat.first_addr == addr_of(i
            ) + 32'(4 * l) && d_ecc.stat.first_syndrome == syn, "first failing lane recorded");
      end
    end
    if (p == PortScrub) set_scrub(0);
  end
endtask
