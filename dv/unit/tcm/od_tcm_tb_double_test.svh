// Double-bit errors (included in od_tcm_tb): on every read port, every adjacent pair of
// code-word bits of both lanes and as many random pairs, planted by the RAM backdoor. The
// model classifies the syndrome as uncorrectable. Expected: the port's indication gives the
// lane as uncorrectable with its syndrome; nothing is written back (the RAM keeps the
// planted lane); the slave read answers err with data 0; a merge that touches the lane
// refuses it (the lane keeps its old code word) and a merge of the other lane writes that
// lane only; one lane is counted uncorrectable and recorded first. The word is restored
// from the reference afterwards.
task automatic double_test();
  bit [63:0] rdata;
  bit [63:0] planted;
  bit [63:0] after;
  bit [63:0] ref_data;
  bit [13:0] cb;
  bit [13:0] cb_after;
  bit [13:0] unused;
  bit rerr;
  int pos;
  od_tcm_ecc_err_t err;

  for (int unsigned p = 0; p < NumPorts; p++) begin
    if (p == PortScrub) set_scrub(1);
    for (int unsigned l = 0; l < 2; l++) begin
      for (int unsigned n = 0; n < 76; n++) begin
        int unsigned i = test_word(p);
        int unsigned k1 = (n < 38) ? n : $urandom_range(38);
        int unsigned k2 = (n < 38) ? n + 1 : (k1 + 1 + $urandom_range(37)) % 39;
        int unsigned lt = $urandom_range(1);
        bit [6:0] syn;
        clear_status();
        flip_bit(i, l, k1);
        flip_bit(i, l, k2);
        bd_read(1, i, planted, cb);
        syn = code_t::syndrome(planted[l*32+:32], cb[l*7+:7]);
        check(code_t::classify(syn, pos) == 2, "model: double error detected");
        port_op(p, i, lt, rdata, rerr, err);
        if (p == PortSlv) check(rerr && rdata == '0, "slave: err without data");
        if (p == PortCore || p == PortNext) check(rdata == planted, "core port data raw");
        if (p != PortScrub) begin
          check(err.valid && err.uncorr == 2'(1 << l) && err.corr == '0, $sformatf(
                "port %0d lane %0d bits %0d,%0d: uncorrectable", p, l, k1, k2));
          check(err.syndrome[l*7+:7] == syn, "syndrome of the double error");
          check(
              err.refused == (((p == PortCoreMerge || p == PortSlvMerge) && lt == l) ?
                                2'(1 << l) : 2'b00),
              "merge refusal of the touched lane");
        end
        idle(4);
        bd_read(1, i, after, cb_after);
        bd_read(0, i, ref_data, unused);
        check(after[l*32+:32] == planted[l*32+:32] && cb_after[l*7+:7] == cb[l*7+:7],
              "uncorrectable lane not written");
        if ((p == PortCoreMerge || p == PortSlvMerge) && lt != l) begin
          check(after[lt*32+:32] == ref_data[lt*32+:32] && cb_after[lt*7+:7] == code_t::encode(
                ref_data[lt*32+:32]), "other lane merged");
        end
        check(d_ecc.stat.uncorrectable == 1 && d_ecc.stat.corrected == 0, "counted uncorrectable");
        check(d_ecc.stat.first_valid && d_ecc.stat.first_uncorr && d_ecc.stat.first_addr == addr_of(
              i) + 32'(4 * l) && d_ecc.stat.first_syndrome == syn, "first failing lane recorded");
        put_word(i, ref_data);
      end
    end
    if (p == PortScrub) set_scrub(0);
  end
endtask
