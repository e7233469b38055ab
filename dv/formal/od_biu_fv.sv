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
  input logic                         data_abandon_i,
  input logic [15:0]                  busto_i,
  input od_bus_pkg::od_axi_mst_resp_t axi_resp_npu_i,
  input od_bus_pkg::od_axi_mst_resp_t axi_resp_sh_i
);

  localparam int unsigned NumCfg = 2;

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
      .data_abandon_i (data_abandon_i),
      .busto_i        (busto_i),
      .bus_err_o      (bus_err),
      .bus_err_addr_o (bus_err_addr),
      .wr_pending_o   (wr_pending),
      .axi_req_o      (axi_req),
      .axi_resp_i     (axi_resp)
    );

    // Slave obligations.
    od_axi_slave_fv u_slave (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .axi_req_i  (axi_req),
      .axi_resp_i (axi_resp)
    );
  end

endmodule
