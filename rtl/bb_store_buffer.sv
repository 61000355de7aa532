// Coalescing store buffer

module bb_store_buffer
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                lsu_sb_write_valid_i,
    input  logic  [PADDR_W-4:0] lsu_sb_write_addr_i,
    input  data_t               lsu_sb_write_data_i,
    input  strb_t               lsu_sb_write_strb_i,
    output logic                sb_lsu_write_ready_o,
    input  logic  [PADDR_W-4:0] lsu_sb_check_addr_i,
    input  strb_t               lsu_sb_check_strb_i,
    output logic                sb_lsu_check_hit_o,
    output data_t               sb_lsu_check_data_o,
    output logic                sb_lsu_check_partial_o,
    output logic                sb_lsu_drain_valid_o,
    output logic  [PADDR_W-4:0] sb_lsu_drain_addr_o,
    output data_t               sb_lsu_drain_data_o,
    output strb_t               sb_lsu_drain_strb_o,
    input  logic                lsu_sb_drain_issue_i,
    input  logic                lsu_sb_drain_done_i,
    input  logic                lsu_sb_drain_cancel_i,
    output logic                sb_lsu_empty_o,
    output logic                sb_lsu_full_o
);

  localparam int unsigned COUNT_W = SB_ID_W + 1;

  typedef logic [SB_ID_W-1:0] sb_id_t;
  typedef logic [DWORD_ADDR_W-1:0] dword_addr_t;

  // Pointers wrap at SB_ENTRIES
  if (SB_ENTRIES != 2 ** SB_ID_W) begin : g_size_error
    $error("bb_store_buffer: SB_ENTRIES must be 2**SB_ID_W");
  end

  // Entry storage, payload not reset
  logic        [SB_ENTRIES-1:0] entry_valid_q;
  logic        [SB_ENTRIES-1:0] entry_valid_d;
  dword_addr_t [SB_ENTRIES-1:0] entry_addr_q;
  data_t       [SB_ENTRIES-1:0] entry_data_q;
  data_t       [SB_ENTRIES-1:0] entry_data_d;
  strb_t       [SB_ENTRIES-1:0] entry_strb_q;
  strb_t       [SB_ENTRIES-1:0] entry_strb_d;
  logic        [SB_ENTRIES-1:0] entry_write_en;

  // Ring pointers and drain state
  sb_id_t                       head_q;
  sb_id_t                       tail_q;
  logic        [   COUNT_W-1:0] count_q;
  logic        [   COUNT_W-1:0] count_d;
  logic                         inflight_q;
  logic                         inflight_d;
  logic                         redrain_q;
  logic                         redrain_d;
  logic                         empty_q;
  logic                         full_q;

  // Write and check matches
  logic        [SB_ENTRIES-1:0] write_match;
  logic        [SB_ENTRIES-1:0] check_match;
  logic        [SB_ENTRIES-1:0] check_cover;
  logic        [SB_ENTRIES-1:0] check_overlap;
  logic                         write_hit;
  logic                         write_hit_draining;
  logic                         write_en;
  logic                         alloc_en;
  logic                         coalesce_en;
  logic                         free_en;
  data_t                        write_mask;

  // Compare both addresses with every entry
  always_comb begin
    for (int unsigned i = 0; i < SB_ENTRIES; i++) begin
      write_match[i]   = entry_valid_q[i] && (entry_addr_q[i] == lsu_sb_write_addr_i);
      check_match[i]   = entry_valid_q[i] && (entry_addr_q[i] == lsu_sb_check_addr_i);
      check_cover[i]   = check_match[i] && ((lsu_sb_check_strb_i & ~entry_strb_q[i]) == '0);
      check_overlap[i] = check_match[i] && ((lsu_sb_check_strb_i & entry_strb_q[i]) != '0);
    end
  end

  // Accept a write
  assign write_hit            = |write_match;
  assign write_hit_draining   = inflight_q && write_match[head_q];
  assign sb_lsu_write_ready_o = write_hit ? !write_hit_draining : !full_q;
  assign write_en             = lsu_sb_write_valid_i && sb_lsu_write_ready_o;
  assign alloc_en             = write_en && !write_hit;
  assign coalesce_en          = write_en && write_hit;

  // Expand strobes to a bit mask
  always_comb begin
    for (int unsigned b = 0; b < STRB_W; b++) begin
      write_mask[8*b+:8] = {8{lsu_sb_write_strb_i[b]}};
    end
  end

  // Allocate at the tail or merge into the matching entry
  always_comb begin
    for (int unsigned i = 0; i < SB_ENTRIES; i++) begin
      entry_write_en[i] = (alloc_en && (tail_q == sb_id_t'(i))) || (coalesce_en && write_match[i]);
      if (write_match[i]) begin
        entry_data_d[i] = (entry_data_q[i] & ~write_mask) | (lsu_sb_write_data_i & write_mask);
        entry_strb_d[i] = entry_strb_q[i] | lsu_sb_write_strb_i;
      end else begin
        entry_data_d[i] = lsu_sb_write_data_i & write_mask;
        entry_strb_d[i] = lsu_sb_write_strb_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < SB_ENTRIES; i++) begin
      if (entry_write_en[i]) begin
        entry_addr_q[i] <= lsu_sb_write_addr_i;
        entry_data_q[i] <= entry_data_d[i];
        entry_strb_q[i] <= entry_strb_d[i];
      end
    end
  end

  // Free the head on done
  // A store that merged into the head in its issue cycle is missing from the
  // drain op, so that entry is kept on done and drains again.
  assign free_en = lsu_sb_drain_done_i && !redrain_q;

  always_comb begin
    entry_valid_d = entry_valid_q;
    if (alloc_en) begin
      entry_valid_d[tail_q] = 1'b1;
    end
    if (free_en) begin
      entry_valid_d[head_q] = 1'b0;
    end
  end

  // Track the drain in flight
  always_comb begin
    inflight_d = inflight_q;
    redrain_d  = redrain_q;
    if (lsu_sb_drain_issue_i) begin
      inflight_d = 1'b1;
      redrain_d  = coalesce_en && write_match[head_q];
    end else if (lsu_sb_drain_done_i || lsu_sb_drain_cancel_i) begin
      inflight_d = 1'b0;
      redrain_d  = 1'b0;
    end
  end

  // Count occupancy
  always_comb begin
    count_d = count_q;
    if (alloc_en && !free_en) begin
      count_d = count_q + COUNT_W'(1);
    end else if (free_en && !alloc_en) begin
      count_d = count_q - COUNT_W'(1);
    end
  end

  // Control flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      inflight_q    <= 1'b0;
      redrain_q     <= 1'b0;
      empty_q       <= 1'b1;
      full_q        <= 1'b0;
    end else begin
      if (alloc_en || free_en) begin
        entry_valid_q <= entry_valid_d;
        count_q       <= count_d;
        empty_q       <= count_d == '0;
        full_q        <= count_d == COUNT_W'(SB_ENTRIES);
      end
      if (alloc_en) begin
        tail_q <= tail_q + sb_id_t'(1);
      end
      if (free_en) begin
        head_q <= head_q + sb_id_t'(1);
      end
      if (lsu_sb_drain_issue_i || lsu_sb_drain_done_i || lsu_sb_drain_cancel_i) begin
        inflight_q <= inflight_d;
        redrain_q  <= redrain_d;
      end
    end
  end

  // Forward from the matching entry
  always_comb begin
    sb_lsu_check_data_o = '0;
    for (int unsigned i = 0; i < SB_ENTRIES; i++) begin
      sb_lsu_check_data_o |= entry_data_q[i] & {DATA_W{check_match[i]}};
    end
  end

  assign sb_lsu_check_hit_o     = |check_cover;
  assign sb_lsu_check_partial_o = |(check_overlap & ~check_cover);

  // Drain the head
  assign sb_lsu_drain_valid_o   = !empty_q && !inflight_q;
  assign sb_lsu_drain_addr_o    = entry_addr_q[head_q];
  assign sb_lsu_drain_data_o    = entry_data_q[head_q];
  assign sb_lsu_drain_strb_o    = entry_strb_q[head_q];

  assign sb_lsu_empty_o         = empty_q;
  assign sb_lsu_full_o          = full_q;

endmodule
