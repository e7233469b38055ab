// od_biu_tb: unit test of od_biu against a random AXI4 slave and a byte-accurate model.
//
// Random fetch requests (sequential lines with jumps, random flushes) and data requests
// (reads and writes of bytes, half words, words, double words and irregular byte enables) drive
// the unit; od_biu_tb_slave answers with random ready, random latency, out-of-order R beats
// across IDs and SLVERR/DECERR from an address map. The scoreboard checks every AR, AW and W
// against the granted requests (address, size, strobes, data, and AxPROT and AxCACHE from the
// specification's privilege and region rules), every read
// response against the reference memory (updated in grant order), per side in order, with the
// precise error per read, no fetch data of a read granted before a flush (a read granted in
// the flush cycle is kept), the sticky bus error and its address
// event (one pulse per B error, with the write's address) against a model of every B
// response, AXI valid/payload stability, the ordering of
// data reads and writes, and the outstanding limits (which must also be reached). Phases with
// different load, backpressure and flush rates follow each other, with resets under traffic
// (the reference memory is then taken from the slave's memory, whose every change was
// checked), a drain, then full-rate fetch and write throughput and fetch latency against an
// eager slave. Prints "biu: N checks, M mismatches"; exits non-zero on a mismatch, on fewer
// than MinChecks checks or on a coverage goal not reached. Plusargs:
// +cycles=N per phase (default 15000); the seed is the simulator's (+verilator+seed+N).
// CfgSel selects the configuration: 0 npu-control, 1 sensor-hub.
module od_biu_tb #(
  parameter int CfgSel = 0
);
  timeunit 1ps; timeprecision 1ps;

  import od_pkg::*;
  import od_biu_tb_pkg::*;

  localparam od_cfg_t Cfg = (CfgSel == 1) ? OD_CFG_SENSOR_HUB : OD_CFG_NPU_CONTROL;
  localparam int unsigned MaxReads = Cfg.axi_max_reads;
  localparam int unsigned MaxWrites = Cfg.axi_max_writes;
  localparam int unsigned HalfPeriodPs = 1250;
  localparam longint unsigned MinChecks = 20000;
  localparam int unsigned DrainTimeout = 20000;
  localparam int unsigned NumPhases = 6;
  localparam int unsigned MeasCycles = 3000;
  // A read or write holds its credit for three cycles at full rate (grant, AXI request, AXI
  // response), so the expected rate is min(1, credits / 3) per cycle.
  localparam real FetchRate = (MaxReads >= 3) ? 1.0 : real'(MaxReads) / 3.0;
  localparam real WriteRate = (MaxWrites >= 3) ? 1.0 : real'(MaxWrites) / 3.0;
  localparam longint FetchLatency = 3;  // grant to rvalid with an eager zero-latency slave
  localparam int unsigned MeasFetch = 0;
  localparam int unsigned MeasWrites = 1;
  localparam int unsigned MeasMixedReads = 2;

  if (CfgSel != 0 && CfgSel != 1) begin : gen_check_cfg_sel
    $fatal(1, "od_biu_tb: CfgSel must be 0 (npu-control) or 1 (sensor-hub)");
  end

  // ------------------------------------------------------------------------------------------
  // Clock, reset, the design and the slave
  // ------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriodPs) clk = ~clk;
  end

  od_biu_req_t                  fetch_req;
  od_tcm_rsp_t                  fetch_rsp;
  logic                         fetch_flush;
  od_biu_req_t                  data_req;
  od_tcm_rsp_t                  data_rsp;
  logic                         bus_err;
  logic [31:0]                  bus_err_addr;
  logic                         wr_pending;
  od_bus_pkg::od_axi_mst_req_t  axi_req;
  od_bus_pkg::od_axi_mst_resp_t axi_resp;

  // stimulus knobs, in percent (flush_pml in per mille)
  logic        gen_en;
  int unsigned ready_pct;
  int unsigned max_lat;
  int unsigned fetch_pct;
  int unsigned data_pct;
  int unsigned flush_pml;
  int unsigned write_pct;
  logic        eager;
  logic        write_fixed;  // write_pct is set by the sequence, not drawn

  od_biu #(
    .Cfg        (Cfg),
    .axi_req_t  (od_bus_pkg::od_axi_mst_req_t),
    .axi_resp_t (od_bus_pkg::od_axi_mst_resp_t),
    .req_t      (od_biu_req_t),
    .rsp_t      (od_tcm_rsp_t)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .ifetch_req_i      (fetch_req),
    .ifetch_rsp_o      (fetch_rsp),
    .ifetch_flush_i    (fetch_flush),
    .data_req_i        (data_req),
    .data_rsp_o        (data_rsp),
    .data_abandon_i    (1'b0),
    .busto_i           (16'hFFFF),
    .bus_err_o         (bus_err),
    .bus_err_addr_o    (bus_err_addr),
    .wr_pending_o      (wr_pending),
    .axi_req_o         (axi_req),
    .axi_resp_i        (axi_resp)
  );

  od_biu_tb_slave #(
    .axi_req_t  (od_bus_pkg::od_axi_mst_req_t),
    .axi_resp_t (od_bus_pkg::od_axi_mst_resp_t)
  ) u_slave (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .axi_req_i   (axi_req),
    .axi_resp_o  (axi_resp),
    .ready_pct_i (ready_pct),
    .max_lat_i   (max_lat),
    .eager_i     (eager)
  );

  // ------------------------------------------------------------------------------------------
  // Requesters
  // ------------------------------------------------------------------------------------------
  logic [31:0] fetch_pc;
  logic [31:0] fetch_base;

  function automatic logic [31:0] fetch_line(logic [31:0] base, int unsigned idx);
    return base + 32'(8 * (idx % FETCH_LINES));
  endfunction

  // A refused request is mostly held, sometimes replaced or withdrawn (the interface allows
  // it, as a redirect does); a flush ends it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_req   <= '0;
      fetch_flush <= 1'b0;
      fetch_pc = FETCH_BASE;
      fetch_base = FETCH_BASE;
    end else begin
      logic keep;
      logic jump;
      keep = gen_en && fetch_req.req && !fetch_rsp.gnt && !fetch_flush;
      keep = keep && ($urandom_range(99) < 80);
      jump = fetch_flush || ($urandom_range(99) < 5);
      fetch_flush <= gen_en && ($urandom_range(999) < flush_pml);
      if (!keep) begin
        if (fetch_req.req && fetch_rsp.gnt) fetch_pc = fetch_pc + 32'd8;
        if (jump || (fetch_pc >= fetch_base + 32'(8 * FETCH_LINES))) begin
          // a jump goes to the memory or the device window
          if (jump) fetch_base = ($urandom_range(99) < 30) ? FETCH_DEV_BASE : FETCH_BASE;
          fetch_pc = fetch_line(fetch_base, $urandom_range(FETCH_LINES - 1));
        end
        // the privilege changes now and then, as mode changes do
        if ($urandom_range(99) < 10) fetch_req.priv_m <= ($urandom_range(99) < 70);
        fetch_req.req   <= gen_en && ($urandom_range(99) < fetch_pct);
        fetch_req.we    <= 1'b0;
        fetch_req.addr  <= fetch_pc;
        fetch_req.be    <= 8'hFF;
        fetch_req.wdata <= {$urandom(), $urandom()};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_req <= '0;
    end else begin
      logic keep;
      keep = gen_en && data_req.req && !data_rsp.gnt && ($urandom_range(99) < 85);
      if (!keep) begin
        logic [7:0]  be;
        logic [2:0]  off;
        logic [31:0] addr;
        int unsigned kind;
        kind = $urandom_range(99);
        off = 3'($urandom_range(7));
        if (kind < 30) begin
          be = 8'h01 << off;
        end else if (kind < 55) begin
          off = {off[2:1], 1'b0};
          be = 8'h03 << off;
        end else if (kind < 80) begin
          off = {off[2], 2'b00};
          be = 8'h0F << off;
        end else if (kind < 93) begin
          off = 3'd0;
          be = 8'hFF;
        end else begin
          be = 8'($urandom_range(254) + 1);
          off = 3'd0;
        end
        addr = (($urandom_range(99) < 50) ? DATA_BASE : DATA_MEM_BASE) +
               32'(8 * $urandom_range(DATA_LINES - 1));
        // the low address bits are normally the first byte, sometimes anything
        addr[2:0] = ($urandom_range(99) < 20) ? 3'($urandom_range(7)) : off;
        data_req.req   <= gen_en && ($urandom_range(99) < data_pct);
        data_req.we    <= ($urandom_range(99) < write_pct);
        data_req.addr  <= addr;
        data_req.be    <= be;
        data_req.wdata <= {$urandom(), $urandom()};
        data_req.priv_m <= ($urandom_range(99) < 60);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Scoreboard
  // ------------------------------------------------------------------------------------------
  typedef struct {
    logic [31:0] addr;
    logic [63:0] data;
    logic        err;
    bit          discarded;
    bit          r_done;
    longint      gnt_cycle;
  } fetch_exp_t;

  typedef struct {
    logic [31:0] addr;
    logic [7:0]  be;
    logic [63:0] data;
    logic        err;
    bit          r_done;
  } data_exp_t;

  typedef struct {
    logic [31:0] addr;
    logic [2:0]  size;
    logic [2:0]  prot;
    logic [3:0]  cache;
  } ax_exp_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
  } w_exp_t;

  typedef struct {
    logic [31:0] addr;
    logic        err;
  } wr_exp_t;

  fetch_exp_t  fetch_q[$];
  data_exp_t   drd_q[$];
  ax_exp_t     far_q[$];
  ax_exp_t     dar_q[$];
  ax_exp_t     aw_q[$];
  w_exp_t      w_q[$];
  wr_exp_t     wr_q[$];
  int unsigned rd_open;
  int unsigned wr_open;
  int unsigned drd_axi_open;
  logic        berr_model;
  logic [31:0] berr_addr_model;
  bit          ar_hold;
  bit          aw_hold;
  bit          w_hold;
  od_bus_pkg::od_axi_mst_req_t axi_req_prev;
  // measurement window: grants and fetch latency (grant cycle to rvalid cycle)
  longint      sb_cycle;
  bit          measuring;
  longint      meas_fetch_gnts;
  longint      meas_wr_gnts;
  longint      meas_drd_gnts;
  longint      meas_lat_min;
  longint      meas_lat_max;

  function automatic void clear_model();
    fetch_q.delete();
    drd_q.delete();
    far_q.delete();
    dar_q.delete();
    aw_q.delete();
    w_q.delete();
    wr_q.delete();
    rd_open = 0;
    wr_open = 0;
    drd_axi_open = 0;
    berr_model = 1'b0;
    berr_addr_model = '0;
    ar_hold = 0;
    aw_hold = 0;
    w_hold = 0;
  endfunction

  function automatic void check_ax(string ch, ax_exp_t e, logic [31:0] addr, logic [2:0] size,
                                   logic [7:0] len, logic [1:0] burst, logic [3:0] cache,
                                   logic [2:0] prot);
    check(addr == e.addr, $sformatf("%s addr %h, expected %h", ch, addr, e.addr));
    check(size == e.size, $sformatf("%s %h size %0d, expected %0d", ch, e.addr, size, e.size));
    check((len == 8'd0) && (burst == 2'b01), $sformatf("%s len %0d burst %0d", ch, len, burst));
    check((cache == e.cache) && (prot == e.prot), $sformatf(
          "%s %h cache %b prot %b, expected %b %b", ch, e.addr, cache, prot, e.cache, e.prot));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      logic        b_err;
      logic [31:0] b_addr;
      fetch_exp_t  fe;
      ax_exp_t     ax;
      b_err = 1'b0;
      b_addr = '0;

      // bus-error event of the B response at the previous edge, with its write's address
      check(bus_err == berr_model, $sformatf("bus_err %b, expected %b", bus_err, berr_model));
      if (berr_model) begin
        check(bus_err_addr == berr_addr_model, $sformatf(
              "bus_err_addr %h, expected %h", bus_err_addr, berr_addr_model));
        cov_err_events++;
      end

      check(wr_pending == (wr_open != 0), $sformatf(
            "wr_pending %b with %0d writes open", wr_pending, wr_open));

      // fetch response: the oldest read not dropped, after its R beat
      if (fetch_rsp.rvalid) begin
        check(!fetch_flush, "fetch rvalid in a flush cycle");
        if (fetch_q.size() == 0) begin
          check(0, "fetch rvalid with no fetch outstanding");
        end else begin
          fetch_exp_t e;
          e = fetch_q.pop_front();
          if (measuring) begin
            if (sb_cycle - e.gnt_cycle < meas_lat_min) meas_lat_min = sb_cycle - e.gnt_cycle;
            if (sb_cycle - e.gnt_cycle > meas_lat_max) meas_lat_max = sb_cycle - e.gnt_cycle;
          end
          check(!e.discarded, $sformatf("fetch rvalid for the flushed read of %h", e.addr));
          check(e.r_done, $sformatf("fetch rvalid for %h before its R beat", e.addr));
          check(fetch_rsp.err == e.err, $sformatf(
                "fetch %h err %b, expected %b", e.addr, fetch_rsp.err, e.err));
          if (!e.err) begin
            check(fetch_rsp.rdata == e.data, $sformatf(
                  "fetch %h data %h, expected %h", e.addr, fetch_rsp.rdata, e.data));
          end else begin
            cov_fetch_err++;
          end
        end
      end

      // data read response: in order, the enabled lanes only
      if (data_rsp.rvalid) begin
        if (drd_q.size() == 0) begin
          check(0, "data rvalid with no data read outstanding");
        end else begin
          data_exp_t   e;
          logic [63:0] m;
          e = drd_q.pop_front();
          m = lane_mask(e.be);
          check(e.r_done, $sformatf("data rvalid for %h before its R beat", e.addr));
          check(data_rsp.err == e.err, $sformatf(
                "load %h be %h err %b, expected %b", e.addr, e.be, data_rsp.err, e.err));
          if (!e.err) begin
            check((data_rsp.rdata & m) == (e.data & m), $sformatf(
                  "load %h be %h data %h, expected %h", e.addr, e.be, data_rsp.rdata, e.data));
          end else begin
            cov_data_rd_err++;
          end
        end
      end

      // flush: every fetch read granted before this cycle is dropped; one granted in the flush
      // cycle is kept
      if (fetch_flush) begin
        foreach (fetch_q[i]) begin
          if (!fetch_q[i].discarded) cov_discarded++;
          fetch_q[i].discarded = 1;
        end
        if (fetch_rsp.gnt) cov_gnt_in_flush++;
      end

      // grants: expected bus transactions and responses, reference memory in grant order
      if (fetch_rsp.gnt) begin
        check(fetch_req.req, "fetch gnt without req");
        fe.addr = fetch_req.addr;
        fe.data = ref_mem.read_line(fetch_req.addr);
        fe.err = (line_resp(fetch_req.addr) != RESP_OKAY);
        fe.discarded = 0;
        fe.r_done = 0;
        fe.gnt_cycle = sb_cycle;
        fetch_q.push_back(fe);
        far_q.push_back('{addr: {fetch_req.addr[31:3], 3'b000}, size: 3'd3,
                        prot: exp_prot(fetch_req.priv_m, 1'b1),
                        cache: exp_cache(fetch_req.addr, 1'b0)});
        cov_fetch_attr[is_device(fetch_req.addr)][fetch_req.priv_m]++;
        rd_open++;
      end
      if (data_rsp.gnt) begin
        check(data_req.req, "data gnt without req");
        if (!data_req.we) begin
          foreach (wr_q[i]) begin
            check(is_device(data_req.addr) ? !is_device(wr_q[i].addr
                  ) : (wr_q[i].addr[31:3] != data_req.addr[31:3]),
                  "data read granted behind a write it is ordered after");
          end
          drd_q.push_back('{addr: data_req.addr, be: data_req.be,
                          data: ref_mem.read_line(data_req.addr),
                          err: (line_resp(data_req.addr) != RESP_OKAY), r_done: 0});
          dar_q.push_back('{addr: exp_addr(data_req.addr, data_req.be),
                          size: exp_size(data_req.be), prot: exp_prot(data_req.priv_m, 1'b0),
                          cache: exp_cache(data_req.addr, 1'b0)});
          cov_attr[0][is_device(data_req.addr)][data_req.priv_m]++;
          rd_open++;
          drd_axi_open++;
        end else begin
          check(drd_axi_open == 0, "write granted while a data read is outstanding");
          if (line_resp(data_req.addr) == RESP_OKAY) begin
            ref_mem.write_line(data_req.addr, data_req.wdata, data_req.be);
          end
          ax.addr = exp_addr(data_req.addr, data_req.be);
          ax.size = exp_size(data_req.be);
          ax.prot = exp_prot(data_req.priv_m, 1'b0);
          ax.cache = exp_cache(data_req.addr, 1'b1);
          aw_q.push_back(ax);
          cov_attr[1][is_device(data_req.addr)][data_req.priv_m]++;
          w_q.push_back('{data: data_req.wdata, strb: data_req.be});
          wr_q.push_back('{addr: exp_addr(data_req.addr, data_req.be),
                         err: (line_resp(data_req.addr) != RESP_OKAY)});
          wr_open++;
        end
      end

      // AXI request channels: valid and payload held until ready
      if (ar_hold) begin
        check(axi_req.ar_valid && (axi_req.ar == axi_req_prev.ar), "AR changed before ready");
      end
      if (aw_hold) begin
        check(axi_req.aw_valid && (axi_req.aw == axi_req_prev.aw), "AW changed before ready");
      end
      if (w_hold) begin
        check(axi_req.w_valid && (axi_req.w == axi_req_prev.w), "W changed before ready");
      end
      check(axi_req.r_ready && axi_req.b_ready, "r_ready and b_ready always high");
      if (axi_req.ar_valid && axi_resp.ar_ready) begin
        if (axi_req.ar.id == 2'd0) begin
          if (far_q.size() == 0) check(0, "fetch AR not granted");
          else begin
            check_ax("fetch AR", far_q.pop_front(), axi_req.ar.addr, axi_req.ar.size,
                     axi_req.ar.len, axi_req.ar.burst, axi_req.ar.cache, axi_req.ar.prot);
          end
        end else if (axi_req.ar.id == 2'd1) begin
          if (dar_q.size() == 0) check(0, "data AR not granted");
          else begin
            check_ax("data AR", dar_q.pop_front(), axi_req.ar.addr, axi_req.ar.size, axi_req.ar.len,
                     axi_req.ar.burst, axi_req.ar.cache, axi_req.ar.prot);
          end
        end else begin
          check(0, $sformatf("AR with ID %0d", axi_req.ar.id));
        end
      end
      if (axi_req.aw_valid && axi_resp.aw_ready) begin
        check(axi_req.aw.id == 2'd1, "AWID is not the data ID");
        if (aw_q.size() == 0) check(0, "AW not granted");
        else begin
          check_ax("AW", aw_q.pop_front(), axi_req.aw.addr, axi_req.aw.size, axi_req.aw.len,
                   axi_req.aw.burst, axi_req.aw.cache, axi_req.aw.prot);
        end
      end
      if (axi_req.w_valid && axi_resp.w_ready) begin
        if (w_q.size() == 0) check(0, "W not granted");
        else begin
          w_exp_t      e;
          logic [63:0] m;
          e = w_q.pop_front();
          m = lane_mask(e.strb);
          check(axi_req.w.strb == e.strb, $sformatf("W strb %h, expected %h", axi_req.w.strb, e.strb
                ));
          check((axi_req.w.data & m) == (e.data & m), $sformatf(
                "W data %h, expected %h", axi_req.w.data & m, e.data & m));
          check(axi_req.w.last, "W last low");
        end
      end

      // R beats: in order per ID
      if (axi_resp.r_valid && axi_req.r_ready) begin
        bit found;
        found = 0;
        if (axi_resp.r.id == 2'd0) begin
          foreach (fetch_q[i]) begin
            if (!fetch_q[i].r_done) begin
              fetch_q[i].r_done = 1;
              found = 1;
              break;
            end
          end
        end else begin
          foreach (drd_q[i]) begin
            if (!drd_q[i].r_done) begin
              drd_q[i].r_done = 1;
              found = 1;
              break;
            end
          end
          drd_axi_open--;
        end
        check(found, $sformatf("R beat with ID %0d and no read outstanding", axi_resp.r.id));
        rd_open--;
      end

      // B responses: in order; an error sets the sticky bus error
      if (axi_resp.b_valid && axi_req.b_ready) begin
        if (wr_q.size() == 0) begin
          check(0, "B with no write outstanding");
        end else begin
          wr_exp_t e;
          e = wr_q.pop_front();
          check(axi_resp.b.resp[1] == e.err, $sformatf("B for %h: resp %0d", e.addr, axi_resp.b.resp
                ));
          b_err = axi_resp.b.resp[1];
          b_addr = e.addr;
          if (b_err) cov_wr_err++;
        end
        wr_open--;
      end

      while ((fetch_q.size() != 0) && fetch_q[0].discarded && fetch_q[0].r_done) begin
        void'(fetch_q.pop_front());
      end

      // outstanding limits
      check(rd_open <= MaxReads, $sformatf("%0d reads outstanding", rd_open));
      check(wr_open <= MaxWrites, $sformatf("%0d writes outstanding", wr_open));
      if (rd_open > cov_rd_peak) cov_rd_peak = rd_open;
      if (wr_open > cov_wr_peak) cov_wr_peak = wr_open;

      // bus-error event expected at the next edge: one per B error
      berr_model = b_err;
      if (b_err) berr_addr_model = b_addr;

      if (measuring && fetch_rsp.gnt) meas_fetch_gnts++;
      if (measuring && data_rsp.gnt && data_req.we) meas_wr_gnts++;
      if (measuring && data_rsp.gnt && !data_req.we) meas_drd_gnts++;
      sb_cycle++;
      ar_hold = axi_req.ar_valid && !axi_resp.ar_ready;
      aw_hold = axi_req.aw_valid && !axi_resp.aw_ready;
      w_hold = axi_req.w_valid && !axi_resp.w_ready;
      axi_req_prev = axi_req;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    // the write share changes every few hundred cycles so that writes and reads come in runs
    if (!write_fixed && ($urandom_range(299) == 0)) begin
      int unsigned pick;
      pick = $urandom_range(2);
      case (pick)
        0: write_pct <= 10;
        1: write_pct <= 50;
        default: write_pct <= 90;
      endcase
    end
  end

  task automatic set_phase(int unsigned phase);
    case (phase)
      0: begin  // moderate traffic
        ready_pct = 70;
        max_lat = 6;
        fetch_pct = 60;
        data_pct = 60;
        flush_pml = 10;
      end
      1: begin  // heavy load, long latency: the credit limits are reached
        ready_pct = 95;
        max_lat = 24;
        fetch_pct = 95;
        data_pct = 95;
        flush_pml = 2;
      end
      2: begin  // heavy backpressure
        ready_pct = 25;
        max_lat = 3;
        fetch_pct = 80;
        data_pct = 80;
        flush_pml = 10;
      end
      3: begin  // frequent flushes
        ready_pct = 80;
        max_lat = 12;
        fetch_pct = 90;
        data_pct = 40;
        flush_pml = 60;
      end
      default: begin  // random knobs
        ready_pct = $urandom_range(20, 100);
        max_lat = $urandom_range(0, 30);
        fetch_pct = $urandom_range(10, 100);
        data_pct = $urandom_range(10, 100);
        flush_pml = $urandom_range(0, 40);
      end
    endcase
  endtask

  // Reset asserted between clock edges while traffic runs; the slave drops its queues, and
  // the reference memory takes the slave's memory (writes in flight may or may not have
  // landed).
  task automatic drain();
    int unsigned waited;
    gen_en = 1'b0;
    waited = 0;
    while ((waited < DrainTimeout) && ((fetch_q.size() != 0) || (drd_q.size() != 0) ||
           (wr_q.size() != 0) || (rd_open != 0) || (wr_open != 0))) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    check(
        (fetch_q.size() == 0) && (drd_q.size() == 0) && (wr_q.size() == 0) &&
          (far_q.size() == 0) && (dar_q.size() == 0) && (aw_q.size() == 0) &&
          (w_q.size() == 0) && (rd_open == 0) && (wr_open == 0),
        $sformatf(
        "not drained: %0d fetch, %0d loads, %0d writes pending",
        fetch_q.size(),
        drd_q.size(),
        wr_q.size()
        ));
  endtask

  // Full-rate measurement with an eager zero-latency slave that is always ready: fetch reads
  // only, data writes only, or fetch and data reads together (which alternate on AR). Returns
  // the grants per cycle of the fetch reads, or of the writes.
  task automatic measure(int unsigned mode, output real rate);
    bit writes;
    writes = (mode == MeasWrites);
    ready_pct = 100;
    max_lat = 0;
    eager = 1'b1;
    flush_pml = 0;
    fetch_pct = writes ? 0 : 100;
    data_pct = (mode == MeasFetch) ? 0 : 100;
    write_fixed = 1'b1;
    write_pct = writes ? 100 : 0;
    gen_en = 1'b1;
    repeat (50) @(posedge clk);
    meas_fetch_gnts = 0;
    meas_wr_gnts = 0;
    meas_drd_gnts = 0;
    meas_lat_min = 1000;
    meas_lat_max = 0;
    measuring = 1;
    repeat (MeasCycles) @(posedge clk);
    measuring = 0;
    rate = real'(writes ? meas_wr_gnts : meas_fetch_gnts) / real'(MeasCycles);
    drain();
    eager = 1'b0;
    write_fixed = 1'b0;
  endtask

  task automatic reset_under_traffic();
    @(posedge clk);
    // a random point of the cycle, before the next edge
    repeat ($urandom_range(8, 1)) #(2 * HalfPeriodPs / 10);
    rst_n = 1'b0;
    clear_model();
    ref_mem.copy_from(slave_mem);
    cov_resets++;
    repeat (3) @(posedge clk);
    #(HalfPeriodPs / 2);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned cycles;
    bit          goals_ok;
    real         fetch_rate;
    real         write_rate;
    real         mixed_fetch_rate;
    real         mixed_data_rate;
    longint      fetch_lat_min;
    longint      fetch_lat_max;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 15000;
    ref_mem = new();
    slave_mem = new();
    clear_model();
    gen_en = 1'b0;
    eager = 1'b0;
    write_fixed = 1'b0;
    measuring = 0;
    sb_cycle = 0;
    write_pct = 50;
    set_phase(0);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #(HalfPeriodPs / 2);
    rst_n = 1'b1;
    gen_en = 1'b1;

    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      set_phase(phase);
      repeat ($urandom_range(cycles, cycles / 2)) @(posedge clk);
      if ((phase == 1) || (phase == 3) || (phase == 4)) begin
        reset_under_traffic();
        repeat ($urandom_range(cycles / 2, 100)) @(posedge clk);
      end
    end

    // drain: every granted request answered, every response checked
    drain();

    // throughput and latency at full rate
    measure(MeasFetch, fetch_rate);
    fetch_lat_min = meas_lat_min;
    fetch_lat_max = meas_lat_max;
    measure(MeasWrites, write_rate);
    measure(MeasMixedReads, mixed_fetch_rate);
    mixed_data_rate = real'(meas_drd_gnts) / real'(MeasCycles);
    $display("biu: fetch reads %0.3f per cycle (expected %0.3f), latency %0d..%0d cycles",
             fetch_rate, FetchRate, fetch_lat_min, fetch_lat_max);
    $display("biu: data writes %0.3f per cycle (expected %0.3f)", write_rate, WriteRate);
    $display("biu: fetch and data reads together: %0.3f and %0.3f per cycle (expected %0.3f each)",
             mixed_fetch_rate, mixed_data_rate, FetchRate / 2.0);
    check(
        (mixed_fetch_rate > FetchRate / 2.0 - 0.01) && (mixed_fetch_rate < FetchRate / 2.0 + 0.01),
        "fetch share of AR at full rate");
    check((mixed_data_rate > FetchRate / 2.0 - 0.01) && (mixed_data_rate < FetchRate / 2.0 + 0.01),
          "data-read share of AR at full rate");
    check((fetch_rate > FetchRate - 0.01) && (fetch_rate < FetchRate + 0.01),
          "fetch throughput at full rate");
    check((write_rate > WriteRate - 0.01) && (write_rate < WriteRate + 0.01),
          "write throughput at full rate");
    check((fetch_lat_min == FetchLatency) && (fetch_lat_max == FetchLatency),
          "fetch latency at full rate");

    $display("biu: coverage: read peak %0d of %0d, write peak %0d of %0d, %0d out-of-order R,",
             cov_rd_peak, MaxReads, cov_wr_peak, MaxWrites, cov_r_out_of_order);
    $display("biu: coverage: %0d fetch errors, %0d load errors, %0d write errors,", cov_fetch_err,
             cov_data_rd_err, cov_wr_err);
    $display("biu: coverage: %0d flushed reads, %0d bus-error events, %0d resets under traffic",
             cov_discarded, cov_err_events, cov_resets);
    $display("biu: coverage: %0d fetch grants in a flush cycle", cov_gnt_in_flush);
    goals_ok = (cov_rd_peak == MaxReads) && (cov_wr_peak == MaxWrites) &&
               (cov_r_out_of_order > 0) && (cov_fetch_err > 0) && (cov_data_rd_err > 0) &&
               (cov_wr_err > 0) && (cov_discarded > 0) && (cov_err_events > 0) &&
               (cov_resets >= 3) && (cov_gnt_in_flush > 0);
    // every attribute combination: read and write, memory and device, user and machine mode
    for (int w = 0; w < 2; w++) begin
      for (int d = 0; d < 2; d++) begin
        for (int m = 0; m < 2; m++) begin
          if (cov_attr[w][d][m] == 0) goals_ok = 0;
          if ((w == 0) && (cov_fetch_attr[d][m] == 0)) goals_ok = 0;
        end
      end
    end
    $display(
        "biu: coverage: data requests by write/device/machine: %0d %0d %0d %0d %0d %0d %0d %0d",
        cov_attr[0][0][0], cov_attr[0][0][1], cov_attr[0][1][0], cov_attr[0][1][1],
        cov_attr[1][0][0], cov_attr[1][0][1], cov_attr[1][1][0], cov_attr[1][1][1]);
    $display("biu: %0d checks, %0d mismatches", checks, mismatches);
    if (mismatches != 0) $fatal(1, "biu: FAIL (mismatches)");
    if (checks < MinChecks) $fatal(1, "biu: FAIL (fewer than %0d checks)", MinChecks);
    if (!goals_ok) $fatal(1, "biu: FAIL (a coverage goal was not reached)");
    $display("biu: PASS");
    $finish;
  end

endmodule
