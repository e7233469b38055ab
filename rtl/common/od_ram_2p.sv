// od_ram_2p: 1R1W synchronous RAM technology wrapper with byte-enable write.
//
// Read port: rd_req_i reads rd_addr_i; rd_data_o holds the word from the next cycle until the
// next read. Write port: wr_req_i writes the bytes of wr_data_i selected by wr_be_i at the
// clock edge; wr_be_i bit i covers bits [8i+7:8i] (the last lane is partial when Width is not
// a multiple of 8). A read and a write of the same address in one cycle return the old word.
// No reset of the contents.
//
// Technology: the behavioural model keeps its array in mem_q (logic [Width-1:0]
// mem_q [Depth]) so a testbench can load and inspect it hierarchically, for example from
// an initial block before reset. Setting TechAsap7 (or defining OD_TECH_ASAP7) selects the
// ASAP7 macro mapping, which is NOT YET MAPPED: elaboration stops with a fatal error rather
// than falling back to the behavioural model.
module od_ram_2p #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 64,
  parameter bit TechAsap7 = 1'b0,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned BeW = (Width + 7) / 8
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  // read port: request and word address; data from the cycle after the request
  input  logic             rd_req_i,
  input  logic [AddrW-1:0] rd_addr_i,
  output logic [Width-1:0] rd_data_o,
  // write port: request, word address, data and byte enables
  input  logic             wr_req_i,
  input  logic [AddrW-1:0] wr_addr_i,
  input  logic [Width-1:0] wr_data_i,
  input  logic [  BeW-1:0] wr_be_i
);

`ifdef OD_TECH_ASAP7
  localparam bit UseAsap7 = 1'b1;
`else
  localparam bit UseAsap7 = TechAsap7;
`endif

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rd_data_q;

  if (Depth < 1) begin : gen_depth_check
    $fatal(1, "od_ram_2p: Depth must be at least 1");
  end
  if (Width < 1) begin : gen_width_check
    $fatal(1, "od_ram_2p: Width must be at least 1");
  end

  if (UseAsap7) begin : gen_asap7
    // Stop at elaboration, and again at time 0 for a simulator that was told to continue
    // past elaboration errors: this branch has no model and must never run.
    $fatal(1, "od_ram_2p: the ASAP7 macro mapping is not yet implemented");
    initial begin
      $fatal(1, "od_ram_2p: the ASAP7 macro mapping is not yet implemented");
    end
  end else begin : gen_behav
    // Bit mask of the enabled byte lanes.
    logic [Width-1:0] wmask;

    always_comb begin
      for (int unsigned i = 0; i < Width; i++) begin
        wmask[i] = wr_be_i[i>>3];
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_req_i) begin
        mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wmask) | (wr_data_i & wmask);
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_req_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end
  end

  assign rd_data_o = rd_data_q;

`ifdef OD_ASSERT_ON
  // The addresses of both ports lie inside the array (Depth need not be a power of two).
  a_rd_addr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!rd_req_i || (32'(rd_addr_i) < Depth)));
  a_wr_addr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!wr_req_i || (32'(wr_addr_i) < Depth)));
`endif

endmodule
