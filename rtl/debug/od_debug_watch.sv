// od_debug_watch: watchpoint compare of the memory pipe's E2 accesses (core clock domain).
//
// E1 -> E2: the Y address of a dual X/Y load and its dual flag are registered with the E2
// registers of pipe 0 (en: E1 advances), because E2 keeps only the X (or single) address.
// E2: each enabled watchpoint k compares the X address and, for a dual load, the Y address
// with wp_addr_i[k] on bits [31:2] outside wp_mask_i[k], for a load (rmask != 0) when
// wp_kind_i[k][0] and a store (wmask != 0) when wp_kind_i[k][1]. e2_hit_o is combinational
// from E2 registers and settings only (no E1 address, nothing into the E1 stall); od_stage_w
// registers it with the W registers and reports it when the access retires. watch_en_i (from
// od_dbg_ctrl) is low while the debugger injects an instruction. Latency: e2_hit_o in the
// access's E2 cycle.
module od_debug_watch
  import od_pkg::*;
#(
  parameter int unsigned NumWp = 2
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  // E1 of pipe 0: the Y address of a dual load and the E1-to-E2 step
  input  logic             e1_adv_i,
  input  logic             e1_dual_i,
  input  logic [31:0]      e1_addr_y_i,
  // E2 of pipe 0
  input  logic             e2_valid_i,
  input  logic [31:0]      e2_addr_i,
  input  logic [3:0]       e2_rmask_i,
  input  logic [3:0]       e2_wmask_i,
  // settings (debug unit)
  input  logic             watch_en_i,
  input  logic [31:0]      wp_addr_i [NumWp],
  input  logic [31:0]      wp_mask_i [NumWp],
  input  logic [NumWp-1:0] wp_en_i,
  input  logic [1:0]       wp_kind_i [NumWp],  // [0] loads, [1] stores
  // hits of the E2 access, one bit per watchpoint
  output logic [NumWp-1:0] e2_hit_o
);

  logic        dual_q;
  logic [31:2] addr_y_q;
  logic        e2_load;
  logic        e2_store;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dual_q <= 1'b0;
    end else if (e1_adv_i) begin
      dual_q <= e1_dual_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e1_adv_i) begin
      addr_y_q <= e1_addr_y_i[31:2];
    end
  end

  // A predicated-off or faulting access has empty masks.
  assign e2_load = e2_valid_i && watch_en_i && (e2_rmask_i != 4'h0);
  assign e2_store = e2_valid_i && watch_en_i && (e2_wmask_i != 4'h0);

  for (genvar k = 0; k < NumWp; k++) begin : gen_wp
    logic [31:2] care;
    logic        match_x;
    logic        match_y;
    assign care = ~wp_mask_i[k][31:2];
    assign match_x = ((e2_addr_i[31:2] ^ wp_addr_i[k][31:2]) & care) == '0;
    assign match_y = ((addr_y_q[31:2] ^ wp_addr_i[k][31:2]) & care) == '0;
    assign e2_hit_o[k] = wp_en_i[k] &&
                         ((wp_kind_i[k][0] && e2_load && (match_x || (dual_q && match_y))) ||
                          (wp_kind_i[k][1] && e2_store && match_x));
  end

  logic unused_mask;
  assign unused_mask = ^{wp_addr_i[0][1:0], wp_mask_i[0][1:0], e2_addr_i[1:0], e1_addr_y_i[1:0]};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  if (NumWp < 1 || NumWp > 4) begin : gen_wp_check
    $fatal(1, "od_debug_watch: NumWp must be 1..4");
  end

`ifdef OD_ASSERT_ON
  /* verilator lint_off SYNCASYNCNET */
  // An E2 access is a load or a store, never both.
  a_load_or_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(e2_load && e2_store)));
  a_hit_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(e2_hit_o)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
