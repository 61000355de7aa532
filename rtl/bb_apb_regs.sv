// APB register file

module bb_apb_regs
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
#(
    localparam int unsigned COUNTERS = $bits(events_t),
    localparam int unsigned ERRORS   = $bits(errors_t)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                    apb_regs_psel_i,
    input  logic                    apb_regs_penable_i,
    input  logic                    apb_regs_pwrite_i,
    input  logic [  APB_ADDR_W-1:0] apb_regs_paddr_i,
    input  logic [  APB_DATA_W-1:0] apb_regs_pwdata_i,
    input  logic [APB_DATA_W/8-1:0] apb_regs_pstrb_i,
    output logic                    regs_apb_pready_o,
    output logic [  APB_DATA_W-1:0] regs_apb_prdata_o,
    output logic                    regs_apb_pslverr_o,

    input  logic pwr_regs_attaching_i,
    input  logic pwr_regs_attached_i,
    input  logic pwr_regs_flushing_i,
    input  logic pwr_regs_detaching_i,
    input  logic pwr_regs_detached_i,
    output logic regs_pwr_flush_o,
    output logic regs_pwr_power_down_o,
    output logic regs_pwr_attach_o,
    output logic regs_pwr_clock_override_o,

    input  errors_t unit_regs_errors_i,
    output logic    regs_irq_o,

    input  logic [COUNTERS-1:0][EVENT_COUNT_W-1:0] cnt_regs_count_i,
    output logic [COUNTERS-1:0]                    regs_cnt_clear_o
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERROR = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT_CLEAR = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT_BASE = 12'h100;
  localparam int unsigned COUNT_INDEX_W = 6;

  // Field positions
  localparam int unsigned CTRL_CLOCK_OVERRIDE = 0;
  localparam int unsigned CTRL_IRQ_ENABLE = 8;
  localparam int unsigned CMD_FLUSH = 0;
  localparam int unsigned CMD_POWER_DOWN = 1;
  localparam int unsigned CMD_ATTACH = 2;
  localparam int unsigned CMD_BITS = 3;

  logic                     access_start;
  logic                     access_write;
  logic                     access_read;
  logic [   APB_DATA_W-1:0] byte_mask;
  logic [   APB_DATA_W-1:0] write_data;
  logic                     hit_id;
  logic                     hit_ctrl;
  logic                     hit_status;
  logic                     hit_cmd;
  logic                     hit_error;
  logic                     hit_count_clear;
  logic                     hit_count;
  logic [COUNT_INDEX_W-1:0] count_index;
  logic                     mapped;
  logic [     CMD_BITS-1:0] command;
  logic                     command_legal;
  logic                     command_error;
  logic [   APB_DATA_W-1:0] status_word;
  logic [   APB_DATA_W-1:0] read_data;
  logic                     pslverr_d;

  logic                     pready_q;
  logic [   APB_DATA_W-1:0] prdata_q;
  logic                     pslverr_q;
  logic                     clock_override_q;
  logic [       ERRORS-1:0] irq_enable_q;
  logic                     ctrl_en;
  logic [       ERRORS-1:0] error_q;
  logic [       ERRORS-1:0] error_clear;
  logic [       ERRORS-1:0] error_d;
  logic                     irq_q;

  // Decode in the first cycle of the access phase and answer with PREADY in the next one, so
  // that PRDATA, PSLVERR and PREADY all come from flops and a setup phase seen in reset is
  // harmless.
  assign access_start = apb_regs_psel_i && apb_regs_penable_i && !pready_q;
  assign access_write = access_start && apb_regs_pwrite_i;
  assign access_read  = access_start && !apb_regs_pwrite_i;

  // Expand the byte strobes
  always_comb begin
    for (int unsigned lane = 0; lane < APB_DATA_W / 8; lane++) begin
      byte_mask[lane*8+:8] = {8{apb_regs_pstrb_i[lane]}};
    end
  end

  assign write_data = apb_regs_pwdata_i & byte_mask;

  // Decode the address
  assign hit_id = apb_regs_paddr_i == ADDR_ID;
  assign hit_ctrl = apb_regs_paddr_i == ADDR_CTRL;
  assign hit_status = apb_regs_paddr_i == ADDR_STATUS;
  assign hit_cmd = apb_regs_paddr_i == ADDR_CMD;
  assign hit_error = apb_regs_paddr_i == ADDR_ERROR;
  assign hit_count_clear = apb_regs_paddr_i == ADDR_COUNT_CLEAR;
  assign count_index = apb_regs_paddr_i[2+:COUNT_INDEX_W];
  assign hit_count = (apb_regs_paddr_i[APB_ADDR_W-1:8] == ADDR_COUNT_BASE[APB_ADDR_W-1:8])
                  && (apb_regs_paddr_i[1:0] == 2'b00)
                  && (32'(count_index) < COUNTERS);
  assign mapped = hit_id || hit_ctrl || hit_status || hit_cmd || hit_error || hit_count_clear
               || hit_count;

  // Check the command against the current state
  assign command = write_data[CMD_FLUSH+:CMD_BITS];

  always_comb begin
    case (command)
      3'b000: command_legal = 1'b1;
      3'b001, 3'b010: command_legal = pwr_regs_attached_i && !pwr_regs_flushing_i;
      3'b100: command_legal = pwr_regs_detached_i;
      default: command_legal = 1'b0;
    endcase
  end

  assign command_error = access_write && hit_cmd && !command_legal;
  assign pslverr_d = access_start && (!mapped || command_error);

  // Issue commands
  assign regs_pwr_flush_o = access_write && hit_cmd && command_legal && command[CMD_FLUSH];
  assign regs_pwr_power_down_o = access_write && hit_cmd && command_legal
                              && command[CMD_POWER_DOWN];
  assign regs_pwr_attach_o = access_write && hit_cmd && command_legal && command[CMD_ATTACH];

  // Clear counters
  assign regs_cnt_clear_o = (access_write && hit_count_clear) ? write_data[COUNTERS-1:0] : '0;

  // Assemble the status word
  always_comb begin
    status_word    = '0;
    status_word[0] = pwr_regs_attaching_i;
    status_word[1] = pwr_regs_attached_i;
    status_word[2] = pwr_regs_flushing_i;
    status_word[3] = pwr_regs_detaching_i;
    status_word[4] = pwr_regs_detached_i;
    status_word[5] = pwr_regs_attaching_i || pwr_regs_flushing_i || pwr_regs_detaching_i;
  end

  // Select the read data
  always_comb begin
    read_data = '0;
    if (hit_id) begin
      read_data = BLOCK_ID;
    end
    if (hit_ctrl) begin
      read_data[CTRL_CLOCK_OVERRIDE] = clock_override_q;
      read_data[CTRL_IRQ_ENABLE+:ERRORS] = irq_enable_q;
    end
    if (hit_status) begin
      read_data = status_word;
    end
    if (hit_error) begin
      read_data[ERRORS-1:0] = error_q;
    end
    if (hit_count) begin
      read_data = cnt_regs_count_i[count_index];
    end
  end

  // APB response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= access_start;
      pslverr_q <= pslverr_d;
      if (access_read) begin
        prdata_q <= mapped ? read_data : '0;
      end
    end
  end

  assign regs_apb_pready_o = pready_q;
  assign regs_apb_prdata_o = prdata_q;
  assign regs_apb_pslverr_o = pslverr_q;

  // Control register
  assign ctrl_en = access_write && hit_ctrl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_override_q <= 1'b0;
      irq_enable_q     <= '0;
    end else if (ctrl_en) begin
      if (apb_regs_pstrb_i[CTRL_CLOCK_OVERRIDE/8]) begin
        clock_override_q <= write_data[CTRL_CLOCK_OVERRIDE];
      end
      if (apb_regs_pstrb_i[CTRL_IRQ_ENABLE/8]) begin
        irq_enable_q <= write_data[CTRL_IRQ_ENABLE+:ERRORS];
      end
    end
  end

  assign regs_pwr_clock_override_o = clock_override_q;

  // Sticky errors; a new error wins over a clear in the same cycle
  assign error_clear = (access_write && hit_error) ? write_data[ERRORS-1:0] : '0;
  assign error_d = (error_q & ~error_clear) | ERRORS'(unit_regs_errors_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      error_q <= error_d;
      irq_q   <= |(error_d & irq_enable_q);
    end
  end

  assign regs_irq_o = irq_q;

endmodule
