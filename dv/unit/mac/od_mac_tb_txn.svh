// od_mac_tb_txn: one custom-0 operation as the issue stage hands it to the MAC unit.
//
// Holds the operation kind, its option bits (saturating form; for ACC.EXT the result format,
// rounding mode, saturation and shift), the accumulator indices, the instruction fields
// rs1, rs2 and rd, and the GPR operands a (value of rs1) and b (value of rs2). set_fields()
// builds the fields from the kind and options as the DSP extension chapter encodes them
// (must-be-zero fields zero); fix_operands() keeps the operands consistent with a register
// file (x0 reads 0; one register named twice reads one value) for the operands the
// operation uses; unused operands carry random values that the unit must ignore. encode()
// gives the 32-bit instruction for the reference model. The scoreboard records whether the
// operation read an accumulator forwarded from the operation in W (fwd).
class od_mac_tb_txn;
  int unsigned     id;
  od_mac_tb_kind_e kind;
  bit              sat;          // saturating form (odd funct3), or ACC.EXT(.P) rs2-field[2]
  bit              fmt;          // ACC.EXT: 0 32-bit result, 1 16-bit result (sub)
  bit        [1:0] rnd;          // ACC.EXT, ACC.EXT.P, ACC.RND: 00 truncate, 01 two's
                                 // complement, 10 convergent
  bit        [4:0] shift;        // ACC.EXT(.P) rs1-field, ACC.SRA/SLL/RND rs2-field
  bit        [1:0] acc;          // destination accumulator (rd[1:0])
  bit        [1:0] src;          // source accumulator of ACC.ADD and ACC.EXT (ACC.EXT.P: k)
  bit        [4:0] rd;
  bit        [4:0] rs1;
  bit        [4:0] rs2;
  bit       [31:0] a;
  bit       [31:0] b;
  // directed operations with a value given by the specification's worked examples, which
  // hold when the source accumulator has the example's value (the operations setting it may
  // have been squashed)
  bit              has_spec;
  bit  [ACC_W-1:0] spec_acc;
  bit       [31:0] spec_gpr;
  bit              spec_v;
  bit              spec_any_acc; // the example holds whatever the accumulators hold
  // filled in by the driver when the operation leaves E2
  bit              fwd;          // depends on the accumulator written by the operation in W
  bit              fwd_from_arith;  // and that operation was a multiply-accumulate form

  function new(int unsigned id_i);
    id = id_i;
  endfunction

  // Multiply-accumulate forms (funct3 000/001, 100/101, 110/111), with a saturating form.
  function bit is_arith();
    return kind <= K_DOT4_BSU || kind >= K_MACWL_Q;
  endfunction

  // ACC.EXT (the operation with format, rounding and saturation options)
  function bit is_ext();
    return kind == K_ACC_EXT;
  endfunction

  // Operations with a GPR result: ACC.EXT, ACC.EXT.P, MULHR.WQ, MULHRC.WQ.
  function bit is_gpr();
    return kind == K_ACC_EXT || kind == K_ACC_EXTP || kind == K_MULHR || kind == K_MULHRC;
  endfunction

  function bit writes_acc();
    return !is_gpr();
  endfunction

  // Operations that read their destination accumulator before writing it.
  function bit reads_dst();
    case (kind)
      K_MUL2_H, K_MUL2_HQ, K_MULWW_Q, K_ACC_CLR, K_ACC_WLO: return 1'b0;
      default: return !is_gpr();
    endcase
  endfunction

  // Operations that read a source accumulator (ACC.EXT.P: src and src + 1).
  function bit reads_src();
    return (kind == K_ACC_ADD) || (kind == K_ACC_EXT) || (kind == K_ACC_EXTP);
  endfunction

  // True where this operation reads (or, for the write-only forms, overwrites) an accumulator
  // that older writes.
  function bit depends_on(od_mac_tb_txn older);
    if (older == null || !older.writes_acc()) return 1'b0;
    if (reads_src() && (src == older.acc)) return 1'b1;
    if (kind == K_ACC_EXTP && ((src | 2'd1) == older.acc)) return 1'b1;
    if (writes_acc() && (acc == older.acc)) return 1'b1;
    return 1'b0;
  endfunction

  function bit [2:0] funct3();
    if (kind <= K_DOT4_BSU) return sat ? 3'b001 : 3'b000;
    if (kind >= K_DOT4_BUU) return sat ? 3'b111 : 3'b110;
    if (kind >= K_MACWL_Q) return sat ? 3'b101 : 3'b100;
    if (is_gpr()) return 3'b011;
    return 3'b010;
  endfunction

  function bit [2:0] sub();
    case (kind)
      K_ACC_EXT: return {2'b00, fmt};
      K_ACC_EXTP: return 3'd2;
      K_MULHR: return 3'd3;
      K_MULHRC: return 3'd4;
      K_ACC_RND: return 3'd6;
      default: ;
    endcase
    if (kind <= K_DOT4_BSU) return 3'(kind - K_MAC2_H);
    if (kind >= K_DOT4_BUU) return 3'(kind - K_DOT4_BUU);
    if (kind >= K_MACWL_Q) return 3'(kind - K_MACWL_Q);
    return 3'(kind - K_ACC_CLR);
  endfunction

  // Accumulator index the decoder presents on e1_acc_src_i: the source field for ACC.ADD,
  // ACC.EXT and ACC.EXT.P, the destination for every other operation.
  function bit [1:0] acc_src_idx();
    return reads_src() ? src : acc;
  endfunction

  // Random GPR number for an operand field.
  static function bit [4:0] rand_gpr();
    return (urand(0, 15) == 0) ? 5'd0 : 5'(urand(1, 31));
  endfunction

  // Builds rd, rs1 and rs2 from the kind and the options.
  function void set_fields();
    case (kind)
      K_ACC_EXT, K_ACC_EXTP: begin
        if (kind == K_ACC_EXTP) src[0] = 1'b0;
        rd  = 5'(urand(1, 31));
        rs1 = shift;
        rs2 = {rnd, sat, src};
      end
      K_ACC_RND: begin
        rd  = {3'b000, acc};
        rs1 = {3'b000, rnd};
        rs2 = shift;
      end
      K_MULHR, K_MULHRC: begin
        rd  = 5'(urand(1, 31));
        rs1 = rand_gpr();
        rs2 = rand_gpr();
      end
      K_ACC_CLR: begin
        rd  = {3'b000, acc};
        rs1 = 5'd0;
        rs2 = 5'd0;
      end
      K_ACC_WLO, K_ACC_WHI: begin
        rd  = {3'b000, acc};
        rs1 = rand_gpr();
        rs2 = 5'd0;
      end
      K_ACC_SRA, K_ACC_SLL: begin
        rd  = {3'b000, acc};
        rs1 = 5'd0;
        rs2 = shift;
      end
      K_ACC_ADD: begin
        rd  = {3'b000, acc};
        rs1 = {3'b000, src};
        rs2 = 5'd0;
      end
      default: begin
        rd  = {3'b000, acc};
        rs1 = rand_gpr();
        rs2 = rand_gpr();
      end
    endcase
    if (!is_ext()) fmt = 1'b0;
    if (!is_ext() && kind != K_ACC_EXTP && kind != K_ACC_RND) rnd = 2'b00;
    if (!is_arith() && !is_ext() && kind != K_ACC_EXTP) sat = 1'b0;
  endfunction

  // Makes the used operands those of a register file.
  function void fix_operands();
    if (is_arith() || kind == K_MULHR || kind == K_MULHRC) begin
      if (rs1 == 5'd0) a = 32'd0;
      if (rs2 == 5'd0) b = 32'd0;
      if (rs1 == rs2) b = a;
    end else if (kind == K_ACC_WLO || kind == K_ACC_WHI) begin
      if (rs1 == 5'd0) a = 32'd0;
    end
  endfunction

  function bit [31:0] encode();
    return {4'b0000, sub(), rs2, rs1, funct3(), rd, 7'b000_1011};
  endfunction

  function string sprint();
    return $sformatf(
        {
          "#%0d %s sat=%0d fmt=%0d rnd=%0d shift=%0d acc=a%0d src=a%0d", " a=%08x b=%08x insn=%08x"
        },
        id,
        kind.name(),
        sat,
        fmt,
        rnd,
        shift,
        acc,
        src,
        a,
        b,
        encode()
    );
  endfunction
endclass
