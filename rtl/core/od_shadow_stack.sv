// od_shadow_stack: Cfg.shadow_depth frames saved on interrupt entry and restored on return.
//
// Frame 0 is the oldest; depth_o frames are held. push_i (W cycle t of an interrupt entry)
// writes the trap part of frame depth_o from push_trap_i at the end of t, and the DSP part
// from dsp_i at the end of t + 1, when the commits of cycle t are architectural and no
// instruction is in E2 or W. pop_i (interrupt return at W) removes the newest frame, which is
// top_trap_o / top_dsp_o (combinational from the registers; the caller restores from them in
// the same cycle). Software window on the oldest frame (CSR instructions at W): win_rdata_o
// is word win_sel_i (0..SH_FRAME_WORDS-1; others read 0; 0 with no frame), win_we_i writes
// it; drop_i removes the oldest frame (it has been spilled), insert_i adds a zero frame below
// the oldest (to be refilled through the window). A drop with no frame, an insert into a full
// stack and a window write with no frame do nothing. At most one of push, pop, drop, insert
// and window write per cycle, and none in the cycle of the DSP capture (asserted).
module od_shadow_stack
  import od_pkg::*;
  import od_core_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL
) (
  input  logic                                 clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                 rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // interrupt entry and return
  input  logic                                 push_i,
  input  od_sh_trap_t                          push_trap_i,
  input  od_sh_dsp_t                           dsp_i,
  input  logic                                 pop_i,
  output od_sh_trap_t                          top_trap_o,
  output od_sh_dsp_t                           top_dsp_o,
  // status
  output logic [od_shadow_ptr_w(Cfg)-1:0]      depth_o,
  output logic                                 empty_o,
  output logic                                 full_o,
  // software window on the oldest frame
  input  logic                                 drop_i,
  input  logic                                 insert_i,
  input  logic [4:0]                           win_sel_i,
  output logic [31:0]                          win_rdata_o,
  input  logic                                 win_we_i,
  input  logic [31:0]                          win_wdata_i
);

  localparam int unsigned Depth = Cfg.shadow_depth;
  localparam int unsigned PtrW = od_shadow_ptr_w(Cfg);
  localparam int unsigned IdxW = od_clog2(Depth);

  typedef logic [PtrW-1:0] ptr_t;

  // Word w of a frame, as software sees it.
  function automatic logic [31:0] frame_word(input od_sh_frame_t f, input logic [4:0] w);
    logic [31:0] v;
    v = '0;
    unique case (w)
      5'd0: v = f.trap.mepc;
      5'd1: v = f.trap.mcause;
      5'd2: v = {16'h0, f.trap.id, f.trap.level, 1'b0, {2{f.trap.mpp_m}}, f.trap.mpie};
      5'd3: v = {f.dsp.lp[0].start, 1'b0};
      5'd4: v = {f.dsp.lp[0].last, 1'b0};
      5'd5: v = f.dsp.lp[0].count;
      5'd6: v = {f.dsp.lp[1].start, 1'b0};
      5'd7: v = {f.dsp.lp[1].last, 1'b0};
      5'd8: v = f.dsp.lp[1].count;
      5'd9: v = 32'({f.dsp.lbctl, f.dsp.flags.sv, f.dsp.flags.aflags, f.dsp.flags.sflags});
      5'd10: v = f.dsp.acc[0][31:0];
      5'd11: v = 32'(f.dsp.acc[0][ACC_W-1:32]);
      5'd12: v = f.dsp.acc[1][31:0];
      5'd13: v = 32'(f.dsp.acc[1][ACC_W-1:32]);
      5'd14: v = f.dsp.acc[2][31:0];
      5'd15: v = 32'(f.dsp.acc[2][ACC_W-1:32]);
      5'd16: v = f.dsp.acc[3][31:0];
      5'd17: v = 32'(f.dsp.acc[3][ACC_W-1:32]);
      5'd18: v = {f.dsp.flags.xv, 1'b0};
      default: v = '0;
    endcase
    return v;
  endfunction

  // The frame with word w replaced by d (bits a word does not hold are dropped).
  function automatic od_sh_frame_t frame_write(input od_sh_frame_t f, input logic [4:0] w,
                                               input logic [31:0] d);
    od_sh_frame_t r;
    r = f;
    unique case (w)
      5'd0: r.trap.mepc = d;
      5'd1: r.trap.mcause = d;
      5'd2: begin
        r.trap.mpie = d[0];
        r.trap.mpp_m = (d[2:1] == 2'b11);
        r.trap.level = d[8:4];
        r.trap.id = d[15:9];
      end
      5'd3: r.dsp.lp[0].start = d[31:1];
      5'd4: r.dsp.lp[0].last = d[31:1];
      5'd5: r.dsp.lp[0].count = d;
      5'd6: r.dsp.lp[1].start = d[31:1];
      5'd7: r.dsp.lp[1].last = d[31:1];
      5'd8: r.dsp.lp[1].count = d;
      5'd9: begin
        r.dsp.flags.sflags = d[NUM_SFLAGS-1:0];
        r.dsp.flags.aflags = d[NUM_SFLAGS+BF_AFLAGS_W-1:NUM_SFLAGS];
        r.dsp.flags.sv = d[NUM_SFLAGS+BF_AFLAGS_W];
        r.dsp.lbctl = d[NUM_SFLAGS+BF_AFLAGS_W+1];
      end
      5'd10: r.dsp.acc[0][31:0] = d;
      5'd11: r.dsp.acc[0][ACC_W-1:32] = d[ACC_W-33:0];
      5'd12: r.dsp.acc[1][31:0] = d;
      5'd13: r.dsp.acc[1][ACC_W-1:32] = d[ACC_W-33:0];
      5'd14: r.dsp.acc[2][31:0] = d;
      5'd15: r.dsp.acc[2][ACC_W-1:32] = d[ACC_W-33:0];
      5'd16: r.dsp.acc[3][31:0] = d;
      5'd17: r.dsp.acc[3][ACC_W-1:32] = d[ACC_W-33:0];
      5'd18: r.dsp.flags.xv = d[31:1];
      default: ;
    endcase
    return r;
  endfunction

  // ------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------
  od_sh_frame_t frame_q [Depth];
  od_sh_frame_t frame_d [Depth];
  logic         frame_en [Depth];
  ptr_t         depth_q;
  ptr_t         depth_d;
  logic         capture_q;     // DSP part of frame cap_idx_q is captured this cycle
  logic [IdxW-1:0] cap_idx_q;
  logic         do_drop;
  logic         do_insert;
  logic         do_win_we;

  assign empty_o = (depth_q == '0);
  assign full_o = (depth_q == ptr_t'(Depth));
  assign depth_o = depth_q;

  assign do_drop = drop_i && !empty_o;
  assign do_insert = insert_i && !full_o;
  assign do_win_we = win_we_i && !empty_o;

  always_comb begin
    depth_d = depth_q;
    if (push_i && !full_o) begin
      depth_d = depth_q + ptr_t'(1);
    end else if ((pop_i || do_drop) && !empty_o) begin
      depth_d = depth_q - ptr_t'(1);
    end else if (do_insert) begin
      depth_d = depth_q + ptr_t'(1);
    end
  end

  // Next value of each frame: shifts for drop and insert, the pushed trap part, the captured
  // DSP part, a window write into frame 0.
  for (genvar i = 0; i < Depth; i++) begin : gen_frame
    always_comb begin
      frame_d[i] = frame_q[i];
      frame_en[i] = 1'b0;
      if (push_i && (depth_q == ptr_t'(i))) begin
        frame_d[i].trap = push_trap_i;
        frame_en[i] = 1'b1;
      end
      if (capture_q && (cap_idx_q == IdxW'(i))) begin
        frame_d[i].dsp = dsp_i;
        frame_en[i] = 1'b1;
      end
      if (do_drop) begin
        frame_d[i] = (i + 1 < Depth) ? frame_q[(i+1)%Depth] : '0;
        frame_en[i] = 1'b1;
      end
      if (do_insert) begin
        frame_d[i] = (i == 0) ? '0 : frame_q[(i+Depth-1)%Depth];
        frame_en[i] = 1'b1;
      end
      if (do_win_we && (i == 0)) begin
        frame_d[i] = frame_write(frame_q[i], win_sel_i, win_wdata_i);
        frame_en[i] = 1'b1;
      end
    end

    // Frames are datapath: loaded only when written.
    always_ff @(posedge clk_i) begin
      if (frame_en[i]) begin
        frame_q[i] <= frame_d[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q <= '0;
      capture_q <= 1'b0;
      cap_idx_q <= '0;
    end else begin
      depth_q <= depth_d;
      capture_q <= push_i && !full_o;
      if (push_i) begin
        cap_idx_q <= IdxW'(depth_q);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------
  od_sh_frame_t top;
  logic [IdxW-1:0] top_idx;

  assign top_idx = IdxW'(depth_q - ptr_t'(1));
  assign top = frame_q[top_idx];
  assign top_trap_o = top.trap;
  assign top_dsp_o = top.dsp;
  assign win_rdata_o = empty_o ? '0 : frame_word(frame_q[0], win_sel_i);

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if ((Depth < 1) || (Depth > 15)) begin : gen_cfg_check
    $fatal(1, "od_shadow_stack: Cfg.shadow_depth must be 1..15");
  end

`ifdef OD_ASSERT_ON
  // One operation per cycle; none while the DSP part of the last push is captured.
  a_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(
      {push_i, pop_i, drop_i, insert_i, win_we_i, capture_q}
  )));
  // The caller never pushes into a full stack nor pops an empty one.
  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(push_i && full_o)));
  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(pop_i && empty_o)));
  a_depth_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (depth_q <= ptr_t'(Depth)));
`endif

endmodule
