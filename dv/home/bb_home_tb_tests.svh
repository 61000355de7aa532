// Home node tests

localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_CTRL = 12'h004;
localparam bit [11:0] REG_STATUS = 12'h008;
localparam bit [11:0] REG_ERROR = 12'h010;
localparam bit [11:0] REG_ERROR_PORT = 12'h014;
localparam bit [11:0] REG_COUNT_CLEAR = 12'h018;
localparam bit [11:0] REG_COUNT = 12'h100;

localparam int unsigned ERROR_PROTOCOL = 0;
localparam int unsigned ERROR_MEM_READ = 1;
localparam int unsigned ERROR_MEM_WRITE = 2;

class test_runner;
  virtual bb_home_tb_if vif;
  home_tb_config        cfg;
  home_env              env;
  int unsigned          seed;
  tb_rng                rng;
  int unsigned          next_line;

  function new(virtual bb_home_tb_if vif, int unsigned seed);
    this.vif = vif;
    this.seed = seed;
    cfg = new();
    rng = new(64'(seed) * 64'd7919 + 64'd17);
  endfunction

  task run(string name);
    cfg.apply_plusargs();
    tb_log::trace_on = $test$plusargs("trace");
    configure(name);
    env = new(vif, cfg, 64'(seed));
    tb_log::info($sformatf("test %s, seed %0d", name, seed));
    env.start();
    env.wait_ready();
    tb_log::info("links up and every cache attached");
    case (name)
      "smoke": smoke();
      "read_shared_no_holder": read_shared_no_holder();
      "read_shared_sharers": read_shared_sharers();
      "read_shared_owned_data": read_shared_owned_data();
      "read_shared_owner_invalid": read_shared_owner_invalid();
      "read_shared_owner_invalid_data": read_shared_owner_invalid_data();
      "read_unique_sharers": read_unique_sharers();
      "read_unique_dirty_owner": read_unique_dirty_owner();
      "upgrade_sharer": upgrade_sharer();
      "upgrade_lost": upgrade_lost();
      "writeback": writeback();
      "writeback_crossing": writeback_crossing();
      "writeback_stale": writeback_stale();
      "atomic": atomic();
      "io_read_once": io_read_once();
      "io_write_unique": io_write_unique();
      "io_order": io_order();
      "mem_read_error": mem_read_error();
      "mem_write_error": mem_write_error();
      "detach_attach": detach_attach();
      "latency_req_ar": latency_req_ar();
      "latency_r_dat": latency_r_dat();
      "latency_snoop": latency_snoop();
      "latency_srsp_dat": latency_srsp_dat();
      "evict_ack_flush": evict_ack_flush();
      "read_bandwidth": read_bandwidth();
      "no_snoop": no_snoop();
      "registers": registers();
      "race_writeback_snoop_removal": race_writeback_snoop_removal();
      "race_evict_last_holder": race_evict_last_holder();
      "txn_reuse_after_answer": txn_reuse_after_answer();
      "home_reset_traffic": home_reset_traffic();
      "writeback_crossing_merge": writeback_crossing_merge();
      "h1_write_order": h1_write_order();
      "io_credit_starve": io_credit_starve();
      "read_error_beat": read_error_beat();
      "read_error_late_buffered": read_error_late_buffered();
      "detach_snoop_cross": detach_snoop_cross();
      "detach_ack_snoop_race": detach_ack_snoop_race();
      "read_error_late_streamed": read_error_late_streamed();
      "back_invalidate_stride": back_invalidate_stride();
      "endpoint_reset_owner_lost": endpoint_reset_owner_lost();
      "endpoint_reset_queued_snoops": endpoint_reset_queued_snoops();
      "endpoint_reset_writeback_staging": endpoint_reset_writeback_staging();
      "endpoint_reset_each_port": endpoint_reset_each_port();
      "endpoint_reset_txn_reuse": endpoint_reset_txn_reuse();
      "attach_scrub": attach_scrub();
      "endpoint_reset_requester": endpoint_reset_requester();
      "home_reset_first_access": home_reset_traffic();
      "random_endpoint_reset": random_endpoint_reset();
      "random_back_invalidate": begin
        random_traffic(1'b0, 1'b0);
        expect_back_invalidations();
      end
      "random", "random_backpressure", "random_slow_memory", "random_fast_memory",
          "random_set_conflict", "random_held_acks": random_traffic(1'b0, 1'b0);
      "random_atomic": random_traffic(1'b1, 1'b0);
      "random_io", "random_io_mix": random_traffic(1'b1, 1'b1);
      default: tb_log::fail($sformatf("unknown test %s", name));
    endcase
    report();
    tb_log::finish();
  endtask

  // Settings that a test needs before the agents start
  function void configure(string name);
    if (name == "read_bandwidth") begin
      cfg.read_latency_min = 40;
      cfg.read_latency_max = 40;
      cfg.ack_delay_max = 0;
    end
    if (name == "latency_r_dat" || name == "latency_req_ar") cfg.ack_delay_max = 0;
    if (name.len() >= 6 && name.substr(0, 5) == "random") begin
      cfg.backpressure(20);
      cfg.gap_percent = 10;
      cfg.rate_percent = 15;
      cfg.max_lines = 6;
      cfg.stall_limit = 8000;
    end
    case (name)
      "random_backpressure": begin
        cfg.backpressure(60);
        cfg.r_switch_percent = 50;
        cfg.iorsp_credit_delay = 12;
      end
      "random_slow_memory": begin
        cfg.read_latency_min = 60;
        cfg.read_latency_max = 200;
        cfg.write_latency_min = 30;
        cfg.write_latency_max = 150;
        cfg.stall_limit = 20000;
      end
      "random_fast_memory": begin
        cfg.backpressure(0);
        cfg.r_switch_percent = 0;
        cfg.read_latency_min = 1;
        cfg.read_latency_max = 2;
        cfg.write_latency_min = 1;
        cfg.write_latency_max = 1;
        cfg.snoop_delay_max = 3;
        cfg.ack_delay_max = 4;
        cfg.rate_percent = 30;
      end
      "random_set_conflict": begin
        cfg.pool_near = 2;
        cfg.pool_one_set = 16;
      end
      "random_held_acks": begin
        cfg.ack_hold_percent = 50;
        cfg.ack_delay_max = 64;
        cfg.reuse_open_ids = 1'b1;
        cfg.rate_percent = 40;
        cfg.max_lines = 10;
        cfg.pool_near = 40;
      end
      "random_io_mix": begin
        cfg.backpressure(30);
        cfg.pool_one_set = 10;
        cfg.io_rate_percent = 25;
        cfg.ack_hold_percent = 20;
      end
      "random_back_invalidate": begin
        cfg.pool_sets = 3;
        cfg.pool_one_set = 10;
        cfg.pool_near = 2;
        cfg.max_lines = 16;
        cfg.mix_evict = 2;
        cfg.rate_percent = 20;
      end
      "random_endpoint_reset": begin
        cfg.io_rate_percent = 8;
        cfg.mix_atomic = 4;
        cfg.phases = 10;
      end
      "endpoint_reset_txn_reuse": begin
        cfg.read_latency_min = 60;
        cfg.read_latency_max = 100;
      end
      "endpoint_reset_each_port": cfg.io_rate_percent = 10;
      "home_reset_first_access": cfg.iorsp_credit_delay = 6;
      "io_credit_starve": cfg.iorsp_credits = 3;
      "txn_reuse_after_answer": begin
        cfg.write_latency_min = 30;
        cfg.write_latency_max = 30;
      end
      default: ;
    endcase
    if (name.len() >= 6 && name.substr(0, 5) == "random") cfg.apply_random_plusargs();
  endfunction

  function void report();
    int unsigned requests;
    foreach (env.caches[i]) requests += env.caches[i].requests.size();
    tb_log::info($sformatf("%0d requests, %0d fills checked, %0d ReadData checked, %0d atomics checked, %0d memory writes checked, %0d stores",
                 requests, env.model.fills_checked, env.model.read_data_checked,
                 env.model.atomics_checked, env.model.memory_writes_checked, env.model.stores));
    tb_log::info($sformatf("memory: %0d read bursts (%0d failed), %0d write bursts (%0d failed)",
                 env.memory.read_bursts, env.memory.read_error_bursts, env.memory.write_bursts,
                 env.memory.write_error_bursts));
  endfunction

  // Lines and operations
  function line_addr_t fresh_line();
    next_line++;
    return line_addr_t'(34'h0_0040_0000 + next_line * 34'h41);
  endfunction

  function cache_op op(int cache, cache_op_e kind, line_addr_t line, int unsigned dword = 0);
    return env.caches[cache].push(kind, line, dword);
  endfunction

  task do_op(int cache, cache_op_e kind, line_addr_t line, output cache_op result);
    result = op(cache, kind, line, rng.below(DWORDS));
    env.wait_op(result);
  endtask

  task load(int cache, line_addr_t line, moesi_e expected = ST_I);
    cache_op result;
    do_op(cache, OP_LOAD, line, result);
    if (expected != ST_I)
      tb_log::check(env.caches[cache].line_state(line) == expected, $sformatf(
                    "cache %0d load of %h: holds %s, expected %s", cache, line,
                    state_name(env.caches[cache].line_state(line)), state_name(expected)));
  endtask

  task store(int cache, line_addr_t line);
    cache_op result;
    do_op(cache, OP_STORE, line, result);
  endtask

  task evict(int cache, line_addr_t line);
    cache_op result;
    do_op(cache, OP_EVICT, line, result);
  endtask

  function int unsigned snoops_of(int cache, line_addr_t line, longint unsigned since = 0);
    int unsigned count;
    count = 0;
    foreach (env.caches[cache].snoops[i])
      if (env.caches[cache].snoops[i].line == line && env.caches[cache].snoops[i].arrival >= since) count++;
    return count;
  endfunction

  function int unsigned all_snoops(line_addr_t line, longint unsigned since);
    int unsigned count;
    count = 0;
    foreach (env.caches[c]) count += snoops_of(c, line, since);
    return count;
  endfunction

  function snoop_record last_snoop(int cache);
    return env.caches[cache].snoops.size() == 0 ? null : env.caches[cache].snoops[$];
  endfunction

  function int unsigned reads_of(line_addr_t line);
    return env.memory.ar_count.exists(line) ? env.memory.ar_count[line] : 0;
  endfunction

  function int unsigned writes_of(line_addr_t line);
    return env.memory.aw_count.exists(line) ? env.memory.aw_count[line] : 0;
  endfunction

  function void expect_state(int cache, line_addr_t line, moesi_e expected, string what);
    tb_log::check(env.caches[cache].line_state(line) == expected, $sformatf(
                  "%s: cache %0d holds %h in %s, expected %s", what, cache, line,
                  state_name(env.caches[cache].line_state(line)), state_name(expected)));
  endfunction

  function void expect_answer(int cache, snp_msg_e msg, srsp_msg_e answer, string what);
    snoop_record record;
    record = last_snoop(cache);
    if (record == null) begin
      tb_log::fail($sformatf("%s: cache %0d saw no snoop", what, cache));
      return;
    end
    tb_log::check(record.msg == msg && record.answer == answer, $sformatf(
                  "%s: cache %0d saw %s answered %s, expected %s answered %s", what, cache,
                  record.msg.name(), record.answer.name(), msg.name(), answer.name()));
  endfunction

  // smoke: a load and a store on every cache, then the write-back of every line
  task smoke();
    bit [31:0] value;
    bit        error;
    env.apb_read(REG_ID, value, error);
    tb_log::check(value == HOME_BLOCK_ID && !error, $sformatf("ID reads %h", value));
    env.apb_read(REG_STATUS, value, error);
    tb_log::check(value[3:0] == 4'hF && value[12] && value[16], $sformatf("STATUS reads %h", value));
    env.check_credits();
    for (int c = 0; c < CACHES; c++) begin
      line_addr_t line;
      line = fresh_line();
      load(c, line, ST_E);
      store(c, line);
      expect_state(c, line, ST_M, "store after load");
      load((c + 1) % CACHES, line, ST_S);
    end
    env.drain_and_check();
  endtask

  // ReadShared, no holder: memory read, Fill E
  task read_shared_no_holder();
    for (int c = 0; c < CACHES; c++) begin
      line_addr_t      line;
      longint unsigned start;
      line = fresh_line();
      start = env.now;
      load(c, line, ST_E);
      tb_log::check(reads_of(line) == 1 && all_snoops(line, start) == 0, $sformatf(
                    "ReadShared of unheld %h: %0d reads, %0d snoops", line, reads_of(line),
                    all_snoops(line, start)));
    end
    env.drain_and_check();
  endtask

  // ReadShared with sharers and no owner: memory read, Fill S, no snoop
  task read_shared_sharers();
    line_addr_t      line;
    longint unsigned start;
    line = fresh_line();
    load(0, line, ST_E);
    start = env.now;
    load(1, line, ST_S);
    expect_answer(0, SNP_SHARED, SRSP_SHARED, "ReadShared with an E owner");
    expect_state(0, line, ST_S, "owner after Shared");
    tb_log::check(reads_of(line) == 2, $sformatf("Shared answer: %0d reads of %h, expected 2", reads_of(line), line));
    start = env.now;
    load(2, line, ST_S);
    tb_log::check(all_snoops(line, start) == 0 && reads_of(line) == 3, $sformatf(
                  "ReadShared with sharers: %0d snoops, %0d reads", all_snoops(line, start), reads_of(line)));
    env.drain_and_check();
  endtask

  // ReadShared with a dirty owner: OwnedData, Fill S with its data, owner stays
  task read_shared_owned_data();
    line_addr_t line;
    line = fresh_line();
    store(0, line);
    load(1, line, ST_S);
    expect_answer(0, SNP_SHARED, SRSP_OWNED_DATA, "ReadShared with an M owner");
    expect_state(0, line, ST_O, "owner after OwnedData");
    tb_log::check(reads_of(line) == 1 && writes_of(line) == 0, $sformatf(
                  "OwnedData: %0d reads and %0d writes of %h, expected 1 and 0", reads_of(line),
                  writes_of(line), line));
    load(2, line, ST_S);
    expect_answer(0, SNP_SHARED, SRSP_OWNED_DATA, "ReadShared with an O owner");
    store(0, line);
    expect_state(1, line, ST_I, "sharer after the owner's Upgrade");
    env.drain_and_check();
  endtask

  // ReadShared whose owner answers Invalid from a clean victim entry: memory read, Fill E
  task read_shared_owner_invalid();
    line_addr_t line;
    line = fresh_line();
    load(0, line, ST_E);
    env.caches[0].evict_on_snoop[line] = 1'b1;
    env.caches[0].snoop_delay_fixed = 8;
    load(1, line, ST_E);
    expect_answer(0, SNP_SHARED, SRSP_INVALID, "owner evicting during SnpShared");
    tb_log::check(reads_of(line) == 2, $sformatf("Invalid answer: %0d reads of %h, expected 2", reads_of(line), line));
    env.caches[0].snoop_delay_fixed = 0;
    env.drain_and_check();
  endtask

  // ReadShared whose owner answers InvalidData from a dirty victim entry: written, Fill E
  task read_shared_owner_invalid_data();
    line_addr_t line;
    line = fresh_line();
    store(0, line);
    env.caches[0].evict_on_snoop[line] = 1'b1;
    env.caches[0].snoop_delay_fixed = 8;
    load(1, line, ST_E);
    expect_answer(0, SNP_SHARED, SRSP_INVALID_DATA, "owner writing back during SnpShared");
    env.wait_quiet();
    tb_log::check(reads_of(line) == 1 && writes_of(line) >= 1, $sformatf(
                  "InvalidData answer: %0d reads and %0d writes of %h, expected 1 and at least 1",
                  reads_of(line), writes_of(line), line));
    env.caches[0].snoop_delay_fixed = 0;
    env.drain_and_check();
  endtask

  // ReadUnique with sharers: SnpInvalid to each, memory read, Fill E
  task read_unique_sharers();
    line_addr_t      line;
    longint unsigned start;
    cache_op         result;
    line = fresh_line();
    load(0, line, ST_E);
    load(1, line, ST_S);
    load(2, line, ST_S);
    start = env.now;
    do_op(3, OP_STORE, line, result);
    for (int c = 0; c < 3; c++) begin
      tb_log::check(snoops_of(c, line, start) == 1, $sformatf("ReadUnique with sharers: cache %0d saw %0d snoops",
                    c, snoops_of(c, line, start)));
      expect_answer(c, SNP_INVALID, SRSP_INVALID, "ReadUnique with sharers");
    end
    tb_log::check(result.msg == REQ_READ_UNIQUE && result.granted == ST_E && reads_of(line) == 4, $sformatf(
                  "ReadUnique with sharers: %s granted %s after %0d reads", result.msg.name(),
                  state_name(result.granted), reads_of(line)));
    env.drain_and_check();
  endtask

  // ReadUnique with a dirty owner: InvalidData handed over, Fill M, no memory access
  task read_unique_dirty_owner();
    line_addr_t line;
    cache_op    result;
    line = fresh_line();
    store(0, line);
    do_op(1, OP_STORE, line, result);
    expect_answer(0, SNP_INVALID, SRSP_INVALID_DATA, "ReadUnique with an M owner");
    tb_log::check(result.granted == ST_M && reads_of(line) == 1 && writes_of(line) == 0, $sformatf(
                  "ReadUnique with an M owner: granted %s, %0d reads, %0d writes",
                  state_name(result.granted), reads_of(line), writes_of(line)));
    env.drain_and_check();
  endtask

  // Upgrade from a recorded sharer: SnpInvalid to the others, UpgradeGrant
  task upgrade_sharer();
    line_addr_t line;
    cache_op    result;
    line = fresh_line();
    load(0, line, ST_E);
    load(1, line, ST_S);
    load(2, line, ST_S);
    do_op(0, OP_STORE, line, result);
    tb_log::check(result.msg == REQ_UPGRADE && env.caches[0].upgrade_grants == 1 && !result.upgrade_lost,
                  $sformatf("Upgrade of a sharer: %s, %0d grants", result.msg.name(), env.caches[0].upgrade_grants));
    expect_answer(1, SNP_INVALID, SRSP_INVALID, "Upgrade with sharers");
    expect_answer(2, SNP_INVALID, SRSP_INVALID, "Upgrade with sharers");
    tb_log::check(reads_of(line) == 3, $sformatf("Upgrade read memory: %0d reads", reads_of(line)));
    // Upgrade from an O owner
    load(3, line, ST_S);
    do_op(0, OP_STORE, line, result);
    tb_log::check(result.msg == REQ_UPGRADE && env.caches[0].upgrade_grants == 2, "Upgrade of an O owner got no UpgradeGrant");
    env.drain_and_check();
  endtask

  // Upgrade from a cache whose copy a ReadUnique took first: answered with a Fill
  task upgrade_lost();
    line_addr_t line;
    cache_op    first;
    cache_op    second;
    line = fresh_line();
    load(0, line, ST_E);
    load(1, line, ST_S);
    first = op(1, OP_STORE, line, 1);
    env.wait_cycles(2);
    second = op(0, OP_STORE, line, 2);
    env.wait_op(first);
    env.wait_op(second);
    // The home picks the order, so exactly one of the two loses its copy
    tb_log::check(first.msg == REQ_UPGRADE && second.msg == REQ_UPGRADE &&
                  first.upgrade_lost != second.upgrade_lost, $sformatf(
                  "two Upgrades: lost %0d and %0d, expected exactly one lost", first.upgrade_lost,
                  second.upgrade_lost));
    tb_log::check((first.upgrade_lost ? first.granted : second.granted) == ST_M, $sformatf(
                  "the Fill for the lost Upgrade granted %s, expected M from InvalidData",
                  state_name(first.upgrade_lost ? first.granted : second.granted)));
    env.drain_and_check();
  endtask

  // WriteBackDirty and EvictClean
  task writeback();
    line_addr_t      line;
    longint unsigned start;
    line = fresh_line();
    store(0, line);
    evict(0, line);
    env.wait_quiet();
    tb_log::check(writes_of(line) == 1, $sformatf("WriteBackDirty: %0d writes", writes_of(line)));
    start = env.now;
    load(1, line, ST_E);
    tb_log::check(all_snoops(line, start) == 0, "read after a writeback snooped");
    evict(1, line);
    env.wait_quiet();
    tb_log::check(writes_of(line) == 1, $sformatf("EvictClean wrote memory (%0d writes)", writes_of(line)));
    start = env.now;
    load(2, line, ST_E);
    tb_log::check(all_snoops(line, start) == 0, "read after an EvictClean snooped");
    env.drain_and_check();
  endtask

  // A writeback that crosses a snoop of its line, in several alignments
  task writeback_crossing();
    for (int offset = 0; offset < 12; offset++) begin
      line_addr_t line;
      cache_op    taker;
      cache_op    victim;
      line = fresh_line();
      store(0, line);
      taker = op(1, offset % 2 ? OP_LOAD : OP_STORE, line, 3);
      env.wait_cycles(offset);
      victim = op(0, OP_EVICT, line);
      env.wait_op(taker);
      env.wait_op(victim);
    end
    env.drain_and_check();
  endtask

  // A writeback from a cache that is no longer recorded is acknowledged and dropped
  task writeback_stale();
    line_addr_t line;
    cache_op    result;
    int unsigned writes;
    line = fresh_line();
    store(0, line);
    env.caches[0].evict_on_snoop[line] = 1'b1;
    env.caches[0].hold_on_snoop[line] = 1'b1;
    do_op(1, OP_STORE, line, result);
    expect_answer(0, SNP_INVALID, SRSP_INVALID_DATA, "snoop of a held dirty victim entry");
    env.wait_cycles(100);
    writes = writes_of(line);
    env.caches[0].release_writebacks();
    env.wait_quiet();
    tb_log::check(writes_of(line) == writes, $sformatf("stale WriteBackDirty of %h was written", line));
    tb_log::check(env.caches[0].evict_acks == 1, "stale WriteBackDirty got no EvictAck");
    env.drain_and_check();
  endtask

  // AtomicUncached: every holder snooped, the operation performed, the old dword returned
  task atomic();
    line_addr_t line;
    cache_op    result;
    line = fresh_line();
    store(0, line);
    load(1, line, ST_S);
    result = env.caches[2].push_atomic(line, 3, AMO_ADD, 64'h10, 8'hFF);
    env.wait_op(result);
    expect_state(0, line, ST_I, "owner after AtomicUncached");
    expect_state(1, line, ST_I, "sharer after AtomicUncached");
    for (int fn = 0; fn < 9; fn++) begin
      result = env.caches[fn % CACHES].push_atomic(line, fn % DWORDS, amo_fn_e'(fn), line_values::fresh(),
                                                   fn % 3 == 0 ? 8'hFF : fn % 3 == 1 ? 8'h0F : 8'hF0);
      env.wait_op(result);
      tb_log::check(!result.err, "AtomicData with err");
    end
    // The requester's own copy is snooped too
    store(3, line);
    result = env.caches[3].push_atomic(line, 0, AMO_SWAP, 64'h1234, 8'hFF);
    env.wait_op(result);
    expect_state(3, line, ST_I, "requester after its own AtomicUncached");
    load(0, line, ST_E);
    env.drain_and_check();
  endtask

  // ReadOnce: from the owner's data, or from memory
  task io_read_once();
    line_addr_t line;
    io_request  request;
    line = fresh_line();
    store(0, line);
    request = env.io.read_once(line);
    env.wait_io(request);
    expect_answer(0, SNP_SHARED, SRSP_OWNED_DATA, "ReadOnce of an M line");
    expect_state(0, line, ST_O, "owner after ReadOnce");
    tb_log::check(reads_of(line) == 1, "ReadOnce answered from OwnedData read memory");
    line = fresh_line();
    load(1, line, ST_E);
    request = env.io.read_once(line);
    env.wait_io(request);
    expect_answer(1, SNP_SHARED, SRSP_SHARED, "ReadOnce of an E line");
    line = fresh_line();
    request = env.io.read_once(line);
    env.wait_io(request);
    tb_log::check(reads_of(line) == 1, "ReadOnce of an unheld line did not read memory once");
    env.drain_and_check();
  endtask

  // WriteUnique, full and partial, over sharers and over a dirty owner
  task io_write_unique();
    line_addr_t line;
    io_request  request;
    bit [511:0] data;
    for (int i = 0; i < 8; i++) data[i*64+:64] = line_values::fresh();
    line = fresh_line();
    load(0, line, ST_E);
    load(1, line, ST_S);
    request = env.io.write_unique(line, data, '1);
    env.wait_io(request);
    expect_state(0, line, ST_I, "sharer after WriteUnique");
    expect_state(1, line, ST_I, "sharer after WriteUnique");
    load(2, line, ST_E);
    line = fresh_line();
    store(3, line);
    request = env.io.write_unique(line, ~data, 64'h00FF_0F0F_8001_F00F);
    env.wait_io(request);
    expect_answer(3, SNP_INVALID, SRSP_INVALID_DATA, "partial WriteUnique over an M line");
    load(0, line, ST_E);
    line = fresh_line();
    request = env.io.write_unique(line, data, 64'hFFFF_0000_0000_0001);
    env.wait_io(request);
    load(1, line, ST_E);
    env.drain_and_check();
  endtask

  // Requests of the I/O port to one line are answered in order
  task io_order();
    io_request requests[$];
    for (int round = 0; round < 6; round++) begin
      line_addr_t line;
      line = fresh_line();
      if (round % 2) store(round % CACHES, line);
      for (int i = 0; i < 6; i++) begin
        bit [511:0] data;
        for (int j = 0; j < 8; j++) data[j*64+:64] = line_values::fresh();
        if (i % 2 == 0) requests.push_back(env.io.write_unique(line, data, env.io.random_strobes()));
        else requests.push_back(env.io.read_once(line));
      end
    end
    foreach (requests[i]) env.wait_io(requests[i]);
    env.drain_and_check();
  endtask

  // Memory read errors: error Fill, no holder recorded, ACK still sent, MEM_READ set
  task mem_read_error();
    line_addr_t      line;
    cache_op         result;
    longint unsigned start;
    bit [31:0]       value;
    bit              error;
    io_request       request;
    line = fresh_line();
    env.memory.add_read_error(line, line, AXI_RESP_SLVERR);
    env.apb_write(REG_CTRL, 32'hF, error);
    do_op(0, OP_LOAD, line, result);
    tb_log::check(result.err && env.caches[0].line_state(line) == ST_I, "SLVERR read gave no error Fill");
    env.wait_quiet();
    env.apb_read(REG_ERROR, value, error);
    tb_log::check(value[ERROR_MEM_READ] && vif.irq, $sformatf("ERROR reads %h, irq %0d after a read error",
                  value, vif.irq));
    start = env.now;
    do_op(1, OP_STORE, line, result);
    tb_log::check(result.err && snoops_of(0, line, start) == 0, $sformatf(
                  "after an error Fill: err %0d, %0d snoops to the failed requester", result.err,
                  snoops_of(0, line, start)));
    env.apb_write(REG_ERROR, 32'hF, error);
    env.apb_read(REG_ERROR, value, error);
    tb_log::check(value == 0 && !vif.irq, $sformatf("ERROR reads %h after the clear", value));
    line = fresh_line();
    env.memory.add_read_error(line, line, AXI_RESP_DECERR);
    request = env.io.read_once(line);
    env.wait_io(request);
    tb_log::check(request.err, "DECERR ReadOnce gave no error");
    do_op(2, OP_LOAD, line, result);
    tb_log::check(result.err, "DECERR Fill without err");
    env.memory.read_errors.delete();
    load(2, line, ST_E);
    env.drain_and_check();
  endtask

  // Memory write errors: MEM_WRITE set, the EvictAck unaffected
  task mem_write_error();
    line_addr_t line;
    bit [31:0]  value;
    bit         error;
    line = fresh_line();
    env.memory.add_write_error(line, line, AXI_RESP_SLVERR);
    env.apb_write(REG_CTRL, 32'h4, error);
    store(0, line);
    evict(0, line);
    env.wait_quiet();
    env.apb_read(REG_ERROR, value, error);
    tb_log::check(value[ERROR_MEM_WRITE] && vif.irq, $sformatf("ERROR reads %h, irq %0d after a write error",
                  value, vif.irq));
    env.apb_write(REG_ERROR, 32'hF, error);
    env.drain_and_check();
  endtask

  // Detach and Attach while the other caches share lines
  task detach_attach();
    line_addr_t pool[$];
    cache_op    result;
    repeat (8) pool.push_back(fresh_line());
    foreach (env.caches[c]) env.caches[c].pool = pool;
    foreach (env.caches[c]) env.caches[c].random_enabled = 1'b1;
    env.wait_cycles(1500);
    env.caches[0].random_enabled = 1'b0;
    env.wait_cycles(100);
    env.caches[0].flush();
    result = op(0, OP_DETACH, '0);
    env.wait_op(result);
    tb_log::info($sformatf("cache 0 detached, %0d snoops crossed the Detach", env.caches[0].snoops_crossing_detach));
    env.wait_cycles(1500);
    result = op(0, OP_ATTACH, '0);
    env.wait_op(result);
    env.caches[0].random_enabled = 1'b1;
    env.wait_cycles(1500);
    env.drain_and_check();
  endtask

  // REQ to AR for an uncontended line with no holder
  task latency_req_ar();
    longint unsigned worst;
    int unsigned     measured;
    worst = 0;
    measured = 0;
    for (int i = 0; i < 16; i++) begin
      line_addr_t line;
      cache_op    result;
      int         ar_index;
      line = fresh_line();
      ar_index = env.memory.ar_cycles.size();
      do_op(i % CACHES, OP_LOAD, line, result);
      if (env.memory.ar_cycles.size() > ar_index && env.memory.ar_lines[ar_index] == line) begin
        longint unsigned latency;
        latency = env.memory.ar_cycles[ar_index] - result.sent_at;
        if (latency > worst) worst = latency;
        measured++;
      end
      env.wait_quiet();
    end
    tb_log::measure("req_to_ar_cycles", real'(worst), "<=", 6.0, measured == 16);
    env.drain_and_check();
  endtask

  // R beat at the input to its DAT flit at the output
  task latency_r_dat();
    longint unsigned worst;
    int unsigned     measured;
    worst = 0;
    measured = 0;
    for (int i = 0; i < 16; i++) begin
      line_addr_t line;
      cache_op    result;
      int         beat_index;
      int         dat_index;
      int         cache;
      cache = i % CACHES;
      line = fresh_line();
      beat_index = env.memory.r_beat_cycles.size();
      dat_index = env.caches[cache].dat_log.size();
      do_op(cache, OP_LOAD, line, result);
      env.wait_quiet();
      for (int b = beat_index; b < env.memory.r_beat_cycles.size(); b++)
        for (int d = dat_index; d < env.caches[cache].dat_log.size(); d++)
          if (env.caches[cache].dat_log[d].msg == DAT_FILL &&
              env.caches[cache].dat_log[d].beat == env.memory.r_beat_index[b]) begin
            longint unsigned latency;
            latency = env.caches[cache].dat_cycles[d] - env.memory.r_beat_cycles[b];
            if (latency > worst) worst = latency;
            measured++;
          end
    end
    tb_log::measure("r_beat_to_dat_cycles", real'(worst), "<=", 2.0, measured == 16 * DWORDS);
    env.drain_and_check();
  endtask

  // REQ that needs snoops to its first SNP
  task latency_snoop();
    longint unsigned worst;
    int unsigned     measured;
    worst = 0;
    measured = 0;
    for (int i = 0; i < 16; i++) begin
      line_addr_t      line;
      cache_op         result;
      int              owner;
      int              requester;
      int              index;
      owner = i % CACHES;
      requester = (i + 1 + i / CACHES) % CACHES;
      if (requester == owner) requester = (owner + 1) % CACHES;
      line = fresh_line();
      if (i % 2) store(owner, line);
      else load(owner, line, ST_E);
      env.wait_quiet();
      index = env.caches[owner].snoops.size();
      do_op(requester, i % 4 < 2 ? OP_LOAD : OP_STORE, line, result);
      if (env.caches[owner].snoops.size() > index) begin
        longint unsigned latency;
        latency = env.caches[owner].snoops[index].arrival - result.sent_at;
        if (latency > worst) worst = latency;
        measured++;
      end
      env.wait_quiet();
    end
    tb_log::measure("req_to_first_snp_cycles", real'(worst), "<=", 6.0, measured == 16);
    env.drain_and_check();
  endtask

  // Last SRSP data flit to the first DAT flit of the Fill
  task latency_srsp_dat();
    longint unsigned worst;
    int unsigned     measured;
    worst = 0;
    measured = 0;
    for (int i = 0; i < 16; i++) begin
      line_addr_t      line;
      cache_op         result;
      int              owner;
      int              requester;
      snoop_record     record;
      owner = i % CACHES;
      requester = (owner + 1 + i % 3) % CACHES;
      line = fresh_line();
      store(owner, line);
      env.wait_quiet();
      do_op(requester, i % 2 ? OP_LOAD : OP_STORE, line, result);
      record = last_snoop(owner);
      if (record != null && record.line == line &&
          (record.answer == SRSP_OWNED_DATA || record.answer == SRSP_INVALID_DATA)) begin
        longint unsigned first;
        first = 0;
        foreach (env.caches[requester].dat_log[d])
          if (env.caches[requester].dat_cycles[d] > record.last_flit && first == 0 &&
              env.caches[requester].dat_log[d].msg == DAT_FILL)
            first = env.caches[requester].dat_cycles[d];
        if (first != 0) begin
          if (first - record.last_flit > worst) worst = first - record.last_flit;
          measured++;
        end
      end
      env.wait_quiet();
    end
    tb_log::measure("srsp_to_dat_cycles", real'(worst), "<=", 3.0, measured == 16);
    env.drain_and_check();
  endtask

  // EvictAck with four caches flushing at once
  task evict_ack_flush();
    longint unsigned worst;
    for (int round = 0; round < 3; round++) begin
      for (int c = 0; c < CACHES; c++)
        for (int i = 0; i < 16; i++) begin
          line_addr_t line;
          line = fresh_line();
          void'(op(c, i % 2 ? OP_STORE : OP_LOAD, line, i % DWORDS));
        end
      env.wait_quiet();
      foreach (env.caches[c]) env.caches[c].flush();
      env.wait_quiet();
    end
    worst = 0;
    foreach (env.caches[c]) if (env.caches[c].evict_ack_worst > worst) worst = env.caches[c].evict_ack_worst;
    foreach (env.caches[c])
      tb_log::info($sformatf("cache %0d: %0d EvictAcks, worst %0d cycles", c, env.caches[c].evict_acks,
                   env.caches[c].evict_ack_worst));
    tb_log::measure("evict_ack_worst_cycles", real'(worst), "<=", 24.0,
                    env.caches[0].evict_acks >= 48 && env.caches[1].evict_acks >= 48 &&
                    env.caches[2].evict_acks >= 48 && env.caches[3].evict_acks >= 48);
    env.drain_and_check();
  endtask

  // AXI R busy with four caches streaming distinct lines at 40 cycles of memory latency
  task read_bandwidth();
    longint unsigned first;
    longint unsigned last;
    int unsigned     beats;
    foreach (env.caches[c]) begin
      env.caches[c].stream_next = line_addr_t'(34'h0_0100_0000 + c * 34'h1000);
      env.caches[c].stream_left = 96;
      env.caches[c].stream_enabled = 1'b1;
    end
    env.wait_quiet();
    beats = env.memory.r_beat_cycles.size();
    first = env.memory.r_beat_cycles[0];
    last = env.memory.r_beat_cycles[beats-1];
    tb_log::info($sformatf("%0d R beats from cycle %0d to %0d", beats, first, last));
    tb_log::measure("axi_r_busy_percent", 100.0 * real'(beats) / real'(last - first + 1), ">=", 90.0,
                    beats == 4 * 96 * DWORDS);
    env.cfg.read_latency_min = 4;
    env.cfg.read_latency_max = 4;
    env.drain_and_check();
  endtask

  // Requests to lines that no other cache holds send no snoop
  task no_snoop();
    int unsigned total;
    int unsigned quiet;
    foreach (env.caches[c]) begin
      line_addr_t pool[$];
      repeat (10) pool.push_back(fresh_line());
      env.caches[c].pool = pool;
      env.caches[c].random_enabled = 1'b1;
    end
    cfg.mix_atomic = 0;
    env.wait_cycles(6000);
    env.stop_random();
    env.wait_quiet();
    total = 0;
    quiet = 0;
    foreach (env.caches[c]) foreach (env.caches[c].requests[i]) begin
      request_record record;
      record = env.caches[c].requests[i];
      if (!record.private_line || record.msg == REQ_ATOMIC_UNCACHED) continue;
      total++;
      if (record.snoops_seen == 0) quiet++;
    end
    tb_log::info($sformatf("%0d requests to unshared lines, %0d without a snoop", total, quiet));
    tb_log::measure("no_snoop_percent", total == 0 ? 0.0 : 100.0 * real'(quiet) / real'(total), ">=", 95.0,
                    total >= 100);
    env.drain_and_check();
  endtask

  // Registers: ID, STATUS, counters, errors on unmapped addresses
  task registers();
    bit [31:0] value;
    bit        error;
    line_addr_t line;
    env.apb_read(REG_ID, value, error);
    tb_log::check(value == HOME_BLOCK_ID && !error, $sformatf("ID reads %h", value));
    env.apb_write(REG_CTRL, 32'h5, error);
    env.apb_read(REG_CTRL, value, error);
    tb_log::check(value[3:0] == 4'h5 && !error, $sformatf("CTRL reads %h", value));
    env.apb_read(REG_STATUS, value, error);
    tb_log::check(value[3:0] == 4'hF && value[7:4] == 0 && value[12] && value[16] && !value[17],
                  $sformatf("STATUS reads %h at rest", value));
    env.apb_write(REG_COUNT_CLEAR, 32'h7FFF, error);
    line = fresh_line();
    load(0, line, ST_E);
    load(1, line, ST_S);
    store(2, line);
    load(3, line, ST_S);
    store(3, line);
    evict(3, line);
    env.wait_quiet();
    env.apb_read(REG_COUNT + 4 * 0, value, error);
    tb_log::check(value == 3, $sformatf("READ_SHARED counts %0d, expected 3", value));
    env.apb_read(REG_COUNT + 4 * 1, value, error);
    tb_log::check(value == 1, $sformatf("READ_UNIQUE counts %0d, expected 1", value));
    env.apb_read(REG_COUNT + 4 * 2, value, error);
    tb_log::check(value == 1, $sformatf("UPGRADE counts %0d, expected 1", value));
    env.apb_read(REG_COUNT + 4 * 6, value, error);
    tb_log::check(value == 1, $sformatf("WRITEBACK counts %0d, expected 1", value));
    env.apb_read(REG_COUNT + 4 * 11, value, error);
    tb_log::check(value == env.memory.read_bursts, $sformatf("MEM_READ counts %0d, memory saw %0d", value,
                  env.memory.read_bursts));
    env.apb_read(12'h0FC, value, error);
    tb_log::check(error, "unmapped address gave no PSLVERR");
    env.drain_and_check();
  endtask

  // Four caches on a small pool with random backpressure. The lines of one snoop-filter set
  // can outnumber its ways, so requests then wait for the caches' evictions.
  task random_traffic(bit atomics, bit io);
    line_addr_t pool[$];
    line_addr_t base;
    base = fresh_line();
    for (int set = 0; set < cfg.pool_sets; set++)
      for (int i = 0; i < cfg.pool_one_set; i++) pool.push_back(base + line_addr_t'(i * DIR_SETS + set * 37));
    for (int i = 1; i <= cfg.pool_near; i++) pool.push_back(base + line_addr_t'(i));
    if (atomics && cfg.mix_atomic == 0) cfg.mix_atomic = 6;
    if (io && cfg.io_rate_percent == 0) cfg.io_rate_percent = 5;
    tb_log::info($sformatf("pool of %0d lines, %0d in set %0d; AR/AW/W stall %0d%%, read latency %0d to %0d, write latency %0d to %0d, ACK hold %0d%%, I/O rate %0d%%",
                 pool.size(), cfg.pool_one_set, base[DIR_SET_W-1:0], cfg.ar_stall_percent,
                 cfg.read_latency_min, cfg.read_latency_max, cfg.write_latency_min,
                 cfg.write_latency_max, cfg.ack_hold_percent, cfg.io_rate_percent));
    foreach (env.caches[c]) begin
      env.caches[c].pool = pool;
      env.caches[c].random_enabled = 1'b1;
    end
    if (cfg.io_rate_percent != 0) begin
      env.io.pool = pool;
      env.io.random_enabled = 1'b1;
    end
    for (int phase = 0; phase < cfg.phases; phase++) begin
      for (int cycle = 0; cycle < 2000; cycle++) begin
        @(negedge vif.clk);
        sample_pressure(pool[0]);
      end
      tb_log::info($sformatf("phase %0d: %0d stores, %0d fills checked", phase, env.model.stores,
                   env.model.fills_checked));
    end
    tb_log::info($sformatf("at most %0d lines of set %0d held at once, %0d cycles with %0d or more; at most %0d grants waiting for their ACK, at most %0d requests and grants open on one ID",
                 most_in_set, pool[0][DIR_SET_W-1:0], cycles_set_full, DIR_WAYS, most_open_grants,
                 most_on_one_id));
    env.drain_and_check();
    check_no_back_invalidation(pool);
  endtask

  // A pool with at most 8 lines in every set can never fill a set, so nothing may have been
  // back-invalidated. A snoop filter left uncleared after reset fails here.
  task check_no_back_invalidation(line_addr_t pool[$]);
    int unsigned per_set[dir_set_t];
    int unsigned most;
    bit [31:0]   count;
    most = 0;
    foreach (pool[i]) begin
      dir_set_t set;
      set = pool[i][DIR_SET_W-1:0];
      per_set[set] = per_set.exists(set) ? per_set[set] + 1 : 1;
      if (per_set[set] > most) most = per_set[set];
    end
    if (most > DIR_WAYS) return;
    read_counter(COUNT_BACK_INVALIDATE, count);
    tb_log::check(count == 0, $sformatf("%0d back-invalidations with at most %0d pool lines in a set", count,
                  most));
  endtask

  // Count the lines of one snoop-filter set that some cache holds or is evicting, and the
  // grants whose ACK has not been sent
  int unsigned most_in_set;
  int unsigned cycles_set_full;
  int unsigned most_open_grants;
  int unsigned most_on_one_id;

  function void sample_pressure(line_addr_t probe);
    bit          held[line_addr_t];
    int unsigned grants;
    grants = 0;
    foreach (env.caches[c]) begin
      cache_agent agent;
      agent = env.caches[c];
      foreach (agent.state[line]) if (line[DIR_SET_W-1:0] == probe[DIR_SET_W-1:0]) held[line] = 1'b1;
      foreach (agent.victims[i])
        if (agent.victims[i].busy && agent.victims[i].line[DIR_SET_W-1:0] == probe[DIR_SET_W-1:0])
          held[agent.victims[i].line] = 1'b1;
      foreach (agent.grants_open[i]) begin
        grants += agent.grants_open[i];
        if (agent.grants_open[i] + (agent.mshrs[i].busy ? 1 : 0) > most_on_one_id)
          most_on_one_id = agent.grants_open[i] + (agent.mshrs[i].busy ? 1 : 0);
      end
    end
    if (held.size() > most_in_set) most_in_set = held.size();
    if (held.size() >= DIR_WAYS) cycles_set_full++;
    if (grants > most_open_grants) most_open_grants = grants;
  endfunction

  // Cache 0 owns the line in O and writes it back as the SnpInvalid of a WriteUnique or an
  // AtomicUncached arrives, answering from the victim entry, while cache 2 answers for its shared
  // copy around the cycle in which the writeback's last flit arrives. The home writes the merged
  // line, so the writeback must be discarded or written ahead of it, never after it.
  task writeback_crossing_merge();
    for (int round = 0; round < 40; round++) begin
      line_addr_t line;
      cache_op    atomic;
      io_request  request;
      bit [511:0] data;
      int unsigned delay;
      line = fresh_line();
      delay = 1 + round / 2;
      store(0, line);
      load(2, line, ST_S);
      env.wait_quiet();

      // Start the writeback as the snoop arrives and let cache 2 answer a set time later
      env.caches[0].evict_on_snoop[line] = 1'b1;
      env.caches[0].snoop_delay_fixed = 1;
      env.caches[2].snoop_delay_fixed = delay;
      for (int i = 0; i < 8; i++) data[i*64+:64] = line_values::fresh();
      if (round % 2 == 0) begin
        request = env.io.write_unique(line, data, 64'h0F0F_00FF_FF00_F0F0);
        env.wait_io(request);
      end else begin
        atomic = env.caches[1].push_atomic(line, 2, AMO_XOR, line_values::fresh(), 8'hFF);
        env.wait_op(atomic);
      end
      env.wait_quiet();
      env.caches[0].snoop_delay_fixed = 0;
      env.caches[2].snoop_delay_fixed = 0;

      // Check that memory and a later reader see the merged line
      tb_log::check(env.memory.read_line(line) == env.model.current(line), $sformatf(
                    "%s of %h crossed by a writeback (sharer answers after %0d cycles): memory does not hold the merged line",
                    round % 2 == 0 ? "WriteUnique" : "AtomicUncached", line, delay));
      load(3, line, ST_E);
    end
    env.drain_and_check();
  endtask

  // Helpers of the race tests
  task wait_sent(cache_op result);
    while (!result.sent_request && !result.done) @(negedge vif.clk);
  endtask

  function snoop_record snoop_since(int cache, line_addr_t line, longint unsigned since);
    foreach (env.caches[cache].snoops[i])
      if (env.caches[cache].snoops[i].line == line && env.caches[cache].snoops[i].arrival >= since)
        return env.caches[cache].snoops[i];
    return null;
  endfunction

  task check_error_register(string what);
    bit [31:0] value;
    bit        error;
    env.apb_read(REG_ERROR, value, error);
    tb_log::check(value == 0 && !error, $sformatf("%s: ERROR reads %h", what, value));
  endtask

  // Cache 0 holds the line in M (or E) and starts its WriteBackDirty (or EvictClean) just after
  // cache 1 has sent a ReadUnique of it. Cache 0 answers the SnpInvalid only after its EvictAck,
  // from an empty victim entry, with Invalid, so the writeback's data must be in memory before
  // the home reads the line for cache 1.
  task race_writeback_snoop_removal();
    int unsigned raced;
    int unsigned rounds;
    raced = 0;
    rounds = 0;
    for (int dirty = 1; dirty >= 0; dirty--)
      for (int offset = 0; offset < 14; offset++) begin
        line_addr_t      line;
        cache_op         taker;
        cache_op         victim;
        snoop_record     record;
        bit [511:0]      expected;
        longint unsigned start;
        longint unsigned written;
        int              reads_after;
        bit              read_early;
        line = fresh_line();
        if (dirty != 0) store(0, line);
        else load(0, line, ST_E);
        env.wait_quiet();
        expected = env.model.current(line);

        // Race the eviction against the lookup and hold the snoop answer past the EvictAck
        env.caches[0].snoop_delay_fixed = 48;
        start = env.now;
        taker = op(1, OP_STORE, line, 5);
        wait_sent(taker);
        env.wait_cycles(offset);
        victim = op(0, OP_EVICT, line);
        env.wait_op(taker);
        env.wait_op(victim);
        env.wait_quiet();
        env.caches[0].snoop_delay_fixed = 0;
        rounds++;

        // Count the rounds in which the lookup found cache 0 and its answer came after the EvictAck
        record = snoop_since(0, line, start);
        if (record != null && record.answer == SRSP_INVALID && victim.finished_at < record.last_flit)
          raced++;
        tb_log::check(!taker.err && taker.fill_data == expected, $sformatf(
                      "%s raced by a ReadUnique of %h (offset %0d): the Fill does not carry the last written value",
                      dirty != 0 ? "WriteBackDirty" : "EvictClean", line, offset));

        // Check that the line was written before any read of it for the requester
        written = 0;
        foreach (env.memory.write_lines[i])
          if (env.memory.write_lines[i] == line && env.memory.write_cycles[i] >= start && written == 0)
            written = env.memory.write_cycles[i];
        reads_after = 0;
        read_early = 1'b0;
        foreach (env.memory.ar_lines[i])
          if (env.memory.ar_lines[i] == line && env.memory.ar_cycles[i] >= start) begin
            reads_after++;
            if (dirty != 0 && (written == 0 || env.memory.ar_cycles[i] <= written)) read_early = 1'b1;
          end
        if (dirty != 0)
          tb_log::check(written != 0 && !read_early, $sformatf(
                        "WriteBackDirty of %h (offset %0d): written in cycle %0d, %0d reads, a read came first",
                        line, offset, written, reads_after));

        // Check that the directory still records the requester as owner
        start = env.now;
        load(2, line, ST_S);
        tb_log::check(snoops_of(1, line, start) == 1, $sformatf(
                      "ReadShared of %h after the race (offset %0d): cache 1 saw %0d snoops, expected 1",
                      line, offset, snoops_of(1, line, start)));
        expect_answer(1, SNP_SHARED, SRSP_OWNED_DATA, "ReadShared after the race");
      end
    tb_log::info($sformatf("%0d of %0d rounds answered the snoop Invalid after the EvictAck", raced, rounds));
    tb_log::check(raced >= rounds / 2, "too few rounds raced the eviction against the lookup");
    check_error_register("race_writeback_snoop_removal");
    env.drain_and_check();
  endtask

  // Cache 0 holds the line in E and sends its EvictClean while cache 1's ReadUnique is between
  // its lookup and its grant, so the eviction removes the last recorded holder of a line that
  // the slot is about to grant to cache 1.
  task race_evict_last_holder();
    int unsigned raced;
    int unsigned rounds;
    raced = 0;
    rounds = 0;
    for (int delay = 0; delay < 2; delay++)
      for (int offset = 0; offset < 20; offset++) begin
        line_addr_t      line;
        cache_op         taker;
        cache_op         victim;
        cache_op         later;
        snoop_record     record;
        longint unsigned start;
        line = fresh_line();
        load(0, line, ST_E);
        env.wait_quiet();

        env.caches[0].snoop_delay_fixed = delay != 0 ? 14 : 1;
        start = env.now;
        taker = op(1, OP_STORE, line, 2);
        wait_sent(taker);
        env.wait_cycles(offset);
        victim = op(0, OP_EVICT, line);
        env.wait_op(taker);
        env.wait_op(victim);
        env.wait_quiet();
        env.caches[0].snoop_delay_fixed = 0;
        rounds++;
        record = snoop_since(0, line, start);
        if (record != null && victim.finished_at < taker.finished_at) raced++;
        tb_log::check(taker.granted == ST_E && !taker.err, $sformatf(
                      "ReadUnique of %h raced by an EvictClean (offset %0d) granted %s", line, offset,
                      state_name(taker.granted)));

        // Check that a later request snoops the recorded owner and gets its data
        start = env.now;
        later = op(2, offset % 2 != 0 ? OP_LOAD : OP_STORE, line, 6);
        env.wait_op(later);
        tb_log::check(snoops_of(1, line, start) == 1, $sformatf(
                      "request of %h after the race (offset %0d): cache 1 saw %0d snoops, expected 1",
                      line, offset, snoops_of(1, line, start)));
        expect_answer(1, offset % 2 != 0 ? SNP_SHARED : SNP_INVALID,
                      offset % 2 != 0 ? SRSP_OWNED_DATA : SRSP_INVALID_DATA, "request after the race");
        env.wait_quiet();
      end
    tb_log::info($sformatf("%0d of %0d rounds took the EvictAck before the Fill after a snoop", raced, rounds));
    tb_log::check(raced >= rounds / 2, "too few rounds raced the eviction against the grant");
    check_error_register("race_evict_last_holder");
    env.drain_and_check();
  endtask

  // Each answer below is followed by a memory write that the W channel holds up, and the
  // requester sends a new request on the same transaction ID in the cycle after the answer,
  // while the home may still be finishing the first one.
  task txn_reuse_after_answer();
    longint unsigned reuse_gap;
    reuse_gap = cfg.early_reuse ? 0 : 1;
    for (int round = 0; round < 12; round++) begin
      line_addr_t line;
      line_addr_t other;
      int         kind;
      int         hold;
      line = fresh_line();
      other = fresh_line();
      kind = round % 4;
      hold = 20 + 7 * round;
      if (kind == 0 || kind == 1) begin
        cache_op first;
        cache_op second;
        int      requester;
        requester = 1 + round % 3;

        // Send a ReadShared answered from an owner's InvalidData, or an AtomicUncached over an M line
        store(0, line);
        env.wait_quiet();
        if (kind == 0) begin
          env.caches[0].evict_on_snoop[line] = 1'b1;
          env.caches[0].snoop_delay_fixed = 8;
        end
        env.memory.w_hold = 1'b1;
        env.caches[requester].forced_txn = round % CACHE_TXNS;
        if (kind == 0) first = op(requester, OP_LOAD, line, 0);
        else first = env.caches[requester].push_atomic(line, 3, AMO_ADD, 64'h1111, 8'hFF);
        second = op(requester, round % 2 != 0 ? OP_STORE : OP_LOAD, other, 4);
        release_w(hold);
        env.wait_op(first);
        env.wait_op(second);
        env.caches[requester].forced_txn = -1;
        env.caches[0].snoop_delay_fixed = 0;
        if (kind == 0) expect_answer(0, SNP_SHARED, SRSP_INVALID_DATA, "ReadShared over a writeback");
        tb_log::check(second.sent_at == first.finished_at + reuse_gap, $sformatf(
                      "reuse of txn %0d: answer in cycle %0d, new request in cycle %0d", round % CACHE_TXNS,
                      first.finished_at, second.sent_at));
        tb_log::check(!first.err && !second.err && second.granted != ST_I, $sformatf(
                      "request on reused txn %0d of cache %0d: err %0d, granted %s", round % CACHE_TXNS,
                      requester, second.err, state_name(second.granted)));
      end else begin
        io_request  first;
        io_request  second;
        bit [511:0] data;

        // Send a WriteUnique, or a ReadOnce answered from an owner's InvalidData
        for (int i = 0; i < 8; i++) data[i*64+:64] = line_values::fresh();
        store(0, line);
        env.wait_quiet();
        if (kind == 3) begin
          env.caches[0].evict_on_snoop[line] = 1'b1;
          env.caches[0].snoop_delay_fixed = 8;
        end
        env.memory.w_hold = 1'b1;
        env.io.forced_txn = (round * 5) % IO_TXNS;
        if (kind == 2) first = env.io.write_unique(line, data, round % 4 == 2 ? '1 : 64'h00FF_F00F_0000_FFFF);
        else first = env.io.read_once(line);
        second = round % 8 < 4 ? env.io.read_once(other) : env.io.write_unique(other, ~data, '1);
        release_w(hold);
        env.wait_io(first);
        env.wait_io(second);
        env.io.forced_txn = -1;
        env.caches[0].snoop_delay_fixed = 0;
        tb_log::check(second.sent_at == first.finished_at + reuse_gap, $sformatf(
                      "reuse of I/O txn %0d: answer in cycle %0d, new request in cycle %0d",
                      (round * 5) % IO_TXNS, first.finished_at, second.sent_at));
        tb_log::check(!first.err && !second.err, $sformatf("I/O requests on reused txn %0d: err %0d and %0d",
                      (round * 5) % IO_TXNS, first.err, second.err));
      end
      env.wait_quiet();
      check_error_register($sformatf("txn reuse round %0d", round));
    end
    env.drain_and_check();
  endtask

  // Hold W not ready until a burst has waited the given number of cycles
  task release_w(int unsigned hold);
    int unsigned waited;
    waited = 0;
    while (waited < hold) begin
      @(negedge vif.clk);
      if (vif.w_valid === 1'b1) waited++;
      if (waited == 0 && env.now - tb_log::last_progress > 1000) break;
    end
    env.memory.w_hold = 1'b0;
  endtask

  // Reset of the whole home in mid-traffic, with every cache reset with it, then the first
  // accesses as soon as the credits allow them
  task home_reset_traffic();
    line_addr_t      kept[$];
    bit [511:0]      values[$];
    line_addr_t      pool[$];
    cache_op         first[CACHES];
    io_request       first_read;
    longint unsigned released;
    bit [31:0]       value;
    bit              error;

    // Write lines with known values to memory
    for (int i = 0; i <= CACHES; i++) begin
      line_addr_t line;
      line = fresh_line();
      store(i % CACHES, line);
      evict(i % CACHES, line);
      kept.push_back(line);
    end
    env.wait_quiet();
    foreach (kept[i]) values.push_back(env.memory.read_line(kept[i]));

    // Run random traffic with I/O and reset the home in the middle of it
    repeat (10) pool.push_back(fresh_line());
    cfg.mix_atomic = 6;
    cfg.io_rate_percent = 10;
    cfg.backpressure(20);
    foreach (env.caches[c]) begin
      env.caches[c].pool = pool;
      env.caches[c].random_enabled = 1'b1;
    end
    env.io.pool = pool;
    env.io.random_enabled = 1'b1;
    env.wait_cycles(1500 + rng.below(500));
    tb_log::info($sformatf("%0d stores before the reset", env.model.stores));
    env.reset_home(6 + rng.below(10));

    // Queue the first accesses while the home is in reset
    foreach (env.caches[c]) first[c] = op(c, OP_LOAD, kept[c], 1);
    first_read = env.io.read_once(kept[CACHES]);

    // Read STATUS in the first cycle after the reset ends, two edges after the release
    while (env.reset_cycles_left != 0) @(posedge vif.clk);
    released = env.released_at;
    while (env.now < released + 1) @(posedge vif.clk);
    env.apb_read(REG_STATUS, value, error);
    tb_log::check(!error && value[16] == 1'b0 && value[3:0] == 0 && value[12] == 1'b0, $sformatf(
                  "STATUS reads %h during the clear walk", value));
    env.apb_read(REG_ID, value, error);
    tb_log::check(value == HOME_BLOCK_ID && !error, $sformatf("ID reads %h during the clear walk", value));

    env.wait_ready();
    tb_log::info($sformatf("outputs checked quiet in %0d cycles of reset and clear walk, %0d resets",
                 env.quiet_cycles_checked, env.resets + 1));
    for (int p = 0; p < PORTS; p++)
      tb_log::info($sformatf("port %0d link-up rose %0d cycles after the release", p,
                   env.link_up_at[p] - released));
    foreach (env.caches[c])
      tb_log::check(env.caches[c].power_op != null && env.caches[c].power_op.kind == OP_ATTACH &&
                    env.caches[c].power_op.sent_at == env.caches[c].first_req_credit_at, $sformatf(
                    "cache %0d: Attach in cycle %0d, first REQ credit usable in cycle %0d", c,
                    env.caches[c].power_op.sent_at, env.caches[c].first_req_credit_at));
    foreach (env.caches[c]) begin
      env.wait_op(first[c]);
      tb_log::check(!first[c].err && first[c].fill_data == values[c], $sformatf(
                    "cache %0d: first load after the reset of %h err %0d, data %s", c, kept[c],
                    first[c].err, first[c].fill_data == values[c] ? "as in memory" : "differs from memory"));
    end
    env.wait_io(first_read);
    tb_log::check(first_read.sent_at == env.io.first_credit_at, $sformatf(
                  "ReadOnce sent in cycle %0d, first IOREQ credit usable in cycle %0d", first_read.sent_at,
                  env.io.first_credit_at));
    tb_log::check(!first_read.err && first_read.rdata == values[CACHES], $sformatf(
                  "first ReadOnce after the reset: err %0d, data %s", first_read.err,
                  first_read.rdata == values[CACHES] ? "as in memory" : "differs from memory"));
    env.apb_read(REG_STATUS, value, error);
    tb_log::check(value[16] && value[3:0] == 4'hF && value[12], $sformatf("STATUS reads %h after the reset", value));

    // Run traffic again
    foreach (env.caches[c]) env.caches[c].random_enabled = 1'b1;
    env.io.random_enabled = 1'b1;
    env.wait_cycles(4000);
    tb_log::info($sformatf("%0d stores in all", env.model.stores));
    env.drain_and_check();
  endtask

  function int unsigned total_fills();
    int unsigned count;
    count = 0;
    foreach (env.caches[c]) count += env.caches[c].fills;
    return count;
  endfunction

  // The I/O agent holds back its IORSP credits for 200 cycles while four ReadOnce requests and
  // a WriteUnique wait for them, and the caches run random traffic on other lines meanwhile.
  task io_credit_starve();
    line_addr_t      pool[$];
    line_addr_t      lines[$];
    io_request       reads[$];
    io_request       write;
    bit [511:0]      data;
    int unsigned     fills_before;
    int unsigned     fills_during;
    int unsigned     flits_before;
    int unsigned     flits_during;
    int unsigned     open_at_release;
    longint unsigned release_at;

    // Start the cache traffic on a pool of its own
    repeat (16) pool.push_back(fresh_line());
    foreach (env.caches[c]) begin
      env.caches[c].pool = pool;
      env.caches[c].random_enabled = 1'b1;
    end
    env.wait_cycles(300);

    // Hold the credits and send the I/O requests back to back
    repeat (5) lines.push_back(fresh_line());
    for (int i = 0; i < 8; i++) data[i*64+:64] = line_values::fresh();
    fills_before = total_fills();
    flits_before = env.io.rsp_cycles.size();
    release_at = env.now + 200;
    env.io.rsp_hold_until = release_at;
    for (int i = 0; i < 4; i++) reads.push_back(env.io.read_once(lines[i]));
    write = env.io.write_unique(lines[4], data, '1);
    while (env.now < release_at) @(negedge vif.clk);

    // Check that the caches kept going and the I/O port stayed within its credits
    fills_during = total_fills() - fills_before;
    flits_during = env.io.rsp_cycles.size() - flits_before;
    open_at_release = 0;
    foreach (reads[i]) if (!reads[i].done) open_at_release++;
    if (!write.done) open_at_release++;
    tb_log::info($sformatf("credit hold: %0d cache fills, %0d IORSP flits, %0d I/O requests open at the release",
                 fills_during, flits_during, open_at_release));
    tb_log::check(flits_during <= cfg.iorsp_credits, $sformatf(
                  "%0d IORSP flits during the hold with %0d credits", flits_during, cfg.iorsp_credits));
    // Three credits can carry the Comp but no whole ReadData
    tb_log::check(open_at_release >= 4, $sformatf("only %0d I/O requests waited for credits", open_at_release));
    tb_log::check(fills_during >= 16, $sformatf("only %0d cache fills while the I/O port was starved",
                  fills_during));

    // Check every answer once the credits come back
    foreach (reads[i]) begin
      env.wait_io(reads[i]);
      tb_log::check(!reads[i].err && reads[i].beats == DWORDS &&
                    reads[i].rdata == env.memory.read_line(lines[i]), $sformatf(
                    "ReadOnce of %h after the credit hold: err %0d, %0d beats, data %s", lines[i],
                    reads[i].err, reads[i].beats,
                    reads[i].rdata == env.memory.read_line(lines[i]) ? "as in memory" : "differs"));
    end
    env.wait_io(write);
    tb_log::check(!write.err, "WriteUnique after the credit hold answered with err");
    env.stop_random();
    env.settle();
    tb_log::check(env.memory.read_line(lines[4]) == data, "WriteUnique data not in memory");
    env.drain_and_check();
  endtask

  // Check the Fill flits of one request: eight beats, each once, all with the same err
  function void check_fill_flits(int cache, int from, bit expect_err, string what);
    txn_id_t     txn;
    bit [7:0]    beats;
    int unsigned count;
    int unsigned errors;
    txn = env.caches[cache].requests[$].txn;
    beats = '0;
    count = 0;
    errors = 0;
    for (int i = from; i < env.caches[cache].dat_log.size(); i++) begin
      dat_flit_t flit;
      flit = env.caches[cache].dat_log[i];
      if (flit.msg != DAT_FILL || flit.txn != txn) continue;
      count++;
      beats[flit.beat] = 1'b1;
      if (flit.err) begin
        errors++;
        tb_log::check(flit.data == 0, $sformatf("%s: error Fill beat %0d with data", what, flit.beat));
      end
    end
    tb_log::check(count == DWORDS && beats == 8'hFF && errors == (expect_err ? DWORDS : 0), $sformatf(
                  "%s: %0d Fill flits, beats %b, %0d with err, expected 8 with err %0d", what, count,
                  beats, errors, expect_err));
  endfunction

  // Read ERROR after the traffic has settled, expect MEM_READ, then clear it
  task expect_mem_read_error(string what);
    bit [31:0] value;
    bit        error;
    env.wait_quiet();
    env.apb_read(REG_ERROR, value, error);
    tb_log::check(!error && value[ERROR_MEM_READ], $sformatf("%s: ERROR reads %h", what, value));
    env.apb_write(REG_ERROR, 32'hF, error);
    env.apb_read(REG_ERROR, value, error);
    tb_log::check(!error && value == 0, $sformatf("%s: ERROR reads %h after the clear", what, value));
  endtask

  // R beats that fail one at a time: on beat 0 or a later beat, for a Fill streamed from memory
  // and for one sent from the line buffer after the snoop answers.
  task read_error_beat();
    line_addr_t      line;
    cache_op         result;
    longint unsigned start;
    int              from;

    // Fail beat 0 of a streamed Fill
    tb_log::info("streamed Fill, SLVERR on beat 0");
    line = fresh_line();
    env.memory.add_read_error_beats(line, 8'h01, AXI_RESP_SLVERR);
    from = env.caches[0].dat_log.size();
    do_op(0, OP_LOAD, line, result);
    tb_log::check(result.err && env.caches[0].line_state(line) == ST_I, $sformatf(
                  "SLVERR on beat 0: err %0d, cache 0 holds %s", result.err,
                  state_name(env.caches[0].line_state(line))));
    check_fill_flits(0, from, 1'b1, "SLVERR on beat 0");
    expect_mem_read_error("SLVERR on beat 0");
    env.memory.read_errors.delete();
    start = env.now;
    do_op(1, OP_STORE, line, result);
    tb_log::check(!result.err && snoops_of(0, line, start) == 0, $sformatf(
                  "ReadUnique after an error Fill: err %0d, %0d snoops to the failed requester", result.err,
                  snoops_of(0, line, start)));

    // Fail beat 5 of a streamed Fill, whose flits carry err from the failed beat on
    tb_log::info("streamed Fill, SLVERR on beat 5");
    line = fresh_line();
    env.memory.add_read_error_beats(line, 8'h20, AXI_RESP_SLVERR);
    from = env.caches[0].dat_log.size();
    do_op(0, OP_LOAD, line, result);
    tb_log::check(result.err && env.caches[0].line_state(line) == ST_I, $sformatf(
                  "SLVERR on beat 5: err %0d, cache 0 holds %s", result.err,
                  state_name(env.caches[0].line_state(line))));
    void'(check_late_error_fill(0, from, line, "SLVERR on beat 5"));
    expect_mem_read_error("SLVERR on beat 5");
    env.memory.read_errors.delete();
    start = env.now;
    do_op(1, OP_STORE, line, result);
    tb_log::check(!result.err && snoops_of(0, line, start) == 0, $sformatf(
                  "ReadUnique after a Fill with a late SLVERR: err %0d, %0d snoops to the failed requester",
                  result.err, snoops_of(0, line, start)));

    // Fail beat 0 of a Fill held in the line buffer until the sharers answer
    buffered_error_fill(1'b0);
    env.drain_and_check();
  endtask

  // A ReadUnique over two sharers whose answers come late, so that the whole line is in the
  // line buffer before the Fill starts, with SLVERR on beat 0 or on beat 5.
  task buffered_error_fill(bit late);
    line_addr_t      line;
    cache_op         result;
    longint unsigned start;
    longint unsigned first_flit;
    int              from;
    snoop_record     answer;
    tb_log::info($sformatf("Fill from the line buffer, SLVERR on beat %0d", late ? 5 : 0));
    line = fresh_line();
    load(2, line, ST_E);
    load(3, line, ST_S);
    env.wait_quiet();
    env.memory.add_read_error_beats(line, late ? 8'h20 : 8'h01, AXI_RESP_SLVERR);
    env.caches[2].snoop_delay_fixed = 40;
    env.caches[3].snoop_delay_fixed = 40;

    // Accept the data as read should the Fill go out without err, so that only the err check fails
    if (late) begin
      bit [511:0] as_read;
      as_read = env.memory.read_line(line);
      as_read[5*64+:64] = axi_memory::error_data(5);
      env.caches[0].expected_fill[line] = as_read;
    end
    from = env.caches[0].dat_log.size();
    start = env.now;
    do_op(0, OP_STORE, line, result);
    env.caches[0].expected_fill.delete(line);
    answer = snoop_since(2, line, start);
    first_flit = 0;
    for (int i = from; i < env.caches[0].dat_log.size(); i++)
      if (first_flit == 0 && env.caches[0].dat_log[i].msg == DAT_FILL) first_flit = env.caches[0].dat_cycles[i];
    tb_log::check(answer != null && first_flit > answer.last_flit, "the Fill did not wait for the snoop answers");
    env.caches[2].snoop_delay_fixed = 0;
    env.caches[3].snoop_delay_fixed = 0;
    tb_log::check(result.msg == REQ_READ_UNIQUE && result.err && env.caches[0].line_state(line) == ST_I,
                  $sformatf("buffered Fill, SLVERR on beat %0d: %s err %0d, cache 0 holds %s", late ? 5 : 0,
                  result.msg.name(), result.err, state_name(env.caches[0].line_state(line))));
    check_fill_flits(0, from, 1'b1, $sformatf("buffered Fill, SLVERR on beat %0d", late ? 5 : 0));
    expect_mem_read_error($sformatf("buffered Fill, SLVERR on beat %0d", late ? 5 : 0));
    env.memory.read_errors.delete();
    start = env.now;
    do_op(1, OP_STORE, line, result);
    tb_log::check(!result.err && all_snoops(line, start) == 0, $sformatf(
                  "ReadUnique after a buffered error Fill: err %0d, %0d snoops", result.err,
                  all_snoops(line, start)));
  endtask

  // SLVERR on beat 5 of a Fill sent from the line buffer. Every beat is in before the first
  // flit leaves, so every flit carries err.
  task read_error_late_buffered();
    buffered_error_fill(1'b1);
    env.drain_and_check();
  endtask

  // Cache 0 holds the line in E or M and holds its answer to cache 1's SnpShared, evicts the line
  // and sends Detach after the EvictAck, then answers. The answer delay is swept so that it
  // reaches the home both before and after the Detach.
  task detach_snoop_cross();
    int unsigned answers_ahead;
    int unsigned answers_behind;
    answers_ahead = 0;
    answers_behind = 0;
    for (int dirty = 0; dirty < 2; dirty++)
      for (int delay = 1; delay <= 44; delay += delay < 24 ? 1 : 4) begin
        line_addr_t      line;
        cache_op         taker;
        cache_op         power;
        snoop_record     record;
        longint unsigned start;
        line = fresh_line();
        if (dirty != 0) store(0, line);
        else load(0, line, ST_E);
        env.wait_quiet();

        // Evict as the snoop arrives and detach once the EvictAck is in
        env.caches[0].evict_on_snoop[line] = 1'b1;
        env.caches[0].snoop_delay_fixed = delay;
        start = env.now;
        taker = op(1, OP_LOAD, line, 0);
        while (snoop_since(0, line, start) == null && !taker.done) @(negedge vif.clk);
        power = op(0, OP_DETACH, '0);
        env.wait_op(taker);
        env.wait_op(power);
        env.caches[0].snoop_delay_fixed = 0;
        record = snoop_since(0, line, start);
        if (record == null) begin
          tb_log::fail($sformatf("ReadShared of %h (delay %0d) sent no snoop to the owner", line, delay));
        end else begin
          tb_log::check(record.last_flit != 0 && env.caches[0].detach_ack_at > record.last_flit, $sformatf(
                        "%h (delay %0d): snoop answered in cycle %0d, DetachAck in cycle %0d", line, delay,
                        record.last_flit, env.caches[0].detach_ack_at));
          if (record.last_flit < env.caches[0].detach_sent_at) answers_ahead++;
          else answers_behind++;
        end
        tb_log::check(!taker.err && taker.granted == ST_E, $sformatf(
                      "ReadShared of %h crossing a Detach (delay %0d): err %0d, granted %s", line, delay,
                      taker.err, state_name(taker.granted)));

        // Attach again and check that only cache 1 is recorded
        power = op(0, OP_ATTACH, '0);
        env.wait_op(power);
        env.wait_quiet();
        start = env.now;
        load(2, line, ST_S);
        tb_log::check(snoops_of(0, line, start) == 0 && snoops_of(1, line, start) == 1, $sformatf(
                      "ReadShared of %h after the Detach (delay %0d): %0d snoops to cache 0, %0d to cache 1",
                      line, delay, snoops_of(0, line, start), snoops_of(1, line, start)));
      end
    tb_log::info($sformatf("%0d snoop answers before the Detach, %0d after it", answers_ahead, answers_behind));
    tb_log::check(answers_ahead != 0 && answers_behind != 0, "the sweep did not put the answer on both sides of the Detach");
    check_error_register("detach_snoop_cross");
    env.drain_and_check();
  endtask

  `include "bb_home_tb_endpoint_tests.svh"
  `include "bb_home_tb_window_tests.svh"
  `include "bb_home_tb_plan_tests.svh"
endclass
