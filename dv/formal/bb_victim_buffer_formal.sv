// Victim buffer formal harness

module bb_victim_buffer_formal
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic clk_i,

    input line_addr_t  lsu_vb_lookup_line_s1_i,
    input logic        lsu_vb_alloc_valid_s2_i,
    input vb_alloc_t   lsu_vb_alloc_s2_i,
    input logic        arr_vb_copy_ready_i,
    input logic        arr_vb_beat_valid_i,
    input burst_beat_t arr_vb_beat_i,
    input line_addr_t  snp_vb_lookup_line_i,
    input logic        snp_vb_lock_valid_i,
    input vb_id_t      snp_vb_lock_id_i,
    input dword_t      snp_vb_rd_beat_i,
    input logic        fab_vb_req_ready_i,
    input logic        fab_vb_dat_valid_i,
    input dat_flit_t   fab_vb_dat_i
);

  localparam int unsigned LINES_USED = 8;

  typedef logic [2:0] small_line_t;

  // Line status: nothing held, allocated and waiting to send, sent
  typedef enum logic [1:0] {
    LINE_NONE = 2'd0,
    LINE_HELD = 2'd1,
    LINE_SENT = 2'd2
  } line_status_e;

  logic                        init_q = 1'b1;
  logic                        rst_ni;

  vb_lookup_t                  vb_lsu_lookup_s1_o;
  logic                        vb_lsu_free_o;
  logic                        vb_arr_copy_valid_o;
  burst_req_t                  vb_arr_copy_o;
  logic                        vb_mshr_copy_done_valid_o;
  burst_req_t                  vb_mshr_copy_done_o;
  vb_lookup_t                  vb_snp_lookup_o;
  data_t                       vb_snp_rd_data_o;
  logic                        vb_fab_req_valid_o;
  req_flit_t                   vb_fab_req_o;
  logic                        vb_pwr_empty_o;
  events_t                     vb_pwr_events_o;
  errors_t                     vb_pwr_errors_o;

  logic                        lookup_miss_q;
  logic                        free_q;
  line_addr_t                  lookup_line_q;
  logic                        copy_active_q;
  dword_t                      copy_beat_q;
  logic        [VB_ENTRIES-1:0] awaiting_ack_q;
  vb_id_t                      ack_id;
  logic                        send_done;
  small_line_t                 send_line;
  small_line_t                 alloc_line;
  logic                        send_header_q;
  line_status_e [LINES_USED-1:0] status_q;
  logic        [LINES_USED-1:0] dirty_q;
  logic        [LINES_USED-1:0] present;
  logic        [LINES_USED-1:0] freed;
  logic                        duplicate_line;

  // Reset in the first cycle only
  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  bb_victim_buffer u_victim_buffer (.*);

  // Allocate only a line that missed in S1 with room left, among eight lines
  always_ff @(posedge clk_i) begin
    lookup_miss_q <= !vb_lsu_lookup_s1_o.hit;
    free_q        <= vb_lsu_free_o;
    lookup_line_q <= lsu_vb_lookup_line_s1_i;
  end

  m_alloc_after_lookup :
  assume property (@(posedge clk_i) !rst_ni || !lsu_vb_alloc_valid_s2_i
      || (free_q && lookup_miss_q && (lsu_vb_alloc_s2_i.line == lookup_line_q)));

  m_alloc_shape :
  assume property (@(posedge clk_i) (lsu_vb_alloc_s2_i.line[LINE_ADDR_W-1:3] == '0)
      && (lsu_vb_alloc_s2_i.state != ST_I) && (lsu_vb_alloc_s2_i.state <= ST_M));

  // Deliver copy beats in order, one copy at a time
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      copy_active_q <= 1'b0;
      copy_beat_q   <= '0;
    end else if (vb_arr_copy_valid_o && arr_vb_copy_ready_i) begin
      copy_active_q <= 1'b1;
      copy_beat_q   <= '0;
    end else if (arr_vb_beat_valid_i) begin
      copy_beat_q <= copy_beat_q + 1'b1;
      if (arr_vb_beat_i.beat == dword_t'(DWORDS - 1)) begin
        copy_active_q <= 1'b0;
      end
    end
  end

  m_beat_in_copy :
  assume property (@(posedge clk_i)
      !arr_vb_beat_valid_i || (copy_active_q && (arr_vb_beat_i.beat == copy_beat_q)));

  // Lock only an entry whose data is in
  m_lock_ready_entry :
  assume property (@(posedge clk_i) !snp_vb_lock_valid_i
      || (u_victim_buffer.entry_valid_q[snp_vb_lock_id_i]
          && u_victim_buffer.entry_data_ready_q[snp_vb_lock_id_i]));

  // Acknowledge only a message the home has taken
  assign send_done = vb_fab_req_valid_o && fab_vb_req_ready_i && vb_fab_req_o.last;
  assign ack_id    = vb_id_t'(fab_vb_dat_i.txn - TXN_VB_BASE);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      awaiting_ack_q <= '0;
    end else begin
      if (fab_vb_dat_valid_i) begin
        awaiting_ack_q[ack_id] <= 1'b0;
      end
      if (send_done) begin
        awaiting_ack_q[vb_id_t'(vb_fab_req_o.txn - TXN_VB_BASE)] <= 1'b1;
      end
    end
  end

  m_ack_expected :
  assume property (@(posedge clk_i) !fab_vb_dat_valid_i
      || ((fab_vb_dat_i.msg == DAT_EVICT_ACK) && (fab_vb_dat_i.txn >= TXN_VB_BASE)
          && (fab_vb_dat_i.txn < TXN_VB_BASE + txn_id_t'(VB_ENTRIES)) && awaiting_ack_q[ack_id]));

  // Shadow every line from allocation through its message to its release
  assign alloc_line = lsu_vb_alloc_s2_i.line[2:0];
  assign send_line  = vb_fab_req_o.addr[OFFSET_W+:3];

  always_comb begin
    present        = '0;
    freed          = '0;
    duplicate_line = 1'b0;
    for (int unsigned i = 0; i < VB_ENTRIES; i++) begin
      if (u_victim_buffer.entry_valid_q[i]) begin
        present[u_victim_buffer.entry_q[i].line[2:0]] = 1'b1;
      end
      if (u_victim_buffer.entry_free[i]) begin
        freed[u_victim_buffer.entry_q[i].line[2:0]] = 1'b1;
      end
      for (int unsigned j = i + 1; j < VB_ENTRIES; j++) begin
        if (u_victim_buffer.entry_valid_q[i] && u_victim_buffer.entry_valid_q[j]
            && (u_victim_buffer.entry_q[i].line == u_victim_buffer.entry_q[j].line)) begin
          duplicate_line = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      status_q      <= '0;
      send_header_q <= 1'b1;
    end else begin
      for (int unsigned x = 0; x < LINES_USED; x++) begin
        if (freed[x]) begin
          status_q[x] <= LINE_NONE;
        end
      end
      if (send_done) begin
        status_q[send_line] <= LINE_SENT;
      end
      if (lsu_vb_alloc_valid_s2_i) begin
        status_q[alloc_line] <= LINE_HELD;
        dirty_q[alloc_line]  <= state_dirty(lsu_vb_alloc_s2_i.state);
      end
      if (vb_fab_req_valid_o && fab_vb_req_ready_i) begin
        send_header_q <= vb_fab_req_o.last;
      end
    end
  end

  // One entry per line
  f_one_entry_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate_line);

  f_alloc_new_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lsu_vb_alloc_valid_s2_i || (status_q[alloc_line] == LINE_NONE));

  // Never freed while locked
  f_no_free_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(snp_vb_lock_valid_i && u_victim_buffer.entry_free[snp_vb_lock_id_i]));

  f_free_only_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_victim_buffer.entry_free & ~u_victim_buffer.entry_sent_q) == '0);

  // Exactly one WriteBackDirty or EvictClean per allocation
  for (genvar x = 0; x < LINES_USED; x++) begin : g_line
    f_held_until_freed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        present[x] == (status_q[x] != LINE_NONE));

    f_freed_after_message :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !freed[x] || (status_q[x] == LINE_SENT));
  end

  f_one_message :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !vb_fab_req_valid_o
      || ((vb_fab_req_o.addr[PADDR_W-1:OFFSET_W+3] == '0) && (status_q[send_line] == LINE_HELD)));

  f_message_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !vb_fab_req_valid_o
      || (dirty_q[send_line] ? (vb_fab_req_o.msg == REQ_WRITEBACK_DIRTY)
          : ((vb_fab_req_o.msg == REQ_EVICT_CLEAN) && vb_fab_req_o.last
             && !vb_fab_req_o.data_flit)));

  f_writeback_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !vb_fab_req_valid_o
      || (vb_fab_req_o.msg != REQ_WRITEBACK_DIRTY)
      || ((vb_fab_req_o.data_flit == !send_header_q)
          && (vb_fab_req_o.last == (vb_fab_req_o.data_flit
              && (vb_fab_req_o.beat == dword_t'(DWORDS - 1))))));

  f_back_to_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_header_q || vb_fab_req_valid_o);

  // Reach a full buffer with an EvictAck held back by a lock, and a whole WriteBackDirty
  c_ack_while_locked :
  cover property (@(posedge clk_i) rst_ni && (u_victim_buffer.entry_valid_q == '1)
      && fab_vb_dat_valid_i && snp_vb_lock_valid_i && (u_victim_buffer.entry_acked_q != '0));

  c_writeback_sent :
  cover property (@(posedge clk_i) rst_ni && send_done
      && (vb_fab_req_o.msg == REQ_WRITEBACK_DIRTY));

endmodule
