// Load/store pipeline S2, AMO stage, write register and response register

module bb_lsu_s2
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
  import bb_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic pwr_lsu_cg_override_i,

    // S1 results
    input logic     s1_valid_i,
    // Only the access and the prediction are used here.
    // verilator lint_off UNUSEDSIGNAL
    input pipe_op_t s1_op_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     s1_snoop_i,
    input s2_ctl_t  s1_ctl_i,
    input logic     s1_rsp_i,
    input rsp_src_e s1_rsp_src_i,
    input logic     s1_rsp_one_i,
    input logic     s1_rsp_err_i,
    input logic     s1_wr_i,
    input way_t     s1_hit_way_i,
    input data_t    sb_check_data_i,

    // Snoop op waiting for S0
    input logic       snp_valid_i,
    input line_addr_t snp_line_i,

    // Arrays
    input  data_t      arr_lsu_bank_rdata_i,
    input  logic       arr_lsu_bank_wr_ready_i,
    output logic       lsu_arr_bank_wr_valid_o,
    output bank_wr_t   lsu_arr_bank_wr_o,
    output line_addr_t wr_line_o,

    // MSHR answers
    input logic      mshr_lsu_rsp_valid_i,
    input core_rsp_t mshr_lsu_rsp_i,

    // Core response
    output logic      lsu_core_rsp_valid_o,
    output core_rsp_t lsu_core_rsp_o,

    // Stage state
    output s2_ctl_t    s2_ctl_o,
    output line_addr_t s2_line_o,
    output core_op_e   s2_op_o,
    output logic       s2_rsp_o,
    output logic       s3_valid_o,
    output logic       s3_rsp_o,
    output logic       s3_clk_en_o,
    output logic       wr_valid_next_o,
    output logic       rsp_pipe_o,

    // Cancelled AMO back to the replay queue
    output logic    rq_cancel_push_o,
    output access_t rq_cancel_access_o
);

  access_t    s1_access;
  bank_row_t  s1_row;
  strb_t      s1_byp_strb;
  data_t      s1_rsp_data;
  strb_t      s2_byp_strb_d;

  s2_ctl_t    s2_ctl_q;
  access_t    s2_access_q;
  data_t      s2_sb_data_q;
  data_t      s2_byp_data_q;
  strb_t      s2_byp_strb_q;
  data_t      s2_bank_data;
  logic       s2_rsp;
  logic       s2_cancel;

  logic       s3_valid_q;
  access_t    s3_access_q;
  data_t      s3_old_q;
  way_t       s3_way_q;
  data_t      s3_new;
  logic       s3_cancel;
  logic       s3_rsp;
  logic       s3_clk_en;
  logic       s3_clk;

  logic       wr_valid_q;
  logic       wr_valid_d;
  bank_wr_t   wr_q;
  line_addr_t wr_line_q;
  logic       wr_fire;
  logic       wr_load;
  bank_wr_t   wr_d;

  logic       rsp_pipe;
  logic       rsp_valid_q;
  core_rsp_t  rsp_q;
  core_rsp_t  rsp_d;

  function automatic bank_row_t addr_row(paddr_t addr);
    return {addr_set(addr), addr_dword(addr)};
  endfunction

  assign s1_access = s1_op_i.access;
  assign s1_row = addr_row(s1_access.addr);

  // S1 response data

  // Forward the write register into a predicted read that missed its store
  assign s1_byp_strb = (wr_valid_q && (wr_q.way == s1_op_i.pred_way) && (wr_q.row == s1_row)) ?
      wr_q.strb : '0;

  always_comb begin
    s1_rsp_data = sb_check_data_i;
    unique case (s1_rsp_src_i)
      RSP_BANK: s1_rsp_data = merge_bytes(arr_lsu_bank_rdata_i, wr_q.data, s1_byp_strb);
      RSP_SB: s1_rsp_data = sb_check_data_i;
      RSP_CONST: s1_rsp_data = {{(DATA_W - 1) {1'b0}}, s1_rsp_one_i};
    endcase
  end

  // Capture the write register for a phased read issued now
  assign s2_byp_strb_d = (wr_valid_q && (wr_q.way == s1_hit_way_i) && (wr_q.row == s1_row)) ?
      wr_q.strb : '0;

  // S1 to S2

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_ctl_q <= '0;
    end else begin
      s2_ctl_q <= s1_valid_i ? s1_ctl_i : '0;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (s1_valid_i) begin
      s2_access_q   <= s1_access;
      s2_sb_data_q  <= sb_check_data_i;
      s2_byp_data_q <= wr_q.data;
      s2_byp_strb_q <= s2_byp_strb_d;
    end
  end

  assign s2_ctl_o = s2_ctl_q;
  assign s2_line_o = addr_line(s2_access_q.addr);
  assign s2_op_o = s2_access_q.op;

  // S2 data and cancel

  assign s2_bank_data = merge_bytes(arr_lsu_bank_rdata_i, s2_byp_data_q, s2_byp_strb_q);
  assign s2_rsp = s2_ctl_q.rsp;
  assign s2_rsp_o = s2_rsp;

  // A snoop op in S1 on the line of an AMO between its read and its write cancels the AMO
  assign s2_cancel = s2_ctl_q.amo && s1_snoop_i && (addr_line(
      s1_access.addr
  ) == addr_line(
      s2_access_q.addr
  ));
  // The AMO stage is also cancelled by a snoop op that waits for S0, so that the snoop never
  // waits for the AMO's write
  assign s3_cancel = s3_valid_q && ((s1_snoop_i && (addr_line(
      s1_access.addr
  ) == addr_line(
      s3_access_q.addr
  ))) || (snp_valid_i && (snp_line_i == addr_line(
      s3_access_q.addr
  ))));

  // S3, the AMO ALU stage

  // Clock the stage while an AMO enters or leaves it
  assign s3_clk_en = s2_ctl_q.amo || s3_valid_q || pwr_lsu_cg_override_i || !rst_ni;
  assign s3_clk_en_o = s3_clk_en;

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
  assign s3_valid_o = s3_valid_q;
  assign s3_rsp_o = s3_rsp;

  // Send a cancelled AMO back through the replay queue
  assign rq_cancel_push_o = s2_cancel || s3_cancel;
  assign rq_cancel_access_o = s3_cancel ? s3_access_q : s2_access_q;

  // Write register

  // The bank grant only clears the valid flop, so it reaches no other unit in its cycle
  assign wr_fire = wr_valid_q && arr_lsu_bank_wr_ready_i;
  assign wr_load = s1_wr_i || s3_rsp;

  always_comb begin
    if (s3_rsp) begin
      wr_d = '{
          way: s3_way_q,
          row: addr_row(s3_access_q.addr),
          data: s3_new,
          strb: s3_access_q.strb
      };
    end else begin
      wr_d = '{way: s1_hit_way_i, row: s1_row, data: s1_access.data, strb: s1_access.strb};
    end
  end

  assign wr_valid_d = wr_load || (wr_valid_q && !wr_fire);
  assign wr_valid_next_o = wr_valid_d;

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
      wr_q    <= wr_d;
      wr_line_q <= s3_rsp ? addr_line(s3_access_q.addr) : addr_line(s1_access.addr);
    end
  end

  assign lsu_arr_bank_wr_valid_o = wr_valid_q;
  assign lsu_arr_bank_wr_o       = wr_q;
  assign wr_line_o               = wr_line_q;

  // Response register

  assign rsp_pipe                = s3_rsp || s2_rsp || s1_rsp_i;
  assign rsp_pipe_o              = rsp_pipe;

  always_comb begin
    if (s3_rsp) begin
      rsp_d = '{id: s3_access_q.id, data: s3_old_q, err: 1'b0};
    end else if (s2_rsp) begin
      rsp_d = '{
          id: s2_access_q.id,
          data: s2_ctl_q.rsp_sb ? s2_sb_data_q : s2_bank_data,
          err: 1'b0
      };
    end else if (s1_rsp_i) begin
      rsp_d = '{id: s1_access.id, data: s1_rsp_err_i ? '0 : s1_rsp_data, err: s1_rsp_err_i};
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

endmodule
