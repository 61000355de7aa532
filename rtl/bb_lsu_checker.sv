// Load/store pipeline assertions

// The checker samples the asynchronous reset in its properties.
/* verilator lint_off SYNCASYNCNET */
module bb_lsu_checker
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
  import bb_lsu_pkg::*;
(
    // Only a few fields of the structs are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    // Ports of the unit
    input logic          lsu_core_req_ready_o,
    input logic          lsu_core_rsp_valid_o,
    input core_rsp_t     lsu_core_rsp_o,
    input logic          lsu_arr_tag_rd_s0_o,
    input logic          lsu_arr_tag_wr_s0_o,
    input way_mask_t     lsu_arr_bank_pred_rd_s0_o,
    input logic          lsu_arr_bank_phased_rd_s1_o,
    input logic          lsu_arr_bank_wr_valid_o,
    input bank_wr_t      lsu_arr_bank_wr_o,
    input logic          arr_lsu_bank_wr_ready_i,
    input logic          lsu_arr_snp_burst_valid_s1_o,
    input burst_req_t    lsu_arr_snp_burst_s1_o,
    input logic          arr_lsu_snp_burst_busy_i,
    input logic          lsu_arr_state_wr_s2_o,
    input logic          lsu_vb_alloc_valid_s2_o,
    input logic          mshr_lsu_op_valid_i,
    input logic          lsu_mshr_op_ready_o,
    input logic          lsu_mshr_alloc_valid_s1_o,
    input logic          lsu_mshr_merge_valid_s1_o,
    input logic          lsu_mshr_rsp_ready_o,
    input logic          snp_lsu_op_valid_i,
    input logic          snp_lsu_op_soon_i,
    input logic          lsu_snp_op_ready_o,
    input logic          lsu_snp_result_valid_s1_o,
    input snoop_result_t lsu_snp_result_s1_o,
    input logic          pwr_lsu_port_close_i,
    input logic          pwr_lsu_flush_valid_i,
    input logic          lsu_pwr_flush_ready_o,
    input logic          lsu_pwr_flush_done_s1_o,
    input logic          lsu_arr_snoop_hold_o,
    input logic          mshr_lsu_rsp_pending_i,
    input set_t          lsu_arr_state_set_s1_o,

    // Pipeline state
    input logic                                   ready_n_set_q,
    input logic                                   ready_n_tag_q,
    input logic                                   ready_n_load_q,
    input logic                                   s0_pred_read,
    input pipe_op_t                               s0_op,
    input logic                                   s0_follow,
    input logic                                   core_fire,
    input logic      [                       5:0] s0_grants,
    input logic                                   s1_valid_q,
    input pipe_op_t                               s1_op_q,
    input logic                                   s1_snoop_q,
    input logic                                   snoop_soon_q,
    input logic                                   s1_phased_q,
    input logic                                   s1_install_q,
    input logic                                   s1_wait,
    input logic                                   s1_divert,
    input logic                                   s1_rd,
    input logic                                   s1_rsp,
    input rsp_src_e                               s1_rsp_src,
    input way_t                                   s1_hit_way,
    input way_mask_t                              s1_hit_vec,
    input logic                                   s1_load_hit,
    input s2_ctl_t                                s1_ctl,
    input logic                                   s2_rsp,
    input logic                                   s3_rsp,
    input logic                                   s1_wr,
    input logic                                   wr_valid_q,
    input logic                                   rq_head_valid,
    input access_t                                rq_head,
    input logic                                   rq_overflow,
    input logic                                   rq_cancel_push,
    input logic      [$clog2(REPLAY_DEPTH+1)-1:0] rq_count,
    input access_t                                rq_second,
    input logic                                   sb_write_valid,
    input logic                                   sb_write_ready,
    input logic                                   sb_drain_issue,
    input logic                                   sb_drain_done,
    input logic                                   sb_drain_cancel,
    input logic                                   sb_drain_lost_q,
    input logic                                   atomic_busy_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned COUNT_W = $clog2(REPLAY_DEPTH + 1);
  localparam logic [COUNT_W-1:0] RQ_FULL = COUNT_W'(REPLAY_DEPTH);

  logic tag_read_q;
  logic [1:0] snp_wait_q;
  logic [1:0] snp_waited_q;
  logic snp_miss_s1;
  logic snp_data_s1;
  logic snp_start;
  logic [2:0] snp_age_q;

  // A reset that is low from time zero has no falling edge in simulation, so the flops keep
  // their random start values until the first clock edge. The reset checks begin after it.
  /* verilator lint_off PROCASSINIT */
  bit clocked_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    clocked_q <= 1'b1;
  end

  // Remember which S1 ops read their tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_read_q <= 1'b0;
    end else begin
      tag_read_q <= lsu_arr_tag_rd_s0_o && !s0_follow;
    end
  end

  // Count the cycles a snoop op waits for S0, saturating at 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_wait_q   <= '0;
      snp_waited_q <= '0;
    end else begin
      if (lsu_snp_op_ready_o) begin
        snp_wait_q   <= '0;
        snp_waited_q <= snp_wait_q;
      end else if (snp_lsu_op_valid_i && (snp_wait_q != 2'd3)) begin
        snp_wait_q <= snp_wait_q + 2'd1;
      end
    end
  end

  assign snp_miss_s1 = lsu_snp_result_valid_s1_o && !s1_ctl.state_wr &&
      (lsu_snp_result_s1_o.data_src == SNOOP_DATA_NONE) &&
      (lsu_snp_result_s1_o.msg == SRSP_INVALID);
  assign snp_data_s1 = lsu_snp_result_valid_s1_o &&
      ((lsu_snp_result_s1_o.msg == SRSP_INVALID_DATA) ||
      (lsu_snp_result_s1_o.msg == SRSP_OWNED_DATA));

  // Count the cycles since the arrival of the snoop, which is its first announce, saturating at 7
  assign snp_start = snp_lsu_op_soon_i && !snoop_soon_q && !snp_lsu_op_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_age_q <= '0;
    end else if (snp_start) begin
      snp_age_q <= 3'd1;
    end else if (snp_age_q != 3'd7) begin
      snp_age_q <= snp_age_q + 3'd1;
    end
  end

  // Check the snoop latency bounds of the specification from the S1 cycle of the op. A dataless
  // answer leaves the fabric port 1 cycle after S1, and the last data flit 9 cycles after it.
  // A snoop that arrives without SRSP credits is announced again when it leaves its wait, and
  // the bounds then hold from that announce. Only ops of unknown way can miss in S1 without a
  // victim entry, and a miss in the duplicate tags is answered by the snoop controller with at
  // most one postponed read, because no install op follows an announce.
  a_snoop_data_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_data_s1 |-> snp_age_q <= 3'd5);

  a_snoop_dataless_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lsu_snp_result_valid_s1_o && !snp_data_s1 |-> snp_age_q <= 3'd5);

  a_snoop_miss_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snp_miss_s1 && !s1_op_q.way_known |-> snp_age_q <= 3'd3);

  // Bound the wait of a snoop op in S0
  a_snoop_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snp_lsu_op_valid_i |-> snp_wait_q <= 2'd2);

  a_snoop_miss_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snp_miss_s1 && !s1_op_q.way_known |-> snp_waited_q <= 2'd1);

  // Nothing but the snoop op takes S0 in the cycle after an announce
  a_snoop_announce_frees_s0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snoop_soon_q |-> (s0_grants & 6'b111101) == '0);

  // Install hold
  a_snoop_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snp_lsu_op_valid_i || (s1_valid_q && (s1_op_q.src == SRC_SNOOP))
                   |-> lsu_arr_snoop_hold_o);

  a_snoop_hold_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snp_lsu_op_soon_i || snp_lsu_op_valid_i |=> lsu_arr_snoop_hold_o);

  // Copies of the ready and S1 flops
  a_ready_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (ready_n_set_q == !lsu_core_req_ready_o) &&
                   (ready_n_tag_q == !lsu_core_req_ready_o) &&
                   (ready_n_load_q == !lsu_core_req_ready_o));

  a_s1_snoop_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_snoop_q == (s1_valid_q && (s1_op_q.src == SRC_SNOOP)));

  a_s1_phased_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_phased_q == (s1_valid_q && s1_op_q.phased));

  a_s1_install_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_install_q == (s1_valid_q && (s1_op_q.src == SRC_MSHR) &&
                   (s1_op_q.mop == MOP_INSTALL)));

  a_s1_state_set_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_valid_q |-> lsu_arr_state_set_s1_o == addr_set(
      s1_op_q.access.addr
  ));

  a_s1_burst_set_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lsu_arr_snp_burst_valid_s1_o |->
                   lsu_arr_snp_burst_s1_o.set == addr_set(
      s1_op_q.access.addr
  ));

  // Grants to other units only while the port is closed
  a_grants_with_ready_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lsu_snp_op_ready_o || lsu_mshr_op_ready_o || lsu_pwr_flush_ready_o ||
                   lsu_arr_tag_wr_s0_o |-> !lsu_core_req_ready_o);

  // A drain that lost its slot to the core is cancelled and nothing else
  a_sb_drain_lost_cancels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sb_drain_lost_q |-> sb_drain_cancel && !sb_drain_done);

  // A waiting late answer closes the port in the next cycle
  a_rsp_pending_closes_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      mshr_lsu_rsp_pending_i
  ) |-> !lsu_core_req_ready_o);

  // Phased reads own the bank read
  a_phased_read_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_rd |-> s1_phased_q);

  a_no_prediction_under_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_install_q |-> !s0_pred_read && !s0_grants[3]);

  a_no_prediction_under_phased :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_phased_q |-> !s0_pred_read);

  // Reset
  a_no_rsp_in_reset :
  assert property (@(posedge clk_i) clocked_q && !rst_ni && $past(
      !rst_ni
  ) |-> !lsu_core_rsp_valid_o);

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) clocked_q && !rst_ni && $past(
      !rst_ni
  ) |-> !lsu_core_req_ready_o);

  // Handshakes
  a_snp_ready_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_snp_op_ready_o |-> snp_lsu_op_valid_i);

  a_mshr_ready_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_mshr_op_ready_o |-> mshr_lsu_op_valid_i);

  a_flush_ready_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lsu_pwr_flush_ready_o |-> pwr_lsu_flush_valid_i);

  a_flush_done_follows_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lsu_pwr_flush_ready_o |=> lsu_pwr_flush_done_s1_o);

  a_snp_result_follows_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lsu_snp_op_ready_o |=> lsu_snp_result_valid_s1_o);

  a_one_s0_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(s0_grants));

  a_sb_write_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_write_valid |-> sb_write_ready);

  a_sb_drain_resolves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sb_drain_issue |=> (sb_drain_done != sb_drain_cancel));

  a_sb_drain_result_needs_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (sb_drain_done || sb_drain_cancel) |-> $past(
      sb_drain_issue
  ));

  a_alloc_or_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(lsu_mshr_alloc_valid_s1_o && lsu_mshr_merge_valid_s1_o));

  a_vb_alloc_with_invalidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lsu_vb_alloc_valid_s2_o |-> lsu_arr_state_wr_s2_o);

  // Core port
  a_port_closed_by_atomic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) atomic_busy_q |-> !lsu_core_req_ready_o);

  a_port_closed_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      pwr_lsu_port_close_i
  ) |-> !lsu_core_req_ready_o);

  a_core_fire_owns_s0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_fire |-> (s0_grants == 6'b000001));

  // Replay queue
  a_rq_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rq_overflow);

  a_rq_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rq_count <= RQ_FULL);

  a_rq_closes_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rq_head_valid |-> !lsu_core_req_ready_o);

  a_rq_full_closes_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rq_count == RQ_FULL) |-> !lsu_core_req_ready_o);

  a_rq_divert_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_divert && !rq_cancel_push |=> rq_head_valid && (rq_head == $past(
      s1_op_q.access
  )));

  a_rq_follow_is_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s0_follow |=> rq_count == RQ_FULL);

  a_rq_head_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rq_head_valid && !s0_grants[3] && !rq_cancel_push && !s1_divert
                   |=> rq_head_valid && (rq_head == $past(
      rq_head
  )));

  a_rq_second_moves_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s0_grants[3] && (rq_count == RQ_FULL) && !rq_cancel_push && !s1_divert
                   |=> rq_head_valid && (rq_head == $past(
      rq_second
  )));

  a_rq_push_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rq_cancel_push || s1_divert) && !s0_follow && !s0_grants[3]
                   && (rq_count == RQ_FULL - 1'b1)
                   |=> (rq_count == RQ_FULL) && (rq_second == $past(
      rq_head
  )));

  a_rq_cancel_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rq_cancel_push && s1_divert));

  a_mshr_replay_completes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_valid_q && (s1_op_q.src == SRC_MSHR) && (s1_op_q.mop == MOP_REPLAY) |-> !s1_wait);

  // Banks
  a_one_bank_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s1_rd && s0_pred_read));

  a_no_read_under_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (lsu_arr_snp_burst_valid_s1_o || arr_lsu_snp_burst_busy_i) |->
                   !lsu_arr_bank_phased_rd_s1_o && (lsu_arr_bank_pred_rd_s0_o == '0));

  a_pred_read_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      lsu_arr_bank_pred_rd_s0_o
  ) && (s0_pred_read == (lsu_arr_bank_pred_rd_s0_o != '0)));

  a_pred_read_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s0_pred_read |-> lsu_arr_bank_pred_rd_s0_o[s0_op.pred_way]);

  a_phased_read_phased :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_rd |-> s1_phased_q);

  a_burst_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lsu_arr_snp_burst_valid_s1_o |-> !(lsu_arr_bank_wr_valid_o &&
                   (lsu_arr_bank_wr_o.way == lsu_arr_snp_burst_s1_o.way) &&
                   (lsu_arr_bank_wr_o.row[DWORD_W+:SET_W] == lsu_arr_snp_burst_s1_o.set)));

  a_write_register_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (s1_wr || s3_rsp) |-> !wr_valid_q || (lsu_arr_bank_wr_valid_o && arr_lsu_bank_wr_ready_i));

  a_one_write_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s1_wr && s3_rsp));

  a_tag_read_or_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(lsu_arr_tag_rd_s0_o && lsu_arr_tag_wr_s0_o));

  // Tags as seen by S1
  a_one_way_per_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_valid_q && tag_read_q && (s1_op_q.src != SRC_FLUSH) |-> $onehot0(
      s1_hit_vec
  ));

  // Way prediction
  a_predicted_hit_uses_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_rsp && (s1_rsp_src == RSP_BANK) |-> s1_op_q.pred_read && (s1_op_q.pred_way == s1_hit_way));

  // Responses
  a_one_responder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({s1_rsp, s2_rsp, s3_rsp}));

  a_mshr_rsp_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lsu_mshr_rsp_ready_o == !(s1_rsp || s2_rsp || s3_rsp));

  // Load latency: a hit answers in N+2 (predicted) or N+3 (phased)
  a_core_load_hit_answers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_valid_q && (s1_op_q.src == SRC_CORE) && (s1_op_q.access.op == OP_LOAD) && s1_load_hit
                   |-> s1_rsp || s1_ctl.rsp);

  a_core_load_n2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_valid_q && (s1_op_q.src == SRC_CORE) && (s1_op_q.access.op == OP_LOAD) && s1_rsp
                   |=> lsu_core_rsp_valid_o && (lsu_core_rsp_o.id == $past(
      s1_op_q.access.id
  )));

  a_core_load_n3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_valid_q && (s1_op_q.src == SRC_CORE) && (s1_op_q.access.op == OP_LOAD) && s1_ctl.rsp
                   |=> ##1 lsu_core_rsp_valid_o && (lsu_core_rsp_o.id == $past(
      s1_op_q.access.id, 2
  )));

