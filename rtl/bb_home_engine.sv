// Bushbaby home transaction engine

module bb_home_engine
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Endpoint state
    input logic [CACHES-1:0] cport_reset_i,
    input logic              io_reset_i,
    input logic [CACHES-1:0] evict_eng_detached_i,
    input logic [CACHES-1:0] evict_eng_lost_i,

    // Admission and slot release
    input  logic                   tbl_eng_admit_valid_i,
    input  admit_t                 tbl_eng_admit_i,
    output slot_mask_t             eng_tbl_slot_done_o,
    output slot_mask_t             eng_tbl_slot_ack_o,
    output slot_mask_t             eng_tbl_slot_retry_o,
    output slot_mask_t             eng_tbl_slot_full_o,
    output line_addr_t [SLOTS-1:0] eng_tbl_victim_line_o,
    input  logic                   tbl_eng_ack_wait_ready_i,

    // Snoop filter
    input  logic            dir_eng_lookup_valid_i,
    input  dir_lookup_rsp_t dir_eng_lookup_i,
    output logic            eng_dir_delta_valid_o,
    output eng_delta_t      eng_dir_delta_o,
    input  logic            dir_eng_delta_ready_i,
    input  logic            dir_eng_delta_done_valid_i,
    input  slot_id_t        dir_eng_delta_done_slot_i,

    // Queued evictions
    input logic       [EVQ_ENTRIES-1:0] evict_pending_valid_i,
    input line_addr_t [EVQ_ENTRIES-1:0] evict_pending_line_i,

    // Cache ports
    output logic       [CACHES-1:0] eng_cport_snp_valid_o,
    output snp_flit_t  [CACHES-1:0] eng_cport_snp_o,
    input  logic       [CACHES-1:0] cport_eng_snp_ready_i,
    input  logic       [CACHES-1:0] cport_eng_srsp_valid_i,
    input  srsp_flit_t [CACHES-1:0] cport_eng_srsp_i,
    output logic       [CACHES-1:0] eng_cport_dat_valid_o,
    output dat_flit_t  [CACHES-1:0] eng_cport_dat_o,
    input  logic       [CACHES-1:0] cport_eng_dat_ready_i,

    // I/O port
    input  logic                      io_eng_stage_valid_i,
    input  data_t        [DWORDS-1:0] io_eng_stage_data_i,
    input  strb_t        [DWORDS-1:0] io_eng_stage_strb_i,
    output logic                      eng_io_stage_free_o,
    output logic                      eng_io_rsp_valid_o,
    output io_rsp_flit_t              eng_io_rsp_o,
    input  logic                      io_eng_rsp_ready_i,

    // Memory port
    output slot_mask_t             eng_mem_read_valid_o,
    output line_addr_t [SLOTS-1:0] eng_mem_read_line_o,
    input  logic                   mem_eng_rdata_valid_i,
    input  mem_rdata_t             mem_eng_rdata_i,
    output logic                   eng_mem_write_valid_o,
    output mem_write_t             eng_mem_write_o,
    input  slot_mask_t             mem_eng_write_done_i,
    input  slot_id_t               mem_eng_wdata_slot_i,
    input  dword_t                 mem_eng_wdata_beat_i,
    output data_t                  eng_mem_wdata_o,

    // Registers
    output slot_mask_t                  eng_dir_hold_valid_o,
    output line_addr_t      [SLOTS-1:0] eng_dir_hold_line_o,
    output cache_mask_t                 eng_evict_snoop_busy_o,
    output slot_mask_t                  eng_evict_slot_busy_o,
    output logic                        eng_regs_busy_o,
    output engine_events_t              eng_regs_events_o,
    output protocol_error_t             eng_regs_protocol_error_o
);

  localparam int unsigned EVENT_PENDING_W = SLOT_W + 1;

  typedef logic [SLOTS-1:0][CACHES-1:0] slot_cache_mask_t;

  // Lowest request at or after the start position, else the lowest request
  function automatic slot_mask_t pick_round_robin(slot_mask_t request, slot_id_t start);
    slot_mask_t upper;
    slot_mask_t pool;
    upper = request & ~((slot_mask_t'(1) << start) - slot_mask_t'(1));
    pool  = (upper != '0) ? upper : request;
    return pool & (~pool + slot_mask_t'(1));
  endfunction

  function automatic slot_id_t encode_slot(slot_mask_t onehot);
    slot_id_t index;
    index = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (onehot[s]) begin
        index = index | slot_id_t'(s);
      end
    end
    return index;
  endfunction

  // Slot outputs
  slot_mask_t                                         slot_busy;
  line_addr_t       [          SLOTS-1:0]             slot_line;
  cache_id_t        [          SLOTS-1:0]             slot_cache;
  snp_msg_e         [          SLOTS-1:0]             slot_snp_msg;
  slot_mask_t                                         slot_evict_match;
  slot_cache_mask_t                                   slot_snp_req;
  slot_mask_t                                         slot_no_snoop;
  slot_mask_t                                         slot_write_req;
  data_t            [          SLOTS-1:0][DWORDS-1:0] slot_line_data;
  slot_mask_t                                         slot_delta_req;
  dir_delta_t       [          SLOTS-1:0]             slot_delta;
  slot_mask_t                                         slot_amo_req;
  amo_fn_e          [          SLOTS-1:0]             slot_amo_fn;
  strb_t            [          SLOTS-1:0]             slot_amo_strb;
  data_t            [          SLOTS-1:0]             slot_amo_old;
  data_t            [          SLOTS-1:0]             slot_amo_operand;
  slot_mask_t                                         slot_dat_req;
  dat_flit_t        [          SLOTS-1:0]             slot_dat;
  slot_mask_t                                         slot_dat_started;
  slot_mask_t                                         slot_fwd_valid;
  dat_flit_t        [          SLOTS-1:0]             slot_fwd;
  slot_mask_t                                         slot_io_req;
  io_rsp_flit_t     [          SLOTS-1:0]             slot_io_rsp;
  slot_mask_t                                         slot_cache_to_cache;
  slot_mask_t                                         slot_back_invalidate;
  slot_mask_t                                         slot_line_lost;
  slot_mask_t                                         slot_hold;
  cache_mask_t      [          SLOTS-1:0]             slot_snoop_wait;
  cache_mask_t      [          SLOTS-1:0]             slot_snoop_pending;
  slot_mask_t                                         slot_lost;
  slot_mask_t                                         slot_gone;

  // Slot inputs
  slot_mask_t                                         slot_admit;
  slot_mask_t                                         slot_lookup;
  slot_cache_mask_t                                   slot_snp_taken;
  slot_cache_mask_t                                   slot_srsp_valid;
  slot_mask_t                                         slot_rdata_valid;
  slot_mask_t                                         slot_write_grant;
  slot_mask_t                                         slot_delta_grant;
  slot_mask_t                                         slot_delta_done;
  slot_mask_t                                         slot_amo_grant;
  slot_mask_t                                         slot_dat_grant;
  slot_mask_t                                         slot_dat_drop;
  slot_mask_t                                         slot_fwd_taken;
  slot_mask_t                                         slot_io_grant;
  slot_mask_t                                         slot_io_drop;

  // Snoop sequencers and their enqueue arbiters
  cache_mask_t                                        cache_gone;
  logic             [         CACHES-1:0]             lookup_snoop;
  slot_mask_t       [         CACHES-1:0]             snoop_pick;
  logic             [         CACHES-1:0]             seq_enq_valid;
  slot_id_t         [         CACHES-1:0]             seq_enq_slot;
  logic             [         CACHES-1:0]             seq_rsp_valid;
  slot_id_t         [         CACHES-1:0]             seq_rsp_slot;
  srsp_flit_t       [         CACHES-1:0]             seq_rsp;
  logic             [         CACHES-1:0]             seq_rsp_kill;
  logic             [         CACHES-1:0]             seq_protocol_error;

  // Answer schedulers
  slot_id_t         [         CACHES-1:0]             dat_start_q;
  slot_mask_t       [         CACHES-1:0]             dat_pick;
  logic             [         CACHES-1:0]             dat_older;
  logic             [         CACHES-1:0]             dat_fwd;
  logic             [         CACHES-1:0]             dat_take;
  slot_id_t                                           fwd_slot;
  cache_id_t                                          fwd_cache;
  slot_id_t                                           io_start_q;
  logic                                               io_lock_q;
  slot_id_t                                           io_lock_slot_q;
  slot_mask_t                                         io_request;
  slot_mask_t                                         io_pick;
  logic                                               io_take;
  io_rsp_flit_t                                       io_rsp;

  // Memory write and delta pushes
  slot_id_t                                           write_start_q;
  slot_mask_t                                         write_pick;
  logic                                               write_valid_q;
  mem_write_t                                         write_q;
  slot_id_t                                           delta_start_q;
  slot_mask_t                                         delta_pick;
  logic                                               delta_valid_q;
  eng_delta_t                                         delta_q;

  // Atomic ALU
  slot_mask_t                                         amo_pick;
  slot_id_t                                           amo_slot;
  data_t                                              amo_new;

  // Victim of a full set
  line_addr_t                                         victim_q;

  // Events, errors and status
  logic                                               busy_q;
  engine_events_t                                     events_q;
  logic             [EVENT_PENDING_W-1:0]             c2c_pending_q;
  logic             [EVENT_PENDING_W-1:0]             c2c_count;
  logic             [EVENT_PENDING_W-1:0]             back_inval_pending_q;
  logic             [EVENT_PENDING_W-1:0]             back_inval_count;
  logic             [EVENT_PENDING_W-1:0]             line_lost_pending_q;
  logic             [EVENT_PENDING_W-1:0]             line_lost_count;
  protocol_error_t                                    protocol_error_q;
  logic                                               stage_free_q;

  // A cache in endpoint reset, or not yet scrubbed after one, gets no answer
  assign cache_gone = cport_reset_i | evict_eng_lost_i;

  // Deliver admissions, lookups, data and completions to their slots
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_admit[s] = tbl_eng_admit_valid_i && (tbl_eng_admit_i.slot == slot_id_t'(s));
      slot_lookup[s] = dir_eng_lookup_valid_i && (dir_eng_lookup_i.slot == slot_id_t'(s));
      slot_rdata_valid[s] = mem_eng_rdata_valid_i && (mem_eng_rdata_i.slot == slot_id_t'(s));
      slot_delta_done[s]  = dir_eng_delta_done_valid_i &&
                            (dir_eng_delta_done_slot_i == slot_id_t'(s));
      for (int unsigned c = 0; c < CACHES; c++) begin
        slot_srsp_valid[s][c] = seq_rsp_valid[c] && (seq_rsp_slot[c] == slot_id_t'(s));
      end
    end
  end

  // Compare every slot line with the queued evictions
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_evict_match[s] = 1'b0;
      for (int unsigned e = 0; e < EVQ_ENTRIES; e++) begin
        if (evict_pending_valid_i[e] && (evict_pending_line_i[e] == slot_line[s])) begin
          slot_evict_match[s] = 1'b1;
        end
      end
    end
  end

  // Slots
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    bb_home_slot u_slot (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .admit_valid_i       (slot_admit[s]),
        .admit_i             (tbl_eng_admit_i),
        .io_stage_data_i     (io_eng_stage_data_i),
        .io_stage_strb_i     (io_eng_stage_strb_i),
        .lookup_valid_i      (slot_lookup[s]),
        .lookup_i            (dir_eng_lookup_i),
        .retry_o             (eng_tbl_slot_retry_o[s]),
        .no_snoop_o          (slot_no_snoop[s]),
        .busy_o              (slot_busy[s]),
        .line_o              (slot_line[s]),
        .cache_o             (slot_cache[s]),
        .snp_msg_o           (slot_snp_msg[s]),
        .evict_match_i       (slot_evict_match[s]),
        .cache_gone_i        (cache_gone),
        .io_gone_i           (io_reset_i),
        .snp_req_o           (slot_snp_req[s]),
        .snp_taken_i         (slot_snp_taken[s]),
        .srsp_valid_i        (slot_srsp_valid[s]),
        .srsp_i              (seq_rsp),
        .srsp_kill_i         (seq_rsp_kill),
        .read_valid_o        (eng_mem_read_valid_o[s]),
        .rdata_valid_i       (slot_rdata_valid[s]),
        .rdata_i             (mem_eng_rdata_i),
        .write_req_o         (slot_write_req[s]),
        .write_grant_i       (slot_write_grant[s]),
        .write_done_i        (mem_eng_write_done_i[s]),
        .line_data_o         (slot_line_data[s]),
        .delta_req_o         (slot_delta_req[s]),
        .delta_o             (slot_delta[s]),
        .delta_grant_i       (slot_delta_grant[s]),
        .delta_done_i        (slot_delta_done[s]),
        .amo_req_o           (slot_amo_req[s]),
        .amo_fn_o            (slot_amo_fn[s]),
        .amo_strb_o          (slot_amo_strb[s]),
        .amo_old_o           (slot_amo_old[s]),
        .amo_operand_o       (slot_amo_operand[s]),
        .amo_grant_i         (slot_amo_grant[s]),
        .amo_new_i           (amo_new),
        .dat_req_o           (slot_dat_req[s]),
        .dat_o               (slot_dat[s]),
        .dat_started_o       (slot_dat_started[s]),
        .dat_grant_i         (slot_dat_grant[s]),
        .dat_drop_i          (slot_dat_drop[s]),
        .fwd_valid_o         (slot_fwd_valid[s]),
        .fwd_o               (slot_fwd[s]),
        .fwd_taken_i         (slot_fwd_taken[s]),
        .io_req_o            (slot_io_req[s]),
        .io_rsp_o            (slot_io_rsp[s]),
        .io_grant_i          (slot_io_grant[s]),
        .io_drop_i           (slot_io_drop[s]),
        .tbl_ack_wait_ready_i(tbl_eng_ack_wait_ready_i),
        .done_o              (eng_tbl_slot_done_o[s]),
        .ack_o               (eng_tbl_slot_ack_o[s]),
        .cache_to_cache_o    (slot_cache_to_cache[s]),
        .back_invalidate_o   (slot_back_invalidate[s]),
        .line_lost_o         (slot_line_lost[s]),
        .hold_o              (slot_hold[s]),
        .snoop_wait_o        (slot_snoop_wait[s]),
        .snoop_pending_o     (slot_snoop_pending[s]),
        .lost_o              (slot_lost[s]),
        .gone_o              (slot_gone[s])
    );
    assign eng_mem_read_line_o[s] = slot_line[s];
  end

  // Snoop enqueues, one per sequencer and cycle
  // The slot of this cycle's lookup goes first, so its snoops leave in the lookup cycle. Other
  // slots keep asking until they are taken, lowest slot first.
  always_comb begin
    slot_snp_taken = '0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      slot_mask_t waiting;
      lookup_snoop[c]  = 1'b0;
      seq_enq_valid[c] = 1'b0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        lookup_snoop[c]  = lookup_snoop[c] || (slot_lookup[s] && slot_snp_req[s][c]);
        seq_enq_valid[c] = seq_enq_valid[c] || slot_snp_req[s][c];
        waiting[s]       = slot_snp_req[s][c] && !slot_lookup[s];
      end
      snoop_pick[c]   = lookup_snoop[c] ? slot_lookup : (waiting & (~waiting + slot_mask_t'(1)));
      seq_enq_slot[c] = lookup_snoop[c] ? dir_eng_lookup_i.slot : encode_slot(snoop_pick[c]);
      for (int unsigned s = 0; s < SLOTS; s++) begin
        slot_snp_taken[s][c] = snoop_pick[c][s];
      end
    end
  end

  // Snoop sequencers
  for (genvar c = 0; c < CACHES; c++) begin : g_seq
    bb_home_snoop_seq u_seq (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .reset_i         (cport_reset_i[c]),
        .detached_i      (evict_eng_detached_i[c]),
        .lost_i          (evict_eng_lost_i[c]),
        .enq_valid_i     (seq_enq_valid[c]),
        .enq_slot_i      (seq_enq_slot[c]),
        .slot_line_i     (slot_line),
        .slot_msg_i      (slot_snp_msg),
        .snp_valid_o     (eng_cport_snp_valid_o[c]),
        .snp_o           (eng_cport_snp_o[c]),
        .snp_ready_i     (cport_eng_snp_ready_i[c]),
        .srsp_valid_i    (cport_eng_srsp_valid_i[c]),
        .srsp_i          (cport_eng_srsp_i[c]),
        .rsp_valid_o     (seq_rsp_valid[c]),
        .rsp_slot_o      (seq_rsp_slot[c]),
        .rsp_o           (seq_rsp[c]),
        .rsp_kill_o      (seq_rsp_kill[c]),
        .protocol_error_o(seq_protocol_error[c]),
        .busy_o          (eng_evict_snoop_busy_o[c])
    );
  end

  // Forward an R beat to its Fill when the slot allows it
  assign fwd_slot  = mem_eng_rdata_i.slot;
  assign fwd_cache = slot_cache[fwd_slot];

  // DAT schedulers: buffered beats of a started Fill, then the R beat, then round robin
  // A beat that lost its cycle to an EvictAck waits in the line buffer. It goes ahead of the R
  // beats of other Fills, so the older Fill ends first and its MSHR frees. A port in endpoint
  // reset drops its answers, so the slots drain without ready. Answers are dropped until the
  // scrub after the reset has ended, because the transaction IDs they carry belong to the cache
  // from before its reset.
  always_comb begin
    slot_dat_grant = '0;
    slot_dat_drop  = '0;
    slot_fwd_taken = '0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      slot_mask_t request;
      slot_mask_t started;
      logic       fwd_here;
      fwd_here = slot_fwd_valid[fwd_slot] && (fwd_cache == cache_id_t'(c));
      for (int unsigned s = 0; s < SLOTS; s++) begin
        request[s] = slot_dat_req[s] && (slot_cache[s] == cache_id_t'(c));
        started[s] = request[s] && slot_dat_started[s] &&
                     !(fwd_here && (slot_id_t'(s) == fwd_slot));
      end
      dat_older[c] = started != '0;
      dat_fwd[c]   = fwd_here && cport_eng_dat_ready_i[c] && !cache_gone[c] && !dat_older[c];
      dat_pick[c]  = pick_round_robin(dat_older[c] ? started : request, dat_start_q[c]);
      dat_take[c]  = !dat_fwd[c] && (request != '0) && (cport_eng_dat_ready_i[c] || cache_gone[c]);
      if (dat_take[c]) begin
        if (cache_gone[c]) begin
          slot_dat_drop = slot_dat_drop | dat_pick[c];
        end else begin
          slot_dat_grant = slot_dat_grant | dat_pick[c];
        end
      end
      if (dat_fwd[c]) begin
        slot_fwd_taken[fwd_slot] = 1'b1;
      end
    end
  end

  for (genvar c = 0; c < CACHES; c++) begin : g_dat
    dat_flit_t picked;

    always_comb begin
      picked = '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (dat_pick[c][s]) begin
          picked = picked | slot_dat[s];
        end
      end
    end

    assign eng_cport_dat_valid_o[c] = dat_fwd[c] || (dat_take[c] && !cache_gone[c]);
    assign eng_cport_dat_o[c] = dat_fwd[c] ? slot_fwd[fwd_slot] : picked;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dat_start_q[c] <= '0;
      end else if (dat_take[c]) begin
        dat_start_q[c] <= encode_slot(dat_pick[c]) + 1'b1;
      end
    end
  end

  // IORSP scheduler
  // A ReadData keeps the channel until its last beat, so its flits stay together.
  assign io_request = io_lock_q ? (slot_io_req & (slot_mask_t'(1) << io_lock_slot_q)) : slot_io_req;
  assign io_pick = pick_round_robin(io_request, io_start_q);
  assign io_take = (io_request != '0) && (io_eng_rsp_ready_i || io_reset_i);
  assign slot_io_grant = (io_take && !io_reset_i) ? io_pick : '0;
  assign slot_io_drop = (io_take && io_reset_i) ? io_pick : '0;

  always_comb begin
    io_rsp = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (io_pick[s]) begin
        io_rsp = io_rsp | slot_io_rsp[s];
      end
    end
  end

  assign eng_io_rsp_valid_o = io_take && !io_reset_i;
  assign eng_io_rsp_o = io_rsp;

  // Release the channel when the port is reset, because the locked slot then stops asking
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_start_q     <= '0;
      io_lock_q      <= 1'b0;
      io_lock_slot_q <= '0;
    end else if (io_reset_i) begin
      io_lock_q <= 1'b0;
    end else if (io_take) begin
      io_start_q     <= encode_slot(io_pick) + 1'b1;
      io_lock_q      <= !io_rsp.last;
      io_lock_slot_q <= encode_slot(io_pick);
    end
  end

  // Memory write push, registered
  assign write_pick = pick_round_robin(slot_write_req, write_start_q);
  assign slot_write_grant = write_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_start_q <= '0;
      write_valid_q <= 1'b0;
      write_q       <= '0;
    end else begin
      write_valid_q <= slot_write_req != '0;
      if (slot_write_req != '0) begin
        write_start_q     <= encode_slot(write_pick) + 1'b1;
        write_q.from_slot <= 1'b1;
        write_q.slot      <= encode_slot(write_pick);
        write_q.cache     <= '0;
        write_q.line      <= slot_line[encode_slot(write_pick)];
      end
    end
  end

  assign eng_mem_write_valid_o = write_valid_q;
  assign eng_mem_write_o = write_q;
  assign eng_mem_wdata_o = slot_line_data[mem_eng_wdata_slot_i][mem_eng_wdata_beat_i];

  // Directory delta push, registered
  assign delta_pick = dir_eng_delta_ready_i ? pick_round_robin(slot_delta_req, delta_start_q) : '0;
  assign slot_delta_grant = delta_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_start_q <= '0;
      delta_valid_q <= 1'b0;
      delta_q       <= '0;
    end else begin
      delta_valid_q <= delta_pick != '0;
      if (delta_pick != '0) begin
        delta_start_q <= encode_slot(delta_pick) + 1'b1;
        delta_q.slot  <= encode_slot(delta_pick);
        delta_q.delta <= slot_delta[encode_slot(delta_pick)];
      end
    end
  end

  assign eng_dir_delta_valid_o = delta_valid_q;
  assign eng_dir_delta_o = delta_q;

  // Atomic ALU shared by the slots, lowest slot first
  assign amo_pick = slot_amo_req & (~slot_amo_req + slot_mask_t'(1));
  assign amo_slot = encode_slot(amo_pick);
  assign slot_amo_grant = amo_pick;

  bb_amo_alu u_amo_alu (
      .amo_fn_i (slot_amo_fn[amo_slot]),
      .strb_i   (slot_amo_strb[amo_slot]),
      .old_i    (slot_amo_old[amo_slot]),
      .operand_i(slot_amo_operand[amo_slot]),
      .new_o    (amo_new)
  );

  // Free the I/O staging line once a WriteUnique has copied it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_free_q <= 1'b0;
    end else begin
      stage_free_q <= tbl_eng_admit_valid_i && (tbl_eng_admit_i.kind == KIND_WRITE_UNIQUE);
    end
  end

  // The I/O port drops its staging line in the cycle its link falls, a cycle before io_reset_i,
  // so the release is held back while the port is in reset.
  assign eng_io_stage_free_o = stage_free_q && !io_reset_i;

  // Name the victim line of a full set with the retry, which is always for a full set
  always_ff @(posedge clk_i) begin
    if (dir_eng_lookup_valid_i && dir_eng_lookup_i.full) begin
      victim_q <= dir_eng_lookup_i.victim;
    end
  end

  assign eng_tbl_slot_full_o   = eng_tbl_slot_retry_o;
  assign eng_tbl_victim_line_o = {SLOTS{victim_q}};

  // Count cache-to-cache transfers, back-invalidations and lost lines, one pulse per cycle each
  always_comb begin
    c2c_count = '0;
    back_inval_count = '0;
    line_lost_count = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      c2c_count = c2c_count + EVENT_PENDING_W'(slot_cache_to_cache[s]);
      back_inval_count = back_inval_count + EVENT_PENDING_W'(slot_back_invalidate[s]);
      line_lost_count = line_lost_count + EVENT_PENDING_W'(slot_line_lost[s]);
    end
  end

  // Events, errors and status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q               <= 1'b0;
      events_q             <= '0;
      c2c_pending_q        <= '0;
      back_inval_pending_q <= '0;
      line_lost_pending_q  <= '0;
      protocol_error_q     <= '0;
    end else begin
      busy_q <= slot_busy != '0;
      events_q.snoops_sent <= eng_cport_snp_valid_o;
      events_q.no_snoop <= slot_no_snoop != '0;
      events_q.back_invalidate <= (back_inval_pending_q != '0) || (back_inval_count != '0);
      events_q.cache_to_cache <= (c2c_pending_q != '0) || (c2c_count != '0);
      c2c_pending_q            <= c2c_pending_q + c2c_count -
                                  EVENT_PENDING_W'((c2c_pending_q != '0) || (c2c_count != '0));
      back_inval_pending_q <= back_inval_pending_q + back_inval_count -
          EVENT_PENDING_W'((back_inval_pending_q != '0) || (back_inval_count != '0));
      events_q.line_lost <= (line_lost_pending_q != '0) || (line_lost_count != '0);
      line_lost_pending_q <= line_lost_pending_q + line_lost_count -
          EVENT_PENDING_W'((line_lost_pending_q != '0) || (line_lost_count != '0));
      protocol_error_q.valid <= seq_protocol_error != '0;
      protocol_error_q.port <= '0;
      for (int unsigned c = CACHES; c > 0; c--) begin
        if (seq_protocol_error[c-1]) begin
          protocol_error_q.port <= port_id_t'(c - 1);
        end
      end
    end
  end

  assign eng_regs_busy_o = busy_q;
  assign eng_evict_slot_busy_o = slot_busy;

  // Show the lines to which slots will add a holder, so the directory keeps their ways
  assign eng_dir_hold_valid_o = slot_hold;
  assign eng_dir_hold_line_o = slot_line;
  assign eng_regs_events_o = events_q;
  assign eng_regs_protocol_error_o = protocol_error_q;

  // Status read only by the bound checker
  wire unused_status;
  assign unused_status = ^{io_eng_stage_valid_i, slot_snoop_wait, slot_snoop_pending, slot_lost,
                           slot_gone};

endmodule
