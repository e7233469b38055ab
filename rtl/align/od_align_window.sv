// od_align_window: the bundle of up to two instructions in a window of four halfwords (align
// unit). Combinational, no state; the clock and reset serve the assertions only.
//
// win_*_i[w]: halfword w of the window (0 oldest), the first unconsumed halfwords of the fetch
// queue in program order: valid, bits, the fault flag of its line, the predicted-taken mark
// that ends at it (win_loop_i: the mark is a hardware-loop end), whether it is LPENDk of an
// active loop, its pc and the predicted target of its line. Slot 0 starts at halfword 0, slot 1
// right after slot 0; instr[1:0] != 3 is 16-bit, a 32-bit instruction takes the next halfword
// too. A 32-bit instruction is cut (cut set, last of its bundle, no prediction) when a mark is
// on its first halfword (one halfword long: the next belongs to the target line) or when its
// second halfword is LPENDk (two halfwords long, CUT_LOOP; not with a fault on either half,
// whose access fault comes first). instr_o[1].valid implies instr_o[0].valid; pred_target is
// zero unless pred_taken; other fields of an invalid slot are undefined. len_o[s]: halfwords
// that issuing slot s consumes (1 or 2). od_align uses one instance per issue count on the
// window of the next cycle and registers the one the issue count selects.
module od_align_window
  import od_pkg::*;
#(
  localparam int unsigned WinHw = 2 * NUM_SLOTS,
  localparam int unsigned LenW = 2
) (
  // clock and reset of the assertions only
  input  logic             clk_i,
  input  logic             rst_ni,
  // window halfwords
  input  logic [WinHw-1:0] win_valid_i,
  input  logic [15:0]      win_hw_i     [WinHw],
  input  logic [WinHw-1:0] win_fault_i,
  input  logic [WinHw-1:0] win_taken_i,
  input  logic [WinHw-1:0] win_loop_i,
  input  logic [WinHw-1:0] win_lpend_i,
  input  logic [31:1]      win_pc_i     [WinHw],
  input  logic [31:1]      win_target_i [WinHw],
  // bundle and the halfwords each slot takes
  output od_fetch_instr_t  instr_o [NUM_SLOTS],
  output logic [LenW-1:0]  len_o   [NUM_SLOTS]
);

  logic [NUM_SLOTS-1:0] slot_valid;
  logic [NUM_SLOTS-1:0] slot_is32;
  logic [NUM_SLOTS-1:0] slot_cut_mark;   // a mark falls on the first half of a 32-bit one
  logic [NUM_SLOTS-1:0] slot_cut_lpend;  // LPENDk is the second half of a 32-bit one
  logic [NUM_SLOTS-1:0] slot_cut;

  // A prediction never changes instruction bits: the bits of an instruction cut by a mark are
  // not used (the next halfword belongs to the target line). An instruction whose second
  // halfword is LPENDk is whole in the window (its second halfword's flag is needed), and the
  // back end turns it into the hardware-loop set-up exception at its pc; its mark, if any (the
  // loop end read as a 16-bit instruction at LPENDk), is not followed.
  always_comb begin
    int unsigned b;  // first window halfword of the slot
    b = 0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      slot_is32[s]      = (win_hw_i[b][1:0] == 2'b11);
      slot_cut_mark[s]  = slot_is32[s] && win_taken_i[b];
      slot_cut_lpend[s] = slot_is32[s] && !win_taken_i[b] && win_valid_i[b+1] &&
                          win_lpend_i[b+1] && !win_fault_i[b] && !win_fault_i[b+1];
      slot_cut[s]       = slot_cut_mark[s] || slot_cut_lpend[s];
      len_o[s]          = (slot_is32[s] && !slot_cut_mark[s]) ? LenW'(2) : LenW'(1);
      slot_valid[s]     = win_valid_i[b] &&
                          (!slot_is32[s] || slot_cut_mark[s] || win_valid_i[b+1]);
      if (s > 0) begin
        slot_valid[s] = slot_valid[s] && slot_valid[s-1] && !slot_cut[s-1];
      end
      instr_o[s].valid       = slot_valid[s];
      instr_o[s].pc          = {win_pc_i[b], 1'b0};
      instr_o[s].instr       = (slot_is32[s] && !slot_cut_mark[s]) ?
                               {win_hw_i[b+1], win_hw_i[b]} : {16'h0, win_hw_i[b]};
      instr_o[s].compressed  = !slot_is32[s];
      instr_o[s].fetch_fault = win_fault_i[b] ||
                               (slot_is32[s] && !slot_cut_mark[s] && win_fault_i[b+1]);
      instr_o[s].pred_taken  = !slot_cut[s] &&
                               (win_taken_i[b] || (slot_is32[s] && win_taken_i[b+1]));
      if (!slot_cut[s]) begin
        instr_o[s].cut = CUT_NONE;
      end else if (slot_cut_lpend[s] || win_loop_i[b]) begin
        instr_o[s].cut = CUT_LOOP;
      end else begin
        instr_o[s].cut = CUT_PRED;
      end
      // The target is that of the line holding the predicted instruction's last halfword.
      if (!instr_o[s].pred_taken) begin
        instr_o[s].pred_target = '0;
      end else if (win_taken_i[b]) begin
        instr_o[s].pred_target = {win_target_i[b], 1'b0};
      end else begin
        instr_o[s].pred_target = {win_target_i[b+1], 1'b0};
      end
      b = b + 32'(len_o[s]);
    end
  end

  // Window halfword 3 starts no slot: its own mark kind and pc are never read. Halfword 0 is
  // never the second halfword of a slot.
  logic unused_win;
  assign unused_win = ^{win_loop_i[WinHw-1], win_pc_i[WinHw-1], win_lpend_i[0]};

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if (NUM_SLOTS != 2) begin : gen_cfg_check
    $fatal(1, "od_align_window: the window is laid out for two slots");
  end

`ifdef OD_ASSERT_ON
  // Sampled at the clock, on the settled window of the cycle (the window's inputs settle
  // within a time step in an order the simulator chooses): slot order, and a cut instruction
  // ends its bundle.
  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!instr_o[1].valid || instr_o[0].valid));
  a_cut_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!instr_o[1].valid || (instr_o[0].cut == CUT_NONE)));
`else
  logic unused_clk;
  assign unused_clk = clk_i ^ rst_ni;
`endif

endmodule