endmodule
/* verilator lint_on SYNCASYNCNET */

bind bb_lsu bb_lsu_checker u_bb_lsu_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .lsu_core_req_ready_o(lsu_core_req_ready_o),
    .lsu_core_rsp_valid_o(lsu_core_rsp_valid_o),
    .lsu_core_rsp_o(lsu_core_rsp_o),
    .lsu_arr_tag_rd_s0_o(lsu_arr_tag_rd_s0_o),
    .lsu_arr_tag_wr_s0_o(lsu_arr_tag_wr_s0_o),
    .lsu_arr_bank_pred_rd_s0_o(lsu_arr_bank_pred_rd_s0_o),
    .lsu_arr_bank_phased_rd_s1_o(lsu_arr_bank_phased_rd_s1_o),
    .lsu_arr_bank_wr_valid_o(lsu_arr_bank_wr_valid_o),
    .lsu_arr_bank_wr_o(lsu_arr_bank_wr_o),
    .arr_lsu_bank_wr_ready_i(arr_lsu_bank_wr_ready_i),
    .lsu_arr_snp_burst_valid_s1_o(lsu_arr_snp_burst_valid_s1_o),
    .lsu_arr_snp_burst_s1_o(lsu_arr_snp_burst_s1_o),
    .arr_lsu_snp_burst_busy_i(arr_lsu_snp_burst_busy_i),
    .lsu_arr_state_wr_s2_o(lsu_arr_state_wr_s2_o),
    .lsu_vb_alloc_valid_s2_o(lsu_vb_alloc_valid_s2_o),
    .mshr_lsu_op_valid_i(mshr_lsu_op_valid_i),
    .lsu_mshr_op_ready_o(lsu_mshr_op_ready_o),
    .lsu_mshr_alloc_valid_s1_o(lsu_mshr_alloc_valid_s1_o),
    .lsu_mshr_merge_valid_s1_o(lsu_mshr_merge_valid_s1_o),
    .lsu_mshr_rsp_ready_o(lsu_mshr_rsp_ready_o),
    .snp_lsu_op_valid_i(snp_lsu_op_valid_i),
    .snp_lsu_op_soon_i(snp_lsu_op_soon_i),
    .lsu_snp_op_ready_o(lsu_snp_op_ready_o),
    .lsu_snp_result_valid_s1_o(lsu_snp_result_valid_s1_o),
    .lsu_snp_result_s1_o(lsu_snp_result_s1_o),
    .pwr_lsu_port_close_i(pwr_lsu_port_close_i),
    .pwr_lsu_flush_valid_i(pwr_lsu_flush_valid_i),
    .lsu_pwr_flush_ready_o(lsu_pwr_flush_ready_o),
    .lsu_pwr_flush_done_s1_o(lsu_pwr_flush_done_s1_o),
    .lsu_arr_snoop_hold_o(lsu_arr_snoop_hold_o),
    .mshr_lsu_rsp_pending_i(mshr_lsu_rsp_pending_i),
    .lsu_arr_state_set_s1_o(lsu_arr_state_set_s1_o),
    .ready_n_set_q(ready_n_set_q),
    .ready_n_tag_q(ready_n_tag_q),
    .ready_n_load_q(ready_n_load_q),
    .s0_pred_read(s0_pred_read),
    .s0_op(s0_op),
    .s0_follow(s0_follow),
    .core_fire(core_fire),
    .s0_grants({flush_grant, sb_grant, rq_grant, mshr_grant, snp_grant, core_fire}),
    .s1_valid_q(s1_valid_q),
    .s1_op_q(s1_op_q),
    .s1_snoop_q(s1_snoop_q),
    .snoop_soon_q(snoop_soon_q),
    .s1_phased_q(s1_phased_q),
    .s1_install_q(s1_install_q),
    .s1_wait(s1_wait),
    .s1_divert(s1_divert),
    .s1_rd(s1_rd),
    .s1_rsp(s1_rsp),
    .s1_rsp_src(s1_rsp_src),
    .s1_hit_way(s1_hit_way),
    .s1_hit_vec(u_s1.hit_vec),
    .s1_load_hit(s1_load_hit),
    .s1_ctl(s1_ctl),
    .s2_rsp(s2_rsp),
    .s3_rsp(s3_rsp),
    .s1_wr(s1_wr),
    .wr_valid_q(wr_valid_q),
    .rq_head_valid(rq_head_valid),
    .rq_head(rq_head),
    .rq_overflow(rq_overflow),
    .rq_cancel_push(rq_cancel_push),
    .rq_count(u_replay_queue.count_q),
    .rq_second(u_replay_queue.entry_q[1]),
    .sb_write_valid(sb_write_valid),
    .sb_write_ready(sb_write_ready),
    .sb_drain_issue(sb_drain_issue),
    .sb_drain_done(sb_drain_done),
    .sb_drain_cancel(sb_drain_cancel),
    .sb_drain_lost_q(sb_drain_lost_q),
    .atomic_busy_q(atomic_busy_q)
);
