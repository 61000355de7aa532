// Bushbaby-L1D shared definitions

package bb_l1d_pkg;

  import bb_fabric_pkg::*;

  // Each unit uses only some of the shared constants.
  /* verilator lint_off UNUSEDPARAM */

  // Geometry
  localparam int unsigned WAYS = 4;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned SETS = 128;
  localparam int unsigned SET_W = 7;
  localparam int unsigned TAG_W = PADDR_W - SET_W - OFFSET_W;
  localparam int unsigned DWORD_ADDR_W = PADDR_W - 3;
  localparam int unsigned BANK_ROW_W = SET_W + DWORD_W;
  localparam int unsigned UTAG_W = 5;
  localparam int unsigned PLRU_W = WAYS - 1;

  // Queue sizes
  localparam int unsigned MSHRS = 8;
  localparam int unsigned MSHR_ID_W = 3;
  localparam int unsigned SECONDARIES = 4;
  localparam int unsigned MSHR_SLOTS = SECONDARIES + 1;
  localparam int unsigned MSHR_SLOT_W = 3;
  localparam int unsigned VB_ENTRIES = 4;
  localparam int unsigned VB_ID_W = 2;
  localparam int unsigned SB_ENTRIES = 8;
  localparam int unsigned SB_ID_W = 3;
  localparam int unsigned REPLAY_DEPTH = 2;
  localparam int unsigned FILL_ROWS = MSHRS * DWORDS;
  localparam int unsigned FILL_ROW_W = MSHR_ID_W + DWORD_W;
  localparam int unsigned INSTALL_SLOTS = 4;
  localparam int unsigned INSTALL_SLOT_W = 2;

  // Core port
  localparam int unsigned CORE_ID_W = 6;

  // Fabric port
  localparam logic [TXN_ID_W-1:0] TXN_VB_BASE = 4'd8;
  localparam logic [TXN_ID_W-1:0] TXN_PWR = 4'd12;
  localparam int unsigned SNP_CREDITS = 1;
  localparam int unsigned DAT_CREDITS = 4;
  localparam int unsigned SRSP_MIN_CREDITS = 8;
  localparam int unsigned CREDIT_W = 5;
  localparam int unsigned LR_ACK_HOLD_CYCLES = 32;
  localparam int unsigned LR_ACK_HOLD_W = 6;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned EVENT_COUNT_W = 32;
  localparam logic [APB_DATA_W-1:0] BLOCK_ID = 32'hBB1D_0100;

  // Address fields
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [BANK_ROW_W-1:0] bank_row_t;
  typedef logic [UTAG_W-1:0] utag_t;
  typedef logic [CORE_ID_W-1:0] core_id_t;
  typedef logic [MSHR_ID_W-1:0] mshr_id_t;
  typedef logic [VB_ID_W-1:0] vb_id_t;
  typedef logic [WAYS-1:0] way_mask_t;


  // Core operations
  typedef enum logic [2:0] {
    OP_LOAD  = 3'd0,
    OP_STORE = 3'd1,
    OP_LR    = 3'd2,
    OP_SC    = 3'd3,
    OP_AMO   = 3'd4,
    OP_FENCE = 3'd5
  } core_op_e;


  typedef struct packed {
    core_op_e op;
    amo_fn_e  amo_fn;
    paddr_t   addr;
    strb_t    strb;
    data_t    data;
    logic     aq;
    logic     rl;
    core_id_t id;
  } core_req_t;

  typedef struct packed {
    core_id_t id;
    data_t    data;
    logic     err;
  } core_rsp_t;


  // Pipeline op sources, in S0 priority order
  typedef enum logic [2:0] {
    SRC_SNOOP  = 3'd0,
    SRC_MSHR   = 3'd1,
    SRC_REPLAY = 3'd2,
    SRC_FORCED = 3'd3,
    SRC_CORE   = 3'd4,
    SRC_DRAIN  = 3'd5,
    SRC_FLUSH  = 3'd6
  } pipe_src_e;

  // MSHR op kinds
  typedef enum logic [1:0] {
    MOP_EVICT   = 2'd0,
    MOP_INSTALL = 2'd1,
    MOP_GRANT   = 2'd2,
    MOP_REPLAY  = 2'd3
  } mshr_op_e;

  // Outcome of an evict op, reported back to its MSHR
  typedef enum logic [1:0] {
    EVICT_EMPTY = 2'd0,
    EVICT_CLEAN = 2'd1,
    EVICT_DIRTY = 2'd2,
    EVICT_RETRY = 2'd3
  } evict_result_e;

  // One core access as held by the pipeline, the replay queue and an MSHR slot
  typedef struct packed {
    core_op_e op;
    amo_fn_e  amo_fn;
    paddr_t   addr;
    strb_t    strb;
    data_t    data;
    core_id_t id;
  } access_t;

  // Pipeline to MSHR file: new miss in S1
  typedef struct packed {
    access_t  access;
    req_msg_e msg;
    way_t     way;
    logic     way_valid;
    moesi_e   line_state;
  } mshr_alloc_t;

  // MSHR file to pipeline: op request for S0
  typedef struct packed {
    mshr_op_e  kind;
    mshr_id_t  id;
    set_t      set;
    way_t      way;
    tag_t      tag;
    moesi_e    state;
    access_t   access;
  } mshr_op_t;

  // Snoop controller to pipeline: snoop op for S0
  typedef struct packed {
    snp_msg_e   msg;
    line_addr_t line;
    way_t       way;
    logic       way_known;
    logic       victim;
    vb_id_t     vb_id;
  } snoop_op_t;

  // Where the data of a snoop response comes from
  typedef enum logic [1:0] {
    SNOOP_DATA_NONE = 2'd0,
    SNOOP_DATA_BANK = 2'd1,
    SNOOP_DATA_VB   = 2'd2
  } snoop_data_e;

  // Pipeline to snoop controller: snoop op result in S1
  typedef struct packed {
    srsp_msg_e   msg;
    snoop_data_e data_src;
    vb_id_t      vb_id;
  } snoop_result_t;

  // Pipeline to victim buffer: capture by an evict op
  typedef struct packed {
    line_addr_t line;
    moesi_e     state;
    way_t       way;
  } vb_alloc_t;

  // Victim buffer lookup answer
  typedef struct packed {
    logic   hit;
    vb_id_t id;
    logic   dirty;
    logic   data_ready;
    way_t   way;
  } vb_lookup_t;

  // Single-dword bank access
  typedef struct packed {
    way_t      way;
    bank_row_t row;
  } bank_rd_t;

  typedef struct packed {
    way_t      way;
    bank_row_t row;
    data_t     data;
    strb_t     strb;
  } bank_wr_t;

  // Install beat for the install write queue, with the line data and older stores merged
  typedef struct packed {
    mshr_id_t  id;
    logic      last;
    way_t      way;
    bank_row_t row;
    data_t     data;
  } install_beat_t;

  // Install beat written to its bank
  typedef struct packed {
    mshr_id_t id;
    logic     last;
  } install_done_t;

  // Line burst read request and its beats
  typedef struct packed {
    set_t set;
    way_t way;
  } burst_req_t;

  typedef struct packed {
    dword_t beat;
    data_t  data;
  } burst_beat_t;

  // Duplicate tag write at install
  typedef struct packed {
    set_t set;
    way_t way;
    tag_t tag;
  } dtag_wr_t;

  // Event pulses for the counters
  typedef struct packed {
    logic load;
    logic store;
    logic load_hit;
    logic miss;
    logic phased_load;
    logic load_bank_read;
    logic snoop;
    logic snoop_filtered;
    logic snoop_data;
    logic writeback;
    logic evict_clean;
    logic fill_flit;
    logic mshr_full;
  } events_t;

  // Sticky error causes
  typedef struct packed {
    logic fill_error;
    logic evict_ack_error;
    logic dat_unexpected;
    logic snoop_detached;
    logic store_strobe;
  } errors_t;

  // Address helpers
  // Each helper takes a whole address and returns one field, so the other bits are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t addr_set(paddr_t addr);
    return addr[OFFSET_W+:SET_W];
  endfunction

  function automatic tag_t addr_tag(paddr_t addr);
    return addr[PADDR_W-1-:TAG_W];
  endfunction

  function automatic dword_t addr_dword(paddr_t addr);
    return addr[3+:DWORD_W];
  endfunction

  function automatic line_addr_t addr_line(paddr_t addr);
    return addr[PADDR_W-1:OFFSET_W];
  endfunction

  function automatic set_t line_set(line_addr_t line);
    return line[SET_W-1:0];
  endfunction

  function automatic tag_t line_tag(line_addr_t line);
    return line[LINE_ADDR_W-1-:TAG_W];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Fold a tag into its way-prediction utag
  function automatic utag_t tag_utag(tag_t tag);
    utag_t folded;
    folded = '0;
    for (int unsigned i = 0; i < TAG_W; i++) begin
      folded[i%UTAG_W] ^= tag[i];
    end
    return folded;
  endfunction

  function automatic logic state_valid(moesi_e state);
    return state != ST_I;
  endfunction

  function automatic logic state_dirty(moesi_e state);
    return (state == ST_M) || (state == ST_O);
  endfunction

  function automatic logic state_unique(moesi_e state);
    return (state == ST_M) || (state == ST_E);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
