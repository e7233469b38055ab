// od_pred_eval: predicate evaluation of a DSP-extension instruction.
//
// enable_o is set when the instruction selected by pred_i executes: PRED_ALWAYS always,
// PRED_F0..PRED_F7 when the static flag is set, PRED_Z/N/V when the dynamic flag of the
// instruction's flag register is set, PRED_NZ/NN/NV when it is clear. The reserved predicate
// is decoded as an illegal instruction and gives enable_o = 0 here, so a reserved predicate
// never enables a side effect. The caller passes the static flags and the flag register's
// Z, N, V as seen by the instruction (forwarded from older instructions in E2 or W).
//
// Combinational; no latency, no handshake.
module od_pred_eval
  import od_pkg::*;
(
  // clock and reset, used only by the assertions (no state)
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // predicate field of the instruction
  input  od_pred_e              pred_i,
  // branch-file flags seen by the instruction: static flags, flags of the flag register
  input  logic [NUM_SFLAGS-1:0] sflags_i,
  input  logic                  z_i,
  input  logic                  n_i,
  input  logic                  v_i,
  // the instruction executes
  output logic                  enable_o
);

  // Index of the static flag tested by PRED_F0..PRED_F7.
  logic [2:0] sflag_sel;

  assign sflag_sel = 3'(pred_i - PRED_F0);

  always_comb begin
    unique case (pred_i)
      PRED_ALWAYS: enable_o = 1'b1;
      PRED_F0,
      PRED_F1,
      PRED_F2,
      PRED_F3,
      PRED_F4,
      PRED_F5,
      PRED_F6,
      PRED_F7:     enable_o = sflags_i[sflag_sel[2:0]];
      PRED_Z:      enable_o = z_i;
      PRED_N:      enable_o = n_i;
      PRED_V:      enable_o = v_i;
      PRED_NZ:     enable_o = !z_i;
      PRED_NN:     enable_o = !n_i;
      PRED_NV:     enable_o = !v_i;
      default:     enable_o = 1'b0;
    endcase
  end

`ifdef OD_ASSERT_ON
  // Known inputs give a known enable.
  logic in_known;   // every input is known
  logic out_known;  // every output is known

  assign in_known = !$isunknown({pred_i, sflags_i, z_i, n_i, v_i});
  assign out_known = !$isunknown(enable_o);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!in_known || out_known))
  else $error("od_pred_eval: unknown enable with known inputs");
`endif

endmodule
