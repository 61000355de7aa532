// Bushbaby home node definitions

package bb_home_pkg;

  import bb_fabric_pkg::*;

  // Each unit uses only some of the shared constants.
  /* verilator lint_off UNUSEDPARAM */

  // Ports
  localparam int unsigned CACHES = 4;
  localparam int unsigned CACHE_W = 2;
  localparam int unsigned PORTS = CACHES + 1;
  localparam int unsigned PORT_W = 3;
  localparam logic [PORT_W-1:0] IO_PORT = 3'd4;
  localparam logic [PORT_W-1:0] HOME_PORT = 3'd5;
  localparam int unsigned CACHE_TXNS = 8;
  localparam int unsigned IO_TXNS = 16;
  localparam int unsigned IO_TXN_W = 4;

  // Request table, transaction slots and ACK-wait table
  localparam int unsigned BACK_INVAL_ENTRIES = 4;
  localparam int unsigned TABLE_ENTRIES = CACHES * CACHE_TXNS + IO_TXNS + BACK_INVAL_ENTRIES;
  localparam int unsigned TABLE_W = 6;
  localparam int unsigned REQ_FIFO_DEPTH = CACHE_TXNS;
  localparam int unsigned IO_FIFO_DEPTH = IO_TXNS;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned IO_SLOTS = 4;
  localparam int unsigned ACK_WAITS = 24;
  localparam int unsigned ACK_WAIT_W = 5;

  // Eviction path
  localparam int unsigned EVICT_FIFO_DEPTH = 8;
  localparam int unsigned EVQ_DEPTH = 4;
  localparam int unsigned EVQ_ENTRIES = CACHES * EVQ_DEPTH;
  localparam int unsigned EVQ_ID_W = 4;

  // Snoop filter
  localparam int unsigned DIR_SETS = 512;
  localparam int unsigned DIR_SET_W = 9;
  localparam int unsigned DIR_WAYS = 8;
  localparam int unsigned DIR_WAY_W = 3;
  localparam int unsigned DIR_TAG_W = LINE_ADDR_W - DIR_SET_W;

  // Memory port
  localparam int unsigned WRITE_QUEUE_DEPTH = CACHES + SLOTS;
  localparam int unsigned WRITE_QUEUE_W = 4;
  localparam int unsigned AXI_ID_W = 4;
  localparam logic [AXI_ID_W-1:0] AXI_WRITE_ID = 4'd0;
  localparam logic [7:0] AXI_LEN_LINE = 8'd7;
  localparam logic [2:0] AXI_SIZE_DWORD = 3'd3;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_NORMAL = 4'b0011;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Credits granted by the home, and held by it at reset
  localparam int unsigned CREDIT_W = 5;
  localparam int unsigned REQ_CREDITS = 16;
  localparam int unsigned WRITEBACK_DATA_CREDITS = DWORDS;
  localparam int unsigned SRSP_CREDITS = 8;
  localparam int unsigned ACK_CREDITS = 4;
  localparam int unsigned IOREQ_CREDITS = 16;
  localparam int unsigned SNP_CREDITS_MAX = 1;
  localparam int unsigned DAT_CREDITS_MAX = 4;
  localparam int unsigned EGRESS_DEPTH = 4;

  // Registers
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned EVENT_COUNT_W = 32;
  localparam logic [APB_DATA_W-1:0] HOME_BLOCK_ID = 32'hBB40_0100;

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [CACHE_W-1:0] cache_id_t;
  typedef logic [CACHES-1:0] cache_mask_t;
  typedef logic [PORT_W-1:0] port_id_t;
  typedef logic [IO_TXN_W-1:0] io_txn_t;
  typedef logic [TABLE_W-1:0] table_id_t;
  typedef logic [SLOT_W-1:0] slot_id_t;
  typedef logic [SLOTS-1:0] slot_mask_t;
  typedef logic [ACK_WAIT_W-1:0] ack_wait_id_t;
  typedef logic [EVQ_ID_W-1:0] evq_id_t;
  typedef logic [DIR_SET_W-1:0] dir_set_t;
  typedef logic [DIR_WAY_W-1:0] dir_way_t;
  typedef logic [DIR_TAG_W-1:0] dir_tag_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;

  // IOREQ channel, I/O agent to home
  typedef enum logic [0:0] {
    IOREQ_READ_ONCE    = 1'b0,
    IOREQ_WRITE_UNIQUE = 1'b1
  } io_req_msg_e;

  typedef struct packed {
    io_req_msg_e msg;
    io_txn_t     txn;
    paddr_t      addr;
    logic        data_flit;
    dword_t      beat;
    logic        last;
    data_t       data;
    strb_t       strb;
  } io_req_flit_t;

  // IORSP channel, home to I/O agent
  typedef enum logic [0:0] {
    IORSP_READ_DATA = 1'b0,
    IORSP_COMP      = 1'b1
  } io_rsp_msg_e;

  typedef struct packed {
    io_rsp_msg_e msg;
    io_txn_t     txn;
    dword_t      beat;
    logic        last;
    logic        err;
    data_t       data;
  } io_rsp_flit_t;

  // AXI4 address, data and response channels
  typedef struct packed {
    axi_id_t    id;
    paddr_t     addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
  } axi_ax_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t    id;
    data_t      data;
    logic [1:0] resp;
    logic       last;
  } axi_r_t;

  // Requests that take a transaction slot
  typedef enum logic [2:0] {
    KIND_READ_SHARED  = 3'd0,
    KIND_READ_UNIQUE  = 3'd1,
    KIND_UPGRADE      = 3'd2,
    KIND_ATOMIC       = 3'd3,
    KIND_READ_ONCE    = 3'd4,
    KIND_WRITE_UNIQUE = 3'd5,
    KIND_BACK_INVAL   = 3'd6
  } req_kind_e;

  // Request header, port to request table
  typedef struct packed {
    req_kind_e kind;
    txn_id_t   txn;
    paddr_t    addr;
    amo_fn_e   amo_fn;
    strb_t     strb;
    data_t     data;
  } req_hdr_t;

  // Eviction-class header, cache port to eviction path
  typedef enum logic [1:0] {
    EVMSG_WRITEBACK   = 2'd0,
    EVMSG_EVICT_CLEAN = 2'd1,
    EVMSG_DETACH      = 2'd2,
    EVMSG_ATTACH      = 2'd3
  } evict_msg_e;

  typedef struct packed {
    evict_msg_e msg;
    txn_id_t    txn;
    line_addr_t line;
  } evict_hdr_t;

  // Admission of a parked request into a transaction slot
  typedef struct packed {
    slot_id_t  slot;
    table_id_t entry;
    port_id_t  port;
    txn_id_t   txn;
    req_kind_e kind;
    paddr_t    addr;
    amo_fn_e   amo_fn;
    strb_t     strb;
    data_t     data;
  } admit_t;

  // Snoop filter entry, one 32-bit word per way
  typedef struct packed {
    dir_tag_t    tag;
    cache_mask_t presence;
    logic        owned;
    cache_id_t   owner;
  } dir_entry_t;

  // Holders of a line as a lookup reports them
  typedef struct packed {
    cache_mask_t presence;
    logic        owned;
    cache_id_t   owner;
  } dir_state_t;

  typedef enum logic [1:0] {
    OWNER_KEEP  = 2'd0,
    OWNER_SET   = 2'd1,
    OWNER_CLEAR = 2'd2
  } owner_op_e;

  // Directory operations
  typedef struct packed {
    slot_id_t   slot;
    line_addr_t line;
    port_id_t   port;
    req_kind_e  kind;
    logic       alloc;
  } dir_lookup_t;

  typedef struct packed {
    slot_id_t   slot;
    logic       hit;
    logic       full;
    logic       lost;
    dir_way_t   way;
    dir_state_t state;
    line_addr_t victim;
  } dir_lookup_rsp_t;

  typedef struct packed {
    line_addr_t  line;
    cache_mask_t remove;
    cache_mask_t add;
    owner_op_e   owner_op;
    cache_id_t   owner;
    logic        lost;
  } dir_delta_t;

  typedef struct packed {
    slot_id_t   slot;
    dir_delta_t delta;
  } eng_delta_t;

  typedef enum logic [0:0] {
    EVOP_DELTA = 1'b0,
    EVOP_SCRUB = 1'b1
  } evict_op_e;

  typedef struct packed {
    evict_op_e  op;
    evq_id_t    entry;
    cache_id_t  cache;
    line_addr_t line;
  } evict_dir_op_t;

  typedef struct packed {
    evq_id_t entry;
    logic    recorded;
  } evict_dir_rsp_t;

  // Memory port requests
  typedef struct packed {
    logic       from_slot;
    slot_id_t   slot;
    cache_id_t  cache;
    line_addr_t line;
  } mem_write_t;

  typedef struct packed {
    slot_id_t slot;
    dword_t   beat;
    logic     last;
    logic     err;
    data_t    data;
  } mem_rdata_t;

  // Register events, one pulse each unless noted
  typedef struct packed {
    logic read_shared;
    logic read_unique;
    logic upgrade;
    logic atomic;
    logic read_once;
    logic write_unique;
  } table_events_t;

  typedef struct packed {
    cache_mask_t snoops_sent;
    logic        no_snoop;
    logic        back_invalidate;
    logic        cache_to_cache;
    logic        line_lost;
  } engine_events_t;
  typedef logic [DIR_WAY_W:0] lost_count_t;

  typedef struct packed {
    logic writeback;
    logic evict_clean;
  } evict_events_t;

  typedef struct packed {
    logic read;
    logic write;
  } mem_events_t;

  // Protocol error report of one unit
  typedef struct packed {
    logic     valid;
    port_id_t port;
  } protocol_error_t;

endpackage
