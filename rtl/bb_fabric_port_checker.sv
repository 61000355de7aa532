// Fabric port checker

// The reset feeds both the flops and every disable iff, which Verilator reports as mixed use
/* verilator lint_off SYNCASYNCNET */
module bb_fabric_port_checker
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic link_up_q,
    input logic home_fab_link_up_i,
    input logic fab_pwr_link_ready_o,

    input logic      fab_home_req_valid_o,
    // Only the framing fields of REQ flits are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input req_flit_t fab_home_req_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      home_fab_req_credit_i,
    input logic      home_fab_snp_valid_i,
    input logic      fab_home_snp_credit_o,
    input logic      fab_home_srsp_valid_o,
    input logic      home_fab_srsp_credit_i,
    input logic      home_fab_dat_valid_i,
    input logic      fab_home_dat_credit_o,
    input logic      fab_home_ack_valid_o,
    input logic      home_fab_ack_credit_i,

    input logic      mshr_fab_req_valid_i,
    input logic      fab_mshr_req_ready_o,
    input logic      fab_mshr_req_sent_o,
    input mshr_id_t  fab_mshr_req_sent_id_o,
    input logic      vb_fab_req_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input req_flit_t vb_fab_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      fab_vb_req_ready_o,
    input logic      pwr_fab_req_valid_i,
    input logic      fab_pwr_req_ready_o,
    input logic      fab_mshr_ack_ready_o,
    input logic      fab_snp_srsp_ready_o,
    input logic      fab_snp_srsp_credits_ok_o,
    input logic      snp_fab_credit_i,
    input logic      fab_snp_valid_o,
    input logic      fab_mshr_dat_valid_o,
    input logic      fab_vb_dat_valid_o,
    input logic      fab_pwr_dat_valid_o,

    input logic                req_any_grant,
    input logic                srsp_accept,
    input logic                ack_accept,
    input logic [CREDIT_W-1:0] req_credit_count,
    input logic [CREDIT_W-1:0] srsp_credit_count,
    input logic [CREDIT_W-1:0] ack_credit_count,
    input logic [$clog2(DAT_CREDITS+1)-1:0] dat_init_left_q,
    input logic [$clog2(SNP_CREDITS+1)-1:0] snp_init_left_q
);

  localparam int unsigned CREDIT_MAX = (1 << CREDIT_W) - 1;
  localparam int unsigned OUTSTANDING_W = 8;

  typedef logic [OUTSTANDING_W-1:0] tally_t;

  logic both_up;
  logic writeback_active_q;
  dword_t writeback_beat_q;
  txn_id_t writeback_txn_q;
  tally_t dat_outstanding_q;
  tally_t snp_outstanding_q;
  tally_t dat_initial_q;
  tally_t snp_initial_q;
  logic dat_flit_q;
  logic snp_return_q;
  logic both_up_q;

  assign both_up = link_up_q && home_fab_link_up_i;

  // Track a WriteBackDirty on the REQ output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback_active_q <= 1'b0;
      writeback_beat_q   <= '0;
      writeback_txn_q    <= '0;
    end else if (fab_home_req_valid_o) begin
      if (!fab_home_req_o.data_flit && (fab_home_req_o.msg == REQ_WRITEBACK_DIRTY)) begin
        writeback_active_q <= 1'b1;
        writeback_beat_q   <= '0;
        writeback_txn_q    <= fab_home_req_o.txn;
      end else if (fab_home_req_o.last) begin
        writeback_active_q <= 1'b0;
      end else begin
        writeback_beat_q <= writeback_beat_q + 1'b1;
      end
    end
  end

  // Count credits the home holds for SNP and DAT, and the initial ones returned
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_outstanding_q <= '0;
      snp_outstanding_q <= '0;
      dat_initial_q     <= '0;
      snp_initial_q     <= '0;
      dat_flit_q        <= 1'b0;
      snp_return_q      <= 1'b0;
      both_up_q         <= 1'b0;
    end else begin
      dat_outstanding_q <= dat_outstanding_q + tally_t'(fab_home_dat_credit_o)
          - tally_t'(home_fab_dat_valid_i);
      snp_outstanding_q <= snp_outstanding_q + tally_t'(fab_home_snp_credit_o)
          - tally_t'(home_fab_snp_valid_i);
      if (!home_fab_link_up_i) begin
        dat_outstanding_q <= '0;
        snp_outstanding_q <= '0;
        dat_initial_q     <= '0;
        snp_initial_q     <= '0;
      end else begin
        if (fab_home_dat_credit_o && !dat_flit_q) begin
          dat_initial_q <= dat_initial_q + 1'b1;
        end
        if (fab_home_snp_credit_o && !snp_return_q) begin
          snp_initial_q <= snp_initial_q + 1'b1;
        end
      end
      dat_flit_q   <= home_fab_dat_valid_i && link_up_q;
      snp_return_q <= snp_fab_credit_i;
      both_up_q    <= both_up;
    end
  end

  // Keep the credit counters within range
  for (genvar channel = 0; channel < 3; channel++) begin : g_counter
    logic [CREDIT_W-1:0] count;
    logic                credit;
    logic                debit;

    always_comb begin
      case (channel)
        0: begin
          count  = req_credit_count;
          credit = home_fab_req_credit_i;
          debit  = req_any_grant;
        end
        1: begin
          count  = srsp_credit_count;
          credit = home_fab_srsp_credit_i;
          debit  = srsp_accept;
        end
        default: begin
          count  = ack_credit_count;
          credit = home_fab_ack_credit_i;
          debit  = ack_accept;
        end
      endcase
    end

    a_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) debit |-> (count != '0));

    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (home_fab_link_up_i && credit && !debit) |-> (count != CREDIT_W'(CREDIT_MAX)));

    a_zero_while_home_down :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !home_fab_link_up_i |=> (count == '0));
  end

  // Check the REQ arbitration
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {fab_mshr_req_ready_o, fab_vb_req_ready_o, fab_pwr_req_ready_o}
  ));

  a_grant_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!fab_mshr_req_ready_o || mshr_fab_req_valid_i) && (!fab_vb_req_ready_o || vb_fab_req_valid_i)
      && (!fab_pwr_req_ready_o || pwr_fab_req_valid_i));

  a_writeback_header_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fab_vb_req_ready_o && !vb_fab_req_i.data_flit && (vb_fab_req_i.msg == REQ_WRITEBACK_DIRTY))
      |-> (req_credit_count >= CREDIT_W'(DWORDS + 1)));

  a_req_output_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fab_home_req_valid_o == $past(
      req_any_grant
  ));

  // Check that a WriteBackDirty is 9 flits back to back
  a_writeback_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_active_q |-> fab_home_req_valid_o && fab_home_req_o.data_flit
      && (fab_home_req_o.msg == REQ_WRITEBACK_DIRTY) && (fab_home_req_o.txn == writeback_txn_q)
      && (fab_home_req_o.beat == writeback_beat_q)
      && (fab_home_req_o.last == (writeback_beat_q == dword_t'(DWORDS - 1))));

  a_data_flit_in_writeback :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fab_home_req_valid_o && fab_home_req_o.data_flit) |-> writeback_active_q);

  // Check that the MSHRs see exactly their own REQ flits leave
  a_req_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fab_mshr_req_sent_o == $past(
      fab_mshr_req_ready_o
  ));

  a_req_sent_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_mshr_req_sent_o |-> fab_home_req_valid_o
      && (fab_mshr_req_sent_id_o == fab_home_req_o.txn[MSHR_ID_W-1:0]));

  // Check SRSP and ACK
  a_srsp_credits_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_snp_srsp_credits_ok_o == (srsp_credit_count >= CREDIT_W'(SRSP_MIN_CREDITS)));

  a_srsp_output_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fab_home_srsp_valid_o == $past(
      srsp_accept
  ));

  a_ack_output_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fab_home_ack_valid_o == $past(
      ack_accept
  ));

  a_ready_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fab_snp_srsp_ready_o == (srsp_credit_count != '0))
      && (fab_mshr_ack_ready_o == (ack_credit_count != '0)));

  // Check that DAT goes to one unit at most
  a_dat_route :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {fab_mshr_dat_valid_o, fab_vb_dat_valid_o, fab_pwr_dat_valid_o}
  ));

  // Check the credit returns
  a_dat_credit_per_flit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (home_fab_dat_valid_i && link_up_q && home_fab_link_up_i) |=> fab_home_dat_credit_o);

  a_snp_credit_per_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (snp_fab_credit_i && both_up) |=> fab_home_snp_credit_o);

  a_dat_initial_at_most :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dat_initial_q <= tally_t'(DAT_CREDITS));

  a_snp_initial_at_most :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_initial_q <= tally_t'(SNP_CREDITS));

  a_dat_initial_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (both_up_q && home_fab_link_up_i && !dat_flit_q && (dat_initial_q < tally_t'(DAT_CREDITS)))
      |-> fab_home_dat_credit_o);

  a_snp_initial_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (both_up_q && home_fab_link_up_i && !snp_return_q
      && (snp_initial_q < tally_t'(SNP_CREDITS))) |-> fab_home_snp_credit_o);

  a_no_credit_while_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !both_up_q |-> !fab_home_dat_credit_o && !fab_home_snp_credit_o);

  a_dat_outstanding_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dat_outstanding_q <= tally_t'(DAT_CREDITS));

  a_snp_outstanding_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snp_outstanding_q <= tally_t'(SNP_CREDITS));

  // Check that the home sends SNP and DAT only against a credit
  a_home_dat_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_fab_dat_valid_i |-> (dat_outstanding_q + tally_t'(fab_home_dat_credit_o)) != '0);

  a_home_snp_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_fab_snp_valid_i |-> (snp_outstanding_q + tally_t'(fab_home_snp_credit_o)) != '0);

  // Count snoops taken but not answered, and quiet DAT cycles
  tally_t snp_pending_q;
  logic [2:0] dat_quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_pending_q <= '0;
      dat_quiet_q   <= '0;
    end else begin
      snp_pending_q <= snp_pending_q + tally_t'(fab_snp_valid_o) - tally_t'(snp_fab_credit_i);
      if (!both_up || (home_fab_dat_valid_i && link_up_q)) begin
        dat_quiet_q <= '0;
      end else if (dat_quiet_q != '1) begin
        dat_quiet_q <= dat_quiet_q + 1'b1;
      end
    end
  end

  // Check that exactly the initial credits are out after link-up
  a_dat_credits_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) home_fab_link_up_i |->
      (dat_outstanding_q + tally_t'(fab_home_dat_credit_o) + tally_t'(dat_init_left_q))
      == tally_t'(DAT_CREDITS));

  a_snp_credits_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) home_fab_link_up_i |->
      (snp_outstanding_q + tally_t'(fab_home_snp_credit_o) + snp_pending_q
      + tally_t'(snp_init_left_q)) == tally_t'(SNP_CREDITS));

  a_dat_initial_given :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dat_quiet_q >= 3'd5) |-> (dat_outstanding_q == tally_t'(DAT_CREDITS)));

  // Check the link levels
  a_link_up_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 link_up_q);

  a_link_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fab_pwr_link_ready_o == $past(both_up));

  // Check that nothing passes in before the own link is up
  a_no_inbound_before_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !link_up_q |-> !fab_snp_valid_o && !fab_mshr_dat_valid_o && !fab_vb_dat_valid_o
      && !fab_pwr_dat_valid_o);

endmodule

bind bb_fabric_port bb_fabric_port_checker u_fabric_port_checker (.*);
