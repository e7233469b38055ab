// od_fakeram_model: simulation model of an ASAP7 platform one-port RAM macro (fakeram).
//
// The platform gives the fakeram macros as Liberty and LEF views only; each macro's
// simulation model (a module with the macro's name, beside this file) instantiates this one
// with its depth and width. Synthesis never reads these models: the flow takes the macros from
// their Liberty and LEF views. Behaviour modelled (no write mask, no reset): with ce_in high at
// a rising clk edge, we_in high writes wd_in to addr_in and leaves rd_out unknown; we_in low
// reads addr_in onto rd_out after the edge. With ce_in low, rd_out is unknown after the edge.
// Latency: one cycle.
module od_fakeram_model #(
  parameter int unsigned Depth = 512,
  parameter int unsigned Width = 8,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  // clock and chip enable
  input  logic             clk,
  input  logic             ce_in,
  // write enable, address, write data
  input  logic             we_in,
  input  logic [AddrW-1:0] addr_in,
  input  logic [Width-1:0] wd_in,
  // read data
  output logic [Width-1:0] rd_out
);

  logic [Width-1:0] mem_q[Depth];

  if ((Depth < 2) || ((Depth & (Depth - 1)) != 0)) begin : gen_depth_check
    $fatal(1, "od_fakeram_model: Depth must be a power of two of at least 2");
  end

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
