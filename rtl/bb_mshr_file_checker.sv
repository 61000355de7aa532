// Bushbaby-L1D MSHR file assertions

module bb_mshr_file_checker
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic clk_i,
    // The checker samples the asynchronous reset synchronously to disable its assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Ports of the MSHR file
    input logic          lsu_mshr_alloc_valid_s1_i,
    input req_msg_e      alloc_msg,
    input logic          alloc_way_valid,
    input moesi_e        alloc_line_state,
    input logic          lsu_mshr_merge_valid_s1_i,
    input mshr_id_t      lsu_mshr_merge_id_s1_i,
    input logic          lsu_mshr_access_valid_s1_i,
    input access_t       lsu_mshr_access_s1_i,
    input access_t       alloc_access,
    input logic          mshr_lsu_op_valid_o,
    input mshr_op_t      mshr_lsu_op_o,
    input logic          lsu_mshr_op_ready_i,
    input logic          lsu_mshr_replay_done_s1_i,
    input mshr_id_t      lsu_mshr_replay_id_s1_i,
    input logic          mshr_arr_inst_valid_o,
    input mshr_id_t      mshr_arr_inst_id,
    input logic          mshr_arr_inst_last,
    input way_t          mshr_arr_inst_way,
    input bank_row_t     mshr_arr_inst_row,
    input logic          arr_mshr_inst_done_valid_i,
    input install_done_t arr_mshr_inst_done_i,
    input logic          mshr_lsu_rsp_valid_o,
    input logic          mshr_lsu_rsp_err,
    input logic          mshr_lsu_rsp_pending_o,
    input logic          lsu_mshr_rsp_ready_i,
    input logic          mshr_fab_req_valid_o,
    input req_flit_t     mshr_fab_req_o,
    input logic          fab_mshr_req_ready_i,
    input logic          fab_mshr_req_sent_i,
    input mshr_id_t      fab_mshr_req_sent_id_i,
    input logic          fab_mshr_dat_valid_i,
    input logic          mshr_fab_ack_valid_o,
    input ack_flit_t     mshr_fab_ack_o,
    input logic          fab_mshr_ack_ready_i,

    // Entry state
    input logic       [MSHRS-1:0]                 entry_active,
    input logic       [MSHRS-1:0]                 entry_active_next,
    input line_addr_t [MSHRS-1:0]                 entry_line,
    input logic       [MSHRS-1:0]                 entry_merge_ok,
    input logic       [MSHRS-1:0]                 entry_way_reserved,
    input set_t       [MSHRS-1:0]                 entry_set,
    input way_t       [MSHRS-1:0]                 entry_way,
    input logic       [MSHRS-1:0]                 entry_expect_fill,
    input logic       [MSHRS-1:0]                 entry_expect_grant,
    input logic       [MSHRS-1:0]                 entry_expect_atomic,
    input logic       [MSHRS-1:0][    DWORDS-1:0] entry_present,
    input logic       [MSHRS-1:0][MSHR_SLOTS-1:0] entry_slot_valid,
    input logic       [MSHRS-1:0][MSHR_SLOTS-1:0] entry_slot_done,
    input logic       [MSHRS-1:0][MSHR_SLOTS-1:0] entry_slot_issued,
    input logic       [MSHRS-1:0]                 entry_ack_retire,
    input logic       [MSHRS-1:0]                 alloc_valid,
    input logic       [MSHRS-1:0]                 merge_valid,
    input logic       [MSHRS-1:0]                 stage,
    input logic       [MSHRS-1:0]                 ack_taken,
    input logic       [MSHRS-1:0]                 req_taken,
    input logic       [MSHRS-1:0]                 entry_req_valid,
    input req_flit_t  [MSHRS-1:0]                 entry_req,

    // Fill buffer and op register
    input logic                       dat_write,
    input logic                       dat_row_write,
    input logic                       dat_accept,
    input logic                       dat_err,
    input logic                       dat_is_fill,
    input mshr_id_t                   dat_id,
    input dword_t                     dat_beat,
    input logic     [MSHR_SLOT_W-1:0] op_slot_q,

    // Install sequencer and port B
    input logic [INSTALL_SLOT_W:0] queue_free_q,
    input logic                    install_portb_read,
    input logic                    answer_read,
    input logic                    dat_answer,

    // Late answer and acknowledgement registers
    input logic     answer_valid_q,
    input logic     answer_read_q,
    input logic     answer_load,
    input logic     answer_fire,
    input core_id_t answer_id_q,
    input logic     answer_err_q,
    input data_t    answer_data_q,
    input mshr_id_t late_last_q,
    input logic     ack_valid_q,
    input logic     ack_shared_q,
    input mshr_id_t ack_owner_q,

    // Held acknowledgement
    input logic                     held_valid_q,
    input logic                     held_release_q,
    input logic [LR_ACK_HOLD_W-1:0] held_count_q,
    input logic                     held_capture,
    input logic                     held_to_ack,
    input logic                     ack_free
);

  localparam int unsigned COUNT_W = INSTALL_SLOT_W + 2;

  typedef logic [COUNT_W-1:0] count_t;

  localparam int unsigned SHADOW_SLOTS = 2 * INSTALL_SLOTS;
  localparam int unsigned SHADOW_W = $clog2(SHADOW_SLOTS);

  typedef logic [SHADOW_W-1:0] shadow_slot_t;

  count_t                                            queued_q;
  install_done_t [SHADOW_SLOTS-1:0]                  shadow_q;
  shadow_slot_t                                      shadow_head_q;
  shadow_slot_t                                      shadow_tail_q;
  logic          [       MSHRS-1:0]                  replay_seen_q;
  logic          [       MSHRS-1:0][MSHR_SLOT_W-1:0] replay_last_q;
  logic          [       MSHRS-1:0]                  granted_q;
  logic          [       MSHRS-1:0]                  shared_install_q;
  logic          [       MSHRS-1:0]                  req_queued_q;
  logic          [       MSHRS-1:0]                  req_left_q;
  logic          [       MSHRS-1:0]                  fill_failed_q;
  logic                                              fill_failing;
  mshr_id_t                                          rsp_owner;
  logic                                              op_fire;
  logic          [  MSHR_SLOTS-1:0]                  slot_one;
  mshr_id_t                                          op_id;
  line_addr_t                                        access_line;

  assign slot_one = MSHR_SLOTS'(1);
  assign access_line = addr_line(lsu_mshr_access_s1_i.addr);
  assign op_fire = mshr_lsu_op_valid_o && lsu_mshr_op_ready_i;
  assign op_id = mshr_lsu_op_o.id;

  // Track replays and installs of each entry since its allocation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_seen_q    <= '0;
      replay_last_q    <= '0;
      granted_q        <= '0;
      shared_install_q <= '0;
    end else begin
      for (int unsigned k = 0; k < MSHRS; k++) begin
        if (alloc_valid[k]) begin
          replay_seen_q[k]    <= 1'b0;
          granted_q[k]        <= 1'b0;
          shared_install_q[k] <= 1'b0;
        end
      end
      if (op_fire && mshr_lsu_op_o.kind == MOP_REPLAY) begin
        replay_seen_q[op_id] <= 1'b1;
        replay_last_q[op_id] <= op_slot_q;
      end
      if (op_fire && mshr_lsu_op_o.kind inside {MOP_INSTALL, MOP_GRANT}) begin
        granted_q[op_id] <= 1'b1;
        shared_install_q[op_id] <= mshr_lsu_op_o.kind == MOP_INSTALL && mshr_lsu_op_o.state == ST_S;
      end
    end
  end

  // Follow each request from the file register to its REQ flit at the port output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_queued_q <= '0;
      req_left_q   <= '0;
    end else begin
      for (int unsigned k = 0; k < MSHRS; k++) begin
        if (alloc_valid[k] || req_taken[k]) begin
          req_queued_q[k] <= req_taken[k];
          req_left_q[k]   <= 1'b0;
        end else if (fab_mshr_req_sent_i && fab_mshr_req_sent_id_i == mshr_id_t'(k)) begin
          req_queued_q[k] <= 1'b0;
          req_left_q[k]   <= 1'b1;
        end
      end
    end
  end

  // Note each MSHR whose Fill has failed
  assign fill_failing = dat_row_write && dat_err;
  assign rsp_owner = dat_answer ? dat_id : late_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_failed_q <= '0;
    end else begin
      for (int unsigned k = 0; k < MSHRS; k++) begin
        if (alloc_valid[k]) begin
          fill_failed_q[k] <= 1'b0;
        end else if (fill_failing && dat_id == mshr_id_t'(k)) begin
          fill_failed_q[k] <= 1'b1;
        end
      end
    end
  end

  // Count the beats pushed and not yet reported written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      queued_q <= queued_q + count_t'(mshr_arr_inst_valid_o) - count_t'(arr_mshr_inst_done_valid_i);
    end
  end

  // Follow the pushed beats in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_head_q <= '0;
      shadow_tail_q <= '0;
    end else begin
      if (mshr_arr_inst_valid_o) begin
        shadow_q[shadow_tail_q].id   <= mshr_arr_inst_id;
        shadow_q[shadow_tail_q].last <= mshr_arr_inst_last;
        shadow_tail_q                <= shadow_tail_q + shadow_slot_t'(1);
      end
      if (arr_mshr_inst_done_valid_i) begin
        shadow_head_q <= shadow_head_q + shadow_slot_t'(1);
      end
    end
  end

  // Handshakes
  a_op_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mshr_lsu_op_valid_o && !lsu_mshr_op_ready_i |=> mshr_lsu_op_valid_o && $stable(
      mshr_lsu_op_o
  ));

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mshr_fab_req_valid_o && !fab_mshr_req_ready_i |=>
      mshr_fab_req_valid_o && $stable(
      mshr_fab_req_o
  ));

  a_ack_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mshr_fab_ack_valid_o && !fab_mshr_ack_ready_i |=>
      mshr_fab_ack_valid_o && $stable(
      mshr_fab_ack_o
  ));

  // Install write queue credits
  a_install_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_free_q <= (INSTALL_SLOT_W + 1)'(INSTALL_SLOTS));

  a_install_credit_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    install_portb_read |-> queue_free_q != '0);

  a_install_credit_balance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_t'(queue_free_q) + count_t'(mshr_arr_inst_valid_o) + queued_q == count_t'(INSTALL_SLOTS));

  a_install_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mshr_arr_inst_valid_o |-> queued_q < count_t'(INSTALL_SLOTS));

  a_install_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arr_mshr_inst_done_valid_i |-> queued_q != '0);

  a_install_push_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mshr_arr_inst_valid_o |-> entry_active[mshr_arr_inst_id] &&
      mshr_arr_inst_way == entry_way[mshr_arr_inst_id] &&
      mshr_arr_inst_row[BANK_ROW_W-1-:SET_W] == entry_set[mshr_arr_inst_id] &&
      mshr_arr_inst_last == (mshr_arr_inst_row[DWORD_W-1:0] == dword_t'(DWORDS - 1)));

  a_install_done_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arr_mshr_inst_done_valid_i |-> arr_mshr_inst_done_i == shadow_q[shadow_head_q]);

  a_install_push_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_arr_inst_valid_o == $past(
      install_portb_read
  ));

  // Port B and the late answer register
  a_portb_one_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(answer_read && install_portb_read));

  a_answer_idle_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer_load |-> !answer_valid_q && !answer_read_q);

  a_answer_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_read_q |=> answer_valid_q);

  a_answer_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer_valid_q && !answer_fire |=>
      answer_valid_q && $stable(
      answer_id_q
  ) && $stable(
      answer_err_q
  ) && $stable(
      answer_data_q
  ));

  a_answer_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer_fire == (answer_valid_q && !dat_answer && lsu_mshr_rsp_ready_i));

  a_answer_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_lsu_rsp_pending_o == answer_valid_q);

  // Once a flit of the Fill has err, every later answer of that MSHR has err
  a_answer_after_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mshr_lsu_rsp_valid_o && !mshr_lsu_rsp_err |->
      !fill_failed_q[rsp_owner] && !(fill_failing && dat_id == rsp_owner));

  a_answer_sources :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mshr_lsu_rsp_valid_o == (dat_answer || answer_valid_q));

  // Pipeline requests
  a_alloc_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_mshr_alloc_valid_s1_i |-> !(&entry_active));

  a_alloc_has_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_mshr_alloc_valid_s1_i && alloc_msg != REQ_ATOMIC_UNCACHED |-> alloc_way_valid);

  a_upgrade_from_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_mshr_alloc_valid_s1_i && alloc_msg == REQ_UPGRADE |->
      alloc_line_state inside {ST_S, ST_O});

  a_merge_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_mshr_merge_valid_s1_i |->
      entry_active[lsu_mshr_merge_id_s1_i] && entry_merge_ok[lsu_mshr_merge_id_s1_i]);

  // Staged payload
  // An allocation or merge that finds its slot unstaged would replay a stale access.
  a_alloc_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_mshr_alloc_valid_s1_i |->
      lsu_mshr_access_valid_s1_i && (alloc_access == lsu_mshr_access_s1_i) &&
      (alloc_valid & ~stage) == '0);

  a_merge_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_mshr_merge_valid_s1_i |->
      lsu_mshr_access_valid_s1_i && (merge_valid & ~stage) == '0 &&
      entry_line[lsu_mshr_merge_id_s1_i] == access_line);

  a_replay_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_mshr_replay_done_s1_i |-> entry_slot_issued[lsu_mshr_replay_id_s1_i] != '0);

  // Fill flits
  a_fill_row_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dat_row_write |-> entry_active[dat_id] &&
      (dat_is_fill ? (entry_expect_fill[dat_id] || entry_expect_grant[dat_id]) &&
                     !entry_present[dat_id][dat_beat]
                   : entry_expect_atomic[dat_id]));

  a_fill_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dat_write |-> dat_row_write);

  // DAT is taken only from the cycle after the REQ flit of the request it answers
  a_req_sent_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fab_mshr_req_sent_i |->
      req_queued_q[fab_mshr_req_sent_id_i] && entry_active[fab_mshr_req_sent_id_i]);

  a_dat_after_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fab_mshr_dat_valid_i && (dat_accept || dat_row_write) |-> req_left_q[dat_id]);

  for (genvar k = 0; k < MSHRS; k++) begin : g_entry

    // Slots fill from slot 0 in arrival order and are never dropped
    a_slot_prefix :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((entry_slot_valid[k] + slot_one) & entry_slot_valid[k]) == '0);

    a_slot_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_active[k] && !alloc_valid[k] |=>
        (entry_slot_valid[k] & $past(
        entry_slot_valid[k]
    )) == $past(
        entry_slot_valid[k]
    ) && (entry_slot_done[k] & $past(
        entry_slot_done[k]
    )) == $past(
        entry_slot_done[k]
    ));

    a_slot_flags :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((entry_slot_done[k] | entry_slot_issued[k]) & ~entry_slot_valid[k]) == '0 &&
      (entry_slot_done[k] & entry_slot_issued[k]) == '0);

    // Replays come after the install or grant, in slot order
    a_replay_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_fire && mshr_lsu_op_o.kind == MOP_REPLAY && op_id == mshr_id_t'(k) |->
        granted_q[k] && (!replay_seen_q[k] || op_slot_q > replay_last_q[k]));

    // The acknowledgement follows retirement, or a shared install that goes on to Upgrade
    a_ack_after_retire :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_taken[k] && entry_ack_retire[k] |->
        (entry_slot_valid[k] & ~entry_slot_done[k]) == '0 && entry_slot_issued[k] == '0);

    a_ack_early_shared :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_taken[k] && !entry_ack_retire[k] |-> shared_install_q[k]);

    a_ack_frees :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_taken[k] && entry_ack_retire[k] |-> !entry_active_next[k]);

    // The Upgrade after a shared fill waits until the fabric has taken the ACK
    a_upgrade_after_ack :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_req_valid[k] && entry_req[k].msg == REQ_UPGRADE |->
        !(ack_valid_q && ack_shared_q && ack_owner_q == mshr_id_t'(k)));

    // Retirement
    a_retire_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_active[k] && !entry_active_next[k] |->
        (entry_slot_valid[k] & ~entry_slot_done[k]) == '0 && entry_slot_issued[k] == '0);

    a_retire_answered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_active[k] && !entry_active_next[k] |->
        !((answer_valid_q || answer_read_q) && late_last_q == mshr_id_t'(k)));

    for (genvar j = k + 1; j < MSHRS; j++) begin : g_pair
      a_one_entry_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(entry_active[k] && entry_active[j] && entry_line[k] == entry_line[j]));

      a_reserved_way_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(entry_way_reserved[k] && entry_way_reserved[j] && entry_set[k] == entry_set[j] &&
          entry_way[k] == entry_way[j]));
    end
  end

  // Held LR acknowledgement
  a_held_release_by_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_valid_q && !held_capture && held_count_q == LR_ACK_HOLD_W'(LR_ACK_HOLD_CYCLES - 1) |->
      held_release_q);

  a_held_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_valid_q && held_release_q && ack_free |-> held_to_ack);

  a_held_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_capture && held_valid_q |-> held_to_ack);

