// fakeram_512x8: simulation model of the ASAP7 platform RAM macro of the same name.
//
// The name is the macro's, not the project's, so that the synthesized netlist and the RTL
// with the ASAP7 mapping (od_ram_1p with OD_TECH_ASAP7) both bind to it. Synthesis never
// reads this file's contents: the flow takes the macro from its Liberty and LEF views.
// Behaviour modelled (the macro has no byte mask and no reset): with ce_in high at a rising
// clk edge, we_in high writes wd_in to addr_in and leaves rd_out unknown; we_in low reads
// addr_in onto rd_out after the edge. With ce_in low, rd_out is unknown after the edge: the
// wrapper uses read data only in the cycle after a read. Latency: one cycle.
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

  logic [7:0] mem_q[512];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
