// Home cache port checker

// The reset feeds both the flops and every disable iff, which Verilator reports as mixed use
/* verilator lint_off SYNCASYNCNET */
module bb_home_cache_port_checker
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       l1d_home_link_up_i,
    input logic       home_l1d_link_up_o,
    input logic       l1d_home_req_valid_i,
    input logic       home_l1d_req_credit_o,
    input logic       home_l1d_snp_valid_o,
    input logic       l1d_home_snp_credit_i,
    input logic       l1d_home_srsp_valid_i,
    // Only the last flag of SRSP flits is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input srsp_flit_t l1d_home_srsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       home_l1d_srsp_credit_o,
    input logic       home_l1d_dat_valid_o,
    input dat_flit_t  home_l1d_dat_o,
    input logic       l1d_home_dat_credit_i,
    input logic       l1d_home_ack_valid_i,
    input logic       home_l1d_ack_credit_o,

    input logic tbl_cport_quiet_i,
    input logic cport_reset_o,
    input logic cport_regs_link_up_o,
    input logic cport_regs_protocol_error_o,
    input logic cport_tbl_req_valid_o,
    input logic tbl_cport_req_credit_i,
    input logic cport_tbl_ack_valid_o,
    input logic cport_evict_hdr_valid_o,
    input logic evict_cport_req_credit_i,
    input logic cport_evict_stage_full_o,
    input logic evict_cport_stage_taken_i,
    input logic evict_cport_stage_drop_i,
    input logic mem_cport_stage_done_i,
    input logic cport_eng_snp_ready_o,
    input logic cport_eng_srsp_valid_o,
    input logic cport_eng_dat_ready_o,
    input logic cport_evict_dat_ready_o,

    input logic                                                                  home_link_q,
    input logic                                                                  endpoint_reset_q,
    input logic                                                                  both_up_q,
    input logic                                                                  both_up_d,
    input logic                                                                  endpoint_down,
    input logic                                                                  table_valid_q,
    input logic                                                                  evict_valid_q,
    input logic                                                                  data_valid_q,
    input logic                                                                  header_error_q,
    input logic                                                                  data_accept,
    input logic                                                                  stage_empty,
    input logic                                                                  stage_filling,
    input logic                                                                  stage_full,
    input logic                                                                  stage_taken,
    input logic      [                   DWORDS-1:0]                             stage_mask_q,
    input logic      [                 CREDIT_W-1:0]                             req_pending_q,
    input logic                                                                  req_open,
    input logic      [                 CREDIT_W-1:0]                             srsp_pending_q,
    input logic      [                 CREDIT_W-1:0]                             ack_pending_q,
    input logic                                                                  srsp_valid_q,
    input logic                                                                  ack_valid_q,
    input logic      [$clog2(SNP_CREDITS_MAX+1)-1:0]                             snp_credit_count,
    input logic                                                                  snp_send,
    input logic      [$clog2(DAT_CREDITS_MAX+1)-1:0]                             dat_credit_count,
    input logic                                                                  dat_send,
    input logic      [                          1:0]                             dat_push,
    input dat_flit_t [                          1:0]                             dat_push_flit,
    input logic      [                          1:0]                             dat_candidate,
    input logic      [                          1:0][$clog2(EGRESS_DEPTH+1)-1:0] dat_fill_q,
    input logic      [                          1:0]                             dat_ready_q
);

  localparam int unsigned TALLY_W = 8;
  localparam int unsigned CREDIT_MAX = (1 << CREDIT_W) - 1;

  typedef logic [TALLY_W-1:0] tally_t;

  tally_t req_out_q;
  tally_t srsp_out_q;
  tally_t ack_out_q;
  tally_t table_held_q;
  tally_t evict_held_q;
  tally_t snoops_open_q;
  tally_t req_sum;
  logic   quiet_seen_q;
  tally_t srsp_sum;
  tally_t ack_sum;

  // Count credits held by the cache and headers held by the table and the eviction path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_out_q     <= '0;
      srsp_out_q    <= '0;
      ack_out_q     <= '0;
      table_held_q  <= '0;
      evict_held_q  <= '0;
      snoops_open_q <= '0;
    end else if (endpoint_down) begin
      req_out_q     <= '0;
      srsp_out_q    <= '0;
      ack_out_q     <= '0;
      table_held_q  <= '0;
      evict_held_q  <= '0;
      snoops_open_q <= '0;
    end else begin
      req_out_q <= req_out_q + tally_t'(home_l1d_req_credit_o) - tally_t'(l1d_home_req_valid_i);
      srsp_out_q <= srsp_out_q + tally_t'(home_l1d_srsp_credit_o) - tally_t'(l1d_home_srsp_valid_i);
      ack_out_q <= ack_out_q + tally_t'(home_l1d_ack_credit_o) - tally_t'(l1d_home_ack_valid_i);
      table_held_q <= table_held_q + tally_t'(table_valid_q) - tally_t'(tbl_cport_req_credit_i);
      evict_held_q <= evict_held_q + tally_t'(evict_valid_q) - tally_t'(evict_cport_req_credit_i);
      // A response with no snoop open is the engine's protocol error, so the tally stops at zero
      if (home_l1d_snp_valid_o) begin
        snoops_open_q <= snoops_open_q + 1'b1;
      end else if (l1d_home_srsp_valid_i && l1d_home_srsp_i.last && (snoops_open_q != '0)) begin
        snoops_open_q <= snoops_open_q - 1'b1;
      end
    end
  end

  assign req_sum = req_out_q + tally_t'(home_l1d_req_credit_o) + tally_t'(req_pending_q)
      + tally_t'(table_valid_q) + tally_t'(evict_valid_q) + tally_t'(data_valid_q)
      + tally_t'(header_error_q) + table_held_q + evict_held_q + tally_t'($countones(
      stage_mask_q
  ));
  assign srsp_sum = srsp_out_q + tally_t'(home_l1d_srsp_credit_o) + tally_t'(srsp_pending_q)
      + tally_t'(srsp_valid_q);
  assign ack_sum = ack_out_q + tally_t'(home_l1d_ack_credit_o) + tally_t'(ack_pending_q)
      + tally_t'(ack_valid_q);

  // Note whether the table has shown the port quiet since the cache's link rose
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_seen_q <= 1'b0;
    end else if (!l1d_home_link_up_i) begin
      quiet_seen_q <= 1'b0;
    end else if (tbl_cport_quiet_i) begin
      quiet_seen_q <= 1'b1;
    end
  end

  // Check that every granted credit is accounted for within a link session
  a_req_credits_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      both_up_q |-> (req_sum == tally_t'(REQ_CREDITS)));

  a_srsp_credits_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      both_up_q |-> (srsp_sum == tally_t'(SRSP_CREDITS)));

  a_ack_credits_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      both_up_q |-> (ack_sum == tally_t'(ACK_CREDITS)));

  a_cache_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (req_out_q <= tally_t'(CREDIT_MAX)) && (srsp_out_q <= tally_t'(CREDIT_MAX))
      && (ack_out_q <= tally_t'(CREDIT_MAX)));

  // Check the cache sends only against a credit
  a_req_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l1d_home_req_valid_i |-> (req_out_q != '0));

  a_srsp_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l1d_home_srsp_valid_i |-> (srsp_out_q != '0));

  a_ack_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l1d_home_ack_valid_i |-> (ack_out_q != '0));

  // Check the counts of credits held by the home
  a_pending_within_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (req_pending_q <= CREDIT_W'(REQ_CREDITS)) && (srsp_pending_q <= CREDIT_W'(SRSP_CREDITS))
      && (ack_pending_q <= CREDIT_W'(ACK_CREDITS)));

  a_dat_count_within_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dat_credit_count <= ($bits(
      dat_credit_count
  ))'(DAT_CREDITS_MAX));

  a_counts_zero_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      endpoint_reset_q |-> (snp_credit_count == '0) && (dat_credit_count == '0)
      && (dat_fill_q[0] == '0) && (dat_fill_q[1] == '0));

  // Check SNP and DAT are sent only against a credit
  a_snp_send_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_send |-> (snp_credit_count != '0));

  a_dat_send_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dat_send |-> (dat_credit_count != '0));

  a_snp_output_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) home_l1d_snp_valid_o == $past(snp_send));

  a_dat_output_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) home_l1d_dat_valid_o == $past(dat_send));

  a_one_snoop_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_l1d_snp_valid_o |-> (snoops_open_q == '0));

  a_snp_ready_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cport_eng_snp_ready_o == ((snp_credit_count != '0) && !endpoint_reset_q));

  // Check nothing leaves the port in an endpoint reset
  a_quiet_in_endpoint_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      endpoint_reset_q |-> !home_l1d_snp_valid_o && !home_l1d_dat_valid_o
      && !home_l1d_req_credit_o && !home_l1d_srsp_credit_o && !home_l1d_ack_credit_o
      && !cport_tbl_req_valid_o && !cport_tbl_ack_valid_o && !cport_evict_hdr_valid_o
      && !cport_eng_srsp_valid_o && !cport_regs_protocol_error_o && !cport_eng_snp_ready_o
      && !cport_evict_stage_full_o && !cport_regs_link_up_o);

  // Check from the second clock edge of a reset, because a reset held from time zero gives the
  // simulator no edge, and the flops take their reset values only at the first clock edge.
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
      !rst_ni |=> rst_ni || (!home_l1d_link_up_o && !home_l1d_snp_valid_o && !home_l1d_dat_valid_o
      && !home_l1d_req_credit_o && !home_l1d_srsp_credit_o && !home_l1d_ack_credit_o
      && !cport_tbl_req_valid_o && !cport_tbl_ack_valid_o && !cport_evict_hdr_valid_o
      && !cport_eng_srsp_valid_o && !cport_regs_protocol_error_o && !cport_eng_snp_ready_o
      && !cport_eng_dat_ready_o && !cport_evict_dat_ready_o && cport_reset_o));

  // Check the link levels
  a_both_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      both_up_q == (home_link_q && !endpoint_reset_q));

  a_link_stays_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_l1d_link_up_o |=> home_l1d_link_up_o);

  a_endpoint_reset_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 cport_reset_o == $past(
      !l1d_home_link_up_i
  ));

  a_no_credit_before_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (home_l1d_req_credit_o || home_l1d_srsp_credit_o || home_l1d_ack_credit_o) |-> both_up_q);

  // Check credit returns come without a gap
  a_req_credit_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (both_up_d && req_open && (req_pending_q != '0)) |=> home_l1d_req_credit_o);

  // Check no REQ credit of a new session returns before the table's entries of the port are gone
  a_req_credit_after_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) home_l1d_req_credit_o |-> $past(
      quiet_seen_q || tbl_cport_quiet_i
  ));

  a_srsp_credit_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (both_up_q && both_up_d && srsp_valid_q) |=> home_l1d_srsp_credit_o);

  a_ack_credit_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (both_up_q && both_up_d && ack_valid_q) |=> home_l1d_ack_credit_o);

  // Check the staging buffer
  a_stage_full_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cport_evict_stage_full_o == stage_full);

  a_stage_mask_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_empty |-> (stage_mask_q == '0));

  a_stage_mask_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_filling |-> (stage_mask_q != '1));

  a_stage_mask_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (stage_full || stage_taken) |-> (stage_mask_q == '1));

  a_stage_write_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_accept |-> stage_filling);

  a_stage_kept_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      endpoint_reset_q |-> stage_empty || stage_taken);

  a_stage_taken_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evict_cport_stage_taken_i |-> stage_full);

  a_stage_freed_when_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (evict_cport_stage_drop_i || mem_cport_stage_done_i) |-> stage_taken);

  // Check each staging step, one at a time
  a_stage_leave_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_empty |=> stage_empty || stage_filling);

  a_stage_leave_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_filling |=> stage_filling || stage_full || (stage_empty && $past(
      endpoint_down
  )));

  a_stage_leave_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_full |=> stage_full || stage_taken || (stage_empty && $past(
      endpoint_down
  )));

  a_stage_leave_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_taken |=> stage_taken
      || (stage_empty && $past(
      evict_cport_stage_drop_i || mem_cport_stage_done_i
  )));

  a_protocol_error_pulse_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cport_regs_protocol_error_o |-> $past(
      header_error_q || (data_valid_q && !data_accept)
  ));

  // Check the DAT queues
  for (genvar source = 0; source < 2; source++) begin : g_dat_queue
    a_fill_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dat_fill_q[source] <= ($bits(
        dat_fill_q[source]
    ))'(EGRESS_DEPTH));

    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (dat_push[source] && !endpoint_down) |->
        (dat_fill_q[source] < ($bits(
        dat_fill_q[source]
    ))'(EGRESS_DEPTH)));

    // A sender may act on the ready of the cycle before, which the two-entry margin allows
    a_push_with_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ##1 (dat_push[source] && !endpoint_down) |-> dat_ready_q[source] || $past(
        dat_ready_q[source]
    ));

    a_ready_two_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ##1 dat_ready_q[source] == (dat_fill_q[source]
        <= ($bits(
        dat_fill_q[source]
    ))'(EGRESS_DEPTH - 2)));

    a_bypass :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (dat_push[source] && (dat_fill_q[source] == '0) && (dat_credit_count != '0)
        && l1d_home_link_up_i && !dat_candidate[1-source])
        |=> home_l1d_dat_valid_o && (home_l1d_dat_o == $past(
        dat_push_flit[source]
    )));
  end

  a_ready_outputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cport_eng_dat_ready_o == dat_ready_q[0]) && (cport_evict_dat_ready_o == dat_ready_q[1]));

  // Check the cache returns its credits only to a home that is up
  a_cache_credit_after_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (l1d_home_snp_credit_i || l1d_home_dat_credit_i) |-> home_l1d_link_up_o);

endmodule

bind bb_home_cache_port bb_home_cache_port_checker u_cache_port_checker (
    .*,
    .stage_empty  (stage_state_q == STAGE_EMPTY),
    .stage_filling(stage_state_q == STAGE_FILLING),
    .stage_full   (stage_state_q == STAGE_FULL),
    .stage_taken  (stage_state_q == STAGE_TAKEN)
);
