// Home cache port

module bb_home_cache_port
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Link state
    input  logic l1d_home_link_up_i,
    output logic home_l1d_link_up_o,

    // REQ from the cache
    input  logic      l1d_home_req_valid_i,
    // The staging buffer tracks beats by mask, so the last flag is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_flit_t l1d_home_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      home_l1d_req_credit_o,

    // SNP to the cache
    output logic      home_l1d_snp_valid_o,
    output snp_flit_t home_l1d_snp_o,
    input  logic      l1d_home_snp_credit_i,

    // SRSP from the cache
    input  logic       l1d_home_srsp_valid_i,
    input  srsp_flit_t l1d_home_srsp_i,
    output logic       home_l1d_srsp_credit_o,

    // DAT to the cache
    output logic      home_l1d_dat_valid_o,
    output dat_flit_t home_l1d_dat_o,
    input  logic      l1d_home_dat_credit_i,

    // ACK from the cache
    input  logic      l1d_home_ack_valid_i,
    input  ack_flit_t l1d_home_ack_i,
    output logic      home_l1d_ack_credit_o,

    // Endpoint state
    input  logic dir_cport_init_done_i,
    input  logic tbl_cport_quiet_i,
    output logic cport_reset_o,
    output logic cport_regs_link_up_o,
    output logic cport_regs_protocol_error_o,

    // Request table
    output logic      cport_tbl_req_valid_o,
    output req_hdr_t  cport_tbl_req_o,
    input  logic      tbl_cport_req_credit_i,
    output logic      cport_tbl_ack_valid_o,
    output ack_flit_t cport_tbl_ack_o,

    // Eviction path and writeback staging
    output logic       cport_evict_hdr_valid_o,
    output evict_hdr_t cport_evict_hdr_o,
    input  logic       evict_cport_req_credit_i,
    output logic       cport_evict_stage_full_o,
    input  logic       evict_cport_stage_taken_i,
    input  logic       evict_cport_stage_drop_i,
    input  logic       mem_cport_stage_done_i,
    input  dword_t     mem_cport_stage_beat_i,
    output data_t      cport_mem_stage_data_o,

    // Transaction engine
    input  logic       eng_cport_snp_valid_i,
    input  snp_flit_t  eng_cport_snp_i,
    output logic       cport_eng_snp_ready_o,
    output logic       cport_eng_srsp_valid_o,
    output srsp_flit_t cport_eng_srsp_o,
    input  logic       eng_cport_dat_valid_i,
    input  dat_flit_t  eng_cport_dat_i,
    output logic       cport_eng_dat_ready_o,

    // Eviction-path answers
    input  logic      evict_cport_dat_valid_i,
    input  dat_flit_t evict_cport_dat_i,
    output logic      cport_evict_dat_ready_o
);

  localparam int unsigned SNP_COUNT_W = $clog2(SNP_CREDITS_MAX + 1);
  localparam int unsigned DAT_COUNT_W = $clog2(DAT_CREDITS_MAX + 1);
  localparam int unsigned QUEUE_PTR_W = $clog2(EGRESS_DEPTH);
  localparam int unsigned QUEUE_FILL_W = $clog2(EGRESS_DEPTH + 1);
  localparam int unsigned DAT_SOURCES = 2;

  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [QUEUE_PTR_W-1:0] queue_ptr_t;
  typedef logic [QUEUE_FILL_W-1:0] queue_fill_t;
  typedef logic [DWORDS-1:0] beat_mask_t;

  // Fields of a REQ flit kept past the input register
  typedef struct packed {
    txn_id_t txn;
    paddr_t  addr;
    dword_t  beat;
    data_t   data;
    strb_t   strb;
    amo_fn_e amo_fn;
  } req_body_t;

  typedef enum logic [1:0] {
    STAGE_EMPTY   = 2'd0,
    STAGE_FILLING = 2'd1,
    STAGE_FULL    = 2'd2,
    STAGE_TAKEN   = 2'd3
  } stage_state_e;

  // Name the DAT sources
  typedef enum logic [0:0] {
    DAT_SRC_ENGINE = 1'b0,
    DAT_SRC_EVICT  = 1'b1
  } dat_source_e;

  if (PORT >= CACHES) begin : g_port_check
    $error("bb_home_cache_port: PORT must be below CACHES");
  end

  logic                                             home_link_q;
  logic                                             endpoint_reset_q;
  logic                                             both_up_q;
  logic                                             both_up_d;
  logic                                             endpoint_down;

  logic                                             req_accept;
  logic                                             req_header;
  logic                                             req_to_table;
  logic                                             req_to_evict;
  req_kind_e                                        req_kind;
  evict_msg_e                                       req_evict_msg;
  logic                                             writeback_header;
  logic                                             writeback_claim;
  logic                                             table_valid_q;
  logic                                             evict_valid_q;
  logic                                             data_valid_q;
  logic                                             header_error_q;
  req_body_t                                        req_body_q;
  req_kind_e                                        req_kind_q;
  evict_msg_e                                       req_evict_msg_q;

  stage_state_e                                     stage_state_q;
  stage_state_e                                     stage_state_d;
  beat_mask_t                                       stage_mask_q;
  beat_mask_t                                       stage_mask_d;
  beat_mask_t                                       beat_bit;
  logic                                             stage_en;
  logic                                             stage_full_q;
  data_t        [     DWORDS-1:0]                   stage_data_q;
  logic                                             data_accept;
  logic                                             data_error;
  logic                                             stage_free;
  logic                                             protocol_error;
  logic                                             protocol_error_q;

  logic                                             srsp_accept;
  logic                                             srsp_valid_q;
  srsp_flit_t                                       srsp_flit_q;
  logic                                             ack_accept;
  logic                                             ack_valid_q;
  ack_flit_t                                        ack_flit_q;

  credit_t                                          req_return;
  credit_t                                          req_owed;
  credit_t                                          req_pending_q;
  credit_t                                          req_pending_d;
  logic                                             req_pending_en;
  logic                                             req_credit_d;
  logic                                             req_credit_q;
  logic                                             req_open;
  logic                                             req_open_q;
  credit_t                                          srsp_owed;
  credit_t                                          srsp_pending_q;
  credit_t                                          srsp_pending_d;
  logic                                             srsp_pending_en;
  logic                                             srsp_credit_d;
  logic                                             srsp_credit_q;
  credit_t                                          ack_owed;
  credit_t                                          ack_pending_q;
  credit_t                                          ack_pending_d;
  logic                                             ack_pending_en;
  logic                                             ack_credit_d;
  logic                                             ack_credit_q;

  logic         [SNP_COUNT_W-1:0]                   snp_credit_count;
  logic         [SNP_COUNT_W-1:0]                   snp_count_next;
  logic                                             snp_send;
  logic                                             snp_ready_q;
  logic                                             snp_valid_q;
  snp_flit_t                                        snp_flit_q;

  logic         [DAT_COUNT_W-1:0]                   dat_credit_count;
  logic         [DAT_SOURCES-1:0]                   dat_push;
  dat_flit_t    [DAT_SOURCES-1:0]                   dat_push_flit;
  dat_flit_t    [DAT_SOURCES-1:0][EGRESS_DEPTH-1:0] dat_queue_q;
  queue_ptr_t   [DAT_SOURCES-1:0]                   dat_head_q;
  queue_ptr_t   [DAT_SOURCES-1:0]                   dat_head_d;
  queue_ptr_t   [DAT_SOURCES-1:0]                   dat_tail_q;
  queue_ptr_t   [DAT_SOURCES-1:0]                   dat_tail_d;
  queue_fill_t  [DAT_SOURCES-1:0]                   dat_fill_q;
  queue_fill_t  [DAT_SOURCES-1:0]                   dat_fill_d;
  logic         [DAT_SOURCES-1:0]                   dat_queue_en;
  logic         [DAT_SOURCES-1:0]                   dat_empty;
  logic         [DAT_SOURCES-1:0]                   dat_candidate;
  dat_flit_t    [DAT_SOURCES-1:0]                   dat_candidate_flit;
  logic         [DAT_SOURCES-1:0]                   dat_grant;
  logic         [DAT_SOURCES-1:0]                   dat_pop;
  logic         [DAT_SOURCES-1:0]                   dat_write;
  logic         [DAT_SOURCES-1:0]                   dat_ready_d;
  logic         [DAT_SOURCES-1:0]                   dat_ready_q;
  logic                                             dat_can_send;
  logic                                             dat_send;
  dat_source_e                                      dat_last_q;
  dat_flit_t                                        dat_flit_d;
  logic                                             dat_valid_q;
  dat_flit_t                                        dat_flit_q;

  // Raise the home link once the directory is clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_link_q <= 1'b0;
    end else if (dir_cport_init_done_i) begin
      home_link_q <= 1'b1;
    end
  end

  // Follow the cache's link level
  assign both_up_d = (home_link_q || dir_cport_init_done_i) && l1d_home_link_up_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      endpoint_reset_q <= 1'b1;
      both_up_q        <= 1'b0;
    end else begin
      endpoint_reset_q <= !l1d_home_link_up_i;
      both_up_q        <= both_up_d;
    end
  end

  // The endpoint state is cleared from the cycle in which the cache's link falls, so that nothing
  // of the old session is left when cport_reset_o rises.
  assign endpoint_down = endpoint_reset_q || !l1d_home_link_up_i;

  assign home_l1d_link_up_o = home_link_q;
  assign cport_reset_o = endpoint_reset_q;
  assign cport_regs_link_up_o = both_up_q;

  // Route the arriving REQ flit by message
  assign req_accept = l1d_home_req_valid_i && l1d_home_link_up_i && both_up_q;
  assign req_header = req_accept && !l1d_home_req_i.data_flit;

  always_comb begin
    req_to_table  = 1'b0;
    req_to_evict  = 1'b0;
    req_kind      = KIND_READ_SHARED;
    req_evict_msg = EVMSG_WRITEBACK;
    case (l1d_home_req_i.msg)
      REQ_READ_SHARED: begin
        req_to_table = 1'b1;
        req_kind     = KIND_READ_SHARED;
      end
      REQ_READ_UNIQUE: begin
        req_to_table = 1'b1;
        req_kind     = KIND_READ_UNIQUE;
      end
      REQ_UPGRADE: begin
        req_to_table = 1'b1;
        req_kind     = KIND_UPGRADE;
      end
      REQ_ATOMIC_UNCACHED: begin
        req_to_table = 1'b1;
        req_kind     = KIND_ATOMIC;
      end
      REQ_WRITEBACK_DIRTY: begin
        req_to_evict  = 1'b1;
        req_evict_msg = EVMSG_WRITEBACK;
      end
      REQ_EVICT_CLEAN: begin
        req_to_evict  = 1'b1;
        req_evict_msg = EVMSG_EVICT_CLEAN;
      end
      REQ_DETACH: begin
        req_to_evict  = 1'b1;
        req_evict_msg = EVMSG_DETACH;
      end
      REQ_ATTACH: begin
        req_to_evict  = 1'b1;
        req_evict_msg = EVMSG_ATTACH;
      end
      default: ;
    endcase
  end

  // A WriteBackDirty header claims the empty staging buffer on arrival, so that the eviction path
  // sees only headers whose data has a place.
  assign writeback_header = req_header && (l1d_home_req_i.msg == REQ_WRITEBACK_DIRTY);
  assign writeback_claim  = writeback_header && (stage_state_q == STAGE_EMPTY);

  // Register the flit with its route
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_q  <= 1'b0;
      evict_valid_q  <= 1'b0;
      data_valid_q   <= 1'b0;
      header_error_q <= 1'b0;
    end else begin
      table_valid_q <= req_header && req_to_table;
      evict_valid_q <= req_header && req_to_evict && (!writeback_header || writeback_claim);
      data_valid_q <= req_accept && l1d_home_req_i.data_flit;
      header_error_q <= req_header && ((!req_to_table && !req_to_evict)
          || (writeback_header && !writeback_claim));
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_accept) begin
      req_body_q.txn    <= l1d_home_req_i.txn;
      req_body_q.addr   <= l1d_home_req_i.addr;
      req_body_q.beat   <= l1d_home_req_i.beat;
      req_body_q.data   <= l1d_home_req_i.data;
      req_body_q.strb   <= l1d_home_req_i.strb;
      req_body_q.amo_fn <= l1d_home_req_i.amo_fn;
      req_kind_q        <= req_kind;
      req_evict_msg_q   <= req_evict_msg;
    end
  end

  always_comb begin
    cport_tbl_req_o.kind   = req_kind_q;
    cport_tbl_req_o.txn    = req_body_q.txn;
    cport_tbl_req_o.addr   = req_body_q.addr;
    cport_tbl_req_o.amo_fn = req_body_q.amo_fn;
    cport_tbl_req_o.strb   = req_body_q.strb;
    cport_tbl_req_o.data   = req_body_q.data;
  end

  always_comb begin
    cport_evict_hdr_o.msg  = req_evict_msg_q;
    cport_evict_hdr_o.txn  = req_body_q.txn;
    cport_evict_hdr_o.line = req_body_q.addr[PADDR_W-1:OFFSET_W];
  end

  assign cport_tbl_req_valid_o = table_valid_q;
  assign cport_evict_hdr_valid_o = evict_valid_q;

  // Check the data flit against the staging buffer
  assign beat_bit = beat_mask_t'(1) << req_body_q.beat;
  assign data_accept = data_valid_q && (stage_state_q == STAGE_FILLING)
      && !stage_mask_q[req_body_q.beat];
  assign data_error = data_valid_q && !data_accept;
  assign protocol_error = header_error_q || data_error;

  assign stage_free = (stage_state_q == STAGE_TAKEN)
      && (evict_cport_stage_drop_i || mem_cport_stage_done_i);

  // Step the staging buffer
  always_comb begin
    stage_state_d = stage_state_q;
    case (stage_state_q)
      STAGE_EMPTY: begin
        if (writeback_claim) begin
          stage_state_d = STAGE_FILLING;
        end
      end
      STAGE_FILLING: begin
        if (data_accept && ((stage_mask_q | beat_bit) == '1)) begin
          stage_state_d = STAGE_FULL;
        end
      end
      STAGE_FULL: begin
        if (evict_cport_stage_taken_i) begin
          stage_state_d = STAGE_TAKEN;
        end
      end
      default: begin
        if (stage_free) begin
          stage_state_d = STAGE_EMPTY;
        end
      end
    endcase

    // Keep a taken line through an endpoint reset, because its eviction is queued and will write it
    if (endpoint_down && (stage_state_d != STAGE_TAKEN)) begin
      stage_state_d = STAGE_EMPTY;
    end
  end

  always_comb begin
    stage_mask_d = stage_mask_q;
    if (stage_state_d == STAGE_EMPTY) begin
      stage_mask_d = '0;
    end else if (data_accept) begin
      stage_mask_d = stage_mask_q | beat_bit;
    end
  end

  assign stage_en = (stage_state_d != stage_state_q) || data_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_state_q <= STAGE_EMPTY;
      stage_mask_q  <= '0;
      stage_full_q  <= 1'b0;
    end else if (stage_en) begin
      stage_state_q <= stage_state_d;
      stage_mask_q  <= stage_mask_d;
      stage_full_q  <= stage_state_d == STAGE_FULL;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned beat = 0; beat < DWORDS; beat++) begin
      if (data_accept && (req_body_q.beat == dword_t'(beat))) begin
        stage_data_q[beat] <= req_body_q.data;
      end
    end
  end

  assign cport_evict_stage_full_o = stage_full_q;
  assign cport_mem_stage_data_o   = stage_data_q[mem_cport_stage_beat_i];

  // Report protocol errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      protocol_error_q <= 1'b0;
    end else begin
      protocol_error_q <= protocol_error && !endpoint_down;
    end
  end

  assign cport_regs_protocol_error_o = protocol_error_q;

  // Register SRSP and ACK flits
  assign srsp_accept = l1d_home_srsp_valid_i && l1d_home_link_up_i && both_up_q;
  assign ack_accept = l1d_home_ack_valid_i && l1d_home_link_up_i && both_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srsp_valid_q <= 1'b0;
      ack_valid_q  <= 1'b0;
    end else begin
      srsp_valid_q <= srsp_accept;
      ack_valid_q  <= ack_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (srsp_accept) begin
      srsp_flit_q <= l1d_home_srsp_i;
    end
    if (ack_accept) begin
      ack_flit_q <= l1d_home_ack_i;
    end
  end

  assign cport_eng_srsp_valid_o = srsp_valid_q;
  assign cport_eng_srsp_o = srsp_flit_q;
  assign cport_tbl_ack_valid_o = ack_valid_q;
  assign cport_tbl_ack_o = ack_flit_q;

  // Return REQ credits, one per cycle
  // Every link session starts with the initial grant in the pending count. A line taken before an
  // endpoint reset still holds its eight data credits, which return when the line is freed.
  // A line freed in the first cycle of a session, before both link-ups are seen high, still
  // returns its credits, because the session's initial grant left them out.
  always_comb begin
    req_return = '0;
    if (both_up_q) begin
      req_return = credit_t'(tbl_cport_req_credit_i) + credit_t'(evict_cport_req_credit_i)
          + credit_t'(protocol_error);
    end
    if ((both_up_q || both_up_d) && stage_free) begin
      req_return = req_return + credit_t'(WRITEBACK_DATA_CREDITS);
    end
  end

  // Hold the credits of a new session until the table has no request left of the old one, so
  // that a reused transaction ID never meets its old entry.
  assign req_open = req_open_q || tbl_cport_quiet_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_open_q <= 1'b0;
    end else begin
      req_open_q <= both_up_d && req_open;
    end
  end

  assign req_owed = req_pending_q + req_return;
  assign req_credit_d = both_up_d && req_open && (req_owed != '0);

  always_comb begin
    if (!both_up_d) begin
      req_pending_d = credit_t'(REQ_CREDITS);
      if (stage_state_d == STAGE_TAKEN) begin
        req_pending_d = credit_t'(REQ_CREDITS - WRITEBACK_DATA_CREDITS);
      end
    end else begin
      req_pending_d = req_owed - credit_t'(req_credit_d);
    end
  end

  assign req_pending_en = !both_up_d || (req_return != '0) || req_credit_d;

  // Return SRSP and ACK credits in the cycle after their flit
  assign srsp_owed = srsp_pending_q + credit_t'(both_up_q && srsp_valid_q);
  assign srsp_credit_d = both_up_d && (srsp_owed != '0);
  assign srsp_pending_d = both_up_d ? (srsp_owed - credit_t'(srsp_credit_d))
      : credit_t'(SRSP_CREDITS);
  assign srsp_pending_en = !both_up_d || srsp_valid_q || srsp_credit_d;

  assign ack_owed = ack_pending_q + credit_t'(both_up_q && ack_valid_q);
  assign ack_credit_d = both_up_d && (ack_owed != '0);
  assign ack_pending_d = both_up_d ? (ack_owed - credit_t'(ack_credit_d)) : credit_t'(ACK_CREDITS);
  assign ack_pending_en = !both_up_d || ack_valid_q || ack_credit_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pending_q  <= credit_t'(REQ_CREDITS);
      srsp_pending_q <= credit_t'(SRSP_CREDITS);
      ack_pending_q  <= credit_t'(ACK_CREDITS);
    end else begin
      if (req_pending_en) begin
        req_pending_q <= req_pending_d;
      end
      if (srsp_pending_en) begin
        srsp_pending_q <= srsp_pending_d;
      end
      if (ack_pending_en) begin
        ack_pending_q <= ack_pending_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_credit_q  <= 1'b0;
      srsp_credit_q <= 1'b0;
      ack_credit_q  <= 1'b0;
    end else begin
      req_credit_q  <= req_credit_d;
      srsp_credit_q <= srsp_credit_d;
      ack_credit_q  <= ack_credit_d;
    end
  end

  assign home_l1d_req_credit_o  = req_credit_q;
  assign home_l1d_srsp_credit_o = srsp_credit_q;
  assign home_l1d_ack_credit_o  = ack_credit_q;

  // Count the SNP credit granted by the cache
  bb_credit_counter #(
      .WIDTH(SNP_COUNT_W)
  ) u_snp_credits (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (!l1d_home_link_up_i),
      .credit_i(l1d_home_snp_credit_i),
      .debit_i (snp_send),
      .count_o (snp_credit_count)
  );

  // Send a snoop against the credit
  assign snp_send = eng_cport_snp_valid_i && snp_ready_q && l1d_home_link_up_i;

  always_comb begin
    snp_count_next = snp_credit_count;
    if (!l1d_home_link_up_i) begin
      snp_count_next = '0;
    end else if (l1d_home_snp_credit_i && !snp_send) begin
      snp_count_next = snp_credit_count + 1'b1;
    end else if (snp_send && !l1d_home_snp_credit_i) begin
      snp_count_next = snp_credit_count - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_ready_q <= 1'b0;
      snp_valid_q <= 1'b0;
    end else begin
      snp_ready_q <= snp_count_next != '0;
      snp_valid_q <= snp_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snp_send) begin
      snp_flit_q <= eng_cport_snp_i;
    end
  end

  assign cport_eng_snp_ready_o = snp_ready_q;
  assign home_l1d_snp_valid_o = snp_valid_q;
  assign home_l1d_snp_o = snp_flit_q;

  // Count the DAT credits granted by the cache
  bb_credit_counter #(
      .WIDTH(DAT_COUNT_W)
  ) u_dat_credits (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (!l1d_home_link_up_i),
      .credit_i(l1d_home_dat_credit_i),
      .debit_i (dat_send),
      .count_o (dat_credit_count)
  );

  // Offer each DAT queue's head, or the pushed flit when the queue is empty
  assign dat_push[DAT_SRC_ENGINE] = eng_cport_dat_valid_i;
  assign dat_push[DAT_SRC_EVICT] = evict_cport_dat_valid_i;
  assign dat_push_flit[DAT_SRC_ENGINE] = eng_cport_dat_i;
  assign dat_push_flit[DAT_SRC_EVICT] = evict_cport_dat_i;

  always_comb begin
    for (int unsigned source = 0; source < DAT_SOURCES; source++) begin
      dat_empty[source] = dat_fill_q[source] == '0;
      dat_candidate[source] = !dat_empty[source] || dat_push[source];
      dat_candidate_flit[source] = dat_empty[source] ? dat_push_flit[source]
          : dat_queue_q[source][dat_head_q[source]];
    end
  end

  // Pick one flit per cycle, round robin
  assign dat_can_send = (dat_credit_count != '0) && l1d_home_link_up_i;

  always_comb begin
    dat_grant = '0;
    if (dat_can_send) begin
      if (dat_candidate[DAT_SRC_ENGINE]
          && (!dat_candidate[DAT_SRC_EVICT] || (dat_last_q == DAT_SRC_EVICT))) begin
        dat_grant[DAT_SRC_ENGINE] = 1'b1;
      end else if (dat_candidate[DAT_SRC_EVICT]) begin
        dat_grant[DAT_SRC_EVICT] = 1'b1;
      end
    end
  end

  assign dat_send = |dat_grant;
  assign dat_flit_d = dat_grant[DAT_SRC_EVICT] ? dat_candidate_flit[DAT_SRC_EVICT]
      : dat_candidate_flit[DAT_SRC_ENGINE];

  // Update the DAT queues
  always_comb begin
    for (int unsigned source = 0; source < DAT_SOURCES; source++) begin
      dat_pop[source] = dat_grant[source] && !dat_empty[source];
      dat_write[source] = dat_push[source] && !(dat_grant[source] && dat_empty[source])
          && !endpoint_down && (dat_fill_q[source] != queue_fill_t'(EGRESS_DEPTH));
      dat_head_d[source] = dat_head_q[source];
      dat_tail_d[source] = dat_tail_q[source];
      if (dat_pop[source]) begin
        dat_head_d[source] = (dat_head_q[source] == queue_ptr_t'(EGRESS_DEPTH - 1)) ? '0
            : dat_head_q[source] + 1'b1;
      end
      if (dat_write[source]) begin
        dat_tail_d[source] = (dat_tail_q[source] == queue_ptr_t'(EGRESS_DEPTH - 1)) ? '0
            : dat_tail_q[source] + 1'b1;
      end
      dat_fill_d[source] = dat_fill_q[source] + queue_fill_t'(dat_write[source])
          - queue_fill_t'(dat_pop[source]);
      if (endpoint_down) begin
        dat_head_d[source] = '0;
        dat_tail_d[source] = '0;
        dat_fill_d[source] = '0;
      end
      dat_queue_en[source] = endpoint_down || dat_pop[source] || dat_write[source];
      dat_ready_d[source]  = dat_fill_d[source] <= queue_fill_t'(EGRESS_DEPTH - 2);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_head_q  <= '0;
      dat_tail_q  <= '0;
      dat_fill_q  <= '0;
      dat_ready_q <= '0;
    end else begin
      for (int unsigned source = 0; source < DAT_SOURCES; source++) begin
        if (dat_queue_en[source]) begin
          dat_head_q[source] <= dat_head_d[source];
          dat_tail_q[source] <= dat_tail_d[source];
          dat_fill_q[source] <= dat_fill_d[source];
        end
      end
      dat_ready_q <= dat_ready_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < DAT_SOURCES; source++) begin
      if (dat_write[source]) begin
        dat_queue_q[source][dat_tail_q[source]] <= dat_push_flit[source];
      end
    end
  end

  assign cport_eng_dat_ready_o   = dat_ready_q[DAT_SRC_ENGINE];
  assign cport_evict_dat_ready_o = dat_ready_q[DAT_SRC_EVICT];

  // Register the DAT output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_valid_q <= 1'b0;
      dat_last_q  <= DAT_SRC_EVICT;
    end else begin
      dat_valid_q <= dat_send;
      if (dat_send) begin
        dat_last_q <= dat_grant[DAT_SRC_EVICT] ? DAT_SRC_EVICT : DAT_SRC_ENGINE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dat_send) begin
      dat_flit_q <= dat_flit_d;
    end
  end

  assign home_l1d_dat_valid_o = dat_valid_q;
  assign home_l1d_dat_o = dat_flit_q;

endmodule
