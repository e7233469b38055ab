// od_fpu_lzc: leading-zero count as a binary priority-encoder tree.
//
// count_o is the number of zero bits above the most significant one of data_i (Width when
// data_i is zero); zero_o is set when data_i is zero. The input is padded at the bottom with a
// one (then zeros) to a power of two, so the tree never needs a separate all-zero count.
// Each tree level merges two neighbouring groups: the upper group's count when it holds a
// one, else the lower group's count with the upper group's size added as the new top bit.
// Depth: log2 of the padded width levels of a 2:1 multiplexer. Combinational.
module od_fpu_lzc #(
  parameter int unsigned Width = 24,
  localparam int unsigned CountW = $clog2(Width + 1)
) (
  input  logic [Width-1:0]  data_i,
  output logic [CountW-1:0] count_o,
  output logic              zero_o
);

  localparam int unsigned Levels = CountW;
  localparam int unsigned PadW = 1 << Levels;

  if (Width < 2) begin : gen_width_check
    $fatal(1, "od_fpu_lzc: Width must be at least 2");
  end

  logic [PadW-1:0] padded;

  if (PadW - Width > 1) begin : gen_pad_long
    assign padded = {data_i, 1'b1, {(PadW - Width - 1) {1'b0}}};
  end else begin : gen_pad_one
    assign padded = {data_i, 1'b1};
  end

  // Level l has PadW >> l groups of 2^l bits; group 0 is the most significant.
  for (genvar l = 0; l <= Levels; l++) begin : gen_level
    localparam int unsigned Groups = PadW >> l;
    logic [Groups-1:0] has_one;

    if (l == 0) begin : gen_leaf
      for (genvar g = 0; g < Groups; g++) begin : gen_bit
        assign has_one[g] = padded[PadW-1-g];
      end
    end else begin : gen_node
      logic [l-1:0] count[Groups];
      for (genvar g = 0; g < Groups; g++) begin : gen_merge
        assign has_one[g] = gen_level[l-1].has_one[2*g] | gen_level[l-1].has_one[2*g+1];
        if (l == 1) begin : gen_first
          assign count[g] = !gen_level[l-1].has_one[2*g];
        end else begin : gen_upper
          assign count[g] = gen_level[l-1].has_one[2*g] ?
              {1'b0, gen_level[l-1].gen_node.count[2*g]} :
              {1'b1, gen_level[l-1].gen_node.count[2*g+1]};
        end
      end
    end
  end

  assign count_o = gen_level[Levels].gen_node.count[0];
  assign zero_o = (data_i == '0);

  // The padding guarantees a one in the padded vector.
  logic unused_root;
  assign unused_root = gen_level[Levels].has_one[0];

endmodule
