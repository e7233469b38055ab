// od_ram_1p: single-port synchronous RAM technology wrapper with lane writes and check bits.
//
// Each word holds Width data bits in Lanes lanes of Width / Lanes bits, and CheckW check bits
// per lane (reserved for an error-correcting code). One access per cycle: req_i with
// we_i = 0 reads addr_i; req_i with we_i = 1 writes the lanes selected by lane_we_i, each
// lane whole (data and check bits): a lane has no byte mask, so a sub-lane write is a
// read-merge-write of the user. Read data contract: rdata_o and rcheck_o are valid in the
// cycle after a read only; in every other cycle they are unknown (the behavioural model
// drives X). No reset of the contents.
// Technology: the behavioural model keeps the data in mem_q (logic [Width-1:0] mem_q [Depth])
// and the check bits in check_q, so that a testbench can load and inspect them
// hierarchically. Defining OD_TECH_ASAP7 maps the array onto ASAP7 platform RAM macros,
// chosen by depth: a Depth that is a multiple of 2048 takes one fakeram7_2048x39 per lane
// and 2048 words (lane data and check bits side by side, at most 39 bits); otherwise a Depth
// that is a multiple of 256, with 32-bit lanes, takes per lane one fakeram7_256x32 per 256
// words for the data and one fakeram_512x8 per 512 words for up to 8 check bits.
// Elaboration stops for any other shape.
module od_ram_1p #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 64,
  parameter int unsigned Lanes = 2,
  parameter int unsigned CheckW = 7,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CheckBits = Lanes * CheckW
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // access port: request, write enable, word address, lanes written
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [    AddrW-1:0] addr_i,
  input  logic [    Lanes-1:0] lane_we_i,
  // write data and check bits (lane l: wdata_i[l*LaneW +: LaneW], wcheck_i[l*CheckW +: CheckW])
  input  logic [    Width-1:0] wdata_i,
  input  logic [CheckBits-1:0] wcheck_i,
  // read data and check bits, valid in the cycle after a read only
  output logic [    Width-1:0] rdata_o,
  output logic [CheckBits-1:0] rcheck_o
);

  localparam int unsigned LaneW = Width / Lanes;

  if (Depth < 1) begin : gen_depth_check
    $fatal(1, "od_ram_1p: Depth must be at least 1");
  end
  if ((Lanes < 1) || (Width < Lanes) || ((Width % Lanes) != 0)) begin : gen_lanes_check
    $fatal(1, "od_ram_1p: Width must be a nonzero multiple of Lanes");
  end
  if (CheckW < 1) begin : gen_check_w_check
    $fatal(1, "od_ram_1p: CheckW must be at least 1");
  end

