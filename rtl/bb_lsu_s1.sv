// Load/store pipeline S1 lookup and decision

module bb_lsu_s1
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
  import bb_lsu_pkg::*;
#(
    parameter bit AMO_EN = 1'b1
) (
    input logic     s1_valid_i,
    // The prediction and writer flags are used in the pipeline top.
    // verilator lint_off UNUSEDSIGNAL
    input pipe_op_t s1_op_i,
    // verilator lint_on UNUSEDSIGNAL

    // Arrays
    input tag_t   [  WAYS-1:0] arr_tag_s1_i,
    input moesi_e [  WAYS-1:0] arr_state_s1_i,
    input logic   [PLRU_W-1:0] arr_plru_s1_i,

    // MSHR file CAM and status
    input logic      mshr_hit_s1_i,
    input mshr_id_t  mshr_id_s1_i,
    input logic      mshr_merge_ok_s1_i,
    input way_mask_t mshr_reserved_ways_s1_i,
    input logic      mshr_free_i,
    input logic      mshr_core_busy_i,
    input logic      mshr_empty_i,

    // Victim buffer
    input vb_lookup_t vb_lookup_s1_i,
    input logic       vb_free_i,

    // Store buffer
    input logic sb_hit_s1_i,
    input logic sb_partial_s1_i,
    input logic sb_write_ready_s1_i,
    input logic sb_empty_i,

    // LR reservation
    input logic       resv_valid_i,
    input line_addr_t resv_line_i,

    // Pipeline outcome
    output logic     wait_s1_o,
    output logic     divert_s1_o,
    output logic     sb_write_s1_o,
    output logic     drain_done_s1_o,
    output logic     drain_cancel_s1_o,
    output logic     rsp_s1_o,
    output rsp_src_e rsp_src_s1_o,
    output logic     rsp_one_s1_o,
    output logic     rsp_err_s1_o,
    output logic     rd_s1_o,
    output logic     wr_s1_o,
    output way_t     hit_way_s1_o,
    output s2_ctl_t  ctl_s1_o,

    // MSHR file requests and results
    output logic          alloc_s1_o,
    output mshr_alloc_t   alloc_req_s1_o,
    output logic          merge_s1_o,
    output logic          evict_done_s1_o,
    output evict_result_e evict_result_s1_o,
    output logic          replay_done_s1_o,
    output logic          line_lost_s1_o,
    output logic          atomic_accept_s1_o,
    output logic          atomic_mshr_s1_o,

    // Snoop result
    output logic          snp_result_valid_s1_o,
    output snoop_result_t snp_result_s1_o,
    output logic          burst_s1_o,
    output way_t          burst_way_s1_o,

    // Flush result
    output logic flush_done_s1_o,
    output logic flush_more_s1_o,

    // Reservation clears
    output logic       resv_clear_all_s1_o,
    output logic       resv_clear_line_valid_s1_o,
    output line_addr_t resv_clear_line_s1_o,

    // Events and errors
    output logic load_hit_s1_o,
    output logic store_strobe_err_s1_o
);

  access_t    access;
  line_addr_t line;
  set_t       set;
  tag_t       tag;

  way_mask_t  way_valid;
  way_mask_t  hit_vec;
  way_mask_t  hit_top;
  way_mask_t  unique_vec;
  logic       hit;
  way_t       hit_way;
  moesi_e     hit_state;
  logic       hit_unique;
  logic       hit_reserved;

  way_t       plru_way;
  way_t       free_way;
  logic       victim_ok;
  way_t       empty_way;
  logic       empty_found;
  way_t       victim_way;

  logic       is_core;
  logic       is_replay;
  logic       mshr_other;
  logic       serial_wait;

  logic       is_drain;
  logic       is_access;
  logic       load_miss;
  logic       atomic_home;
  logic       atomic_cached;
  logic       alloc_miss;
  way_mask_t  alloc_hit;
  logic       alloc;

  way_mask_t  snp_vec;
  logic       snp_hit;
  way_t       snp_way;
  moesi_e     snp_state;

  logic       flush_any;
  way_t       flush_way;
  way_mask_t  flush_rest;

  moesi_e     op_way_state;

  assign access = s1_op_i.access;
  assign line   = addr_line(access.addr);
  assign set    = addr_set(access.addr);
  assign tag    = addr_tag(access.addr);

  // Compare tags
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      way_valid[w] = state_valid(arr_state_s1_i[w]);
      hit_vec[w]   = way_valid[w] && (arr_tag_s1_i[w] == tag);
    end
  end

  assign hit = |hit_vec;

  always_comb begin
    hit_way = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (hit_vec[w]) begin
        hit_way = way_t'(w);
      end
    end
  end

  // Keep the highest hitting way, as the encoder above does
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      hit_top[w]    = hit_vec[w] && ((hit_vec >> (w + 1)) == '0);
      unique_vec[w] = state_unique(arr_state_s1_i[w]);
    end
  end

  assign hit_state    = arr_state_s1_i[hit_way];
  assign hit_unique   = |(hit_top & unique_vec);
  assign op_way_state = arr_state_s1_i[s1_op_i.way];
  assign hit_way_s1_o = hit_way;

  // Pick the victim among unreserved ways
  assign plru_way = arr_plru_s1_i[0] ? {1'b1, arr_plru_s1_i[2]} : {1'b0, arr_plru_s1_i[1]};

  always_comb begin
    free_way    = '0;
    empty_way   = '0;
    empty_found = 1'b0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!mshr_reserved_ways_s1_i[w]) begin
        free_way = way_t'(w);
        if (!state_valid(arr_state_s1_i[w])) begin
          empty_way   = way_t'(w);
          empty_found = 1'b1;
        end
      end
    end
  end

  // Prefer an empty way, then the PLRU way, then the lowest unreserved way
  assign victim_ok = !(&mshr_reserved_ways_s1_i);
  assign victim_way   = empty_found ? empty_way :
      mshr_reserved_ways_s1_i[plru_way] ? free_way : plru_way;
  assign hit_reserved = |(hit_top & mshr_reserved_ways_s1_i);

  // Classify the source
  assign is_replay = (s1_op_i.src == SRC_MSHR);
  assign is_core = (s1_op_i.src == SRC_CORE) || (s1_op_i.src == SRC_REPLAY);
  assign mshr_other = mshr_hit_s1_i && !(is_replay && (mshr_id_s1_i == s1_op_i.mshr_id));
  assign serial_wait = is_core && (!sb_empty_i || mshr_core_busy_i);

  // Decide an allocation
  // The tag compare comes from the tag macro late in the cycle. The allocation is decided for a
  // miss and for a hit in each way from the other inputs, and the hit mask picks one at the end.
  // The case below repeats the same conditions for the request fields and the wait.
  assign is_drain = (s1_op_i.src == SRC_FORCED) || (s1_op_i.src == SRC_DRAIN);
  assign is_access = is_core || (is_replay && (s1_op_i.mop == MOP_REPLAY));

  assign load_miss = is_core && (access.op == OP_LOAD) && !s1_op_i.bad_strb && !sb_partial_s1_i &&
                     !sb_hit_s1_i && !mshr_other;
  assign atomic_home = is_access && !AMO_EN && (access.op == OP_AMO) && !s1_op_i.bad_strb &&
                       !serial_wait && !mshr_other;
  assign atomic_cached = is_access && ((access.op == OP_LR) || (AMO_EN && (access.op == OP_AMO))) &&
                         !s1_op_i.bad_strb && !serial_wait && !mshr_other;

  assign alloc_miss = !vb_lookup_s1_i.hit && victim_ok &&
                      ((is_drain && !mshr_hit_s1_i) || load_miss || atomic_cached);

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      alloc_hit[w] = !vb_lookup_s1_i.hit && !unique_vec[w] &&
                     ((is_drain && !mshr_hit_s1_i && !mshr_reserved_ways_s1_i[w]) ||
                      (atomic_cached && (is_replay || !mshr_reserved_ways_s1_i[w])));
    end
  end

  assign alloc = s1_valid_i && mshr_free_i &&
                 (atomic_home || (!hit && alloc_miss) || ((hit_top & alloc_hit) != '0));
  assign alloc_s1_o = alloc;

  // Locate the snooped line
  always_comb begin
    snp_vec = '0;
    if (s1_op_i.way_known) begin
      snp_vec[s1_op_i.way] = way_valid[s1_op_i.way];
    end else begin
      snp_vec = hit_vec;
    end
  end

  assign snp_hit   = |snp_vec;
  assign snp_way   = s1_op_i.way_known ? s1_op_i.way : hit_way;
  assign snp_state = arr_state_s1_i[snp_way];

  // Find the lowest valid way for a flush
  always_comb begin
    flush_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (way_valid[w]) begin
        flush_way = way_t'(w);
      end
    end
  end

  assign flush_any = |way_valid;

  always_comb begin
    flush_rest            = way_valid;
    flush_rest[flush_way] = 1'b0;
  end

  // Decide
  always_comb begin
    wait_s1_o                  = 1'b0;
    sb_write_s1_o              = 1'b0;
    drain_done_s1_o            = 1'b0;
    drain_cancel_s1_o          = 1'b0;
    rsp_s1_o                   = 1'b0;
    rsp_src_s1_o               = RSP_CONST;
    rsp_one_s1_o               = 1'b0;
    rsp_err_s1_o               = 1'b0;
    rd_s1_o                    = 1'b0;
    wr_s1_o                    = 1'b0;
    ctl_s1_o                   = '0;
    ctl_s1_o.way               = hit_way;
    ctl_s1_o.set               = set;
    alloc_req_s1_o             = '0;
    alloc_req_s1_o.access      = access;
    alloc_req_s1_o.line_state  = hit_state;
    merge_s1_o                 = 1'b0;
    evict_done_s1_o            = 1'b0;
    evict_result_s1_o          = EVICT_EMPTY;
    replay_done_s1_o           = 1'b0;
    line_lost_s1_o             = 1'b0;
    atomic_accept_s1_o         = 1'b0;
    atomic_mshr_s1_o           = 1'b0;
    snp_result_valid_s1_o      = 1'b0;
    snp_result_s1_o            = '0;
    burst_s1_o                 = 1'b0;
    burst_way_s1_o             = snp_way;
    flush_done_s1_o            = 1'b0;
    flush_more_s1_o            = 1'b0;
    resv_clear_all_s1_o        = 1'b0;
    resv_clear_line_valid_s1_o = 1'b0;
    resv_clear_line_s1_o       = line;
    load_hit_s1_o              = 1'b0;
    store_strobe_err_s1_o      = 1'b0;

    if (s1_valid_i) begin
      unique case (s1_op_i.src)

        // Snoop op
        SRC_SNOOP: begin
          snp_result_valid_s1_o = 1'b1;
          if (snp_hit) begin
            resv_clear_line_valid_s1_o = 1'b1;
            ctl_s1_o.state_wr          = 1'b1;
            ctl_s1_o.way               = snp_way;
            if (s1_op_i.snp_msg == SNP_SHARED) begin
              ctl_s1_o.state = state_dirty(snp_state) ? ST_O : ST_S;
              snp_result_s1_o.msg = state_dirty(snp_state) ? SRSP_OWNED_DATA : SRSP_SHARED;
            end else begin
              ctl_s1_o.state = ST_I;
              snp_result_s1_o.msg = state_dirty(snp_state) ? SRSP_INVALID_DATA : SRSP_INVALID;
              line_lost_s1_o = mshr_hit_s1_i;
            end
            if (state_dirty(snp_state)) begin
              snp_result_s1_o.data_src = SNOOP_DATA_BANK;
              burst_s1_o = 1'b1;
            end
          end else if (vb_lookup_s1_i.hit) begin
            snp_result_s1_o.vb_id = vb_lookup_s1_i.id;
            if (vb_lookup_s1_i.data_ready) begin
              snp_result_s1_o.data_src = SNOOP_DATA_VB;
              snp_result_s1_o.msg = vb_lookup_s1_i.dirty ? SRSP_INVALID_DATA : SRSP_INVALID;
            end else begin
              // The dirty victim is still in its bank until the copy finishes
              snp_result_s1_o.data_src = SNOOP_DATA_BANK;
              snp_result_s1_o.msg      = SRSP_INVALID_DATA;
              burst_s1_o               = 1'b1;
              burst_way_s1_o           = vb_lookup_s1_i.way;
            end
          end else begin
            snp_result_s1_o.msg      = SRSP_INVALID;
            snp_result_s1_o.data_src = SNOOP_DATA_NONE;
          end
        end

        // Flush op
        SRC_FLUSH: begin
          flush_done_s1_o = 1'b1;
          flush_more_s1_o = flush_any && (!vb_free_i || (|flush_rest));
          if (flush_any && vb_free_i) begin
            ctl_s1_o.vb_alloc          = 1'b1;
            ctl_s1_o.vb.line           = {arr_tag_s1_i[flush_way], set};
            ctl_s1_o.vb.state          = arr_state_s1_i[flush_way];
            ctl_s1_o.vb.way            = flush_way;
            ctl_s1_o.state_wr          = 1'b1;
            ctl_s1_o.state             = ST_I;
            ctl_s1_o.way               = flush_way;
            resv_clear_line_valid_s1_o = 1'b1;
            resv_clear_line_s1_o       = {arr_tag_s1_i[flush_way], set};
          end
        end

        // Store drain
        SRC_FORCED, SRC_DRAIN: begin
          if (mshr_hit_s1_i) begin
            merge_s1_o = mshr_merge_ok_s1_i;
          end else if (!vb_lookup_s1_i.hit && hit && !hit_reserved) begin
            if (hit_unique) begin
              wr_s1_o             = 1'b1;
              ctl_s1_o.plru_touch = 1'b1;
              ctl_s1_o.state_wr   = (hit_state == ST_E);
              ctl_s1_o.state      = ST_M;
            end else if (mshr_free_i) begin
              alloc_req_s1_o.msg       = REQ_UPGRADE;
              alloc_req_s1_o.way       = hit_way;
              alloc_req_s1_o.way_valid = 1'b1;
            end
          end else if (!vb_lookup_s1_i.hit && !hit && victim_ok && mshr_free_i) begin
            alloc_req_s1_o.msg        = REQ_READ_UNIQUE;
            alloc_req_s1_o.way        = victim_way;
            alloc_req_s1_o.way_valid  = 1'b1;
            alloc_req_s1_o.line_state = arr_state_s1_i[victim_way];
          end
          drain_done_s1_o   = wr_s1_o || alloc || merge_s1_o;
          drain_cancel_s1_o = !drain_done_s1_o;
        end

        // Core, replay queue and MSHR ops
        SRC_CORE, SRC_REPLAY, SRC_MSHR: begin
          if (is_replay && (s1_op_i.mop != MOP_REPLAY)) begin
            unique case (s1_op_i.mop)
              MOP_EVICT: begin
                evict_done_s1_o = 1'b1;
                ctl_s1_o.way    = s1_op_i.way;
                if (!state_valid(op_way_state)) begin
                  evict_result_s1_o = EVICT_EMPTY;
                end else if (!vb_free_i) begin
                  evict_result_s1_o = EVICT_RETRY;
                end else begin
                  evict_result_s1_o = state_dirty(op_way_state) ? EVICT_DIRTY : EVICT_CLEAN;
                  ctl_s1_o.vb_alloc = 1'b1;
                  ctl_s1_o.vb.line = {arr_tag_s1_i[s1_op_i.way], set};
                  ctl_s1_o.vb.state = op_way_state;
                  ctl_s1_o.vb.way = s1_op_i.way;
                  ctl_s1_o.state_wr = 1'b1;
                  ctl_s1_o.state = ST_I;
                  resv_clear_line_valid_s1_o = 1'b1;
                  resv_clear_line_s1_o = {arr_tag_s1_i[s1_op_i.way], set};
                end
              end
              MOP_INSTALL: begin
                ctl_s1_o.way        = s1_op_i.way;
                ctl_s1_o.state_wr   = 1'b1;
                ctl_s1_o.state      = s1_op_i.state;
                ctl_s1_o.utag_wr    = 1'b1;
                ctl_s1_o.utag       = tag_utag(s1_op_i.tag);
                ctl_s1_o.plru_touch = 1'b1;
              end
              MOP_GRANT, MOP_REPLAY: begin
                ctl_s1_o.way      = s1_op_i.way;
                ctl_s1_o.state_wr = 1'b1;
                ctl_s1_o.state    = s1_op_i.state;
              end
            endcase
          end else begin
            replay_done_s1_o = is_replay;
            unique case (access.op)

              OP_LOAD: begin
                if (s1_op_i.bad_strb) begin
                  rsp_s1_o     = 1'b1;
                  rsp_err_s1_o = 1'b1;
                end else if (is_core && sb_partial_s1_i) begin
                  wait_s1_o = 1'b1;
                end else if (is_core && sb_hit_s1_i) begin
                  rsp_s1_o        = !s1_op_i.phased;
                  rsp_src_s1_o    = RSP_SB;
                  ctl_s1_o.rsp    = s1_op_i.phased;
                  ctl_s1_o.rsp_sb = s1_op_i.phased;
                  load_hit_s1_o   = 1'b1;
                end else if (mshr_other) begin
                  merge_s1_o = is_core && mshr_merge_ok_s1_i;
                  wait_s1_o  = !merge_s1_o;
                end else if (hit) begin
                  rsp_s1_o            = !s1_op_i.phased;
                  rsp_src_s1_o        = RSP_BANK;
                  rd_s1_o             = s1_op_i.phased;
                  ctl_s1_o.rsp        = s1_op_i.phased;
                  ctl_s1_o.plru_touch = 1'b1;
                  load_hit_s1_o       = is_core;
                end else if (is_core && !vb_lookup_s1_i.hit && victim_ok && mshr_free_i) begin
                  alloc_req_s1_o.msg        = REQ_READ_SHARED;
                  alloc_req_s1_o.way        = victim_way;
                  alloc_req_s1_o.way_valid  = 1'b1;
                  alloc_req_s1_o.line_state = arr_state_s1_i[victim_way];
                end else begin
                  wait_s1_o = 1'b1;
                end
              end

              OP_STORE: begin
                if (is_replay) begin
                  wr_s1_o             = hit && hit_unique;
                  wait_s1_o           = !wr_s1_o;
                  ctl_s1_o.plru_touch = 1'b1;
                  ctl_s1_o.state_wr   = (hit_state == ST_E);
                  ctl_s1_o.state      = ST_M;
                end else if (s1_op_i.bad_strb) begin
                  store_strobe_err_s1_o = 1'b1;
                end else begin
                  sb_write_s1_o = sb_write_ready_s1_i;
                  wait_s1_o     = !sb_write_ready_s1_i;
                end
              end

              OP_SC: begin
                if (s1_op_i.bad_strb) begin
                  rsp_s1_o     = 1'b1;
                  rsp_err_s1_o = 1'b1;
                end else if (serial_wait) begin
                  wait_s1_o = 1'b1;
                end else begin
                  rsp_s1_o            = 1'b1;
                  resv_clear_all_s1_o = 1'b1;
                  ctl_s1_o.sc_done    = 1'b1;
                  if (resv_valid_i && (resv_line_i == line) && hit && hit_unique) begin
                    wr_s1_o             = 1'b1;
                    ctl_s1_o.plru_touch = 1'b1;
                    ctl_s1_o.state_wr   = (hit_state == ST_E);
                    ctl_s1_o.state      = ST_M;
                  end else begin
                    rsp_one_s1_o = 1'b1;
                  end
                end
              end

              OP_FENCE: begin
                rsp_s1_o  = sb_empty_i && mshr_empty_i && !mshr_core_busy_i;
                wait_s1_o = !rsp_s1_o;
              end

              OP_LR, OP_AMO: begin
                if (s1_op_i.bad_strb) begin
                  rsp_s1_o     = 1'b1;
                  rsp_err_s1_o = 1'b1;
                end else if (serial_wait || mshr_other) begin
                  wait_s1_o = 1'b1;
                end else if (!AMO_EN && (access.op == OP_AMO)) begin
                  // Without the ALU the home performs the AMO
                  alloc_req_s1_o.msg       = REQ_ATOMIC_UNCACHED;
                  alloc_req_s1_o.way_valid = 1'b0;
                  wait_s1_o                = !mshr_free_i;
                end else if (hit && !is_replay && hit_reserved) begin
                  wait_s1_o = 1'b1;
                end else if (hit && hit_unique) begin
                  rd_s1_o             = 1'b1;
                  ctl_s1_o.plru_touch = 1'b1;
                  if (access.op == OP_LR) begin
                    ctl_s1_o.rsp    = 1'b1;
                    ctl_s1_o.lr_set = 1'b1;
                  end else begin
                    ctl_s1_o.amo      = 1'b1;
                    ctl_s1_o.state_wr = (hit_state == ST_E);
                    ctl_s1_o.state    = ST_M;
                  end
                end else if (hit && !vb_lookup_s1_i.hit && mshr_free_i) begin
                  alloc_req_s1_o.msg       = REQ_UPGRADE;
                  alloc_req_s1_o.way       = hit_way;
                  alloc_req_s1_o.way_valid = 1'b1;
                end else if (!hit && !vb_lookup_s1_i.hit && victim_ok && mshr_free_i) begin
                  alloc_req_s1_o.msg        = REQ_READ_UNIQUE;
                  alloc_req_s1_o.way        = victim_way;
                  alloc_req_s1_o.way_valid  = 1'b1;
                  alloc_req_s1_o.line_state = arr_state_s1_i[victim_way];
                end else begin
                  wait_s1_o = 1'b1;
                end
                atomic_accept_s1_o = is_core && !s1_op_i.bad_strb && !wait_s1_o;
                atomic_mshr_s1_o   = is_core && alloc;
              end
            endcase
          end
        end
      endcase
    end
  end

  // Only core ops wait in the replay queue; an MSHR replay always completes
  assign divert_s1_o = wait_s1_o && is_core;

endmodule
