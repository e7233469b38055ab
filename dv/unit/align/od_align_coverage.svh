// od_align_coverage: functional coverage of the align unit's stimulus and responses. Read
// the results from the coverage data file with verilator_coverage.
//   cg_instr: per consumed instruction: start halfword x length, straddle, predicted-taken
//             cut (x length and x start halfword), fault (x straddle), issue slot, cut
//             instruction (none, BTB mark, loop end) x slot and x start halfword.
//   cg_line:  per accepted line: first x last valid halfword, taken-cut position, fault,
//             line ending in the first half of a straddling instruction.
//   cg_cycle: per cycle: valid count x issue count, queue occupancy including full, redirect
//             x full queue, x half present straddling instruction, x line in F2 and x issue
//             count, full queue x issue count, queue line in which the presented instructions end
//             (1 to 4).
class od_align_coverage;
  covergroup cg_instr with function sample (
      bit [1:0] start_hw,
      bit compressed,
      bit straddle,
      bit taken,
      bit fault,
      bit slot,
      bit [1:0] cut
  );
    cp_start: coverpoint start_hw;
    cp_len: coverpoint compressed {bins len32 = {0}; bins len16 = {1};}
    cp_straddle: coverpoint straddle;
    cp_taken: coverpoint taken;
    cp_fault: coverpoint fault;
    cp_slot: coverpoint slot;
    cp_cut: coverpoint cut {bins none = {0}; bins pred = {1}; bins loop = {2};}
    x_cut_slot: cross cp_cut, cp_slot;
    x_cut_start: cross cp_cut, cp_start;
    x_start_len: cross cp_start, cp_len;
    x_taken_len: cross cp_taken, cp_len;
    x_taken_start: cross cp_taken, cp_start;
    x_fault_straddle: cross cp_fault, cp_straddle;
    x_slot_len: cross cp_slot, cp_len;
    x_slot_taken: cross cp_slot, cp_taken;
  endgroup

  // first_last is {first, last}; taken_last is last for a taken-cut line, else 4
  covergroup cg_line with function sample (
      bit [3:0] first_last, bit [2:0] taken_last, bit fault, bit straddles
  );
    cp_first_last: coverpoint first_last {
      bins range[] = {4'h0, 4'h1, 4'h2, 4'h3, 4'h5, 4'h6, 4'h7, 4'ha, 4'hb, 4'hf};
    }
    cp_taken_last: coverpoint taken_last {bins at[] = {[0 : 3]};}
    cp_fault: coverpoint fault;
    cp_straddles: coverpoint straddles;
  endgroup

  // nvalid_issue is {valid count, issue count}
  covergroup cg_cycle with function sample (
      bit [1:0] issue,
      bit [3:0] nvalid_issue,
      bit [2:0] occ,
      bit full,
      bit redirect,
      bit half,
      bit line_in,
      bit [2:0] reach
  );
    cp_issue: coverpoint issue {bins none = {0}; bins one = {1}; bins two = {2};}
    cp_nvalid_issue: coverpoint nvalid_issue {
      bins v0_i0 = {4'h0};
      bins v1_i0 = {4'h4};
      bins v1_i1 = {4'h5};
      bins v2_i0 = {4'h8};
      bins v2_i1 = {4'h9};
      bins v2_i2 = {4'ha};
    }
    cp_occ: coverpoint occ {
      bins empty = {0};
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four_or_more = {[4 : 7]};
    }
    cp_full: coverpoint full;
    cp_redirect: coverpoint redirect;
    cp_half: coverpoint half;
    cp_line_in: coverpoint line_in;
    cp_reach: coverpoint reach {bins line[] = {[1 : 4]};}
    x_redirect_issue: cross cp_redirect, cp_issue;
    x_redirect_full: cross cp_redirect, cp_full;
    x_redirect_half: cross cp_redirect, cp_half;
    x_redirect_line: cross cp_redirect, cp_line_in;
    x_full_issue: cross cp_full, cp_issue;
  endgroup

  function new();
    cg_instr = new();
    cg_line = new();
    cg_cycle = new();
  endfunction
endclass
