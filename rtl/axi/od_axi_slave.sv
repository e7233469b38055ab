// od_axi_slave: AXI4 64-bit slave into the ITCM, X DTCM and Y DTCM.
//
// A read engine (od_axi_slave_rd) and a write engine (od_axi_slave_wr) run concurrently, each
// processing its bursts in acceptance order (so responses are in order per ID) with up to
// Cfg.slv_max_ids transactions outstanding per direction. INCR, WRAP and FIXED bursts, narrow
// transfers and write strobes; a beat outside the three TCMs returns SLVERR (DECERR is not
// used), and so does every beat of a burst the protocol forbids (od_axi_burst_check), with
// nothing written; AxLOCK, AxCACHE, AxPROT, AxQOS, AxREGION and user are ignored. AR, AW and W
// ready are low in reset and in the first cycle after it (a flop reset to 0), so a master on
// an earlier reset completes no handshake the slave's reset would lose. Each engine issues
// at most one request per cycle to one TCM slave port; a round-robin arbiter per port picks
// one, and a request the TCM refused keeps the port (the TCM's gnt is combinational).
// Throughput: one read beat and one write beat per cycle when their banks are free. Latency:
// AR handshake to first R beat four cycles; last W beat to B valid two cycles. All AXI
// outputs come from registers. The slave reaches only the TCMs.
module od_axi_slave
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type axi_req_t = od_bus_pkg::od_axi_slv_req_t,
  parameter type axi_resp_t = od_bus_pkg::od_axi_slv_resp_t,
  parameter type tcm_req_t = od_tcm_req_t,
  parameter type tcm_rsp_t = od_tcm_rsp_t
) (
  input  logic      clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic      rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // AXI4 slave port
  input  axi_req_t  axi_req_i,
  output axi_resp_t axi_resp_o,
  // ITCM slave port
  output tcm_req_t  itcm_req_o,
  input  tcm_rsp_t  itcm_rsp_i,
  // X DTCM slave port
  output tcm_req_t  xdtcm_req_o,
  input  tcm_rsp_t  xdtcm_rsp_i,
  // Y DTCM slave port
  output tcm_req_t  ydtcm_req_o,
  input  tcm_rsp_t  ydtcm_rsp_i
);

  localparam int unsigned NumTcm = 3;  // ITCM, X DTCM, Y DTCM, in this order
  localparam int unsigned IdW = $bits(axi_req_i.ar.id);
  localparam int unsigned RdIdx = 0;  // requester index of the read engine per port
  localparam int unsigned WrIdx = 1;  // requester index of the write engine per port

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------
  localparam int unsigned AwIdW = $bits(axi_req_i.aw.id);
  localparam int unsigned RIdW = $bits(axi_resp_o.r.id);
  localparam int unsigned BIdW = $bits(axi_resp_o.b.id);
  localparam int unsigned WDataW = $bits(axi_req_i.w.data);
  localparam int unsigned RDataW = $bits(axi_resp_o.r.data);
  localparam int unsigned WStrbW = $bits(axi_req_i.w.strb);
  localparam int unsigned ArAddrW = $bits(axi_req_i.ar.addr);
  localparam int unsigned AwAddrW = $bits(axi_req_i.aw.addr);

  if ((AwIdW != IdW) || (RIdW != IdW) || (BIdW != IdW)) begin : gen_id_check
    $fatal(1, "od_axi_slave: the AR, AW, R and B IDs must have one width");
  end
  if ((WDataW != FETCH_W) || (RDataW != FETCH_W) || (WStrbW != AXI_STRB_W)) begin : gen_data_check
    $fatal(1, "od_axi_slave: the AXI data bus must be as wide as a TCM word");
  end
  if ((ArAddrW != 32) || (AwAddrW != 32)) begin : gen_addr_check
    $fatal(1, "od_axi_slave: the AXI address must have 32 bits");
  end

  // ------------------------------------------------------------------------------------------
  // Read and write engines
  // ------------------------------------------------------------------------------------------
  tcm_rsp_t          tcm_rsp    [NumTcm];
  tcm_req_t          rd_req;
  logic [NumTcm-1:0] rd_sel;
  logic              rd_gnt;
  tcm_req_t          wr_req;
  logic [NumTcm-1:0] wr_sel;
  logic              wr_gnt;
  logic              r_valid;
  logic [   IdW-1:0] r_id;
  logic [FETCH_W-1:0] r_data;
  logic [       1:0] r_resp;
  logic              r_last;
  logic              b_valid;
  logic [   IdW-1:0] b_id;
  logic [       1:0] b_resp;
  logic              ar_ready;
  logic              aw_ready;
  logic              w_ready;

  // ------------------------------------------------------------------------------------------
  // Ready gate: reset to 0, set on the first edge after the reset is released. The slave's
  // reset is the synchronized one, released two edges after the SoC's; a master on the SoC's
  // reset may raise VALID after its first edge. The gated valids keep the engines' spill
  // registers (ready in reset) from taking a word whose handshake the master did not see.
  // ------------------------------------------------------------------------------------------
  logic ready_en_q;
  logic ar_valid;
  logic aw_valid;
  logic w_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  assign ar_valid = axi_req_i.ar_valid && ready_en_q;
  assign aw_valid = axi_req_i.aw_valid && ready_en_q;
  assign w_valid = axi_req_i.w_valid && ready_en_q;

  assign tcm_rsp[0] = itcm_rsp_i;
  assign tcm_rsp[1] = xdtcm_rsp_i;
  assign tcm_rsp[2] = ydtcm_rsp_i;

  od_axi_slave_rd #(
    .Cfg       (Cfg),
    .IdW       (IdW),
    .tcm_req_t (tcm_req_t),
    .tcm_rsp_t (tcm_rsp_t)
  ) u_rd (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ar_valid_i (ar_valid),
    .ar_ready_o (ar_ready),
    .ar_id_i    (axi_req_i.ar.id),
    .ar_addr_i  (axi_req_i.ar.addr),
    .ar_len_i   (axi_req_i.ar.len),
    .ar_size_i  (axi_req_i.ar.size),
    .ar_burst_i (axi_req_i.ar.burst),
    .r_valid_o  (r_valid),
    .r_ready_i  (axi_req_i.r_ready),
    .r_id_o     (r_id),
    .r_data_o   (r_data),
    .r_resp_o   (r_resp),
    .r_last_o   (r_last),
    .tcm_req_o  (rd_req),
    .tcm_sel_o  (rd_sel),
    .tcm_gnt_i  (rd_gnt),
    .tcm_rsp_i  (tcm_rsp)
  );

  od_axi_slave_wr #(
    .Cfg       (Cfg),
    .IdW       (IdW),
    .tcm_req_t (tcm_req_t)
  ) u_wr (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .aw_valid_i (aw_valid),
    .aw_ready_o (aw_ready),
    .aw_id_i    (axi_req_i.aw.id),
    .aw_addr_i  (axi_req_i.aw.addr),
    .aw_len_i   (axi_req_i.aw.len),
    .aw_size_i  (axi_req_i.aw.size),
    .aw_burst_i (axi_req_i.aw.burst),
    .w_valid_i  (w_valid),
    .w_ready_o  (w_ready),
    .w_data_i   (axi_req_i.w.data),
    .w_strb_i   (axi_req_i.w.strb),
    .w_last_i   (axi_req_i.w.last),
    .b_valid_o  (b_valid),
    .b_ready_i  (axi_req_i.b_ready),
    .b_id_o     (b_id),
    .b_resp_o   (b_resp),
    .tcm_req_o  (wr_req),
    .tcm_sel_o  (wr_sel),
    .tcm_gnt_i  (wr_gnt)
  );

  always_comb begin
    axi_resp_o = '0;
    axi_resp_o.aw_ready = aw_ready && ready_en_q;
    axi_resp_o.ar_ready = ar_ready && ready_en_q;
    axi_resp_o.w_ready = w_ready && ready_en_q;
    axi_resp_o.b_valid = b_valid;
    axi_resp_o.b.id = b_id;
    axi_resp_o.b.resp = b_resp;
    axi_resp_o.r_valid = r_valid;
    axi_resp_o.r.id = r_id;
    axi_resp_o.r.data = r_data;
    axi_resp_o.r.resp = r_resp;
    axi_resp_o.r.last = r_last;
  end

  // Fields the slave ignores.
  logic unused_axi_fields;
  assign unused_axi_fields = ^{axi_req_i.ar.lock, axi_req_i.ar.cache, axi_req_i.ar.prot,
                               axi_req_i.ar.qos, axi_req_i.ar.region, axi_req_i.ar.user,
                               axi_req_i.aw.lock, axi_req_i.aw.cache, axi_req_i.aw.prot,
                               axi_req_i.aw.qos, axi_req_i.aw.region, axi_req_i.aw.user,
                               axi_req_i.w.user};

  // ------------------------------------------------------------------------------------------
  // Per TCM slave port: round-robin between the read and the write engine
  // ------------------------------------------------------------------------------------------
  tcm_req_t          port_req [NumTcm];
  logic [NumTcm-1:0] port_rd_gnt;
  logic [NumTcm-1:0] port_wr_gnt;

  for (genvar p = 0; p < NumTcm; p++) begin : gen_port
    logic [1:0] req;
    logic [1:0] arb_gnt;

    assign req[RdIdx] = rd_req.req && rd_sel[p];
    assign req[WrIdx] = wr_req.req && wr_sel[p];

    od_tcm_port_arb u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .accept_i (tcm_rsp[p].gnt),
      .gnt_o    (arb_gnt)
    );

    always_comb begin
      port_req[p] = '0;
      if (arb_gnt[WrIdx]) begin
        port_req[p] = wr_req;
      end else if (arb_gnt[RdIdx]) begin
        port_req[p] = rd_req;
      end
    end

    assign port_rd_gnt[p] = arb_gnt[RdIdx] && tcm_rsp[p].gnt;
    assign port_wr_gnt[p] = arb_gnt[WrIdx] && tcm_rsp[p].gnt;
  end

  assign rd_gnt = (port_rd_gnt != '0);
  assign wr_gnt = (port_wr_gnt != '0);

  assign itcm_req_o = port_req[0];
  assign xdtcm_req_o = port_req[1];
  assign ydtcm_req_o = port_req[2];

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  logic     port_hold_q [NumTcm];
  logic     ready_known;

  assign ready_known = !$isunknown({aw_ready, ar_ready, w_ready});
  tcm_req_t port_req_q[NumTcm];

  for (genvar p = 0; p < NumTcm; p++) begin : gen_port_check
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_hold_q[p] <= 1'b0;
      end else begin
        port_hold_q[p] <= port_req[p].req && !tcm_rsp[p].gnt;
      end
    end

    always_ff @(posedge clk_i) begin
      port_req_q[p] <= port_req[p];
    end

    // A request the TCM refused is presented again unchanged.
    a_port_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!port_hold_q[p] || (port_req[p] == port_req_q[p])));
    // The engines ask only for addresses inside the TCM, so the port never answers an error.
    a_port_no_err :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(tcm_rsp[p].rvalid && tcm_rsp[p].err)));
    a_port_one_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!(port_rd_gnt[p] && port_wr_gnt[p])));
  end

  // Each engine is granted by at most one port, and only while it requests.
  a_rd_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($countones(port_rd_gnt) <= 1));
  a_wr_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($countones(port_wr_gnt) <= 1));
  a_rd_gnt_has_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!rd_gnt || rd_req.req));
  a_wr_gnt_has_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!wr_gnt || wr_req.req));
  // AXI outputs are never unknown.
  a_ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ready_known));
  // No AR, AW or W handshake completes in reset (not disabled by the reset: it judges the
  // edges while the reset is asserted; the testbenches apply the reset with a falling edge
  // before the first rising edge), nor in the first cycle after it.
  logic handshake;

  assign handshake = (axi_req_i.ar_valid && axi_resp_o.ar_ready) ||
                     (axi_req_i.aw_valid && axi_resp_o.aw_ready) ||
                     (axi_req_i.w_valid && axi_resp_o.w_ready);

  a_no_handshake_in_reset :
  assert property (@(posedge clk_i) (rst_ni || !handshake));
  a_no_handshake_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ready_en_q || !handshake));
`endif

endmodule
