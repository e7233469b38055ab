// od_align_if: the align unit's ports as seen by the testbench classes. fq_count is widened
// to 8 bits so that the classes do not depend on the configuration.
interface od_align_if;
  import od_pkg::*;
  // flush from the back end
  od_redirect_t    redirect;
  // fetch line (end of F2) and the occupancy returned to fetch
  logic            line_valid;
  logic [31:0]     line_pc;
  logic [63:0]     line_data;
  logic            line_fault;
  logic            line_taken;
  logic            line_loop;
  logic [1:0]      line_last;
  logic [31:0]     line_target;
  logic            line_next_valid;  // the next line as a second entry
  logic [63:0]     line_next_data;
  logic            line_next_fault;
  logic [1:0]      line_next_last;
  logic            line_next_taken;
  logic            line_next_loop;
  logic [31:0]     line_next_target;
  logic [7:0]      fq_count;
  // D stage
  od_fetch_instr_t instr [NUM_SLOTS];
  logic [1:0]      issue_count;
endinterface
