// Bushbaby home request table

module bb_home_table
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Initialization and endpoint resets
    input logic              dir_tbl_init_done_i,
    input logic [CACHES-1:0] cport_reset_i,
    input logic              io_reset_i,

    // Request headers
    input  logic     [CACHES-1:0] cport_tbl_req_valid_i,
    input  req_hdr_t [CACHES-1:0] cport_tbl_req_i,
    output logic     [CACHES-1:0] tbl_cport_req_credit_o,
    input  logic                  io_tbl_req_valid_i,
    input  req_hdr_t              io_tbl_req_i,
    output logic                  tbl_io_req_credit_o,
    input  logic                  io_tbl_stage_valid_i,

    // ACKs
    input logic      [CACHES-1:0] cport_tbl_ack_valid_i,
    input ack_flit_t [CACHES-1:0] cport_tbl_ack_i,

    // Queued evictions
    input logic       [EVQ_ENTRIES-1:0] evict_pending_valid_i,
    input line_addr_t [EVQ_ENTRIES-1:0] evict_pending_line_i,

    // Admission
    output logic        tbl_dir_lookup_valid_o,
    output dir_lookup_t tbl_dir_lookup_o,
    input  logic        dir_tbl_lookup_ready_i,
    output logic        tbl_eng_admit_valid_o,
    output admit_t      tbl_eng_admit_o,

    // Slots
    input  slot_mask_t             eng_tbl_slot_done_i,
    input  slot_mask_t             eng_tbl_slot_ack_i,
    input  slot_mask_t             eng_tbl_slot_retry_i,
    input  slot_mask_t             eng_tbl_slot_full_i,
    input  line_addr_t [SLOTS-1:0] eng_tbl_victim_line_i,
    output logic                   tbl_eng_ack_wait_ready_o,

    // Ports with no entry left
    output logic [CACHES-1:0] tbl_cport_quiet_o,
    output logic              tbl_io_quiet_o,

    // Events and errors
    output table_events_t   tbl_regs_events_o,
    output protocol_error_t tbl_regs_protocol_error_o
);

  localparam int unsigned CACHE_ENTRIES = CACHES * CACHE_TXNS;
  localparam int unsigned BACK_INVAL_BASE = CACHE_ENTRIES + IO_TXNS;
  localparam logic [TABLE_ENTRIES-1:0] REQUEST_MASK = {
    {BACK_INVAL_ENTRIES{1'b0}}, {BACK_INVAL_BASE{1'b1}}
  };
  localparam int unsigned CACHE_TXN_W = $clog2(CACHE_TXNS);
  localparam int unsigned GROUPS = PORTS + 1;
  localparam int unsigned STAGES = 2;

  // Lock queries: the first candidate of every group, that of the I/O group again with its writes,
  // the candidate after the last pick with and without the writes, and the head of every port
  localparam int unsigned QUERY_IO_WRITE = GROUPS;
  localparam int unsigned QUERY_NEAR = GROUPS + 1;
  localparam int unsigned QUERY_HEAD = QUERY_NEAR + STAGES;
  localparam int unsigned LOCK_QUERIES = QUERY_HEAD + PORTS;

  typedef logic [TABLE_ENTRIES-1:0] entry_mask_t;
  typedef logic [PORTS-1:0] port_mask_t;
  typedef logic [GROUPS-1:0] group_mask_t;
  typedef logic [CREDIT_W-1:0] credit_count_t;
  typedef logic [SLOT_W:0] slot_count_t;
  typedef logic [BACK_INVAL_ENTRIES-1:0] back_inval_mask_t;

  // Operand of an atomic, kept for cache entries only
  typedef struct packed {
    amo_fn_e amo_fn;
    strb_t   strb;
    data_t   data;
  } operand_t;

  function automatic table_id_t entry_of(port_id_t port, io_txn_t txn);
    table_id_t entry;
    if (port == IO_PORT) begin
      entry = table_id_t'(CACHE_ENTRIES) + table_id_t'(txn);
    end else begin
      entry = table_id_t'({port[CACHE_W-1:0], txn[CACHE_TXN_W-1:0]});
    end
    return entry;
  endfunction

  function automatic port_id_t port_of(table_id_t entry);
    port_id_t port;
    if (entry >= table_id_t'(BACK_INVAL_BASE)) begin
      port = HOME_PORT;
    end else if (entry >= table_id_t'(CACHE_ENTRIES)) begin
      port = IO_PORT;
    end else begin
      port = port_id_t'(entry[CACHE_TXN_W+:CACHE_W]);
    end
    return port;
  endfunction

  function automatic logic cache_port(port_id_t port);
    return port < port_id_t'(CACHES);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic line_addr_t addr_line(paddr_t addr);
    return addr[PADDR_W-1:OFFSET_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic alloc_kind(req_kind_e kind);
    return kind inside {KIND_READ_SHARED, KIND_READ_UNIQUE, KIND_UPGRADE};
  endfunction

  function automatic entry_mask_t group_entries(port_id_t group);
    entry_mask_t mask;
    for (int e = 0; e < TABLE_ENTRIES; e++) begin
      mask[e] = port_of(table_id_t'(e)) == group;
    end
    return mask;
  endfunction

  // Keep the lowest set bit, with a prefix OR of logarithmic depth
  function automatic entry_mask_t lowest_entry(entry_mask_t mask);
    entry_mask_t below;
    below = mask << 1;
    for (int shift = 1; shift < TABLE_ENTRIES; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return mask & ~below;
  endfunction

  function automatic table_id_t entry_index(entry_mask_t mask);
    table_id_t entry;
    entry = '0;
    for (int e = 0; e < TABLE_ENTRIES; e++) begin
      if (mask[e]) begin
        entry = entry | table_id_t'(e);
      end
    end
    return entry;
  endfunction

  function automatic line_addr_t select_line(entry_mask_t select,
                                             line_addr_t [TABLE_ENTRIES-1:0] line);
    line_addr_t  selected;
    entry_mask_t column;
    for (int b = 0; b < LINE_ADDR_W; b++) begin
      for (int e = 0; e < TABLE_ENTRIES; e++) begin
        column[e] = line[e][b];
      end
      selected[b] = (column & select) != '0;
    end
    return selected;
  endfunction

  function automatic req_hdr_t select_hdr(entry_mask_t select, req_hdr_t [TABLE_ENTRIES-1:0] hdr);
    req_hdr_t selected;
    selected = '0;
    for (int e = 0; e < TABLE_ENTRIES; e++) begin
      selected = selected | (hdr[e] & {$bits(req_hdr_t){select[e]}});
    end
    return selected;
  endfunction

  // Rotate priority to the port after the last pick
  function automatic port_mask_t pick_port_mask(port_mask_t request, port_id_t last);
    port_mask_t after;
    after = request & ~((port_mask_t'(2) << last) - port_mask_t'(1));
    if (after == '0) begin
      after = request;
    end
    return after & ~(after - port_mask_t'(1));
  endfunction

  function automatic port_id_t pick_port(port_mask_t request, port_id_t last);
    port_mask_t after;
    port_id_t   pick;
    after = request & ~((port_mask_t'(2) << last) - port_mask_t'(1));
    if (after == '0) begin
      after = request;
    end
    pick = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (after[p]) begin
        pick = port_id_t'(p);
      end
    end
    return pick;
  endfunction

  function automatic slot_id_t lowest_slot(slot_mask_t mask);
    slot_id_t slot;
    slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (mask[s]) begin
        slot = slot_id_t'(s);
      end
    end
    return slot;
  endfunction

  // Port inputs
  logic             [        PORTS-1:0] port_reset;
  logic             [        PORTS-1:0] port_valid;
  req_hdr_t         [        PORTS-1:0] port_hdr;
  table_id_t        [        PORTS-1:0] port_entry;
  logic             [        PORTS-1:0] arrive_ok;
  logic             [        PORTS-1:0] arrive_error;

  // Port FIFOs of parked transaction IDs
  logic             [        PORTS-1:0] fifo_push;
  logic             [        PORTS-1:0] fifo_pop;
  logic             [        PORTS-1:0] fifo_any;
  io_txn_t          [        PORTS-1:0] fifo_head;

  // Entering header
  port_mask_t                           enter_request;
  port_mask_t                           enter_select;
  port_id_t                             enter_last_q;
  logic                                 enter_valid;
  port_id_t                             enter_port;
  logic                                 enter_bypass;
  table_id_t                            enter_entry;
  table_id_t        [        PORTS-1:0] head_entry;
  line_addr_t       [        PORTS-1:0] head_line;
  req_kind_e        [        PORTS-1:0] head_kind;
  entry_mask_t      [        PORTS-1:0] head_same_line;
  port_mask_t                           head_ready;
  port_mask_t                           head_locked;
  port_mask_t                           head_victim;
  req_kind_e                            enter_kind;
  entry_mask_t                          enter_same_line;
  logic                                 enter_ready;

  // Entries
  entry_mask_t                          parked_q;
  entry_mask_t                          valid_q;
  entry_mask_t                          in_slot_q;
  entry_mask_t                          lock_seen_q;
  entry_mask_t      [TABLE_ENTRIES-1:0] dep_q;
  entry_mask_t      [TABLE_ENTRIES-1:0] dep_d;
  req_kind_e        [TABLE_ENTRIES-1:0] kind_q;
  paddr_t           [TABLE_ENTRIES-1:0] addr_q;
  line_addr_t       [TABLE_ENTRIES-1:0] entry_line;
  operand_t         [CACHE_ENTRIES-1:0] operand_q;
  entry_mask_t                          entry_reset;
  entry_mask_t                          entry_done;
  entry_mask_t                          entry_retry;
  entry_mask_t                          entry_lost;
  entry_mask_t                          entry_free;
  entry_mask_t                          enter_mask;
  entry_mask_t                          admit_mask;
  entry_mask_t                          push_mask;
  entry_mask_t                          valid_d;
  entry_mask_t                          parked_d;

  // Back-invalidations of full snoop-filter sets
  logic                                 full_valid;
  slot_id_t                             full_slot;
  logic                                 full_q;
  table_id_t                            full_entry_q;
  line_addr_t                           victim_line_q;
  line_addr_t                           full_line_q;
  back_inval_mask_t                     back_inval_line;
  entry_mask_t                          victim_line_entries;
  entry_mask_t                          victim_running;
  entry_mask_t                          victim_parked;
  entry_mask_t                          full_hold;
  entry_mask_t                          victim_same_line;
  logic                                 victim_enter;
  back_inval_mask_t                     back_inval_valid;
  back_inval_mask_t                     back_inval_reuse;
  back_inval_mask_t                     back_inval_free;
  back_inval_mask_t                     back_inval_busy;
  back_inval_mask_t                     back_inval_new;
  back_inval_mask_t                     back_inval_wait;
  logic                                 back_inval_create;
  table_id_t                            back_inval_entry;
  entry_mask_t                          create_mask;

  // Candidates, picked within each group and then across the groups
  entry_mask_t                          entry_ready;
  entry_mask_t                          io_write;
  entry_mask_t      [       STAGES-1:0] ready_stage;
  entry_mask_t      [       STAGES-1:0] eligible_stage;
  port_id_t                             last_group;
  entry_mask_t                          near_mask;
  entry_mask_t      [       STAGES-1:0] near_first;
  logic             [       STAGES-1:0] near_locked;
  entry_mask_t      [GROUPS-1:0][STAGES-1:0] group_first;
  logic             [GROUPS-1:0][STAGES-1:0] group_eligible;
  logic             [GROUPS-1:0][STAGES-1:0] group_ready;
  logic             [GROUPS-1:0][STAGES-1:0] group_near;
  logic             [GROUPS-1:0][STAGES-1:0] group_locked;
  group_mask_t                          group_enable;
  group_mask_t                          group_later;
  group_mask_t                          group_any;
  group_mask_t                          group_after;
  group_mask_t                          group_select;
  logic                                 near_found;
  logic                                 candidate_any;
  entry_mask_t                          old_pick_mask;
  table_id_t                            old_pick;
  table_id_t                            old_last_q;
  logic                                 old_any;
  logic                                 old_locked;
  logic                                 enter_locked;
  logic                                 can_admit;
  logic                                 admit;
  logic                                 admit_old;
  logic                                 admit_new;
  table_id_t                            admit_entry;
  entry_mask_t                          admit_select;
  req_hdr_t         [TABLE_ENTRIES-1:0] entry_hdr;
  port_id_t                             admit_port;
  req_hdr_t                             admit_hdr;
  slot_id_t                             admit_slot;
  logic                                 admit_valid_q;
  admit_t                               admit_q;
  logic                                 alloc_q;
  logic                                 lock_set_old;
  logic                                 lock_set_new;
  logic                                 lock_release;
  logic             [  EVQ_ENTRIES-1:0] evict_valid_q;
  line_addr_t       [ LOCK_QUERIES-1:0] query_line;
  logic             [ LOCK_QUERIES-1:0] evict_hit;
  logic             [ LOCK_QUERIES-1:0] wait_hit;
  logic             [ LOCK_QUERIES-1:0] query_locked;
  logic                                 wait_released;

  // Slots
  slot_mask_t                           busy_q;
  slot_count_t                          io_slots;
  logic                                 io_room;
  table_id_t        [        SLOTS-1:0] slot_entry_q;
  port_id_t         [        SLOTS-1:0] slot_port_q;
  line_addr_t       [        SLOTS-1:0] slot_line_q;
  slot_mask_t                           slot_orphan_q;
  slot_mask_t                           slot_acked_q;
  slot_mask_t                           slot_orphan;
  slot_mask_t                           slot_reset;
  slot_mask_t                           slot_ack_match;
  slot_mask_t                           wait_alloc;
  cache_id_t        [        SLOTS-1:0] wait_cache;
  logic             [       CACHES-1:0] wait_ack_hit;
  logic             [       CACHES-1:0] slot_ack_hit;

  // Credits, events and errors
  credit_count_t    [        PORTS-1:0] credit_q;
  port_mask_t                           port_error;
  table_events_t                        events_q;
  protocol_error_t                      error_q;
  logic             [       CACHES-1:0] cport_quiet_q;
  logic                                 io_quiet_q;

  // Gather the five ports
  always_comb begin
    for (int unsigned p = 0; p < CACHES; p++) begin
      port_reset[p] = cport_reset_i[p];
      port_valid[p] = cport_tbl_req_valid_i[p];
      port_hdr[p]   = cport_tbl_req_i[p];
    end
    port_reset[IO_PORT] = io_reset_i;
    port_valid[IO_PORT] = io_tbl_req_valid_i;
    port_hdr[IO_PORT]   = io_tbl_req_i;
  end

  // Check each arriving header against its entry
  for (genvar p = 0; p < PORTS; p++) begin : g_arrive
    logic txn_ok;

    assign port_entry[p] = entry_of(port_id_t'(p), port_hdr[p].txn);
    if (p == IO_PORT) begin : g_io
      assign txn_ok = 1'b1;
    end else begin : g_cache
      assign txn_ok = int'(port_hdr[p].txn) < CACHE_TXNS;
    end
    assign arrive_ok[p] = port_valid[p] && !port_reset[p] && txn_ok &&
        !parked_q[port_entry[p]] && !valid_q[port_entry[p]];
    assign arrive_error[p] = port_valid[p] && !port_reset[p] && !arrive_ok[p];
  end

  // Port FIFOs; an empty FIFO passes the arriving header straight on
  for (genvar p = 0; p < PORTS; p++) begin : g_fifo
    localparam int unsigned DEPTH = p == IO_PORT ? IO_FIFO_DEPTH : REQ_FIFO_DEPTH;
    localparam int unsigned PTR_W = $clog2(DEPTH);

    logic    [PTR_W-1:0] head_q;
    logic    [PTR_W-1:0] tail_q;
    logic    [  PTR_W:0] count_q;
    io_txn_t [DEPTH-1:0] txn_q;

    assign fifo_any[p] = count_q != '0;
    assign fifo_head[p] = txn_q[head_q];
    assign fifo_pop[p] = enter_select[p] && fifo_any[p];
    assign fifo_push[p] = arrive_ok[p] && !(enter_select[p] && !fifo_any[p]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q  <= '0;
        tail_q  <= '0;
        count_q <= '0;
      end else if (port_reset[p]) begin
        head_q  <= '0;
        tail_q  <= '0;
        count_q <= '0;
      end else begin
        if (fifo_pop[p]) begin
          head_q <= head_q + PTR_W'(1);
        end
        if (fifo_push[p]) begin
          tail_q <= tail_q + PTR_W'(1);
        end
        count_q <= count_q + (PTR_W + 1)'(fifo_push[p]) - (PTR_W + 1)'(fifo_pop[p]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (fifo_push[p]) begin
        txn_q[tail_q] <= port_hdr[p].txn;
      end
    end

    // Entry, line and kind of the header that would enter from this port
    always_comb begin
      head_entry[p] = port_entry[p];
      head_line[p]  = addr_line(port_hdr[p].addr);
      head_kind[p]  = port_hdr[p].kind;
      if (fifo_any[p]) begin
        head_entry[p] = entry_of(port_id_t'(p), fifo_head[p]);
        head_line[p]  = entry_line[head_entry[p]];
        head_kind[p]  = kind_q[head_entry[p]];
      end
    end
  end

  // Compare the head of every port with the entries, the victim line and the locks
  // Every port is compared before the pick, because the header of a port with an empty FIFO
  // arrives late in the cycle and is still admitted in it.
  // An entry that finishes this cycle still blocks the new header for one cycle, because the
  // ACK wait it may open is visible to the lock check only from the next cycle.
  for (genvar p = 0; p < PORTS; p++) begin : g_head
    for (genvar e = 0; e < TABLE_ENTRIES; e++) begin : g_same_line
      assign head_same_line[p][e] = valid_q[e] && entry_line[e] == head_line[p];
    end

    assign head_victim[p] = head_line[p] == victim_line_q;
    assign query_line[QUERY_HEAD+p] = head_line[p];
    assign head_locked[p] = query_locked[QUERY_HEAD+p];
    assign head_ready[p] = head_same_line[p] == '0 &&
        (head_kind[p] != KIND_WRITE_UNIQUE || io_tbl_stage_valid_i) &&
        (!(head_kind[p] inside {KIND_READ_ONCE, KIND_WRITE_UNIQUE}) || io_room);
  end

  // Pick the port whose header enters its entry this cycle
  assign enter_request = (fifo_any | arrive_ok) & ~port_reset;
  assign enter_valid = enter_request != '0;
  assign enter_select = pick_port_mask(enter_request, enter_last_q);

  always_comb begin
    enter_port = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (enter_select[p]) begin
        enter_port = enter_port | port_id_t'(p);
      end
    end
  end

  assign enter_bypass = (enter_select & ~fifo_any) != '0;

  // Take the results of the picked port
  always_comb begin
    enter_entry = '0;
    enter_kind = KIND_READ_SHARED;
    enter_same_line = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (enter_select[p]) begin
        enter_entry = enter_entry | head_entry[p];
        enter_kind = head_kind[p];
        enter_same_line = enter_same_line | head_same_line[p];
      end
    end
  end

  assign enter_ready = (enter_select & head_ready) != '0;
  assign enter_locked = (enter_select & head_locked) != '0;

  // Keep slots for the caches
  // The I/O port holds at most IO_SLOTS slots, because an I/O slot can wait without bound for
  // IORSP credits, and the caches must still make progress while it does.
  always_comb begin
    io_slots = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      io_slots = io_slots + slot_count_t'(busy_q[s] && slot_port_q[s] == IO_PORT);
    end
  end

  assign io_room = io_slots < slot_count_t'(IO_SLOTS);

  // Lines of the entries
  for (genvar e = 0; e < TABLE_ENTRIES; e++) begin : g_line
    assign entry_line[e] = addr_line(addr_q[e]);
  end

  // Candidates: no older entry of the line, not in a slot, not known to be locked
  // The port resets and the I/O staging buffer are applied only after the pick within each group,
  // so the flops alone decide a group's first candidate and its lock check.
  for (genvar e = 0; e < TABLE_ENTRIES; e++) begin : g_candidate
    localparam port_id_t PORT = port_of(table_id_t'(e));

    if (PORT == HOME_PORT) begin : g_home
      assign entry_ready[e] = valid_q[e] && !in_slot_q[e] && dep_q[e] == '0;
      assign io_write[e]    = 1'b0;
      assign entry_reset[e] = 1'b0;
    end else if (PORT == IO_PORT) begin : g_io
      assign entry_ready[e] = valid_q[e] && !in_slot_q[e] && dep_q[e] == '0 && io_room;
      assign io_write[e]    = kind_q[e] == KIND_WRITE_UNIQUE;
      assign entry_reset[e] = port_reset[PORT];
    end else begin : g_cache
      assign entry_ready[e] = valid_q[e] && !in_slot_q[e] && dep_q[e] == '0 && !full_hold[e];
      assign io_write[e]    = 1'b0;
      assign entry_reset[e] = port_reset[PORT];
    end
  end

  // Index the candidates by the state of the I/O staging buffer, empty first
  assign ready_stage[0] = entry_ready & ~io_write;
  assign ready_stage[1] = entry_ready;
  assign eligible_stage[0] = ready_stage[0] & ~lock_seen_q;
  assign eligible_stage[1] = ready_stage[1] & ~lock_seen_q;

  // Mark the entries after the last pick within its own group
  assign last_group = port_of(old_last_q);

  assign near_mask[0] = 1'b0;

  for (genvar e = 1; e < TABLE_ENTRIES; e++) begin : g_near
    assign near_mask[e] = table_id_t'(e) > old_last_q && port_of(table_id_t'(e)) == last_group;
  end

  // Find the first candidate of each group and of the entries after the last pick
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam entry_mask_t GROUP = group_entries(port_id_t'(g));

    for (genvar i = 0; i < STAGES; i++) begin : g_stage
      if (g == IO_PORT || i == 0) begin : g_pick
        assign group_first[g][i] = lowest_entry(eligible_stage[i] & GROUP);
        assign group_eligible[g][i] = (eligible_stage[i] & GROUP) != '0;
        assign group_ready[g][i] = (ready_stage[i] & GROUP) != '0;
        assign group_near[g][i] = (eligible_stage[i] & GROUP & near_mask) != '0;
      end else begin : g_same
        assign group_first[g][i] = group_first[g][0];
        assign group_eligible[g][i] = group_eligible[g][0];
        assign group_ready[g][i] = group_ready[g][0];
        assign group_near[g][i] = group_near[g][0];
      end
    end

    assign query_line[g] = select_line(group_first[g][0], entry_line);
    assign group_locked[g][0] = query_locked[g];
    if (g == IO_PORT) begin : g_io
      assign query_line[QUERY_IO_WRITE] = select_line(group_first[g][1], entry_line);
      assign group_locked[g][1] = query_locked[QUERY_IO_WRITE];
    end else begin : g_other
      assign group_locked[g][1] = query_locked[g];
    end
  end

  for (genvar i = 0; i < STAGES; i++) begin : g_near_first
    assign near_first[i] = lowest_entry(eligible_stage[i] & near_mask);
    assign query_line[QUERY_NEAR+i] = select_line(near_first[i], entry_line);
    assign near_locked[i] = query_locked[QUERY_NEAR+i];
  end

  // Check the candidate lines against the queued evictions and the ACK waits
  always_comb begin
    for (int unsigned i = 0; i < LOCK_QUERIES; i++) begin
      evict_hit[i] = 1'b0;
      for (int unsigned k = 0; k < EVQ_ENTRIES; k++) begin
        if (evict_pending_valid_i[k] && evict_pending_line_i[k] == query_line[i]) begin
          evict_hit[i] = 1'b1;
        end
      end
    end
  end

  assign query_locked = evict_hit | wait_hit;

  // Rotate priority to the entry after the last pick
  // The entries after it in its own group go first, then the groups above, then every group
  // from the lowest again.
  assign group_enable = {1'b1, ~port_reset};

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_any[g] = group_enable[g] && group_eligible[g][io_tbl_stage_valid_i];
      group_after[g] = port_id_t'(g) > last_group;
    end
    near_found = 1'b0;
    candidate_any = 1'b0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      near_found = near_found || (group_enable[g] && group_near[g][io_tbl_stage_valid_i]);
      candidate_any = candidate_any || (group_enable[g] && group_ready[g][io_tbl_stage_valid_i]);
    end
  end

  assign group_later = group_any & group_after;

  always_comb begin
    group_select = group_later != '0 ? group_later : group_any;
    group_select = near_found ? '0 : group_select & ~(group_select - group_mask_t'(1));
  end

  always_comb begin
    old_pick_mask = near_found ? near_first[io_tbl_stage_valid_i] : '0;
    old_locked = near_found && near_locked[io_tbl_stage_valid_i];
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (group_select[g]) begin
        old_pick_mask = old_pick_mask | group_first[g][io_tbl_stage_valid_i];
        old_locked = old_locked || group_locked[g][io_tbl_stage_valid_i];
      end
    end
  end

  assign old_any = near_found || group_any != '0;
  assign old_pick = entry_index(old_pick_mask);

  // Admit one request: an older candidate first, else the header entering now
  assign can_admit = dir_tbl_init_done_i && dir_tbl_lookup_ready_i && busy_q != '1;
  assign admit_old = can_admit && old_any && !old_locked;
  assign admit_new = can_admit && !old_any && enter_valid && enter_ready && !enter_locked;
  assign admit = admit_old || admit_new;
  assign lock_set_old = can_admit && old_any && old_locked;
  assign lock_set_new = enter_valid && enter_locked;
  assign admit_slot = lowest_slot(~busy_q);
  assign admit_entry = old_any ? old_pick : enter_entry;
  assign admit_select = old_any ? old_pick_mask : enter_mask;
  assign admit_mask = admit ? admit_select : '0;
  assign admit_port = port_of(admit_entry);

  // Header of every entry, with the operand of the cache entries
  for (genvar e = 0; e < TABLE_ENTRIES; e++) begin : g_entry_hdr
    localparam int unsigned TXN = e >= BACK_INVAL_BASE ? e - BACK_INVAL_BASE :
        e >= CACHE_ENTRIES ? e - CACHE_ENTRIES : e % CACHE_TXNS;

    assign entry_hdr[e].kind = kind_q[e];
    assign entry_hdr[e].txn  = txn_id_t'(TXN);
    assign entry_hdr[e].addr = addr_q[e];
    if (e < CACHE_ENTRIES) begin : g_cache
      assign entry_hdr[e].amo_fn = operand_q[e].amo_fn;
      assign entry_hdr[e].strb   = operand_q[e].strb;
      assign entry_hdr[e].data   = operand_q[e].data;
    end else begin : g_other
      assign entry_hdr[e].amo_fn = AMO_SWAP;
      assign entry_hdr[e].strb   = '0;
      assign entry_hdr[e].data   = '0;
    end
  end

  always_comb begin
    admit_hdr = select_hdr(admit_select, entry_hdr);
    if (!old_any && enter_bypass) begin
      admit_hdr = port_hdr[enter_port];
      if (enter_port == IO_PORT) begin
        admit_hdr.amo_fn = AMO_SWAP;
        admit_hdr.strb   = '0;
        admit_hdr.data   = '0;
      end
    end
  end

  // Admission register, read by the engine and the directory
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_valid_q <= 1'b0;
      old_last_q    <= '0;
      enter_last_q  <= '0;
    end else begin
      admit_valid_q <= admit;
      if (can_admit && old_any) begin
        old_last_q <= old_pick;
      end
      if (enter_valid) begin
        enter_last_q <= enter_port;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit) begin
      admit_q.slot   <= admit_slot;
      admit_q.entry  <= admit_entry;
      admit_q.port   <= admit_port;
      admit_q.txn    <= admit_hdr.txn;
      admit_q.kind   <= admit_hdr.kind;
      admit_q.addr   <= admit_hdr.addr;
      admit_q.amo_fn <= admit_hdr.amo_fn;
      admit_q.strb   <= admit_hdr.strb;
      admit_q.data   <= admit_hdr.data;
      alloc_q        <= alloc_kind(admit_hdr.kind);
    end
  end

  assign tbl_eng_admit_valid_o = admit_valid_q;
  assign tbl_eng_admit_o = admit_q;
  assign tbl_dir_lookup_valid_o = admit_valid_q;
  assign tbl_dir_lookup_o.slot = admit_q.slot;
  assign tbl_dir_lookup_o.line = addr_line(admit_q.addr);
  assign tbl_dir_lookup_o.port = admit_q.port;
  assign tbl_dir_lookup_o.kind = admit_q.kind;
  assign tbl_dir_lookup_o.alloc = alloc_q;

  // Slots finishing, retried, or left behind by an endpoint reset
  always_comb begin
    entry_done  = '0;
    entry_retry = '0;
    entry_lost  = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_reset[s] = 1'b0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (slot_port_q[s] == port_id_t'(p)) begin
          slot_reset[s] = port_reset[p];
        end
      end
      slot_orphan[s] = slot_orphan_q[s] || slot_reset[s];
      if (busy_q[s] && eng_tbl_slot_done_i[s]) begin
        entry_done[slot_entry_q[s]] = 1'b1;
      end
      if (busy_q[s] && eng_tbl_slot_retry_i[s]) begin
        entry_retry[slot_entry_q[s]] = 1'b1;
        entry_lost[slot_entry_q[s]]  = slot_orphan[s];
      end
    end
  end

  // A retried request of a reset port leaves the table with its slot
  assign entry_free = entry_done | entry_lost | (entry_reset & (valid_q | parked_q) & ~in_slot_q);

  // Take the slot that retries because its set is full
  // The snoop filter answers one lookup per cycle, so at most one slot retries this way in a cycle.
  always_comb begin
    full_valid = 1'b0;
    full_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (busy_q[s] && eng_tbl_slot_retry_i[s] && eng_tbl_slot_full_i[s] && !slot_orphan[s]) begin
        full_valid = 1'b1;
        full_slot  = slot_id_t'(s);
      end
    end
  end

  // Make the back-invalidation in the next cycle, and keep the retried request out of the
  // candidates until then
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= 1'b0;
    end else begin
      full_q <= full_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (full_valid) begin
      full_entry_q  <= slot_entry_q[full_slot];
      full_line_q   <= slot_line_q[full_slot];
      victim_line_q <= eng_tbl_victim_line_i[full_slot];
    end
  end

  always_comb begin
    full_hold = '0;
    full_hold[full_entry_q] = full_q;
  end

  // Compare the victim line with every entry and the entering header
  for (genvar e = 0; e < TABLE_ENTRIES; e++) begin : g_victim
    assign victim_same_line[e] = valid_q[e] && entry_line[e] == victim_line_q;
  end

  assign victim_enter = (enter_select & head_victim) != '0;

  // Split the victim line's entries into those in a slot and those parked
  // A back-invalidation waits only for the first kind, and the parked ones wait behind it, so the
  // entries that others wait for never wait on a parked request.
  assign victim_line_entries = victim_same_line | (victim_enter ? enter_mask : '0);
  assign victim_running = victim_line_entries & (in_slot_q | admit_mask);
  assign victim_parked = victim_line_entries & ~(in_slot_q | admit_mask) & REQUEST_MASK;

  // Find the back-invalidations of the retried request's own line
  always_comb begin
    for (int unsigned b = 0; b < BACK_INVAL_ENTRIES; b++) begin
      back_inval_line[b] = back_inval_valid[b] && !entry_free[BACK_INVAL_BASE+b] &&
          entry_line[BACK_INVAL_BASE+b] == full_line_q;
    end
  end

  // Reuse the entry of the victim line, else take a free one
  assign back_inval_valid = valid_q[BACK_INVAL_BASE+:BACK_INVAL_ENTRIES];
  assign back_inval_reuse = victim_same_line[BACK_INVAL_BASE+:BACK_INVAL_ENTRIES] &
      ~entry_free[BACK_INVAL_BASE+:BACK_INVAL_ENTRIES];
  assign back_inval_free = ~back_inval_valid;
  assign back_inval_new = back_inval_free & ~(back_inval_free - back_inval_mask_t'(1));

  // With every entry taken, wait for all of them, except one that already waits for the retried
  // request, because that pair would never end.
  always_comb begin
    for (int unsigned b = 0; b < BACK_INVAL_ENTRIES; b++) begin
      back_inval_busy[b] = back_inval_valid[b] && !dep_q[BACK_INVAL_BASE+b][full_entry_q];
    end
  end

  always_comb begin
    back_inval_wait = back_inval_busy;
    if (back_inval_reuse != '0) begin
      back_inval_wait = back_inval_reuse;
    end else if (back_inval_free != '0) begin
      back_inval_wait = back_inval_new;
    end
  end

  assign back_inval_create = full_q && back_inval_reuse == '0 && back_inval_free != '0;

  always_comb begin
    back_inval_entry = table_id_t'(BACK_INVAL_BASE);
    for (int b = BACK_INVAL_ENTRIES - 1; b >= 0; b--) begin
      if (back_inval_new[b]) begin
        back_inval_entry = table_id_t'(BACK_INVAL_BASE + b);
      end
    end
  end

  always_comb begin
    create_mask = '0;
    create_mask[BACK_INVAL_BASE+:BACK_INVAL_ENTRIES] = back_inval_create ? back_inval_new : '0;
  end

  // Entry state
  always_comb begin
    enter_mask = '0;
    push_mask = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      enter_mask[head_entry[p]] = enter_select[p];
    end
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (fifo_push[p]) begin
        push_mask[port_entry[p]] = 1'b1;
      end
    end
  end

  assign parked_d = (parked_q & ~entry_free & ~enter_mask) | push_mask;
  assign valid_d  = (valid_q & ~entry_free) | enter_mask | create_mask;

  // Update the dependency rows
  always_comb begin
    for (int unsigned e = 0; e < TABLE_ENTRIES; e++) begin
      dep_d[e] = dep_q[e];
      if (enter_mask[e]) begin
        dep_d[e] = enter_same_line;
      end else if (create_mask[e]) begin
        dep_d[e] = victim_running;
      end
      if (back_inval_create && victim_parked[e]) begin
        dep_d[e] = dep_d[e] | create_mask;
      end
      if (full_hold[e]) begin
        dep_d[e][BACK_INVAL_BASE+:BACK_INVAL_ENTRIES] =
            dep_d[e][BACK_INVAL_BASE+:BACK_INVAL_ENTRIES] | back_inval_wait | back_inval_line;
      end
      if (full_q && e >= BACK_INVAL_BASE) begin
        dep_d[e][full_entry_q] = 1'b0;
      end
      dep_d[e] = dep_d[e] & ~entry_free;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q  <= '0;
      valid_q   <= '0;
      in_slot_q <= '0;
      dep_q     <= '0;
    end else begin
      parked_q  <= parked_d;
      valid_q   <= valid_d;
      in_slot_q <= (in_slot_q & ~entry_done & ~entry_retry) | admit_mask;
      dep_q     <= dep_d;
    end
  end

  // Try known-locked candidates again when a lock goes or nothing else is left
  assign lock_release = wait_released || (evict_valid_q & ~evict_pending_valid_i) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_seen_q   <= '0;
      evict_valid_q <= '0;
    end else begin
      evict_valid_q <= evict_pending_valid_i;
      if (lock_release || (candidate_any && !old_any)) begin
        lock_seen_q <= '0;
      end else begin
        lock_seen_q <= (lock_seen_q & ~entry_free) |
            (lock_set_old ? old_pick_mask : '0) | (lock_set_new ? enter_mask : '0);
      end
    end
  end

  // Payload, written as the header arrives or the back-invalidation is made
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (arrive_ok[p]) begin
        kind_q[port_entry[p]] <= port_hdr[p].kind;
        addr_q[port_entry[p]] <= port_hdr[p].addr;
      end
    end
    if (back_inval_create) begin
      kind_q[back_inval_entry] <= KIND_BACK_INVAL;
      addr_q[back_inval_entry] <= {victim_line_q, OFFSET_W'(0)};
    end
    for (int unsigned p = 0; p < CACHES; p++) begin
      if (arrive_ok[p]) begin
        operand_q[port_entry[p][CACHE_TXN_W+CACHE_W-1:0]].amo_fn <= port_hdr[p].amo_fn;
        operand_q[port_entry[p][CACHE_TXN_W+CACHE_W-1:0]].strb   <= port_hdr[p].strb;
        operand_q[port_entry[p][CACHE_TXN_W+CACHE_W-1:0]].data   <= port_hdr[p].data;
      end
    end
  end

  // Slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= '0;
      slot_orphan_q <= '0;
      slot_acked_q  <= '0;
    end else begin
      busy_q        <= (busy_q & ~eng_tbl_slot_done_i & ~eng_tbl_slot_retry_i) |
          (admit ? slot_mask_t'(1) << admit_slot : '0);
      slot_orphan_q <= busy_q & slot_orphan;
      slot_acked_q <= busy_q & (slot_acked_q | slot_ack_match);
      if (admit) begin
        slot_orphan_q[admit_slot] <= 1'b0;
        slot_acked_q[admit_slot]  <= 1'b0;
      end
    end
  end

  // Fill the next free slot in every cycle, admitted or not
  // A free slot's fields are never read, and leaving admit out of the enable keeps it off the
  // several hundred slot flops.
  always_ff @(posedge clk_i) begin
    if (!busy_q[admit_slot]) begin
      slot_entry_q[admit_slot] <= admit_entry;
      slot_port_q[admit_slot]  <= admit_port;
      slot_line_q[admit_slot]  <= addr_line(admit_hdr.addr);
    end
  end

  // An ACK can overtake the end of its slot; the slot then needs no ACK wait
  always_comb begin
    slot_ack_hit = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      cache_id_t cache;
      cache = slot_port_q[s][CACHE_W-1:0];
      slot_ack_match[s] = busy_q[s] && !slot_orphan[s] && cache_port(slot_port_q[s]) &&
          cport_tbl_ack_valid_i[cache] && !wait_ack_hit[cache] &&
          cport_tbl_ack_i[cache].line == slot_line_q[s];
      wait_cache[s] = cache;
      wait_alloc[s] = busy_q[s] && eng_tbl_slot_done_i[s] && eng_tbl_slot_ack_i[s] &&
          !slot_orphan[s] && cache_port(slot_port_q[s]) && !slot_acked_q[s] && !slot_ack_match[s];
      if (slot_ack_match[s]) begin
        slot_ack_hit[cache] = 1'b1;
      end
    end
  end

  bb_home_ack_wait #(
      .QUERIES(LOCK_QUERIES)
  ) u_ack_wait (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cport_reset_i(cport_reset_i),
      .alloc_valid_i(wait_alloc),
      .alloc_cache_i(wait_cache),
      .alloc_line_i (slot_line_q),
      .ready_o      (tbl_eng_ack_wait_ready_o),
      .ack_valid_i  (cport_tbl_ack_valid_i),
      .ack_i        (cport_tbl_ack_i),
      .ack_hit_o    (wait_ack_hit),
      .query_line_i (query_line),
      .query_hit_o  (wait_hit),
      .released_o   (wait_released)
  );

  // Credits, one pulse per cycle per port
  for (genvar p = 0; p < PORTS; p++) begin : g_credit
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[p] <= '0;
      end else if (port_reset[p]) begin
        credit_q[p] <= '0;
      end else begin
        credit_q[p] <= credit_q[p] + credit_count_t'(enter_select[p]) +
            credit_count_t'(arrive_error[p]) - credit_count_t'(credit_q[p] != '0);
      end
    end

    if (p == IO_PORT) begin : g_io
      assign tbl_io_req_credit_o = credit_q[p] != '0;
    end else begin : g_cache
      assign tbl_cport_req_credit_o[p] = credit_q[p] != '0;
    end
  end

  // Protocol errors, the lowest port reported
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      port_error[p] = arrive_error[p];
    end
    for (int unsigned c = 0; c < CACHES; c++) begin
      port_error[c] = port_error[c] ||
          (cport_tbl_ack_valid_i[c] && !wait_ack_hit[c] && !slot_ack_hit[c]);
    end
  end

  // Count requests as they enter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      error_q  <= '0;
    end else begin
      events_q.read_shared  <= enter_valid && enter_kind == KIND_READ_SHARED;
      events_q.read_unique  <= enter_valid && enter_kind == KIND_READ_UNIQUE;
      events_q.upgrade      <= enter_valid && enter_kind == KIND_UPGRADE;
      events_q.atomic       <= enter_valid && enter_kind == KIND_ATOMIC;
      events_q.read_once    <= enter_valid && enter_kind == KIND_READ_ONCE;
      events_q.write_unique <= enter_valid && enter_kind == KIND_WRITE_UNIQUE;
      error_q.valid         <= port_error != '0;
      error_q.port          <= pick_port(port_error, IO_PORT);
    end
  end

  assign tbl_regs_events_o = events_q;
  assign tbl_regs_protocol_error_o = error_q;

  // Ports with no entry left, parked or in a slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cport_quiet_q <= '1;
      io_quiet_q    <= 1'b1;
    end else begin
      for (int unsigned c = 0; c < CACHES; c++) begin
        cport_quiet_q[c] <= (valid_d[c*CACHE_TXNS+:CACHE_TXNS] |
                             parked_d[c*CACHE_TXNS+:CACHE_TXNS]) == '0;
      end
      io_quiet_q <= (valid_d[CACHE_ENTRIES+:IO_TXNS] | parked_d[CACHE_ENTRIES+:IO_TXNS]) == '0;
    end
  end

  assign tbl_cport_quiet_o = cport_quiet_q;
  assign tbl_io_quiet_o = io_quiet_q;

endmodule
