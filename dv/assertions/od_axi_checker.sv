// od_axi_checker: AXI4 protocol checker, concurrent assertions on one AXI port (a monitor).
//
// Written from the AMBA AXI and ACE Protocol Specification: "Reset" and "Handshake process"
// (A3.1.2, A3.2.1), "Relationships between the channels" (A3.3), "Address structure" and
// "Burst type" (A3.4.1), "Transaction ID" and read and write ordering (A5), "Exclusive access
// restrictions" (A7.2.4), "Memory types" (A4.4: AxCACHE). Master obligations are checked on
// AR, AW and W; slave obligations on R and B: handshake stability, no response without its
// request, RLAST on the last beat of the oldest read of that ID (same-ID responses in
// order), one B per write whose address and data have been accepted, valids low in reset and
// in the first cycle after it. Forbidden bursts: with MasterLegal they are master errors; on
// a slave port (MasterLegal = 0, where a test sends them on purpose) every beat of their
// response must be SLVERR. MaxIdle > 0: a response must come within MaxIdle cycles while
// any transaction is outstanding (0: not checked, for a port whose slave may never answer).
// Not checked: X values (Verilator is two-state), write strobes against the beat's lanes.
// Latency: none; handshakes: none (inputs only).
module od_axi_checker #(
  parameter type req_t = logic,
  parameter type resp_t = logic,
  parameter bit MasterLegal = 1'b1,  // forbidden bursts are master errors (else SLVERR)
  parameter int unsigned MaxIdle = 0,  // cycles without a response while one is due
  parameter int unsigned Depth = 16  // transactions tracked per ID
) (
  input logic  clk_i,
  input logic  rst_ni,
  input req_t  req_i,
  input resp_t resp_i
);

  localparam int unsigned IdW = $bits(req_i.ar.id);
  localparam int unsigned NumIds = 1 << IdW;
  localparam int unsigned DataBytes = $bits(req_i.w.strb);
  localparam int unsigned MaxSize = $clog2(DataBytes);
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CntW = PtrW + 1;
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespSlvErr = 2'b10;

  if ((Depth < 2) || ((1 << PtrW) != Depth)) begin : gen_depth_check
    $fatal(1, "od_axi_checker: Depth must be a power of two, at least 2");
  end

  typedef logic [$bits(req_i.ar.addr)-1:0] addr_t;

  // A burst the specification forbids: reserved type, size wider than the bus, a WRAP of a
  // length other than 2, 4, 8, 16 beats or with an unaligned address, a FIXED burst over 16
  // beats, an INCR burst across a 4 KB boundary, an exclusive access whose total size is not
  // a power of two up to 128 bytes or whose address is not aligned to it.
  function automatic logic burst_bad(input addr_t addr, input logic [7:0] len,
                                     input logic [2:0] size, input logic [1:0] burst,
                                     input logic lock);
    logic [12:0] first;
    logic [20:0] last;
    logic [11:0] total;
    logic        bad;
    bad = (burst == 2'b11) || (32'(size) > MaxSize);
    if (burst == BurstWrap) begin
      bad |= !(len inside {8'd1, 8'd3, 8'd7, 8'd15});
      bad |= ((addr & ((addr_t'(1) << size) - addr_t'(1))) != '0);
    end
    if (burst == BurstFixed) begin
      bad |= (len > 8'd15);
    end
    if (burst == BurstIncr) begin
      first = {1'b0, addr[11:0]} & ~13'((1 << size) - 1);
      last = 21'(first) + ((21'(len) + 21'd1) << size) - 21'd1;
      bad |= (last[20:12] != 9'd0);
    end
    if (lock) begin
      total = 12'((13'(len) + 13'd1) << size);
      bad |= (len > 8'd15) || (total > 12'd128) || ((total & (total - 12'd1)) != 12'd0);
      bad |= ((addr & (addr_t'(total) - addr_t'(1))) != '0);
    end
    return bad;
  endfunction

  // A non-modifiable transaction (AxCACHE[1] = 0) has AxCACHE[3:2] = 0.
  function automatic logic cache_bad(input logic [3:0] cache);
    return !cache[1] && (cache[3:2] != 2'b00);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Handshakes
  // ------------------------------------------------------------------------------------------
  logic ar_hs;
  logic aw_hs;
  logic w_hs;
  logic r_hs;
  logic b_hs;
  logic ar_bad;
  logic aw_bad;

  assign ar_hs = req_i.ar_valid && resp_i.ar_ready;
  assign aw_hs = req_i.aw_valid && resp_i.aw_ready;
  assign w_hs = req_i.w_valid && resp_i.w_ready;
  assign r_hs = resp_i.r_valid && req_i.r_ready;
  assign b_hs = resp_i.b_valid && req_i.b_ready;
  assign ar_bad = burst_bad(req_i.ar.addr, req_i.ar.len, req_i.ar.size, req_i.ar.burst,
                            req_i.ar.lock);
  assign aw_bad = burst_bad(req_i.aw.addr, req_i.aw.len, req_i.aw.size, req_i.aw.burst,
                            req_i.aw.lock);

  // ------------------------------------------------------------------------------------------
  // Outstanding reads, per ID in request order: length and whether the burst is forbidden
  // ------------------------------------------------------------------------------------------
  logic [7:0]      ar_len_q  [NumIds][Depth];
  logic            ar_bad_q  [NumIds][Depth];
  logic [PtrW-1:0] ar_head_q [NumIds];
  logic [PtrW-1:0] ar_tail_q [NumIds];
  logic [CntW-1:0] ar_cnt_q  [NumIds];
  logic [7:0]      r_beat_q  [NumIds];
  logic [IdW-1:0]  r_id;
  logic            r_expected;
  logic            r_last_due;
  logic            r_err_due;
  logic            ar_full;

  assign r_id = resp_i.r.id;
  assign r_expected = (ar_cnt_q[r_id] != '0);
  assign r_last_due = (r_beat_q[r_id] == ar_len_q[r_id][ar_head_q[r_id]]);
  assign r_err_due = ar_bad_q[r_id][ar_head_q[r_id]];
  assign ar_full = (ar_cnt_q[req_i.ar.id] == CntW'(Depth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumIds; i++) begin
        ar_head_q[i] <= '0;
        ar_tail_q[i] <= '0;
        ar_cnt_q[i] <= '0;
        r_beat_q[i] <= '0;
      end
    end else begin
      if (ar_hs && !ar_full) begin
        ar_len_q[req_i.ar.id][ar_tail_q[req_i.ar.id]] <= req_i.ar.len;
        ar_bad_q[req_i.ar.id][ar_tail_q[req_i.ar.id]] <= ar_bad;
        ar_tail_q[req_i.ar.id] <= ar_tail_q[req_i.ar.id] + 1'b1;
      end
      if (r_hs && r_expected) begin
        if (resp_i.r.last) begin
          ar_head_q[r_id] <= ar_head_q[r_id] + 1'b1;
          r_beat_q[r_id] <= '0;
        end else begin
          r_beat_q[r_id] <= r_beat_q[r_id] + 1'b1;
        end
      end
      for (int unsigned i = 0; i < NumIds; i++) begin
        ar_cnt_q[i] <= ar_cnt_q[i] + CntW'(ar_hs && !ar_full && (req_i.ar.id == IdW'(i))) -
                       CntW'(r_hs && r_expected && resp_i.r.last && (r_id == IdW'(i)));
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Writes: AW in order (id, length, forbidden), W bursts in order (length), matched in pairs;
  // a matched pair is a write whose B may come (per ID, with its forbidden mark in order)
  // ------------------------------------------------------------------------------------------
  localparam int unsigned WDepth = 2 * Depth;
  localparam int unsigned WPtrW = $clog2(WDepth);

  logic [IdW-1:0]   aw_id_q   [WDepth];
  logic [7:0]       aw_len_q  [WDepth];
  logic             aw_bad_q  [WDepth];
  logic [WPtrW-1:0] aw_head_q;
  logic [WPtrW-1:0] aw_tail_q;
  logic [WPtrW:0]   aw_cnt_q;
  logic [8:0]       wb_len_q  [WDepth];  // beats of each completed W burst
  logic [WPtrW-1:0] wb_head_q;
  logic [WPtrW-1:0] wb_tail_q;
  logic [WPtrW:0]   wb_cnt_q;
  logic [8:0]       w_beat_q;            // beats of the W burst in progress
  logic             bd_bad_q  [NumIds][Depth];
  logic [PtrW-1:0]  bd_head_q [NumIds];
  logic [PtrW-1:0]  bd_tail_q [NumIds];
  logic [CntW-1:0]  bd_cnt_q  [NumIds];
  logic             pair;                // an AW and a completed W burst meet
  logic             pair_len_ok;
  logic [IdW-1:0]   pair_id;
  logic             aw_full;
  logic             wb_full;
  logic             bd_full;
  logic [IdW-1:0]   b_id;
  logic             b_expected;
  logic             b_pair;
  logic             b_err_due;

  assign pair = (aw_cnt_q != '0) && (wb_cnt_q != '0);
  assign pair_id = aw_id_q[aw_head_q];
  assign pair_len_ok = (wb_len_q[wb_head_q] == 9'(aw_len_q[aw_head_q]) + 9'd1);
  assign aw_full = (aw_cnt_q == (WPtrW + 1)'(WDepth));
  assign wb_full = (wb_cnt_q == (WPtrW + 1)'(WDepth));
  assign bd_full = pair && (bd_cnt_q[pair_id] == CntW'(Depth));
  assign b_id = resp_i.b.id;
  // A B may come in the cycle after the last of its AW and WLAST handshakes, the cycle its
  // pair is matched: the pair then serves it directly.
  assign b_pair = pair && (pair_id == b_id) && (bd_cnt_q[b_id] == '0);
  assign b_expected = (bd_cnt_q[b_id] != '0) || b_pair;
  assign b_err_due = b_pair ? aw_bad_q[aw_head_q] : bd_bad_q[b_id][bd_head_q[b_id]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_head_q <= '0;
      aw_tail_q <= '0;
      aw_cnt_q <= '0;
      wb_head_q <= '0;
      wb_tail_q <= '0;
      wb_cnt_q <= '0;
      w_beat_q <= '0;
      for (int unsigned i = 0; i < NumIds; i++) begin
        bd_head_q[i] <= '0;
        bd_tail_q[i] <= '0;
        bd_cnt_q[i] <= '0;
      end
    end else begin
      if (aw_hs && !aw_full) begin
        aw_id_q[aw_tail_q] <= req_i.aw.id;
        aw_len_q[aw_tail_q] <= req_i.aw.len;
        aw_bad_q[aw_tail_q] <= aw_bad;
        aw_tail_q <= aw_tail_q + 1'b1;
      end
      if (w_hs) begin
        w_beat_q <= req_i.w.last ? 9'd0 : w_beat_q + 9'd1;
        if (req_i.w.last && !wb_full) begin
          wb_len_q[wb_tail_q] <= w_beat_q + 9'd1;
          wb_tail_q <= wb_tail_q + 1'b1;
        end
      end
      if (pair && !bd_full) begin
        aw_head_q <= aw_head_q + 1'b1;
        wb_head_q <= wb_head_q + 1'b1;
        bd_bad_q[pair_id][bd_tail_q[pair_id]] <= aw_bad_q[aw_head_q];
        bd_tail_q[pair_id] <= bd_tail_q[pair_id] + 1'b1;
      end
      if (b_hs && b_expected) begin
        bd_head_q[b_id] <= bd_head_q[b_id] + 1'b1;
      end
      aw_cnt_q <= aw_cnt_q + (WPtrW + 1)'(aw_hs && !aw_full) -
                  (WPtrW + 1)'(pair && !bd_full);
      wb_cnt_q <= wb_cnt_q + (WPtrW + 1)'(w_hs && req_i.w.last && !wb_full) -
                  (WPtrW + 1)'(pair && !bd_full);
      for (int unsigned i = 0; i < NumIds; i++) begin
        bd_cnt_q[i] <= bd_cnt_q[i] + CntW'(pair && !bd_full && (pair_id == IdW'(i))) -
                       CntW'(b_hs && b_expected && (b_id == IdW'(i)));
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Reset and liveness
  // ------------------------------------------------------------------------------------------
  logic        first_q;      // the first cycle after reset
  logic        due;          // a response is owed
  logic [31:0] idle_q;       // cycles without an R or B handshake while one is owed

  always_comb begin
    due = (aw_cnt_q != '0) || (wb_cnt_q != '0);
    for (int unsigned i = 0; i < NumIds; i++) begin
      due |= (ar_cnt_q[i] != '0) || (bd_cnt_q[i] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      idle_q <= '0;
    end else begin
      first_q <= 1'b0;
      idle_q <= (!due || r_hs || b_hs) ? 32'd0 : idle_q + 32'd1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions (the checker is its own assertion section)
  // ------------------------------------------------------------------------------------------
  // The reset is the asynchronous reset of the tracking flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // Reset: no valid in reset, no master valid in the first cycle after it.
  a_reset_master_valids :
  assert property (@(posedge clk_i) rst_ni || !(req_i.ar_valid || req_i.aw_valid || req_i.w_valid))
  else $error("AXI: a master valid is high in reset");
  a_reset_slave_valids :
  assert property (@(posedge clk_i) rst_ni || !(resp_i.r_valid || resp_i.b_valid))
  else $error("AXI: a slave valid is high in reset");
  a_first_valids :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !first_q || !(req_i.ar_valid || req_i.aw_valid || req_i.w_valid))
  else $error("AXI: a master valid in the first cycle after reset");
  // Handshake: a valid stays high, its payload stable, until its ready.
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_i.ar_valid && !resp_i.ar_ready) |=> (req_i.ar_valid && $stable(
      req_i.ar
  )))
  else $error("AXI: AR dropped or changed before AR ready");
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_i.aw_valid && !resp_i.aw_ready) |=> (req_i.aw_valid && $stable(
      req_i.aw
  )))
  else $error("AXI: AW dropped or changed before AW ready");
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_i.w_valid && !resp_i.w_ready) |=> (req_i.w_valid && $stable(
      req_i.w
  )))
  else $error("AXI: W dropped or changed before W ready");
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (resp_i.r_valid && !req_i.r_ready) |=> (resp_i.r_valid && $stable(
      resp_i.r
  )))
  else $error("AXI: R dropped or changed before R ready");
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (resp_i.b_valid && !req_i.b_ready) |=> (resp_i.b_valid && $stable(
      resp_i.b
  )))
  else $error("AXI: B dropped or changed before B ready");
  // Bursts and attributes the specification forbids (master ports), cache encodings.
  a_ar_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !MasterLegal || !req_i.ar_valid || !ar_bad)
  else $error("AXI: forbidden read burst at %h", req_i.ar.addr);
  a_aw_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !MasterLegal || !req_i.aw_valid || !aw_bad)
  else $error("AXI: forbidden write burst at %h", req_i.aw.addr);
  a_ar_cache :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !req_i.ar_valid || !cache_bad(
      req_i.ar.cache
  ))
  else $error("AXI: reserved ARCACHE %b", req_i.ar.cache);
  a_aw_cache :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !req_i.aw_valid || !cache_bad(
      req_i.aw.cache
  ))
  else $error("AXI: reserved AWCACHE %b", req_i.aw.cache);
  // Reads: a beat only for an outstanding read of its ID; RLAST on the last beat of the
  // oldest read of that ID and only there; SLVERR on every beat of a forbidden read.
  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !r_hs || r_expected)
  else $error("AXI: R beat of ID %0d without an outstanding read", r_id);
  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(r_hs && r_expected) || (resp_i.r.last == r_last_due))
  else
    $error("AXI: RLAST %0b on beat %0d of a read of ID %0d", resp_i.r.last, r_beat_q[r_id], r_id);
  a_r_forbidden_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(r_hs && r_expected && r_err_due) || (resp_i.r.resp == RespSlvErr))
  else $error("AXI: a forbidden read of ID %0d answered without SLVERR", r_id);
  // Writes: WLAST on the beat the write's AWLEN names (W in AW order); a B only for a write
  // whose address and data were accepted; SLVERR for a forbidden write.
  a_w_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pair || pair_len_ok)
  else
    $error("AXI: a W burst of %0d beats for AWLEN %0d", wb_len_q[wb_head_q], aw_len_q[aw_head_q]);
  a_w_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !w_hs || (w_beat_q < 9'd256))
  else $error("AXI: a W burst longer than 256 beats");
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !b_hs || b_expected)
  else $error("AXI: B of ID %0d without an accepted write", b_id);
  a_b_forbidden_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(b_hs && b_expected && b_err_due) || (resp_i.b.resp == RespSlvErr))
  else $error("AXI: a forbidden write of ID %0d answered without SLVERR", b_id);
  // Liveness: a response within MaxIdle cycles while one is owed.
  a_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (MaxIdle == 0) || (idle_q < MaxIdle))
  else $error("AXI: no response for %0d cycles while one is owed", idle_q);
  // The checker's own capacity: a check that cannot track a transaction fails.
  a_capacity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((ar_hs && ar_full) || (aw_hs && aw_full) || (w_hs && req_i.w.last && wb_full) ||
      bd_full))
  else $error("AXI checker: more outstanding transactions than Depth");
  /* verilator lint_on SYNCASYNCNET */

  // Fields the checker does not read.
  logic unused_fields;
  assign unused_fields = ^{req_i.w.data, req_i.w.strb, req_i.w.user, resp_i.r.data,
                           resp_i.r.user, resp_i.b.user};

endmodule
