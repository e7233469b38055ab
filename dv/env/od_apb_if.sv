// od_apb_if: od_top's APB debug port, in the debug clock domain (dbg_clk_i).
//
// req is driven by the testbench APB agent one time step after the rising edge; resp is
// sampled just before the edge.
interface od_apb_if (
  input logic clk_i,
  input logic rst_ni
);
  od_bus_pkg::od_apb_req_t  req;
  od_bus_pkg::od_apb_resp_t resp;

  clocking cb @(posedge clk_i);
    default input #1step output #1;
    input rst_ni;
    input resp;
    output req;
  endclocking
endinterface
