// od_trace_encoder: instruction trace encoder, two retirements per cycle at full rate.
//
// Stage 1 registers both retirement channels (rvfi_i[0] the older) with pc + length and the
// LP.SETUP loop end formed before the register. Stage 2 classifies the two instructions in
// program order: conditional branch, hardware-loop step of the loop model, uninferable
// discontinuity, trap, interrupt entry, qualification, the first traced instruction (begin),
// the lost state and the sync period (trace page, "Packets", "Loop rule", "Overflow"). Stage
// 3 holds the youngest classified instruction until the next one is known and decides the
// packet of each instruction whose successor is known (at most two a cycle), with the branch
// map, into the descriptor FIFO. A cycle whose descriptors do not fit in the FIFO's free
// entries (a registered count) drops them and enters the lost state. No output reaches the
// core: the unit never stalls it. Latency: a descriptor is written 2 cycles after its
// instruction's successor is on rvfi_i; the FIFO adds one cycle to the packer.
// Handshake: desc_valid_o/desc_ready_i (valid holds until ready).
module od_trace_encoder
  import od_pkg::*;
  import od_trace_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // retirement interface of the core
  input  od_rvfi_t              rvfi_i     [NUM_SLOTS],
  // control (od_trace_regs)
  input  logic                  run_i,        // enabled and started, not stopped
  input  od_trace_ctrl_t        ctrl_i,
  input  logic [31:0]           addr_lo_i,
  input  logic [31:0]           addr_hi_i,
  input  logic [15:0]           sync_period_i,
  input  logic [31:0]           tstamp_i,     // cycle counter
  // status
  output logic                  lost_o,       // one cycle per overflow event
  output logic                  active_o,     // last classified instruction qualified
  output logic                  qual_open_o,  // a qualified instruction's packet to come
  // descriptors to the packer
  output logic                  desc_valid_o,
  input  logic                  desc_ready_i,
  output od_trace_desc_t        desc_o
);

  // ------------------------------------------------------------------------------------------
  // Stage 1: input register
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic        valid;
    logic [31:0] insn;
    logic        trap;
    logic        intr;
    logic [31:0] intr_cause;
    logic [1:0]  mode;
    logic [31:0] pc;
    logic [31:0] pc_wdata;
    logic [31:0] pc_seq;   // pc + length
    logic [31:0] lp_end;   // pc + 2n of an LP.SETUP
  } in_t;

  in_t  in_d       [NUM_SLOTS];
  in_t  in_data_q  [NUM_SLOTS];  // datapath, loaded with every valid retirement
  logic in_valid_q [NUM_SLOTS];
  in_t  in_q       [NUM_SLOTS];

  always_comb begin : in_form
    for (int s = 0; s < NUM_SLOTS; s++) begin
      in_d[s].valid = rvfi_i[s].valid;
      in_d[s].insn = rvfi_i[s].insn;
      in_d[s].trap = rvfi_i[s].trap;
      in_d[s].intr = rvfi_i[s].intr;
      in_d[s].intr_cause = rvfi_i[s].intr_cause;
      in_d[s].mode = rvfi_i[s].mode;
      in_d[s].pc = rvfi_i[s].pc_rdata;
      in_d[s].pc_wdata = rvfi_i[s].pc_wdata;
      in_d[s].pc_seq = rvfi_i[s].pc_rdata + ((rvfi_i[s].insn[1:0] == 2'b11) ? 32'd4 : 32'd2);
      in_d[s].lp_end = rvfi_i[s].pc_rdata + {23'b0, rvfi_i[s].insn[27:20], 1'b0};
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : gen_in_reg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_valid_q[s] <= 1'b0;
      end else begin
        in_valid_q[s] <= in_d[s].valid;
      end
    end
    always_ff @(posedge clk_i) begin
      if (in_d[s].valid) begin
        in_data_q[s] <= in_d[s];
      end
    end
    always_comb begin
      in_q[s] = in_data_q[s];
      in_q[s].valid = in_valid_q[s];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 2: classification, in program order over both channels
  // ------------------------------------------------------------------------------------------
  // Instruction classes from the encoding; each function reads only its opcode fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_cbr(input logic [31:0] i);
    if (i[1:0] == 2'b11) return i[6:0] == OPC_BRANCH;
    return (i[1:0] == 2'b01) && (i[15:14] == 2'b11);  // C.BEQZ, C.BNEZ
  endfunction

  function automatic logic is_jal(input logic [31:0] i);
    if (i[1:0] == 2'b11) return i[6:0] == OPC_JAL;
    return (i[1:0] == 2'b01) && (i[14:13] == 2'b01);  // C.JAL (001), C.J (101)
  endfunction

  function automatic logic is_updiscon(input logic [31:0] i);
    if (i[1:0] == 2'b11) return (i[6:0] == OPC_JALR) || (i == 32'h3020_0073);  // JALR, MRET
    // C.JR, C.JALR: quadrant 2, funct3 100, rs1 != 0, rs2 = 0
    return (i[1:0] == 2'b10) && (i[15:13] == 3'b100) && (i[11:7] != 5'd0) && (i[6:2] == 5'd0);
  endfunction

  // LP.SETUP that executes (pred = 0) with a body of more than one instruction (n != 2):
  // custom-3, funct3 110. A one-instruction body would be a branch to itself, which a
  // decoder takes for the end of the trace; such a loop is not modelled.
  function automatic logic is_lpsetup(input logic [31:0] i);
    return (i[6:0] == OPC_CUSTOM3) && (i[14:12] == 3'b110) && (i[31:28] == 4'd0) &&
           (i[27:20] != 8'd2);
  endfunction

  // loop model (mirrored by the decoder)
  logic [NUM_HWLOOPS-1:0] lp_act_q;
  logic [31:0]            lp_start_q [NUM_HWLOOPS];
  logic [31:0]            lp_end_q   [NUM_HWLOOPS];
  logic [NUM_HWLOOPS-1:0] lp_act_d;
  logic [31:0]            lp_start_d [NUM_HWLOOPS];
  logic [31:0]            lp_end_d   [NUM_HWLOOPS];
  logic [NUM_HWLOOPS-1:0] lp_wr;      // start and end written (an LP.SETUP retired)

  // classification state: previous instruction qualified (traced), its mismatch, lost state
  logic           prev_qual_q;
  logic           prev_mis_q;
  logic [31:0]    prev_pc_q;      // pc of the previous instruction (datapath)
  logic [31:0]    prev_pc_d;
  logic           lost1_q;        // stage 2's view of the lost state, set after stage 3's event
  logic           sync_req_q;     // sync period expired, start packet at the next candidate
  logic           prev_qual_d;
  logic           prev_mis_d;
  logic           lost1_d;
  logic           sync_ack;
  logic           lost_ev;        // stage 3: descriptors dropped this cycle
  logic [3:0]     desc_free_q;    // free descriptor FIFO entries, registered

  od_trace_rec_t  cls_d       [NUM_SLOTS];
  od_trace_rec_t  cls_data_q  [NUM_SLOTS];  // datapath, loaded with every valid record
  logic           cls_valid_q [NUM_SLOTS];
  od_trace_rec_t  cls_q       [NUM_SLOTS];

  // Qualification of one instruction: run state, privilege and address filters.
  function automatic logic qual_of(input logic run, input od_trace_ctrl_t c, input logic [1:0] m,
                                   input logic [31:0] pc, input logic [31:0] lo,
                                   input logic [31:0] hi);
    logic priv_ok;
    logic addr_ok;
    priv_ok = (!c.priv_u && !c.priv_m) || (c.priv_m && (m == 2'b11)) ||
              (c.priv_u && (m == 2'b00));
    addr_ok = !c.filt_addr || ((pc >= lo) && (pc < hi));
    return run && priv_ok && addr_ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin : classify
    logic resume;
    logic step;
    logic k;
    logic ctrl_flow;
    resume = 1'b0;
    step = 1'b0;
    k = 1'b0;
    ctrl_flow = 1'b0;
    lp_act_d = lp_act_q;
    lp_start_d = lp_start_q;
    lp_end_d = lp_end_q;
    lp_wr = '0;
    prev_qual_d = prev_qual_q;
    prev_mis_d = prev_mis_q;
    prev_pc_d = prev_pc_q;
    lost1_d = lost1_q;
    sync_ack = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      cls_d[s] = '0;
      cls_d[s].valid = in_q[s].valid;
      cls_d[s].pc = in_q[s].pc;
      cls_d[s].priv = in_q[s].mode;
      cls_d[s].trap = in_q[s].trap;
      cls_d[s].intr = in_q[s].intr;
      cls_d[s].irq = in_q[s].intr && in_q[s].intr_cause[31];
      cls_d[s].ecause = cls_d[s].irq ? in_q[s].intr_cause[6:0] : 7'd0;
      cls_d[s].tstamp = tstamp_i;
      if (in_q[s].valid) begin
        cls_d[s].qual = qual_of(run_i, ctrl_i, in_q[s].mode, in_q[s].pc, addr_lo_i, addr_hi_i);
        // resume after an overflow once the FIFO has room for two cycles' descriptors
        resume = lost1_d && (desc_free_q >= 4'd4) && cls_d[s].qual;
        cls_d[s].drop = lost1_d && !resume;
        cls_d[s].lost_rsm = resume;
        cls_d[s].begin_tr = cls_d[s].qual && (!prev_qual_d || prev_mis_d || resume);
        if (resume) lost1_d = 1'b0;
        // the decoder knows no loop at a begin or in an interrupt handler
        if (cls_d[s].begin_tr || cls_d[s].irq) lp_act_d = '0;
        // after a mismatch the decoder learns the discontinuity as loop 0: end at the
        // mismatched instruction, start at this one (the trace page's loop rule); never a
        // loop of one instruction, which would be a branch to itself
        cls_d[s].learn = cls_d[s].begin_tr && prev_mis_d && prev_qual_d && !resume &&
                         (in_q[s].pc != prev_pc_d);
        if (cls_d[s].learn) begin
          lp_act_d[0] = 1'b1;
          lp_wr[0] = 1'b1;
          lp_start_d[0] = in_q[s].pc;
          lp_end_d[0] = prev_pc_d;
        end
        // hardware-loop step of the model: loop 0 first, non-control instructions only
        ctrl_flow = is_cbr(in_q[s].insn) || is_jal(in_q[s].insn) || is_updiscon(in_q[s].insn);
        step = 1'b0;
        k = 1'b0;
        if (!in_q[s].trap && !ctrl_flow) begin
          if (lp_act_d[0] && (in_q[s].pc == lp_end_d[0])) begin
            step = 1'b1;
          end else if (lp_act_d[1] && (in_q[s].pc == lp_end_d[1])) begin
            step = 1'b1;
            k = 1'b1;
          end
        end
        cls_d[s].updiscon = !in_q[s].trap && is_updiscon(in_q[s].insn);
        if (step) begin
          cls_d[s].branch = 1'b1;
          cls_d[s].taken = (in_q[s].pc_wdata == lp_start_d[k]);
          cls_d[s].mismatch = !cls_d[s].taken && (in_q[s].pc_wdata != in_q[s].pc_seq);
          if (!cls_d[s].taken) lp_act_d[k] = 1'b0;
        end else begin
          cls_d[s].branch = !in_q[s].trap && is_cbr(in_q[s].insn);
          cls_d[s].taken = (in_q[s].pc_wdata != in_q[s].pc_seq);
          cls_d[s].mismatch = !in_q[s].trap && !ctrl_flow &&
                              (in_q[s].pc_wdata != in_q[s].pc_seq);
        end
        if (!in_q[s].trap && is_lpsetup(in_q[s].insn)) begin
          lp_act_d[in_q[s].insn[7]] = 1'b1;
          lp_wr[in_q[s].insn[7]] = 1'b1;
          lp_start_d[in_q[s].insn[7]] = in_q[s].pc_seq;
          lp_end_d[in_q[s].insn[7]] = in_q[s].lp_end;
        end
        // periodic start packet: not on a trap, a handler entry or a begin
        if (sync_req_q && !sync_ack && cls_d[s].qual && !cls_d[s].drop && !cls_d[s].begin_tr &&
            !in_q[s].trap && !in_q[s].intr) begin
          cls_d[s].resync = 1'b1;
          sync_ack = 1'b1;
        end
        cls_d[s].mismatch = cls_d[s].mismatch && cls_d[s].qual;
        prev_qual_d = cls_d[s].qual;
        prev_mis_d = cls_d[s].mismatch;
        prev_pc_d = in_q[s].pc;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp_act_q <= '0;
      prev_qual_q <= 1'b0;
      prev_mis_q <= 1'b0;
      lost1_q <= 1'b0;
    end else begin
      lp_act_q <= lp_act_d;
      prev_qual_q <= prev_qual_d;
      prev_mis_q <= prev_mis_d;
      lost1_q <= lost1_d || lost_ev;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_q[0].valid) prev_pc_q <= prev_pc_d;
  end

  for (genvar k = 0; k < NUM_HWLOOPS; k++) begin : gen_lp_reg
    always_ff @(posedge clk_i) begin
      if (lp_wr[k]) begin
        lp_start_q[k] <= lp_start_d[k];
        lp_end_q[k] <= lp_end_d[k];
      end
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : gen_cls_reg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cls_valid_q[s] <= 1'b0;
      end else begin
        cls_valid_q[s] <= cls_d[s].valid;
      end
    end
    always_ff @(posedge clk_i) begin
      if (cls_d[s].valid) begin
        cls_data_q[s] <= cls_d[s];
      end
    end
    always_comb begin
      cls_q[s] = cls_data_q[s];
      cls_q[s].valid = cls_valid_q[s];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 3: packet decisions
  // ------------------------------------------------------------------------------------------
  od_trace_pkt_stage u_pkt (
    .clk_i,
    .rst_ni,
    .rec_i         (cls_q),
    .flush_i       (!ctrl_i.en),
    .ts_en_i       (ctrl_i.ts),
    .sync_period_i,
    .sync_ack_i    (sync_ack),
    .sync_req_o    (sync_req_q),
    .qual_open_o,
    .lost_o        (lost_ev),
    .desc_free_o   (desc_free_q),
    .desc_valid_o,
    .desc_ready_i,
    .desc_o
  );

  assign lost_o = lost_ev;
  assign active_o = prev_qual_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // the older channel retires first: channel 1 alone never retires
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rvfi_i[1].valid || rvfi_i[0].valid);
  // an interrupt entry is reported on the older channel only
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rvfi_i[1].valid && rvfi_i[1].intr));
`endif

endmodule
