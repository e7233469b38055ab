// od_axi_slave_tb_core: core-side requester on one TCM core port of the AXI slave unit test.
//
// Creates bank conflicts for the slave port. Modes (mode_i): 0 idle; 1 random reads and
// writes with no byte enabled (they occupy a bank and change nothing) with probability
// pct_i per cycle to random words; 2 a read of bank bank_i every cycle; 3 a read every cycle
// of the bank the slave port will ask for next (the bank of its current request when it was
// refused, else the other bank), the worst case for a slave burst; 4 a 32-bit read every
// cycle at an address that steps by 4 bytes, as the Y loads of a FIR inner loop (each bank
// twice in a row). Like the core, a refused request is held until granted.
module od_axi_slave_tb_core
  import od_pkg::*;
#(
  parameter logic [31:0] Base = ITCM_BASE,
  parameter int unsigned Bytes = 4096,
  parameter int unsigned Banks = 2
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  // control
  input  int unsigned mode_i,
  input  int unsigned pct_i,
  input  int unsigned bank_i,
  // the slave port of the same TCM, observed
  input  od_tcm_req_t slv_req_i,
  input  od_tcm_rsp_t slv_rsp_i,
  // core port
  output od_tcm_req_t req_o,
  input  od_tcm_rsp_t rsp_i
);

  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned Words = Bytes / 8;

  function automatic od_tcm_req_t read_of_bank(int unsigned bank);
    od_tcm_req_t r;
    int unsigned word;
    r = '0;
    word = ($urandom_range(Words / Banks - 1) << BankBits) | bank;
    r.req = 1'b1;
    r.we = 1'b0;
    r.addr = Base + (word << 3);
    r.be = '1;
    return r;
  endfunction

  logic [31:0] stream_addr = '0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      req_o <= '0;
    end else if (!(req_o.req && !rsp_i.gnt)) begin
      od_tcm_req_t r;
      int unsigned slv_bank;
      r = '0;
      slv_bank = (slv_req_i.addr >> 3) & (Banks - 1);
      case (mode_i)
        1: begin
          if ($urandom_range(99) < pct_i) begin
            r = read_of_bank($urandom_range(Banks - 1));
            r.we = ($urandom_range(1) == 1);
            r.be = r.we ? '0 : '1;
            r.wdata = {$urandom(), $urandom()};
          end
        end
        2: r = read_of_bank(bank_i);
        3: begin
          if (slv_req_i.req && slv_rsp_i.gnt) r = read_of_bank(slv_bank ^ 1);
          else r = read_of_bank(slv_bank);
        end
        4: begin
          r = '0;
          r.req = 1'b1;
          r.addr = Base + (stream_addr & (Bytes - 1) & ~32'h7);
          r.be = stream_addr[2] ? 8'hf0 : 8'h0f;
          stream_addr = stream_addr + 4;
        end
        default: r = '0;
      endcase
      req_o <= r;
    end
  end

endmodule
