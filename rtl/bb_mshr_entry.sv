// Bushbaby-L1D miss status holding register

module bb_mshr_entry
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
#(
    parameter bit       AMO_EN = 1'b1,
    parameter mshr_id_t ID     = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation and merge
    input logic        alloc_valid_i,
    // The line state of an Upgrade is not needed here, because the grant always installs M
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_alloc_t alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        merge_valid_i,
    input logic        stage_i,
    input access_t     access_i,

    // Lookup and reservation
    output logic       active_o,
    output logic       active_next_o,
    output line_addr_t line_o,
    output logic       merge_ok_o,
    output logic       way_reserved_o,
    output way_t       way_o,

    // Fill and grant flits
    output logic                  expect_fill_o,
    output logic                  expect_grant_o,
    output logic                  expect_atomic_o,
    output logic     [DWORDS-1:0] present_o,
    output logic     [DWORDS-1:0] answer_valid_o,
    output core_id_t [DWORDS-1:0] answer_id_o,
    input  logic                  dat_data_i,
    input  dword_t                dat_beat_i,
    input  moesi_e                dat_state_i,
    input  logic                  dat_err_i,
    input  logic                  dat_grant_i,
    input  logic                  dat_answered_i,

    // Pipeline ops and their results
    output logic                            op_valid_o,
    output mshr_op_t                        op_o,
    output logic          [MSHR_SLOT_W-1:0] op_slot_o,
    input  logic                            op_taken_i,
    input  logic                            op_accepted_i,
    input  logic                            evict_done_i,
    input  evict_result_e                   evict_result_i,
    input  logic                            copy_done_valid_i,
    input  burst_req_t                      copy_done_i,
    input  logic                            replay_done_i,
    input  logic                            line_lost_i,

    // Fabric requests and acknowledgements
    output logic      req_valid_o,
    output req_flit_t req_o,
    input  logic      req_taken_i,
    input  logic      req_sent_i,
    output logic      ack_valid_o,
    output logic      ack_hold_o,
    output logic      ack_retire_o,
    output ack_flit_t ack_o,
    input  logic      ack_taken_i,
    input  logic      ack_sent_i,

    // Late answers
    output logic     late_valid_o,
    output logic     late_err_o,
    output dword_t   late_dword_o,
    output core_id_t late_id_o,
    input  logic     late_taken_i,
    input  logic     late_done_i,

    // Install burst
    output logic   install_ready_o,
    input  logic   install_start_i,
    input  dword_t install_beat_i,
    output data_t  overlay_data_o,
    output strb_t  overlay_strb_o,
    input  logic   install_done_i,

    // Status for the checker and the event counters
    output logic [MSHR_SLOTS-1:0] slot_valid_o,
    output logic [MSHR_SLOTS-1:0] slot_done_o,
    output logic [MSHR_SLOTS-1:0] slot_issued_o,
    output logic                  fill_error_o
);

  typedef enum logic [3:0] {
    PH_IDLE       = 4'd0,
    PH_MISS       = 4'd1,
    PH_INSTALL    = 4'd2,
    PH_INSTALL_OP = 4'd3,
    PH_SHARED_ACK = 4'd4,
    PH_UPGRADE    = 4'd5,
    PH_GRANT_OP   = 4'd6,
    PH_REPLAY     = 4'd7,
    PH_ACK        = 4'd8,
    PH_SHARED_OUT = 4'd9
  } phase_e;

  typedef enum logic [1:0] {
    EV_NEED = 2'd0,
    EV_WAIT = 2'd1,
    EV_COPY = 2'd2,
    EV_OUT  = 2'd3
  } evict_e;

  // The line address is kept once per entry, so a slot holds only the offset
  typedef struct packed {
    core_op_e            op;
    amo_fn_e             amo_fn;
    logic [OFFSET_W-1:0] offset;
    strb_t               strb;
    data_t               data;
    core_id_t            id;
  } slot_t;

  typedef logic [MSHR_SLOTS-1:0] slot_mask_t;

  localparam bit UNCACHED_EN = !AMO_EN;

  phase_e                       phase_q;
  phase_e                       phase_d;
  evict_e                       evict_q;
  evict_e                       evict_d;
  line_addr_t                   line_q;
  way_t                         way_q;
  logic                         way_valid_q;
  req_msg_e                     msg_q;
  req_msg_e                     msg_d;
  logic                         req_pending_q;
  logic                         req_pending_d;
  logic                         req_sent_q;
  logic                         req_sent_d;
  logic                         open_q;
  logic                         open_d;
  logic                         lr_q;
  logic                         atomic_q;
  logic                         err_q;
  logic                         err_d;
  logic                         lost_q;
  logic                         lost_d;
  logic                         op_wait_q;
  moesi_e                       grant_q;
  moesi_e                       grant_d;
  moesi_e                       install_state_q;
  logic                         shared_upgrade_q;
  logic       [     DWORDS-1:0] present_q;
  logic       [     DWORDS-1:0] present_d;
  logic       [     DWORDS-1:0] store_dwords_q;
  logic       [     DWORDS-1:0] store_dwords_d;
  logic       [MSHR_SLOT_W-1:0] count_q;
  slot_t      [ MSHR_SLOTS-1:0] slot_q;
  slot_mask_t                   valid_q;
  slot_mask_t                   valid_d;
  slot_mask_t                   done_q;
  slot_mask_t                   done_d;
  slot_mask_t                   wait_q;
  slot_mask_t                   wait_d;
  slot_mask_t                   late_q;
  slot_mask_t                   late_d;
  slot_mask_t                   answering_q;
  slot_mask_t                   answering_d;
  slot_mask_t                   issued_q;
  slot_mask_t                   issued_d;

  logic                         active;
  logic                         alloc_upgrade;
  logic                         alloc_miss;
  logic                         alloc_atomic;
  slot_mask_t                   is_store;
  slot_mask_t                   is_load;
  slot_mask_t                   pending;
  slot_mask_t                   overlay;
  slot_mask_t                   dat_hit;
  slot_mask_t                   dat_first;
  slot_mask_t                   replay_next;
  slot_mask_t                   replay_oldest;
  slot_mask_t                   late_next;
  slot_mask_t                   merge_slot;
  slot_mask_t                   stage_slot;
  logic       [MSHR_SLOT_W-1:0] replay_index;
  logic       [MSHR_SLOT_W-1:0] late_index;
  dword_t     [ MSHR_SLOTS-1:0] slot_dword;
  logic                         all_present;
  logic                         error_finish;
  logic                         retire_ready;
  logic                         grant_unique;
  logic                         own_needed;
  moesi_e                       install_state;
  logic                         merge_covered;
  logic                         merge_present;
  dword_t                       merge_dword;
  logic                         copy_match;
  logic                         idle_next;
  logic                         wake_next;
  set_t                         set;
  tag_t                         tag;

  assign active = phase_q != PH_IDLE;
  assign set    = line_set(line_q);
  assign tag    = line_tag(line_q);

  assign alloc_upgrade = alloc_i.msg == REQ_UPGRADE;
  assign alloc_atomic  = UNCACHED_EN && (alloc_i.msg == REQ_ATOMIC_UNCACHED);
  assign alloc_miss    = !alloc_upgrade && !alloc_atomic;

  // Decode slots
  always_comb begin
    for (int unsigned s = 0; s < MSHR_SLOTS; s++) begin
      is_store[s]   = slot_q[s].op == OP_STORE;
      is_load[s]    = slot_q[s].op == OP_LOAD;
      slot_dword[s] = atomic_q ? '0 : slot_q[s].offset[OFFSET_W-1-:DWORD_W];
    end
  end

  assign pending      = valid_q & ~done_q;
  assign all_present  = &present_q;
  assign grant_unique = state_unique(grant_q);
  assign own_needed   = |(pending & ~is_load);

  // Pick stores for the install overlay
  // Only stores older than the oldest access still to be done are written with the line, so
  // a waiting load never sees a younger store.
  always_comb begin
    logic barrier;
    barrier = 1'b0;
    overlay = '0;
    for (int unsigned s = 0; s < MSHR_SLOTS; s++) begin
      overlay[s] = pending[s] && is_store[s] && !barrier && grant_unique;
      if (pending[s] && !is_store[s]) begin
        barrier = 1'b1;
      end
    end
  end

  // Merge the overlay stores of the beat being read
  always_comb begin
    overlay_data_o = '0;
    overlay_strb_o = '0;
    for (int unsigned s = 0; s < MSHR_SLOTS; s++) begin
      if (overlay[s] && (slot_dword[s] == install_beat_i)) begin
        for (int unsigned b = 0; b < STRB_W; b++) begin
          if (slot_q[s].strb[b]) begin
            overlay_data_o[b*8+:8] = slot_q[s].data[b*8+:8];
          end
        end
        overlay_strb_o = overlay_strb_o | slot_q[s].strb;
      end
    end
  end

  // Choose the installed state
  always_comb begin
    install_state = grant_q;
    if (grant_q == ST_E && |overlay) begin
      install_state = ST_M;
    end
  end

  // Find the first load waiting for each dword
  always_comb begin
    for (int unsigned d = 0; d < DWORDS; d++) begin
      answer_valid_o[d] = 1'b0;
      answer_id_o[d]    = '0;
      for (int unsigned s = MSHR_SLOTS; s > 0; s--) begin
        if (valid_q[s-1] && wait_q[s-1] && (slot_dword[s-1] == dword_t'(d))) begin
          answer_valid_o[d] = (expect_fill_o || expect_atomic_o) && !err_q;
          answer_id_o[d]    = slot_q[s-1].id;
        end
      end
    end
  end

  // Split the slots waiting for the arriving dword
  always_comb begin
    for (int unsigned s = 0; s < MSHR_SLOTS; s++) begin
      dat_hit[s] = dat_data_i && valid_q[s] && wait_q[s] && (slot_dword[s] == dat_beat_i);
    end
    dat_first = dat_hit & (~dat_hit + slot_mask_t'(1));
  end

  // Pick the next replay and late answer
  assign replay_next   = pending & ~issued_q & ~late_q & ~answering_q;
  assign replay_oldest = issued_q & (~issued_q + slot_mask_t'(1));
  assign late_next     = late_q & (~late_q + slot_mask_t'(1));

  always_comb begin
    replay_index = '0;
    late_index   = '0;
    for (int unsigned s = MSHR_SLOTS; s > 0; s--) begin
      if (replay_next[s-1]) begin
        replay_index = MSHR_SLOT_W'(s - 1);
      end
      if (late_q[s-1]) begin
        late_index = MSHR_SLOT_W'(s - 1);
      end
    end
  end

  // Classify a merging access
  assign merge_dword = addr_dword(access_i.addr);
  assign merge_covered = store_dwords_q[merge_dword];
  assign merge_present = present_q[merge_dword] || (dat_data_i && (dat_beat_i == merge_dword));
  assign merge_slot = slot_mask_t'(1) << count_q;

  assign copy_match = copy_done_valid_i && (copy_done_i.set == set) && (copy_done_i.way == way_q);

  assign error_finish = (phase_q == PH_MISS) && !atomic_q && all_present && err_q;

  // An error fill may leave its evict op unissued or retried; only an evict in flight blocks
  assign retire_ready = (phase_q == PH_REPLAY) && (pending == '0) &&
                        (evict_q != EV_WAIT) && (evict_q != EV_COPY);

  // Find the next idle phase outside the next-state logic
  // The status flops of the file follow the busy flag of every entry, and the allocation and
  // install start pulses come late. These terms give phase_d != PH_IDLE exactly, in fewer gates.
  assign idle_next = (retire_ready && atomic_q) || (phase_q == PH_ACK && ack_taken_i);
  assign wake_next = (dat_data_i && atomic_q) || dat_grant_i || install_start_i || install_done_i;

  // Next state
  always_comb begin
    phase_d        = phase_q;
    evict_d        = evict_q;
    msg_d          = msg_q;
    req_pending_d  = req_pending_q;
    req_sent_d     = req_sent_q;
    open_d         = open_q;
    err_d          = err_q;
    lost_d         = lost_q;
    grant_d        = grant_q;
    present_d      = present_q;
    store_dwords_d = store_dwords_q;
    valid_d        = valid_q;
    done_d         = done_q;
    wait_d         = wait_q;
    late_d         = late_q;
    answering_d    = answering_q;
    issued_d       = issued_q;
    fill_error_o   = 1'b0;

    // Take a fill flit or atomic data
    if (dat_data_i) begin
      present_d[dat_beat_i] = 1'b1;
      err_d                 = err_q || dat_err_i;
      grant_d               = dat_state_i;
      wait_d                = wait_d & ~dat_hit;
      if (dat_answered_i) begin
        done_d = done_d | dat_first;
        late_d = late_d | (dat_hit & ~dat_first);
      end else begin
        late_d = late_d | dat_hit;
      end
      if (phase_q == PH_UPGRADE) begin
        phase_d = PH_MISS;
      end
      if (atomic_q) begin
        phase_d      = PH_REPLAY;
        fill_error_o = dat_err_i;
      end
    end

    // Take an upgrade grant
    if (dat_grant_i) begin
      wait_d = '0;
      open_d = 1'b0;
      if (dat_err_i) begin
        err_d        = 1'b1;
        done_d       = done_d | (pending & is_store);
        late_d       = late_d | (pending & ~is_store & ~answering_q);
        fill_error_o = 1'b1;
        phase_d      = PH_REPLAY;
      end else begin
        phase_d = PH_GRANT_OP;
      end
    end

    // Give up after an error fill
    if (error_finish) begin
      done_d       = done_d | (pending & is_store);
      late_d       = late_d | (pending & ~is_store & ~answering_q);
      wait_d       = '0;
      open_d       = 1'b0;
      fill_error_o = 1'b1;
      phase_d      = PH_REPLAY;
    end

    // Track the victim
    if (op_taken_i && phase_q == PH_MISS) begin
      evict_d = EV_WAIT;
    end
    if (evict_done_i) begin
      unique case (evict_result_i)
        EVICT_EMPTY, EVICT_CLEAN: evict_d = EV_OUT;
        EVICT_DIRTY:              evict_d = EV_COPY;
        EVICT_RETRY:              evict_d = EV_NEED;
      endcase
    end
    if (evict_q == EV_COPY && copy_match) begin
      evict_d = EV_OUT;
    end

    // Send the request
    if (req_taken_i) begin
      req_pending_d = 1'b0;
    end
    if (req_sent_i) begin
      req_sent_d = 1'b1;
    end

    // Install the line
    if (install_start_i) begin
      phase_d = PH_INSTALL;
      open_d  = 1'b0;
    end
    if (install_done_i) begin
      done_d  = done_d | overlay;
      phase_d = PH_INSTALL_OP;
    end
    if (phase_q == PH_INSTALL_OP && op_taken_i) begin
      lost_d  = 1'b0;
      phase_d = shared_upgrade_q ? PH_SHARED_ACK : PH_REPLAY;
    end

    // Ask for ownership once the fabric has taken the ACK of the shared fill
    if (phase_q == PH_SHARED_ACK && ack_taken_i) begin
      phase_d = PH_SHARED_OUT;
    end
    if (phase_q == PH_SHARED_OUT && ack_sent_i) begin
      phase_d       = PH_UPGRADE;
      msg_d         = REQ_UPGRADE;
      req_pending_d = 1'b1;
      req_sent_d    = 1'b0;
      present_d     = '0;
      grant_d       = ST_I;
    end
    if (phase_q == PH_GRANT_OP && op_taken_i) begin
      phase_d = PH_REPLAY;
    end

    // Replay the remaining accesses
    if (phase_q == PH_REPLAY && op_taken_i) begin
      issued_d[replay_index] = 1'b1;
    end
    if (replay_done_i) begin
      issued_d = issued_d & ~replay_oldest;
      done_d   = done_d | replay_oldest;
    end

    // Answer late loads
    // A slot stays pending from its read into the answer register until the pipeline takes
    // the answer, so the entry cannot retire under it.
    if (late_done_i) begin
      done_d      = done_d | answering_q;
      answering_d = '0;
    end
    if (late_taken_i) begin
      late_d      = late_d & ~late_next;
      answering_d = answering_d | late_next;
    end

    if (line_lost_i) begin
      lost_d = 1'b1;
    end

    // Retire
    if (retire_ready) begin
      phase_d = atomic_q ? PH_IDLE : PH_ACK;
    end
    if (phase_q == PH_ACK && ack_taken_i) begin
      phase_d = PH_IDLE;
    end

    // Append a merged access
    if (merge_valid_i) begin
      valid_d = valid_d | merge_slot;
      if (access_i.op == OP_STORE) begin
        store_dwords_d[merge_dword] = 1'b1;
      end else if (!merge_covered) begin
        if (merge_present) begin
          late_d = late_d | merge_slot;
        end else begin
          wait_d = wait_d | merge_slot;
        end
      end
    end

    // Start a new miss
    if (alloc_valid_i) begin
      phase_d        = alloc_upgrade ? PH_UPGRADE : PH_MISS;
      evict_d        = alloc_miss ? EV_NEED : EV_OUT;
      msg_d          = alloc_i.msg;
      req_pending_d  = 1'b1;
      req_sent_d     = 1'b0;
      open_d         = !alloc_atomic;
      err_d          = 1'b0;
      lost_d         = 1'b0;
      grant_d        = ST_I;
      present_d      = '0;
      store_dwords_d = '0;
      if (alloc_i.access.op == OP_STORE) begin
        store_dwords_d[addr_dword(alloc_i.access.addr)] = 1'b1;
      end
      valid_d     = slot_mask_t'(1);
      done_d      = '0;
      wait_d      = slot_mask_t'(alloc_i.access.op == OP_LOAD || alloc_atomic);
      late_d      = '0;
      answering_d = '0;
      issued_d    = '0;
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q        <= PH_IDLE;
      evict_q        <= EV_OUT;
      msg_q          <= REQ_READ_SHARED;
      req_pending_q  <= 1'b0;
      req_sent_q     <= 1'b0;
      open_q         <= 1'b0;
      err_q          <= 1'b0;
      lost_q         <= 1'b0;
      grant_q        <= ST_I;
      present_q      <= '0;
      store_dwords_q <= '0;
      valid_q        <= '0;
      done_q         <= '0;
      wait_q         <= '0;
      late_q         <= '0;
      answering_q    <= '0;
      issued_q       <= '0;
    end else begin
      phase_q        <= phase_d;
      evict_q        <= evict_d;
      msg_q          <= msg_d;
      req_pending_q  <= req_pending_d;
      req_sent_q     <= req_sent_d;
      open_q         <= open_d;
      err_q          <= err_d;
      lost_q         <= lost_d;
      grant_q        <= grant_d;
      present_q      <= present_d;
      store_dwords_q <= store_dwords_d;
      valid_q        <= valid_d;
      done_q         <= done_d;
      wait_q         <= wait_d;
      late_q         <= late_d;
      answering_q    <= answering_d;
      issued_q       <= issued_d;
    end
  end

  // Miss identity
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q      <= '0;
      way_q       <= '0;
      way_valid_q <= 1'b0;
      lr_q        <= 1'b0;
      atomic_q    <= 1'b0;
    end else if (alloc_valid_i) begin
      line_q      <= addr_line(alloc_i.access.addr);
      way_q       <= alloc_i.way;
      way_valid_q <= alloc_i.way_valid && !alloc_atomic;
      lr_q        <= alloc_i.access.op == OP_LR;
      atomic_q    <= alloc_atomic;
    end
  end

  // Hold the acknowledgement until the pipeline has taken the install or grant op, so a snoop
  // that follows the acknowledgement finds the new state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_wait_q <= 1'b0;
    end else if (op_taken_i && (phase_q == PH_INSTALL_OP || phase_q == PH_GRANT_OP)) begin
      op_wait_q <= 1'b1;
    end else if (op_accepted_i) begin
      op_wait_q <= 1'b0;
    end
  end

  // Slot count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (alloc_valid_i) begin
      count_q <= MSHR_SLOT_W'(1);
    end else if (merge_valid_i) begin
      count_q <= count_q + 1'b1;
    end
  end

  // Install outcome
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_state_q  <= ST_I;
      shared_upgrade_q <= 1'b0;
    end else if (install_done_i) begin
      install_state_q  <= install_state;
      shared_upgrade_q <= (grant_q == ST_S) && own_needed;
    end
  end

  // Stage the S1 access in the slot it would take
  // The payload is written from early flags alone, in every cycle that S1 holds an access for
  // this entry, whether or not the access then allocates or merges. The staged slot is always
  // free. A busy entry stages into slot count_q, one past its last valid slot, and into no slot
  // once count_q reaches MSHR_SLOTS. A free entry stages into slot 0, and an entry that retires
  // in this cycle is still busy, so its slots are left alone. An entry is never both the one
  // that the S1 line hits and the lowest free one, so a merge and an allocation in one cycle
  // stage into different entries. An atomic or Upgrade allocation takes slot 0 like a miss,
  // and an atomic entry never merges. The late allocation and merge decide only the valid,
  // wait, late and count flops, and every reader of a slot checks its valid bit first.
  assign stage_slot = active ? merge_slot : slot_mask_t'(1);

  for (genvar s = 0; s < MSHR_SLOTS; s++) begin : g_slot
    logic  slot_write;
    slot_t slot_new;

    assign slot_write      = stage_i && stage_slot[s];

    assign slot_new.op     = access_i.op;
    assign slot_new.amo_fn = access_i.amo_fn;
    assign slot_new.offset = access_i.addr[OFFSET_W-1:0];
    assign slot_new.strb   = access_i.strb;
    assign slot_new.data   = access_i.data;
    assign slot_new.id     = access_i.id;

    // Payload has no reset
    always_ff @(posedge clk_i) begin
      if (slot_write) begin
        slot_q[s] <= slot_new;
      end
    end
  end

  // Lookup and reservation
  assign active_o        = active;
  assign active_next_o   = alloc_valid_i || (active ? !idle_next : wake_next);
  assign line_o          = line_q;
  assign merge_ok_o      = active && open_q && !err_q && (count_q < MSHR_SLOT_W'(MSHR_SLOTS));
  assign way_reserved_o  = active && way_valid_q;
  assign way_o           = way_q;

  // Flit expectations
  // A request that still waits in the file register or in the fabric port has no transaction at
  // the home yet, so DAT for it is taken only from the cycle after its REQ flit.
  assign expect_fill_o   = req_sent_q && !atomic_q &&
                           ((phase_q == PH_MISS) || (phase_q == PH_UPGRADE && lost_q));
  assign expect_grant_o  = req_sent_q && (phase_q == PH_UPGRADE) && !lost_q;
  assign expect_atomic_o = req_sent_q && atomic_q && (phase_q == PH_MISS);
  assign present_o       = present_q;

  // Pipeline op
  always_comb begin
    op_valid_o = 1'b0;
    op_o       = '0;
    op_o.id    = ID;
    op_o.set   = set;
    op_o.way   = way_q;
    op_o.tag   = tag;
    op_o.state = ST_I;
    op_slot_o  = replay_index;
    if (phase_q == PH_MISS) begin
      op_valid_o = (evict_q == EV_NEED) && !error_finish && !atomic_q;
      op_o.kind  = MOP_EVICT;
    end else if (phase_q == PH_INSTALL_OP) begin
      op_valid_o = 1'b1;
      op_o.kind  = MOP_INSTALL;
      op_o.state = install_state_q;
    end else if (phase_q == PH_GRANT_OP) begin
      op_valid_o = 1'b1;
      op_o.kind  = MOP_GRANT;
      op_o.state = ST_M;
    end else if (phase_q == PH_REPLAY) begin
      op_valid_o         = replay_next != '0;
      op_o.kind          = MOP_REPLAY;
      op_o.access.op     = slot_q[replay_index].op;
      op_o.access.amo_fn = slot_q[replay_index].amo_fn;
      op_o.access.addr   = {line_q, slot_q[replay_index].offset};
      op_o.access.strb   = slot_q[replay_index].strb;
      op_o.access.data   = slot_q[replay_index].data;
      op_o.access.id     = slot_q[replay_index].id;
    end
  end

  // Fabric request
  always_comb begin
    req_valid_o = active && req_pending_q;
    req_o       = '0;
    req_o.msg   = msg_q;
    req_o.txn   = txn_id_t'(ID);
    req_o.addr  = {line_q, {OFFSET_W{1'b0}}};
    req_o.last  = 1'b1;
    if (atomic_q) begin
      req_o.addr   = {line_q, slot_q[0].offset[OFFSET_W-1:3], 3'b000};
      req_o.data   = slot_q[0].data;
      req_o.strb   = slot_q[0].strb;
      req_o.amo_fn = slot_q[0].amo_fn;
    end
  end

  // Acknowledgement
  assign ack_valid_o = ((phase_q == PH_SHARED_ACK) || (phase_q == PH_ACK)) && !op_wait_q;
  assign ack_retire_o = phase_q == PH_ACK;
  assign ack_hold_o = (phase_q == PH_ACK) && lr_q && !err_q;
  assign ack_o.txn = txn_id_t'(ID);
  assign ack_o.line = line_q;

  // Late answer
  assign late_valid_o = late_q != '0;
  assign late_err_o = err_q;
  assign late_dword_o = slot_dword[late_index];
  assign late_id_o = slot_q[late_index].id;

  // Install readiness; the file masks it in a cycle that merges into this entry
  assign install_ready_o = (phase_q == PH_MISS) && !atomic_q && all_present && !err_q &&
                           (evict_q == EV_OUT) && (late_q == '0) && (answering_q == '0);

  assign slot_valid_o = valid_q;
  assign slot_done_o = done_q;
  assign slot_issued_o = issued_q;

endmodule
