// Back-invalidation and endpoint reset tests

  localparam int unsigned COUNT_BACK_INVALIDATE = 10;
  localparam int unsigned COUNT_LINE_LOST = 14;
  localparam int unsigned ERROR_LINE_LOST = 3;

  // Registers
  task read_counter(int unsigned index, output bit [31:0] value);
    bit error;
    env.apb_read(REG_COUNT + 12'(4 * index), value, error);
    tb_log::check(!error, $sformatf("counter %0d read with PSLVERR", index));
  endtask

  task clear_counter(int unsigned index);
    bit error;
    env.apb_write(REG_COUNT_CLEAR, 32'(1) << index, error);
  endtask

  task read_error_bits(output bit [31:0] value);
    bit error;
    env.apb_read(REG_ERROR, value, error);
  endtask

  task clear_errors();
    bit error;
    env.apb_write(REG_ERROR, 32'hF, error);
  endtask

  task expect_no_protocol_error(string what);
    bit [31:0] value;
    read_error_bits(value);
    tb_log::check(!value[ERROR_PROTOCOL], $sformatf("%s: ERROR reads %h, PROTOCOL set", what, value));
  endtask

  // Check LINE_LOST and ERROR.LINE_LOST, then clear both
  task expect_lines_lost(int unsigned expected, string what);
    bit [31:0] count;
    bit [31:0] value;
    read_counter(COUNT_LINE_LOST, count);
    read_error_bits(value);
    tb_log::check(count == expected && value[ERROR_LINE_LOST] == (expected != 0), $sformatf(
                  "%s: LINE_LOST counts %0d, expected %0d; ERROR reads %h", what, count, expected, value));
    clear_counter(COUNT_LINE_LOST);
    clear_errors();
  endtask

  // Waiting on the agents
  task wait_until_down(int port);
    if (port < CACHES) while (env.caches[port].link_up) @(negedge vif.clk);
    else while (env.io.link_up) @(negedge vif.clk);
  endtask

  task wait_attached(int cache);
    while (!env.caches[cache].attached) @(negedge vif.clk);
  endtask

  task wait_port_back(int port);
    wait_until_down(port);
    if (port < CACHES) wait_attached(port);
    else while (!(env.io.link_up && env.io.req_credits != 0)) @(negedge vif.clk);
  endtask

  // Check that a port whose link-up is low reads as down, and a cache as detached
  task check_status_down(int port);
    bit [31:0] value;
    bit        error;
    env.apb_read(REG_STATUS, value, error);
    if (port < CACHES)
      tb_log::check(!value[port] && value[4+port], $sformatf("STATUS reads %h while cache %0d is reset", value, port));
    else
      tb_log::check(!value[12], $sformatf("STATUS reads %h while the I/O port is reset", value));
  endtask

  task wait_snoop(int cache, line_addr_t line, longint unsigned since);
    while (snoop_since(cache, line, since) == null) @(negedge vif.clk);
  endtask

  function longint unsigned first_fill_flit(int cache, int from);
    for (int i = from; i < env.caches[cache].dat_log.size(); i++)
      if (env.caches[cache].dat_log[i].msg == DAT_FILL) return env.caches[cache].dat_cycles[i];
    return 0;
  endfunction

  // Count the lines of a list that some cache holds
  function int unsigned held_count(line_addr_t lines[$]);
    int unsigned count;
    count = 0;
    foreach (lines[i]) begin
      bit held;
      held = 1'b0;
      foreach (env.caches[c]) if (env.caches[c].line_state(lines[i]) != ST_I) held = 1'b1;
      if (held) count++;
    end
    return count;
  endfunction

  // Sixteen private lines of one snoop-filter set, 32 KiB apart, then twelve lines of another set
  // shared by two caches each. No cache evicts, so every line past the eighth needs a
  // back-invalidation, and every victim's holders must see SnpInvalid.
  task back_invalidate_stride();
    bit [31:0] count;
    for (int shared = 0; shared < 2; shared++) begin
      line_addr_t      base;
      line_addr_t      lines[$];
      longint unsigned start;
      int unsigned     total;
      int unsigned     expected;
      int unsigned     snoops;
      int unsigned     wrong;
      base = fresh_line();
      total = shared != 0 ? 12 : 16;
      for (int i = 0; i < total; i++) lines.push_back(base + line_addr_t'(i * DIR_SETS));
      tb_log::info($sformatf("%0d %s lines of set %0d", total, shared != 0 ? "shared" : "private",
                   base[DIR_SET_W-1:0]));
      clear_counter(COUNT_BACK_INVALIDATE);
      start = env.now;

      // Read or write each line on its own caches, one request at a time
      foreach (lines[i]) begin
        if (shared != 0) begin
          load(i % CACHES, lines[i]);
          load((i + 1) % CACHES, lines[i]);
        end else if (i % 2 != 0) begin
          store(i % CACHES, lines[i]);
        end else begin
          load(i % CACHES, lines[i]);
        end
      end
      env.wait_quiet();

      // Check the victims: SnpInvalid to each holder, dirty data in memory, entries freed
      expected = total - DIR_WAYS;
      read_counter(COUNT_BACK_INVALIDATE, count);
      tb_log::check(count == expected, $sformatf("BACK_INVALIDATE counts %0d, expected %0d", count, expected));
      tb_log::check(held_count(lines) == DIR_WAYS, $sformatf("%0d lines of the set still held, expected %0d",
                    held_count(lines), DIR_WAYS));
      snoops = 0;
      wrong = 0;
      foreach (env.caches[c]) foreach (env.caches[c].snoops[i]) begin
        snoop_record record;
        record = env.caches[c].snoops[i];
        if (record.arrival < start || record.line[DIR_SET_W-1:0] != base[DIR_SET_W-1:0]) continue;
        if (record.msg == SNP_INVALID) snoops++;
        if (record.msg == SNP_INVALID && env.caches[c].line_state(record.line) != ST_I) wrong++;
      end
      tb_log::check(snoops == expected * (shared != 0 ? 2 : 1) && wrong == 0, $sformatf(
                    "%0d SnpInvalid to victims, expected %0d; %0d snooped lines still held", snoops,
                    expected * (shared != 0 ? 2 : 1), wrong));
      foreach (lines[i]) begin
        bit held;
        held = 1'b0;
        foreach (env.caches[c]) if (env.caches[c].line_state(lines[i]) != ST_I) held = 1'b1;
        if (!held)
          tb_log::check(env.memory.read_line(lines[i]) == env.model.current(lines[i]), $sformatf(
                        "back-invalidated %h: memory does not hold its last written value", lines[i]));
      end

      // Read every line again from another cache, which back-invalidates again
      foreach (lines[i]) load((i + 2) % CACHES, lines[i]);
      env.wait_quiet();
      read_counter(COUNT_BACK_INVALIDATE, count);
      tb_log::info($sformatf("BACK_INVALIDATE counts %0d after the second pass", count));
      tb_log::check(count > expected, "the second pass over the set back-invalidated nothing");
    end
    check_error_register("back_invalidate_stride");
    env.drain_and_check();
  endtask

  // Cache A owns X in O with cache C sharing it. A's link falls while it holds the SnpShared of
  // cache B's ReadShared (or of an I/O ReadOnce), so X is lost: C is invalidated before the answer,
  // which carries memory's old value.
  task endpoint_reset_owner_lost();
    string request_name[2];
    request_name[0] = "ReadShared";
    request_name[1] = "ReadOnce";
    clear_counter(COUNT_LINE_LOST);
    clear_errors();
    for (int variant = 0; variant < 2; variant++) begin
      line_addr_t      line;
      bit [511:0]      old_value;
      cache_op         taker;
      io_request       reader;
      snoop_record     sharer;
      longint unsigned start;
      longint unsigned answered;
      int              from;
      line = fresh_line();
      tb_log::info($sformatf("owner of %h reset under a %s", line, request_name[variant]));
      old_value = env.memory.read_line(line);
      store(0, line);
      load(2, line, ST_S);
      expect_state(0, line, ST_O, "owner after OwnedData");
      env.wait_quiet();

      // Hold A's answer and reset A once the snoop is there
      env.caches[0].hold_snoops = 1'b1;
      start = env.now;
      from = env.caches[1].dat_log.size();
      if (variant == 0) taker = op(1, OP_LOAD, line, 2);
      else reader = env.io.read_once(line);
      wait_snoop(0, line, start);
      env.wait_cycles(4);
      env.endpoint_reset(0, 200);
      wait_until_down(0);
      if (variant == 0) env.wait_op(taker);
      else env.wait_io(reader);

      // Check the order and the value
      sharer = snoop_since(2, line, start);
      answered = variant == 0 ? first_fill_flit(1, from) : reader.first_rsp;
      tb_log::check(sharer != null && sharer.msg == SNP_INVALID && sharer.last_flit != 0 &&
                    sharer.last_flit < answered, $sformatf(
                    "%s of lost %h: sharer snoop %s answered in cycle %0d, answer in cycle %0d",
                    request_name[variant], line,
                    sharer == null ? "missing" : sharer.msg.name(), sharer == null ? 0 : sharer.last_flit,
                    answered));
      expect_state(2, line, ST_I, "sharer of a lost line");
      if (variant == 0)
        tb_log::check(!taker.err && taker.granted == ST_E && taker.fill_data == old_value, $sformatf(
                      "ReadShared of lost %h: err %0d, granted %s, data %s", line, taker.err,
                      state_name(taker.granted), taker.fill_data == old_value ? "as in memory" : "not memory's"));
      else
        tb_log::check(!reader.err && !reader.dropped && reader.rdata == old_value, $sformatf(
                      "ReadOnce of lost %h: err %0d, data %s", line, reader.err,
                      reader.rdata == old_value ? "as in memory" : "not memory's"));
      wait_attached(0);
      env.wait_quiet();
      expect_lines_lost(1, $sformatf("owner reset under a %s", request_name[variant]));

      // Check that a ReadOnce left no holder
      if (variant == 1) begin
        start = env.now;
        load(1, line, ST_E);
        tb_log::check(all_snoops(line, start) == 0, $sformatf("ReadShared of %h after the ReadOnce sent %0d snoops",
                      line, all_snoops(line, start)));
      end
    end
    expect_no_protocol_error("endpoint_reset_owner_lost");
    env.drain_and_check();
  endtask

  // Cache 0 owns three lines that caches 1, 2 and 3 request at once, so one snoop to cache 0 is
  // out and two wait on its sequencer. Cache 0 then flushes and detaches, or is reset for a long time.
  task endpoint_reset_queued_snoops();
    clear_counter(COUNT_LINE_LOST);
    clear_errors();
    for (int variant = 0; variant < 2; variant++) begin
      line_addr_t      lines[3];
      bit [511:0]      old_values[3];
      cache_op         takers[3];
      cache_op         power;
      longint unsigned start;
      int unsigned     to_owner;
      foreach (lines[i]) begin
        lines[i] = fresh_line();
        old_values[i] = env.memory.read_line(lines[i]);
        store(0, lines[i]);
      end
      env.wait_quiet();

      // Send the three requests while cache 0 holds its answers
      env.caches[0].hold_snoops = 1'b1;
      start = env.now;
      foreach (lines[i]) takers[i] = op(1 + i, i == 1 ? OP_STORE : OP_LOAD, lines[i], i);
      while (snoops_to(0, lines, start) == 0) @(negedge vif.clk);
      env.wait_cycles(30);
      to_owner = snoops_to(0, lines, start);
      tb_log::check(to_owner == 1, $sformatf("%0d snoops reached the owner while it holds one", to_owner));

      if (variant == 0) begin
        // Flush, detach, and answer the first snoop only after the Detach
        tb_log::info("owner flushes and detaches with one snoop out and two queued");
        env.caches[0].flush();
        power = op(0, OP_DETACH, '0);
        wait_sent(power);
        env.wait_cycles(20);
        env.caches[0].hold_snoops = 1'b0;
        foreach (takers[i]) env.wait_op(takers[i]);
        env.wait_op(power);
        tb_log::check(env.caches[0].detached, "the owner got no DetachAck");
        to_owner = snoops_to(0, lines, start);
        tb_log::check(to_owner == 1, $sformatf("the detached owner saw %0d snoops, expected the one sent before",
                      to_owner));
        foreach (takers[i])
          tb_log::check(!takers[i].err, $sformatf("cache %0d behind the detached owner failed", 1 + i));
        power = op(0, OP_ATTACH, '0);
        env.wait_op(power);
        env.wait_quiet();
        expect_lines_lost(0, "Detach with queued snoops");
      end else begin
        // Hold the owner in reset until every requester is answered
        tb_log::info("owner reset for 3000 cycles with one snoop out and two queued");
        env.endpoint_reset(0, 3000);
        wait_until_down(0);
        check_status_down(0);
        foreach (takers[i]) env.wait_op(takers[i]);
        tb_log::check(!env.caches[0].link_up, "the requesters were answered only after the owner came back");
        foreach (takers[i])
          tb_log::check(!takers[i].err && takers[i].granted == ST_E && takers[i].fill_data == old_values[i], $sformatf(
                        "%s of lost %h: err %0d, granted %s, data %s", takers[i].msg.name(), lines[i],
                        takers[i].err, state_name(takers[i].granted),
                        takers[i].fill_data == old_values[i] ? "as in memory" : "not memory's"));
        wait_attached(0);
        env.wait_quiet();
        expect_lines_lost(3, "owner reset with queued snoops");
      end
    end
    expect_no_protocol_error("endpoint_reset_queued_snoops");
    env.drain_and_check();
  endtask

  function int unsigned snoops_to(int cache, line_addr_t lines[3], longint unsigned since);
    int unsigned count;
    count = 0;
    foreach (lines[i]) count += snoops_of(cache, lines[i], since);
    return count;
  endfunction

  // Cache A resets right after the last flit of a WriteBackDirty, which must be written, or after
  // its header and three data flits, which must be dropped with the line recorded as A's.
  task endpoint_reset_writeback_staging();
    clear_counter(COUNT_LINE_LOST);
    clear_errors();
    for (int round = 0; round < 8; round++) begin
      line_addr_t      line;
      bit [511:0]      old_value;
      bit [511:0]      written;
      cache_op         victim;
      cache_op         reader;
      longint unsigned start;
      bit              complete;
      bit              while_down;
      int unsigned     delay;
      complete = round < 4;
      while_down = round % 2 == 0;
      line = fresh_line();
      delay = round == 3 ? 12 : 1 + round;
      if (complete) tb_log::info($sformatf("WriteBackDirty of %h, reset %0d cycles after its last flit", line, delay));
      else tb_log::info($sformatf("WriteBackDirty of %h cut after 4 flits", line));
      old_value = env.memory.read_line(line);
      store(0, line);
      env.wait_quiet();
      written = env.model.current(line);

      // Cut the writeback and reset, for long enough to read the line meanwhile or briefly
      env.caches[0].cut_flits = complete ? 1 + DWORDS : 4;
      env.caches[0].cut_delay = complete ? delay : 1;
      env.caches[0].cut_hold = while_down ? 600 : 20;
      victim = op(0, OP_EVICT, line);
      wait_until_down(0);
      start = env.now;
      if (!while_down) wait_attached(0);
      reader = op(1, OP_LOAD, line, 0);
      env.wait_op(reader);
      tb_log::check(!while_down || !env.caches[0].link_up, "the ReadShared waited for the reset cache");
      wait_attached(0);
      env.wait_quiet();

      // Check the value, the lack of snoops to the reset cache and the lost count
      tb_log::check(snoops_of(0, line, start) == 0, $sformatf("the reset cache saw a snoop of %h", line));
      if (complete) begin
        bit kept;

        // Accept the writeback kept and written, or dropped before it entered the eviction queue
        // with the line counted as lost, never a mix
        kept = reader.fill_data == written;
        tb_log::info($sformatf("complete WriteBackDirty of %h, reset %0d cycles after its last flit: %s", line,
                     delay, kept ? "kept and written" : "dropped, line lost"));
        tb_log::check(kept || delay < 12, $sformatf("WriteBackDirty of %h dropped by a reset %0d cycles after its last flit",
                      line, delay));
        tb_log::check(!reader.err && reader.granted == ST_E &&
                      (kept ? env.memory.read_line(line) == written :
                       reader.fill_data == old_value && writes_of(line) == 0), $sformatf(
                      "complete WriteBackDirty of %h, reset %0d cycles after its last flit: granted %s, Fill %s, memory %s",
                      line, delay, state_name(reader.granted), reader.fill_data == written ? "new" :
                      reader.fill_data == old_value ? "old" : "neither", env.memory.read_line(line) == written ?
                      "new" : "not new"));
        expect_lines_lost(kept ? 0 : 1, "complete WriteBackDirty at the reset");
      end else begin
        tb_log::check(!reader.err && reader.granted == ST_E && reader.fill_data == old_value &&
                      writes_of(line) == 0, $sformatf(
                      "WriteBackDirty of %h cut after 4 flits (%s): granted %s, Fill %s, %0d writes",
                      line, while_down ? "read while down" : "read after the Attach", state_name(reader.granted),
                      reader.fill_data == old_value ? "old" : "not old", writes_of(line)));
        expect_lines_lost(1, "WriteBackDirty cut at the reset");
      end
    end
    expect_no_protocol_error("endpoint_reset_writeback_staging");
    env.drain_and_check();
  endtask

  // Reset each cache port and the I/O port in turn while every port runs traffic. The reset port
  // sends in the first cycle its credits allow, and the other ports keep going meanwhile.
  task endpoint_reset_each_port();
    line_addr_t pool[$];
    line_addr_t probe;
    repeat (10) pool.push_back(fresh_line());
    probe = fresh_line();
    foreach (env.caches[c]) begin
      env.caches[c].pool = pool;
      env.caches[c].random_enabled = 1'b1;
    end
    env.io.pool = pool;
    env.io.random_enabled = 1'b1;
    for (int port = 0; port < PORTS; port++) begin
      int unsigned     hold;
      int unsigned     earlier[PORTS];
      int unsigned     during;
      cache_op         access;
      io_request       read;
      longint unsigned down;
      env.wait_cycles(800 + rng.below(400));
      hold = 40 + rng.below(300);
      foreach (env.caches[c]) earlier[c] = env.caches[c].fills;
      earlier[CACHES] = env.io.reads_done + env.io.writes_done;
      env.endpoint_reset(port, hold);
      wait_until_down(port);
      down = env.now;
      check_status_down(port);

      // Queue the first access while the port is down
      if (port < CACHES) access = op(port, OP_LOAD, probe, 3);
      else read = env.io.read_once(probe);
      wait_port_back(port);
      during = 0;
      for (int p = 0; p < PORTS; p++)
        if (p != port) during += (p < CACHES ? env.caches[p].fills : env.io.reads_done + env.io.writes_done) - earlier[p];
      tb_log::info($sformatf("port %0d down for %0d cycles, %0d answers on the other ports", port,
                   env.now - down, during));
      tb_log::check(during != 0, $sformatf("no other port was answered while port %0d was reset", port));

      // Check that the first access went out as soon as the credits allowed
      if (port < CACHES) begin
        cache_agent agent;
        agent = env.caches[port];
        tb_log::check(agent.power_op != null && agent.power_op.kind == OP_ATTACH &&
                      agent.power_op.sent_at == agent.first_req_credit_at, $sformatf(
                      "cache %0d: Attach in cycle %0d, first REQ credit usable in cycle %0d", port,
                      agent.power_op == null ? 0 : agent.power_op.sent_at, agent.first_req_credit_at));
        env.wait_op(access);
        tb_log::check(!access.err && (access.granted != ST_I || access.sent_at == 0), $sformatf(
                      "cache %0d: first load after its reset err %0d", port, access.err));
        tb_log::check(access.sent_at == 0 || access.sent_at <= agent.attach_ack_at + 1, $sformatf(
                      "cache %0d: first load sent in cycle %0d, AttachAck in cycle %0d", port, access.sent_at,
                      agent.attach_ack_at));
      end else begin
        env.wait_io(read);
        tb_log::check(read.sent_at == env.io.first_credit_at && !read.err, $sformatf(
                      "first ReadOnce after the I/O reset sent in cycle %0d, first credit usable in cycle %0d, err %0d",
                      read.sent_at, env.io.first_credit_at, read.err));
      end
    end
    env.wait_cycles(1000);
    expect_no_protocol_error("endpoint_reset_each_port");
    env.drain_and_check();
  endtask

  // A cache with requests in progress is reset and sends new requests on the same IDs as soon
  // as it is attached again
  task endpoint_reset_txn_reuse();
    for (int round = 0; round < 4; round++) begin
      int        cache;
      int        ids[$];
      cache_op   old_ops[$];
      cache_op   new_ops[$];
      line_addr_t lines[$];
      cache = round % CACHES;
      repeat (6) lines.push_back(fresh_line());

      // Give other caches some of the lines, so that the requests wait on snoops too
      store((cache + 1) % CACHES, lines[0]);
      load((cache + 2) % CACHES, lines[1]);
      env.wait_quiet();
      foreach (lines[i]) old_ops.push_back(op(cache, i % 2 != 0 ? OP_STORE : OP_LOAD, lines[i], i));
      while (env.caches[cache].req_queue.size() != 0 || env.caches[cache].ops.size() != 0) @(negedge vif.clk);
      env.wait_cycles(round * 3);
      foreach (env.caches[cache].mshrs[i]) if (env.caches[cache].mshrs[i].busy) ids.push_back(i);
      tb_log::info($sformatf("cache %0d reset with %0d requests open", cache, ids.size()));
      env.endpoint_reset(cache, 10 + 40 * round);
      wait_until_down(cache);

      // Reuse the open IDs at once
      env.caches[cache].preferred_txns = ids;
      foreach (lines[i]) new_ops.push_back(op(cache, i % 2 != 0 ? OP_LOAD : OP_STORE, lines[i], i));
      foreach (new_ops[i]) env.wait_op(new_ops[i]);
      tb_log::check(env.caches[cache].preferred_txns.size() == 0, "the reset cache did not reuse every open ID");
      tb_log::check(new_ops[0].sent_at <= env.caches[cache].attach_ack_at + 1, $sformatf(
                    "first request after the Attach sent in cycle %0d, AttachAck in cycle %0d", new_ops[0].sent_at,
                    env.caches[cache].attach_ack_at));
      foreach (new_ops[i])
        tb_log::check(!new_ops[i].err, $sformatf("request %0d on a reused ID of cache %0d failed", i, cache));
      env.wait_quiet();
      expect_no_protocol_error($sformatf("txn reuse round %0d", round));
      clear_counter(COUNT_LINE_LOST);
      clear_errors();
    end
    env.drain_and_check();
  endtask

  // Cache 0 is reset while it owns lines with and without sharers and shares others. Its Attach is
  // answered only after the scrub, and the lines it owned are then lost.
  task attach_scrub();
    line_addr_t      owned_shared[$];
    line_addr_t      owned_alone[$];
    line_addr_t      shared[$];
    bit [511:0]      old_values[line_addr_t];
    bit [31:0]       value;
    bit              error;
    bit              scrubbing_seen;
    longint unsigned scrubbing_last;
    longint unsigned attach_sent;
    clear_counter(COUNT_LINE_LOST);
    clear_errors();

    // Make lines owned with sharers (O), owned alone (M and E), and shared with or without an owner
    repeat (3) owned_shared.push_back(fresh_line());
    repeat (2) owned_alone.push_back(fresh_line());
    repeat (2) shared.push_back(fresh_line());
    foreach (owned_shared[i]) begin
      old_values[owned_shared[i]] = env.memory.read_line(owned_shared[i]);
      store(0, owned_shared[i]);
      load(1, owned_shared[i], ST_S);
      load(2, owned_shared[i], ST_S);
    end
    foreach (owned_alone[i]) begin
      old_values[owned_alone[i]] = env.memory.read_line(owned_alone[i]);
      if (i == 0) store(0, owned_alone[i]);
      else load(0, owned_alone[i], ST_E);
    end
    store(1, shared[0]);
    load(0, shared[0], ST_S);
    load(1, shared[1], ST_E);
    load(0, shared[1], ST_S);
    env.wait_quiet();

    // Reset cache 0 briefly and watch STATUS.SCRUBBING until the AttachAck
    env.endpoint_reset(0, 10);
    wait_until_down(0);
    scrubbing_seen = 1'b0;
    scrubbing_last = 0;
    while (!env.caches[0].attached) begin
      // PRDATA is sampled one cycle before the read returns
      env.apb_read(REG_STATUS, value, error);
      if (value[8]) begin
        scrubbing_seen = 1'b1;
        scrubbing_last = env.now - 1;
      end
    end
    attach_sent = env.caches[0].power_op.sent_at;
    tb_log::info($sformatf("Attach in cycle %0d, AttachAck in cycle %0d, SCRUBBING last seen in cycle %0d",
                 attach_sent, env.caches[0].attach_ack_at, scrubbing_last));
    tb_log::check(scrubbing_seen && scrubbing_last < env.caches[0].attach_ack_at, "STATUS.SCRUBBING never seen before the AttachAck");
    tb_log::check(env.caches[0].attach_ack_at >= attach_sent + longint'(DIR_SETS), $sformatf(
                  "AttachAck %0d cycles after the Attach, shorter than a scrub of %0d sets",
                  env.caches[0].attach_ack_at - attach_sent, DIR_SETS));
    env.apb_read(REG_STATUS, value, error);
    tb_log::check(value[11:8] == 0 && value[0], $sformatf("STATUS reads %h after the AttachAck", value));
    expect_lines_lost(owned_shared.size() + owned_alone.size(), "scrub of the reset cache");

    // Check that the sharers of a lost line are invalidated first and memory's value is returned.
    // The third line is written by one of its sharers, whose Upgrade may keep its copy or be
    // answered with a Fill after a snoop.
    foreach (owned_shared[i]) begin
      longint unsigned start;
      cache_op         result;
      int              requester;
      requester = i == 2 ? 1 : 3;
      start = env.now;
      do_op(requester, i == 0 ? OP_LOAD : OP_STORE, owned_shared[i], result);
      for (int c = 1; c <= 2; c++) begin
        snoop_record record;
        if (c == requester) continue;
        record = snoop_since(c, owned_shared[i], start);
        tb_log::check(record != null && record.msg == SNP_INVALID, $sformatf(
                      "lost %h: sharer %0d saw %s, expected SnpInvalid", owned_shared[i], c,
                      record == null ? "no snoop" : record.msg.name()));
      end
      if (i == 2) begin
        tb_log::info($sformatf("Upgrade of lost %h by a sharer answered with %s", owned_shared[i],
                     result.upgrade_lost ? "a Fill" : "UpgradeGrant"));
        tb_log::check(!result.err && result.msg == REQ_UPGRADE &&
                      (!result.upgrade_lost || result.fill_data == old_values[owned_shared[i]]), $sformatf(
                      "Upgrade of lost %h: err %0d, Fill %0d, data %s", owned_shared[i], result.err,
                      result.upgrade_lost, result.fill_data == old_values[owned_shared[i]] ? "as in memory" : "not memory's"));
      end else begin
        tb_log::check(!result.err && result.granted == ST_E && result.fill_data == old_values[owned_shared[i]],
                      $sformatf("%s of lost %h: granted %s, data %s", result.msg.name(), owned_shared[i],
                      state_name(result.granted), result.fill_data == old_values[owned_shared[i]] ? "as in memory" : "not memory's"));
      end
    end

    // Check that the lines owned alone are free and the shared lines keep their other holders
    foreach (owned_alone[i]) begin
      longint unsigned start;
      cache_op         result;
      start = env.now;
      do_op(1, OP_LOAD, owned_alone[i], result);
      tb_log::check(all_snoops(owned_alone[i], start) == 0 && result.granted == ST_E &&
                    result.fill_data == old_values[owned_alone[i]], $sformatf(
                    "ReadShared of freed %h: %0d snoops, granted %s, data %s", owned_alone[i],
                    all_snoops(owned_alone[i], start), state_name(result.granted),
                    result.fill_data == old_values[owned_alone[i]] ? "as in memory" : "not memory's"));
    end
    foreach (shared[i]) begin
      longint unsigned start;
      start = env.now;
      load(3, shared[i], ST_S);
      tb_log::check(snoops_of(0, shared[i], start) == 0, $sformatf("the reset cache was snooped for %h", shared[i]));
    end
    env.wait_quiet();
    expect_lines_lost(0, "requests after the scrub");
    expect_no_protocol_error("attach_scrub");
    env.drain_and_check();
  endtask

  // Random traffic on every port with endpoint resets of random ports in the middle
  task random_endpoint_reset();
    line_addr_t pool[$];
    line_addr_t base;
    int unsigned resets[PORTS];
    base = fresh_line();
    for (int i = 0; i < cfg.pool_one_set; i++) pool.push_back(base + line_addr_t'(i * DIR_SETS));
    for (int i = 1; i <= cfg.pool_near; i++) pool.push_back(base + line_addr_t'(i));
    foreach (env.caches[c]) begin
      env.caches[c].pool = pool;
      env.caches[c].random_enabled = 1'b1;
    end
    env.io.pool = pool;
    env.io.random_enabled = 1'b1;
    clear_counter(COUNT_LINE_LOST);
    for (int phase = 0; phase < cfg.phases; phase++) begin
      int          port;
      int unsigned hold;
      bit [31:0]   lost;
      env.wait_cycles(600 + rng.below(1200));
      port = rng.below(PORTS);
      hold = rng.chance(30) ? 400 + rng.below(1500) : 2 + rng.below(100);
      resets[port]++;
      env.endpoint_reset(port, hold);
      wait_port_back(port);
      env.wait_cycles(4);
      read_counter(COUNT_LINE_LOST, lost);
      clear_counter(COUNT_LINE_LOST);
      if (port < CACHES)
        tb_log::check(lost >= env.caches[port].owned_at_reset && lost <= env.caches[port].touched_at_reset,
                      $sformatf("cache %0d reset: LINE_LOST counts %0d, expected %0d to %0d", port, lost,
                      env.caches[port].owned_at_reset, env.caches[port].touched_at_reset));
      else
        tb_log::check(lost == 0, $sformatf("I/O port reset: LINE_LOST counts %0d", lost));
      tb_log::info($sformatf("phase %0d: port %0d reset for %0d cycles, %0d lines lost, %0d stores, %0d fills checked",
                   phase, port, hold, lost, env.model.stores, env.model.fills_checked));
    end
    tb_log::info($sformatf("resets per port %0d %0d %0d %0d %0d; %0d lines marked lost, %0d settled by a later access, %0d of them to an older value",
                 resets[0], resets[1], resets[2], resets[3], resets[4], env.model.lines_lost,
                 env.model.lost_resolved, env.model.lost_to_older));
    expect_no_protocol_error("random_endpoint_reset");
    env.drain_and_check();
  endtask

  // Check BACK_INVALIDATE after random traffic concentrated on a few sets
  task expect_back_invalidations();
    bit [31:0] count;
    read_counter(COUNT_BACK_INVALIDATE, count);
    tb_log::info($sformatf("BACK_INVALIDATE counts %0d", count));
    tb_log::check(count != 0, "random traffic on full sets back-invalidated nothing");
  endtask

  // Cache 2 requests a line that cache 0 holds in M and is reset at a swept point of its request:
  // before, during and after cache 0's answer, and during its own Fill. Cache 3 reads the line
  // while cache 2 is down, its request sent either before the reset or after it. In every other
  // round cache 2 reads four more lines at once, so that its own Fill waits for DAT credits. Unless cache 2 got its whole Fill of a ReadUnique, and so owned the
  // line, cache 3 must get the newest value, from cache 0 or from its InvalidData in memory.
  task endpoint_reset_requester();
    int unsigned owned;
    int unsigned lost_least;
    int unsigned lost_most;
    bit [31:0]   lost;
    owned = 0;
    lost_least = 0;
    lost_most = 0;
    clear_counter(COUNT_LINE_LOST);
    clear_errors();
    for (int round = 0; round < 216; round++) begin
      line_addr_t      line;
      bit [511:0]      newest;
      cache_op         taker;
      cache_op         reader;
      longint unsigned start;
      int unsigned     offset;
      cache_op_e       kind;
      bit              granted;
      bit              early;
      bit              busy;
      kind = round % 3 == 0 ? OP_LOAD : round % 3 == 1 ? OP_STORE : OP_ATOMIC;
      offset = round / 3 % 36;
      early = round >= 108;
      busy = round / 3 % 2 != 0;
      if (round % 36 == 0) tb_log::info($sformatf("round %0d of 216", round));
      line = fresh_line();
      store(0, line);
      env.wait_quiet();
      newest = env.model.current(line);

      // Reset the requester a set number of cycles after the snoop reaches the owner
      env.caches[0].snoop_delay_fixed = 8;
      start = env.now;
      if (kind == OP_ATOMIC) taker = env.caches[2].push_atomic(line, 1, AMO_ADD, 64'h1, 8'hFF);
      else taker = op(2, kind, line, 1);
      if (busy) repeat (4) void'(op(2, OP_LOAD, fresh_line(), 0));
      wait_snoop(0, line, start);
      if (early) reader = op(3, OP_LOAD, line, 2);
      env.wait_cycles(offset);
      env.endpoint_reset(2, 300);
      wait_until_down(2);
      granted = kind == OP_STORE && !taker.err;
      if (granted) owned++;
      lost_least += env.caches[2].owned_at_reset;
      lost_most += env.caches[2].touched_at_reset;

      // Read the line while the requester is down
      if (!early) reader = op(3, OP_LOAD, line, 2);
      env.wait_op(reader);
      tb_log::check(!env.caches[2].link_up, "the ReadShared waited for the reset requester");
      if (kind != OP_ATOMIC && !granted)
        tb_log::check(!reader.err && reader.fill_data == newest, $sformatf(
                      "%s of %h, requester reset %0d cycles after the snoop: a ReadShared sent %s the reset gets %s",
                      kind == OP_LOAD ? "ReadShared" : "ReadUnique", line, offset, early ? "before" : "after",
                      reader.fill_data == newest ? "the newest value" : "another value"));
      wait_attached(2);
      env.wait_quiet();
      env.caches[0].snoop_delay_fixed = 0;
    end
    tb_log::info($sformatf("%0d ReadUnique requests got their whole Fill before the reset", owned));
    read_counter(COUNT_LINE_LOST, lost);
    tb_log::check(lost >= lost_least && lost <= lost_most, $sformatf(
                  "requesters reset: LINE_LOST counts %0d, expected %0d to %0d", lost, lost_least, lost_most));
    expect_no_protocol_error("endpoint_reset_requester");
    env.drain_and_check();
  endtask
