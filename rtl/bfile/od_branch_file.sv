// od_branch_file: architectural branch file of the DSP extension: static flags f0..f7, the
// dynamic flags Z, N, V and the sticky saturation flag SV (DSPSTAT bit 0).
//
// Write ports: one per issue slot, both applied at the end of W in program order: where both
// slots write the same flag, the younger one (the slot other than w_older_slot_i) wins. SV
// becomes set when either slot writes V = 1 and stays set until a DSPSTAT write clears it.
// CSR port: DSPFLAGS (f [7:0], Z [8], N [9], V [10]) and DSPSTAT (SV [0]; the other bits read
// as zero and ignore writes) are written at the end of the cycle; CSR instructions issue
// alone, so a CSR write never meets a slot write (asserted). Shadow stack: flags_o holds
// {SV, V, N, Z, f7..f0}; restore_i loads it from restore_data_i at the end of the cycle and
// takes priority over every other write. Reads (sflags_o, z_o, n_o, v_o, sv_o and the CSR
// read values) are the registered state: a write is seen from the next cycle on, so the
// caller forwards flags written by instructions still in E1, E2 or W. Every flag resets to 0.
//
// Latency: one cycle from a write to the read outputs; no handshake.
module od_branch_file
  import od_pkg::*;
#(
  parameter int unsigned FlagsW = NUM_SFLAGS + 4  // saved state: f, Z, N, V, SV
) (
  input  logic                  clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // W-stage write ports, one per slot
  input  logic                  w_older_slot_i,                // slot of the older instruction
  input  logic                  w_sflag_we_i [NUM_SLOTS],      // static flag written
  input  logic [2:0]            w_sflag_idx_i [NUM_SLOTS],
  input  logic                  w_sflag_data_i [NUM_SLOTS],
  input  logic                  w_dflags_we_i [NUM_SLOTS],     // Z, N, V written
  input  logic                  w_z_i [NUM_SLOTS],
  input  logic                  w_n_i [NUM_SLOTS],
  input  logic                  w_v_i [NUM_SLOTS],
  // CSR port: writes at W, reads of the current state
  input  logic                  csr_flags_we_i,                // DSPFLAGS
  input  logic [31:0]           csr_flags_wdata_i,
  input  logic                  csr_stat_we_i,                 // DSPSTAT
  input  logic [31:0]           csr_stat_wdata_i,
  output logic [31:0]           csr_flags_rdata_o,
  output logic [31:0]           csr_stat_rdata_o,
  // architectural flags
  output logic [NUM_SFLAGS-1:0] sflags_o,
  output logic                  z_o,
  output logic                  n_o,
  output logic                  v_o,
  output logic                  sv_o,
  // shadow-stack save and restore
  output logic [FlagsW-1:0]     flags_o,
  input  logic                  restore_i,
  input  logic [FlagsW-1:0]     restore_data_i
);

  // DSPFLAGS layout.
  localparam int unsigned DSPFLAGS_Z = 8;
  localparam int unsigned DSPFLAGS_N = 9;
  localparam int unsigned DSPFLAGS_V = 10;
  localparam int unsigned DSPSTAT_SV = 0;

  if (FlagsW != NUM_SFLAGS + 4) begin : gen_flags_w_check
    $fatal(1, "od_branch_file: FlagsW must be NUM_SFLAGS + 4");
  end
  if (NUM_SFLAGS != 8) begin : gen_sflags_check
    $fatal(1, "od_branch_file: DSPFLAGS holds exactly eight static flags");
  end
  if (NUM_SLOTS != 2) begin : gen_slots_check
    $fatal(1, "od_branch_file: program order is given for two slots");
  end

  logic [NUM_SFLAGS-1:0] sflags_d;
  logic [NUM_SFLAGS-1:0] sflags_q;
  logic                  z_d;
  logic                  z_q;
  logic                  n_d;
  logic                  n_q;
  logic                  v_d;
  logic                  v_q;
  logic                  sv_d;
  logic                  sv_q;

  // Slot indices in program order.
  logic old_slot;
  logic young_slot;

  assign old_slot = w_older_slot_i;
  assign young_slot = !w_older_slot_i;

  // Static flags: CSR first, then the older slot, then the younger slot.
  always_comb begin
    sflags_d = sflags_q;
    if (csr_flags_we_i) begin
      sflags_d = csr_flags_wdata_i[NUM_SFLAGS-1:0];
    end
    if (w_sflag_we_i[old_slot]) begin
      sflags_d[w_sflag_idx_i[old_slot]] = w_sflag_data_i[old_slot];
    end
    if (w_sflag_we_i[young_slot]) begin
      sflags_d[w_sflag_idx_i[young_slot]] = w_sflag_data_i[young_slot];
    end
    if (restore_i) begin
      sflags_d = restore_data_i[NUM_SFLAGS-1:0];
    end
  end

  // Dynamic flags, in the same order.
  always_comb begin
    z_d = z_q;
    n_d = n_q;
    v_d = v_q;
    if (csr_flags_we_i) begin
      z_d = csr_flags_wdata_i[DSPFLAGS_Z];
      n_d = csr_flags_wdata_i[DSPFLAGS_N];
      v_d = csr_flags_wdata_i[DSPFLAGS_V];
    end
    if (w_dflags_we_i[old_slot]) begin
      z_d = w_z_i[old_slot];
      n_d = w_n_i[old_slot];
      v_d = w_v_i[old_slot];
    end
    if (w_dflags_we_i[young_slot]) begin
      z_d = w_z_i[young_slot];
      n_d = w_n_i[young_slot];
      v_d = w_v_i[young_slot];
    end
    if (restore_i) begin
      z_d = restore_data_i[NUM_SFLAGS];
      n_d = restore_data_i[NUM_SFLAGS+1];
      v_d = restore_data_i[NUM_SFLAGS+2];
    end
  end

  // Sticky saturation: set by any V written by a slot, written by DSPSTAT.
  always_comb begin
    sv_d = sv_q;
    if (csr_stat_we_i) begin
      sv_d = csr_stat_wdata_i[DSPSTAT_SV];
    end
    if ((w_dflags_we_i[0] && w_v_i[0]) || (w_dflags_we_i[1] && w_v_i[1])) begin
      sv_d = 1'b1;
    end
    if (restore_i) begin
      sv_d = restore_data_i[NUM_SFLAGS+3];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sflags_q <= '0;
      z_q <= 1'b0;
      n_q <= 1'b0;
      v_q <= 1'b0;
      sv_q <= 1'b0;
    end else begin
      sflags_q <= sflags_d;
      z_q <= z_d;
      n_q <= n_d;
      v_q <= v_d;
      sv_q <= sv_d;
    end
  end

  assign sflags_o = sflags_q;
  assign z_o = z_q;
  assign n_o = n_q;
  assign v_o = v_q;
  assign sv_o = sv_q;
  assign flags_o = {sv_q, v_q, n_q, z_q, sflags_q};
  assign csr_flags_rdata_o = {21'd0, v_q, n_q, z_q, sflags_q};
  assign csr_stat_rdata_o = {31'd0, sv_q};

  // DSPFLAGS bits [31:11] and DSPSTAT bits [31:1] are read-only zero.
  logic unused_csr_wdata;
  assign unused_csr_wdata = ^{csr_flags_wdata_i[31:11], csr_stat_wdata_i[31:1]};

`ifdef OD_ASSERT_ON
  logic slot_write;
  assign slot_write = w_sflag_we_i[0] || w_sflag_we_i[1] || w_dflags_we_i[0] || w_dflags_we_i[1];

  // CSR instructions issue alone: a CSR write never meets a slot write.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!((csr_flags_we_i || csr_stat_we_i) && slot_write)))
  else $error("od_branch_file: CSR write in the same cycle as a slot write");
  // A restore (return from a handler) never meets a slot write.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(restore_i && slot_write)))
  else $error("od_branch_file: restore in the same cycle as a slot write");
  logic we_known;
  assign we_known = !$isunknown(
      {
        w_older_slot_i,
        w_sflag_we_i[0],
        w_sflag_we_i[1],
        w_dflags_we_i[0],
        w_dflags_we_i[1],
        csr_flags_we_i,
        csr_stat_we_i,
        restore_i
      }
  );
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_known)
  else $error("od_branch_file: unknown write enable");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(flags_o))
  else $error("od_branch_file: unknown flag state");
`endif

endmodule
