// od_axi_slave_fv: the obligations of a free AXI slave behind the core's AXI master port, as
// assumptions for the formal harnesses of the bus interface unit. It counts what the slave has
// accepted and not yet answered (r_ready and b_ready are always high) and allows an R beat
// (single, last) of ID 0 or 1 only after an AR of that ID, and a B of ID 1 only after an AW and
// a W. No logic of the design; no latency.
module od_axi_slave_fv (
  input logic                         clk_i,
  input logic                         rst_ni,
  // the master port: requests and the slave's responses
  input od_bus_pkg::od_axi_mst_req_t  axi_req_i,
  input od_bus_pkg::od_axi_mst_resp_t axi_resp_i
);

  localparam int unsigned CntW = 4;  // above every configuration's outstanding count

  logic [CntW-1:0] ar_open_q[2];  // per ID: AR handshakes not yet answered
  logic [CntW-1:0] aw_open_q;  // AW handshakes without B
  logic [CntW-1:0] w_open_q;  // W handshakes without B
  logic            ar_hs;
  logic            aw_hs;
  logic            w_hs;

  assign ar_hs = axi_req_i.ar_valid && axi_resp_i.ar_ready;
  assign aw_hs = axi_req_i.aw_valid && axi_resp_i.aw_ready;
  assign w_hs  = axi_req_i.w_valid && axi_resp_i.w_ready;

  for (genvar i = 0; i < 2; i++) begin : gen_ar_open
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ar_open_q[i] <= '0;
      end else begin
        ar_open_q[i] <= ar_open_q[i] + CntW'(ar_hs && (axi_req_i.ar.id == 2'(i)))
                        - CntW'(axi_resp_i.r_valid && (axi_resp_i.r.id == 2'(i)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
    end else begin
      aw_open_q <= aw_open_q + CntW'(aw_hs) - CntW'(axi_resp_i.b_valid);
      w_open_q  <= w_open_q + CntW'(w_hs) - CntW'(axi_resp_i.b_valid);
    end
  end

  always_comb begin
    if (rst_ni && axi_resp_i.r_valid) begin
      assume ((axi_resp_i.r.id < 2'd2) && axi_resp_i.r.last);
      assume (ar_open_q[axi_resp_i.r.id[0]] != '0);
    end
    if (rst_ni && axi_resp_i.b_valid) begin
      assume ((axi_resp_i.b.id == 2'd1) && (aw_open_q != '0) && (w_open_q != '0));
    end
  end

  // The request payload beyond the handshakes is checked by the units' own assertions.
  logic unused_req;
  assign unused_req = ^{axi_req_i.ar.addr, axi_req_i.aw, axi_req_i.w, axi_req_i.ar.len,
                        axi_req_i.ar.size, axi_req_i.ar.burst, axi_req_i.ar.cache,
                        axi_req_i.ar.prot, axi_req_i.r_ready, axi_req_i.b_ready};

endmodule
