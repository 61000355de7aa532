// Testbench settings

class tb_config;
  // Build
  bit amo_en = 1'b1;
  bit snoop_filter_en = 1'b1;

  // Home latencies in cycles
  int unsigned fill_latency = 40;
  int unsigned grant_latency = 20;
  int unsigned evict_ack_latency = 16;
  int unsigned attach_latency = 8;
  int unsigned peer_latency = 12;
  int unsigned link_up_delay = 3;
  bit          home_up_in_reset = 1'b0;

  // Credits the home grants to the cache
  int unsigned req_credits = 12;
  int unsigned srsp_credits = 8;
  int unsigned ack_credits = 2;

  // Backpressure: extra random cycles before a credit is returned or can be used
  int unsigned req_credit_delay = 0;
  int unsigned srsp_credit_delay = 0;
  int unsigned ack_credit_delay = 0;
  int unsigned snp_credit_delay = 0;
  int unsigned dat_credit_delay = 0;
  int unsigned dat_idle_percent = 0;
  int unsigned snp_idle_percent = 0;
  bit          hold_req_credits = 1'b0;
  bit          hold_srsp_credits = 1'b0;
  bit          hold_ack_credits = 1'b0;

  // Home answers
  bit          grant_exclusive = 1'b1;
  int unsigned grant_modified_percent = 50;
  bit          shuffle_beats = 1'b0;
  int unsigned interleave_percent = 0;
  int unsigned error_fill_percent = 0;
  int unsigned evict_ack_error_percent = 0;
  int unsigned probe_percent = 0;
  int unsigned probe_after_evict_percent = 0;

  // Core
  int unsigned core_gap_percent = 0;
  int unsigned core_max_outstanding = 64;

  // Random stream mix in percent
  int unsigned mix_load = 45;
  int unsigned mix_store = 35;
  int unsigned mix_amo = 8;
  int unsigned mix_lrsc = 6;
  int unsigned mix_fence = 2;
  int unsigned mix_private = 40;
  int unsigned mix_atomic_line = 15;

  // Peers
  int unsigned peer_percent = 0;
  int unsigned peer_max_lines = 6;
  int unsigned peer_evict_percent = 10;

  // Watchdog
  int unsigned stall_limit = 20000;
  longint unsigned cycle_limit = 2000000;

  function void apply_plusargs();
    int unsigned value;
    if ($value$plusargs("fill_latency=%d", value)) fill_latency = value;
    if ($value$plusargs("evict_ack_latency=%d", value)) evict_ack_latency = value;
    if ($value$plusargs("req_credits=%d", value)) req_credits = value;
    if ($value$plusargs("srsp_credits=%d", value)) srsp_credits = value;
    if ($value$plusargs("stall_limit=%d", value)) stall_limit = value;
  endfunction

  // Delay every credit return on every channel by up to the given cycles
  function void backpressure(int unsigned cycles, int unsigned idle_percent);
    req_credit_delay = cycles;
    srsp_credit_delay = cycles;
    ack_credit_delay = cycles;
    snp_credit_delay = cycles;
    dat_credit_delay = cycles;
    dat_idle_percent = idle_percent;
    snp_idle_percent = idle_percent;
  endfunction
endclass

// Credits returned by this end, one pulse per cycle, each after its own delay
class credit_return;
  longint unsigned due[$];

  function void schedule(longint unsigned cycle);
    due.push_back(cycle);
  endfunction

  function bit pulse(longint unsigned now, bit hold);
    if (hold) return 1'b0;
    foreach (due[i]) begin
      if (due[i] <= now) begin
        due.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void clear();
    due.delete();
  endfunction
endclass

// Credits granted by the other end, usable once their delay has passed
class credit_count;
  int unsigned     available;
  longint unsigned arriving[$];

  function void returned(longint unsigned usable_at);
    arriving.push_back(usable_at);
  endfunction

  function void update(longint unsigned now);
    for (int i = arriving.size() - 1; i >= 0; i--) begin
      if (arriving[i] <= now) begin
        arriving.delete(i);
        available++;
      end
    end
  endfunction

  function void clear();
    available = 0;
    arriving.delete();
  endfunction
endclass
