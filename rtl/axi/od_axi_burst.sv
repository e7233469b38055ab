// od_axi_burst: address of the next beat of an AXI4 burst and the byte lanes of this beat.
//
// Combinational, no state. From the current beat address, AxSIZE, AxBURST and AxLEN it gives
// the address of the next beat (AMBA AXI protocol specification, section "Burst address"):
// FIXED repeats the address, INCR steps from the aligned address by the transfer size, WRAP
// steps likewise inside the wrap boundary of (AxLEN + 1) x transfer size bytes. The slave
// refuses the bursts the protocol forbids (od_axi_burst_check), so the address of a refused
// burst is never used: the reserved type steps as INCR, only address bits [11:0] change, and
// an AxSIZE above the data-bus width (refused) is taken as the full width. lanes_o marks
// the byte lanes of the data bus that this beat transfers, from the beat address up to the
// end of its aligned transfer (an unaligned first beat transfers fewer bytes).
module od_axi_burst
  import od_pkg::*;
#(
  parameter int unsigned StrbW = AXI_STRB_W,
  localparam int unsigned LaneW = (StrbW > 1) ? $clog2(StrbW) : 1
) (
  // clock and reset, used only by the assertions (no state)
  input  logic             clk_i,
  input  logic             rst_ni,
  // current beat
  input  logic [31:0]      addr_i,
  input  logic [ 7:0]      len_i,
  input  logic [ 2:0]      size_i,
  input  logic [ 1:0]      burst_i,
  // next beat address and this beat's byte lanes
  output logic [31:0]      next_addr_o,
  output logic [StrbW-1:0] lanes_o
);

  localparam int unsigned PageW = 12;  // a burst stays inside one 4 KB page
  localparam logic [2:0] MaxSize = 3'(LaneW);
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstWrap = 2'b10;

  logic [      2:0] size_eff;
  logic [PageW-1:0] size_mask;  // transfer size in bytes minus one
  logic [PageW-1:0] size_bytes;
  logic [PageW-1:0] wrap_mask;  // wrap boundary size in bytes minus one
  logic [PageW-1:0] aligned;
  logic [PageW-1:0] incr;
  logic [PageW-1:0] wrapped;
  logic [LaneW-1:0] lane_lo;
  logic [LaneW-1:0] lane_hi;

  if ((StrbW < 2) || ((StrbW & (StrbW - 1)) != 0) || (StrbW > 128)) begin : gen_strb_check
    $fatal(1, "od_axi_burst: StrbW must be a power of two from 2 to 128");
  end

  assign size_eff = (size_i > MaxSize) ? MaxSize : size_i;
  assign size_mask = ~({PageW{1'b1}} << size_eff);
  assign size_bytes = size_mask + 1'b1;

  // (len + 1) << size, minus one; len + 1 is a power of two for a legal WRAP burst, so the
  // sum is the OR of the shifted length and the size mask.
  assign wrap_mask = (PageW'(len_i) << size_eff) | size_mask;

  assign aligned = addr_i[PageW-1:0] & ~size_mask;
  assign incr = aligned + size_bytes;
  assign wrapped = (addr_i[PageW-1:0] & ~wrap_mask) | (incr & wrap_mask);

  always_comb begin
    next_addr_o = addr_i;
    if (burst_i == BurstWrap) begin
      next_addr_o[PageW-1:0] = wrapped;
    end else if (burst_i != BurstFixed) begin
      next_addr_o[PageW-1:0] = incr;
    end
  end

  // Lanes from the beat address to the last byte of its aligned transfer.
  assign lane_lo = addr_i[LaneW-1:0];
  assign lane_hi = addr_i[LaneW-1:0] | size_mask[LaneW-1:0];

  always_comb begin
    for (int unsigned i = 0; i < StrbW; i++) begin
      lanes_o[i] = (LaneW'(i) >= lane_lo) && (LaneW'(i) <= lane_hi);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // A beat transfers at least one lane; the next beat of a burst stays in the 4 KB page (only
  // bits [11:0] change), and a WRAP burst's next beat stays in its wrap block.
  a_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lanes_o != '0));
  a_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (next_addr_o[31:PageW] == addr_i[31:PageW]));
  a_wrap_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((burst_i != BurstWrap) ||
     ((next_addr_o[PageW-1:0] & ~wrap_mask) == (addr_i[PageW-1:0] & ~wrap_mask))));
`endif

endmodule
