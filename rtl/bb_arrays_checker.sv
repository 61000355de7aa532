// Array checks

module bb_arrays_checker
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Tags and state updates
  input logic lsu_arr_tag_rd_s0_i,
  input logic lsu_arr_tag_wr_s0_i,
  input logic lsu_arr_state_wr_s2_i,
  input logic lsu_arr_utag_wr_s2_i,
  input logic lsu_arr_plru_touch_s2_i,
  input set_t lsu_arr_plru_touch_set_s2_i,
  input way_t lsu_arr_plru_touch_way_s2_i,
  input logic [SETS-1:0][PLRU_W-1:0] plru_q,
  input set_t lsu_arr_state_wr_set_s2_i,
  input way_t lsu_arr_state_wr_way_s2_i,
  input moesi_e lsu_arr_state_wr_state_s2_i,
  input utag_t lsu_arr_utag_wr_utag_s2_i,

  // Way prediction lookup
  input set_t                        lsu_arr_pred_set_s0_i,
  input utag_t                       lsu_arr_pred_utag_s0_i,
  input way_mask_t                   arr_lsu_pred_match_s0_o,
  input moesi_e [SETS-1:0][WAYS-1:0] state_q,
  input utag_t  [SETS-1:0][WAYS-1:0] utag_q,

  // Bank users
  input way_mask_t lsu_arr_bank_pred_rd_s0_i,
  input logic      lsu_arr_bank_phased_rd_s1_i,
  input logic      lsu_arr_bank_rd_load_i,
  input logic      lsu_arr_bank_wr_valid_i,
  input way_t      lsu_arr_bank_wr_way_i,
  input logic      arr_lsu_bank_wr_ready_o,
  input logic      lsu_arr_snoop_hold_i,
  input logic      snp_rd_valid,
  input way_mask_t bank_snp_rd_req,
  input way_mask_t bank_pipe_rd_sel,
  input way_mask_t bank_early_we,
  input way_mask_t bank_pipe_wr_sel,
  input way_mask_t bank_inst_sel,
  input way_mask_t bank_copy_sel,

  // Install write queue
  input logic                          mshr_arr_inst_valid_i,
  input install_beat_t                 mshr_arr_inst_i,
  input logic                          arr_mshr_inst_done_valid_o,
  input install_done_t                 arr_mshr_inst_done_o,
  input logic [INSTALL_SLOT_W:0]       install_count_q,
  input install_beat_t                 install_head,
  input logic                          install_pop,

  // Burst readers
  input logic   lsu_arr_snp_burst_valid_s1_i,
  input logic   arr_lsu_snp_burst_busy_o,
  input logic   arr_snp_beat_valid_o,
  input dword_t arr_snp_beat_o_beat,
  input logic   arr_vb_beat_valid_o,
  input dword_t arr_vb_beat_o_beat,
  input logic   arr_vb_copy_ready_o
);

  localparam dword_t LAST_DWORD = dword_t'(DWORDS - 1);

  localparam int unsigned PLRU_ROOT = 0;
  localparam int unsigned PLRU_LOW_PAIR = 1;
  localparam int unsigned PLRU_HIGH_PAIR = 2;

  // Follow the tree to the next victim
  function automatic way_t plru_victim(logic [PLRU_W-1:0] bits);
    if (bits[PLRU_ROOT]) begin
      return {1'b1, bits[PLRU_HIGH_PAIR]};
    end
    return {1'b0, bits[PLRU_LOW_PAIR]};
  endfunction

  // The shadow queue is deeper than the design's, so an overflow shows as a mismatch
  localparam int unsigned SHADOW_SLOTS = 2 * INSTALL_SLOTS;
  localparam int unsigned SHADOW_W = $clog2(SHADOW_SLOTS);

  typedef logic [SHADOW_W-1:0] shadow_slot_t;

  logic   in_reset;
  install_beat_t [SHADOW_SLOTS-1:0] shadow_q;
  shadow_slot_t                     shadow_head_q;
  shadow_slot_t                     shadow_tail_q;
  logic                             popped_valid_q;
  install_done_t                    popped_beat_q;
  dword_t snp_beat_expect_q;
  dword_t copy_beat_expect_q;
  logic   plru_touched_q;
  way_mask_t pred_match_expect;
  set_t   plru_touch_set_q;
  way_t   plru_touch_way_q;

  // Track the next beat of each reader
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_beat_expect_q <= '0;
    end else if (arr_snp_beat_valid_o) begin
      snp_beat_expect_q <= arr_snp_beat_o_beat + dword_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_beat_expect_q <= '0;
    end else if (arr_vb_beat_valid_o) begin
      copy_beat_expect_q <= arr_vb_beat_o_beat + dword_t'(1);
    end
  end

  // Follow the install queue in push order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_head_q <= '0;
      shadow_tail_q <= '0;
    end else begin
      if (mshr_arr_inst_valid_i) begin
        shadow_q[shadow_tail_q] <= mshr_arr_inst_i;
        shadow_tail_q <= shadow_tail_q + shadow_slot_t'(1);
      end
      if (install_pop) begin
        shadow_head_q <= shadow_head_q + shadow_slot_t'(1);
      end
    end
  end

  // Remember the beat written last cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_valid_q      <= 1'b0;
      popped_beat_q <= '0;
    end else begin
      popped_valid_q         <= install_pop;
      popped_beat_q.id   <= install_head.id;
      popped_beat_q.last <= install_head.last;
    end
  end

  // Remember the last PLRU touch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plru_touched_q   <= 1'b0;
      plru_touch_set_q <= '0;
      plru_touch_way_q <= '0;
    end else begin
      plru_touched_q   <= lsu_arr_plru_touch_s2_i;
      plru_touch_set_q <= lsu_arr_plru_touch_set_s2_i;
      plru_touch_way_q <= lsu_arr_plru_touch_way_s2_i;
    end
  end

  // Look up the prediction as stored, with this cycle's write applied
  always_comb begin
    moesi_e [WAYS-1:0] states;
    utag_t  [WAYS-1:0] utags;
    states = state_q[lsu_arr_pred_set_s0_i];
    utags  = utag_q[lsu_arr_pred_set_s0_i];
    if (lsu_arr_state_wr_set_s2_i == lsu_arr_pred_set_s0_i) begin
      if (lsu_arr_state_wr_s2_i) begin
        states[lsu_arr_state_wr_way_s2_i] = lsu_arr_state_wr_state_s2_i;
      end
      if (lsu_arr_utag_wr_s2_i) begin
        utags[lsu_arr_state_wr_way_s2_i] = lsu_arr_utag_wr_utag_s2_i;
      end
    end
    for (int unsigned w = 0; w < WAYS; w++) begin
      pred_match_expect[w] = state_valid(states[w]) && (utags[w] == lsu_arr_pred_utag_s0_i);
    end
  end

  // Disable the checks in reset
  // A net that is both an asynchronous reset and read in disable iff draws a SYNCASYNCNET lint
  // warning, so the checks read an inverted copy.
  assign in_reset = !rst_ni;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (in_reset);

  // Tags and state updates
  a_tag_rd_wr_apart :
  assert property (!(lsu_arr_tag_rd_s0_i && lsu_arr_tag_wr_s0_i));

  a_utag_with_state :
  assert property (lsu_arr_utag_wr_s2_i |-> lsu_arr_state_wr_s2_i);

  a_plru_away_from_touch :
  assert property (plru_touched_q |-> plru_victim(plru_q[plru_touch_set_q]) != plru_touch_way_q);

  // Way prediction lookup
  a_pred_match :
  assert property (arr_lsu_pred_match_s0_o == pred_match_expect);

  // Pipeline bank access
  a_pipe_rd_one_bank :
  assert property ($onehot0(bank_pipe_rd_sel));

  a_pipe_rd_one_source :
  assert property (!(lsu_arr_bank_phased_rd_s1_i && (lsu_arr_bank_pred_rd_s0_i != '0)));

  a_pipe_rd_load :
  assert property (lsu_arr_bank_rd_load_i |-> bank_pipe_rd_sel != '0);

  a_pipe_rd_no_snoop_bank :
  assert property ((bank_pipe_rd_sel & bank_snp_rd_req) == '0);

  a_bank_we_granted :
  assert property ((bank_early_we & ~lsu_arr_bank_pred_rd_s0_i) ==
                   (bank_pipe_wr_sel | bank_inst_sel));

  a_pipe_wr_done :
  assert property (lsu_arr_bank_wr_valid_i && arr_lsu_bank_wr_ready_o |->
                   bank_pipe_wr_sel[lsu_arr_bank_wr_way_i]);

  // Install write queue
  a_install_push_room :
  assert property (mshr_arr_inst_valid_i |-> install_count_q < (INSTALL_SLOT_W + 1)'(INSTALL_SLOTS));

  a_install_pop_head :
  assert property (install_pop |-> install_count_q != '0 && $onehot(bank_inst_sel) &&
                   bank_inst_sel[install_head.way]);

  a_install_order :
  assert property (install_pop |-> install_head == shadow_q[shadow_head_q]);

  a_install_done_once :
  assert property (arr_mshr_inst_done_valid_o == popped_valid_q);

  a_install_done_beat :
  assert property (arr_mshr_inst_done_valid_o |-> arr_mshr_inst_done_o == popped_beat_q);

  a_install_no_snoop_hold :
  assert property (|bank_inst_sel |-> !lsu_arr_snoop_hold_i);

  a_install_no_snoop_burst :
  assert property (|bank_inst_sel |-> !snp_rd_valid);

  // One user per bank and cycle
  for (genvar way = 0; way < WAYS; way++) begin : g_bank
    a_bank_one_user :
    assert property ($onehot0(
      {
        bank_snp_rd_req[way],
        bank_pipe_rd_sel[way],
        bank_pipe_wr_sel[way],
        bank_inst_sel[way],
        bank_copy_sel[way]
      }
    ));
  end

  // Snoop burst
  a_snp_start_idle :
  assert property (lsu_arr_snp_burst_valid_s1_i |-> !arr_lsu_snp_burst_busy_o);

  a_snp_beat_order :
  assert property (arr_snp_beat_valid_o |-> arr_snp_beat_o_beat == snp_beat_expect_q);

  a_snp_beat_no_pause :
  assert property (arr_snp_beat_valid_o && (arr_snp_beat_o_beat != LAST_DWORD) |=>
                   arr_snp_beat_valid_o);

  // Victim copy
  a_copy_beat_order :
  assert property (arr_vb_beat_valid_o |-> arr_vb_beat_o_beat == copy_beat_expect_q);

  a_copy_ready_idle :
  assert property (arr_vb_copy_ready_o && arr_vb_beat_valid_o |-> arr_vb_beat_o_beat == LAST_DWORD);

endmodule

bind bb_arrays bb_arrays_checker u_arrays_checker (
  .clk_i                       (clk_i),
  .rst_ni                      (rst_ni),
  .lsu_arr_tag_rd_s0_i         (lsu_arr_tag_rd_s0_i),
  .lsu_arr_tag_wr_s0_i         (lsu_arr_tag_wr_s0_i),
  .lsu_arr_state_wr_s2_i       (lsu_arr_state_wr_s2_i),
  .lsu_arr_utag_wr_s2_i        (lsu_arr_utag_wr_s2_i),
  .lsu_arr_plru_touch_s2_i     (lsu_arr_plru_touch_s2_i),
  .lsu_arr_plru_touch_set_s2_i (lsu_arr_plru_touch_set_s2_i),
  .lsu_arr_plru_touch_way_s2_i (lsu_arr_plru_touch_way_s2_i),
  .plru_q                      (plru_q),
  .lsu_arr_state_wr_set_s2_i   (lsu_arr_state_wr_set_s2_i),
  .lsu_arr_state_wr_way_s2_i   (lsu_arr_state_wr_way_s2_i),
  .lsu_arr_state_wr_state_s2_i (lsu_arr_state_wr_state_s2_i),
  .lsu_arr_utag_wr_utag_s2_i   (lsu_arr_utag_wr_utag_s2_i),
  .lsu_arr_pred_set_s0_i       (lsu_arr_pred_set_s0_i),
  .lsu_arr_pred_utag_s0_i      (lsu_arr_pred_utag_s0_i),
  .arr_lsu_pred_match_s0_o     (arr_lsu_pred_match_s0_o),
  .state_q                     (state_q),
  .utag_q                      (utag_q),
  .lsu_arr_bank_pred_rd_s0_i   (lsu_arr_bank_pred_rd_s0_i),
  .lsu_arr_bank_phased_rd_s1_i (lsu_arr_bank_phased_rd_s1_i),
  .lsu_arr_bank_rd_load_i      (lsu_arr_bank_rd_load_i),
  .lsu_arr_bank_wr_valid_i     (lsu_arr_bank_wr_valid_i),
  .lsu_arr_bank_wr_way_i       (lsu_arr_bank_wr_i.way),
  .arr_lsu_bank_wr_ready_o     (arr_lsu_bank_wr_ready_o),
  .lsu_arr_snoop_hold_i        (lsu_arr_snoop_hold_i),
  .snp_rd_valid                (snp_rd_valid),
  .bank_snp_rd_req             (bank_snp_rd_req),
  .bank_pipe_rd_sel            (bank_pipe_rd_sel),
  .bank_early_we               (bank_early_we),
  .bank_pipe_wr_sel            (bank_pipe_wr_sel),
  .bank_inst_sel               (bank_inst_sel),
  .bank_copy_sel               (bank_copy_sel),
  .mshr_arr_inst_valid_i       (mshr_arr_inst_valid_i),
  .mshr_arr_inst_i             (mshr_arr_inst_i),
  .arr_mshr_inst_done_valid_o  (arr_mshr_inst_done_valid_o),
  .arr_mshr_inst_done_o        (arr_mshr_inst_done_o),
  .install_count_q             (install_count_q),
  .install_head                (install_head),
  .install_pop                 (install_pop),
  .lsu_arr_snp_burst_valid_s1_i(lsu_arr_snp_burst_valid_s1_i),
  .arr_lsu_snp_burst_busy_o    (arr_lsu_snp_burst_busy_o),
  .arr_snp_beat_valid_o        (arr_snp_beat_valid_o),
  .arr_snp_beat_o_beat         (arr_snp_beat_o.beat),
  .arr_vb_beat_valid_o         (arr_vb_beat_valid_o),
  .arr_vb_beat_o_beat          (arr_vb_beat_o.beat),
  .arr_vb_copy_ready_o         (arr_vb_copy_ready_o)
);
