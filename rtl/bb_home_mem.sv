// Home memory port

module bb_home_mem
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager
    output logic    home_mem_ar_valid_o,
    output axi_ax_t home_mem_ar_o,
    input  logic    mem_home_ar_ready_i,
    input  logic    mem_home_r_valid_i,
    input  axi_r_t  mem_home_r_i,
    output logic    home_mem_r_ready_o,
    output logic    home_mem_aw_valid_o,
    output axi_ax_t home_mem_aw_o,
    input  logic    mem_home_aw_ready_i,
    output logic    home_mem_w_valid_o,
    output axi_w_t  home_mem_w_o,
    input  logic    mem_home_w_ready_i,
    input  logic    mem_home_b_valid_i,
    input  axi_b_t  mem_home_b_i,
    output logic    home_mem_b_ready_o,

    // Queued evictions
    input logic       [EVQ_ENTRIES-1:0] evict_pending_valid_i,
    input line_addr_t [EVQ_ENTRIES-1:0] evict_pending_line_i,

    // Reads
    input  slot_mask_t             eng_mem_read_valid_i,
    input  line_addr_t [SLOTS-1:0] eng_mem_read_line_i,
    output logic                   mem_eng_rdata_valid_o,
    output mem_rdata_t             mem_eng_rdata_o,

    // Decided writes
    input logic       evict_mem_write_valid_i,
    input mem_write_t evict_mem_write_i,
    input logic       eng_mem_write_valid_i,
    input mem_write_t eng_mem_write_i,

    // Write data sources
    output logic       [CACHES-1:0] mem_cport_stage_done_o,
    output dword_t                  mem_cport_stage_beat_o,
    input  data_t      [CACHES-1:0] cport_mem_stage_data_i,
    output slot_mask_t              mem_eng_write_done_o,
    output slot_id_t                mem_eng_wdata_slot_o,
    output dword_t                  mem_eng_wdata_beat_o,
    input  data_t                   eng_mem_wdata_i,

    // Events and errors
    output mem_events_t mem_regs_events_o,
    output logic        mem_regs_read_error_o,
    output logic        mem_regs_write_error_o
);

  // Writes whose AW was issued and whose B has not returned
  localparam int unsigned WRITES_OUTSTANDING = 8;
  localparam int unsigned OUTSTANDING_W = $clog2(WRITES_OUTSTANDING);

  typedef logic [WRITE_QUEUE_W-1:0] write_ptr_t;
  typedef logic [WRITE_QUEUE_DEPTH-1:0] write_mask_t;
  typedef logic [OUTSTANDING_W-1:0] outstanding_ptr_t;
  typedef logic [WRITES_OUTSTANDING-1:0] outstanding_mask_t;

  logic                                       axi_ready_q;

  // Reads
  slot_mask_t                                 read_pending_q;
  line_addr_t        [             SLOTS-1:0] read_line_q;
  slot_mask_t                                 read_active_q;
  dword_t            [             SLOTS-1:0] read_beat_q;
  slot_mask_t                                 read_failed_q;
  slot_mask_t                                 read_wanted;
  line_addr_t        [             SLOTS-1:0] read_line;
  slot_mask_t                                 read_blocked;
  slot_mask_t                                 blocked_pending;
  slot_mask_t                                 blocked_new;
  slot_mask_t                                 read_ok;
  slot_id_t                                   read_pick;
  slot_id_t                                   read_rr_q;
  logic                                       ar_free;
  logic                                       ar_load;
  logic                                       ar_valid_q;
  axi_ax_t                                    ar_q;

  // Read data
  logic                                       r_accept;
  slot_id_t                                   r_slot;
  logic                                       r_known;
  dword_t                                     r_beat;
  logic                                       r_last;
  logic                                       r_error;
  logic                                       rdata_valid_q;
  mem_rdata_t                                 rdata_q;
  logic                                       read_error_q;

  // Decided-write queue
  mem_write_t        [ WRITE_QUEUE_DEPTH-1:0] write_q;
  write_mask_t                                write_valid_q;
  write_mask_t                                write_aw_q;
  write_ptr_t                                 write_head_q;
  write_ptr_t                                 write_aw_ptr_q;
  write_ptr_t                                 write_tail_q;
  write_ptr_t                                 write_second;

  // Outstanding writes, in AW order
  line_addr_t        [WRITES_OUTSTANDING-1:0] wait_line_q;
  outstanding_mask_t                          wait_valid_q;
  outstanding_ptr_t                           wait_head_q;
  outstanding_ptr_t                           wait_tail_q;

  // AW and W
  logic                                       aw_load;
  logic                                       aw_valid_q;
  axi_ax_t                                    aw_q;
  logic                                       w_from_slot;
  slot_id_t                                   w_slot;
  cache_id_t                                  w_cache;
  logic                                       w_load;
  dword_t                                     w_beat_q;
  logic                                       w_valid_q;
  axi_w_t                                     w_q;
  logic                                       w_from_slot_q;
  slot_id_t                                   w_slot_q;
  cache_id_t                                  w_cache_q;
  logic                                       w_done;

  // Responses, done pulses and events
  logic                                       b_accept;
  logic                                       b_known;
  logic                                       write_error_q;
  logic              [            CACHES-1:0] stage_done_q;
  slot_mask_t                                 write_done_q;
  mem_events_t                                events_q;

  // Step a queue pointer with wrap-around
  function automatic write_ptr_t write_next(write_ptr_t pointer);
    if (pointer == write_ptr_t'(WRITE_QUEUE_DEPTH - 1)) begin
      write_next = '0;
    end else begin
      write_next = pointer + 1'b1;
    end
  endfunction

  // Pick the first request at or after the pointer
  function automatic slot_id_t round_robin(slot_mask_t requests, slot_id_t start);
    slot_id_t candidate;
    round_robin = start;
    for (int offset = SLOTS - 1; offset >= 0; offset--) begin
      candidate = start + slot_id_t'(offset);
      if (requests[candidate]) begin
        round_robin = candidate;
      end
    end
  endfunction

  // Keep RREADY and BREADY low in reset only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_ready_q <= 1'b0;
    end else begin
      axi_ready_q <= 1'b1;
    end
  end

  assign home_mem_r_ready_o = axi_ready_q;
  assign home_mem_b_ready_o = axi_ready_q;

  // Find a write or an eviction of a line that is still outstanding
  function automatic logic line_blocked(line_addr_t line);
    logic blocked;
    blocked = 1'b0;
    for (int unsigned entry = 0; entry < WRITE_QUEUE_DEPTH; entry++) begin
      blocked |= write_valid_q[entry] && (write_q[entry].line == line);
    end
    for (int unsigned entry = 0; entry < WRITES_OUTSTANDING; entry++) begin
      blocked |= wait_valid_q[entry] && (wait_line_q[entry] == line);
    end
    for (int unsigned entry = 0; entry < EVQ_ENTRIES; entry++) begin
      blocked |= evict_pending_valid_i[entry] && (evict_pending_line_i[entry] == line);
    end
    return blocked;
  endfunction

  // Read candidates, a new pulse bypassing the pending flops
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      read_wanted[slot] = read_pending_q[slot] || eng_mem_read_valid_i[slot];
      read_line[slot]   = read_pending_q[slot] ? read_line_q[slot] : eng_mem_read_line_i[slot];
    end
  end

  // Hold back a read while a write or an eviction of its line is outstanding
  // Check the pending line and the new line apart and pick the result late, so the new line from
  // the engine reaches the compares without the mux in front of them.
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      blocked_pending[slot] = line_blocked(read_line_q[slot]);
      blocked_new[slot]     = line_blocked(eng_mem_read_line_i[slot]);
      read_blocked[slot]    = read_pending_q[slot] ? blocked_pending[slot] : blocked_new[slot];
    end
  end

  assign read_ok   = read_wanted & ~read_blocked;
  assign read_pick = round_robin(read_ok, read_rr_q);
  assign ar_free   = !ar_valid_q || mem_home_ar_ready_i;
  assign ar_load   = ar_free && (read_ok != '0);

  // Pending reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= '0;
      read_rr_q      <= '0;
    end else begin
      read_pending_q <= read_wanted;
      if (ar_load) begin
        read_pending_q[read_pick] <= 1'b0;
        read_rr_q <= read_pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (eng_mem_read_valid_i[slot]) begin
        read_line_q[slot] <= eng_mem_read_line_i[slot];
      end
    end
  end

  // AR register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= ar_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_q       <= '0;
      ar_q.id    <= axi_id_t'(read_pick);
      ar_q.addr  <= {read_line[read_pick], OFFSET_W'(0)};
      ar_q.len   <= AXI_LEN_LINE;
      ar_q.size  <= AXI_SIZE_DWORD;
      ar_q.burst <= AXI_BURST_INCR;
      ar_q.cache <= AXI_CACHE_NORMAL;
    end
  end

  assign home_mem_ar_valid_o = ar_valid_q;
  assign home_mem_ar_o = ar_q;

  // Route R beats by ID and count them
  // The burst ends on the eighth beat whatever RLAST says, and a beat whose RLAST disagrees is
  // marked failed.
  assign r_accept = mem_home_r_valid_i && axi_ready_q;
  assign r_slot = slot_id_t'(mem_home_r_i.id);
  assign r_known = (mem_home_r_i.id < axi_id_t'(SLOTS)) && read_active_q[r_slot];
  assign r_beat = read_beat_q[r_slot];
  assign r_last = r_beat == dword_t'(DWORDS - 1);
  assign r_error = mem_home_r_i.resp[1] || (mem_home_r_i.last != r_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q <= '0;
      read_beat_q   <= '0;
      read_failed_q <= '0;
      rdata_valid_q <= 1'b0;
      read_error_q  <= 1'b0;
    end else begin
      if (r_accept && r_known) begin
        read_beat_q[r_slot]   <= r_beat + 1'b1;
        read_failed_q[r_slot] <= read_failed_q[r_slot] || r_error;
        if (r_last) begin
          read_active_q[r_slot] <= 1'b0;
        end
      end
      if (ar_load) begin
        read_active_q[read_pick] <= 1'b1;
        read_beat_q[read_pick]   <= '0;
        read_failed_q[read_pick] <= 1'b0;
      end
      rdata_valid_q <= r_accept && r_known;
      read_error_q  <= r_accept && (!r_known || (r_last && (read_failed_q[r_slot] || r_error)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_accept) begin
      rdata_q.slot <= r_slot;
      rdata_q.beat <= r_beat;
      rdata_q.last <= r_last;
      rdata_q.err  <= r_error;
      rdata_q.data <= mem_home_r_i.data;
    end
  end

  assign mem_eng_rdata_valid_o = rdata_valid_q;
  assign mem_eng_rdata_o = rdata_q;
  assign mem_regs_read_error_o = read_error_q;

  // Decided-write queue, the eviction path first when both push
  assign write_second = evict_mem_write_valid_i ? write_next(write_tail_q) : write_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q  <= '0;
      write_aw_q     <= '0;
      write_head_q   <= '0;
      write_aw_ptr_q <= '0;
      write_tail_q   <= '0;
    end else begin
      if (w_load && (w_beat_q == dword_t'(DWORDS - 1))) begin
        write_valid_q[write_head_q] <= 1'b0;
        write_head_q <= write_next(write_head_q);
      end
      if (aw_load) begin
        write_aw_q[write_aw_ptr_q] <= 1'b1;
        write_aw_ptr_q <= write_next(write_aw_ptr_q);
      end
      if (evict_mem_write_valid_i) begin
        write_valid_q[write_tail_q] <= 1'b1;
        write_aw_q[write_tail_q] <= 1'b0;
      end
      if (eng_mem_write_valid_i) begin
        write_valid_q[write_second] <= 1'b1;
        write_aw_q[write_second] <= 1'b0;
      end
      if (evict_mem_write_valid_i && eng_mem_write_valid_i) begin
        write_tail_q <= write_next(write_second);
      end else if (evict_mem_write_valid_i || eng_mem_write_valid_i) begin
        write_tail_q <= write_next(write_tail_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (evict_mem_write_valid_i) begin
      write_q[write_tail_q] <= evict_mem_write_i;
    end
    if (eng_mem_write_valid_i) begin
      write_q[write_second] <= eng_mem_write_i;
    end
  end

  // AW register, limited by the room left for lines that wait for B
  assign aw_load = write_valid_q[write_aw_ptr_q] && !write_aw_q[write_aw_ptr_q]
      && !wait_valid_q[wait_tail_q] && (!aw_valid_q || mem_home_aw_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (!aw_valid_q || mem_home_aw_ready_i) begin
      aw_valid_q <= aw_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_q       <= '0;
      aw_q.id    <= AXI_WRITE_ID;
      aw_q.addr  <= {write_q[write_aw_ptr_q].line, OFFSET_W'(0)};
      aw_q.len   <= AXI_LEN_LINE;
      aw_q.size  <= AXI_SIZE_DWORD;
      aw_q.burst <= AXI_BURST_INCR;
      aw_q.cache <= AXI_CACHE_NORMAL;
    end
  end

  assign home_mem_aw_valid_o = aw_valid_q;
  assign home_mem_aw_o = aw_q;

  // Lines that wait for B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= '0;
      wait_head_q  <= '0;
      wait_tail_q  <= '0;
    end else begin
      if (b_accept && b_known) begin
        wait_valid_q[wait_head_q] <= 1'b0;
        wait_head_q <= wait_head_q + 1'b1;
      end
      if (aw_load) begin
        wait_valid_q[wait_tail_q] <= 1'b1;
        wait_tail_q <= wait_tail_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      wait_line_q[wait_tail_q] <= write_q[write_aw_ptr_q].line;
    end
  end

  // Read W data from the head write's source
  // A burst starts once its AW is presented, never waiting for AWREADY, and the queue entry is
  // freed when its last beat is loaded.
  assign w_from_slot = write_q[write_head_q].from_slot;
  assign w_slot = write_q[write_head_q].slot;
  assign w_cache = write_q[write_head_q].cache;
  assign w_load = write_valid_q[write_head_q] && write_aw_q[write_head_q]
      && (!w_valid_q || mem_home_w_ready_i);
  assign mem_cport_stage_beat_o = w_beat_q;
  assign mem_eng_wdata_slot_o = w_slot;
  assign mem_eng_wdata_beat_o = w_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= '0;
    end else begin
      if (!w_valid_q || mem_home_w_ready_i) begin
        w_valid_q <= w_load;
      end
      if (w_load) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_q.data <= w_from_slot ? eng_mem_wdata_i : cport_mem_stage_data_i[w_cache];
      w_q.strb <= '1;
      w_q.last <= w_beat_q == dword_t'(DWORDS - 1);
      w_from_slot_q <= w_from_slot;
      w_slot_q <= w_slot;
      w_cache_q <= w_cache;
    end
  end

  assign home_mem_w_valid_o = w_valid_q;
  assign home_mem_w_o = w_q;

  // Release the source after its last beat is taken
  assign w_done = w_valid_q && mem_home_w_ready_i && w_q.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_done_q <= '0;
      write_done_q <= '0;
    end else begin
      stage_done_q <= '0;
      write_done_q <= '0;
      if (w_done && w_from_slot_q) begin
        write_done_q[w_slot_q] <= 1'b1;
      end
      if (w_done && !w_from_slot_q) begin
        stage_done_q[w_cache_q] <= 1'b1;
      end
    end
  end

  assign mem_cport_stage_done_o = stage_done_q;
  assign mem_eng_write_done_o = write_done_q;

  // Write responses, in AW order since every write uses one ID
  assign b_accept = mem_home_b_valid_i && axi_ready_q;
  assign b_known = wait_valid_q[wait_head_q] && (mem_home_b_i.id == AXI_WRITE_ID);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_error_q <= 1'b0;
      events_q      <= '0;
    end else begin
      write_error_q  <= b_accept && (!b_known || mem_home_b_i.resp[1]);
      events_q.read  <= ar_valid_q && mem_home_ar_ready_i;
      events_q.write <= aw_valid_q && mem_home_aw_ready_i;
    end
  end

  assign mem_regs_write_error_o = write_error_q;
  assign mem_regs_events_o = events_q;

endmodule
