// System tests

// Registers of the L1D and the home
localparam bit [11:0] L1D_STATUS = 12'h008;
localparam bit [11:0] L1D_CMD = 12'h00C;
localparam bit [11:0] L1D_ERROR = 12'h010;
localparam bit [31:0] L1D_ATTACHED = 32'h02;
localparam bit [31:0] L1D_FLUSHING = 32'h04;
localparam bit [31:0] L1D_DETACHED = 32'h10;
localparam bit [31:0] L1D_CMD_FLUSH = 32'h1;
localparam bit [31:0] L1D_CMD_POWER_DOWN = 32'h2;
localparam bit [31:0] L1D_CMD_ATTACH = 32'h4;
localparam bit [31:0] L1D_FILL_ERROR = 32'h10;

localparam bit [11:0] HOME_STATUS = 12'h008;
localparam bit [11:0] HOME_ERROR = 12'h010;
localparam bit [11:0] HOME_COUNT_CLEAR = 12'h018;
localparam bit [11:0] HOME_COUNT = 12'h100;
localparam int unsigned HOME_DETACHED_SHIFT = 4;
localparam bit [31:0] HOME_READY = 32'h1_0000;
localparam bit [31:0] HOME_BUSY = 32'h2_0000;
localparam bit [31:0] HOME_ERROR_MEM_READ = 32'h2;
localparam bit [31:0] HOME_ERROR_LINE_LOST = 32'h8;
localparam int unsigned COUNT_BACK_INVALIDATE = 10;
localparam int unsigned COUNT_LINE_LOST = 14;

