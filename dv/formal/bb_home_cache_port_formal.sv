// Home cache port formal harness

module bb_home_cache_port_formal
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,

    input logic       l1d_home_link_up_i,
    input logic       l1d_home_req_valid_i,
    input req_flit_t  l1d_home_req_i,
    input logic       l1d_home_snp_credit_i,
    input logic       l1d_home_srsp_valid_i,
    input srsp_flit_t l1d_home_srsp_i,
    input logic       l1d_home_dat_credit_i,
    input logic       l1d_home_ack_valid_i,
    input ack_flit_t  l1d_home_ack_i,
    input logic       dir_cport_init_done_i,
    input logic       tbl_cport_quiet_i,
    input logic       tbl_cport_req_credit_i,
    input logic       evict_cport_req_credit_i,
    input logic       evict_cport_stage_taken_i,
    input logic       evict_cport_stage_drop_i,
    input logic       mem_cport_stage_done_i,
    input dword_t     mem_cport_stage_beat_i,
    input logic       eng_cport_snp_valid_i,
    input snp_flit_t  eng_cport_snp_i,
    input logic       eng_cport_dat_valid_i,
    input dat_flit_t  eng_cport_dat_i,
    input logic       evict_cport_dat_valid_i,
    input dat_flit_t  evict_cport_dat_i
);

  typedef logic [5:0] tally_t;
  typedef logic [7:0] sum_t;
  typedef logic [1:0] session_t;

  logic       init_q = 1'b1;
  logic       rst_ni;

  logic       home_l1d_link_up_o;
  logic       home_l1d_req_credit_o;
  logic       home_l1d_snp_valid_o;
  snp_flit_t  home_l1d_snp_o;
  logic       home_l1d_srsp_credit_o;
  logic       home_l1d_dat_valid_o;
  dat_flit_t  home_l1d_dat_o;
  logic       home_l1d_ack_credit_o;
  logic       cport_reset_o;
  logic       cport_regs_link_up_o;
  logic       cport_regs_protocol_error_o;
  logic       cport_tbl_req_valid_o;
  req_hdr_t   cport_tbl_req_o;
  logic       cport_tbl_ack_valid_o;
  ack_flit_t  cport_tbl_ack_o;
  logic       cport_evict_hdr_valid_o;
  evict_hdr_t cport_evict_hdr_o;
  logic       cport_evict_stage_full_o;
  data_t      cport_mem_stage_data_o;
  logic       cport_eng_snp_ready_o;
  logic       cport_eng_srsp_valid_o;
  srsp_flit_t cport_eng_srsp_o;
  logic       cport_eng_dat_ready_o;
  logic       cport_evict_dat_ready_o;

  logic       link_up;
  logic       stage_taken;
  logic       stage_free;
  tally_t     req_held_q;
  tally_t     srsp_held_q;
  tally_t     ack_held_q;
  tally_t     table_held_q;
  tally_t     evict_held_q;
  tally_t     snp_grantable_q;
  tally_t     snp_held_q;
  tally_t     dat_grantable_q;
  tally_t     dat_held_q;
  logic       eng_ready_q;
  logic       evict_ready_q;
  session_t   session_q;
  session_t   taken_session_q;
  logic       both_up_prev_q;
  logic       quiet_seen_q;
  logic       quiet_late_q;
  sum_t       req_sum;
  sum_t       srsp_sum;
  sum_t       ack_sum;

  // Reset in the first cycle only
  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  bb_home_cache_port #(.PORT(0)) u_port (.*);

  assign link_up     = l1d_home_link_up_i;
  assign stage_taken = u_port.stage_state_q == 2'd3;
  assign stage_free  = stage_taken && (evict_cport_stage_drop_i || mem_cport_stage_done_i);

  // Count the credits the cache holds in its own session
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !link_up) begin
      req_held_q  <= '0;
      srsp_held_q <= '0;
      ack_held_q  <= '0;
    end else begin
      req_held_q <= req_held_q + tally_t'(home_l1d_req_credit_o) - tally_t'(l1d_home_req_valid_i);
      srsp_held_q <= srsp_held_q + tally_t'(home_l1d_srsp_credit_o)
          - tally_t'(l1d_home_srsp_valid_i);
      ack_held_q <= ack_held_q + tally_t'(home_l1d_ack_credit_o) - tally_t'(l1d_home_ack_valid_i);
    end
  end

  // Send a flit only against a credit while the link is up
  m_req_credit :
  assume property (@(posedge clk_i) !rst_ni || !link_up || !l1d_home_req_valid_i
      || (req_held_q != '0));

  m_srsp_credit :
  assume property (@(posedge clk_i) !rst_ni || !link_up || !l1d_home_srsp_valid_i
      || (srsp_held_q != '0));

  m_ack_credit :
  assume property (@(posedge clk_i) !rst_ni || !link_up || !l1d_home_ack_valid_i
      || (ack_held_q != '0));

  // Return a header credit only for a header of this session that the unit holds
  always_ff @(posedge clk_i) begin
    if (!rst_ni || cport_reset_o || !link_up) begin
      table_held_q <= '0;
      evict_held_q <= '0;
    end else begin
      table_held_q <= table_held_q + tally_t'(cport_tbl_req_valid_o)
          - tally_t'(tbl_cport_req_credit_i);
      evict_held_q <= evict_held_q + tally_t'(cport_evict_hdr_valid_o)
          - tally_t'(evict_cport_req_credit_i);
    end
  end

  m_table_credit :
  assume property (@(posedge clk_i) !rst_ni || !tbl_cport_req_credit_i || (table_held_q != '0));

  m_evict_credit :
  assume property (@(posedge clk_i) !rst_ni || !evict_cport_req_credit_i || (evict_held_q != '0));

  // Take a full line only, and free only a taken line
  m_stage_taken :
  assume property (@(posedge clk_i) !rst_ni || !evict_cport_stage_taken_i
      || cport_evict_stage_full_o);

  m_stage_free :
  assume property (@(posedge clk_i) !rst_ni
      || !(evict_cport_stage_drop_i || mem_cport_stage_done_i)
      || (stage_taken && !(evict_cport_stage_drop_i && mem_cport_stage_done_i)));

  // Model a cache that grants one SNP and four DAT credits per session
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !link_up) begin
      snp_grantable_q <= tally_t'(SNP_CREDITS_MAX);
      snp_held_q      <= '0;
      dat_grantable_q <= tally_t'(DAT_CREDITS_MAX);
      dat_held_q      <= '0;
    end else begin
      snp_grantable_q <= snp_grantable_q - tally_t'(l1d_home_snp_credit_i)
          + tally_t'(home_l1d_snp_valid_o);
      snp_held_q <= snp_held_q + tally_t'(l1d_home_snp_credit_i) - tally_t'(home_l1d_snp_valid_o);
      dat_grantable_q <= dat_grantable_q - tally_t'(l1d_home_dat_credit_i)
          + tally_t'(home_l1d_dat_valid_o);
      dat_held_q <= dat_held_q + tally_t'(l1d_home_dat_credit_i) - tally_t'(home_l1d_dat_valid_o);
    end
  end

  m_snp_grant :
  assume property (@(posedge clk_i) !rst_ni || !l1d_home_snp_credit_i
      || (link_up && home_l1d_link_up_o && (snp_grantable_q != '0)));

  m_dat_grant :
  assume property (@(posedge clk_i) !rst_ni || !l1d_home_dat_credit_i
      || (link_up && home_l1d_link_up_o && (dat_grantable_q != '0)));

  // Push DAT flits while ready, or in the cycle after ready fell
  always_ff @(posedge clk_i) begin
    eng_ready_q   <= rst_ni && cport_eng_dat_ready_o;
    evict_ready_q <= rst_ni && cport_evict_dat_ready_o;
  end

  m_dat_push_ready :
  assume property (@(posedge clk_i) !rst_ni
      || ((!eng_cport_dat_valid_i || cport_eng_dat_ready_o || eng_ready_q)
          && (!evict_cport_dat_valid_i || cport_evict_dat_ready_o || evict_ready_q)));

  // Number the link sessions and remember the one that took the staged line
  always_ff @(posedge clk_i) begin
    both_up_prev_q <= rst_ni && cport_regs_link_up_o;
    if (!rst_ni) begin
      session_q       <= '0;
      taken_session_q <= '0;
    end else begin
      if (cport_regs_link_up_o && !both_up_prev_q && (session_q != '1)) begin
        session_q <= session_q + 1'b1;
      end
      if (evict_cport_stage_taken_i) begin
        taken_session_q <= session_q;
      end
    end
  end

  // Note whether the table has shown the port quiet since the link rose, and whether it was late
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !link_up) begin
      quiet_seen_q <= 1'b0;
      quiet_late_q <= 1'b0;
    end else begin
      if (tbl_cport_quiet_i) begin
        quiet_seen_q <= 1'b1;
      end
      if (cport_regs_link_up_o && !quiet_seen_q && !tbl_cport_quiet_i) begin
        quiet_late_q <= 1'b1;
      end
    end
  end

  // Count every REQ, SRSP and ACK credit of a session, at the cache, in flight or in the port
  assign req_sum = sum_t'(req_held_q) + sum_t'(home_l1d_req_credit_o) + sum_t'(u_port.req_pending_q)
      + sum_t'(u_port.table_valid_q) + sum_t'(u_port.evict_valid_q) + sum_t'(u_port.data_valid_q)
      + sum_t'(u_port.header_error_q) + sum_t'(table_held_q) + sum_t'(evict_held_q)
      + sum_t'($countones(
      u_port.stage_mask_q
  ));
  assign srsp_sum = sum_t'(srsp_held_q) + sum_t'(home_l1d_srsp_credit_o)
      + sum_t'(u_port.srsp_pending_q) + sum_t'(u_port.srsp_valid_q);
  assign ack_sum = sum_t'(ack_held_q) + sum_t'(home_l1d_ack_credit_o)
      + sum_t'(u_port.ack_pending_q) + sum_t'(u_port.ack_valid_q);

  f_req_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cport_regs_link_up_o || (req_sum == sum_t'(REQ_CREDITS)));

  f_srsp_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cport_regs_link_up_o || (srsp_sum == sum_t'(SRSP_CREDITS)));

  f_ack_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cport_regs_link_up_o || (ack_sum == sum_t'(ACK_CREDITS)));

  // Start every session from the whole grant
  f_session_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cport_regs_link_up_o
      || ((req_held_q == '0) && (srsp_held_q == '0) && (ack_held_q == '0)
          && (table_held_q == '0) && (evict_held_q == '0) && !home_l1d_req_credit_o
          && !home_l1d_srsp_credit_o && !home_l1d_ack_credit_o && !u_port.table_valid_q
          && !u_port.evict_valid_q && !u_port.data_valid_q && !u_port.header_error_q
          && !u_port.srsp_valid_q && !u_port.ack_valid_q
          && ((u_port.stage_state_q == 2'd0) || stage_taken)
          && (u_port.srsp_pending_q == CREDIT_W'(SRSP_CREDITS))
          && (u_port.ack_pending_q == CREDIT_W'(ACK_CREDITS))
          && (u_port.req_pending_q == (stage_taken ? CREDIT_W'(REQ_CREDITS - WRITEBACK_DATA_CREDITS)
                                       : CREDIT_W'(REQ_CREDITS)))));

  f_pending_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_port.req_pending_q <= CREDIT_W'(REQ_CREDITS))
      && (u_port.srsp_pending_q <= CREDIT_W'(SRSP_CREDITS))
      && (u_port.ack_pending_q <= CREDIT_W'(ACK_CREDITS)) && (table_held_q <= tally_t'(REQ_CREDITS))
      && (evict_held_q <= tally_t'(REQ_CREDITS)));

  f_stage_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((u_port.stage_state_q != 2'd0) || (u_port.stage_mask_q == '0))
      && ((u_port.stage_state_q < 2'd2) || (u_port.stage_mask_q == '1))
      && (cport_evict_stage_full_o == (u_port.stage_state_q == 2'd2)));

  // Match the SNP and DAT counts with the credits the cache granted
  f_snp_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (snp_held_q == tally_t'(u_port.snp_credit_count) + tally_t'(home_l1d_snp_valid_o))
      && (snp_held_q + snp_grantable_q == tally_t'(SNP_CREDITS_MAX))
      && (snp_held_q <= tally_t'(SNP_CREDITS_MAX))
      && (cport_eng_snp_ready_o == (u_port.snp_credit_count != '0)));

  f_dat_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dat_held_q == tally_t'(u_port.dat_credit_count) + tally_t'(home_l1d_dat_valid_o))
      && (dat_held_q + dat_grantable_q == tally_t'(DAT_CREDITS_MAX))
      && (dat_held_q <= tally_t'(DAT_CREDITS_MAX)));

  f_dat_fill_margin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_port.dat_fill_q[0] <= 3'(EGRESS_DEPTH)) && (u_port.dat_fill_q[1] <= 3'(EGRESS_DEPTH))
      && (!cport_eng_dat_ready_o || (u_port.dat_fill_q[0] <= 3'(EGRESS_DEPTH - 2)))
      && (!cport_evict_dat_ready_o || (u_port.dat_fill_q[1] <= 3'(EGRESS_DEPTH - 2)))
      && (!eng_ready_q || (u_port.dat_fill_q[0] <= 3'(EGRESS_DEPTH - 1)))
      && (!evict_ready_q || (u_port.dat_fill_q[1] <= 3'(EGRESS_DEPTH - 1))));

  // Return no more REQ, SRSP and ACK credits than the session's grant
  f_req_within_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_held_q <= tally_t'(REQ_CREDITS));

  f_srsp_within_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) srsp_held_q <= tally_t'(SRSP_CREDITS));

  f_ack_within_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_held_q <= tally_t'(ACK_CREDITS));

  f_credit_while_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(home_l1d_req_credit_o || home_l1d_srsp_credit_o || home_l1d_ack_credit_o)
      || cport_regs_link_up_o);

  // Return no REQ credit of a session before the table has shown the port quiet
  f_req_after_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(home_l1d_req_credit_o || u_port.req_open_q) || quiet_seen_q);

  // Send SNP and DAT flits only against a credit the cache granted
  f_snp_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !home_l1d_snp_valid_o || (snp_held_q != '0));

  f_dat_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !home_l1d_dat_valid_o || (dat_held_q != '0));

  f_dat_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!eng_cport_dat_valid_i || u_port.endpoint_down
       || (u_port.dat_fill_q[0] != 3'(EGRESS_DEPTH)))
      && (!evict_cport_dat_valid_i || u_port.endpoint_down
          || (u_port.dat_fill_q[1] != 3'(EGRESS_DEPTH))));

  // Keep the port quiet in an endpoint reset
  f_quiet_in_endpoint_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cport_reset_o
      || (!home_l1d_snp_valid_o && !home_l1d_dat_valid_o && !home_l1d_req_credit_o
          && !home_l1d_srsp_credit_o && !home_l1d_ack_credit_o && !cport_tbl_req_valid_o
          && !cport_tbl_ack_valid_o && !cport_evict_hdr_valid_o && !cport_eng_srsp_valid_o
          && !cport_regs_protocol_error_o && !cport_eng_snp_ready_o && !cport_regs_link_up_o));

  f_counts_zero_in_endpoint_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cport_reset_o
      || ((u_port.snp_credit_count == '0) && (u_port.dat_credit_count == '0)
          && (u_port.dat_fill_q == '0)));

  // Reach credits returned in a later session, and a taken line freed after a reset
  c_credit_after_reset :
  cover property (@(posedge clk_i) rst_ni && (session_q == 2'd2) && home_l1d_req_credit_o);

  c_credit_after_late_quiet :
  cover property (@(posedge clk_i) rst_ni && (session_q == 2'd2) && home_l1d_req_credit_o
      && quiet_late_q);

  c_taken_line_freed_later :
  cover property (@(posedge clk_i) rst_ni && stage_free && (taken_session_q != session_q)
      && cport_regs_link_up_o);

  c_ack_credit_after_reset :
  cover property (@(posedge clk_i) rst_ni && (session_q == 2'd2) && home_l1d_ack_credit_o
      && l1d_home_ack_valid_i);

  c_snp_and_dat_out :
  cover property (@(posedge clk_i) rst_ni && home_l1d_snp_valid_o && home_l1d_dat_valid_o
      && (session_q == 2'd2));

endmodule
