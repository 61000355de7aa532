// Home register checker

// The reset feeds both the flops and every disable iff, which Verilator reports as mixed use
/* verilator lint_off SYNCASYNCNET */
module bb_home_regs_checker
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  apb_regs_psel_i,
    input logic                  apb_regs_penable_i,
    input logic                  apb_regs_pwrite_i,
    input logic [APB_ADDR_W-1:0] apb_regs_paddr_i,
    input logic [APB_DATA_W-1:0] apb_regs_pwdata_i,
    input logic                  regs_apb_pready_o,
    input logic [APB_DATA_W-1:0] regs_apb_prdata_o,
    input logic                  regs_apb_pslverr_o,
    input logic                  regs_irq_o,

    input logic       access_start,
    input logic       mapped,
    input logic [3:0] error_q,
    input logic [3:0] irq_enable_q,
    input logic       error_port_valid_q,

    input lost_count_t                              dir_regs_lost_count_i,
    input engine_events_t                           eng_regs_events_i,
    input logic           [14:0]                    count_clear,
    input logic           [14:0][EVENT_COUNT_W-1:0] count_q
);

  localparam int unsigned COUNT_LINE_LOST = 14;
  localparam int unsigned ERROR_LINE_LOST = 3;

  logic                  start_q;
  logic                  mapped_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic                  pwrite_q;
  logic [APB_DATA_W-1:0] pwdata_q;

  // Check the one-wait-state answer
  a_pready_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) regs_apb_pready_o == start_q);

  a_pready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      regs_apb_pready_o |-> apb_regs_psel_i && apb_regs_penable_i);

  a_pready_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) regs_apb_pready_o |=> !regs_apb_pready_o);

  a_pslverr_with_pready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) regs_apb_pslverr_o |-> regs_apb_pready_o);

  // Keep the request of the first access cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= access_start;
    end
  end

  always_ff @(posedge clk_i) begin
    mapped_q <= mapped;
    paddr_q  <= apb_regs_paddr_i;
    pwrite_q <= apb_regs_pwrite_i;
    pwdata_q <= apb_regs_pwdata_i;
  end

  a_pslverr_unmapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_q |-> regs_apb_pslverr_o == !mapped_q);

  // The request must stay put until PREADY
  a_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_q |-> (apb_regs_paddr_i == paddr_q) && (apb_regs_pwrite_i == pwrite_q)
      && (!apb_regs_pwrite_i || (apb_regs_pwdata_i == pwdata_q)));

  a_prdata_unmapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (regs_apb_pready_o && regs_apb_pslverr_o && !apb_regs_pwrite_i)
      |-> regs_apb_prdata_o == '0);

  // Check the interrupt and the error port
  a_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) regs_irq_o == |(error_q & irq_enable_q));

  // Event fields counted elsewhere
  wire unused_events;
  assign unused_events = ^{eng_regs_events_i.snoops_sent, eng_regs_events_i.no_snoop,
                           eng_regs_events_i.back_invalidate, eng_regs_events_i.cache_to_cache};

  // Check that lost lines set the error and step their counter by their number
  a_line_lost_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dir_regs_lost_count_i != '0) || eng_regs_events_i.line_lost |=> error_q[ERROR_LINE_LOST]);

  a_line_lost_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !count_clear[COUNT_LINE_LOST] |=> count_q[COUNT_LINE_LOST] == $past(
      count_q[COUNT_LINE_LOST] + EVENT_COUNT_W'(dir_regs_lost_count_i)
      + EVENT_COUNT_W'(eng_regs_events_i.line_lost)
  ));

  a_error_port_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_port_valid_q |-> error_q[0]);

endmodule

bind bb_home_regs bb_home_regs_checker u_home_regs_checker (.*);
