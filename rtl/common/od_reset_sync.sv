// od_reset_sync: reset synchronizer, asynchronous assertion and synchronous deassertion.
//
// rst_no falls as soon as rst_ni falls (no clock needed) and rises on the Stages-th rising
// edge of clk_i after rst_ni has risen, so every flop reset by rst_no leaves reset on the
// same clock edge. Drive rst_ni from the raw reset of the domain; use rst_no in the domain of
// clk_i only.
//
// Technology: the behavioural model of the flop chain; a library synchronizer cell replaces
// it here and nowhere else.
module od_reset_sync #(
  parameter int unsigned Stages = 2
) (
  input  logic clk_i,
  input  logic rst_ni,
  // reset of the clk_i domain, deasserted synchronously
  output logic rst_no
);

  logic [Stages-1:0] chain_q;

  if (Stages < 2) begin : gen_stages_check
    $fatal(1, "od_reset_sync: Stages must be at least 2");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = chain_q[Stages-1];

endmodule
