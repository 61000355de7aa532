// Replay queue formal harness

module bb_replay_queue_formal
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic    clk_i,
    input logic    pop_i,
    input logic    cancel_push_i,
    input access_t cancel_access_i,
    input logic    divert_push_i,
    input access_t divert_access_i,
    input logic    follow_push_i,
    input access_t follow_access_i
);

  localparam int unsigned COUNT_W = $clog2(REPLAY_DEPTH + 1);

  logic                       init_q = 1'b1;
  logic                       rst_ni;
  logic                       head_valid_o;
  access_t                    head_o;
  logic                       empty_next_o;
  logic                       overflow_o;

  access_t [REPLAY_DEPTH-1:0] order_q;
  logic    [     COUNT_W-1:0] order_count_q;
  access_t [             4:0] line_up;
  logic    [             2:0] pushes;
  logic    [             2:0] kept;
  logic    [             2:0] total;

  // Reset in the first cycle only
  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  bb_replay_queue u_replay_queue (.*);

  // Tag each access by its id alone
  m_id_only :
  assume property (@(posedge clk_i)
      (cancel_access_i == access_t'(cancel_access_i.id))
      && (divert_access_i == access_t'(divert_access_i.id))
      && (follow_access_i == access_t'(follow_access_i.id)));

  // Follow the pipeline's push rules
  assign pushes = 3'(cancel_push_i) + 3'(divert_push_i) + 3'(follow_push_i);
  assign kept   = 3'(order_count_q) - 3'(pop_i && (order_count_q != '0));
  assign total  = kept + pushes;

  m_pop_needs_head :
  assume property (@(posedge clk_i) !pop_i || head_valid_o);

  m_follow_needs_divert :
  assume property (@(posedge clk_i) !follow_push_i || divert_push_i);

  m_cancel_alone :
  assume property (@(posedge clk_i) !(cancel_push_i && divert_push_i));

  m_room :
  assume property (@(posedge clk_i) total <= 3'(REPLAY_DEPTH));

  // Shadow the queue, pushed accesses ahead of the waiting ones
  always_comb begin
    int unsigned next;
    line_up = '0;
    next    = 0;
    if (cancel_push_i) begin
      line_up[next] = cancel_access_i;
      next++;
    end
    if (divert_push_i) begin
      line_up[next] = divert_access_i;
      next++;
    end
    if (follow_push_i) begin
      line_up[next] = follow_access_i;
      next++;
    end
    for (int unsigned i = 0; i < REPLAY_DEPTH; i++) begin
      if (pop_i ? (i + 1 < order_count_q) : (i < order_count_q)) begin
        line_up[next] = pop_i ? order_q[(i+1)%REPLAY_DEPTH] : order_q[i];
        next++;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      order_count_q <= '0;
    end else begin
      order_count_q <= COUNT_W'(total);
      for (int unsigned i = 0; i < REPLAY_DEPTH; i++) begin
        order_q[i] <= line_up[i];
      end
    end
  end

  // Never overflows
  f_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !overflow_o);

  // Order kept
  f_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (head_valid_o == (order_count_q != '0)) && (!head_valid_o || (head_o == order_q[0])));

  f_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (order_count_q != COUNT_W'(REPLAY_DEPTH))
      || (u_replay_queue.entry_q[1] == order_q[1]));

  f_empty_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      empty_next_o == (total == '0));

  // Reach a full queue that pops and takes a push together
  c_full_pop_push :
  cover property (@(posedge clk_i) rst_ni && (order_count_q == COUNT_W'(REPLAY_DEPTH)) && pop_i
      && cancel_push_i && (head_o != u_replay_queue.entry_q[1]));

endmodule
