// Snoop controller

module bb_snoop_ctrl
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
#(
    parameter bit SNOOP_FILTER_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       fab_snp_valid_i,
    input  snp_flit_t  fab_snp_i,
    output logic       snp_fab_credit_o,
    output logic       snp_fab_srsp_valid_o,
    output srsp_flit_t snp_fab_srsp_o,
    input  logic       fab_snp_srsp_ready_i,
    input  logic       fab_snp_srsp_credits_ok_i,

    output logic          snp_lsu_op_valid_o,
    output logic          snp_lsu_op_soon_o,
    output snoop_op_t     snp_lsu_op_o,
    input  logic          lsu_snp_op_ready_i,
    input  logic          lsu_snp_result_valid_s1_i,
    input  snoop_result_t lsu_snp_result_s1_i,
    input  logic          lsu_snp_dtag_wr_valid_i,
    input  dtag_wr_t      lsu_snp_dtag_wr_i,

    output set_t                   snp_arr_state_set_o,
    input  moesi_e      [WAYS-1:0] arr_snp_state_i,
    input  logic                   arr_snp_beat_valid_i,
    input  burst_beat_t            arr_snp_beat_i,

    output line_addr_t snp_vb_lookup_line_o,
    input  vb_lookup_t vb_snp_lookup_i,
    output logic       snp_vb_lock_valid_o,
    output vb_id_t     snp_vb_lock_id_o,
    output dword_t     snp_vb_rd_beat_o,
    input  data_t      vb_snp_rd_data_i,

    input  logic    pwr_snp_detached_i,
    output logic    snp_pwr_idle_o,
    output events_t snp_pwr_events_o,
    output errors_t snp_pwr_errors_o
);

  localparam int unsigned DTAG_DEPTH = 256;
  localparam int unsigned DTAG_WIDTH = 32;
  localparam int unsigned DTAG_ADDR_W = $clog2(DTAG_DEPTH);
  localparam dword_t LAST_BEAT = dword_t'(DWORDS - 1);

  typedef enum logic [3:0] {
    SNP_IDLE   = 4'd0,
    SNP_READ   = 4'd1,
    SNP_LOOKUP = 4'd2,
    SNP_WAIT   = 4'd3,
    SNP_OP     = 4'd4,
    SNP_RESULT = 4'd5,
    SNP_BANK   = 4'd6,
    SNP_VB     = 4'd7,
    SNP_ANSWER = 4'd8
  } snp_state_e;

  typedef enum logic [2:0] {
    LOOKUP_MISS     = 3'd0,
    LOOKUP_ARRAY    = 3'd1,
    LOOKUP_VB_DATA  = 3'd2,
    LOOKUP_VB_CLEAN = 3'd3,
    LOOKUP_VICTIM   = 3'd4
  } lookup_e;

  snp_state_e            state_q;
  snp_state_e            state_d;
  line_addr_t            line_q;
  logic                  line_en;
  snoop_op_t             op_q;
  snoop_op_t             op_d;
  logic                  op_en;
  logic                  wait_vb_q;
  logic                  wait_vb_d;
  srsp_msg_e             rsp_msg_q;
  srsp_msg_e             rsp_msg_d;
  logic                  rsp_msg_en;
  vb_id_t                lock_id_q;
  vb_id_t                lock_id_d;
  logic                  lock_id_en;
  dword_t                beat_q;
  dword_t                beat_d;
  logic                  beat_en;
  events_t               events_q;
  events_t               events_d;
  errors_t               errors_q;
  errors_t               errors_d;

  logic                  snp_arrive;
  logic                  srsp_fire;
  logic                  srsp_done;
  logic                  credits_ok;
  logic                  result_data;
  logic                  vb_recheck_ok;
  logic                  vb_hold;
  logic                  lock_held;
  logic                  dtag_rd_en;
  logic       [WAYS-1:0] dtag_hit;
  tag_t       [WAYS-1:0] dtag_rd_tag;
  lookup_e               lookup_kind;
  way_t                  hit_way;

  assign snp_arrive = fab_snp_valid_i && (state_q == SNP_IDLE);
  assign credits_ok = fab_snp_srsp_credits_ok_i;
  assign srsp_fire = snp_fab_srsp_valid_o && fab_snp_srsp_ready_i;
  assign srsp_done = srsp_fire && snp_fab_srsp_o.last;
  assign result_data = (lsu_snp_result_s1_i.msg == SRSP_INVALID_DATA)
                    || (lsu_snp_result_s1_i.msg == SRSP_OWNED_DATA);

  // Read the dup tags unless an install writes them this cycle
  assign dtag_rd_en = SNOOP_FILTER_EN
                   && !lsu_snp_dtag_wr_valid_i
                   && ((snp_arrive && !pwr_snp_detached_i) || (state_q == SNP_READ));

  if (SNOOP_FILTER_EN) begin : g_dtag
    logic [DTAG_ADDR_W-1:0] dtag_addr;
    logic [ DTAG_WIDTH-1:0] dtag_wdata;

    assign dtag_addr = lsu_snp_dtag_wr_valid_i
                     ? DTAG_ADDR_W'(lsu_snp_dtag_wr_i.set)
                     : DTAG_ADDR_W'((state_q == SNP_READ) ? line_set(
        line_q
    ) : line_set(
        fab_snp_i.line
    ));
    assign dtag_wdata = DTAG_WIDTH'(lsu_snp_dtag_wr_i.tag);

    for (genvar way = 0; way < WAYS; way++) begin : g_way
      logic                  dtag_wr_en;
      logic [DTAG_WIDTH-1:0] dtag_rdata;

      assign dtag_wr_en = lsu_snp_dtag_wr_valid_i && (lsu_snp_dtag_wr_i.way == way_t'(way));

      bb_sram_sp #(
          .DEPTH(DTAG_DEPTH),
          .WIDTH(DTAG_WIDTH)
      ) u_dtag (
          .clk_i  (clk_i),
          .req_i  (dtag_wr_en || dtag_rd_en),
          .we_i   (dtag_wr_en),
          .addr_i (dtag_addr),
          .wdata_i(dtag_wdata),
          .wmask_i({DTAG_WIDTH{1'b1}}),
          .rdata_o(dtag_rdata)
      );

      assign dtag_rd_tag[way] = dtag_rdata[TAG_W-1:0];

      // Unused upper macro bits
      wire unused_dtag_bits;
      assign unused_dtag_bits = ^dtag_rdata[DTAG_WIDTH-1:TAG_W];
    end
  end else begin : g_no_dtag
    assign dtag_rd_tag = '0;

    // Dup tag ports have no macro in this build
    wire unused_dtag_port;
    assign unused_dtag_port = ^{lsu_snp_dtag_wr_i, dtag_rd_en};
  end

  // Compare the dup tags with the snoop line
  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      dtag_hit[way] = (dtag_rd_tag[way] == line_tag(line_q)) && state_valid(arr_snp_state_i[way]);
    end
  end

  always_comb begin
    hit_way = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (dtag_hit[way]) begin
        hit_way = way_t'(way);
      end
    end
  end

  // Classify the lookup
  always_comb begin
    if (|dtag_hit) begin
      lookup_kind = LOOKUP_ARRAY;
    end else if (vb_snp_lookup_i.hit && !vb_snp_lookup_i.data_ready) begin
      lookup_kind = LOOKUP_VICTIM;
    end else if (vb_snp_lookup_i.hit && vb_snp_lookup_i.dirty) begin
      lookup_kind = LOOKUP_VB_DATA;
    end else if (vb_snp_lookup_i.hit) begin
      lookup_kind = LOOKUP_VB_CLEAN;
    end else begin
      lookup_kind = LOOKUP_MISS;
    end
  end

  // Keep streaming only while the entry still holds the line
  assign vb_recheck_ok = vb_snp_lookup_i.hit
                      && vb_snp_lookup_i.dirty
                      && vb_snp_lookup_i.data_ready
                      && (vb_snp_lookup_i.id == lock_id_q);

  // Drive the response flit
  always_comb begin
    snp_fab_srsp_valid_o = 1'b0;
    snp_fab_srsp_o.msg   = rsp_msg_q;
    snp_fab_srsp_o.line  = line_q;
    snp_fab_srsp_o.beat  = '0;
    snp_fab_srsp_o.last  = 1'b1;
    snp_fab_srsp_o.data  = '0;

    unique case (state_q)
      SNP_LOOKUP: begin
        if ((lookup_kind == LOOKUP_MISS) || (lookup_kind == LOOKUP_VB_CLEAN)) begin
          snp_fab_srsp_valid_o = 1'b1;
          snp_fab_srsp_o.msg   = SRSP_INVALID;
        end
      end
      SNP_RESULT: begin
        if (lsu_snp_result_valid_s1_i && !result_data) begin
          snp_fab_srsp_valid_o = 1'b1;
          snp_fab_srsp_o.msg   = lsu_snp_result_s1_i.msg;
        end
      end
      SNP_BANK: begin
        snp_fab_srsp_valid_o = arr_snp_beat_valid_i;
        snp_fab_srsp_o.beat  = arr_snp_beat_i.beat;
        snp_fab_srsp_o.last  = arr_snp_beat_i.beat == LAST_BEAT;
        snp_fab_srsp_o.data  = arr_snp_beat_i.data;
      end
      SNP_VB: begin
        snp_fab_srsp_valid_o = 1'b1;
        if ((beat_q == '0) && !vb_recheck_ok) begin
          snp_fab_srsp_o.msg = SRSP_INVALID;
        end else begin
          snp_fab_srsp_o.beat = beat_q;
          snp_fab_srsp_o.last = beat_q == LAST_BEAT;
          snp_fab_srsp_o.data = vb_snp_rd_data_i;
        end
      end
      SNP_ANSWER: begin
        snp_fab_srsp_valid_o = 1'b1;
      end
      SNP_IDLE, SNP_READ, SNP_WAIT, SNP_OP: begin
      end
    endcase
  end

  // Return the SNP credit with the last flit
  assign snp_fab_credit_o = srsp_done;

  // Sequence one snoop
  always_comb begin
    state_d    = state_q;
    op_d       = op_q;
    op_en      = 1'b0;
    wait_vb_d  = wait_vb_q;
    rsp_msg_d  = rsp_msg_q;
    rsp_msg_en = 1'b0;
    lock_id_d  = lock_id_q;
    lock_id_en = 1'b0;
    beat_d     = beat_q;
    beat_en    = 1'b0;
    events_d   = '0;
    errors_d   = '0;

    unique case (state_q)
      SNP_IDLE: begin
        if (fab_snp_valid_i) begin
          events_d.snoop = 1'b1;
          op_en          = 1'b1;
          op_d           = '0;
          op_d.msg       = fab_snp_i.msg;
          op_d.line      = fab_snp_i.line;
          if (pwr_snp_detached_i) begin
            errors_d.snoop_detached = 1'b1;
            rsp_msg_d  = SRSP_INVALID;
            rsp_msg_en = 1'b1;
            state_d    = SNP_ANSWER;
          end else if (SNOOP_FILTER_EN) begin
            state_d = lsu_snp_dtag_wr_valid_i ? SNP_READ : SNP_LOOKUP;
          end else begin
            wait_vb_d = 1'b0;
            state_d   = credits_ok ? SNP_OP : SNP_WAIT;
          end
        end
      end

      SNP_READ: begin
        if (!lsu_snp_dtag_wr_valid_i) begin
          state_d = SNP_LOOKUP;
        end
      end

      SNP_LOOKUP: begin
        op_en     = 1'b1;
        wait_vb_d = 1'b0;
        unique case (lookup_kind)
          LOOKUP_ARRAY: begin
            op_d.way       = hit_way;
            op_d.way_known = 1'b1;
            state_d        = credits_ok ? SNP_OP : SNP_WAIT;
          end
          LOOKUP_VICTIM: begin
            op_d.way       = vb_snp_lookup_i.way;
            op_d.way_known = 1'b1;
            op_d.victim    = 1'b1;
            op_d.vb_id     = vb_snp_lookup_i.id;
            state_d        = credits_ok ? SNP_OP : SNP_WAIT;
          end
          LOOKUP_VB_DATA: begin
            wait_vb_d  = 1'b1;
            rsp_msg_d  = SRSP_INVALID_DATA;
            rsp_msg_en = 1'b1;
            lock_id_d  = vb_snp_lookup_i.id;
            lock_id_en = 1'b1;
            beat_d     = '0;
            beat_en    = 1'b1;
            state_d    = credits_ok ? SNP_VB : SNP_WAIT;
          end
          LOOKUP_MISS, LOOKUP_VB_CLEAN: begin
            events_d.snoop_filtered = lookup_kind == LOOKUP_MISS;
            rsp_msg_d  = SRSP_INVALID;
            rsp_msg_en = 1'b1;
            state_d    = srsp_done ? SNP_IDLE : SNP_ANSWER;
          end
        endcase
      end

      // Look the dup tags up again after the wait, because the line may have left its way
      SNP_WAIT: begin
        if (credits_ok) begin
          state_d = wait_vb_q ? SNP_VB : (SNOOP_FILTER_EN ? SNP_READ : SNP_OP);
        end
      end

      SNP_OP: begin
        if (lsu_snp_op_ready_i) begin
          state_d = SNP_RESULT;
        end
      end

      SNP_RESULT: begin
        if (lsu_snp_result_valid_s1_i) begin
          rsp_msg_d  = lsu_snp_result_s1_i.msg;
          rsp_msg_en = 1'b1;
          lock_id_d  = lsu_snp_result_s1_i.vb_id;
          lock_id_en = 1'b1;
          beat_d     = '0;
          beat_en    = 1'b1;
          if (!result_data) begin
            state_d = srsp_done ? SNP_IDLE : SNP_ANSWER;
          end else if (lsu_snp_result_s1_i.data_src == SNOOP_DATA_VB) begin
            state_d = SNP_VB;
          end else begin
            events_d.snoop_data = 1'b1;
            state_d             = SNP_BANK;
          end
        end
      end

      SNP_BANK: begin
        if (srsp_done) begin
          state_d = SNP_IDLE;
        end
      end

      SNP_VB: begin
        if (srsp_fire) begin
          beat_d = beat_q + 1'b1;
          beat_en = 1'b1;
          events_d.snoop_data = (beat_q == '0) && vb_recheck_ok;
        end
        if (srsp_done) begin
          state_d = SNP_IDLE;
        end
      end

      SNP_ANSWER: begin
        if (srsp_done) begin
          state_d = SNP_IDLE;
        end
      end
    endcase
  end

  assign line_en = snp_arrive;

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SNP_IDLE;
      wait_vb_q <= 1'b0;
      events_q  <= '0;
      errors_q  <= '0;
    end else begin
      state_q   <= state_d;
      wait_vb_q <= wait_vb_d;
      events_q  <= events_d;
      errors_q  <= errors_d;
    end
  end

  // Snoop fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q    <= '0;
      op_q      <= '0;
      rsp_msg_q <= SRSP_INVALID;
      lock_id_q <= '0;
      beat_q    <= '0;
    end else begin
      if (line_en) begin
        line_q <= fab_snp_i.line;
      end
      if (op_en) begin
        op_q <= op_d;
      end
      if (rsp_msg_en) begin
        rsp_msg_q <= rsp_msg_d;
      end
      if (lock_id_en) begin
        lock_id_q <= lock_id_d;
      end
      if (beat_en) begin
        beat_q <= beat_d;
      end
    end
  end

  // Pipeline op
  assign snp_lsu_op_valid_o = state_q == SNP_OP;

  // Warn the pipeline from the arrival cycle on, so that the core port and S0 are closed before
  // the op is valid and no write accepted after the arrival can hold the op back
  assign snp_lsu_op_soon_o = (snp_arrive && !pwr_snp_detached_i) || (state_q == SNP_READ) ||
      ((state_d == SNP_OP) && (state_q != SNP_OP));
  assign snp_lsu_op_o = op_q;

  // Lookup ports
  assign snp_arr_state_set_o = line_set(line_q);
  assign snp_vb_lookup_line_o = line_q;

  // Victim entry read
  // Lock a dirty entry with its data from the lookup on, and while a snoop op for its line is in
  // flight, so that an EvictAck in the cycle the answer is chosen cannot free it under the snoop.
  // The entry is not locked while the snoop waits for SRSP credits, so that an EvictAck in the
  // wait frees it and the snoop answers as for a line that has left the cache.
  assign vb_hold = vb_snp_lookup_i.hit && vb_snp_lookup_i.dirty && vb_snp_lookup_i.data_ready;
  assign lock_held = (state_q == SNP_VB) && ((beat_q != '0) || vb_recheck_ok);
  assign snp_vb_lock_valid_o = lock_held || (vb_hold && ((state_q == SNP_LOOKUP) ||
      (state_q == SNP_OP) || (state_q == SNP_RESULT)));
  assign snp_vb_lock_id_o = lock_held ? lock_id_q : vb_snp_lookup_i.id;
  assign snp_vb_rd_beat_o = beat_q;

  // Status, events and errors
  assign snp_pwr_idle_o = state_q == SNP_IDLE;
  assign snp_pwr_events_o = events_q;
  assign snp_pwr_errors_o = errors_q;

endmodule
