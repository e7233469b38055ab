// fakeram_512x8: simulation model of the ASAP7 platform RAM macro of this name (512 words of
// 8 bits, one port, no write mask), so that the RTL with the ASAP7 mapping (od_ram_1p with
// OD_TECH_ASAP7) and the synthesized netlist both bind to it. Behaviour and latency: see
// od_fakeram_model.
module fakeram_512x8 (
  // clock and chip enable
  input  logic       clk,
  input  logic       ce_in,
  // write enable, address, write data
  input  logic       we_in,
  input  logic [8:0] addr_in,
  input  logic [7:0] wd_in,
  // read data
  output logic [7:0] rd_out
);

  od_fakeram_model #(
    .Depth(512),
    .Width(8)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
