// Home request table formal harness

module bb_home_table_formal
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic             clk_i,
    input logic             dir_tbl_init_done_i,
    input logic             dir_tbl_lookup_ready_i,
    input logic       [1:0] reset_i,
    input logic       [1:0] req_valid_i,
    input logic       [1:0] req_txn_i,
    input logic       [1:0] req_line_i,
    input req_kind_e  [1:0] req_kind_i,
    input logic       [1:0] ack_valid_i,
    input logic       [1:0] ack_line_i,
    input logic       [1:0] evict_valid_i,
    input logic       [1:0] evict_line_i,
    input slot_mask_t       eng_tbl_slot_done_i,
    input slot_mask_t       eng_tbl_slot_ack_i,
    input slot_mask_t       eng_tbl_slot_retry_i,
    input slot_mask_t       eng_tbl_slot_full_i
);

  // Two caches with two transaction IDs each, two lines and two eviction entries
  localparam int unsigned CACHES_USED = 2;
  localparam int unsigned TXNS_USED = 2;
  localparam int unsigned LINES_USED = 2;
  localparam int unsigned EVICTS_USED = 2;
  localparam int unsigned USERS = CACHES_USED * TXNS_USED;
  localparam int unsigned BACK_INVAL_BASE = CACHES * CACHE_TXNS + IO_TXNS;

  typedef logic [$clog2(USERS)-1:0] user_t;

  logic                                              init_q = 1'b1;
  logic                                              rst_ni;

  logic            [     CACHES-1:0]                 cport_reset_i;
  logic                                              io_reset_i;
  logic            [     CACHES-1:0]                 cport_tbl_req_valid_i;
  req_hdr_t        [     CACHES-1:0]                 cport_tbl_req_i;
  logic                                              io_tbl_req_valid_i;
  req_hdr_t                                          io_tbl_req_i;
  logic                                              io_tbl_stage_valid_i;
  logic            [     CACHES-1:0]                 cport_tbl_ack_valid_i;
  ack_flit_t       [     CACHES-1:0]                 cport_tbl_ack_i;
  logic            [EVQ_ENTRIES-1:0]                 evict_pending_valid_i;
  line_addr_t      [EVQ_ENTRIES-1:0]                 evict_pending_line_i;

  logic            [     CACHES-1:0]                 tbl_cport_req_credit_o;
  logic                                              tbl_io_req_credit_o;
  logic                                              tbl_dir_lookup_valid_o;
  dir_lookup_t                                       tbl_dir_lookup_o;
  logic                                              tbl_eng_admit_valid_o;
  admit_t                                            tbl_eng_admit_o;
  logic                                              tbl_eng_ack_wait_ready_o;
  line_addr_t      [      SLOTS-1:0]                 eng_tbl_victim_line_i;
  logic            [     CACHES-1:0]                 tbl_cport_quiet_o;
  logic                                              tbl_io_quiet_o;
  table_events_t                                     tbl_regs_events_o;
  protocol_error_t                                   tbl_regs_protocol_error_o;

  slot_mask_t                                        slot_busy_q;
  logic            [      SLOTS-1:0]                 slot_line_q;
  cache_id_t       [      SLOTS-1:0]                 slot_cache_q;
  slot_mask_t                                        slot_home_q;
  slot_mask_t                                        slot_full;
  slot_mask_t                                        slot_orphan_q;
  slot_mask_t                                        slot_acked_q;
  slot_mask_t                                        slot_orphan;
  slot_mask_t                                        slot_ack_now;
  slot_mask_t                                        slot_new;
  slot_mask_t                                        slot_end;
  logic            [CACHES_USED-1:0][LINES_USED-1:0] wait_q;
  logic            [CACHES_USED-1:0][LINES_USED-1:0] ack_owed;
  logic            [CACHES_USED-1:0][LINES_USED-1:0] wait_rtl;
  logic            [ LINES_USED-1:0]                 line_busy;
  logic            [ LINES_USED-1:0]                 line_locked;

  logic            [      USERS-1:0]                 user_live_q;
  logic            [      USERS-1:0]                 user_older_q;
  logic            [      USERS-1:0]                 user_line_q;
  logic            [      USERS-1:0]                 user_line;
  logic            [      USERS-1:0]                 user_arrive;
  logic            [      USERS-1:0]                 user_free;
  table_id_t       [      USERS-1:0]                 user_entry;
  slot_id_t        [      USERS-1:0]                 user_slot_q;
  logic            [      USERS-1:0]                 user_in_slot_q;
  logic            [      USERS-1:0]                 user_full;
  logic            [      USERS-1:0]                 user_full_q;
  logic            [      USERS-1:0]                 user_wait_q;
  logic            [      USERS-1:0]                 user_wait_new_q;
  logic            [      USERS-1:0]                 user_victim_q;
  logic            [      USERS-1:0]                 user_done_wait_q;
  logic            [ LINES_USED-1:0]                 back_inval_line;
  logic                                              back_inval_duplicate;
  logic                                              back_inval_room;
  logic                                              admit_back_inval;
  logic            [CACHES_USED-1:0]                 cport_idle;

  logic                                              admit_line;
  user_t                                             admit_user;
  logic                                              admit_user_valid;
  logic                                              wait_duplicate;
  logic                                              ack_release_q;
  logic                                              ack_release_line_q;
  int unsigned                                       wait_alloc_count;
  int unsigned                                       wait_taken_count;

  // Reset in the first cycle only
  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  bb_home_table u_table (.*);

  // Build requests, ACKs and evictions of the small space, the other ports held in reset
  always_comb begin
    cport_reset_i         = '1;
    cport_tbl_req_valid_i = '0;
    cport_tbl_req_i       = '0;
    cport_tbl_ack_valid_i = '0;
    cport_tbl_ack_i       = '0;
    evict_pending_valid_i = '0;
    evict_pending_line_i  = '0;
    for (int unsigned cache = 0; cache < CACHES_USED; cache++) begin
      cport_reset_i[cache]         = reset_i[cache];
      cport_tbl_req_valid_i[cache] = req_valid_i[cache];
      cport_tbl_req_i[cache].kind  = req_kind_i[cache];
      cport_tbl_req_i[cache].txn   = txn_id_t'(req_txn_i[cache]);
      cport_tbl_req_i[cache].addr  = paddr_t'({req_line_i[cache], OFFSET_W'(0)});
      cport_tbl_ack_valid_i[cache] = ack_valid_i[cache];
      cport_tbl_ack_i[cache].line  = line_addr_t'(ack_line_i[cache]);
    end
    for (int unsigned entry = 0; entry < EVICTS_USED; entry++) begin
      evict_pending_valid_i[entry] = evict_valid_i[entry];
      evict_pending_line_i[entry]  = line_addr_t'(evict_line_i[entry]);
    end
  end

  assign io_reset_i           = 1'b1;
  assign io_tbl_req_valid_i   = 1'b0;
  assign io_tbl_req_i         = '0;
  assign io_tbl_stage_valid_i = 1'b0;

  // Name the other line as the victim of a full set
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      eng_tbl_victim_line_i[slot] = line_addr_t'(!slot_line_q[slot]);
    end
  end

  // Send only the kinds a cache sends
  m_cache_kind :
  assume property (@(posedge clk_i) (req_kind_i[0] <= KIND_ATOMIC) && (req_kind_i[1] <= KIND_ATOMIC));

  // Follow the slots as the engine sees them, from the admission register to done or retry
  always_comb begin
    slot_new = '0;
    if (tbl_eng_admit_valid_o) begin
      slot_new[tbl_eng_admit_o.slot] = 1'b1;
    end
    slot_end = slot_busy_q & (eng_tbl_slot_done_i | eng_tbl_slot_retry_i);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_orphan[slot] = !slot_home_q[slot]
          && (slot_orphan_q[slot] || cport_reset_i[slot_cache_q[slot]]);
      slot_ack_now[slot] = !slot_home_q[slot] && cport_tbl_ack_valid_i[slot_cache_q[slot]]
          && (cport_tbl_ack_i[slot_cache_q[slot]].line[0] == slot_line_q[slot]);
    end
    slot_full = slot_busy_q & eng_tbl_slot_retry_i & eng_tbl_slot_full_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_busy_q   <= '0;
      slot_orphan_q <= '0;
      slot_acked_q  <= '0;
    end else begin
      slot_busy_q   <= (slot_busy_q & ~slot_end) | slot_new;
      slot_orphan_q <= slot_orphan;
      slot_acked_q  <= slot_acked_q | slot_ack_now;
      if (tbl_eng_admit_valid_o) begin
        slot_orphan_q[tbl_eng_admit_o.slot] <= (tbl_eng_admit_o.port != HOME_PORT)
            && cport_reset_i[tbl_eng_admit_o.port[CACHE_W-1:0]];
        slot_acked_q[tbl_eng_admit_o.slot] <= (tbl_eng_admit_o.port != HOME_PORT)
            && cport_tbl_ack_valid_i[tbl_eng_admit_o.port[CACHE_W-1:0]]
            && (cport_tbl_ack_i[tbl_eng_admit_o.port[CACHE_W-1:0]].line[0]
                == tbl_eng_admit_o.addr[OFFSET_W]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbl_eng_admit_valid_o) begin
      slot_line_q[tbl_eng_admit_o.slot]  <= tbl_eng_admit_o.addr[OFFSET_W];
      slot_cache_q[tbl_eng_admit_o.slot] <= tbl_eng_admit_o.port[CACHE_W-1:0];
      slot_home_q[tbl_eng_admit_o.slot]  <= tbl_eng_admit_o.port == HOME_PORT;
    end
  end

  // End only a busy slot, one way, and ask for an ACK wait only while there is room
  m_slot_end :
  assume property (@(posedge clk_i) !rst_ni
      || ((((eng_tbl_slot_done_i | eng_tbl_slot_retry_i) & ~slot_busy_q) == '0)
          && ((eng_tbl_slot_done_i & eng_tbl_slot_retry_i) == '0)
          && ((eng_tbl_slot_ack_i & ~eng_tbl_slot_done_i) == '0)
          && (((eng_tbl_slot_done_i & eng_tbl_slot_ack_i) == '0) || tbl_eng_ack_wait_ready_o)));

  // Find a set full only for a cache's request, one retry at a time, and end a back-invalidation
  // without an ACK wait
  m_slot_full :
  assume property (@(posedge clk_i) !rst_ni
      || (((eng_tbl_slot_full_i & ~(eng_tbl_slot_retry_i & slot_busy_q & ~slot_home_q)) == '0)
          && ((eng_tbl_slot_full_i & (eng_tbl_slot_full_i - slot_mask_t'(1))) == '0)
          && ((eng_tbl_slot_ack_i & slot_home_q) == '0)));

  // Lines waiting for an ACK, opened at the end of a slot the cache has not yet acknowledged
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned cache = 0; cache < CACHES_USED; cache++) begin
        for (int unsigned line = 0; line < LINES_USED; line++) begin
          if (cport_reset_i[cache] || (cport_tbl_ack_valid_i[cache]
              && (cport_tbl_ack_i[cache].line[0] == 1'(line)))) begin
            wait_q[cache][line] <= 1'b0;
          end
        end
      end
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (slot_busy_q[slot] && !slot_home_q[slot] && eng_tbl_slot_done_i[slot]
            && eng_tbl_slot_ack_i[slot] && !slot_orphan[slot] && !slot_acked_q[slot]
            && !slot_ack_now[slot]) begin
          wait_q[slot_cache_q[slot]][slot_line_q[slot]] <= 1'b1;
        end
      end
    end
  end

  // Send an ACK only for a line the cache was given and has not yet acknowledged
  always_comb begin
    ack_owed  = wait_q;
    line_busy = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (slot_busy_q[slot]) begin
        line_busy[slot_line_q[slot]] = 1'b1;
        if (!slot_home_q[slot] && !slot_acked_q[slot] && !slot_orphan_q[slot]) begin
          ack_owed[slot_cache_q[slot]][slot_line_q[slot]] = 1'b1;
        end
      end
    end
  end

  for (genvar cache = 0; cache < CACHES_USED; cache++) begin : g_ack
    m_ack_owed :
    assume property (@(posedge clk_i) !rst_ni || !cport_tbl_ack_valid_i[cache]
        || ack_owed[cache][cport_tbl_ack_i[cache].line[0]]);
  end

  // Send a header only for an idle transaction ID, so that no header is refused
  for (genvar cache = 0; cache < CACHES_USED; cache++) begin : g_header
    m_header_idle_txn :
    assume property (@(posedge clk_i) !rst_ni || !cport_tbl_req_valid_i[cache]
        || cport_reset_i[cache]
        || (!u_table.valid_q[{cache_id_t'(cache), cport_tbl_req_i[cache].txn[2:0]}]
            && !u_table.parked_q[{cache_id_t'(cache), cport_tbl_req_i[cache].txn[2:0]}]));
  end

  // Remember which request of a port and line came first
  for (genvar user = 0; user < USERS; user++) begin : g_user
    localparam int unsigned CACHE = user / TXNS_USED;
    localparam int unsigned TXN = user % TXNS_USED;
    localparam int unsigned SIBLING = CACHE * TXNS_USED + (TXNS_USED - 1 - TXN);

    assign user_entry[user] = table_id_t'(CACHE * CACHE_TXNS + TXN);
    assign user_arrive[user] = u_table.arrive_ok[CACHE] && (32'(cport_tbl_req_i[CACHE].txn) == TXN);
    assign user_free[user] = u_table.entry_free[user_entry[user]];
    assign user_line[user] = user_arrive[user] ? cport_tbl_req_i[CACHE].addr[OFFSET_W]
        : user_line_q[user];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        user_live_q[user]  <= 1'b0;
        user_older_q[user] <= 1'b0;
      end else begin
        if (user_free[user]) begin
          user_live_q[user]  <= 1'b0;
          user_older_q[user] <= 1'b0;
        end
        if (user_arrive[SIBLING] && user_live_q[user] && !user_free[user]) begin
          user_older_q[user] <= 1'b1;
        end
        if (user_arrive[user]) begin
          user_live_q[user]  <= 1'b1;
          user_older_q[user] <= 1'b0;
          user_line_q[user]  <= cport_tbl_req_i[CACHE].addr[OFFSET_W];
        end
      end
    end
  end

  // Lines with a back-invalidation entry
  always_comb begin
    back_inval_line = '0;
    back_inval_duplicate = 1'b0;
    back_inval_room = 1'b0;
    for (int unsigned entry = BACK_INVAL_BASE; entry < TABLE_ENTRIES; entry++) begin
      if (u_table.valid_q[entry]) begin
        if (back_inval_line[u_table.addr_q[entry][OFFSET_W]]) begin
          back_inval_duplicate = 1'b1;
        end
        back_inval_line[u_table.addr_q[entry][OFFSET_W]] = 1'b1;
      end else begin
        back_inval_room = 1'b1;
      end
    end
  end

  // Follow each request that found its set full until the back-invalidation of the victim ends
  for (genvar user = 0; user < USERS; user++) begin : g_full
    assign user_full[user] = user_in_slot_q[user] && slot_full[user_slot_q[user]]
        && !slot_orphan[user_slot_q[user]];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        user_full_q[user]      <= 1'b0;
        user_wait_q[user]      <= 1'b0;
        user_wait_new_q[user]  <= 1'b0;
        user_done_wait_q[user] <= 1'b0;
      end else begin
        user_full_q[user]     <= user_full[user];
        user_wait_new_q[user] <= 1'b0;
        if (user_full[user]) begin
          user_victim_q[user] <= !slot_line_q[user_slot_q[user]];
        end
        if (user_wait_q[user] && !back_inval_line[user_victim_q[user]]) begin
          user_wait_q[user]      <= 1'b0;
          user_done_wait_q[user] <= 1'b1;
        end
        if (user_full_q[user] && (back_inval_room || back_inval_line[user_victim_q[user]])) begin
          user_wait_q[user]     <= 1'b1;
          user_wait_new_q[user] <= 1'b1;
        end
        if (user_free[user] || user_arrive[user]) begin
          user_wait_q[user]      <= 1'b0;
          user_wait_new_q[user]  <= 1'b0;
          user_done_wait_q[user] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        user_in_slot_q[user] <= 1'b0;
      end else if (tbl_eng_admit_valid_o && (tbl_eng_admit_o.entry == user_entry[user])) begin
        user_in_slot_q[user] <= 1'b1;
      end else if (slot_end[user_slot_q[user]]) begin
        user_in_slot_q[user] <= 1'b0;
      end
      if (tbl_eng_admit_valid_o && (tbl_eng_admit_o.entry == user_entry[user])) begin
        user_slot_q[user] <= tbl_eng_admit_o.slot;
      end
    end

    f_back_inval_made :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !user_wait_new_q[user] || back_inval_line[user_victim_q[user]]);
  end

  // Find the ports with no entry
  always_comb begin
    for (int unsigned cache = 0; cache < CACHES_USED; cache++) begin
      cport_idle[cache] = 1'b1;
      for (int unsigned txn = 0; txn < CACHE_TXNS; txn++) begin
        if (u_table.valid_q[cache*CACHE_TXNS+txn] || u_table.parked_q[cache*CACHE_TXNS+txn]) begin
          cport_idle[cache] = 1'b0;
        end
      end
    end
  end

  // Decode the admission of this cycle
  assign admit_line = u_table.admit_hdr.addr[OFFSET_W];
  assign admit_user = {u_table.admit_entry[3], u_table.admit_entry[0]};
  assign admit_user_valid = (u_table.admit_entry[5:4] == '0) && (u_table.admit_entry[2:1] == '0);
  assign admit_back_inval = u_table.admit_entry >= table_id_t'(BACK_INVAL_BASE);

  always_comb begin
    line_locked = '0;
    for (int unsigned cache = 0; cache < CACHES_USED; cache++) begin
      for (int unsigned line = 0; line < LINES_USED; line++) begin
        if (wait_q[cache][line]) begin
          line_locked[line] = 1'b1;
        end
      end
    end
    for (int unsigned entry = 0; entry < EVICTS_USED; entry++) begin
      if (evict_pending_valid_i[entry]) begin
        line_locked[evict_pending_line_i[entry][0]] = 1'b1;
      end
    end
  end

  // Compare the ACK-wait table with the lines the shadow keeps waiting
  always_comb begin
    wait_rtl = '0;
    wait_duplicate = 1'b0;
    wait_alloc_count = 0;
    wait_taken_count = 0;
    for (int unsigned k = 0; k < ACK_WAITS; k++) begin
      if (u_table.u_ack_wait.valid_q[k]) begin
        if (wait_rtl[u_table.u_ack_wait.cache_q[k][0]][u_table.u_ack_wait.line_q[k][0]]) begin
          wait_duplicate = 1'b1;
        end
        wait_rtl[u_table.u_ack_wait.cache_q[k][0]][u_table.u_ack_wait.line_q[k][0]] = 1'b1;
      end
      wait_taken_count += 32'(u_table.u_ack_wait.alloc[k]);
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      wait_alloc_count += 32'(u_table.wait_alloc[slot]);
    end
  end

  // One admitted request per line, in a free slot
  f_admit_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !tbl_eng_admit_valid_o || !slot_busy_q[tbl_eng_admit_o.slot]);

  f_admit_line_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !tbl_eng_admit_valid_o || !line_busy[tbl_eng_admit_o.addr[OFFSET_W]]);

  f_admit_known_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_table.admit
      || (admit_user_valid && (user_live_q[admit_user] || user_arrive[admit_user])
          && (user_line[admit_user] == admit_line))
      || (admit_back_inval && !u_table.admit_new && u_table.valid_q[u_table.admit_entry]));

  // A back-invalidation per victim line, waited for by the request that found its set full
  f_back_inval_one_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !back_inval_duplicate);

  f_back_inval_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tbl_eng_admit_valid_o
      || ((tbl_eng_admit_o.entry >= table_id_t'(BACK_INVAL_BASE))
          == (tbl_eng_admit_o.port == HOME_PORT))
      && ((tbl_eng_admit_o.port != HOME_PORT)
          || ((tbl_eng_admit_o.kind == KIND_BACK_INVAL) && !tbl_dir_lookup_o.alloc)));

  f_full_waits_back_inval :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_table.admit || !admit_user_valid || !(user_full_q[admit_user] || user_wait_q[admit_user]));

  // Quiet while no request of the cache is left
  f_cport_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tbl_cport_quiet_o[CACHES_USED-1:0] == cport_idle);

  // No admission of a line that waits for an ACK or has a queued eviction
  f_admit_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_table.admit || !line_locked[admit_line]);

  // Requests of one port and line in arrival order
  f_admit_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_table.admit || !admit_user_valid
      || !(user_older_q[admit_user ^ user_t'(1)]
           && (user_line_q[admit_user ^ user_t'(1)] == admit_line)));

  // Every ACK wait gets an entry, and the table holds exactly the waiting lines
  f_ack_wait_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_taken_count == wait_alloc_count);

  f_ack_wait_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wait_rtl == wait_q) && !wait_duplicate);

  // Reach an admission after an ACK, one behind a queued eviction, and two of a port in order
  always_ff @(posedge clk_i) begin
    ack_release_q <= 1'b0;
    for (int unsigned cache = 0; cache < CACHES_USED; cache++) begin
      if (rst_ni && cport_tbl_ack_valid_i[cache] && wait_q[cache][cport_tbl_ack_i[cache].line[0]]) begin
        ack_release_q      <= 1'b1;
        ack_release_line_q <= cport_tbl_ack_i[cache].line[0];
      end
    end
  end

  c_admit_after_ack :
  cover property (@(posedge clk_i) rst_ni && u_table.admit && ack_release_q
      && (ack_release_line_q == admit_line));

  c_admit_after_eviction :
  cover property (@(posedge clk_i) rst_ni && u_table.admit && u_table.lock_release
      && (u_table.evict_valid_q != '0) && (evict_pending_valid_i == '0));

  c_retry_after_back_inval :
  cover property (@(posedge clk_i) rst_ni && u_table.admit && admit_user_valid
      && user_done_wait_q[admit_user]);

  c_second_of_line :
  cover property (@(posedge clk_i) rst_ni && u_table.admit && admit_user_valid
      && user_live_q[admit_user ^ user_t'(1)] && !user_older_q[admit_user ^ user_t'(1)]
      && (user_line_q[admit_user ^ user_t'(1)] == admit_line));

endmodule
