// od_div: iterative radix-4 divider for DIV, DIVU, REM and REMU, with replay of squashed work.
//
// start_i in cycle t (the divide's first E1 cycle, no divide attached): on an idle unit, set-up
// in t, 16 iterations of two quotient bits in t+1..t+16, result from t+17 (done_o, 18 cycles).
// The result stays in the iteration registers (state ItDone) with its tag (operation, a_i,
// b_i, captured at every start) until the next set-up or the divide's retirement (retire_i).
// kill_i detaches the divide in E1; the iteration runs on to ItDone. A start that finds a
// squashed operation (iterating, or done and not in E2 or W: take_i marks the two cycles after
// the hand-over) registers the tag compare and leaves the unit alone; in t+1 a match attaches
// the divide to that operation (result in t+1 at the earliest), a miss sets up from the E1
// operands, which E1 holds unchanged (19 cycles). A divide after a retired or delivered one
// never compares, so a divide repeated in program order always takes 18 cycles.
//
// Results follow the RISC-V M extension: divide by zero gives all ones (DIV, DIVU) and the
// dividend (REM, REMU); -2^31 / -1 gives -2^31 and remainder 0.
//
// Timing: the tag compare of the forwarded operands ends in a flop; the set-up has one carry
// chain (the operand magnitudes and 3 x divisor, in parallel); an iteration three 35-bit
// subtractions in parallel and a 4:1 select; the result one 32-bit negation.
module od_div
  import od_pkg::*;
