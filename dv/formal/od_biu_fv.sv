// od_biu_fv: formal harness of the od_biu credit counters and grants.
//
// Two od_biu instances, in the npu-control (four reads and four writes outstanding) and the
// sensor-hub configuration (two and two), each on free fetch and data requests, a free flush
// and a free AXI slave. The proof covers the assertions written in od_biu: the read, fetch,
// data-read and write credit counters never above Cfg.axi_max_reads / axi_max_writes and
// never below zero, the per-side counts adding up to the read count, a grant only with a free
// credit, the grant ordering rules, the write-address FIFO in step with the write count and
// the AXI valid/payload stability. Assumed here, as the unit's interface requires: fetch
// requests are aligned reads, data requests enable a byte, and the slave answers only what
// it accepted (an R beat, last, per ID only after an AR of that ID; a B only after an AW and a
// W; known IDs). Reset is asserted in the first cycle.
module od_biu_fv
  import od_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input od_biu_req_t                  ifetch_req_i,
  input logic                         ifetch_flush_i,
  input od_biu_req_t                  data_req_i,
  input od_bus_pkg::od_axi_mst_resp_t axi_resp_npu_i,
  input od_bus_pkg::od_axi_mst_resp_t axi_resp_sh_i
);

  localparam int unsigned NumCfg = 2;
  localparam int unsigned CntW = 4;  // above every configuration's credit count

  // Formal harness only: an initial value marks the first cycle, where reset is assumed.
  /* verilator lint_off PROCASSINIT */
  logic init_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Requester obligations.
  always_comb begin
    if (ifetch_req_i.req) begin
      assume ((ifetch_req_i.addr[2:0] == 3'b000) && !ifetch_req_i.we);
    end
    if (data_req_i.req) begin
      assume (data_req_i.be != '0);
    end
  end

  for (genvar c = 0; c < NumCfg; c++) begin : gen_cfg
    localparam od_cfg_t Cfg = (c == 0) ? OD_CFG_NPU_CONTROL : OD_CFG_SENSOR_HUB;

    od_bus_pkg::od_axi_mst_resp_t axi_resp;
    logic [CntW-1:0]              ar_open_q [2];  // per ID: AR handshakes not yet answered
    logic [CntW-1:0]              aw_open_q;      // AW handshakes without B
    logic [CntW-1:0]              w_open_q;       // W handshakes without B
    logic                         ar_hs;
    logic                         aw_hs;
    logic                         w_hs;
    // The responses, the error event and the AXI payload are checked by the assertions
    // inside od_biu only.
    /* verilator lint_off UNUSEDSIGNAL */
    od_bus_pkg::od_axi_mst_req_t  axi_req;
    od_tcm_rsp_t                  ifetch_rsp;
    od_tcm_rsp_t                  data_rsp;
    logic                         bus_err;
    logic [31:0]                  bus_err_addr;
    logic                         wr_pending;
    /* verilator lint_on UNUSEDSIGNAL */

    assign axi_resp = (c == 0) ? axi_resp_npu_i : axi_resp_sh_i;
    assign ar_hs = axi_req.ar_valid && axi_resp.ar_ready;
    assign aw_hs = axi_req.aw_valid && axi_resp.aw_ready;
    assign w_hs = axi_req.w_valid && axi_resp.w_ready;

    od_biu #(
      .Cfg        (Cfg),
      .axi_req_t  (od_bus_pkg::od_axi_mst_req_t),
      .axi_resp_t (od_bus_pkg::od_axi_mst_resp_t),
      .req_t      (od_biu_req_t),
      .rsp_t      (od_tcm_rsp_t)
    ) u_biu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ifetch_req_i   (ifetch_req_i),
      .ifetch_rsp_o   (ifetch_rsp),
      .ifetch_flush_i (ifetch_flush_i),
      .data_req_i     (data_req_i),
      .data_rsp_o     (data_rsp),
      .bus_err_o      (bus_err),
      .bus_err_addr_o (bus_err_addr),
      .wr_pending_o   (wr_pending),
      .axi_req_o      (axi_req),
      .axi_resp_i     (axi_resp)
    );

    // What the slave has accepted and not yet answered (r_ready and b_ready are high).
    for (genvar i = 0; i < 2; i++) begin : gen_ar_open
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ar_open_q[i] <= '0;
        end else begin
          ar_open_q[i] <= ar_open_q[i] + CntW'(ar_hs && (axi_req.ar.id == 2'(i)))
                          - CntW'(axi_resp.r_valid && (axi_resp.r.id == 2'(i)));
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        aw_open_q <= '0;
        w_open_q <= '0;
      end else begin
        aw_open_q <= aw_open_q + CntW'(aw_hs) - CntW'(axi_resp.b_valid);
        w_open_q <= w_open_q + CntW'(w_hs) - CntW'(axi_resp.b_valid);
      end
    end

    // Slave obligations.
    always_comb begin
      if (rst_ni && axi_resp.r_valid) begin
        assume ((axi_resp.r.id < 2'd2) && axi_resp.r.last);
        assume (ar_open_q[axi_resp.r.id[0]] != '0);
      end
      if (rst_ni && axi_resp.b_valid) begin
        assume ((axi_resp.b.id == 2'd1) && (aw_open_q != '0) && (w_open_q != '0));
      end
    end
  end

endmodule
