// od_reset_cdc: crossing clear of two clock domains that are reset independently.
//
// Every reset of either domain clears both domains' sides of the crossings between them
// (od_handshake_cdc src_clr_i and dst_clr_i) and lets neither restart until both are cleared
// and each side's synchronizers show the other side's cleared state. a_clr_o and b_clr_o are
// synchronous clears of their domains; a_peer_rst_o and b_peer_rst_o give the other domain's
// reset as a synchronous clear (od_reset_clear_sync). For a reset of domain a (b is the same
// the other way): b_peer_rst rises two or three b edges after a's reset falls, whatever its
// length, and sets b_held_q (b is cleared for a's reset). a_own_q, set by a's reset, ends
// a's clear once a has seen b_held_q high after its release (a_seen_q) and then low; b_held_q
// falls once b sees a_seen_q and b_peer_rst has fallen (four or five b edges after a's reset
// rises). So a's clear spans b's, and a level from before a's last reset is never taken for
// its answer: a_seen_q restarts with a's reset, and b_peer_rst holds b_held_q while b's copy
// of a_seen_q may be stale. busy_q holds a clear one cycle past its causes, whose
// synchronizers may resolve one cycle apart. Both clears end after four synchronizer
// crossings (at 400/100 and 400/70 MHz at most 7 debug cycles after the later reset rises).
module od_reset_cdc (
  // domain a
  input  logic a_clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic a_rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  output logic a_clr_o,       // clear of a's side of the crossings
  output logic a_peer_rst_o,  // b's reset, synchronous to a_clk_i
  // domain b
  input  logic b_clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic b_rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  output logic b_clr_o,
  output logic b_peer_rst_o
);

  // Domain a; b's signals mirror them.
  logic a_own_q;       // a's reset: a waits for b's clear
  logic a_seen_q;      // b_held_q seen high since a's reset
  logic a_held_q;      // a is cleared for b's reset, until b has seen it
  logic a_peer_rst;    // b's reset, synchronous to a_clk_i
  logic a_peer_held;   // b_held_q synchronized into a
  logic a_peer_seen;   // b_seen_q synchronized into a
  logic a_busy;
  logic a_busy_q;
  logic b_own_q;
  logic b_seen_q;
  logic b_held_q;
  logic b_peer_rst;
  logic b_peer_held;
  logic b_peer_seen;
  logic b_busy;
  logic b_busy_q;

  // ------------------------------------------------------------------------------------------
  // Domain a
  // ------------------------------------------------------------------------------------------
  od_reset_clear_sync u_a_peer_rst (
    .clk_i      (a_clk_i),
    .rst_ni     (a_rst_ni),
    .src_rst_ni (b_rst_ni),
    .clr_o      (a_peer_rst)
  );

  // two independent levels, each synchronized on its own
  od_sync #(
    .Width      (2),
    .ResetValue (2'b00)
  ) u_a_sync (
    .clk_i  (a_clk_i),
    .rst_ni (a_rst_ni),
    .d_i    ({b_held_q, b_seen_q}),
    .q_o    ({a_peer_held, a_peer_seen})
  );

  assign a_busy = a_own_q || a_held_q || a_peer_rst;

  always_ff @(posedge a_clk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      a_own_q <= 1'b1;
      a_seen_q <= 1'b0;
      a_held_q <= 1'b1;
      a_busy_q <= 1'b1;
    end else begin
      if (a_seen_q && !a_peer_held) begin
        a_own_q <= 1'b0;
      end
      if (a_peer_held) begin
        a_seen_q <= 1'b1;
      end
      a_held_q <= a_peer_rst || (a_held_q && !a_peer_seen);
      a_busy_q <= a_busy;
    end
  end

  assign a_clr_o = a_busy || a_busy_q;
  assign a_peer_rst_o = a_peer_rst;

  // ------------------------------------------------------------------------------------------
  // Domain b
  // ------------------------------------------------------------------------------------------
  od_reset_clear_sync u_b_peer_rst (
    .clk_i      (b_clk_i),
    .rst_ni     (b_rst_ni),
    .src_rst_ni (a_rst_ni),
    .clr_o      (b_peer_rst)
  );

  // two independent levels, each synchronized on its own
  od_sync #(
    .Width      (2),
    .ResetValue (2'b00)
  ) u_b_sync (
    .clk_i  (b_clk_i),
    .rst_ni (b_rst_ni),
    .d_i    ({a_held_q, a_seen_q}),
    .q_o    ({b_peer_held, b_peer_seen})
  );

  assign b_busy = b_own_q || b_held_q || b_peer_rst;

  always_ff @(posedge b_clk_i or negedge b_rst_ni) begin
    if (!b_rst_ni) begin
      b_own_q <= 1'b1;
      b_seen_q <= 1'b0;
      b_held_q <= 1'b1;
      b_busy_q <= 1'b1;
    end else begin
      if (b_seen_q && !b_peer_held) begin
        b_own_q <= 1'b0;
      end
      if (b_peer_held) begin
        b_seen_q <= 1'b1;
      end
      b_held_q <= b_peer_rst || (b_held_q && !b_peer_seen);
      b_busy_q <= b_busy;
    end
  end

  assign b_clr_o = b_busy || b_busy_q;
  assign b_peer_rst_o = b_peer_rst;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  logic [1:0] a_past_q;     // a_clk_i edges since a's reset, up to 2
  logic [1:0] b_past_q;
  logic [2:0] a_clr_len_q;  // cycles of a_clr_o since a's reset, up to 5
  logic [2:0] b_clr_len_q;
  logic [1:0] a_b_rst_hist_q;  // b_rst_ni sampled on a's last two edges, [0] the latest
  logic [1:0] b_a_rst_hist_q;

  always_ff @(posedge a_clk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      a_past_q <= '0;
      a_clr_len_q <= '0;
    end else begin
      if (a_past_q != 2'd2) begin
        a_past_q <= a_past_q + 1'b1;
      end
      if (a_clr_o && (a_clr_len_q != 3'd5)) begin
        a_clr_len_q <= a_clr_len_q + 1'b1;
      end
    end
  end

  always_ff @(posedge b_clk_i or negedge b_rst_ni) begin
    if (!b_rst_ni) begin
      b_past_q <= '0;
      b_clr_len_q <= '0;
    end else begin
      if (b_past_q != 2'd2) begin
        b_past_q <= b_past_q + 1'b1;
      end
      if (b_clr_o && (b_clr_len_q != 3'd5)) begin
        b_clr_len_q <= b_clr_len_q + 1'b1;
      end
    end
  end

  always_ff @(posedge a_clk_i) begin
    a_b_rst_hist_q <= {a_b_rst_hist_q[0], b_rst_ni};
  end

  always_ff @(posedge b_clk_i) begin
    b_a_rst_hist_q <= {b_a_rst_hist_q[0], a_rst_ni};
  end

  // The other domain's reset, sampled on an edge, clears this side two edges later.
  a_clear_follows_b_reset :
  assert property (@(posedge a_clk_i) disable iff (!a_rst_ni)
    ((a_past_q != 2'd2) || a_b_rst_hist_q[1] || a_clr_o));
  b_clear_follows_a_reset :
  assert property (@(posedge b_clk_i) disable iff (!b_rst_ni)
    ((b_past_q != 2'd2) || b_a_rst_hist_q[1] || b_clr_o));
  // After its own reset a side stays cleared for the round trip of its wait through two
  // synchronizers each way: at least five cycles.
  a_clear_after_reset :
  assert property (@(posedge a_clk_i) disable iff (!a_rst_ni) ((a_clr_len_q == 3'd5) || a_clr_o));
  b_clear_after_reset :
  assert property (@(posedge b_clk_i) disable iff (!b_rst_ni) ((b_clr_len_q == 3'd5) || b_clr_o));
`endif

endmodule
