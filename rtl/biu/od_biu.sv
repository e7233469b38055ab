// od_biu: bus interface unit, the AXI4 64-bit master of instruction fetch and data accesses.
//
// Requests (od_biu_req_t): gnt in the request cycle, the data side's from its request and
// registers only, fetch's also from the data grant. An accepted request is on AR, or AW and W,
// from the next cycle, out of spill registers. Single beats, INCR: fetch size 3, ARID 0; data
// ARID/AWID 1, size and low address bits from be. AxPROT = {fetch, secure, priv_m}; AxCACHE
// 0000 in a device region (od_axi_device), else 0010 for reads and 0011 for writes. Credits:
// Cfg.axi_max_reads reads and Cfg.axi_max_writes writes, each held from the grant to the R or B
// handshake (a data read's until it ends). Fetch and data reads alternate on a conflict
// (fetch_prio_q: fetch lost the last one). Ordering: a data read from device memory is not granted
// while a write to device memory awaits its B, one from memory not while a write to its 8-byte
// granule does; a write waits for the live data reads. r_ready and b_ready are always high: an R
// handshake in cycle c gives rvalid, rdata and err (SLVERR or DECERR) in c+1 on the side of its ID,
// in request order per side. Data-read timeout: a data read without its R beat busto_i cycles after
// its grant ends with rvalid and err in the next cycle; data_abandon_i ends the outstanding data
// read the same way in the next cycle (the requester ignores it). An ended read's R beat, when it
// comes, is dropped (ddisc_q, the data beats to drop: one ID, in order), and it holds no credit.
// Flush: a fetch read granted before the ifetch_flush_i cycle gives no rvalid from it on. Writes
// are posted; wr_pending_o from a write's grant to its B. A B with SLVERR or DECERR in cycle c
// gives one bus_err_o pulse in c+1 with bus_err_addr_o the failing write's address.
module od_biu
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type axi_req_t = od_bus_pkg::od_axi_mst_req_t,
  parameter type axi_resp_t = od_bus_pkg::od_axi_mst_resp_t,
  parameter type req_t = od_biu_req_t,
  parameter type rsp_t = od_tcm_rsp_t
) (
  input  logic        clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // instruction side: 64-bit line reads, in-order responses
  input  req_t        ifetch_req_i,
  output rsp_t        ifetch_rsp_o,
  input  logic        ifetch_flush_i,     // drop the data of every outstanding fetch read
  // data side: reads with in-order responses, posted writes
  input  req_t        data_req_i,
  output rsp_t        data_rsp_o,
  input  logic        data_abandon_i,     // end the outstanding data read (its data dropped)
  input  logic [15:0] busto_i,            // data-read timeout in cycles from the grant
  // imprecise store error: one pulse per failing write, with its address in that cycle
  output logic        bus_err_o,
  output logic [31:0] bus_err_addr_o,
  // status: a write is outstanding (FENCE waits until it falls)
  output logic        wr_pending_o,
  // AXI4 master
  output axi_req_t    axi_req_o,
  input  axi_resp_t   axi_resp_i
);

  localparam int unsigned MaxReads = Cfg.axi_max_reads;
  localparam int unsigned MaxWrites = Cfg.axi_max_writes;
  localparam int unsigned RdCntW = od_clog2(MaxReads + 1);
  localparam int unsigned WrCntW = od_clog2(MaxWrites + 1);
  localparam int unsigned IdW = $bits(axi_resp_i.r.id);
  localparam int unsigned AxiDataW = $bits(axi_req_o.w.data);
  localparam int unsigned AxiRDataW = $bits(axi_resp_i.r.data);
  localparam int unsigned AxiAddrW = $bits(axi_req_o.ar.addr);
  localparam logic [IdW-1:0] IdFetch = IdW'(0);
  localparam logic [IdW-1:0] IdData = IdW'(1);
  localparam logic [RdCntW-1:0] RdLimit = RdCntW'(MaxReads);
  localparam logic [WrCntW-1:0] WrLimit = WrCntW'(MaxWrites);
  localparam int unsigned DiscW = 3;
  localparam logic [DiscW-1:0] DiscMax = '1;
  localparam logic [2:0] SizeDouble = 3'd3;
  localparam logic [1:0] BurstIncr = 2'b01;
  // AxCACHE by the region's memory attribute (od_axi_device): a device access is
  // non-bufferable and non-modifiable, so that its response comes from the device itself.
  localparam logic [3:0] CacheDevice = 4'b0000;  // device, non-bufferable
  localparam logic [3:0] CacheRead = 4'b0010;  // memory read: modifiable
  localparam logic [3:0] CacheWrite = 4'b0011;  // memory write: modifiable, bufferable

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------
  if ((MaxReads < 1) || (MaxWrites < 1)) begin : gen_limit_check
    $fatal(1, "od_biu: Cfg.axi_max_reads and Cfg.axi_max_writes must be at least 1");
  end
  if (IdW < 1) begin : gen_id_check
    $fatal(1, "od_biu: the AXI ID needs at least one bit");
  end
  if ((AxiDataW != FETCH_W) || (AxiRDataW != FETCH_W) || (AxiAddrW != 32)) begin : gen_width_check
    $fatal(1, "od_biu: the AXI port must have 64-bit data and 32-bit addresses");
  end

  typedef struct packed {
    logic        is_data;  // data read (ID, AxPROT[2] = 0), else a fetch
    logic        priv_m;   // AxPROT[0]
    logic        device;   // AxCACHE of a device region
    logic [31:0] addr;
    logic [2:0]  size;
  } ar_entry_t;

  typedef struct packed {
    logic        priv_m;
    logic        device;
    logic [31:0] addr;
    logic [2:0]  size;
  } aw_entry_t;

  typedef struct packed {
    logic [FETCH_W-1:0]     data;
    logic [FETCH_BYTES-1:0] strb;
  } w_entry_t;

  // ------------------------------------------------------------------------------------------
  // Data access size and first byte from the byte enables
  // ------------------------------------------------------------------------------------------
  logic [2:0]  data_size;
  logic [2:0]  data_offset;
  logic [31:0] data_addr;

  // Naturally aligned byte, half and word patterns give their size and offset; anything else
  // is one double-word access whose strobes select the bytes.
  always_comb begin
    data_size   = SizeDouble;
    data_offset = 3'd0;
    for (int unsigned i = 0; i < 8; i++) begin
      if (data_req_i.be == 8'(8'h01 << i)) begin
        data_size   = 3'd0;
        data_offset = 3'(i);
      end
    end
    for (int unsigned i = 0; i < 4; i++) begin
      if (data_req_i.be == 8'(8'h03 << (2 * i))) begin
        data_size   = 3'd1;
        data_offset = 3'(2 * i);
      end
    end
    for (int unsigned i = 0; i < 2; i++) begin
      if (data_req_i.be == 8'(8'h0F << (4 * i))) begin
        data_size   = 3'd2;
        data_offset = 3'(4 * i);
      end
    end
  end

  assign data_addr = {data_req_i.addr[31:3], data_offset};

  // ------------------------------------------------------------------------------------------
  // Credits and grants
  // ------------------------------------------------------------------------------------------
  logic              ar_in_ready;
  logic              aw_in_ready;
  logic              w_in_ready;
  logic [RdCntW-1:0] rd_out_q;        // reads granted, R not yet received
  logic [RdCntW-1:0] rd_out_d;
  logic [RdCntW-1:0] fetch_out_q;     // of these, fetch reads
  logic [RdCntW-1:0] fetch_out_d;
  logic [RdCntW-1:0] data_rd_out_q;   // of these, data reads
  logic [RdCntW-1:0] data_rd_out_d;
  logic [RdCntW-1:0] discard_q;       // oldest fetch reads whose data is dropped
  logic [RdCntW-1:0] discard_d;
  logic [WrCntW-1:0] wr_out_q;        // writes granted, B not yet received
  logic [WrCntW-1:0] wr_out_d;
  logic              fetch_prio_q;    // fetch lost the last conflict: it wins the next one
  logic              rd_credit;
  logic              wr_credit;
  logic              fetch_want;
  logic              data_rd_want;
  logic              data_wr_want;
  logic              fetch_gnt;
  logic              data_rd_gnt;
  logic              data_wr_gnt;
  logic              rd_gnt;
  logic              r_hs;
  logic              r_fetch;
  logic              r_data;
  logic              r_live;          // a data beat of a read that has not ended
  logic              r_err;
  logic              b_hs;
  logic              b_err;
  logic [DiscW-1:0]  ddisc_q;         // data beats to drop: of ended (timed-out) reads
  logic [DiscW-1:0]  ddisc_d;
  logic [15:0]       tmo_q;           // cycles since the outstanding data read's grant
  logic              tmo_fire;        // the outstanding data read times out this cycle
  logic              aband;           // ... or is abandoned
  logic              data_end;        // ... ends without its beat
  logic              order_ok;        // the ordering rules let the data read out
  logic              data_device;     // the data access is to device memory

  assign rd_credit = (rd_out_q != RdLimit);
  assign wr_credit = (wr_out_q != WrLimit);
  assign data_device = od_axi_device(data_req_i.addr[31:29]);

  // A fetch granted in a flush cycle belongs to the new path (the discard count below takes
  // the reads granted before it). The data side's wants are formed from its request and flops.
  assign fetch_want = ifetch_req_i.req && rd_credit && ar_in_ready;
  assign data_rd_want = data_req_i.req && !data_req_i.we && rd_credit && ar_in_ready &&
                        order_ok &&
                        ((DiscW + 1)'(ddisc_q) + (DiscW + 1)'(data_rd_out_q) <
                         (DiscW + 1)'(DiscMax));
  // A write waits until every live data read has its R beat (the requester's stores never
  // overtake its loads; an ended read does not hold it).
  assign data_wr_want = data_req_i.req && data_req_i.we && wr_credit && aw_in_ready &&
                        w_in_ready && (data_rd_out_q == '0);

  // Fetch and data reads share AR: the data read wins unless fetch lost the last conflict.
  assign data_rd_gnt = data_rd_want && !fetch_prio_q;
  assign fetch_gnt = fetch_want && !data_rd_gnt;
  assign data_wr_gnt = data_wr_want;
  assign rd_gnt = fetch_gnt || data_rd_gnt;

  // Responses: r_ready and b_ready are always high, so every valid is a handshake.
  assign r_hs = axi_resp_i.r_valid;
  assign r_fetch = r_hs && (axi_resp_i.r.id == IdFetch);
  assign r_data = r_hs && (axi_resp_i.r.id == IdData);
  assign r_live = r_data && (ddisc_q == '0);
  assign r_err = axi_resp_i.r.resp[1];
  assign b_hs = axi_resp_i.b_valid;
  assign b_err = b_hs && axi_resp_i.b.resp[1];

  // The outstanding data read ends without its beat at the timeout or when abandoned; its
  // beat, older than any later data read's, is then the next one to drop.
  assign tmo_fire = (data_rd_out_q != '0) && (tmo_q == busto_i) && !r_live;
  assign aband = data_abandon_i && (data_rd_out_q != '0) && !r_live;
  assign data_end = tmo_fire || aband;

  always_comb begin
    rd_out_d = RdCntW'((RdCntW + 1)'(rd_out_q) + (RdCntW + 1)'(rd_gnt) -
                       (RdCntW + 1)'(r_fetch) - (RdCntW + 1)'(r_live) -
                       (RdCntW + 1)'(data_end));
  end

  always_comb begin
    fetch_out_d = fetch_out_q;
    if (fetch_gnt && !r_fetch) begin
      fetch_out_d = fetch_out_q + 1'b1;
    end else if (r_fetch && !fetch_gnt) begin
      fetch_out_d = fetch_out_q - 1'b1;
    end
  end

  always_comb begin
    data_rd_out_d = RdCntW'((RdCntW + 1)'(data_rd_out_q) + (RdCntW + 1)'(data_rd_gnt) -
                            (RdCntW + 1)'(r_live) - (RdCntW + 1)'(data_end));
  end

  always_comb begin
    ddisc_d = ddisc_q;
    if (data_end && !(r_data && !r_live)) begin
      ddisc_d = ddisc_q + 1'b1;
    end else if (!data_end && r_data && !r_live) begin
      ddisc_d = ddisc_q - 1'b1;
    end
  end

  always_comb begin
    wr_out_d = wr_out_q;
    if (data_wr_gnt && !b_hs) begin
      wr_out_d = wr_out_q + 1'b1;
    end else if (b_hs && !data_wr_gnt) begin
      wr_out_d = wr_out_q - 1'b1;
    end
  end

  // Fetch R beats return in grant order (one ID), so dropping the data of the reads that were
  // outstanding at a flush is a count of the next fetch beats. A beat received in the flush
  // cycle is dropped at once and not counted; a fetch granted in that cycle is not counted
  // either (fetch_out_q does not hold it yet), so its data is delivered.
  always_comb begin
    discard_d = discard_q;
    if (ifetch_flush_i) begin
      discard_d = fetch_out_q - RdCntW'(r_fetch);
    end else if (r_fetch && (discard_q != '0)) begin
      discard_d = discard_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q      <= '0;
      fetch_out_q   <= '0;
      data_rd_out_q <= '0;
      discard_q     <= '0;
      ddisc_q       <= '0;
      wr_out_q      <= '0;
      fetch_prio_q  <= 1'b0;
      tmo_q         <= '0;
    end else begin
      rd_out_q      <= rd_out_d;
      fetch_out_q   <= fetch_out_d;
      data_rd_out_q <= data_rd_out_d;
      discard_q     <= discard_d;
      ddisc_q       <= ddisc_d;
      wr_out_q      <= wr_out_d;
      fetch_prio_q  <= fetch_want && data_rd_gnt;
      if (data_rd_gnt) begin
        tmo_q <= 16'd1;
      end else if ((data_rd_out_q != '0) && (tmo_q != '1)) begin
        tmo_q <= tmo_q + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Ordering of data reads behind the writes that await their B (in AW order, one ID): the
  // 8-byte granule and the attribute of each, in a ring beside the error-address FIFO.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned WrPtrW = (MaxWrites > 1) ? $clog2(MaxWrites) : 1;
  localparam logic [WrPtrW-1:0] WrLastPtr = WrPtrW'(MaxWrites - 1);

  logic [MaxWrites-1:0] ow_valid_q;
  logic [MaxWrites-1:0] ow_device_q;
  logic [28:0]          ow_gran_q [MaxWrites];
  logic [WrPtrW-1:0]    ow_wptr_q;
  logic [WrPtrW-1:0]    ow_rptr_q;
  logic [MaxWrites-1:0] ow_block;

  for (genvar i = 0; i < MaxWrites; i++) begin : gen_ow_block
    assign ow_block[i] = ow_valid_q[i] &&
                         (data_device ? ow_device_q[i] :
                                        (ow_gran_q[i] == data_req_i.addr[31:3]));
  end

  assign order_ok = (ow_block == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ow_valid_q <= '0;
      ow_wptr_q <= '0;
      ow_rptr_q <= '0;
    end else begin
      if (data_wr_gnt) begin
        ow_valid_q[ow_wptr_q] <= 1'b1;
        ow_wptr_q <= (ow_wptr_q == WrLastPtr) ? '0 : ow_wptr_q + 1'b1;
      end
      if (b_hs) begin
        ow_valid_q[ow_rptr_q] <= 1'b0;
        ow_rptr_q <= (ow_rptr_q == WrLastPtr) ? '0 : ow_rptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_wr_gnt) begin
      ow_device_q[ow_wptr_q] <= data_device;
      ow_gran_q[ow_wptr_q] <= data_req_i.addr[31:3];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Request channels: AR, AW and W spill registers
  // ------------------------------------------------------------------------------------------
  ar_entry_t ar_in;
  ar_entry_t ar_out;
  logic      ar_out_valid;
  aw_entry_t aw_in;
  aw_entry_t aw_out;
  logic      aw_out_valid;
  w_entry_t  w_in;
  w_entry_t  w_out;
  logic      w_out_valid;

  assign ar_in.is_data = data_rd_gnt;
  assign ar_in.priv_m = data_rd_gnt ? data_req_i.priv_m : ifetch_req_i.priv_m;
  assign ar_in.device = od_axi_device(ar_in.addr[31:29]);
  assign ar_in.addr = data_rd_gnt ? data_addr : {ifetch_req_i.addr[31:3], 3'b000};
  assign ar_in.size = data_rd_gnt ? data_size : SizeDouble;
  assign aw_in.priv_m = data_req_i.priv_m;
  assign aw_in.device = od_axi_device(data_addr[31:29]);
  assign aw_in.addr = data_addr;
  assign aw_in.size = data_size;
  assign w_in.data = data_req_i.wdata;
  assign w_in.strb = data_req_i.be;

  od_spill_reg #(
    .dtype(ar_entry_t)
  ) u_ar_reg (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (rd_gnt),
    .in_ready_o  (ar_in_ready),
    .in_data_i   (ar_in),
    .out_valid_o (ar_out_valid),
    .out_ready_i (axi_resp_i.ar_ready),
    .out_data_o  (ar_out)
  );

  od_spill_reg #(
    .dtype(aw_entry_t)
  ) u_aw_reg (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (data_wr_gnt),
    .in_ready_o  (aw_in_ready),
    .in_data_i   (aw_in),
    .out_valid_o (aw_out_valid),
    .out_ready_i (axi_resp_i.aw_ready),
    .out_data_o  (aw_out)
  );

  od_spill_reg #(
    .dtype(w_entry_t)
  ) u_w_reg (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (data_wr_gnt),
    .in_ready_o  (w_in_ready),
    .in_data_i   (w_in),
    .out_valid_o (w_out_valid),
    .out_ready_i (axi_resp_i.w_ready),
    .out_data_o  (w_out)
  );

  always_comb begin
    axi_req_o           = '0;
    axi_req_o.ar_valid  = ar_out_valid;
    axi_req_o.ar.id     = ar_out.is_data ? IdData : IdFetch;
    axi_req_o.ar.addr   = ar_out.addr;
    axi_req_o.ar.len    = 8'd0;
    axi_req_o.ar.size   = ar_out.size;
    axi_req_o.ar.burst  = BurstIncr;
    axi_req_o.ar.cache  = ar_out.device ? CacheDevice : CacheRead;
    axi_req_o.ar.prot   = {!ar_out.is_data, 1'b0, ar_out.priv_m};
    axi_req_o.r_ready   = 1'b1;
    axi_req_o.aw_valid  = aw_out_valid;
    axi_req_o.aw.id     = IdData;
    axi_req_o.aw.addr   = aw_out.addr;
    axi_req_o.aw.len    = 8'd0;
    axi_req_o.aw.size   = aw_out.size;
    axi_req_o.aw.burst  = BurstIncr;
    axi_req_o.aw.cache  = aw_out.device ? CacheDevice : CacheWrite;
    axi_req_o.aw.prot   = {1'b0, 1'b0, aw_out.priv_m};
    axi_req_o.w_valid   = w_out_valid;
    axi_req_o.w.data    = w_out.data;
    axi_req_o.w.strb    = w_out.strb;
    axi_req_o.w.last    = 1'b1;
    axi_req_o.b_ready   = 1'b1;
  end

  // ------------------------------------------------------------------------------------------
  // Read responses, one cycle after the R handshake
  // ------------------------------------------------------------------------------------------
  logic               fetch_rvalid_q;
  logic               fetch_rvalid_d;
  logic               data_rvalid_q;
  logic               data_end_q;   // the data response ends a read without its beat
  logic [FETCH_W-1:0] rdata_q;
  logic               rerr_q;

  assign fetch_rvalid_d = r_fetch && !ifetch_flush_i && (discard_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_rvalid_q <= 1'b0;
      data_rvalid_q  <= 1'b0;
      data_end_q     <= 1'b0;
    end else begin
      fetch_rvalid_q <= fetch_rvalid_d;
      data_rvalid_q  <= r_live || data_end;
      data_end_q     <= data_end;
    end
  end

  // One data register serves both sides: at most one R beat arrives per cycle.
  always_ff @(posedge clk_i) begin
    if (r_hs) begin
      rdata_q <= axi_resp_i.r.data;
      rerr_q  <= r_err;
    end
  end

  // The response presented in a flush cycle belongs to a dropped read.
  always_comb begin
    ifetch_rsp_o        = '0;
    ifetch_rsp_o.gnt    = fetch_gnt;
    ifetch_rsp_o.rvalid = fetch_rvalid_q && !ifetch_flush_i;
    ifetch_rsp_o.rdata  = rdata_q;
    ifetch_rsp_o.err    = rerr_q;
  end

  always_comb begin
    data_rsp_o        = '0;
    data_rsp_o.gnt    = data_rd_gnt || data_wr_gnt;
    data_rsp_o.rvalid = data_rvalid_q;
    data_rsp_o.rdata  = rdata_q;
    data_rsp_o.err    = rerr_q || data_end_q;
  end

  // ------------------------------------------------------------------------------------------
  // Imprecise write error
  // ------------------------------------------------------------------------------------------
  localparam int unsigned WrFifoCntW = $clog2(MaxWrites + 1);

  logic                  bus_err_q;
  logic [          31:0] bus_err_addr_q;
  logic [          31:0] wr_addr_head;
  logic                  wr_addr_valid;
  logic                  wr_addr_ready;
  logic [WrFifoCntW-1:0] wr_addr_usage;

  // Addresses of the outstanding writes, in order: B responses return in AW order (one ID).
  od_fifo #(
    .Depth (MaxWrites),
    .dtype (logic [31:0])
  ) u_wr_addr_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (data_wr_gnt),
    .in_ready_o  (wr_addr_ready),
    .in_data_i   (data_addr),
    .out_valid_o (wr_addr_valid),
    .out_ready_i (b_hs),
    .out_data_o  (wr_addr_head),
    .usage_o     (wr_addr_usage)
  );

  // The event is registered: one pulse per error response, never merged, since at most one
  // B arrives per cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_err_q <= 1'b0;
    end else begin
      bus_err_q <= b_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_err) begin
      bus_err_addr_q <= wr_addr_head;
    end
  end

  assign bus_err_o = bus_err_q;
  assign bus_err_addr_o = bus_err_addr_q;
  assign wr_pending_o = (wr_out_q != '0);

  // Fields of the request and response structs the unit does not use.
  logic unused_bits;
  assign unused_bits = ^{ifetch_req_i.addr[2:0], ifetch_req_i.we, ifetch_req_i.wdata,
                         ifetch_req_i.be, axi_resp_i.r.last, axi_resp_i.r.resp[0],
                         axi_resp_i.r.user, axi_resp_i.b.id, axi_resp_i.b.resp[0],
                         axi_resp_i.b.user, wr_addr_valid, wr_addr_ready, wr_addr_usage};

`ifdef OD_ASSERT_ON
  logic      ar_hold_q;
  logic      aw_hold_q;
  logic      w_hold_q;
  logic [$bits(axi_req_o.ar)-1:0] ar_prev_q;
  logic [$bits(axi_req_o.aw)-1:0] aw_prev_q;
  logic [$bits(axi_req_o.w)-1:0]  w_prev_q;

  // Previous-cycle state for the channel stability and checks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_hold_q        <= 1'b0;
      aw_hold_q        <= 1'b0;
      w_hold_q         <= 1'b0;
    end else begin
      ar_hold_q        <= axi_req_o.ar_valid && !axi_resp_i.ar_ready;
      aw_hold_q        <= axi_req_o.aw_valid && !axi_resp_i.aw_ready;
      w_hold_q         <= axi_req_o.w_valid && !axi_resp_i.w_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_prev_q <= axi_req_o.ar;
    aw_prev_q <= axi_req_o.aw;
    w_prev_q  <= axi_req_o.w;
  end

  // Credit counters stay within the limits, never step below zero, and the per-side counts
  // add up to the total; a grant takes a free credit (the per-side and write counters'
  // underflow checks are a_r_fetch_expected, a_r_data_expected and a_b_expected below). These
  // properties are proved by SymbiYosys (dv/formal/od_biu_fv.sv) and checked in simulation.
  a_rd_credit_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((rd_out_q != '0) || !(r_fetch || r_live || data_end)));
  a_ddisc_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!data_end || (ddisc_q != DiscMax)));
  a_rd_credit_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((RdCntW + 1)'(rd_out_d) <= (RdCntW + 1)'(RdLimit)));
  a_wr_credit_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((WrCntW + 1)'(wr_out_d) <= (WrCntW + 1)'(WrLimit)));
  a_rd_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_out_q <= RdLimit));
  a_wr_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_out_q <= WrLimit));
  a_rd_credit_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((RdCntW + 1)'(rd_out_q) == (RdCntW + 1)'(fetch_out_q) + (RdCntW + 1)'(data_rd_out_q)));
  a_rd_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!rd_gnt || rd_credit));
  a_wr_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!data_wr_gnt || wr_credit));
  a_discard_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (discard_q <= fetch_out_q));
  a_wr_fifo_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(wr_addr_usage) == 32'(wr_out_q)));
  // Grants: one AR source per cycle, ordering rules.
  a_rd_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(fetch_gnt && data_rd_gnt)));
  a_rd_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!data_rd_gnt || order_ok));
  a_wr_after_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!data_wr_gnt || (data_rd_out_q == '0)));
  // The ordering ring follows the outstanding writes.
  a_ow_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'($countones(
      ow_valid_q
  )) == 32'(wr_out_q)));
  // Requester obligations: aligned fetch reads, data requests with at least one byte.
  a_fetch_req_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!ifetch_req_i.req || ((ifetch_req_i.addr[2:0] == 3'b000) && !ifetch_req_i.we)));
  a_data_req_be :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!data_req_i.req || (data_req_i.be != '0)));
  // Slave obligations: responses only for outstanding transactions, known IDs, single beats.
  a_r_id_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!r_hs || r_fetch || r_data));
  a_r_fetch_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!r_fetch || (fetch_out_q != '0)));
  a_r_data_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!r_data || (data_rd_out_q != '0) || (ddisc_q != '0)));
  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!r_hs || axi_resp_i.r.last));
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!b_hs || (wr_out_q != '0)));
  a_b_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!b_hs || (axi_resp_i.b.id == IdData)));
  // AXI handshakes: a valid stays high with a stable payload until ready.
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!ar_hold_q || (axi_req_o.ar_valid && (axi_req_o.ar == ar_prev_q))));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!aw_hold_q || (axi_req_o.aw_valid && (axi_req_o.aw == aw_prev_q))));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!w_hold_q || (axi_req_o.w_valid && (axi_req_o.w == w_prev_q))));
  // A failing write's address is at the head of the address FIFO when its B arrives.
  a_b_err_has_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!b_err || wr_addr_valid));
`endif

endmodule
