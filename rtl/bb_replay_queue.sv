// Two-entry in-order replay queue

module bb_replay_queue
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entries leave for S0 from the head
    output logic    head_valid_o,
    output access_t head_o,
    input  logic    pop_i,

    // Entries return oldest first: a cancelled atomic, the diverted S1 op, then its S0 follower
    input  logic    cancel_push_i,
    input  access_t cancel_access_i,
    input  logic    divert_push_i,
    input  access_t divert_access_i,
    input  logic    follow_push_i,
    input  access_t follow_access_i,

    output logic empty_next_o,
    output logic overflow_o
);

  localparam int unsigned COUNT_W = $clog2(REPLAY_DEPTH + 1);
  localparam int unsigned CANDIDATES = REPLAY_DEPTH + 3;

  access_t [REPLAY_DEPTH-1:0] entry_q;
  access_t [REPLAY_DEPTH-1:0] entry_d;
  logic    [     COUNT_W-1:0] count_q;
  logic    [     COUNT_W-1:0] count_d;
  logic                       update;

  access_t [  CANDIDATES-1:0] candidate;
  logic    [  CANDIDATES-1:0] candidate_valid;

  // Line up the survivors in age order
  always_comb begin
    candidate[0]       = cancel_access_i;
    candidate_valid[0] = cancel_push_i;
    candidate[1]       = divert_access_i;
    candidate_valid[1] = divert_push_i;
    candidate[2]       = follow_access_i;
    candidate_valid[2] = follow_push_i;
    for (int unsigned i = 0; i < REPLAY_DEPTH; i++) begin
      if (pop_i) begin
        candidate[3+i]       = (i + 1 < REPLAY_DEPTH) ? entry_q[i+1] : entry_q[i];
        candidate_valid[3+i] = (i + 1) < count_q;
      end else begin
        candidate[3+i]       = entry_q[i];
        candidate_valid[3+i] = i < count_q;
      end
    end
  end

  // Compact them into the entries
  always_comb begin
    entry_d    = entry_q;
    count_d    = '0;
    overflow_o = 1'b0;
    for (int unsigned i = 0; i < CANDIDATES; i++) begin
      if (candidate_valid[i]) begin
        if (count_d < COUNT_W'(REPLAY_DEPTH)) begin
          entry_d[count_d] = candidate[i];
          count_d          = count_d + 1'b1;
        end else begin
          overflow_o = 1'b1;
        end
      end
    end
  end

  assign update = pop_i || cancel_push_i || divert_push_i || follow_push_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (update) begin
      count_q <= count_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (update) begin
      entry_q <= entry_d;
    end
  end

  assign head_valid_o = count_q != '0;
  assign head_o       = entry_q[0];
  assign empty_next_o = update ? (count_d == '0) : (count_q == '0);

endmodule
