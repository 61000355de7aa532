// Load/store pipeline

module bb_lsu
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
  import bb_lsu_pkg::*;
#(
    parameter bit AMO_EN          = 1'b1,
    parameter bit SNOOP_FILTER_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Core port
    input  logic      core_lsu_req_valid_i,
    output logic      lsu_core_req_ready_o,
    input  core_req_t core_lsu_req_i,
    output logic      lsu_core_rsp_valid_o,
    output core_rsp_t lsu_core_rsp_o,

    // Tags, prediction, state and PLRU
    output logic                   lsu_arr_tag_rd_s0_o,
    output logic                   lsu_arr_tag_wr_s0_o,
    output set_t                   lsu_arr_tag_set_s0_o,
    output way_t                   lsu_arr_tag_wr_way_s0_o,
    output tag_t                   lsu_arr_tag_wr_tag_s0_o,
    input  tag_t      [  WAYS-1:0] arr_lsu_tag_s1_i,
    output set_t                   lsu_arr_pred_set_s0_o,
    output utag_t                  lsu_arr_pred_utag_s0_o,
    input  way_mask_t              arr_lsu_pred_match_s0_i,
    output set_t                   lsu_arr_state_set_s1_o,
    input  moesi_e    [  WAYS-1:0] arr_lsu_state_s1_i,
    input  logic      [PLRU_W-1:0] arr_lsu_plru_s1_i,
    output logic                   lsu_arr_state_wr_s2_o,
    output set_t                   lsu_arr_state_wr_set_s2_o,
    output way_t                   lsu_arr_state_wr_way_s2_o,
    output moesi_e                 lsu_arr_state_wr_state_s2_o,
    output logic                   lsu_arr_utag_wr_s2_o,
    output utag_t                  lsu_arr_utag_wr_utag_s2_o,
    output logic                   lsu_arr_plru_touch_s2_o,
    output set_t                   lsu_arr_plru_touch_set_s2_o,
    output way_t                   lsu_arr_plru_touch_way_s2_o,

    // Data banks
    output way_mask_t  lsu_arr_bank_pred_rd_s0_o,
    output logic       lsu_arr_bank_phased_rd_s1_o,
    output logic       lsu_arr_bank_rd_load_o,
    output bank_rd_t   lsu_arr_bank_rd_o,
    input  data_t      arr_lsu_bank_rdata_i,
    output logic       lsu_arr_bank_wr_valid_o,
    output bank_wr_t   lsu_arr_bank_wr_o,
    input  logic       arr_lsu_bank_wr_ready_i,
    output logic       lsu_arr_snp_burst_valid_s1_o,
    output burst_req_t lsu_arr_snp_burst_s1_o,
    input  logic       arr_lsu_snp_burst_busy_i,
    output logic       lsu_arr_snoop_hold_o,

    // MSHR file
    output line_addr_t    lsu_mshr_lookup_line_s1_o,
    input  logic          mshr_lsu_lookup_hit_s1_i,
    input  mshr_id_t      mshr_lsu_lookup_id_s1_i,
    input  logic          mshr_lsu_lookup_merge_ok_s1_i,
    input  way_mask_t     mshr_lsu_reserved_ways_s1_i,
    input  logic          mshr_lsu_free_i,
    output logic          lsu_mshr_alloc_valid_s1_o,
    output mshr_alloc_t   lsu_mshr_alloc_s1_o,
    output logic          lsu_mshr_merge_valid_s1_o,
    output mshr_id_t      lsu_mshr_merge_id_s1_o,
    output logic          lsu_mshr_access_valid_s1_o,
    output access_t       lsu_mshr_access_s1_o,
    input  logic          mshr_lsu_op_valid_i,
    input  mshr_op_t      mshr_lsu_op_i,
    output logic          lsu_mshr_op_ready_o,
    output logic          lsu_mshr_evict_done_s1_o,
    output mshr_id_t      lsu_mshr_evict_id_s1_o,
    output evict_result_e lsu_mshr_evict_result_s1_o,
    output logic          lsu_mshr_replay_done_s1_o,
    output mshr_id_t      lsu_mshr_replay_id_s1_o,
    output logic          lsu_mshr_line_lost_s1_o,
    output mshr_id_t      lsu_mshr_line_lost_id_s1_o,
    input  logic          mshr_lsu_rsp_valid_i,
    input  core_rsp_t     mshr_lsu_rsp_i,
    output logic          lsu_mshr_rsp_ready_o,
    input  logic          mshr_lsu_rsp_pending_i,
    input  logic          mshr_lsu_core_busy_i,
    input  logic          mshr_lsu_empty_i,
    output logic          lsu_mshr_sc_done_s2_o,
    output logic          lsu_mshr_atomic_accept_o,
    output logic          lsu_mshr_busy_s1_o,

    // Victim buffer
    output line_addr_t lsu_vb_lookup_line_s1_o,
    input  vb_lookup_t vb_lsu_lookup_s1_i,
    input  logic       vb_lsu_free_i,
    output logic       lsu_vb_alloc_valid_s2_o,
    output vb_alloc_t  lsu_vb_alloc_s2_o,

    // Snoop controller
    input  logic          snp_lsu_op_valid_i,
    input  logic          snp_lsu_op_soon_i,
    input  snoop_op_t     snp_lsu_op_i,
    output logic          lsu_snp_op_ready_o,
    output logic          lsu_snp_result_valid_s1_o,
    output snoop_result_t lsu_snp_result_s1_o,
    output logic          lsu_snp_dtag_wr_valid_o,
    output dtag_wr_t      lsu_snp_dtag_wr_o,

    // Power controller
    input  logic    pwr_lsu_port_close_i,
    input  logic    pwr_lsu_flush_active_i,
    input  logic    pwr_lsu_cg_override_i,
    output logic    lsu_pwr_idle_o,
    input  logic    pwr_lsu_flush_valid_i,
    input  set_t    pwr_lsu_flush_set_i,
    output logic    lsu_pwr_flush_ready_o,
    output logic    lsu_pwr_flush_done_s1_o,
    output logic    lsu_pwr_flush_more_s1_o,
    output events_t lsu_pwr_events_o,
    output errors_t lsu_pwr_errors_o
);

  // Store buffer
  logic                          sb_write_valid;
  logic                          sb_write_ready;
  logic                          sb_check_hit;
  data_t                         sb_check_data;
  logic                          sb_check_partial;
  logic                          sb_drain_valid;
  logic       [DWORD_ADDR_W-1:0] sb_drain_addr;
  data_t                         sb_drain_data;
  strb_t                         sb_drain_strb;
  logic                          sb_drain_issue;
  logic                          sb_drain_lost;
  logic                          sb_drain_lost_q;
  logic                          sb_drain_done;
  logic                          sb_drain_cancel;
  logic                          sb_cancel_s1;
  logic                          sb_empty;
  logic                          sb_full;
  logic                          sb_drain_s1;
  logic                          sb_clk_en;
  logic                          sb_clk;

  // Replay queue
  logic                          rq_head_valid;
  access_t                       rq_head;
  logic                          rq_empty_next;
  logic                          rq_overflow;
  logic                          rq_hold_q;
  logic                          rq_cancel_push;
  access_t                       rq_cancel_access;

  // S0
  logic                          core_fire;
  logic                          snp_grant;
  logic                          mshr_grant;
  logic                          rq_grant;
  logic                          sb_grant;
  logic                          flush_grant;
  logic                          s0_valid;
  pipe_op_t                      s0_op;
  logic                          s0_pred_read;
  logic                          s0_same_line;
  logic                          s0_follow;

  // S1
  logic                          s1_valid_d;
  logic                          s1_valid_q;
  pipe_op_t                      s1_op_q;
  logic                          s1_snoop_q;
  logic                          s1_phased_q;
  logic                          s1_install_q;
  logic                          s1_mshr_access_q;
  logic                          s0_mshr_access;
  set_t                          s1_state_set_q;
  set_t                          s1_burst_set_q;
  access_t                       s1_access;
  logic                          s1_wait;
  logic                          s1_divert;
  logic                          s1_sb_write;
  logic                          s1_rsp;
  rsp_src_e                      s1_rsp_src;
  logic                          s1_rsp_one;
  logic                          s1_rsp_err;
  logic                          s1_rsp_atomic;
  logic                          s1_rd;
  logic                          s1_wr;
  way_t                          s1_hit_way;
  s2_ctl_t                       s1_ctl;
  logic                          s1_alloc;
  logic                          s1_merge;
  logic                          s1_atomic_mshr;
  logic                          s1_burst;
  way_t                          s1_burst_way;
  logic                          s1_resv_clear_all;
  logic                          s1_resv_clear_line_valid;
  line_addr_t                    s1_resv_clear_line;
  logic                          s1_load_hit;
  logic                          s1_store_strobe_err;

  // S2, S3 and the write register
  s2_ctl_t                       s2_ctl_q;
  line_addr_t                    s2_line;
  core_op_e                      s2_op;
  logic                          s2_rsp;
  logic                          s3_valid_q;
  line_addr_t                    wr_line;
  logic                          s3_rsp;
  logic                          s3_clk_en;
  logic                          wr_valid_q;
  logic                          wr_valid_d;
  bank_wr_t                      wr_q;
  logic                          rsp_pipe;

  // Port control
  logic                          ready_d;
  logic                          ready_q;
  logic                          ready_n_set_q;
  logic                          ready_n_tag_q;
  logic                          ready_n_load_q;
  logic                          core_seen_q;
  logic                          snoop_hold_q;
  logic                          snoop_soon_q;
  logic                          atomic_busy_q;
  logic                          atomic_busy_d;
  logic                          atomic_mshr_q;
  logic                          atomic_clear;
  logic                          idle_q;
  logic                          idle_d;

  // Reservation
  logic                          resv_valid;
  line_addr_t                    resv_line;

  // Events
  events_t                       events_d;
  events_t                       events_q;
  errors_t                       errors_d;
  errors_t                       errors_q;

  // S0 arbitration and way prediction

  bb_lsu_s0 #(
      .AMO_EN         (AMO_EN),
      .SNOOP_FILTER_EN(SNOOP_FILTER_EN)
  ) u_s0 (
      .ready_i                    (ready_q),
      .ready_n_set_i              (ready_n_set_q),
      .ready_n_tag_i              (ready_n_tag_q),
      .ready_n_load_i             (ready_n_load_q),
      .core_seen_i                (core_seen_q),
      .core_lsu_req_valid_i       (core_lsu_req_valid_i),
      .core_lsu_req_i             (core_lsu_req_i),
      .snp_lsu_op_valid_i         (snp_lsu_op_valid_i),
      .snp_lsu_op_i               (snp_lsu_op_i),
      .snp_soon_i                 (snoop_soon_q),
      .lsu_snp_op_ready_o         (snp_grant),
      .mshr_lsu_op_valid_i        (mshr_lsu_op_valid_i),
      .mshr_lsu_op_i              (mshr_lsu_op_i),
      .lsu_mshr_op_ready_o        (mshr_grant),
      .mshr_lsu_core_busy_i       (mshr_lsu_core_busy_i),
      .mshr_lsu_empty_i           (mshr_lsu_empty_i),
      .pwr_lsu_flush_valid_i      (pwr_lsu_flush_valid_i),
      .pwr_lsu_flush_set_i        (pwr_lsu_flush_set_i),
      .lsu_pwr_flush_ready_o      (flush_grant),
      .rq_head_valid_i            (rq_head_valid),
      .rq_head_i                  (rq_head),
      .rq_hold_i                  (rq_hold_q),
      .rq_pop_o                   (rq_grant),
      .sb_drain_valid_i           (sb_drain_valid),
      .sb_drain_addr_i            (sb_drain_addr),
      .sb_drain_data_i            (sb_drain_data),
      .sb_drain_strb_i            (sb_drain_strb),
      .sb_empty_i                 (sb_empty),
      .sb_full_i                  (sb_full),
      .sb_drain_issue_o           (sb_drain_issue),
      .sb_drain_lost_o            (sb_drain_lost),
      .s1_valid_i                 (s1_valid_q),
      .s1_op_i                    (s1_op_q),
      .s1_snoop_i                 (s1_snoop_q),
      .s1_phased_i                (s1_phased_q),
      .s1_install_i               (s1_install_q),
      .s1_rd_i                    (s1_rd),
      .s1_hit_way_i               (s1_hit_way),
      .s2_amo_i                   (s2_ctl_q.amo),
      .s3_valid_i                 (s3_valid_q),
      .wr_valid_i                 (wr_valid_q),
      .wr_i                       (wr_q),
      .wr_line_i                  (wr_line),
      .arr_lsu_snp_burst_busy_i   (arr_lsu_snp_burst_busy_i),
      .lsu_arr_tag_rd_s0_o        (lsu_arr_tag_rd_s0_o),
      .lsu_arr_tag_wr_s0_o        (lsu_arr_tag_wr_s0_o),
      .lsu_arr_tag_set_s0_o       (lsu_arr_tag_set_s0_o),
      .lsu_arr_tag_wr_way_s0_o    (lsu_arr_tag_wr_way_s0_o),
      .lsu_arr_tag_wr_tag_s0_o    (lsu_arr_tag_wr_tag_s0_o),
      .lsu_arr_pred_set_s0_o      (lsu_arr_pred_set_s0_o),
      .lsu_arr_pred_utag_s0_o     (lsu_arr_pred_utag_s0_o),
      .arr_lsu_pred_match_s0_i    (arr_lsu_pred_match_s0_i),
      .lsu_snp_dtag_wr_valid_o    (lsu_snp_dtag_wr_valid_o),
      .lsu_snp_dtag_wr_o          (lsu_snp_dtag_wr_o),
      .lsu_arr_bank_pred_rd_s0_o  (lsu_arr_bank_pred_rd_s0_o),
      .lsu_arr_bank_phased_rd_s1_o(lsu_arr_bank_phased_rd_s1_o),
      .lsu_arr_bank_rd_load_o     (lsu_arr_bank_rd_load_o),
      .lsu_arr_bank_rd_o          (lsu_arr_bank_rd_o),
      .core_fire_o                (core_fire),
      .drain_s0_o                 (sb_grant),
      .s0_valid_o                 (s0_valid),
      .s0_op_o                    (s0_op),
      .s0_pred_read_o             (s0_pred_read)
  );

  assign lsu_snp_op_ready_o = snp_grant;
  assign lsu_mshr_op_ready_o = mshr_grant;
  assign lsu_pwr_flush_ready_o = flush_grant;

  // S0 to S1

  // A core op in S0 follows a diverted S1 op of its line into the queue, and so does every atomic
  // and FENCE, while an op to another line goes on past it
  assign s0_same_line = addr_line(s0_op.access.addr) == addr_line(s1_op_q.access.addr);
  assign s0_follow = s1_divert && s0_valid &&
      ((s0_op.src == SRC_CORE) || (s0_op.src == SRC_REPLAY)) &&
      (s0_same_line || op_is_atomic(s0_op.access.op));
  assign s1_valid_d = s0_valid && !s0_follow;

  // The S1 flags and set copies below repeat fields of the S1 op. Each copy has its own
  // consumers, so that the S1 op flops keep a small fanout. Every copy is loaded under its own
  // enable or from its own decode, which keeps synthesis from merging it back into the original.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_op_q      <= '0;
      s1_snoop_q   <= 1'b0;
      s1_phased_q  <= 1'b0;
      s1_install_q <= 1'b0;
    end else begin
      s1_valid_q   <= s1_valid_d;
      s1_snoop_q   <= snp_grant;
      s1_phased_q  <= s1_valid_d && s0_op.phased;
      s1_install_q <= lsu_arr_tag_wr_s0_o;
      if (s0_valid) begin
        s1_op_q <= s0_op;
      end
    end
  end

  // Flag an S1 op that may allocate or merge
  // The MSHR file stages the payload of such an op from this flop, because the allocation and
  // merge pulses come late from the tag compare.
  assign s0_mshr_access = (s0_op.src == SRC_FORCED) || (s0_op.src == SRC_DRAIN) ||
      (((s0_op.src == SRC_CORE) || (s0_op.src == SRC_REPLAY)) &&
       (s0_op.access.op inside {OP_LOAD, OP_LR, OP_AMO})) ||
      ((s0_op.src == SRC_MSHR) && (s0_op.mop == MOP_REPLAY) &&
       (s0_op.access.op inside {OP_LR, OP_AMO}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_mshr_access_q <= 1'b0;
    end else begin
      s1_mshr_access_q <= s1_valid_d && s0_mshr_access;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (s1_valid_d) begin
      s1_state_set_q <= lsu_arr_tag_set_s0_o;
    end
    if (snp_grant) begin
      s1_burst_set_q <= line_set(snp_lsu_op_i.line);
    end
  end

  // S1 lookup

  assign s1_access = s1_op_q.access;

  assign lsu_arr_state_set_s1_o    = s1_state_set_q;
  assign lsu_mshr_lookup_line_s1_o = addr_line(s1_access.addr);
  assign lsu_vb_lookup_line_s1_o   = addr_line(s1_access.addr);

  bb_lsu_s1 #(
      .AMO_EN(AMO_EN)
  ) u_s1 (
      .s1_valid_i                (s1_valid_q),
      .s1_op_i                   (s1_op_q),
      .arr_tag_s1_i              (arr_lsu_tag_s1_i),
      .arr_state_s1_i            (arr_lsu_state_s1_i),
      .arr_plru_s1_i             (arr_lsu_plru_s1_i),
      .mshr_hit_s1_i             (mshr_lsu_lookup_hit_s1_i),
      .mshr_id_s1_i              (mshr_lsu_lookup_id_s1_i),
      .mshr_merge_ok_s1_i        (mshr_lsu_lookup_merge_ok_s1_i),
      .mshr_reserved_ways_s1_i   (mshr_lsu_reserved_ways_s1_i),
      .mshr_free_i               (mshr_lsu_free_i),
      .mshr_core_busy_i          (mshr_lsu_core_busy_i),
      .mshr_empty_i              (mshr_lsu_empty_i),
      .vb_lookup_s1_i            (vb_lsu_lookup_s1_i),
      .vb_free_i                 (vb_lsu_free_i),
      .sb_hit_s1_i               (sb_check_hit),
      .sb_partial_s1_i           (sb_check_partial),
      .sb_write_ready_s1_i       (sb_write_ready),
      .sb_empty_i                (sb_empty),
      .resv_valid_i              (resv_valid),
      .resv_line_i               (resv_line),
      .wait_s1_o                 (s1_wait),
      .divert_s1_o               (s1_divert),
      .sb_write_s1_o             (s1_sb_write),
      .drain_done_s1_o           (sb_drain_done),
      .drain_cancel_s1_o         (sb_cancel_s1),
      .rsp_s1_o                  (s1_rsp),
      .rsp_src_s1_o              (s1_rsp_src),
      .rsp_one_s1_o              (s1_rsp_one),
      .rsp_err_s1_o              (s1_rsp_err),
      .rd_s1_o                   (s1_rd),
      .wr_s1_o                   (s1_wr),
      .hit_way_s1_o              (s1_hit_way),
      .ctl_s1_o                  (s1_ctl),
      .alloc_s1_o                (s1_alloc),
      .alloc_req_s1_o            (lsu_mshr_alloc_s1_o),
      .merge_s1_o                (s1_merge),
      .evict_done_s1_o           (lsu_mshr_evict_done_s1_o),
      .evict_result_s1_o         (lsu_mshr_evict_result_s1_o),
      .replay_done_s1_o          (lsu_mshr_replay_done_s1_o),
      .line_lost_s1_o            (lsu_mshr_line_lost_s1_o),
      .atomic_accept_s1_o        (lsu_mshr_atomic_accept_o),
      .atomic_mshr_s1_o          (s1_atomic_mshr),
      .snp_result_valid_s1_o     (lsu_snp_result_valid_s1_o),
      .snp_result_s1_o           (lsu_snp_result_s1_o),
      .burst_s1_o                (s1_burst),
      .burst_way_s1_o            (s1_burst_way),
      .flush_done_s1_o           (lsu_pwr_flush_done_s1_o),
      .flush_more_s1_o           (lsu_pwr_flush_more_s1_o),
      .resv_clear_all_s1_o       (s1_resv_clear_all),
      .resv_clear_line_valid_s1_o(s1_resv_clear_line_valid),
      .resv_clear_line_s1_o      (s1_resv_clear_line),
      .load_hit_s1_o             (s1_load_hit),
      .store_strobe_err_s1_o     (s1_store_strobe_err)
  );

  // MSHR file requests
  assign lsu_mshr_alloc_valid_s1_o = s1_alloc;
  assign lsu_mshr_merge_valid_s1_o = s1_merge;
  assign lsu_mshr_merge_id_s1_o = mshr_lsu_lookup_id_s1_i;
  assign lsu_mshr_access_valid_s1_o = s1_mshr_access_q;
  assign lsu_mshr_access_s1_o = s1_access;
  assign lsu_mshr_evict_id_s1_o = s1_op_q.mshr_id;
  assign lsu_mshr_replay_id_s1_o = s1_op_q.mshr_id;
  assign lsu_mshr_line_lost_id_s1_o = mshr_lsu_lookup_id_s1_i;

  // Flag a valid S1 for the MSHR clock gate
  // The S1 pulses to the MSHR file come late from the tag compare, so the gate takes this
  // early flop instead.
  assign lsu_mshr_busy_s1_o = s1_valid_q;

  // Snoop burst
  assign lsu_arr_snp_burst_valid_s1_o = s1_burst;
  assign lsu_arr_snp_burst_s1_o = '{set: s1_burst_set_q, way: s1_burst_way};

  // Store buffer write and check
  assign sb_write_valid = s1_sb_write;
  assign s1_rsp_atomic = op_is_atomic(s1_access.op);

  // S2, S3, write register and response register

  bb_lsu_s2 u_s2 (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .pwr_lsu_cg_override_i  (pwr_lsu_cg_override_i),
      .s1_valid_i             (s1_valid_q),
      .s1_op_i                (s1_op_q),
      .s1_snoop_i             (s1_snoop_q),
      .snp_valid_i            (snp_lsu_op_valid_i),
      .snp_line_i             (snp_lsu_op_i.line),
      .s1_ctl_i               (s1_ctl),
      .s1_rsp_i               (s1_rsp),
      .s1_rsp_src_i           (s1_rsp_src),
      .s1_rsp_one_i           (s1_rsp_one),
      .s1_rsp_err_i           (s1_rsp_err),
      .s1_wr_i                (s1_wr),
      .s1_hit_way_i           (s1_hit_way),
      .sb_check_data_i        (sb_check_data),
      .arr_lsu_bank_rdata_i   (arr_lsu_bank_rdata_i),
      .arr_lsu_bank_wr_ready_i(arr_lsu_bank_wr_ready_i),
      .lsu_arr_bank_wr_valid_o(wr_valid_q),
      .lsu_arr_bank_wr_o      (wr_q),
      .wr_line_o              (wr_line),
      .mshr_lsu_rsp_valid_i   (mshr_lsu_rsp_valid_i),
      .mshr_lsu_rsp_i         (mshr_lsu_rsp_i),
      .lsu_core_rsp_valid_o   (lsu_core_rsp_valid_o),
      .lsu_core_rsp_o         (lsu_core_rsp_o),
      .s2_ctl_o               (s2_ctl_q),
      .s2_line_o              (s2_line),
      .s2_op_o                (s2_op),
      .s2_rsp_o               (s2_rsp),
      .s3_valid_o             (s3_valid_q),
      .s3_rsp_o               (s3_rsp),
      .s3_clk_en_o            (s3_clk_en),
      .wr_valid_next_o        (wr_valid_d),
      .rsp_pipe_o             (rsp_pipe),
      .rq_cancel_push_o       (rq_cancel_push),
      .rq_cancel_access_o     (rq_cancel_access)
  );

  assign lsu_arr_bank_wr_valid_o     = wr_valid_q;
  assign lsu_arr_bank_wr_o           = wr_q;
  assign lsu_mshr_rsp_ready_o        = !rsp_pipe;

  // S2 writes
  assign lsu_arr_state_wr_s2_o       = s2_ctl_q.state_wr;
  assign lsu_arr_state_wr_set_s2_o   = s2_ctl_q.set;
  assign lsu_arr_state_wr_way_s2_o   = s2_ctl_q.way;
  assign lsu_arr_state_wr_state_s2_o = s2_ctl_q.state;
  assign lsu_arr_utag_wr_s2_o        = s2_ctl_q.utag_wr;
  assign lsu_arr_utag_wr_utag_s2_o   = s2_ctl_q.utag;
  assign lsu_arr_plru_touch_s2_o     = s2_ctl_q.plru_touch;
  assign lsu_arr_plru_touch_set_s2_o = s2_ctl_q.set;
  assign lsu_arr_plru_touch_way_s2_o = s2_ctl_q.way;
  assign lsu_vb_alloc_valid_s2_o     = s2_ctl_q.vb_alloc;
  assign lsu_vb_alloc_s2_o           = s2_ctl_q.vb;
  assign lsu_mshr_sc_done_s2_o       = s2_ctl_q.sc_done;

  // Replay queue and reservation

  bb_replay_queue u_replay_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .head_valid_o   (rq_head_valid),
      .head_o         (rq_head),
      .pop_i          (rq_grant),
      .cancel_push_i  (rq_cancel_push),
      .cancel_access_i(rq_cancel_access),
      .divert_push_i  (s1_divert),
      .divert_access_i(s1_access),
      .follow_push_i  (s0_follow),
      .follow_access_i(s0_op.access),
      .empty_next_o   (rq_empty_next),
      .overflow_o     (rq_overflow)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_hold_q <= 1'b0;
    end else begin
      rq_hold_q <= s1_divert;
    end
  end

  bb_lr_reservation u_lr_reservation (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .set_i             (s2_ctl_q.lr_set),
      .set_line_i        (s2_line),
      .clear_all_i       (s1_resv_clear_all || pwr_lsu_flush_active_i),
      .clear_line_valid_i(s1_resv_clear_line_valid),
      .clear_line_i      (s1_resv_clear_line),
      .valid_o           (resv_valid),
      .line_o            (resv_line)
  );

  // Store buffer

  // Cancel a drain that lost its open slot to the core
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_drain_lost_q <= 1'b0;
    end else begin
      sb_drain_lost_q <= sb_drain_lost;
    end
  end

  assign sb_drain_cancel = sb_cancel_s1 || sb_drain_lost_q;

  // Clock the buffer for a write, while an entry waits to drain and while a drain is in S1 or
  // cancelled. The S1 term stands for the drain done and cancel pulses, which come late from
  // the tag compare.
  assign sb_drain_s1 = s1_valid_q && ((s1_op_q.src == SRC_FORCED) || (s1_op_q.src == SRC_DRAIN));
  assign sb_clk_en = sb_write_valid || sb_drain_valid || sb_drain_s1 || sb_drain_lost_q ||
      pwr_lsu_cg_override_i || !rst_ni;

  bb_clock_gate u_sb_clock_gate (
      .clk_i    (clk_i),
      .en_i     (sb_clk_en),
      .test_en_i(1'b0),
      .clk_o    (sb_clk)
  );

  bb_store_buffer u_store_buffer (
      .clk_i                 (sb_clk),
      .rst_ni                (rst_ni),
      .lsu_sb_write_valid_i  (sb_write_valid),
      .lsu_sb_write_addr_i   (s1_access.addr[PADDR_W-1:3]),
      .lsu_sb_write_data_i   (s1_access.data),
      .lsu_sb_write_strb_i   (s1_access.strb),
      .sb_lsu_write_ready_o  (sb_write_ready),
      .lsu_sb_check_addr_i   (s1_access.addr[PADDR_W-1:3]),
      .lsu_sb_check_strb_i   (s1_access.strb),
      .sb_lsu_check_hit_o    (sb_check_hit),
      .sb_lsu_check_data_o   (sb_check_data),
      .sb_lsu_check_partial_o(sb_check_partial),
      .sb_lsu_drain_valid_o  (sb_drain_valid),
      .sb_lsu_drain_addr_o   (sb_drain_addr),
      .sb_lsu_drain_data_o   (sb_drain_data),
      .sb_lsu_drain_strb_o   (sb_drain_strb),
      .lsu_sb_drain_issue_i  (sb_drain_issue),
      .lsu_sb_drain_done_i   (sb_drain_done),
      .lsu_sb_drain_cancel_i (sb_drain_cancel),
      .sb_lsu_empty_o        (sb_empty),
      .sb_lsu_full_o         (sb_full)
  );

  // Core port control

  // Close the port from an atomic or FENCE until its response
  assign atomic_clear = (s1_rsp && s1_rsp_atomic) || (s2_rsp && (s2_op == OP_LR)) ||
      s3_rsp || (atomic_mshr_q && mshr_lsu_rsp_valid_i && !rsp_pipe);
  assign atomic_busy_d = (core_fire && op_is_atomic(
      core_lsu_req_i.op
  )) || (atomic_busy_q && !atomic_clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_busy_q <= 1'b0;
      atomic_mshr_q <= 1'b0;
    end else begin
      atomic_busy_q <= atomic_busy_d;
      if (s1_atomic_mshr || atomic_clear) begin
        atomic_mshr_q <= s1_atomic_mshr;
      end
    end
  end

  // Ready never looks at this cycle's request. A late answer waiting in the MSHR file closes
  // the port for a cycle so that the answer reaches the response register. An op issued from
  // the replay queue keeps the port closed in the next cycle, while S1 decides whether it waits
  // again, so that no core op is accepted behind it and made to follow it back into the queue.
  assign ready_d = !pwr_lsu_port_close_i && rq_empty_next && !rq_grant && !snp_lsu_op_valid_i &&
      !snp_lsu_op_soon_i && !mshr_lsu_op_valid_i && !mshr_lsu_rsp_pending_i && !sb_full &&
      !(s0_valid && s0_op.phased) && !s1_snoop_q && !arr_lsu_snp_burst_busy_i && !atomic_busy_d;

  // Register ready, and remember whether the core sent anything, which decides whether a drain
  // may bid for an open slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      core_seen_q <= 1'b0;
    end else begin
      ready_q     <= ready_d;
      core_seen_q <= core_lsu_req_valid_i;
    end
  end

  // Keep inverted copies of ready for the prediction select
  // The set select, the tag select and the load flag each get their own copy to split the
  // fanout on the prediction path. The copies are inverted so that synthesis does not merge them
  // with the ready flop, and the keep attribute stops it merging them with each other.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_n_set_q  <= 1'b1;
      ready_n_tag_q  <= 1'b1;
      ready_n_load_q <= 1'b1;
    end else begin
      ready_n_set_q  <= !ready_d;
      ready_n_tag_q  <= !ready_d;
      ready_n_load_q <= !ready_d;
    end
  end

  assign lsu_core_req_ready_o = ready_q;

  // Hold installs while a snoop op is announced, waits, or is in S0 or S1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_hold_q <= 1'b0;
    end else begin
      snoop_hold_q <= snp_lsu_op_soon_i || snp_lsu_op_valid_i;
    end
  end

  // Keep S0 free in the cycle after an announce
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_soon_q <= 1'b0;
    end else begin
      snoop_soon_q <= snp_lsu_op_soon_i;
    end
  end

  assign lsu_arr_snoop_hold_o = snoop_hold_q;

  // Report idle only with the port shut and nothing in flight
  assign idle_d = !ready_d && rq_empty_next && !s0_valid && !s1_valid_q && (s2_ctl_q == '0) &&
      !s3_valid_q && !wr_valid_d && sb_empty && !atomic_busy_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= idle_d;
    end
  end

  assign lsu_pwr_idle_o = idle_q;

  // Events and errors

  always_comb begin
    events_d                = '0;
    events_d.load           = core_fire && (core_lsu_req_i.op == OP_LOAD);
    events_d.store          = core_fire && (core_lsu_req_i.op == OP_STORE);
    events_d.load_hit       = s1_load_hit;
    events_d.miss           = s1_alloc;
    events_d.phased_load    = s1_rd && (s1_access.op == OP_LOAD);
    events_d.load_bank_read = lsu_arr_bank_rd_load_o;
    errors_d                = '0;
    errors_d.store_strobe   = s1_store_strobe_err;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      errors_q <= '0;
    end else begin
      events_q <= events_d;
      errors_q <= errors_d;
    end
  end

  assign lsu_pwr_events_o = events_q;
  assign lsu_pwr_errors_o = errors_q;

endmodule
