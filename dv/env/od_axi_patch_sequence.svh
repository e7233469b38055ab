// od_axi_patch_sequence: memory words rewritten through the AXI slave port while a program
// runs, for the tests of code modified behind the core's back.
//
// For a program that defines axi_patch_table (words: count n, then n pairs of a 4-byte
// aligned TCM destination address and a source address in the program image) and
// axi_patch_at (the first instruction of a delay loop of at most 16 bytes): once the
// reference model's pc is in that loop (every older instruction retired), for each pair in
// table order the source word (read from the reference model's memory, so new code can be
// assembled as data) is written to the destination as one 64-bit beat whose strobes select
// the addressed word, through the AXI master agent; when its B response arrives the word is
// also written into the reference model's memory. The program does not read or fetch the
// words before the writes are done (it waits in its delay loop). A response other than OKAY
// fails.
class od_axi_patch_sequence;
  od_env env;
  int unsigned table_addr;
  int unsigned at_pc;

  function new(od_env env);
    this.env = env;
  endfunction

  function bit enabled();
    return od_model_elf_symbol("axi_patch_table", table_addr) != 0 &&
        od_model_elf_symbol("axi_patch_at", at_pc) != 0;
  endfunction

  task run();
    int unsigned n;
    logic [31:0] addr;
    logic [31:0] word;
    logic [63:0] data[$];
    logic [7:0] strb[$];
    logic [1:0] resp;
    n = od_model_read_mem(table_addr);
    // Two instructions may retire in a cycle, so the model's pc is compared with a window:
    // the program's delay loop starts at axi_patch_at and lies within 16 bytes of it.
    while (od_model_get_pc() - at_pc >= 16 && !env.sb.failed) @(posedge env.axi_mst.vif.clk_i);
    for (int unsigned i = 0; i < n; i++) begin
      addr = od_model_read_mem(table_addr + 4 + 8 * i);
      word = od_model_read_mem(od_model_read_mem(table_addr + 8 + 8 * i));
      data = {addr[2] ? {word, 32'h0} : {32'h0, word}};
      strb = {addr[2] ? 8'hf0 : 8'h0f};
      env.axi_mst.write_burst('0, {addr[31:3], 3'b000}, 3'd3, `OD_AXI_BURST_INCR, data, strb, resp);
      if (resp != `OD_AXI_RESP_OKAY) begin
        env.sb.fail($sformatf("AXI patch of %08x: response %0d", addr, resp));
        return;
      end
      od_model_write_mem(addr, word);
    end
    $display("[tb] AXI patch: %0d words written after pc %08x", n, at_pc);
  endtask
endclass
