// od_tcm_fv: formal harness of the od_tcm bank arbitration.
//
// Three small TCMs on the same free core and slave requests: 64 bytes in two banks with the
// npu-control starvation limit, 64 bytes in four banks with a limit of 3 (the smallest
// allowed), and 32 bytes in one bank with a limit of 4. Each has its own free claim. The
// core's side of the contract is assumed: the claim covers the bank the core requests, and
// the core never requests a bank in a refused cycle. The proof covers the assertions written
// in od_tcm: grant only with a request, rvalid and err exactly one cycle after a granted read
// or out-of-range request, one grant per bank and none in a read-merge-write's write cycle,
// the core granted outside refused cycles and refused in them, core_refuse_o equal to the
// forced slot or write cycle registered from the port traffic, the slave's grant a function
// of its request, the claim and the refused-cycle flops only, and the slave refused at most
// slv_starve_limit + 1 consecutive cycles (its own write cycles not counted) for a bank
// while it keeps requesting it. Reset is asserted in the first cycle.
module od_tcm_fv
  import od_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input od_tcm_req_t core_req_i,
  input od_tcm_req_t slv_req_i,
  input logic [1:0]  banks2_claim_i,
  input logic [3:0]  banks4_claim_i,
  input logic [0:0]  banks1_claim_i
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
  localparam od_cfg_t CfgBanks4 = tcm_cfg(4, 3);
  localparam od_cfg_t CfgBanks1 = tcm_cfg(1, 4);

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

  logic [1:0] banks2_refuse;
  logic [3:0] banks4_refuse;
  logic [0:0] banks1_refuse;
  logic [1:0] banks2_hit;
  logic [3:0] banks4_hit;
  logic [0:0] banks1_hit;

  // Banks the core requests, decoded here from the address (bank bits above bit 2).
  assign banks2_hit = core_hits(2, 64);
  assign banks4_hit = 4'(core_hits(4, 64));
  assign banks1_hit = 1'(core_hits(1, 32));

  function automatic logic [3:0] core_hits(input int unsigned banks, input int unsigned bytes);
    logic [3:0] hits;
    hits = '0;
    if (core_req_i.req && od_in_region(core_req_i.addr, Base, bytes)) begin
      hits[(core_req_i.addr>>3)&(banks-1)] = 1'b1;
    end
    return hits;
  endfunction

  // The core's side of the contract.
  always_comb begin
    if (rst_ni) begin
      assume ((banks2_hit & ~banks2_claim_i) == '0);
      assume ((banks4_hit & ~banks4_claim_i) == '0);
      assume ((banks1_hit & ~banks1_claim_i) == '0);
      assume ((banks2_hit & banks2_refuse) == '0);
      assume ((banks4_hit & banks4_refuse) == '0);
      assume ((banks1_hit & banks1_refuse) == '0);
    end
  end

  od_tcm #(
    .Cfg  (CfgBanks2),
    .Base (Base),
    .Bytes(64)
  ) u_tcm_banks2 (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .core_req_i(core_req_i),
    .core_rsp_o(banks2_core_rsp),
    .core_claim_i (banks2_claim_i),
    .core_refuse_o(banks2_refuse),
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
    .core_claim_i (banks4_claim_i),
    .core_refuse_o(banks4_refuse),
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
    .core_claim_i (banks1_claim_i),
    .core_refuse_o(banks1_refuse),
    .slv_req_i (slv_req_i),
    .slv_rsp_o (banks1_slv_rsp)
  );

endmodule
