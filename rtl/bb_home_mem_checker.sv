// Home memory port checker

// The reset feeds both the flops and every disable iff, which Verilator reports as mixed use
/* verilator lint_off SYNCASYNCNET */
module bb_home_mem_checker
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    home_mem_ar_valid_o,
    input axi_ax_t home_mem_ar_o,
    input logic    mem_home_ar_ready_i,
    input logic    home_mem_aw_valid_o,
    input axi_ax_t home_mem_aw_o,
    input logic    mem_home_aw_ready_i,
    input logic    home_mem_w_valid_o,
    input axi_w_t  home_mem_w_o,
    input logic    mem_home_w_ready_i,
    input logic    mem_home_b_valid_i,
    // The response codes and the read data are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input axi_b_t  mem_home_b_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    home_mem_b_ready_o,

    input logic       [EVQ_ENTRIES-1:0] evict_pending_valid_i,
    input line_addr_t [EVQ_ENTRIES-1:0] evict_pending_line_i,
    input slot_mask_t                   eng_mem_read_valid_i,
    input line_addr_t [      SLOTS-1:0] eng_mem_read_line_i,
    input logic                         mem_eng_rdata_valid_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input mem_rdata_t                   mem_eng_rdata_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         evict_mem_write_valid_i,
    input mem_write_t                   evict_mem_write_i,
    input logic                         eng_mem_write_valid_i,
    input mem_write_t                   eng_mem_write_i,
    input logic       [     CACHES-1:0] mem_cport_stage_done_o,
    input slot_mask_t                   mem_eng_write_done_o,

    input logic                               ar_load,
    input slot_id_t                           read_pick,
    input line_addr_t [            SLOTS-1:0] read_line,
    input slot_mask_t                         read_pending_q,
    input slot_mask_t                         read_active_q,
    input logic       [WRITE_QUEUE_DEPTH-1:0] write_valid_q,
    input logic       [    WRITE_QUEUE_W-1:0] write_tail_q,
    input logic       [    WRITE_QUEUE_W-1:0] write_second
);

  localparam int unsigned SHADOW_W = 5;
  localparam int unsigned SHADOW = 1 << SHADOW_W;
  localparam int unsigned IN_FLIGHT_MAX = WRITE_QUEUE_DEPTH + 8;

  typedef logic [SHADOW_W-1:0] shadow_ptr_t;

  // Decided writes in push order, from push until B
  mem_write_t  [SHADOW-1:0] shadow_q;
  logic        [SHADOW-1:0] shadow_valid_q;
  shadow_ptr_t              push_ptr_q;
  shadow_ptr_t              aw_ptr_q;
  shadow_ptr_t              done_ptr_q;
  shadow_ptr_t              pop_ptr_q;
  shadow_ptr_t              second_ptr;
  shadow_ptr_t              in_flight;
  logic                     b_pop;
  dword_t                   w_beat_q;
  dword_t      [ SLOTS-1:0] rdata_beat_q;
  line_addr_t               issue_line;
  logic                     issue_write_hazard;
  logic                     issue_evict_hazard;
  logic                     issue_push_race;
  logic                     done_any;
  logic                     done_expected;
  logic                     ar_stall_q;
  logic                     aw_stall_q;
  logic                     w_stall_q;
  axi_ax_t                  ar_prev_q;
  axi_ax_t                  aw_prev_q;
  axi_w_t                   w_prev_q;
  slot_mask_t               ar_owed_q;
  line_addr_t  [ SLOTS-1:0] ar_owed_line_q;
  line_addr_t               ar_line;
  logic                     ar_write_hazard;
  logic                     push_over_read;

  assign second_ptr = push_ptr_q + shadow_ptr_t'(evict_mem_write_valid_i);
  assign b_pop = mem_home_b_valid_i && home_mem_b_ready_o && (pop_ptr_q != aw_ptr_q)
      && (mem_home_b_i.id == AXI_WRITE_ID);

  // Track the decided writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
      push_ptr_q     <= '0;
      aw_ptr_q       <= '0;
      done_ptr_q     <= '0;
      pop_ptr_q      <= '0;
    end else begin
      if (evict_mem_write_valid_i) begin
        shadow_q[push_ptr_q] <= evict_mem_write_i;
        shadow_valid_q[push_ptr_q] <= 1'b1;
      end
      if (eng_mem_write_valid_i) begin
        shadow_q[second_ptr] <= eng_mem_write_i;
        shadow_valid_q[second_ptr] <= 1'b1;
      end
      push_ptr_q <= second_ptr + shadow_ptr_t'(eng_mem_write_valid_i);
      if (home_mem_aw_valid_o && mem_home_aw_ready_i) begin
        aw_ptr_q <= aw_ptr_q + 1'b1;
      end
      if (done_any) begin
        done_ptr_q <= done_ptr_q + 1'b1;
      end
      if (b_pop) begin
        shadow_valid_q[pop_ptr_q] <= 1'b0;
        pop_ptr_q <= pop_ptr_q + 1'b1;
      end
    end
  end

  // Compare the issued read with every write and eviction of its line
  assign issue_line = read_line[read_pick];

  always_comb begin
    issue_write_hazard = 1'b0;
    issue_evict_hazard = 1'b0;
    for (int unsigned entry = 0; entry < SHADOW; entry++) begin
      issue_write_hazard |= shadow_valid_q[entry] && (shadow_q[entry].line == issue_line);
    end
    for (int unsigned entry = 0; entry < EVQ_ENTRIES; entry++) begin
      issue_evict_hazard |= evict_pending_valid_i[entry]
          && (evict_pending_line_i[entry] == issue_line);
    end
    issue_push_race = (evict_mem_write_valid_i && (evict_mem_write_i.line == issue_line))
        || (eng_mem_write_valid_i && (eng_mem_write_i.line == issue_line));
  end

  a_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_load |-> !issue_write_hazard && !issue_evict_hazard);

  // A write pushed in the cycle its line is read would not be seen by the read
  a_no_push_race :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_load |-> !issue_push_race);

  // Check that writes leave in decision order
  a_aw_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (home_mem_aw_valid_o && mem_home_aw_ready_i) |-> shadow_valid_q[aw_ptr_q]
      && (home_mem_aw_o.addr[PADDR_W-1:OFFSET_W] == shadow_q[aw_ptr_q].line));

  assign done_any = (mem_cport_stage_done_o != '0) || (mem_eng_write_done_o != '0);
  assign done_expected = shadow_q[done_ptr_q].from_slot
      ? (mem_cport_stage_done_o == '0)
        && (mem_eng_write_done_o == slot_mask_t'(1) << shadow_q[done_ptr_q].slot)
      : (mem_eng_write_done_o == '0)
        && (mem_cport_stage_done_o == CACHES'(1) << shadow_q[done_ptr_q].cache);

  a_done_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_any |-> shadow_valid_q[done_ptr_q] && done_expected);

  assign in_flight = push_ptr_q - pop_ptr_q;

  a_in_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(in_flight) <= IN_FLIGHT_MAX);

  a_write_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!evict_mem_write_valid_i || !write_valid_q[write_tail_q])
      && (!eng_mem_write_valid_i || !write_valid_q[write_second]));

  // Check the AXI handshakes against the payloads of the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_stall_q <= 1'b0;
      aw_stall_q <= 1'b0;
      w_stall_q  <= 1'b0;
    end else begin
      ar_stall_q <= home_mem_ar_valid_o && !mem_home_ar_ready_i;
      aw_stall_q <= home_mem_aw_valid_o && !mem_home_aw_ready_i;
      w_stall_q  <= home_mem_w_valid_o && !mem_home_w_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_prev_q <= home_mem_ar_o;
    aw_prev_q <= home_mem_aw_o;
    w_prev_q  <= home_mem_w_o;
  end

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_stall_q |-> home_mem_ar_valid_o && (home_mem_ar_o == ar_prev_q));

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_stall_q |-> home_mem_aw_valid_o && (home_mem_aw_o == aw_prev_q));

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_stall_q |-> home_mem_w_valid_o && (home_mem_w_o == w_prev_q));

  a_ar_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_mem_ar_valid_o |-> (home_mem_ar_o.id < axi_id_t'(SLOTS))
      && (home_mem_ar_o.addr[OFFSET_W-1:0] == '0) && (home_mem_ar_o.len == AXI_LEN_LINE)
      && (home_mem_ar_o.size == AXI_SIZE_DWORD) && (home_mem_ar_o.burst == AXI_BURST_INCR)
      && !home_mem_ar_o.lock && (home_mem_ar_o.cache == AXI_CACHE_NORMAL)
      && (home_mem_ar_o.prot == '0));

  a_aw_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_mem_aw_valid_o |-> (home_mem_aw_o.id == AXI_WRITE_ID)
      && (home_mem_aw_o.addr[OFFSET_W-1:0] == '0) && (home_mem_aw_o.len == AXI_LEN_LINE)
      && (home_mem_aw_o.size == AXI_SIZE_DWORD) && (home_mem_aw_o.burst == AXI_BURST_INCR)
      && !home_mem_aw_o.lock && (home_mem_aw_o.cache == AXI_CACHE_NORMAL)
      && (home_mem_aw_o.prot == '0));

  // Check W framing, eight full beats with the last marked
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (home_mem_w_valid_o && mem_home_w_ready_i) begin
      w_beat_q <= w_beat_q + 1'b1;
    end
  end

  a_w_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_mem_w_valid_o |-> (home_mem_w_o.strb == '1)
      && (home_mem_w_o.last == (w_beat_q == dword_t'(DWORDS - 1))));

  // Check the read side
  a_read_pulse_idle_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (eng_mem_read_valid_i & (read_pending_q | read_active_q)) == '0);

  a_ar_idle_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_load |-> !read_active_q[read_pick]);

  // Follow each read pulse to its AR handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_owed_q <= '0;
    end else begin
      if (home_mem_ar_valid_o && mem_home_ar_ready_i) begin
        ar_owed_q[slot_id_t'(home_mem_ar_o.id)] <= 1'b0;
      end
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (eng_mem_read_valid_i[slot]) begin
          ar_owed_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (eng_mem_read_valid_i[slot]) begin
        ar_owed_line_q[slot] <= eng_mem_read_line_i[slot];
      end
    end
  end

  a_read_one_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_mem_ar_valid_o |-> ar_owed_q[slot_id_t'(home_mem_ar_o.id)]
      && !read_pending_q[slot_id_t'(home_mem_ar_o.id)]
      && (home_mem_ar_o.addr == {ar_owed_line_q[slot_id_t'(home_mem_ar_o.id)], OFFSET_W'(0)}));

  // Compare a presented AR, and every decided write, with the open reads and writes
  assign ar_line = home_mem_ar_o.addr[PADDR_W-1:OFFSET_W];

  always_comb begin
    ar_write_hazard = 1'b0;
    push_over_read  = 1'b0;
    for (int unsigned entry = 0; entry < SHADOW; entry++) begin
      ar_write_hazard |= shadow_valid_q[entry] && (shadow_q[entry].line == ar_line);
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (ar_owed_q[slot] || eng_mem_read_valid_i[slot]) begin
        push_over_read |= evict_mem_write_valid_i && (evict_mem_write_i.line
            == (eng_mem_read_valid_i[slot] ? eng_mem_read_line_i[slot] : ar_owed_line_q[slot]));
        push_over_read |= eng_mem_write_valid_i && (eng_mem_write_i.line
            == (eng_mem_read_valid_i[slot] ? eng_mem_read_line_i[slot] : ar_owed_line_q[slot]));
      end
    end
  end

  a_ar_valid_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) home_mem_ar_valid_o |-> !ar_write_hazard);

  // The memory port relies on no write being decided for a line whose read has no AR handshake yet
  a_no_write_over_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_over_read);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_beat_q <= '0;
    end else if (mem_eng_rdata_valid_o) begin
      rdata_beat_q[mem_eng_rdata_o.slot] <= mem_eng_rdata_o.beat + 1'b1;
    end
  end

  a_rdata_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_eng_rdata_valid_o |-> (mem_eng_rdata_o.beat == rdata_beat_q[mem_eng_rdata_o.slot])
      && (mem_eng_rdata_o.last == (mem_eng_rdata_o.beat == dword_t'(DWORDS - 1))));

endmodule

bind bb_home_mem bb_home_mem_checker u_home_mem_checker (.*);
