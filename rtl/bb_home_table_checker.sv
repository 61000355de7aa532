// Bushbaby home request table assertions

module bb_home_table_checker
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    // The checker samples the asynchronous reset synchronously to disable its assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Admission
    input logic       dir_tbl_init_done_i,
    input logic       dir_tbl_lookup_ready_i,
    input logic       admit,
    input logic       admit_new,
    input table_id_t  admit_entry,
    input slot_id_t   admit_slot,
    input line_addr_t admit_line,

    input logic        tbl_dir_lookup_valid_o,
    // Only the fields that name a back-invalidation are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input dir_lookup_t tbl_dir_lookup_o,
    input admit_t      tbl_eng_admit_o,
    /* verilator lint_on UNUSEDSIGNAL */

    // Entries
    input logic      [     TABLE_ENTRIES-1:0]                    valid_q,
    input logic      [     TABLE_ENTRIES-1:0]                    parked_q,
    input logic      [     TABLE_ENTRIES-1:0]                    in_slot_q,
    input logic      [     TABLE_ENTRIES-1:0]                    entry_free,
    input logic      [     TABLE_ENTRIES-1:0][TABLE_ENTRIES-1:0] dep_q,
    input req_kind_e [BACK_INVAL_ENTRIES-1:0]                    back_inval_kind,
    input paddr_t    [     TABLE_ENTRIES-1:0]                    addr_q,
    input logic                                                  enter_valid,
    input table_id_t                                             enter_entry,
    input logic      [            CACHES-1:0]                    tbl_cport_quiet_o,
    input logic                                                  tbl_io_quiet_o,

    // Back-invalidations
    input slot_mask_t                          eng_tbl_slot_retry_i,
    input slot_mask_t                          eng_tbl_slot_full_i,
    input line_addr_t [             SLOTS-1:0] eng_tbl_victim_line_i,
    input line_addr_t [             SLOTS-1:0] slot_line_q,
    input logic                                full_valid,
    input table_id_t                           full_entry,
    input line_addr_t                          victim_line,
    input logic       [BACK_INVAL_ENTRIES-1:0] back_inval_reuse,
    input logic       [BACK_INVAL_ENTRIES-1:0] back_inval_free,
    input logic                                back_inval_create,
    input table_id_t                           back_inval_entry,

    // Slots and locks
    input slot_mask_t                   busy_q,
    input slot_mask_t                   wait_alloc,
    input logic       [  ACK_WAITS-1:0] wait_valid_q,
    input line_addr_t [  ACK_WAITS-1:0] wait_line_q,
    input cache_id_t  [  ACK_WAITS-1:0] wait_cache_q,
    input logic       [EVQ_ENTRIES-1:0] evict_pending_valid_i,
    input line_addr_t [EVQ_ENTRIES-1:0] evict_pending_line_i,

    // Port FIFOs
    input logic [PORTS-1:0] port_reset,
    input logic [PORTS-1:0] fifo_push,
    input logic [PORTS-1:0] fifo_pop
);

  localparam int unsigned AGE_W = 32;
  localparam int unsigned CACHE_ENTRIES = CACHES * CACHE_TXNS;
  localparam int unsigned BACK_INVAL_BASE = CACHE_ENTRIES + IO_TXNS;

  typedef logic [AGE_W-1:0] age_t;

  age_t                            enter_count_q;
  age_t        [TABLE_ENTRIES-1:0] age_q;
  int unsigned                     fifo_count_q         [PORTS];
  age_t                            admit_age;
  logic                            older_same_line;
  logic                            busy_same_line;
  logic                            locked_line;
  int unsigned                     wait_free;
  logic                            wait_duplicate;
  logic                            back_inval_duplicate;
  logic                            full_check_q;
  table_id_t                       full_entry_q;
  line_addr_t                      victim_line_q;
  logic                            full_waits;
  logic        [       CACHES-1:0] cport_idle;
  logic                            io_idle;

  assign admit_age = admit_new ? enter_count_q : age_q[admit_entry];

  // Number the headers in the order they enter, a back-invalidation after the header beside it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enter_count_q <= '0;
    end else begin
      enter_count_q <= enter_count_q + age_t'(enter_valid) + age_t'(back_inval_create);
    end
  end

  always_ff @(posedge clk_i) begin
    if (enter_valid) begin
      age_q[enter_entry] <= enter_count_q;
    end
    if (back_inval_create) begin
      age_q[back_inval_entry] <= enter_count_q + age_t'(enter_valid);
    end
  end

  // Follow the FIFO fill of every port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        fifo_count_q[p] <= 0;
      end
    end else begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (port_reset[p]) begin
          fifo_count_q[p] <= 0;
        end else begin
          fifo_count_q[p] <= fifo_count_q[p] + 32'(fifo_push[p]) - 32'(fifo_pop[p]);
        end
      end
    end
  end

  // Compare the admitted line with every entry and lock
  always_comb begin
    older_same_line = 1'b0;
    busy_same_line  = 1'b0;
    locked_line     = 1'b0;
    wait_free       = 0;
    for (int unsigned e = 0; e < TABLE_ENTRIES; e++) begin
      if (table_id_t'(e) != admit_entry && valid_q[e] &&
          addr_q[e][PADDR_W-1:OFFSET_W] == admit_line) begin
        // A back-invalidation goes ahead of the parked requests of its line, and a request
        // never runs beside one
        if (admit_entry < table_id_t'(BACK_INVAL_BASE) && !entry_free[e] &&
            (age_q[e] < admit_age || e >= BACK_INVAL_BASE)) begin
          older_same_line = 1'b1;
        end
        if (in_slot_q[e]) begin
          busy_same_line = 1'b1;
        end
      end
    end
    for (int unsigned k = 0; k < ACK_WAITS; k++) begin
      if (wait_valid_q[k] && wait_line_q[k] == admit_line) begin
        locked_line = 1'b1;
      end
      if (!wait_valid_q[k]) begin
        wait_free++;
      end
    end
    for (int unsigned k = 0; k < EVQ_ENTRIES; k++) begin
      if (evict_pending_valid_i[k] && evict_pending_line_i[k] == admit_line) begin
        locked_line = 1'b1;
      end
    end
  end

  // Look for two ACK waits of one cache and line
  always_comb begin
    wait_duplicate = 1'b0;
    for (int unsigned k = 0; k < ACK_WAITS; k++) begin
      for (int unsigned j = k + 1; j < ACK_WAITS; j++) begin
        if (wait_valid_q[k] && wait_valid_q[j] && (wait_cache_q[k] == wait_cache_q[j])
            && (wait_line_q[k] == wait_line_q[j])) begin
          wait_duplicate = 1'b1;
        end
      end
    end
  end

  // Look for two back-invalidations of one line
  always_comb begin
    back_inval_duplicate = 1'b0;
    for (int unsigned b = BACK_INVAL_BASE; b < TABLE_ENTRIES; b++) begin
      for (int unsigned j = b + 1; j < TABLE_ENTRIES; j++) begin
        if (valid_q[b] && valid_q[j] &&
            addr_q[b][PADDR_W-1:OFFSET_W] == addr_q[j][PADDR_W-1:OFFSET_W]) begin
          back_inval_duplicate = 1'b1;
        end
      end
    end
  end

  // Remember a retry that found a back-invalidation entry to wait for
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_check_q <= 1'b0;
    end else begin
      full_check_q <= full_valid && (back_inval_reuse != '0 || back_inval_free != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    full_entry_q  <= full_entry;
    victim_line_q <= victim_line;
  end

  always_comb begin
    full_waits = 1'b0;
    for (int unsigned b = BACK_INVAL_BASE; b < TABLE_ENTRIES; b++) begin
      if (valid_q[b] && addr_q[b][PADDR_W-1:OFFSET_W] == victim_line_q && dep_q[full_entry_q][b])
      begin
        full_waits = 1'b1;
      end
    end
  end

  // Find the ports with no entry
  always_comb begin
    for (int unsigned c = 0; c < CACHES; c++) begin
      cport_idle[c] = 1'b1;
      for (int unsigned t = 0; t < CACHE_TXNS; t++) begin
        if (valid_q[c*CACHE_TXNS+t] || parked_q[c*CACHE_TXNS+t]) begin
          cport_idle[c] = 1'b0;
        end
      end
    end
    io_idle = 1'b1;
    for (int unsigned t = 0; t < IO_TXNS; t++) begin
      if (valid_q[CACHE_ENTRIES+t] || parked_q[CACHE_ENTRIES+t]) begin
        io_idle = 1'b0;
      end
    end
  end

  // Admission
  a_admit_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    admit |-> dir_tbl_init_done_i && dir_tbl_lookup_ready_i);

  a_admit_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> !busy_q[admit_slot]);

  a_admit_one_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> !busy_same_line);

  a_admit_oldest_of_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> !older_same_line);

  a_admit_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> !locked_line);

  a_admit_entry_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    admit |-> !in_slot_q[admit_entry] && (valid_q[admit_entry] || admit_new));

  // Back-invalidations
  a_back_inval_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    admit && admit_entry >= table_id_t'(BACK_INVAL_BASE) |-> !locked_line);

  a_back_inval_one_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !back_inval_duplicate);

  a_back_inval_no_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (parked_q[TABLE_ENTRIES-1:BACK_INVAL_BASE] == '0) &&
    (!enter_valid || enter_entry < table_id_t'(BACK_INVAL_BASE)));

  for (genvar b = 0; b < BACK_INVAL_ENTRIES; b++) begin : g_back_inval
    a_back_inval_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[BACK_INVAL_BASE+b] |-> back_inval_kind[b] == KIND_BACK_INVAL);
  end

  a_back_inval_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_dir_lookup_valid_o && tbl_eng_admit_o.entry >= table_id_t'(BACK_INVAL_BASE) |->
        tbl_eng_admit_o.port == HOME_PORT && tbl_eng_admit_o.kind == KIND_BACK_INVAL &&
        !tbl_dir_lookup_o.alloc &&
        table_id_t'(tbl_eng_admit_o.txn) == tbl_eng_admit_o.entry - table_id_t'(BACK_INVAL_BASE));

  a_retry_waits_back_inval :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_check_q |-> full_waits);

  // The engine's full-set retries
  a_full_with_retry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (busy_q & eng_tbl_slot_full_i & ~eng_tbl_slot_retry_i) == '0);

  a_one_full_retry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      busy_q & eng_tbl_slot_retry_i & eng_tbl_slot_full_i
  ) <= 1);

  for (genvar s = 0; s < SLOTS; s++) begin : g_victim
    a_victim_other_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q[s] && eng_tbl_slot_retry_i[s] && eng_tbl_slot_full_i[s] |->
          eng_tbl_victim_line_i[s] != slot_line_q[s]);
  end

  // Quiet ports
  a_cport_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_cport_quiet_o == cport_idle);

  a_io_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_io_quiet_o == io_idle);

  // Slots and the ACK-wait table
  a_slot_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      busy_q
  ) == $countones(
      in_slot_q
  ));

  a_ack_wait_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wait_duplicate);

  a_ack_wait_capacity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(wait_alloc) <= wait_free);

  // Port FIFOs
  for (genvar p = 0; p < PORTS; p++) begin : g_fifo
    localparam int unsigned DEPTH = p == int'(IO_PORT) ? IO_FIFO_DEPTH : REQ_FIFO_DEPTH;

    a_fifo_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_push[p] && !fifo_pop[p] |-> fifo_count_q[p] < DEPTH);

    a_fifo_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_pop[p] |-> fifo_count_q[p] != 0);
  end

