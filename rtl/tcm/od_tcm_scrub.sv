// od_tcm_scrub: background scrubber of a TCM with ECC: reads every word in turn, one word
// each time the interval has passed, in a bank cycle that no port claims.
//
// Word index i (0 to Banks * Words - 1) is bank i mod Banks, bank word i / Banks, so
// consecutive reads alternate banks. With interval_i = N > 0, req_o rises N + 1 cycles after
// the previous read was taken (or after en_i rose) and stays high, on bank_o and word_o, until
// go_i (the TCM issued the read in a free cycle of that bank); then the index steps and
// passes_o counts a completed pass when it wraps. interval_i = 0 or en_i low: no request (the
// index holds). The TCM decodes the read data one cycle later; a corrected word goes to the
// bank's write-back register. index_o is the next word index (progress).
module od_tcm_scrub #(
  parameter int unsigned Banks = 2,
  parameter int unsigned Words = 256,
  parameter int unsigned IntervalW = 16,
  parameter int unsigned PassW = 16,
  localparam int unsigned BankSelW = (Banks > 1) ? $clog2(Banks) : 1,
  localparam int unsigned WordAW = (Words > 1) ? $clog2(Words) : 1,
  localparam int unsigned BankBits = (Banks > 1) ? $clog2(Banks) : 0,
  localparam int unsigned IndexW = WordAW + BankBits
) (
  input  logic                 clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                 rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // configuration
  input  logic                 en_i,
  input  logic [IntervalW-1:0] interval_i,
  // read request: bank and word; go_i when the TCM issues it
  output logic                 req_o,
  output logic [ BankSelW-1:0] bank_o,
  output logic [   WordAW-1:0] word_o,
  input  logic                 go_i,
  // progress
  output logic [   IndexW-1:0] index_o,
  output logic [    PassW-1:0] passes_o
);

  localparam logic [IndexW-1:0] LastIndex = IndexW'(Banks * Words - 1);

  logic [IntervalW-1:0] timer_q;
  logic [IntervalW-1:0] timer_d;
  logic                 pend_q;
  logic                 pend_d;
  logic [   IndexW-1:0] index_q;
  logic [   IndexW-1:0] index_d;
  logic [    PassW-1:0] passes_q;
  logic [    PassW-1:0] passes_d;
  logic                 active;
  logic                 expired;

  if ((Banks == 0) || ((Banks & (Banks - 1)) != 0)) begin : gen_banks_check
    $fatal(1, "od_tcm_scrub: Banks must be a power of two");
  end
  if ((Words < 2) || ((Words & (Words - 1)) != 0)) begin : gen_words_check
    $fatal(1, "od_tcm_scrub: Words must be a power of two of at least 2");
  end

  assign active  = en_i && (interval_i != '0);
  // Counted from 0: the request rises in the cycle after the timer reaches interval - 1.
  assign expired = (timer_q >= interval_i - 1'b1);

  // Interval timer: runs while no request is pending and restarts with each read taken.
  always_comb begin
    timer_d = '0;
    if (active && !pend_q && !expired) begin
      timer_d = timer_q + 1'b1;
    end
  end

  always_comb begin
    pend_d = pend_q;
    if (!active || go_i) begin
      pend_d = 1'b0;
    end else if (!pend_q && expired) begin
      pend_d = 1'b1;
    end
  end

  assign index_d  = (go_i && (index_q == LastIndex)) ? '0 : (go_i ? index_q + 1'b1 : index_q);
  assign passes_d = (go_i && (index_q == LastIndex)) ? passes_q + 1'b1 : passes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q  <= '0;
      pend_q   <= 1'b0;
      index_q  <= '0;
      passes_q <= '0;
    end else begin
      timer_q  <= timer_d;
      pend_q   <= pend_d;
      index_q  <= index_d;
      passes_q <= passes_d;
    end
  end

  assign req_o = pend_q && active;
  if (Banks > 1) begin : gen_bank
    assign bank_o = index_q[BankBits-1:0];
  end else begin : gen_one_bank
    assign bank_o = '0;
  end
  assign word_o   = index_q[IndexW-1-:WordAW];
  assign index_o  = index_q;
  assign passes_o = passes_q;

`ifdef OD_ASSERT_ON
  // A read is taken only while requested.
  a_go_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!go_i || req_o));
`endif

endmodule
