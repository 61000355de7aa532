// Clock gating assertions

// The checker samples the asynchronous reset in its properties.
/* verilator lint_off SYNCASYNCNET */
module bb_clock_gating_checker
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Enables
    input logic pwr_cg_override,
    input logic mshr_clk_en,
    input logic vb_clk_en,
    input logic snp_clk_en,
    input logic fab_clk_en,
    input logic sb_clk_en,
    input logic s3_clk_en,
    input logic count_clk_en,

    // MSHR file
    input logic lsu_mshr_alloc_valid_s1,
    input logic lsu_mshr_merge_valid_s1,
    input logic lsu_mshr_access_valid_s1,
    input logic lsu_mshr_evict_done_s1,
    input logic lsu_mshr_replay_done_s1,
    input logic lsu_mshr_line_lost_s1,
    input logic lsu_mshr_sc_done_s2,
    input logic lsu_mshr_atomic_accept,
    input logic mshr_lsu_op_valid,
    input logic lsu_mshr_op_ready,
    input logic mshr_lsu_rsp_valid,
    input logic lsu_mshr_rsp_ready,
    input logic mshr_arr_inst_valid,
    input logic arr_mshr_inst_done_valid,
    input logic vb_mshr_copy_done_valid,
    input logic mshr_fab_req_valid,
    input logic fab_mshr_req_ready,
    input logic mshr_fab_ack_valid,
    input logic fab_mshr_ack_ready,
    input logic fab_mshr_dat_valid,

    // Victim buffer
    input logic lsu_vb_alloc_valid_s2,
    input logic vb_arr_copy_valid,
    input logic arr_vb_copy_ready,
    input logic arr_vb_beat_valid,
    input logic snp_vb_lock_valid,
    input logic vb_fab_req_valid,
    input logic fab_vb_req_ready,
    input logic fab_vb_dat_valid,

    // Snoop controller
    input logic fab_snp_valid,
    input logic snp_lsu_op_valid,
    input logic lsu_snp_op_ready,
    input logic lsu_snp_result_valid_s1,
    input logic lsu_snp_dtag_wr_valid,
    input logic arr_snp_beat_valid,
    input logic snp_fab_srsp_valid,
    input logic fab_snp_srsp_ready,

    // Fabric port
    input logic home_l1d_link_up_i,
    input logic l1d_home_link_up_o,
    input logic fab_pwr_link_ready,
    input logic home_l1d_req_credit_i,
    input logic home_l1d_srsp_credit_i,
    input logic home_l1d_ack_credit_i,
    input logic home_l1d_snp_valid_i,
    input logic home_l1d_dat_valid_i,
    input logic pwr_fab_req_valid,
    input logic snp_fab_credit,

    // Store buffer and AMO ALU stage
    input logic sb_write_valid,
    input logic sb_drain_issue,
    input logic sb_drain_done,
    input logic sb_drain_cancel,
    input logic s2_amo,
    input logic s3_valid_q,

    // Event counters
    input events_t                       unit_pwr_events,
    input logic    [$bits(events_t)-1:0] count_clear
);

  logic in_reset;

  // Disable the checks in reset
  assign in_reset = !rst_ni;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (in_reset);

  // Open every gate under the override
  a_override :
  assert property (pwr_cg_override |-> mshr_clk_en && vb_clk_en && snp_clk_en && fab_clk_en
                                       && sb_clk_en && s3_clk_en && count_clk_en);

  // MSHR file
  a_mshr_alloc :
  assert property (lsu_mshr_alloc_valid_s1 |-> mshr_clk_en);
  a_mshr_merge :
  assert property (lsu_mshr_merge_valid_s1 |-> mshr_clk_en);
  a_mshr_access :
  assert property (lsu_mshr_access_valid_s1 |-> mshr_clk_en);
  a_mshr_evict_done :
  assert property (lsu_mshr_evict_done_s1 |-> mshr_clk_en);
  a_mshr_replay_done :
  assert property (lsu_mshr_replay_done_s1 |-> mshr_clk_en);
  a_mshr_line_lost :
  assert property (lsu_mshr_line_lost_s1 |-> mshr_clk_en);
  a_mshr_sc_done :
  assert property (lsu_mshr_sc_done_s2 |-> mshr_clk_en);
  a_mshr_atomic_accept :
  assert property (lsu_mshr_atomic_accept |-> mshr_clk_en);
  a_mshr_op :
  assert property (mshr_lsu_op_valid && lsu_mshr_op_ready |-> mshr_clk_en);
  a_mshr_rsp :
  assert property (mshr_lsu_rsp_valid && lsu_mshr_rsp_ready |-> mshr_clk_en);
  a_mshr_install_push :
  assert property (mshr_arr_inst_valid |-> mshr_clk_en);
  a_mshr_install_done :
  assert property (arr_mshr_inst_done_valid |-> mshr_clk_en);
  a_mshr_copy_done :
  assert property (vb_mshr_copy_done_valid |-> mshr_clk_en);
  a_mshr_req :
  assert property (mshr_fab_req_valid && fab_mshr_req_ready |-> mshr_clk_en);
  a_mshr_ack :
  assert property (mshr_fab_ack_valid && fab_mshr_ack_ready |-> mshr_clk_en);
  a_mshr_dat :
  assert property (fab_mshr_dat_valid |-> mshr_clk_en);

  // Victim buffer
  a_vb_alloc :
  assert property (lsu_vb_alloc_valid_s2 |-> vb_clk_en);
  a_vb_copy :
  assert property (vb_arr_copy_valid && arr_vb_copy_ready |-> vb_clk_en);
  a_vb_beat :
  assert property (arr_vb_beat_valid |-> vb_clk_en);
  a_vb_lock :
  assert property (snp_vb_lock_valid |-> vb_clk_en);
  a_vb_req :
  assert property (vb_fab_req_valid && fab_vb_req_ready |-> vb_clk_en);
  a_vb_dat :
  assert property (fab_vb_dat_valid |-> vb_clk_en);

  // Snoop controller
  a_snp_flit :
  assert property (fab_snp_valid |-> snp_clk_en);
  a_snp_dtag_write :
  assert property (lsu_snp_dtag_wr_valid |-> snp_clk_en);
  a_snp_op :
  assert property (snp_lsu_op_valid && lsu_snp_op_ready |-> snp_clk_en);
  a_snp_result :
  assert property (lsu_snp_result_valid_s1 |-> snp_clk_en);
  a_snp_beat :
  assert property (arr_snp_beat_valid |-> snp_clk_en);
  a_snp_srsp :
  assert property (snp_fab_srsp_valid && fab_snp_srsp_ready |-> snp_clk_en);

  // Fabric port
  a_fab_link :
  assert property ((!l1d_home_link_up_o
                    || (fab_pwr_link_ready != (l1d_home_link_up_o && home_l1d_link_up_i)))
                   |-> fab_clk_en);
  a_fab_req_credit :
  assert property (home_l1d_req_credit_i |-> fab_clk_en);
  a_fab_srsp_credit :
  assert property (home_l1d_srsp_credit_i |-> fab_clk_en);
  a_fab_ack_credit :
  assert property (home_l1d_ack_credit_i |-> fab_clk_en);
  a_fab_snp :
  assert property (home_l1d_snp_valid_i |-> fab_clk_en);
  a_fab_dat :
  assert property (home_l1d_dat_valid_i |-> fab_clk_en);
  a_fab_mshr_req :
  assert property (mshr_fab_req_valid |-> fab_clk_en);
  a_fab_vb_req :
  assert property (vb_fab_req_valid |-> fab_clk_en);
  a_fab_pwr_req :
  assert property (pwr_fab_req_valid |-> fab_clk_en);
  a_fab_ack :
  assert property (mshr_fab_ack_valid |-> fab_clk_en);
  a_fab_srsp :
  assert property (snp_fab_srsp_valid |-> fab_clk_en);
  a_fab_snp_credit :
  assert property (snp_fab_credit |-> fab_clk_en);

  // Store buffer
  a_sb_write :
  assert property (sb_write_valid |-> sb_clk_en);
  a_sb_drain_issue :
  assert property (sb_drain_issue |-> sb_clk_en);
  a_sb_drain_done :
  assert property (sb_drain_done |-> sb_clk_en);
  a_sb_drain_cancel :
  assert property (sb_drain_cancel |-> sb_clk_en);

  // AMO ALU stage
  a_s3_enter :
  assert property (s2_amo |-> s3_clk_en);
  a_s3_leave :
  assert property (s3_valid_q |-> s3_clk_en);

  // Event counters
  a_count_event :
  assert property ((unit_pwr_events != '0) |-> count_clk_en);
  a_count_clear :
  assert property ((count_clear != '0) |-> count_clk_en);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind bb_l1d bb_clock_gating_checker u_clock_gating_checker (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_sync_n),
    .pwr_cg_override         (pwr_cg_override),
    .mshr_clk_en             (mshr_clk_en),
    .vb_clk_en               (vb_clk_en),
    .snp_clk_en              (snp_clk_en),
    .fab_clk_en              (fab_clk_en),
    .sb_clk_en               (u_lsu.sb_clk_en),
    .s3_clk_en               (u_lsu.s3_clk_en),
    .count_clk_en            (u_power_ctrl.count_clk_en),
    .lsu_mshr_alloc_valid_s1 (lsu_mshr_alloc_valid_s1),
    .lsu_mshr_merge_valid_s1 (lsu_mshr_merge_valid_s1),
    .lsu_mshr_access_valid_s1(lsu_mshr_access_valid_s1),
    .lsu_mshr_evict_done_s1  (lsu_mshr_evict_done_s1),
    .lsu_mshr_replay_done_s1 (lsu_mshr_replay_done_s1),
    .lsu_mshr_line_lost_s1   (lsu_mshr_line_lost_s1),
    .lsu_mshr_sc_done_s2     (lsu_mshr_sc_done_s2),
    .lsu_mshr_atomic_accept  (lsu_mshr_atomic_accept),
    .mshr_lsu_op_valid       (mshr_lsu_op_valid),
    .lsu_mshr_op_ready       (lsu_mshr_op_ready),
    .mshr_lsu_rsp_valid      (mshr_lsu_rsp_valid),
    .lsu_mshr_rsp_ready      (lsu_mshr_rsp_ready),
    .mshr_arr_inst_valid     (mshr_arr_inst_valid),
    .arr_mshr_inst_done_valid(arr_mshr_inst_done_valid),
    .vb_mshr_copy_done_valid (vb_mshr_copy_done_valid),
    .mshr_fab_req_valid      (mshr_fab_req_valid),
    .fab_mshr_req_ready      (fab_mshr_req_ready),
    .mshr_fab_ack_valid      (mshr_fab_ack_valid),
    .fab_mshr_ack_ready      (fab_mshr_ack_ready),
    .fab_mshr_dat_valid      (fab_mshr_dat_valid),
    .lsu_vb_alloc_valid_s2   (lsu_vb_alloc_valid_s2),
    .vb_arr_copy_valid       (vb_arr_copy_valid),
    .arr_vb_copy_ready       (arr_vb_copy_ready),
    .arr_vb_beat_valid       (arr_vb_beat_valid),
    .snp_vb_lock_valid       (snp_vb_lock_valid),
    .vb_fab_req_valid        (vb_fab_req_valid),
    .fab_vb_req_ready        (fab_vb_req_ready),
    .fab_vb_dat_valid        (fab_vb_dat_valid),
    .fab_snp_valid           (fab_snp_valid),
    .snp_lsu_op_valid        (snp_lsu_op_valid),
    .lsu_snp_op_ready        (lsu_snp_op_ready),
    .lsu_snp_result_valid_s1 (lsu_snp_result_valid_s1),
    .lsu_snp_dtag_wr_valid   (lsu_snp_dtag_wr_valid),
    .arr_snp_beat_valid      (arr_snp_beat_valid),
    .snp_fab_srsp_valid      (snp_fab_srsp_valid),
    .fab_snp_srsp_ready      (fab_snp_srsp_ready),
    .home_l1d_link_up_i      (home_l1d_link_up_i),
    .l1d_home_link_up_o      (l1d_home_link_up_o),
    .fab_pwr_link_ready      (fab_pwr_link_ready),
    .home_l1d_req_credit_i   (home_l1d_req_credit_i),
    .home_l1d_srsp_credit_i  (home_l1d_srsp_credit_i),
    .home_l1d_ack_credit_i   (home_l1d_ack_credit_i),
    .home_l1d_snp_valid_i    (home_l1d_snp_valid_i),
    .home_l1d_dat_valid_i    (home_l1d_dat_valid_i),
    .pwr_fab_req_valid       (pwr_fab_req_valid),
    .snp_fab_credit          (snp_fab_credit),
    .sb_write_valid          (u_lsu.sb_write_valid),
    .sb_drain_issue          (u_lsu.sb_drain_issue),
    .sb_drain_done           (u_lsu.sb_drain_done),
    .sb_drain_cancel         (u_lsu.sb_drain_cancel),
    .s2_amo                  (u_lsu.s2_ctl_q.amo),
    .s3_valid_q              (u_lsu.s3_valid_q),
    .unit_pwr_events         (lsu_pwr_events | mshr_pwr_events | vb_pwr_events | snp_pwr_events),
    .count_clear             (u_power_ctrl.count_clear)
);
