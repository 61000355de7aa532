// Store buffer checker

// The reset drives the design's flops and this checker's disable iff.
/* verilator lint_off SYNCASYNCNET */

module bb_store_buffer_checker
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     lsu_sb_write_valid_i,
    input logic  [   PADDR_W-4:0]                   lsu_sb_write_addr_i,
    input strb_t                                    lsu_sb_write_strb_i,
    input logic                                     sb_lsu_write_ready_o,
    input logic  [   PADDR_W-4:0]                   lsu_sb_check_addr_i,
    input strb_t                                    lsu_sb_check_strb_i,
    input logic                                     sb_lsu_check_hit_o,
    input data_t                                    sb_lsu_check_data_o,
    input logic                                     sb_lsu_check_partial_o,
    input logic                                     sb_lsu_drain_valid_o,
    input logic  [   PADDR_W-4:0]                   sb_lsu_drain_addr_o,
    input data_t                                    sb_lsu_drain_data_o,
    input strb_t                                    sb_lsu_drain_strb_o,
    input logic                                     lsu_sb_drain_issue_i,
    input logic                                     lsu_sb_drain_done_i,
    input logic                                     lsu_sb_drain_cancel_i,
    input logic                                     sb_lsu_empty_o,
    input logic                                     sb_lsu_full_o,
    input logic  [SB_ENTRIES-1:0]                   entry_valid_q,
    input logic  [SB_ENTRIES-1:0][DWORD_ADDR_W-1:0] entry_addr_q,
    input data_t [SB_ENTRIES-1:0]                   entry_data_q,
    input strb_t [SB_ENTRIES-1:0]                   entry_strb_q,
    input logic  [   SB_ID_W-1:0]                   head_q,
    input logic                                     inflight_q,
    input logic                                     redrain_q
);

  localparam int unsigned COUNT_W = SB_ID_W + 1;
  localparam int unsigned STAMP_W = 32;

  typedef logic [STAMP_W-1:0] stamp_t;

  logic   [   COUNT_W-1:0] occupancy;
  logic                    duplicate_dword;
  logic   [SB_ENTRIES-1:0] write_match;
  logic   [SB_ENTRIES-1:0] check_match;
  logic   [SB_ENTRIES-1:0] drain_match;
  logic   [SB_ENTRIES-1:0] entry_new;
  logic   [SB_ENTRIES-1:0] valid_prev_q;
  stamp_t [SB_ENTRIES-1:0] stamp_q;
  stamp_t [SB_ENTRIES-1:0] stamp;
  stamp_t                  alloc_count_q;
  logic                    drain_oldest;
  logic                    drain_payload_ok;
  logic                    write_accept;
  logic                    write_into_head;
  logic                    check_expect_hit;
  logic                    check_expect_partial;
  data_t                   check_expect_data;

  // Count entries and look for a repeated dword
  always_comb begin
    occupancy       = '0;
    duplicate_dword = 1'b0;
    for (int unsigned i = 0; i < SB_ENTRIES; i++) begin
      occupancy += COUNT_W'(entry_valid_q[i]);
      for (int unsigned j = i + 1; j < SB_ENTRIES; j++) begin
        if (entry_valid_q[i] && entry_valid_q[j] && (entry_addr_q[i] == entry_addr_q[j])) begin
          duplicate_dword = 1'b1;
        end
      end
    end
  end

  // Match the write, check and drain addresses
  always_comb begin
    for (int unsigned i = 0; i < SB_ENTRIES; i++) begin
      write_match[i] = entry_valid_q[i] && (entry_addr_q[i] == lsu_sb_write_addr_i);
      check_match[i] = entry_valid_q[i] && (entry_addr_q[i] == lsu_sb_check_addr_i);
      drain_match[i] = entry_valid_q[i] && (entry_addr_q[i] == sb_lsu_drain_addr_o);
    end
  end

  // Expected forwarding result
  always_comb begin
    check_expect_hit     = 1'b0;
    check_expect_partial = 1'b0;
    check_expect_data    = '0;
    for (int unsigned i = 0; i < SB_ENTRIES; i++) begin
      if (check_match[i]) begin
        check_expect_hit = (lsu_sb_check_strb_i & ~entry_strb_q[i]) == '0;
        check_expect_partial = !check_expect_hit && ((lsu_sb_check_strb_i & entry_strb_q[i]) != '0);
        check_expect_data = entry_data_q[i];
      end
    end
  end

  // Stamp each entry with its allocation order
  // The stamp of an entry allocated at the last edge is taken from the
  // running count, so it is valid in the first cycle the entry is seen.
  always_comb begin
    for (int unsigned i = 0; i < SB_ENTRIES; i++) begin
      entry_new[i] = entry_valid_q[i] && !valid_prev_q[i];
      stamp[i]     = entry_new[i] ? alloc_count_q : stamp_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_prev_q  <= '0;
      stamp_q       <= '0;
      alloc_count_q <= '0;
    end else begin
      valid_prev_q <= entry_valid_q;
      stamp_q      <= stamp;
      if (|entry_new) begin
        alloc_count_q <= alloc_count_q + stamp_t'(1);
      end
    end
  end

  // Find the drain entry and compare its age
  always_comb begin
    drain_oldest     = 1'b1;
    drain_payload_ok = 1'b0;
    for (int unsigned i = 0; i < SB_ENTRIES; i++) begin
      if (drain_match[i]) begin
        drain_payload_ok = (entry_data_q[i] == sb_lsu_drain_data_o)
                        && (entry_strb_q[i] == sb_lsu_drain_strb_o);
        for (int unsigned j = 0; j < SB_ENTRIES; j++) begin
          if (entry_valid_q[j] && (stamp[j] < stamp[i])) begin
            drain_oldest = 1'b0;
          end
        end
      end
    end
  end

  assign write_accept    = lsu_sb_write_valid_i && sb_lsu_write_ready_o;
  assign write_into_head = write_accept && write_match[head_q];

  // Occupancy
  a_occupancy_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_lsu_empty_o == (occupancy == '0));

  a_occupancy_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_lsu_full_o == (occupancy == COUNT_W'(SB_ENTRIES)));

  a_reset_empty :
  assert property (@(posedge clk_i) $rose(
      rst_ni
  ) |-> sb_lsu_empty_o && !sb_lsu_full_o && (entry_valid_q == '0) && !inflight_q && !redrain_q);

  a_full_not_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_lsu_full_o && (write_match == '0) |-> !sb_lsu_write_ready_o);

  // One entry per dword
  a_one_entry_per_dword :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate_dword);

  a_one_check_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(check_match));

  a_check_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sb_lsu_check_hit_o == check_expect_hit)
      && (sb_lsu_check_partial_o == check_expect_partial));

  a_check_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_lsu_check_hit_o |-> sb_lsu_check_data_o == check_expect_data);

  a_hit_not_partial :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(sb_lsu_check_hit_o && sb_lsu_check_partial_o));

  // Oldest entry drains with its own payload
  a_drain_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_lsu_drain_valid_o == (!sb_lsu_empty_o && !inflight_q));

  a_drain_is_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_lsu_drain_valid_o |-> $onehot(
      drain_match
  ) && drain_payload_ok);

  a_drain_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_lsu_drain_valid_o |-> drain_oldest);

  a_drain_holds_while_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inflight_q && !lsu_sb_drain_done_i && !lsu_sb_drain_cancel_i |=>
      $stable(
      sb_lsu_drain_addr_o
  ) && $stable(
      sb_lsu_drain_data_o
  ) && $stable(
      sb_lsu_drain_strb_o
  ));

  // No write into a draining entry
  a_no_write_into_draining :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inflight_q |-> !(write_accept && write_match[head_q]));

  a_draining_entry_not_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_sb_write_valid_i && inflight_q && write_match[head_q] |-> !sb_lsu_write_ready_o);

  // Drain handshake
  a_issue_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_sb_drain_issue_i |-> sb_lsu_drain_valid_o);

  a_done_needs_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_sb_drain_done_i |-> inflight_q);

  a_cancel_needs_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_sb_drain_cancel_i |-> inflight_q);

  a_done_or_cancel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(lsu_sb_drain_done_i && lsu_sb_drain_cancel_i));

  a_issue_sets_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_sb_drain_issue_i |=> inflight_q);

  // Done frees the head unless a write merged in the issue cycle
  a_issue_write_redrain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_sb_drain_issue_i |=> redrain_q == $past(
      write_into_head
  ));

  a_done_frees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_sb_drain_done_i && !redrain_q |=> !inflight_q && !entry_valid_q[$past(
      head_q
  )]);

  a_done_redrain_keeps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_sb_drain_done_i && redrain_q |=> !inflight_q && !redrain_q
      && entry_valid_q[$past(
      head_q
  )] && (head_q == $past(
      head_q
  )));

  a_cancel_keeps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_sb_drain_cancel_i |=> !inflight_q && !redrain_q
      && entry_valid_q[$past(
      head_q
  )] && (head_q == $past(
      head_q
  )));

  // Coalescing keeps the entry and adds the strobes
  for (genvar i = 0; i < SB_ENTRIES; i++) begin : g_entry
    a_coalesce_strb :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_accept && write_match[i] && !(lsu_sb_drain_done_i && !redrain_q && (head_q == i)) |=>
        entry_valid_q[i] && (entry_strb_q[i] == $past(
        entry_strb_q[i] | lsu_sb_write_strb_i
    )));
  end

  // A rejected write changes nothing
  a_rejected_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_sb_write_valid_i && !sb_lsu_write_ready_o && !lsu_sb_drain_done_i |=>
      $stable(
      entry_valid_q
  ) && $stable(
      entry_data_q
  ) && $stable(
      entry_strb_q
  ));

  // Count written dwords not yet drained
  logic [COUNT_W-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + COUNT_W'(write_accept && (write_match == '0))
          - COUNT_W'(lsu_sb_drain_done_i && !redrain_q);
    end
  end

  a_pending_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy == pending_q);

  // Valid entries run from the head without a gap
  for (genvar i = 0; i < SB_ENTRIES; i++) begin : g_run
    a_valid_run :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_q[head_q+SB_ID_W'(i)] == (COUNT_W'(i) < occupancy));
  end

  // Corners worth seeing
  c_write_into_issue :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lsu_sb_drain_issue_i && write_into_head);

  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sb_lsu_full_o);

  c_cancel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lsu_sb_drain_cancel_i);

  c_partial :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sb_lsu_check_partial_o);

