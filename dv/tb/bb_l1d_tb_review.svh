// Directed tests for design review cases

    // Hold the REQ credits and use up every credit the cache holds with misses in other sets
    task use_req_credits(int unsigned tag, int unsigned set);
      cfg.hold_req_credits = 1'b1;
      for (int i = 0; i < int'(cfg.req_credits); i++) begin
        core_access access;
        access = load(addr_at(line_at(tag + i, (set + 20 + i) % 128), 0), 8'hFF, "use credit");
        wait_done(access);
      end
    endtask

    // Flush the cache and wait until it is attached again
    task flush_and_wait(string what);
      env.wait_quiet();
      write_reg(REG_CMD, CMD_FLUSH);
      wait_status(STATUS_ATTACHED, 20000, what);
      env.wait_fabric_quiet();
    endtask

    // Compare every written byte with the newest copy outside the cache: the peer that owns the
    // line, or else the home memory
    task check_memory_image(string what);
      int unsigned errors;
      int unsigned checked;
      tb_log::check(!env.home.core_holds_any(), $sformatf("%s: the home still records lines of the cache", what));
      errors = 0;
      checked = 0;
      foreach (env.coherence.bytes[addr]) begin
        line_addr_t line;
        bit [511:0] image;
        bit [7:0]   expected;
        bit [7:0]   actual;
        int         owner;
        line = addr[39:6];
        owner = env.home.lines.exists(line) ? env.home.lines[line].owner : -1;
        if (owner > 0 && env.peers[owner].data.exists(line)) image = env.peers[owner].data[line];
        else image = env.home.read_memory(line);
        expected = value_names::value(addr, env.coherence.bytes[addr].newest());
        actual = image[addr[5:0]*8+:8];
        checked++;
        if (actual != expected) begin
          errors++;
          if (errors <= 4)
            tb_log::info($sformatf("%s: memory image of %h holds %02h, newest write is %02h", what, addr,
                         actual, expected));
        end
      end
      tb_log::check(errors == 0, $sformatf("%s: %0d of %0d written bytes differ in the memory image", what,
                    errors, checked));
      tb_log::info($sformatf("%s: memory image checked over %0d bytes", what, checked));
    endtask

    // review_upgrade_way_reserved: an Upgrade whose line a snoop took keeps its way for the Fill
    task review_upgrade_way_reserved();
      bring_up();
      for (int round = 0; round < 4; round++) begin
        line_addr_t  target;
        line_addr_t  newcomers[4];
        int unsigned set;
        int unsigned tag;
        int unsigned count_before;
        int unsigned fills_before;
        set = 40 + round;
        tag = 27'h11000 + round * 27'h40;
        target = line_at(tag, set);
        tb_log::info($sformatf("round %0d: Upgrade of %h lost to a peer's ReadUnique", round, target));

        // Share the line with a peer and fill the rest of the set with dirty lines
        peer_take(1, target, REQ_READ_SHARED);
        void'(load(addr_at(target, 0), 8'hFF, "make S"));
        env.wait_quiet();
        for (int i = 1; i < 4; i++) begin
          void'(store(addr_at(line_at(tag + i, set), i), 8'hFF, "dirty way"));
          env.wait_quiet();
        end

        // Keep the Upgrade in the cache while the peer's ReadUnique goes first
        use_req_credits(tag + 27'h20, set);
        void'(store(addr_at(target, 2 + round % 4), 8'hFF, "store to S"));
        env.wait_cycles(20);
        count_before = responses(SNP_INVALID, SRSP_INVALID);
        env.peers[2].request(target, REQ_READ_UNIQUE, 1'b1, env.now);
        while (env.peers[2].waiting.exists(target) || env.home.busy_lines.exists(target)) @(negedge vif.clk);
        expect_response(count_before, SNP_INVALID, SRSP_INVALID, "SnpInvalid on S with an Upgrade pending");

        // Miss on four more lines of the set while the Upgrade still waits for its Fill
        for (int i = 0; i < 4; i++) begin
          newcomers[i] = line_at(tag + 4 + i, set);
          void'(store(addr_at(newcomers[i], i), 8'hFF, "store miss in the set"));
        end
        env.wait_cycles(30);
        env.home.request_delay[target] = 150 + round * 40;
        fills_before = env.home.upgrade_fills;
        cfg.hold_req_credits = 1'b0;
        env.wait_quiet();
        env.home.request_delay.delete(target);
        tb_log::check(env.home.upgrade_fills == fills_before + 1, "the Upgrade was not answered with a Fill");

        // Read every line of the set back
        void'(load(addr_at(target, 2 + round % 4), 8'hFF, "read back X"));
        for (int i = 0; i < 4; i++) void'(load(addr_at(newcomers[i], i), 8'hFF, "read back newcomer"));
        for (int i = 1; i < 4; i++) void'(load(addr_at(line_at(tag + i, set), i), 8'hFF, "read back way"));
        env.wait_quiet();
      end
      flush_and_wait("flush after the Upgrade rounds");
      check_memory_image("after the Upgrade rounds");
      env.final_readback();
    endtask

    // review_lr_ack_reuse: MSHR 0 is reused while the ACK of an LR fill is held
    task review_lr_ack_reuse();
      bring_up();
      cfg.fill_latency = 20;
      for (int round = 0; round < 6; round++) begin
        line_addr_t  target;
        line_addr_t  burst[10];
        core_access  reserve;
        int unsigned tag;
        int unsigned reuses_before;
        tag = 27'h12000 + round * 27'h20;
        target = line_at(tag, 10 + round);
        reuses_before = env.home.txn_reuses;
        tb_log::info($sformatf("round %0d: LR miss on %h, then a burst of misses", round, target));

        // Miss with an LR, then miss on ten lines as soon as the port opens
        reserve = atomic(OP_LR, addr_at(target, 1), 8'hFF, '0, AMO_SWAP, "lr miss");
        foreach (burst[i]) begin
          burst[i] = line_at(tag + 1 + i, 30 + i);
          void'(load(addr_at(burst[i], i % 8), 8'hFF, "burst miss"));
        end
        wait_done(reserve);

        // Ask for the line that reused MSHR 0 and for the LR line while ACKs are still in flight
        env.wait_cycles(round * 6);
        env.peers[1].request(burst[0], round % 2 == 0 ? REQ_READ_SHARED : REQ_READ_UNIQUE, round % 2 == 1, env.now);
        env.peers[2].request(target, REQ_READ_UNIQUE, 1'b1, env.now);
        env.wait_quiet();
        tb_log::check(env.home.txn_reuses > reuses_before, $sformatf(
                      "round %0d: no MSHR was reused while the LR ACK was held", round));
        tb_log::check(env.home.core_grants.size() == 0, "a grant to the cache was never acknowledged");
        void'(load(addr_at(target, 1), 8'hFF, "read back X"));
        void'(load(addr_at(burst[0], 0), 8'hFF, "read back Y"));
        env.wait_quiet();
      end
      tb_log::info($sformatf("%0d requests reused an MSHR ID with a grant open", env.home.txn_reuses));
      env.final_readback();
    endtask

    // review_snoop_victim_copy_end: a snoop for a dirty victim near the end of its copy
    task review_snoop_victim_copy_end();
      int unsigned latencies[2];
      int unsigned iteration;
      int unsigned evicted;
      int unsigned answered;
      latencies[0] = 1;
      latencies[1] = 6;
      iteration = 0;
      evicted = 0;
      answered = 0;
      cfg.srsp_credits = 16;
      bring_up();
      foreach (latencies[l]) begin
        for (int offset = 0; offset <= 18; offset++) begin
          line_addr_t  lines[4];
          line_addr_t  victim;
          line_addr_t  newcomer;
          int unsigned set;
          int unsigned tag;
          int unsigned writebacks_before;
          int unsigned data_before;
          set = iteration % 128;
          tag = 27'h13000 + iteration * 8;

          // Fill the set with dirty lines and leave the first one least recently used
          cfg.fill_latency = 40;
          foreach (lines[i]) begin
            lines[i] = line_at(tag + i, set);
            void'(store(addr_at(lines[i], i), 8'hFF, "dirty way"));
            env.wait_quiet();
          end
          for (int i = 1; i < 4; i++) void'(load(addr_at(lines[i], 0), 8'hFF, "touch"));
          env.wait_quiet();
          victim = lines[0];
          newcomer = line_at(tag + 4, set);
          writebacks_before = env.home.core_writebacks.exists(victim) ? env.home.core_writebacks[victim] : 0;
          data_before = env.monitor.data_snoops;

          // Miss into the set with a short fill, then let a peer ask for the victim
          cfg.fill_latency = latencies[l];
          void'(load(addr_at(newcomer, 0), 8'hFF, "evicting miss"));
          while (!(vif.req_valid && vif.req.msg == REQ_READ_SHARED && vif.req.addr[39:6] == newcomer))
            @(negedge vif.clk);
          env.wait_cycles(offset);
          env.peers[1 + iteration % 3].request(victim, iteration % 2 == 0 ? REQ_READ_SHARED : REQ_READ_UNIQUE,
                                               1'b0, env.now);
          env.wait_quiet();
          if (env.home.core_writebacks.exists(victim) && env.home.core_writebacks[victim] > writebacks_before)
            evicted++;
          if (env.monitor.data_snoops > data_before) answered++;
          void'(load(addr_at(newcomer, 0), 8'hFF, "read back Z"));
          void'(load(addr_at(victim, 0), 8'hFF, "read back X"));
          env.wait_quiet();
          iteration++;
        end
      end
      tb_log::info($sformatf("%0d iterations, %0d evicted the victim, %0d snoops returned data", iteration,
                   evicted, answered));
      tb_log::check(evicted * 2 >= iteration, "fewer than half of the iterations evicted the chosen victim");
      tb_log::check(answered * 2 >= iteration, "fewer than half of the snoops returned data");
      cfg.fill_latency = 40;
      env.final_readback();
    endtask

    // review_error_fill_ack: an error fill is acknowledged and the line stays usable
    task review_error_fill_ack();
      core_access access;
      int unsigned rounds;
      bring_up();
      rounds = cfg.amo_en ? 4 : 3;
      for (int round = 0; round < int'(rounds); round++) begin
        line_addr_t  line;
        core_access  dropped;
        int unsigned fills_before;
        int unsigned waited;
        line = line_at(27'h14000 + round, 20 + round);
        fills_before = env.home.error_fills;
        cfg.error_fill_percent = 100;
        dropped = null;
        case (round)
          0: begin
            tb_log::info("error fill of a load miss with merged loads");
            for (int i = 0; i < 3; i++) begin
              access = load(addr_at(line, i), 8'hFF, "load on error fill");
              access.expect_err = 1'b1;
            end
          end
          1: begin
            tb_log::info("error fill of an LR miss");
            access = atomic(OP_LR, addr_at(line, 0), 8'hFF, '0, AMO_SWAP, "lr on error fill");
            access.expect_err = 1'b1;
          end
          2: begin
            tb_log::info("error fill of a store miss with a merged load");
            dropped = store(addr_at(line, 3), 8'hFF, "store on error fill");
            access = load(addr_at(line, 5), 8'hFF, "load on error fill");
            access.expect_err = 1'b1;
          end
          default: begin
            tb_log::info("error fill of an AMO miss");
            env.coherence.add_shadow_line(line);
            access = atomic(OP_AMO, addr_at(line, 0), 8'hFF, 64'h3, AMO_ADD, "amo on error fill");
            access.expect_err = 1'b1;
          end
        endcase

        // Wait for the error fill and for the home to see its ACK
        waited = 0;
        while ((env.home.error_fills == fills_before || env.home.busy_lines.exists(line)) && waited < 400) begin
          @(negedge vif.clk);
          waited++;
        end
        tb_log::check(env.home.error_fills == fills_before + 1, "no error fill was sent");
        tb_log::check(!env.home.busy_lines.exists(line), "the home still waits for the ACK of the error fill");
        tb_log::check(!env.home.holder(env.home.get_line(line), AGENT_CORE), "home records a copy after an error fill");
        cfg.error_fill_percent = 0;
        env.wait_quiet();
        if (dropped != null)
          for (int i = 0; i < 8; i++)
            if (dropped.names[i] >= 0) env.coherence.core_write_dropped({line, 3'd3, 3'(i)}, dropped.names[i]);

        // Access the line again from the core and a peer at once
        access = load(addr_at(line, 1), 8'hFF, "load after error fill");
        env.peers[1 + round % 3].request(line, round % 2 == 0 ? REQ_READ_SHARED : REQ_READ_UNIQUE,
                                         round % 2 == 1, env.now);
        env.wait_quiet();
        tb_log::check(access.done && !access.rsp_err, "the load after the error fill did not complete");
        tb_log::check(!env.peers[1 + round % 3].waiting.exists(line), "the peer request after the error fill did not complete");
      end

      tb_log::info("FENCE and FLUSH after the error fills");
      access = atomic(OP_FENCE, '0, 8'hFF, '0, AMO_SWAP, "fence");
      wait_done(access);
      tb_log::check(!access.rsp_err, "FENCE answered with an error");
      expect_reg(REG_ERROR, 32'h1 << ERROR_FILL_ERROR, 32'h1 << ERROR_FILL_ERROR, "ERROR after the error fills");
      write_reg(REG_ERROR, '1);
      flush_and_wait("flush after the error fills");
      env.final_readback();
    endtask

    // review_req_credits_writeback: 9 REQ credits, parked reads and crossing writebacks
    task review_req_credits_writeback();
      cfg.req_credits = 9;
      cfg.evict_ack_latency = 24;
      cfg.stall_limit = 4000;
      bring_up();
      for (int round = 0; round < 3; round++) begin
        line_addr_t  peer_lines[8];
        int unsigned tag;
        tag = 27'h15000 + round * 27'h40;
        tb_log::info($sformatf("round %0d: eight parked misses on peer lines, victim buffer full", round));

        // Fill eight sets with dirty lines of the cache
        for (int k = 0; k < 8; k++)
          for (int way = 0; way < 4; way++) void'(store(addr_at(line_at(tag + way, 60 + k), way), 8'hFF, "dirty way"));
        env.wait_quiet();

        // Let the peers own a dirty line in each of those sets
        foreach (peer_lines[k]) begin
          peer_lines[k] = line_at(tag + 8 + k, 60 + k);
          peer_take(1 + k % 3, peer_lines[k], REQ_READ_UNIQUE);
        end

        // Miss on the peer lines while the home parks them, so every miss evicts a dirty line
        foreach (peer_lines[k]) env.home.parked[peer_lines[k]] = 1'b1;
        foreach (peer_lines[k]) void'(load(addr_at(peer_lines[k], k % 8), 8'hFF, "parked miss"));
        env.wait_cycles(30);

        // The peers read lines that the cache is writing back and write back the lines it fills
        for (int k = 0; k < 8; k++)
          for (int way = 0; way < 2; way++)
            env.peers[1 + (k + way) % 3].request(line_at(tag + way, 60 + k), way == 0 ? REQ_READ_SHARED :
                                                 REQ_READ_UNIQUE, way == 1, env.now);
        env.wait_cycles(20);
        foreach (peer_lines[k]) env.peers[1 + k % 3].evict(peer_lines[k]);
        env.wait_cycles(60);
        env.home.parked.delete();
        env.wait_quiet();
        tb_log::check(env.monitor.req_credits == int'(cfg.req_credits), $sformatf(
                      "the cache holds %0d REQ credits after the round, granted %0d", env.monitor.req_credits,
                      cfg.req_credits));
      end
      flush_and_wait("flush after the writeback rounds");
      check_memory_image("after the writeback rounds");
      env.final_readback();
    endtask

    // review_link_up_skew: the home link rises after or before the cache link
    task review_link_up_skew();
      bring_up();
      for (int round = 0; round < 4; round++) begin
        bit              early;
        int unsigned     delay;
        longint unsigned cache_up;
        longint unsigned home_up;
        int unsigned     waited;
        line_addr_t      line;
        int unsigned     count_before;
        early = round % 2 == 1;
        delay = round == 0 ? 12 : round == 1 ? 2 : round == 2 ? 40 : 6;

        // Reset both ends with the home link set to rise late or early
        env.stop_peers();
        env.wait_quiet();
        cfg.home_up_in_reset = early;
        cfg.link_up_delay = delay;
        tb_log::info($sformatf("round %0d: home link %s, delay %0d", round, early ? "rises during the cache reset" :
                     "rises after the cache link", delay));
        env.assert_reset(early ? delay + 8 : 3);
        env.coherence.forget_all();
        cache_up = 0;
        home_up = 0;
        waited = 0;
        while ((cache_up == 0 || home_up == 0) && waited < 400) begin
          @(negedge vif.clk);
          waited++;
          if (vif.l1d_link_up && cache_up == 0) cache_up = env.now;
          if (vif.home_link_up && home_up == 0) home_up = env.now;
        end
        tb_log::check(cache_up != 0 && home_up != 0, "a link-up level never rose");
        if (early) tb_log::check(home_up < cache_up, $sformatf("home link rose at %0d, cache link at %0d, expected the home first",
                                 home_up, cache_up));
        else tb_log::check(home_up > cache_up + 4, $sformatf("home link rose at %0d, cache link at %0d, expected the home later",
                           home_up, cache_up));
        bring_up();
        env.wait_quiet();
        tb_log::check(env.home.snp_credits.available == SNP_CREDITS, $sformatf(
                      "home holds %0d SNP credits after attach", env.home.snp_credits.available));
        tb_log::check(env.home.dat_credits.available == DAT_CREDITS, $sformatf(
                      "home holds %0d DAT credits after attach", env.home.dat_credits.available));
        tb_log::check(env.monitor.req_credits == int'(cfg.req_credits) && env.monitor.srsp_credits == int'(cfg.srsp_credits)
                      && env.monitor.ack_credits == int'(cfg.ack_credits), "the cache does not hold every credit the home granted");

        // Snoop the cache, then move data on DAT
        line = line_at(27'h16000 + round * 27'h10, 70 + round);
        count_before = responses(SNP_INVALID, SRSP_INVALID);
        probe(line, SNP_INVALID);
        expect_response(count_before, SNP_INVALID, SRSP_INVALID, "snoop after attach");
        for (int i = 0; i < 8; i++) void'(store(addr_at(line_at(27'h16000 + round * 27'h10 + 1 + i, 71 + round), i), 8'hFF, "store miss"));
        for (int i = 0; i < 8; i++) void'(load(addr_at(line_at(27'h16000 + round * 27'h10 + 1 + i, 71 + round), i), 8'hFF, "load"));
        env.wait_quiet();
        count_before = responses(SNP_INVALID, SRSP_INVALID_DATA);
        peer_take(1, line_at(27'h16000 + round * 27'h10 + 8, 71 + round), REQ_READ_UNIQUE);
        expect_response(count_before, SNP_INVALID, SRSP_INVALID_DATA, "data snoop after attach");
      end
      cfg.home_up_in_reset = 1'b0;
      cfg.link_up_delay = 3;
      env.final_readback();
    endtask

    // review_flush_with_misses: FLUSH and POWER_DOWN with misses, a load on a victim and snoops
    task review_flush_with_misses();
      bring_up();
      cfg.evict_ack_latency = 24;
      cfg.peer_percent = 10;
      cfg.probe_percent = 3;
      for (int i = 0; i < 32; i++) env.home.probe_lines.push_back(line_at(27'h17F00 + i, i * 4));
      for (int round = 0; round < 4; round++) begin
        bit          power;
        line_addr_t  lines[4];
        int unsigned tag;
        int unsigned waited;
        power = round % 2 == 0;
        tag = 27'h17000 + round * 27'h100;

        // Fill one set with dirty lines, the first least recently used
        foreach (lines[i]) begin
          lines[i] = line_at(tag + 27'hC0 + i, 100 + round);
          void'(store(addr_at(lines[i], i), 8'hFF, "dirty way"));
          env.wait_quiet();
        end
        for (int i = 1; i < 4; i++) void'(load(addr_at(lines[i], 0), 8'hFF, "touch"));
        env.wait_quiet();

        // Run traffic with peers, then evict the dirty line and load it back at once
        make_pools(16, 24, 0, tag);
        env.core.stream_remaining = 100000;
        env.wait_cycles(rng.range(300, 700));
        env.core.stream_remaining = 0;
        void'(load(addr_at(line_at(tag + 27'hC4, 100 + round), 0), 8'hFF, "evicting miss"));
        foreach (lines[i]) void'(load(addr_at(lines[i], i), 8'hFF, "load on a victim"));

        // Hold the core back once these loads are accepted, so nothing enters after the walk
        waited = 0;
        while ((env.core.to_issue.size() != 0 || env.core.presented != null) && waited < 200) begin
          @(negedge vif.clk);
          waited++;
        end
        env.core.paused = 1'b1;
        tb_log::info($sformatf("%s %0d with misses in flight and a load on a victim entry", power ? "POWER_DOWN" :
                     "FLUSH", round));
        write_reg(REG_CMD, power ? CMD_POWER_DOWN : CMD_FLUSH);
        wait_status(power ? STATUS_DETACHED : STATUS_ATTACHED, 20000, power ? "power-down" : "flush");
        tb_log::check(env.core.inflight.size() == 0, "an accepted access was still open after the walk");
        if (power) begin
          tb_log::check(vif.pwr_down_ready, "power-down-ready low after DetachAck");
          tb_log::check(!env.home.core_attached, "home did not see Detach");
        end
        env.stop_peers();
        env.home.probe_lines.delete();
        env.wait_fabric_quiet();
        check_memory_image(power ? "after POWER_DOWN" : "after FLUSH");
        if (power) begin
          write_reg(REG_CMD, CMD_ATTACH);
          wait_status(STATUS_ATTACHED, 1000, "attach");
        end
        for (int i = 0; i < 32; i++) env.home.probe_lines.push_back(line_at(27'h17F00 + i, i * 4));
        env.core.paused = 1'b0;
        env.wait_quiet();
        env.spot_check(24);
      end
      cfg.probe_percent = 0;
      env.final_readback();
    endtask

    // review_reset_first_cycle: reset in mid-traffic and an access in the first cycle after it
    task review_reset_first_cycle();
      bring_up();
      cfg.peer_percent = 10;
      cfg.evict_ack_latency = 20;
      cfg.probe_after_evict_percent = 30;
      for (int round = 0; round < 5; round++) begin
        core_access      first;
        int unsigned     waited;
        bit              busy;
        int unsigned     stores_before;
        longint unsigned released;
        int unsigned     window;
        make_pools(12, 12, 0, 27'h18000 + round * 27'h100);
        env.core.stream_remaining = 100000;
        env.wait_cycles(rng.range(200, 600));

        // Reset in a cycle with a fill, a writeback, a snoop and a store in flight
        waited = 0;
        busy = 1'b0;
        stores_before = env.core.accepted[OP_STORE];
        while (waited < 3000) begin
          bit fill;
          bit writeback;
          @(negedge vif.clk);
          waited++;
          fill = 1'b0;
          foreach (env.home.dat_queue[i]) if (env.home.dat_queue[i].flit.msg == DAT_FILL) fill = 1'b1;
          writeback = env.monitor.in_writeback;
          for (int id = 8; id < 12; id++) if (env.home.txn_open[id]) writeback = 1'b1;
          if (waited % 16 == 0) stores_before = env.core.accepted[OP_STORE];
          busy = fill && writeback && (env.home.snp_out.size() != 0 || env.home.snp_queue.size() != 0) &&
                 env.core.accepted[OP_STORE] != stores_before;
          if (busy) break;
        end
        tb_log::check(busy, "no cycle had a fill, a writeback, a snoop and a store in flight");
        tb_log::info($sformatf("reset %0d in mid-traffic", round));
        env.stop_peers();
        env.assert_reset(3 + round);
        env.coherence.forget_all();
        env.core.shared_lines.delete();
        env.core.private_lines.delete();
        env.core.atomic_lines.delete();

        // Present an access in the first cycle after reset
        case (round)
          0: first = load(addr_at(line_at(27'h18800 + round, 3), 0), 8'hFF, "first load after reset");
          1: first = store(addr_at(line_at(27'h18800 + round, 3), 1), 8'hFF, "first store after reset");
          2: first = atomic(OP_LR, addr_at(line_at(27'h18800 + round, 3), 2), 8'hFF, '0, AMO_SWAP, "first LR after reset");
          3: first = atomic(OP_FENCE, '0, 8'hFF, '0, AMO_SWAP, "first FENCE after reset");
          default: first = load(addr_at(line_at(27'h18800 + round, 3), 4), 8'h0F, "first load after reset");
        endcase
        void'(store(addr_at(line_at(27'h18800 + round, 3), 5), 8'hFF, "store after reset"));
        wait (vif.rst_n);
        released = env.now;
        @(negedge vif.clk);
        tb_log::check(vif.core_req_valid, "no access presented in the first cycle after reset");

        // Nothing may be accepted or sent until the cache link is up
        window = 0;
        while (!vif.l1d_link_up && window < 20) begin
          tb_log::check(!vif.core_req_ready && !vif.req_valid && !vif.srsp_valid && !vif.ack_valid &&
                        !vif.core_rsp_valid && !vif.snp_credit && !vif.dat_credit,
                        "cache port active while the block is still in reset");
          @(negedge vif.clk);
          window++;
        end
        tb_log::check(vif.l1d_link_up, "cache link-up never rose after reset");
        tb_log::info($sformatf("reset %0d released at %0d, cache link up %0d cycles later", round, released, window + 1));
        bring_up();
        wait_done(first);
        tb_log::check(first.accept_cycle > released, "the first access was accepted before reset ended");
        env.wait_quiet();
      end
      tb_log::info("traffic after the last reset");
      make_pools(12, 12, 2, 27'h18400);
      run_stream(1500);
      env.stop_peers();
      env.wait_quiet();
      env.final_readback();
    endtask

    // Value of a dword in the reference model, once the traffic on it has drained
    function bit [63:0] model_dword(paddr_t addr);
      bit [63:0] value;
      for (int i = 0; i < 8; i++) begin
        bit [39:0] byte_addr;
        byte_addr = {addr[39:3], 3'(i)};
        if (env.coherence.bytes.exists(byte_addr))
          value[i*8+:8] = value_names::value(byte_addr, env.coherence.bytes[byte_addr].newest());
        else value[i*8+:8] = env.coherence.initial_value(byte_addr);
      end
      return value;
    endfunction

    function bit [7:0] partial_strobes();
      bit [7:0] choices[6];
      choices = '{8'h0F, 8'hF0, 8'h3C, 8'h01, 8'h80, 8'h66};
      return choices[rng.below(6)];
    endfunction

    // review_partial_overlap_snoop: two partial-overlap loads back to back, with a peer's snoop to
    // the line arriving between them
    task review_partial_overlap_snoop();
      int unsigned rounds;
      int unsigned waited;
      int unsigned between;
      int unsigned both_waiting;
      int unsigned exact;
      bring_up();
      rounds = 144;
      waited = 0;
      between = 0;
      both_waiting = 0;
      exact = 0;
      for (int round = 0; round < int'(rounds); round++) begin
        moesi_e          state;
        int unsigned     kind;
        bit              other_dword;
        int unsigned     offset;
        line_addr_t      line;
        int unsigned     dword;
        int unsigned     dword_b;
        int              agent;
        bit [63:0]       start_value[2];
        bit [7:0]        strb_b;
        core_access      first;
        core_access      second;
        core_access      load_a;
        core_access      load_b;
        longint unsigned snoop_cycle;
        int unsigned     polls;
        string           snoop_name;
        string           what;
        state = round % 4 == 0 ? ST_M : round % 4 == 1 ? ST_E : round % 4 == 2 ? ST_S : ST_O;
        kind = (round / 4) % 3;
        other_dword = (round / 12) % 2 == 1;
        offset = round / 24;
        line = line_at(27'h19000 + round, (round * 5 + 3) % 128);
        dword = rng.below(8);
        dword_b = other_dword ? (dword + 1) % 8 : dword;
        agent = 2 + round % 2;
        case (kind)
          0: snoop_name = "SnpShared";
          1: snoop_name = "SnpInvalid";
          default: snoop_name = "SnpInvalid with a peer store";
        endcase
        what = $sformatf("round %0d (%s, %s, snoop %0d cycles after load A", round, state.name(), snoop_name,
                         offset);
        if (other_dword) what = {what, ", second load on the next dword)"};
        else what = {what, ", both loads on one dword)"};
        tb_log::info(what);

        // Bring the line into the cache in the chosen state
        case (state)
          ST_M: void'(store(addr_at(line, (dword + 4) % 8), 8'hFF, "make M"));
          ST_E: void'(load(addr_at(line, (dword + 4) % 8), 8'hFF, "make E"));
          ST_S: begin
            peer_take(1, line, REQ_READ_SHARED);
            void'(load(addr_at(line, (dword + 4) % 8), 8'hFF, "make S"));
          end
          default: begin
            void'(store(addr_at(line, (dword + 4) % 8), 8'hFF, "make M"));
            env.wait_quiet();
            peer_take(1, line, REQ_READ_SHARED);
          end
        endcase
        env.wait_quiet();
        start_value[0] = model_dword(addr_at(line, dword));
        start_value[1] = model_dword(addr_at(line, dword_b));

        // Store part of each dword, then the two loads, a younger store and a read back
        first = store(addr_at(line, dword), partial_strobes(), "partial store");
        second = null;
        if (other_dword) second = store(addr_at(line, dword_b), partial_strobes(), "partial store");
        load_a = load(addr_at(line, dword), 8'hFF, "partial load A");
        strb_b = other_dword ? 8'hFF : ~first.strb | (first.strb & -first.strb);
        load_b = load(addr_at(line, dword_b), strb_b, "partial load B");
        void'(store(addr_at(line, dword), 8'hFF, "younger store"));
        void'(store(addr_at(line, dword_b), 8'hFF, "younger store"));
        void'(load(addr_at(line, dword), 8'hFF, "load after"));
        void'(load(addr_at(line, dword_b), 8'hFF, "load after"));

        // Let a peer ask for the line a few cycles after load A is accepted
        polls = 0;
        while (!load_a.accepted && polls < 200) begin
          @(negedge vif.clk);
          polls++;
        end
        tb_log::check(load_a.accepted, $sformatf("%s: load A was never accepted", what));
        env.wait_cycles(offset);
        env.peers[agent].request(line, kind == 0 ? REQ_READ_SHARED : REQ_READ_UNIQUE, kind == 2, env.now);

        // Note the cycle in which the snoop reaches the cache
        snoop_cycle = 0;
        polls = 0;
        while (snoop_cycle == 0 && polls < 200) begin
          @(posedge vif.clk);
          if (vif.snp_valid && vif.snp.line == line) snoop_cycle = env.now;
          polls++;
        end
        tb_log::check(snoop_cycle != 0, $sformatf("%s: no snoop reached the cache", what));
        env.wait_quiet();

        // Compare with the reference model where no peer wrote the line
        tb_log::check(load_a.done && load_b.done, $sformatf("%s: a load never answered", what));
        if (kind != 2) begin
          bit [63:0] expected_a;
          bit [63:0] expected_b;
          bit [63:0] mask_b;
          expected_a = merge_lanes(start_value[0], first.data, first.strb);
          expected_b = other_dword ? merge_lanes(start_value[1], second.data, second.strb) : expected_a;
          mask_b = strobe_mask(strb_b);
          tb_log::check(load_a.rsp_data == expected_a, $sformatf("%s: load A gave %h, expected %h", what,
                        load_a.rsp_data, expected_a));
          tb_log::check((load_b.rsp_data & mask_b) == (expected_b & mask_b), $sformatf(
                        "%s: load B gave %h, expected %h (strobes %02h)", what, load_b.rsp_data & mask_b,
                        expected_b & mask_b, strb_b));
          exact++;
        end

        // Count the rounds that hit the window
        if (load_a.rsp_cycle > load_a.accept_cycle + 3) waited++;
        if (snoop_cycle > load_a.accept_cycle && snoop_cycle < load_b.rsp_cycle) between++;
        if (snoop_cycle > load_b.accept_cycle && snoop_cycle < load_a.rsp_cycle) both_waiting++;
        tb_log::info($sformatf("load A accepted %0d, answered %0d; load B accepted %0d, answered %0d; snoop %0d",
                     load_a.accept_cycle, load_a.rsp_cycle, load_b.accept_cycle, load_b.rsp_cycle,
                     snoop_cycle));
      end
      tb_log::info($sformatf("%0d rounds: load A waited in %0d, the snoop came between the loads in %0d and while both waited in %0d, %0d checked exactly",
                   rounds, waited, between, both_waiting, exact));
      tb_log::check(waited * 2 >= rounds, "load A waited in fewer than half of the rounds");
      tb_log::check(between * 4 >= rounds, "the snoop came between the two loads in fewer than a quarter of the rounds");
      tb_log::check(both_waiting != 0, "the snoop never came while both loads waited");
      env.final_readback();
    endtask
