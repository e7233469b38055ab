// od_clk_gate: clock-gate technology wrapper, the one place a clock gate is described.
//
// clk_o follows clk_i while en_i (or test_en_i) was high at the last falling edge of clk_i.
// The enable is captured by a latch that is transparent while clk_i is low, so a change of
// en_i during the high phase cannot cut a clock pulse short (glitch-free gating). en_i must
// settle before the rising edge like the D input of a flop clocked by clk_i. test_en_i holds
// the clock running during scan shift. The latch has no reset: it is loaded every low phase.
//
// Technology: this is the behavioural model; an integrated clock-gating cell of the target
// library replaces it here and nowhere else.
module od_clk_gate (
  // clock to gate
  input  logic clk_i,
  // functional enable, sampled while clk_i is low
  input  logic en_i,
  // scan-test enable, forces the clock on
  input  logic test_en_i,
  // gated clock
  output logic clk_o
);

  logic en_latch;

  always_latch begin
    if (!clk_i) begin
      en_latch = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latch;

endmodule
