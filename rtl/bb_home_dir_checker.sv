// Bushbaby home snoop filter assertions

module bb_home_dir_checker
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
#(
    parameter int unsigned SHADOW_SETS = 4
) (
    input logic clk_i,
    // The checker samples the asynchronous reset synchronously to disable its assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Sources and their ready flops
    input logic tbl_dir_lookup_valid_i,
    input logic dir_tbl_lookup_ready_o,
    input logic eng_dir_delta_valid_i,
    input logic dir_eng_delta_ready_o,
    input logic evict_dir_op_valid_i,
    input logic dir_evict_op_ready_o,

    // Queues and D0
    input logic            init_done_q,
    input logic [2:0]      queue_push,
    input logic [2:0]      queue_pop,
    input logic [2:0][1:0] queue_count_q,
    input logic            d0_valid,

    // Macro writes
    input logic       [DIR_WAYS-1:0] macro_wr_req,
    input dir_set_t                  macro_wr_set,
    input dir_entry_t [DIR_WAYS-1:0] macro_wr_entry,

    // D2 view of the set
    input logic                           d2_valid_q,
    input dir_set_t                       d2_set,
    input dir_entry_t      [DIR_WAYS-1:0] d2_entries,
    input logic            [DIR_WAYS-1:0] d2_hit,
    input logic            [DIR_WAYS-1:0] d2_free,
    input logic            [DIR_WAYS-1:0] d2_reserved,
    input dir_way_t                       d2_victim_way,
    // The slot, way and presence of an answer are not checked here
    // verilator lint_off UNUSEDSIGNAL
    input dir_lookup_rsp_t                lookup_rsp,
    // verilator lint_on UNUSEDSIGNAL

    // D2 scrub and its write
    input logic                       d2_scrub,
    input logic                       d2_evict,
    input cache_id_t                  d2_cache,
    input logic        [DIR_WAYS-1:0] scrub_mask,
    input logic        [DIR_WAYS-1:0] scrub_held,
    input logic        [DIR_WAYS-1:0] d2_write_valid,
    input dir_entry_t  [DIR_WAYS-1:0] d2_write_entries,
    input lost_count_t                lost_count,

    // Responses
    input logic        dir_eng_lookup_valid_o,
    input logic        dir_eng_delta_done_valid_o,
    input logic        dir_evict_rsp_valid_o,
    input lost_count_t dir_regs_lost_count_o
);

  localparam int unsigned QUEUE_DEPTH = 2;

  dir_entry_t [SHADOW_SETS-1:0][DIR_WAYS-1:0] shadow_q;

  dir_entry_t [DIR_WAYS-1:0] d2_result;

  // Follow every write to the first sets
  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < DIR_WAYS; w++) begin
      if (macro_wr_req[w] && int'(macro_wr_set) < SHADOW_SETS) begin
        shadow_q[macro_wr_set][w] <= macro_wr_entry[w];
      end
    end
  end

  // Build the set as the D2 op leaves it
  always_comb begin
    for (int unsigned w = 0; w < DIR_WAYS; w++) begin
      d2_result[w] = d2_write_valid[w] ? d2_write_entries[w] : d2_entries[w];
    end
  end

  // Sources push only while ready
  a_lookup_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_dir_lookup_valid_i |-> dir_tbl_lookup_ready_o || $past(
      dir_tbl_lookup_ready_o
  ));

  a_delta_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_dir_delta_valid_i |-> dir_eng_delta_ready_o || $past(
      dir_eng_delta_ready_o
  ));

  a_evict_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evict_dir_op_valid_i |-> dir_evict_op_ready_o || $past(
      dir_evict_op_ready_o
  ));

  // Nothing runs before the clear walk ends
  a_no_op_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d0_valid |-> init_done_q);

  a_no_ready_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_q |-> !dir_tbl_lookup_ready_o && !dir_eng_delta_ready_o && !dir_evict_op_ready_o);

  a_no_response_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_q |->
      !dir_eng_lookup_valid_o && !dir_eng_delta_done_valid_o && !dir_evict_rsp_valid_o);

  // Queues never overflow nor pop empty
  for (genvar q = 0; q < 3; q++) begin : g_queue
    a_queue_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_push[q] && !queue_pop[q] |-> int'(queue_count_q[q]) < QUEUE_DEPTH);

    a_queue_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(queue_count_q[q]) <= QUEUE_DEPTH);

    a_queue_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_pop[q] |-> queue_count_q[q] != '0);
  end

  // A single hit per set, and one way written unless a scrub writes several
  a_one_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d2_valid_q |-> $onehot0(d2_hit));

  a_one_write_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_done_q && !(d2_valid_q && d2_scrub) |-> $onehot0(
      macro_wr_req
  ));

  a_scrub_writes_its_ways :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d2_valid_q && d2_scrub |-> macro_wr_req == scrub_mask);

  // A full set names a victim that is not reserved, unless every way is
  a_full_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d2_valid_q && lookup_rsp.full |-> d2_hit == '0 && d2_free == '0);

  a_victim_unreserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d2_valid_q && lookup_rsp.full |-> !d2_reserved[d2_victim_way] || d2_reserved == '1);

  a_victim_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d2_valid_q && lookup_rsp.full |->
      lookup_rsp.victim == {d2_entries[d2_victim_way].tag, d2_set});

  // A lost line is a hit without an owner
  a_lost_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d2_valid_q && lookup_rsp.lost |-> lookup_rsp.hit && !lookup_rsp.state.owned);

  for (genvar w = 0; w < DIR_WAYS; w++) begin : g_scrub_way
    // A scrub leaves no presence bit of its cache in the set
    a_scrub_clears :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      d2_valid_q && d2_scrub |-> d2_result[w].presence[d2_cache] == 1'b0);

    // An emptied way stays reserved while held, else it is freed
    a_scrub_empty_way :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      d2_valid_q && d2_scrub && scrub_mask[w] && d2_result[w].presence == '0 |->
        d2_result[w].owned == scrub_held[w]);
  end

  // Only a scrub counts more than one lost line, and never more than a set holds
  a_lost_count_delta :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(d2_valid_q && d2_scrub) |-> lost_count <= lost_count_t'(1));

  a_evict_no_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d2_valid_q && d2_evict |-> lost_count == '0);

  a_lost_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dir_regs_lost_count_o <= lost_count_t'(DIR_WAYS));

  // The merged view equals what a read after every earlier write returns
  a_forwarded_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d2_valid_q && int'(d2_set) < SHADOW_SETS |-> d2_entries == shadow_q[d2_set]);

