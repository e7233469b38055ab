// od_tcm_init: initialization engine of a TCM with ECC: writes every word of every bank once
// after reset, so that every word holds a valid code word before its first read.
//
// busy_o is high in the first cycle after reset, in which the engine samples en_i (a
// configuration input, held static). With en_i high it stays busy for Words more cycles,
// word_o stepping from 0 to Words - 1 (one word per cycle in every bank at once, write_o
// high), and done_o rises in the cycle after the last write and stays high until the next
// reset: busy for Words + 1 cycles from reset. With en_i low busy_o falls after the first
// cycle and done_o stays low. busy_o is a flop (reset to 1). The TCM refuses both its ports
// while busy_o is high.
module od_tcm_init #(
  parameter int unsigned Words = 256,
  localparam int unsigned WordAW = (Words > 1) ? $clog2(Words) : 1
) (
  input  logic              clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic              rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // configuration: run after reset
  input  logic              en_i,
  // state: ports refused, word written this cycle, initialization complete
  output logic              busy_o,
  output logic              write_o,
  output logic [WordAW-1:0] word_o,
  output logic              done_o
);

  typedef enum logic [1:0] {
    InitStart,
    InitRun,
    InitDone,
    InitOff
  } init_state_e;

  localparam logic [WordAW-1:0] LastWord = WordAW'(Words - 1);

  init_state_e        state_q;
  logic               busy_q;
  init_state_e        state_d;
  logic [WordAW-1:0]  word_q;
  logic [WordAW-1:0]  word_d;

  if (Words < 2) begin : gen_words_check
    $fatal(1, "od_tcm_init: Words must be at least 2");
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      InitStart: state_d = en_i ? InitRun : InitOff;
      InitRun:   state_d = (word_q == LastWord) ? InitDone : InitRun;
      InitDone:  state_d = InitDone;
      InitOff:   state_d = InitOff;
      default:   state_d = InitOff;
    endcase
  end

  assign word_d = (state_q == InitRun) ? word_q + 1'b1 : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= InitStart;
      word_q  <= '0;
      busy_q  <= 1'b1;
    end else begin
      state_q <= state_d;
      word_q  <= word_d;
      busy_q  <= (state_d == InitRun);
    end
  end

  assign busy_o  = busy_q;
  assign write_o = (state_q == InitRun);
  assign word_o  = word_q;
  assign done_o  = (state_q == InitDone);

`ifdef OD_ASSERT_ON
  // Words are written in order and the engine never leaves the done or off state.
  a_word_zero_outside_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((state_q == InitRun) || (word_q == '0)));
  a_busy_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (busy_q == ((state_q == InitStart) || (state_q == InitRun))));
  a_done_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(done_o && busy_o)));
`endif

endmodule
