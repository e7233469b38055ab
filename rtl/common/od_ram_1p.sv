// od_ram_1p: single-port synchronous RAM technology wrapper with byte-enable write.
//
// One access per cycle: req_i with we_i = 0 reads addr_i, and rdata_o holds the word from the
// next cycle until the next read (a write or an idle cycle leaves it unchanged). req_i with
// we_i = 1 writes the bytes of wdata_i selected by be_i; be_i bit i covers bits [8i+7:8i]
// (the last lane is partial when Width is not a multiple of 8). No reset of the contents.
//
// Technology: the behavioural model keeps its array in mem_q (logic [Width-1:0]
// mem_q [Depth]) so a testbench can load and inspect it hierarchically. Setting TechAsap7
// (or defining OD_TECH_ASAP7) maps the array onto ASAP7 fakeram_512x8 macros: one macro per
// byte lane and per 512 words, so byte writes need no mask; a read holds rdata_o only for
// the cycle after it. The mapping needs Width to be a multiple of 8.
module od_ram_1p #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 64,
  parameter bit TechAsap7 = 1'b0,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned BeW = (Width + 7) / 8
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  // access port: request, write enable, word address, write data and byte enables
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  input  logic [  BeW-1:0] be_i,
  // read data, valid from the cycle after a read request
  output logic [Width-1:0] rdata_o
);

`ifdef OD_TECH_ASAP7
  localparam bit UseAsap7 = 1'b1;
`else
  localparam bit UseAsap7 = TechAsap7;
`endif

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  if (Depth < 1) begin : gen_depth_check
    $fatal(1, "od_ram_1p: Depth must be at least 1");
  end
  if (Width < 1) begin : gen_width_check
    $fatal(1, "od_ram_1p: Width must be at least 1");
  end

  if (UseAsap7) begin : gen_asap7
    localparam int unsigned MacroDepth = 512;
    localparam int unsigned MacroAw = 9;
    localparam int unsigned Tiles = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned TileW = (Tiles > 1) ? $clog2(Tiles) : 1;

    logic [  TileW-1:0] tile;
    logic [  TileW-1:0] tile_q;
    logic [MacroAw-1:0] macro_addr;
    logic [  Width-1:0] tile_rdata[Tiles];

    if ((Width % 8) != 0) begin : gen_width8_check
      $fatal(1, "od_ram_1p: the ASAP7 mapping needs Width to be a multiple of 8");
    end

    if (Tiles > 1) begin : gen_tiles
      assign tile = addr_i[AddrW-1:MacroAw];
      assign macro_addr = addr_i[MacroAw-1:0];
    end else begin : gen_one_tile
      assign tile = '0;
      assign macro_addr = MacroAw'(addr_i);
    end

    // Tile of the last read, selecting the read data in the following cycle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tile_q <= '0;
      end else if (req_i && !we_i) begin
        tile_q <= tile;
      end
    end

    for (genvar t = 0; t < Tiles; t++) begin : gen_tile
      for (genvar l = 0; l < BeW; l++) begin : gen_lane
        logic ce;
        // A lane of a write is enabled only where its byte enable is set.
        assign ce = req_i && (tile == TileW'(t)) && (!we_i || be_i[l]);

        fakeram_512x8 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_i[8*l+:8]),
          .rd_out (tile_rdata[t][8*l+:8])
        );
      end
    end

    assign rdata_q = tile_rdata[tile_q];
  end else begin : gen_behav
    // Bit mask of the enabled byte lanes.
    logic [Width-1:0] wmask;

    always_comb begin
      for (int unsigned i = 0; i < Width; i++) begin
        wmask[i] = be_i[i>>3];
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= (mem_q[addr_i] & ~wmask) | (wdata_i & wmask);
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

`ifdef OD_ASSERT_ON
  // The address of an access lies inside the array (Depth need not be a power of two).
  a_addr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!req_i || (32'(addr_i) < Depth)));
`endif

endmodule
