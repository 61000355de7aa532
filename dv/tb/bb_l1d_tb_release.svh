// Release stress tests

    // Make pools over a few sets, so that shared, private and atomic lines are all evicted
    function void release_pools(int unsigned first_set, int unsigned sets, int unsigned shared_per_set,
                                int unsigned private_per_set, int unsigned atomic_per_set,
                                int unsigned tag_base);
      line_addr_t pool[$];
      env.core.shared_lines.delete();
      env.core.private_lines.delete();
      env.core.atomic_lines.delete();
      for (int s = 0; s < int'(sets); s++) begin
        int unsigned set;
        set = (first_set + s) % 128;
        for (int i = 0; i < int'(shared_per_set); i++)
          env.core.shared_lines.push_back(line_at(tag_base + s * 16 + i, set));
        for (int i = 0; i < int'(private_per_set); i++)
          env.core.private_lines.push_back(line_at(tag_base + s * 16 + 6 + i, set));
        for (int i = 0; i < int'(atomic_per_set); i++) begin
          line_addr_t line;
          line = line_at(tag_base + s * 16 + 12 + i, set);
          env.core.atomic_lines.push_back(line);
          env.coherence.add_shadow_line(line);
        end
      end
      pool = env.core.shared_lines;
      foreach (env.core.atomic_lines[i]) pool.push_back(env.core.atomic_lines[i]);
      env.set_peers(cfg.peer_percent, pool);
    endfunction

    // Let a peer ask for a line with the request its own state allows, or do nothing
    function bit release_peer_request(int agent, line_addr_t line, bit exclusive);
      moesi_e state;
      if (env.peers[agent].waiting.exists(line)) return 1'b0;
      state = env.peers[agent].line_state(line);
      case (state)
        ST_I: env.peers[agent].request(line, exclusive ? REQ_READ_UNIQUE : REQ_READ_SHARED, exclusive, env.now);
        ST_S, ST_O: begin
          if (!exclusive) return 1'b0;
          env.peers[agent].request(line, REQ_UPGRADE, 1'b1, env.now);
        end
        default: return 1'b0;
      endcase
      return 1'b1;
    endfunction

    // Stop the stream and the peers, and let everything in flight finish
    task release_settle();
      env.core.stream_remaining = 0;
      env.core.paused = 1'b0;
      env.stop_peers();
      env.wait_quiet();
    endtask

    // Check that every older access that answers was answered before the FENCE
    function void release_check_fence(core_access barrier, core_access older[$]);
      int unsigned late;
      late = 0;
      foreach (older[i])
        if (older[i].has_response() && (!older[i].done || older[i].rsp_cycle >= barrier.rsp_cycle)) late++;
      tb_log::check(late == 0, $sformatf("%s answered at %0d before %0d older accesses", barrier.describe(),
                    barrier.rsp_cycle, late));
    endfunction

    // Read a line into a peer and compare every byte the core wrote with its newest write
    task release_check_visible(line_addr_t line, int agent, string what);
      int unsigned stale;
      if (env.peers[agent].line_state(line) != ST_I) return;
      peer_take(agent, line, REQ_READ_SHARED);
      stale = 0;
      for (int i = 0; i < 64; i++) begin
        bit [39:0] addr;
        bit [7:0]  expected;
        addr = {line, 6'(i)};
        if (!env.coherence.bytes.exists(addr)) continue;
        expected = value_names::value(addr, env.coherence.bytes[addr].newest());
        if (env.peers[agent].data[line][i*8+:8] != expected) stale++;
      end
      tb_log::check(stale == 0, $sformatf("%s: %0d bytes of %h are older than the core's last write", what,
                    stale, line));
    endtask

    // release_flush_storm: FLUSH or POWER_DOWN while misses and evictions wait behind held REQ
    // credits, the victim buffer is full and peers snoop its lines
    task release_flush_storm();
      bring_up();
      cfg.evict_ack_latency = 24;
      cfg.shuffle_beats = 1'b1;
      cfg.interleave_percent = 30;
      cfg.grant_modified_percent = 40;
      cfg.peer_percent = 20;
      cfg.peer_evict_percent = 20;
      cfg.probe_after_evict_percent = 100;
      cfg.mix_load = 40;
      cfg.mix_store = 45;
      for (int round = 0; round < 6; round++) begin
        bit          power;
        bit          keep_issuing;
        bit          presented;
        int unsigned held;
        power = rng.chance(40);
        keep_issuing = !power && rng.chance(50);
        cfg.fill_latency = rng.range(40, 160);
        release_pools(rng.below(128), 3, 4, 4, 1, 32'h20000 + round * 32'h100);

        // Run traffic, then hold the REQ credits so that misses and evictions pile up
        env.core.stream_remaining = 100000;
        env.wait_cycles(rng.range(200, 600));
        cfg.hold_req_credits = 1'b1;
        held = rng.range(30, 150);
        env.wait_cycles(held);
        if (!keep_issuing) begin
          env.core.stream_remaining = 0;
          env.core.paused = 1'b1;
        end

        // Write the command, and release the credits some time after it
        tb_log::info($sformatf("round %0d: %s after %0d cycles of held REQ credits, core %s", round,
                     either(power, "POWER_DOWN", "FLUSH"), held, either(keep_issuing, "issuing", "paused")));
        write_reg(REG_CMD, power ? CMD_POWER_DOWN : CMD_FLUSH);
        presented = env.core.presented != null;
        env.wait_cycles(rng.range(0, 300));
        cfg.hold_req_credits = 1'b0;
        wait_status(power ? STATUS_DETACHED : STATUS_ATTACHED, 20000, either(power, "power-down", "flush"));

        // Check what the home holds once the walk is over
        if (power) begin
          tb_log::check(vif.pwr_down_ready, "power-down-ready low after DetachAck");
          tb_log::check(!env.home.core_attached, "home did not see Detach");
        end
        if (!keep_issuing) begin
          env.stop_peers();
          env.wait_fabric_quiet();
          if (power || !presented) check_memory_image(either(power, "after POWER_DOWN", "after FLUSH"));
        end
        if (power) begin
          write_reg(REG_CMD, CMD_ATTACH);
          wait_status(STATUS_ATTACHED, 1000, "attach");
        end
        release_settle();
        env.spot_check(16);
      end
      cfg.probe_after_evict_percent = 0;
      env.final_readback();
    endtask

    // release_flush_starve: FLUSH or POWER_DOWN while the home holds back the ACK or SRSP credits,
    // so that ACKs of finished misses and snoop answers are still waiting when the walk starts
    task release_flush_starve();
      bring_up();
      cfg.evict_ack_latency = 24;
      cfg.shuffle_beats = 1'b1;
      cfg.interleave_percent = 30;
      cfg.peer_percent = 20;
      cfg.peer_evict_percent = 20;
      cfg.probe_after_evict_percent = 50;
      for (int round = 0; round < 6; round++) begin
        bit          power;
        bit          srsp;
        int unsigned held;
        power = rng.chance(50);
        srsp = rng.chance(50);
        cfg.fill_latency = rng.range(30, 100);
        release_pools(rng.below(128), 3, 4, 4, 1, 32'h38000 + round * 32'h100);

        // Run traffic, then hold one channel's credits
        env.core.stream_remaining = 100000;
        env.wait_cycles(rng.range(200, 600));
        if (srsp) cfg.hold_srsp_credits = 1'b1;
        else cfg.hold_ack_credits = 1'b1;
        held = rng.range(20, 200);
        env.wait_cycles(held);
        env.core.stream_remaining = 0;
        env.core.paused = 1'b1;

        // Write the command, and release the credits some time after it
        tb_log::info($sformatf("round %0d: %s after %0d cycles of held %s credits", round,
                     either(power, "POWER_DOWN", "FLUSH"), held, either(srsp, "SRSP", "ACK")));
        write_reg(REG_CMD, power ? CMD_POWER_DOWN : CMD_FLUSH);
        env.wait_cycles(rng.range(0, 300));
        cfg.hold_srsp_credits = 1'b0;
        cfg.hold_ack_credits = 1'b0;
        wait_status(power ? STATUS_DETACHED : STATUS_ATTACHED, 20000, either(power, "power-down", "flush"));

        // Check what the home holds once the walk is over
        if (power) begin
          tb_log::check(vif.pwr_down_ready, "power-down-ready low after DetachAck");
          tb_log::check(!env.home.core_attached, "home did not see Detach");
        end
        env.stop_peers();
        env.wait_fabric_quiet();
        if (power) check_memory_image("after POWER_DOWN");
        if (power) begin
          write_reg(REG_CMD, CMD_ATTACH);
          wait_status(STATUS_ATTACHED, 1000, "attach");
        end
        release_settle();
        env.spot_check(16);
      end
      cfg.probe_after_evict_percent = 0;
      env.final_readback();
    endtask

    // release_snoop_held_srsp: a snoop that waits for SRSP credits while its line is evicted and
    // its way refilled by dirty lines. The snoop must answer for its own line and leave the new
    // lines alone.
    task release_snoop_held_srsp();
      bring_up();
      for (int round = 0; round < 4; round++) begin
        line_addr_t  target;
        line_addr_t  drain;
        int unsigned set;
        int unsigned tag;
        snp_msg_e    msg;
        bit          dirty;
        set = 20 + round * 7;
        tag = 32'h3C000 + round * 32'h40;
        target = line_at(tag, set);
        drain = line_at(tag + 32'h20, (set + 3) % 128);
        msg = round % 2 == 0 ? SNP_INVALID : SNP_SHARED;
        dirty = round >= 2;
        tb_log::info($sformatf("round %0d: %s of a %s line held back by SRSP credits", round, msg.name(),
                     either(dirty, "dirty", "clean")));

        // Make the target E or M and another line M
        if (dirty) void'(store(addr_at(target, 1), 8'hFF, "make M"));
        else void'(load(addr_at(target, 1), 8'hFF, "make E"));
        void'(store(addr_at(drain, 0), 8'hFF, "make M"));
        env.wait_quiet();

        // Use up the SRSP credits with a data answer, then snoop the target
        cfg.hold_srsp_credits = 1'b1;
        peer_take(1, drain, REQ_READ_SHARED);
        void'(release_peer_request(2, target, msg == SNP_INVALID));
        env.wait_cycles(10);

        // Evict the target and refill its set with dirty lines while the snoop waits
        for (int k = 0; k < 5; k++) void'(store(addr_at(line_at(tag + 1 + k, set), k), 8'hFF, "refill"));
        env.wait_cycles(400);
        cfg.hold_srsp_credits = 1'b0;
        env.wait_quiet();
        for (int k = 0; k < 5; k++) void'(load(addr_at(line_at(tag + 1 + k, set), k), 8'hFF, "read back"));
        void'(load(addr_at(target, 1), 8'hFF, "read back"));
        env.wait_quiet();
      end
      env.final_readback();
    endtask

    // release_snoop_lifecycle: snoops of lines waiting in an MSHR, being installed, upgraded after
    // a Shared fill with merged stores, and waiting in the victim buffer
    task release_snoop_lifecycle();
      cfg.srsp_credits = 12;
      bring_up();
      cfg.evict_ack_latency = 24;
      cfg.shuffle_beats = 1'b1;
      cfg.interleave_percent = 40;
      cfg.peer_percent = 25;
      cfg.peer_evict_percent = 20;
      cfg.peer_max_lines = 4;
      cfg.probe_after_evict_percent = 100;
      cfg.core_gap_percent = 10;
      for (int round = 0; round < 4; round++) begin
        int unsigned bursts;
        cfg.grant_exclusive = round % 2 == 1;
        cfg.fill_latency = rng.range(30, 120);
        release_pools(rng.below(128), 3, 4, 2, 1, 32'h34000 + round * 32'h100);

        // Snoop the cache on every request for a shared line, as an inexact directory would, so
        // that lines in an MSHR or in the victim buffer are snooped as well
        foreach (env.core.shared_lines[i]) begin
          env.home.snoop_core_lines[env.core.shared_lines[i]] = 1'b1;
          if (rng.chance(30)) env.home.request_delay[env.core.shared_lines[i]] = rng.range(20, 200);
        end
        tb_log::info($sformatf("round %0d: %s fills, fill latency %0d", round,
                     either(cfg.grant_exclusive, "exclusive", "shared"), cfg.fill_latency));

        // Run the stream with a load miss and merged stores now and then
        env.core.stream_remaining = 400;
        for (bursts = 0; bursts < 80; bursts++) begin
          line_addr_t line;
          int unsigned first;
          int unsigned second;
          env.wait_cycles(rng.range(20, 80));
          line = env.core.shared_lines[rng.below(env.core.shared_lines.size())];
          first = rng.below(8);
          second = rng.below(8);
          void'(load(addr_at(line, first), 8'hFF, "burst load"));
          void'(store(addr_at(line, second), env.core.random_strobes(), "burst store"));
          void'(store(addr_at(line, first), env.core.random_strobes(), "burst store"));
          void'(load(addr_at(line, second), 8'hFF, "burst load"));
        end
        release_settle();
        env.home.snoop_core_lines.delete();
        env.home.request_delay.delete();
        tb_log::info($sformatf("round %0d: %0d bursts, %0d Upgrades answered with a Fill so far", round, bursts,
                     env.home.upgrade_fills));
        env.spot_check(16);
      end
      cfg.grant_exclusive = 1'b1;
      cfg.probe_after_evict_percent = 0;
      env.final_readback();
    endtask

    // release_atomic_evict: AMOs and LR/SC on lines that share their sets with dirty traffic, so
    // that the atomics meet evictions and snoops of their lines
    task release_atomic_evict();
      bring_up();
      cfg.evict_ack_latency = 24;
      cfg.shuffle_beats = 1'b1;
      cfg.interleave_percent = 30;
      cfg.peer_percent = 15;
      cfg.probe_after_evict_percent = 50;
      cfg.mix_load = 35;
      cfg.mix_store = 35;
      cfg.mix_amo = 15;
      cfg.mix_lrsc = 12;
      cfg.mix_fence = 3;
      cfg.mix_atomic_line = 35;
      cfg.mix_private = 60;
      for (int round = 0; round < 3; round++) begin
        cfg.fill_latency = rng.range(30, 100);
        cfg.grant_modified_percent = rng.range(20, 80);
        release_pools(rng.below(128), 2, 2, 4, 2, 32'h28000 + round * 32'h100);
        tb_log::info($sformatf("round %0d: atomics on lines of two crowded sets", round));
        credit_holds = 1'b1;
        fork
          hold_credits_now_and_then();
        join_none
        run_stream(600);
        credit_holds = 1'b0;
        cfg.hold_req_credits = 1'b0;
        release_settle();
      end
      tb_log::info($sformatf("%0d SCs succeeded, %0d failed", env.core.sc_success, env.core.sc_failure));
      cfg.probe_after_evict_percent = 0;
      env.final_readback();
    endtask

    // Hold the credits of one channel for long stretches
    task starve_channel(int unsigned channel);
      while (credit_holds) begin
        int unsigned cycles;
        env.wait_cycles(rng.range(100, 400));
        if (!credit_holds) break;
        cycles = rng.range(300, 1500);
        tb_log::info($sformatf("holding the %s credits for %0d cycles", channel_names[channel], cycles));
        case (channel)
          0: cfg.hold_req_credits = 1'b1;
          1: cfg.hold_srsp_credits = 1'b1;
          default: cfg.hold_ack_credits = 1'b1;
        endcase
        for (int i = 0; i < int'(cycles) && credit_holds; i++) @(negedge vif.clk);
        cfg.hold_req_credits = 1'b0;
        cfg.hold_srsp_credits = 1'b0;
        cfg.hold_ack_credits = 1'b0;
      end
    endtask

    string channel_names[3] = '{"REQ", "SRSP", "ACK"};

    // release_starve_req, _srsp and _ack: the home holds back the credits of one channel for long
    // stretches while the core keeps issuing and peers snoop
    task release_credit_starve(int unsigned channel);
      cfg.req_credits = rng.range(9, 12);
      cfg.srsp_credits = rng.range(8, 10);
      cfg.ack_credits = rng.range(1, 2);
      bring_up();
      tb_log::info($sformatf("%0d REQ, %0d SRSP and %0d ACK credits", cfg.req_credits, cfg.srsp_credits,
                   cfg.ack_credits));
      cfg.evict_ack_latency = 24;
      cfg.shuffle_beats = 1'b1;
      cfg.interleave_percent = 30;
      cfg.peer_percent = 15;
      cfg.probe_after_evict_percent = 50;
      release_pools(rng.below(128), 4, 4, 4, 1, 32'h24000);
      credit_holds = 1'b1;
      fork
        starve_channel(channel);
      join_none
      run_stream(2000);
      credit_holds = 1'b0;
      cfg.hold_req_credits = 1'b0;
      cfg.hold_srsp_credits = 1'b0;
      cfg.hold_ack_credits = 1'b0;
      release_settle();
      cfg.probe_after_evict_percent = 0;
      env.final_readback();
    endtask

    // release_mshr_fence: eight MSHRs with four merged accesses each, stores to their lines in the
    // store buffer, FENCEs among them and peers' snoops of some of the lines
    task release_mshr_fence();
      bit [31:0] full_cycles;
      bring_up();
      cfg.shuffle_beats = 1'b1;
      cfg.interleave_percent = 50;
      for (int round = 0; round < 8; round++) begin
        line_addr_t  lines[8];
        core_access  program_order[$];
        core_access  barriers[$];
        core_access  older[$][$];
        int unsigned snooped[$];
        int unsigned offsets[$];
        int unsigned tag;
        tag = 32'h2C000 + round * 32'h20;
        cfg.grant_exclusive = rng.chance(50);
        cfg.fill_latency = rng.range(60, 200);
        foreach (lines[i]) lines[i] = line_at(tag + i, (round * 8 + i * 13) % 128);

        // Give some lines to a peer first, so that misses to them are snooped or shared
        foreach (lines[i]) if (rng.chance(30)) peer_take(1 + i % 3, lines[i], rng.chance(50) ? REQ_READ_SHARED : REQ_READ_UNIQUE);
        tb_log::info($sformatf("round %0d: 8 misses with merges, fill latency %0d, %s fills", round,
                     cfg.fill_latency, either(cfg.grant_exclusive, "exclusive", "shared")));

        // Send primary misses, each with three merged accesses
        foreach (lines[i]) begin
          for (int k = 0; k < 4; k++) begin
            paddr_t addr;
            addr = addr_at(lines[i], rng.below(8));
            if (rng.chance(50)) program_order.push_back(load(addr, env.core.random_strobes(), "merge"));
            else program_order.push_back(store(addr, env.core.random_strobes(), "merge"));
          end
        end

        // Send stores to the same lines, a FENCE, loads, and a second FENCE
        for (int k = 0; k < 10; k++)
          program_order.push_back(store(addr_at(lines[rng.below(8)], rng.below(8)), env.core.random_strobes(), "buffered"));
        barriers.push_back(atomic(OP_FENCE, '0, 8'hFF, '0, AMO_SWAP, "fence"));
        older.push_back(program_order);
        for (int k = 0; k < 8; k++) begin
          paddr_t addr;
          addr = addr_at(lines[rng.below(8)], rng.below(8));
          if (rng.chance(60)) program_order.push_back(load(addr, 8'hFF, "after fence"));
          else program_order.push_back(store(addr, env.core.random_strobes(), "after fence"));
        end
        barriers.push_back(atomic(OP_FENCE, '0, 8'hFF, '0, AMO_SWAP, "last fence"));
        older.push_back(program_order);

        // Let peers ask for a few lines while the misses wait, snooping the cache even where it holds nothing
        foreach (lines[i]) begin
          if (rng.chance(35)) begin
            snooped.push_back(i);
            offsets.push_back(rng.range(0, 80));
            env.home.snoop_core_lines[lines[i]] = 1'b1;
          end
        end
        for (int cycle = 0; cycle <= 80; cycle++) begin
          foreach (snooped[j])
            if (offsets[j] == cycle)
              void'(release_peer_request(1 + (snooped[j] + 1) % 3, lines[snooped[j]], rng.chance(50)));
          @(negedge vif.clk);
        end
        foreach (barriers[j]) wait_done(barriers[j]);
        foreach (barriers[j]) release_check_fence(barriers[j], older[j]);

        // Check that a peer sees every store before the last FENCE
        while (env.home.busy_lines.size() != 0) @(negedge vif.clk);
        for (int k = 0; k < 3; k++) release_check_visible(lines[rng.below(8)], 1 + rng.below(3), "after FENCE");
        env.wait_quiet();
        env.home.snoop_core_lines.delete();
      end
      read_reg(REG_COUNT + 12'(4 * COUNT_MSHR_FULL), full_cycles);
      tb_log::info($sformatf("%0d cycles with every MSHR busy", full_cycles));
      tb_log::check(full_cycles != 0, "no cycle had every MSHR busy");
      cfg.grant_exclusive = 1'b1;
      env.final_readback();
    endtask

    // release_dirty_conflicts: back-to-back misses into one set evict dirty lines in M and O
    // while peers snoop those lines at offsets around each eviction
    task release_dirty_conflicts();
      bring_up();
      cfg.shuffle_beats = 1'b1;
      cfg.interleave_percent = 30;
      for (int round = 0; round < 12; round++) begin
        line_addr_t  victims[4];
        int unsigned offsets[4];
        bit          owned[4];
        int unsigned set;
        int unsigned tag;
        int unsigned newcomers;
        int unsigned held;
        set = rng.below(128);
        tag = 32'h30000 + round * 32'h40;
        cfg.evict_ack_latency = rng.range(8, 24);
        cfg.fill_latency = rng.range(20, 80);

        // Make four dirty lines in the set, some of them left in O by a peer's read
        foreach (victims[i]) begin
          victims[i] = line_at(tag + i, set);
          void'(store(addr_at(victims[i], rng.below(8)), env.core.random_strobes(), "make M"));
          env.wait_quiet();
          owned[i] = rng.chance(50);
          if (owned[i]) peer_take(1 + i % 3, victims[i], REQ_READ_SHARED);
        end
        newcomers = rng.range(4, 8);
        held = rng.chance(30) ? rng.range(20, 100) : 0;
        tb_log::info($sformatf("round %0d: set %0d, %0d lines in O, %0d conflicting misses, REQ held %0d cycles",
                     round, set, owned[0] + owned[1] + owned[2] + owned[3], newcomers, held));

        // Send conflicting misses back to back, then loads of the victims
        if (held != 0) cfg.hold_req_credits = 1'b1;
        for (int k = 0; k < int'(newcomers); k++) begin
          paddr_t addr;
          addr = addr_at(line_at(tag + 8 + k, set), rng.below(8));
          if (rng.chance(50)) void'(load(addr, 8'hFF, "conflict"));
          else void'(store(addr, env.core.random_strobes(), "conflict"));
        end
        foreach (victims[i]) if (rng.chance(40)) void'(load(addr_at(victims[i], rng.below(8)), 8'hFF, "victim again"));

        // Let peers ask for the victims at their offsets
        foreach (offsets[i]) offsets[i] = rng.range(0, 60);
        for (int cycle = 0; cycle <= 100; cycle++) begin
          foreach (victims[i])
            if (offsets[i] == cycle) void'(release_peer_request(1 + (i + 1 + rng.below(2)) % 3, victims[i], rng.chance(50)));
          if (cycle == int'(held)) cfg.hold_req_credits = 1'b0;
          @(negedge vif.clk);
        end
        cfg.hold_req_credits = 1'b0;
        env.wait_quiet();
        foreach (victims[i]) void'(load(addr_at(victims[i], rng.below(8)), 8'hFF, "read back"));
        env.wait_quiet();
      end
      env.final_readback();
    endtask
