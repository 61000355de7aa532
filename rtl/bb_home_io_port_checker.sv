// Home I/O port checker

// The reset feeds both the flops and every disable iff, which Verilator reports as mixed use
/* verilator lint_off SYNCASYNCNET */
module bb_home_io_port_checker
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         io_home_link_up_i,
    input logic         home_io_link_up_o,
    input logic         io_home_req_valid_i,
    input logic         home_io_req_credit_o,
    input logic         home_io_rsp_valid_o,
    input io_rsp_flit_t home_io_rsp_o,
    input logic         io_home_rsp_credit_i,
    input logic         tbl_io_quiet_i,
    input logic         io_reset_o,
    input logic         io_regs_protocol_error_o,
    input logic         io_tbl_req_valid_o,
    input logic         tbl_io_req_credit_i,
    input logic         io_stage_valid_o,
    input logic         eng_io_stage_free_i,
    input logic         eng_io_rsp_valid_i,
    input io_rsp_flit_t eng_io_rsp_i,
    input logic         io_eng_rsp_ready_o,

    input logic                              home_link_q,
    input logic                              endpoint_reset_q,
    input logic                              both_up_q,
    input logic                              both_up_d,
    input logic                              endpoint_down,
    input logic                              table_valid_q,
    input logic                              data_valid_q,
    input logic                              header_error_q,
    input logic                              data_accept,
    input logic                              stage_empty,
    input logic                              stage_filling,
    input logic                              stage_full,
    input logic [                DWORDS-1:0] stage_mask_q,
    input logic [              CREDIT_W-1:0] req_pending_q,
    input logic                              req_open,
    input logic [              CREDIT_W-1:0] rsp_credit_count,
    input logic                              rsp_send,
    input logic [$clog2(EGRESS_DEPTH+1)-1:0] rsp_fill_q
);

  localparam int unsigned TALLY_W = 8;

  typedef logic [TALLY_W-1:0] tally_t;

  tally_t req_out_q;
  tally_t table_held_q;
  tally_t req_sum;
  logic   quiet_seen_q;

  // Count credits held by the agent and headers held by the table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_out_q    <= '0;
      table_held_q <= '0;
    end else if (endpoint_down) begin
      req_out_q    <= '0;
      table_held_q <= '0;
    end else begin
      req_out_q <= req_out_q + tally_t'(home_io_req_credit_o) - tally_t'(io_home_req_valid_i);
      table_held_q <= table_held_q + tally_t'(table_valid_q) - tally_t'(tbl_io_req_credit_i);
    end
  end

  assign req_sum = req_out_q + tally_t'(home_io_req_credit_o) + tally_t'(req_pending_q)
      + tally_t'(table_valid_q) + tally_t'(data_valid_q) + tally_t'(header_error_q) + table_held_q
      + tally_t'($countones(
      stage_mask_q
  ));

  // Note whether the table has shown the port quiet since the agent's link rose
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_seen_q <= 1'b0;
    end else if (!io_home_link_up_i) begin
      quiet_seen_q <= 1'b0;
    end else if (tbl_io_quiet_i) begin
      quiet_seen_q <= 1'b1;
    end
  end

  // Check that every granted credit is accounted for within a link session
  a_req_credits_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      both_up_q |-> (req_sum == tally_t'(IOREQ_CREDITS)));

  a_req_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      io_home_req_valid_i |-> (req_out_q != '0));

  a_pending_within_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_pending_q <= CREDIT_W'(IOREQ_CREDITS));

  a_no_credit_before_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) home_io_req_credit_o |-> both_up_q);

  a_req_credit_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (both_up_d && req_open && (req_pending_q != '0)) |=> home_io_req_credit_o);

  // Check no IOREQ credit of a new session returns before the table's entries of the port are gone
  a_req_credit_after_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) home_io_req_credit_o |-> $past(
      quiet_seen_q || tbl_io_quiet_i
  ));

  // Check IORSP is sent only against a credit
  a_rsp_send_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_send |-> (rsp_credit_count != '0));

  a_rsp_output_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) home_io_rsp_valid_o == $past(rsp_send));

  a_rsp_count_zero_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      endpoint_reset_q |-> (rsp_credit_count == '0) && (rsp_fill_q == '0));

  // Check the IORSP queue
  a_rsp_fill_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_fill_q <= ($bits(
      rsp_fill_q
  ))'(EGRESS_DEPTH));

  a_rsp_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (eng_io_rsp_valid_i && !endpoint_down) |-> (rsp_fill_q < ($bits(
      rsp_fill_q
  ))'(EGRESS_DEPTH)));

  // A sender may act on the ready of the cycle before, which the two-entry margin allows
  a_rsp_push_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ##1 (eng_io_rsp_valid_i && !endpoint_down) |-> io_eng_rsp_ready_o || $past(
      io_eng_rsp_ready_o
  ));

  a_rsp_ready_two_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ##1 io_eng_rsp_ready_o == (rsp_fill_q <= ($bits(
      rsp_fill_q
  ))'(EGRESS_DEPTH - 2)));

  a_rsp_bypass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (eng_io_rsp_valid_i && (rsp_fill_q == '0) && (rsp_credit_count != '0) && io_home_link_up_i)
      |=> home_io_rsp_valid_o && (home_io_rsp_o == $past(
      eng_io_rsp_i
  )));

  // Check nothing leaves the port in an endpoint reset
  a_quiet_in_endpoint_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      endpoint_reset_q |-> !home_io_rsp_valid_o && !home_io_req_credit_o && !io_tbl_req_valid_o
      && !io_regs_protocol_error_o && !io_stage_valid_o);

  // Check from the second clock edge of a reset, because a reset held from time zero gives the
  // simulator no edge, and the flops take their reset values only at the first clock edge.
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
      !rst_ni |=> rst_ni || (!home_io_link_up_o && !home_io_rsp_valid_o && !home_io_req_credit_o
      && !io_tbl_req_valid_o && !io_regs_protocol_error_o && !io_stage_valid_o
      && !io_eng_rsp_ready_o && io_reset_o));

  // Check the link levels
  a_both_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      both_up_q == (home_link_q && !endpoint_reset_q));

  a_link_stays_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) home_io_link_up_o |=> home_io_link_up_o);

  a_endpoint_reset_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 io_reset_o == $past(
      !io_home_link_up_i
  ));

  a_agent_credit_after_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      io_home_rsp_credit_i |-> home_io_link_up_o);

  // Check the staging buffer
  a_stage_valid_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) io_stage_valid_o == stage_full);

  a_stage_mask_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_empty |-> (stage_mask_q == '0));

  a_stage_mask_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_filling |-> (stage_mask_q != '1));

  a_stage_mask_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_full |-> (stage_mask_q == '1));

  a_stage_write_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_accept |-> stage_filling);

  a_stage_empty_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) endpoint_reset_q |-> stage_empty);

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
      stage_full |=> stage_full || (stage_empty && $past(
      eng_io_stage_free_i || endpoint_down
  )));

  // A free can follow an endpoint reset that already emptied the line, never a partial line
  a_stage_free_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_io_stage_free_i |-> !stage_filling);

  a_protocol_error_pulse_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) io_regs_protocol_error_o |-> $past(
      header_error_q || (data_valid_q && !data_accept)
  ));

endmodule

bind bb_home_io_port bb_home_io_port_checker u_io_port_checker (
    .*,
    .stage_empty  (stage_state_q == STAGE_EMPTY),
    .stage_filling(stage_state_q == STAGE_FILLING),
    .stage_full   (stage_state_q == STAGE_FULL)
);
