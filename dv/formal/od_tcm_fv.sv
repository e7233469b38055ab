// od_tcm_fv: formal harness of the od_tcm bank arbitration.
//
// Three small TCMs on the same free core and slave requests: 64 bytes in two banks with the
// npu-control starvation limit, 64 bytes in four banks with a limit of 2, and 32 bytes in
// one bank with a limit of 0 (the slave always wins). The proof covers the assertions
// written in od_tcm: grant only with a request, rvalid and err exactly one cycle after a
// granted read or out-of-range request, one grant per bank, core priority, and the slave
// refused at most slv_starve_limit consecutive cycles for a bank while it keeps requesting
// it. Reset is asserted in the first cycle; the requests are otherwise unconstrained.
module od_tcm_fv
  import od_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input od_tcm_req_t core_req_i,
  input od_tcm_req_t slv_req_i
);

  localparam logic [31:0] Base = 32'h8010_0000;

  // The npu-control configuration with another bank count and starvation limit.
  function automatic od_cfg_t tcm_cfg(input int unsigned banks, input int unsigned limit);
    od_cfg_t cfg;
    cfg = OD_CFG_NPU_CONTROL;
    cfg.tcm_banks = banks;
    cfg.slv_starve_limit = limit;
    return cfg;
  endfunction

  localparam od_cfg_t CfgBanks2 = OD_CFG_NPU_CONTROL;
  localparam od_cfg_t CfgBanks4 = tcm_cfg(4, 2);
  localparam od_cfg_t CfgBanks1 = tcm_cfg(1, 0);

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

  // The responses are checked by the assertions inside od_tcm only.
  /* verilator lint_off UNUSEDSIGNAL */
  od_tcm_rsp_t banks2_core_rsp;
  od_tcm_rsp_t banks2_slv_rsp;
  od_tcm_rsp_t banks4_core_rsp;
  od_tcm_rsp_t banks4_slv_rsp;
  od_tcm_rsp_t banks1_core_rsp;
  od_tcm_rsp_t banks1_slv_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  od_tcm #(
    .Cfg  (CfgBanks2),
    .Base (Base),
    .Bytes(64)
  ) u_tcm_banks2 (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .core_req_i(core_req_i),
    .core_rsp_o(banks2_core_rsp),
    .slv_req_i (slv_req_i),
    .slv_rsp_o (banks2_slv_rsp)
  );

  od_tcm #(
    .Cfg  (CfgBanks4),
    .Base (Base),
    .Bytes(64)
  ) u_tcm_banks4 (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .core_req_i(core_req_i),
    .core_rsp_o(banks4_core_rsp),
    .slv_req_i (slv_req_i),
    .slv_rsp_o (banks4_slv_rsp)
  );

  od_tcm #(
    .Cfg  (CfgBanks1),
    .Base (Base),
    .Bytes(32)
  ) u_tcm_banks1 (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .core_req_i(core_req_i),
    .core_rsp_o(banks1_core_rsp),
    .slv_req_i (slv_req_i),
    .slv_rsp_o (banks1_slv_rsp)
  );

endmodule
