// Bushbaby fabric definitions

package bb_fabric_pkg;

  // Each block uses only some of the shared constants.
  /* verilator lint_off UNUSEDPARAM */

  // Addresses and data
  localparam int unsigned PADDR_W = 40;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned DWORDS = LINE_BYTES / STRB_W;
  localparam int unsigned DWORD_W = 3;
  localparam int unsigned LINE_ADDR_W = PADDR_W - OFFSET_W;
  localparam int unsigned TXN_ID_W = 4;

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [PADDR_W-1:0] paddr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [DWORD_W-1:0] dword_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef logic [TXN_ID_W-1:0] txn_id_t;

  // MOESI; I is zero so that a cleared state array holds no valid line
  typedef enum logic [2:0] {
    ST_I = 3'd0,
    ST_S = 3'd1,
    ST_E = 3'd2,
    ST_O = 3'd3,
    ST_M = 3'd4
  } moesi_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_AND  = 4'd2,
    AMO_OR   = 4'd3,
    AMO_XOR  = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_fn_e;

  // REQ channel, cache to home
  typedef enum logic [3:0] {
    REQ_READ_SHARED     = 4'd0,
    REQ_READ_UNIQUE     = 4'd1,
    REQ_UPGRADE         = 4'd2,
    REQ_WRITEBACK_DIRTY = 4'd3,
    REQ_EVICT_CLEAN     = 4'd4,
    REQ_ATOMIC_UNCACHED = 4'd5,
    REQ_DETACH          = 4'd6,
    REQ_ATTACH          = 4'd7
  } req_msg_e;

  typedef struct packed {
    req_msg_e msg;
    txn_id_t  txn;
    paddr_t   addr;
    logic     data_flit;
    dword_t   beat;
    logic     last;
    data_t    data;
    strb_t    strb;
    amo_fn_e  amo_fn;
  } req_flit_t;

  // SNP channel, home to cache
  typedef enum logic [0:0] {
    SNP_SHARED  = 1'b0,
    SNP_INVALID = 1'b1
  } snp_msg_e;

  typedef struct packed {
    snp_msg_e   msg;
    line_addr_t line;
  } snp_flit_t;

  // SRSP channel, cache to home
  typedef enum logic [1:0] {
    SRSP_INVALID      = 2'd0,
    SRSP_SHARED       = 2'd1,
    SRSP_INVALID_DATA = 2'd2,
    SRSP_OWNED_DATA   = 2'd3
  } srsp_msg_e;

  typedef struct packed {
    srsp_msg_e  msg;
    line_addr_t line;
    dword_t     beat;
    logic       last;
    data_t      data;
  } srsp_flit_t;

  // DAT channel, home to cache
  typedef enum logic [2:0] {
    DAT_FILL          = 3'd0,
    DAT_UPGRADE_GRANT = 3'd1,
    DAT_EVICT_ACK     = 3'd2,
    DAT_ATOMIC_DATA   = 3'd3,
    DAT_DETACH_ACK    = 3'd4,
    DAT_ATTACH_ACK    = 3'd5
  } dat_msg_e;

  typedef struct packed {
    dat_msg_e msg;
    txn_id_t  txn;
    dword_t   beat;
    moesi_e   state;
    logic     err;
    data_t    data;
  } dat_flit_t;

  // ACK channel, cache to home
  typedef struct packed {
    txn_id_t    txn;
    line_addr_t line;
  } ack_flit_t;

endpackage
