// od_branch_file: architectural branch file of the DSP extension: static flags f0..f7, the
// dynamic flags Z, N, V of each integer register x1..x31 and of each accumulator a0..a3, and
// the sticky saturation flag SV (DSPSTAT bit 0) with DSPSTAT.RND [2:1], the default rounding
// for software (stored and read back; no instruction reads it). x0's flags: Z = 1, N = V = 0.
//
// Integer ports (x_*): the register-file write ports of W, each setting Z and N of its register
// from the value written and V from x_v_i; two never write one register in a cycle (pairing rule;
// asserted). The debugger's write (dbg_*, only while halted) sets Z, N and V = 0. Accumulator and
// static-flag ports, one per slot, in program order: where both slots write the same flag the
// younger one (the slot other than w_older_slot_i) wins. SV becomes set when any port writes V = 1
// and stays set until a DSPSTAT write clears it. CSR port: DSPFLAGS (f [7:0], {V, N, Z} of ak in
// [10+3k:8+3k]), DSPXV (V of xk in bit k) and DSPSTAT (SV [0], RND [2:1]) are written at the end
// of the cycle; CSR instructions issue alone, so a CSR write never meets a slot write (asserted).
// Shadow stack: the frame saves f, the accumulator flags (aflags_o, DSPFLAGS[19:8] layout), SV
// and V of x31..x1; restore_i loads them at the end of the cycle with priority over every other
// write (RND is not in the frame). Reads are the registered state: a write is seen from the next
// cycle on, so the caller forwards flags of instructions in E1, E2, W. Every flag resets to 0.
// Latency: one cycle from a write to the read outputs; no handshake.
module od_branch_file
  import od_pkg::*;