endmodule

bind bb_home_dir bb_home_dir_checker u_checker (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .tbl_dir_lookup_valid_i    (tbl_dir_lookup_valid_i),
    .dir_tbl_lookup_ready_o    (dir_tbl_lookup_ready_o),
    .eng_dir_delta_valid_i     (eng_dir_delta_valid_i),
    .dir_eng_delta_ready_o     (dir_eng_delta_ready_o),
    .evict_dir_op_valid_i      (evict_dir_op_valid_i),
    .dir_evict_op_ready_o      (dir_evict_op_ready_o),
    .init_done_q               (init_done_q),
    .queue_push                (queue_push),
    .queue_pop                 (queue_pop),
    .queue_count_q             (queue_count_q),
    .d0_valid                  (d0_valid),
    .macro_wr_req              (macro_wr_req),
    .macro_wr_set              (macro_wr_set),
    .macro_wr_entry            (macro_wr_entry),
    .d2_valid_q                (d2_valid_q),
    .d2_set                    (d2_set),
    .d2_entries                (d2_entries),
    .d2_hit                    (d2_hit),
    .d2_free                   (d2_free),
    .d2_reserved               (d2_reserved),
    .d2_victim_way             (d2_victim_way),
    .lookup_rsp                (lookup_rsp),
    .d2_scrub                  (d2_op_q.kind == OP_SCRUB),
    .d2_evict                  (d2_op_q.kind == OP_EVICT),
    .d2_cache                  (d2_op_q.cache),
    .scrub_mask                (scrub_mask),
    .scrub_held                (scrub_held),
    .d2_write_valid            (d2_write.valid),
    .d2_write_entries          (d2_write.entries),
    .lost_count                (lost_count),
    .dir_eng_lookup_valid_o    (dir_eng_lookup_valid_o),
    .dir_eng_delta_done_valid_o(dir_eng_delta_done_valid_o),
    .dir_evict_rsp_valid_o     (dir_evict_rsp_valid_o),
    .dir_regs_lost_count_o     (dir_regs_lost_count_o)
);