class sys_test_runner;
  virtual bb_sys_core_if core_vif[CORES];
  virtual bb_sys_home_if home_vif;
  sys_config             cfg;
  sys_env                env;
  int unsigned           seed;
  tb_rng                 rng;
  int unsigned           phase;

  function new(virtual bb_sys_core_if core_vif[CORES], virtual bb_sys_home_if home_vif, bit amo_en,
               bit snoop_filter_en, int unsigned seed);
    this.core_vif = core_vif;
    this.home_vif = home_vif;
    this.seed = seed;
    cfg = new();
    cfg.amo_en = amo_en;
    cfg.snoop_filter_en = snoop_filter_en;
    rng = new(64'(seed) * 64'd7919 + 64'd23);
  endfunction

  task run(string name);
    cfg.apply_plusargs();
    tb_log::trace_on = $test$plusargs("trace");
    tb_log::info($sformatf("test %s, seed %0d, AMO_EN %0d, SNOOP_FILTER_EN %0d", name, seed, cfg.amo_en,
                 cfg.snoop_filter_en));
    case (name)
      "sys_random": sys_random();
      "sys_flush_rejoin": sys_flush_rejoin();
      "sys_l1d_reset": sys_l1d_reset();
      "sys_set_conflict": sys_set_conflict();
      "sys_stream": sys_stream();
      "sys_read_error_late": sys_read_error_late();
      default: tb_log::fail($sformatf("unknown test %s", name));
    endcase
    report();
    tb_log::finish();
  endtask

  task bring_up();
    env = new(core_vif, home_vif, cfg, 64'(seed));
    env.start();
    env.wait_all_attached();
    tb_log::info("four caches attached, I/O link up");
  endtask

  function void report();
    if (env == null) return;
    foreach (env.cores[i])
      tb_log::info($sformatf("core %0d: %0d loads, %0d stores, %0d AMOs, %0d LR, %0d SC (%0d failed), %0d FENCE, %0d dropped by reset; link: %0d fills, %0d upgrade grants, %0d evictions, %0d AtomicUncached, %0d snoops answered %0d/%0d/%0d/%0d (Invalid/Shared/InvalidData/OwnedData)",
                   i, env.cores[i].accepted[OP_LOAD], env.cores[i].accepted[OP_STORE],
                   env.cores[i].accepted[OP_AMO], env.cores[i].accepted[OP_LR], env.cores[i].accepted[OP_SC],
                   env.cores[i].sc_failure, env.cores[i].accepted[OP_FENCE], env.cores[i].dropped,
                   env.links[i].fills, env.links[i].upgrades, env.links[i].evictions, env.links[i].atomics,
                   env.links[i].snoops, env.links[i].answers[0], env.links[i].answers[1],
                   env.links[i].answers[2], env.links[i].answers[3]));
    tb_log::info($sformatf("I/O: %0d ReadOnce, %0d WriteUnique (%0d partial); memory: %0d reads, %0d writes",
                 env.io.reads_done, env.io.writes_done, env.io.partial_writes, env.memory.read_bursts,
                 env.memory.write_bursts));
    tb_log::info($sformatf("checker: %0d bytes loaded, %0d byte writes named, %0d atomic writes",
                 env.coherence.loads_checked, env.coherence.writes_named, env.coherence.atomic_writes));
  endfunction

  // Registers
  task l1d_write(int core, bit [11:0] addr, bit [31:0] data);
    bit [31:0] ignored;
    bit        error;
    env.l1d_access(core, 1'b1, addr, data, ignored, error);
    tb_log::check(!error, $sformatf("core %0d: APB write of %h to %h failed", core, data, addr));
  endtask

  task l1d_read(int core, bit [11:0] addr, output bit [31:0] data);
    bit error;
    env.l1d_access(core, 1'b0, addr, '0, data, error);
    tb_log::check(!error, $sformatf("core %0d: APB read of %h failed", core, addr));
  endtask

  task home_write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] ignored;
    bit        error;
    env.home_access(1'b1, addr, data, ignored, error);
    tb_log::check(!error, $sformatf("home: APB write of %h to %h failed", data, addr));
  endtask

  task home_read(bit [11:0] addr, output bit [31:0] data);
    bit error;
    env.home_access(1'b0, addr, '0, data, error);
    tb_log::check(!error, $sformatf("home: APB read of %h failed", addr));
  endtask

  task home_counter(int unsigned index, output bit [31:0] value);
    home_read(HOME_COUNT + 12'(4 * index), value);
  endtask

  // Poll an L1D's STATUS until it reads a value
  task wait_status(int core, bit [31:0] expected, int unsigned limit, string what);
    bit [31:0]       data;
    longint unsigned start;
    start = env.now;
    forever begin
      l1d_read(core, L1D_STATUS, data);
      if (data == expected) break;
      if (env.now - start > limit) begin
        tb_log::fail($sformatf("core %0d: %s: STATUS still reads %h after %0d cycles, expected %h", core,
                     what, data, limit, expected));
        env.stop_on_hang();
      end
      env.wait_cycles(10);
    end
  endtask

  task flush_core(int core);
    l1d_write(core, L1D_CMD, L1D_CMD_FLUSH);
    wait_status(core, L1D_ATTACHED, 30000, "flush");
    env.coherence.touched[core].delete();
  endtask

  // Addresses
  function line_addr_t line_at(int unsigned tag, int unsigned set);
    return {27'(tag), 7'(set)};
  endfunction

  function void clear_pools();
    foreach (env.cores[i]) begin
      env.cores[i].shared_lines.delete();
      env.cores[i].private_lines.delete();
      env.cores[i].atomic_lines.delete();
    end
    env.io.pool.delete();
  endfunction

  // Shared lines on four sets, six or so candidates a set for each core, private lines of each
  // core on the same sets, and atomic lines of their own. The I/O agent works on all of them.
  // Each phase moves to four other sets, because lines of earlier phases can stay in the caches
  // and only sys_set_conflict is meant to fill a snoop-filter set.
  function void make_pools(int unsigned shared_count, int unsigned private_count, int unsigned atomic_count);
    int unsigned tag_base;
    int unsigned set_base;
    tag_base = 'h1000 + phase * 'h200;
    set_base = 12 + 8 * (phase % 8);
    phase++;
    clear_pools();
    for (int i = 0; i < int'(shared_count); i++) begin
      line_addr_t line;
      line = line_at(tag_base + i, set_base + i % 4);
      foreach (env.cores[c]) env.cores[c].shared_lines.push_back(line);
      env.io.pool.push_back(line);
    end
    foreach (env.cores[c]) begin
      for (int i = 0; i < int'(private_count); i++) begin
        line_addr_t line;
        line = line_at(tag_base + 64 + 16 * c + i, set_base + (i + 1) % 4);
        env.cores[c].private_lines.push_back(line);
        if (i % 4 == 0) env.io.pool.push_back(line);
      end
    end
    for (int i = 0; i < int'(atomic_count); i++) begin
      line_addr_t line;
      line = line_at(tag_base + 32 + i, 100 + i);
      env.coherence.add_atomic_line(line);
      foreach (env.cores[c]) env.cores[c].atomic_lines.push_back(line);
      env.io.pool.push_back(line);
    end
  endfunction

  // Run a stream on every core, with the I/O agent alongside, until every stream is done
  task run_streams(int unsigned count);
    int unsigned rounds;
    void'($value$plusargs("stream_length=%d", count));
    foreach (env.cores[c]) env.cores[c].stream_remaining = count;
    env.io.random_enabled = 1'b1;
    rounds = 0;
    forever begin
      bit running;
      running = 1'b0;
      foreach (env.cores[c]) if (env.cores[c].stream_remaining != 0) running = 1'b1;
      if (!running) break;
      env.wait_cycles(1000);
      if (++rounds % 4 == 0) progress_line();
    end
    env.io.random_enabled = 1'b0;
  endtask

  function void progress_line();
    tb_log::info($sformatf("accesses left %0d %0d %0d %0d, %0d bytes checked, %0d I/O requests",
                 env.cores[0].stream_remaining, env.cores[1].stream_remaining,
                 env.cores[2].stream_remaining, env.cores[3].stream_remaining,
                 env.coherence.loads_checked, env.io.reads_done + env.io.writes_done));
  endfunction

  // Flush every attached cache, so that memory holds every line. An EvictAck leaves the home
  // before its line is written, so wait for the home to go idle as well.
  task flush_all();
    bit [31:0]       status;
    longint unsigned start;
    env.stop_traffic();
    env.wait_quiet();
    foreach (env.cores[c]) if (env.links[c].attached) flush_core(c);
    start = env.now;
    forever begin
      home_read(HOME_STATUS, status);
      if ((status & HOME_BUSY) == 0) break;
      if (env.now - start > 5000) begin
        tb_log::fail($sformatf("home STATUS %h still BUSY 5000 cycles after the flush", status));
        break;
      end
      env.wait_cycles(10);
    end
    env.wait_quiet(64);
  endtask

  // Compare the final memory image with what the agents have shown
  task final_check();
    bit          lines[bit [33:0]];
    bit [31:0]   data;
    int unsigned compared;
    tb_log::info("final check: flushing every cache");
    flush_all();
    foreach (env.memory.memory[line]) lines[line] = 1'b1;
    foreach (env.coherence.bytes[addr]) lines[addr[39:6]] = 1'b1;
    foreach (env.coherence.words[word]) lines[word[37:4]] = 1'b1;
    compared = 0;
    foreach (lines[line]) begin
      bit [511:0] image;
      image = env.memory.read_line(line);
      compared++;
      if (env.coherence.atomic_lines.exists(line)) begin
        for (int i = 0; i < 16; i++) env.coherence.check_word({line, 4'(i)}, image[i*32+:32], "final memory");
      end else begin
        for (int i = 0; i < 64; i++)
          env.coherence.final_byte({line, 6'(i)}, image[i*8+:8], "final memory");
      end
    end
    tb_log::info($sformatf("final memory image compared for %0d lines", compared));

    // Every credit is back, and neither side has flagged an error
    foreach (env.links[c]) env.links[c].check_at_rest();
    foreach (env.cores[c]) begin
      l1d_read(c, L1D_ERROR, data);
      tb_log::check(data == 0, $sformatf("core %0d: L1D ERROR reads %h", c, data));
    end
    home_read(HOME_ERROR, data);
    tb_log::check(data == 0, $sformatf("home ERROR reads %h", data));
    home_read(HOME_STATUS, data);
    tb_log::check((data & (HOME_READY | HOME_BUSY)) == HOME_READY, $sformatf(
                  "home STATUS reads %h at rest", data));
  endtask

  // Traffic settings of the random tests
  function void random_settings();
    cfg.core_gap_percent = 10;
    cfg.io_rate_percent = 3;
  endfunction

  // sys_random: mixed traffic of four cores and the I/O agent over shared, private and atomic
  // lines, in phases from a wide pool to a few hot lines
  task sys_random();
    random_settings();
    bring_up();
    for (int round = 0; round < 3; round++) begin
      tb_log::info($sformatf("phase %0d", round));
      case (round)
        0: make_pools(16, 8, 4);
        1: make_pools(24, 8, 4);
        default: make_pools(4, 2, 2);
      endcase
      run_streams(2000);
    end

    // AMOs go to the home exactly when the caches are built without AMO_EN
    foreach (env.links[c])
      tb_log::check((env.links[c].atomics != 0) == !cfg.amo_en, $sformatf(
                    "core %0d sent %0d AtomicUncached with AMO_EN %0d", c, env.links[c].atomics, cfg.amo_en));
    final_check();
  endtask

  // sys_flush_rejoin: one core powers down while the others run, then rejoins
  task sys_flush_rejoin();
    int unsigned core;
    bit [31:0]   data;
    random_settings();
    bring_up();
    core = 1;
    make_pools(16, 8, 4);
    foreach (env.cores[c]) env.cores[c].stream_remaining = 100000;
    env.io.random_enabled = 1'b1;
    env.wait_cycles(rng.range(1500, 3000));

    // Power down one core in mid-traffic
    tb_log::info($sformatf("core %0d: POWER_DOWN", core));
    l1d_write(core, L1D_CMD, L1D_CMD_POWER_DOWN);
    env.cores[core].paused = 1'b1;
    env.cores[core].stream_remaining = 0;
    wait_status(core, L1D_DETACHED, 30000, "power-down");
    tb_log::check(core_vif[core].pwr_down_ready, $sformatf("core %0d: power-down-ready low after DetachAck", core));
    tb_log::check(env.links[core].detached, $sformatf("core %0d: no DetachAck seen on the link", core));
    home_read(HOME_STATUS, data);
    tb_log::check(data[HOME_DETACHED_SHIFT+core], $sformatf("home STATUS %h does not show cache %0d detached",
                  data, core));
    env.coherence.touched[core].delete();

    // Let the others run, and flush a second core meanwhile
    env.wait_cycles(rng.range(2000, 4000));
    tb_log::info("core 2: FLUSH while the others run");
    l1d_write(2, L1D_CMD, L1D_CMD_FLUSH);
    wait_status(2, L1D_ATTACHED, 30000, "flush");
    env.wait_cycles(rng.range(1000, 2000));

    // Rejoin and run all four
    tb_log::info($sformatf("core %0d: ATTACH", core));
    l1d_write(core, L1D_CMD, L1D_CMD_ATTACH);
    wait_status(core, L1D_ATTACHED, 5000, "attach");
    tb_log::check(!core_vif[core].pwr_down_ready, $sformatf("core %0d: power-down-ready high after ATTACH", core));
    home_read(HOME_STATUS, data);
    tb_log::check(!data[HOME_DETACHED_SHIFT+core], $sformatf("home STATUS %h still shows cache %0d detached",
                  data, core));
    env.cores[core].paused = 1'b0;
    env.stop_traffic();
    make_pools(16, 8, 4);
    run_streams(1500);
    final_check();
  endtask

  // sys_l1d_reset: one L1D is reset in mid-traffic, rejoins, and all four run again, twice
  task sys_l1d_reset();
    bit [31:0] lost;
    bit [31:0] error;
    random_settings();
    bring_up();
    for (int round = 0; round < 2; round++) begin
      int unsigned core;
      core = round == 0 ? 2 : 0;
      make_pools(16, 8, 4);
      foreach (env.cores[c]) env.cores[c].stream_remaining = 100000;
      env.io.random_enabled = 1'b1;
      env.wait_cycles(rng.range(2000, 4000));
      env.reset_core(core, rng.range(1, 6));

      // The others run on while the reset cache comes back, then it runs too
      env.wait_cycles(rng.range(500, 1500));
      env.wait_attached(core);
      tb_log::info($sformatf("core %0d: attached again after its reset", core));
      env.cores[core].stream_remaining = 100000;
      env.wait_cycles(rng.range(2000, 4000));

      // Take the lines the reset cache may have owned from memory again
      tb_log::info("settling the lines of the reset cache from memory");
      flush_all();
      foreach (env.coherence.unsettled_lines[line]) env.coherence.resettle(line, env.memory.read_line(line));
      home_counter(COUNT_LINE_LOST, lost);
      home_read(HOME_ERROR, error);
      tb_log::info($sformatf("home: %0d lines lost, ERROR %h", lost, error));
      tb_log::check(((error & HOME_ERROR_LINE_LOST) != 0) == (lost != 0), $sformatf(
                    "home counted %0d lost lines with ERROR %h", lost, error));
      tb_log::check(lost >= env.acknowledged_at_reset && lost <= env.owned_at_reset, $sformatf(
                    "home counted %0d lost lines, the reset cache owned %0d to %0d", lost,
                    env.acknowledged_at_reset, env.owned_at_reset));
      home_write(HOME_ERROR, error);
      home_write(HOME_COUNT_CLEAR, 32'h1 << COUNT_LINE_LOST);

      // All four again on the same lines
      run_streams(1500);
    end
    make_pools(16, 8, 4);
    run_streams(1500);
    final_check();
  endtask

  // sys_set_conflict: lines 32 KiB apart share one L1D set and one snoop-filter set
  task sys_set_conflict();
    bit [31:0] count;
    int unsigned tag_base;
    random_settings();
    cfg.io_rate_percent = 1;
    bring_up();
    tag_base = 'h4000;

    // Each core holds four private lines of the set, 16 in all for 8 ways
    tb_log::info("phase 0: four private lines of one set on each core");
    clear_pools();
    foreach (env.cores[c])
      for (int i = 0; i < 4; i++) env.cores[c].private_lines.push_back(line_at(tag_base + 4 * (4 * c + i), 21));
    cfg.mix_private = 100;
    run_streams(1000);

    // Shared and atomic lines of the same set join in
    tb_log::info("phase 1: shared and atomic lines of the same set");
    foreach (env.cores[c]) begin
      for (int i = 0; i < 4; i++) begin
        env.cores[c].shared_lines.push_back(line_at(tag_base + 4 * (16 + i), 21));
        if (c == 0) env.io.pool.push_back(line_at(tag_base + 4 * (16 + i), 21));
      end
      env.cores[c].atomic_lines.push_back(line_at(tag_base + 4 * 20, 21));
    end
    env.coherence.add_atomic_line(line_at(tag_base + 4 * 20, 21));
    cfg.mix_private = 40;
    run_streams(2000);
    home_counter(COUNT_BACK_INVALIDATE, count);
    tb_log::info($sformatf("home: %0d back-invalidations", count));
    tb_log::check(count != 0, "no back-invalidation with 21 lines on one snoop-filter set");
    final_check();
  endtask

  // sys_stream: one core streams loads over distinct lines against a 34-cycle memory
  task sys_stream();
    int unsigned     low;
    int unsigned     high;
    longint unsigned first;
    longint unsigned last;
    int unsigned     flits;
    real             busy;
    int unsigned     lines;
    line_addr_t      base;
    cfg.plain_memory(34);
    cfg.core_gap_percent = 0;
    bring_up();
    lines = 2048;
    base = line_at('h6000, 0);
    tb_log::info($sformatf("core 0 streams %0d KiB, 4 loads a line, 34-cycle memory", lines / 16));
    env.links[0].record_fills = 1'b1;
    for (int i = 0; i < int'(lines); i++) begin
      for (int d = 0; d < 8; d += 2) begin
        core_access access;
        access = new(OP_LOAD, {base + line_addr_t'(i), 3'(d), 3'b000}, 8'hFF);
        access.label = "stream";
        env.cores[0].push(access);
      end
      if (env.cores[0].to_issue.size() > 256) @(negedge home_vif.clk);
    end
    env.wait_quiet();
    env.links[0].record_fills = 1'b0;

    // Fill flits per cycle between the middle 80% of the fills
    if (env.links[0].fill_list.size() < 20) begin
      tb_log::fail($sformatf("only %0d fills recorded while streaming", env.links[0].fill_list.size()));
      return;
    end
    low = env.links[0].fill_list.size() / 10;
    high = env.links[0].fill_list.size() - 1 - env.links[0].fill_list.size() / 10;
    first = env.links[0].fill_list[low].first_flit;
    last = env.links[0].fill_list[high].last_flit;
    flits = 0;
    foreach (env.links[0].fill_flit_cycles[i])
      if (env.links[0].fill_flit_cycles[i] >= first && env.links[0].fill_flit_cycles[i] <= last) flits++;
    busy = last > first ? 100.0 * real'(flits) / real'(last - first + 1) : 0.0;
    tb_log::info($sformatf("%0d fills, %0d fill flits in cycles %0d to %0d", env.links[0].fill_list.size(),
                 flits, first, last));
    $display("sys_stream: fill link busy %0.1f%% (target 85%%)", busy);
    tb_log::check(busy >= 85.0, $sformatf("fill link busy %0.1f%%, below the target of 85%%", busy));
    final_check();
  endtask

  // sys_read_error_late: a burst fails on a later beat under eight loads of its line
  // Memory answers beats 0 to k-1 OKAY and beat k with SLVERR or DECERR after 16 idle cycles, so
  // the loads of the good dwords can be answered from their flits first. Every load of a dword
  // from k on must get err, and one answered without err must carry the data of memory. The line
  // must not be installed, so the next load misses again. Random traffic then runs on.
  task sys_read_error_late();
    int unsigned good_answers;
    cfg.plain_memory(20);
    cfg.core_gap_percent = 0;
    cfg.io_rate_percent = 0;
    bring_up();
    env.memory.error_gap = 16;
    good_answers = 0;
    for (int k = 1; k < DWORDS; k++) begin
      line_addr_t  line;
      int          core;
      int unsigned requests;
      bit [1:0]    resp;
      bit [7:0]    failed;
      bit [31:0]   data;
      core_access  loads[$];
      core_access  again;
      string       what;
      core = k % CORES;
      line = line_at('h7000 + k, 40 + k);
      resp = k % 2 != 0 ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      failed = k % 3 != 0 ? 8'h01 << k : 8'hFF << k;
      what = $sformatf("core %0d, %s on beats %b", core, resp == AXI_RESP_SLVERR ? "SLVERR" : "DECERR", failed);
      tb_log::info(what);

      // Load every dword of the line with the burst failing from beat k
      env.memory.add_read_error(line, failed, resp);
      for (int d = 0; d < DWORDS; d++) begin
        core_access access;
        access = new(OP_LOAD, {line, 3'(d), 3'b000}, 8'hFF);
        access.label = "late error";
        access.err_allowed = 1'b1;
        access.err_required = d >= k;
        env.cores[core].push(access);
        loads.push_back(access);
      end
      env.wait_quiet();
      foreach (loads[d]) if (!loads[d].rsp_err) good_answers++;
      env.memory.error_beats.delete(line);

      // Check that the line was not installed and that both ends flagged the error
      requests = env.links[core].line_reads.exists(line) ? env.links[core].line_reads[line] : 0;
      again = new(OP_LOAD, {line, 3'(k), 3'b000}, 8'hFF);
      again.label = "after the error";
      env.cores[core].push(again);
      env.wait_quiet();
      tb_log::check(env.links[core].line_reads.exists(line) && env.links[core].line_reads[line] == requests + 1,
                    $sformatf("%s: the next load of the line sent no request, so the error fill was installed",
                    what));
      l1d_read(core, L1D_ERROR, data);
      tb_log::check((data & L1D_FILL_ERROR) != 0, $sformatf("%s: L1D ERROR reads %h", what, data));
      l1d_write(core, L1D_ERROR, data);
      home_read(HOME_ERROR, data);
      tb_log::check((data & HOME_ERROR_MEM_READ) != 0, $sformatf("%s: home ERROR reads %h", what, data));
      home_write(HOME_ERROR, data);
    end
    tb_log::info($sformatf("%0d loads answered without err ahead of the failed beats", good_answers));
    tb_log::check(good_answers != 0, "no load was answered from a good beat ahead of a failed one");

    // Run random traffic on every core
    random_settings();
    make_pools(16, 8, 4);
    run_streams(1500);
    final_check();
  endtask
endclass
