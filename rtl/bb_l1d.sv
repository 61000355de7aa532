// Bushbaby-L1D top level

module bb_l1d
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
#(
    parameter bit AMO_EN = 1'b1,
    parameter bit SNOOP_FILTER_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Core request and response
    input  logic      core_l1d_req_valid_i,
    output logic      l1d_core_req_ready_o,
    input  core_req_t core_l1d_req_i,
    output logic      l1d_core_rsp_valid_o,
    output core_rsp_t l1d_core_rsp_o,

    // Link state
    output logic l1d_home_link_up_o,
    input  logic home_l1d_link_up_i,

    // REQ
    output logic      l1d_home_req_valid_o,
    output req_flit_t l1d_home_req_o,
    input  logic      home_l1d_req_credit_i,

    // SNP
    input  logic      home_l1d_snp_valid_i,
    input  snp_flit_t home_l1d_snp_i,
    output logic      l1d_home_snp_credit_o,

    // SRSP
    output logic       l1d_home_srsp_valid_o,
    output srsp_flit_t l1d_home_srsp_o,
    input  logic       home_l1d_srsp_credit_i,

    // DAT
    input  logic      home_l1d_dat_valid_i,
    input  dat_flit_t home_l1d_dat_i,
    output logic      l1d_home_dat_credit_o,

    // ACK
    output logic      l1d_home_ack_valid_o,
    output ack_flit_t l1d_home_ack_o,
    input  logic      home_l1d_ack_credit_i,

    // APB4 slave
    input  logic                  apb_l1d_psel_i,
    input  logic                  apb_l1d_penable_i,
    input  logic                  apb_l1d_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_l1d_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_l1d_pwdata_i,
    input  logic [           3:0] apb_l1d_pstrb_i,
    input  logic [           2:0] apb_l1d_pprot_i,
    output logic                  l1d_apb_pready_o,
    output logic [APB_DATA_W-1:0] l1d_apb_prdata_o,
    output logic                  l1d_apb_pslverr_o,

    // Interrupt and power
    output logic l1d_irq_o,
    output logic l1d_pwr_down_ready_o
);

  logic                       rst_sync_n;
  logic                       rst_out_n;

  // Control outputs before the reset gate
  logic                       lsu_core_req_ready;
  logic                       lsu_core_rsp_valid;
  logic                       fab_home_link_up;
  logic                       fab_home_req_valid;
  logic                       fab_home_snp_credit;
  logic                       fab_home_srsp_valid;
  logic                       fab_home_dat_credit;
  logic                       fab_home_ack_valid;
  logic                       pwr_apb_pready;
  logic                       pwr_apb_pslverr;
  logic                       pwr_irq;
  logic                       pwr_down_ready;

  // Pipeline and arrays
  logic                       lsu_arr_tag_rd_s0;
  logic                       lsu_arr_tag_wr_s0;
  set_t                       lsu_arr_tag_set_s0;
  way_t                       lsu_arr_tag_wr_way_s0;
  tag_t                       lsu_arr_tag_wr_tag_s0;
  tag_t          [  WAYS-1:0] arr_lsu_tag_s1;
  set_t                       lsu_arr_pred_set_s0;
  utag_t                      lsu_arr_pred_utag_s0;
  way_mask_t                  arr_lsu_pred_match_s0;
  set_t                       lsu_arr_state_set_s1;
  moesi_e        [  WAYS-1:0] arr_lsu_state_s1;
  logic          [PLRU_W-1:0] arr_lsu_plru_s1;
  logic                       lsu_arr_state_wr_s2;
  set_t                       lsu_arr_state_wr_set_s2;
  way_t                       lsu_arr_state_wr_way_s2;
  moesi_e                     lsu_arr_state_wr_state_s2;
  logic                       lsu_arr_utag_wr_s2;
  utag_t                      lsu_arr_utag_wr_utag_s2;
  logic                       lsu_arr_plru_touch_s2;
  set_t                       lsu_arr_plru_touch_set_s2;
  way_t                       lsu_arr_plru_touch_way_s2;
  way_mask_t                  lsu_arr_bank_pred_rd_s0;
  logic                       lsu_arr_bank_phased_rd_s1;
  logic                       lsu_arr_bank_rd_load;
  bank_rd_t                   lsu_arr_bank_rd;
  data_t                      arr_lsu_bank_rdata;
  logic                       lsu_arr_bank_wr_valid;
  bank_wr_t                   lsu_arr_bank_wr;
  logic                       arr_lsu_bank_wr_ready;
  logic                       lsu_arr_snp_burst_valid_s1;
  burst_req_t                 lsu_arr_snp_burst_s1;
  logic                       arr_lsu_snp_burst_busy;
  logic                       lsu_arr_snoop_hold;

  // Pipeline and MSHR file
  line_addr_t                 lsu_mshr_lookup_line_s1;
  logic                       mshr_lsu_lookup_hit_s1;
  mshr_id_t                   mshr_lsu_lookup_id_s1;
  logic                       mshr_lsu_lookup_merge_ok_s1;
  way_mask_t                  mshr_lsu_reserved_ways_s1;
  logic                       mshr_lsu_free;
  logic                       lsu_mshr_alloc_valid_s1;
  mshr_alloc_t                lsu_mshr_alloc_s1;
  logic                       lsu_mshr_merge_valid_s1;
  mshr_id_t                   lsu_mshr_merge_id_s1;
  logic                       lsu_mshr_access_valid_s1;
  access_t                    lsu_mshr_access_s1;
  logic                       mshr_lsu_op_valid;
  mshr_op_t                   mshr_lsu_op;
  logic                       lsu_mshr_op_ready;
  logic                       lsu_mshr_evict_done_s1;
  mshr_id_t                   lsu_mshr_evict_id_s1;
  evict_result_e              lsu_mshr_evict_result_s1;
  logic                       lsu_mshr_replay_done_s1;
  mshr_id_t                   lsu_mshr_replay_id_s1;
  logic                       lsu_mshr_line_lost_s1;
  mshr_id_t                   lsu_mshr_line_lost_id_s1;
  logic                       mshr_lsu_rsp_valid;
  core_rsp_t                  mshr_lsu_rsp;
  logic                       lsu_mshr_rsp_ready;
  logic                       mshr_lsu_core_busy;
  logic                       mshr_lsu_empty;
  logic                       mshr_lsu_rsp_pending;
  logic                       lsu_mshr_sc_done_s2;
  logic                       lsu_mshr_atomic_accept;
  logic                       lsu_mshr_busy_s1;

  // Pipeline and victim buffer
  line_addr_t                 lsu_vb_lookup_line_s1;
  vb_lookup_t                 vb_lsu_lookup_s1;
  logic                       vb_lsu_free;
  logic                       lsu_vb_alloc_valid_s2;
  vb_alloc_t                  lsu_vb_alloc_s2;

  // Pipeline and snoop controller
  logic                       snp_lsu_op_valid;
  logic                       snp_lsu_op_soon;
  snoop_op_t                  snp_lsu_op;
  logic                       lsu_snp_op_ready;
  logic                       lsu_snp_result_valid_s1;
  snoop_result_t              lsu_snp_result_s1;
  logic                       lsu_snp_dtag_wr_valid;
  dtag_wr_t                   lsu_snp_dtag_wr;

  // Pipeline and power controller
  logic                       pwr_lsu_port_close;
  logic                       pwr_lsu_flush_active;
  logic                       lsu_pwr_idle;
  logic                       pwr_lsu_flush_valid;
  set_t                       pwr_lsu_flush_set;
  logic                       lsu_pwr_flush_ready;
  logic                       lsu_pwr_flush_done_s1;
  logic                       lsu_pwr_flush_more_s1;

  // Arrays and the other units
  logic                       mshr_arr_inst_valid;
  install_beat_t              mshr_arr_inst;
  logic                       arr_mshr_inst_done_valid;
  install_done_t              arr_mshr_inst_done;
  logic                       vb_arr_copy_valid;
  burst_req_t                 vb_arr_copy;
  logic                       arr_vb_copy_ready;
  logic                       arr_vb_beat_valid;
  burst_beat_t                arr_vb_beat;
  logic                       arr_snp_beat_valid;
  burst_beat_t                arr_snp_beat;
  set_t                       snp_arr_state_set;
  moesi_e        [  WAYS-1:0] arr_snp_state;

  // Victim buffer, MSHR file and snoop controller
  logic                       vb_mshr_copy_done_valid;
  burst_req_t                 vb_mshr_copy_done;
  line_addr_t                 snp_vb_lookup_line;
  vb_lookup_t                 vb_snp_lookup;
  logic                       snp_vb_lock_valid;
  vb_id_t                     snp_vb_lock_id;
  dword_t                     snp_vb_rd_beat;
  data_t                      vb_snp_rd_data;

  // Fabric port and the units
  logic                       mshr_fab_req_valid;
  req_flit_t                  mshr_fab_req;
  logic                       fab_mshr_req_ready;
  logic                       fab_mshr_req_sent;
  mshr_id_t                   fab_mshr_req_sent_id;
  logic                       vb_fab_req_valid;
  req_flit_t                  vb_fab_req;
  logic                       fab_vb_req_ready;
  logic                       pwr_fab_req_valid;
  req_flit_t                  pwr_fab_req;
  logic                       fab_pwr_req_ready;
  logic                       mshr_fab_ack_valid;
  ack_flit_t                  mshr_fab_ack;
  logic                       fab_mshr_ack_ready;
  logic                       fab_mshr_dat_valid;
  logic                       fab_vb_dat_valid;
  logic                       fab_pwr_dat_valid;
  dat_flit_t                  fab_unit_dat;
  logic                       fab_snp_valid;
  snp_flit_t                  fab_snp;
  logic                       snp_fab_credit;
  logic                       snp_fab_srsp_valid;
  srsp_flit_t                 snp_fab_srsp;
  logic                       fab_snp_srsp_ready;
  logic                       fab_snp_srsp_credits_ok;
  logic                       fab_pwr_link_ready;

  // Power controller status
  logic                       pwr_snp_detached;
  logic                       mshr_pwr_empty;
  logic                       vb_pwr_empty;
  logic                       snp_pwr_idle;
  logic                       mshr_pwr_busy;
  logic                       fab_pwr_busy;
  logic                       pwr_cg_override;

  // Gated unit clocks
  logic                       mshr_clk_en;
  logic                       mshr_clk;
  logic                       vb_clk_en;
  logic                       vb_clk;
  logic                       snp_clk_en;
  logic                       snp_clk;
  logic                       fab_clk_en;
  logic                       fab_clk;

  // Events and errors
  events_t                    lsu_pwr_events;
  events_t                    mshr_pwr_events;
  events_t                    vb_pwr_events;
  events_t                    snp_pwr_events;
  errors_t                    lsu_pwr_errors;
  errors_t                    mshr_pwr_errors;
  errors_t                    vb_pwr_errors;
  errors_t                    snp_pwr_errors;
  errors_t                    fab_pwr_errors;

  // Reset release
  bb_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni    (rst_ni),
      .rst_no    (rst_sync_n),
      .rst_out_no(rst_out_n)
  );

  // Gate the MSHR file clock
  // Every gate is open during reset, so that the gated flops also see the reset on a clock edge.
  assign mshr_clk_en = pwr_cg_override
                    || !rst_sync_n
                    || mshr_pwr_busy
                    || mshr_lsu_op_valid
                    || mshr_lsu_rsp_valid
                    || mshr_fab_req_valid
                    || mshr_fab_ack_valid
                    || !mshr_lsu_free
                    || mshr_lsu_core_busy
                    || !mshr_lsu_empty
                    || !mshr_pwr_empty
                    || (mshr_pwr_events != '0)
                    || (mshr_pwr_errors != '0)
                    || lsu_mshr_busy_s1
                    || lsu_mshr_access_valid_s1
                    || lsu_mshr_sc_done_s2
                    || vb_mshr_copy_done_valid
                    || arr_mshr_inst_done_valid
                    || fab_mshr_dat_valid;

  bb_clock_gate u_mshr_clock_gate (
      .clk_i    (clk_i),
      .en_i     (mshr_clk_en),
      .test_en_i(1'b0),
      .clk_o    (mshr_clk)
  );

  // Gate the victim buffer clock
  assign vb_clk_en = pwr_cg_override
                  || !rst_sync_n
                  || !vb_pwr_empty
                  || vb_fab_req_valid
                  || vb_mshr_copy_done_valid
                  || (vb_pwr_events != '0)
                  || (vb_pwr_errors != '0)
                  || lsu_vb_alloc_valid_s2
                  || arr_vb_beat_valid
                  || snp_vb_lock_valid
                  || fab_vb_dat_valid;

  bb_clock_gate u_vb_clock_gate (
      .clk_i    (clk_i),
      .en_i     (vb_clk_en),
      .test_en_i(1'b0),
      .clk_o    (vb_clk)
  );

  // Gate the snoop controller clock
  assign snp_clk_en = pwr_cg_override
                   || !rst_sync_n
                   || !snp_pwr_idle
                   || (snp_pwr_events != '0)
                   || (snp_pwr_errors != '0)
                   || fab_snp_valid
                   || lsu_snp_dtag_wr_valid
                   || lsu_snp_result_valid_s1
                   || arr_snp_beat_valid;

  bb_clock_gate u_snp_clock_gate (
      .clk_i    (clk_i),
      .en_i     (snp_clk_en),
      .test_en_i(1'b0),
      .clk_o    (snp_clk)
  );

  // Gate the fabric port clock
  // A busy snoop controller stands for its response flits and credit pulse, which are decided
  // late in the cycle.
  assign fab_clk_en = pwr_cg_override
                   || !rst_sync_n
                   || fab_pwr_busy
                   || !fab_home_link_up
                   || (fab_pwr_link_ready != (fab_home_link_up && home_l1d_link_up_i))
                   || fab_home_req_valid
                   || fab_home_srsp_valid
                   || fab_home_ack_valid
                   || fab_home_snp_credit
                   || fab_home_dat_credit
                   || (fab_pwr_errors != '0)
                   || home_l1d_req_credit_i
                   || home_l1d_srsp_credit_i
                   || home_l1d_ack_credit_i
                   || home_l1d_snp_valid_i
                   || home_l1d_dat_valid_i
                   || mshr_fab_req_valid
                   || vb_fab_req_valid
                   || pwr_fab_req_valid
                   || mshr_fab_ack_valid
                   || !snp_pwr_idle;

  bb_clock_gate u_fab_clock_gate (
      .clk_i    (clk_i),
      .en_i     (fab_clk_en),
      .test_en_i(1'b0),
      .clk_o    (fab_clk)
  );

  // Load/store pipeline
  bb_lsu #(
      .AMO_EN         (AMO_EN),
      .SNOOP_FILTER_EN(SNOOP_FILTER_EN)
  ) u_lsu (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_sync_n),
      .core_lsu_req_valid_i         (core_l1d_req_valid_i),
      .lsu_core_req_ready_o         (lsu_core_req_ready),
      .core_lsu_req_i               (core_l1d_req_i),
      .lsu_core_rsp_valid_o         (lsu_core_rsp_valid),
      .lsu_core_rsp_o               (l1d_core_rsp_o),
      .lsu_arr_tag_rd_s0_o          (lsu_arr_tag_rd_s0),
      .lsu_arr_tag_wr_s0_o          (lsu_arr_tag_wr_s0),
      .lsu_arr_tag_set_s0_o         (lsu_arr_tag_set_s0),
      .lsu_arr_tag_wr_way_s0_o      (lsu_arr_tag_wr_way_s0),
      .lsu_arr_tag_wr_tag_s0_o      (lsu_arr_tag_wr_tag_s0),
      .arr_lsu_tag_s1_i             (arr_lsu_tag_s1),
      .lsu_arr_pred_set_s0_o        (lsu_arr_pred_set_s0),
      .lsu_arr_pred_utag_s0_o       (lsu_arr_pred_utag_s0),
      .arr_lsu_pred_match_s0_i      (arr_lsu_pred_match_s0),
      .lsu_arr_state_set_s1_o       (lsu_arr_state_set_s1),
      .arr_lsu_state_s1_i           (arr_lsu_state_s1),
      .arr_lsu_plru_s1_i            (arr_lsu_plru_s1),
      .lsu_arr_state_wr_s2_o        (lsu_arr_state_wr_s2),
      .lsu_arr_state_wr_set_s2_o    (lsu_arr_state_wr_set_s2),
      .lsu_arr_state_wr_way_s2_o    (lsu_arr_state_wr_way_s2),
      .lsu_arr_state_wr_state_s2_o  (lsu_arr_state_wr_state_s2),
      .lsu_arr_utag_wr_s2_o         (lsu_arr_utag_wr_s2),
      .lsu_arr_utag_wr_utag_s2_o    (lsu_arr_utag_wr_utag_s2),
      .lsu_arr_plru_touch_s2_o      (lsu_arr_plru_touch_s2),
      .lsu_arr_plru_touch_set_s2_o  (lsu_arr_plru_touch_set_s2),
      .lsu_arr_plru_touch_way_s2_o  (lsu_arr_plru_touch_way_s2),
      .lsu_arr_bank_pred_rd_s0_o    (lsu_arr_bank_pred_rd_s0),
      .lsu_arr_bank_phased_rd_s1_o  (lsu_arr_bank_phased_rd_s1),
      .lsu_arr_bank_rd_load_o       (lsu_arr_bank_rd_load),
      .lsu_arr_bank_rd_o            (lsu_arr_bank_rd),
      .arr_lsu_bank_rdata_i         (arr_lsu_bank_rdata),
      .lsu_arr_bank_wr_valid_o      (lsu_arr_bank_wr_valid),
      .lsu_arr_bank_wr_o            (lsu_arr_bank_wr),
      .arr_lsu_bank_wr_ready_i      (arr_lsu_bank_wr_ready),
      .lsu_arr_snp_burst_valid_s1_o (lsu_arr_snp_burst_valid_s1),
      .lsu_arr_snp_burst_s1_o       (lsu_arr_snp_burst_s1),
      .arr_lsu_snp_burst_busy_i     (arr_lsu_snp_burst_busy),
      .lsu_arr_snoop_hold_o         (lsu_arr_snoop_hold),
      .lsu_mshr_lookup_line_s1_o    (lsu_mshr_lookup_line_s1),
      .mshr_lsu_lookup_hit_s1_i     (mshr_lsu_lookup_hit_s1),
      .mshr_lsu_lookup_id_s1_i      (mshr_lsu_lookup_id_s1),
      .mshr_lsu_lookup_merge_ok_s1_i(mshr_lsu_lookup_merge_ok_s1),
      .mshr_lsu_reserved_ways_s1_i  (mshr_lsu_reserved_ways_s1),
      .mshr_lsu_free_i              (mshr_lsu_free),
      .lsu_mshr_alloc_valid_s1_o    (lsu_mshr_alloc_valid_s1),
      .lsu_mshr_alloc_s1_o          (lsu_mshr_alloc_s1),
      .lsu_mshr_merge_valid_s1_o    (lsu_mshr_merge_valid_s1),
      .lsu_mshr_merge_id_s1_o       (lsu_mshr_merge_id_s1),
      .lsu_mshr_access_valid_s1_o   (lsu_mshr_access_valid_s1),
      .lsu_mshr_access_s1_o         (lsu_mshr_access_s1),
      .mshr_lsu_op_valid_i          (mshr_lsu_op_valid),
      .mshr_lsu_op_i                (mshr_lsu_op),
      .lsu_mshr_op_ready_o          (lsu_mshr_op_ready),
      .lsu_mshr_evict_done_s1_o     (lsu_mshr_evict_done_s1),
      .lsu_mshr_evict_id_s1_o       (lsu_mshr_evict_id_s1),
      .lsu_mshr_evict_result_s1_o   (lsu_mshr_evict_result_s1),
      .lsu_mshr_replay_done_s1_o    (lsu_mshr_replay_done_s1),
      .lsu_mshr_replay_id_s1_o      (lsu_mshr_replay_id_s1),
      .lsu_mshr_line_lost_s1_o      (lsu_mshr_line_lost_s1),
      .lsu_mshr_line_lost_id_s1_o   (lsu_mshr_line_lost_id_s1),
      .mshr_lsu_rsp_valid_i         (mshr_lsu_rsp_valid),
      .mshr_lsu_rsp_i               (mshr_lsu_rsp),
      .lsu_mshr_rsp_ready_o         (lsu_mshr_rsp_ready),
      .mshr_lsu_core_busy_i         (mshr_lsu_core_busy),
      .mshr_lsu_empty_i             (mshr_lsu_empty),
      .mshr_lsu_rsp_pending_i       (mshr_lsu_rsp_pending),
      .lsu_mshr_sc_done_s2_o        (lsu_mshr_sc_done_s2),
      .lsu_mshr_atomic_accept_o     (lsu_mshr_atomic_accept),
      .lsu_mshr_busy_s1_o           (lsu_mshr_busy_s1),
      .lsu_vb_lookup_line_s1_o      (lsu_vb_lookup_line_s1),
      .vb_lsu_lookup_s1_i           (vb_lsu_lookup_s1),
      .vb_lsu_free_i                (vb_lsu_free),
      .lsu_vb_alloc_valid_s2_o      (lsu_vb_alloc_valid_s2),
      .lsu_vb_alloc_s2_o            (lsu_vb_alloc_s2),
      .snp_lsu_op_valid_i           (snp_lsu_op_valid),
      .snp_lsu_op_soon_i            (snp_lsu_op_soon),
      .snp_lsu_op_i                 (snp_lsu_op),
      .lsu_snp_op_ready_o           (lsu_snp_op_ready),
      .lsu_snp_result_valid_s1_o    (lsu_snp_result_valid_s1),
      .lsu_snp_result_s1_o          (lsu_snp_result_s1),
      .lsu_snp_dtag_wr_valid_o      (lsu_snp_dtag_wr_valid),
      .lsu_snp_dtag_wr_o            (lsu_snp_dtag_wr),
      .pwr_lsu_port_close_i         (pwr_lsu_port_close),
      .pwr_lsu_flush_active_i       (pwr_lsu_flush_active),
      .pwr_lsu_cg_override_i        (pwr_cg_override),
      .lsu_pwr_idle_o               (lsu_pwr_idle),
      .pwr_lsu_flush_valid_i        (pwr_lsu_flush_valid),
      .pwr_lsu_flush_set_i          (pwr_lsu_flush_set),
      .lsu_pwr_flush_ready_o        (lsu_pwr_flush_ready),
      .lsu_pwr_flush_done_s1_o      (lsu_pwr_flush_done_s1),
      .lsu_pwr_flush_more_s1_o      (lsu_pwr_flush_more_s1),
      .lsu_pwr_events_o             (lsu_pwr_events),
      .lsu_pwr_errors_o             (lsu_pwr_errors)
  );

  // Tag, state and data arrays
  bb_arrays u_arrays (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_sync_n),
      .lsu_arr_tag_rd_s0_i         (lsu_arr_tag_rd_s0),
      .lsu_arr_tag_wr_s0_i         (lsu_arr_tag_wr_s0),
      .lsu_arr_tag_set_s0_i        (lsu_arr_tag_set_s0),
      .lsu_arr_tag_wr_way_s0_i     (lsu_arr_tag_wr_way_s0),
      .lsu_arr_tag_wr_tag_s0_i     (lsu_arr_tag_wr_tag_s0),
      .arr_lsu_tag_s1_o            (arr_lsu_tag_s1),
      .lsu_arr_pred_set_s0_i       (lsu_arr_pred_set_s0),
      .lsu_arr_pred_utag_s0_i      (lsu_arr_pred_utag_s0),
      .arr_lsu_pred_match_s0_o     (arr_lsu_pred_match_s0),
      .lsu_arr_state_set_s1_i      (lsu_arr_state_set_s1),
      .arr_lsu_state_s1_o          (arr_lsu_state_s1),
      .arr_lsu_plru_s1_o           (arr_lsu_plru_s1),
      .lsu_arr_state_wr_s2_i       (lsu_arr_state_wr_s2),
      .lsu_arr_state_wr_set_s2_i   (lsu_arr_state_wr_set_s2),
      .lsu_arr_state_wr_way_s2_i   (lsu_arr_state_wr_way_s2),
      .lsu_arr_state_wr_state_s2_i (lsu_arr_state_wr_state_s2),
      .lsu_arr_utag_wr_s2_i        (lsu_arr_utag_wr_s2),
      .lsu_arr_utag_wr_utag_s2_i   (lsu_arr_utag_wr_utag_s2),
      .lsu_arr_plru_touch_s2_i     (lsu_arr_plru_touch_s2),
      .lsu_arr_plru_touch_set_s2_i (lsu_arr_plru_touch_set_s2),
      .lsu_arr_plru_touch_way_s2_i (lsu_arr_plru_touch_way_s2),
      .lsu_arr_bank_pred_rd_s0_i   (lsu_arr_bank_pred_rd_s0),
      .lsu_arr_bank_phased_rd_s1_i (lsu_arr_bank_phased_rd_s1),
      .lsu_arr_bank_rd_load_i      (lsu_arr_bank_rd_load),
      .lsu_arr_bank_rd_i           (lsu_arr_bank_rd),
      .arr_lsu_bank_rdata_o        (arr_lsu_bank_rdata),
      .lsu_arr_bank_wr_valid_i     (lsu_arr_bank_wr_valid),
      .lsu_arr_bank_wr_i           (lsu_arr_bank_wr),
      .arr_lsu_bank_wr_ready_o     (arr_lsu_bank_wr_ready),
      .lsu_arr_snp_burst_valid_s1_i(lsu_arr_snp_burst_valid_s1),
      .lsu_arr_snp_burst_s1_i      (lsu_arr_snp_burst_s1),
      .arr_lsu_snp_burst_busy_o    (arr_lsu_snp_burst_busy),
      .lsu_arr_snoop_hold_i        (lsu_arr_snoop_hold),
      .mshr_arr_inst_valid_i       (mshr_arr_inst_valid),
      .mshr_arr_inst_i             (mshr_arr_inst),
      .arr_mshr_inst_done_valid_o  (arr_mshr_inst_done_valid),
      .arr_mshr_inst_done_o        (arr_mshr_inst_done),
      .vb_arr_copy_valid_i         (vb_arr_copy_valid),
      .vb_arr_copy_i               (vb_arr_copy),
      .arr_vb_copy_ready_o         (arr_vb_copy_ready),
      .arr_vb_beat_valid_o         (arr_vb_beat_valid),
      .arr_vb_beat_o               (arr_vb_beat),
      .arr_snp_beat_valid_o        (arr_snp_beat_valid),
      .arr_snp_beat_o              (arr_snp_beat),
      .snp_arr_state_set_i         (snp_arr_state_set),
      .arr_snp_state_o             (arr_snp_state)
  );

  // MSHR file
  bb_mshr_file #(
      .AMO_EN(AMO_EN)
  ) u_mshr_file (
      .clk_i                        (mshr_clk),
      .rst_ni                       (rst_sync_n),
      .lsu_mshr_lookup_line_s1_i    (lsu_mshr_lookup_line_s1),
      .mshr_lsu_lookup_hit_s1_o     (mshr_lsu_lookup_hit_s1),
      .mshr_lsu_lookup_id_s1_o      (mshr_lsu_lookup_id_s1),
      .mshr_lsu_lookup_merge_ok_s1_o(mshr_lsu_lookup_merge_ok_s1),
      .mshr_lsu_reserved_ways_s1_o  (mshr_lsu_reserved_ways_s1),
      .mshr_lsu_free_o              (mshr_lsu_free),
      .lsu_mshr_alloc_valid_s1_i    (lsu_mshr_alloc_valid_s1),
      .lsu_mshr_alloc_s1_i          (lsu_mshr_alloc_s1),
      .lsu_mshr_merge_valid_s1_i    (lsu_mshr_merge_valid_s1),
      .lsu_mshr_merge_id_s1_i       (lsu_mshr_merge_id_s1),
      .lsu_mshr_access_valid_s1_i   (lsu_mshr_access_valid_s1),
      .lsu_mshr_access_s1_i         (lsu_mshr_access_s1),
      .mshr_lsu_op_valid_o          (mshr_lsu_op_valid),
      .mshr_lsu_op_o                (mshr_lsu_op),
      .lsu_mshr_op_ready_i          (lsu_mshr_op_ready),
      .lsu_mshr_evict_done_s1_i     (lsu_mshr_evict_done_s1),
      .lsu_mshr_evict_id_s1_i       (lsu_mshr_evict_id_s1),
      .lsu_mshr_evict_result_s1_i   (lsu_mshr_evict_result_s1),
      .lsu_mshr_replay_done_s1_i    (lsu_mshr_replay_done_s1),
      .lsu_mshr_replay_id_s1_i      (lsu_mshr_replay_id_s1),
      .lsu_mshr_line_lost_s1_i      (lsu_mshr_line_lost_s1),
      .lsu_mshr_line_lost_id_s1_i   (lsu_mshr_line_lost_id_s1),
      .mshr_lsu_rsp_valid_o         (mshr_lsu_rsp_valid),
      .mshr_lsu_rsp_o               (mshr_lsu_rsp),
      .lsu_mshr_rsp_ready_i         (lsu_mshr_rsp_ready),
      .mshr_lsu_rsp_pending_o       (mshr_lsu_rsp_pending),
      .mshr_lsu_core_busy_o         (mshr_lsu_core_busy),
      .mshr_lsu_empty_o             (mshr_lsu_empty),
      .lsu_mshr_sc_done_s2_i        (lsu_mshr_sc_done_s2),
      .lsu_mshr_atomic_accept_i     (lsu_mshr_atomic_accept),
      .mshr_arr_inst_valid_o        (mshr_arr_inst_valid),
      .mshr_arr_inst_o              (mshr_arr_inst),
      .arr_mshr_inst_done_valid_i   (arr_mshr_inst_done_valid),
      .arr_mshr_inst_done_i         (arr_mshr_inst_done),
      .vb_mshr_copy_done_valid_i    (vb_mshr_copy_done_valid),
      .vb_mshr_copy_done_i          (vb_mshr_copy_done),
      .mshr_fab_req_valid_o         (mshr_fab_req_valid),
      .mshr_fab_req_o               (mshr_fab_req),
      .fab_mshr_req_ready_i         (fab_mshr_req_ready),
      .fab_mshr_req_sent_i          (fab_mshr_req_sent),
      .fab_mshr_req_sent_id_i       (fab_mshr_req_sent_id),
      .mshr_fab_ack_valid_o         (mshr_fab_ack_valid),
      .mshr_fab_ack_o               (mshr_fab_ack),
      .fab_mshr_ack_ready_i         (fab_mshr_ack_ready),
      .fab_mshr_dat_valid_i         (fab_mshr_dat_valid),
      .fab_mshr_dat_i               (fab_unit_dat),
      .mshr_pwr_empty_o             (mshr_pwr_empty),
      .mshr_pwr_busy_o              (mshr_pwr_busy),
      .mshr_pwr_events_o            (mshr_pwr_events),
      .mshr_pwr_errors_o            (mshr_pwr_errors)
  );

  // Victim buffer
  bb_victim_buffer u_victim_buffer (
      .clk_i                    (vb_clk),
      .rst_ni                   (rst_sync_n),
      .lsu_vb_lookup_line_s1_i  (lsu_vb_lookup_line_s1),
      .vb_lsu_lookup_s1_o       (vb_lsu_lookup_s1),
      .vb_lsu_free_o            (vb_lsu_free),
      .lsu_vb_alloc_valid_s2_i  (lsu_vb_alloc_valid_s2),
      .lsu_vb_alloc_s2_i        (lsu_vb_alloc_s2),
      .vb_arr_copy_valid_o      (vb_arr_copy_valid),
      .vb_arr_copy_o            (vb_arr_copy),
      .arr_vb_copy_ready_i      (arr_vb_copy_ready),
      .arr_vb_beat_valid_i      (arr_vb_beat_valid),
      .arr_vb_beat_i            (arr_vb_beat),
      .vb_mshr_copy_done_valid_o(vb_mshr_copy_done_valid),
      .vb_mshr_copy_done_o      (vb_mshr_copy_done),
      .snp_vb_lookup_line_i     (snp_vb_lookup_line),
      .vb_snp_lookup_o          (vb_snp_lookup),
      .snp_vb_lock_valid_i      (snp_vb_lock_valid),
      .snp_vb_lock_id_i         (snp_vb_lock_id),
      .snp_vb_rd_beat_i         (snp_vb_rd_beat),
      .vb_snp_rd_data_o         (vb_snp_rd_data),
      .vb_fab_req_valid_o       (vb_fab_req_valid),
      .vb_fab_req_o             (vb_fab_req),
      .fab_vb_req_ready_i       (fab_vb_req_ready),
      .fab_vb_dat_valid_i       (fab_vb_dat_valid),
      .fab_vb_dat_i             (fab_unit_dat),
      .vb_pwr_empty_o           (vb_pwr_empty),
      .vb_pwr_events_o          (vb_pwr_events),
      .vb_pwr_errors_o          (vb_pwr_errors)
  );

  // Snoop controller
  bb_snoop_ctrl #(
      .SNOOP_FILTER_EN(SNOOP_FILTER_EN)
  ) u_snoop_ctrl (
      .clk_i                    (snp_clk),
      .rst_ni                   (rst_sync_n),
      .fab_snp_valid_i          (fab_snp_valid),
      .fab_snp_i                (fab_snp),
      .snp_fab_credit_o         (snp_fab_credit),
      .snp_fab_srsp_valid_o     (snp_fab_srsp_valid),
      .snp_fab_srsp_o           (snp_fab_srsp),
      .fab_snp_srsp_ready_i     (fab_snp_srsp_ready),
      .fab_snp_srsp_credits_ok_i(fab_snp_srsp_credits_ok),
      .snp_lsu_op_valid_o       (snp_lsu_op_valid),
      .snp_lsu_op_soon_o        (snp_lsu_op_soon),
      .snp_lsu_op_o             (snp_lsu_op),
      .lsu_snp_op_ready_i       (lsu_snp_op_ready),
      .lsu_snp_result_valid_s1_i(lsu_snp_result_valid_s1),
      .lsu_snp_result_s1_i      (lsu_snp_result_s1),
      .lsu_snp_dtag_wr_valid_i  (lsu_snp_dtag_wr_valid),
      .lsu_snp_dtag_wr_i        (lsu_snp_dtag_wr),
      .snp_arr_state_set_o      (snp_arr_state_set),
      .arr_snp_state_i          (arr_snp_state),
      .arr_snp_beat_valid_i     (arr_snp_beat_valid),
      .arr_snp_beat_i           (arr_snp_beat),
      .snp_vb_lookup_line_o     (snp_vb_lookup_line),
      .vb_snp_lookup_i          (vb_snp_lookup),
      .snp_vb_lock_valid_o      (snp_vb_lock_valid),
      .snp_vb_lock_id_o         (snp_vb_lock_id),
      .snp_vb_rd_beat_o         (snp_vb_rd_beat),
      .vb_snp_rd_data_i         (vb_snp_rd_data),
      .pwr_snp_detached_i       (pwr_snp_detached),
      .snp_pwr_idle_o           (snp_pwr_idle),
      .snp_pwr_events_o         (snp_pwr_events),
      .snp_pwr_errors_o         (snp_pwr_errors)
  );

  // Fabric port
  bb_fabric_port u_fabric_port (
      .clk_i                    (fab_clk),
      .rst_ni                   (rst_sync_n),
      .fab_home_link_up_o       (fab_home_link_up),
      .home_fab_link_up_i       (home_l1d_link_up_i),
      .fab_home_req_valid_o     (fab_home_req_valid),
      .fab_home_req_o           (l1d_home_req_o),
      .home_fab_req_credit_i    (home_l1d_req_credit_i),
      .home_fab_snp_valid_i     (home_l1d_snp_valid_i),
      .home_fab_snp_i           (home_l1d_snp_i),
      .fab_home_snp_credit_o    (fab_home_snp_credit),
      .fab_home_srsp_valid_o    (fab_home_srsp_valid),
      .fab_home_srsp_o          (l1d_home_srsp_o),
      .home_fab_srsp_credit_i   (home_l1d_srsp_credit_i),
      .home_fab_dat_valid_i     (home_l1d_dat_valid_i),
      .home_fab_dat_i           (home_l1d_dat_i),
      .fab_home_dat_credit_o    (fab_home_dat_credit),
      .fab_home_ack_valid_o     (fab_home_ack_valid),
      .fab_home_ack_o           (l1d_home_ack_o),
      .home_fab_ack_credit_i    (home_l1d_ack_credit_i),
      .mshr_fab_req_valid_i     (mshr_fab_req_valid),
      .mshr_fab_req_i           (mshr_fab_req),
      .fab_mshr_req_ready_o     (fab_mshr_req_ready),
      .fab_mshr_req_sent_o      (fab_mshr_req_sent),
      .fab_mshr_req_sent_id_o   (fab_mshr_req_sent_id),
      .vb_fab_req_valid_i       (vb_fab_req_valid),
      .vb_fab_req_i             (vb_fab_req),
      .fab_vb_req_ready_o       (fab_vb_req_ready),
      .pwr_fab_req_valid_i      (pwr_fab_req_valid),
      .pwr_fab_req_i            (pwr_fab_req),
      .fab_pwr_req_ready_o      (fab_pwr_req_ready),
      .mshr_fab_ack_valid_i     (mshr_fab_ack_valid),
      .mshr_fab_ack_i           (mshr_fab_ack),
      .fab_mshr_ack_ready_o     (fab_mshr_ack_ready),
      .fab_mshr_dat_valid_o     (fab_mshr_dat_valid),
      .fab_vb_dat_valid_o       (fab_vb_dat_valid),
      .fab_pwr_dat_valid_o      (fab_pwr_dat_valid),
      .fab_unit_dat_o           (fab_unit_dat),
      .fab_snp_valid_o          (fab_snp_valid),
      .fab_snp_o                (fab_snp),
      .snp_fab_credit_i         (snp_fab_credit),
      .snp_fab_srsp_valid_i     (snp_fab_srsp_valid),
      .snp_fab_srsp_i           (snp_fab_srsp),
      .fab_snp_srsp_ready_o     (fab_snp_srsp_ready),
      .fab_snp_srsp_credits_ok_o(fab_snp_srsp_credits_ok),
      .fab_pwr_link_ready_o     (fab_pwr_link_ready),
      .fab_pwr_busy_o           (fab_pwr_busy),
      .fab_pwr_errors_o         (fab_pwr_errors)
  );

  // Power controller
  bb_power_ctrl u_power_ctrl (
      .clk_i(clk_i),
      .rst_ni(rst_sync_n),
      .apb_pwr_psel_i(apb_l1d_psel_i),
      .apb_pwr_penable_i(apb_l1d_penable_i),
      .apb_pwr_pwrite_i(apb_l1d_pwrite_i),
      .apb_pwr_paddr_i(apb_l1d_paddr_i),
      .apb_pwr_pwdata_i(apb_l1d_pwdata_i),
      .apb_pwr_pstrb_i(apb_l1d_pstrb_i),
      .apb_pwr_pprot_i(apb_l1d_pprot_i),
      .pwr_apb_pready_o(pwr_apb_pready),
      .pwr_apb_prdata_o(l1d_apb_prdata_o),
      .pwr_apb_pslverr_o(pwr_apb_pslverr),
      .pwr_irq_o(pwr_irq),
      .pwr_down_ready_o(pwr_down_ready),
      .pwr_cg_override_o(pwr_cg_override),
      .pwr_lsu_port_close_o(pwr_lsu_port_close),
      .pwr_lsu_flush_active_o(pwr_lsu_flush_active),
      .lsu_pwr_idle_i(lsu_pwr_idle),
      .pwr_lsu_flush_valid_o(pwr_lsu_flush_valid),
      .pwr_lsu_flush_set_o(pwr_lsu_flush_set),
      .lsu_pwr_flush_ready_i(lsu_pwr_flush_ready),
      .lsu_pwr_flush_done_s1_i(lsu_pwr_flush_done_s1),
      .lsu_pwr_flush_more_s1_i(lsu_pwr_flush_more_s1),
      .mshr_pwr_empty_i(mshr_pwr_empty),
      .vb_pwr_empty_i(vb_pwr_empty),
      .snp_pwr_idle_i(snp_pwr_idle),
      .pwr_snp_detached_o(pwr_snp_detached),
      .fab_pwr_snp_valid_i(fab_snp_valid),
      .fab_pwr_srsp_valid_i(fab_home_srsp_valid),
      .pwr_fab_req_valid_o(pwr_fab_req_valid),
      .pwr_fab_req_o(pwr_fab_req),
      .fab_pwr_req_ready_i(fab_pwr_req_ready),
      .fab_pwr_dat_valid_i(fab_pwr_dat_valid),
      .fab_pwr_dat_i(fab_unit_dat),
      .fab_pwr_link_ready_i(fab_pwr_link_ready),
      .unit_pwr_events_i(lsu_pwr_events | mshr_pwr_events | vb_pwr_events | snp_pwr_events),
      .unit_pwr_errors_i     (lsu_pwr_errors | mshr_pwr_errors | vb_pwr_errors | snp_pwr_errors
                            | fab_pwr_errors)
  );

  // Hold the control outputs low from the assertion of rst_ni
  // The gate takes rst_ni from the pin, so a reset asserted while the home runs reaches these
  // outputs in an ordinary timed path and not through the reset net and the clears of the flops.
  assign l1d_core_req_ready_o  = lsu_core_req_ready && rst_out_n;
  assign l1d_core_rsp_valid_o  = lsu_core_rsp_valid && rst_out_n;
  assign l1d_home_link_up_o    = fab_home_link_up && rst_out_n;
  assign l1d_home_req_valid_o  = fab_home_req_valid && rst_out_n;
  assign l1d_home_snp_credit_o = fab_home_snp_credit && rst_out_n;
  assign l1d_home_srsp_valid_o = fab_home_srsp_valid && rst_out_n;
  assign l1d_home_dat_credit_o = fab_home_dat_credit && rst_out_n;
  assign l1d_home_ack_valid_o  = fab_home_ack_valid && rst_out_n;
  assign l1d_apb_pready_o      = pwr_apb_pready && rst_out_n;
  assign l1d_apb_pslverr_o     = pwr_apb_pslverr && rst_out_n;
  assign l1d_irq_o             = pwr_irq && rst_out_n;
  assign l1d_pwr_down_ready_o  = pwr_down_ready && rst_out_n;

endmodule
