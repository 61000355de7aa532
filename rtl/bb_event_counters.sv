// Event counters

module bb_event_counters
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
#(
    localparam int unsigned COUNTERS = $bits(events_t)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  events_t                                   unit_cnt_events_i,
    input  logic    [COUNTERS-1:0]                    regs_cnt_clear_i,
    output logic    [COUNTERS-1:0][EVENT_COUNT_W-1:0] cnt_regs_count_o
);

  logic [COUNTERS-1:0] event_pulse;

  // Order the pulses by counter index
  assign event_pulse = {
    unit_cnt_events_i.mshr_full,
    unit_cnt_events_i.fill_flit,
    unit_cnt_events_i.evict_clean,
    unit_cnt_events_i.writeback,
    unit_cnt_events_i.snoop_data,
    unit_cnt_events_i.snoop_filtered,
    unit_cnt_events_i.snoop,
    unit_cnt_events_i.load_bank_read,
    unit_cnt_events_i.phased_load,
    unit_cnt_events_i.miss,
    unit_cnt_events_i.load_hit,
    unit_cnt_events_i.store,
    unit_cnt_events_i.load
  };

  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    logic [EVENT_COUNT_W-1:0] count_q;
    logic                     count_en;

    // Count and wrap; a clear wins over a pulse in the same cycle
    assign count_en = regs_cnt_clear_i[index] || event_pulse[index];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (count_en) begin
        count_q <= regs_cnt_clear_i[index] ? '0 : count_q + 1'b1;
      end
    end

    assign cnt_regs_count_o[index] = count_q;
  end

endmodule
