// fakeram7_256x32: simulation model of the ASAP7 platform RAM macro of this name (256 words of
// 32 bits, one port, no write mask), so that the RTL with the ASAP7 mapping (od_ram_1p with
// OD_TECH_ASAP7) and the synthesized netlist both bind to it. Behaviour and latency: see
// od_fakeram_model.
module fakeram7_256x32 (
  // clock and chip enable
  input  logic       clk,
  input  logic       ce_in,
  // write enable, address, write data
  input  logic       we_in,
  input  logic [7:0] addr_in,
  input  logic [31:0] wd_in,
  // read data
  output logic [31:0] rd_out
);

  od_fakeram_model #(
    .Depth(256),
    .Width(32)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
