// od_hpm: event counters mhpmcounter3.. (Cfg.hpm_counters of them, 64 bits each), their event
// selects mhpmevent3.. and mcountinhibit (programmer's model, "Event counters").
//
// Counter K adds 1 at the end of every cycle in which event_i[mhpmeventK] is high, unless
// mcountinhibit bit K is set; selects 0 and values from HPM_NUM_EVENTS up count nothing. The
// select holds the low HpmSelW bits of the written value. mcountinhibit bits 0 and 2 are held
// here for mcycle and minstret (inhibit_cycle_o, inhibit_instret_o, registered). CSR port, at
// W: csr_hit_o flags every address of the counter range (3..31, implemented or not) and
// mcountinhibit, combinationally from csr_addr_i; csr_rdata_o returns the addressed value (0
// without a hit or for an unimplemented counter); csr_illegal_o flags a U-mode read of
// hpmcounterK(h) with mcounteren bit K clear, a U-mode access to a machine CSR of the range
// and a write to a read-only user view. A write (csr_we_i, the final value after any set or
// clear, low when the instruction traps for another reason) takes effect at the end of the
// cycle unless it is illegal; a write to either half of a counter replaces that cycle's
// increment of the counter, and counting continues from the written value. The high half
// increments beside the low half (carry from an all-ones detector): no chain above 32 bits.
module od_hpm
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL
) (
  input  logic                      clk_i,
  // rst_ni resets every register asynchronously and also disables the assertions.
  /* verilator lint_off SYNCASYNCNET */
  input  logic                      rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // CSR port (the CSR instruction in W)
  input  logic [11:0]               csr_addr_i,
  output logic                      csr_hit_o,      // address of this block, implemented or not
  output logic [31:0]               csr_rdata_o,
  input  logic                      csr_we_i,       // the instruction writes this address
  input  logic                      csr_cancel_i,   // an interrupt is taken before it: no write
  input  logic [31:0]               csr_wdata_i,    // value after the set/clear operation
  input  od_priv_e                  priv_i,
  input  logic [31:0]               mcounteren_i,
  output logic                      csr_illegal_o,
  // events of this cycle (bit e: event e occurs; bit 0 unused)
  input  logic [HPM_NUM_EVENTS-1:0] event_i,
  // mcountinhibit bits of the CSR file's counters
  output logic                      inhibit_cycle_o,    // mcountinhibit.CY: mcycle stops
  output logic                      inhibit_instret_o   // mcountinhibit.IR: minstret stops
);

  localparam int unsigned NumCnt = Cfg.hpm_counters;
  localparam int unsigned FirstCnt = 3;
  localparam int unsigned HpmSelW = $bits(od_hpm_event_e);
  localparam int unsigned InhCy = 0;
  localparam int unsigned InhIr = 2;
  // Address bits [11:5] of the 32-entry groups; the counter index is bits [4:0].
  localparam logic [6:0] GrpCntLo = CSR_MHPMCOUNTER3[11:5];
  localparam logic [6:0] GrpCntHi = CSR_MHPMCOUNTER3H[11:5];
  localparam logic [6:0] GrpUsrLo = CSR_HPMCOUNTER3[11:5];
  localparam logic [6:0] GrpUsrHi = CSR_HPMCOUNTER3H[11:5];
  localparam logic [6:0] GrpEvent = CSR_MHPMEVENT3[11:5];

  if (NumCnt > 29) begin : gen_cfg_check
    $fatal(1, "od_hpm: Cfg.hpm_counters must be 0 to 29");
  end
  if (CSR_MCOUNTINHIBIT[11:5] != GrpEvent || CSR_MCOUNTINHIBIT[4:0] != 5'd0) begin : gen_addr_check
    $fatal(1, "od_hpm: mcountinhibit must open the event-select group");
  end

  // ------------------------------------------------------------------------------------------
  // Address decoding
  // ------------------------------------------------------------------------------------------
  logic [4:0] idx;
  logic       in_range;  // index 3..31
  logic       sel_cnt_lo;
  logic       sel_cnt_hi;
  logic       sel_usr_lo;
  logic       sel_usr_hi;
  logic       sel_event;
  logic       sel_inhibit;
  logic       user_view;

  assign idx = csr_addr_i[4:0];
  assign in_range = (idx >= 5'(FirstCnt));
  assign sel_cnt_lo = (csr_addr_i[11:5] == GrpCntLo) && in_range;
  assign sel_cnt_hi = (csr_addr_i[11:5] == GrpCntHi) && in_range;
  assign sel_usr_lo = (csr_addr_i[11:5] == GrpUsrLo) && in_range;
  assign sel_usr_hi = (csr_addr_i[11:5] == GrpUsrHi) && in_range;
  assign sel_event = (csr_addr_i[11:5] == GrpEvent) && in_range;
  assign sel_inhibit = (csr_addr_i == CSR_MCOUNTINHIBIT);
  assign user_view = sel_usr_lo || sel_usr_hi;
  assign csr_hit_o = sel_cnt_lo || sel_cnt_hi || user_view || sel_event || sel_inhibit;

  // ------------------------------------------------------------------------------------------
  // Privilege checks and the write enable
  // ------------------------------------------------------------------------------------------
  logic machine_csr;
  logic write_ok;

  assign machine_csr = sel_cnt_lo || sel_cnt_hi || sel_event || sel_inhibit;
  assign csr_illegal_o = (user_view && csr_we_i) ||
                         ((priv_i == PRIV_U) && machine_csr) ||
                         ((priv_i == PRIV_U) && user_view && !mcounteren_i[idx]);
  assign write_ok = csr_we_i && !csr_illegal_o && !csr_cancel_i;

  // ------------------------------------------------------------------------------------------
  // mcountinhibit (bits 0, 2 and 3..2+NumCnt exist; the others read 0)
  // ------------------------------------------------------------------------------------------
  logic [31:0] inhibit_mask;
  logic [31:0] inhibit_q;

  always_comb begin
    inhibit_mask = '0;
    inhibit_mask[InhCy] = 1'b1;
    inhibit_mask[InhIr] = 1'b1;
    for (int unsigned k = 0; k < NumCnt; k++) begin
      inhibit_mask[FirstCnt+k] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inhibit_q <= '0;
    end else if (write_ok && sel_inhibit) begin
      inhibit_q <= csr_wdata_i & inhibit_mask;
    end
  end

  assign inhibit_cycle_o = inhibit_q[InhCy];
  assign inhibit_instret_o = inhibit_q[InhIr];

  // ------------------------------------------------------------------------------------------
  // Counters and event selects
  // ------------------------------------------------------------------------------------------
  // Events padded to every select value: values without an event read 0.
  logic [2**HpmSelW-1:0]          events;
  logic [NumCnt-1:0][HpmSelW-1:0] sel_q;
  logic [NumCnt-1:0][31:0]        cnt_lo_q;
  logic [NumCnt-1:0][31:0]        cnt_hi_q;
  logic [NumCnt-1:0]              count;  // the counter adds 1 this cycle

  assign events = {{(2 ** HpmSelW - HPM_NUM_EVENTS) {1'b0}}, event_i[HPM_NUM_EVENTS-1:1], 1'b0};

  for (genvar k = 0; k < NumCnt; k++) begin : gen_cnt
    localparam logic [4:0] Idx = 5'(FirstCnt + k);
    logic        hit;
    logic        written;  // a CSR write to either half replaces this cycle's increment
    logic        low_full;
    logic [31:0] lo_inc;
    logic [31:0] hi_inc;
    logic [31:0] lo_d;
    logic [31:0] hi_d;

    assign hit = (idx == Idx);
    assign count[k] = events[sel_q[k]] && !inhibit_q[FirstCnt+k];
    assign written = write_ok && hit && (sel_cnt_lo || sel_cnt_hi);
    assign low_full = &cnt_lo_q[k];
    assign lo_inc = cnt_lo_q[k] + 32'd1;
    assign hi_inc = cnt_hi_q[k] + 32'd1;

    always_comb begin
      lo_d = cnt_lo_q[k];
      hi_d = cnt_hi_q[k];
      if (count[k] && !written) begin
        lo_d = lo_inc;
        if (low_full) begin
          hi_d = hi_inc;
        end
      end
      if (write_ok && hit && sel_cnt_lo) begin
        lo_d = csr_wdata_i;
      end
      if (write_ok && hit && sel_cnt_hi) begin
        hi_d = csr_wdata_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sel_q[k] <= HpmSelW'(HPM_NONE);
        cnt_lo_q[k] <= '0;
        cnt_hi_q[k] <= '0;
      end else begin
        if (write_ok && hit && sel_event) begin
          sel_q[k] <= csr_wdata_i[HpmSelW-1:0];
        end
        cnt_lo_q[k] <= lo_d;
        cnt_hi_q[k] <= hi_d;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read data: the addressed register, 0 for an unimplemented index or without a hit
  // ------------------------------------------------------------------------------------------
  always_comb begin
    csr_rdata_o = '0;
    if (sel_inhibit) begin
      csr_rdata_o = inhibit_q;
    end
    for (int unsigned k = 0; k < NumCnt; k++) begin
      if (idx == 5'(FirstCnt + k)) begin
        if (sel_cnt_lo || sel_usr_lo) begin
          csr_rdata_o = cnt_lo_q[k];
        end else if (sel_cnt_hi || sel_usr_hi) begin
          csr_rdata_o = cnt_hi_q[k];
        end else if (sel_event) begin
          csr_rdata_o = 32'(sel_q[k]);
        end
      end
    end
  end

  // The event input of value 0 (no event) is never counted.
  logic unused_event;
  assign unused_event = event_i[0];

`ifdef OD_ASSERT_ON
  // At most one register group is addressed.
  a_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(
      {sel_cnt_lo, sel_cnt_hi, sel_usr_lo, sel_usr_hi, sel_event, sel_inhibit}
  )));
  // mcountinhibit holds only the bits that exist.
  a_inhibit_bits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((inhibit_q & ~inhibit_mask) == '0));
  // A read-only view never takes a write.
  a_user_view_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(user_view && write_ok)));
  a_in_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(
      {csr_we_i, event_i, priv_i}
  )));
  for (genvar k = 0; k < NumCnt; k++) begin : gen_cnt_assert
    // An inhibited counter without a write keeps its value.
    a_inhibited_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(inhibit_q[FirstCnt+k] && !(write_ok && (idx == 5'(FirstCnt + k)))) ||
       (gen_cnt[k].lo_d == cnt_lo_q[k] && gen_cnt[k].hi_d == cnt_hi_q[k])));
  end
`endif

endmodule
