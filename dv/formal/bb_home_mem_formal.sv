// Home memory port formal harness

module bb_home_mem_formal
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic       clk_i,
    input logic       mem_home_ar_ready_i,
    input logic       mem_home_r_valid_i,
    input logic       r_id_i,
    input logic [1:0] r_resp_i,
    input logic       r_last_i,
    input logic       mem_home_aw_ready_i,
    input logic       mem_home_w_ready_i,
    input logic       mem_home_b_valid_i,
    input logic [1:0] b_resp_i,
    input logic [1:0] evict_valid_i,
    input logic [1:0] evict_line_0_i,
    input logic [1:0] evict_line_1_i,
    input logic [1:0] read_valid_i,
    input logic [1:0] read_line_0_i,
    input logic [1:0] read_line_1_i,
    input logic       evict_write_valid_i,
    input logic       evict_write_cache_i,
    input logic [1:0] evict_write_line_i,
    input logic       eng_write_valid_i,
    input logic       eng_write_slot_i,
    input logic [1:0] eng_write_line_i
);

  // Two slots, two caches and four lines take part
  localparam int unsigned SLOTS_USED = 2;
  localparam int unsigned CACHES_USED = 2;
  localparam int unsigned EVICTS_USED = 2;
  localparam int unsigned LINE_W = 2;
  localparam int unsigned LINES_USED = 1 << LINE_W;
  localparam int unsigned ORDER_DEPTH = WRITE_QUEUE_DEPTH;
  localparam int unsigned ORDER_W = WRITE_QUEUE_W;
  localparam int unsigned B_DEPTH = 8;
  localparam int unsigned B_W = 4;

  typedef logic [LINE_W-1:0] small_line_t;
  typedef logic [ORDER_W-1:0] order_ptr_t;
  typedef logic [B_W-1:0] b_ptr_t;
  typedef logic [4:0] tally_t;

  logic                          init_q = 1'b1;
  logic                          rst_ni;

  axi_r_t                        mem_home_r_i;
  axi_b_t                        mem_home_b_i;
  logic        [EVQ_ENTRIES-1:0] evict_pending_valid_i;
  line_addr_t  [EVQ_ENTRIES-1:0] evict_pending_line_i;
  slot_mask_t                    eng_mem_read_valid_i;
  line_addr_t  [      SLOTS-1:0] eng_mem_read_line_i;
  logic                          evict_mem_write_valid_i;
  mem_write_t                    evict_mem_write_i;
  logic                          eng_mem_write_valid_i;
  mem_write_t                    eng_mem_write_i;
  data_t       [     CACHES-1:0] cport_mem_stage_data_i;
  data_t                         eng_mem_wdata_i;

  logic                          home_mem_ar_valid_o;
  axi_ax_t                       home_mem_ar_o;
  logic                          home_mem_r_ready_o;
  logic                          home_mem_aw_valid_o;
  axi_ax_t                       home_mem_aw_o;
  logic                          home_mem_w_valid_o;
  axi_w_t                        home_mem_w_o;
  logic                          home_mem_b_ready_o;
  logic                          mem_eng_rdata_valid_o;
  mem_rdata_t                    mem_eng_rdata_o;
  logic        [     CACHES-1:0] mem_cport_stage_done_o;
  dword_t                        mem_cport_stage_beat_o;
  slot_mask_t                    mem_eng_write_done_o;
  slot_id_t                      mem_eng_wdata_slot_o;
  dword_t                        mem_eng_wdata_beat_o;
  mem_events_t                   mem_regs_events_o;
  logic                          mem_regs_read_error_o;
  logic                          mem_regs_write_error_o;

  logic                          ar_handshake;
  logic                          aw_handshake;
  logic                          w_last_handshake;
  logic                          b_handshake;
  small_line_t                   ar_line;
  small_line_t                   aw_line;
  small_line_t                   issue_line;
  logic                          issue_evict_hazard;

  slot_mask_t                    read_open_q;
  small_line_t [      SLOTS-1:0] read_open_line_q;
  slot_mask_t                    reading_q;
  slot_mask_t                    r_open_q;
  dword_t      [      SLOTS-1:0] r_beat_q;
  logic        [ LINES_USED-1:0] read_open_lines;

  slot_mask_t                    slot_write_q;
  logic        [     CACHES-1:0] cache_write_q;
  mem_write_t  [ORDER_DEPTH-1:0] order_q;
  order_ptr_t                    order_push_q;
  order_ptr_t                    order_aw_q;
  order_ptr_t                    order_done_q;
  order_ptr_t                    order_second;
  logic                          done_any;
  logic                          done_expected;

  small_line_t [    B_DEPTH-1:0] b_line_q;
  logic                          b_seen_q;
  small_line_t                   b_seen_line_q;
  b_ptr_t                        b_push_q;
  b_ptr_t                        b_pop_q;
  tally_t                        w_last_count_q;
  tally_t      [ LINES_USED-1:0] line_writes_q;
  tally_t      [ LINES_USED-1:0] line_writes_d;

  // Reset in the first cycle only
  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  bb_home_mem u_mem (.*);

  assign ar_handshake     = home_mem_ar_valid_o && mem_home_ar_ready_i;
  assign aw_handshake     = home_mem_aw_valid_o && mem_home_aw_ready_i;
  assign w_last_handshake = home_mem_w_valid_o && mem_home_w_ready_i && home_mem_w_o.last;
  assign b_handshake      = mem_home_b_valid_i && home_mem_b_ready_o;
  assign ar_line          = home_mem_ar_o.addr[OFFSET_W+:LINE_W];
  assign aw_line          = home_mem_aw_o.addr[OFFSET_W+:LINE_W];

  // Build every line, slot and source of the small space, with zero data
  always_comb begin
    mem_home_r_i                           = '0;
    mem_home_r_i.id                        = axi_id_t'(r_id_i);
    mem_home_r_i.resp                      = r_resp_i;
    mem_home_r_i.last                      = r_last_i;
    mem_home_b_i                           = '0;
    mem_home_b_i.id                        = AXI_WRITE_ID;
    mem_home_b_i.resp                      = b_resp_i;
    evict_pending_valid_i                  = '0;
    evict_pending_line_i                   = '0;
    evict_pending_valid_i[EVICTS_USED-1:0] = evict_valid_i;
    evict_pending_line_i[0]                = line_addr_t'(evict_line_0_i);
    evict_pending_line_i[1]                = line_addr_t'(evict_line_1_i);
    eng_mem_read_valid_i                   = '0;
    eng_mem_read_line_i                    = '0;
    eng_mem_read_valid_i[SLOTS_USED-1:0]   = read_valid_i;
    eng_mem_read_line_i[0]                 = line_addr_t'(read_line_0_i);
    eng_mem_read_line_i[1]                 = line_addr_t'(read_line_1_i);
    evict_mem_write_valid_i                = evict_write_valid_i;
    evict_mem_write_i                      = '0;
    evict_mem_write_i.cache                = cache_id_t'(evict_write_cache_i);
    evict_mem_write_i.line                 = line_addr_t'(evict_write_line_i);
    eng_mem_write_valid_i                  = eng_write_valid_i;
    eng_mem_write_i                        = '0;
    eng_mem_write_i.from_slot              = 1'b1;
    eng_mem_write_i.slot                   = slot_id_t'(eng_write_slot_i);
    eng_mem_write_i.line                   = line_addr_t'(eng_write_line_i);
    cport_mem_stage_data_i                 = '0;
    eng_mem_wdata_i                        = '0;
  end

  // Follow each slot's read from its pulse to AR and to its last R beat
  always_comb begin
    read_open_lines = '0;
    for (int unsigned slot = 0; slot < SLOTS_USED; slot++) begin
      if (read_open_q[slot]) begin
        read_open_lines[read_open_line_q[slot]] = 1'b1;
      end
      if (eng_mem_read_valid_i[slot]) begin
        read_open_lines[eng_mem_read_line_i[slot][LINE_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_open_q <= '0;
      reading_q   <= '0;
    end else begin
      if (ar_handshake) begin
        read_open_q[slot_id_t'(home_mem_ar_o.id)] <= 1'b0;
      end
      if (mem_eng_rdata_valid_o && mem_eng_rdata_o.last) begin
        reading_q[mem_eng_rdata_o.slot] <= 1'b0;
      end
      for (int unsigned slot = 0; slot < SLOTS_USED; slot++) begin
        if (eng_mem_read_valid_i[slot]) begin
          read_open_q[slot]      <= 1'b1;
          read_open_line_q[slot] <= eng_mem_read_line_i[slot][LINE_W-1:0];
          reading_q[slot]        <= 1'b1;
        end
      end
    end
  end

  // Pulse a read only for a slot whose last read has finished
  m_read_idle_slot :
  assume property (@(posedge clk_i) !rst_ni || ((eng_mem_read_valid_i & reading_q) == '0));

  // Return the eight R beats of a burst only after its AR
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_open_q <= '0;
      r_beat_q <= '0;
    end else begin
      if (mem_home_r_valid_i) begin
        r_beat_q[slot_id_t'(mem_home_r_i.id)] <= r_beat_q[slot_id_t'(mem_home_r_i.id)] + 1'b1;
        if (mem_home_r_i.last) begin
          r_open_q[slot_id_t'(mem_home_r_i.id)] <= 1'b0;
        end
      end
      if (ar_handshake) begin
        r_open_q[slot_id_t'(home_mem_ar_o.id)] <= 1'b1;
        r_beat_q[slot_id_t'(home_mem_ar_o.id)] <= '0;
      end
    end
  end

  m_r_after_ar :
  assume property (@(posedge clk_i) !mem_home_r_valid_i
      || (rst_ni && (32'(mem_home_r_i.id) < SLOTS_USED) && r_open_q[slot_id_t'(mem_home_r_i.id)]
          && (mem_home_r_i.last == (r_beat_q[slot_id_t'(mem_home_r_i.id)]
                                    == dword_t'(DWORDS - 1)))));

  // Decide no write of a line that a read still waits for
  m_no_write_over_read :
  assume property (@(posedge clk_i) !rst_ni
      || ((!evict_mem_write_valid_i || !read_open_lines[evict_mem_write_i.line[LINE_W-1:0]])
          && (!eng_mem_write_valid_i || !read_open_lines[eng_mem_write_i.line[LINE_W-1:0]])));

  // Give each source one write at a time, until its done pulse
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_write_q  <= '0;
      cache_write_q <= '0;
    end else begin
      slot_write_q  <= (slot_write_q & ~mem_eng_write_done_o)
          | (eng_mem_write_valid_i ? slot_mask_t'(1) << eng_mem_write_i.slot : '0);
      cache_write_q <= (cache_write_q & ~mem_cport_stage_done_o)
          | (evict_mem_write_valid_i ? CACHES'(1) << evict_mem_write_i.cache : '0);
    end
  end

  m_source_idle :
  assume property (@(posedge clk_i) !rst_ni
      || ((!evict_mem_write_valid_i || !cache_write_q[evict_mem_write_i.cache])
          && (!eng_mem_write_valid_i || !slot_write_q[eng_mem_write_i.slot])));

  // Answer B only after both the AW and the last W beat of the write
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_last_count_q <= '0;
    end else begin
      w_last_count_q <= w_last_count_q + tally_t'(w_last_handshake) - tally_t'(b_handshake);
    end
  end

  m_b_after_write :
  assume property (@(posedge clk_i) !mem_home_b_valid_i
      || ((b_push_q != b_pop_q) && (w_last_count_q != '0)));

  // Step the queue ring
  function automatic order_ptr_t ring_next(order_ptr_t pointer);
    return (pointer == order_ptr_t'(ORDER_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  // Keep decided writes in push order until their done pulse
  assign order_second = evict_mem_write_valid_i ? ring_next(order_push_q) : order_push_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      order_push_q <= '0;
      order_aw_q   <= '0;
      order_done_q <= '0;
    end else begin
      if (evict_mem_write_valid_i) begin
        order_q[order_push_q] <= evict_mem_write_i;
      end
      if (eng_mem_write_valid_i) begin
        order_q[order_second] <= eng_mem_write_i;
      end
      order_push_q <= eng_mem_write_valid_i ? ring_next(order_second) : order_second;
      if (aw_handshake) begin
        order_aw_q <= ring_next(order_aw_q);
      end
      if (done_any) begin
        order_done_q <= ring_next(order_done_q);
      end
    end
  end

  assign done_any = (mem_cport_stage_done_o != '0) || (mem_eng_write_done_o != '0);
  assign done_expected = order_q[order_done_q].from_slot
      ? (mem_cport_stage_done_o == '0)
        && (mem_eng_write_done_o == slot_mask_t'(1) << order_q[order_done_q].slot)
      : (mem_eng_write_done_o == '0)
        && (mem_cport_stage_done_o == CACHES'(1) << order_q[order_done_q].cache);

  // Count the writes of each line from push to B, with the AW lines in order for B
  always_comb begin
    line_writes_d = line_writes_q;
    if (evict_mem_write_valid_i) begin
      line_writes_d[evict_mem_write_i.line[LINE_W-1:0]] += tally_t'(1);
    end
    if (eng_mem_write_valid_i) begin
      line_writes_d[eng_mem_write_i.line[LINE_W-1:0]] += tally_t'(1);
    end
    if (b_handshake) begin
      line_writes_d[b_line_q[b_pop_q[2:0]]] -= tally_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      line_writes_q <= '0;
      b_push_q      <= '0;
      b_pop_q       <= '0;
    end else begin
      line_writes_q <= line_writes_d;
      if (aw_handshake) begin
        b_line_q[b_push_q[2:0]] <= aw_line;
        b_push_q <= b_push_q + 1'b1;
      end
      if (b_handshake) begin
        b_pop_q <= b_pop_q + 1'b1;
      end
    end
  end

  // Check the line of a read as it is chosen for AR
  assign issue_line = u_mem.read_line[u_mem.read_pick][LINE_W-1:0];

  always_comb begin
    issue_evict_hazard = 1'b0;
    for (int unsigned entry = 0; entry < EVICTS_USED; entry++) begin
      issue_evict_hazard |= evict_pending_valid_i[entry]
          && (evict_pending_line_i[entry][LINE_W-1:0] == issue_line);
    end
  end

  f_issue_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_mem.ar_load || (line_writes_q[issue_line] == '0));

  f_issue_no_eviction :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_mem.ar_load || !issue_evict_hazard);

  f_ar_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !home_mem_ar_valid_o || (line_writes_q[ar_line] == '0));

  // One AR per read pulse, for the slot's line
  f_ar_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !home_mem_ar_valid_o
      || ((32'(home_mem_ar_o.id) < SLOTS_USED) && read_open_q[slot_id_t'(home_mem_ar_o.id)]
          && (home_mem_ar_o.addr == {
      LINE_ADDR_W'(read_open_line_q[slot_id_t'(home_mem_ar_o.id)]), OFFSET_W'(0)
  })));

  f_ar_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !home_mem_ar_valid_o || !u_mem.read_pending_q[slot_id_t'(home_mem_ar_o.id)]);

  // One AW and one done pulse per write, in push order
  f_aw_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !home_mem_aw_valid_o
      || ((order_aw_q != order_push_q)
          && (home_mem_aw_o.addr == {order_q[order_aw_q].line, OFFSET_W'(0)})));

  // W may finish before AWREADY, so a done pulse can come ahead of its AW handshake
  f_done_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !done_any || ((order_done_q != order_push_q) && done_expected));

  f_write_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!evict_mem_write_valid_i || !u_mem.write_valid_q[u_mem.write_tail_q])
      && (!eng_mem_write_valid_i || !u_mem.write_valid_q[u_mem.write_second]));

  // Reach a read held back by a write, a read after its B, and a full B wait list
  c_read_held_by_write :
  cover property (@(posedge clk_i) rst_ni && (u_mem.read_pending_q != '0)
      && !u_mem.ar_load && (u_mem.wait_valid_q != '0) && (u_mem.write_valid_q == '0));

  always_ff @(posedge clk_i) begin
    b_seen_q      <= rst_ni && b_handshake;
    b_seen_line_q <= b_line_q[b_pop_q[2:0]];
  end

  c_read_after_b :
  cover property (@(posedge clk_i) rst_ni && u_mem.ar_load && b_seen_q
      && (b_seen_line_q == issue_line) && u_mem.read_pending_q[u_mem.read_pick]);

  c_read_held_by_eviction :
  cover property (@(posedge clk_i) rst_ni && (u_mem.read_pending_q != '0) && issue_evict_hazard
      && (line_writes_q == '0));

  c_two_writes_wait_b :
  cover property (@(posedge clk_i) rst_ni && (u_mem.wait_valid_q[1:0] == 2'b11) && done_any);

endmodule
