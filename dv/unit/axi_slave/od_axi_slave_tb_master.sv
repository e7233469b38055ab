// od_axi_slave_tb_master: random AXI4 master and response checker of the AXI slave unit test.
//
// With gen_en_i it creates random bursts (INCR, WRAP, FIXED; AxSIZE 0 to 3; unaligned INCR
// and FIXED starts; random strobes within the byte lanes, and now and then strobes outside
// them, which carry no data and must not be written; IDs 0 to 15 with at most four distinct
// IDs in flight per direction and up to MaxInFlight transactions, so the slave's limit is
// exercised) into a window of each TCM, the last page of each TCM and addresses outside them,
// with now and then a burst the protocol forbids (4 KB crossing, WRAP length not 2, 4, 8,
// 16, unaligned WRAP, FIXED over 16 beats, AxSIZE wider than the bus, reserved type), and
// takes directed transactions from the package queue. A transaction whose bytes overlap
// an unfinished write (or, for a write, an unfinished read) waits, so the expected data never
// depends on the order of concurrent reads and writes. AR, AW and W are offered with
// probability valid_pct_i per cycle and held until ready (W may lead AW); R and B ready are
// random with probability ready_pct_i. Every R beat is checked (order per ID, data of the
// whole word, resp, last) and every B (order per ID, resp, all W beats sent before it)
// against the memory model; a write updates the model when its B arrives. Reset drops
// everything in flight and records the byte ranges of the unfinished writes.
module od_axi_slave_tb_master
  import od_pkg::*;
  import od_axi_slave_tb_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // control
  input  logic                          gen_en_i,     // create random transactions
  input  int unsigned                   gen_pct_i,    // chance per cycle of a new one
  input  int unsigned                   valid_pct_i,  // chance per cycle to offer AR, AW, W
  input  int unsigned                   ready_pct_i,  // chance per cycle of R and B ready
  // AXI4 master port
  output od_bus_pkg::od_axi_slv_req_t   axi_req_o,
  input  od_bus_pkg::od_axi_slv_resp_t  axi_resp_i,
  // status
  output int unsigned                   in_flight_o
);

  localparam int unsigned MaxInFlight = 6;  // per direction; the slave accepts four
  localparam int unsigned MaxIds = 4;  // distinct IDs in flight per direction
  localparam int unsigned WindowBytes = 1024;

  od_axi_slave_tb_txn ar_q     [$];  // waiting for the AR handshake
  od_axi_slave_tb_txn aw_q     [$];  // waiting for the AW handshake
  od_axi_slave_tb_txn w_q      [$];  // W beats not all sent, in AW order
  od_axi_slave_tb_txn rd_fly   [$];  // AR done, in AR handshake order
  od_axi_slave_tb_txn wr_fly   [$];  // AW done, in AW handshake order
  od_axi_slave_tb_txn rd_all   [$];  // every unfinished read
  od_axi_slave_tb_txn wr_all   [$];  // every unfinished write
  longint unsigned    cycle = 0;

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic bit overlaps(od_axi_slave_tb_txn t, od_axi_slave_tb_txn q[$]);
    foreach (q[i]) begin
      if ((t.range_lo <= q[i].range_hi) && (q[i].range_lo <= t.range_hi)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned distinct_ids(od_axi_slave_tb_txn q[$], output int ids[$]);
    ids.delete();
    foreach (q[i]) begin
      int found[$];
      found = ids.find_index() with (item == int'(q[i].id));
      if (found.size() == 0) ids.push_back(int'(q[i].id));
    end
    return ids.size();
  endfunction

  // A random burst that stays inside one 4 KB page.
  function automatic od_axi_slave_tb_txn random_txn(bit is_write);
    od_axi_slave_tb_txn t;
    int unsigned region, page_base, off, nbytes, total, sel, ids_used;
    int ids[$];
    t = new();
    t.is_write = is_write;
    sel = $urandom_range(99);
    t.burst = (sel < 60) ? 1 : (sel < 80) ? 2 : 0;
    t.size = $urandom_range(3);
    if ($urandom_range(99) < 70) t.size = 3;
    nbytes = 1 << t.size;
    case (t.burst)
      2: t.len = (1 << $urandom_range(1, 4)) - 1;
      0: t.len = $urandom_range(15);
      default: t.len = ($urandom_range(99) < 85) ? $urandom_range(15) : $urandom_range(255);
    endcase
    // Region: the three TCMs (a window at the base, or the last page) or outside.
    region = $urandom_range(99);
    if (region < 90) begin
      int unsigned r;
      r = $urandom_range(2);
      if ($urandom_range(99) < 80) begin
        page_base = model.base[r];
        off = $urandom_range(WindowBytes - 1);
      end else begin
        page_base = model.base[r] + model.bytes[r] - 4096;
        off = $urandom_range(4095);
      end
    end else begin
      case ($urandom_range(
          3
      ))
        0: page_base = model.base[0] + model.bytes[0];  // after the ITCM
        1: page_base = PERIPH_BASE;
        2: page_base = 32'h0000_2000;
        default: page_base = 32'hffff_f000;
      endcase
      off = $urandom_range(4095);
    end
    // Fit inside the page: WRAP starts aligned, INCR must end inside the page.
    if (t.burst == 2) off = off & ~(nbytes - 1);
    if (t.burst == 1) begin
      total = (off & ~(nbytes - 1)) + (t.len + 1) * nbytes;
      if (total > 4096) off = (4096 - (t.len + 1) * nbytes) & ~(nbytes - 1);
      if ($urandom_range(99) < 70) off = off & ~(nbytes - 1);
    end else if (t.burst == 0) begin
      if ($urandom_range(99) < 70) off = off & ~(nbytes - 1);
    end
    t.addr = page_base + off;
    // Now and then a burst the protocol forbids: across a 4 KB boundary, a WRAP of another
    // length, or the reserved type.
    if ($urandom_range(99) < 6) make_forbidden(t, $urandom_range(5));
    // ID: at most MaxIds distinct IDs in flight in this direction.
    if (is_write) ids_used = distinct_ids(wr_all, ids);
    else ids_used = distinct_ids(rd_all, ids);
    if (ids_used >= MaxIds) t.id = ids[$urandom_range(ids.size()-1)];
    else t.id = $urandom_range(15);
    od_axi_slave_tb_model::txn_range(t, t.range_lo, t.range_hi);
    if (is_write) fill_wdata(t);
    return t;
  endfunction

  // Turns t into a burst the slave must refuse: kind 0 an INCR burst that ends in the next
  // page, 1 a WRAP burst of 3, 5, 6 or 7 beats (any length but 2, 4, 8, 16), 2 the reserved
  // burst type, 3 a WRAP burst whose start is not aligned to its transfer size, 4 a FIXED
  // burst of 17 to 256 beats, 5 a transfer size of 16 to 128 bytes.
  function automatic void make_forbidden(od_axi_slave_tb_txn t, int unsigned kind);
    int unsigned nbytes;
    case (kind)
      0: begin
        t.burst = 1;
        t.len = $urandom_range(15, 1);
        nbytes = 1 << t.size;
        t.addr = (t.addr & ~32'hfff) + 4096 - nbytes * $urandom_range(t.len, 1);
      end
      1: begin
        int unsigned lens[4] = '{2, 4, 5, 6};
        t.burst = 2;
        t.len = lens[$urandom_range(3)];
        t.addr = t.addr & ~((1 << t.size) - 1);
      end
      2: begin
        t.burst = 3;
        t.len = $urandom_range(7);
      end
      3: begin
        t.burst = 2;
        t.size = $urandom_range(3, 1);
        t.len = (1 << $urandom_range(1, 4)) - 1;
        t.addr = (t.addr & ~((1 << t.size) - 1)) + $urandom_range((1 << t.size) - 1, 1);
      end
      4: begin
        t.burst = 0;
        t.len = ($urandom_range(99) < 80) ? $urandom_range(31, 16) : $urandom_range(255, 16);
      end
      default: begin
        t.size = $urandom_range(7, 4);
        t.burst = $urandom_range(2);
        t.len = (t.burst == 2) ? 3 : $urandom_range(7);
        t.addr = t.addr & ~32'hff;
      end
    endcase
  endfunction

  function automatic void fill_wdata(od_axi_slave_tb_txn t);
    int unsigned lo, hi;
    logic [7:0] strb;
    t.wdata.delete();
    t.wstrb.delete();
    for (int unsigned n = 0; n < t.beats(); n++) begin
      od_axi_slave_tb_model::beat_lanes(t, n, lo, hi);
      if (hi > 7) hi = 7;  // a refused size wider than the bus
      strb = '0;
      for (int unsigned i = lo; i <= hi; i++) begin
        strb[i] = ($urandom_range(99) < 85);
      end
      // Now and then strobes outside the beat's lanes, which the slave must ignore.
      if ($urandom_range(99) < 10) strb = strb | 8'($urandom());
      t.wdata.push_back({$urandom(), $urandom()});
      t.wstrb.push_back(strb);
    end
  endfunction

  function automatic void queue_txn(od_axi_slave_tb_txn t);
    t.t_created = cycle;
    cov_burst_size[t.burst][t.size]++;
    if (t.addr % (1 << t.size) != 0) cov_unaligned++;
    if (t.is_write) begin
      aw_q.push_back(t);
      w_q.push_back(t);
      wr_all.push_back(t);
    end else begin
      ar_q.push_back(t);
      rd_all.push_back(t);
    end
  endfunction

  function automatic void remove(ref od_axi_slave_tb_txn q[$], input od_axi_slave_tb_txn t);
    int idx[$];
    idx = q.find_first_index() with (item == t);
    if (idx.size() != 0) q.delete(idx[0]);
  endfunction

  function automatic void check_r(od_axi_slave_tb_txn t);
    int unsigned a, n;
    logic [63:0] exp_data;
    logic [ 1:0] exp_resp;
    n = t.beats_done;
    a = od_axi_slave_tb_model::beat_addr(t, n);
    if (model.in_memory(a) && !od_axi_slave_tb_model::refused(t)) begin
      exp_data = model.read_word(a);
      exp_resp = 2'b00;
    end else begin
      exp_data = '0;
      exp_resp = 2'b10;
    end
    if (axi_resp_i.r.resp != exp_resp) begin
      tb_error(
          $sformatf(
          "R resp %0d, expected %0d, beat %0d of %s", axi_resp_i.r.resp, exp_resp, n, t.sprint()));
    end
    if (axi_resp_i.r.data != exp_data) begin
      tb_error($sformatf(
               "R data %016x, expected %016x, beat %0d (addr %08x) of %s",
               axi_resp_i.r.data,
               exp_data,
               n,
               a,
               t.sprint()
               ));
    end
    if (axi_resp_i.r.last != (n == t.len)) begin
      tb_error($sformatf("R last %0d on beat %0d of %s", axi_resp_i.r.last, n, t.sprint()));
    end
  endfunction

  function automatic void check_b(od_axi_slave_tb_txn t);
    logic [1:0] exp_resp;
    bit any_out;
    any_out = 1'b0;
    for (int unsigned n = 0; n < t.beats(); n++) begin
      if (!model.in_memory(od_axi_slave_tb_model::beat_addr(t, n))) any_out = 1'b1;
    end
    if (od_axi_slave_tb_model::refused(t)) any_out = 1'b1;
    exp_resp = any_out ? 2'b10 : 2'b00;
    if (t.beats_done != t.beats()) begin
      tb_error($sformatf("B after %0d of %0d W beats of %s", t.beats_done, t.beats(), t.sprint()));
    end
    if (axi_resp_i.b.resp != exp_resp) begin
      tb_error($sformatf("B resp %0d, expected %0d, of %s", axi_resp_i.b.resp, exp_resp, t.sprint()
               ));
    end
    if (any_out) slverr_seen++;
    if (od_axi_slave_tb_model::refused(t)) refused_seen++;
    for (int unsigned n = 0; n < t.beats(); n++) model.write_beat(t, n);
  endfunction

  // Oldest transaction of q with this ID (AXI orders responses per ID).
  function automatic od_axi_slave_tb_txn oldest(od_axi_slave_tb_txn q[$], int unsigned id);
    foreach (q[i]) begin
      if (q[i].id == id) return q[i];
    end
    return null;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      // Reset under traffic: what an unfinished write wrote is undefined.
      foreach (wr_all[i]) begin
        dirty_lo.push_back(wr_all[i].range_lo);
        dirty_hi.push_back(wr_all[i].range_hi);
      end
      ar_q.delete();
      aw_q.delete();
      w_q.delete();
      rd_fly.delete();
      wr_fly.delete();
      rd_all.delete();
      wr_all.delete();
      axi_req_o <= '0;
    end else begin
      od_axi_slave_tb_txn t;
      od_bus_pkg::od_axi_slv_req_t req;
      cycle++;
      req = axi_req_o;

      // Handshakes of this edge.
      if (axi_req_o.ar_valid && axi_resp_i.ar_ready) begin
        t = ar_q.pop_front();
        t.addr_done = 1'b1;
        t.t_addr = cycle;
        rd_fly.push_back(t);
      end
      if (axi_req_o.aw_valid && axi_resp_i.aw_ready) begin
        t = aw_q.pop_front();
        t.addr_done = 1'b1;
        t.t_addr = cycle;
        wr_fly.push_back(t);
      end
      if (axi_req_o.w_valid && axi_resp_i.w_ready) begin
        t = w_q[0];
        if (t.beats_done == 0) t.t_first = cycle;
        t.beats_done++;
        if (t.beats_done == t.beats()) begin
          t.t_data_last = cycle;
          void'(w_q.pop_front());
        end
      end
      if (axi_resp_i.r_valid && axi_req_o.r_ready) begin
        t = oldest(rd_fly, 32'(axi_resp_i.r.id));
        if (t == null) begin
          tb_error($sformatf("R beat with ID %0d and no read outstanding", axi_resp_i.r.id));
        end else begin
          check_r(t);
          if (t.beats_done == 0) t.t_first = cycle;
          t.beats_done++;
          if (t.beats_done == t.beats()) begin
            t.t_last = cycle;
            t.t_data_last = cycle;
            if (axi_resp_i.r.resp != 2'b00) slverr_seen++;
            if (od_axi_slave_tb_model::refused(t)) refused_seen++;
            t.done = 1'b1;
            remove(rd_fly, t);
            remove(rd_all, t);
            reads_done++;
          end
        end
      end
      if (axi_resp_i.b_valid && axi_req_o.b_ready) begin
        t = oldest(wr_fly, 32'(axi_resp_i.b.id));
        if (t == null) begin
          tb_error($sformatf("B with ID %0d and no write outstanding", axi_resp_i.b.id));
        end else begin
          check_b(t);
          t.t_last = cycle;
          t.done = 1'b1;
          remove(wr_fly, t);
          remove(wr_all, t);
          writes_done++;
        end
      end

      // New transactions: directed first, then random.
      if (directed_q.size() != 0) begin
        queue_txn(directed_q.pop_front());
      end else if (gen_en_i && chance(gen_pct_i)) begin
        bit is_write;
        is_write = chance(50);
        if ((is_write ? wr_all.size() : rd_all.size()) < MaxInFlight) begin
          for (int attempt = 0; attempt < 4; attempt++) begin
            t = random_txn(is_write);
            if (!overlaps(t, wr_all) && !(is_write && overlaps(t, rd_all))) begin
              queue_txn(t);
              break;
            end
          end
        end
      end

      // AR: hold an offer until ready, else offer the next one by chance.
      if (!(axi_req_o.ar_valid && !axi_resp_i.ar_ready)) begin
        req.ar_valid = 1'b0;
        if ((ar_q.size() != 0) && chance(valid_pct_i)) begin
          req.ar = '0;
          req.ar_valid = 1'b1;
          req.ar.id = 4'(ar_q[0].id);
          req.ar.addr = ar_q[0].addr;
          req.ar.len = 8'(ar_q[0].len);
          req.ar.size = 3'(ar_q[0].size);
          req.ar.burst = 2'(ar_q[0].burst);
          req.ar.cache = 4'($urandom());
          req.ar.prot = 3'($urandom());
        end
      end
      if (!(axi_req_o.aw_valid && !axi_resp_i.aw_ready)) begin
        req.aw_valid = 1'b0;
        if ((aw_q.size() != 0) && chance(valid_pct_i)) begin
          req.aw = '0;
          req.aw_valid = 1'b1;
          req.aw.id = 4'(aw_q[0].id);
          req.aw.addr = aw_q[0].addr;
          req.aw.len = 8'(aw_q[0].len);
          req.aw.size = 3'(aw_q[0].size);
          req.aw.burst = 2'(aw_q[0].burst);
          req.aw.qos = 4'($urandom());
        end
      end
      if (!(axi_req_o.w_valid && !axi_resp_i.w_ready)) begin
        req.w_valid = 1'b0;
        if ((w_q.size() != 0) && chance(valid_pct_i)) begin
          t = w_q[0];
          req.w_valid = 1'b1;
          req.w.data = t.wdata[t.beats_done];
          req.w.strb = t.wstrb[t.beats_done];
          req.w.last = (t.beats_done == t.len);
          req.w.user = '0;
        end
      end
      if (axi_req_o.ar_valid && !axi_resp_i.ar_ready) cov_ar_stall++;
      if (axi_req_o.aw_valid && !axi_resp_i.aw_ready) cov_aw_stall++;
      if (rd_fly.size() > cov_rd_max) cov_rd_max = rd_fly.size();
      if (wr_fly.size() > cov_wr_max) cov_wr_max = wr_fly.size();
      req.r_ready = chance(ready_pct_i);
      req.b_ready = chance(ready_pct_i);
      axi_req_o <= req;
    end
  end

  assign in_flight_o = rd_all.size() + wr_all.size() + directed_q.size();

  // Master-side protocol checks of the slave's outputs.
  logic r_hold_q;
  logic b_hold_q;
  od_bus_pkg::od_axi_slv_resp_t resp_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      r_hold_q <= 1'b0;
      b_hold_q <= 1'b0;
    end else begin
      if (r_hold_q && (!axi_resp_i.r_valid || (axi_resp_i.r != resp_q.r))) begin
        tb_error("R valid dropped or payload changed before ready");
      end
      if (b_hold_q && (!axi_resp_i.b_valid || (axi_resp_i.b != resp_q.b))) begin
        tb_error("B valid dropped or payload changed before ready");
      end
      r_hold_q <= axi_resp_i.r_valid && !axi_req_o.r_ready;
      b_hold_q <= axi_resp_i.b_valid && !axi_req_o.b_ready;
    end
    resp_q <= axi_resp_i;
  end

endmodule
