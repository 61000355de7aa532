// Testbench settings

class home_tb_config;
  // Credits granted by the home, as the home node design sets them
  int unsigned req_credits = 16;
  int unsigned srsp_credits = 8;
  int unsigned ack_credits = 4;
  int unsigned ioreq_credits = 16;

  // Credits granted by the I/O agent
  int unsigned iorsp_credits = 8;
  int unsigned iorsp_credit_delay = 0;

  // Cache agents
  int unsigned snoop_delay_min = 1;
  int unsigned snoop_delay_max = 3;
  int unsigned ack_delay_max = 4;
  int unsigned ack_hold_percent = 0;
  int unsigned ack_hold_cycles = 32;
  bit          reuse_open_ids = 1'b0;
  bit          early_reuse = 1'b0;
  int unsigned max_lines = 8;
  int unsigned gap_percent = 0;

  // Random traffic of the cache agents in percent
  int unsigned rate_percent = 20;
  int unsigned mix_load = 45;
  int unsigned mix_store = 40;
  int unsigned mix_evict = 12;
  int unsigned mix_atomic = 0;
  int unsigned io_rate_percent = 0;
  int unsigned io_partial_percent = 50;

  // Pool of the random tests
  int unsigned pool_near = 6;
  int unsigned pool_one_set = 6;
  int unsigned pool_sets = 1;
  int unsigned phases = 10;

  // Memory
  int unsigned read_latency_min = 4;
  int unsigned read_latency_max = 4;
  int unsigned write_latency_min = 2;
  int unsigned write_latency_max = 2;
  int unsigned ar_stall_percent = 0;
  int unsigned aw_stall_percent = 0;
  int unsigned w_stall_percent = 0;
  int unsigned r_idle_percent = 0;
  int unsigned r_switch_percent = 0;

  // Watchdog
  int unsigned stall_limit = 4000;
  longint unsigned cycle_limit = 2000000;

  function void apply_plusargs();
    int unsigned value;
    if ($value$plusargs("stall_limit=%d", value)) stall_limit = value;
    early_reuse = $test$plusargs("early_reuse");
    if ($value$plusargs("read_latency=%d", value)) begin
      read_latency_min = value;
      read_latency_max = value;
    end
  endfunction

  // Knobs of the random tests, applied over the settings of the named variant
  function void apply_random_plusargs();
    int unsigned value;
    if ($value$plusargs("backpressure=%d", value)) backpressure(value);
    if ($value$plusargs("read_latency_min=%d", value)) read_latency_min = value;
    if ($value$plusargs("read_latency_max=%d", value)) read_latency_max = value;
    if ($value$plusargs("write_latency_min=%d", value)) write_latency_min = value;
    if ($value$plusargs("write_latency_max=%d", value)) write_latency_max = value;
    if (read_latency_max < read_latency_min) read_latency_max = read_latency_min;
    if (write_latency_max < write_latency_min) write_latency_max = write_latency_min;
    if ($value$plusargs("one_set=%d", value)) pool_one_set = value;
    if ($value$plusargs("ack_hold=%d", value)) begin
      ack_hold_percent = value;
      reuse_open_ids = 1'b1;
    end
    if ($value$plusargs("io_rate=%d", value)) io_rate_percent = value;
    if ($value$plusargs("atomic=%d", value)) mix_atomic = value;
    if ($value$plusargs("rate=%d", value)) rate_percent = value;
    if ($value$plusargs("max_lines=%d", value)) max_lines = value;
    if ($value$plusargs("phases=%d", value)) phases = value;
  endfunction

  // Random backpressure on every channel the testbench controls
  function void backpressure(int unsigned percent);
    ar_stall_percent = percent;
    aw_stall_percent = percent;
    w_stall_percent = percent;
    r_idle_percent = percent;
    r_switch_percent = 30;
    iorsp_credit_delay = 4;
    snoop_delay_max = 12;
    ack_delay_max = 30;
    read_latency_min = 2;
    read_latency_max = 40;
    write_latency_min = 1;
    write_latency_max = 20;
  endfunction
endclass
