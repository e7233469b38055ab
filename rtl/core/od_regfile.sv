// od_regfile: register file of 32 x 32 bits: the integer registers x0..x31 (ZeroReg = 1) or
// the FP registers f0..f31 of the F extension (ZeroReg = 0).
//
// NumRead combinational read ports and NumWrite write ports. Writes take effect at the end of
// the cycle; a read of a register written in the same cycle returns the new value
// (write-through), so the register file read in D sees the results being written in W. With
// ZeroReg, register 0 reads zero and ignores writes. Two enabled write ports never target the
// same register (the issue rules forbid it); should they, the port with the higher index wins.
//
// Storage is flops with a write enable and no reset of the data (the start-up code clears
// the registers). Latency: reads combinational, writes one cycle.
module od_regfile #(
  parameter int unsigned NumRead = 4,
  parameter int unsigned NumWrite = 3,
  parameter bit          ZeroReg = 1'b1
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  // read ports
  input  logic [4:0]  raddr_i [NumRead],
  output logic [31:0] rdata_o [NumRead],
  // write ports
  input  logic        we_i    [NumWrite],
  input  logic [4:0]  waddr_i [NumWrite],
  input  logic [31:0] wdata_i [NumWrite]
);

  localparam int unsigned NumRegs = 32;

  if (NumRead < 1) begin : gen_num_read_check
    $fatal(1, "od_regfile: NumRead must be at least 1");
  end
  if (NumWrite < 1) begin : gen_num_write_check
    $fatal(1, "od_regfile: NumWrite must be at least 1");
  end

  // Architectural registers; with ZeroReg, regs[0] is the constant zero.
  logic [31:0] regs[NumRegs];
  logic        zero_addr[NumRead];

  for (genvar r = 0; r < NumRegs; r++) begin : gen_reg
    if (ZeroReg && (r == 0)) begin : gen_zero
      assign regs[r] = '0;
    end else begin : gen_flop
      logic        wen;
      logic [31:0] wdata;
      logic [31:0] data_q;

      always_comb begin
        wen = 1'b0;
        wdata = '0;
        for (int unsigned p = 0; p < NumWrite; p++) begin
          if (we_i[p] && (waddr_i[p] == 5'(r))) begin
            wen = 1'b1;
            wdata = wdata_i[p];
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (wen) begin
          data_q <= wdata;
        end
      end

      assign regs[r] = data_q;
    end
  end

  // Read with write-through from the write ports of this cycle.
  for (genvar p = 0; p < NumRead; p++) begin : gen_read
    assign zero_addr[p] = ZeroReg && (raddr_i[p] == '0);

    always_comb begin
      rdata_o[p] = regs[raddr_i[p]];
      for (int unsigned w = 0; w < NumWrite; w++) begin
        if (we_i[w] && (waddr_i[w] == raddr_i[p]) && !zero_addr[p]) begin
          rdata_o[p] = wdata_i[w];
        end
      end
    end
  end

  // The reset is used only by the assertions.
  logic unused_rst_ni;
  assign unused_rst_ni = rst_ni;

`ifdef OD_ASSERT_ON
  for (genvar w = 0; w < NumWrite; w++) begin : gen_wr_assert
    a_waddr_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!we_i[w] || !$isunknown(waddr_i[w])));
    for (genvar v = w + 1; v < NumWrite; v++) begin : gen_pair
      // Two ports writing one register in a cycle means the issue rules were broken.
      a_no_double_write :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!(we_i[w] && we_i[v] && (waddr_i[w] == waddr_i[v]) &&
           (!ZeroReg || (waddr_i[w] != '0)))));
    end
  end
`endif

endmodule
