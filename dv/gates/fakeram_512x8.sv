// fakeram_512x8: gate-level simulation model of the ASAP7 platform RAM macro of that name
// (512 words of 8 bits, one port, no write mask), for the gate-level test only; written from
// the macro's port list and timing arcs in its LEF and Liberty views. In the sensor-hub TCMs it
// holds the check bits of a 32-bit lane, which are written and not read.
//
// Behaviour, as the TCM technology wrapper states it: with ce_in high at a rising clk edge,
// we_in high writes wd_in to addr_in and leaves rd_out unknown, we_in low puts the word at
// addr_in on rd_out after the edge; with ce_in low rd_out is unknown after the edge. An unknown
// ce_in or we_in makes the addressed word and rd_out unknown. Storage starts unknown.
// Latency: one cycle.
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

  logic [7:0] mem[512];

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else begin
      if (we_in !== 1'b0) mem[addr_in] <= 'x;
      rd_out <= 'x;
    end
  end

endmodule
