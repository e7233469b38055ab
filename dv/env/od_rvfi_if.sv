// od_rvfi_if: retirement channels of od_top (both slots) for the testbench monitor.
//
// rvfi[0] is the older instruction of a cycle. The clocking block samples just before the
// rising edge of clk_i, when the channels hold the instructions retiring in that cycle.
interface od_rvfi_if (
  input logic clk_i,
  input logic rst_ni
);
  od_pkg::od_rvfi_t [od_pkg::NUM_SLOTS-1:0] rvfi;

  clocking cb @(posedge clk_i);
    default input #1step;
    input rst_ni;
    input rvfi;
  endclocking
endinterface
