// od_trace_pkg: definitions of the instruction trace unit.
//
// The classified retirement record passed from the encoder's input stage to its packet stage,
// the packet descriptor passed from the encoder to the packer, the payload format codes of the
// Efficient Trace for RISC-V specification ("Instruction Trace Encoder Output Packets") and
// the register offsets of the unit. No logic; no latency.
package od_trace_pkg;

  // Payload field widths (encoder parameters of the trace page).
  localparam int unsigned TR_ECAUSE_W = 7;  // ecause_width_p (causes up to 32 + 64)
  localparam int unsigned TR_BMAP_W = 31;  // branch-map bits of one packet
  localparam int unsigned TR_PKT_BYTES = 16;  // longest encapsulated packet, rounded up
  localparam int unsigned TR_DESC_DEPTH = 8;  // descriptor FIFO entries

  // Support packet qual_status (format 3 subformat 3).
  typedef enum logic [1:0] {
    QS_NO_CHANGE = 2'b00,
    QS_ENDED_REP = 2'b01,
    QS_TRACE_LOST = 2'b10,
    QS_ENDED_NTR = 2'b11
  } od_trace_qs_e;

  // Main payload of a descriptor.
  typedef enum logic [1:0] {
    PK_ADDR = 2'd0,       // format 1 with the pending branch map, or format 2 without
    PK_BMAP_FULL = 2'd1,  // format 1, 31 branches, no address
    PK_START = 2'd2,      // format 3 subformat 0
    PK_TRAP = 2'd3        // format 3 subformat 1
  } od_trace_pk_e;

  // One retired instruction, classified for the trace (encoder input stage to packet stage).
  typedef struct packed {
    logic        valid;
    logic        qual;       // inside the qualification (enable, start/stop, filters)
    logic        begin_tr;   // first traced instruction: support and start packets
    logic        lost_rsm;   // begin_tr after an overflow: the support packet says trace lost
    logic        learn;      // begin_tr after a mismatch: no support before the start packet
    logic        drop;       // retired while the encoder is in the lost state
    logic        resync;     // sync period expired: start packet at this instruction
    logic [31:0] pc;
    logic [1:0]  priv;
    logic        branch;     // conditional branch or hardware-loop step: one branch-map bit
    logic        taken;
    logic        updiscon;   // JALR, C.JR, C.JALR, MRET
    logic        trap;       // trapped instruction (not retired)
    logic        intr;       // first instruction of a trap handler
    logic        irq;        // ... entered by an interrupt
    logic [TR_ECAUSE_W-1:0] ecause;  // interrupt cause (exception causes are not on the interface)
    logic        mismatch;   // next pc not the one the decoder infers: end of trace after it
    logic [31:0] tstamp;
  } od_trace_rec_t;

  // Packet descriptor (encoder to packer): an optional support packet, the main payload, an
  // optional support packet after it.
  typedef struct packed {
    logic                 pre_sup;
    od_trace_qs_e         pre_qs;
    od_trace_pk_e         kind;
    logic [4:0]           nbr;       // PK_ADDR: branches in bmap (0: format 2)
    logic [TR_BMAP_W-1:0] bmap;      // bit i: branch i, 0 taken
    logic [31:0]          addr;      // full address of the reported instruction
    logic                 updiscon;  // PK_ADDR: updiscon flag of the address field
    logic                 sbranch;   // PK_START, PK_TRAP: branch field (0: taken branch)
    logic [1:0]           priv;
    logic                 thaddr;
    logic                 irq;
    logic [TR_ECAUSE_W-1:0] ecause;
    logic                 ts_en;
    logic [31:0]          tstamp;
    logic                 post_sup;
    od_trace_qs_e         post_qs;
  } od_trace_desc_t;

  // Register offsets (byte addresses on the unit's register port).
  localparam logic [7:0] TR_REG_CTRL = 8'h00;
  localparam logic [7:0] TR_REG_STATUS = 8'h04;
  localparam logic [7:0] TR_REG_SYNC = 8'h08;
  localparam logic [7:0] TR_REG_ADDR_LO = 8'h0C;
  localparam logic [7:0] TR_REG_ADDR_HI = 8'h10;
  localparam logic [7:0] TR_REG_LOST = 8'h14;
  localparam logic [7:0] TR_REG_WPTR = 8'h18;
  localparam logic [7:0] TR_REG_RPTR = 8'h1C;
  localparam logic [7:0] TR_REG_DATA_LO = 8'h20;
  localparam logic [7:0] TR_REG_DATA_HI = 8'h24;

  // TRACE_CTRL fields.
  typedef struct packed {
    logic priv_m;     // [9]
    logic priv_u;     // [8]
    logic filt_addr;  // [6]
    logic stop_bp;    // [5]
    logic start_bp;   // [4]
    logic ts;         // [3]
    logic bufmode;    // [2] 1: stop when full
    logic sink;       // [1] 1: trace buffer
    logic en;         // [0]
  } od_trace_ctrl_t;

endpackage
