// od_axi_slave_tb_dbg: debugger-side requester of the AXI slave unit test.
//
// Drives od_debug_mem's debugger port as od_debug_core does: one 32-bit read at a time, its
// request held until gnt, then rvalid one or more cycles later. With en_i it reads a random
// word of bank bank_i of the region [base_i, base_i + bytes_i) and, after the response, waits
// gap_i to 2 x gap_i cycles before the next read (the debugger runs one command at a time,
// each a round trip through its own clock domain). Checks one rvalid without err per grant.
// The read data is not checked: the AXI traffic writes the same memory concurrently.
module od_axi_slave_tb_dbg
  import od_pkg::*;
  import od_axi_slave_tb_pkg::*;
#(
  parameter int unsigned Banks = 2
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  // control
  input  logic        en_i,
  input  logic [31:0] base_i,
  input  int unsigned bytes_i,
  input  int unsigned bank_i,
  input  int unsigned gap_i,
  // debugger memory port
  output od_tcm_req_t req_o,
  input  od_tcm_rsp_t rsp_i,
  // status
  output int unsigned reads_o
);

  localparam int unsigned BankBits = $clog2(Banks);

  logic        wait_rsp;
  int unsigned idle;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      req_o <= '0;
      wait_rsp <= 1'b0;
      idle <= 0;
      reads_o <= 0;
    end else begin
      if (req_o.req && rsp_i.gnt) begin
        req_o.req <= 1'b0;
        wait_rsp <= 1'b1;
      end
      if (rsp_i.rvalid) begin
        if (!wait_rsp) tb_error("debugger port: rvalid without a granted read");
        if (rsp_i.err) tb_error($sformatf("debugger port: err on a TCM read at %08x", req_o.addr));
        wait_rsp <= 1'b0;
        reads_o <= reads_o + 1;
        idle <= gap_i + $urandom_range(gap_i);
      end else if (!req_o.req && !wait_rsp && (idle != 0)) begin
        idle <= idle - 1;
      end
      if (en_i && !req_o.req && !wait_rsp && !rsp_i.rvalid && (idle == 0)) begin
        int unsigned word;
        int unsigned upper;
        word = ($urandom_range(bytes_i / 8 / Banks - 1) << BankBits) | bank_i;
        upper = $urandom_range(1);
        req_o <= '0;
        req_o.req <= 1'b1;
        req_o.addr <= base_i + (word << 3) + (upper << 2);
        req_o.be <= (upper != 0) ? 8'hf0 : 8'h0f;
      end
    end
  end

endmodule
