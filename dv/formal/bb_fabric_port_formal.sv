// Fabric port formal harness

module bb_fabric_port_formal
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
#(
    parameter bit LINK_DROPS = 1'b1
) (
    input logic clk_i,

    input logic      home_fab_link_up_i,
    input logic      home_fab_req_credit_i,
    input logic      home_fab_snp_valid_i,
    input snp_flit_t home_fab_snp_i,
    input logic      home_fab_srsp_credit_i,
    input logic      home_fab_dat_valid_i,
    input dat_flit_t home_fab_dat_i,
    input logic      home_fab_ack_credit_i,

    input logic       mshr_fab_req_valid_i,
    input req_flit_t  mshr_fab_req_i,
    input logic       vb_fab_req_valid_i,
    input req_flit_t  vb_fab_req_i,
    input logic       pwr_fab_req_valid_i,
    input req_flit_t  pwr_fab_req_i,
    input logic       mshr_fab_ack_valid_i,
    input ack_flit_t  mshr_fab_ack_i,
    input logic       snp_fab_credit_i,
    input logic       snp_fab_srsp_valid_i,
    input srsp_flit_t snp_fab_srsp_i,

    input logic [CREDIT_W-1:0] req_budget_i,
    input logic [CREDIT_W-1:0] srsp_budget_i,
    input logic [CREDIT_W-1:0] ack_budget_i
);

  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [3:0] flit_count_t;

  logic                 init_q = 1'b1;
  logic                 rst_ni;

  logic                 fab_home_link_up_o;
  logic                 fab_home_req_valid_o;
  req_flit_t            fab_home_req_o;
  logic                 fab_home_snp_credit_o;
  logic                 fab_home_srsp_valid_o;
  srsp_flit_t           fab_home_srsp_o;
  logic                 fab_home_dat_credit_o;
  logic                 fab_home_ack_valid_o;
  ack_flit_t            fab_home_ack_o;
  logic                 fab_mshr_req_ready_o;
  logic                 fab_mshr_req_sent_o;
  mshr_id_t             fab_mshr_req_sent_id_o;
  logic                 fab_vb_req_ready_o;
  logic                 fab_pwr_req_ready_o;
  logic                 fab_mshr_ack_ready_o;
  logic                 fab_mshr_dat_valid_o;
  logic                 fab_vb_dat_valid_o;
  logic                 fab_pwr_dat_valid_o;
  dat_flit_t            fab_unit_dat_o;
  logic                 fab_snp_valid_o;
  snp_flit_t            fab_snp_o;
  logic                 fab_snp_srsp_ready_o;
  logic                 fab_snp_srsp_credits_ok_o;
  logic                 fab_pwr_link_ready_o;
  logic                 fab_pwr_busy_o;
  errors_t              fab_pwr_errors_o;

  logic                 home_up_q;
  logic                 home_up_2q;
  logic                 both_up;
  logic                 both_up_q;
  credit_t              req_pool_q;
  credit_t              srsp_pool_q;
  credit_t              ack_pool_q;
  logic                 req_debit;
  logic                 srsp_debit;
  logic                 ack_debit;
  logic [2:0]           dat_held_q;
  logic [1:0]           snp_held_q;
  logic [1:0]           snp_pending_q;
  logic                 dat_flit;
  logic                 dat_flit_q;
  logic                 snp_return_q;
  logic [2:0]           dat_quiet_q;
  flit_count_t          vb_phase_q;
  txn_id_t              vb_txn_q;
  flit_count_t          out_phase_q;
  txn_id_t              out_txn_q;
  logic                 vb_header;
  logic                 out_header;

  // Reset in the first cycle only
  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  bb_fabric_port u_fabric_port (.*);

  assign both_up    = fab_home_link_up_o && home_fab_link_up_i;
  assign req_debit  = fab_mshr_req_ready_o || fab_vb_req_ready_o || fab_pwr_req_ready_o;
  assign srsp_debit = snp_fab_srsp_valid_i && fab_snp_srsp_ready_o;
  assign ack_debit  = mshr_fab_ack_valid_i && fab_mshr_ack_ready_o;
  assign dat_flit   = home_fab_dat_valid_i && fab_home_link_up_o;

  // Hold the home budgets, within the agreed minimums
  m_budgets :
  assume property (@(posedge clk_i)
      (req_budget_i >= credit_t'(DWORDS + 1)) && (srsp_budget_i >= credit_t'(SRSP_MIN_CREDITS))
      && (ack_budget_i != '0));

  m_budgets_stable :
  assume property (@(posedge clk_i)
      !rst_ni || ((req_budget_i == $past(req_budget_i)) && (srsp_budget_i == $past(srsp_budget_i))
      && (ack_budget_i == $past(ack_budget_i))));

  // Keep a home link drop at least two cycles long, and only with no snoop pending
  always_ff @(posedge clk_i) begin
    home_up_q  <= rst_ni && home_fab_link_up_i;
    home_up_2q <= home_up_q;
  end

  if (LINK_DROPS) begin : g_drops
    m_drop_length :
    assume property (@(posedge clk_i)
        !rst_ni || !home_fab_link_up_i || home_up_q || !home_up_2q);

    m_drop_quiet :
    assume property (@(posedge clk_i)
        !rst_ni || home_fab_link_up_i || !home_up_q || (snp_pending_q == '0));
  end else begin : g_no_drops
    m_stays_up :
    assume property (@(posedge clk_i) !rst_ni || home_fab_link_up_i || !home_up_q);
  end

  // Model the home, which sends and grants only against credits
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !home_fab_link_up_i) begin
      req_pool_q  <= req_budget_i;
      srsp_pool_q <= srsp_budget_i;
      ack_pool_q  <= ack_budget_i;
      dat_held_q  <= '0;
      snp_held_q  <= '0;
    end else begin
      req_pool_q  <= req_pool_q - credit_t'(home_fab_req_credit_i) + credit_t'(fab_home_req_valid_o);
      srsp_pool_q <= srsp_pool_q - credit_t'(home_fab_srsp_credit_i)
          + credit_t'(fab_home_srsp_valid_o);
      ack_pool_q  <= ack_pool_q - credit_t'(home_fab_ack_credit_i) + credit_t'(fab_home_ack_valid_o);
      dat_held_q  <= dat_held_q + 3'(fab_home_dat_credit_o) - 3'(home_fab_dat_valid_i);
      snp_held_q  <= snp_held_q + 2'(fab_home_snp_credit_o) - 2'(home_fab_snp_valid_i);
    end
  end

  m_req_credit :
  assume property (@(posedge clk_i)
      !home_fab_req_credit_i || (home_fab_link_up_i && (req_pool_q != '0)));

  m_srsp_credit :
  assume property (@(posedge clk_i)
      !home_fab_srsp_credit_i || (home_fab_link_up_i && (srsp_pool_q != '0)));

  m_ack_credit :
  assume property (@(posedge clk_i)
      !home_fab_ack_credit_i || (home_fab_link_up_i && (ack_pool_q != '0)));

  m_dat_flit :
  assume property (@(posedge clk_i) !home_fab_dat_valid_i
      || (home_fab_link_up_i && ((3'(dat_held_q) + 3'(fab_home_dat_credit_o)) != '0)));

  m_snp_flit :
  assume property (@(posedge clk_i) !home_fab_snp_valid_i
      || (home_fab_link_up_i && ((2'(snp_held_q) + 2'(fab_home_snp_credit_o)) != '0)));

  // Return the SNP credit once per snoop taken
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      snp_pending_q <= '0;
    end else begin
      snp_pending_q <= snp_pending_q + 2'(fab_snp_valid_o) - 2'(snp_fab_credit_i);
    end
  end

  m_snp_return :
  assume property (@(posedge clk_i) !snp_fab_credit_i || (snp_pending_q != '0));

  // Send only REQ flits of the expected shapes
  assign vb_header = vb_fab_req_valid_i && fab_vb_req_ready_o && (vb_phase_q == '0)
      && (vb_fab_req_i.msg == REQ_WRITEBACK_DIRTY);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vb_phase_q <= '0;
    end else if (vb_fab_req_valid_i && fab_vb_req_ready_o) begin
      if (vb_header) begin
        vb_phase_q <= flit_count_t'(1);
        vb_txn_q   <= vb_fab_req_i.txn;
      end else if (vb_phase_q == flit_count_t'(DWORDS)) begin
        vb_phase_q <= '0;
      end else if (vb_phase_q != '0) begin
        vb_phase_q <= vb_phase_q + 1'b1;
      end
    end
  end

  m_vb_shape :
  assume property (@(posedge clk_i) !vb_fab_req_valid_i || ((vb_phase_q == '0)
      ? (!vb_fab_req_i.data_flit && ((vb_fab_req_i.msg == REQ_WRITEBACK_DIRTY)
         ? !vb_fab_req_i.last : ((vb_fab_req_i.msg == REQ_EVICT_CLEAN) && vb_fab_req_i.last)))
      : (vb_fab_req_i.data_flit && (vb_fab_req_i.msg == REQ_WRITEBACK_DIRTY)
         && (vb_fab_req_i.txn == vb_txn_q) && (4'(vb_fab_req_i.beat) == vb_phase_q - 1'b1)
         && (vb_fab_req_i.last == (vb_phase_q == flit_count_t'(DWORDS))))));

  m_vb_keeps_sending :
  assume property (@(posedge clk_i) (vb_phase_q == '0) || vb_fab_req_valid_i);

  m_other_shapes :
  assume property (@(posedge clk_i)
      !mshr_fab_req_i.data_flit && (mshr_fab_req_i.msg != REQ_WRITEBACK_DIRTY)
      && !pwr_fab_req_i.data_flit && (pwr_fab_req_i.msg != REQ_WRITEBACK_DIRTY));

  // Follow a WriteBackDirty at the output
  assign out_header = fab_home_req_valid_o && !fab_home_req_o.data_flit
      && (fab_home_req_o.msg == REQ_WRITEBACK_DIRTY);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_phase_q <= '0;
    end else if (out_header) begin
      out_phase_q <= flit_count_t'(1);
      out_txn_q   <= fab_home_req_o.txn;
    end else if (out_phase_q == flit_count_t'(DWORDS)) begin
      out_phase_q <= '0;
    end else if (out_phase_q != '0) begin
      out_phase_q <= out_phase_q + 1'b1;
    end
  end

  // Track the DAT and SNP credit returns
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dat_flit_q   <= 1'b0;
      snp_return_q <= 1'b0;
      both_up_q    <= 1'b0;
      dat_quiet_q  <= '0;
    end else begin
      dat_flit_q   <= dat_flit && both_up;
      snp_return_q <= snp_fab_credit_i && both_up;
      both_up_q    <= both_up;
      if (!both_up || dat_flit) begin
        dat_quiet_q <= '0;
      end else if (dat_quiet_q != '1) begin
        dat_quiet_q <= dat_quiet_q + 1'b1;
      end
    end
  end

  // Credits never underflow or overflow
  f_req_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !req_debit || (u_fabric_port.req_credit_count != '0));

  f_srsp_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !srsp_debit || (u_fabric_port.srsp_credit_count != '0));

  f_ack_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ack_debit || (u_fabric_port.ack_credit_count != '0));

  f_req_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !home_fab_link_up_i
      || ((6'(u_fabric_port.req_credit_count) + 6'(req_pool_q) + 6'(fab_home_req_valid_o))
          == 6'(req_budget_i)));

  f_srsp_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !home_fab_link_up_i
      || ((6'(u_fabric_port.srsp_credit_count) + 6'(srsp_pool_q) + 6'(fab_home_srsp_valid_o))
          == 6'(srsp_budget_i)));

  f_ack_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !home_fab_link_up_i
      || ((6'(u_fabric_port.ack_credit_count) + 6'(ack_pool_q) + 6'(fab_home_ack_valid_o))
          == 6'(ack_budget_i)));

  f_zero_while_home_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) home_up_q || !$past(rst_ni)
      || ((u_fabric_port.req_credit_count == '0) && (u_fabric_port.srsp_credit_count == '0)
          && (u_fabric_port.ack_credit_count == '0)));

  // One DAT credit per DAT flit, one SNP credit per snoop returned
  f_dat_credit_per_flit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dat_flit_q || fab_home_dat_credit_o);

  f_snp_credit_per_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !snp_return_q || fab_home_snp_credit_o);

  // Exactly 1 SNP and 4 DAT initial credits after link-up
  f_dat_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !home_fab_link_up_i
      || ((4'(dat_held_q) + 4'(fab_home_dat_credit_o) + 4'(u_fabric_port.dat_init_left_q))
          == 4'(DAT_CREDITS)));

  f_snp_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !home_fab_link_up_i
      || ((3'(snp_held_q) + 3'(fab_home_snp_credit_o) + 3'(snp_pending_q)
           + 3'(u_fabric_port.snp_init_left_q)) == 3'(SNP_CREDITS)));

  f_dat_all_given :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dat_quiet_q < 3'd5) || (dat_held_q == 3'(DAT_CREDITS)));

  f_no_credit_while_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      both_up_q || (!fab_home_dat_credit_o && !fab_home_snp_credit_o));

  // Name the MSHR request on the REQ output, and only that one
  f_req_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fab_mshr_req_sent_o == $past(fab_mshr_req_ready_o))
      && (!fab_mshr_req_sent_o || (fab_home_req_valid_o
          && (fab_mshr_req_sent_id_o == fab_home_req_o.txn[MSHR_ID_W-1:0]))));

  // Reach a whole WriteBackDirty, and all initial credits again after a link drop
  c_writeback :
  cover property (@(posedge clk_i) rst_ni && (out_phase_q == flit_count_t'(DWORDS)));

  if (LINK_DROPS) begin : g_relink
    logic dropped_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        dropped_q <= 1'b0;
      end else if (home_up_q && !home_fab_link_up_i) begin
        dropped_q <= 1'b1;
      end
    end

    c_relink :
    cover property (@(posedge clk_i) rst_ni && dropped_q && (dat_held_q == 3'(DAT_CREDITS))
        && (snp_held_q == 2'(SNP_CREDITS)) && (req_pool_q == '0));
  end

  // A WriteBackDirty is 9 flits back to back
  if (!LINK_DROPS) begin : g_writeback
    f_writeback_header_credits :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !vb_header
        || (u_fabric_port.req_credit_count >= credit_t'(DWORDS + 1)));

    f_writeback_whole :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (out_phase_q == '0)
        || (fab_home_req_valid_o && fab_home_req_o.data_flit
            && (fab_home_req_o.msg == REQ_WRITEBACK_DIRTY) && (fab_home_req_o.txn == out_txn_q)
            && (4'(fab_home_req_o.beat) == out_phase_q - 1'b1)
            && (fab_home_req_o.last == (out_phase_q == flit_count_t'(DWORDS)))));

    f_data_flit_in_writeback :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(fab_home_req_valid_o && fab_home_req_o.data_flit) || (out_phase_q != '0));
  end

endmodule
