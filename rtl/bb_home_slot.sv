// Bushbaby home transaction slot

module bb_home_slot
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Admission and lookup
    input  logic                         admit_valid_i,
    // The table entry and the byte offset are not needed once the request sits in a slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  admit_t                       admit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  data_t           [DWORDS-1:0] io_stage_data_i,
    input  strb_t           [DWORDS-1:0] io_stage_strb_i,
    input  logic                         lookup_valid_i,
    input  dir_lookup_rsp_t              lookup_i,
    output logic                         retry_o,
    output logic                         no_snoop_o,

    // Identity
    output logic        busy_o,
    output line_addr_t  line_o,
    output cache_id_t   cache_o,
    output snp_msg_e    snp_msg_o,
    input  logic        evict_match_i,
    input  cache_mask_t cache_gone_i,
    input  logic        io_gone_i,

    // Snoops
    output cache_mask_t              snp_req_o,
    input  cache_mask_t              snp_taken_i,
    input  logic        [CACHES-1:0] srsp_valid_i,
    input  srsp_flit_t  [CACHES-1:0] srsp_i,
    input  logic        [CACHES-1:0] srsp_kill_i,

    // Memory
    output logic                    read_valid_o,
    input  logic                    rdata_valid_i,
    input  mem_rdata_t              rdata_i,
    output logic                    write_req_o,
    input  logic                    write_grant_i,
    input  logic                    write_done_i,
    output data_t      [DWORDS-1:0] line_data_o,

    // Directory delta
    output logic       delta_req_o,
    output dir_delta_t delta_o,
    input  logic       delta_grant_i,
    input  logic       delta_done_i,

    // Atomic ALU
    output logic    amo_req_o,
    output amo_fn_e amo_fn_o,
    output strb_t   amo_strb_o,
    output data_t   amo_old_o,
    output data_t   amo_operand_o,
    input  logic    amo_grant_i,
    input  data_t   amo_new_i,

    // Cache answers, asked for without and with room in the ACK-wait table
    output logic      [1:0] dat_ask_o,
    output logic            dat_fail_o,
    output dat_flit_t       dat_o,
    output logic            dat_started_o,
    input  logic            dat_grant_i,
    input  logic            dat_drop_i,
    output logic      [1:0] fwd_ask_o,
    output logic            fwd_fail_hold_o,
    input  logic            fwd_taken_i,

    // I/O answers
    output logic         io_req_o,
    output io_rsp_flit_t io_rsp_o,
    input  logic         io_grant_i,
    input  logic         io_drop_i,

    // Completion
    output logic done_o,
    output logic ack_o,
    output logic cache_to_cache_o,
    output logic back_invalidate_o,
    output logic line_lost_o,
    output logic hold_o,

    // Status for the checker
    output cache_mask_t snoop_wait_o,
    output cache_mask_t snoop_pending_o,
    output logic        lost_o,
    output logic        gone_o
);

  typedef enum logic [1:0] {
    PH_IDLE   = 2'd0,
    PH_LOOKUP = 2'd1,
    PH_RUN    = 2'd2
  } phase_e;

  typedef enum logic [2:0] {
    ANS_FILL      = 3'd0,
    ANS_GRANT     = 3'd1,
    ANS_ATOMIC    = 3'd2,
    ANS_READ_DATA = 3'd3,
    ANS_COMP      = 3'd4,
    ANS_NONE      = 3'd5
  } answer_e;

  typedef logic [DWORDS-1:0] beat_mask_t;

  phase_e                   phase_q;
  phase_e                   phase_d;
  logic                     retry_q;
  logic                     retry_d;

  // Request, with its kind decoded at admission
  req_kind_e                kind_q;
  cache_id_t                cache_q;
  txn_id_t                  txn_q;
  line_addr_t               line_q;
  dword_t                   dword_q;
  amo_fn_e                  amo_fn_q;
  strb_t                    strb_q;
  data_t                    data_q;
  cache_mask_t              requester_q;
  logic                     io_q;
  logic                     invalidate_q;
  logic                     full_strb_q;

  // Plan and progress
  answer_e                  answer_q;
  answer_e                  answer_d;
  moesi_e                   state_q;
  moesi_e                   state_d;
  cache_mask_t              snoop_wait_q;
  cache_mask_t              snoop_wait_d;
  cache_mask_t              answer_wait_q;
  cache_mask_t              answer_wait_d;
  logic                     owner_wait_q;
  logic                     owner_wait_d;
  cache_id_t                owner_q;
  cache_id_t                owner_d;
  logic                     owner_known_q;
  logic                     owner_known_d;
  logic                     hit_q;
  logic                     hit_d;
  logic                     lost_q;
  logic                     lost_d;
  logic                     lost_counted_q;
  logic                     lost_counted_d;
  logic                     owner_removed_q;
  logic                     owner_removed_d;
  logic                     requester_owned_q;
  logic                     requester_owned_d;
  logic                     gone_q;
  logic                     gone_d;
  logic                     dirty_q;
  logic                     dirty_d;
  cache_mask_t              pending_q;
  cache_mask_t              pending_d;
  cache_mask_t              rest_q;
  cache_mask_t              rest_d;
  logic                     snoop_data_q;
  logic                     snoop_data_d;
  logic                     read_req_q;
  logic                     read_req_d;
  logic                     read_wait_q;
  logic                     read_wait_d;
  logic                     err_q;
  logic                     err_d;
  logic                     write_plan_q;
  logic                     write_plan_d;
  logic                     write_pushed_q;
  logic                     write_pushed_d;
  logic                     write_wait_q;
  logic                     write_wait_d;
  logic                     delta_req_q;
  logic                     delta_req_d;
  logic                     delta_base_q;
  logic                     delta_base_d;
  logic        [       1:0] delta_count_q;
  logic        [       1:0] delta_count_d;
  cache_mask_t              remove_q;
  cache_mask_t              remove_d;
  cache_mask_t              add_q;
  cache_mask_t              add_d;
  owner_op_e                owner_op_q;
  owner_op_e                owner_op_d;
  logic                     amo_done_q;
  logic                     amo_done_d;
  logic                     dropped_q;
  logic                     dropped_d;
  beat_mask_t               valid_q;
  beat_mask_t               valid_d;
  beat_mask_t               sent_q;
  beat_mask_t               sent_d;

  // Line buffer
  data_t       [DWORDS-1:0] buffer_q;
  strb_t       [DWORDS-1:0] written_q;

  logic                     lookup_take;
  logic                     lookup_read;
  answer_e                  lookup_answer;
  cache_mask_t              lookup_targets;
  cache_mask_t              presence;
  cache_mask_t              owner_mask;
  cache_mask_t              lost_owner;
  cache_mask_t              others;
  logic                     recorded;
  logic                     owner_other;
  logic                     snoops_done;
  logic                     tail_base;
  logic        [       1:0] tail_clear;
  logic                     last_flit;
  logic                     owner_flit;
  srsp_flit_t               owner_rsp;
  logic                     owner_data;
  logic                     owner_kill;
  logic                     owner_lost;
  logic                     owner_gone_before;
  cache_mask_t              second_round;
  logic                     port_gone;
  logic                     gone_rise;
  logic                     read_go;
  logic                     take_snoop_data;
  logic                     data_beat_valid;
  dword_t                   data_beat;
  data_t                    data_value;
  logic                     gather_done;
  logic                     write_need;
  logic                     fill_open;
  beat_mask_t               fill_ready;
  dword_t                   fill_beat;
  dword_t                   next_beat;
  logic                     answer_ack;
  logic                     answer_taken;
  logic                     fwd_open;
  logic        [       1:0] dat_ask_q;
  logic        [       1:0] dat_ask_d;
  logic                     dat_started_q;
  logic                     amo_req_q;
  logic                     amo_req_d;
  logic                     fill_error;
  logic                     done;
  logic                     answer_sent_q;
  logic                     drop_arm;
  cache_mask_t              drop_watch;
  logic                     late_drop;

  // DAT asks of an answer, without and with room in the ACK-wait table
  function automatic logic [1:0] answer_asks(answer_e answer, logic run, logic snoops_clear,
                                             logic owner_wait, logic read_busy, logic delta_base,
                                             logic amo_done, logic err, beat_mask_t valid,
                                             beat_mask_t sent, logic tail, logic ack);
    logic [1:0] asks;
    logic       last;
    logic       opened;
    logic       gathered;
    last     = (~sent != '0) && ((~sent & (~sent - 1'b1)) == '0);
    opened   = snoops_clear && !owner_wait && delta_base;
    gathered = snoops_clear && !owner_wait && !read_busy && (&valid);
    asks     = '0;
    for (int unsigned room = 0; room < 2; room++) begin
      logic clear;
      clear = tail && ((room == 1) || !ack);
      case (answer)
        ANS_FILL: asks[room] = opened && ((valid & ~sent) != '0) && (!last || clear);
        ANS_GRANT: asks[room] = snoops_clear && delta_base && !sent[0] && clear;
        ANS_ATOMIC: asks[room] = gathered && (amo_done || err) && !sent[0] && clear;
        default: ;
      endcase
    end
    return run ? asks : '0;
  endfunction

  // Answers that need the line from memory when no snoop supplies it
  function automatic logic answer_reads(answer_e answer, logic full_strb);
    return (answer == ANS_FILL) || (answer == ANS_READ_DATA) || (answer == ANS_ATOMIC) ||
           ((answer == ANS_COMP) && !full_strb);
  endfunction

  assign lookup_take = lookup_valid_i && (phase_q == PH_LOOKUP);
  assign snoops_done = snoop_wait_q == '0;

  // Decode the lookup
  assign presence    = lookup_i.state.presence;
  assign owner_mask  = lookup_i.state.owned ? cache_mask_t'(1) << lookup_i.state.owner : '0;
  assign lost_owner  = cache_mask_t'(1) << lookup_i.state.owner;
  assign recorded    = |(presence & requester_q);
  assign others      = presence & ~requester_q;
  assign owner_other = |(owner_mask & ~requester_q);

  // Choose the answer, the snoop targets and the first memory read
  always_comb begin
    lookup_targets = (presence | owner_mask) & ~requester_q;
    lookup_read    = 1'b0;
    lookup_answer  = ANS_NONE;
    case (kind_q)
      KIND_READ_SHARED: begin
        lookup_targets = owner_mask & ~requester_q;
        lookup_read    = !owner_other;
        lookup_answer  = ANS_FILL;
      end
      KIND_READ_ONCE: begin
        lookup_targets = owner_mask;
        lookup_read    = !lookup_i.state.owned;
        lookup_answer  = ANS_READ_DATA;
      end
      KIND_READ_UNIQUE: begin
        lookup_read   = !owner_other;
        lookup_answer = ANS_FILL;
      end
      KIND_UPGRADE: begin
        lookup_read   = !recorded && !owner_other;
        lookup_answer = recorded ? ANS_GRANT : ANS_FILL;
      end
      KIND_ATOMIC: begin
        lookup_read   = !lookup_i.state.owned;
        lookup_answer = ANS_ATOMIC;
      end
      KIND_WRITE_UNIQUE: begin
        lookup_read   = !lookup_i.state.owned && !full_strb_q;
        lookup_answer = ANS_COMP;
      end
      default: ;
    endcase

    // Invalidate every other holder of a lost line and read memory only once they have answered
    if (lookup_i.lost) begin
      lookup_targets = others;
      lookup_read    = (others == '0) && answer_reads(lookup_answer, full_strb_q);
    end

    if (lookup_i.full) begin
      lookup_targets = '0;
      lookup_read    = 1'b0;
    end
  end

  // Split the responses of this slot's snoops
  assign owner_flit = srsp_valid_i[owner_q];
  assign owner_rsp = srsp_i[owner_q];
  assign owner_data = (owner_rsp.msg == SRSP_INVALID_DATA) || (owner_rsp.msg == SRSP_OWNED_DATA);
  assign owner_kill = srsp_kill_i[owner_q];

  // The owner's answer was killed by its endpoint reset, so the line is lost
  assign owner_lost = owner_flit && owner_kill && owner_known_q && snoop_wait_q[owner_q];

  // A delta without the lost mark already took the owner out of the snoop filter, so no later
  // delta or scrub can count the line, and the slot counts it itself
  assign owner_gone_before = owner_removed_q || (delta_grant_i && delta_o.remove[owner_q]);

  // Holders that a SnpShared left in place are invalidated once the line is lost
  assign second_round = invalidate_q ? '0 : rest_q;

  // Notice the reset of the requesting port
  assign port_gone = (kind_q != KIND_BACK_INVAL) && (io_q ? io_gone_i : cache_gone_i[cache_q]);
  assign gone_rise = port_gone && (phase_q != PH_IDLE) && !done && !gone_q;

  // The cache port drops a flit taken in the cycle its link falls, one cycle before the reset
  // shows here. A last flit sent then never reached the queue, so the slot stays and completes
  // without its answer. The port to watch is selected from flops, because the reset arrives late.
  assign drop_arm   = answer_sent_q && !gone_q && (kind_q != KIND_BACK_INVAL);
  assign drop_watch = (drop_arm && !io_q) ? (cache_mask_t'(1) << cache_q) : '0;
  assign late_drop  = ((drop_watch & cache_gone_i) != '0) || (drop_arm && io_q && io_gone_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_sent_q <= 1'b0;
    end else begin
      answer_sent_q <= dat_grant_i || fwd_taken_i;
    end
  end

  assign take_snoop_data = owner_flit && owner_data && !owner_kill && (snoop_data_q || owner_wait_q);

  // Data gathering and answer readiness
  assign gather_done = snoops_done && !owner_wait_q && !read_req_q && !read_wait_q &&
                       ((&valid_q) || ((answer_q == ANS_COMP) && full_strb_q));

  // Push the memory write only after the delta. Engine deltas reach the directory ahead of
  // eviction deltas, so a writeback of the line that enters its queue in the cycle of the push,
  // too late to be seen here, then finds its cache unrecorded and is dropped, not written after
  // this line.
  assign write_need = write_plan_q && !write_pushed_q && gather_done && !err_q && !delta_req_q &&
                      ((answer_q != ANS_ATOMIC) || amo_done_q);
  assign fill_open = snoops_done && !owner_wait_q && delta_base_q;

  // Hold the last answer flit until the memory write and the deltas are through and the ACK-wait
  // table has room. The requester may reuse its transaction ID once the answer is in, and the
  // table frees the ID only when the slot ends, which is then in the next cycle. The room seen
  // here is enough, because a slot that sends its last flit cannot also end in that cycle.
  // Both cases of the room are given from flops, and the engine picks one late.
  assign tail_base = !(write_plan_q && !write_pushed_q && !err_q) && !write_wait_q &&
                     !delta_req_q && (delta_count_q == '0);
  assign tail_clear[0] = tail_base && !answer_ack;
  assign tail_clear[1] = tail_base;

  // A lost line is read only after every answer is in
  assign read_go = read_req_q && !evict_match_i && (!lost_q || snoops_done);
  assign last_flit = (~sent_q != '0) && ((~sent_q & (~sent_q - 1'b1)) == '0);
  assign fill_ready = valid_q & ~sent_q;

  // Pick the lowest beat ready to send and the next beat in order
  always_comb begin
    fill_beat = '0;
    next_beat = '0;
    for (int unsigned b = DWORDS; b > 0; b--) begin
      if (fill_ready[b-1]) begin
        fill_beat = dword_t'(b - 1);
      end
      if (!sent_q[b-1]) begin
        next_beat = dword_t'(b - 1);
      end
    end
  end

  // Choose the buffer write of this cycle
  always_comb begin
    data_beat_valid = 1'b0;
    data_beat       = rdata_i.beat;
    data_value      = rdata_i.data;
    if (rdata_valid_i) begin
      data_beat_valid = 1'b1;
    end else if (take_snoop_data) begin
      data_beat_valid = 1'b1;
      data_beat       = owner_rsp.beat;
      data_value      = owner_rsp.data;
    end else if (amo_grant_i) begin
      data_beat_valid = 1'b1;
      data_beat       = dword_q;
      data_value      = amo_new_i;
    end
  end

  // Fail the Fill on its first R beat with an error, also after it has started to stream. Every
  // flit from that cycle on carries err and zero data, and the requester is taken out again.
  assign fill_error   = rdata_valid_i && rdata_i.err && !err_q && (answer_q == ANS_FILL);

  assign answer_taken = dat_grant_i || dat_drop_i || io_grant_i || io_drop_i;

  // Next state
  always_comb begin
    phase_d           = phase_q;
    retry_d           = 1'b0;
    answer_d          = answer_q;
    state_d           = state_q;
    snoop_wait_d      = snoop_wait_q & ~(srsp_valid_i & last_flits(srsp_i));
    answer_wait_d     = answer_wait_q & ~srsp_valid_i;
    owner_wait_d      = owner_wait_q;
    owner_d           = owner_q;
    owner_known_d     = owner_known_q;
    hit_d             = hit_q;
    lost_d            = lost_q;
    lost_counted_d    = lost_counted_q || (delta_grant_i && delta_o.lost);
    owner_removed_d   = owner_gone_before;
    requester_owned_d = requester_owned_q;
    gone_d            = gone_q;
    dirty_d           = dirty_q;
    pending_d         = snp_req_o & ~snp_taken_i;
    rest_d            = rest_q;
    snoop_data_d      = snoop_data_q;
    read_req_d        = read_req_q;
    read_wait_d       = read_wait_q;
    err_d             = err_q;
    write_plan_d      = write_plan_q;
    write_pushed_d    = write_pushed_q;
    write_wait_d      = write_wait_q;
    delta_req_d       = delta_req_q;
    delta_base_d      = delta_base_q;
    delta_count_d     = delta_count_q;
    remove_d          = remove_q;
    add_d             = add_q;
    owner_op_d        = owner_op_q;
    amo_done_d        = amo_done_q;
    dropped_d         = dropped_q;
    valid_d           = valid_q;
    sent_d            = sent_q;

    // Track the directory delta
    if (delta_grant_i) begin
      delta_req_d  = 1'b0;
      delta_base_d = 1'b1;
    end
    if (delta_grant_i && !delta_done_i) begin
      delta_count_d = delta_count_q + 2'd1;
    end else if (delta_done_i && !delta_grant_i) begin
      delta_count_d = delta_count_q - 2'd1;
    end

    // Plan from the lookup, or give the slot back when the set is full
    if (lookup_take && lookup_i.full) begin
      phase_d = PH_IDLE;
      retry_d = 1'b1;
    end else if (lookup_take) begin
      phase_d           = PH_RUN;
      answer_d          = lookup_answer;
      snoop_wait_d      = lookup_targets;
      answer_wait_d     = lookup_targets;
      owner_d           = lookup_i.state.owner;
      owner_known_d     = lookup_i.state.owned;
      hit_d             = lookup_i.hit;
      requester_owned_d = (owner_mask & requester_q) != '0;
      rest_d            = presence & ~requester_q & ~owner_mask;
      read_wait_d       = lookup_read;
      case (kind_q)
        KIND_READ_SHARED: begin
          owner_wait_d = owner_other;
          state_d      = (others == '0) ? ST_E : ST_S;
          delta_req_d  = !owner_other;
          add_d        = requester_q;
          if (owner_other) begin
            owner_op_d = OWNER_KEEP;
          end else if (others == '0) begin
            owner_op_d = OWNER_SET;
          end else if (lookup_i.state.owned) begin
            owner_op_d = OWNER_CLEAR;
          end
        end
        KIND_READ_UNIQUE, KIND_UPGRADE: begin
          // The data of an owner is kept even for an UpgradeGrant, in case the requester is reset
          owner_wait_d = owner_other;
          state_d      = (lookup_answer == ANS_GRANT) ? ST_M : ST_E;
          delta_req_d  = 1'b1;
          remove_d     = others;
          add_d        = requester_q;
          owner_op_d   = OWNER_SET;
        end
        KIND_ATOMIC, KIND_WRITE_UNIQUE: begin
          owner_wait_d = lookup_i.state.owned;
          write_plan_d = 1'b1;
          delta_req_d  = lookup_i.hit;
          remove_d     = presence;
          owner_op_d   = OWNER_CLEAR;
        end
        // Remove detached caches too, which the lookup does not show, so the way is freed
        KIND_BACK_INVAL: begin
          owner_wait_d = lookup_i.state.owned;
          delta_req_d  = lookup_i.hit;
          remove_d     = '1;
          owner_op_d   = OWNER_CLEAR;
          sent_d       = '1;
        end
        default: begin
          owner_wait_d = lookup_i.state.owned;
        end
      endcase

      // The requester becomes the only holder of a lost line
      if (lookup_i.lost) begin
        lost_d       = 1'b1;
        owner_wait_d = 1'b0;
        read_req_d   = (others != '0) && answer_reads(lookup_answer, full_strb_q);
        delta_req_d  = 1'b1;
        remove_d     = remove_d | ((others | lost_owner) & ~requester_q);
        add_d        = requester_q;
        owner_op_d   = (requester_q != '0) ? OWNER_SET : OWNER_CLEAR;
        if (lookup_answer == ANS_FILL) begin
          state_d = ST_E;
        end
      end
    end

    // Decide on the owner's first response flit
    if (owner_flit && owner_wait_q) begin
      owner_wait_d = 1'b0;
      snoop_data_d = owner_data && !owner_kill;
      dirty_d      = (owner_rsp.msg == SRSP_INVALID_DATA) && !owner_kill;
      read_req_d   = !(owner_data && !owner_kill) && answer_reads(answer_q, full_strb_q);
      case (kind_q)
        KIND_READ_SHARED: begin
          delta_req_d = 1'b1;
          state_d     = ST_S;
          if (owner_rsp.msg == SRSP_SHARED) begin
            owner_op_d = OWNER_CLEAR;
          end else if (owner_rsp.msg != SRSP_OWNED_DATA) begin
            remove_d     = cache_mask_t'(1) << owner_q;
            write_plan_d = owner_data && !owner_kill;
            state_d      = (rest_q == '0) ? ST_E : ST_S;
            owner_op_d   = (rest_q == '0) ? OWNER_SET : OWNER_CLEAR;
          end
        end
        KIND_READ_ONCE: begin
          if (owner_rsp.msg == SRSP_SHARED) begin
            delta_req_d = 1'b1;
            owner_op_d  = OWNER_CLEAR;
          end else if (owner_rsp.msg != SRSP_OWNED_DATA) begin
            delta_req_d  = 1'b1;
            remove_d     = cache_mask_t'(1) << owner_q;
            owner_op_d   = OWNER_CLEAR;
            write_plan_d = owner_data && !owner_kill;
          end
        end
        KIND_READ_UNIQUE, KIND_UPGRADE: begin
          if (owner_data && !owner_kill) begin
            state_d = ST_M;
          end
        end
        KIND_BACK_INVAL: write_plan_d = owner_data && !owner_kill;
        default: ;
      endcase
    end

    // Leave a reset requester out of the directory, with a second delta if one added it
    if (gone_rise) begin
      gone_d = 1'b1;
      if ((requester_q != '0) && (delta_base_q || delta_grant_i)) begin
        delta_req_d = 1'b1;
      end
    end

    // Drop the answer to a reset requester. The IDs it carries belong to the port from before
    // its reset, which has its link back before the slot ends.
    if (gone_q) begin
      sent_d    = '1;
      dropped_d = 1'b1;
    end

    // Write the data of an InvalidData that the reset requester would otherwise have been the
    // only one to hold
    if (gone_q && dirty_q) begin
      write_plan_d = 1'b1;
    end

    // Drop the data of a lost line, invalidate the holders left, and hand the line to the
    // requester alone. A delta that was already pushed is followed by a second one.
    if (owner_lost) begin
      lost_d = 1'b1;
      if (owner_gone_before) begin
        lost_counted_d = 1'b1;
      end
      owner_wait_d  = 1'b0;
      snoop_data_d  = 1'b0;
      dirty_d       = 1'b0;
      valid_d       = '0;
      write_plan_d  = write_plan_q && ((answer_q == ANS_ATOMIC) || (answer_q == ANS_COMP));
      read_req_d    = answer_reads(answer_q, full_strb_q);
      snoop_wait_d  = snoop_wait_d | second_round;
      answer_wait_d = answer_wait_d | second_round;
      pending_d     = pending_d | second_round;
      delta_req_d   = 1'b1;
      remove_d      = remove_q | ((rest_q | (cache_mask_t'(1) << owner_q)) & ~requester_q);
      add_d         = requester_q;
      owner_op_d    = (requester_q != '0) ? OWNER_SET : OWNER_CLEAR;
      if (answer_q == ANS_FILL) begin
        state_d = ST_E;
      end
    end

    // Issue the memory read that waited for a snoop
    if (read_go) begin
      read_req_d  = 1'b0;
      read_wait_d = 1'b1;
    end

    // Take a beat into the line buffer
    if (rdata_valid_i || take_snoop_data) begin
      valid_d[data_beat] = 1'b1;
    end
    if (rdata_valid_i) begin
      if (rdata_i.last) begin
        read_wait_d = 1'b0;
      end
      err_d = err_q || rdata_i.err;
    end

    // Leave the requester out of the directory after an error fill
    // A Fill that has started has already pushed its delta, so a second delta removes the
    // requester. The open grant holds the line until the ACK, so nobody sees the interim record.
    if (fill_error) begin
      delta_req_d = 1'b1;
      if (delta_req_q && !delta_grant_i) begin
        remove_d = remove_q | requester_q;
        add_d    = '0;
        if (owner_op_q == OWNER_SET) begin
          owner_op_d = OWNER_CLEAR;
        end
      end else begin
        remove_d   = requester_q;
        add_d      = '0;
        owner_op_d = (owner_op_q == OWNER_SET) ? OWNER_CLEAR : OWNER_KEEP;
      end
    end

    // Track the memory write
    if (write_grant_i) begin
      write_pushed_d = 1'b1;
      write_wait_d   = 1'b1;
    end
    if (write_done_i) begin
      write_wait_d = 1'b0;
    end

    // Apply the atomic operation
    if (amo_grant_i) begin
      amo_done_d = 1'b1;
    end

    // Track the answer flits
    if (fwd_taken_i) begin
      sent_d[rdata_i.beat] = 1'b1;
    end
    if (answer_taken) begin
      if ((answer_q == ANS_FILL) || (answer_q == ANS_READ_DATA)) begin
        sent_d[(answer_q==ANS_FILL)?fill_beat : next_beat] = 1'b1;
      end else begin
        sent_d = '1;
      end
    end
    if (dat_drop_i || io_drop_i) begin
      dropped_d = 1'b1;
    end

    if (done) begin
      phase_d = PH_IDLE;
    end

    // Start a request
    if (admit_valid_i) begin
      phase_d           = PH_LOOKUP;
      answer_d          = ANS_FILL;
      state_d           = ST_I;
      snoop_wait_d      = '0;
      answer_wait_d     = '0;
      owner_wait_d      = 1'b0;
      owner_known_d     = 1'b0;
      hit_d             = 1'b0;
      lost_d            = 1'b0;
      lost_counted_d    = 1'b0;
      owner_removed_d   = 1'b0;
      requester_owned_d = 1'b0;
      gone_d            = 1'b0;
      dirty_d           = 1'b0;
      pending_d         = '0;
      snoop_data_d      = 1'b0;
      read_req_d        = 1'b0;
      read_wait_d       = 1'b0;
      err_d             = 1'b0;
      write_plan_d      = 1'b0;
      write_pushed_d    = 1'b0;
      write_wait_d      = 1'b0;
      delta_req_d       = 1'b0;
      delta_base_d      = 1'b0;
      delta_count_d     = '0;
      remove_d          = '0;
      add_d             = '0;
      owner_op_d        = OWNER_KEEP;
      amo_done_d        = 1'b0;
      dropped_d         = 1'b0;
      valid_d           = '0;
      sent_d            = '0;
    end
  end

  // Ask for the atomic ALU and the DAT channel from flops, set from the next state
  assign amo_req_d = (answer_d == ANS_ATOMIC) && (phase_d == PH_RUN) && (snoop_wait_d == '0) &&
                     !owner_wait_d && !read_req_d && !read_wait_d && (&valid_d) && !err_d &&
                     !amo_done_d;
  assign dat_ask_d = answer_asks(
      answer_d, (phase_d == PH_RUN) && !gone_d, snoop_wait_d == '0, owner_wait_d,
      read_req_d || read_wait_d, delta_base_d, amo_done_d, err_d, valid_d, sent_d,
      !(write_plan_d && !write_pushed_d && !err_d) && !write_wait_d && !delta_req_d &&
      (delta_count_d == '0), ((answer_d == ANS_FILL) || (answer_d == ANS_GRANT)) && !dropped_d &&
      !gone_d);

  // Gather the last flags of all responses
  function automatic cache_mask_t last_flits(srsp_flit_t [CACHES-1:0] flits);
    cache_mask_t last;
    for (int unsigned c = 0; c < CACHES; c++) begin
      last[c] = flits[c].last;
    end
    return last;
  endfunction

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q           <= PH_IDLE;
      retry_q           <= 1'b0;
      answer_q          <= ANS_FILL;
      state_q           <= ST_I;
      snoop_wait_q      <= '0;
      answer_wait_q     <= '0;
      owner_wait_q      <= 1'b0;
      owner_q           <= '0;
      owner_known_q     <= 1'b0;
      hit_q             <= 1'b0;
      lost_q            <= 1'b0;
      lost_counted_q    <= 1'b0;
      owner_removed_q   <= 1'b0;
      requester_owned_q <= 1'b0;
      gone_q            <= 1'b0;
      dirty_q           <= 1'b0;
      pending_q         <= '0;
      rest_q            <= '0;
      snoop_data_q      <= 1'b0;
      read_req_q        <= 1'b0;
      read_wait_q       <= 1'b0;
      err_q             <= 1'b0;
      write_plan_q      <= 1'b0;
      write_pushed_q    <= 1'b0;
      write_wait_q      <= 1'b0;
      delta_req_q       <= 1'b0;
      delta_base_q      <= 1'b0;
      delta_count_q     <= '0;
      remove_q          <= '0;
      add_q             <= '0;
      owner_op_q        <= OWNER_KEEP;
      amo_done_q        <= 1'b0;
      amo_req_q         <= 1'b0;
      dat_ask_q         <= '0;
      dat_started_q     <= 1'b0;
      dropped_q         <= 1'b0;
      valid_q           <= '0;
      sent_q            <= '0;
    end else begin
      phase_q           <= phase_d;
      retry_q           <= retry_d;
      answer_q          <= answer_d;
      state_q           <= state_d;
      snoop_wait_q      <= snoop_wait_d;
      answer_wait_q     <= answer_wait_d;
      owner_wait_q      <= owner_wait_d;
      owner_q           <= owner_d;
      owner_known_q     <= owner_known_d;
      hit_q             <= hit_d;
      lost_q            <= lost_d;
      lost_counted_q    <= lost_counted_d;
      owner_removed_q   <= owner_removed_d;
      requester_owned_q <= requester_owned_d;
      gone_q            <= gone_d;
      dirty_q           <= dirty_d;
      pending_q         <= pending_d;
      rest_q            <= rest_d;
      snoop_data_q      <= snoop_data_d;
      read_req_q        <= read_req_d;
      read_wait_q       <= read_wait_d;
      err_q             <= err_d;
      write_plan_q      <= write_plan_d;
      write_pushed_q    <= write_pushed_d;
      write_wait_q      <= write_wait_d;
      delta_req_q       <= delta_req_d;
      delta_base_q      <= delta_base_d;
      delta_count_q     <= delta_count_d;
      remove_q          <= remove_d;
      add_q             <= add_d;
      owner_op_q        <= owner_op_d;
      amo_done_q        <= amo_done_d;
      amo_req_q         <= amo_req_d;
      dat_ask_q         <= dat_ask_d;
      dat_started_q     <= (answer_d == ANS_FILL) && (sent_d != '0);
      dropped_q         <= dropped_d;
      valid_q           <= valid_d;
      sent_q            <= sent_d;
    end
  end

  // Request identity
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q       <= KIND_READ_SHARED;
      cache_q      <= '0;
      txn_q        <= '0;
      line_q       <= '0;
      dword_q      <= '0;
      requester_q  <= '0;
      io_q         <= 1'b0;
      invalidate_q <= 1'b0;
      full_strb_q  <= 1'b0;
    end else if (admit_valid_i) begin
      kind_q       <= admit_i.kind;
      cache_q      <= cache_id_t'(admit_i.port);
      txn_q        <= admit_i.txn;
      line_q       <= admit_i.addr[PADDR_W-1:OFFSET_W];
      dword_q      <= admit_i.addr[OFFSET_W-1-:DWORD_W];
      requester_q  <= '0;
      io_q         <= admit_i.port == IO_PORT;
      invalidate_q <= (admit_i.kind != KIND_READ_SHARED) && (admit_i.kind != KIND_READ_ONCE);
      full_strb_q  <= &io_stage_strb_i;
      if ((admit_i.kind == KIND_READ_SHARED) || (admit_i.kind == KIND_READ_UNIQUE) ||
          (admit_i.kind == KIND_UPGRADE)) begin
        requester_q <= cache_mask_t'(1) << admit_i.port[CACHE_W-1:0];
      end
    end
  end

  // Operands and line buffer have no reset
  always_ff @(posedge clk_i) begin
    if (admit_valid_i) begin
      amo_fn_q  <= admit_i.amo_fn;
      strb_q    <= admit_i.strb;
      written_q <= io_stage_strb_i;
    end
    if (admit_valid_i) begin
      data_q <= admit_i.data;
    end else if (amo_grant_i) begin
      data_q <= buffer_q[dword_q];
    end
  end

  for (genvar b = 0; b < DWORDS; b++) begin : g_beat
    for (genvar y = 0; y < STRB_W; y++) begin : g_byte
      logic byte_write;

      // Keep the bytes that a WriteUnique brought, indexed by this beat so no mux is in the way
      assign byte_write = data_beat_valid && (data_beat == dword_t'(b)) &&
                          !((kind_q == KIND_WRITE_UNIQUE) && written_q[b][y]);

      always_ff @(posedge clk_i) begin
        if (admit_valid_i) begin
          buffer_q[b][8*y+:8] <= io_stage_data_i[b][8*y+:8];
        end else if (byte_write) begin
          buffer_q[b][8*y+:8] <= data_value[8*y+:8];
        end
      end
    end
  end

  // Finish when every part is done
  assign answer_ack = ((answer_q == ANS_FILL) || (answer_q == ANS_GRANT)) && !dropped_q && !gone_q;
  // A dropped answer does not hold the slot back, so the planned write and the atomic are
  // waited for here.
  assign done = (phase_q == PH_RUN) && snoops_done && !owner_wait_q && !read_req_q &&
                !read_wait_q && !(write_plan_q && !write_pushed_q && !err_q) && !write_wait_q &&
                !delta_req_q && (delta_count_q == '0) && (&sent_q) && !late_drop;

  assign retry_o = retry_q;
  assign no_snoop_o = lookup_take && !lookup_i.full && (lookup_targets == '0) &&
                      (kind_q != KIND_BACK_INVAL);
  assign busy_o = phase_q != PH_IDLE;
  assign line_o = line_q;
  assign cache_o = cache_q;
  // The engine marks the snoops of a lookup that found the line lost
  assign snp_msg_o = (invalidate_q || lost_q) ? SNP_INVALID : SNP_SHARED;
  assign snp_req_o = (lookup_take ? lookup_targets : '0) | pending_q;

  // Memory
  assign read_valid_o = (lookup_take && lookup_read) || read_go;
  assign write_req_o = write_need && !evict_match_i;
  assign line_data_o = buffer_q;

  // Directory delta
  // A delta removes a snooped cache only once that cache has answered. Removed earlier, the
  // cache's writeback of the line, already on its way, would be discarded as stale.
  assign delta_req_o = delta_req_q && !evict_match_i && (answer_wait_q == '0);
  assign delta_o.line = line_q;
  assign delta_o.remove = gone_q ? (remove_q | requester_q) : remove_q;
  assign delta_o.add = gone_q ? '0 : add_q;
  assign delta_o.owner_op = (gone_q && (owner_op_q == OWNER_SET)) ? OWNER_CLEAR : owner_op_q;
  assign delta_o.owner = cache_q;
  // Only the first delta of a lost line carries the mark. A later one that removes a reset
  // requester made owner by the first would count the line again. A reset requester that
  // owned the line before its request, as for an Upgrade from O, loses the line with it.
  assign delta_o.lost = (lost_q || (gone_q && requester_owned_q)) && !lost_counted_q;

  // Atomic ALU
  assign amo_req_o = amo_req_q;
  assign amo_fn_o = amo_fn_q;
  assign amo_strb_o = strb_q;
  assign amo_old_o = buffer_q[dword_q];
  assign amo_operand_o = data_q;

  // Cache answer from the line buffer
  // A failing R beat of this Fill withdraws the ask in its cycle, which the engine applies.
  assign dat_ask_o = dat_ask_q;

  always_comb begin
    dat_o       = '0;
    dat_o.txn   = txn_q;
    dat_o.state = state_q;
    dat_o.err   = err_q;
    case (answer_q)
      ANS_FILL: begin
        dat_o.msg  = DAT_FILL;
        dat_o.beat = fill_beat;
        dat_o.data = err_q ? '0 : buffer_q[fill_beat];
      end
      ANS_GRANT: begin
        dat_o.msg = DAT_UPGRADE_GRANT;
        dat_o.err = 1'b0;
      end
      ANS_ATOMIC: begin
        dat_o.msg   = DAT_ATOMIC_DATA;
        dat_o.state = ST_I;
        dat_o.data  = err_q ? '0 : data_q;
      end
      default: ;
    endcase
  end

  assign dat_fail_o = (answer_q == ANS_FILL) && !err_q;

  // A Fill that has sent a flit finishes its buffered beats ahead of other Fills' R beats
  assign dat_started_o = dat_started_q;

  // Fill beat straight from the R channel, asked for from flops like the buffered one
  // A failing last beat waits in the line buffer, because the delta that removes the requester
  // must be applied before the last flit leaves. The engine builds the flit from the R beat and
  // dat_o, whose txn, state and err are those of the Fill.
  assign fwd_open = (answer_q == ANS_FILL) && fill_open && !snoop_data_q && !gone_q;

  for (genvar room = 0; room < 2; room++) begin : g_fwd_ask
    assign fwd_ask_o[room] = fwd_open && (!last_flit || tail_clear[room]);
  end

  assign fwd_fail_hold_o = last_flit && !err_q;

  // I/O answer
  always_comb begin
    io_req_o     = 1'b0;
    io_rsp_o     = '0;
    io_rsp_o.txn = io_txn_t'(txn_q);
    io_rsp_o.err = err_q;
    if (answer_q == ANS_READ_DATA) begin
      io_req_o      = gather_done && !sent_q[DWORDS-1] &&
                      ((next_beat != dword_t'(DWORDS - 1)) || tail_base);
      io_rsp_o.msg = IORSP_READ_DATA;
      io_rsp_o.beat = next_beat;
      io_rsp_o.last = next_beat == dword_t'(DWORDS - 1);
      io_rsp_o.data = err_q ? '0 : buffer_q[next_beat];
    end else if (answer_q == ANS_COMP) begin
      io_req_o      = gather_done && (write_pushed_q || err_q) && !sent_q[0] && tail_base;
      io_rsp_o.msg  = IORSP_COMP;
      io_rsp_o.last = 1'b1;
    end
    io_req_o = io_req_o && (phase_q == PH_RUN) && !gone_q;
  end

  // Completion
  assign done_o = done;
  assign ack_o = done && answer_ack;
  assign cache_to_cache_o = owner_flit && owner_wait_q && owner_data && !owner_kill &&
                            (answer_q != ANS_GRANT) && (answer_q != ANS_NONE);
  assign back_invalidate_o = done && (kind_q == KIND_BACK_INVAL) && hit_q;
  assign line_lost_o = owner_lost && owner_gone_before;
  assign hold_o = (phase_q != PH_IDLE) && (requester_q != '0) && !gone_q;

  // Fields decoded by the engine or not needed here
  wire unused_fields;
  assign unused_fields = ^{lookup_i.slot, lookup_i.way, lookup_i.victim, rdata_i.slot,
                           owner_rsp.line, owner_rsp.last};

  // Status for the checker
  assign snoop_wait_o = snoop_wait_q;
  assign snoop_pending_o = pending_q;
  assign lost_o = lost_q;
  assign gone_o = gone_q;

endmodule