`ifdef OD_TECH_ASAP7
  // ------------------------------------------------------------------------------------------
  // ASAP7 macro mapping
  // ------------------------------------------------------------------------------------------
  if ((Depth % 2048) == 0) begin : gen_asap7_2048x39
    localparam int unsigned Rows = Depth / 2048;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [RowW-1:0] row;
    logic [RowW-1:0] row_q;
    logic [    10:0] macro_addr;
    logic [    38:0] macro_rd   [Lanes][Rows];

    if (LaneW + CheckW > 39) begin : gen_lane_w_check
      $fatal(1, "od_ram_1p: a lane and its check bits must fit the 39 bits of fakeram7_2048x39");
    end

    assign macro_addr = addr_i[10:0];
    if (Rows > 1) begin : gen_rows
      assign row = addr_i[AddrW-1:11];
    end else begin : gen_one_row
      assign row = '0;
    end

    // Macro row of the last read, selecting the read data in the following cycle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_q <= '0;
      end else if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    for (genvar l = 0; l < Lanes; l++) begin : gen_lane
      logic [38:0] macro_wd;

      // Unused macro bits above the lane's data and check bits are written as zeros.
      assign macro_wd = 39'({wcheck_i[l*CheckW+:CheckW], wdata_i[l*LaneW+:LaneW]});

      for (genvar r = 0; r < Rows; r++) begin : gen_row
        logic ce;
        assign ce = req_i && (row == RowW'(r)) && (!we_i || lane_we_i[l]);

        fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (macro_wd),
          .rd_out (macro_rd[l][r])
        );
      end

      assign rdata_o[l*LaneW+:LaneW]   = macro_rd[l][row_q][LaneW-1:0];
      assign rcheck_o[l*CheckW+:CheckW] = macro_rd[l][row_q][LaneW+:CheckW];
    end
  end else if (((Depth % 256) == 0) && (LaneW == 32) && (CheckW <= 8)) begin : gen_asap7_256x32
    localparam int unsigned DataRows = Depth / 256;
    localparam int unsigned CheckRows = (Depth + 511) / 512;
    localparam int unsigned DataRowW = (DataRows > 1) ? $clog2(DataRows) : 1;
    localparam int unsigned CheckRowW = (CheckRows > 1) ? $clog2(CheckRows) : 1;

    logic [ DataRowW-1:0] data_row;
    logic [ DataRowW-1:0] data_row_q;
    logic [CheckRowW-1:0] check_row;
    logic [CheckRowW-1:0] check_row_q;
    logic [          7:0] data_addr;
    logic [          8:0] check_addr;
    logic [         31:0] data_rd        [Lanes][DataRows];
    logic [          7:0] check_rd       [Lanes][CheckRows];

    assign data_addr  = addr_i[7:0];
    assign check_addr = 9'(addr_i[AddrW-1:0]);
    if (DataRows > 1) begin : gen_data_rows
      assign data_row = addr_i[AddrW-1:8];
    end else begin : gen_one_data_row
      assign data_row = '0;
    end
    if (CheckRows > 1) begin : gen_check_rows
      assign check_row = addr_i[AddrW-1:9];
    end else begin : gen_one_check_row
      assign check_row = '0;
    end

    // Macro rows of the last read, selecting the read data in the following cycle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        data_row_q  <= '0;
        check_row_q <= '0;
      end else if (req_i && !we_i) begin
        data_row_q  <= data_row;
        check_row_q <= check_row;
      end
    end

    for (genvar l = 0; l < Lanes; l++) begin : gen_lane
      logic        lane_ce;
      logic [ 7:0] check_wd;
      // the check macro's bits above CheckW are written as zeros and never read
      /* verilator lint_off UNUSEDSIGNAL */
      logic [ 7:0] check_rd_sel;
      /* verilator lint_on UNUSEDSIGNAL */

      assign lane_ce  = req_i && (!we_i || lane_we_i[l]);
      // The unused check-macro bits are written as zeros.
      assign check_wd = 8'(wcheck_i[l*CheckW+:CheckW]);

      for (genvar r = 0; r < DataRows; r++) begin : gen_data_row
        logic ce;
        assign ce = lane_ce && (data_row == DataRowW'(r));

        fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(data_addr),
          .wd_in  (wdata_i[l*LaneW+:LaneW]),
          .rd_out (data_rd[l][r])
        );
      end

      for (genvar r = 0; r < CheckRows; r++) begin : gen_check_row
        logic ce;
        assign ce = lane_ce && (check_row == CheckRowW'(r));

        // Kept although its read data is not used yet, so that the check bits keep their
        // place in the floorplan.
        (* keep *)
        fakeram_512x8 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(check_addr),
          .wd_in  (check_wd),
          .rd_out (check_rd[l][r])
        );
      end

      assign check_rd_sel                = check_rd[l][check_row_q];
      assign rdata_o[l*LaneW+:LaneW]     = data_rd[l][data_row_q];
      assign rcheck_o[l*CheckW+:CheckW]  = check_rd_sel[CheckW-1:0];
    end
  end else begin : gen_asap7_none
    $fatal(1, "od_ram_1p: no ASAP7 macro mapping for this Depth, Width, Lanes and CheckW");
  end
`else
  // ------------------------------------------------------------------------------------------
  // Behavioural model
  // ------------------------------------------------------------------------------------------
  logic [    Width-1:0] mem_q   [Depth];
  logic [CheckBits-1:0] check_q [Depth];
  logic [    Width-1:0] rdata_q;
  logic [CheckBits-1:0] rcheck_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (lane_we_i[l]) begin
          mem_q[addr_i][l*LaneW+:LaneW]     <= wdata_i[l*LaneW+:LaneW];
          check_q[addr_i][l*CheckW+:CheckW] <= wcheck_i[l*CheckW+:CheckW];
        end
      end
    end
  end

  // Read data only in the cycle after a read, as the macros give it.
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_q  <= mem_q[addr_i];
      rcheck_q <= check_q[addr_i];
    end else begin
      rdata_q  <= 'x;
      rcheck_q <= 'x;
    end
  end

  assign rdata_o  = rdata_q;
  assign rcheck_o = rcheck_q;
`endif

`ifdef OD_ASSERT_ON
  // The address of an access lies inside the array (Depth need not be a power of two).
  a_addr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!req_i || (32'(addr_i) < Depth)));
`endif

endmodule
