// od_debug_tb_core_if: core-side signals of the debug unit in the core clock domain, sized for
// the largest configuration (four breakpoints and watchpoints, 8-bit loop-buffer set and way);
// the testbench top connects the configured part. rst_n is the core reset, dbg_rst_n the
// debug reset (the core model holds halt entries while either is low or just released).
interface od_debug_tb_core_if (
  input logic clk,
  input logic rst_n,
  input logic dbg_rst_n
);
  // from the debug unit
  logic                halt_req;
  logic                resume_req;
  logic                step_req;
  logic                reg_req;
  logic                reg_we;
  logic [3:0]          reg_space;
  logic [11:0]         reg_addr;
  logic [31:0]         reg_instr;
  logic [31:0]         reg_wdata;
  od_pkg::od_tcm_req_t mem_req;
  logic [31:0]         bp_addr [4];
  logic [3:0]          bp_en;
  logic [31:0]         wp_addr [4];
  logic [3:0]          wp_en;
  logic [1:0]          wp_kind [4];
  logic [31:0]         wp_mask [4];
  logic                ebreak_halt;
  logic                halt_on_reset;
  logic                lb_req;
  logic [7:0]          lb_set;
  logic [7:0]          lb_way;
  // to the debug unit (the core model drives these)
  logic                halted;
  logic [31:0]         halted_pc;
  logic [2:0]          halt_cause;
  logic [1:0]          halt_index;
  logic [31:0]         reg_rdata;
  logic                reg_ack;
  logic                reg_err;
  od_pkg::od_tcm_rsp_t mem_rsp;
endinterface
