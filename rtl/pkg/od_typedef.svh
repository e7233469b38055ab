// od_typedef.svh: typedef macros for the bus structs of the Omaha-DSP core complex.
//
// OD_AXI_TYPEDEF_ALL(name, addr_t, id_t, data_t, strb_t, user_t) declares the five AXI4
// channel structs name_aw_chan_t, name_w_chan_t, name_b_chan_t, name_ar_chan_t,
// name_r_chan_t and the port structs name_req_t (master to slave: channels and valid/ready
// of the master's side) and name_resp_t (slave to master). OD_APB_TYPEDEF_ALL(name, addr_t,
// data_t, strb_t) declares name_req_t and name_resp_t of an APB (AMBA 3/4) port.
// Modules take these structs as type parameters; they never declare bus fields themselves.
`ifndef OD_TYPEDEF_SVH
`define OD_TYPEDEF_SVH

`define OD_AXI_TYPEDEF_AW_CHAN(aw_chan_t, addr_t, id_t, user_t) \
  typedef struct packed {                                       \
    id_t         id;                                            \
    addr_t       addr;                                          \
    logic [7:0]  len;                                           \
    logic [2:0]  size;                                          \
    logic [1:0]  burst;                                         \
    logic        lock;                                          \
    logic [3:0]  cache;                                         \
    logic [2:0]  prot;                                          \
    logic [3:0]  qos;                                           \
    logic [3:0]  region;                                        \
    user_t       user;                                          \
  } aw_chan_t;

`define OD_AXI_TYPEDEF_W_CHAN(w_chan_t, data_t, strb_t, user_t) \
  typedef struct packed {                                       \
    data_t data;                                                \
    strb_t strb;                                                \
    logic  last;                                                \
    user_t user;                                                \
  } w_chan_t;

`define OD_AXI_TYPEDEF_B_CHAN(b_chan_t, id_t, user_t) \
  typedef struct packed {                             \
    id_t        id;                                   \
    logic [1:0] resp;                                 \
    user_t      user;                                 \
  } b_chan_t;

`define OD_AXI_TYPEDEF_AR_CHAN(ar_chan_t, addr_t, id_t, user_t) \
  typedef struct packed {                                       \
    id_t         id;                                            \
    addr_t       addr;                                          \
    logic [7:0]  len;                                           \
    logic [2:0]  size;                                          \
    logic [1:0]  burst;                                         \
    logic        lock;                                          \
    logic [3:0]  cache;                                         \
    logic [2:0]  prot;                                          \
    logic [3:0]  qos;                                           \
    logic [3:0]  region;                                        \
    user_t       user;                                          \
  } ar_chan_t;

`define OD_AXI_TYPEDEF_R_CHAN(r_chan_t, data_t, id_t, user_t) \
  typedef struct packed {                                     \
    id_t        id;                                           \
    data_t      data;                                         \
    logic [1:0] resp;                                         \
    logic       last;                                         \
    user_t      user;                                         \
  } r_chan_t;

`define OD_AXI_TYPEDEF_REQ(req_t, aw_chan_t, w_chan_t, ar_chan_t) \
  typedef struct packed {                                         \
    aw_chan_t aw;                                                 \
    logic     aw_valid;                                           \
    w_chan_t  w;                                                  \
    logic     w_valid;                                            \
    logic     b_ready;                                            \
    ar_chan_t ar;                                                 \
    logic     ar_valid;                                           \
    logic     r_ready;                                            \
  } req_t;

`define OD_AXI_TYPEDEF_RESP(resp_t, b_chan_t, r_chan_t) \
  typedef struct packed {                               \
    logic    aw_ready;                                  \
    logic    ar_ready;                                  \
    logic    w_ready;                                   \
    logic    b_valid;                                   \
    b_chan_t b;                                         \
    logic    r_valid;                                   \
    r_chan_t r;                                         \
  } resp_t;

`define OD_AXI_TYPEDEF_ALL(name, addr_t, id_t, data_t, strb_t, user_t)          \
  `OD_AXI_TYPEDEF_AW_CHAN(name``_aw_chan_t, addr_t, id_t, user_t)               \
  `OD_AXI_TYPEDEF_W_CHAN(name``_w_chan_t, data_t, strb_t, user_t)               \
  `OD_AXI_TYPEDEF_B_CHAN(name``_b_chan_t, id_t, user_t)                         \
  `OD_AXI_TYPEDEF_AR_CHAN(name``_ar_chan_t, addr_t, id_t, user_t)               \
  `OD_AXI_TYPEDEF_R_CHAN(name``_r_chan_t, data_t, id_t, user_t)                 \
  `OD_AXI_TYPEDEF_REQ(name``_req_t, name``_aw_chan_t, name``_w_chan_t, name``_ar_chan_t) \
  `OD_AXI_TYPEDEF_RESP(name``_resp_t, name``_b_chan_t, name``_r_chan_t)

`define OD_APB_TYPEDEF_ALL(name, addr_t, data_t, strb_t) \
  typedef struct packed {                                \
    addr_t      paddr;                                   \
    logic [2:0] pprot;                                   \
    logic       psel;                                    \
    logic       penable;                                 \
    logic       pwrite;                                  \
    data_t      pwdata;                                  \
    strb_t      pstrb;                                   \
  } name``_req_t;                                        \
  typedef struct packed {                                \
    logic  pready;                                       \
    data_t prdata;                                       \
    logic  pslverr;                                      \
  } name``_resp_t;

// AXI4 response codes
`define OD_AXI_RESP_OKAY 2'b00
`define OD_AXI_RESP_EXOKAY 2'b01
`define OD_AXI_RESP_SLVERR 2'b10
`define OD_AXI_RESP_DECERR 2'b11

// AXI4 burst types
`define OD_AXI_BURST_FIXED 2'b00
`define OD_AXI_BURST_INCR 2'b01
`define OD_AXI_BURST_WRAP 2'b10

`endif  // OD_TYPEDEF_SVH
