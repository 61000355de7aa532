// Victim buffer

module bb_victim_buffer
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pipeline lookup and allocation
    input  line_addr_t lsu_vb_lookup_line_s1_i,
    output vb_lookup_t vb_lsu_lookup_s1_o,
    output logic       vb_lsu_free_o,
    input  logic       lsu_vb_alloc_valid_s2_i,
    input  vb_alloc_t  lsu_vb_alloc_s2_i,

    // Line copy from the arrays
    output logic        vb_arr_copy_valid_o,
    output burst_req_t  vb_arr_copy_o,
    input  logic        arr_vb_copy_ready_i,
    input  logic        arr_vb_beat_valid_i,
    input  burst_beat_t arr_vb_beat_i,
    output logic        vb_mshr_copy_done_valid_o,
    output burst_req_t  vb_mshr_copy_done_o,

    // Snoop controller
    input  line_addr_t snp_vb_lookup_line_i,
    output vb_lookup_t vb_snp_lookup_o,
    input  logic       snp_vb_lock_valid_i,
    input  vb_id_t     snp_vb_lock_id_i,
    input  dword_t     snp_vb_rd_beat_i,
    output data_t      vb_snp_rd_data_o,

    // Fabric port
    output logic      vb_fab_req_valid_o,
    output req_flit_t vb_fab_req_o,
    input  logic      fab_vb_req_ready_i,
    input  logic      fab_vb_dat_valid_i,
    // An EvictAck carries no beat, state or data, so those fields are left unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  dat_flit_t fab_vb_dat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Power controller
    output logic    vb_pwr_empty_o,
    output events_t vb_pwr_events_o,
    output errors_t vb_pwr_errors_o
);

  localparam int unsigned FLIT_W = $clog2(DWORDS + 1);

  typedef logic [VB_ENTRIES-1:0] entry_mask_t;
  typedef logic [FLIT_W-1:0] flit_index_t;

  entry_mask_t                              entry_valid_q;
  entry_mask_t                              entry_data_ready_q;
  entry_mask_t                              entry_sent_q;
  entry_mask_t                              entry_acked_q;
  vb_alloc_t   [VB_ENTRIES-1:0]             entry_q;
  data_t       [VB_ENTRIES-1:0][DWORDS-1:0] entry_data_q;

  // Age matrix, older_q[i][j] set when entry i was allocated before entry j
  entry_mask_t [VB_ENTRIES-1:0]             older_q;

  logic                                     alloc_valid;
  vb_id_t                                   alloc_id;
  logic                                     alloc_dirty;
  logic                                     free_two;
  logic                                     free_one;

  entry_mask_t                              copy_wanted;
  vb_id_t                                   copy_pick;
  logic                                     copy_accept;
  logic                                     copy_busy_q;
  vb_id_t                                   copy_id_q;
  logic                                     copy_last_beat;
  logic                                     copy_done_valid_q;
  burst_req_t                               copy_done_q;

  entry_mask_t                              send_wanted;
  vb_id_t                                   send_pick;
  logic                                     send_start;
  logic                                     send_busy_q;
  vb_id_t                                   send_id_q;
  flit_index_t                              send_flit_q;
  logic                                     send_dirty;
  logic                                     send_data_flit;
  logic                                     send_last;
  logic                                     send_accept;
  logic                                     send_done;

  logic                                     ack_valid;
  vb_id_t                                   ack_id;
  logic                                     ack_match;
  logic                                     ack_locked;
  entry_mask_t                              entry_free;
  entry_mask_t                              entry_lock;

  events_t                                  events_q;
  events_t                                  events_d;
  errors_t                                  errors_q;
  errors_t                                  errors_d;

  // Pick the candidate that no other candidate is older than
  function automatic vb_id_t oldest(entry_mask_t candidates, entry_mask_t [VB_ENTRIES-1:0] older);
    logic has_older;
    oldest = '0;
    for (int unsigned i = 0; i < VB_ENTRIES; i++) begin
      has_older = 1'b0;
      for (int unsigned j = 0; j < VB_ENTRIES; j++) begin
        has_older |= candidates[j] && older[j][i];
      end
      if (candidates[i] && !has_older) begin
        oldest = vb_id_t'(i);
      end
    end
  endfunction

  // Find the lowest free entry
  function automatic vb_id_t lowest_free(entry_mask_t used);
    lowest_free = '0;
    for (int i = VB_ENTRIES - 1; i >= 0; i--) begin
      if (!used[i]) begin
        lowest_free = vb_id_t'(i);
      end
    end
  endfunction

  // Look up a line, counting this cycle's allocation
  function automatic vb_lookup_t lookup(
      line_addr_t line, entry_mask_t valid, entry_mask_t data_ready,
      vb_alloc_t [VB_ENTRIES-1:0] entries, logic new_valid, vb_id_t new_id, vb_alloc_t new_entry);
    lookup = '0;
    for (int unsigned i = 0; i < VB_ENTRIES; i++) begin
      if (valid[i] && (entries[i].line == line)) begin
        lookup.hit = 1'b1;
        lookup.id = vb_id_t'(i);
        lookup.dirty = state_dirty(entries[i].state);
        lookup.data_ready = data_ready[i];
        lookup.way = entries[i].way;
      end
    end
    if (new_valid && (new_entry.line == line)) begin
      lookup.hit = 1'b1;
      lookup.id = new_id;
      lookup.dirty = state_dirty(new_entry.state);
      lookup.data_ready = !state_dirty(new_entry.state);
      lookup.way = new_entry.way;
    end
  endfunction

  // Allocate the lowest free entry
  assign alloc_valid = lsu_vb_alloc_valid_s2_i;
  assign alloc_id = lowest_free(entry_valid_q);
  assign alloc_dirty = state_dirty(lsu_vb_alloc_s2_i.state);

  always_comb begin
    free_two = 1'b0;
    free_one = 1'b0;
    for (int unsigned i = 0; i < VB_ENTRIES; i++) begin
      if (!entry_valid_q[i]) begin
        free_two = free_two || free_one;
        free_one = 1'b1;
      end
    end
  end

  assign vb_lsu_free_o = free_two || (free_one && !alloc_valid);
  assign vb_pwr_empty_o = (entry_valid_q == '0) && !alloc_valid;

  // Answer the pipeline and snoop lookups
  assign vb_lsu_lookup_s1_o = lookup(
      lsu_vb_lookup_line_s1_i,
      entry_valid_q,
      entry_data_ready_q,
      entry_q,
      alloc_valid,
      alloc_id,
      lsu_vb_alloc_s2_i
  );

  assign vb_snp_lookup_o = lookup(
      snp_vb_lookup_line_i,
      entry_valid_q,
      entry_data_ready_q,
      entry_q,
      alloc_valid,
      alloc_id,
      lsu_vb_alloc_s2_i
  );

  // Request the copy of the oldest dirty entry
  assign copy_wanted = entry_valid_q & ~entry_data_ready_q;
  assign copy_pick = oldest(copy_wanted, older_q);
  assign copy_accept = vb_arr_copy_valid_o && arr_vb_copy_ready_i;
  assign copy_last_beat = arr_vb_beat_valid_i && (arr_vb_beat_i.beat == dword_t'(DWORDS - 1));

  assign vb_arr_copy_valid_o = !copy_busy_q && (copy_wanted != '0);
  assign vb_arr_copy_o.set = line_set(entry_q[copy_pick].line);
  assign vb_arr_copy_o.way = entry_q[copy_pick].way;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_busy_q       <= 1'b0;
      copy_id_q         <= '0;
      copy_done_valid_q <= 1'b0;
    end else begin
      if (copy_accept) begin
        copy_busy_q <= 1'b1;
        copy_id_q   <= copy_pick;
      end else if (copy_last_beat) begin
        copy_busy_q <= 1'b0;
      end
      copy_done_valid_q <= copy_last_beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_last_beat) begin
      copy_done_q.set <= line_set(entry_q[copy_id_q].line);
      copy_done_q.way <= entry_q[copy_id_q].way;
    end
  end

  assign vb_mshr_copy_done_valid_o = copy_done_valid_q;
  assign vb_mshr_copy_done_o = copy_done_q;

  // Capture copy beats
  always_ff @(posedge clk_i) begin
    if (arr_vb_beat_valid_i) begin
      entry_data_q[copy_id_q][arr_vb_beat_i.beat] <= arr_vb_beat_i.data;
    end
  end

  // Read the locked entry for the snoop answer
  assign vb_snp_rd_data_o = entry_data_q[snp_vb_lock_id_i][snp_vb_rd_beat_i];

  // Pick the oldest entry ready to send
  assign send_wanted = entry_valid_q & entry_data_ready_q & ~entry_sent_q;
  assign send_pick = oldest(send_wanted, older_q);
  assign send_start = !send_busy_q && (send_wanted != '0);

  // Build the flit, index 0 being the header
  assign send_dirty = state_dirty(entry_q[send_id_q].state);
  assign send_data_flit = send_flit_q != '0;
  assign send_last = !send_dirty || (send_flit_q == flit_index_t'(DWORDS));
  assign send_accept = vb_fab_req_valid_o && fab_vb_req_ready_i;
  assign send_done = send_accept && send_last;

  always_comb begin
    vb_fab_req_o = '0;
    vb_fab_req_o.msg = send_dirty ? REQ_WRITEBACK_DIRTY : REQ_EVICT_CLEAN;
    vb_fab_req_o.txn = TXN_VB_BASE + txn_id_t'(send_id_q);
    vb_fab_req_o.addr = {entry_q[send_id_q].line, OFFSET_W'(0)};
    vb_fab_req_o.data_flit = send_data_flit;
    vb_fab_req_o.last = send_last;
    if (send_data_flit) begin
      vb_fab_req_o.beat = dword_t'(send_flit_q - 1'b1);
      vb_fab_req_o.data = entry_data_q[send_id_q][dword_t'(send_flit_q-1'b1)];
    end
  end

  assign vb_fab_req_valid_o = send_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_busy_q <= 1'b0;
      send_id_q   <= '0;
      send_flit_q <= '0;
    end else begin
      if (send_start) begin
        send_busy_q <= 1'b1;
        send_id_q   <= send_pick;
        send_flit_q <= '0;
      end else if (send_done) begin
        send_busy_q <= 1'b0;
      end else if (send_accept) begin
        send_flit_q <= send_flit_q + 1'b1;
      end
    end
  end

  // Free entries on EvictAck
  // An acknowledgement that arrives while the snoop controller streams the entry is kept in
  // entry_acked_q, and the entry frees once the lock drops.
  assign ack_valid = fab_vb_dat_valid_i && (fab_vb_dat_i.msg == DAT_EVICT_ACK);
  assign ack_id = vb_id_t'(fab_vb_dat_i.txn - TXN_VB_BASE);
  assign ack_match = ack_valid && entry_valid_q[ack_id] && entry_sent_q[ack_id]
      && !entry_acked_q[ack_id];
  assign ack_locked = snp_vb_lock_valid_i && (snp_vb_lock_id_i == ack_id);

  always_comb begin
    for (int unsigned i = 0; i < VB_ENTRIES; i++) begin
      entry_lock[i] = snp_vb_lock_valid_i && (snp_vb_lock_id_i == vb_id_t'(i));
      entry_free[i] = entry_valid_q[i] && !entry_lock[i]
          && (entry_acked_q[i] || (ack_match && (ack_id == vb_id_t'(i))));
    end
  end

  // Update the entry flags and ages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q      <= '0;
      entry_data_ready_q <= '0;
      entry_sent_q       <= '0;
      entry_acked_q      <= '0;
      older_q            <= '0;
    end else begin
      for (int unsigned i = 0; i < VB_ENTRIES; i++) begin
        if (entry_free[i]) begin
          entry_valid_q[i] <= 1'b0;
          entry_acked_q[i] <= 1'b0;
        end
        if (send_done && (send_id_q == vb_id_t'(i))) begin
          entry_sent_q[i] <= 1'b1;
        end
        if (copy_last_beat && (copy_id_q == vb_id_t'(i))) begin
          entry_data_ready_q[i] <= 1'b1;
        end
        if (ack_match && ack_locked && (ack_id == vb_id_t'(i))) begin
          entry_acked_q[i] <= 1'b1;
        end
      end
      if (alloc_valid) begin
        entry_valid_q[alloc_id]      <= 1'b1;
        entry_data_ready_q[alloc_id] <= !alloc_dirty;
        entry_sent_q[alloc_id]       <= 1'b0;
        entry_acked_q[alloc_id]      <= 1'b0;
        for (int unsigned j = 0; j < VB_ENTRIES; j++) begin
          older_q[alloc_id][j] <= 1'b0;
          if (vb_id_t'(j) != alloc_id) begin
            older_q[j][alloc_id] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid) begin
      entry_q[alloc_id] <= lsu_vb_alloc_s2_i;
    end
  end

  // Register event and error pulses
  always_comb begin
    events_d = '0;
    events_d.writeback = send_done && send_dirty;
    events_d.evict_clean = send_done && !send_dirty;
    errors_d = '0;
    errors_d.evict_ack_error = ack_match && fab_vb_dat_i.err;
    errors_d.dat_unexpected = fab_vb_dat_valid_i && !ack_match;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      errors_q <= '0;
    end else begin
      events_q <= events_d;
      errors_q <= errors_d;
    end
  end

  assign vb_pwr_events_o = events_q;
  assign vb_pwr_errors_o = errors_q;

endmodule