endmodule

bind bb_home_table bb_home_table_checker u_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .dir_tbl_init_done_i   (dir_tbl_init_done_i),
    .dir_tbl_lookup_ready_i(dir_tbl_lookup_ready_i),
    .admit                 (admit),
    .admit_new             (admit_new),
    .admit_entry           (admit_entry),
    .admit_slot            (admit_slot),
    .admit_line            (admit_hdr.addr[PADDR_W-1:OFFSET_W]),
    .tbl_dir_lookup_valid_o(tbl_dir_lookup_valid_o),
    .tbl_dir_lookup_o      (tbl_dir_lookup_o),
    .tbl_eng_admit_o       (tbl_eng_admit_o),
    .valid_q               (valid_q),
    .parked_q              (parked_q),
    .in_slot_q             (in_slot_q),
    .entry_free            (entry_free),
    .dep_q                 (dep_q),
    .back_inval_kind       (kind_q[TABLE_ENTRIES-1:BACK_INVAL_BASE]),
    .addr_q                (addr_q),
    .enter_valid           (enter_valid),
    .enter_entry           (enter_entry),
    .tbl_cport_quiet_o     (tbl_cport_quiet_o),
    .tbl_io_quiet_o        (tbl_io_quiet_o),
    .eng_tbl_slot_retry_i  (eng_tbl_slot_retry_i),
    .eng_tbl_slot_full_i   (eng_tbl_slot_full_i),
    .eng_tbl_victim_line_i (eng_tbl_victim_line_i),
    .slot_line_q           (slot_line_q),
    .full_valid            (full_q),
    .full_entry            (full_entry_q),
    .victim_line           (victim_line_q),
    .back_inval_reuse      (back_inval_reuse),
    .back_inval_free       (back_inval_free),
    .back_inval_create     (back_inval_create),
    .back_inval_entry      (back_inval_entry),
    .busy_q                (busy_q),
    .wait_alloc            (wait_alloc),
    .wait_valid_q          (u_ack_wait.valid_q),
    .wait_line_q           (u_ack_wait.line_q),
    .wait_cache_q          (u_ack_wait.cache_q),
    .evict_pending_valid_i (evict_pending_valid_i),
    .evict_pending_line_i  (evict_pending_line_i),
    .port_reset            (port_reset),
    .fifo_push             (fifo_push),
    .fifo_pop              (fifo_pop)
);
