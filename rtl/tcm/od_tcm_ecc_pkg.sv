// od_tcm_ecc_pkg: the (39,32) Hsiao SECDED code of the TCM lanes and the types of the TCM's
// ECC ports (control, per-port error indication, status).
//
// Code: 32 data bits d[31:0], 7 check bits c[6:0]. Column j of the parity-check matrix H for
// data bit j is SECDED_COL[j] (bit i set: check bit i covers d[j]); the column of check bit i
// is the unit vector with bit i set. Every column has odd weight (3 for data, 1 for check),
// so a single-bit error gives a syndrome of odd weight equal to its column and a double-bit
// error a nonzero syndrome of even weight. The 32 data columns are the 35 weight-3 columns
// of 7 bits in increasing order without 7'h07, 7'h19 and 7'h62, which balances the rows
// (13 or 14 data bits each, so every check bit is an XOR of at most 14 inputs).
// The table is written by hand; the specification's copy is in the TCM page, section "ECC".
// The all-zero word (data and check bits 0) is a code word.
package od_tcm_ecc_pkg;
  import od_pkg::FETCH_W;

  localparam int unsigned ECC_DATA_W = 32;
  localparam int unsigned ECC_CHECK_W = 7;
  localparam int unsigned ECC_LANES = FETCH_W / ECC_DATA_W;
  localparam int unsigned ECC_COUNT_W = 16;  // saturating status counters
  localparam int unsigned ECC_INTERVAL_W = 16;  // scrub interval in cycles

  // verilog_format: off
  localparam logic [ECC_CHECK_W-1:0] SECDED_COL[ECC_DATA_W] = '{
      7'h0b, 7'h0d, 7'h0e, 7'h13, 7'h15, 7'h16, 7'h1a, 7'h1c,
      7'h23, 7'h25, 7'h26, 7'h29, 7'h2a, 7'h2c, 7'h31, 7'h32,
      7'h34, 7'h38, 7'h43, 7'h45, 7'h46, 7'h49, 7'h4a, 7'h4c,
      7'h51, 7'h52, 7'h54, 7'h58, 7'h61, 7'h64, 7'h68, 7'h70
  };
  // verilog_format: on

  // Row i of H over the data bits: the data bits check bit i covers.
  function automatic logic [ECC_DATA_W-1:0] secded_row(input logic [2:0] row);
    for (int unsigned j = 0; j < ECC_DATA_W; j++) begin
      secded_row[j] = SECDED_COL[j][row];
    end
  endfunction

  // Control inputs of one TCM; all zero leaves ECC inactive apart from the check bits.
  typedef struct packed {
    logic                               init_en;         // run the initialization engine
    logic [ECC_INTERVAL_W-1:0]          scrub_interval;  // cycles between scrub reads, 0: off
    logic                               clear;           // clear counters and first record
    logic                               inj_arm;         // arm injection into the next write
    logic [FETCH_W-1:0]                 inj_data;        // data bits flipped (both lanes)
    logic [ECC_LANES*ECC_CHECK_W-1:0]   inj_check;       // check bits flipped, lane l at 7*l
  } od_tcm_ecc_ctrl_t;

  // Error indication of one read port for one read, registered: valid two cycles after the
  // grant (one after rvalid).
  typedef struct packed {
    logic                               valid;           // an error in a lane of the word read
    logic [ECC_LANES-1:0]               corr;            // lanes with a corrected error
    logic [ECC_LANES-1:0]               uncorr;          // lanes with an uncorrectable error
    logic [ECC_LANES-1:0]               refused;         // merge only: lanes not written
    logic [ECC_LANES*ECC_CHECK_W-1:0]   syndrome;        // lane l at 7*l
    logic [31:0]                        addr;            // byte address of the 64-bit word
  } od_tcm_ecc_err_t;

  // Status of one TCM.
  typedef struct packed {
    logic                               init_busy;       // initialization running
    logic                               init_done;       // every word written by the engine
    logic                               inj_pending;     // injection armed, not yet applied
    logic [31:0]                        scrub_addr;      // byte address the scrubber reads next
    logic [ECC_COUNT_W-1:0]             scrub_passes;    // completed passes, wrapping
    logic [ECC_COUNT_W-1:0]             corrected;       // corrected lanes, saturating
    logic [ECC_COUNT_W-1:0]             uncorrectable;   // uncorrectable lanes, saturating
    logic                               first_valid;     // first record holds an error
    logic                               first_uncorr;    // the first error was uncorrectable
    logic [31:0]                        first_addr;      // byte address of its lane
    logic [ECC_CHECK_W-1:0]             first_syndrome;  // its syndrome
  } od_tcm_ecc_stat_t;

  // ECC outputs of one TCM: the status and the error indication of each read port (core
  // port reads and sub-word writes, second read port, slave port reads and sub-word writes).
  typedef struct packed {
    od_tcm_ecc_stat_t                   stat;
    od_tcm_ecc_err_t                    core;
    od_tcm_ecc_err_t                    next;
    od_tcm_ecc_err_t                    slv;
  } od_tcm_ecc_out_t;

endpackage
