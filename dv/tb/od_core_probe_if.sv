// od_core_probe_if: design signals the scoreboard takes only the cycle from: the synchronized
// interrupt inputs at the controller (the specification's c0 reference), the trap unit's entry
// at W (entry, tail-chain or shadow-stack overflow), the debug halt and the read requests on
// the controller's register port; for the corner-case checks, the branch resolutions that
// mispredicted and the loop buffer's line writes; the bus interface unit's failed-write pulse
// and its address (the bus-error source's input); the instructions presented to decode (D),
// for the interrupt timing measured at the pins; for the functional coverage, the branch
// resolutions, the store-buffer occupancy, the loop-buffer lookups and the AXI address
// handshakes of both ports. The reference model decides what each event must be.
// The clocking block samples just before the rising edge of clk_i: the values of the cycle
// that edge ends.
interface od_core_probe_if (
  input logic clk_i,
  input logic rst_ni
);
  logic [63:0] irq_sync;
  logic        entry;
  logic        halted;
  logic        serial_wait;
  logic        rd_req;
  logic [31:0] rd_addr;
  logic        mispredict;
  logic [31:0] mispredict_pc;
  logic        lb_fill;
  logic        bus_err;
  logic [31:0] bus_err_addr;
  logic [1:0]  d_valid;
  logic [31:0] d_pc0;
  logic [31:0] d_pc1;
  logic        bp_valid;
  logic        bp_taken;
  logic        bp_ret;
  logic [2:0]  sb_count;
  logic        lb_lookup;
  logic        lb_hit;
  logic        lb_lock;
  logic        mst_ar;
  logic        mst_aw;
  logic        slv_aw;
  logic        slv_ar;
  logic [1:0]  slv_burst;
  logic [7:0]  slv_len;
  logic        slv_err;

  clocking cb @(posedge clk_i);
    default input #1step;
    input irq_sync;
    input entry;
    input halted;
    input serial_wait;
    input rd_req;
    input rd_addr;
    input mispredict;
    input mispredict_pc;
    input lb_fill;
    input bus_err;
    input bus_err_addr;
    input d_valid;
    input d_pc0;
    input d_pc1;
    input bp_valid;
    input bp_taken;
    input bp_ret;
    input sb_count;
    input lb_lookup;
    input lb_hit;
    input lb_lock;
    input mst_ar;
    input mst_aw;
    input slv_aw;
    input slv_ar;
    input slv_burst;
    input slv_len;
    input slv_err;
  endclocking
endinterface
