// od_trace_flow: a random retirement flow for od_trace_tb and the bench's own check of the
// byte stream it gives, written from the trace page and the two specifications it cites.
//
// The flow: 32-bit ADDI, 16-bit C.ADDI and 32-bit BEQ (taken or not), each with the pc the
// previous one continues at, so the only trace events are branch-map bits (no jump, trap,
// loop or privilege change). The check parses the stream into encapsulated packets (header
// byte: payload length [4:0], flow [6:5] and extend [7] both 0; 0x00 a null packet), extends
// each payload by the sign of its last byte, and decodes it with the trace page's parameters
// (iaddress_lsb_p 1, so 31 address bits; privilege 2 bits; no time, no context):
//   format 3 subformat 0 (start): [4] branch, [6:5] privilege, [37:7] address;
//   format 3 subformat 3 (support): [4] ienable, [5] encoder_mode, [7:6] qual_status
//     (0 no_change, 1 ended_rep, 2 trace_lost, 3 ended_ntr);
//   format 1: [6:2] branches (0: a full map of 31 bits, no address), the map (1, 3, 7, 15 or
//     31 bits for 1, 2..3, 4..7, 8..15, 16..31 branches), then the differential address;
//   format 2: [32:2] the differential address.
// Expected for a flow whose qualified instructions are the first nq: a support packet with
// no_change and a start packet at instruction 0 (its branch bit that of instruction 0), the
// branch outcomes of instructions 1 .. nq - 1 in order in the branch maps (0 taken), no other
// packet until the last qualified instruction is reported with its address (format 1 with the
// pending map or format 2, the address that of instruction nq - 1), then a support packet with
// ended_rep, and nothing but null bytes after it. A stream that ends inside a packet, or
// without that support packet, fails.
class od_trace_flow;
  localparam int unsigned PayloadBits = 256;

  typedef struct {
    logic [31:0] pc;
    logic [31:0] insn;
    logic [31:0] npc;
    bit          branch;
    bit          taken;
  } retire_t;

  retire_t q[$];
  string   msg;

  // n retirements from pc 0x8000_4000 on
  function void generate_flow(int unsigned n);
    logic [31:0] pc;
    pc = 32'h8000_4000;
    q.delete();
    for (int unsigned k = 0; k < n; k++) begin
      retire_t r;
      int unsigned pick;
      pick = $urandom_range(99);
      r.pc = pc;
      r.branch = 0;
      r.taken = 0;
      if (pick < 45) begin
        r.insn = 32'h0015_0513;  // addi a0, a0, 1
        r.npc = pc + 4;
      end else if (pick < 65) begin
        r.insn = 32'h0000_0505;  // c.addi a0, 1
        r.npc = pc + 2;
      end else begin
        int signed off;
        logic [12:0] imm;
        r.branch = 1;
        r.taken = ($urandom_range(1) != 0);
        // a target within 512 bytes, kept inside 0x8000_2000 .. 0x8000_6000
        off = 2 * int'($urandom_range(256, 1));
        if ((pc > 32'h8000_5000) || ((pc >= 32'h8000_3000) && ($urandom_range(1) != 0))) begin
          off = -off;
        end
        // a taken branch to pc + 4 would read as not taken (pc_wdata = pc + length)
        if (off == 4) off = 6;
        imm = 13'(off);
        r.insn = {imm[12], imm[10:5], 5'd11, 5'd10, 3'b000, imm[4:1], imm[11], 7'h63};
        r.npc = r.taken ? pc + 32'(off) : pc + 4;
      end
      q.push_back(r);
      pc = r.npc;
    end
  endfunction

  // Map width of a format 1 packet with count branches (0: full, 31).
  static function int unsigned map_width(int unsigned count);
    if (count == 0) return 31;
    if (count == 1) return 1;
    if (count <= 3) return 3;
    if (count <= 7) return 7;
    if (count <= 15) return 15;
    return 31;
  endfunction

  // The bytes of the stream; true when it matches the first nq instructions of the flow.
  function bit check(byte unsigned bytes[$], int unsigned nq);
    int unsigned pos;
    int unsigned npkt;
    bit          started;
    bit          ended;
    bit          addr_seen;     // the last qualified instruction reported with its address
    logic [31:0] last_addr;
    int unsigned next_br;       // next qualified instruction whose outcome is expected
    int unsigned fmt;
    int unsigned sub;
    logic [PayloadBits-1:0] p;
    msg = "";
    pos = 0;
    npkt = 0;
    started = 0;
    ended = 0;
    addr_seen = 0;
    last_addr = '0;
    next_br = 1;
    while (pos < bytes.size()) begin
      int unsigned h;
      int unsigned len;
      h = 32'(bytes[pos]);
      pos++;
      if (h == 0) continue;
      if (ended) begin
        msg = $sformatf("packet after the ended_rep support packet (byte %0d)", pos - 1);
        return 0;
      end
      len = h & 32'h1f;
      if ((h & 32'he0) != 0 || len == 0) begin
        msg = $sformatf("header byte %02x at byte %0d", h, pos - 1);
        return 0;
      end
      if (pos + len > bytes.size()) begin
        msg = $sformatf(
            "the stream ends inside a packet: %0d of its %0d payload bytes (byte %0d)",
            bytes.size() - pos,
            len,
            pos - 1
        );
        return 0;
      end
      p = '0;
      for (int unsigned b = 0; b < len; b++) p[8*b+:8] = bytes[pos+b];
      for (int unsigned b = 8 * len; b < PayloadBits; b++) p[b] = bytes[pos+len-1][7];
      pos += len;
      npkt++;
      fmt = 32'(p[1:0]);
      sub = 32'(p[3:2]);
      if (fmt == 3 && sub == 3) begin
        if (!started && p[7:6] == 2'd0) continue;  // no_change before the start packet
        if (started && addr_seen && p[7:6] == 2'd1) begin
          ended = 1;
          continue;
        end
        msg = $sformatf(
            "support packet %0d: qual_status %0d%s",
            npkt,
            p[7:6],
            addr_seen ? "" : " before the last instruction was reported"
        );
        return 0;
      end
      if (fmt == 3 && sub == 0) begin
        if (started) begin
          msg = $sformatf("second start packet (packet %0d)", npkt);
          return 0;
        end
        started = 1;
        last_addr = {p[37:7], 1'b0};
        if (last_addr != q[0].pc) begin
          msg =
              $sformatf("start address %08x, the first instruction is at %08x", last_addr, q[0].pc);
          return 0;
        end
        if (q[0].branch && (p[4] != !q[0].taken)) begin
          msg = "start packet: branch bit of the first instruction";
          return 0;
        end
        continue;
      end
      if (!started || (fmt != 1 && fmt != 2)) begin
        msg = $sformatf(
            "packet %0d: format %0d subformat %0d %s",
            npkt,
            fmt,
            sub,
            started ? "not expected" : "before the start packet"
        );
        return 0;
      end
      if (addr_seen) begin
        msg = $sformatf("packet %0d after the address of the last instruction", npkt);
        return 0;
      end
      if (fmt == 1) begin
        int unsigned count;
        int unsigned width;
        count = 32'(p[6:2]);
        width = map_width(count);
        for (int unsigned b = 0; b < ((count == 0) ? 31 : count); b++) begin
          while (next_br < nq && !q[next_br].branch) next_br++;
          if (next_br >= nq) begin
            msg =
                $sformatf("packet %0d: branch-map bit %0d beyond the qualified branches", npkt, b);
            return 0;
          end
          if (p[7+b] != !q[next_br].taken) begin
            msg = $sformatf(
                "packet %0d: branch-map bit %0d is %0b for the branch at %08x (%s)",
                npkt,
                b,
                p[7+b],
                q[next_br].pc,
                q[next_br].taken ? "taken" : "not taken"
            );
            return 0;
          end
          next_br++;
        end
        if (count != 0) begin
          logic [31:0] diff;
          diff = {p[7+width+:31], 1'b0};
          last_addr = last_addr + diff;
          addr_seen = 1;
        end
      end else begin
        logic [31:0] diff;
        diff = {p[32:2], 1'b0};
        last_addr = last_addr + diff;
        addr_seen = 1;
      end
      if ($test$plusargs("flow_debug")) begin
        $display("packet %0d: format %0d len %0d payload %h", npkt, fmt, len, p[95:0]);
      end
      if (addr_seen && last_addr != q[nq-1].pc) begin
        msg = $sformatf(
            "packet %0d reports %08x, the last qualified instruction is at %08x",
            npkt,
            last_addr,
            q[nq-1].pc
        );
        return 0;
      end
    end
    while (next_br < nq && !q[next_br].branch) next_br++;
    if (!started) msg = "no start packet";
    else if (next_br < nq) msg = $sformatf("the branch at %08x is not in the trace", q[next_br].pc);
    else if (!addr_seen) msg = "the last qualified instruction is not reported with its address";
    else if (!ended) msg = "the stream ends without the ended_rep support packet";
    return msg == "";
  endfunction
endclass
