// od_fpu_tb_source: the vector source. Reads the vector file written by gen_vectors.py, one
// vector a line as seven hexadecimal fields (op rm a b c result fflags), and holds the vectors
// in file order; a vector's index is its position in the file, from 0.
class od_fpu_tb_source;
  od_fpu_tb_vector vectors[$];

  // Returns the number of vectors read, or -1 when the file is missing or malformed.
  function int load(string path);
    int          fd;
    int          n;
    int          line_no;
    string       line;
    int unsigned op;
    int unsigned rm;
    int unsigned a;
    int unsigned b;
    int unsigned c;
    int unsigned result;
    int unsigned fflags;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("fpu: ERROR: cannot open vector file %s", path);
      return -1;
    end
    line_no = 0;
    forever begin
      od_fpu_tb_vector v;
      n = $fgets(line, fd);
      if (n == 0) break;
      line_no++;
      if (line == "\n") continue;
      n = $sscanf(line, "%h %h %h %h %h %h %h", op, rm, a, b, c, result, fflags);
      if (n != 7 || op > int'(FPU_CLASS) || rm > 4 || fflags > 31) begin
        $display("fpu: ERROR: malformed line %0d in %s: %s", line_no, path, line);
        $fclose(fd);
        return -1;
      end
      v        = new();
      v.index  = vectors.size();
      v.op     = od_fpu_op_e'(op[4:0]);
      v.rm     = rm[2:0];
      v.a      = a;
      v.b      = b;
      v.c      = c;
      v.result = result;
      v.fflags = fflags[4:0];
      v.kills  = 0;
      vectors.push_back(v);
    end
    $fclose(fd);
    return vectors.size();
  endfunction

  function int unsigned size();
    return vectors.size();
  endfunction

  function od_fpu_tb_vector get(int unsigned index);
    return vectors[index];
  endfunction
endclass