endmodule

bind bb_store_buffer bb_store_buffer_checker u_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .lsu_sb_write_valid_i  (lsu_sb_write_valid_i),
    .lsu_sb_write_addr_i   (lsu_sb_write_addr_i),
    .lsu_sb_write_strb_i   (lsu_sb_write_strb_i),
    .sb_lsu_write_ready_o  (sb_lsu_write_ready_o),
    .lsu_sb_check_addr_i   (lsu_sb_check_addr_i),
    .lsu_sb_check_strb_i   (lsu_sb_check_strb_i),
    .sb_lsu_check_hit_o    (sb_lsu_check_hit_o),
    .sb_lsu_check_data_o   (sb_lsu_check_data_o),
    .sb_lsu_check_partial_o(sb_lsu_check_partial_o),
    .sb_lsu_drain_valid_o  (sb_lsu_drain_valid_o),
    .sb_lsu_drain_addr_o   (sb_lsu_drain_addr_o),
    .sb_lsu_drain_data_o   (sb_lsu_drain_data_o),
    .sb_lsu_drain_strb_o   (sb_lsu_drain_strb_o),
    .lsu_sb_drain_issue_i  (lsu_sb_drain_issue_i),
    .lsu_sb_drain_done_i   (lsu_sb_drain_done_i),
    .lsu_sb_drain_cancel_i (lsu_sb_drain_cancel_i),
    .sb_lsu_empty_o        (sb_lsu_empty_o),
    .sb_lsu_full_o         (sb_lsu_full_o),
    .entry_valid_q         (entry_valid_q),
    .entry_addr_q          (entry_addr_q),
    .entry_data_q          (entry_data_q),
    .entry_strb_q          (entry_strb_q),
    .head_q                (head_q),
    .inflight_q            (inflight_q),
    .redrain_q             (redrain_q)
);
