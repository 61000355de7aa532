// Bushbaby home snoop sequencer

module bb_home_snoop_seq
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Cache state
    input logic reset_i,
    input logic detached_i,
    input logic lost_i,

    // Snoops asked for by the slots
    input logic                   enq_valid_i,
    input slot_id_t               enq_slot_i,
    input line_addr_t             enq_line_i,
    input snp_msg_e               enq_msg_i,
    input line_addr_t [SLOTS-1:0] slot_line_i,
    input snp_msg_e   [SLOTS-1:0] slot_msg_i,

    // SNP egress
    output logic      snp_valid_o,
    output snp_flit_t snp_o,
    input  logic      snp_ready_i,

    // SRSP ingress and routing
    input  logic       srsp_valid_i,
    input  srsp_flit_t srsp_i,
    output logic       rsp_valid_o,
    output slot_id_t   rsp_slot_o,
    output srsp_flit_t rsp_o,
    output logic       rsp_kill_o,
    output logic       protocol_error_o,

    // A snoop is outstanding or waiting
    output logic busy_o
);

  localparam int unsigned COUNT_W = SLOT_W + 1;

  slot_id_t   [  SLOTS-1:0] queue_q;
  slot_id_t                 read_q;
  slot_id_t                 write_q;
  logic       [COUNT_W-1:0] count_q;
  logic                     open_q;
  slot_id_t                 slot_q;
  line_addr_t               line_q;
  snp_msg_e                 msg_q;

  logic                     queued;
  logic                     head_valid;
  slot_id_t                 head_slot;
  slot_id_t                 queue_slot;
  line_addr_t               queue_line;
  line_addr_t               head_line;
  snp_msg_e                 head_msg;
  logic                     skip;
  logic                     issue;
  logic                     send;
  logic                     push;
  logic                     pop;
  logic                     match;
  logic                     kill;
  logic                     skip_answer;
  srsp_flit_t               fixed;
  logic                     misfit;

  // Report an open or queued snoop, from flops only
  // A snoop issued straight from the enqueue shows here from the next cycle, so the eviction
  // path also waits for the cache to be marked detached.
  assign busy_o      = open_q || (count_q != '0);

  // Serve the oldest waiting slot, or a new one straight away
  // The line and kind of a new one come with it, so the lookup reaches the SNP flit late.
  assign queued      = count_q != '0;
  assign head_valid  = queued || enq_valid_i;
  assign queue_slot  = queue_q[read_q];
  assign queue_line  = slot_line_i[queue_slot];
  assign head_slot   = queued ? queue_slot : enq_slot_i;
  assign head_line   = queued ? queue_line : enq_line_i;
  assign head_msg    = queued ? slot_msg_i[queue_slot] : enq_msg_i;

  // A cache that has detached or is in endpoint reset is not snooped; its answer is Invalid
  // That answer comes from the queue only, so it never meets the lookup that asked for it. It
  // carries the kill mark when the cache has lost its lines, so its slot knows the owner is gone.
  assign skip        = reset_i || detached_i;
  assign issue       = !open_q && head_valid && (skip ? queued : snp_ready_i);
  assign send        = issue && !skip;
  assign skip_answer = issue && skip;

  assign pop         = issue && queued;
  assign push        = enq_valid_i && !(issue && !queued);

  // Queue of waiting slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_q <= write_q + 1'b1;
      end
      if (pop) begin
        read_q <= read_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[write_q] <= enq_slot_i;
    end
  end

  // Match a response to the open snoop
  assign match = srsp_valid_i && open_q && (srsp_i.line == line_q);

  // An endpoint reset cuts the open snoop short
  // Its answer will never come, so the slot is told Invalid with a kill mark.
  assign kill  = open_q && reset_i && !srsp_valid_i;

  // Treat an answer that a SnpInvalid does not allow as its invalidating form
  always_comb begin
    fixed  = srsp_i;
    misfit = 1'b0;
    if (msg_q == SNP_INVALID) begin
      if (srsp_i.msg == SRSP_SHARED) begin
        fixed.msg = SRSP_INVALID;
        misfit    = 1'b1;
      end else if (srsp_i.msg == SRSP_OWNED_DATA) begin
        fixed.msg = SRSP_INVALID_DATA;
        misfit    = 1'b1;
      end
    end
  end

  // Open snoop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (send) begin
      open_q <= 1'b1;
    end else if ((match && srsp_i.last) || kill) begin
      open_q <= 1'b0;
    end
  end

  // Slot, line and kind of the open snoop, read only while it is open
  always_ff @(posedge clk_i) begin
    if (send) begin
      slot_q <= head_slot;
      line_q <= head_line;
      msg_q  <= head_msg;
    end
  end

  // SNP flit
  assign snp_valid_o = send;
  assign snp_o.msg   = head_msg;
  assign snp_o.line  = head_line;

  // Route the answer to its slot
  // A skipped snoop always comes from the queue, so it answers for the queue's head. Beat and data
  // pass without the line match, because a slot reads them only with a data message.
  always_comb begin
    rsp_valid_o = match || kill || skip_answer;
    rsp_slot_o  = skip_answer ? queue_slot : slot_q;
    rsp_kill_o  = kill || (skip_answer && (reset_i || lost_i));
    rsp_o       = fixed;
    if (!match) begin
      rsp_o.msg  = SRSP_INVALID;
      rsp_o.line = skip_answer ? queue_line : line_q;
      rsp_o.last = 1'b1;
    end
  end

  // A response with no open snoop or another line is dropped
  assign protocol_error_o = (srsp_valid_i && !match) || (match && misfit);

endmodule
