// Home eviction path

module bb_home_evict
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic              dir_evict_init_done_i,
    input logic [CACHES-1:0] cport_reset_i,

    // Headers and writeback staging
    input  logic       [CACHES-1:0] cport_evict_hdr_valid_i,
    input  evict_hdr_t [CACHES-1:0] cport_evict_hdr_i,
    output logic       [CACHES-1:0] evict_cport_req_credit_o,
    input  logic       [CACHES-1:0] cport_evict_stage_full_i,
    output logic       [CACHES-1:0] evict_cport_stage_taken_o,
    output logic       [CACHES-1:0] evict_cport_stage_drop_o,

    // Acknowledgements
    output logic      [CACHES-1:0] evict_cport_dat_valid_o,
    output dat_flit_t [CACHES-1:0] evict_cport_dat_o,
    input  logic      [CACHES-1:0] cport_evict_dat_ready_i,

    // Queued evictions
    output logic       [EVQ_ENTRIES-1:0] evict_pending_valid_o,
    output line_addr_t [EVQ_ENTRIES-1:0] evict_pending_line_o,

    // Snoop filter
    output logic           evict_dir_op_valid_o,
    output evict_dir_op_t  evict_dir_op_o,
    input  logic           dir_evict_op_ready_i,
    input  logic           dir_evict_rsp_valid_i,
    input  evict_dir_rsp_t dir_evict_rsp_i,

    // Memory writes
    output logic       evict_mem_write_valid_o,
    output mem_write_t evict_mem_write_o,

    // Membership, events and errors
    output logic            [CACHES-1:0] evict_detached_o,
    output logic            [CACHES-1:0] evict_lost_o,
    input  logic            [CACHES-1:0] eng_evict_snoop_busy_i,
    input  slot_mask_t                   eng_evict_slot_busy_i,
    input  slot_mask_t                   eng_evict_slot_end_i,
    output logic            [CACHES-1:0] evict_scrubbing_o,
    output evict_events_t                evict_regs_events_o,
    output protocol_error_t              evict_regs_protocol_error_o
);

  localparam int unsigned FIFO_PTR_W = $clog2(EVICT_FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_W = $clog2(EVICT_FIFO_DEPTH + 1);
  localparam int unsigned EVQ_SLOT_W = $clog2(EVQ_DEPTH);
  localparam int unsigned BACKLOG_W = $clog2(EVQ_ENTRIES + 1) + 1;
  localparam int unsigned INFLIGHT_W = 3;
  localparam dir_set_t LAST_SET = dir_set_t'(DIR_SETS - 1);

  // Transaction IDs of the victim buffer and the power controller
  localparam txn_id_t TXN_VICTIM_FIRST = 4'd8;
  localparam txn_id_t TXN_VICTIM_LAST = 4'd11;
  localparam txn_id_t TXN_POWER = 4'd12;

  typedef logic [FIFO_PTR_W-1:0] fifo_ptr_t;
  typedef logic [FIFO_COUNT_W-1:0] fifo_count_t;
  typedef logic [EVQ_SLOT_W-1:0] evq_slot_t;
  typedef logic [BACKLOG_W-1:0] backlog_t;
  typedef logic [EVQ_ENTRIES-1:0] evq_mask_t;
  typedef logic [INFLIGHT_W-1:0] inflight_t;

  // Header FIFOs
  evict_hdr_t      [     CACHES-1:0][EVICT_FIFO_DEPTH-1:0] fifo_q;
  fifo_ptr_t       [     CACHES-1:0]                       fifo_read_q;
  fifo_ptr_t       [     CACHES-1:0]                       fifo_write_q;
  fifo_count_t     [     CACHES-1:0]                       fifo_count_q;
  cache_mask_t                                             fifo_push;
  cache_mask_t                                             fifo_pop;
  cache_mask_t                                             fifo_full;
  cache_mask_t                                             fifo_overflow;
  evict_hdr_t      [     CACHES-1:0]                       head;
  cache_mask_t                                             head_go;
  cache_mask_t                                             head_eviction;
  cache_mask_t                                             txn_error;

  // Eviction queues, entry cache*EVQ_DEPTH + slot
  evq_mask_t                                               entry_valid_q;
  evq_mask_t                                               entry_sent_q;
  evq_mask_t                                               entry_writeback_q;
  line_addr_t      [EVQ_ENTRIES-1:0]                       entry_line_q;
  evq_slot_t       [     CACHES-1:0]                       alloc_q;
  evq_slot_t       [     CACHES-1:0]                       send_q;
  evq_id_t         [     CACHES-1:0]                       alloc_entry;
  evq_id_t         [     CACHES-1:0]                       send_entry;
  cache_mask_t                                             queue_free;
  cache_mask_t                                             queue_enter;
  cache_mask_t                                             detached_q;
  cache_mask_t                                             lost_q;
  cache_mask_t                                             queue_empty;

  // Scrub walk
  cache_mask_t                                             recorded_q;
  cache_mask_t                                             attach_wait;
  cache_mask_t                                             scrubbing_q;
  cache_mask_t                                             scrub_blocks;
  cache_mask_t                                             walk_ready;
  logic                                                    walk_start;
  cache_id_t                                               walk_pick;
  logic                                                    walk_active_q;
  cache_id_t                                               walk_cache_q;
  dir_set_t                                                walk_set_q;
  logic                                                    walk_issued_q;
  logic                                                    walk_end;
  cache_mask_t                                             walk_done_q;
  logic                                                    scrub_go;
  logic                                                    scrub_sent_q;
  inflight_t                                               scrub_inflight_q;
  slot_mask_t                                              barrier_q;

  // Drain into the snoop filter
  cache_mask_t                                             issue_ready;
  logic                                                    issue_go;
  cache_id_t                                               issue_pick;
  cache_id_t                                               issue_rr_q;
  logic                                                    op_valid_q;
  evict_dir_op_t                                           op_q;

  // Directory responses
  logic                                                    rsp_valid;
  logic                                                    rsp_delta;
  logic                                                    rsp_scrub;
  evq_id_t                                                 rsp_entry;
  cache_id_t                                               rsp_cache;
  logic                                                    rsp_writeback;

  // Events and errors
  backlog_t                                                writeback_backlog_q;
  backlog_t                                                clean_backlog_q;
  backlog_t                                                writeback_total;
  backlog_t                                                clean_total;
  evict_events_t                                           events_q;
  protocol_error_t                                         error_q;
  protocol_error_t                                         error_d;

  // Pick the first request at or after the pointer
  function automatic cache_id_t round_robin(cache_mask_t requests, cache_id_t start);
    cache_id_t candidate;
    round_robin = start;
    for (int offset = CACHES - 1; offset >= 0; offset--) begin
      candidate = start + cache_id_t'(offset);
      if (requests[candidate]) begin
        round_robin = candidate;
      end
    end
  endfunction

  // Decide what each FIFO head needs to move on
  always_comb begin
    for (int unsigned cache = 0; cache < CACHES; cache++) begin
      alloc_entry[cache] = evq_id_t'({cache_id_t'(cache), alloc_q[cache]});
      send_entry[cache] = evq_id_t'({cache_id_t'(cache), send_q[cache]});
      queue_free[cache] = !entry_valid_q[alloc_entry[cache]];
      head[cache] = fifo_q[cache][fifo_read_q[cache]];
      head_eviction[cache] = (head[cache].msg == EVMSG_WRITEBACK)
          || (head[cache].msg == EVMSG_EVICT_CLEAN);
      unique case (head[cache].msg)
        EVMSG_WRITEBACK: begin
          head_go[cache] = queue_free[cache] && cport_evict_stage_full_i[cache]
              && !scrub_blocks[cache];
        end
        EVMSG_EVICT_CLEAN: head_go[cache] = queue_free[cache] && !scrub_blocks[cache];
        // Send DetachAck only once the cache is marked detached and its sequencer is idle. The
        // sequencer can still issue a snoop in the cycle the Detach reaches the head, and that
        // snoop shows as busy only from the next cycle.
        EVMSG_DETACH: head_go[cache] = detached_q[cache] && !eng_evict_snoop_busy_i[cache];
        EVMSG_ATTACH: head_go[cache] = !recorded_q[cache] || walk_done_q[cache];
      endcase
      fifo_pop[cache] = (fifo_count_q[cache] != '0) && !cport_reset_i[cache]
          && cport_evict_dat_ready_i[cache] && head_go[cache];
      queue_enter[cache] = fifo_pop[cache] && head_eviction[cache];
    end
  end

  // Check arriving headers
  always_comb begin
    for (int unsigned cache = 0; cache < CACHES; cache++) begin
      fifo_push[cache] = cport_evict_hdr_valid_i[cache] && !cport_reset_i[cache];
      fifo_full[cache] = fifo_count_q[cache] == fifo_count_t'(EVICT_FIFO_DEPTH);
      fifo_overflow[cache] = fifo_push[cache] && fifo_full[cache] && !fifo_pop[cache];
      if ((cport_evict_hdr_i[cache].msg == EVMSG_WRITEBACK)
          || (cport_evict_hdr_i[cache].msg == EVMSG_EVICT_CLEAN)) begin
        txn_error[cache] = (cport_evict_hdr_i[cache].txn < TXN_VICTIM_FIRST)
            || (cport_evict_hdr_i[cache].txn > TXN_VICTIM_LAST);
      end else begin
        txn_error[cache] = cport_evict_hdr_i[cache].txn != TXN_POWER;
      end
    end
  end

  // Header FIFOs
  // An endpoint reset empties the FIFO, which also drops a writeback whose data never completed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_read_q  <= '0;
      fifo_write_q <= '0;
      fifo_count_q <= '0;
    end else begin
      for (int unsigned cache = 0; cache < CACHES; cache++) begin
        if (cport_reset_i[cache]) begin
          fifo_read_q[cache]  <= '0;
          fifo_write_q[cache] <= '0;
          fifo_count_q[cache] <= '0;
        end else begin
          if (fifo_push[cache] && !fifo_overflow[cache]) begin
            fifo_write_q[cache] <= fifo_write_q[cache] + 1'b1;
          end
          if (fifo_pop[cache]) begin
            fifo_read_q[cache] <= fifo_read_q[cache] + 1'b1;
          end
          if (fifo_push[cache] && !fifo_overflow[cache] && !fifo_pop[cache]) begin
            fifo_count_q[cache] <= fifo_count_q[cache] + 1'b1;
          end else if (fifo_pop[cache] && !fifo_push[cache]) begin
            fifo_count_q[cache] <= fifo_count_q[cache] - 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned cache = 0; cache < CACHES; cache++) begin
      if (fifo_push[cache] && !fifo_overflow[cache]) begin
        fifo_q[cache][fifo_write_q[cache]] <= cport_evict_hdr_i[cache];
      end
    end
  end

  // Port handshakes; a dropped header returns its credit as well
  always_comb begin
    for (int unsigned cache = 0; cache < CACHES; cache++) begin
      evict_cport_req_credit_o[cache] = fifo_pop[cache] || fifo_overflow[cache];
      evict_cport_stage_taken_o[cache] = queue_enter[cache] && (head[cache].msg == EVMSG_WRITEBACK);
      evict_cport_dat_valid_o[cache] = fifo_pop[cache];
      evict_cport_dat_o[cache] = '0;
      evict_cport_dat_o[cache].txn = head[cache].txn;
      evict_cport_dat_o[cache].state = ST_I;
      unique case (head[cache].msg)
        EVMSG_WRITEBACK, EVMSG_EVICT_CLEAN: evict_cport_dat_o[cache].msg = DAT_EVICT_ACK;
        EVMSG_DETACH: evict_cport_dat_o[cache].msg = DAT_DETACH_ACK;
        EVMSG_ATTACH: evict_cport_dat_o[cache].msg = DAT_ATTACH_ACK;
      endcase
    end
  end

  // Membership
  // A cache is detached after reset and after an endpoint reset, so it is never snooped before
  // its Attach.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detached_q <= '1;
    end else begin
      for (int unsigned cache = 0; cache < CACHES; cache++) begin
        if (cport_reset_i[cache]) begin
          detached_q[cache] <= 1'b1;
        end else if ((fifo_count_q[cache] != '0) && (head[cache].msg == EVMSG_DETACH)) begin
          detached_q[cache] <= 1'b1;
        end else if (fifo_pop[cache] && (head[cache].msg == EVMSG_ATTACH)) begin
          detached_q[cache] <= 1'b0;
        end
      end
    end
  end

  // Mark the lines of a reset cache lost until its scrub has ended
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else begin
      for (int unsigned cache = 0; cache < CACHES; cache++) begin
        if (cport_reset_i[cache]) begin
          lost_q[cache] <= 1'b1;
        end else if (fifo_pop[cache] && (head[cache].msg == EVMSG_ATTACH)) begin
          lost_q[cache] <= 1'b0;
        end
      end
    end
  end

  assign evict_detached_o = detached_q;
  assign evict_lost_o     = lost_q;

  // Find the Attach headers that wait for a scrub
  // A cache that has not been attached since the home's reset is recorded nowhere, because the
  // clear walk emptied the snoop filter, so its Attach needs no scrub.
  always_comb begin
    for (int unsigned cache = 0; cache < CACHES; cache++) begin
      queue_empty[cache] = entry_valid_q[cache*EVQ_DEPTH+:EVQ_DEPTH] == '0;
      attach_wait[cache] = (fifo_count_q[cache] != '0) && (head[cache].msg == EVMSG_ATTACH)
          && recorded_q[cache] && !cport_reset_i[cache];
      walk_ready[cache] = attach_wait[cache] && !walk_done_q[cache] && queue_empty[cache];
      scrub_blocks[cache] = (walk_cache_q == cache_id_t'(cache))
          && (walk_active_q || (scrub_inflight_q != '0));
    end
  end

  assign walk_start = !walk_active_q && (scrub_inflight_q == '0) && (walk_ready != '0);
  assign walk_pick  = round_robin(walk_ready, walk_cache_q + 1'b1);
  assign walk_end   = walk_active_q && walk_issued_q && (scrub_inflight_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recorded_q  <= '0;
      scrubbing_q <= '0;
      walk_done_q <= '0;
    end else begin
      for (int unsigned cache = 0; cache < CACHES; cache++) begin
        scrubbing_q[cache] <= attach_wait[cache] && !fifo_pop[cache];
        if (fifo_pop[cache] && (head[cache].msg == EVMSG_ATTACH)) begin
          recorded_q[cache] <= 1'b1;
        end
        if (cport_reset_i[cache] || fifo_pop[cache]) begin
          walk_done_q[cache] <= 1'b0;
        end else if (walk_end && (walk_cache_q == cache_id_t'(cache))) begin
          walk_done_q[cache] <= 1'b1;
        end
      end
    end
  end

  assign evict_scrubbing_o = scrubbing_q;

  // Walk every set, one scrub op every other cycle, and stop when the cache is reset again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_cache_q  <= '0;
      walk_set_q    <= '0;
      walk_issued_q <= 1'b0;
    end else if (walk_start) begin
      walk_active_q <= 1'b1;
      walk_cache_q  <= walk_pick;
      walk_set_q    <= '0;
      walk_issued_q <= 1'b0;
    end else if (walk_active_q && cport_reset_i[walk_cache_q]) begin
      walk_active_q <= 1'b0;
    end else if (walk_end) begin
      walk_active_q <= 1'b0;
    end else if (scrub_go) begin
      walk_set_q    <= walk_set_q + 1'b1;
      walk_issued_q <= walk_set_q == LAST_SET;
    end
  end

  // Wait for every slot that was busy when the walk started to end once
  // A slot admitted before the reset can hold the cache's InvalidData of a line it still owns in
  // the snoop filter, and a scrub op would count that line lost. Slots admitted later see the
  // cache detached and never snoop it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_q <= '0;
    end else if (walk_start) begin
      barrier_q <= eng_evict_slot_busy_i & ~eng_evict_slot_end_i;
    end else begin
      barrier_q <= barrier_q & ~eng_evict_slot_end_i;
    end
  end

  // Count the scrub ops not yet answered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_inflight_q <= '0;
    end else begin
      scrub_inflight_q <= scrub_inflight_q + inflight_t'(scrub_go) - inflight_t'(rsp_scrub);
    end
  end

  // Pick the oldest unsent entry of one cache
  always_comb begin
    for (int unsigned cache = 0; cache < CACHES; cache++) begin
      issue_ready[cache] = entry_valid_q[send_entry[cache]] && !entry_sent_q[send_entry[cache]];
    end
  end

  // A scrub op goes first, but never in two cycles in a row, so deltas and lookups keep moving
  assign scrub_go = dir_evict_op_ready_i && dir_evict_init_done_i && walk_active_q
      && !walk_issued_q && !scrub_sent_q && !cport_reset_i[walk_cache_q] && (barrier_q == '0);
  assign issue_go = dir_evict_op_ready_i && dir_evict_init_done_i && (issue_ready != '0)
      && !scrub_go;
  assign issue_pick = round_robin(issue_ready, issue_rr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_rr_q   <= '0;
      op_valid_q   <= 1'b0;
      scrub_sent_q <= 1'b0;
    end else begin
      op_valid_q   <= issue_go || scrub_go;
      scrub_sent_q <= scrub_go;
      if (issue_go) begin
        issue_rr_q <= issue_pick + 1'b1;
      end
    end
  end

  // A scrub op names a free entry of its cache's queue, which takes no eviction meanwhile
  always_ff @(posedge clk_i) begin
    if (scrub_go) begin
      op_q.op    <= EVOP_SCRUB;
      op_q.entry <= evq_id_t'({walk_cache_q, evq_slot_t'(0)});
      op_q.cache <= walk_cache_q;
      op_q.line  <= line_addr_t'(walk_set_q);
    end else if (issue_go) begin
      op_q.op    <= EVOP_DELTA;
      op_q.entry <= send_entry[issue_pick];
      op_q.cache <= issue_pick;
      op_q.line  <= entry_line_q[send_entry[issue_pick]];
    end
  end

  assign evict_dir_op_valid_o = op_valid_q;
  assign evict_dir_op_o = op_q;

  // Retire the entry named by a directory response, unless it answers a scrub op
  assign rsp_valid = dir_evict_rsp_valid_i;
  assign rsp_delta = rsp_valid && entry_valid_q[rsp_entry];
  assign rsp_scrub = rsp_valid && !entry_valid_q[rsp_entry];
  assign rsp_entry = dir_evict_rsp_i.entry;
  assign rsp_cache = cache_id_t'(rsp_entry >> EVQ_SLOT_W);
  assign rsp_writeback = entry_writeback_q[rsp_entry];

  // Write a recorded writeback in the response cycle, while the entry still blocks the line
  always_comb begin
    evict_mem_write_valid_o = rsp_delta && rsp_writeback && dir_evict_rsp_i.recorded;
    evict_mem_write_o = '0;
    evict_mem_write_o.cache = rsp_cache;
    evict_mem_write_o.line = entry_line_q[rsp_entry];
    for (int unsigned cache = 0; cache < CACHES; cache++) begin
      evict_cport_stage_drop_o[cache] = rsp_delta && rsp_writeback
          && !dir_evict_rsp_i.recorded && (rsp_cache == cache_id_t'(cache));
    end
  end

  // Eviction queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_sent_q  <= '0;
      alloc_q       <= '0;
      send_q        <= '0;
    end else begin
      if (rsp_delta) begin
        entry_valid_q[rsp_entry] <= 1'b0;
        entry_sent_q[rsp_entry]  <= 1'b0;
      end
      if (issue_go) begin
        entry_sent_q[send_entry[issue_pick]] <= 1'b1;
        send_q[issue_pick] <= send_q[issue_pick] + 1'b1;
      end
      for (int unsigned cache = 0; cache < CACHES; cache++) begin
        if (queue_enter[cache]) begin
          entry_valid_q[alloc_entry[cache]] <= 1'b1;
          alloc_q[cache] <= alloc_q[cache] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned cache = 0; cache < CACHES; cache++) begin
      if (queue_enter[cache]) begin
        entry_writeback_q[alloc_entry[cache]] <= head[cache].msg == EVMSG_WRITEBACK;
        entry_line_q[alloc_entry[cache]] <= head[cache].line;
      end
    end
  end

  assign evict_pending_valid_o = entry_valid_q;
  assign evict_pending_line_o  = entry_line_q;

  // Count queue entries, one event per cycle
  // Up to four caches can enter in one cycle, so the surplus waits in a backlog that drains at
  // one per cycle. Each entry takes a directory response to free, so the backlog stays below
  // EVQ_ENTRIES plus CACHES.
  always_comb begin
    writeback_total = writeback_backlog_q;
    clean_total = clean_backlog_q;
    for (int unsigned cache = 0; cache < CACHES; cache++) begin
      if (queue_enter[cache] && (head[cache].msg == EVMSG_WRITEBACK)) begin
        writeback_total = writeback_total + 1'b1;
      end
      if (queue_enter[cache] && (head[cache].msg == EVMSG_EVICT_CLEAN)) begin
        clean_total = clean_total + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback_backlog_q <= '0;
      clean_backlog_q     <= '0;
      events_q            <= '0;
    end else begin
      events_q.writeback <= writeback_total != '0;
      events_q.evict_clean <= clean_total != '0;
      writeback_backlog_q <= writeback_total - backlog_t'(writeback_total != '0);
      clean_backlog_q <= clean_total - backlog_t'(clean_total != '0);
    end
  end

  assign evict_regs_events_o = events_q;

  // Report the lowest cache with a protocol error
  // A header with a foreign transaction ID is still processed, so the cache gets its answer.
  always_comb begin
    error_d = '0;
    for (int cache = CACHES - 1; cache >= 0; cache--) begin
      if (fifo_overflow[cache] || (fifo_push[cache] && txn_error[cache])) begin
        error_d.valid = 1'b1;
        error_d.port  = port_id_t'(cache);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else begin
      error_q <= error_d;
    end
  end

  assign evict_regs_protocol_error_o = error_q;

endmodule
