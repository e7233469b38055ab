// od_axi_mst_if: od_top's AXI4 master port (the core's accesses outside the TCMs).
//
// req is driven by the design; resp by the testbench memory agent through the clocking block,
// one time step after the rising edge; inputs are sampled just before the edge.
interface od_axi_mst_if (
  input logic clk_i,
  input logic rst_ni
);
  od_bus_pkg::od_axi_mst_req_t  req;
  od_bus_pkg::od_axi_mst_resp_t resp;

  clocking cb @(posedge clk_i);
    default input #1step output #1;
    input rst_ni;
    input req;
    output resp;
  endclocking
endinterface
