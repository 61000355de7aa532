// Testbench settings

class sys_config;
  bit          amo_en = 1'b1;
  bit          snoop_filter_en = 1'b1;

  // Cores
  int unsigned core_gap_percent = 10;
  int unsigned core_max_outstanding = 64;
  int unsigned mix_load = 45;
  int unsigned mix_store = 35;
  int unsigned mix_amo = 8;
  int unsigned mix_lrsc = 6;
  int unsigned mix_fence = 2;
  int unsigned mix_private = 40;
  int unsigned mix_atomic_line = 10;

  // I/O agent
  int unsigned io_rate_percent = 3;
  int unsigned io_partial_percent = 50;
  int unsigned io_read_percent = 50;
  int unsigned iorsp_credits = 8;
  int unsigned iorsp_credit_delay = 2;

  // Memory
  int unsigned read_latency_min = 10;
  int unsigned read_latency_max = 40;
  int unsigned write_latency_min = 2;
  int unsigned write_latency_max = 20;
  int unsigned ar_stall_percent = 10;
  int unsigned aw_stall_percent = 10;
  int unsigned w_stall_percent = 10;
  int unsigned r_idle_percent = 5;
  int unsigned r_switch_percent = 20;

  // Watchdogs: any progress at all, and the age of the oldest access of each agent
  int unsigned stall_limit = 5000;
  int unsigned access_limit = 20000;
  longint unsigned cycle_limit = 3000000;

  function void apply_plusargs();
    int unsigned value;
    if ($value$plusargs("stall_limit=%d", value)) stall_limit = value;
    if ($value$plusargs("access_limit=%d", value)) access_limit = value;
    if ($value$plusargs("io_rate=%d", value)) io_rate_percent = value;
  endfunction

  // Memory with one fixed read latency and no backpressure
  function void plain_memory(int unsigned latency);
    read_latency_min = latency;
    read_latency_max = latency;
    write_latency_min = 2;
    write_latency_max = 2;
    ar_stall_percent = 0;
    aw_stall_percent = 0;
    w_stall_percent = 0;
    r_idle_percent = 0;
    r_switch_percent = 0;
  endfunction
endclass