endmodule

bind bb_mshr_file bb_mshr_file_checker u_checker (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .lsu_mshr_alloc_valid_s1_i (lsu_mshr_alloc_valid_s1_i),
    .alloc_msg                 (lsu_mshr_alloc_s1_i.msg),
    .alloc_way_valid           (lsu_mshr_alloc_s1_i.way_valid),
    .alloc_line_state          (lsu_mshr_alloc_s1_i.line_state),
    .lsu_mshr_merge_valid_s1_i (lsu_mshr_merge_valid_s1_i),
    .lsu_mshr_merge_id_s1_i    (lsu_mshr_merge_id_s1_i),
    .lsu_mshr_access_valid_s1_i(lsu_mshr_access_valid_s1_i),
    .lsu_mshr_access_s1_i      (lsu_mshr_access_s1_i),
    .alloc_access              (lsu_mshr_alloc_s1_i.access),
    .mshr_lsu_op_valid_o       (mshr_lsu_op_valid_o),
    .mshr_lsu_op_o             (mshr_lsu_op_o),
    .lsu_mshr_op_ready_i       (lsu_mshr_op_ready_i),
    .lsu_mshr_replay_done_s1_i (lsu_mshr_replay_done_s1_i),
    .lsu_mshr_replay_id_s1_i   (lsu_mshr_replay_id_s1_i),
    .mshr_arr_inst_valid_o     (mshr_arr_inst_valid_o),
    .mshr_arr_inst_id          (mshr_arr_inst_o.id),
    .mshr_arr_inst_last        (mshr_arr_inst_o.last),
    .mshr_arr_inst_way         (mshr_arr_inst_o.way),
    .mshr_arr_inst_row         (mshr_arr_inst_o.row),
    .arr_mshr_inst_done_valid_i(arr_mshr_inst_done_valid_i),
    .arr_mshr_inst_done_i      (arr_mshr_inst_done_i),
    .mshr_lsu_rsp_valid_o      (mshr_lsu_rsp_valid_o),
    .mshr_lsu_rsp_err          (mshr_lsu_rsp_o.err),
    .mshr_lsu_rsp_pending_o    (mshr_lsu_rsp_pending_o),
    .lsu_mshr_rsp_ready_i      (lsu_mshr_rsp_ready_i),
    .mshr_fab_req_valid_o      (mshr_fab_req_valid_o),
    .mshr_fab_req_o            (mshr_fab_req_o),
    .fab_mshr_req_ready_i      (fab_mshr_req_ready_i),
    .fab_mshr_req_sent_i       (fab_mshr_req_sent_i),
    .fab_mshr_req_sent_id_i    (fab_mshr_req_sent_id_i),
    .fab_mshr_dat_valid_i      (fab_mshr_dat_valid_i),
    .mshr_fab_ack_valid_o      (mshr_fab_ack_valid_o),
    .mshr_fab_ack_o            (mshr_fab_ack_o),
    .fab_mshr_ack_ready_i      (fab_mshr_ack_ready_i),
    .entry_active              (entry_active),
    .entry_active_next         (entry_active_next),
    .entry_line                (entry_line),
    .entry_merge_ok            (entry_merge_ok),
    .entry_way_reserved        (entry_way_reserved),
    .entry_set                 (entry_set),
    .entry_way                 (entry_way),
    .entry_expect_fill         (entry_expect_fill),
    .entry_expect_grant        (entry_expect_grant),
    .entry_expect_atomic       (entry_expect_atomic),
    .entry_present             (entry_present),
    .entry_slot_valid          (entry_slot_valid),
    .entry_slot_done           (entry_slot_done),
    .entry_slot_issued         (entry_slot_issued),
    .entry_ack_retire          (entry_ack_retire),
    .alloc_valid               (alloc_valid),
    .merge_valid               (merge_valid),
    .stage                     (stage),
    .ack_taken                 (ack_taken),
    .req_taken                 (req_taken),
    .entry_req_valid           (entry_req_valid),
    .entry_req                 (entry_req),
    .dat_write                 (dat_write),
    .dat_row_write             (dat_row_write),
    .dat_accept                (dat_accept),
    .dat_err                   (fab_mshr_dat_i.err),
    .dat_is_fill               (dat_is_fill),
    .dat_id                    (dat_id),
    .dat_beat                  (dat_beat),
    .op_slot_q                 (op_slot_q),
    .queue_free_q              (u_install.queue_free_q),
    .install_portb_read        (install_portb_read),
    .answer_read               (answer_read),
    .dat_answer                (dat_answer),
    .answer_valid_q            (answer_valid_q),
    .answer_read_q             (answer_read_q),
    .answer_load               (answer_load),
    .answer_fire               (answer_fire),
    .answer_id_q               (answer_id_q),
    .answer_err_q              (answer_err_q),
    .answer_data_q             (answer_data_q),
    .late_last_q               (late_last_q),
    .ack_valid_q               (ack_valid_q),
    .ack_shared_q              (ack_shared_q),
    .ack_owner_q               (ack_owner_q),
    .held_valid_q              (held_valid_q),
    .held_release_q            (held_release_q),
    .held_count_q              (held_count_q),
    .held_capture              (held_capture),
    .held_to_ack               (held_to_ack),
    .ack_free                  (ack_free)
);
