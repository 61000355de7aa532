// Fabric port

module bb_fabric_port
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Link state
    output logic fab_home_link_up_o,
    input  logic home_fab_link_up_i,

    // REQ to the home
    output logic      fab_home_req_valid_o,
    output req_flit_t fab_home_req_o,
    input  logic      home_fab_req_credit_i,

    // SNP from the home
    input  logic      home_fab_snp_valid_i,
    input  snp_flit_t home_fab_snp_i,
    output logic      fab_home_snp_credit_o,

    // SRSP to the home
    output logic       fab_home_srsp_valid_o,
    output srsp_flit_t fab_home_srsp_o,
    input  logic       home_fab_srsp_credit_i,

    // DAT from the home
    input  logic      home_fab_dat_valid_i,
    input  dat_flit_t home_fab_dat_i,
    output logic      fab_home_dat_credit_o,

    // ACK to the home
    output logic      fab_home_ack_valid_o,
    output ack_flit_t fab_home_ack_o,
    input  logic      home_fab_ack_credit_i,

    // REQ sources
    input  logic      mshr_fab_req_valid_i,
    input  req_flit_t mshr_fab_req_i,
    output logic      fab_mshr_req_ready_o,
    output logic      fab_mshr_req_sent_o,
    output mshr_id_t  fab_mshr_req_sent_id_o,
    input  logic      vb_fab_req_valid_i,
    input  req_flit_t vb_fab_req_i,
    output logic      fab_vb_req_ready_o,
    input  logic      pwr_fab_req_valid_i,
    input  req_flit_t pwr_fab_req_i,
    output logic      fab_pwr_req_ready_o,

    // ACK source
    input  logic      mshr_fab_ack_valid_i,
    input  ack_flit_t mshr_fab_ack_i,
    output logic      fab_mshr_ack_ready_o,

    // DAT to the units
    output logic      fab_mshr_dat_valid_o,
    output logic      fab_vb_dat_valid_o,
    output logic      fab_pwr_dat_valid_o,
    output dat_flit_t fab_unit_dat_o,

    // Snoop controller
    output logic       fab_snp_valid_o,
    output snp_flit_t  fab_snp_o,
    input  logic       snp_fab_credit_i,
    input  logic       snp_fab_srsp_valid_i,
    input  srsp_flit_t snp_fab_srsp_i,
    output logic       fab_snp_srsp_ready_o,
    output logic       fab_snp_srsp_credits_ok_o,

    // Power controller
    output logic    fab_pwr_link_ready_o,
    output logic    fab_pwr_busy_o,
    output errors_t fab_pwr_errors_o
);

  localparam int unsigned WRITEBACK_FLITS = DWORDS + 1;
  localparam int unsigned SNP_INIT_W = $clog2(SNP_CREDITS + 1);
  localparam int unsigned DAT_INIT_W = $clog2(DAT_CREDITS + 1);
  localparam logic [TXN_ID_W-1:0] TXN_MSHR_END = TXN_ID_W'(MSHRS);
  localparam logic [TXN_ID_W-1:0] TXN_VB_END = TXN_VB_BASE + TXN_ID_W'(VB_ENTRIES);

  typedef logic [CREDIT_W-1:0] credit_t;

  // Name the REQ sources
  typedef enum logic [1:0] {
    REQ_SRC_MSHR = 2'd0,
    REQ_SRC_VB   = 2'd1,
    REQ_SRC_PWR  = 2'd2
  } req_src_e;

  localparam int unsigned REQ_SOURCES = 3;

  typedef logic [REQ_SOURCES-1:0] req_mask_t;

  logic                        link_up_q;
  logic                        link_ready_q;
  logic                        both_up;

  credit_t                     req_credit_count;
  credit_t                     srsp_credit_count;
  credit_t                     ack_credit_count;

  req_mask_t                   req_eligible;
  req_mask_t                   req_grant;
  logic                        req_any_grant;
  req_src_e                    req_last_q;
  req_src_e                    req_grant_src;
  logic                        vb_writeback_start;
  logic                        vb_lock_q;
  logic                        vb_accept;
  logic                        req_valid_q;
  logic                        req_mshr_q;
  req_flit_t                   req_flit_q;
  req_flit_t                   req_flit_d;

  logic                        srsp_accept;
  logic                        srsp_valid_q;
  srsp_flit_t                  srsp_flit_q;
  logic                        ack_accept;
  logic                        ack_valid_q;
  ack_flit_t                   ack_flit_q;

  logic                        dat_valid;
  logic                        dat_to_mshr;
  logic                        dat_to_vb;
  logic                        dat_to_pwr;
  logic                        dat_unexpected;
  logic                        snp_valid;

  logic       [SNP_INIT_W-1:0] snp_init_left_q;
  logic       [SNP_INIT_W-1:0] snp_init_left_d;
  logic                        snp_init_en;
  logic                        snp_credit_q;
  logic                        snp_credit_d;
  logic       [DAT_INIT_W-1:0] dat_init_left_q;
  logic       [DAT_INIT_W-1:0] dat_init_left_d;
  logic                        dat_init_en;
  logic                        dat_credit_q;
  logic                        dat_credit_d;
  errors_t                     errors_q;
  errors_t                     errors_d;

  // Raise the own link level after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q    <= 1'b0;
      link_ready_q <= 1'b0;
    end else begin
      link_up_q    <= 1'b1;
      link_ready_q <= both_up;
    end
  end

  assign both_up = link_up_q && home_fab_link_up_i;

  assign fab_home_link_up_o = link_up_q;
  assign fab_pwr_link_ready_o = link_ready_q;

  // Count the credits granted by the home
  bb_credit_counter #(
      .WIDTH(CREDIT_W)
  ) u_req_credits (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (!home_fab_link_up_i),
      .credit_i(home_fab_req_credit_i),
      .debit_i (req_any_grant),
      .count_o (req_credit_count)
  );

  bb_credit_counter #(
      .WIDTH(CREDIT_W)
  ) u_srsp_credits (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (!home_fab_link_up_i),
      .credit_i(home_fab_srsp_credit_i),
      .debit_i (srsp_accept),
      .count_o (srsp_credit_count)
  );

  bb_credit_counter #(
      .WIDTH(CREDIT_W)
  ) u_ack_credits (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (!home_fab_link_up_i),
      .credit_i(home_fab_ack_credit_i),
      .debit_i (ack_accept),
      .count_o (ack_credit_count)
  );

  // Qualify REQ sources by credits
  // A WriteBackDirty header waits for credits to cover all its flits, so its data flits never stall.
  assign vb_writeback_start = (vb_fab_req_i.msg == REQ_WRITEBACK_DIRTY) && !vb_fab_req_i.data_flit;

  always_comb begin
    req_eligible = '0;
    req_eligible[REQ_SRC_MSHR] = mshr_fab_req_valid_i && (req_credit_count != '0);
    req_eligible[REQ_SRC_PWR] = pwr_fab_req_valid_i && (req_credit_count != '0);
    if (vb_writeback_start && !vb_lock_q) begin
      req_eligible[REQ_SRC_VB] = vb_fab_req_valid_i
          && (req_credit_count >= credit_t'(WRITEBACK_FLITS));
    end else begin
      req_eligible[REQ_SRC_VB] = vb_fab_req_valid_i && (req_credit_count != '0);
    end
  end

  // Grant round robin, starting after the last grant
  always_comb begin
    req_grant = '0;
    if (vb_lock_q) begin
      req_grant[REQ_SRC_VB] = req_eligible[REQ_SRC_VB];
    end else begin
      case (req_last_q)
        REQ_SRC_MSHR: begin
          if (req_eligible[REQ_SRC_VB]) req_grant[REQ_SRC_VB] = 1'b1;
          else if (req_eligible[REQ_SRC_PWR]) req_grant[REQ_SRC_PWR] = 1'b1;
          else if (req_eligible[REQ_SRC_MSHR]) req_grant[REQ_SRC_MSHR] = 1'b1;
        end
        REQ_SRC_VB: begin
          if (req_eligible[REQ_SRC_PWR]) req_grant[REQ_SRC_PWR] = 1'b1;
          else if (req_eligible[REQ_SRC_MSHR]) req_grant[REQ_SRC_MSHR] = 1'b1;
          else if (req_eligible[REQ_SRC_VB]) req_grant[REQ_SRC_VB] = 1'b1;
        end
        default: begin
          if (req_eligible[REQ_SRC_MSHR]) req_grant[REQ_SRC_MSHR] = 1'b1;
          else if (req_eligible[REQ_SRC_VB]) req_grant[REQ_SRC_VB] = 1'b1;
          else if (req_eligible[REQ_SRC_PWR]) req_grant[REQ_SRC_PWR] = 1'b1;
        end
      endcase
    end
  end

  assign req_any_grant = |req_grant;
  assign vb_accept = req_grant[REQ_SRC_VB];

  assign fab_mshr_req_ready_o = req_grant[REQ_SRC_MSHR];
  assign fab_vb_req_ready_o = req_grant[REQ_SRC_VB];
  assign fab_pwr_req_ready_o = req_grant[REQ_SRC_PWR];

  // Select the granted flit
  always_comb begin
    req_grant_src = REQ_SRC_MSHR;
    req_flit_d = mshr_fab_req_i;
    if (req_grant[REQ_SRC_VB]) begin
      req_grant_src = REQ_SRC_VB;
      req_flit_d = vb_fab_req_i;
    end else if (req_grant[REQ_SRC_PWR]) begin
      req_grant_src = REQ_SRC_PWR;
      req_flit_d = pwr_fab_req_i;
    end
  end

  // Keep the last grant and the WriteBackDirty lock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_last_q <= REQ_SRC_PWR;
      vb_lock_q  <= 1'b0;
    end else begin
      if (req_any_grant) begin
        req_last_q <= req_grant_src;
      end
      if (vb_accept) begin
        vb_lock_q <= !vb_fab_req_i.last;
      end
    end
  end

  // Register the outgoing flits
  assign srsp_accept = snp_fab_srsp_valid_i && (srsp_credit_count != '0);
  assign ack_accept = mshr_fab_ack_valid_i && (ack_credit_count != '0);

  assign fab_snp_srsp_ready_o = srsp_credit_count != '0;
  assign fab_mshr_ack_ready_o = ack_credit_count != '0;
  assign fab_snp_srsp_credits_ok_o = srsp_credit_count >= credit_t'(SRSP_MIN_CREDITS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      req_mshr_q   <= 1'b0;
      srsp_valid_q <= 1'b0;
      ack_valid_q  <= 1'b0;
    end else begin
      req_valid_q  <= req_any_grant;
      req_mshr_q   <= req_grant[REQ_SRC_MSHR];
      srsp_valid_q <= srsp_accept;
      ack_valid_q  <= ack_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_any_grant) begin
      req_flit_q <= req_flit_d;
    end
    if (srsp_accept) begin
      srsp_flit_q <= snp_fab_srsp_i;
    end
    if (ack_accept) begin
      ack_flit_q <= mshr_fab_ack_i;
    end
  end

  assign fab_home_req_valid_o = req_valid_q;
  assign fab_home_req_o = req_flit_q;
  assign fab_home_srsp_valid_o = srsp_valid_q;
  assign fab_home_srsp_o = srsp_flit_q;
  assign fab_home_ack_valid_o = ack_valid_q;
  assign fab_home_ack_o = ack_flit_q;

  // Tell the MSHRs which request is on the wire
  assign fab_mshr_req_sent_o = req_mshr_q;
  assign fab_mshr_req_sent_id_o = req_flit_q.txn[MSHR_ID_W-1:0];

  // Pass SNP and DAT through
  assign snp_valid = home_fab_snp_valid_i && link_up_q;
  assign dat_valid = home_fab_dat_valid_i && link_up_q;

  assign fab_snp_valid_o = snp_valid;
  assign fab_snp_o = home_fab_snp_i;

  // Route DAT by transaction
  assign dat_to_mshr = home_fab_dat_i.txn < TXN_MSHR_END;
  assign dat_to_vb = (home_fab_dat_i.txn >= TXN_VB_BASE) && (home_fab_dat_i.txn < TXN_VB_END);
  assign dat_to_pwr = home_fab_dat_i.txn == TXN_PWR;
  assign dat_unexpected = dat_valid && !dat_to_mshr && !dat_to_vb && !dat_to_pwr;

  assign fab_mshr_dat_valid_o = dat_valid && dat_to_mshr;
  assign fab_vb_dat_valid_o = dat_valid && dat_to_vb;
  assign fab_pwr_dat_valid_o = dat_valid && dat_to_pwr;
  assign fab_unit_dat_o = home_fab_dat_i;

  // Return SNP and DAT credits
  // A returned flit credit takes the pulse first and an initial credit fills the next free
  // cycle, because each channel has one credit wire.
  always_comb begin
    snp_credit_d = both_up && (snp_fab_credit_i || (snp_init_left_q != '0));
    snp_init_left_d = snp_init_left_q;
    snp_init_en = 1'b0;
    if (!both_up) begin
      snp_init_left_d = SNP_INIT_W'(SNP_CREDITS);
      snp_init_en = 1'b1;
    end else if (!snp_fab_credit_i && (snp_init_left_q != '0)) begin
      snp_init_left_d = snp_init_left_q - 1'b1;
      snp_init_en = 1'b1;
    end
  end

  always_comb begin
    dat_credit_d = both_up && (dat_valid || (dat_init_left_q != '0));
    dat_init_left_d = dat_init_left_q;
    dat_init_en = 1'b0;
    if (!both_up) begin
      dat_init_left_d = DAT_INIT_W'(DAT_CREDITS);
      dat_init_en = 1'b1;
    end else if (!dat_valid && (dat_init_left_q != '0)) begin
      dat_init_left_d = dat_init_left_q - 1'b1;
      dat_init_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_init_left_q <= SNP_INIT_W'(SNP_CREDITS);
      dat_init_left_q <= DAT_INIT_W'(DAT_CREDITS);
      snp_credit_q    <= 1'b0;
      dat_credit_q    <= 1'b0;
    end else begin
      if (snp_init_en) begin
        snp_init_left_q <= snp_init_left_d;
      end
      if (dat_init_en) begin
        dat_init_left_q <= dat_init_left_d;
      end
      snp_credit_q <= snp_credit_d;
      dat_credit_q <= dat_credit_d;
    end
  end

  assign fab_home_snp_credit_o = snp_credit_q;
  assign fab_home_dat_credit_o = dat_credit_q;

  // Keep the clock while initial credits remain, or while the home is down and must be reloaded
  assign fab_pwr_busy_o = both_up ? ((snp_init_left_q != '0) || (dat_init_left_q != '0))
      : ((snp_init_left_q != SNP_INIT_W'(SNP_CREDITS))
         || (dat_init_left_q != DAT_INIT_W'(DAT_CREDITS))
         || (req_credit_count != '0) || (srsp_credit_count != '0) || (ack_credit_count != '0));

  // Register error pulses
  always_comb begin
    errors_d = '0;
    errors_d.dat_unexpected = dat_unexpected;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errors_q <= '0;
    end else begin
      errors_q <= errors_d;
    end
  end

  assign fab_pwr_errors_o = errors_q;

endmodule
