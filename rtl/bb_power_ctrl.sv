// Power controller

module bb_power_ctrl
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                  apb_pwr_psel_i,
    input  logic                  apb_pwr_penable_i,
    input  logic                  apb_pwr_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_pwr_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_pwr_pwdata_i,
    input  logic [           3:0] apb_pwr_pstrb_i,
    input  logic [           2:0] apb_pwr_pprot_i,
    output logic                  pwr_apb_pready_o,
    output logic [APB_DATA_W-1:0] pwr_apb_prdata_o,
    output logic                  pwr_apb_pslverr_o,

    output logic pwr_irq_o,
    output logic pwr_down_ready_o,
    output logic pwr_cg_override_o,

    output logic pwr_lsu_port_close_o,
    output logic pwr_lsu_flush_active_o,
    input  logic lsu_pwr_idle_i,
    output logic pwr_lsu_flush_valid_o,
    output set_t pwr_lsu_flush_set_o,
    input  logic lsu_pwr_flush_ready_i,
    input  logic lsu_pwr_flush_done_s1_i,
    input  logic lsu_pwr_flush_more_s1_i,
    input  logic mshr_pwr_empty_i,
    input  logic vb_pwr_empty_i,
    input  logic snp_pwr_idle_i,
    output logic pwr_snp_detached_o,
    input  logic fab_pwr_snp_valid_i,
    input  logic fab_pwr_srsp_valid_i,

    output logic      pwr_fab_req_valid_o,
    output req_flit_t pwr_fab_req_o,
    input  logic      fab_pwr_req_ready_i,
    input  logic      fab_pwr_dat_valid_i,
    input  dat_flit_t fab_pwr_dat_i,
    input  logic      fab_pwr_link_ready_i,

    input events_t unit_pwr_events_i,
    input errors_t unit_pwr_errors_i
);

  localparam int unsigned COUNTERS = $bits(events_t);
  localparam set_t LAST_SET = set_t'(SETS - 1);

  typedef enum logic [3:0] {
    PWR_DETACHED     = 4'd0,
    PWR_ATTACH_REQ   = 4'd1,
    PWR_ATTACH_WAIT  = 4'd2,
    PWR_ATTACHED     = 4'd3,
    PWR_FLUSH_DRAIN  = 4'd4,
    PWR_FLUSH_WALK   = 4'd5,
    PWR_FLUSH_VB     = 4'd6,
    PWR_DETACH_DRAIN = 4'd7,
    PWR_DETACH_REQ   = 4'd8,
    PWR_DETACH_WAIT  = 4'd9
  } pwr_state_e;

  pwr_state_e                                   state_q;
  pwr_state_e                                   state_d;
  logic                                         attach_pending_q;
  logic                                         attach_pending_d;
  logic                                         power_down_q;
  logic                                         power_down_d;
  logic                                         flush_valid_q;
  logic                                         flush_valid_d;
  set_t                                         flush_set_q;
  set_t                                         flush_set_d;
  logic                                         flush_set_en;
  logic                                         req_valid_q;
  logic                                         req_valid_d;
  req_msg_e                                     req_msg_q;
  req_msg_e                                     req_msg_d;
  logic                                         port_close_q;
  logic                                         flush_active_q;
  logic                                         snp_detached_q;
  logic                                         down_ready_q;
  logic                                         snoop_quiet;
  logic                                         dat_unexpected_q;
  logic                                         dat_unexpected_d;

  logic                                         cmd_flush;
  logic                                         cmd_power_down;
  logic                                         cmd_attach;
  logic                                         clock_override;
  logic                                         req_fire;
  logic                                         flush_fire;
  logic                                         attach_ack;
  logic                                         detach_ack;
  logic                                         status_attaching;
  logic                                         status_attached;
  logic                                         status_flushing;
  logic                                         status_detaching;
  logic                                         status_detached;
  errors_t                                      errors;
  logic       [COUNTERS-1:0]                    count_clear;
  logic       [COUNTERS-1:0][EVENT_COUNT_W-1:0] count;
  logic                                         count_clk_en;
  logic                                         count_clk;

  // Registers and counters
  bb_apb_regs u_apb_regs (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .apb_regs_psel_i          (apb_pwr_psel_i),
      .apb_regs_penable_i       (apb_pwr_penable_i),
      .apb_regs_pwrite_i        (apb_pwr_pwrite_i),
      .apb_regs_paddr_i         (apb_pwr_paddr_i),
      .apb_regs_pwdata_i        (apb_pwr_pwdata_i),
      .apb_regs_pstrb_i         (apb_pwr_pstrb_i),
      .regs_apb_pready_o        (pwr_apb_pready_o),
      .regs_apb_prdata_o        (pwr_apb_prdata_o),
      .regs_apb_pslverr_o       (pwr_apb_pslverr_o),
      .pwr_regs_attaching_i     (status_attaching),
      .pwr_regs_attached_i      (status_attached),
      .pwr_regs_flushing_i      (status_flushing),
      .pwr_regs_detaching_i     (status_detaching),
      .pwr_regs_detached_i      (status_detached),
      .regs_pwr_flush_o         (cmd_flush),
      .regs_pwr_power_down_o    (cmd_power_down),
      .regs_pwr_attach_o        (cmd_attach),
      .regs_pwr_clock_override_o(clock_override),
      .unit_regs_errors_i       (errors),
      .regs_irq_o               (pwr_irq_o),
      .cnt_regs_count_i         (count),
      .regs_cnt_clear_o         (count_clear)
  );

  // Clock the counters only in a cycle with an event or a clear
  assign count_clk_en = (unit_pwr_events_i != '0) || (count_clear != '0) || clock_override || !rst_ni;

  bb_clock_gate u_count_clock_gate (
      .clk_i    (clk_i),
      .en_i     (count_clk_en),
      .test_en_i(1'b0),
      .clk_o    (count_clk)
  );

  bb_event_counters u_event_counters (
      .clk_i            (count_clk),
      .rst_ni           (rst_ni),
      .unit_cnt_events_i(unit_pwr_events_i),
      .regs_cnt_clear_i (count_clear),
      .cnt_regs_count_o (count)
  );

  assign pwr_cg_override_o = clock_override;

  // PPROT and the acknowledgement payload have no user in this block
  wire unused_inputs;
  assign unused_inputs = ^{
    apb_pwr_pprot_i,
    fab_pwr_dat_i.beat,
    fab_pwr_dat_i.state,
    fab_pwr_dat_i.err,
    fab_pwr_dat_i.data
  };

  // Status
  assign status_attaching = ((state_q == PWR_DETACHED) && attach_pending_q)
                         || (state_q == PWR_ATTACH_REQ)
                         || (state_q == PWR_ATTACH_WAIT);
  assign status_attached = (state_q == PWR_ATTACHED)
                        || (state_q == PWR_FLUSH_DRAIN)
                        || (state_q == PWR_FLUSH_WALK)
                        || (state_q == PWR_FLUSH_VB);
  assign status_flushing = (state_q == PWR_FLUSH_DRAIN)
                        || (state_q == PWR_FLUSH_WALK)
                        || (state_q == PWR_FLUSH_VB);
  assign status_detaching = (state_q == PWR_DETACH_DRAIN)
                         || (state_q == PWR_DETACH_REQ)
                         || (state_q == PWR_DETACH_WAIT);
  assign status_detached = (state_q == PWR_DETACHED) && !attach_pending_q;

  // Handshakes
  assign req_fire = req_valid_q && fab_pwr_req_ready_i;
  assign flush_fire = flush_valid_q && lsu_pwr_flush_ready_i;
  assign attach_ack = fab_pwr_dat_valid_i
                   && (fab_pwr_dat_i.txn == TXN_PWR)
                   && (state_q == PWR_ATTACH_WAIT)
                   && (fab_pwr_dat_i.msg == DAT_ATTACH_ACK);
  assign detach_ack = fab_pwr_dat_valid_i
                   && (fab_pwr_dat_i.txn == TXN_PWR)
                   && (state_q == PWR_DETACH_WAIT)
                   && (fab_pwr_dat_i.msg == DAT_DETACH_ACK);
  assign dat_unexpected_d = fab_pwr_dat_valid_i && !attach_ack && !detach_ack;

  // Sequence attach, flush and detach
  always_comb begin
    state_d          = state_q;
    attach_pending_d = attach_pending_q || cmd_attach;
    power_down_d     = power_down_q;
    flush_valid_d    = flush_valid_q;
    flush_set_d      = flush_set_q;
    flush_set_en     = 1'b0;
    req_valid_d      = req_valid_q;
    req_msg_d        = req_msg_q;

    unique case (state_q)
      PWR_DETACHED: begin
        if (attach_pending_q && fab_pwr_link_ready_i) begin
          attach_pending_d = 1'b0;
          req_valid_d      = 1'b1;
          req_msg_d        = REQ_ATTACH;
          state_d          = PWR_ATTACH_REQ;
        end
      end

      PWR_ATTACH_REQ: begin
        if (req_fire) begin
          req_valid_d = 1'b0;
          state_d     = PWR_ATTACH_WAIT;
        end
      end

      PWR_ATTACH_WAIT: begin
        if (attach_ack) begin
          state_d = PWR_ATTACHED;
        end
      end

      PWR_ATTACHED: begin
        if (cmd_flush || cmd_power_down) begin
          power_down_d = cmd_power_down;
          state_d      = PWR_FLUSH_DRAIN;
        end
      end

      // The port can still take a request in the cycle after the command, because ready is
      // registered. The pipeline's idle flag is registered from the same cycle and is never high
      // together with ready, so the walk cannot start ahead of that request.
      PWR_FLUSH_DRAIN: begin
        if (lsu_pwr_idle_i && mshr_pwr_empty_i) begin
          flush_valid_d = 1'b1;
          flush_set_d   = '0;
          flush_set_en  = 1'b1;
          state_d       = PWR_FLUSH_WALK;
        end
      end

      PWR_FLUSH_WALK: begin
        if (flush_fire) begin
          flush_valid_d = 1'b0;
        end
        if (lsu_pwr_flush_done_s1_i) begin
          if (lsu_pwr_flush_more_s1_i) begin
            flush_valid_d = 1'b1;
          end else if (flush_set_q == LAST_SET) begin
            state_d = PWR_FLUSH_VB;
          end else begin
            flush_valid_d = 1'b1;
            flush_set_d   = flush_set_q + 1'b1;
            flush_set_en  = 1'b1;
          end
        end
      end

      PWR_FLUSH_VB: begin
        if (vb_pwr_empty_i) begin
          state_d = power_down_q ? PWR_DETACH_DRAIN : PWR_ATTACHED;
        end
      end

      PWR_DETACH_DRAIN: begin
        if (vb_pwr_empty_i && mshr_pwr_empty_i && snp_pwr_idle_i) begin
          req_valid_d = 1'b1;
          req_msg_d   = REQ_DETACH;
          state_d     = PWR_DETACH_REQ;
        end
      end

      PWR_DETACH_REQ: begin
        if (req_fire) begin
          req_valid_d = 1'b0;
          state_d     = PWR_DETACH_WAIT;
        end
      end

      PWR_DETACH_WAIT: begin
        if (detach_ack) begin
          power_down_d = 1'b0;
          state_d      = PWR_DETACHED;
        end
      end
    endcase
  end

  // Control state; the block leaves reset detached with an attach pending
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= PWR_DETACHED;
      attach_pending_q <= 1'b1;
      power_down_q     <= 1'b0;
      flush_valid_q    <= 1'b0;
      req_valid_q      <= 1'b0;
      req_msg_q        <= REQ_ATTACH;
      dat_unexpected_q <= 1'b0;
    end else begin
      state_q          <= state_d;
      attach_pending_q <= attach_pending_d;
      power_down_q     <= power_down_d;
      flush_valid_q    <= flush_valid_d;
      req_valid_q      <= req_valid_d;
      req_msg_q        <= req_msg_d;
      dat_unexpected_q <= dat_unexpected_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_set_q <= '0;
    end else if (flush_set_en) begin
      flush_set_q <= flush_set_d;
    end
  end

  // Hold power-down ready back while a snoop that crossed the Detach is open, arrives in this
  // cycle or has its last SRSP flit in the fabric port output register.
  assign snoop_quiet = snp_pwr_idle_i && !fab_pwr_snp_valid_i && !fab_pwr_srsp_valid_i;

  // Output flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_close_q   <= 1'b1;
      flush_active_q <= 1'b0;
      snp_detached_q <= 1'b1;
      down_ready_q   <= 1'b0;
    end else begin
      port_close_q   <= state_d != PWR_ATTACHED;
      flush_active_q <= state_d == PWR_FLUSH_WALK;
      snp_detached_q <= (state_d == PWR_DETACHED) || (state_d == PWR_ATTACH_REQ);
      down_ready_q   <= (state_d == PWR_DETACHED) && !attach_pending_d && snoop_quiet;
    end
  end

  assign pwr_lsu_port_close_o   = port_close_q;
  assign pwr_lsu_flush_active_o = flush_active_q;
  assign pwr_snp_detached_o     = snp_detached_q;
  assign pwr_down_ready_o       = down_ready_q;
  assign pwr_lsu_flush_valid_o  = flush_valid_q;
  assign pwr_lsu_flush_set_o    = flush_set_q;

  // Attach and Detach requests
  always_comb begin
    pwr_fab_req_o      = '0;
    pwr_fab_req_o.msg  = req_msg_q;
    pwr_fab_req_o.txn  = TXN_PWR;
    pwr_fab_req_o.last = 1'b1;
  end

  assign pwr_fab_req_valid_o = req_valid_q;

  // Errors seen here join the unit errors
  always_comb begin
    errors                = unit_pwr_errors_i;
    errors.dat_unexpected = unit_pwr_errors_i.dat_unexpected || dat_unexpected_q;
  end

endmodule
