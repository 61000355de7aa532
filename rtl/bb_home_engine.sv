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

  // First and second request in the round-robin order of pick_round_robin, found side by side
  function automatic slot_mask_t [1:0] pick_first_two(slot_mask_t request, slot_id_t start);
    slot_mask_t [1:0] pick;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_mask_t ahead;
      for (int unsigned t = 0; t < SLOTS; t++) begin
        ahead[t] = request[t] && ((slot_id_t'(t) - start) < (slot_id_t'(s) - start));
      end
      pick[0][s] = request[s] && (ahead == '0);
      pick[1][s] = request[s] && (ahead != '0) && ((ahead & (ahead - 1'b1)) == '0);
    end
    return pick;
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
  logic             [          SLOTS-1:0][       1:0] slot_dat_ask;
  slot_mask_t                                         slot_dat_fail;
  dat_flit_t        [          SLOTS-1:0]             slot_dat;
  slot_mask_t                                         slot_dat_started;
  logic             [          SLOTS-1:0][       1:0] slot_fwd_ask;
  slot_mask_t                                         slot_fwd_fail_hold;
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
  line_addr_t       [         CACHES-1:0]             seq_enq_line;
  snp_msg_e         [         CACHES-1:0]             seq_enq_msg;
  slot_mask_t                                         slot_snp_invalid;
  line_addr_t                                         lookup_line;
  snp_msg_e                                           lookup_msg;
  logic             [         CACHES-1:0]             seq_rsp_valid;
  slot_id_t         [         CACHES-1:0]             seq_rsp_slot;
  srsp_flit_t       [         CACHES-1:0]             seq_rsp;
  logic             [         CACHES-1:0]             seq_rsp_kill;
  logic             [         CACHES-1:0]             seq_protocol_error;

  // Answer schedulers
  logic                                               ack_room;
  slot_mask_t                                         slot_dat_req;
  slot_id_t         [         CACHES-1:0]             dat_start_q;
  slot_mask_t       [         CACHES-1:0]             dat_pick;
  logic             [         CACHES-1:0]             dat_older;
  logic             [         CACHES-1:0]             dat_fwd;
  logic             [         CACHES-1:0]             dat_take;
  slot_id_t                                           fwd_slot;
  dat_flit_t                                          fwd_flit;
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
  amo_fn_e                                            amo_fn;
  strb_t                                              amo_strb;
  data_t                                              amo_old;
  data_t                                              amo_operand;
  data_t                                              amo_new;

  // Memory write data
  logic             [          SLOTS-1:0][DWORDS-1:0] wdata_select;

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
        .dat_ask_o           (slot_dat_ask[s]),
        .dat_fail_o          (slot_dat_fail[s]),
        .dat_o               (slot_dat[s]),
        .dat_started_o       (slot_dat_started[s]),
        .dat_grant_i         (slot_dat_grant[s]),
        .dat_drop_i          (slot_dat_drop[s]),
        .fwd_ask_o           (slot_fwd_ask[s]),
        .fwd_fail_hold_o     (slot_fwd_fail_hold[s]),
        .fwd_taken_i         (slot_fwd_taken[s]),
        .io_req_o            (slot_io_req[s]),
        .io_rsp_o            (slot_io_rsp[s]),
        .io_grant_i          (slot_io_grant[s]),
        .io_drop_i           (slot_io_drop[s]),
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

  // Line and kind of the snoops of this cycle's lookup
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_snp_invalid[s] = slot_snp_msg[s] == SNP_INVALID;
    end
    lookup_line = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (slot_lookup[s]) begin
        lookup_line = lookup_line | slot_line[s];
      end
    end
    lookup_msg = (dir_eng_lookup_i.lost || ((slot_lookup & slot_snp_invalid) != '0)) ? SNP_INVALID :
                                                                                      SNP_SHARED;
  end

  // Snoop enqueues, one per sequencer and cycle
  // The slot of this cycle's lookup goes first, so its snoops leave in the lookup cycle. Other
  // slots keep asking until they are taken, lowest slot first. The two lowest waiting slots and
  // their lines are found from flops, and the lookup only chooses between them late.
  always_comb begin
    slot_snp_taken = '0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      slot_mask_t waiting_first;
      slot_mask_t waiting_second;
      slot_mask_t waiting_pick;
      line_addr_t first_line;
      line_addr_t second_line;
      snp_msg_e   first_msg;
      snp_msg_e   second_msg;
      slot_mask_t pending;
      lookup_snoop[c] = 1'b0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        lookup_snoop[c] = lookup_snoop[c] || (slot_lookup[s] && slot_snp_req[s][c]);
        pending[s]      = slot_snoop_pending[s][c];
      end
      waiting_first  = pending & (~pending + slot_mask_t'(1));
      waiting_second = (pending & ~waiting_first) & (~(pending & ~waiting_first) + slot_mask_t'(1));
      first_line     = '0;
      second_line    = '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (waiting_first[s]) begin
          first_line = first_line | slot_line[s];
        end
        if (waiting_second[s]) begin
          second_line = second_line | slot_line[s];
        end
      end
      first_msg  = ((waiting_first & slot_snp_invalid) != '0) ? SNP_INVALID : SNP_SHARED;
      second_msg = ((waiting_second & slot_snp_invalid) != '0) ? SNP_INVALID : SNP_SHARED;

      // Pass over the lookup slot, which asks only through its lookup
      waiting_pick     = ((waiting_first & slot_lookup) != '0) ? waiting_second : waiting_first;
      snoop_pick[c]    = lookup_snoop[c] ? slot_lookup : waiting_pick;
      seq_enq_valid[c] = lookup_snoop[c] || (pending != '0);
      seq_enq_slot[c]  = lookup_snoop[c] ? dir_eng_lookup_i.slot : encode_slot(snoop_pick[c]);
      seq_enq_line[c]  = lookup_snoop[c] ? lookup_line :
                         ((waiting_first & slot_lookup) != '0) ? second_line : first_line;
      seq_enq_msg[c]   = lookup_snoop[c] ? lookup_msg :
                         ((waiting_first & slot_lookup) != '0) ? second_msg : first_msg;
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
        .enq_line_i      (seq_enq_line[c]),
        .enq_msg_i       (seq_enq_msg[c]),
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

  // Apply the room in the ACK-wait table and a failing R beat to the asks of the slots
  assign ack_room = tbl_eng_ack_wait_ready_i;
  assign fwd_slot = mem_eng_rdata_i.slot;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_dat_req[s] = slot_dat_ask[s][ack_room] &&
                        !(slot_rdata_valid[s] && mem_eng_rdata_i.err && slot_dat_fail[s]);
    end
  end

  // Fill flit of the R beat, with txn, state and err of its slot's buffered answer
  always_comb begin
    fwd_flit       = '0;
    fwd_flit.msg   = DAT_FILL;
    fwd_flit.txn   = slot_dat[fwd_slot].txn;
    fwd_flit.beat  = mem_eng_rdata_i.beat;
    fwd_flit.state = slot_dat[fwd_slot].state;
    fwd_flit.err   = slot_dat[fwd_slot].err || mem_eng_rdata_i.err;
    fwd_flit.data  = fwd_flit.err ? '0 : mem_eng_rdata_i.data;
  end

  // DAT schedulers: buffered beats of a started Fill, then the R beat, then round robin
  // A beat that lost its cycle to an EvictAck waits in the line buffer. It goes ahead of the R
  // beats of other Fills, so the older Fill ends first and its MSHR frees. A port in endpoint
  // reset drops its answers, so the slots drain without ready. Answers are dropped until the
  // scrub after the reset has ended, because the transaction IDs they carry belong to the cache
  // from before its reset.
  // The arbitration runs on flops for both cases of the ACK-wait room. It finds the winner and
  // the runner-up, because the R beat can only take its own slot out, and the late inputs then
  // choose among them.
  for (genvar c = 0; c < CACHES; c++) begin : g_dat
    slot_mask_t             mine;
    slot_mask_t [1:0]       request_first;
    slot_mask_t [1:0]       request_second;
    slot_mask_t [1:0]       started_first;
    slot_mask_t [1:0]       started_second;
    slot_mask_t [1:0]       fail_first;
    slot_mask_t [1:0][1:0]  leave_first;
    slot_mask_t [1:0][1:0]  fwd_ok;
    slot_mask_t [1:0]       pick;
    logic       [1:0]       older;
    logic       [1:0]       request_any;
    logic                   fwd_here;
    dat_flit_t              picked;

    // Arbitrate from flops, and mark the slots that the R beat can take out
    always_comb begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        mine[s] = slot_cache[s] == cache_id_t'(c);
      end
      for (int unsigned room = 0; room < 2; room++) begin
        slot_mask_t request;
        slot_mask_t forward;
        for (int unsigned s = 0; s < SLOTS; s++) begin
          request[s] = slot_dat_ask[s][room] && mine[s];
          forward[s] = slot_fwd_ask[s][room];
        end
        {request_second[room], request_first[room]} = pick_first_two(request, dat_start_q[c]);
        {started_second[room], started_first[room]} =
            pick_first_two(request & slot_dat_started, dat_start_q[c]);
        fail_first[room]     = request_first[room] & slot_dat_fail;
        leave_first[room][0] = started_first[room] & forward;
        leave_first[room][1] = started_first[room] &
                               (slot_dat_fail | (forward & ~slot_fwd_fail_hold));
        fwd_ok[room][0]      = forward & mine;
        fwd_ok[room][1]      = forward & ~slot_fwd_fail_hold & mine;
      end
    end

    // Take the R beat's slot out where it fails or forwards
    always_comb begin
      for (int unsigned room = 0; room < 2; room++) begin
        logic request_out;
        logic started_out;
        request_out = mem_eng_rdata_valid_i && mem_eng_rdata_i.err && fail_first[room][fwd_slot];
        started_out = mem_eng_rdata_valid_i &&
                      leave_first[room][mem_eng_rdata_i.err][fwd_slot];
        request_any[room] = (request_first[room] != '0) &&
                            !(request_out && (request_second[room] == '0));
        older[room] = (started_first[room] != '0) &&
                      !(started_out && (started_second[room] == '0));
        if (older[room]) begin
          pick[room] = started_out ? started_second[room] : started_first[room];
        end else begin
          pick[room] = request_out ? request_second[room] : request_first[room];
        end
      end
    end

    // Choose with the room and the ready of this cycle
    assign fwd_here     = mem_eng_rdata_valid_i && fwd_ok[ack_room][mem_eng_rdata_i.err][fwd_slot];
    assign dat_pick[c]  = pick[ack_room];
    assign dat_older[c] = older[ack_room];
    assign dat_fwd[c]   = fwd_here && cport_eng_dat_ready_i[c] && !cache_gone[c] && !dat_older[c];
    assign dat_take[c]  = !dat_fwd[c] && request_any[ack_room] &&
                          (cport_eng_dat_ready_i[c] || cache_gone[c]);

    always_comb begin
      picked = '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (dat_pick[c][s]) begin
          picked = picked | slot_dat[s];
        end
      end
    end

    assign eng_cport_dat_valid_o[c] = dat_fwd[c] || (dat_take[c] && !cache_gone[c]);
    assign eng_cport_dat_o[c] = dat_fwd[c] ? fwd_flit : picked;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dat_start_q[c] <= '0;
      end else if (dat_take[c]) begin
        dat_start_q[c] <= encode_slot(dat_pick[c]) + 1'b1;
      end
    end
  end

  always_comb begin
    slot_dat_grant = '0;
    slot_dat_drop  = '0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      if (dat_take[c]) begin
        if (cache_gone[c]) begin
          slot_dat_drop = slot_dat_drop | dat_pick[c];
        end else begin
          slot_dat_grant = slot_dat_grant | dat_pick[c];
        end
      end
    end
  end

  assign slot_fwd_taken = (dat_fwd != '0) ? slot_rdata_valid : '0;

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

  // Read the W beat with one select per slot and beat, so no select bit fans out to every buffer
  always_comb begin
    eng_mem_wdata_o = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      for (int unsigned b = 0; b < DWORDS; b++) begin
        wdata_select[s][b] = (mem_eng_wdata_slot_i == slot_id_t'(s)) &&
                             (mem_eng_wdata_beat_i == dword_t'(b));
        eng_mem_wdata_o = eng_mem_wdata_o | ({DATA_W{wdata_select[s][b]}} & slot_line_data[s][b]);
      end
    end
  end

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
  assign slot_amo_grant = amo_pick;

  always_comb begin
    logic [$bits(amo_fn_e)-1:0] fn;
    fn          = '0;
    amo_strb    = '0;
    amo_old     = '0;
    amo_operand = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (amo_pick[s]) begin
        fn          = fn | slot_amo_fn[s];
        amo_strb    = amo_strb | slot_amo_strb[s];
        amo_old     = amo_old | slot_amo_old[s];
        amo_operand = amo_operand | slot_amo_operand[s];
      end
    end
    amo_fn = amo_fn_e'(fn);
  end

  bb_amo_alu u_amo_alu (
      .amo_fn_i (amo_fn),
      .strb_i   (amo_strb),
      .old_i    (amo_old),
      .operand_i(amo_operand),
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
