// Bushbaby-L1D MSHR file

module bb_mshr_file
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
#(
    parameter bit AMO_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup from S1
    input  line_addr_t lsu_mshr_lookup_line_s1_i,
    output logic       mshr_lsu_lookup_hit_s1_o,
    output mshr_id_t   mshr_lsu_lookup_id_s1_o,
    output logic       mshr_lsu_lookup_merge_ok_s1_o,
    output way_mask_t  mshr_lsu_reserved_ways_s1_o,
    output logic       mshr_lsu_free_o,

    // Allocation and merge
    input logic        lsu_mshr_alloc_valid_s1_i,
    input mshr_alloc_t lsu_mshr_alloc_s1_i,
    input logic        lsu_mshr_merge_valid_s1_i,
    input mshr_id_t    lsu_mshr_merge_id_s1_i,
    input logic        lsu_mshr_access_valid_s1_i,
    input access_t     lsu_mshr_access_s1_i,

    // Pipeline ops and their results
    output logic          mshr_lsu_op_valid_o,
    output mshr_op_t      mshr_lsu_op_o,
    input  logic          lsu_mshr_op_ready_i,
    input  logic          lsu_mshr_evict_done_s1_i,
    input  mshr_id_t      lsu_mshr_evict_id_s1_i,
    input  evict_result_e lsu_mshr_evict_result_s1_i,
    input  logic          lsu_mshr_replay_done_s1_i,
    input  mshr_id_t      lsu_mshr_replay_id_s1_i,
    input  logic          lsu_mshr_line_lost_s1_i,
    input  mshr_id_t      lsu_mshr_line_lost_id_s1_i,

    // Load answers
    output logic      mshr_lsu_rsp_valid_o,
    output core_rsp_t mshr_lsu_rsp_o,
    input  logic      lsu_mshr_rsp_ready_i,
    output logic      mshr_lsu_rsp_pending_o,

    // Status and atomics
    output logic mshr_lsu_core_busy_o,
    output logic mshr_lsu_empty_o,
    input  logic lsu_mshr_sc_done_s2_i,
    input  logic lsu_mshr_atomic_accept_i,

    // Install write queue
    output logic          mshr_arr_inst_valid_o,
    output install_beat_t mshr_arr_inst_o,
    input  logic          arr_mshr_inst_done_valid_i,
    input  install_done_t arr_mshr_inst_done_i,

    // Victim copies
    input logic       vb_mshr_copy_done_valid_i,
    input burst_req_t vb_mshr_copy_done_i,

    // Fabric
    output logic      mshr_fab_req_valid_o,
    output req_flit_t mshr_fab_req_o,
    input  logic      fab_mshr_req_ready_i,
    input  logic      fab_mshr_req_sent_i,
    input  mshr_id_t  fab_mshr_req_sent_id_i,
    output logic      mshr_fab_ack_valid_o,
    output ack_flit_t mshr_fab_ack_o,
    input  logic      fab_mshr_ack_ready_i,
    input  logic      fab_mshr_dat_valid_i,
    input  dat_flit_t fab_mshr_dat_i,

    // Power controller
    output logic    mshr_pwr_empty_o,
    output logic    mshr_pwr_busy_o,
    output events_t mshr_pwr_events_o,
    output errors_t mshr_pwr_errors_o
);

  localparam int unsigned EVICT_RETRY_DELAY = 8;
  localparam int unsigned EVICT_RETRY_W = $clog2(EVICT_RETRY_DELAY + 1);

  typedef logic [MSHRS-1:0] mshr_mask_t;

  // Rotate priority to the entry after the last winner
  function automatic mshr_id_t round_robin(mshr_mask_t request, mshr_id_t last);
    mshr_id_t pick;
    pick = last;
    for (int unsigned step = MSHRS; step >= 1; step--) begin
      if (request[last+mshr_id_t'(step)]) begin
        pick = last + mshr_id_t'(step);
      end
    end
    return pick;
  endfunction

  // Entry outputs
  mshr_mask_t                                      entry_active;
  mshr_mask_t                                      entry_active_next;
  line_addr_t [        MSHRS-1:0]                  entry_line;
  mshr_mask_t                                      entry_merge_ok;
  mshr_mask_t                                      entry_way_reserved;
  way_t       [        MSHRS-1:0]                  entry_way;
  set_t       [        MSHRS-1:0]                  entry_set;
  mshr_mask_t                                      entry_expect_fill;
  mshr_mask_t                                      entry_expect_grant;
  mshr_mask_t                                      entry_expect_atomic;
  logic       [        MSHRS-1:0][     DWORDS-1:0] entry_present;
  logic       [        MSHRS-1:0][     DWORDS-1:0] entry_answer_valid;
  core_id_t   [        MSHRS-1:0][     DWORDS-1:0] entry_answer_id;
  mshr_mask_t                                      entry_op_valid;
  mshr_op_t   [        MSHRS-1:0]                  entry_op;
  logic       [        MSHRS-1:0][MSHR_SLOT_W-1:0] entry_op_slot;
  mshr_mask_t                                      entry_req_valid;
  req_flit_t  [        MSHRS-1:0]                  entry_req;
  mshr_mask_t                                      entry_ack_valid;
  mshr_mask_t                                      entry_ack_hold;
  mshr_mask_t                                      entry_ack_retire;
  ack_flit_t  [        MSHRS-1:0]                  entry_ack;
  mshr_mask_t                                      entry_late_valid;
  mshr_mask_t                                      entry_late_err;
  dword_t     [        MSHRS-1:0]                  entry_late_dword;
  core_id_t   [        MSHRS-1:0]                  entry_late_id;
  mshr_mask_t                                      entry_install_ready;
  data_t      [        MSHRS-1:0]                  entry_overlay_data;
  strb_t      [        MSHRS-1:0]                  entry_overlay_strb;
  logic       [        MSHRS-1:0][ MSHR_SLOTS-1:0] entry_slot_valid;
  logic       [        MSHRS-1:0][ MSHR_SLOTS-1:0] entry_slot_done;
  logic       [        MSHRS-1:0][ MSHR_SLOTS-1:0] entry_slot_issued;
  mshr_mask_t                                      entry_fill_error;

  // Entry inputs
  mshr_mask_t                                      alloc_valid;
  mshr_mask_t                                      merge_valid;
  mshr_mask_t                                      dat_data;
  mshr_mask_t                                      dat_grant;
  mshr_mask_t                                      dat_answered;
  mshr_mask_t                                      op_taken;
  mshr_mask_t                                      op_accepted;
  mshr_mask_t                                      evict_done;
  mshr_mask_t                                      replay_done;
  mshr_mask_t                                      line_lost;
  mshr_mask_t                                      req_taken;
  mshr_mask_t                                      req_sent;
  mshr_mask_t                                      ack_taken;
  mshr_mask_t                                      ack_sent;
  mshr_mask_t                                      late_taken;
  mshr_mask_t                                      late_done;
  mshr_mask_t                                      install_ready;
  mshr_mask_t                                      install_start;
  mshr_mask_t                                      install_done;

  // Allocation
  mshr_id_t                                        alloc_id;
  mshr_mask_t                                      lookup_match;
  mshr_mask_t                                      alloc_free;
  mshr_mask_t                                      stage;

  // DAT decode
  mshr_id_t                                        dat_id;
  logic                                            dat_is_fill;
  logic                                            dat_is_grant;
  logic                                            dat_is_atomic;
  dword_t                                          dat_beat;
  logic                                            dat_mshr;
  logic                                            dat_fill_row;
  logic                                            dat_row_write;
  logic                                            dat_fill_ok;
  logic                                            dat_grant_ok;
  logic                                            dat_atomic_ok;
  logic                                            dat_accept;
  logic                                            dat_write;
  logic                                            dat_answer;

  // Fill buffer
  logic                                            portb_read;
  logic       [   FILL_ROW_W-1:0]                  portb_row;
  data_t                                           portb_data;

  // Late answers
  logic                                            answer_valid_q;
  logic                                            answer_read_q;
  logic                                            answer_err_q;
  logic                                            answer_failed_q;
  logic                                            answer_failed;
  logic                                            dat_failed;
  core_id_t                                        answer_id_q;
  data_t                                           answer_data_q;
  logic                                            answer_fire;
  logic                                            answer_load;
  logic                                            answer_read;
  mshr_id_t                                        late_id;
  mshr_id_t                                        late_last_q;
  logic                                            late_any;

  // Install sequencer
  mshr_id_t                                        install_read_id;
  dword_t                                          install_read_beat;
  logic                                            install_portb_read;
  logic       [   FILL_ROW_W-1:0]                  install_portb_row;

  // Op register
  logic                                            op_valid_q;
  mshr_op_t                                        op_q;
  logic       [  MSHR_SLOT_W-1:0]                  op_slot_q;
  logic                                            op_load;
  mshr_mask_t                                      op_request;
  mshr_id_t                                        op_id;
  mshr_id_t                                        op_last_q;
  logic                                            op_lock_q;
  mshr_id_t                                        op_lock_id_q;
  logic       [EVICT_RETRY_W-1:0]                  evict_backoff_q;

  // Request register
  logic                                            req_valid_q;
  req_flit_t                                       req_q;
  logic                                            req_load;
  mshr_id_t                                        req_id;
  mshr_id_t                                        req_last_q;

  // Acknowledgement register and the held LR acknowledgement
  logic                                            ack_valid_q;
  ack_flit_t                                       ack_q;
  logic                                            ack_shared_q;
  mshr_id_t                                        ack_owner_q;
  logic                                            ack_free;
  logic                                            held_valid_q;
  ack_flit_t                                       held_q;
  logic                                            held_release_q;
  logic       [LR_ACK_HOLD_W-1:0]                  held_count_q;
  logic                                            held_release;
  logic                                            held_to_ack;
  logic                                            held_free;
  logic                                            held_capture;
  mshr_mask_t                                      ack_request;
  mshr_id_t                                        ack_id;
  mshr_id_t                                        ack_last_q;
  logic                                            ack_entry;

  // Status and events
  logic                                            busy_next;
  logic                                            held_next;
  logic                                            ack_next;
  logic                                            req_next;
  logic                                            empty_next;
  events_t                                         events_d;
  errors_t                                         errors_d;

  // Entries
  for (genvar k = 0; k < MSHRS; k++) begin : g_entry
    assign entry_set[k] = line_set(entry_line[k]);

    bb_mshr_entry #(
        .AMO_EN(AMO_EN),
        .ID    (mshr_id_t'(k))
    ) u_entry (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .alloc_valid_i    (alloc_valid[k]),
        .alloc_i          (lsu_mshr_alloc_s1_i),
        .merge_valid_i    (merge_valid[k]),
        .stage_i          (stage[k]),
        .access_i         (lsu_mshr_access_s1_i),
        .active_o         (entry_active[k]),
        .active_next_o    (entry_active_next[k]),
        .line_o           (entry_line[k]),
        .merge_ok_o       (entry_merge_ok[k]),
        .way_reserved_o   (entry_way_reserved[k]),
        .way_o            (entry_way[k]),
        .expect_fill_o    (entry_expect_fill[k]),
        .expect_grant_o   (entry_expect_grant[k]),
        .expect_atomic_o  (entry_expect_atomic[k]),
        .present_o        (entry_present[k]),
        .answer_valid_o   (entry_answer_valid[k]),
        .answer_id_o      (entry_answer_id[k]),
        .dat_data_i       (dat_data[k]),
        .dat_beat_i       (dat_beat),
        .dat_state_i      (fab_mshr_dat_i.state),
        .dat_err_i        (fab_mshr_dat_i.err),
        .dat_grant_i      (dat_grant[k]),
        .dat_answered_i   (dat_answered[k]),
        .op_valid_o       (entry_op_valid[k]),
        .op_o             (entry_op[k]),
        .op_slot_o        (entry_op_slot[k]),
        .op_taken_i       (op_taken[k]),
        .op_accepted_i    (op_accepted[k]),
        .evict_done_i     (evict_done[k]),
        .evict_result_i   (lsu_mshr_evict_result_s1_i),
        .copy_done_valid_i(vb_mshr_copy_done_valid_i),
        .copy_done_i      (vb_mshr_copy_done_i),
        .replay_done_i    (replay_done[k]),
        .line_lost_i      (line_lost[k]),
        .req_valid_o      (entry_req_valid[k]),
        .req_o            (entry_req[k]),
        .req_taken_i      (req_taken[k]),
        .req_sent_i       (req_sent[k]),
        .ack_valid_o      (entry_ack_valid[k]),
        .ack_hold_o       (entry_ack_hold[k]),
        .ack_retire_o     (entry_ack_retire[k]),
        .ack_o            (entry_ack[k]),
        .ack_taken_i      (ack_taken[k]),
        .ack_sent_i       (ack_sent[k]),
        .late_valid_o     (entry_late_valid[k]),
        .late_err_o       (entry_late_err[k]),
        .late_dword_o     (entry_late_dword[k]),
        .late_id_o        (entry_late_id[k]),
        .late_taken_i     (late_taken[k]),
        .late_done_i      (late_done[k]),
        .install_ready_o  (entry_install_ready[k]),
        .install_start_i  (install_start[k]),
        .install_beat_i   (install_read_beat),
        .overlay_data_o   (entry_overlay_data[k]),
        .overlay_strb_o   (entry_overlay_strb[k]),
        .install_done_i   (install_done[k]),
        .slot_valid_o     (entry_slot_valid[k]),
        .slot_done_o      (entry_slot_done[k]),
        .slot_issued_o    (entry_slot_issued[k]),
        .fill_error_o     (entry_fill_error[k])
    );
  end

  // Look up the S1 line
  always_comb begin
    for (int unsigned k = 0; k < MSHRS; k++) begin
      lookup_match[k] = entry_active[k] && entry_line[k] == lsu_mshr_lookup_line_s1_i;
    end
  end

  always_comb begin
    mshr_lsu_lookup_hit_s1_o      = 1'b0;
    mshr_lsu_lookup_id_s1_o       = '0;
    mshr_lsu_lookup_merge_ok_s1_o = 1'b0;
    mshr_lsu_reserved_ways_s1_o   = '0;
    for (int unsigned k = 0; k < MSHRS; k++) begin
      if (lookup_match[k]) begin
        mshr_lsu_lookup_hit_s1_o      = 1'b1;
        mshr_lsu_lookup_id_s1_o       = mshr_id_t'(k);
        mshr_lsu_lookup_merge_ok_s1_o = entry_merge_ok[k];
      end
      if (entry_way_reserved[k] && entry_set[k] == line_set(lsu_mshr_lookup_line_s1_i)) begin
        mshr_lsu_reserved_ways_s1_o[entry_way[k]] = 1'b1;
      end
    end
  end

  // Allocate the lowest free entry
  always_comb begin
    alloc_id = '0;
    for (int k = MSHRS - 1; k >= 0; k--) begin
      if (!entry_active[k]) begin
        alloc_id = mshr_id_t'(k);
      end
    end
    alloc_valid = '0;
    merge_valid = '0;
    if (lsu_mshr_alloc_valid_s1_i) begin
      alloc_valid[alloc_id] = 1'b1;
    end
    if (lsu_mshr_merge_valid_s1_i) begin
      merge_valid[lsu_mshr_merge_id_s1_i] = 1'b1;
    end
  end

  // Stage the S1 access in the entry it would join and in the entry it would allocate
  // The staging follows the S1 line and the entry flops only, so the late allocation and merge
  // pulses stay off the wide slot payload.
  assign alloc_free = ~entry_active & (entry_active + mshr_mask_t'(1));
  assign stage      = {MSHRS{lsu_mshr_access_valid_s1_i}} & (lookup_match | alloc_free);

  // Route pipeline results
  always_comb begin
    evict_done  = '0;
    replay_done = '0;
    line_lost   = '0;
    if (lsu_mshr_evict_done_s1_i) begin
      evict_done[lsu_mshr_evict_id_s1_i] = 1'b1;
    end
    if (lsu_mshr_replay_done_s1_i) begin
      replay_done[lsu_mshr_replay_id_s1_i] = 1'b1;
    end
    if (lsu_mshr_line_lost_s1_i) begin
      line_lost[lsu_mshr_line_lost_id_s1_i] = 1'b1;
    end
  end

  // Decode the DAT flit
  // The flit is valid only 3.75 ns into the cycle, so the accept, the fill buffer write and the
  // answer select use flop outputs of the entries and a few gates each.
  assign dat_id = fab_mshr_dat_i.txn[MSHR_ID_W-1:0];
  assign dat_is_fill = fab_mshr_dat_i.msg == DAT_FILL;
  assign dat_is_grant = fab_mshr_dat_i.msg == DAT_UPGRADE_GRANT;
  assign dat_is_atomic = !AMO_EN && (fab_mshr_dat_i.msg == DAT_ATOMIC_DATA);
  assign dat_beat = dat_is_fill ? fab_mshr_dat_i.beat : '0;
  assign dat_mshr = fab_mshr_dat_valid_i && !fab_mshr_dat_i.txn[MSHR_ID_W];

  // Write the fill buffer
  // A Fill may arrive in the same cycle as the snoop that takes the line of an Upgrade. The
  // row is written for every waiting Upgrade, and the loss pulse, which comes late from S1,
  // only decides whether the entry takes the flit, so it stays off the write enable and the
  // answer path.
  assign dat_fill_row = dat_is_fill && (entry_expect_fill[dat_id] || entry_expect_grant[dat_id]) &&
                        !entry_present[dat_id][fab_mshr_dat_i.beat];
  assign dat_atomic_ok = dat_is_atomic && entry_expect_atomic[dat_id];
  assign dat_row_write = dat_mshr && (dat_fill_row || dat_atomic_ok);

  // Accept the flit
  assign dat_fill_ok = dat_fill_row && (entry_expect_fill[dat_id] || line_lost[dat_id]);
  assign dat_grant_ok = dat_is_grant && entry_expect_grant[dat_id] && !line_lost[dat_id];
  assign dat_accept = dat_mshr && (dat_fill_ok || dat_grant_ok || dat_atomic_ok);
  assign dat_write = dat_accept && !dat_is_grant;
  assign dat_answer = dat_row_write && entry_answer_valid[dat_id][dat_beat];

  always_comb begin
    dat_data             = '0;
    dat_grant            = '0;
    dat_answered         = '0;
    dat_data[dat_id]     = dat_write;
    dat_grant[dat_id]    = dat_accept && dat_is_grant;
    dat_answered[dat_id] = dat_answer && lsu_mshr_rsp_ready_i;
  end

  // Fill buffer
  bb_sram_dp #(
      .DEPTH(FILL_ROWS),
      .WIDTH(DATA_W)
  ) u_fill_buffer (
      .clk_i    (clk_i),
      .wr_req_i (dat_row_write),
      .wr_addr_i({dat_id, dat_beat}),
      .wr_data_i(fab_mshr_dat_i.data),
      .rd_req_i (portb_read),
      .rd_addr_i(portb_row),
      .rd_data_o(portb_data)
  );

  // Fail the late answer of an MSHR whose Fill fails, even in the cycle of the failing flit
  // The row write is decoded from entry flops and the flit only, so this stays as shallow as the
  // answer select.
  assign dat_failed    = dat_row_write && fab_mshr_dat_i.err;
  assign answer_failed = answer_failed_q || (dat_failed && (dat_id == late_last_q));

  // Answer a load from the flit, else from the late answer register
  always_comb begin
    mshr_lsu_rsp_valid_o = dat_answer || answer_valid_q;
    mshr_lsu_rsp_o.id    = answer_id_q;
    mshr_lsu_rsp_o.data  = answer_failed ? '0 : answer_data_q;
    mshr_lsu_rsp_o.err   = answer_err_q || answer_failed;
    if (dat_answer) begin
      mshr_lsu_rsp_o.id   = entry_answer_id[dat_id][dat_beat];
      mshr_lsu_rsp_o.data = fab_mshr_dat_i.err ? '0 : fab_mshr_dat_i.data;
      mshr_lsu_rsp_o.err  = fab_mshr_dat_i.err;
    end
  end

  assign answer_fire = answer_valid_q && !dat_answer && lsu_mshr_rsp_ready_i;

  // Ask the pipeline to close the core port while an answer waits, so the register drains
  assign mshr_lsu_rsp_pending_o = answer_valid_q;

  // Start a late answer
  // The next answer is taken only while the register and the read in flight are both empty by
  // their flops, so the response ready input never reaches the port B address. An answer of an
  // error fill needs no read and goes to the register at once.
  assign late_any = entry_late_valid != '0;
  assign late_id = round_robin(entry_late_valid, late_last_q);
  assign answer_load = late_any && !answer_valid_q && !answer_read_q;
  assign answer_read = answer_load && !entry_late_err[late_id];

  // Tell the entries which answer was read and which one was taken
  always_comb begin
    late_taken = '0;
    late_done = '0;
    late_taken[late_id] = answer_load;
    late_done[late_last_q] = answer_fire;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_read_q  <= 1'b0;
      answer_valid_q <= 1'b0;
    end else begin
      answer_read_q <= answer_read;
      if (answer_fire) begin
        answer_valid_q <= 1'b0;
      end else if (answer_read_q || (answer_load && !answer_read)) begin
        answer_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_err_q <= 1'b0;
      answer_id_q  <= '0;
      late_last_q  <= '0;
    end else if (answer_load) begin
      answer_err_q <= entry_late_err[late_id];
      answer_id_q  <= entry_late_id[late_id];
      late_last_q  <= late_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_failed_q <= 1'b0;
    end else if (answer_load) begin
      answer_failed_q <= dat_failed && (dat_id == late_id);
    end else if (answer_failed) begin
      answer_failed_q <= 1'b1;
    end
  end

  // Capture the port B data of the answer, or zero for an error fill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_data_q <= '0;
    end else if (answer_read_q) begin
      answer_data_q <= portb_data;
    end else if (answer_load) begin
      answer_data_q <= '0;
    end
  end

  // Install lines
  always_comb begin
    install_ready = entry_install_ready & ~merge_valid;
  end

  bb_mshr_install u_install (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .entry_ready_i             (install_ready),
      .entry_set_i               (entry_set),
      .entry_way_i               (entry_way),
      .entry_start_o             (install_start),
      .entry_done_o              (install_done),
      .read_id_o                 (install_read_id),
      .read_beat_o               (install_read_beat),
      .overlay_data_i            (entry_overlay_data[install_read_id]),
      .overlay_strb_i            (entry_overlay_strb[install_read_id]),
      .answer_read_i             (answer_read),
      .portb_read_o              (install_portb_read),
      .portb_row_o               (install_portb_row),
      .portb_data_i              (portb_data),
      .mshr_arr_inst_valid_o     (mshr_arr_inst_valid_o),
      .mshr_arr_inst_o           (mshr_arr_inst_o),
      .arr_mshr_inst_done_valid_i(arr_mshr_inst_done_valid_i),
      .arr_mshr_inst_done_i      (arr_mshr_inst_done_i)
  );

  // Share port B, a late answer first
  assign portb_read = answer_read || install_portb_read;
  assign portb_row  = answer_read ? {late_id, entry_late_dword[late_id]} : install_portb_row;

  // Choose the next pipeline op
  // Replays of one entry keep the op register until the last one, so they reach S0 back to
  // back. Evict ops wait a few cycles after a retry, because the victim buffer is full.
  always_comb begin
    for (int unsigned k = 0; k < MSHRS; k++) begin
      op_request[k] = entry_op_valid[k] &&
                      !(entry_op[k].kind == MOP_EVICT && evict_backoff_q != '0);
    end
    op_id = round_robin(op_request, op_last_q);
    if (op_lock_q && op_request[op_lock_id_q]) begin
      op_id = op_lock_id_q;
    end
  end

  assign op_load = (!op_valid_q || lsu_mshr_op_ready_i) && (op_request != '0);

  always_comb begin
    op_taken = '0;
    op_accepted = '0;
    op_taken[op_id] = op_load;
    op_accepted[op_q.id] = op_valid_q && lsu_mshr_op_ready_i &&
                           (op_q.kind == MOP_INSTALL || op_q.kind == MOP_GRANT);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else if (op_load || lsu_mshr_op_ready_i) begin
      op_valid_q <= op_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q         <= '0;
      op_slot_q    <= '0;
      op_last_q    <= '0;
      op_lock_q    <= 1'b0;
      op_lock_id_q <= '0;
    end else if (op_load) begin
      op_q         <= entry_op[op_id];
      op_slot_q    <= entry_op_slot[op_id];
      op_last_q    <= op_id;
      op_lock_q    <= entry_op[op_id].kind == MOP_REPLAY;
      op_lock_id_q <= op_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_backoff_q <= '0;
    end else if (lsu_mshr_evict_done_s1_i && lsu_mshr_evict_result_s1_i == EVICT_RETRY) begin
      evict_backoff_q <= EVICT_RETRY_W'(EVICT_RETRY_DELAY);
    end else if (evict_backoff_q != '0) begin
      evict_backoff_q <= evict_backoff_q - 1'b1;
    end
  end

  assign mshr_lsu_op_valid_o = op_valid_q;
  assign mshr_lsu_op_o       = op_q;

  // Choose the next fabric request
  assign req_id              = round_robin(entry_req_valid, req_last_q);
  assign req_load            = (!req_valid_q || fab_mshr_req_ready_i) && (entry_req_valid != '0);

  always_comb begin
    req_taken = '0;
    req_taken[req_id] = req_load;
  end

  // Mark the request whose flit is in the fabric port output register
  always_comb begin
    req_sent = '0;
    req_sent[fab_mshr_req_sent_id_i] = fab_mshr_req_sent_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_load || fab_mshr_req_ready_i) begin
      req_valid_q <= req_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q      <= '0;
      req_last_q <= '0;
    end else if (req_load) begin
      req_q      <= entry_req[req_id];
      req_last_q <= req_id;
    end
  end

  assign mshr_fab_req_valid_o = req_valid_q;
  assign mshr_fab_req_o       = req_q;

  // Release the held LR acknowledgement
  // A second LR acknowledgement that finds the register full pushes the older one out first.
  assign ack_free             = !ack_valid_q || fab_mshr_ack_ready_i;
  assign held_release         = held_release_q || (entry_ack_valid & entry_ack_hold) != '0;
  assign held_to_ack          = held_valid_q && held_release && ack_free;
  assign held_free            = !held_valid_q || held_to_ack;

  // Hand an entry acknowledgement to the output or the held register
  always_comb begin
    for (int unsigned k = 0; k < MSHRS; k++) begin
      ack_request[k] = entry_ack_valid[k] &&
                       (entry_ack_hold[k] ? held_free : (ack_free && !held_to_ack));
    end
  end

  assign ack_id       = round_robin(ack_request, ack_last_q);
  assign ack_entry    = ack_request != '0;
  assign held_capture = ack_entry && entry_ack_hold[ack_id];

  always_comb begin
    ack_taken = '0;
    ack_taken[ack_id] = ack_entry;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q  <= 1'b0;
      ack_q        <= '0;
      ack_shared_q <= 1'b0;
      ack_owner_q  <= '0;
      ack_last_q   <= '0;
    end else begin
      if (held_to_ack || (ack_entry && !held_capture) || fab_mshr_ack_ready_i) begin
        ack_valid_q <= held_to_ack || (ack_entry && !held_capture);
      end
      if (held_to_ack) begin
        ack_q        <= held_q;
        ack_shared_q <= 1'b0;
      end else if (ack_entry && !held_capture) begin
        ack_q        <= entry_ack[ack_id];
        ack_shared_q <= !entry_ack_retire[ack_id];
        ack_owner_q  <= ack_id;
      end
      if (ack_entry) begin
        ack_last_q <= ack_id;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q   <= 1'b0;
      held_q         <= '0;
      held_release_q <= 1'b0;
      held_count_q   <= '0;
    end else if (held_capture) begin
      held_valid_q   <= 1'b1;
      held_q         <= entry_ack[ack_id];
      held_release_q <= 1'b0;
      held_count_q   <= '0;
    end else if (held_to_ack) begin
      held_valid_q   <= 1'b0;
      held_release_q <= 1'b0;
    end else if (held_valid_q) begin
      held_count_q <= held_count_q + 1'b1;
      if (lsu_mshr_sc_done_s2_i || lsu_mshr_atomic_accept_i ||
          held_count_q == LR_ACK_HOLD_W'(LR_ACK_HOLD_CYCLES - 2)) begin
        held_release_q <= 1'b1;
      end
    end
  end

  // Release the Upgrade of a shared fill once the fabric takes its ACK
  always_comb begin
    ack_sent = '0;
    ack_sent[ack_owner_q] = ack_valid_q && ack_shared_q && fab_mshr_ack_ready_i;
  end

  assign mshr_fab_ack_valid_o = ack_valid_q;
  assign mshr_fab_ack_o = ack_q;

  // Status
  // Every status output is the flop of its next value, so an allocation or a retirement is
  // seen by the pipeline in the next cycle.
  assign busy_next = entry_active_next != '0;
  assign held_next = (held_valid_q && !held_to_ack) || held_capture;
  assign ack_next   = (ack_valid_q && !fab_mshr_ack_ready_i) || held_to_ack ||
                      (ack_entry && !held_capture);
  assign req_next = (req_valid_q && !fab_mshr_req_ready_i) || req_load;
  assign empty_next = !busy_next && !held_next && !ack_next;

  // Keep the clock for the entries, the held acknowledgement timer and the evict backoff
  assign mshr_pwr_busy_o = (entry_active != '0) || held_valid_q || (evict_backoff_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_lsu_free_o      <= 1'b0;
      mshr_lsu_core_busy_o <= 1'b0;
      mshr_lsu_empty_o     <= 1'b1;
      mshr_pwr_empty_o     <= 1'b1;
    end else begin
      mshr_lsu_free_o      <= !(&entry_active_next);
      mshr_lsu_core_busy_o <= busy_next;
      mshr_lsu_empty_o     <= empty_next;
      mshr_pwr_empty_o     <= empty_next && !req_next;
    end
  end

  // Events and errors
  always_comb begin
    events_d                = '0;
    events_d.miss           = lsu_mshr_alloc_valid_s1_i;
    events_d.fill_flit      = dat_accept && dat_is_fill;
    events_d.mshr_full      = &entry_active;
    errors_d                = '0;
    errors_d.fill_error     = entry_fill_error != '0;
    errors_d.dat_unexpected = fab_mshr_dat_valid_i && !dat_accept;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_pwr_events_o <= '0;
      mshr_pwr_errors_o <= '0;
    end else begin
      mshr_pwr_events_o <= events_d;
      mshr_pwr_errors_o <= errors_d;
    end
  end

endmodule
