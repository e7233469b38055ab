// od_axi_slv_if: od_top's AXI4 slave port (an external master's access to the TCMs).
//
// req is driven by the testbench master agent through the clocking block, one time step
// after the rising edge; resp comes from the design and is sampled just before the edge.
interface od_axi_slv_if (
  input logic clk_i,
  input logic rst_ni
);
  od_bus_pkg::od_axi_slv_req_t  req;
  od_bus_pkg::od_axi_slv_resp_t resp;

  clocking cb @(posedge clk_i);
    default input #1step output #1;
    input rst_ni;
    input resp;
    output req;
  endclocking
endinterface
