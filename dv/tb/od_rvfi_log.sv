// od_rvfi_log: testbench-only monitor that writes od_top's retirement channels to a file.
//
// With +rvfi_log=FILE, one line per retirement (both channels, channel 0 first), in hex:
// cycle slot pc_rdata insn pc_wdata trap intr intr_cause mode. The cycle counts rising edges
// of clk_i after reset release. The trace unit's testbench replays these files into od_trace.
// Bound into od_tb_top by the bind statement at the end of this file; no effect without the
// plusarg.
module od_rvfi_log (
  input logic              clk_i,
  input logic              rst_ni,
  input od_pkg::od_rvfi_t  rvfi_i [od_pkg::NUM_SLOTS]
);
  int          fd;
  longint unsigned cycle;
  string       path;

  initial begin
    fd = 0;
    cycle = 0;
    if ($value$plusargs("rvfi_log=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "od_rvfi_log: cannot open %s", path);
    end
  end

  always @(posedge clk_i) begin
    if (fd != 0 && rst_ni === 1'b1) begin
      for (int s = 0; s < od_pkg::NUM_SLOTS; s++) begin
        if (rvfi_i[s].valid === 1'b1) begin
          $fdisplay(fd, "%0x %0x %08x %08x %08x %0x %0x %08x %0x", cycle, s, rvfi_i[s].pc_rdata,
                    rvfi_i[s].insn, rvfi_i[s].pc_wdata, rvfi_i[s].trap, rvfi_i[s].intr,
                    rvfi_i[s].intr_cause, rvfi_i[s].mode);
        end
      end
      cycle <= cycle + 1;
    end
  end

  final begin
    if (fd != 0) $fclose(fd);
  end
endmodule

bind od_tb_top od_rvfi_log u_rvfi_log (
  .clk_i  (clk),
  .rst_ni (rst_n),
  .rvfi_i (rvfi)
);