#(
  parameter int unsigned NumXPorts = 3  // integer register write ports of W
) (
  input  logic                  clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // integer register writes of W and of the debugger
  input  logic                  x_we_i [NumXPorts],
  input  logic [4:0]            x_waddr_i [NumXPorts],
  input  logic [31:0]           x_wdata_i [NumXPorts],
  input  logic                  x_v_i [NumXPorts],
  input  logic                  dbg_we_i,
  input  logic [4:0]            dbg_waddr_i,
  input  logic [31:0]           dbg_wdata_i,
  // accumulator and static-flag writes of W, one per slot
  input  logic                  w_older_slot_i,                // slot of the older instruction
  input  logic                  w_acc_we_i [NUM_SLOTS],
  input  logic [1:0]            w_acc_idx_i [NUM_SLOTS],
  input  logic                  w_acc_z_i [NUM_SLOTS],
  input  logic                  w_acc_n_i [NUM_SLOTS],
  input  logic                  w_acc_v_i [NUM_SLOTS],
  input  logic                  w_sflag_we_i [NUM_SLOTS],
  input  logic [2:0]            w_sflag_idx_i [NUM_SLOTS],
  input  logic                  w_sflag_data_i [NUM_SLOTS],
  input  logic                  w_lmask_we_i [NUM_SLOTS],      // lane mask f4..f7 (CMPL)
  input  logic [3:0]            w_lmask_i [NUM_SLOTS],
  // CSR port: writes at W, reads of the current state
  input  logic                  csr_flags_we_i,                // DSPFLAGS
  input  logic                  csr_xv_we_i,                   // DSPXV
  input  logic                  csr_stat_we_i,                 // DSPSTAT
  input  logic [31:0]           csr_wdata_i,
  output logic [31:0]           csr_flags_rdata_o,
  output logic [31:0]           csr_xv_rdata_o,
  output logic [31:0]           csr_stat_rdata_o,
  // architectural flags
  output logic [NUM_SFLAGS-1:0] sflags_o,
  output logic [31:0]           xz_o,                          // bit k: flag of xk
  output logic [31:0]           xn_o,
  output logic [31:0]           xv_o,
  output logic [NUM_ACC-1:0]    az_o,                          // bit k: flag of ak
  output logic [NUM_ACC-1:0]    an_o,
  output logic [NUM_ACC-1:0]    av_o,
  output logic [3*NUM_ACC-1:0]  aflags_o,                      // {V, N, Z} of ak at 3k
  output logic                  sv_o,
  // shadow-stack restore
  input  logic                  restore_i,
  input  logic [NUM_SFLAGS-1:0] restore_sflags_i,
  input  logic [3*NUM_ACC-1:0]  restore_aflags_i,
  input  logic                  restore_sv_i,
  input  logic [31:1]           restore_xv_i
);

  localparam int unsigned BF_AFLAGS_W = 3 * NUM_ACC;

  // DSPFLAGS layout: static flags, then {V, N, Z} per accumulator.
  localparam int unsigned DSPFLAGS_ACC = NUM_SFLAGS;
  localparam int unsigned DSPSTAT_SV = 0;
  localparam int unsigned DSPSTAT_RND = 1;  // RND [2:1]
  localparam int unsigned RND_W = 2;

  if (NUM_SFLAGS != 8) begin : gen_sflags_check
    $fatal(1, "od_branch_file: DSPFLAGS holds exactly eight static flags");
  end
  if (DSPFLAGS_ACC + BF_AFLAGS_W > 32) begin : gen_aflags_check
    $fatal(1, "od_branch_file: the accumulator flags do not fit DSPFLAGS");
  end
  if (NUM_SLOTS != 2) begin : gen_slots_check
    $fatal(1, "od_branch_file: program order is given for two slots");
  end
  if (NumXPorts < 1) begin : gen_ports_check
    $fatal(1, "od_branch_file: NumXPorts must be at least 1");
  end

  logic [NUM_SFLAGS-1:0] sflags_d;
  logic [NUM_SFLAGS-1:0] sflags_q;
  logic [31:1]           xz_d;
  logic [31:1]           xz_q;
  logic [31:1]           xn_d;
  logic [31:1]           xn_q;
  logic [31:1]           xv_d;
  logic [31:1]           xv_q;
  logic [NUM_ACC-1:0]    az_d;
  logic [NUM_ACC-1:0]    az_q;
  logic [NUM_ACC-1:0]    an_d;
  logic [NUM_ACC-1:0]    an_q;
  logic [NUM_ACC-1:0]    av_d;
  logic [NUM_ACC-1:0]    av_q;
  logic                  sv_d;
  logic                  sv_q;
  logic [RND_W-1:0]      rnd_q;          // DSPSTAT.RND

  // Slot indices in program order.
  logic old_slot;
  logic young_slot;

  assign old_slot = w_older_slot_i;
  assign young_slot = !w_older_slot_i;

  // Static flags: CSR first, then the older slot, then the younger slot.
  always_comb begin
    sflags_d = sflags_q;
    if (csr_flags_we_i) begin
      sflags_d = csr_wdata_i[NUM_SFLAGS-1:0];
    end
    if (w_sflag_we_i[old_slot]) begin
      sflags_d[w_sflag_idx_i[old_slot]] = w_sflag_data_i[old_slot];
    end
    if (w_lmask_we_i[old_slot]) begin
      sflags_d[7:4] = w_lmask_i[old_slot];
    end
    if (w_sflag_we_i[young_slot]) begin
      sflags_d[w_sflag_idx_i[young_slot]] = w_sflag_data_i[young_slot];
    end
    if (w_lmask_we_i[young_slot]) begin
      sflags_d[7:4] = w_lmask_i[young_slot];
    end
    if (restore_i) begin
      sflags_d = restore_sflags_i;
    end
  end

  // Integer register flags: Z and N from the value written, V from the port.
  always_comb begin
    xz_d = xz_q;
    xn_d = xn_q;
    xv_d = xv_q;
    if (csr_xv_we_i) begin
      xv_d = csr_wdata_i[31:1];
    end
    for (int unsigned q = 0; q < NumXPorts; q++) begin
      if (x_we_i[q] && (x_waddr_i[q] != 5'd0)) begin
        xz_d[x_waddr_i[q]] = (x_wdata_i[q] == '0);
        xn_d[x_waddr_i[q]] = x_wdata_i[q][31];
        xv_d[x_waddr_i[q]] = x_v_i[q];
      end
    end
    if (dbg_we_i && (dbg_waddr_i != 5'd0)) begin
      xz_d[dbg_waddr_i] = (dbg_wdata_i == '0);
      xn_d[dbg_waddr_i] = dbg_wdata_i[31];
      xv_d[dbg_waddr_i] = 1'b0;
    end
    if (restore_i) begin
      xv_d = restore_xv_i;
    end
  end

  // Accumulator flags: CSR, then the older slot, then the younger slot.
  always_comb begin
    az_d = az_q;
    an_d = an_q;
    av_d = av_q;
    if (csr_flags_we_i) begin
      for (int unsigned k = 0; k < NUM_ACC; k++) begin
        az_d[k] = csr_wdata_i[DSPFLAGS_ACC+3*k];
        an_d[k] = csr_wdata_i[DSPFLAGS_ACC+3*k+1];
        av_d[k] = csr_wdata_i[DSPFLAGS_ACC+3*k+2];
      end
    end
    if (w_acc_we_i[old_slot]) begin
      az_d[w_acc_idx_i[old_slot]] = w_acc_z_i[old_slot];
      an_d[w_acc_idx_i[old_slot]] = w_acc_n_i[old_slot];
      av_d[w_acc_idx_i[old_slot]] = w_acc_v_i[old_slot];
    end
    if (w_acc_we_i[young_slot]) begin
      az_d[w_acc_idx_i[young_slot]] = w_acc_z_i[young_slot];
      an_d[w_acc_idx_i[young_slot]] = w_acc_n_i[young_slot];
      av_d[w_acc_idx_i[young_slot]] = w_acc_v_i[young_slot];
    end
    if (restore_i) begin
      for (int unsigned k = 0; k < NUM_ACC; k++) begin
        az_d[k] = restore_aflags_i[3*k];
        an_d[k] = restore_aflags_i[3*k+1];
        av_d[k] = restore_aflags_i[3*k+2];
      end
    end
  end

  // Sticky saturation: set by any V written by a port, written by DSPSTAT.
  logic any_v;

  always_comb begin
    any_v = 1'b0;
    for (int unsigned q = 0; q < NumXPorts; q++) begin
      any_v |= x_we_i[q] && (x_waddr_i[q] != 5'd0) && x_v_i[q];
    end
    for (int unsigned p = 0; p < NUM_SLOTS; p++) begin
      any_v |= w_acc_we_i[p] && w_acc_v_i[p];
    end
  end

  always_comb begin
    sv_d = sv_q;
    if (csr_stat_we_i) begin
      sv_d = csr_wdata_i[DSPSTAT_SV];
    end
    if (any_v) begin
      sv_d = 1'b1;
    end
    if (restore_i) begin
      sv_d = restore_sv_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sflags_q <= '0;
      xz_q <= '0;
      xn_q <= '0;
      xv_q <= '0;
      az_q <= '0;
      an_q <= '0;
      av_q <= '0;
      sv_q <= 1'b0;
    end else begin
      sflags_q <= sflags_d;
      xz_q <= xz_d;
      xn_q <= xn_d;
      xv_q <= xv_d;
      az_q <= az_d;
      an_q <= an_d;
      av_q <= av_d;
      sv_q <= sv_d;
    end
  end

  // DSPSTAT.RND: written by a DSPSTAT write only; every value, 11 included, reads back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rnd_q <= '0;
    end else if (csr_stat_we_i) begin
      rnd_q <= csr_wdata_i[DSPSTAT_RND+:RND_W];
    end
  end

  // Accumulator flags in the DSPFLAGS and frame layout.
  logic [BF_AFLAGS_W-1:0] aflags;

  for (genvar k = 0; k < NUM_ACC; k++) begin : gen_aflags
    assign aflags[3*k+2:3*k] = {av_q[k], an_q[k], az_q[k]};
  end

  assign sflags_o = sflags_q;
  assign xz_o = {xz_q, 1'b1};
  assign xn_o = {xn_q, 1'b0};
  assign xv_o = {xv_q, 1'b0};
  assign az_o = az_q;
  assign an_o = an_q;
  assign av_o = av_q;
  assign aflags_o = aflags;
  assign sv_o = sv_q;
  assign csr_flags_rdata_o = 32'({aflags, sflags_q});
  assign csr_xv_rdata_o = {xv_q, 1'b0};
  assign csr_stat_rdata_o = 32'({rnd_q, sv_q});

  // The unused DSPFLAGS and DSPSTAT bits read as zero and ignore writes.
  logic unused_csr_wdata;
  assign unused_csr_wdata = ^{csr_wdata_i[31:DSPFLAGS_ACC+BF_AFLAGS_W], csr_wdata_i[0]};

`ifdef OD_ASSERT_ON
  logic slot_write;
  logic x_write;

  always_comb begin
    x_write = 1'b0;
    for (int unsigned q = 0; q < NumXPorts; q++) begin
      x_write |= x_we_i[q];
    end
  end
  assign slot_write = w_sflag_we_i[0] || w_sflag_we_i[1] || w_acc_we_i[0] || w_acc_we_i[1] ||
                      w_lmask_we_i[0] || w_lmask_we_i[1] || x_write;

  // CSR instructions issue alone: a CSR write never meets a slot write (a CSR instruction's
  // own rd write comes with it).
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!((csr_flags_we_i || csr_xv_we_i || csr_stat_we_i) &&
                      (w_sflag_we_i[0] || w_sflag_we_i[1] || w_acc_we_i[0] || w_acc_we_i[1]))))
  else $error("od_branch_file: CSR write in the same cycle as a slot write");
  // A restore (return from a handler) never meets a slot write.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(restore_i && slot_write)))
  else $error("od_branch_file: restore in the same cycle as a slot write");
  // Two ports never write one integer register in a cycle.
  for (genvar a = 0; a < NumXPorts; a++) begin : gen_x_distinct
    for (genvar b = a + 1; b < NumXPorts; b++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (!(x_we_i[a] && x_we_i[b] && (x_waddr_i[a] == x_waddr_i[b]) &&
                          (x_waddr_i[a] != 5'd0))))
      else $error("od_branch_file: two writes of one integer register");
    end
  end
  // The two slots never write one accumulator in a cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(w_acc_we_i[0] && w_acc_we_i[1] && (w_acc_idx_i[0] == w_acc_idx_i[1]))))
  else $error("od_branch_file: two writes of one accumulator");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(
      {w_older_slot_i, slot_write, csr_flags_we_i, csr_xv_we_i, csr_stat_we_i, restore_i}
  )))
  else $error("od_branch_file: unknown write enable");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {sflags_q, xz_q, xn_q, xv_q, aflags, sv_q}
  ))
  else $error("od_branch_file: unknown flag state");
`endif

endmodule
