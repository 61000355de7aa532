// Store buffer formal harness

module bb_store_buffer_formal
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic                    clk_i,
    input logic                    lsu_sb_write_valid_i,
    input logic [DWORD_ADDR_W-1:0] lsu_sb_write_addr_i,
    input data_t                   lsu_sb_write_data_i,
    input strb_t                   lsu_sb_write_strb_i,
    input logic [DWORD_ADDR_W-1:0] lsu_sb_check_addr_i,
    input strb_t                   lsu_sb_check_strb_i,
    input logic                    lsu_sb_drain_issue_i,
    input logic                    lsu_sb_drain_done_i,
    input logic                    lsu_sb_drain_cancel_i
);

  logic                    init_q = 1'b1;
  logic                    rst_ni;
  logic                    sb_lsu_write_ready_o;
  logic                    sb_lsu_check_hit_o;
  data_t                   sb_lsu_check_data_o;
  logic                    sb_lsu_check_partial_o;
  logic                    sb_lsu_drain_valid_o;
  logic [DWORD_ADDR_W-1:0] sb_lsu_drain_addr_o;
  data_t                   sb_lsu_drain_data_o;
  strb_t                   sb_lsu_drain_strb_o;
  logic                    sb_lsu_empty_o;
  logic                    sb_lsu_full_o;

  // Reset in the first cycle only
  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  bb_store_buffer u_store_buffer (.*);

  // Use sixteen dwords, twice the entry count
  m_small_addr :
  assume property (@(posedge clk_i) lsu_sb_write_addr_i[DWORD_ADDR_W-1:4] == '0);

endmodule

module bb_store_buffer_formal_props
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     lsu_sb_write_valid_i,
    input logic  [DWORD_ADDR_W-1:0]                 lsu_sb_write_addr_i,
    input logic                                     sb_lsu_write_ready_o,
    input logic                                     sb_lsu_drain_valid_o,
    input logic  [DWORD_ADDR_W-1:0]                 sb_lsu_drain_addr_o,
    input logic                                     lsu_sb_drain_issue_i,
    input logic                                     lsu_sb_drain_done_i,
    input logic                                     lsu_sb_drain_cancel_i,
    input logic                                     sb_lsu_empty_o,
    input logic                                     sb_lsu_full_o,
    input logic  [SB_ENTRIES-1:0]                   entry_valid_q,
    input logic  [SB_ENTRIES-1:0][DWORD_ADDR_W-1:0] entry_addr_q,
    input logic  [SB_ID_W-1:0]                      head_q,
    input logic  [SB_ID_W-1:0]                      tail_q,
    input logic  [SB_ID_W:0]                        count_q,
    input logic                                     inflight_q,
    input logic                                     redrain_q
);

  localparam int unsigned COUNT_W = SB_ID_W + 1;

  typedef logic [3:0] small_addr_t;

  small_addr_t [SB_ENTRIES-1:0] order_q;
  logic        [COUNT_W-1:0]    order_count_q;
  logic                         draining_q;
  logic                         merged_q;
  small_addr_t                  drain_addr_q;

  logic                         write_accept;
  small_addr_t                  write_addr;
  logic                         write_held;
  logic                         alloc;
  logic                         free;
  logic        [COUNT_W-1:0]    valid_count;
  logic                         duplicate_dword;

  assign write_accept = lsu_sb_write_valid_i && sb_lsu_write_ready_o;
  assign write_addr   = lsu_sb_write_addr_i[3:0];
  assign alloc        = write_accept && !write_held;
  assign free         = lsu_sb_drain_done_i && !merged_q;

  // Find the write among the dwords still held
  always_comb begin
    write_held = 1'b0;
    for (int unsigned i = 0; i < SB_ENTRIES; i++) begin
      if ((COUNT_W'(i) < order_count_q) && (order_q[i] == write_addr)) begin
        write_held = 1'b1;
      end
    end
  end

  // Shadow the written dwords in allocation order
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      order_count_q <= '0;
      draining_q    <= 1'b0;
      merged_q      <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < SB_ENTRIES; i++) begin
        if (alloc && (COUNT_W'(i) == order_count_q - COUNT_W'(free))) begin
          order_q[i] <= write_addr;
        end else if (free && (i + 1 < SB_ENTRIES)) begin
          order_q[i] <= order_q[(i+1)%SB_ENTRIES];
        end
      end
      order_count_q <= order_count_q + COUNT_W'(alloc) - COUNT_W'(free);

      if (lsu_sb_drain_issue_i) begin
        draining_q   <= 1'b1;
        drain_addr_q <= sb_lsu_drain_addr_o[3:0];
        merged_q     <= write_accept && (write_addr == sb_lsu_drain_addr_o[3:0]);
      end else if (lsu_sb_drain_done_i || lsu_sb_drain_cancel_i) begin
        draining_q <= 1'b0;
        merged_q   <= 1'b0;
      end
    end
  end

  // Follow the pipeline's drain rules
  m_issue_needs_valid :
  assume property (@(posedge clk_i) !lsu_sb_drain_issue_i || sb_lsu_drain_valid_o);

  m_done_needs_issue :
  assume property (@(posedge clk_i) !(lsu_sb_drain_done_i || lsu_sb_drain_cancel_i) || draining_q);

  m_done_or_cancel :
  assume property (@(posedge clk_i) !(lsu_sb_drain_done_i && lsu_sb_drain_cancel_i));

  // Count the entries and look for a repeated dword
  always_comb begin
    valid_count     = '0;
    duplicate_dword = 1'b0;
    for (int unsigned i = 0; i < SB_ENTRIES; i++) begin
      valid_count += COUNT_W'(entry_valid_q[i]);
      for (int unsigned j = i + 1; j < SB_ENTRIES; j++) begin
        if (entry_valid_q[i] && entry_valid_q[j] && (entry_addr_q[i] == entry_addr_q[j])) begin
          duplicate_dword = 1'b1;
        end
      end
    end
  end

  // One entry per dword
  f_one_entry_per_dword :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate_dword);

  // Oldest first
  f_drain_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !sb_lsu_drain_valid_o || ((order_count_q != '0)
      && (sb_lsu_drain_addr_o == DWORD_ADDR_W'(order_q[0]))));

  f_free_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !free || ((order_count_q != '0) && (drain_addr_q == order_q[0])));

  // Nothing lost or duplicated
  f_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_count == order_count_q) && (sb_lsu_empty_o == (order_count_q == '0))
      && (sb_lsu_full_o == (order_count_q == COUNT_W'(SB_ENTRIES))));

  // No write into a draining entry
  f_no_write_into_draining :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(draining_q && write_accept && (write_addr == drain_addr_q)));

  f_no_write_into_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(inflight_q && write_accept && entry_valid_q[head_q]
      && (entry_addr_q[head_q] == lsu_sb_write_addr_i)));

  f_drain_addr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !draining_q || (sb_lsu_drain_addr_o == DWORD_ADDR_W'(drain_addr_q)));

  // Map the shadow onto the ring, so that induction closes
  for (genvar i = 0; i < SB_ENTRIES; i++) begin : g_ring
    logic [SB_ID_W-1:0] slot;

    assign slot = head_q + SB_ID_W'(i);

    f_ring_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (entry_valid_q[slot] == (COUNT_W'(i) < order_count_q))
        && (!entry_valid_q[slot] || (entry_addr_q[slot] == DWORD_ADDR_W'(order_q[i]))));
  end

  f_ring_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (count_q == order_count_q) && (tail_q == head_q + SB_ID_W'(order_count_q))
      && (inflight_q == draining_q) && (redrain_q == merged_q)
      && (!draining_q || ((order_count_q != '0) && (drain_addr_q == order_q[0]))));

  // Reach the corners the proof depends on
  c_full_done :
  cover property (@(posedge clk_i) rst_ni && sb_lsu_full_o && lsu_sb_drain_done_i);

  c_merged_done :
  cover property (@(posedge clk_i) rst_ni && redrain_q && lsu_sb_drain_done_i);

endmodule

bind bb_store_buffer bb_store_buffer_formal_props u_formal_props (.*);
