// Scrubbing under traffic (included in od_tcm_tb): single-bit errors planted at random words
// (data or check bit, either lane), the scrubber running at a random interval, and random
// core, second-port and slave traffic (reads anywhere; whole-lane and sub-word writes to the
// lower half only, so that the upper half's errors are left to the scrubber; the core honours
// core_refuse_o and claims extra banks at random; the slave holds a refused
// request). Every cycle the grants, refusals and response flags equal the reference TCM's
// (ECC off), the slave data equals the reference's (corrected inline) and the core data
// differs in one bit at most. The scrubber must progress under traffic; after the traffic
// it runs two more passes, then every word equals the reference's with valid check bits.
task automatic traffic_test(int unsigned cycles);
  int unsigned interval = 1 + $urandom_range(3);
  int unsigned planted = (Words < 1024) ? Words / 8 : 256;
  bit slv_pend = 1'b0;
  bit [31:0] start_addr;
  int unsigned progress;
  bit [15:0] start_passes;
  int unsigned bound;
  int unsigned dirty = 0;
  int unsigned planted_high = 0;

  for (int unsigned n = 0; n < planted; n++) begin
    int unsigned i = $urandom_range(Words / planted - 1) + n * (Words / planted);
    flip_bit(i, $urandom_range(1), $urandom_range(38));
    if (i >= Words / 2) planted_high++;
  end
  clear_status();
  set_scrub(interval);
  start_addr = d_ecc.stat.scrub_addr;
  start_passes = d_ecc.stat.scrub_passes;
  cmp_data = 1'b1;
  for (int unsigned c = 0; c < cycles; c++) begin
    @(negedge clk);
    // slave: hold a refused request, else maybe a new one
    if (!slv_pend || d_slv_gnt_q) begin
      slv_pend = ($urandom_range(99) < 45);
      slv_req = '0;
      if (slv_pend) begin
        bit we = 1'($urandom_range(1));
        slv_req = '{
            req: 1'b1,
            we: we,
            addr: addr_of(traffic_word(we)),
            wdata: {$urandom, $urandom},
            be: rand_be()
        };
      end
    end
    // core: a bank that is not refused
    core_req = '0;
    next_req = '0;
    claim = '0;
    if ($urandom_range(99) < 50) begin
      bit we = ($urandom_range(99) < 40);
      int unsigned i = traffic_word(we);
      if ((d_refuse & bank_of(i)) == '0) begin
        core_req = '{req: 1'b1, we: we, addr: addr_of(i), wdata: {$urandom, $urandom},
                     be: rand_be()};
        claim = bank_of(i);
        if (!we && $urandom_range(99) < 30) begin
          next_req = '{req: 1'b1, we: 1'b0, addr: addr_of((i + 1) % Words), wdata: '0, be: '1};
          claim = '1;
        end
      end
    end else if ($urandom_range(99) < 10) begin
      next_req = '{req: 1'b1, we: 1'b0, addr: addr_of($urandom_range(Words - 1)), wdata: '0,
                   be: '1};
      claim = '1;
    end
    if ($urandom_range(99) < 10) claim = claim | Banks'($urandom);
    #1 d_slv_gnt_q = d_slv_rsp.gnt;
  end
  // the slave's last request runs to its grant; the core stops
  @(negedge clk);
  core_req = '0;
  next_req = '0;
  claim = '0;
  while (slv_pend && !d_slv_gnt_q) begin
    #1 d_slv_gnt_q = d_slv_rsp.gnt;
    @(negedge clk);
  end
  idle(2);
  progress = (d_ecc.stat.scrub_addr - start_addr) / 8 +
             Words * 32'(16'(d_ecc.stat.scrub_passes - start_passes));
  $display("tcm: traffic %0d cycles, scrub interval %0d, %0d words scrubbed under traffic", cycles,
           interval, progress);
  check(progress > cycles / (8 * (interval + 1)), "scrubber progresses under traffic");
  cmp_data = 1'b0;
  start_passes = d_ecc.stat.scrub_passes;
  bound = Words * (interval + 2) * 3;
  for (int unsigned c = 0; c < bound; c++) begin
    @(negedge clk);
    if (16'(d_ecc.stat.scrub_passes - start_passes) >= 2) break;
  end
  check(16'(d_ecc.stat.scrub_passes - start_passes) >= 2, "two scrub passes after traffic");
  set_scrub(0);
  idle(4);
  for (int unsigned i = 0; i < Words; i++) begin
    if (!word_clean(i)) dirty++;
  end
  check(dirty == 0, $sformatf("%0d words differ from the reference after scrubbing", dirty));
  check(planted_high > 0, "errors planted where traffic never writes");
  check(d_ecc.stat.corrected > 0 && d_ecc.stat.uncorrectable == 0, "scrub corrections counted");
  $display("tcm: %0d lanes corrected during traffic and scrubbing", d_ecc.stat.corrected);
endtask

bit d_slv_gnt_q = 1'b0;

// Traffic writes only the lower half of the TCM, so that the errors planted in the upper half
// are removed by the scrubber (or the write-back of a read), never by a new write.
function automatic int unsigned traffic_word(bit we);
  return we ? $urandom_range(Words / 2 - 1) : $urandom_range(Words - 1);
endfunction

function automatic bit [7:0] rand_be();
  case ($urandom_range(
      4
  ))
    0: return 8'hff;
    1: return 8'h0f;
    2: return 8'hf0;
    3: return 8'(1 << $urandom_range(7));
    default: return 8'($urandom_range(255));
  endcase
endfunction
