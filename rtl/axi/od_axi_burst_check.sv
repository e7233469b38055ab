// od_axi_burst_check: whether the slave serves an AXI4 burst or answers it with an error.
//
// Combinational, no state. From the first beat's address bits [11:0], AxLEN, AxSIZE and
// AxBURST it flags every burst that the AMBA AXI protocol specification forbids (sections
// "Burst length", "Burst size" and "Burst type"): an INCR burst whose last transfer lies
// beyond the 4 KB page of its first (the sum of the aligned start and AxLEN x transfer size
// carries out of bit 11); a WRAP burst whose length is not 2, 4, 8 or 16 beats, or whose
// start address is not aligned to the transfer size; a FIXED burst of more than 16 beats; a
// transfer size wider than the data bus; the reserved burst type. A FIXED burst never
// crosses a page; a legal WRAP burst stays inside its wrap boundary, which lies inside one
// page. The adder is 13 bits wide and fed from the address register.
module od_axi_burst_check
  import od_pkg::*;
#(
  parameter int unsigned StrbW = AXI_STRB_W,
  localparam int unsigned LaneW = (StrbW > 1) ? $clog2(StrbW) : 1
) (
  // clock and reset, used only by the assertions (no state)
  input  logic        clk_i,
  input  logic        rst_ni,
  // first beat of the burst
  input  logic [11:0] addr_i,
  input  logic [ 7:0] len_i,
  input  logic [ 2:0] size_i,
  input  logic [ 1:0] burst_i,
  // the burst is refused: every beat answers SLVERR and nothing is read or written
  output logic        refuse_o
);

  localparam int unsigned PageW = 12;
  localparam logic [2:0] MaxSize = 3'(LaneW);
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] BurstReserved = 2'b11;

  logic [      2:0] size_eff;
  logic [PageW-1:0] size_mask;
  logic [  PageW:0] last_beat;  // aligned address of the last transfer, with the page carry
  logic             crosses_page;
  logic             wrap_len_ok;
  logic             wrap_aligned;
  logic             fixed_len_ok;
  logic             size_ok;

  if ((StrbW < 2) || ((StrbW & (StrbW - 1)) != 0) || (StrbW > 128)) begin : gen_strb_check
    $fatal(1, "od_axi_burst_check: StrbW must be a power of two from 2 to 128");
  end

  // A wider size is refused; size_eff only keeps the shifts below inside the page.
  assign size_ok = (size_i <= MaxSize);
  assign size_eff = size_ok ? size_i : MaxSize;
  assign size_mask = ~({PageW{1'b1}} << size_eff);
  assign last_beat = {1'b0, addr_i & ~size_mask} + ((PageW + 1)'(len_i) << size_eff);
  assign crosses_page = last_beat[PageW];
  assign wrap_len_ok = (len_i == 8'd1) || (len_i == 8'd3) || (len_i == 8'd7) || (len_i == 8'd15);

  assign wrap_aligned = ((addr_i & size_mask) == '0);
  assign fixed_len_ok = (len_i[7:4] == 4'd0);

  assign refuse_o = !size_ok || (burst_i == BurstReserved) ||
                    ((burst_i == BurstIncr) && crosses_page) ||
                    ((burst_i == BurstWrap) && !(wrap_len_ok && wrap_aligned)) ||
                    ((burst_i == BurstFixed) && !fixed_len_ok);

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The page check against the burst's byte count in 32 bits (start aligned to the size plus
  // (len + 1) transfers must not pass the 4 KB page), and a refused size never served.
  logic [PageW-1:0] start_aligned;
  int unsigned      page_end;

  assign start_aligned = addr_i & ~size_mask;
  assign page_end = 32'(start_aligned) + ((32'(len_i) + 32'd1) << size_eff);

  a_page_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!size_ok || (crosses_page == (page_end > 32'd4096))));
  a_size_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (size_ok || refuse_o));
`endif

endmodule
