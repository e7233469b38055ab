// od_hwloop_fetch: end-of-body detection of the hardware loops in F1 (front end).
//
// Holds a speculative copy of both loops (start, last instruction, count) that the back end
// reloads with every redirect (restore_i, registered by od_fetch: the F1 line of that cycle is
// already checked against restore_state_i). F1: when the fetch line holds the last instruction
// of an active loop at or after the first fetched halfword, the line's loop-end step is formed
// on the counts as they will be after the line in F2 (od_hwloop_pkg::od_lp_step applied to the
// loop ends of the line in address order); if a back edge results, f1_back_o makes the next
// F1 line the loop start, so the back edge costs no fetch cycle. The step is registered into
// F2 with the line; f2_accept_i (the line enters the fetch queue with its loop step) commits
// the new counts. A line whose loop step is not accepted (a redirect, a predicted-taken branch
// before the loop end, a last instruction that straddles the line) leaves the counts unchanged;
// the back end resolves such back edges itself and restores the counts with its redirect.
// f1_nopred_i (the first line after a redirect with no_pred) finds no loop end in the line.
// The length of each loop's last instruction is recorded from the line data in F2 (kept over
// a restore of the same loop): a recorded 32-bit last instruction that straddles two lines
// ends the body at offset 0 of the next line (f2_back_upper_o), so its back edge is free.
// f1_end0_o / f1_end_o: a loop end at halfword 0 / at or after the first fetched halfword of the
// F1 line. f1_lpend_o, f2_lpend_o: the halfwords of the line that are LPENDk of an active loop.
// Latency: F1 combinational (one compare per loop), F2 registered.
module od_hwloop_fetch
  import od_pkg::*;
  import od_hwloop_pkg::*;