(
  input  logic        clk_i,
  // rst_ni resets the control state asynchronously and also disables the assertions.
  /* verilator lint_off SYNCASYNCNET */
  input  logic        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // the divide in E1: start (first cycle, not attached), cancel, hand-over, retirement at W
  input  logic        start_i,
  input  logic        kill_i,
  input  logic        take_i,
  input  logic        retire_i,
  input  od_div_op_e  op_i,
  input  logic [31:0] a_i,
  input  logic [31:0] b_i,
  // status and result
  output logic        attached_o,  // the divide in E1 was accepted and has no result yet
  output logic        done_o,
  output logic        last_o,      // the result cycle (registered state only, without the kill)
  output logic [31:0] result_o
);

  localparam int unsigned NumIter = 16;
  localparam int unsigned CountW = $clog2(NumIter);
  localparam logic [CountW-1:0] LastIter = CountW'(NumIter - 1);

  typedef enum logic [1:0] {
    ItIdle,
    ItIter,
    ItDone
  } div_iter_e;

  // ------------------------------------------------------------------------------------------
  // Control: iteration state, the attached divide, the pending tag compare
  // ------------------------------------------------------------------------------------------
  div_iter_e         it_q;
  div_iter_e         it_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              attached_q;  // the divide in E1 owns the unit
  logic              cmp_q;       // its first cycle registered a tag compare (resolved now)
  logic              match_q;     // ... and the tag matched
  logic [1:0]        fly_q;       // the delivered divide is in E2 ([0]) or W ([1])

  logic accept;    // start of a divide in E1
  logic squashed;  // the unit holds a squashed operation (iterating or done)
  logic load_in;   // set-up in the divide's first cycle
  logic miss;      // t+1 after a compare that did not match: set-up now

  assign accept = start_i && !kill_i;
  assign squashed = (it_q == ItIter) || ((it_q == ItDone) && (fly_q == '0));
  assign load_in = accept && !squashed;
  assign miss = cmp_q && !match_q;

  always_comb begin
    it_d = it_q;
    unique case (it_q)
      ItIdle: it_d = ItIdle;
      ItIter: begin
        if (count_q == LastIter) begin
          it_d = ItDone;
        end
      end
      default: begin  // ItDone
        if (retire_i) begin
          it_d = ItIdle;
        end
      end
    endcase
    // A miss restarts on the E1 operands; if E1 is squashed in that cycle they are not the
    // tag's, and the unit is left idle.
    if (load_in || (miss && !kill_i)) begin
      it_d = ItIter;
    end else if (miss) begin
      it_d = ItIdle;
    end
  end

  always_comb begin
    count_d = count_q;
    if (load_in || miss) begin
      count_d = '0;
    end else if (it_q == ItIter) begin
      count_d = count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      it_q <= ItIdle;
      count_q <= '0;
      attached_q <= 1'b0;
      cmp_q <= 1'b0;
      fly_q <= '0;
    end else begin
      it_q <= it_d;
      count_q <= count_d;
      cmp_q <= accept && squashed;
      fly_q <= {fly_q[0], take_i};
      if (accept) begin
        attached_q <= 1'b1;
      end else if (done_o || kill_i) begin
        attached_q <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Tag: operation and operand values of the unit's operation, rewritten at every start (with
  // a match they do not change; with a miss they are the operation set up in t+1)
  // ------------------------------------------------------------------------------------------
  od_div_op_e  tag_op_q;
  logic [31:0] tag_a_q;
  logic [31:0] tag_b_q;
  logic        tag_equal;

  assign tag_equal = (op_i == tag_op_q) && (a_i == tag_a_q) && (b_i == tag_b_q);

  always_ff @(posedge clk_i) begin
    if (accept) begin
      tag_op_q <= op_i;
      tag_a_q <= a_i;
      tag_b_q <= b_i;
      match_q <= tag_equal;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Set-up: operand magnitudes, three times the divisor and the result signs. 3 x |b| is
  // x + 2x + c with x = b or ~b and c = 0 or 3: one carry-save step and one add, beside the
  // two negations.
  // ------------------------------------------------------------------------------------------
  logic        op_signed;
  logic        a_neg;
  logic        b_neg;
  logic [31:0] a_mag;
  logic [31:0] b_mag;
  logic [31:0] b_ones;
  logic [33:0] b_mag3;

  assign op_signed = (op_i == DIV_DIV) || (op_i == DIV_REM);
  assign a_neg = op_signed && a_i[31];
  assign b_neg = op_signed && b_i[31];
  assign a_mag = a_neg ? (~a_i + 32'd1) : a_i;
  assign b_mag = b_neg ? (~b_i + 32'd1) : b_i;
  assign b_ones = b_neg ? ~b_i : b_i;
  assign b_mag3 = {2'b00, b_ones} + {1'b0, b_ones, 1'b0} + {32'd0, b_neg, b_neg};

  // ------------------------------------------------------------------------------------------
  // Iteration: two dividend bits into the partial remainder, which is compared with 1, 2 and
  // 3 times the divisor at once; the largest multiple that fits is subtracted. quot_q holds
  // the remaining dividend bits in its upper part and the quotient digits in its lower part.
  // ------------------------------------------------------------------------------------------
  logic [31:0] quot_q;
  logic [31:0] rem_q;
  logic [31:0] div1_q;
  logic [33:0] div3_q;
  logic        quot_neg_q;
  logic        rem_neg_q;
  logic        rem_sel_q;  // REM, REMU: the result is the remainder

  logic [33:0] rem_shifted;
  logic [34:0] trial1;
  logic [34:0] trial2;
  logic [34:0] trial3;
  logic [1:0]  digit;
  logic [31:0] rem_next;

  assign rem_shifted = {rem_q, quot_q[31:30]};
  assign trial1 = {1'b0, rem_shifted} - {3'b000, div1_q};
  assign trial2 = {1'b0, rem_shifted} - {2'b00, div1_q, 1'b0};
  assign trial3 = {1'b0, rem_shifted} - {1'b0, div3_q};

  // A fitting difference is below the divisor, so it has 32 bits; with no fit the shifted
  // remainder is below the divisor too.
  always_comb begin
    if (!trial3[34]) begin
      digit = 2'd3;
      rem_next = trial3[31:0];
    end else if (!trial2[34]) begin
      digit = 2'd2;
      rem_next = trial2[31:0];
    end else if (!trial1[34]) begin
      digit = 2'd1;
      rem_next = trial1[31:0];
    end else begin
      digit = 2'd0;
      rem_next = rem_shifted[31:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_in || miss) begin
      quot_q <= a_mag;
      rem_q <= '0;
      div1_q <= b_mag;
      div3_q <= b_mag3;
      quot_neg_q <= (a_neg != b_neg) && (b_i != '0);
      rem_neg_q <= a_neg;
      rem_sel_q <= (op_i == DIV_REM) || (op_i == DIV_REMU);
    end else if (it_q == ItIter) begin
      quot_q <= {quot_q[29:0], digit};
      rem_q <= rem_next;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Result: held in the iteration registers from the first ItDone cycle
  // ------------------------------------------------------------------------------------------
  logic [31:0] quot_res;
  logic [31:0] rem_res;

  assign quot_res = quot_neg_q ? (~quot_q + 32'd1) : quot_q;
  assign rem_res = rem_neg_q ? (~rem_q + 32'd1) : rem_q;
  assign result_o = rem_sel_q ? rem_res : quot_res;
  // The attached divide takes the result of its operation; a pending miss delivers nothing.
  assign last_o = attached_q && !miss && (it_q == ItDone);
  assign done_o = last_o && !kill_i;
  assign attached_o = attached_q;

  // Bits 33 and 32 of a fitting difference are zero (it is below the divisor).
  logic unused_trial;
  assign unused_trial = ^{trial1[33:32], trial2[33:32], trial3[33:32]};

`ifdef OD_ASSERT_ON
  // Reference count of the cycles since a set-up (0: not iterating).
  localparam int unsigned DoneCycle = NumIter + 1;
  logic [4:0] ref_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_cycle_q <= '0;
    end else if (load_in || (miss && !kill_i)) begin
      ref_cycle_q <= 5'd1;
    end else if (miss || (32'(ref_cycle_q) == DoneCycle)) begin
      ref_cycle_q <= '0;
    end else if (ref_cycle_q != '0) begin
      ref_cycle_q <= ref_cycle_q + 5'd1;
    end
  end

  // A start comes only with no divide attached, never in the cycle that resolves a compare.
  a_no_start_attached :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(start_i && attached_q)));
  a_no_start_cmp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(start_i && cmp_q)));
  a_done_attached :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!done_o || attached_q));
  // The iterations end exactly 17 cycles after the set-up.
  a_done_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((ref_cycle_q == '0) || ((it_q == ItDone) == (32'(ref_cycle_q) == DoneCycle))));
  a_iter_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((it_q == ItIter) == ((ref_cycle_q != '0) && (32'(ref_cycle_q) < DoneCycle))));
  // E1 holds its operands: a miss restarts on the values the compare saw.
  a_miss_operands :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!miss || kill_i || ((op_i == tag_op_q) && (a_i == tag_a_q) && (b_i == tag_b_q))));
  // A divide leaves E1 only with its result.
  a_take_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!take_i || !attached_q || done_o));
  a_start_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!start_i || !$isunknown(
      {kill_i, op_i, a_i, b_i}
  )));
`endif

endmodule
