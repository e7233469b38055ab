// od_fwd: operand forwarding network of E1, for both pipes.
//
// Each E1 source operand takes, in increasing priority, the value read from the register file
// in D (e1_rs*_i, re-captured while E1 holds), the results of the W instructions (w_result_i,
// with ACC.EXT from the MAC unit; the second destination of a dual X/Y load in pipe 0), then
// the results of the E2 instructions: the younger producer wins. A result that is not ready
// in E2 (load, MUL, ACC.EXT, CSR) is never taken, as the scoreboard keeps its consumers out of
// E1 while the producer is in E1; the two instructions of one stage never write one register.
// Combinational; no handshake.
module od_fwd
  import od_pkg::*;
  import od_core_pkg::*;
(
  // clock and reset of the assertions only
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // E1 operands
  input  logic [4:0]           e1_rs1_addr_i [NUM_SLOTS],
  input  logic [4:0]           e1_rs2_addr_i [NUM_SLOTS],
  input  logic [31:0]          e1_rs1_i      [NUM_SLOTS],
  input  logic [31:0]          e1_rs2_i      [NUM_SLOTS],
  // producers in E2 and W
  input  logic [NUM_SLOTS-1:0] e2_valid_i,
  input  od_ex_t               e2_i          [NUM_SLOTS],
  input  logic [NUM_SLOTS-1:0] w_valid_i,
  input  od_ex_t               w_i           [NUM_SLOTS],
  input  logic [31:0]          w_result_i    [NUM_SLOTS],
  // forwarded operands
  output logic [31:0]          e1_rs1_o      [NUM_SLOTS],
  output logic [31:0]          e1_rs2_o      [NUM_SLOTS]
);

  function automatic logic [31:0] pick(
      input logic [4:0] addr, input logic [31:0] rf, input logic [NUM_SLOTS-1:0] e2_v,
      input od_ex_t e2[NUM_SLOTS], input logic [NUM_SLOTS-1:0] w_v, input od_ex_t w[NUM_SLOTS],
      input logic [31:0] w_res[NUM_SLOTS]);
    logic [31:0] v;
    v = rf;
    for (int unsigned q = 0; q < NUM_SLOTS; q++) begin
      if (w_v[q] && w[q].rd_we && (w[q].rd == addr)) begin
        v = w_res[q];
      end
    end
    // The second destination of a dual load (pipe 0) never equals its first.
    if (w_v[0] && w[0].rd2_we && (w[0].rd2 == addr)) begin
      v = w[0].result2;
    end
    for (int unsigned q = 0; q < NUM_SLOTS; q++) begin
      if (e2_v[q] && e2[q].rd_we && (e2[q].rd == addr)) begin
        v = e2[q].result;
      end
    end
    return v;
  endfunction

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_pipe
    assign e1_rs1_o[p] = pick(e1_rs1_addr_i[p], e1_rs1_i[p], e2_valid_i, e2_i, w_valid_i, w_i,
                              w_result_i);
    assign e1_rs2_o[p] = pick(e1_rs2_addr_i[p], e1_rs2_i[p], e2_valid_i, e2_i, w_valid_i, w_i,
                              w_result_i);
  end

  // ------------------------------------------------------------------------------------------
  // Assertions: the two instructions of one stage never write one register (pairing rule),
  // so the order inside a stage does not matter.
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The reset is the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  a_e2_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(&e2_valid_i && e2_i[0].rd_we && e2_i[1].rd_we) || (e2_i[0].rd != e2_i[1].rd)));
  a_w_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(&w_valid_i && w_i[0].rd_we && w_i[1].rd_we) || (w_i[0].rd != w_i[1].rd)));
  /* verilator lint_on SYNCASYNCNET */
`else
  logic unused_clk;
  assign unused_clk = clk_i ^ rst_ni;
`endif

endmodule
