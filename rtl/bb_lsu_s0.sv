// Load/store pipeline S0 arbitration and way prediction

module bb_lsu_s0
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
  import bb_lsu_pkg::*;
#(
    parameter bit AMO_EN          = 1'b1,
    parameter bit SNOOP_FILTER_EN = 1'b1
) (
    // Port control flops
    input logic ready_i,
    input logic ready_n_set_i,
    input logic ready_n_tag_i,
    input logic ready_n_load_i,
    input logic core_seen_i,

    // Core port
    input logic      core_lsu_req_valid_i,
    // The aq and rl bits need no action because every atomic is fully serialized.
    // verilator lint_off UNUSEDSIGNAL
    input core_req_t core_lsu_req_i,
    // verilator lint_on UNUSEDSIGNAL

    // Snoop controller
    input  logic      snp_lsu_op_valid_i,
    // The victim entry is found again by the S1 lookup, so victim and vb_id are not needed.
    // verilator lint_off UNUSEDSIGNAL
    input  snoop_op_t snp_lsu_op_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      snp_soon_i,
    output logic      lsu_snp_op_ready_o,

    // MSHR file
    input  logic     mshr_lsu_op_valid_i,
    input  mshr_op_t mshr_lsu_op_i,
    output logic     lsu_mshr_op_ready_o,
    input  logic     mshr_lsu_core_busy_i,
    input  logic     mshr_lsu_empty_i,

    // Flush walker
    input  logic pwr_lsu_flush_valid_i,
    input  set_t pwr_lsu_flush_set_i,
    output logic lsu_pwr_flush_ready_o,

    // Replay queue
    input  logic    rq_head_valid_i,
    input  access_t rq_head_i,
    input  logic    rq_hold_i,
    output logic    rq_pop_o,

    // Store buffer
    input  logic                     sb_drain_valid_i,
    input  logic  [DWORD_ADDR_W-1:0] sb_drain_addr_i,
    input  data_t                    sb_drain_data_i,
    input  strb_t                    sb_drain_strb_i,
    input  logic                     sb_empty_i,
    input  logic                     sb_full_i,
    output logic                     sb_drain_issue_o,
    output logic                     sb_drain_lost_o,

    // Later stages
    input logic       s1_valid_i,
    // Only the address, op and writer flag are used here.
    // verilator lint_off UNUSEDSIGNAL
    input pipe_op_t   s1_op_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic       s1_snoop_i,
    input logic       s1_phased_i,
    input logic       s1_install_i,
    input logic       s1_rd_i,
    input way_t       s1_hit_way_i,
    input logic       s2_amo_i,
    input logic       s3_valid_i,
    input logic       wr_valid_i,
    // Only the way and row are compared.
    // verilator lint_off UNUSEDSIGNAL
    input bank_wr_t   wr_i,
    // verilator lint_on UNUSEDSIGNAL
    input line_addr_t wr_line_i,
    input logic       arr_lsu_snp_burst_busy_i,

    // Tags and prediction
    output logic      lsu_arr_tag_rd_s0_o,
    output logic      lsu_arr_tag_wr_s0_o,
    output set_t      lsu_arr_tag_set_s0_o,
    output way_t      lsu_arr_tag_wr_way_s0_o,
    output tag_t      lsu_arr_tag_wr_tag_s0_o,
    output set_t      lsu_arr_pred_set_s0_o,
    output utag_t     lsu_arr_pred_utag_s0_o,
    input  way_mask_t arr_lsu_pred_match_s0_i,
    output logic      lsu_snp_dtag_wr_valid_o,
    output dtag_wr_t  lsu_snp_dtag_wr_o,

    // Bank read
    output way_mask_t lsu_arr_bank_pred_rd_s0_o,
    output logic      lsu_arr_bank_phased_rd_s1_o,
    output logic      lsu_arr_bank_rd_load_o,
    output bank_rd_t  lsu_arr_bank_rd_o,

    // S0 op
    output logic     core_fire_o,
    output logic     drain_s0_o,
    output logic     s0_valid_o,
    output pipe_op_t s0_op_o,
    output logic     s0_pred_read_o
);

  logic       s1_writer;
  logic       s1_store_writer;
  logic       read_block;
  logic       wr_busy_soon;
  line_addr_t snp_line;
  logic       snp_wr_set_way;
  logic       snp_wr_match;
  logic       snp_ok;
  logic       lower_turn;
  logic       mshr_writer;
  logic       mshr_ok;
  logic       rq_atomic;
  logic       rq_writer;
  logic       rq_ok;
  logic       sb_force;
  logic       sb_ok;

  logic       snp_grant;
  logic       mshr_grant;
  logic       rq_grant;
  logic       sb_grant_closed;
  logic       sb_grant_open;
  logic       flush_grant;

  access_t    core_access;
  pipe_op_t   core_op;
  pipe_op_t   drain_op;
  pipe_op_t   other_op;
  pipe_op_t   s0_base;
  logic       s0_core;
  logic       s0_access;
  logic       s0_bad_strb;
  set_t       s0_set;

  logic       core_load;
  logic       other_load;
  logic       pred_load;
  paddr_t     other_pred_addr;
  set_t       pred_set;
  tag_t       pred_tag;
  dword_t     pred_dword;
  way_mask_t  pred_match;
  way_mask_t  pred_alone;
  logic       pred_one;
  logic       pred_many;
  way_t       pred_way;
  logic       pred_read;

  // Stage state seen by the sources

  assign s1_writer = s1_valid_i && s1_op_i.writer;
  assign s1_store_writer = s1_writer && (s1_op_i.access.op != OP_AMO);

  // Bank reads stay clear of a phased read in S1 and of every snoop burst. Replays also wait
  // while an install op is in S1, so that their prediction sees its utag through the write
  // bypass of the arrays and needs no bypass of its own.
  assign read_block = s1_phased_i || s1_snoop_i || s1_install_i || arr_lsu_snp_burst_busy_i;
  assign wr_busy_soon = wr_valid_i || s1_writer || s2_amo_i || s3_valid_i;

  // A snoop waits for a pending bank write so that its burst reads the new data. An AMO that
  // has read but not yet written is cancelled by the snoop instead, even in the AMO stage.
  // Without a known way the write must be to the line itself, so that a snoop that misses
  // never waits for a write to another line of its set.
  assign snp_line = snp_lsu_op_i.line;
  assign snp_wr_set_way = (wr_i.row[DWORD_W+:SET_W] == line_set(
      snp_line
  )) && (wr_i.way == snp_lsu_op_i.way);
  assign snp_wr_match = wr_valid_i &&
      (snp_lsu_op_i.way_known ? snp_wr_set_way : (wr_line_i == snp_line));
  assign snp_ok = !snp_wr_match && !(s1_store_writer && (addr_line(
      s1_op_i.access.addr
  ) == snp_line));

  assign mshr_writer = (mshr_lsu_op_i.access.op == OP_STORE) ||
      (mshr_lsu_op_i.access.op == OP_SC) || (AMO_EN && (mshr_lsu_op_i.access.op == OP_AMO));
  assign mshr_ok = (mshr_lsu_op_i.kind != MOP_REPLAY) ||
      (!read_block && !(mshr_writer && wr_busy_soon));

  assign rq_atomic = op_is_atomic(rq_head_i.op);
  assign rq_writer = (rq_head_i.op == OP_SC) || (AMO_EN && (rq_head_i.op == OP_AMO));

  // Hold the queue for a cycle after a divert so that drains and MSHR ops can make progress
  always_comb begin
    rq_ok = rq_head_valid_i && !rq_hold_i && !read_block;
    if (rq_atomic && (!sb_empty_i || mshr_lsu_core_busy_i)) begin
      rq_ok = 1'b0;
    end
    if ((rq_head_i.op == OP_FENCE) && !mshr_lsu_empty_i) begin
      rq_ok = 1'b0;
    end
    if (rq_writer && wr_busy_soon) begin
      rq_ok = 1'b0;
    end
  end

  assign sb_force = sb_full_i || (rq_head_valid_i && !sb_empty_i);
  assign sb_ok = sb_drain_valid_i && !wr_busy_soon;

  // S0 grants

  // With ready low, a snoop op or MSHR op that is valid keeps every lower source out even
  // while it waits, so that no grant to one unit depends on the grant to another. The cycle
  // after a snoop announce is left empty, so that no write or duplicate tag write issued after
  // the snoop's arrival can delay its op.
  assign lower_turn = !ready_i && !snp_soon_i && !snp_lsu_op_valid_i;
  assign snp_grant = !ready_i && snp_lsu_op_valid_i && snp_ok;
  assign mshr_grant = lower_turn && mshr_lsu_op_valid_i && mshr_ok;
  assign rq_grant = lower_turn && !mshr_lsu_op_valid_i && rq_ok;
  assign sb_grant_closed = lower_turn && !mshr_lsu_op_valid_i && !rq_ok && sb_ok;
  assign flush_grant = lower_turn && !mshr_lsu_op_valid_i && !rq_ok && !sb_ok &&
      pwr_lsu_flush_valid_i;

  // With ready high, the core owns S0. A drain is issued for the slot after an idle core cycle
  // without looking at the core valid, and it is cancelled in the next cycle when the core takes
  // the slot after all.
  assign sb_grant_open = ready_i && !core_seen_i && sb_ok;
  assign core_fire_o = ready_i && core_lsu_req_valid_i;
  assign drain_s0_o = sb_grant_closed || (sb_grant_open && !core_lsu_req_valid_i);
  assign sb_drain_lost_o = sb_grant_open && core_lsu_req_valid_i;

  assign s0_valid_o = core_fire_o || snp_grant || mshr_grant || rq_grant || drain_s0_o ||
      flush_grant;

  assign lsu_snp_op_ready_o = snp_grant;
  assign lsu_mshr_op_ready_o = mshr_grant;
  assign lsu_pwr_flush_ready_o = flush_grant;
  assign rq_pop_o = rq_grant;
  assign sb_drain_issue_o = sb_grant_closed || sb_grant_open;

  // S0 op

  assign core_access = '{
          op: core_lsu_req_i.op,
          amo_fn: core_lsu_req_i.amo_fn,
          addr: core_lsu_req_i.addr,
          strb: core_lsu_req_i.strb,
          data: core_lsu_req_i.data,
          id: core_lsu_req_i.id
      };

  always_comb begin
    core_op        = '0;
    core_op.src    = SRC_CORE;
    core_op.access = core_access;
  end

  always_comb begin
    drain_op             = '0;
    drain_op.src         = sb_force ? SRC_FORCED : SRC_DRAIN;
    drain_op.access.op   = OP_STORE;
    drain_op.access.addr = {sb_drain_addr_i, 3'b000};
    drain_op.access.strb = sb_drain_strb_i;
    drain_op.access.data = sb_drain_data_i;
  end

  // Pick the op of a closed port in the order of the grants
  always_comb begin
    other_op = '0;
    if (snp_lsu_op_valid_i) begin
      other_op.src         = SRC_SNOOP;
      other_op.access.addr = {snp_lsu_op_i.line, OFFSET_W'(0)};
      other_op.snp_msg     = snp_lsu_op_i.msg;
      other_op.way         = snp_lsu_op_i.way;
      other_op.way_known   = SNOOP_FILTER_EN && snp_lsu_op_i.way_known;
    end else if (mshr_lsu_op_valid_i) begin
      other_op.src     = SRC_MSHR;
      other_op.mop     = mshr_lsu_op_i.kind;
      other_op.mshr_id = mshr_lsu_op_i.id;
      other_op.way     = mshr_lsu_op_i.way;
      other_op.tag     = mshr_lsu_op_i.tag;
      other_op.state   = mshr_lsu_op_i.state;
      if (mshr_lsu_op_i.kind == MOP_REPLAY) begin
        other_op.access = mshr_lsu_op_i.access;
      end else begin
        other_op.access.addr = {mshr_lsu_op_i.tag, mshr_lsu_op_i.set, OFFSET_W'(0)};
      end
    end else if (rq_ok) begin
      other_op.src    = SRC_REPLAY;
      other_op.access = rq_head_i;
    end else if (sb_ok) begin
      other_op = drain_op;
    end else begin
      other_op.src         = SRC_FLUSH;
      other_op.access.addr = {TAG_W'(0), pwr_lsu_flush_set_i, OFFSET_W'(0)};
    end
  end

  // The ready flop, not the core valid, chooses between the core and the other sources
  always_comb begin
    if (ready_i) begin
      s0_base = core_lsu_req_valid_i ? core_op : drain_op;
    end else begin
      s0_base = other_op;
    end
  end

  assign s0_core = (s0_base.src == SRC_CORE) || (s0_base.src == SRC_REPLAY);

  // Flag illegal strobes of core ops
  always_comb begin
    s0_bad_strb = 1'b0;
    if (s0_core) begin
      unique case (s0_base.access.op)
        OP_FENCE:             s0_bad_strb = 1'b0;
        OP_LOAD, OP_STORE:    s0_bad_strb = (s0_base.access.strb == '0);
        OP_LR, OP_SC, OP_AMO: s0_bad_strb = !atomic_strb_ok(s0_base.access.strb);
      endcase
    end
  end

  // Ops that carry a core access
  assign s0_access = s0_core || ((s0_base.src == SRC_MSHR) && (s0_base.mop == MOP_REPLAY));
  assign s0_set = addr_set(s0_base.access.addr);

  always_comb begin
    s0_op_o = s0_base;
    s0_op_o.bad_strb = s0_bad_strb;
    s0_op_o.writer    = (s0_base.src == SRC_FORCED) || (s0_base.src == SRC_DRAIN) ||
        (s0_access && !s0_bad_strb && ((s0_base.access.op == OP_SC) ||
        (AMO_EN && (s0_base.access.op == OP_AMO)) ||
        ((s0_base.src == SRC_MSHR) && (s0_base.access.op == OP_STORE))));
    s0_op_o.phased    = (pred_load && pred_many) || (s0_access && !s0_bad_strb &&
        ((s0_base.access.op == OP_LR) || (AMO_EN && (s0_base.access.op == OP_AMO))));
    s0_op_o.pred_read = pred_read;
    s0_op_o.pred_way = pred_way;
  end

  // S0 way prediction

  // Only a core load predicts while ready is high, and only a replay load while it is low, so
  // the inverted ready flops pick the address and the load flag on their own. Each group of
  // consumers has its own copy of the flop to keep its fanout off the prediction path.
  assign core_load = core_lsu_req_valid_i && (core_lsu_req_i.op == OP_LOAD) &&
      (core_lsu_req_i.strb != '0);
  assign other_load = (mshr_grant && (mshr_lsu_op_i.kind == MOP_REPLAY) &&
      (mshr_lsu_op_i.access.op == OP_LOAD)) ||
      (rq_grant && (rq_head_i.op == OP_LOAD) && (rq_head_i.strb != '0));
  assign other_pred_addr = mshr_lsu_op_valid_i ? mshr_lsu_op_i.access.addr : rq_head_i.addr;

  assign pred_load = ready_n_load_i ? other_load : core_load;
  assign pred_set = ready_n_set_i ? addr_set(other_pred_addr) : addr_set(core_lsu_req_i.addr);
  assign pred_dword = ready_n_set_i ? addr_dword(other_pred_addr) : addr_dword(core_lsu_req_i.addr);
  assign pred_tag = ready_n_tag_i ? addr_tag(other_pred_addr) : addr_tag(core_lsu_req_i.addr);
  assign pred_match = arr_lsu_pred_match_s0_i;

  // Find a single match
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      pred_alone[w] = pred_match[w];
      for (int unsigned v = 0; v < WAYS; v++) begin
        if (v != w) begin
          pred_alone[w] = pred_alone[w] && !pred_match[v];
        end
      end
    end
  end

  assign pred_one  = |pred_alone;
  assign pred_many = |pred_match && !pred_one;

  // Encode the way for S1
  always_comb begin
    pred_way = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (pred_match[w]) begin
        pred_way = way_t'(w);
      end
    end
  end

  assign pred_read = pred_load && pred_one;
  assign s0_pred_read_o = pred_read;
  assign lsu_arr_pred_set_s0_o = pred_set;
  assign lsu_arr_pred_utag_s0_o = tag_utag(pred_tag);

  // S0 tag access

  // The tag read follows the core valid, which the read is allowed to wait for
  always_comb begin
    lsu_arr_tag_rd_s0_o = 1'b0;
    if (s0_valid_o) begin
      unique case (s0_op_o.src)
        SRC_SNOOP: lsu_arr_tag_rd_s0_o = !s0_op_o.way_known;
        SRC_MSHR: begin
          lsu_arr_tag_rd_s0_o = (s0_op_o.mop == MOP_EVICT) || (s0_op_o.mop == MOP_REPLAY);
        end
        SRC_CORE, SRC_REPLAY: begin
          lsu_arr_tag_rd_s0_o = !s0_op_o.bad_strb && ((s0_op_o.access.op == OP_LOAD) ||
              (s0_op_o.access.op == OP_LR) || (s0_op_o.access.op == OP_SC) ||
              (AMO_EN && (s0_op_o.access.op == OP_AMO)));
        end
        SRC_FORCED, SRC_DRAIN, SRC_FLUSH: lsu_arr_tag_rd_s0_o = 1'b1;
      endcase
    end
  end

  // Write the tag of an install straight from the MSHR op, clear of the core request
  always_comb begin
    lsu_arr_tag_wr_s0_o = 1'b0;
    if (mshr_grant) begin
      lsu_arr_tag_wr_s0_o = (mshr_lsu_op_i.kind == MOP_INSTALL);
    end
  end

  assign lsu_arr_tag_set_s0_o = s0_set;
  assign lsu_arr_tag_wr_way_s0_o = mshr_lsu_op_i.way;
  assign lsu_arr_tag_wr_tag_s0_o = mshr_lsu_op_i.tag;

  // Mirror the installed tag into the duplicate tags
  assign lsu_snp_dtag_wr_valid_o = SNOOP_FILTER_EN && lsu_arr_tag_wr_s0_o;
  assign lsu_snp_dtag_wr_o = '{
          set: mshr_lsu_op_i.set,
          way: mshr_lsu_op_i.way,
          tag: mshr_lsu_op_i.tag
      };

  // Bank read, one per cycle from S1 or S0

  // A phased op in S1 keeps every predicted read out of S0. The predicted read leaves as a
  // one-hot mask beside the phased read, and the S1 phased flop selects the row of both.
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      lsu_arr_bank_pred_rd_s0_o[w] = pred_load && pred_alone[w];
    end
  end

  assign lsu_arr_bank_phased_rd_s1_o = s1_rd_i;
  assign lsu_arr_bank_rd_o.way = s1_hit_way_i;
  assign lsu_arr_bank_rd_o.row = s1_phased_i ? {addr_set(
      s1_op_i.access.addr
  ), addr_dword(
      s1_op_i.access.addr
  )} : {pred_set, pred_dword};
  assign lsu_arr_bank_rd_load_o = (s1_rd_i && (s1_op_i.access.op == OP_LOAD)) || pred_read;

endmodule
