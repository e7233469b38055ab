// od_trace_packer: payload formatting and encapsulation of the trace descriptors.
//
// Stage A forms one encapsulated packet a cycle from the descriptor at its input: the optional
// support packet before the main payload, the main payload (format 1, 2, 3 of the Efficient
// Trace for RISC-V specification, "Instruction Trace Encoder Output Packets"), the optional
// support packet after it. The address of a format 1 or 2 packet is the difference from the
// last reported address; bits above a payload's length repeat its last bit, and the trailing
// bytes that are only sign extension are dropped. The header byte and the optional 4-byte
// timestamp follow the Unformatted Trace & Diagnostic Data Packet Encapsulation for RISC-V
// specification, "Packet Encapsulation". Stage B appends the packet bytes to a 24-byte
// accumulator and offers its low 8 bytes as a word (least significant byte first); a partial
// word is offered only with flush_i and no packet in flight, and stays offered until taken.
// Latency: 2 cycles from descriptor to accumulator. Handshakes: desc_valid_i/desc_ready_o,
// out_valid_o/out_ready_i (valid and data hold until ready).
module od_trace_packer
  import od_trace_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  // descriptors
  input  logic           desc_valid_i,
  output logic           desc_ready_o,
  input  od_trace_desc_t desc_i,
  // offer a partial word (end of qualification: no packet to come)
  input  logic           flush_i,
  // 64-bit words to the sink
  output logic           out_valid_o,
  input  logic           out_ready_i,
  output logic [63:0]    out_data_o,
  output logic [3:0]     out_bytes_o
);

  localparam int unsigned PayW = 112;  // payload bits, 14 bytes (trap packet with time: 111)
  localparam int unsigned PktW = 8 * TR_PKT_BYTES;
  localparam int unsigned AccBytes = 24;
  localparam int unsigned AccW = 8 * AccBytes;

  typedef enum logic [1:0] {
    PH_PRE  = 2'd0,
    PH_MAIN = 2'd1,
    PH_POST = 2'd2
  } phase_e;

  // ------------------------------------------------------------------------------------------
  // Stage A: packet formation
  // ------------------------------------------------------------------------------------------
  phase_e       phase_q;
  phase_e       phase_cur;
  logic [31:0]  last_addr_q;
  logic         pkt_valid_q;
  logic [PktW-1:0] pkt_q;
  logic [4:0]   pkt_bytes_q;
  logic         a_ready;
  logic         a_fire;
  logic         b_take;
  logic         partial;       // a partial word on offer (flush)
  logic         partial_q;     // ... and not taken in the last cycle: held on offer

  logic [PayW-1:0] pay;
  logic [6:0]      pay_len;
  logic            pay_sign;
  logic [PayW-1:0] pay_fill;
  logic [3:0]      pay_bytes;
  logic [PktW-1:0] pkt_d;
  logic [4:0]      pkt_bytes_d;
  logic [31:0]     delta;

  // the phase to form: the support packet before the payload is skipped when absent
  always_comb begin : phase_sel
    phase_cur = phase_q;
    if ((phase_q == PH_PRE) && !desc_i.pre_sup) phase_cur = PH_MAIN;
  end

  // Branch-map field length for a count (1, 3, 7, 15 or 31 bits).
  function automatic logic [2:0] map_len_sel(input logic [4:0] n);
    if (n <= 5'd1) return 3'd0;
    if (n <= 5'd3) return 3'd1;
    if (n <= 5'd7) return 3'd2;
    if (n <= 5'd15) return 3'd3;
    return 3'd4;
  endfunction

  // Address field followed by the notify, updiscon and irreport bits (differential: each is
  // the previous bit XOR its value); 34 bits.
  // bit 0 of the address is not transmitted (iaddress_lsb_p = 1)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [33:0] addr_field(input logic [31:0] a, input logic upd);
    logic n_bit;
    logic u_bit;
    logic r_bit;
    n_bit = a[31];
    u_bit = n_bit ^ upd;
    r_bit = u_bit;
    return {r_bit, u_bit, n_bit, a[31:1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign delta = desc_i.addr - last_addr_q;

  always_comb begin : payload
    logic [33:0] af;
    pay = '0;
    pay_len = '0;
    af = addr_field(delta, desc_i.updiscon);
    if (phase_cur != PH_MAIN) begin
      // format 3 subformat 3 (support): ienable 1, encoder mode 0, qual_status, options 0
      pay[1:0] = 2'b11;
      pay[3:2] = 2'b11;
      pay[4] = 1'b1;
      pay[7:6] = (phase_cur == PH_PRE) ? desc_i.pre_qs : desc_i.post_qs;
      pay_len = 7'd15;
    end else begin
      unique case (desc_i.kind)
        PK_START: begin
          pay[1:0] = 2'b11;
          pay[3:2] = 2'b00;
          pay[4] = desc_i.sbranch;
          pay[6:5] = desc_i.priv;
          if (desc_i.ts_en) begin
            pay[38:7] = desc_i.tstamp;
            pay[69:39] = desc_i.addr[31:1];
            pay_len = 7'd70;
          end else begin
            pay[37:7] = desc_i.addr[31:1];
            pay_len = 7'd38;
          end
        end
        PK_TRAP: begin
          pay[1:0] = 2'b11;
          pay[3:2] = 2'b01;
          pay[4] = desc_i.sbranch;
          pay[6:5] = desc_i.priv;
          // time field when enabled; tval (0) follows the address for an exception
          if (desc_i.ts_en) begin
            pay[38:7] = desc_i.tstamp;
            pay[45:39] = desc_i.ecause;
            pay[46] = desc_i.irq;
            pay[47] = desc_i.thaddr;
            pay[78:48] = desc_i.addr[31:1];
            pay_len = desc_i.irq ? 7'd79 : 7'd111;
          end else begin
            pay[13:7] = desc_i.ecause;
            pay[14] = desc_i.irq;
            pay[15] = desc_i.thaddr;
            pay[46:16] = desc_i.addr[31:1];
            pay_len = desc_i.irq ? 7'd47 : 7'd79;
          end
        end
        PK_BMAP_FULL: begin
          pay[1:0] = 2'b01;
          pay[6:2] = 5'd0;
          pay[37:7] = desc_i.bmap;
          pay_len = 7'd38;
        end
        default: begin  // PK_ADDR
          if (desc_i.nbr == 5'd0) begin
            pay[1:0] = 2'b10;
            pay[35:2] = af;
            pay_len = 7'd36;
          end else begin
            pay[1:0] = 2'b01;
            pay[6:2] = desc_i.nbr;
            unique case (map_len_sel(
                desc_i.nbr
            ))
              3'd0: begin
                pay[7] = desc_i.bmap[0];
                pay[41:8] = af;
                pay_len = 7'd42;
              end
              3'd1: begin
                pay[9:7] = desc_i.bmap[2:0];
                pay[43:10] = af;
                pay_len = 7'd44;
              end
              3'd2: begin
                pay[13:7] = desc_i.bmap[6:0];
                pay[47:14] = af;
                pay_len = 7'd48;
              end
              3'd3: begin
                pay[21:7] = desc_i.bmap[14:0];
                pay[55:22] = af;
                pay_len = 7'd56;
              end
              default: begin
                pay[37:7] = desc_i.bmap;
                pay[71:38] = af;
                pay_len = 7'd72;
              end
            endcase
          end
        end
      endcase
    end
  end

  // sign-based compression: fill above the length with the last bit, drop redundant bytes
  always_comb begin : compress
    logic [PayW-1:0] mask;
    pay_sign = pay[pay_len-7'd1];
    for (int i = 0; i < PayW; i++) mask[i] = (i < int'(pay_len));
    pay_fill = (pay & mask) | (pay_sign ? ~mask : '0);
    pay_bytes = 4'd1;
    for (int k = 1; k < PayW / 8; k++) begin
      if (pay_fill[8*k+:8] != {8{pay_fill[8*k-1]}}) pay_bytes = 4'(k + 1);
    end
  end

  // encapsulation: header (no source ID, no timestamp: extend 0), payload bytes
  always_comb begin : encap
    pkt_d = '0;
    pkt_d[7:0] = {3'b000, 1'b0, pay_bytes};
    pkt_d[8 +: PayW] = pay_fill;
    pkt_bytes_d = 5'd1 + 5'(pay_bytes);
    // bytes past the packet's length are zero
    for (int k = 0; k < TR_PKT_BYTES; k++) begin
      if (k >= int'(pkt_bytes_d)) pkt_d[8*k+:8] = 8'h00;
    end
  end

  assign a_ready = (!pkt_valid_q || b_take) && !partial;
  assign a_fire = desc_valid_i && a_ready;
  assign desc_ready_o = a_ready && ((phase_cur == PH_POST) ||
                                    ((phase_cur == PH_MAIN) && !desc_i.post_sup));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PH_PRE;
      last_addr_q <= '0;
      pkt_valid_q <= 1'b0;
    end else begin
      if (a_fire) begin
        if (desc_ready_o) begin
          phase_q <= PH_PRE;
        end else begin
          phase_q <= (phase_cur == PH_PRE) ? PH_MAIN : PH_POST;
        end
        if ((phase_cur == PH_MAIN) && (desc_i.kind != PK_BMAP_FULL)) begin
          last_addr_q <= desc_i.addr;
        end
      end
      if (a_fire) begin
        pkt_valid_q <= 1'b1;
      end else if (b_take) begin
        pkt_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_fire) begin
      pkt_q <= pkt_d;
      pkt_bytes_q <= pkt_bytes_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage B: byte accumulator
  // ------------------------------------------------------------------------------------------
  logic [AccW-1:0] acc_q;
  logic [AccW-1:0] acc_d;
  logic [4:0]      acc_n_q;
  logic [4:0]      acc_n_d;
  logic            pop;

  // a packet is taken while the accumulator has room for the longest one; a partial word
  // on offer is never extended, and it stays on offer until taken even when flush_i falls
  // (a new descriptor): stage A and the accumulator wait while it is offered
  assign partial = (flush_i || partial_q) && (acc_n_q != 5'd0) && (acc_n_q < 5'd8) &&
                   !pkt_valid_q;
  assign b_take = pkt_valid_q && (acc_n_q <= 5'(AccBytes - TR_PKT_BYTES)) &&
                  !(out_valid_o && (acc_n_q < 5'd8));
  assign out_valid_o = (acc_n_q >= 5'd8) || partial;
  assign out_data_o = acc_q[63:0];
  assign out_bytes_o = (acc_n_q >= 5'd8) ? 4'd8 : 4'(acc_n_q);
  assign pop = out_valid_o && out_ready_i;

  always_comb begin : acc_next
    logic [AccW-1:0] base;
    logic [4:0]      n;
    base = acc_q;
    n = acc_n_q;
    if (pop) begin
      base = acc_q >> 64;
      n = (acc_n_q >= 5'd8) ? (acc_n_q - 5'd8) : 5'd0;
    end
    // bytes at and above the fill level are not data (the accumulator has no reset)
    for (int k = 0; k < AccBytes; k++) begin
      if (k >= int'(n)) base[8*k+:8] = 8'h00;
    end
    acc_d = base;
    acc_n_d = n;
    if (b_take) begin
      acc_d = base | (AccW'(pkt_q) << {n, 3'b000});
      acc_n_d = n + pkt_bytes_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_n_q <= '0;
      partial_q <= 1'b0;
    end else begin
      acc_n_q <= acc_n_d;
      partial_q <= partial && !out_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop || b_take) begin
      acc_q <= acc_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // an offered word holds until it is taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(
      out_data_o
  )));
  // a descriptor holds until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (desc_valid_i && !desc_ready_o) |=> desc_valid_i);
  // the accumulator never overflows
  assert property (@(posedge clk_i) disable iff (!rst_ni) (acc_n_q <= 5'(AccBytes)));
`endif

endmodule
