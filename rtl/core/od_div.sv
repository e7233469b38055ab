// od_div: iterative radix-2 restoring divider for DIV, DIVU, REM and REMU.
//
// Fixed latency, no early out. start_i in cycle t (set-up: the operand magnitudes and the
// result signs are registered), 32 iterations in cycles t+1..t+32 (one quotient bit each), and
// in cycle t+33 the result cycle: done_o pulses for one cycle with result_o valid (the sign
// correction of the quotient or remainder is combinational from the registers). busy_o is set
// from t+1 to t+33. start_i is accepted only while idle. kill_i aborts at once: an operation
// killed in any cycle from t to t+33 never raises done_o, busy_o clears in the next cycle, and
// start_i is ignored in a cycle with kill_i.
//
// Results follow the RISC-V M extension: divide by zero gives all ones (DIV, DIVU) and the
// dividend (REM, REMU); -2^31 / -1 gives -2^31 and remainder 0. Both fall out of the magnitude
// arithmetic, except that the quotient of a divide by zero is never negated.
//
// Timing: one iteration is a 33-bit subtract and a multiplexer; the set-up and result cycles
// each hold one 32-bit negation.
module od_div
  import od_pkg::*;
(
  input  logic        clk_i,
  // rst_ni resets the control state asynchronously and also disables the assertions.
  /* verilator lint_off SYNCASYNCNET */
  input  logic        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // operation start (E1) and cancel
  input  logic        start_i,
  input  logic        kill_i,
  input  od_div_op_e  op_i,
  input  logic [31:0] a_i,
  input  logic [31:0] b_i,
  // status and result
  output logic        busy_o,
  output logic        done_o,
  output logic        last_o,     // the result cycle (registered state only, without the kill)
  output logic [31:0] result_o
);

  localparam int unsigned NumIter = 32;
  localparam int unsigned CountW = $clog2(NumIter);
  localparam logic [CountW-1:0] LastIter = CountW'(NumIter - 1);

  typedef enum logic [1:0] {
    DivIdle,
    DivIter,
    DivResult
  } div_state_e;

  // ------------------------------------------------------------------------------------------
  // Control: state and iteration counter
  // ------------------------------------------------------------------------------------------
  div_state_e        state_q;
  div_state_e        state_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              accept;  // set-up cycle of a new operation

  assign accept = start_i && !kill_i && (state_q == DivIdle);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DivIdle: begin
        if (accept) begin
          state_d = DivIter;
        end
      end
      DivIter: begin
        if (count_q == LastIter) begin
          state_d = DivResult;
        end
      end
      default: state_d = DivIdle;  // DivResult
    endcase
    if (kill_i) begin
      state_d = DivIdle;
    end
  end

  always_comb begin
    count_d = count_q;
    if (accept) begin
      count_d = '0;
    end else if (state_q == DivIter) begin
      count_d = count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DivIdle;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Set-up: operand magnitudes and result signs
  // ------------------------------------------------------------------------------------------
  logic        op_signed;
  logic        a_neg;
  logic        b_neg;
  logic [31:0] a_mag;
  logic [31:0] b_mag;

  assign op_signed = (op_i == DIV_DIV) || (op_i == DIV_REM);
  assign a_neg = op_signed && a_i[31];
  assign b_neg = op_signed && b_i[31];
  assign a_mag = a_neg ? (~a_i + 32'd1) : a_i;
  assign b_mag = b_neg ? (~b_i + 32'd1) : b_i;

  // ------------------------------------------------------------------------------------------
  // Iteration: shift the next dividend bit into the partial remainder and subtract the
  // divisor when it fits. quot_q holds the remaining dividend bits in its upper part and the
  // quotient bits found so far in its lower part.
  // ------------------------------------------------------------------------------------------
  logic [31:0] quot_q;
  logic [31:0] rem_q;
  logic [31:0] divisor_q;
  logic        quot_neg_q;
  logic        rem_neg_q;
  logic        rem_sel_q;  // REM, REMU: the result is the remainder

  logic [32:0] rem_shifted;
  logic [33:0] trial;
  logic        fits;

  assign rem_shifted = {rem_q, quot_q[31]};
  assign trial = {1'b0, rem_shifted} - {2'b00, divisor_q};
  assign fits = !trial[33];

  always_ff @(posedge clk_i) begin
    if (accept) begin
      quot_q <= a_mag;
      rem_q <= '0;
      divisor_q <= b_mag;
      quot_neg_q <= (a_neg != b_neg) && (b_i != '0);
      rem_neg_q <= a_neg;
      rem_sel_q <= (op_i == DIV_REM) || (op_i == DIV_REMU);
    end else if (state_q == DivIter) begin
      quot_q <= {quot_q[30:0], fits};
      rem_q <= fits ? trial[31:0] : rem_shifted[31:0];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Result cycle
  // ------------------------------------------------------------------------------------------
  logic [31:0] quot_res;
  logic [31:0] rem_res;

  assign quot_res = quot_neg_q ? (~quot_q + 32'd1) : quot_q;
  assign rem_res = rem_neg_q ? (~rem_q + 32'd1) : rem_q;
  assign result_o = rem_sel_q ? rem_res : quot_res;
  assign busy_o = (state_q != DivIdle);
  assign done_o = (state_q == DivResult) && !kill_i;
  assign last_o = (state_q == DivResult);

  // A fitting trial difference is below the divisor: its bit 32 is always zero.
  logic unused_trial;
  assign unused_trial = trial[32];

`ifdef OD_ASSERT_ON
  // Reference count of the cycles since an accepted start (0: no operation in flight).
  localparam int unsigned DoneCycle = NumIter + 1;
  logic [5:0] ref_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_cycle_q <= '0;
    end else if (kill_i || (32'(ref_cycle_q) == DoneCycle)) begin
      ref_cycle_q <= '0;
    end else if (start_i && (ref_cycle_q == '0)) begin
      ref_cycle_q <= 6'd1;
    end else if (ref_cycle_q != '0) begin
      ref_cycle_q <= ref_cycle_q + 6'd1;
    end
  end

  a_no_start_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(start_i && busy_o)));
  a_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!done_o || busy_o));
  a_busy_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy_o == (ref_cycle_q != '0)));
  a_done_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (done_o == ((32'(ref_cycle_q) == DoneCycle) && !kill_i)));
  a_start_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!start_i || !$isunknown(
      {kill_i, op_i, a_i, b_i}
  )));
`endif

endmodule
