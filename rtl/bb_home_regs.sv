// Home APB registers

module bb_home_regs
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                    apb_regs_psel_i,
    input  logic                    apb_regs_penable_i,
    input  logic                    apb_regs_pwrite_i,
    input  logic [  APB_ADDR_W-1:0] apb_regs_paddr_i,
    input  logic [  APB_DATA_W-1:0] apb_regs_pwdata_i,
    input  logic [APB_DATA_W/8-1:0] apb_regs_pstrb_i,
    // Every access is allowed whatever its protection type
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] apb_regs_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    regs_apb_pready_o,
    output logic [  APB_DATA_W-1:0] regs_apb_prdata_o,
    output logic                    regs_apb_pslverr_o,

    // Status
    input logic                     dir_regs_init_done_i,
    input logic        [CACHES-1:0] cport_regs_link_up_i,
    input logic                     io_regs_link_up_i,
    input logic        [CACHES-1:0] evict_regs_detached_i,
    input logic        [CACHES-1:0] evict_regs_scrubbing_i,
    input lost_count_t              dir_regs_lost_count_i,
    input logic                     eng_regs_busy_i,

    // Events
    input table_events_t  tbl_regs_events_i,
    input engine_events_t eng_regs_events_i,
    input evict_events_t  evict_regs_events_i,
    input mem_events_t    mem_regs_events_i,

    // Errors
    input  logic            [CACHES-1:0] cport_regs_protocol_error_i,
    input  logic                         io_regs_protocol_error_i,
    input  protocol_error_t              tbl_regs_protocol_error_i,
    input  protocol_error_t              eng_regs_protocol_error_i,
    input  protocol_error_t              evict_regs_protocol_error_i,
    input  logic                         mem_regs_read_error_i,
    input  logic                         mem_regs_write_error_i,
    output logic                         regs_irq_o
);

  localparam int unsigned COUNTERS = 15;
  localparam int unsigned ERRORS = 4;
  localparam int unsigned COUNT_INDEX_W = 6;
  localparam int unsigned STEP_W = DIR_WAY_W + 1;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERROR = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERROR_PORT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT_CLEAR = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT_BASE = 12'h100;

  // Field positions
  localparam int unsigned STATUS_LINK_UP = 0;
  localparam int unsigned STATUS_DETACHED = 4;
  localparam int unsigned STATUS_SCRUBBING = 8;
  localparam int unsigned STATUS_IO_LINK_UP = 12;
  localparam int unsigned STATUS_READY = 16;
  localparam int unsigned STATUS_BUSY = 17;
  localparam int unsigned ERROR_PROTOCOL = 0;
  localparam int unsigned ERROR_MEM_READ = 1;
  localparam int unsigned ERROR_MEM_WRITE = 2;
  localparam int unsigned ERROR_LINE_LOST = 3;
  localparam int unsigned ERROR_PORT_VALID = 8;

  // Counter indices
  localparam int unsigned COUNT_READ_SHARED = 0;
  localparam int unsigned COUNT_READ_UNIQUE = 1;
  localparam int unsigned COUNT_UPGRADE = 2;
  localparam int unsigned COUNT_ATOMIC = 3;
  localparam int unsigned COUNT_READ_ONCE = 4;
  localparam int unsigned COUNT_WRITE_UNIQUE = 5;
  localparam int unsigned COUNT_WRITEBACK = 6;
  localparam int unsigned COUNT_EVICT_CLEAN = 7;
  localparam int unsigned COUNT_SNOOPS = 8;
  localparam int unsigned COUNT_NO_SNOOP = 9;
  localparam int unsigned COUNT_BACK_INVALIDATE = 10;
  localparam int unsigned COUNT_MEM_READ = 11;
  localparam int unsigned COUNT_MEM_WRITE = 12;
  localparam int unsigned COUNT_CACHE_TO_CACHE = 13;
  localparam int unsigned COUNT_LINE_LOST = 14;

  typedef logic [EVENT_COUNT_W-1:0] count_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [PORTS-1:0] port_mask_t;

  logic                           access_start;
  logic                           access_write;
  logic                           access_read;
  logic       [   APB_DATA_W-1:0] byte_mask;
  // No register takes write data above bit 14
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [   APB_DATA_W-1:0] write_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           hit_id;
  logic                           hit_ctrl;
  logic                           hit_status;
  logic                           hit_error;
  logic                           hit_error_port;
  logic                           hit_count_clear;
  logic                           hit_count;
  logic       [COUNT_INDEX_W-1:0] count_index;
  logic                           mapped;
  logic       [   APB_DATA_W-1:0] status_word;
  logic       [   APB_DATA_W-1:0] read_data;

  logic                           pready_q;
  logic       [   APB_DATA_W-1:0] prdata_q;
  logic                           pslverr_q;
  logic                           ctrl_en;
  logic       [       ERRORS-1:0] irq_enable_q;
  logic       [       ERRORS-1:0] irq_enable_d;
  logic       [       ERRORS-1:0] error_q;
  logic       [       ERRORS-1:0] error_set;
  logic       [       ERRORS-1:0] error_clear;
  logic       [       ERRORS-1:0] error_d;
  logic                           irq_q;

  port_mask_t                     protocol_ports;
  logic                           protocol_any;
  port_id_t                       protocol_first;
  logic                           error_port_valid_q;
  port_id_t                       error_port_q;

  step_t      [     COUNTERS-1:0] count_step;
  logic       [     COUNTERS-1:0] count_clear;
  count_t     [     COUNTERS-1:0] count_q;

  // Decode in the first cycle of the access phase and answer with PREADY in the next one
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
  assign hit_error = apb_regs_paddr_i == ADDR_ERROR;
  assign hit_error_port = apb_regs_paddr_i == ADDR_ERROR_PORT;
  assign hit_count_clear = apb_regs_paddr_i == ADDR_COUNT_CLEAR;
  assign count_index = apb_regs_paddr_i[2+:COUNT_INDEX_W];
  assign hit_count = (apb_regs_paddr_i[APB_ADDR_W-1:8] == ADDR_COUNT_BASE[APB_ADDR_W-1:8])
                  && (apb_regs_paddr_i[1:0] == 2'b00)
                  && (32'(count_index) < COUNTERS);
  assign mapped = hit_id || hit_ctrl || hit_status || hit_error || hit_error_port
               || hit_count_clear || hit_count;

  // Assemble the status word
  always_comb begin
    status_word = '0;
    status_word[STATUS_LINK_UP+:CACHES] = cport_regs_link_up_i;
    status_word[STATUS_DETACHED+:CACHES] = evict_regs_detached_i;
    status_word[STATUS_SCRUBBING+:CACHES] = evict_regs_scrubbing_i;
    status_word[STATUS_IO_LINK_UP] = io_regs_link_up_i;
    status_word[STATUS_READY] = dir_regs_init_done_i;
    status_word[STATUS_BUSY] = eng_regs_busy_i;
  end

  // Select the read data
  always_comb begin
    read_data = '0;
    if (hit_id) begin
      read_data = HOME_BLOCK_ID;
    end
    if (hit_ctrl) begin
      read_data[ERRORS-1:0] = irq_enable_q;
    end
    if (hit_status) begin
      read_data = status_word;
    end
    if (hit_error) begin
      read_data[ERRORS-1:0] = error_q;
    end
    if (hit_error_port) begin
      read_data[PORT_W-1:0] = error_port_q;
      read_data[ERROR_PORT_VALID] = error_port_valid_q;
    end
    if (hit_count) begin
      read_data = count_q[count_index];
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
      pslverr_q <= access_start && !mapped;
      if (access_read) begin
        prdata_q <= mapped ? read_data : '0;
      end
    end
  end

  assign regs_apb_pready_o = pready_q;
  assign regs_apb_prdata_o = prdata_q;
  assign regs_apb_pslverr_o = pslverr_q;

  // Interrupt enables
  assign ctrl_en = access_write && hit_ctrl && apb_regs_pstrb_i[0];
  assign irq_enable_d = ctrl_en ? write_data[ERRORS-1:0] : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (ctrl_en) begin
      irq_enable_q <= irq_enable_d;
    end
  end

  // Collect protocol errors by port
  always_comb begin
    protocol_ports = port_mask_t'(cport_regs_protocol_error_i);
    protocol_ports[IO_PORT] = io_regs_protocol_error_i;
    if (tbl_regs_protocol_error_i.valid && (tbl_regs_protocol_error_i.port <= IO_PORT)) begin
      protocol_ports[tbl_regs_protocol_error_i.port] = 1'b1;
    end
    if (eng_regs_protocol_error_i.valid && (eng_regs_protocol_error_i.port <= IO_PORT)) begin
      protocol_ports[eng_regs_protocol_error_i.port] = 1'b1;
    end
    if (evict_regs_protocol_error_i.valid && (evict_regs_protocol_error_i.port <= IO_PORT)) begin
      protocol_ports[evict_regs_protocol_error_i.port] = 1'b1;
    end
    protocol_any = (protocol_ports != '0) || tbl_regs_protocol_error_i.valid
        || eng_regs_protocol_error_i.valid || evict_regs_protocol_error_i.valid;
    protocol_first = '0;
    for (int port = PORTS - 1; port >= 0; port--) begin
      if (protocol_ports[port]) begin
        protocol_first = port_id_t'(port);
      end
    end
  end

  // Sticky errors; a new error wins over a clear in the same cycle
  always_comb begin
    error_set = '0;
    error_set[ERROR_PROTOCOL] = protocol_any;
    error_set[ERROR_MEM_READ] = mem_regs_read_error_i;
    error_set[ERROR_MEM_WRITE] = mem_regs_write_error_i;
    error_set[ERROR_LINE_LOST] = (dir_regs_lost_count_i != '0) || eng_regs_events_i.line_lost;
  end

  assign error_clear = (access_write && hit_error) ? write_data[ERRORS-1:0] : '0;
  assign error_d = (error_q & ~error_clear) | error_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      error_q <= error_d;
      irq_q   <= |(error_d & irq_enable_d);
    end
  end

  assign regs_irq_o = irq_q;

  // Keep the port of the first protocol error while PROTOCOL stays set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_port_valid_q <= 1'b0;
      error_port_q       <= '0;
    end else if (!error_d[ERROR_PROTOCOL]) begin
      error_port_valid_q <= 1'b0;
      error_port_q       <= '0;
    end else if ((!error_port_valid_q || error_clear[ERROR_PROTOCOL]) && (protocol_ports != '0))
    begin
      error_port_valid_q <= 1'b1;
      error_port_q       <= protocol_first;
    end
  end

  // Counter steps, by counter index
  always_comb begin
    count_step = '0;
    count_step[COUNT_READ_SHARED] = step_t'(tbl_regs_events_i.read_shared);
    count_step[COUNT_READ_UNIQUE] = step_t'(tbl_regs_events_i.read_unique);
    count_step[COUNT_UPGRADE] = step_t'(tbl_regs_events_i.upgrade);
    count_step[COUNT_ATOMIC] = step_t'(tbl_regs_events_i.atomic);
    count_step[COUNT_READ_ONCE] = step_t'(tbl_regs_events_i.read_once);
    count_step[COUNT_WRITE_UNIQUE] = step_t'(tbl_regs_events_i.write_unique);
    count_step[COUNT_WRITEBACK] = step_t'(evict_regs_events_i.writeback);
    count_step[COUNT_EVICT_CLEAN] = step_t'(evict_regs_events_i.evict_clean);
    for (int unsigned cache = 0; cache < CACHES; cache++) begin
      count_step[COUNT_SNOOPS] += step_t'(eng_regs_events_i.snoops_sent[cache]);
    end
    count_step[COUNT_NO_SNOOP] = step_t'(eng_regs_events_i.no_snoop);
    count_step[COUNT_BACK_INVALIDATE] = step_t'(eng_regs_events_i.back_invalidate);
    count_step[COUNT_MEM_READ] = step_t'(mem_regs_events_i.read);
    count_step[COUNT_MEM_WRITE] = step_t'(mem_regs_events_i.write);
    count_step[COUNT_CACHE_TO_CACHE] = step_t'(eng_regs_events_i.cache_to_cache);
    count_step[COUNT_LINE_LOST] = step_t'(dir_regs_lost_count_i) +
        step_t'(eng_regs_events_i.line_lost);
  end

  assign count_clear = (access_write && hit_count_clear) ? write_data[COUNTERS-1:0] : '0;

  // Count and wrap; a clear wins over an event in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned index = 0; index < COUNTERS; index++) begin
        if (count_clear[index]) begin
          count_q[index] <= '0;
        end else if (count_step[index] != '0) begin
          count_q[index] <= count_q[index] + count_t'(count_step[index]);
        end
      end
    end
  end

endmodule
