// Home I/O port

module bb_home_io_port
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Link state
    input  logic io_home_link_up_i,
    output logic home_io_link_up_o,

    // IOREQ from the I/O agent
    input  logic         io_home_req_valid_i,
    // The staging buffer tracks beats by mask, so the last flag is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  io_req_flit_t io_home_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         home_io_req_credit_o,

    // IORSP to the I/O agent
    output logic         home_io_rsp_valid_o,
    output io_rsp_flit_t home_io_rsp_o,
    input  logic         io_home_rsp_credit_i,

    // Endpoint state
    input  logic dir_io_init_done_i,
    input  logic tbl_io_quiet_i,
    output logic io_reset_o,
    output logic io_regs_protocol_error_o,

    // Request table
    output logic     io_tbl_req_valid_o,
    output req_hdr_t io_tbl_req_o,
    input  logic     tbl_io_req_credit_i,

    // WriteUnique staging
    output logic               io_stage_valid_o,
    output data_t [DWORDS-1:0] io_eng_stage_data_o,
    output strb_t [DWORDS-1:0] io_eng_stage_strb_o,
    input  logic               eng_io_stage_free_i,

    // Responses from the transaction engine
    input  logic         eng_io_rsp_valid_i,
    input  io_rsp_flit_t eng_io_rsp_i,
    output logic         io_eng_rsp_ready_o
);

  localparam int unsigned QUEUE_PTR_W = $clog2(EGRESS_DEPTH);
  localparam int unsigned QUEUE_FILL_W = $clog2(EGRESS_DEPTH + 1);

  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [QUEUE_PTR_W-1:0] queue_ptr_t;
  typedef logic [QUEUE_FILL_W-1:0] queue_fill_t;
  typedef logic [DWORDS-1:0] beat_mask_t;

  // Fields of an IOREQ flit kept past the input register
  typedef struct packed {
    io_txn_t txn;
    paddr_t  addr;
    dword_t  beat;
    data_t   data;
    strb_t   strb;
  } io_req_body_t;

  typedef enum logic [1:0] {
    STAGE_EMPTY   = 2'd0,
    STAGE_FILLING = 2'd1,
    STAGE_FULL    = 2'd2
  } stage_state_e;

  logic                            home_link_q;
  logic                            endpoint_reset_q;
  logic                            both_up_q;
  logic                            both_up_d;
  logic                            endpoint_down;

  logic                            req_accept;
  logic                            req_header;
  logic                            write_header;
  logic                            write_claim;
  logic                            table_valid_q;
  logic                            data_valid_q;
  logic                            header_error_q;
  io_req_body_t                    req_body_q;
  req_kind_e                       req_kind_q;

  stage_state_e                    stage_state_q;
  stage_state_e                    stage_state_d;
  beat_mask_t                      stage_mask_q;
  beat_mask_t                      stage_mask_d;
  beat_mask_t                      beat_bit;
  logic                            stage_en;
  logic                            stage_full_q;
  data_t        [      DWORDS-1:0] stage_data_q;
  strb_t        [      DWORDS-1:0] stage_strb_q;
  logic                            data_accept;
  logic                            data_error;
  logic                            stage_free;
  logic                            protocol_error;
  logic                            protocol_error_q;

  credit_t                         req_return;
  credit_t                         req_owed;
  credit_t                         req_pending_q;
  credit_t                         req_pending_d;
  logic                            req_pending_en;
  logic                            req_credit_d;
  logic                            req_credit_q;
  logic                            req_open;
  logic                            req_open_q;

  credit_t                         rsp_credit_count;
  logic                            rsp_push;
  io_rsp_flit_t [EGRESS_DEPTH-1:0] rsp_queue_q;
  queue_ptr_t                      rsp_head_q;
  queue_ptr_t                      rsp_head_d;
  queue_ptr_t                      rsp_tail_q;
  queue_ptr_t                      rsp_tail_d;
  queue_fill_t                     rsp_fill_q;
  queue_fill_t                     rsp_fill_d;
  logic                            rsp_queue_en;
  logic                            rsp_empty;
  logic                            rsp_pop;
  logic                            rsp_write;
  logic                            rsp_ready_q;
  logic                            rsp_send;
  io_rsp_flit_t                    rsp_flit_d;
  logic                            rsp_valid_q;
  io_rsp_flit_t                    rsp_flit_q;

  // Raise the home link once the directory is clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_link_q <= 1'b0;
    end else if (dir_io_init_done_i) begin
      home_link_q <= 1'b1;
    end
  end

  // Follow the I/O agent's link level
  assign both_up_d = (home_link_q || dir_io_init_done_i) && io_home_link_up_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      endpoint_reset_q <= 1'b1;
      both_up_q        <= 1'b0;
    end else begin
      endpoint_reset_q <= !io_home_link_up_i;
      both_up_q        <= both_up_d;
    end
  end

  // The endpoint state is cleared from the cycle in which the agent's link falls, so that nothing
  // of the old session is left when io_reset_o rises.
  assign endpoint_down = endpoint_reset_q || !io_home_link_up_i;

  assign home_io_link_up_o = home_link_q;
  assign io_reset_o = endpoint_reset_q;

  // A WriteUnique header claims the empty staging buffer on arrival
  assign req_accept = io_home_req_valid_i && io_home_link_up_i && both_up_q;
  assign req_header = req_accept && !io_home_req_i.data_flit;
  assign write_header = req_header && (io_home_req_i.msg == IOREQ_WRITE_UNIQUE);
  assign write_claim = write_header && (stage_state_q == STAGE_EMPTY);

  // Register the flit with its route
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_q  <= 1'b0;
      data_valid_q   <= 1'b0;
      header_error_q <= 1'b0;
    end else begin
      table_valid_q  <= req_header && (!write_header || write_claim);
      data_valid_q   <= req_accept && io_home_req_i.data_flit;
      header_error_q <= write_header && !write_claim;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_accept) begin
      req_body_q.txn <= io_home_req_i.txn;
      req_body_q.addr <= io_home_req_i.addr;
      req_body_q.beat <= io_home_req_i.beat;
      req_body_q.data <= io_home_req_i.data;
      req_body_q.strb <= io_home_req_i.strb;
      req_kind_q <= (io_home_req_i.msg == IOREQ_WRITE_UNIQUE) ? KIND_WRITE_UNIQUE : KIND_READ_ONCE;
    end
  end

  always_comb begin
    io_tbl_req_o.kind   = req_kind_q;
    io_tbl_req_o.txn    = req_body_q.txn;
    io_tbl_req_o.addr   = req_body_q.addr;
    io_tbl_req_o.amo_fn = AMO_SWAP;
    io_tbl_req_o.strb   = req_body_q.strb;
    io_tbl_req_o.data   = req_body_q.data;
  end

  assign io_tbl_req_valid_o = table_valid_q;

  // Check the data flit against the staging buffer
  assign beat_bit = beat_mask_t'(1) << req_body_q.beat;
  assign data_accept = data_valid_q && (stage_state_q == STAGE_FILLING)
      && !stage_mask_q[req_body_q.beat];
  assign data_error = data_valid_q && !data_accept;
  assign protocol_error = header_error_q || data_error;

  assign stage_free = (stage_state_q == STAGE_FULL) && eng_io_stage_free_i;

  // Step the staging buffer
  always_comb begin
    stage_state_d = stage_state_q;
    case (stage_state_q)
      STAGE_EMPTY: begin
        if (write_claim) begin
          stage_state_d = STAGE_FILLING;
        end
      end
      STAGE_FILLING: begin
        if (data_accept && ((stage_mask_q | beat_bit) == '1)) begin
          stage_state_d = STAGE_FULL;
        end
      end
      default: begin
        if (stage_free) begin
          stage_state_d = STAGE_EMPTY;
        end
      end
    endcase

    // Drop the line on an endpoint reset
    // The data flops keep their contents, so an engine copy already under way still reads the line.
    if (endpoint_down) begin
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
        stage_strb_q[beat] <= req_body_q.strb;
      end
    end
  end

  assign io_stage_valid_o = stage_full_q;
  assign io_eng_stage_data_o = stage_data_q;
  assign io_eng_stage_strb_o = stage_strb_q;

  // Report protocol errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      protocol_error_q <= 1'b0;
    end else begin
      protocol_error_q <= protocol_error && !endpoint_down;
    end
  end

  assign io_regs_protocol_error_o = protocol_error_q;

  // Return IOREQ credits, one per cycle
  always_comb begin
    req_return = '0;
    if (both_up_q) begin
      req_return = credit_t'(tbl_io_req_credit_i) + credit_t'(protocol_error)
          + (stage_free ? credit_t'(WRITEBACK_DATA_CREDITS) : '0);
    end
  end

  // Hold the credits of a new session until the table has no request left of the old one
  assign req_open = req_open_q || tbl_io_quiet_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_open_q <= 1'b0;
    end else begin
      req_open_q <= both_up_d && req_open;
    end
  end

  assign req_owed = req_pending_q + req_return;
  assign req_credit_d = both_up_d && req_open && (req_owed != '0);
  assign req_pending_d = both_up_d ? (req_owed - credit_t'(req_credit_d))
      : credit_t'(IOREQ_CREDITS);
  assign req_pending_en = !both_up_d || (req_return != '0) || req_credit_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pending_q <= credit_t'(IOREQ_CREDITS);
      req_credit_q  <= 1'b0;
    end else begin
      if (req_pending_en) begin
        req_pending_q <= req_pending_d;
      end
      req_credit_q <= req_credit_d;
    end
  end

  assign home_io_req_credit_o = req_credit_q;

  // Count the IORSP credits granted by the I/O agent
  bb_credit_counter #(
      .WIDTH(CREDIT_W)
  ) u_rsp_credits (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (!io_home_link_up_i),
      .credit_i(io_home_rsp_credit_i),
      .debit_i (rsp_send),
      .count_o (rsp_credit_count)
  );

  // Send the queue head, or the pushed flit when the queue is empty
  assign rsp_push   = eng_io_rsp_valid_i;
  assign rsp_empty  = rsp_fill_q == '0;
  assign rsp_send   = (rsp_push || !rsp_empty) && (rsp_credit_count != '0) && io_home_link_up_i;
  assign rsp_flit_d = rsp_empty ? eng_io_rsp_i : rsp_queue_q[rsp_head_q];

  // Update the IORSP queue
  always_comb begin
    rsp_pop = rsp_send && !rsp_empty;
    rsp_write = rsp_push && !(rsp_send && rsp_empty) && !endpoint_down
        && (rsp_fill_q != queue_fill_t'(EGRESS_DEPTH));
    rsp_head_d = rsp_head_q;
    rsp_tail_d = rsp_tail_q;
    if (rsp_pop) begin
      rsp_head_d = (rsp_head_q == queue_ptr_t'(EGRESS_DEPTH - 1)) ? '0 : rsp_head_q + 1'b1;
    end
    if (rsp_write) begin
      rsp_tail_d = (rsp_tail_q == queue_ptr_t'(EGRESS_DEPTH - 1)) ? '0 : rsp_tail_q + 1'b1;
    end
    rsp_fill_d = rsp_fill_q + queue_fill_t'(rsp_write) - queue_fill_t'(rsp_pop);
    if (endpoint_down) begin
      rsp_head_d = '0;
      rsp_tail_d = '0;
      rsp_fill_d = '0;
    end
    rsp_queue_en = endpoint_down || rsp_pop || rsp_write;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_head_q  <= '0;
      rsp_tail_q  <= '0;
      rsp_fill_q  <= '0;
      rsp_ready_q <= 1'b0;
    end else begin
      if (rsp_queue_en) begin
        rsp_head_q <= rsp_head_d;
        rsp_tail_q <= rsp_tail_d;
        rsp_fill_q <= rsp_fill_d;
      end
      rsp_ready_q <= rsp_fill_d <= queue_fill_t'(EGRESS_DEPTH - 2);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_write) begin
      rsp_queue_q[rsp_tail_q] <= eng_io_rsp_i;
    end
  end

  assign io_eng_rsp_ready_o = rsp_ready_q;

  // Register the IORSP output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_send) begin
      rsp_flit_q <= rsp_flit_d;
    end
  end

  assign home_io_rsp_valid_o = rsp_valid_q;
  assign home_io_rsp_o = rsp_flit_q;

endmodule
