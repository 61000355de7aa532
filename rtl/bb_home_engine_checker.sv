// Bushbaby home transaction engine checker

// The reset feeds both the flops and every disable iff, which Verilator reports as mixed use
/* verilator lint_off SYNCASYNCNET */
module bb_home_engine_checker
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
#(
    // Cycles a slot may stay busy while no output it needs is held back
    parameter int unsigned LIVENESS_BOUND = 4096
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic            [     CACHES-1:0]             cport_reset_i,
    input logic                                          io_reset_i,
    input logic            [     CACHES-1:0]             evict_eng_detached_i,
    input logic            [     CACHES-1:0]             evict_eng_lost_i,
    input logic                                          tbl_eng_admit_valid_i,
    input admit_t                                        tbl_eng_admit_i,
    input slot_mask_t                                    eng_tbl_slot_done_o,
    input slot_mask_t                                    eng_tbl_slot_ack_o,
    input slot_mask_t                                    eng_tbl_slot_retry_o,
    input slot_mask_t                                    eng_tbl_slot_full_o,
    input line_addr_t      [      SLOTS-1:0]             eng_tbl_victim_line_o,
    input logic                                          tbl_eng_ack_wait_ready_i,
    input logic                                          dir_eng_lookup_valid_i,
    input dir_lookup_rsp_t                               dir_eng_lookup_i,
    input logic                                          eng_dir_delta_valid_o,
    input logic                                          dir_eng_delta_ready_i,
    input logic            [EVQ_ENTRIES-1:0]             evict_pending_valid_i,
    input line_addr_t      [EVQ_ENTRIES-1:0]             evict_pending_line_i,
    input logic            [     CACHES-1:0]             eng_cport_snp_valid_o,
    input snp_flit_t       [     CACHES-1:0]             eng_cport_snp_o,
    input logic            [     CACHES-1:0]             cport_eng_snp_ready_i,
    input logic            [     CACHES-1:0]             cport_eng_srsp_valid_i,
    input srsp_flit_t      [     CACHES-1:0]             cport_eng_srsp_i,
    input logic            [     CACHES-1:0]             eng_cport_dat_valid_o,
    input logic            [     CACHES-1:0]             cport_eng_dat_ready_i,
    input logic                                          io_eng_stage_valid_i,
    input logic                                          eng_io_stage_free_o,
    input logic                                          eng_io_rsp_valid_o,
    input logic                                          io_eng_rsp_ready_i,
    input slot_mask_t                                    eng_mem_read_valid_o,
    input line_addr_t      [      SLOTS-1:0]             eng_mem_read_line_o,
    input logic                                          eng_mem_write_valid_o,
    input mem_write_t                                    eng_mem_write_o,
    input logic                                          eng_regs_busy_o,
    input cache_mask_t                                   eng_evict_snoop_busy_o,
    input logic                                          mem_eng_rdata_valid_i,
    input mem_rdata_t                                    mem_eng_rdata_i,
    input slot_mask_t                                    slot_busy,
    input line_addr_t      [      SLOTS-1:0]             slot_line,
    input logic            [      SLOTS-1:0][CACHES-1:0] slot_snp_req,
    input cache_mask_t     [      SLOTS-1:0]             slot_snoop_wait,
    input cache_mask_t     [      SLOTS-1:0]             slot_snoop_pending,
    input logic            [      SLOTS-1:0][CACHES-1:0] slot_snp_taken,
    input slot_mask_t                                    slot_lost,
    input slot_mask_t                                    slot_gone,
    input dir_delta_t      [      SLOTS-1:0]             slot_delta,
    input slot_mask_t                                    slot_dat_grant,
    input dat_flit_t       [      SLOTS-1:0]             slot_dat,
    input slot_mask_t                                    slot_dat_req,
    input slot_mask_t                                    slot_dat_started,
    input cache_id_t       [      SLOTS-1:0]             slot_cache,
    input slot_mask_t                                    slot_line_lost,
    input slot_mask_t                                    slot_fwd_taken,
    input dat_flit_t                                     fwd_flit,
    input slot_mask_t                                    slot_io_grant,
    input slot_mask_t                                    slot_delta_grant,
    input slot_mask_t                                    slot_write_grant,
    input logic            [     CACHES-1:0]             seq_rsp_valid,
    input slot_id_t        [     CACHES-1:0]             seq_rsp_slot,
    input logic            [     CACHES-1:0]             seq_rsp_kill
);

  default clocking @(posedge clk_i);
  endclocking

  logic active_q;

  // Check from the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  default disable iff (!rst_ni || !active_q);

  logic        [CACHES-1:0] snoop_open_q;
  line_addr_t  [CACHES-1:0] snoop_line_q;
  slot_mask_t               delta_pushed_q;
  owner_op_e   [ SLOTS-1:0] owner_op_pushed_q;
  slot_mask_t               line_lost_seen_q;
  slot_mask_t               full_q;
  line_addr_t               victim_q;
  req_kind_e   [ SLOTS-1:0] kind_q;
  port_id_t    [ SLOTS-1:0] port_q;
  int unsigned              age_q             [SLOTS];
  logic                     progress;
  slot_mask_t               read_failed_q;
  slot_mask_t               requester_added_q;
  slot_mask_t               requester_owner_q;

  // Payload fields that no property reads
  wire                      unused_payload;
  assign unused_payload = ^{tbl_eng_admit_i, eng_cport_snp_o, eng_mem_write_o.slot,
                            eng_mem_write_o.cache, eng_mem_write_o.line, dir_eng_lookup_i.way,
                            dir_eng_lookup_i.hit, slot_delta, mem_eng_rdata_i, fwd_flit};

  function automatic slot_mask_t taken_by_cache(cache_id_t cache);
    slot_mask_t taken;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      taken[s] = slot_snp_taken[s][cache];
    end
    return taken;
  endfunction

  function automatic logic killed_to(slot_id_t slot);
    logic killed;
    killed = 1'b0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      killed = killed || (seq_rsp_valid[c] && seq_rsp_kill[c] && (seq_rsp_slot[c] == slot));
    end
    return killed;
  endfunction

  function automatic logic evict_pending(line_addr_t line);
    logic pending;
    pending = 1'b0;
    for (int unsigned e = 0; e < EVQ_ENTRIES; e++) begin
      pending = pending || (evict_pending_valid_i[e] && (evict_pending_line_i[e] == line));
    end
    return pending;
  endfunction

  // Track the open snoop of every cache
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_open_q <= '0;
      snoop_line_q <= '0;
    end else begin
      for (int unsigned c = 0; c < CACHES; c++) begin
        if (cport_reset_i[c] || (cport_eng_srsp_valid_i[c] && cport_eng_srsp_i[c].last &&
                                 (cport_eng_srsp_i[c].line == snoop_line_q[c]))) begin
          snoop_open_q[c] <= 1'b0;
        end
        if (eng_cport_snp_valid_o[c]) begin
          snoop_open_q[c] <= 1'b1;
          snoop_line_q[c] <= eng_cport_snp_o[c].line;
        end
      end
    end
  end

  // Track the delta pushes, full lookups and the age of every slot
  // Age counts only cycles in which no receiver holds the engine back.
  assign progress = dir_eng_delta_ready_i && (&cport_eng_dat_ready_i) && io_eng_rsp_ready_i &&
                    tbl_eng_ack_wait_ready_i && (evict_pending_valid_i == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_pushed_q    <= '0;
      owner_op_pushed_q <= '{default: OWNER_KEEP};
      line_lost_seen_q  <= '0;
      full_q            <= '0;
      victim_q          <= '0;
      kind_q            <= '0;
      port_q            <= '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        age_q[s] <= 0;
      end
    end else begin
      delta_pushed_q   <= delta_pushed_q | slot_delta_grant;
      line_lost_seen_q <= line_lost_seen_q | slot_line_lost;
      victim_q         <= dir_eng_lookup_i.victim;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        full_q[s] <= dir_eng_lookup_valid_i && (dir_eng_lookup_i.slot == slot_id_t'(s)) &&
                     dir_eng_lookup_i.full;
        if (slot_delta_grant[s]) begin
          owner_op_pushed_q[s] <= slot_delta[s].owner_op;
        end
        if (tbl_eng_admit_valid_i && (tbl_eng_admit_i.slot == slot_id_t'(s))) begin
          delta_pushed_q[s]   <= 1'b0;
          line_lost_seen_q[s] <= 1'b0;
          kind_q[s]           <= tbl_eng_admit_i.kind;
          port_q[s]           <= tbl_eng_admit_i.port;
          age_q[s]            <= 0;
        end else if (slot_busy[s] && progress) begin
          age_q[s] <= age_q[s] + 1;
        end
      end
    end
  end

  // Track failed reads and the requester's record, as left by each slot's own deltas
  for (genvar s = 0; s < SLOTS; s++) begin : g_record
    cache_id_t requester;

    assign requester = port_q[s][CACHE_W-1:0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_failed_q[s]     <= 1'b0;
        requester_added_q[s] <= 1'b0;
        requester_owner_q[s] <= 1'b0;
      end else if (tbl_eng_admit_valid_i && (tbl_eng_admit_i.slot == slot_id_t'(s))) begin
        read_failed_q[s]     <= 1'b0;
        requester_added_q[s] <= 1'b0;
        requester_owner_q[s] <= 1'b0;
      end else begin
        if (mem_eng_rdata_valid_i && (mem_eng_rdata_i.slot == slot_id_t'(s)) &&
            mem_eng_rdata_i.err) begin
          read_failed_q[s] <= 1'b1;
        end
        if (slot_delta_grant[s]) begin
          if (slot_delta[s].add[requester]) begin
            requester_added_q[s] <= 1'b1;
          end else if (slot_delta[s].remove[requester]) begin
            requester_added_q[s] <= 1'b0;
          end
          if (slot_delta[s].owner_op == OWNER_SET) begin
            requester_owner_q[s] <= 1'b1;
          end else if (slot_delta[s].owner_op == OWNER_CLEAR) begin
            requester_owner_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < CACHES; c++) begin : g_cache
    // One snoop at a time, sent only with a credit to a linked, attached cache
    a_snoop_ready :
    assert property (eng_cport_snp_valid_o[c] |->
                     cport_eng_snp_ready_i[c] && !cport_reset_i[c] && !evict_eng_detached_i[c]);
    a_one_snoop :
    assert property (eng_cport_snp_valid_o[c] |-> !snoop_open_q[c]);

    // The eviction path sees a sent snoop as busy from the next cycle until its answer
    a_snoop_busy :
    assert property (snoop_open_q[c] |-> eng_evict_snoop_busy_o[c]);

    // DAT flits only with room in the port queue, and none to a cache reset since the request
    a_dat_ready :
    assert property (eng_cport_dat_valid_o[c] |-> cport_eng_dat_ready_i[c] && !cport_reset_i[c]);
    a_dat_not_lost :
    assert property (eng_cport_dat_valid_o[c] |-> !evict_eng_lost_i[c]);

    // A killed answer comes only from a cache that lost its lines
    a_kill_lost :
    assert property (seq_rsp_valid[c] && seq_rsp_kill[c] |->
                     cport_reset_i[c] || evict_eng_lost_i[c]);

    // One enqueue per sequencer, taken only from a slot that asks
    a_one_enqueue :
    assert property ($onehot0(taken_by_cache(cache_id_t'(c))));

    // A routed response belongs to a snoop its slot still waits for
    a_rsp_expected :
    assert property (seq_rsp_valid[c] |-> slot_snoop_wait[seq_rsp_slot[c]][c]);
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic lookup_here;
    cache_mask_t holders;

    assign lookup_here = dir_eng_lookup_valid_i && (dir_eng_lookup_i.slot == slot_id_t'(s));
    assign holders = dir_eng_lookup_i.state.presence |
                     (dir_eng_lookup_i.state.owned ?
                      cache_mask_t'(1) << dir_eng_lookup_i.state.owner : '0);

    // Snoops go only to recorded holders
    a_snoop_holders :
    assert property (lookup_here |-> (slot_snp_req[s] & ~holders) == '0);
    a_full_no_snoop :
    assert property (lookup_here && dir_eng_lookup_i.full |->
                     (slot_snp_req[s] == '0) && !eng_mem_read_valid_o[s]);

    // A lookup finds its slot with no snoop open, queued or waiting, so the engine can take the
    // lookup's snoop line and kind without looking at the sequencer queues
    a_lookup_no_snoop :
    assert property (lookup_here |-> (slot_snoop_wait[s] == '0) && (slot_snoop_pending[s] == '0));

    // An answer follows every snoop response, and a grant follows its delta
    a_answer_after_snoops :
    assert property (slot_dat_grant[s] || slot_fwd_taken[s] || slot_io_grant[s] |->
                     slot_snoop_wait[s] == '0);
    a_grant_after_delta :
    assert property (slot_fwd_taken[s] || (slot_dat_grant[s] &&
                     ((slot_dat[s].msg == DAT_FILL) || (slot_dat[s].msg == DAT_UPGRADE_GRANT)))
                     |-> delta_pushed_q[s]);
    a_upgrade_grant_no_err :
    assert property (slot_dat_grant[s] && (slot_dat[s].msg == DAT_UPGRADE_GRANT) |->
                     !slot_dat[s].err);

    // Nothing touches a line while its eviction is queued, except the read at the lookup
    a_delta_evict :
    assert property (slot_delta_grant[s] |-> !evict_pending(slot_line[s]));
    a_write_evict :
    assert property (slot_write_grant[s] |-> !evict_pending(slot_line[s]));
    a_read_evict :
    assert property (eng_mem_read_valid_o[s] && !lookup_here |-> !evict_pending(
        eng_mem_read_line_o[s]
    ));

    // A back-invalidation answers nobody and reads nothing
    a_back_inval_silent :
    assert property (slot_busy[s] && (kind_q[s] == KIND_BACK_INVAL) |->
                     !slot_dat_grant[s] && !slot_fwd_taken[s] && !slot_io_grant[s] &&
                     !eng_mem_read_valid_o[s]);

    // A lost line is read only once every snoop of its slot has been answered
    a_lost_read :
    assert property (eng_mem_read_valid_o[s] && slot_lost[s] |-> slot_snoop_wait[s] == '0);
    a_lost_lookup_read :
    assert property (lookup_here && dir_eng_lookup_i.lost && eng_mem_read_valid_o[s] |->
                     slot_snp_req[s] == '0);

    // A reset requester gets no answer and is never added to the directory
    a_gone_silent :
    assert property (slot_gone[s] |-> !slot_dat_grant[s] && !slot_fwd_taken[s] &&
                     !slot_io_grant[s]);
    a_gone_no_add :
    assert property (slot_delta_grant[s] && slot_gone[s] |->
                     (slot_delta[s].add == '0) && (slot_delta[s].owner_op != OWNER_SET));

    // The delta that takes a reset requester out keeps an owner that the first delta kept
    a_gone_keeps_owner :
    assert property (slot_delta_grant[s] && slot_gone[s] && delta_pushed_q[s] && !slot_lost[s] &&
                     (owner_op_pushed_q[s] == OWNER_KEEP) |->
                     slot_delta[s].owner_op == OWNER_KEEP);

    a_gone_removes_requester :
    assert property (slot_delta_grant[s] && slot_gone[s] &&
                     ((kind_q[s] == KIND_READ_SHARED) || (kind_q[s] == KIND_READ_UNIQUE) ||
                      (kind_q[s] == KIND_UPGRADE)) |->
                     slot_delta[s].remove[port_q[s][CACHE_W-1:0]]);

    // A slot counts a lost line itself only for a killed owner answer, once, and its later
    // deltas then carry no lost mark
    a_line_lost_kill :
    assert property (slot_line_lost[s] |-> killed_to(slot_id_t'(s)));
    a_line_lost_once :
    assert property (slot_line_lost[s] |-> !line_lost_seen_q[s]);
    a_line_lost_no_mark :
    assert property (slot_delta_grant[s] && line_lost_seen_q[s] |-> !slot_delta[s].lost);

    // An R beat of one Fill never passes a buffered beat of a started Fill to the same cache
    for (genvar t = 0; t < SLOTS; t++) begin : g_older
      if (t != s) begin : g_other
        a_started_first :
        assert property (slot_fwd_taken[s] && (slot_cache[t] == slot_cache[s]) |->
                         !(slot_dat_req[t] && slot_dat_started[t]));
      end
    end

    // After a failed R beat every flit of the Fill has err and no data, from that cycle on
    logic read_failed;

    assign read_failed = read_failed_q[s] || (mem_eng_rdata_valid_i && mem_eng_rdata_i.err &&
                                              (mem_eng_rdata_i.slot == slot_id_t'(s)));

    a_failed_fwd_err :
    assert property (slot_fwd_taken[s] && read_failed |->
                     fwd_flit.err && (fwd_flit.data == '0));
    a_failed_fill_err :
    assert property (slot_dat_grant[s] && (slot_dat[s].msg == DAT_FILL) && read_failed |->
                     slot_dat[s].err && (slot_dat[s].data == '0));

    // A Fill that failed leaves no copy of the requester in the snoop filter when it ends
    a_failed_fill_unrecorded :
    assert property (eng_tbl_slot_done_o[s] && read_failed_q[s] &&
                     ((kind_q[s] == KIND_READ_SHARED) || (kind_q[s] == KIND_READ_UNIQUE) ||
                      (kind_q[s] == KIND_UPGRADE)) |->
                     !requester_added_q[s] && !requester_owner_q[s]);

    // A snoop request stays until its sequencer takes it
    for (genvar c = 0; c < CACHES; c++) begin : g_request
      a_taken_asked :
      assert property (slot_snp_taken[s][c] |-> slot_snp_req[s][c]);
      a_pending_kept :
      assert property (slot_snoop_pending[s][c] && !slot_snp_taken[s][c] |=>
                       slot_snoop_pending[s][c]);
    end

    // A full set names its victim with the retry
    a_full_retry :
    assert property (eng_tbl_slot_full_o[s] |-> eng_tbl_slot_retry_o[s] &&
                     (eng_tbl_victim_line_o[s] == victim_q));

    // Slots start idle, end once, and hand over an ACK wait only with room for it
    a_admit_idle :
    assert property (tbl_eng_admit_valid_i && (tbl_eng_admit_i.slot == slot_id_t'(s)) |->
                     !slot_busy[s]);
    a_lookup_busy :
    assert property (lookup_here |-> slot_busy[s]);
    a_grant_busy :
    assert property (slot_delta_grant[s] || slot_write_grant[s] |-> slot_busy[s]);
    a_done_busy :
    assert property (eng_tbl_slot_done_o[s] |-> slot_busy[s] && !eng_tbl_slot_retry_o[s]);
    // The last flit of the answer left with room in the ACK-wait table, one cycle before
    a_ack_done :
    assert property (eng_tbl_slot_ack_o[s] |-> eng_tbl_slot_done_o[s] && $past(
        tbl_eng_ack_wait_ready_i
    ));
    a_retry_after_full :
    assert property (eng_tbl_slot_retry_o[s] |-> full_q[s]);
    a_done_idle :
    assert property (eng_tbl_slot_done_o[s] || eng_tbl_slot_retry_o[s] |=> !slot_busy[s]);

    // Every slot ends within the bound while its receivers keep taking
    a_slot_ends :
    assert property (age_q[s] < LIVENESS_BOUND);
  end

  // Pushes to the directory and memory
  a_delta_ready :
  assert property (eng_dir_delta_valid_o |-> $past(dir_eng_delta_ready_i));
  a_one_delta :
  assert property ($onehot0(slot_delta_grant));
  a_one_write :
  assert property ($onehot0(slot_write_grant));
  a_write_from_slot :
  assert property (eng_mem_write_valid_o |-> eng_mem_write_o.from_slot);

  // I/O answers and staging
  a_io_ready :
  assert property (eng_io_rsp_valid_o |-> io_eng_rsp_ready_i && !io_reset_i);
  a_stage_free :
  assert property (eng_io_stage_free_o |-> io_eng_stage_valid_i);

  // Busy follows the slots
  a_busy :
  assert property (eng_regs_busy_o == $past(slot_busy != '0));

endmodule
/* verilator lint_on SYNCASYNCNET */

bind bb_home_engine bb_home_engine_checker u_engine_checker (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .cport_reset_i           (cport_reset_i),
    .io_reset_i              (io_reset_i),
    .evict_eng_detached_i    (evict_eng_detached_i),
    .evict_eng_lost_i        (evict_eng_lost_i),
    .tbl_eng_admit_valid_i   (tbl_eng_admit_valid_i),
    .tbl_eng_admit_i         (tbl_eng_admit_i),
    .eng_tbl_slot_done_o     (eng_tbl_slot_done_o),
    .eng_tbl_slot_ack_o      (eng_tbl_slot_ack_o),
    .eng_tbl_slot_retry_o    (eng_tbl_slot_retry_o),
    .eng_tbl_slot_full_o     (eng_tbl_slot_full_o),
    .eng_tbl_victim_line_o   (eng_tbl_victim_line_o),
    .tbl_eng_ack_wait_ready_i(tbl_eng_ack_wait_ready_i),
    .dir_eng_lookup_valid_i  (dir_eng_lookup_valid_i),
    .dir_eng_lookup_i        (dir_eng_lookup_i),
    .eng_dir_delta_valid_o   (eng_dir_delta_valid_o),
    .dir_eng_delta_ready_i   (dir_eng_delta_ready_i),
    .evict_pending_valid_i   (evict_pending_valid_i),
    .evict_pending_line_i    (evict_pending_line_i),
    .eng_cport_snp_valid_o   (eng_cport_snp_valid_o),
    .eng_cport_snp_o         (eng_cport_snp_o),
    .cport_eng_snp_ready_i   (cport_eng_snp_ready_i),
    .cport_eng_srsp_valid_i  (cport_eng_srsp_valid_i),
    .cport_eng_srsp_i        (cport_eng_srsp_i),
    .eng_cport_dat_valid_o   (eng_cport_dat_valid_o),
    .cport_eng_dat_ready_i   (cport_eng_dat_ready_i),
    .io_eng_stage_valid_i    (io_eng_stage_valid_i),
    .eng_io_stage_free_o     (eng_io_stage_free_o),
    .eng_io_rsp_valid_o      (eng_io_rsp_valid_o),
    .io_eng_rsp_ready_i      (io_eng_rsp_ready_i),
    .eng_mem_read_valid_o    (eng_mem_read_valid_o),
    .eng_mem_read_line_o     (eng_mem_read_line_o),
    .eng_mem_write_valid_o   (eng_mem_write_valid_o),
    .eng_mem_write_o         (eng_mem_write_o),
    .eng_regs_busy_o         (eng_regs_busy_o),
    .eng_evict_snoop_busy_o  (eng_evict_snoop_busy_o),
    .mem_eng_rdata_valid_i   (mem_eng_rdata_valid_i),
    .mem_eng_rdata_i         (mem_eng_rdata_i),
    .slot_busy               (slot_busy),
    .slot_line               (slot_line),
    .slot_snp_req            (slot_snp_req),
    .slot_snoop_wait         (slot_snoop_wait),
    .slot_snoop_pending      (slot_snoop_pending),
    .slot_snp_taken          (slot_snp_taken),
    .slot_lost               (slot_lost),
    .slot_gone               (slot_gone),
    .slot_delta              (slot_delta),
    .slot_dat_grant          (slot_dat_grant),
    .slot_dat                (slot_dat),
    .slot_dat_req            (slot_dat_req),
    .slot_dat_started        (slot_dat_started),
    .slot_cache              (slot_cache),
    .slot_line_lost          (slot_line_lost),
    .slot_fwd_taken          (slot_fwd_taken),
    .fwd_flit                (fwd_flit),
    .slot_io_grant           (slot_io_grant),
    .slot_delta_grant        (slot_delta_grant),
    .slot_write_grant        (slot_write_grant),
    .seq_rsp_valid           (seq_rsp_valid),
    .seq_rsp_slot            (seq_rsp_slot),
    .seq_rsp_kill            (seq_rsp_kill)
);
