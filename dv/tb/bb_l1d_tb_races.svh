// Transient race tests

    typedef enum int {
      CH_REQ,
      CH_SNP,
      CH_SRSP,
      CH_DAT,
      CH_ACK
    } race_channel_e;

    // One flit seen at the ports. For SRSP only the last flit is kept and txn holds the snoop
    // latency, DAT flits carry no line.
    typedef struct {
      longint unsigned cycle;
      race_channel_e   channel;
      int              msg;
      int              txn;
      line_addr_t      line;
    } race_event_t;

    race_event_t race_events[$];
    bit          race_watching;

    // Channel log
    function void race_log(race_channel_e channel, int msg, int txn, line_addr_t line);
      race_event_t entry;
      entry.cycle = env.now;
      entry.channel = channel;
      entry.msg = msg;
      entry.txn = txn;
      entry.line = line;
      race_events.push_back(entry);
    endfunction

    // Sample just after the falling edge, when the inputs for the coming edge are driven and the
    // outputs of the last edge are settled, so both belong to one cycle
    task race_watch();
      longint unsigned snoop_arrival;
      forever begin
        @(negedge vif.clk);
        #1;
        if (!vif.rst_n) continue;
        if (vif.snp_valid) begin
          race_log(CH_SNP, vif.snp.msg, 0, vif.snp.line);
          snoop_arrival = env.now;
        end
        if (vif.srsp_valid && vif.srsp.last)
          race_log(CH_SRSP, vif.srsp.msg, int'(env.now - snoop_arrival), vif.srsp.line);
        if (vif.req_valid && !vif.req.data_flit) race_log(CH_REQ, vif.req.msg, vif.req.txn, vif.req.addr[39:6]);
        if (vif.dat_valid) race_log(CH_DAT, vif.dat.msg, vif.dat.txn, '0);
        if (vif.ack_valid) race_log(CH_ACK, 0, vif.ack.txn, vif.ack.line);
      end
    endtask

    task race_start_watch();
      if (race_watching) return;
      race_watching = 1'b1;
      fork
        race_watch();
      join_none
    endtask

    // Index of the first matching event at or after from, or -1; msg or txn below 0 match any
    function int race_find(race_channel_e channel, int msg, line_addr_t line, int txn, int from);
      for (int i = from; i < race_events.size(); i++) begin
        if (race_events[i].channel != channel) continue;
        if (msg >= 0 && race_events[i].msg != msg) continue;
        if (txn >= 0 && race_events[i].txn != txn) continue;
        if (channel != CH_DAT && race_events[i].line != line) continue;
        return i;
      end
      return -1;
    endfunction

    function int unsigned race_count(race_channel_e channel, int msg, line_addr_t line, int from);
      int unsigned count;
      count = 0;
      for (int i = from; i < race_events.size(); i++)
        if (race_events[i].channel == channel && (msg < 0 || race_events[i].msg == msg) &&
            (channel == CH_DAT || race_events[i].line == line)) count++;
      return count;
    endfunction

    function longint unsigned race_cycle(int index);
      return index < 0 ? '1 : race_events[index].cycle;
    endfunction

    // Newest value of a dword in the coherence order, byte by byte
    function bit [63:0] newest_dword(line_addr_t line, int unsigned dword);
      bit [63:0] value;
      for (int i = 0; i < 8; i++) begin
        bit [39:0] addr;
        addr = {line, 3'(dword), 3'(i)};
        if (env.coherence.bytes.exists(addr))
          value[i*8+:8] = value_names::value(addr, env.coherence.bytes[addr].newest());
        else
          value[i*8+:8] = env.coherence.initial_value(addr);
      end
      return value;
    endfunction

    task wait_accepted(core_access access);
      while (!access.accepted) @(negedge vif.clk);
    endtask

    task wait_requests(req_msg_e kind, int unsigned count);
      while (env.home.requests[kind] < count) @(negedge vif.clk);
    endtask

    // race_snoop_own_read_unique: a peer's ReadUnique is served first and snoops the cache
    // while the cache's own ReadUnique for the line waits at the home
    task race_snoop_own_read_unique();
      bring_up();
      race_start_watch();
      for (int round = 0; round < 4; round++) begin
        line_addr_t  line;
        int          agent;
        int          mark;
        int          request_index;
        int          snoop_index;
        int          fill_index;
        int unsigned invalid_before;
        int unsigned owned_before;
        int unsigned unique_before;
        agent = 1 + round % 3;
        line = line_at(27'h1A000 + round, 20 + round);
        tb_log::info($sformatf("round %0d: %s takes %h first, own ReadUnique waits", round,
                     agent_name(agent), line));

        // Queue the peer's request, then the cache's, and start them together
        env.home.snoop_core_lines[line] = 1'b1;
        env.home.parked[line] = 1'b1;
        env.peers[agent].request(line, REQ_READ_UNIQUE, 1'b1, env.now);
        unique_before = env.home.requests[REQ_READ_UNIQUE];
        mark = race_events.size();
        void'(store(addr_at(line, round), round == 2 ? 8'h0F : 8'hFF, "store miss"));
        if (round >= 1) void'(load(addr_at(line, round), 8'hFF, "merged load"));
        if (round == 3) begin
          void'(store(addr_at(line, 7), 8'hF0, "second store"));
          void'(load(addr_at(line, 7), 8'hFF, "merged load"));
        end
        wait_requests(REQ_READ_UNIQUE, unique_before + 1);
        invalid_before = responses(SNP_INVALID, SRSP_INVALID);
        env.home.parked.delete(line);
        env.wait_quiet();
        env.home.snoop_core_lines.delete(line);

        // Check the order at the ports
        tb_log::check(responses(SNP_INVALID, SRSP_INVALID) == invalid_before + 1,
                      "SnpInvalid during the own ReadUnique was not answered Invalid");
        request_index = race_find(CH_REQ, REQ_READ_UNIQUE, line, -1, mark);
        snoop_index = race_find(CH_SNP, SNP_INVALID, line, -1, mark);
        fill_index = request_index < 0 ? -1 :
                     race_find(CH_DAT, DAT_FILL, line, race_events[request_index].txn, request_index);
        tb_log::check(request_index >= 0 && snoop_index >= 0 && fill_index >= 0,
                      "ReadUnique, SnpInvalid or Fill missing");
        tb_log::check(race_cycle(snoop_index) >= race_cycle(request_index) &&
                      race_cycle(fill_index) > race_cycle(snoop_index),
                      "SnpInvalid did not come between the own ReadUnique and its Fill");

        // Check the whole line when another peer reads it from the cache
        owned_before = responses(SNP_SHARED, SRSP_OWNED_DATA);
        peer_take(1 + (round + 1) % 3, line, REQ_READ_SHARED);
        tb_log::check(responses(SNP_SHARED, SRSP_OWNED_DATA) == owned_before + 1,
                      "the line with the store was not owned by the cache");
        void'(load(addr_at(line, round), 8'hFF, "after"));
        env.wait_quiet();
      end
      env.final_readback();
    endtask

    // race_snoop_upgrade: a peer's ReadUnique is served before the cache's Upgrade, so the
    // Upgrade is answered with a Fill
    task race_snoop_upgrade();
      bring_up();
      race_start_watch();
      for (int round = 0; round < 6; round++) begin
        line_addr_t  line;
        bit          owned;
        int          mark;
        int          upgrade_index;
        int          snoop_index;
        int          fill_index;
        int unsigned upgrade_before;
        int unsigned fills_before;
        int unsigned answer_before;
        int unsigned owned_before;
        srsp_msg_e   answer;
        owned = round % 2 == 1;
        line = line_at(27'h1B000 + round, 30 + round);
        tb_log::info($sformatf("round %0d: Upgrade from %s loses %h to a peer", round, owned ? "O" : "S", line));

        // Make the line S or O
        if (owned) begin
          void'(store(addr_at(line, 0), 8'hFF, "make M"));
          env.wait_quiet();
          peer_take(1, line, REQ_READ_SHARED);
        end else begin
          peer_take(1, line, REQ_READ_SHARED);
          void'(load(addr_at(line, 0), 8'hFF, "make S"));
          env.wait_quiet();
        end
        tb_log::check(env.home.holder(env.home.get_line(line), AGENT_CORE) &&
                      (env.home.get_line(line).owner == AGENT_CORE) == owned,
                      $sformatf("line not recorded in %s for the cache", owned ? "O" : "S"));

        // Stores send the Upgrade, which waits at the home behind the peer
        answer = owned ? SRSP_INVALID_DATA : SRSP_INVALID;
        answer_before = responses(SNP_INVALID, answer);
        upgrade_before = env.home.requests[REQ_UPGRADE];
        fills_before = env.home.upgrade_fills;
        env.home.parked[line] = 1'b1;
        mark = race_events.size();
        void'(store(addr_at(line, 2), 8'hFF, "upgrade store"));
        if (round >= 2) void'(load(addr_at(line, 2), 8'hFF, "merged load"));
        void'(store(addr_at(line, 3), 8'h0F, "merged store"));
        void'(store(addr_at(line, 2), 8'hF0, "merged store"));
        wait_requests(REQ_UPGRADE, upgrade_before + 1);
        env.peers[2].request(line, REQ_READ_UNIQUE, 1'b1, env.now, 1'b1);
        env.home.parked.delete(line);
        if (round >= 4) begin
          env.wait_cycles(round);
          void'(store(addr_at(line, 5), 8'hFF, "store during the snoop"));
        end
        void'(load(addr_at(line, 3), 8'hFF, "later load"));
        void'(load(addr_at(line, 2), 8'hFF, "later load"));
        env.wait_quiet();

        // Check the snoop, then the Fill that answers the Upgrade
        tb_log::check(responses(SNP_INVALID, answer) == answer_before + 1, $sformatf(
                      "SnpInvalid on %s with an Upgrade waiting was not answered %s", owned ? "O" : "S",
                      answer.name()));
        tb_log::check(env.home.upgrade_fills == fills_before + 1, "the Upgrade was not answered with a Fill");
        tb_log::check(env.home.requests[REQ_UPGRADE] == upgrade_before + 1, "more than one Upgrade sent");
        upgrade_index = race_find(CH_REQ, REQ_UPGRADE, line, -1, mark);
        snoop_index = race_find(CH_SNP, SNP_INVALID, line, -1, mark);
        fill_index = upgrade_index < 0 ? -1 :
                     race_find(CH_DAT, DAT_FILL, line, race_events[upgrade_index].txn, upgrade_index);
        tb_log::check(upgrade_index >= 0 && snoop_index >= 0 && fill_index >= 0 &&
                      race_cycle(snoop_index) >= race_cycle(upgrade_index) &&
                      race_cycle(fill_index) > race_cycle(snoop_index),
                      "Upgrade, SnpInvalid and Fill not seen in that order");
        tb_log::check(upgrade_index < 0 ||
                      race_find(CH_DAT, DAT_UPGRADE_GRANT, line, race_events[upgrade_index].txn, mark) < 0,
                      "UpgradeGrant sent for a lost line");

        // Check the whole line when another peer reads it from the cache
        owned_before = responses(SNP_SHARED, SRSP_OWNED_DATA);
        peer_take(3, line, REQ_READ_SHARED);
        tb_log::check(responses(SNP_SHARED, SRSP_OWNED_DATA) == owned_before + 1,
                      "the line with the merged stores was not owned by the cache");
      end
      env.final_readback();
    endtask

    // One dirty line snooped around its eviction. Returns 0 when the snoop found the line in the
    // array, 1 when it found the victim entry with its data, 2 when the victim copy was running.
    task victim_snoop_round(int unsigned tag, int unsigned set, int unsigned delay,
                                      snp_msg_e msg, int agent, output int kind);
      line_addr_t  lines[4];
      line_addr_t  victim;
      core_access  access;
      int          mark;
      int          srsp_index;
      int          writeback_index;
      int unsigned writebacks;
      int unsigned stale_before;
      int unsigned latency;
      srsp_msg_e   answer;
      kind = -1;

      // Fill the set in order, so that the first line is the PLRU victim
      foreach (lines[i]) begin
        lines[i] = line_at(tag + i, set);
        void'(store(addr_at(lines[i], i), 8'hFF, "fill way"));
        void'(store(addr_at(lines[i], 7 - i), 8'h3C, "fill way"));
        env.wait_quiet();
      end
      victim = lines[0];

      // Evict it with fewer than 9 REQ credits left, so that its writeback waits
      cfg.hold_req_credits = 1'b1;
      stale_before = env.home.stale_evictions;
      mark = race_events.size();
      access = load(addr_at(line_at(tag + 4, set), 0), 8'hFF, "evicting miss");
      wait_accepted(access);
      env.wait_cycles(delay);
      env.peers[agent].request(victim, msg == SNP_SHARED ? REQ_READ_SHARED : REQ_READ_UNIQUE,
                               msg == SNP_INVALID, env.now);
      while (env.peers[agent].waiting.exists(victim)) @(negedge vif.clk);
      cfg.hold_req_credits = 1'b0;
      env.wait_quiet();

      // Classify the snoop and check its answer and the writeback
      srsp_index = race_find(CH_SRSP, -1, victim, -1, mark);
      writebacks = race_count(CH_REQ, REQ_WRITEBACK_DIRTY, victim, mark);
      writeback_index = race_find(CH_REQ, REQ_WRITEBACK_DIRTY, victim, -1, mark);
      if (srsp_index < 0) begin
        tb_log::fail($sformatf("%s of %h: no answer from the cache", msg.name(), victim));
        return;
      end
      answer = srsp_msg_e'(race_events[srsp_index].msg);
      latency = race_events[srsp_index].txn;
      tb_log::check(writebacks <= 1, $sformatf("%h written back %0d times", victim, writebacks));
      if (answer == SRSP_OWNED_DATA) begin
        kind = 0;
        tb_log::check(msg == SNP_SHARED && writebacks == 1 && env.home.stale_evictions == stale_before,
                      "SnpShared before the eviction: the writeback of the O line is missing or stale");
      end else if (answer == SRSP_INVALID_DATA && writebacks == 0) begin
        kind = 0;
        tb_log::check(msg == SNP_INVALID, "SnpShared answered InvalidData from the array");
      end else begin
        kind = cfg.snoop_filter_en && latency <= 10 ? 1 : 2;
        tb_log::check(answer == SRSP_INVALID_DATA, $sformatf(
                      "%s of a dirty victim entry answered %s", msg.name(), answer.name()));
        tb_log::check(race_cycle(writeback_index) > race_cycle(srsp_index),
                      "writeback sent before the snoop answer while the REQ credits were held");
        tb_log::check(env.home.stale_evictions == stale_before + 1,
                      "the writeback after the snoop was not discarded as stale");
      end
      tb_log::info($sformatf("delay %0d, %s answered %s after %0d cycles, %0d writebacks: %s", delay,
                   msg.name(), answer.name(), latency, writebacks,
                   kind == 0 ? "array" : kind == 1 ? "victim entry with data" :
                   cfg.snoop_filter_en ? "victim copy running" : "victim entry"));
      void'(load(addr_at(victim, 0), 8'hFF, "victim again"));
      void'(load(addr_at(line_at(tag + 1, set), 1), 8'hFF, "other way"));
      env.wait_quiet();
    endtask

    // race_snoop_victim_ready: snoops of a dirty victim entry whose data is complete
    task race_snoop_victim_ready();
      int kind;
      int unsigned from_entry;
      cfg.req_credits = 9;
      bring_up();
      race_start_watch();
      from_entry = 0;
      for (int round = 0; round < 6; round++) begin
        victim_snoop_round(27'h1F000 + round * 8, 2 + round, 24 + round * 4,
                           round % 2 == 0 ? SNP_INVALID : SNP_SHARED, 1 + round % 3, kind);
        tb_log::check(kind >= 1, "the snoop did not reach the victim entry");
        if (kind == 1) from_entry++;
      end
      if (cfg.snoop_filter_en)
        tb_log::check(from_entry == 6, $sformatf("only %0d of 6 snoops were answered from complete entries",
                      from_entry));
      env.final_readback();
    endtask

    // race_snoop_victim_copying: snoops from just before to just after the eviction, a cycle
    // apart, so that some arrive while the victim copy runs
    task race_snoop_victim_copying();
      int kind;
      int unsigned seen[3];
      cfg.req_credits = 9;
      bring_up();
      race_start_watch();
      for (int round = 0; round < 32; round++) begin
        victim_snoop_round(27'h1F100 + round * 8, 10 + round, round % 16,
                           round < 16 ? SNP_INVALID : SNP_SHARED, 1 + round % 3, kind);
        if (kind >= 0) seen[kind]++;
      end
      tb_log::info($sformatf("%0d snoops found the array, %0d a complete entry, %0d a running copy",
                   seen[0], seen[1], seen[2]));
      tb_log::check(seen[2] != 0, "no snoop arrived while a victim copy was running");
      env.final_readback();
    endtask

    // One LR and SC pair with or without a snoop between them
    typedef enum int {
      BETWEEN_NOTHING,
      BETWEEN_SNP_INVALID,
      BETWEEN_SNP_SHARED,
      BETWEEN_OTHER_LINE
    } between_e;

    task lr_sc_pair(line_addr_t line, int unsigned dword, bit [7:0] strb, moesi_e start,
                              between_e between, line_addr_t other);
      core_access lr;
      core_access sc;
      bit         fails;
      paddr_t     addr;
      addr = addr_at(line, dword);
      fails = between == BETWEEN_SNP_INVALID || between == BETWEEN_SNP_SHARED;
      tb_log::info($sformatf("LR on %s, %s, SC at %h/%02h", start.name(), between.name(), addr, strb));

      // Bring the line into its start state
      case (start)
        ST_S: begin
          peer_take(3, line, REQ_READ_SHARED);
          void'(load(addr, 8'hFF, "make S"));
        end
        ST_E: void'(load(addr, 8'hFF, "make E"));
        ST_M: void'(store(addr, 8'hFF, "make M"));
        default: ;
      endcase
      if (between == BETWEEN_OTHER_LINE) void'(store(addr_at(other, 0), 8'hFF, "other line"));
      env.wait_quiet();

      lr = atomic(OP_LR, addr, strb, '0, AMO_SWAP, "lr");
      wait_done(lr);
      // Let the held ACK of an LR fill go, so that the home can snoop
      if (between != BETWEEN_NOTHING) env.wait_cycles(48);
      case (between)
        BETWEEN_SNP_INVALID: peer_take(1, line, REQ_READ_UNIQUE);
        BETWEEN_SNP_SHARED: peer_take(2, line, REQ_READ_SHARED);
        BETWEEN_OTHER_LINE: peer_take(1, other, REQ_READ_UNIQUE);
        default: ;
      endcase
      sc = atomic(OP_SC, addr, strb, '0, AMO_SWAP, "sc");
      sc.expect_sc = fails ? 1 : 0;
      void'(load(addr, 8'hFF, "after sc"));
      env.wait_quiet();

      // A failed SC must leave no trace in the line that a peer reads
      if (fails) begin
        bit [63:0] seen;
        int        agent;
        agent = between == BETWEEN_SNP_INVALID ? 2 : 1;
        peer_take(agent, line, REQ_READ_SHARED);
        seen = env.peers[agent].data[line][dword*64+:64];
        tb_log::check(seen == newest_dword(line, dword), $sformatf(
                      "peer read %h at %h after the failed SC, expected %h", seen, addr, newest_dword(line, dword)));
        for (int i = 0; i < 8; i++)
          if (strb[i])
            tb_log::check(seen[i*8+:8] != sc.data[i*8+:8], $sformatf("failed SC wrote byte %0d of %h", i, addr));
      end
    endtask

    // race_lr_snoop_sc: a snoop between LR and SC makes the SC fail, no snoop lets it succeed
    task race_lr_snoop_sc();
      int unsigned tag;
      bring_up();
      tag = 27'h1C800;
      lr_sc_pair(line_at(tag + 0, 50), 1, 8'hFF, ST_M, BETWEEN_SNP_INVALID, '0);
      lr_sc_pair(line_at(tag + 1, 50), 2, 8'hFF, ST_E, BETWEEN_SNP_INVALID, '0);
      lr_sc_pair(line_at(tag + 2, 50), 3, 8'hFF, ST_I, BETWEEN_SNP_INVALID, '0);
      lr_sc_pair(line_at(tag + 3, 51), 4, 8'hFF, ST_S, BETWEEN_SNP_INVALID, '0);
      lr_sc_pair(line_at(tag + 4, 51), 5, 8'h0F, ST_M, BETWEEN_SNP_INVALID, '0);
      lr_sc_pair(line_at(tag + 5, 51), 6, 8'hF0, ST_I, BETWEEN_SNP_INVALID, '0);
      lr_sc_pair(line_at(tag + 6, 52), 0, 8'hFF, ST_M, BETWEEN_SNP_SHARED, '0);
      lr_sc_pair(line_at(tag + 7, 52), 7, 8'hFF, ST_M, BETWEEN_NOTHING, '0);
      lr_sc_pair(line_at(tag + 8, 52), 1, 8'hFF, ST_I, BETWEEN_NOTHING, '0);
      lr_sc_pair(line_at(tag + 9, 53), 2, 8'hFF, ST_E, BETWEEN_NOTHING, '0);
      lr_sc_pair(line_at(tag + 10, 53), 3, 8'h0F, ST_S, BETWEEN_NOTHING, '0);
      lr_sc_pair(line_at(tag + 11, 53), 4, 8'hFF, ST_M, BETWEEN_OTHER_LINE, line_at(tag + 12, 53));
      env.final_readback();
    endtask

    // review_lr_sc_contention: the cache and a peer add 1 to one dword in LR/SC loops. Each
    // must complete its increments within the bound, and the sum must be exact.
    task review_lr_sc_contention();
      localparam int unsigned INCREMENTS = 16;
      localparam int unsigned BOUND = 4000;
      line_addr_t      line;
      paddr_t          addr;
      bit [63:0]       initial_count;
      longint unsigned start;
      longint unsigned core_finish;
      int unsigned     core_done;
      int unsigned     core_failures;
      core_access      final_load;
      bring_up();
      line = line_at(27'h1E000, 77);
      addr = addr_at(line, 3);
      env.coherence.ignored[line] = 1'b1;
      initial_count = env.home.read_memory(line)[3*64+:64];
      tb_log::info($sformatf("cache and peer1 each add %0d, every hart within %0d cycles", INCREMENTS, BOUND));

      start = env.now;
      env.peers[1].start_lrsc(line, 3, INCREMENTS, 8);
      core_done = 0;
      core_failures = 0;
      while (core_done < INCREMENTS && env.now - start < 4 * BOUND) begin
        core_access lr;
        core_access sc;
        lr = atomic(OP_LR, addr, 8'hFF, '0, AMO_SWAP, "lr");
        wait_done(lr);
        sc = atomic(OP_SC, addr, 8'hFF, lr.rsp_data + 64'd1, AMO_SWAP, "sc");
        sc.named = 1'b1;
        wait_done(sc);
        if (sc.rsp_data == 0) core_done++;
        else core_failures++;
      end
      core_finish = env.now;
      while (env.peers[1].lrsc_done < INCREMENTS && env.now - start < 4 * BOUND) @(negedge vif.clk);
      tb_log::info($sformatf("cache: %0d increments, %0d failed SCs, done after %0d cycles", core_done,
                   core_failures, core_finish - start));
      tb_log::info($sformatf("peer1: %0d increments, %0d failed SCs, done after %0d cycles",
                   env.peers[1].lrsc_done, env.peers[1].lrsc_failures,
                   env.peers[1].lrsc_done == INCREMENTS ? env.peers[1].lrsc_finish - start : 0));
      tb_log::check(core_done == INCREMENTS && core_finish - start <= BOUND, $sformatf(
                    "cache did not complete %0d increments within %0d cycles", INCREMENTS, BOUND));
      tb_log::check(env.peers[1].lrsc_done == INCREMENTS && env.peers[1].lrsc_finish - start <= BOUND,
                    $sformatf("peer1 did not complete %0d increments within %0d cycles", INCREMENTS, BOUND));
      env.wait_quiet();
      env.peers[1].lrsc_enabled = 1'b0;

      // Read the count through the cache
      final_load = load(addr, 8'hFF, "count");
      wait_done(final_load);
      tb_log::check(final_load.rsp_data == initial_count + 64'(2 * INCREMENTS), $sformatf(
                    "count is %0d, expected %0d", final_load.rsp_data - initial_count, 2 * INCREMENTS));
      env.wait_quiet();
    endtask

    // Load miss with merged stores, granted S, then Upgrade. With lost set, a peer's
    // SnpInvalid comes before the grant and the Upgrade is answered with a Fill.
    task shared_fill_rounds(bit lost);
      bring_up();
      race_start_watch();
      cfg.grant_exclusive = 1'b0;
      for (int round = 0; round < 4; round++) begin
        line_addr_t  line;
        core_access  older[$];
        core_access  younger[$];
        int          mark;
        int          read_index;
        int          fill_index;
        int          ack_index;
        int          upgrade_index;
        int          answer_index;
        int          txn;
        int unsigned shared_before;
        int unsigned upgrade_before;
        int unsigned fills_before;
        int unsigned invalid_before;
        int unsigned owned_before;
        line = line_at(27'h1C000 + (lost ? 27'h10 : 27'h0) + round, 40 + round + (lost ? 8 : 0));
        tb_log::info($sformatf("round %0d: shared fill of %h with merged stores%s", round, line,
                     lost ? ", line lost before the grant" : ""));
        shared_before = env.home.requests[REQ_READ_SHARED];
        upgrade_before = env.home.requests[REQ_UPGRADE];
        fills_before = env.home.upgrade_fills;
        invalid_before = responses(SNP_INVALID, SRSP_INVALID);
        mark = race_events.size();

        // Older loads, then part-dword stores, then younger whole-dword loads. A younger load
        // only partly covered by a buffered store cannot be forwarded, so it must wait for the
        // store to reach the line.
        older.push_back(load(addr_at(line, 0), 8'hFF, "older load"));
        if (round == 3) older.push_back(load(addr_at(line, 4), 8'h0F, "older load"));
        void'(store(addr_at(line, 1), round == 1 ? 8'h3C : round == 2 ? 8'h01 : 8'h0F, "merged store"));
        env.wait_cycles(4);
        younger.push_back(load(addr_at(line, 1), 8'hFF, "younger load"));
        if (round >= 2) begin
          void'(store(addr_at(line, 4), 8'hF0, "merged store"));
          env.wait_cycles(4);
          younger.push_back(load(addr_at(line, 4), 8'hFF, "younger load"));
        end

        // Let a peer take the line between the ACK of the S fill and the Upgrade
        if (lost) begin
          wait_requests(REQ_READ_SHARED, shared_before + 1);
          env.home.parked[line] = 1'b1;
          wait_requests(REQ_UPGRADE, upgrade_before + 1);
          env.peers[1 + round % 3].request(line, REQ_READ_UNIQUE, 1'b1, env.now, 1'b1);
          env.home.parked.delete(line);
        end
        env.wait_quiet();

        // Check the message order
        read_index = race_find(CH_REQ, REQ_READ_SHARED, line, -1, mark);
        txn = read_index < 0 ? 0 : race_events[read_index].txn;
        fill_index = read_index < 0 ? -1 : race_find(CH_DAT, DAT_FILL, line, txn, read_index);
        ack_index = fill_index < 0 ? -1 : race_find(CH_ACK, -1, line, txn, fill_index);
        upgrade_index = read_index < 0 ? -1 : race_find(CH_REQ, REQ_UPGRADE, line, -1, read_index);
        tb_log::check(read_index >= 0 && fill_index >= 0 && ack_index >= 0 && upgrade_index >= 0,
                      "ReadShared, Fill, ACK or Upgrade missing");
        if (upgrade_index < 0) continue;
        tb_log::check(race_events[upgrade_index].txn == txn, "Upgrade sent with another transaction ID");
        tb_log::check(race_cycle(ack_index) <= race_cycle(upgrade_index), "Upgrade sent before the ACK of the S fill");
        tb_log::check(env.home.requests[REQ_UPGRADE] == upgrade_before + 1, "more than one Upgrade sent");
        foreach (older[i])
          tb_log::check(older[i].rsp_cycle < race_cycle(upgrade_index), $sformatf(
                        "%s answered at %0d, after the Upgrade", older[i].describe(), older[i].rsp_cycle));
        if (lost) begin
          tb_log::check(responses(SNP_INVALID, SRSP_INVALID) == invalid_before + 1,
                        "SnpInvalid on the S line was not answered Invalid");
          tb_log::check(env.home.upgrade_fills == fills_before + 1, "the Upgrade was not answered with a Fill");
          answer_index = race_find(CH_DAT, DAT_FILL, line, txn, upgrade_index);
        end else begin
          answer_index = race_find(CH_DAT, DAT_UPGRADE_GRANT, line, txn, upgrade_index);
        end
        tb_log::check(answer_index >= 0, "no answer to the Upgrade");
        tb_log::check(race_find(CH_ACK, -1, line, txn, answer_index < 0 ? race_events.size() : answer_index) >= 0,
                      "no ACK after the answer to the Upgrade");
        foreach (younger[i])
          tb_log::check(younger[i].rsp_cycle > race_cycle(answer_index), $sformatf(
                        "%s answered at %0d, before the answer to the Upgrade at %0d", younger[i].describe(),
                        younger[i].rsp_cycle, race_cycle(answer_index)));

        // Check the whole line when another peer reads it from the cache
        owned_before = responses(SNP_SHARED, SRSP_OWNED_DATA);
        peer_take(1 + (round + 1) % 3, line, REQ_READ_SHARED);
        tb_log::check(responses(SNP_SHARED, SRSP_OWNED_DATA) == owned_before + 1,
                      "the line with the merged stores was not owned by the cache");
      end
      cfg.grant_exclusive = 1'b1;
      env.final_readback();
    endtask

    task race_shared_fill_stores();
      shared_fill_rounds(1'b0);
    endtask

    task race_shared_fill_stores_lost();
      shared_fill_rounds(1'b1);
    endtask

    // race_snoop_atomic: snoops timed a cycle apart around an AMO, an LR and an SC to their line
    task race_snoop_atomic();
      amo_fn_e     functions[4];
      bit [7:0]    widths[3];
      int unsigned case_index;
      bring_up();
      race_start_watch();
      functions[0] = AMO_ADD;
      functions[1] = AMO_SWAP;
      functions[2] = AMO_MAX;
      functions[3] = AMO_XOR;
      widths[0] = 8'hFF;
      widths[1] = 8'h0F;
      widths[2] = 8'hF0;
      case_index = 0;
      for (int op = 0; op < 3; op++) begin
        tb_log::info($sformatf("snoops around %s", op == 0 ? "AMO" : op == 1 ? "LR" : "SC"));
        for (int offset = -6; offset <= 4; offset++) begin
          for (int kind = 0; kind < 2; kind++) begin
            line_addr_t line;
            paddr_t     addr;
            core_access access;
            bit [7:0]   strb;
            int         agent;
            line = line_at(27'h1D000 + case_index, 60 + case_index % 40);
            addr = addr_at(line, case_index % 8);
            strb = widths[case_index % 3];
            agent = 1 + case_index % 3;
            env.coherence.add_shadow_line(line);
            void'(store(addr, 8'hFF, "make M"));
            env.wait_quiet();
            if (op == 2) begin
              access = atomic(OP_LR, addr, strb, '0, AMO_SWAP, "lr");
              wait_done(access);
            end

            // Start the peer's request before or after the atomic, a cycle apart
            if (offset < 0) begin
              env.peers[agent].request(line, kind == 0 ? REQ_READ_UNIQUE : REQ_READ_SHARED, kind == 0, env.now);
              env.wait_cycles(-offset);
            end
            case (op)
              0: access = atomic(OP_AMO, addr, strb, env.core.operand(), functions[case_index % 4], "amo");
              1: access = atomic(OP_LR, addr, strb, '0, AMO_SWAP, "lr");
              default: access = atomic(OP_SC, addr, strb, rng.next(), AMO_SWAP, "sc");
            endcase
            if (offset >= 0) begin
              wait_accepted(access);
              env.wait_cycles(offset);
              env.peers[agent].request(line, kind == 0 ? REQ_READ_UNIQUE : REQ_READ_SHARED, kind == 0, env.now);
            end
            void'(load(addr, 8'hFF, "after"));
            if (op == 1) void'(atomic(OP_SC, addr, strb, rng.next(), AMO_SWAP, "sc after lr"));
            env.wait_quiet();
            void'(load(addr, 8'hFF, "after"));
            env.wait_quiet();
            case_index++;
          end
        end
      end
      tb_log::info($sformatf("%0d SCs succeeded, %0d failed", env.core.sc_success, env.core.sc_failure));
      env.final_readback();
    endtask

    // review_writeback_crossing: the cache fills a line that a peer writes back, while the peer
    // fills the line that the cache's miss evicts, with the two a cycle apart over the rounds
    task review_writeback_crossing();
      bring_up();
      race_start_watch();
      for (int round = 0; round < 24; round++) begin
        line_addr_t lines[4];
        line_addr_t peer_line;
        core_access access;
        int         agent;
        int unsigned set;
        agent = 1 + round % 3;
        set = 70 + round;
        if (round == 12) cfg.evict_ack_latency = 24;
        foreach (lines[i]) begin
          lines[i] = line_at(27'h1E100 + round * 8 + i, set);
          void'(store(addr_at(lines[i], i), 8'hFF, "fill way"));
          env.wait_quiet();
        end
        peer_line = line_at(27'h1E100 + round * 8 + 4, set);
        peer_take(agent, peer_line, REQ_READ_UNIQUE);
        tb_log::check(env.peers[agent].line_state(peer_line) == ST_M, "peer does not hold its line in M");

        access = load(addr_at(peer_line, round % 8), 8'hFF, "fill the peer's line");
        wait_accepted(access);
        env.wait_cycles(round % 12);
        env.peers[agent].evict(peer_line);
        env.peers[agent].request(lines[0], REQ_READ_UNIQUE, 1'b1, env.now);
        env.wait_quiet();
        tb_log::check(env.peers[agent].line_state(lines[0]) == ST_M, "peer did not get the cache's victim in M");
        void'(load(addr_at(lines[0], 0), 8'hFF, "victim again"));
        void'(load(addr_at(peer_line, 7 - round % 8), 8'hFF, "peer's line again"));
        env.wait_quiet();
      end
      cfg.evict_ack_latency = 16;
      tb_log::info($sformatf("%0d stale evictions at the home", env.home.stale_evictions));
      env.final_readback();
    endtask
