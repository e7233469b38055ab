// od_irq_morph: priority morphing of one interrupt source (effective priority and its counter).
//
// In a cycle with count_i high (the source waits: pending, enabled, not active), morphing on
// (men_i, period_i != 0) and none of cfg_we_i, restart_i and hold_i, the counter adds one;
// the cycle in which it would reach period_i it restarts from zero instead and the effective
// priority moves by step_i towards limit_i: raise (dir_i = 0) to at most limit_i, never down;
// lower (dir_i = 1) to at least limit_i, never up. Every level 0..15 is usable.
// Order of the other cases: cfg_we_i (a configuration write) clears the counter and loads
// cfg_prio_i; else restart_i (the handler done, not a withdrawal) clears it and returns to
// prio_i; else hold_i (acknowledged in this cycle, or active) keeps counter and priority;
// else (not waiting, or morphing off) the counter clears and the priority returns to prio_i.
// Every change shows in eff_o one cycle later, so a source counted from cycle t0 on steps
// first in eff_o at t0 + period_i and then every period_i cycles; held cycles do not count.
// Reset: eff_o = 0.
module od_irq_morph
  import od_pkg::*;
#(
  parameter int unsigned PeriodW = 16
) (
  input  logic                  clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // programmed configuration of the source
  input  logic [IRQ_PRIO_W-1:0] prio_i,      // programmed priority, 0..15
  input  logic [IRQ_PRIO_W-1:0] limit_i,     // level the morphing moves towards
  input  logic [IRQ_PRIO_W-1:0] step_i,      // levels moved per period
  input  logic                  dir_i,       // 0 raise, 1 lower
  input  logic                  men_i,       // morphing enable
  input  logic [PeriodW-1:0]    period_i,    // cycles per step, 0 = no morphing
  // configuration write in this cycle, with the new programmed priority
  input  logic                  cfg_we_i,
  input  logic [IRQ_PRIO_W-1:0] cfg_prio_i,
  // source state in this cycle
  input  logic                  count_i,     // pending, enabled and not active
  input  logic                  hold_i,      // acknowledged in this cycle, or active
  input  logic                  restart_i,   // handler done in this cycle (not withdrawn)
  // effective priority
  output logic [IRQ_PRIO_W-1:0] eff_o
);

  localparam int unsigned SumW = IRQ_PRIO_W + 1;

  logic [PeriodW-1:0]    count_q;
  logic [PeriodW-1:0]    count_d;
  logic [PeriodW-1:0]    count_inc;
  logic [IRQ_PRIO_W-1:0] eff_q;
  logic [IRQ_PRIO_W-1:0] eff_d;
  logic [IRQ_PRIO_W-1:0] eff_stepped;
  logic                  counting;
  logic                  period_done;

  // The counter runs only while every condition of the header holds.
  assign counting = count_i && !hold_i && !restart_i && !cfg_we_i && men_i && (period_i != '0);
  assign count_inc = count_q + PeriodW'(1);
  assign period_done = (count_inc == period_i);

  // One step towards the limit, clamped to it.
  always_comb begin
    logic [SumW-1:0] sum;
    logic [SumW-1:0] diff;
    sum = SumW'(eff_q) + SumW'(step_i);
    diff = SumW'(eff_q) - SumW'(step_i);
    eff_stepped = eff_q;
    if (!dir_i) begin
      if (limit_i > eff_q) begin
        eff_stepped = (sum > SumW'(limit_i)) ? limit_i : sum[IRQ_PRIO_W-1:0];
      end
    end else begin
      // diff is negative (its top bit set) when the step passes below zero
      if (limit_i < eff_q) begin
        eff_stepped = (diff[SumW-1] || (diff < SumW'(limit_i))) ? limit_i : diff[IRQ_PRIO_W-1:0];
      end
    end
  end

  always_comb begin
    count_d = '0;
    eff_d = prio_i;
    if (cfg_we_i) begin
      eff_d = cfg_prio_i;
    end else if (restart_i) begin
      eff_d = prio_i;
    end else if (hold_i) begin
      count_d = count_q;
      eff_d = eff_q;
    end else if (counting) begin
      if (period_done) begin
        eff_d = eff_stepped;
      end else begin
        count_d = count_inc;
        eff_d = eff_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      eff_q <= '0;
    end else begin
      count_q <= count_d;
      eff_q <= eff_d;
    end
  end

  assign eff_o = eff_q;

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if ((PeriodW < 1) || (PeriodW > 16)) begin : gen_param_check
    $fatal(1, "od_irq_morph: PeriodW must be 1..16");
  end

`ifdef OD_ASSERT_ON
  // The counter stays below a non-zero period; a step moves towards the limit and never past
  // it (the effective priority may start beyond the limit, and then it stays).
  a_count_below_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((period_i == '0) || (count_q < period_i) || !men_i));
  a_step_within_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!counting || !period_done ||
     (dir_i ? (eff_stepped <= eff_q) && ((eff_stepped >= limit_i) || (eff_stepped == eff_q)) :
              (eff_stepped >= eff_q) && ((eff_stepped <= limit_i) || (eff_stepped == eff_q)))));
  // A held cycle (acknowledge or active, no restart, no write) keeps counter and priority.
  logic                  held_q;
  logic [PeriodW-1:0]    count_prev_q;
  logic [IRQ_PRIO_W-1:0] eff_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      count_prev_q <= '0;
      eff_prev_q <= '0;
    end else begin
      held_q <= hold_i && !restart_i && !cfg_we_i;
      count_prev_q <= count_q;
      eff_prev_q <= eff_q;
    end
  end

  a_hold_keeps_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!held_q || ((count_q == count_prev_q) && (eff_q == eff_prev_q))));
  // Cover points of the test plan (doc/test_plan.rst, make coverage): a morphing step up and
  // down, a step held at its limit, and a morphed priority held through an entry.
  c_step_up :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (counting && period_done && !dir_i && (eff_stepped > eff_q)));
  c_step_down :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (counting && period_done && dir_i && (eff_stepped < eff_q)));
  c_at_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (counting && period_done && (eff_stepped == eff_q)));
  c_hold_morphed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (hold_i && !restart_i && !cfg_we_i && (eff_q != prio_i)));
`endif

endmodule
