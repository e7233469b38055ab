// od_handshake_cdc: crossing of one data word at a time between two clock domains.
//
// Two-phase protocol: a source handshake (src_valid_i && src_ready_o) loads the word and the
// new request toggle value (its tag) into source-domain registers and flips the request
// toggle; the destination sees the request once od_sync has brought the toggle across and
// presents the word with dst_valid_o. A destination handshake flips the acknowledge toggle,
// which od_sync brings back; src_ready_o rises when acknowledge equals request. The data
// register is stable from two dst_clk_i edges before dst_valid_o rises until the acknowledge
// returns: the data bits cross without a synchronizer (constrain that path to one destination
// period). Latency: dst_valid_o two to three dst_clk_i edges after the source handshake; the
// next source handshake two to three src_clk_i edges after the destination handshake.
// Independent resets: each side's toggle resets with its own reset and is cleared by its
// synchronous clear (src_clr_i, dst_clr_i, from od_reset_cdc), which also holds src_ready_o
// and dst_valid_o low. A source reset can withdraw a presented word before the destination's
// clear (taken at most once), and the toggle it resets is never taken for a word: a request
// counts only with the tag of the word it presents.
module od_handshake_cdc #(
  parameter type dtype = logic [31:0]
) (
  // source domain
  input  logic src_clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic src_rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic src_clr_i,    // synchronous clear of the source side
  input  logic src_valid_i,
  output logic src_ready_o,
  input  dtype src_data_i,
  // destination domain
  input  logic dst_clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic dst_rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic dst_clr_i,    // synchronous clear of the destination side
  output logic dst_valid_o,
  input  logic dst_ready_i,
  output dtype dst_data_o
);

  logic src_req_q;
  logic src_ack;
  dtype src_data_q;
  logic src_tag_q;  // request toggle value that presents src_data_q
  logic dst_req;
  logic dst_ack_q;

  // Source domain: request toggle, and the data register with its tag.
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_clr_i) begin
      src_req_q <= 1'b0;
    end else if (src_valid_i && src_ready_o) begin
      src_req_q <= ~src_req_q;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_valid_i && src_ready_o) begin
      src_data_q <= src_data_i;
      src_tag_q <= ~src_req_q;
    end
  end

  od_sync #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_sync_ack (
    .clk_i (src_clk_i),
    .rst_ni(src_rst_ni),
    .d_i   (dst_ack_q),
    .q_o   (src_ack)
  );

  assign src_ready_o = !src_clr_i && (src_req_q == src_ack);

  // Destination domain: acknowledge toggle.
  od_sync #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_sync_req (
    .clk_i (dst_clk_i),
    .rst_ni(dst_rst_ni),
    .d_i   (src_req_q),
    .q_o   (dst_req)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_ack_q <= 1'b0;
    end else if (dst_clr_i) begin
      dst_ack_q <= 1'b0;
    end else if (dst_valid_o && dst_ready_i) begin
      dst_ack_q <= ~dst_ack_q;
    end
  end

  // A toggle that a source reset returned to 0 differs from the tag of the word last loaded:
  // no word. The tag is loaded with the word and crosses as data.
  assign dst_valid_o = !dst_clr_i && (dst_req != dst_ack_q) && (src_tag_q == dst_req);
  assign dst_data_o  = src_data_q;

`ifdef OD_ASSERT_ON
  logic dst_hold_q;
  logic dst_take_q;
  logic dst_withdrawn_q;
  dtype dst_data_prev_q;

  logic src_push_q;
  logic src_ack_prev_q;

  // Previous-cycle state of each side for the checks below.
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_push_q <= 1'b0;
      src_ack_prev_q <= 1'b0;
    end else begin
      src_push_q <= src_valid_i && src_ready_o;
      src_ack_prev_q <= src_ack;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_hold_q <= 1'b0;
      dst_take_q <= 1'b0;
      dst_withdrawn_q <= 1'b0;
    end else begin
      dst_hold_q <= dst_valid_o && !dst_ready_i;
      dst_take_q <= dst_valid_o && dst_ready_i;
      dst_withdrawn_q <= dst_hold_q && !dst_valid_o && !dst_clr_i;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    dst_data_prev_q <= dst_data_o;
  end

  // A presented word stays valid and unchanged until the destination takes it, or until a
  // source reset withdraws it (the request toggle back at the acknowledge), which the
  // destination's clear follows in the next cycle.
  a_dst_valid_held :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    (!dst_hold_q || dst_valid_o || dst_clr_i || (dst_req == dst_ack_q)));
  a_dst_withdrawn_then_cleared :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) (!dst_withdrawn_q || dst_clr_i));
  a_dst_data_stable :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    (!dst_hold_q || (dst_data_o == dst_data_prev_q)));
  // The source offers no new word while the previous one is in flight: a push flips the
  // request, so src_ready_o is low in the next cycle unless the acknowledge changed in it,
  // which only a destination clear can do then (the destination cannot have taken the word).
  a_src_ready_low_after_push :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    (!src_push_q || !src_ready_o || (src_ack != src_ack_prev_q)));
  // A word is taken once: the cycle after a destination handshake presents no word (the
  // source cannot have seen the acknowledge yet, and a toggle its reset returned is no word).
  a_dst_take_once :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) (!dst_take_q || !dst_valid_o));
`endif

endmodule
