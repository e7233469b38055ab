// od_gates_tb: gate-level test of the synthesized sensor-hub netlist (od_top_sensor_hub) in
// Icarus, with the ASAP7 cell models and the RAM macro models of this folder (fakeram7_256x32
// for the TCM data, fakeram_512x8 for the check bits).
//
// Every flop starts unknown (Icarus's initial value); nothing is forced. Both resets are held
// for ResetCycles core cycles. The program (+hex=PATH: the ELF file as Verilog hex with
// addresses relative to the ITCM base) is placed in the byte image that the macro models read
// and write; bytes the program does not cover are zero. After reset fetch_enable_i rises.
// From the first core cycle after reset, every control output (AXI valid and ready, APB ready
// and error, the status outputs and each retirement slot's valid) must be 0 or 1 at every
// cycle. The test ends when the program writes its tohost word (+tohost=HEX, in the X DTCM):
// 1 passes, any other value fails; or when the watchdog (+watchdog=N core cycles) fires.
// It prints PASS or FAIL; a failure ends with $fatal so that vvp exits non-zero.
`timescale 1ps / 1ps
module od_gates_tb;

  localparam int CoreHalfPeriodPs = 1250;
  localparam int DebugHalfPeriodPs = 5000;
  localparam int ResetCycles = 10;
  localparam logic [31:0] BootAddr = 32'h8000_0000;
  // Byte image of the three TCMs, from the ITCM base (the sensor-hub memory map).
  localparam logic [31:0] ImageBase = 32'h8000_0000;
  localparam int ItcmOffset = 32'h0000_0000;
  localparam int XdtcmOffset = 32'h0010_0000;
  localparam int YdtcmOffset = 32'h0020_0000;
  localparam int ImageBytes = 32'h0020_1000;

  // Port layouts (packed structs of od_bus_pkg and od_pkg, first field at the top): widths
  // of the channels, then the position of each control bit from bit 0.
  localparam int MstIdW = 2;
  localparam int SlvIdW = 4;
  localparam int UserW = 1;
  // address channel without id and user: addr 32, len 8, size 3, burst 2, lock 1, cache 4,
  // prot 3, qos 4, region 4
  localparam int AxW = 61;
  localparam int WChanW = 64 + 8 + 1 + UserW;
  // request: aw, aw_valid, w, w_valid, b_ready, ar, ar_valid, r_ready
  localparam int ReqRReady = 0;
  localparam int ReqArValid = 1;
  localparam int MstReqBReady = 2 + MstIdW + AxW + UserW;
  localparam int MstReqWValid = MstReqBReady + 1;
  localparam int MstReqAwValid = MstReqWValid + 1 + WChanW;
  localparam int MstReqW = MstReqAwValid + 1 + MstIdW + AxW + UserW;
  localparam int SlvReqW = 2 + SlvIdW + AxW + UserW + 2 + WChanW + 1 + SlvIdW + AxW + UserW;
  // response: aw_ready, ar_ready, w_ready, b_valid, b (id, resp 2, user), r_valid,
  // r (id, data 64, resp 2, last 1, user)
  localparam int MstRChanW = MstIdW + 64 + 2 + 1 + UserW;
  localparam int SlvRChanW = SlvIdW + 64 + 2 + 1 + UserW;
  localparam int SlvRespRValid = SlvRChanW;
  localparam int SlvRespBValid = SlvRespRValid + 1 + SlvIdW + 2 + UserW;
  localparam int SlvRespWReady = SlvRespBValid + 1;
  localparam int SlvRespArReady = SlvRespWReady + 1;
  localparam int SlvRespAwReady = SlvRespArReady + 1;
  localparam int MstRespW = 4 + MstIdW + 2 + UserW + 1 + MstRChanW;
  // APB: request paddr 16, pprot 3, psel, penable, pwrite, pwdata 32, pstrb 4;
  // response pready, prdata 32, pslverr
  localparam int ApbReqW = 16 + 3 + 3 + 32 + 4;
  localparam int ApbRespW = 1 + 32 + 1;
  // retirement record od_rvfi_t: valid is its top bit
  localparam int RvfiW = 528;
  localparam int NumSlots = 2;
  localparam int IrqSources = 16;

  logic                        clk;
  logic                        dbg_clk;
  logic                        rst_n;
  logic                        dbg_rst_n;
  logic                        fetch_enable;
  logic [         MstReqW-1:0] axi_mst_req;
  logic [        MstRespW-1:0] axi_mst_resp;
  logic [         SlvReqW-1:0] axi_slv_req;
  logic [SlvRespAwReady:0]     axi_slv_resp;
  logic [         ApbReqW-1:0] apb_req;
  logic [        ApbRespW-1:0] apb_resp;
  logic [      IrqSources-1:0] irq;
  logic                        core_halted;
  logic                        core_sleeping;
  logic                        bus_error;
  logic [  NumSlots*RvfiW-1:0] rvfi;

  // Program and data of the TCMs, read and written by the macro models.
  logic [             7:0]     image         [ImageBytes];

  od_top_sensor_hub dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .dbg_clk_i      (dbg_clk),
    .dbg_rst_ni     (dbg_rst_n),
    .boot_addr_i    (BootAddr),
    .fetch_enable_i (fetch_enable),
    .axi_mst_req_o  (axi_mst_req),
    .axi_mst_resp_i (axi_mst_resp),
    .axi_slv_req_i  (axi_slv_req),
    .axi_slv_resp_o (axi_slv_resp),
    .apb_req_i      (apb_req),
    .apb_resp_o     (apb_resp),
    .irq_i          (irq),
    .core_halted_o  (core_halted),
    .core_sleeping_o(core_sleeping),
    .bus_error_o    (bus_error),
    .rvfi_o         (rvfi)
  );

  initial begin
    clk = 1'b0;
    forever #(CoreHalfPeriodPs) clk = !clk;
  end
  initial begin
    dbg_clk = 1'b0;
    forever #(DebugHalfPeriodPs) dbg_clk = !dbg_clk;
  end

  // Control outputs: 0 or 1 once reset is released.
  function automatic logic [15+NumSlots:0] control_outputs();
    logic [15+NumSlots:0] c;
    c[0] = axi_mst_req[MstReqAwValid];
    c[1] = axi_mst_req[MstReqWValid];
    c[2] = axi_mst_req[MstReqBReady];
    c[3] = axi_mst_req[ReqArValid];
    c[4] = axi_mst_req[ReqRReady];
    c[5] = axi_slv_resp[SlvRespAwReady];
    c[6] = axi_slv_resp[SlvRespArReady];
    c[7] = axi_slv_resp[SlvRespWReady];
    c[8] = axi_slv_resp[SlvRespBValid];
    c[9] = axi_slv_resp[SlvRespRValid];
    c[10] = apb_resp[ApbRespW-1];
    c[11] = apb_resp[0];
    c[12] = core_halted;
    c[13] = core_sleeping;
    c[14] = bus_error;
    c[15] = 1'b0;
    for (int s = 0; s < NumSlots; s++) c[16+s] = rvfi[RvfiW*(s+1)-1];
    return c;
  endfunction

  string       hex_path;
  logic [31:0] tohost;
  logic [31:0] tohost_value;
  int          watchdog;
  int          cycles;
  int          known_cycles;
  logic [15+NumSlots:0] control;

  function automatic logic [31:0] tohost_word();
    int unsigned o;
    o = tohost - ImageBase;
    return {image[o+3], image[o+2], image[o+1], image[o]};
  endfunction

  initial begin
    rst_n = 1'b1;
    dbg_rst_n = 1'b1;
    fetch_enable = 1'b0;
    axi_mst_resp = '0;
    axi_slv_req = '0;
    apb_req = '0;
    irq = '0;
    if (!$value$plusargs("hex=%s", hex_path)) $fatal(1, "missing +hex=PATH");
    if (!$value$plusargs("tohost=%h", tohost)) $fatal(1, "missing +tohost=HEX");
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 20000;
    for (int i = 0; i < ImageBytes; i++) image[i] = 8'h00;
    $readmemh(hex_path, image);
    if (tohost_word() !== 32'h0) $fatal(1, "tohost is not zero before the program runs");
    $display("[gates] program %s, tohost %08x, watchdog %0d cycles", hex_path, tohost, watchdog);
    // Both resets fall from their unknown-free initial 1 shortly after time 0.
    #100;
    rst_n = 1'b0;
    dbg_rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    dbg_rst_n = 1'b1;
    // The reset synchronizers release the units two cycles later; outputs are checked from
    // the first cycle after that.
    repeat (3) @(posedge clk);
    #1;
    fetch_enable = 1'b1;
    cycles = 0;
    known_cycles = 0;
    forever begin
      @(negedge clk);
      cycles++;
      control = control_outputs();
      if ($isunknown(control)) begin
        $display("FAIL: unknown control output %b at cycle %0d after reset", control, cycles);
        $fatal(1, "unknown control output");
      end
      known_cycles++;
      tohost_value = tohost_word();
      if (tohost_value !== 32'h0) begin
        $display("cycles=%0d, every control output known in each", known_cycles);
        if (tohost_value === 32'h1) begin
          $display("PASS");
          $finish;
        end
        $display("FAIL: program reported tohost %08x", tohost_value);
        $fatal(1, "program failed");
      end
      if (cycles >= watchdog) begin
        $display("FAIL: watchdog, no end of test after %0d cycles", cycles);
        $fatal(1, "watchdog");
      end
    end
  end

endmodule
