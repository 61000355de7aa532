// Bushbaby home ACK-wait table

module bb_home_ack_wait
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
#(
    parameter int unsigned QUERIES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Endpoint reset releases every entry of the cache
    input logic [CACHES-1:0] cport_reset_i,

    // Lines that wait for an ACK, one request per finishing slot
    input  logic       [SLOTS-1:0] alloc_valid_i,
    input  cache_id_t  [SLOTS-1:0] alloc_cache_i,
    input  line_addr_t [SLOTS-1:0] alloc_line_i,
    output logic                   ready_o,

    // ACK flits
    input  logic      [CACHES-1:0] ack_valid_i,
    // An ACK is matched by cache and line; its txn is not needed.
    // verilator lint_off UNUSEDSIGNAL
    input  ack_flit_t [CACHES-1:0] ack_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic      [CACHES-1:0] ack_hit_o,

    // Lock lookups
    input  line_addr_t [QUERIES-1:0] query_line_i,
    output logic       [QUERIES-1:0] query_hit_o,
    output logic                     released_o
);

  typedef logic [ACK_WAITS-1:0] wait_mask_t;
  typedef logic [SLOTS-1:0] rank_t;
  typedef logic [ACK_WAIT_W:0] wait_count_t;
  typedef logic [SLOT_W:0] slot_count_t;

  wait_mask_t                  valid_q;
  wait_mask_t                  valid_d;
  cache_id_t   [ACK_WAITS-1:0] cache_q;
  line_addr_t  [ACK_WAITS-1:0] line_q;
  wait_mask_t                  acked;
  wait_mask_t                  reset_release;
  wait_mask_t                  released;
  wait_mask_t                  alloc;
  slot_id_t    [ACK_WAITS-1:0] alloc_slot;
  rank_t       [    SLOTS-1:0] slot_rank;
  rank_t       [ACK_WAITS-1:0] free_rank;
  wait_count_t                 free_count;
  wait_count_t                 release_count;
  slot_count_t                 alloc_count;
  wait_count_t                 free_count_d;
  logic                        ready_q;

  // Match each entry against the ACK of its own cache
  for (genvar k = 0; k < ACK_WAITS; k++) begin : g_match
    assign acked[k] = valid_q[k] && ack_valid_i[cache_q[k]] && ack_i[cache_q[k]].line == line_q[k];
    assign reset_release[k] = valid_q[k] && cport_reset_i[cache_q[k]];
  end

  always_comb begin
    ack_hit_o = '0;
    for (int unsigned k = 0; k < ACK_WAITS; k++) begin
      if (acked[k]) begin
        ack_hit_o[cache_q[k]] = 1'b1;
      end
    end
  end

  // Give the n-th finishing slot the n-th free entry
  // The ranks are one-hot, so a slot and an entry match by an AND, and a free entry past the
  // SLOTS-th has no rank.
  always_comb begin
    rank_t rank;
    rank = rank_t'(1);
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_rank[s] = alloc_valid_i[s] ? rank : '0;
      if (alloc_valid_i[s]) begin
        rank = rank << 1;
      end
    end
  end

  always_comb begin
    rank_t rank;
    rank = rank_t'(1);
    for (int unsigned k = 0; k < ACK_WAITS; k++) begin
      free_rank[k] = valid_q[k] ? '0 : rank;
      if (!valid_q[k]) begin
        rank = rank << 1;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < ACK_WAITS; k++) begin
      alloc[k] = 1'b0;
      alloc_slot[k] = '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if ((slot_rank[s] & free_rank[k]) != '0) begin
          alloc[k] = 1'b1;
          alloc_slot[k] = slot_id_t'(s);
        end
      end
    end
  end

  // Entries
  assign released = valid_q & (acked | reset_release);
  assign valid_d = (valid_q & ~released) | alloc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < ACK_WAITS; k++) begin
      if (alloc[k]) begin
        cache_q[k] <= alloc_cache_i[alloc_slot[k]];
        line_q[k]  <= alloc_line_i[alloc_slot[k]];
      end
    end
  end

  // Ready while every slot could finish with an ACK wait in the next cycle
  // Count the entries free in the next cycle from this cycle's free entries, releases and
  // requests, because the allocation itself settles late.
  always_comb begin
    free_count = '0;
    release_count = '0;
    alloc_count = '0;
    for (int unsigned k = 0; k < ACK_WAITS; k++) begin
      free_count = free_count + wait_count_t'(!valid_q[k]);
      release_count = release_count + wait_count_t'(released[k]);
    end
    for (int unsigned s = 0; s < SLOTS; s++) begin
      alloc_count = alloc_count + slot_count_t'(alloc_valid_i[s]);
    end
    free_count_d = free_count + release_count - wait_count_t'(alloc_count);
    if (wait_count_t'(alloc_count) > free_count) begin
      free_count_d = release_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= free_count_d >= wait_count_t'(SLOTS);
    end
  end

  assign ready_o = ready_q;

  // Locks
  for (genvar i = 0; i < QUERIES; i++) begin : g_query
    always_comb begin
      query_hit_o[i] = 1'b0;
      for (int unsigned k = 0; k < ACK_WAITS; k++) begin
        if (valid_q[k] && line_q[k] == query_line_i[i]) begin
          query_hit_o[i] = 1'b1;
        end
      end
    end
  end

  assign released_o = released != '0;

endmodule
