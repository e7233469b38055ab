// od_sync: two-flop synchronizer of a level signal into the clock domain of clk_i.
//
// q_o follows d_i two to three clk_i edges later. Each bit is synchronized on its own, so
// a multi-bit d_i must be Gray coded or held stable while it is sampled (the caller's
// protocol guarantees it); never pass a changing binary value through it. Both flops reset
// asynchronously to ResetValue.
//
// Technology: the behavioural model of the flop pair; a library synchronizer cell replaces
// it here and nowhere else.
module od_sync #(
  parameter int unsigned Width = 1,
  parameter logic [Width-1:0] ResetValue = '0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  // asynchronous input
  input  logic [Width-1:0] d_i,
  // synchronized output
  output logic [Width-1:0] q_o
);

  logic [Width-1:0] meta_q;
  logic [Width-1:0] sync_q;

  if (Width < 1) begin : gen_width_check
    $fatal(1, "od_sync: Width must be at least 1");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_q <= ResetValue;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

endmodule
