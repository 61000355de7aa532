// MSHR file formal harness

module bb_mshr_file_formal
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic clk_i,

    input line_addr_t    lsu_mshr_lookup_line_s1_i,
    input logic          lsu_mshr_alloc_valid_s1_i,
    input mshr_alloc_t   lsu_mshr_alloc_s1_i,
    input logic          lsu_mshr_merge_valid_s1_i,
    input mshr_id_t      lsu_mshr_merge_id_s1_i,
    input logic          lsu_mshr_access_valid_s1_i,
    input access_t       lsu_mshr_access_s1_i,
    input logic          lsu_mshr_op_ready_i,
    input logic          lsu_mshr_evict_done_s1_i,
    input mshr_id_t      lsu_mshr_evict_id_s1_i,
    input evict_result_e lsu_mshr_evict_result_s1_i,
    input logic          lsu_mshr_replay_done_s1_i,
    input mshr_id_t      lsu_mshr_replay_id_s1_i,
    input logic          lsu_mshr_line_lost_s1_i,
    input mshr_id_t      lsu_mshr_line_lost_id_s1_i,
    input logic          lsu_mshr_rsp_ready_i,
    input logic          lsu_mshr_sc_done_s2_i,
    input logic          lsu_mshr_atomic_accept_i,
    input logic          arrays_write_i,
    input logic          vb_mshr_copy_done_valid_i,
    input burst_req_t    vb_mshr_copy_done_i,
    input logic          fab_mshr_req_ready_i,
    input logic          fab_mshr_ack_ready_i,
    input logic          fab_mshr_dat_valid_i,
    input dat_flit_t     fab_mshr_dat_i
);

  logic      init_q = 1'b1;
  logic      rst_ni;

  logic      mshr_lsu_lookup_hit_s1_o;
  mshr_id_t  mshr_lsu_lookup_id_s1_o;
  logic      mshr_lsu_lookup_merge_ok_s1_o;
  way_mask_t mshr_lsu_reserved_ways_s1_o;
  logic      mshr_lsu_free_o;
  logic      mshr_lsu_op_valid_o;
  mshr_op_t  mshr_lsu_op_o;
  logic      mshr_lsu_rsp_valid_o;
  core_rsp_t mshr_lsu_rsp_o;
  logic      mshr_lsu_rsp_pending_o;
  logic      mshr_lsu_core_busy_o;
  logic      mshr_lsu_empty_o;
  logic          mshr_arr_inst_valid_o;
  install_beat_t mshr_arr_inst_o;
  logic          arr_mshr_inst_done_valid_i;
  install_done_t arr_mshr_inst_done_i;
  logic      mshr_fab_req_valid_o;
  req_flit_t mshr_fab_req_o;
  logic      mshr_fab_ack_valid_o;
  ack_flit_t mshr_fab_ack_o;
  logic      fab_mshr_req_sent_i;
  mshr_id_t  fab_mshr_req_sent_id_i;
  logic      mshr_pwr_empty_o;
  logic      mshr_pwr_busy_o;
  events_t   mshr_pwr_events_o;
  errors_t   mshr_pwr_errors_o;

  logic      duplicate_line;
  logic      shared_way;
  logic [MSHRS-1:0] req_left_q;

  // Install write queue of the arrays, deeper than the real one so an overflow can be seen
  localparam int unsigned QUEUE_SLOTS = 2 * INSTALL_SLOTS;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_SLOTS);

  typedef logic [QUEUE_W-1:0] queue_slot_t;
  typedef logic [QUEUE_W:0] queue_count_t;

  install_done_t [QUEUE_SLOTS-1:0] queue_q;
  queue_slot_t                     queue_head_q;
  queue_slot_t                     queue_tail_q;
  queue_count_t                    queue_count_q;
  logic                            queue_pop;
  logic                            done_valid_q;
  install_done_t                   done_q;

  // Reset in the first cycle only
  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  bb_mshr_file u_mshr_file (.*);

  // Hold a taken request for one cycle, as the REQ output register of the fabric port does
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fab_mshr_req_sent_i    <= 1'b0;
      fab_mshr_req_sent_id_i <= '0;
    end else begin
      fab_mshr_req_sent_i    <= mshr_fab_req_valid_o && fab_mshr_req_ready_i;
      fab_mshr_req_sent_id_i <= mshr_fab_req_o.txn[MSHR_ID_W-1:0];
    end
  end

  // Write the queue head whenever the free input grants the bank, and report it a cycle later
  assign queue_pop = arrays_write_i && (queue_count_q != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
      done_valid_q  <= 1'b0;
      done_q        <= '0;
    end else begin
      if (mshr_arr_inst_valid_o) begin
        queue_q[queue_tail_q].id   <= mshr_arr_inst_o.id;
        queue_q[queue_tail_q].last <= mshr_arr_inst_o.last;
        queue_tail_q               <= queue_tail_q + queue_slot_t'(1);
      end
      if (queue_pop) begin
        queue_head_q <= queue_head_q + queue_slot_t'(1);
      end
      queue_count_q <= queue_count_q + queue_count_t'(mshr_arr_inst_valid_o) -
                       queue_count_t'(queue_pop);
      done_valid_q  <= queue_pop;
      done_q        <= queue_q[queue_head_q];
    end
  end

  assign arr_mshr_inst_done_valid_i = done_valid_q;
  assign arr_mshr_inst_done_i       = done_q;

  // Use two sets and eight tags
  m_small_lines :
  assume property (@(posedge clk_i) (lsu_mshr_lookup_line_s1_i[LINE_ADDR_W-1:10] == '0)
      && (lsu_mshr_lookup_line_s1_i[6:1] == '0));

  // Allocate only a line that missed, into a way nobody reserved
  m_alloc_after_miss :
  assume property (@(posedge clk_i) !lsu_mshr_alloc_valid_s1_i
      || ((addr_line(lsu_mshr_alloc_s1_i.access.addr) == lsu_mshr_lookup_line_s1_i)
          && !mshr_lsu_lookup_hit_s1_o && mshr_lsu_free_o
          && !(lsu_mshr_alloc_s1_i.way_valid
               && mshr_lsu_reserved_ways_s1_o[lsu_mshr_alloc_s1_i.way])));

  // Merge only into the MSHR that hit and can take it
  m_merge_after_hit :
  assume property (@(posedge clk_i) !lsu_mshr_merge_valid_s1_i
      || (!lsu_mshr_alloc_valid_s1_i && mshr_lsu_lookup_hit_s1_o && mshr_lsu_lookup_merge_ok_s1_o
          && (lsu_mshr_merge_id_s1_i == mshr_lsu_lookup_id_s1_o)
          && (addr_line(lsu_mshr_access_s1_i.addr) == lsu_mshr_lookup_line_s1_i)));

  // Compare every pair of MSHRs
  always_comb begin
    duplicate_line = 1'b0;
    shared_way     = 1'b0;
    for (int unsigned k = 0; k < MSHRS; k++) begin
      for (int unsigned j = k + 1; j < MSHRS; j++) begin
        if (u_mshr_file.entry_active[k] && u_mshr_file.entry_active[j]
            && (u_mshr_file.entry_line[k] == u_mshr_file.entry_line[j])) begin
          duplicate_line = 1'b1;
        end
        if (u_mshr_file.entry_way_reserved[k] && u_mshr_file.entry_way_reserved[j]
            && (u_mshr_file.entry_set[k] == u_mshr_file.entry_set[j])
            && (u_mshr_file.entry_way[k] == u_mshr_file.entry_way[j])) begin
          shared_way = 1'b1;
        end
      end
    end
  end

  // At most one MSHR per line
  f_one_entry_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate_line);

  // Reserved ways distinct per set
  f_reserved_way_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !shared_way);

  // Reach every MSHR in use, and one that retires
  c_all_active :
  cover property (@(posedge clk_i) rst_ni && (&u_mshr_file.entry_active));

  c_retire :
  cover property (@(posedge clk_i) rst_ni
      && ((u_mshr_file.entry_active & ~u_mshr_file.entry_active_next) != '0));

  // Follow each request to its REQ flit
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_left_q <= '0;
    end else begin
      for (int unsigned k = 0; k < MSHRS; k++) begin
        if (u_mshr_file.alloc_valid[k] || u_mshr_file.req_taken[k]) begin
          req_left_q[k] <= 1'b0;
        end else if (fab_mshr_req_sent_i && (fab_mshr_req_sent_id_i == mshr_id_t'(k))) begin
          req_left_q[k] <= 1'b1;
        end
      end
    end
  end

  // DAT only for a request whose REQ flit has left
  f_dat_after_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_mshr_file.dat_accept || u_mshr_file.dat_row_write)
      || req_left_q[u_mshr_file.dat_id]);

  // Install credits stay within the queue
  f_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_mshr_file.u_install.queue_free_q <= (INSTALL_SLOT_W + 1)'(INSTALL_SLOTS));

  // No push into a full queue
  f_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !mshr_arr_inst_valid_o || (queue_count_q < queue_count_t'(INSTALL_SLOTS)));

  // Every queue entry is free, read, queued or being reported
  f_credit_balance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_count_t'(u_mshr_file.u_install.queue_free_q) + queue_count_t'(mshr_arr_inst_valid_o)
      + queue_count_q + queue_count_t'(done_valid_q) == queue_count_t'(INSTALL_SLOTS));

  // Free flag only with an idle MSHR
  f_free_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !mshr_lsu_free_o || !(&u_mshr_file.entry_active));

endmodule
