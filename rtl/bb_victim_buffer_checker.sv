// Victim buffer checker

// The reset feeds both the flops and every disable iff, which Verilator reports as mixed use
/* verilator lint_off SYNCASYNCNET */
module bb_victim_buffer_checker
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        lsu_vb_alloc_valid_s2_i,
    // The way of an allocation and the beat data are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input vb_alloc_t   lsu_vb_alloc_s2_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        vb_lsu_free_o,
    input logic        vb_arr_copy_valid_o,
    input burst_req_t  vb_arr_copy_o,
    input logic        arr_vb_copy_ready_i,
    input logic        arr_vb_beat_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_beat_t arr_vb_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        vb_mshr_copy_done_valid_o,
    input logic        snp_vb_lock_valid_i,
    input vb_id_t      snp_vb_lock_id_i,
    input logic        vb_fab_req_valid_o,
    input req_flit_t   vb_fab_req_o,
    input logic        fab_vb_req_ready_i,
    input logic        vb_pwr_empty_o,

    input logic      [VB_ENTRIES-1:0] entry_valid_q,
    input logic      [VB_ENTRIES-1:0] entry_data_ready_q,
    input logic      [VB_ENTRIES-1:0] entry_sent_q,
    input logic      [VB_ENTRIES-1:0] entry_free,
    input vb_alloc_t [VB_ENTRIES-1:0] entry_q,
    input logic                       send_start,
    input vb_id_t                     send_pick,
    input logic                       copy_accept,
    input vb_id_t                     copy_pick
);

  localparam int unsigned SEQ_W = 32;

  typedef logic [SEQ_W-1:0] seq_t;

  seq_t                         alloc_seq_q;
  seq_t        [VB_ENTRIES-1:0] entry_seq_q;
  logic                         copy_active_q;
  dword_t                       copy_beat_q;
  logic        [VB_ENTRIES-1:0] send_older;
  logic        [VB_ENTRIES-1:0] copy_older;
  logic        [VB_ENTRIES-1:0] send_candidates;
  logic        [VB_ENTRIES-1:0] copy_candidates;
  int unsigned                  free_entries;

  // Number allocations in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_seq_q <= '0;
      entry_seq_q <= '0;
    end else if (lsu_vb_alloc_valid_s2_i) begin
      alloc_seq_q <= alloc_seq_q + 1'b1;
      for (int unsigned i = 0; i < VB_ENTRIES; i++) begin
        if (!entry_valid_q[i] && ((entry_valid_q & ((VB_ENTRIES)'(1) << i) - 1'b1)
            == ((VB_ENTRIES)'(1) << i) - 1'b1)) begin
          entry_seq_q[i] <= alloc_seq_q;
        end
      end
    end
  end

  // Find candidates older than the picked entry
  assign send_candidates = entry_valid_q & entry_data_ready_q & ~entry_sent_q;
  assign copy_candidates = entry_valid_q & ~entry_data_ready_q;

  always_comb begin
    for (int unsigned i = 0; i < VB_ENTRIES; i++) begin
      send_older[i] = send_candidates[i] && (entry_seq_q[i] < entry_seq_q[send_pick]);
      copy_older[i] = copy_candidates[i] && (entry_seq_q[i] < entry_seq_q[copy_pick]);
    end
  end

  always_comb begin
    free_entries = 0;
    for (int unsigned i = 0; i < VB_ENTRIES; i++) begin
      free_entries += int'(!entry_valid_q[i]);
    end
  end

  // Track the beats of a copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_active_q <= 1'b0;
      copy_beat_q   <= '0;
    end else begin
      if (copy_accept) begin
        copy_active_q <= 1'b1;
        copy_beat_q   <= '0;
      end else if (arr_vb_beat_valid_i) begin
        copy_beat_q <= copy_beat_q + 1'b1;
        if (arr_vb_beat_i.beat == dword_t'(DWORDS - 1)) begin
          copy_active_q <= 1'b0;
        end
      end
    end
  end

  // Check one entry per line
  for (genvar i = 0; i < VB_ENTRIES; i++) begin : g_pair
    for (genvar j = i + 1; j < VB_ENTRIES; j++) begin : g_other
      a_unique_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (entry_valid_q[i] && entry_valid_q[j]) |-> (entry_q[i].line != entry_q[j].line));
    end

    a_alloc_new_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (lsu_vb_alloc_valid_s2_i && entry_valid_q[i])
        |-> (entry_q[i].line != lsu_vb_alloc_s2_i.line));

    // Check that no locked entry frees
    a_no_free_locked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_free[i] |-> !(snp_vb_lock_valid_i && (snp_vb_lock_id_i == vb_id_t'(i))));

    a_free_only_sent :
    assert property (@(posedge clk_i) disable iff (!rst_ni) entry_free[i] |-> entry_sent_q[i]);
  end

  // Mark each entry once its message has gone out
  logic [VB_ENTRIES-1:0] message_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      message_sent_q <= '0;
    end else begin
      for (int unsigned i = 0; i < VB_ENTRIES; i++) begin
        if (vb_fab_req_valid_o && fab_vb_req_ready_i && vb_fab_req_o.last
            && (vb_fab_req_o.txn == TXN_VB_BASE + txn_id_t'(i))) begin
          message_sent_q[i] <= 1'b1;
        end
        if (!entry_valid_q[i]) begin
          message_sent_q[i] <= 1'b0;
        end
      end
    end
  end

  // Check one message per entry, of the kind its state needs
  for (genvar i = 0; i < VB_ENTRIES; i++) begin : g_message
    a_one_message :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (vb_fab_req_valid_o && (vb_fab_req_o.txn == TXN_VB_BASE + txn_id_t'(i))) |->
        entry_valid_q[i] && !message_sent_q[i]
        && (vb_fab_req_o.addr[PADDR_W-1:OFFSET_W] == entry_q[i].line)
        && ((vb_fab_req_o.msg == REQ_WRITEBACK_DIRTY) == state_dirty(entry_q[i].state)));

    a_free_after_message :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_free[i] |-> message_sent_q[i]);
  end

  // Check allocations
  a_alloc_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_vb_alloc_valid_s2_i |-> (free_entries != 0));

  a_alloc_valid_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_vb_alloc_valid_s2_i |-> (lsu_vb_alloc_s2_i.state != ST_I));

  a_free_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vb_lsu_free_o == (free_entries > (lsu_vb_alloc_valid_s2_i ? 1 : 0)));

  a_empty_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vb_pwr_empty_o == ((free_entries == VB_ENTRIES) && !lsu_vb_alloc_valid_s2_i));

  // Check copy requests and beats
  a_copy_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (vb_arr_copy_valid_o && !arr_vb_copy_ready_i) |=> vb_arr_copy_valid_o
      && $stable(
      vb_arr_copy_o
  ));

  a_one_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_active_q |-> !vb_arr_copy_valid_o);

  a_copy_ready_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arr_vb_copy_ready_i |-> !copy_active_q
      || (arr_vb_beat_valid_i && (arr_vb_beat_i.beat == dword_t'(DWORDS - 1))));

  a_beat_in_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arr_vb_beat_valid_i |-> copy_active_q);

  a_beat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arr_vb_beat_valid_i |-> (arr_vb_beat_i.beat == copy_beat_q));

  a_copy_done_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vb_mshr_copy_done_valid_o == $past(
      arr_vb_beat_valid_i && (arr_vb_beat_i.beat == dword_t'(DWORDS - 1))
  ));

  a_copy_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_accept |-> (copy_older == '0));

  // Check the sending order and framing
  a_send_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_start |-> (send_older == '0));

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (vb_fab_req_valid_o && !fab_vb_req_ready_i) |=> vb_fab_req_valid_o
      && $stable(
      vb_fab_req_o
  ));

  a_writeback_back_to_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (vb_fab_req_valid_o && fab_vb_req_ready_i && !vb_fab_req_o.last) |=> vb_fab_req_valid_o);

  a_writeback_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vb_fab_req_valid_o |-> ((vb_fab_req_o.msg == REQ_WRITEBACK_DIRTY)
      ? (vb_fab_req_o.last == (vb_fab_req_o.data_flit
      && (vb_fab_req_o.beat == dword_t'(DWORDS - 1))))
      : (vb_fab_req_o.msg == REQ_EVICT_CLEAN) && vb_fab_req_o.last && !vb_fab_req_o.data_flit));

  // Check that a lock names an entry with its data
  a_lock_ready_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snp_vb_lock_valid_i |-> entry_valid_q[snp_vb_lock_id_i]
      && entry_data_ready_q[snp_vb_lock_id_i]);

endmodule

bind bb_victim_buffer bb_victim_buffer_checker u_victim_buffer_checker (.*);
