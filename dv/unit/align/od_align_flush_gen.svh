// od_align_flush_gen: random redirects of the front end (mispredict, trap entry or return),
// at any time, more often while the queue is full or holds only the first half of a
// straddling 32-bit instruction. The redirect pc is any halfword.
class od_align_flush_gen;
  int unsigned permille;        // chance per cycle
  int unsigned permille_full;   // chance per cycle while the queue is full
  int unsigned permille_half;   // chance per cycle while a straddling instruction is half present
  od_align_stream_gen gen;

  function new(od_align_stream_gen gen_i);
    gen = gen_i;
    permille = 10;
    permille_full = 60;
    permille_half = 60;
  endfunction

  function void decide(bit full, bit half, output bit valid, output logic [31:0] pc);
    int unsigned p;
    p = permille;
    if (full && (permille_full > p)) begin
      p = permille_full;
    end
    if (half && (permille_half > p)) begin
      p = permille_half;
    end
    valid = ($urandom_range(999) < p);
    pc = gen.random_pc();
  endfunction
endclass
