// Load/store pipeline

module bb_lsu
  import bb_l1d_pkg::*;
  import bb_lsu_pkg::*;
#(
    parameter bit AMO_EN          = 1'b1,
    parameter bit SNOOP_FILTER_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Core port
    input  logic      core_lsu_req_valid_i,
    output logic      lsu_core_req_ready_o,
    // The aq and rl bits need no action because every atomic is fully serialized.
    // verilator lint_off UNUSEDSIGNAL
    input  core_req_t core_lsu_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic      lsu_core_rsp_valid_o,
    output core_rsp_t lsu_core_rsp_o,

    // Tags, prediction, state and PLRU
    output logic                lsu_arr_tag_rd_s0_o,
    output logic                lsu_arr_tag_wr_s0_o,
    output set_t                lsu_arr_tag_set_s0_o,
    output way_t                lsu_arr_tag_wr_way_s0_o,
    output tag_t                lsu_arr_tag_wr_tag_s0_o,
    input  tag_t   [  WAYS-1:0] arr_lsu_tag_s1_i,
    output set_t                lsu_arr_pred_set_s0_o,
    input  utag_t  [  WAYS-1:0] arr_lsu_pred_utag_s0_i,
    input  moesi_e [  WAYS-1:0] arr_lsu_pred_state_s0_i,
    output set_t                lsu_arr_state_set_s1_o,
    input  moesi_e [  WAYS-1:0] arr_lsu_state_s1_i,
    input  logic   [PLRU_W-1:0] arr_lsu_plru_s1_i,
    output logic                lsu_arr_state_wr_s2_o,
    output set_t                lsu_arr_state_wr_set_s2_o,
    output way_t                lsu_arr_state_wr_way_s2_o,
    output moesi_e              lsu_arr_state_wr_state_s2_o,
    output logic                lsu_arr_utag_wr_s2_o,
    output utag_t               lsu_arr_utag_wr_utag_s2_o,
    output logic                lsu_arr_plru_touch_s2_o,
    output set_t                lsu_arr_plru_touch_set_s2_o,
    output way_t                lsu_arr_plru_touch_way_s2_o,

    // Data banks
    output logic       lsu_arr_bank_rd_valid_o,
    output logic       lsu_arr_bank_rd_load_o,
    output bank_rd_t   lsu_arr_bank_rd_o,
    input  data_t      arr_lsu_bank_rdata_i,
    output logic       lsu_arr_bank_wr_valid_o,
    output bank_wr_t   lsu_arr_bank_wr_o,
    input  logic       arr_lsu_bank_wr_ready_i,
    output logic       lsu_arr_snp_burst_valid_s1_o,
    output burst_req_t lsu_arr_snp_burst_s1_o,
    input  logic       arr_lsu_snp_burst_busy_i,
    output logic       lsu_arr_snoop_hold_o,

    // MSHR file
    output line_addr_t    lsu_mshr_lookup_line_s1_o,
    input  logic          mshr_lsu_lookup_hit_s1_i,
    input  mshr_id_t      mshr_lsu_lookup_id_s1_i,
    input  logic          mshr_lsu_lookup_merge_ok_s1_i,
    input  way_mask_t     mshr_lsu_reserved_ways_s1_i,
    input  logic          mshr_lsu_free_i,
    output logic          lsu_mshr_alloc_valid_s1_o,
    output mshr_alloc_t   lsu_mshr_alloc_s1_o,
    output logic          lsu_mshr_merge_valid_s1_o,
    output mshr_id_t      lsu_mshr_merge_id_s1_o,
    output access_t       lsu_mshr_merge_access_s1_o,
    input  logic          mshr_lsu_op_valid_i,
    input  mshr_op_t      mshr_lsu_op_i,
    output logic          lsu_mshr_op_ready_o,
    output logic          lsu_mshr_evict_done_s1_o,
    output mshr_id_t      lsu_mshr_evict_id_s1_o,
    output evict_result_e lsu_mshr_evict_result_s1_o,
    output logic          lsu_mshr_replay_done_s1_o,
    output mshr_id_t      lsu_mshr_replay_id_s1_o,
    output logic          lsu_mshr_line_lost_s1_o,
    output mshr_id_t      lsu_mshr_line_lost_id_s1_o,
    input  logic          mshr_lsu_rsp_valid_i,
    input  core_rsp_t     mshr_lsu_rsp_i,
    output logic          lsu_mshr_rsp_ready_o,
    input  logic          mshr_lsu_core_busy_i,
    input  logic          mshr_lsu_empty_i,
    output logic          lsu_mshr_sc_done_s2_o,
    output logic          lsu_mshr_atomic_accept_o,
    output logic          lsu_mshr_busy_s1_o,

    // Victim buffer
    output line_addr_t lsu_vb_lookup_line_s1_o,
    input  vb_lookup_t vb_lsu_lookup_s1_i,
    input  logic       vb_lsu_free_i,
    output logic       lsu_vb_alloc_valid_s2_o,
    output vb_alloc_t  lsu_vb_alloc_s2_o,

    // Snoop controller
    input  logic          snp_lsu_op_valid_i,
    input  logic          snp_lsu_op_soon_i,
    // The victim entry is found again by the S1 lookup, so victim and vb_id are not needed.
    // verilator lint_off UNUSEDSIGNAL
    input  snoop_op_t     snp_lsu_op_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic          lsu_snp_op_ready_o,
    output logic          lsu_snp_result_valid_s1_o,
    output snoop_result_t lsu_snp_result_s1_o,
    output logic          lsu_snp_dtag_wr_valid_o,
    output dtag_wr_t      lsu_snp_dtag_wr_o,

    // Power controller
    input  logic    pwr_lsu_port_close_i,
    input  logic    pwr_lsu_flush_active_i,
    input  logic    pwr_lsu_cg_override_i,
    output logic    lsu_pwr_idle_o,
    input  logic    pwr_lsu_flush_valid_i,
    input  set_t    pwr_lsu_flush_set_i,
    output logic    lsu_pwr_flush_ready_o,
    output logic    lsu_pwr_flush_done_s1_o,
    output logic    lsu_pwr_flush_more_s1_o,
    output events_t lsu_pwr_events_o,
    output errors_t lsu_pwr_errors_o
);

  // Store buffer
  logic                          sb_write_valid;
  logic                          sb_write_ready;
  logic                          sb_check_hit;
  data_t                         sb_check_data;
  logic                          sb_check_partial;
  logic                          sb_drain_valid;
  logic       [DWORD_ADDR_W-1:0] sb_drain_addr;
  data_t                         sb_drain_data;
  strb_t                         sb_drain_strb;
  logic                          sb_drain_issue;
  logic                          sb_drain_done;
  logic                          sb_drain_cancel;
  logic                          sb_empty;
  logic                          sb_full;
  logic                          sb_drain_s1;
  logic                          sb_clk_en;
  logic                          sb_clk;

  // Replay queue
  logic                          rq_head_valid;
  access_t                       rq_head;
  logic                          rq_empty_next;
  logic                          rq_overflow;
  logic                          rq_hold_q;
  logic                          rq_cancel_push;
  access_t                       rq_cancel_access;

  // S0
  access_t                       core_access;
  logic                          core_fire;
  logic                          s1_snoop;
  logic                          s1_phased;
  logic                          s1_store_writer;
  logic                          wr_busy_soon;
  logic                          read_block;
  logic                          snp_ok;
  logic                          mshr_ok;
  logic                          mshr_writer;
  logic                          rq_ok;
  logic                          rq_atomic;
  logic                          rq_writer;
  logic                          sb_force;
  logic                          sb_ok;
  logic                          snp_grant;
  logic                          mshr_grant;
  logic                          rq_grant;
  logic                          sb_grant;
  logic                          flush_grant;
  logic                          s0_valid;
  pipe_op_t                      s0_base;
  pipe_op_t                      s0_op;
  logic                          s0_core;
  logic                          s0_bad_strb;
  logic                          s0_access;
  logic                          s0_load;
  logic                          s0_follow;
  set_t                          s0_set;
  utag_t                         s0_utag;
  logic       [        WAYS-1:0] pred_valid;
  utag_t      [        WAYS-1:0] pred_utag;
  logic       [        WAYS-1:0] pred_match;
  logic                          pred_one;
  logic                          pred_many;
  way_t                          pred_way;
  logic                          s0_pred_read;

  // S1
  logic                          s1_valid_q;
  pipe_op_t                      s1_op_q;
  access_t                       s1_access;
  bank_row_t                     s1_row;
  logic                          s1_wait;
  logic                          s1_divert;
  logic                          s1_sb_write;
  logic                          s1_rsp;
  rsp_src_e                      s1_rsp_src;
  logic                          s1_rsp_one;
  logic                          s1_rsp_err;
  logic                          s1_rsp_atomic;
  data_t                         s1_rsp_data;
  strb_t                         s1_byp_strb;
  logic                          s1_rd;
  logic                          s1_wr;
  way_t                          s1_hit_way;
  s2_ctl_t                       s1_ctl;
  logic                          s1_alloc;
  logic                          s1_merge;
  logic                          s1_atomic_mshr;
  logic                          s1_burst;
  way_t                          s1_burst_way;
  logic                          s1_resv_clear_all;
  logic                          s1_resv_clear_line_valid;
  line_addr_t                    s1_resv_clear_line;
  logic                          s1_load_hit;
  logic                          s1_store_strobe_err;
  strb_t                         s2_byp_strb_d;

  // S2
  s2_ctl_t                       s2_ctl_q;
  access_t                       s2_access_q;
  data_t                         s2_sb_data_q;
  data_t                         s2_byp_data_q;
  strb_t                         s2_byp_strb_q;
  data_t                         s2_bank_data;
  logic                          s2_rsp;
  logic                          s2_cancel;

  // S3, the AMO ALU stage
  logic                          s3_valid_q;
  access_t                       s3_access_q;
  data_t                         s3_old_q;
  way_t                          s3_way_q;
  data_t                         s3_new;
  logic                          s3_cancel;
  logic                          s3_rsp;
  logic                          s3_clk_en;
  logic                          s3_clk;

  // Write register
  logic                          wr_valid_q;
  logic                          wr_valid_d;
  bank_wr_t                      wr_q;
  logic                          wr_fire;
  logic                          wr_load;
  bank_wr_t                      wr_d;

  // Response register
  logic                          rsp_pipe;
  logic                          rsp_valid_q;
  core_rsp_t                     rsp_q;
  core_rsp_t                     rsp_d;

  // Port control
  logic                          ready_q;
  line_addr_t                    snp_line;
  logic                          snp_wr_match;
  logic                          ready_d;
  logic                          atomic_busy_q;
  logic                          atomic_busy_d;
  logic                          atomic_mshr_q;
  logic                          atomic_clear;
  logic                          idle_q;
  logic                          idle_d;

  // Reservation
  logic                          resv_valid;
  line_addr_t                    resv_line;

  // Events
  events_t                       events_d;
  events_t                       events_q;
  errors_t                       errors_d;
  errors_t                       errors_q;

  function automatic bank_row_t addr_row(paddr_t addr);
    return {addr_set(addr), addr_dword(addr)};
  endfunction

  // S0 source gating

  assign core_access = '{
          op: core_lsu_req_i.op,
          amo_fn: core_lsu_req_i.amo_fn,
          addr: core_lsu_req_i.addr,
          strb: core_lsu_req_i.strb,
          data: core_lsu_req_i.data,
          id: core_lsu_req_i.id
      };

  assign core_fire = core_lsu_req_valid_i && ready_q;
  assign s1_snoop = s1_valid_q && (s1_op_q.src == SRC_SNOOP);
  assign s1_phased = s1_valid_q && s1_op_q.phased;
  assign s1_store_writer = s1_valid_q && s1_op_q.writer && (s1_op_q.access.op != OP_AMO);

  // Bank reads stay clear of a phased read in S1 and of every snoop burst
  assign read_block = s1_phased || s1_snoop || arr_lsu_snp_burst_busy_i;
  assign wr_busy_soon = wr_valid_q || (s1_valid_q && s1_op_q.writer) || s2_ctl_q.amo || s3_valid_q;

  // A snoop waits for a pending bank write so that its burst reads the new data; an AMO that
  // has read but not yet written is cancelled by the snoop instead.
  assign snp_line = snp_lsu_op_i.line;
  assign snp_wr_match = wr_valid_q && (wr_q.row[DWORD_W+:SET_W] == line_set(
      snp_line
  )) && (!snp_lsu_op_i.way_known || (wr_q.way == snp_lsu_op_i.way));
  assign snp_ok = !snp_wr_match && !(s1_store_writer && (addr_line(
      s1_op_q.access.addr
  ) == snp_line)) && !(s3_valid_q && (addr_line(
      s3_access_q.addr
  ) == snp_line));

  assign mshr_writer = (mshr_lsu_op_i.access.op == OP_STORE) || (mshr_lsu_op_i.access.op == OP_SC) ||
      (AMO_EN && (mshr_lsu_op_i.access.op == OP_AMO));
  assign mshr_ok = (mshr_lsu_op_i.kind != MOP_REPLAY) || (!read_block && !(mshr_writer && wr_busy_soon));

  assign rq_atomic = op_is_atomic(rq_head.op);
  assign rq_writer = (rq_head.op == OP_SC) || (AMO_EN && (rq_head.op == OP_AMO));

  // Hold the queue for a cycle after a divert so that drains and MSHR ops can make progress
  always_comb begin
    rq_ok = rq_head_valid && !rq_hold_q && !read_block;
    if (rq_atomic && (!sb_empty || mshr_lsu_core_busy_i)) begin
      rq_ok = 1'b0;
    end
    if ((rq_head.op == OP_FENCE) && !mshr_lsu_empty_i) begin
      rq_ok = 1'b0;
    end
    if (rq_writer && wr_busy_soon) begin
      rq_ok = 1'b0;
    end
  end

  assign sb_force = sb_full || (rq_head_valid && !sb_empty);
  assign sb_ok = sb_drain_valid && !wr_busy_soon;

  // S0 arbitration

  // The core owns S0 whenever ready was given, used or not, so that no grant waits on the core's
  // late valid. Only a store drain takes a slot the core leaves unused. Ready drops a cycle ahead
  // for every other source.
  assign snp_grant = !ready_q && snp_lsu_op_valid_i && snp_ok;
  assign mshr_grant = !ready_q && !snp_grant && mshr_lsu_op_valid_i && mshr_ok;
  assign rq_grant = !ready_q && !snp_grant && !mshr_grant && rq_ok;
  assign sb_grant = !core_fire && !snp_grant && !mshr_grant && !rq_grant && sb_ok;
  assign flush_grant = !ready_q && !snp_grant && !mshr_grant && !rq_grant && !sb_grant &&
      pwr_lsu_flush_valid_i;
  assign s0_valid = core_fire || snp_grant || mshr_grant || rq_grant || sb_grant || flush_grant;

  assign lsu_snp_op_ready_o = snp_grant;
  assign lsu_mshr_op_ready_o = mshr_grant;
  assign lsu_pwr_flush_ready_o = flush_grant;
  assign sb_drain_issue = sb_grant;

  // Build the S0 op
  always_comb begin
    s0_base = '0;
    if (core_fire) begin
      s0_base.src    = SRC_CORE;
      s0_base.access = core_access;
    end else if (snp_grant) begin
      s0_base.src         = SRC_SNOOP;
      s0_base.access.addr = {snp_lsu_op_i.line, OFFSET_W'(0)};
      s0_base.snp_msg     = snp_lsu_op_i.msg;
      s0_base.way         = snp_lsu_op_i.way;
      s0_base.way_known   = SNOOP_FILTER_EN && snp_lsu_op_i.way_known;
    end else if (mshr_grant) begin
      s0_base.src     = SRC_MSHR;
      s0_base.mop     = mshr_lsu_op_i.kind;
      s0_base.mshr_id = mshr_lsu_op_i.id;
      s0_base.way     = mshr_lsu_op_i.way;
      s0_base.tag     = mshr_lsu_op_i.tag;
      s0_base.state   = mshr_lsu_op_i.state;
      if (mshr_lsu_op_i.kind == MOP_REPLAY) begin
        s0_base.access = mshr_lsu_op_i.access;
      end else begin
        s0_base.access.addr = {mshr_lsu_op_i.tag, mshr_lsu_op_i.set, OFFSET_W'(0)};
      end
    end else if (rq_grant) begin
      s0_base.src    = SRC_REPLAY;
      s0_base.access = rq_head;
    end else if (sb_grant) begin
      s0_base.src         = sb_force ? SRC_FORCED : SRC_DRAIN;
      s0_base.access.op   = OP_STORE;
      s0_base.access.addr = {sb_drain_addr, 3'b000};
      s0_base.access.strb = sb_drain_strb;
      s0_base.access.data = sb_drain_data;
    end else if (flush_grant) begin
      s0_base.src         = SRC_FLUSH;
      s0_base.access.addr = {TAG_W'(0), pwr_lsu_flush_set_i, OFFSET_W'(0)};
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

  always_comb begin
    s0_op = s0_base;
    s0_op.bad_strb = s0_bad_strb;
    s0_op.writer    = (s0_base.src == SRC_FORCED) || (s0_base.src == SRC_DRAIN) ||
        (s0_access && !s0_bad_strb && ((s0_base.access.op == OP_SC) ||
        (AMO_EN && (s0_base.access.op == OP_AMO)) ||
        ((s0_base.src == SRC_MSHR) && (s0_base.access.op == OP_STORE))));
    s0_op.phased    = (s0_load && pred_many) || (s0_access && !s0_bad_strb &&
        ((s0_base.access.op == OP_LR) || (AMO_EN && (s0_base.access.op == OP_AMO))));
    s0_op.pred_read = s0_pred_read;
    s0_op.pred_way = pred_way;
  end

  // Ops that carry a core access
  assign s0_access = s0_core || ((s0_base.src == SRC_MSHR) && (s0_base.mop == MOP_REPLAY));
  assign s0_load   = s0_valid && s0_access && (s0_base.access.op == OP_LOAD) && !s0_bad_strb;
  assign s0_set    = addr_set(s0_base.access.addr);

  // S0 way prediction

  assign s0_utag = tag_utag(addr_tag(s0_base.access.addr));

  // Count an install now in S1 as already valid in its way
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      pred_valid[w] = state_valid(arr_lsu_pred_state_s0_i[w]);
      pred_utag[w]  = arr_lsu_pred_utag_s0_i[w];
    end
    if (s1_valid_q && (s1_op_q.src == SRC_MSHR) && (s1_op_q.mop == MOP_INSTALL) && (addr_set(
            s1_op_q.access.addr
        ) == s0_set)) begin
      pred_valid[s1_op_q.way] = 1'b1;
      pred_utag[s1_op_q.way]  = tag_utag(s1_op_q.tag);
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      pred_match[w] = pred_valid[w] && (pred_utag[w] == s0_utag);
    end
  end

  always_comb begin
    pred_one  = 1'b0;
    pred_many = 1'b0;
    pred_way  = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (pred_match[w]) begin
        pred_many = pred_one;
        pred_one  = 1'b1;
        pred_way  = way_t'(w);
      end
    end
    pred_one = pred_one && !pred_many;
  end

  assign s0_pred_read = s0_load && pred_one;

  assign lsu_arr_pred_set_s0_o = s0_set;

  // S0 tag access

  always_comb begin
    lsu_arr_tag_rd_s0_o = 1'b0;
    lsu_arr_tag_wr_s0_o = 1'b0;
    if (s0_valid) begin
      unique case (s0_op.src)
        SRC_SNOOP: lsu_arr_tag_rd_s0_o = !s0_op.way_known;
        SRC_MSHR: begin
          lsu_arr_tag_rd_s0_o = (s0_op.mop == MOP_EVICT) || (s0_op.mop == MOP_REPLAY);
          lsu_arr_tag_wr_s0_o = (s0_op.mop == MOP_INSTALL);
        end
        SRC_CORE, SRC_REPLAY: begin
          lsu_arr_tag_rd_s0_o = !s0_op.bad_strb && ((s0_op.access.op == OP_LOAD) ||
              (s0_op.access.op == OP_LR) || (s0_op.access.op == OP_SC) ||
              (AMO_EN && (s0_op.access.op == OP_AMO)));
        end
        SRC_FORCED, SRC_DRAIN, SRC_FLUSH: lsu_arr_tag_rd_s0_o = 1'b1;
      endcase
    end
  end

  assign lsu_arr_tag_set_s0_o = s0_set;
  assign lsu_arr_tag_wr_way_s0_o = s0_op.way;
  assign lsu_arr_tag_wr_tag_s0_o = s0_op.tag;

  // Mirror the installed tag into the duplicate tags
  assign lsu_snp_dtag_wr_valid_o = SNOOP_FILTER_EN && lsu_arr_tag_wr_s0_o;
  assign lsu_snp_dtag_wr_o = '{set: s0_set, way: s0_op.way, tag: s0_op.tag};

  assign lsu_arr_snoop_hold_o = snp_lsu_op_valid_i || s1_snoop;

  // Bank read, one per cycle from S1 or S0

  assign lsu_arr_bank_rd_valid_o = s1_rd || s0_pred_read;
  assign lsu_arr_bank_rd_o = s1_rd ?
      '{way: s1_hit_way, row: s1_row} :
      '{way: pred_way, row: addr_row(s0_base.access.addr)};
  assign lsu_arr_bank_rd_load_o = s1_rd ? (s1_access.op == OP_LOAD) : s0_pred_read;

  // S0 to S1

  // A core op in S0 follows a diverted S1 op into the queue
  assign s0_follow = s1_divert && s0_valid &&
      ((s0_op.src == SRC_CORE) || (s0_op.src == SRC_REPLAY));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_op_q    <= '0;
    end else begin
      s1_valid_q <= s0_valid && !s0_follow;
      if (s0_valid) begin
        s1_op_q <= s0_op;
      end
    end
  end

  // S1 lookup

  assign s1_access = s1_op_q.access;
  assign s1_row    = addr_row(s1_access.addr);

  assign lsu_arr_state_set_s1_o    = addr_set(s1_access.addr);
  assign lsu_mshr_lookup_line_s1_o = addr_line(s1_access.addr);
  assign lsu_vb_lookup_line_s1_o   = addr_line(s1_access.addr);

  bb_lsu_s1 #(
      .AMO_EN(AMO_EN)
  ) u_s1 (
      .s1_valid_i                (s1_valid_q),
      .s1_op_i                   (s1_op_q),
      .arr_tag_s1_i              (arr_lsu_tag_s1_i),
      .arr_state_s1_i            (arr_lsu_state_s1_i),
      .arr_plru_s1_i             (arr_lsu_plru_s1_i),
      .mshr_hit_s1_i             (mshr_lsu_lookup_hit_s1_i),
      .mshr_id_s1_i              (mshr_lsu_lookup_id_s1_i),
      .mshr_merge_ok_s1_i        (mshr_lsu_lookup_merge_ok_s1_i),
      .mshr_reserved_ways_s1_i   (mshr_lsu_reserved_ways_s1_i),
      .mshr_free_i               (mshr_lsu_free_i),
      .mshr_core_busy_i          (mshr_lsu_core_busy_i),
      .mshr_empty_i              (mshr_lsu_empty_i),
      .vb_lookup_s1_i            (vb_lsu_lookup_s1_i),
      .vb_free_i                 (vb_lsu_free_i),
      .sb_hit_s1_i               (sb_check_hit),
      .sb_partial_s1_i           (sb_check_partial),
      .sb_write_ready_s1_i       (sb_write_ready),
      .sb_empty_i                (sb_empty),
      .resv_valid_i              (resv_valid),
      .resv_line_i               (resv_line),
      .wait_s1_o                 (s1_wait),
      .divert_s1_o               (s1_divert),
      .sb_write_s1_o             (s1_sb_write),
      .drain_done_s1_o           (sb_drain_done),
      .drain_cancel_s1_o         (sb_drain_cancel),
      .rsp_s1_o                  (s1_rsp),
      .rsp_src_s1_o              (s1_rsp_src),
      .rsp_one_s1_o              (s1_rsp_one),
      .rsp_err_s1_o              (s1_rsp_err),
      .rd_s1_o                   (s1_rd),
      .wr_s1_o                   (s1_wr),
      .hit_way_s1_o              (s1_hit_way),
      .ctl_s1_o                  (s1_ctl),
      .alloc_s1_o                (s1_alloc),
      .alloc_req_s1_o            (lsu_mshr_alloc_s1_o),
      .merge_s1_o                (s1_merge),
      .evict_done_s1_o           (lsu_mshr_evict_done_s1_o),
      .evict_result_s1_o         (lsu_mshr_evict_result_s1_o),
      .replay_done_s1_o          (lsu_mshr_replay_done_s1_o),
      .line_lost_s1_o            (lsu_mshr_line_lost_s1_o),
      .atomic_accept_s1_o        (lsu_mshr_atomic_accept_o),
      .atomic_mshr_s1_o          (s1_atomic_mshr),
      .snp_result_valid_s1_o     (lsu_snp_result_valid_s1_o),
      .snp_result_s1_o           (lsu_snp_result_s1_o),
      .burst_s1_o                (s1_burst),
      .burst_way_s1_o            (s1_burst_way),
      .flush_done_s1_o           (lsu_pwr_flush_done_s1_o),
      .flush_more_s1_o           (lsu_pwr_flush_more_s1_o),
      .resv_clear_all_s1_o       (s1_resv_clear_all),
      .resv_clear_line_valid_s1_o(s1_resv_clear_line_valid),
      .resv_clear_line_s1_o      (s1_resv_clear_line),
      .load_hit_s1_o             (s1_load_hit),
      .store_strobe_err_s1_o     (s1_store_strobe_err)
  );

  // MSHR file requests
  assign lsu_mshr_alloc_valid_s1_o = s1_alloc;
  assign lsu_mshr_merge_valid_s1_o = s1_merge;
  assign lsu_mshr_merge_id_s1_o = mshr_lsu_lookup_id_s1_i;
  assign lsu_mshr_merge_access_s1_o = s1_access;
  assign lsu_mshr_evict_id_s1_o = s1_op_q.mshr_id;
  assign lsu_mshr_replay_id_s1_o = s1_op_q.mshr_id;
  assign lsu_mshr_line_lost_id_s1_o = mshr_lsu_lookup_id_s1_i;

  // Flag a valid S1 for the MSHR clock gate
  // The S1 pulses to the MSHR file come late from the tag compare, so the gate takes this
  // early flop instead.
  assign lsu_mshr_busy_s1_o = s1_valid_q;

  // Snoop burst
  assign lsu_arr_snp_burst_valid_s1_o = s1_burst;
  assign lsu_arr_snp_burst_s1_o = '{set: addr_set(s1_access.addr), way: s1_burst_way};

  // Store buffer write and check
  assign sb_write_valid = s1_sb_write;

  // Forward the write register into a predicted read that missed its store
  assign s1_byp_strb = (wr_valid_q && (wr_q.way == s1_op_q.pred_way) && (wr_q.row == s1_row)) ?
      wr_q.strb : '0;

  always_comb begin
    s1_rsp_data = sb_check_data;
    unique case (s1_rsp_src)
      RSP_BANK: s1_rsp_data = merge_bytes(arr_lsu_bank_rdata_i, wr_q.data, s1_byp_strb);
      RSP_SB: s1_rsp_data = sb_check_data;
      RSP_CONST: s1_rsp_data = {{(DATA_W - 1) {1'b0}}, s1_rsp_one};
    endcase
  end

  assign s1_rsp_atomic = op_is_atomic(s1_access.op);

  // Capture the write register for a phased read issued now
  assign s2_byp_strb_d = (wr_valid_q && (wr_q.way == s1_hit_way) && (wr_q.row == s1_row)) ?
      wr_q.strb : '0;

  // S1 to S2

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_ctl_q <= '0;
    end else begin
      s2_ctl_q <= s1_valid_q ? s1_ctl : '0;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_access_q   <= s1_access;
      s2_sb_data_q  <= sb_check_data;
      s2_byp_data_q <= wr_q.data;
      s2_byp_strb_q <= s2_byp_strb_d;
    end
  end

  // S2 writes and response

  assign lsu_arr_state_wr_s2_o = s2_ctl_q.state_wr;
  assign lsu_arr_state_wr_set_s2_o = s2_ctl_q.set;
  assign lsu_arr_state_wr_way_s2_o = s2_ctl_q.way;
  assign lsu_arr_state_wr_state_s2_o = s2_ctl_q.state;
  assign lsu_arr_utag_wr_s2_o = s2_ctl_q.utag_wr;
  assign lsu_arr_utag_wr_utag_s2_o = s2_ctl_q.utag;
  assign lsu_arr_plru_touch_s2_o = s2_ctl_q.plru_touch;
  assign lsu_arr_plru_touch_set_s2_o = s2_ctl_q.set;
  assign lsu_arr_plru_touch_way_s2_o = s2_ctl_q.way;
  assign lsu_vb_alloc_valid_s2_o = s2_ctl_q.vb_alloc;
  assign lsu_vb_alloc_s2_o = s2_ctl_q.vb;
  assign lsu_mshr_sc_done_s2_o = s2_ctl_q.sc_done;

  assign s2_bank_data = merge_bytes(arr_lsu_bank_rdata_i, s2_byp_data_q, s2_byp_strb_q);
  assign s2_rsp = s2_ctl_q.rsp;

  // A snoop op in S1 on the line of an AMO between its read and its write cancels the AMO
  assign s2_cancel = s2_ctl_q.amo && s1_snoop && (addr_line(
      s1_access.addr
  ) == addr_line(
      s2_access_q.addr
  ));
  assign s3_cancel = s3_valid_q && s1_snoop && (addr_line(
      s1_access.addr
  ) == addr_line(
      s3_access_q.addr
  ));

  // S3, the AMO ALU stage

  // Clock the stage while an AMO enters or leaves it
  assign s3_clk_en = s2_ctl_q.amo || s3_valid_q || pwr_lsu_cg_override_i || !rst_ni;

  bb_clock_gate u_s3_clock_gate (
      .clk_i    (clk_i),
      .en_i     (s3_clk_en),
      .test_en_i(1'b0),
      .clk_o    (s3_clk)
  );

  always_ff @(posedge s3_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_ctl_q.amo && !s2_cancel;
    end
  end

  // Payload is not reset
  always_ff @(posedge s3_clk) begin
    if (s2_ctl_q.amo) begin
      s3_access_q <= s2_access_q;
      s3_old_q    <= s2_bank_data;
      s3_way_q    <= s2_ctl_q.way;
    end
  end

  bb_amo_alu u_amo_alu (
      .amo_fn_i (s3_access_q.amo_fn),
      .strb_i   (s3_access_q.strb),
      .old_i    (s3_old_q),
      .operand_i(s3_access_q.data),
      .new_o    (s3_new)
  );

  assign s3_rsp = s3_valid_q && !s3_cancel;

  // Send a cancelled AMO back through the replay queue
  assign rq_cancel_push = s2_cancel || s3_cancel;
  assign rq_cancel_access = s3_cancel ? s3_access_q : s2_access_q;

  // Write register

  assign wr_fire = wr_valid_q && arr_lsu_bank_wr_ready_i;
  assign wr_load = s1_wr || s3_rsp;

  always_comb begin
    if (s3_rsp) begin
      wr_d = '{
          way: s3_way_q,
          row: addr_row(s3_access_q.addr),
          data: s3_new,
          strb: s3_access_q.strb
      };
    end else begin
      wr_d = '{way: s1_hit_way, row: s1_row, data: s1_access.data, strb: s1_access.strb};
    end
  end

  assign wr_valid_d = wr_load || (wr_valid_q && !wr_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wr_valid_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (wr_load) begin
      wr_q <= wr_d;
    end
  end

  assign lsu_arr_bank_wr_valid_o = wr_valid_q;
  assign lsu_arr_bank_wr_o       = wr_q;

  // Response register

  assign rsp_pipe                = s3_rsp || s2_rsp || s1_rsp;
  assign lsu_mshr_rsp_ready_o    = !rsp_pipe;

  always_comb begin
    if (s3_rsp) begin
      rsp_d = '{id: s3_access_q.id, data: s3_old_q, err: 1'b0};
    end else if (s2_rsp) begin
      rsp_d = '{
          id: s2_access_q.id,
          data: s2_ctl_q.rsp_sb ? s2_sb_data_q : s2_bank_data,
          err: 1'b0
      };
    end else if (s1_rsp) begin
      rsp_d = '{id: s1_access.id, data: s1_rsp_err ? '0 : s1_rsp_data, err: s1_rsp_err};
    end else begin
      rsp_d = mshr_lsu_rsp_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_pipe || mshr_lsu_rsp_valid_i;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (rsp_pipe || mshr_lsu_rsp_valid_i) begin
      rsp_q <= rsp_d;
    end
  end

  assign lsu_core_rsp_valid_o = rsp_valid_q;
  assign lsu_core_rsp_o       = rsp_q;

  // Replay queue and reservation

  bb_replay_queue u_replay_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .head_valid_o   (rq_head_valid),
      .head_o         (rq_head),
      .pop_i          (rq_grant),
      .cancel_push_i  (rq_cancel_push),
      .cancel_access_i(rq_cancel_access),
      .divert_push_i  (s1_divert),
      .divert_access_i(s1_access),
      .follow_push_i  (s0_follow),
      .follow_access_i(s0_op.access),
      .empty_next_o   (rq_empty_next),
      .overflow_o     (rq_overflow)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_hold_q <= 1'b0;
    end else begin
      rq_hold_q <= s1_divert;
    end
  end

  bb_lr_reservation u_lr_reservation (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .set_i             (s2_ctl_q.lr_set),
      .set_line_i        (addr_line(s2_access_q.addr)),
      .clear_all_i       (s1_resv_clear_all || pwr_lsu_flush_active_i),
      .clear_line_valid_i(s1_resv_clear_line_valid),
      .clear_line_i      (s1_resv_clear_line),
      .valid_o           (resv_valid),
      .line_o            (resv_line)
  );

  // Store buffer

  // Clock the buffer for a write, while an entry waits to drain and while a drain is in S1. The
  // S1 term stands for the drain done and cancel pulses, which come late from the tag compare.
  assign sb_drain_s1 = s1_valid_q && ((s1_op_q.src == SRC_FORCED) || (s1_op_q.src == SRC_DRAIN));
  assign sb_clk_en = sb_write_valid || sb_drain_valid || sb_drain_s1 || pwr_lsu_cg_override_i ||
      !rst_ni;

  bb_clock_gate u_sb_clock_gate (
      .clk_i    (clk_i),
      .en_i     (sb_clk_en),
      .test_en_i(1'b0),
      .clk_o    (sb_clk)
  );

  bb_store_buffer u_store_buffer (
      .clk_i                 (sb_clk),
      .rst_ni                (rst_ni),
      .lsu_sb_write_valid_i  (sb_write_valid),
      .lsu_sb_write_addr_i   (s1_access.addr[PADDR_W-1:3]),
      .lsu_sb_write_data_i   (s1_access.data),
      .lsu_sb_write_strb_i   (s1_access.strb),
      .sb_lsu_write_ready_o  (sb_write_ready),
      .lsu_sb_check_addr_i   (s1_access.addr[PADDR_W-1:3]),
      .lsu_sb_check_strb_i   (s1_access.strb),
      .sb_lsu_check_hit_o    (sb_check_hit),
      .sb_lsu_check_data_o   (sb_check_data),
      .sb_lsu_check_partial_o(sb_check_partial),
      .sb_lsu_drain_valid_o  (sb_drain_valid),
      .sb_lsu_drain_addr_o   (sb_drain_addr),
      .sb_lsu_drain_data_o   (sb_drain_data),
      .sb_lsu_drain_strb_o   (sb_drain_strb),
      .lsu_sb_drain_issue_i  (sb_drain_issue),
      .lsu_sb_drain_done_i   (sb_drain_done),
      .lsu_sb_drain_cancel_i (sb_drain_cancel),
      .sb_lsu_empty_o        (sb_empty),
      .sb_lsu_full_o         (sb_full)
  );

  // Core port control

  // Close the port from an atomic or FENCE until its response
  assign atomic_clear = (s1_rsp && s1_rsp_atomic) || (s2_rsp && (s2_access_q.op == OP_LR)) ||
      s3_rsp || (atomic_mshr_q && mshr_lsu_rsp_valid_i && !rsp_pipe);
  assign atomic_busy_d = (core_fire && op_is_atomic(
      core_lsu_req_i.op
  )) || (atomic_busy_q && !atomic_clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_busy_q <= 1'b0;
      atomic_mshr_q <= 1'b0;
    end else begin
      atomic_busy_q <= atomic_busy_d;
      if (s1_atomic_mshr || atomic_clear) begin
        atomic_mshr_q <= s1_atomic_mshr;
      end
    end
  end

  // Ready never looks at this cycle's request
  assign ready_d = !pwr_lsu_port_close_i && rq_empty_next && !snp_lsu_op_valid_i && !snp_lsu_op_soon_i &&
      !mshr_lsu_op_valid_i && !sb_full && !(s0_valid && s0_op.phased) &&
      !s1_snoop && !arr_lsu_snp_burst_busy_i && !atomic_busy_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
    end
  end

  assign lsu_core_req_ready_o = ready_q;

  // Report idle only with the port shut and nothing in flight
  assign idle_d = !ready_d && rq_empty_next && !s0_valid && !s1_valid_q && (s2_ctl_q == '0) &&
      !s3_valid_q && !wr_valid_d && sb_empty && !atomic_busy_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= idle_d;
    end
  end

  assign lsu_pwr_idle_o = idle_q;

  // Events and errors

  always_comb begin
    events_d                = '0;
    events_d.load           = core_fire && (core_lsu_req_i.op == OP_LOAD);
    events_d.store          = core_fire && (core_lsu_req_i.op == OP_STORE);
    events_d.load_hit       = s1_load_hit;
    events_d.miss           = s1_alloc;
    events_d.phased_load    = s1_rd && (s1_access.op == OP_LOAD);
    events_d.load_bank_read = lsu_arr_bank_rd_valid_o && lsu_arr_bank_rd_load_o;
    errors_d                = '0;
    errors_d.store_strobe   = s1_store_strobe_err;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      errors_q <= '0;
    end else begin
      events_q <= events_d;
      errors_q <= errors_d;
    end
  end

  assign lsu_pwr_events_o = events_q;
  assign lsu_pwr_errors_o = errors_q;

endmodule
