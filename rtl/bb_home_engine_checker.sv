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
    input logic                                          tbl_eng_admit_valid_i,
    input admit_t                                        tbl_eng_admit_i,
    input slot_mask_t                                    eng_tbl_slot_done_o,
    input slot_mask_t                                    eng_tbl_slot_ack_o,
    input slot_mask_t                                    eng_tbl_slot_retry_o,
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
    input slot_mask_t                                    slot_busy,
    input line_addr_t      [      SLOTS-1:0]             slot_line,
    input logic            [      SLOTS-1:0][CACHES-1:0] slot_snp_req,
    input cache_mask_t     [      SLOTS-1:0]             slot_snoop_wait,
    input slot_mask_t                                    slot_dat_grant,
    input dat_flit_t       [      SLOTS-1:0]             slot_dat,
    input slot_mask_t                                    slot_fwd_taken,
    input slot_mask_t                                    slot_io_grant,
    input slot_mask_t                                    slot_delta_grant,
    input slot_mask_t                                    slot_write_grant,
    input logic            [     CACHES-1:0]             seq_rsp_valid,
    input slot_id_t        [     CACHES-1:0]             seq_rsp_slot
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
  slot_mask_t               full_q;
  int unsigned              age_q          [SLOTS];
  logic                     progress;

  // Payload fields that no property reads
  wire                      unused_payload;
  assign unused_payload = ^{tbl_eng_admit_i, eng_cport_snp_o, eng_mem_write_o.slot,
                            eng_mem_write_o.cache, eng_mem_write_o.line, dir_eng_lookup_i.way,
                            dir_eng_lookup_i.hit};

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
      delta_pushed_q <= '0;
      full_q         <= '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        age_q[s] <= 0;
      end
    end else begin
      delta_pushed_q <= delta_pushed_q | slot_delta_grant;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        full_q[s] <= dir_eng_lookup_valid_i && (dir_eng_lookup_i.slot == slot_id_t'(s)) &&
                     dir_eng_lookup_i.full;
        if (tbl_eng_admit_valid_i && (tbl_eng_admit_i.slot == slot_id_t'(s))) begin
          delta_pushed_q[s] <= 1'b0;
          age_q[s]          <= 0;
        end else if (slot_busy[s] && progress) begin
          age_q[s] <= age_q[s] + 1;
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

    // DAT flits only with room in the port queue
    a_dat_ready :
    assert property (eng_cport_dat_valid_o[c] |-> cport_eng_dat_ready_i[c] && !cport_reset_i[c]);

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

    // Slots start idle, end once, and hand over an ACK wait only with room for it
    a_admit_idle :
    assert property (tbl_eng_admit_valid_i && (tbl_eng_admit_i.slot == slot_id_t'(s)) |->
                     !slot_busy[s]);
    a_lookup_busy :
    assert property (lookup_here |-> slot_busy[s]);
    a_done_busy :
    assert property (eng_tbl_slot_done_o[s] |-> slot_busy[s] && !eng_tbl_slot_retry_o[s]);
    // The last flit of the answer left with room in the ACK-wait table, one cycle before
    a_ack_done :
    assert property (eng_tbl_slot_ack_o[s] |-> eng_tbl_slot_done_o[s]
                     && $past(tbl_eng_ack_wait_ready_i));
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
    .tbl_eng_admit_valid_i   (tbl_eng_admit_valid_i),
    .tbl_eng_admit_i         (tbl_eng_admit_i),
    .eng_tbl_slot_done_o     (eng_tbl_slot_done_o),
    .eng_tbl_slot_ack_o      (eng_tbl_slot_ack_o),
    .eng_tbl_slot_retry_o    (eng_tbl_slot_retry_o),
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
    .slot_busy               (slot_busy),
    .slot_line               (slot_line),
    .slot_snp_req            (slot_snp_req),
    .slot_snoop_wait         (slot_snoop_wait),
    .slot_dat_grant          (slot_dat_grant),
    .slot_dat                (slot_dat),
    .slot_fwd_taken          (slot_fwd_taken),
    .slot_io_grant           (slot_io_grant),
    .slot_delta_grant        (slot_delta_grant),
    .slot_write_grant        (slot_write_grant),
    .seq_rsp_valid           (seq_rsp_valid),
    .seq_rsp_slot            (seq_rsp_slot)
);
