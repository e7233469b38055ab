// od_debug_tb_apb_if: APB signals of the debug-unit testbench, in the debug clock domain.
interface od_debug_tb_apb_if (
  input logic clk,
  input logic rst_n
);
  od_bus_pkg::od_apb_req_t  req;
  od_bus_pkg::od_apb_resp_t resp;
endinterface