#(
  localparam int unsigned LineOffW = $clog2(FETCH_BYTES),
  localparam int unsigned HwIdxW = $clog2(FETCH_HALFWORDS)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  // back end: loop state to load with a redirect
  input  logic                restore_i,
  input  od_lp_set_t          restore_state_i,
  // F1: the fetch line, its first fetched halfword, and the move to F2
  input  logic [31:LineOffW]  f1_line_i,
  input  logic [HwIdxW-1:0]   f1_first_i,
  input  logic                f1_nopred_i,        // no loop-end prediction for this line
  input  logic                f1_advance_i,
  output logic                f1_back_o,          // next F1 pc is f1_target_o
  output logic [31:1]         f1_target_o,
  output logic                f1_end0_o,          // a loop end at halfword 0 of the line
  output logic                f1_end_o,           // a loop end of an active loop in the line
  output logic [FETCH_HALFWORDS-1:0] f1_lpend_o,  // halfwords that are LPENDk of an active loop
  // F2: the loop step of the line in F2
  input  logic                f2_valid_i,         // F2 holds a line
  input  logic                f2_accept_i,        // the line enters the queue with its step
  output logic                f2_hit_o,           // a loop end of the line is reached
  output logic                f2_back_o,          // the line ends with a back edge
  output logic [HwIdxW-1:0]   f2_back_off_o,      // halfword of the instruction taking it
  output logic [HwIdxW-1:0]   f2_first_off_o,     // halfword of the first loop end reached
  output logic [31:1]         f2_target_o,        // loop start
  output logic                f2_active_o,        // a loop was active when the line was fetched
  output logic                f2_back_upper_o,    // ... taken by the upper half of a 32-bit
                                                  // instruction begun in the previous line
  output logic [FETCH_HALFWORDS-1:0] f2_lpend_o,  // f1_lpend_o of the line in F2
  // F2: line data for the loop-end length record
  input  logic                f2_learn_i,         // the F2 line's data is valid and allowed
  input  logic [FETCH_HALFWORDS-1:0] f2_hw32_i    // halfword starts a 32-bit instruction
);

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------
  od_lp_set_t                   spec_q;
  od_lp_set_t                   spec_d;
  od_lp_set_t                   eff;        // state after the line now in F2
  logic [NUM_HWLOOPS-1:0]       end_in;     // loop end in the F1 line, at or after the entry
  logic [HwIdxW-1:0]            end_off [NUM_HWLOOPS];
  logic                         first;      // loop whose end comes first in the line
  logic                         f1_hit;
  logic [HwIdxW-1:0]            f1_back_off;
  logic [HwIdxW-1:0]            f1_first_off;
  logic [NUM_HWLOOPS-1:0][31:0] f1_count;
  logic                         f1_active;
  logic                         f1_back_upper;
  logic [NUM_HWLOOPS-1:0]       upper;      // the loop end is the upper half of a straddler
  logic [31:LineOffW]           end_line [NUM_HWLOOPS];
  logic [NUM_HWLOOPS-1:0]       has_last;   // the F1 line holds the loop's last instruction
  logic [NUM_HWLOOPS-1:0]       lpend_in;   // ... at or after the entry, the loop active
  // loop-end length record
  logic [NUM_HWLOOPS-1:0]       rec32_q;    // the last instruction is 32-bit
  logic [NUM_HWLOOPS-1:0]       rec32_d;
  logic [31:LineOffW]           next_line_q [NUM_HWLOOPS];  // line after the last instruction's
  // F2 registers
  logic                         f2_hit_q;
  logic                         f2_back_q;
  logic [HwIdxW-1:0]            f2_back_off_q;
  logic [HwIdxW-1:0]            f2_first_off_q;
  logic [31:1]                  f2_target_q;
  logic                         f2_active_q;
  logic [NUM_HWLOOPS-1:0][31:0] f2_count_q;
  logic                         f2_back_upper_q;
  logic [NUM_HWLOOPS-1:0]       f2_has_last_q;
  logic [HwIdxW-1:0]            f2_last_off_q [NUM_HWLOOPS];
  logic [FETCH_HALFWORDS-1:0]   f2_lpend_q;

  // ------------------------------------------------------------------------------------------
  // F1: loop ends of the line. The counts are those after the F2 line's own step; when the F2
  // line's step is not accepted, the F1 line is dropped too, so its result is never used.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    eff = spec_q;
    if (restore_i) begin
      eff = restore_state_i;
    end else if (f2_valid_i && f2_hit_q) begin
      for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
        eff[i].count = f2_count_q[i];
      end
    end
  end

  // The loop end as fetch sees it: the last instruction's halfword, or offset 0 of the next
  // line for a recorded 32-bit last instruction in the last halfword of its line (not in the
  // cycle of a restore, whose state has no precomputed next line yet).
  for (genvar i = 0; i < NUM_HWLOOPS; i++) begin : gen_end
    assign upper[i]    = !restore_i && rec32_q[i] &&
                         (eff[i].last[LineOffW-1:1] == HwIdxW'(FETCH_HALFWORDS - 1));
    assign end_line[i] = upper[i] ? next_line_q[i] : eff[i].last[31:LineOffW];
    assign end_off[i]  = upper[i] ? '0 : eff[i].last[LineOffW-1:1];
    assign end_in[i]   = !f1_nopred_i && (eff[i].count != '0) && (end_line[i] == f1_line_i) &&
                         (end_off[i] >= f1_first_i);
    assign has_last[i] = (eff[i].last[31:LineOffW] == f1_line_i);
  end

  assign f1_end0_o = (end_in[0] && (end_off[0] == '0)) || (end_in[1] && (end_off[1] == '0));
  assign f1_end_o  = (end_in != '0);

  // LPENDk itself, also where fetch takes the loop end at the next line (a recorded 32-bit last
  // instruction in halfword 3): the align unit finds a 32-bit instruction whose second halfword
  // it is (the set-up exception). Not a prediction: no_pred lines carry it too, and a loop that
  // exits at this end is still active here. The counts are those after the F2 line; a loop's
  // count changes in the line only at its own end, so each end sees the activity it has then.
  for (genvar i = 0; i < NUM_HWLOOPS; i++) begin : gen_lpend
    assign lpend_in[i] = has_last[i] && (eff[i].count != '0) &&
                         (eff[i].last[LineOffW-1:1] >= f1_first_i);
  end

  always_comb begin
    f1_lpend_o = '0;
    for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
      if (lpend_in[i]) begin
        f1_lpend_o[eff[i].last[LineOffW-1:1]] = 1'b1;
      end
    end
  end

  // Address order; loop 0 first when both end on the same instruction.
  assign first = !(end_in[0] && (!end_in[1] || (end_off[0] <= end_off[1])));

  always_comb begin
    od_lp_set_t  s;
    od_lp_step_t st;
    logic        done;
    s            = eff;
    st           = '0;
    done         = 1'b0;
    f1_hit       = 1'b0;
    f1_back_o    = 1'b0;
    f1_target_o  = '0;
    f1_back_off  = '0;
    f1_back_upper = 1'b0;
    f1_first_off = end_off[first];
    for (int unsigned n = 0; n < NUM_HWLOOPS; n++) begin
      logic       i;
      od_lp_set_t one;
      i   = (n == 0) ? first : !first;
      one = s;
      if (!done && end_in[i]) begin
        // The step of the last instruction of loop i, with the other loop's end excluded so
        // that each loop end of the line is stepped at its own position.
        one[!i].count = '0;
        st = od_lp_step(one, s[i].last);
        s[i].count = st.count[i];
        f1_hit = f1_hit || st.hit;
        if (st.back) begin
          done        = 1'b1;
          f1_back_o   = 1'b1;
          f1_target_o = st.target;
          f1_back_off = end_off[i];
          f1_back_upper = upper[i];
        end
      end
    end
    for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
      f1_count[i] = s[i].count;
    end
  end

  assign f1_active = (eff[0].count != '0) || (eff[1].count != '0);

  // ------------------------------------------------------------------------------------------
  // F2 outputs and the speculative state
  // ------------------------------------------------------------------------------------------
  assign f2_hit_o       = f2_hit_q;
  assign f2_back_o      = f2_back_q;
  assign f2_back_off_o  = f2_back_off_q;
  assign f2_first_off_o = f2_first_off_q;
  assign f2_target_o    = f2_target_q;
  assign f2_active_o    = f2_active_q;
  assign f2_back_upper_o = f2_back_upper_q;
  assign f2_lpend_o      = f2_lpend_q;

  // Length record: learned from the data of a line holding the last instruction; a restore
  // keeps it only for an unchanged last instruction.
  always_comb begin
    rec32_d = rec32_q;
    for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
      if (restore_i) begin
        rec32_d[i] = rec32_q[i] && (restore_state_i[i].last == spec_q[i].last);
      end else if (f2_learn_i && f2_has_last_q[i]) begin
        rec32_d[i] = f2_hw32_i[f2_last_off_q[i]];
      end
    end
  end

  always_comb begin
    spec_d = spec_q;
    if (restore_i) begin
      spec_d = restore_state_i;
    end else if (f2_accept_i && f2_hit_q) begin
      for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
        spec_d[i].count = f2_count_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_q   <= '0;
      f2_hit_q <= 1'b0;
      rec32_q  <= '0;
    end else begin
      spec_q  <= spec_d;
      rec32_q <= rec32_d;
      if (f1_advance_i) begin
        f2_hit_q <= f1_hit;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (f1_advance_i) begin
      f2_back_q      <= f1_back_o;
      f2_back_off_q  <= f1_back_off;
      f2_first_off_q <= f1_first_off;
      f2_target_q    <= f1_target_o;
      f2_active_q    <= f1_active;
      f2_count_q     <= f1_count;
      f2_back_upper_q <= f1_back_upper;
      f2_has_last_q  <= has_last;
      f2_lpend_q     <= f1_lpend_o;
      for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
        f2_last_off_q[i] <= eff[i].last[LineOffW-1:1];
      end
    end
  end

  // The line after each loop's last instruction, computed when the loop state is loaded, so
  // that F1 compares flops only.
  always_ff @(posedge clk_i) begin
    if (restore_i) begin
      for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
        next_line_q[i] <= restore_state_i[i].last[31:LineOffW] + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // A back edge needs an active loop whose end is in the line.
  a_back_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!f1_back_o || f1_hit));
  // The instruction taking the back edge is not before the first loop end of the line.
  a_back_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!f1_back_o || (f1_back_off >= f1_first_off)));
`endif

endmodule
