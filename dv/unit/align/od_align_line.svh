// od_align_line: one fetch line as od_fetch hands it to the align unit. pc is the pc of the
// first valid halfword; halfwords pc[2:1] to last are valid; taken marks a predicted-taken
// instruction whose last halfword is last, with its target (loop: the mark is a hardware-loop
// end, else a BTB prediction). A mark on the first half of a 32-bit instruction cuts it. A
// faulting line holds zero data.
class od_align_line;
  logic [31:0] pc;
  logic [63:0] data;
  bit          fault;
  bit          taken;
  bit          loop;
  bit [1:0]    last;
  logic [31:0] target;
  int unsigned id;         // sequence number of the line in the whole test
  bit          straddles;  // the last valid halfword is the lower half of a 32-bit instruction

  function bit [1:0] first();
    return pc[2:1];
  endfunction

  function string sprint();
    return $sformatf(
        "line %0d pc %08h data %016h first %0d last %0d fault %0b taken %0b loop %0b tgt %08h",
        id,
        pc,
        data,
        first(),
        last,
        fault,
        taken,
        loop,
        target
    );
  endfunction
endclass
