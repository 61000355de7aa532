// Home eviction path checker

// The reset feeds both the flops and every disable iff, which Verilator reports as mixed use
/* verilator lint_off SYNCASYNCNET */
module bb_home_evict_checker
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic            [CACHES-1:0] cport_reset_i,
    input logic            [CACHES-1:0] evict_cport_req_credit_o,
    input logic            [CACHES-1:0] cport_evict_stage_full_i,
    input logic            [CACHES-1:0] evict_cport_stage_taken_o,
    input logic            [CACHES-1:0] evict_cport_stage_drop_o,
    input logic            [CACHES-1:0] evict_cport_dat_valid_o,
    input dat_flit_t       [CACHES-1:0] evict_cport_dat_o,
    input logic            [CACHES-1:0] cport_evict_dat_ready_i,
    input logic                         evict_dir_op_valid_o,
    input evict_dir_op_t                evict_dir_op_o,
    input logic                         dir_evict_op_ready_i,
    input logic                         dir_evict_rsp_valid_i,
    input evict_dir_rsp_t               dir_evict_rsp_i,
    input logic                         evict_mem_write_valid_o,
    input mem_write_t                   evict_mem_write_o,
    input logic            [CACHES-1:0] evict_scrubbing_o,
    input protocol_error_t              evict_regs_protocol_error_o,

    input logic       [             CACHES-1:0]                                 queue_enter,
    input logic       [             CACHES-1:0]                                 fifo_overflow,
    input evq_id_t    [             CACHES-1:0]                                 alloc_entry,
    input logic       [             CACHES-1:0][$clog2(EVICT_FIFO_DEPTH+1)-1:0] fifo_count_q,
    input logic       [        EVQ_ENTRIES-1:0]                                 entry_valid_q,
    input logic       [        EVQ_ENTRIES-1:0]                                 entry_sent_q,
    input logic       [        EVQ_ENTRIES-1:0]                                 entry_writeback_q,
    input line_addr_t [        EVQ_ENTRIES-1:0]                                 entry_line_q,
    input logic       [$clog2(EVQ_ENTRIES+1):0]                                 writeback_backlog_q,
    input logic       [$clog2(EVQ_ENTRIES+1):0]                                 clean_backlog_q,

    input logic       [CACHES-1:0] detached_q,
    input logic       [CACHES-1:0] eng_evict_snoop_busy_i,
    input logic       [CACHES-1:0] lost_q,
    input logic       [CACHES-1:0] recorded_q,
    input logic       [CACHES-1:0] walk_done_q,
    input logic                    walk_active_q,
    input cache_id_t               walk_cache_q,
    input logic       [       2:0] scrub_inflight_q,
    input logic                    rsp_delta,
    input logic                    rsp_scrub,
    input slot_mask_t              barrier_q,
    input logic                    walk_start,
    input slot_mask_t              eng_evict_slot_busy_i,
    input slot_mask_t              eng_evict_slot_end_i
);

  logic op_ready_q;

  for (genvar cache = 0; cache < CACHES; cache++) begin : g_cache
    // Check that EvictAck goes out exactly when an eviction enters the queue
    a_ack_at_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (evict_cport_dat_valid_o[cache] && (evict_cport_dat_o[cache].msg == DAT_EVICT_ACK))
        == queue_enter[cache]);

    a_ack_clean :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        evict_cport_dat_valid_o[cache] |-> !evict_cport_dat_o[cache].err);

    // Check the credit-like pushes into the port
    a_dat_push_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        evict_cport_dat_valid_o[cache] |-> cport_evict_dat_ready_i[cache]);

    a_quiet_in_endpoint_reset :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cport_reset_i[cache] |-> !evict_cport_dat_valid_o[cache]
        && !evict_cport_req_credit_o[cache] && !evict_cport_stage_taken_o[cache]);

    a_taken_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        evict_cport_stage_taken_o[cache] |-> cport_evict_stage_full_i[cache]
        && queue_enter[cache]);

    // Check that neither the FIFO nor the queue overflows
    a_queue_entry_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        queue_enter[cache] |-> !entry_valid_q[alloc_entry[cache]]);

    a_fifo_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(fifo_count_q[cache]) <= EVICT_FIFO_DEPTH);

    a_overflow_reported :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fifo_overflow[cache] |=> evict_regs_protocol_error_o.valid);

    // Check that AttachAck waits for the scrub of a recorded cache
    a_attach_ack_after_walk :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (evict_cport_dat_valid_o[cache] && (evict_cport_dat_o[cache].msg == DAT_ATTACH_ACK))
        |-> (!recorded_q[cache] || walk_done_q[cache])
        && !(walk_active_q && (walk_cache_q == cache_id_t'(cache))));

    a_scrubbing_recorded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        evict_scrubbing_o[cache] |-> recorded_q[cache]);

    a_walk_done_scrubbing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        walk_done_q[cache] |-> evict_scrubbing_o[cache]);

    // Check that DetachAck leaves only once no snoop to the cache can be open, queued or issued
    a_detach_ack_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (evict_cport_dat_valid_o[cache] && (evict_cport_dat_o[cache].msg == DAT_DETACH_ACK))
        |-> detached_q[cache] && !eng_evict_snoop_busy_i[cache]);

    a_detached_until_attach :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        detached_q[cache] && !(evict_cport_dat_valid_o[cache]
        && (evict_cport_dat_o[cache].msg == DAT_ATTACH_ACK)) |=> detached_q[cache]);

    // Check that a cache with lost lines stays detached
    a_lost_detached :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lost_q[cache] |-> detached_q[cache]);

    a_lost_in_reset :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cport_reset_i[cache] |=> lost_q[cache]);
  end

  // Check that scrub ops come only from the walk, every other cycle, naming a free entry
  a_scrub_in_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evict_dir_op_valid_o && (evict_dir_op_o.op == EVOP_SCRUB) |-> $past(
      walk_active_q
  ) && (evict_dir_op_o.cache == walk_cache_q) && recorded_q[evict_dir_op_o.cache]);

  a_scrub_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evict_dir_op_valid_o && (evict_dir_op_o.op == EVOP_SCRUB) |=>
      !(evict_dir_op_valid_o && (evict_dir_op_o.op == EVOP_SCRUB)));

  a_scrub_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evict_dir_op_valid_o && (evict_dir_op_o.op == EVOP_SCRUB) |->
      !entry_valid_q[evict_dir_op_o.entry] && (evict_dir_op_o.cache == cache_id_t'(
      evict_dir_op_o.entry >> $clog2(
      EVQ_DEPTH
  ))) && (evict_dir_op_o.line[LINE_ADDR_W-1:DIR_SET_W] == '0));

  // Check that the first scrub op waits for the slots that were busy when the walk started
  a_scrub_after_barrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evict_dir_op_valid_o && (evict_dir_op_o.op == EVOP_SCRUB) |-> $past(
      barrier_q == '0
  ));

  a_barrier_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (barrier_q & ~eng_evict_slot_busy_i) == '0);

  a_barrier_shrinks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !walk_start |=> (barrier_q & ~$past(
      barrier_q & ~eng_evict_slot_end_i
  )) == '0);

  a_scrub_walk_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(walk_done_q));

  a_scrub_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_scrub |-> (scrub_inflight_q != '0) && !dir_evict_rsp_i.recorded);

  a_scrub_inflight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_inflight_q <= 3'd6);

  for (genvar entry = 0; entry < EVQ_ENTRIES; entry++) begin : g_entry
    // Check that an entry stays pending until its delta is applied
    a_pending_until_response :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (entry_valid_q[entry] && !(dir_evict_rsp_valid_i
        && (dir_evict_rsp_i.entry == evq_id_t'(entry)))) |=> entry_valid_q[entry]);
  end

  // Check the snoop filter handshake, a push only after ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_ready_q <= 1'b0;
    end else begin
      op_ready_q <= dir_evict_op_ready_i;
    end
  end

  a_op_after_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evict_dir_op_valid_o |-> op_ready_q);

  a_op_names_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evict_dir_op_valid_o && (evict_dir_op_o.op == EVOP_DELTA) |-> entry_valid_q[evict_dir_op_o.entry]
      && (evict_dir_op_o.line == entry_line_q[evict_dir_op_o.entry])
      && (evict_dir_op_o.cache == cache_id_t'(evict_dir_op_o.entry >> $clog2(
      EVQ_DEPTH
  ))));

  a_response_names_sent_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_delta |-> entry_sent_q[dir_evict_rsp_i.entry]);

  // Check that a recorded writeback is written and any other is dropped
  a_write_or_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rsp_delta && entry_writeback_q[dir_evict_rsp_i.entry])
      ? (evict_mem_write_valid_o == dir_evict_rsp_i.recorded)
        && ((evict_cport_stage_drop_o != '0) == !dir_evict_rsp_i.recorded)
      : !evict_mem_write_valid_o && (evict_cport_stage_drop_o == '0));

  a_drop_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(evict_cport_stage_drop_o));

  a_error_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evict_regs_protocol_error_o.valid |-> evict_regs_protocol_error_o.port < port_id_t'(CACHES));

  a_write_from_staging :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evict_mem_write_valid_o |-> !evict_mem_write_o.from_slot && (evict_mem_write_o.slot == '0)
      && (evict_mem_write_o.cache == cache_id_t'(dir_evict_rsp_i.entry >> $clog2(
      EVQ_DEPTH
  ))) && (evict_mem_write_o.line == entry_line_q[dir_evict_rsp_i.entry]));

  a_backlog_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(writeback_backlog_q) < EVQ_ENTRIES + CACHES)
      && (32'(clean_backlog_q) < EVQ_ENTRIES + CACHES));

endmodule

bind bb_home_evict bb_home_evict_checker u_home_evict_checker (.*);
