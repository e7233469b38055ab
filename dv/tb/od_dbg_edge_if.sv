// od_dbg_edge_if: times at which the debug unit's crossing outputs change, against the clock
// edges of the domain that receives them (integration chapter, "Resets": the two domains may be
// reset independently; requirements: every clock or reset crossing goes through the common
// cells).
//
// ctrl_i: the request and enable outputs of od_debug toward the core (run control, register,
// memory, breakpoint, watchpoint and loop-buffer requests). They feed clk_i logic and RAMs that
// the debug reset does not reset, so each may change only at a rising clk_i edge, or while the
// core domain's reset (rst_core_ni, the synchronized one that resets those receivers) is low.
// apb_resp_i: PREADY and PSLVERR, which the debugger samples at dbg_clk_i: each may change only
// at a rising dbg_clk_i edge, in the time step of a change of the APB request (the slave's
// decode), or while the debug domain's reset is low. Each change is judged at the next falling
// edge of its domain's clock, so the order of events inside a time step does not matter. The
// violations of each side are counted (ctrl_bad, apb_bad); the first one's time, the values
// before and after it and the last clock edge before it are kept (ctrl_first_*, apb_first_*).
// A test clears the counts to judge a part of the run.
interface od_dbg_edge_if (
  input logic                     clk_i,
  input logic                     rst_core_ni,
  input logic                     dbg_clk_i,
  input logic                     rst_dbg_ni,
  // {lb_req, ebreak_halt, wp_en[3:0], bp_en[3:0], mem_we, mem_req, reg_we, reg_req, step_req,
  // resume_req, halt_req}, unused enables 0
  input logic [16:0]              ctrl_i,
  input od_bus_pkg::od_apb_req_t  apb_req_i,
  // {pready, pslverr}
  input logic [1:0]               apb_resp_i
);
  longint unsigned ctrl_bad = 0;
  time             ctrl_first_t = 0;
  time             ctrl_first_edge = 0;
  logic [16:0]     ctrl_first_from = '0;
  logic [16:0]     ctrl_first_to = '0;
  longint unsigned apb_bad = 0;
  time             apb_first_t = 0;
  time             apb_first_edge = 0;
  logic [1:0]      apb_first_from = '0;
  logic [1:0]      apb_first_to = '0;

  time             clk_rise_t = 0;
  time             dbg_rise_t = 0;
  time             core_fall_t = 0;
  time             core_rise_t = 0;
  time             dbg_fall_t = 0;
  time             dbgr_rise_t = 0;
  time             ctrl_t[$];
  logic [16:0]     ctrl_v[$];
  time             resp_t[$];
  logic [1:0]      resp_v[$];
  time             req_t[$];
  logic [16:0]     ctrl_prev = '0;
  logic [1:0]      resp_prev = '0;

  always @(posedge clk_i) clk_rise_t = $time;
  always @(posedge dbg_clk_i) dbg_rise_t = $time;
  always @(negedge rst_core_ni) core_fall_t = $time;
  always @(posedge rst_core_ni) core_rise_t = $time;
  always @(negedge rst_dbg_ni) dbg_fall_t = $time;
  always @(posedge rst_dbg_ni) dbgr_rise_t = $time;

  always @(ctrl_i) begin
    ctrl_t.push_back($time);
    ctrl_v.push_back(ctrl_i);
  end
  always @(apb_resp_i) begin
    resp_t.push_back($time);
    resp_v.push_back(apb_resp_i);
  end
  always @(apb_req_i) req_t.push_back($time);

  // A reset that fell at or before t and had not risen again before t.
  function automatic bit low_at(input time t, input time fall_t, input time rise_t);
    return fall_t <= t && fall_t != 0 && (rise_t < fall_t || rise_t >= t);
  endfunction

  always @(negedge clk_i) begin
    foreach (ctrl_t[k]) begin
      if (ctrl_t[k] != clk_rise_t && !low_at(ctrl_t[k], core_fall_t, core_rise_t)) begin
        if (ctrl_bad == 0) begin
          ctrl_first_t = ctrl_t[k];
          ctrl_first_edge = clk_rise_t;
          ctrl_first_from = ctrl_prev;
          ctrl_first_to = ctrl_v[k];
        end
        ctrl_bad++;
      end
      ctrl_prev = ctrl_v[k];
    end
    ctrl_t.delete();
    ctrl_v.delete();
  end

  always @(negedge dbg_clk_i) begin
    foreach (resp_t[k]) begin
      bit by_req;
      by_req = 1'b0;
      foreach (req_t[j]) if (req_t[j] == resp_t[k]) by_req = 1'b1;
      if (resp_t[k] != dbg_rise_t && !by_req && !low_at(resp_t[k], dbg_fall_t, dbgr_rise_t)) begin
        if (apb_bad == 0) begin
          apb_first_t = resp_t[k];
          apb_first_edge = dbg_rise_t;
          apb_first_from = resp_prev;
          apb_first_to = resp_v[k];
        end
        apb_bad++;
      end
      resp_prev = resp_v[k];
    end
    resp_t.delete();
    resp_v.delete();
    req_t.delete();
  end
endinterface
