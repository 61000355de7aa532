// Snoop controller checker

module bb_snoop_ctrl_checker
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
#(
    parameter bit SNOOP_FILTER_EN = 1'b1
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          fab_snp_valid_i,
    input logic          snp_fab_credit_o,
    input logic          snp_fab_srsp_valid_o,
    input srsp_flit_t    snp_fab_srsp_o,
    input logic          fab_snp_srsp_ready_i,
    input logic          fab_snp_srsp_credits_ok_i,
    input logic          snp_lsu_op_valid_o,
    input snoop_op_t     snp_lsu_op_o,
    input logic          lsu_snp_op_ready_i,
    input logic          lsu_snp_result_valid_s1_i,
    input snoop_result_t lsu_snp_result_s1_i,
    input logic          lsu_snp_dtag_wr_valid_i,
    input logic          arr_snp_beat_valid_i,
    input logic          snp_vb_lock_valid_o,
    input vb_id_t        snp_vb_lock_id_o,
    input logic          pwr_snp_detached_i,
    input logic          snp_pwr_idle_o,
    input logic          dtag_rd_en,
    input logic          in_read,
    input logic          in_lookup,
    input logic          in_bank,
    input logic          lookup_miss
);

  default clocking @(posedge clk_i);
  endclocking

  logic active_q;

  // Check from the first cycle after reset; the reset itself is only used asynchronously
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  default disable iff (!rst_ni || !active_q);

  logic srsp_fire;
  logic srsp_data;
  logic arrive;
  logic srsp_data_result;
  logic open_q;
  logic bounded_q;
  dword_t data_beat_q;
  int unsigned age_q;
  int unsigned write_wait_q;

  assign srsp_fire = snp_fab_srsp_valid_o && fab_snp_srsp_ready_i;
  assign srsp_data = (snp_fab_srsp_o.msg == SRSP_INVALID_DATA)
                  || (snp_fab_srsp_o.msg == SRSP_OWNED_DATA);
  assign arrive = fab_snp_valid_i && snp_pwr_idle_o;
  assign srsp_data_result = (lsu_snp_result_s1_i.msg == SRSP_INVALID_DATA)
                         || (lsu_snp_result_s1_i.msg == SRSP_OWNED_DATA);

  // Payload fields that no property reads
  wire unused_payload;
  assign unused_payload = ^{snp_fab_srsp_o.line, snp_fab_srsp_o.data, lsu_snp_result_s1_i.vb_id};

  // Track the open snoop, its age and the next data beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      bounded_q    <= 1'b0;
      data_beat_q  <= '0;
      age_q        <= 0;
      write_wait_q <= 0;
    end else begin
      if (fab_snp_valid_i) begin
        open_q       <= 1'b1;
        bounded_q    <= fab_snp_srsp_credits_ok_i;
        age_q        <= 1;
        write_wait_q <= lsu_snp_dtag_wr_valid_i ? 1 : 0;
      end else begin
        age_q <= age_q + 1;
        if (in_read && lsu_snp_dtag_wr_valid_i) begin
          write_wait_q <= write_wait_q + 1;
        end
      end
      if (snp_fab_credit_o) begin
        open_q <= 1'b0;
      end
      if (srsp_fire && srsp_data) begin
        data_beat_q <= snp_fab_srsp_o.last ? '0 : data_beat_q + 1'b1;
      end
    end
  end

  // One snoop at a time, one credit per snoop
  a_one_snoop :
  assert property (fab_snp_valid_i |-> !open_q && snp_pwr_idle_o);
  a_credit_open :
  assert property (snp_fab_credit_o |-> open_q);
  a_credit_last :
  assert property (snp_fab_credit_o == (srsp_fire && snp_fab_srsp_o.last));
  a_srsp_open :
  assert property (snp_fab_srsp_valid_o |-> open_q);

  // Data responses run back to back with beats 0 to 7
  a_data_ready :
  assert property (snp_fab_srsp_valid_o && srsp_data |-> fab_snp_srsp_ready_i);
  a_data_beat :
  assert property (srsp_fire && srsp_data |-> snp_fab_srsp_o.beat == data_beat_q);
  a_data_last :
  assert property (
    srsp_fire && srsp_data |-> snp_fab_srsp_o.last == (snp_fab_srsp_o.beat == dword_t'(DWORDS - 1))
  );
  a_data_next :
  assert property (srsp_fire && srsp_data && !snp_fab_srsp_o.last |=> srsp_fire && srsp_data);
  a_dataless_last :
  assert property (snp_fab_srsp_valid_o && !srsp_data |-> snp_fab_srsp_o.last);
  a_bank_beat :
  assert property (arr_snp_beat_valid_i |-> in_bank);

  // Ops start only with credits for a whole data response
  a_op_credits :
  assert property (snp_lsu_op_valid_o && !$past(
      snp_lsu_op_valid_o
  ) |-> $past(
      fab_snp_srsp_credits_ok_i
  ));
  a_op_hold :
  assert property (snp_lsu_op_valid_o && !lsu_snp_op_ready_i |=> snp_lsu_op_valid_o && $stable(
      snp_lsu_op_o
  ));
  a_result_bank :
  assert property (
    lsu_snp_result_valid_s1_i && (lsu_snp_result_s1_i.data_src == SNOOP_DATA_BANK)
    |-> (lsu_snp_result_s1_i.msg == SRSP_INVALID_DATA)
        || (lsu_snp_result_s1_i.msg == SRSP_OWNED_DATA)
  );
  a_result_none :
  assert property (
    lsu_snp_result_valid_s1_i && (lsu_snp_result_s1_i.data_src == SNOOP_DATA_NONE)
    |-> (lsu_snp_result_s1_i.msg == SRSP_INVALID) || (lsu_snp_result_s1_i.msg == SRSP_SHARED)
  );

  // Victim entry stays locked while it streams
  a_lock_stable :
  assert property (snp_vb_lock_valid_o && $past(snp_vb_lock_valid_o) |-> $stable(snp_vb_lock_id_o));

  if (SNOOP_FILTER_EN) begin : g_filter
    // Dup tag reads never meet a write
    a_dtag_collide :
    assert property (!(dtag_rd_en && lsu_snp_dtag_wr_valid_i));

    // Read in the first write-free cycle and compare in the next
    a_read_now :
    assert property (
      arrive && !pwr_snp_detached_i && !lsu_snp_dtag_wr_valid_i |-> dtag_rd_en ##1 in_lookup
    );
    a_read_late :
    assert property (arrive && !pwr_snp_detached_i && lsu_snp_dtag_wr_valid_i |=> in_read);
    a_read_retry :
    assert property (in_read && !lsu_snp_dtag_wr_valid_i |-> dtag_rd_en ##1 in_lookup);

    // Answer a miss in the compare cycle, 2 cycles after arrival plus one per postponed read when
    // the snoop found its SRSP credits, later when it had to wait and read the dup tags again
    a_miss_answer :
    assert property (
      in_lookup && lookup_miss |-> snp_fab_srsp_valid_o && (!bounded_q || (age_q == 1 + write_wait_q))
    );
  end else begin : g_no_filter
    wire unused_filter;
    assign unused_filter = ^{dtag_rd_en, lookup_miss};

    a_no_way :
    assert property (snp_lsu_op_valid_o |-> !snp_lsu_op_o.way_known);
    a_no_lookup :
    assert property (!in_read && !in_lookup);
  end

  // A dataless op result is sent in its S1 cycle
  a_result_answer :
  assert property (lsu_snp_result_valid_s1_i && !srsp_data_result && bounded_q |-> srsp_fire);

  // Without the filter the op follows the arrival, and the pipeline checker bounds the rest
  if (!SNOOP_FILTER_EN) begin : g_no_filter_op
    a_op_follows_arrival :
    assert property (
      arrive && !pwr_snp_detached_i && fab_snp_srsp_credits_ok_i |=> snp_lsu_op_valid_o
    );
  end

  // A detached snoop is answered without an op
  a_detached :
  assert property (arrive && pwr_snp_detached_i |=> snp_fab_srsp_valid_o);

endmodule

bind bb_snoop_ctrl bb_snoop_ctrl_checker #(
    .SNOOP_FILTER_EN(SNOOP_FILTER_EN)
) u_snoop_ctrl_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .fab_snp_valid_i          (fab_snp_valid_i),
    .snp_fab_credit_o         (snp_fab_credit_o),
    .snp_fab_srsp_valid_o     (snp_fab_srsp_valid_o),
    .snp_fab_srsp_o           (snp_fab_srsp_o),
    .fab_snp_srsp_ready_i     (fab_snp_srsp_ready_i),
    .fab_snp_srsp_credits_ok_i(fab_snp_srsp_credits_ok_i),
    .snp_lsu_op_valid_o       (snp_lsu_op_valid_o),
    .snp_lsu_op_o             (snp_lsu_op_o),
    .lsu_snp_op_ready_i       (lsu_snp_op_ready_i),
    .lsu_snp_result_valid_s1_i(lsu_snp_result_valid_s1_i),
    .lsu_snp_result_s1_i      (lsu_snp_result_s1_i),
    .lsu_snp_dtag_wr_valid_i  (lsu_snp_dtag_wr_valid_i),
    .arr_snp_beat_valid_i     (arr_snp_beat_valid_i),
    .snp_vb_lock_valid_o      (snp_vb_lock_valid_o),
    .snp_vb_lock_id_o         (snp_vb_lock_id_o),
    .pwr_snp_detached_i       (pwr_snp_detached_i),
    .snp_pwr_idle_o           (snp_pwr_idle_o),
    .dtag_rd_en               (dtag_rd_en),
    .in_read                  (state_q == SNP_READ),
    .in_lookup                (state_q == SNP_LOOKUP),
    .in_bank                  (state_q == SNP_BANK),
    .lookup_miss              (lookup_kind == LOOKUP_MISS)
);
