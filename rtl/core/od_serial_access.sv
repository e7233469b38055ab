// od_serial_access: loads and stores outside the TCMs, performed at W in program order.
//
// The pipe-0 instruction in W that accesses the core-local peripheral region or the AXI
// master port (w_valid_i, from the W registers) is the oldest live instruction: nothing older
// can redirect or trap. Its request leaves from the W registers in its first W cycle (or the
// first cycle the bus interface unit grants it: gnt is combinational from the request and
// the unit's flops). A store completes when it is granted (posted write); a load when its
// data returns: the peripheral port answers one cycle after the request, the bus interface
// unit with rvalid in request order. Until then hold_o keeps the instruction in W; in the
// first held cycle the younger instructions are flushed (first_o), and active_q, the E1 stall,
// is high from the next cycle until the completion cycle. An issued access is never dropped:
// nothing but reset ends a hold. complete_o: the instruction retires (or takes err_o as a
// precise access fault) this cycle, with rdata_o aligned and extended from the returned beat.
module od_serial_access
  import od_pkg::*;
#(
  parameter type req_t = od_tcm_req_t,
  parameter type rsp_t = od_tcm_rsp_t
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  // W: the pipe-0 instruction
  input  logic         w_valid_i,   // an access outside the TCMs with no exception
  input  logic         w_store_i,
  input  logic         w_periph_i,  // peripheral region (else the AXI master port)
  input  logic [31:0]  w_addr_i,
  input  od_mem_size_e w_size_i,
  input  logic         w_unsigned_i,
  input  logic [3:0]   w_be_i,      // bytes of the 32-bit word
  input  logic [31:0]  w_wdata_i,   // store data in its byte lanes
  // pipeline
  output logic         hold_o,      // the instruction stays in W this cycle
  output logic         first_o,     // first held cycle: flush the younger instructions
  output logic         active_o,    // a held access is in W (registered): E1 stalls
  output logic         complete_o,  // the access completes this cycle
  output logic         rdone_o,     // ... and it is a load (from registered state: no grant)
  output logic [31:0]  rdata_o,     // load data, aligned and extended
  output logic [31:0]  word_o,      // the 32-bit word read
  output logic         err_o,       // with complete_o: error response
  // core-local peripheral registers
  output req_t         periph_req_o,
  input  rsp_t         periph_rsp_i,
  // bus interface unit, data side
  output req_t         biu_req_o,
  input  rsp_t         biu_rsp_i
);

  logic        active_q;
  logic        issued_q;    // the request was granted; a load waits for its data
  logic        req;
  logic        gnt;
  logic        rvalid;
  logic [63:0] rdata64;
  logic [31:0] shifted;

  assign req = w_valid_i && !issued_q;
  assign gnt = w_periph_i ? periph_rsp_i.gnt : biu_rsp_i.gnt;
  assign rvalid = w_periph_i ? periph_rsp_i.rvalid : biu_rsp_i.rvalid;
  assign rdata64 = w_periph_i ? periph_rsp_i.rdata : biu_rsp_i.rdata;

  assign complete_o = w_valid_i && (w_store_i ? (req && gnt) : (issued_q && rvalid));
  assign hold_o = w_valid_i && !complete_o;
  assign rdone_o = w_valid_i && !w_store_i && issued_q && rvalid;
  assign first_o = hold_o && !active_q;
  assign active_o = active_q;
  assign err_o = w_periph_i ? periph_rsp_i.err : biu_rsp_i.err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      issued_q <= 1'b0;
    end else begin
      active_q <= hold_o;
      if (complete_o) begin
        issued_q <= 1'b0;
      end else if (req && gnt && !w_store_i) begin
        issued_q <= 1'b1;
      end
    end
  end

  // One request shape for both ports: a 32-bit access in its half of the 64-bit beat.
  always_comb begin
    periph_req_o = '0;
    biu_req_o = '0;
    if (w_periph_i) begin
      periph_req_o.req = req;
      periph_req_o.we = w_store_i;
      periph_req_o.addr = {w_addr_i[31:2], 2'b00};
      periph_req_o.wdata = {2{w_wdata_i}};
      periph_req_o.be = w_addr_i[2] ? {w_be_i, 4'b0000} : {4'b0000, w_be_i};
    end else begin
      biu_req_o.req = req;
      biu_req_o.we = w_store_i;
      biu_req_o.addr = {w_addr_i[31:2], 2'b00};
      biu_req_o.wdata = {2{w_wdata_i}};
      biu_req_o.be = w_addr_i[2] ? {w_be_i, 4'b0000} : {4'b0000, w_be_i};
    end
  end

  assign word_o = w_addr_i[2] ? rdata64[63:32] : rdata64[31:0];
  assign shifted = word_o >> {w_addr_i[1:0], 3'b000};

  always_comb begin
    unique case (w_size_i)
      MEM_B: rdata_o = {{24{shifted[7] && !w_unsigned_i}}, shifted[7:0]};
      MEM_H: rdata_o = {{16{shifted[15] && !w_unsigned_i}}, shifted[15:0]};
      default: rdata_o = shifted;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The held instruction stays in W until it completes: an issued access is never dropped.
  logic past_valid_q;
  logic past_issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      past_issued_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      past_issued_q <= issued_q || (req && gnt);
    end
  end

  a_held_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!past_valid_q || !active_q || w_valid_i));
  // The peripheral port always grants and answers a read in the next cycle.
  a_periph_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(req && w_periph_i) || periph_rsp_i.gnt));
  a_periph_rvalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(issued_q && w_periph_i) || periph_rsp_i.rvalid));
  // A response arrives only for an issued load.
  a_rvalid_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(biu_rsp_i.rvalid && !w_periph_i && w_valid_i) || past_issued_q));
  // Only one port is used at a time.
  a_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(periph_req_o.req && biu_req_o.req)));
`endif

endmodule
