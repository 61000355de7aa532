// Load latency behind waiting accesses

    line_addr_t  latency_hits[$];
    int unsigned latency_late_exempt;

    // Warm lines that every load hits, one in a set
    task latency_warm();
      for (int i = 0; i < 8; i++) begin
        latency_hits.push_back(line_at(27'h28000 + i, 100 + i));
        void'(load(addr_at(latency_hits[i], 0), 8'hFF, "warm"));
      end
      env.wait_quiet();
    endtask

    function core_access bounded_hit(paddr_t addr, string label);
      core_access access;
      access = load(addr, 8'hFF, label);
      access.max_latency = 3;
      return access;
    endfunction

    function core_access other_line_hit(int unsigned index);
      return bounded_hit(addr_at(latency_hits[index % 8], 1 + index % 7), "hit on another line");
    endfunction

    function longint latency_of(core_access access);
      return longint'(access.rsp_cycle) - longint'(access.accept_cycle);
    endfunction

    function bit accepted_behind(core_access older, core_access access);
      return older.accepted && access.accepted && access.accept_cycle == older.accept_cycle + 1;
    endfunction

    // Check a load against the value it must return and report where it was accepted
    function void check_value(core_access access, bit [63:0] expected, core_access older, int unsigned index);
      bit [63:0] mask;
      mask = strobe_mask(access.strb);
      tb_log::check(access.done, $sformatf("round %0d: %s was never answered", index, access.describe()));
      if (!access.done) return;
      tb_log::check((access.rsp_data & mask) == (expected & mask), $sformatf(
                    "round %0d: %s returned %h, expected %h", index, access.describe(),
                    access.rsp_data & mask, expected & mask));
      if (older == null) return;
      if (accepted_behind(older, access) && access.max_latency >= 0 && latency_of(access) > 3)
        latency_late_exempt++;
      tb_log::info($sformatf("round %0d: %s accepted %0d cycles after %s, answered after %0d cycles, ready %s after it",
                   index, access.describe(), longint'(access.accept_cycle) - longint'(older.accept_cycle),
                   older.label, latency_of(access), either(access.ready_after, "high", "low")));
    endfunction

    // Store to two dwords behind the followers and take the values they must not see
    task younger_stores(line_addr_t line, int unsigned first_dword, int unsigned second_dword,
                        core_access last, output bit [63:0] first_value, output bit [63:0] second_value);
      wait_accepted(last);
      first_value = newest_dword(line, first_dword);
      second_value = newest_dword(line, second_dword);
      void'(store(addr_at(line, first_dword), 8'hFF, "younger store"));
      void'(store(addr_at(line, second_dword), 8'hFF, "younger store"));
    endtask

    // latency_merge_full: a load behind a miss whose MSHR has taken 4 merges waits, and a load
    // of its line or a hit on another line is accepted in the next cycle
    //
    // The load of the waiting line is a miss too, so only its value is checked. Younger stores to
    // both dwords must not be seen by either load.
    task latency_merge_full();
      string       follower_names[2];
      int unsigned next_cycle[2];
      int unsigned index;
      follower_names[0] = "load of the waiting line";
      follower_names[1] = "hit on another line";
      bring_up();
      latency_warm();
      index = 0;
      for (int variant = 0; variant < 2; variant++) begin
        next_cycle[variant] = 0;
        for (int repeat_index = 0; repeat_index < 6; repeat_index++) begin
          bit accepted_next;
          merge_full_round(variant, index, accepted_next);
          if (accepted_next) next_cycle[variant]++;
          index++;
        end
        tb_log::info($sformatf("%s: accepted in the cycle after the waiting load in %0d of 6 rounds",
                     follower_names[variant], next_cycle[variant]));
        tb_log::check(next_cycle[variant] != 0, $sformatf(
                      "%s: never accepted in the cycle after the waiting load", follower_names[variant]));
      end
      env.final_readback();
    endtask

    task merge_full_round(int variant, int unsigned index, output bit accepted_next);
      line_addr_t  line;
      core_access  waiting;
      core_access  follower;
      int unsigned dword;
      int unsigned follower_dword;
      bit [63:0]   waiting_value;
      bit [63:0]   follower_value;
      line = line_at(27'h28100 + index, (index * 9 + 3) % 100);
      dword = index % 4;
      follower_dword = (dword + 1) % 4;

      // Fill the MSHR with merges, then the waiting load and its follower
      void'(load(addr_at(line, 7), 8'hFF, "primary miss"));
      for (int i = 0; i < 4; i++) void'(load(addr_at(line, 4 + i % 3), 8'hFF, "merged load"));
      waiting = load(addr_at(line, dword), 8'hFF, "load past the merges");
      if (variant == 0) follower = load(addr_at(line, follower_dword), 8'hFF, "load of its line");
      else follower = other_line_hit(index);
      void'(bounded_hit(addr_at(latency_hits[(index + 3) % 8], 2), "hit after it"));
      younger_stores(line, dword, follower_dword, follower, waiting_value, follower_value);
      env.wait_quiet();

      // Check values and placement
      accepted_next = accepted_behind(waiting, follower);
      check_value(waiting, waiting_value, null, index);
      if (variant == 0) check_value(follower, follower_value, waiting, index);
      else check_value(follower, newest_dword(follower.addr[39:6], follower.addr[5:3]), waiting, index);
    endtask

    // latency_partial_overlap: a load that partly overlaps a store buffer entry waits, and a hit
    // on its line or on another line is accepted in the next cycle
    //
    // Both followers carry the limit of 3 cycles. The hit on the line of the waiting load may
    // exceed it only under the exemption of the core model, and the test requires that it did so
    // at least once. Younger stores to both dwords must not be seen by either load.
    task latency_partial_overlap();
      string       follower_names[2];
      int unsigned next_cycle[2];
      int unsigned late[2];
      int unsigned index;
      follower_names[0] = "hit on the waiting line";
      follower_names[1] = "hit on another line";
      bring_up();
      latency_warm();
      index = 0;
      for (int variant = 0; variant < 2; variant++) begin
        next_cycle[variant] = 0;
        latency_late_exempt = 0;
        for (int repeat_index = 0; repeat_index < 8; repeat_index++) begin
          bit accepted_next;
          partial_overlap_round(variant, index, accepted_next);
          if (accepted_next) next_cycle[variant]++;
          index++;
        end
        late[variant] = latency_late_exempt;
        tb_log::info($sformatf("%s: accepted in the cycle after the waiting load in %0d of 8 rounds, later than 3 cycles in %0d",
                     follower_names[variant], next_cycle[variant], late[variant]));
        tb_log::check(next_cycle[variant] != 0, $sformatf(
                      "%s: never accepted in the cycle after the waiting load", follower_names[variant]));
      end
      tb_log::check(late[0] != 0, "no hit on the waiting line was held behind the waiting load");
      env.final_readback();
    endtask

    task partial_overlap_round(int variant, int unsigned index, output bit accepted_next);
      line_addr_t  line;
      core_access  partial;
      core_access  waiting;
      core_access  follower;
      int unsigned dword;
      int unsigned follower_dword;
      bit [63:0]   waiting_value;
      bit [63:0]   follower_value;
      line = line_at(27'h28200 + index, (index * 7 + 5) % 100);
      dword = index % 4;
      follower_dword = 4 + index % 3;

      // Make the line M, then the partial store, the waiting load and its follower
      void'(store(addr_at(line, 7), 8'hFF, "make M"));
      env.wait_quiet();
      partial = store(addr_at(line, dword), index % 2 == 0 ? 8'h0F : 8'h3C, "partial store");
      waiting = load(addr_at(line, dword), 8'hFF, "load over the partial store");
      if (variant == 0) follower = bounded_hit(addr_at(line, follower_dword), "hit on its line");
      else follower = other_line_hit(index);
      younger_stores(line, dword, follower_dword, follower, waiting_value, follower_value);
      env.wait_quiet();

      // Check values and placement
      accepted_next = accepted_behind(waiting, follower);
      tb_log::check((waiting_value & strobe_mask(partial.strb)) == (partial.data & strobe_mask(partial.strb)),
                    $sformatf("round %0d: the partial store is not the newest value of its bytes", index));
      check_value(waiting, waiting_value, null, index);
      if (variant == 0) check_value(follower, follower_value, waiting, index);
      else check_value(follower, newest_dword(follower.addr[39:6], follower.addr[5:3]), waiting, index);
    endtask

    // latency_store_wait: a store that meets the drain of the entry of its dword waits, and a hit
    // on its line or on another line is accepted in the next cycle
    //
    // The drain bids for a slot that the core left empty, so the second store is moved a cycle at
    // a time behind the first. A round where the second store did not wait holds the hit on its
    // line to 3 cycles, and at least one round must have made it wait.
    task latency_store_wait();
      string       follower_names[2];
      int unsigned next_cycle[2];
      int unsigned late[2];
      int unsigned index;
      follower_names[0] = "hit on the line of the store";
      follower_names[1] = "hit on another line";
      bring_up();
      latency_warm();
      index = 0;
      for (int variant = 0; variant < 2; variant++) begin
        next_cycle[variant] = 0;
        latency_late_exempt = 0;
        for (int gap = 0; gap < 8; gap++) begin
          for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
            bit accepted_next;
            store_wait_round(variant, gap, index, accepted_next);
            if (accepted_next) next_cycle[variant]++;
            index++;
          end
        end
        late[variant] = latency_late_exempt;
        tb_log::info($sformatf("%s: accepted in the cycle after the second store in %0d of 16 rounds, later than 3 cycles in %0d",
                     follower_names[variant], next_cycle[variant], late[variant]));
        tb_log::check(next_cycle[variant] != 0, $sformatf(
                      "%s: never accepted in the cycle after the second store", follower_names[variant]));
      end
      tb_log::check(late[0] != 0, "no hit on the line of the store was held behind it");
      env.final_readback();
    endtask

    task store_wait_round(int variant, int gap, int unsigned index, output bit accepted_next);
      line_addr_t  line;
      core_access  first;
      core_access  second;
      core_access  follower;
      core_access  check_load;
      int unsigned dword;
      int unsigned follower_dword;
      bit [63:0]   follower_value;
      bit [63:0]   unused_value;
      line = line_at(27'h28300 + index, (index * 5 + 1) % 100);
      dword = index % 4;
      follower_dword = 4 + index % 3;

      // Make the line M, then two stores to one dword a gap apart and the follower
      void'(store(addr_at(line, 7), 8'hFF, "make M"));
      env.wait_quiet();
      first = store(addr_at(line, dword), 8'hFF, "first store");
      wait_accepted(first);
      env.wait_cycles(gap);
      second = store(addr_at(line, dword), 8'hFF, "second store");
      if (variant == 0) follower = bounded_hit(addr_at(line, follower_dword), "hit on its line");
      else follower = other_line_hit(index);
      younger_stores(line, follower_dword, 3 - dword, follower, follower_value, unused_value);
      env.wait_quiet();

      // Check the follower and the value left by the second store
      accepted_next = accepted_behind(second, follower);
      if (variant == 0) check_value(follower, follower_value, second, index);
      else check_value(follower, newest_dword(follower.addr[39:6], follower.addr[5:3]), second, index);
      check_load = load(addr_at(line, dword), 8'hFF, "read back");
      wait_done(check_load);
      tb_log::check(check_load.rsp_data == second.data, $sformatf(
                    "round %0d: dword %0d of %h is %h, the second store wrote %h", index, dword, line,
                    check_load.rsp_data, second.data));
      env.wait_quiet();
    endtask

    // latency_no_wait: hits accepted in the cycle after an access to their line that does not
    // wait are held to 3 cycles
    //
    // The older access is a load that hits, a store to a dword without an entry, or a load that
    // misses while the hit is answered from a store buffer entry that covers it.
    task latency_no_wait();
      string       older_names[3];
      int unsigned next_cycle[3];
      int unsigned index;
      older_names[0] = "load that hits";
      older_names[1] = "store to a dword with no entry";
      older_names[2] = "load that misses";
      bring_up();
      index = 0;
      for (int variant = 0; variant < 3; variant++) begin
        next_cycle[variant] = 0;
        for (int repeat_index = 0; repeat_index < 8; repeat_index++) begin
          bit accepted_next;
          no_wait_round(variant, index, accepted_next);
          if (accepted_next) next_cycle[variant]++;
          index++;
        end
        tb_log::info($sformatf("hit behind a %s: accepted in the next cycle in %0d of 8 rounds",
                     older_names[variant], next_cycle[variant]));
        tb_log::check(next_cycle[variant] != 0, $sformatf(
                      "hit behind a %s: never accepted in the next cycle", older_names[variant]));
      end
      env.final_readback();
    endtask

    task no_wait_round(int variant, int unsigned index, output bit accepted_next);
      line_addr_t  line;
      core_access  covering;
      core_access  older;
      core_access  follower;
      int unsigned dword;
      bit [63:0]   follower_value;
      bit [63:0]   unused_value;
      line = line_at(27'h28600 + index, (index * 3 + 7) % 100);
      dword = index % 4;

      // Prepare the line, then the older access and the hit
      if (variant != 2) begin
        void'(store(addr_at(line, 7), 8'hFF, "make M"));
        env.wait_quiet();
      end
      case (variant)
        0: older = bounded_hit(addr_at(line, dword), "hit");
        1: older = store(addr_at(line, dword), 8'hFF, "store");
        default: begin
          covering = store(addr_at(line, 4 + index % 3), 8'hFF, "covering store");
          older = load(addr_at(line, dword), 8'hFF, "load miss");
        end
      endcase
      follower = bounded_hit(addr_at(line, 4 + index % 3), "hit behind it");
      younger_stores(line, 4 + index % 3, 3 - dword, follower, follower_value, unused_value);
      env.wait_quiet();

      // Check the hit
      accepted_next = accepted_behind(older, follower);
      check_value(follower, follower_value, older, index);
    endtask

    // latency_rewait_evict: hits on the line of a load that waits again on every pass of the
    // replay queue, behind an entry that waits for an EvictAck
    //
    // The load partly overlaps a store buffer entry that cannot drain, because an older entry to a
    // line in the victim buffer drains first and waits 60 cycles for the EvictAck. In the first
    // group, hits on the line are kept queued at the core from 2 cycles after the load, so that
    // one is sent in every cycle where ready is high. The second group also sends one in the
    // cycle right after the load, which is exempt. The third group sends a single hit at an offset
    // of 2 to 9 cycles. Only the hit in the cycle right after the load may exceed 3 cycles.
    task latency_rewait_evict();
      string       group_names[3];
      int unsigned index;
      cfg.evict_ack_latency = 60;
      group_names[0] = "hits kept queued";
      group_names[1] = "a hit right behind, then hits kept queued";
      group_names[2] = "a single hit at an offset";
      bring_up();
      latency_warm();
      index = 0;
      for (int group = 0; group < 3; group++) begin
        int unsigned accepted_during;
        accepted_during = 0;
        for (int repeat_index = 0; repeat_index < (group == 2 ? 8 : 4); repeat_index++) begin
          int unsigned during;
          rewait_round(0, group, group == 2 ? 2 + repeat_index : 2, index, during);
          accepted_during += during;
          index++;
        end
        tb_log::info($sformatf("%s: %0d hits on the line were accepted while the load waited",
                     group_names[group], accepted_during));
      end
      env.final_readback();
    endtask

    // latency_rewait_no_mshr: as latency_rewait_evict, with the older entry waiting for a free
    // MSHR while 8 misses wait 120 cycles for their Fills
    task latency_rewait_no_mshr();
      int unsigned accepted_during;
      cfg.fill_latency = 120;
      bring_up();
      latency_warm();
      accepted_during = 0;
      for (int index = 0; index < 4; index++) begin
        int unsigned during;
        rewait_round(1, 0, 2, index, during);
        accepted_during += during;
      end
      tb_log::info($sformatf("%0d hits on the line were accepted while the load waited", accepted_during));
      env.final_readback();
    endtask

    task rewait_round(int hold, int group, int offset, int unsigned index, output int unsigned accepted_during);
      line_addr_t  line;
      line_addr_t  blocked;
      core_access  partial;
      core_access  waiting;
      core_access  hits[$];
      int unsigned set;
      int unsigned dword;
      int unsigned sent;
      longint      limit;
      bit [63:0]   waiting_value;
      set = (index * 11 + 2) % 100;
      line = line_at(27'h28500 + index, (set + 13) % 100);
      dword = index % 4;
      accepted_during = 0;

      // Make the line M
      void'(store(addr_at(line, 7), 8'hFF, "make M"));
      env.wait_quiet();

      // Block the head of the store buffer
      if (hold == 0) begin
        line_addr_t lines[4];
        core_access evicting;
        foreach (lines[i]) begin
          lines[i] = line_at(27'h28400 + index * 8 + i, set);
          void'(store(addr_at(lines[i], i), 8'hFF, "fill way"));
          env.wait_quiet();
        end
        blocked = lines[0];
        evicting = load(addr_at(line_at(27'h28400 + index * 8 + 4, set), 0), 8'hFF, "evicting miss");
        wait_accepted(evicting);
        env.wait_cycles(4);
      end else begin
        core_access last_miss;
        for (int i = 0; i < 8; i++)
          last_miss = load(addr_at(line_at(27'h28700 + index * 8 + i, (set + 20 + i) % 100), 0), 8'hFF,
                           "miss holding an MSHR");
        blocked = line_at(27'h28780 + index, (set + 40) % 100);
        wait_accepted(last_miss);
        env.wait_cycles(4);
      end
      void'(store(addr_at(blocked, 5), 8'hFF, "blocked store"));

      // Queue the partial store and the waiting load
      partial = store(addr_at(line, dword), 8'h0F, "partial store");
      waiting = load(addr_at(line, dword), 8'hFF, "load over the partial store");
      if (group == 1) hits.push_back(bounded_hit(addr_at(line, 4), "hit right behind"));
      wait_accepted(waiting);
      waiting_value = newest_dword(line, dword);
      env.wait_cycles(offset - 1);

      // Send hits on the line until the load is answered
      sent = 0;
      limit = longint'(env.now) + 600;
      while (!waiting.done && longint'(env.now) < limit) begin
        while (env.core.to_issue.size() < 2 && (group != 2 || sent == 0)) begin
          hits.push_back(bounded_hit(addr_at(line, 4 + sent % 4), "hit on the waiting line"));
          sent++;
        end
        @(negedge vif.clk);
      end
      env.wait_quiet();

      // Check the load and report where the hits landed
      check_value(waiting, waiting_value, null, index);
      foreach (hits[i]) begin
        if (!hits[i].accepted || !waiting.done || hits[i].accept_cycle >= waiting.rsp_cycle) continue;
        accepted_during++;
        check_value(hits[i], newest_dword(line, hits[i].addr[5:3]), waiting, index);
      end
      tb_log::info($sformatf("round %0d: %s answered after %0d cycles, %0d hits on its line accepted before that",
                   index, waiting.describe(), latency_of(waiting), accepted_during));
    endtask

    // Hits behind a store that does not wait

    int unsigned store_hits_behind;
    int unsigned store_hits_landed;

    // Start from an empty store buffer, so that the next store has no older entry
    task drain_stores();
      core_access barrier;
      barrier = atomic(OP_FENCE, '0, 8'hFF, '0, AMO_SWAP, "fence");
      wait_done(barrier);
      env.wait_quiet();
    endtask

    // Queue a store and a hit on another dword of its line, back to back
    function void push_store_and_hit(line_addr_t line, int unsigned index, output core_access first,
                                     output core_access hit);
      first = store(addr_at(line, index % 4), 8'hFF, "store");
      hit = bounded_hit(addr_at(line, 4 + index % 4), "hit behind the store");
    endfunction

    // Count the hits accepted right behind the store, and those with ready low after them
    function void count_store_round(core_access first, core_access hit, int unsigned index);
      tb_log::check(first.accepted && hit.done, $sformatf("round %0d: the store or the hit did not complete", index));
      if (!accepted_behind(first, hit)) return;
      store_hits_behind++;
      if (!hit.ready_after) store_hits_landed++;
      check_value(hit, newest_dword(hit.addr[39:6], hit.addr[5:3]), first, index);
    endfunction

    // Require a hit behind a store that cannot have waited, with ready low after it
    function void report_store_rounds(string cause, int unsigned rounds);
      tb_log::info($sformatf("%s: hit accepted right behind the store in %0d of %0d rounds, with ready low after it in %0d",
                   cause, store_hits_behind, rounds, store_hits_landed));
      tb_log::check(store_hits_landed != 0, $sformatf(
                    "%s: no hit was accepted right behind the store with ready low after it", cause));
    endfunction

    function void check_store_no_wait(core_access first, int unsigned index);
      tb_log::check(!first.accepted || !first.may_wait, $sformatf(
                    "round %0d: %s can have waited, so the hit behind it is exempt", index, first.describe()));
    endfunction

    // latency_store_phased: the hit behind the store reads its bank after the tag compare
    //
    // Two lines of a set have tags that fold to the same utag, so a load of either matches two
    // ways and is read phased, which lowers ready in the cycle after it. The PHASED_LOAD counter
    // must count every such hit.
    task latency_store_phased();
      line_addr_t  lines[4];
      bit [31:0]   counts_before[13];
      bit [31:0]   counts_after[13];
      int unsigned rounds;
      bring_up();

      // Load two lines of each set with the same utag
      foreach (lines[i]) begin
        lines[i] = line_at(27'h29000 + 27'(i * 2), 110 + i);
        void'(load(addr_at(lines[i], 0), 8'hFF, "warm"));
        void'(load(addr_at(line_at(27'h29000 + 27'(i * 2) ^ 27'h21, 110 + i), 0), 8'hFF, "warm twin"));
      end
      env.wait_quiet();

      // Send the store and the phased hit
      store_hits_behind = 0;
      store_hits_landed = 0;
      read_counters(counts_before);
      rounds = 16;
      for (int index = 0; index < rounds; index++) begin
        core_access first;
        core_access hit;
        drain_stores();
        push_store_and_hit(lines[index % 4], index, first, hit);
        env.wait_quiet();
        check_store_no_wait(first, index);
        count_store_round(first, hit, index);
      end
      read_counters(counts_after);
      tb_log::info($sformatf("PHASED_LOAD counted %0d loads over %0d rounds",
                   counts_after[COUNT_PHASED_LOAD] - counts_before[COUNT_PHASED_LOAD], rounds));
      tb_log::check(counts_after[COUNT_PHASED_LOAD] - counts_before[COUNT_PHASED_LOAD] >= store_hits_landed,
                    "fewer phased loads counted than hits with ready low after them");
      report_store_rounds("phased hit", rounds);
      env.final_readback();
    endtask

    // latency_store_fill: the Fill of a load miss on another line arrives around the pair
    //
    // The pair is moved a cycle at a time against the Fill, so that the install of the line or
    // the answer of the miss lowers ready in the cycle after the hit in some rounds.
    task latency_store_fill();
      int unsigned rounds;
      bring_up();
      latency_warm();
      store_hits_behind = 0;
      store_hits_landed = 0;
      rounds = 0;
      for (int offset = 20; offset < 100; offset++) begin
        core_access miss;
        core_access first;
        core_access hit;
        drain_stores();
        miss = load(addr_at(line_at(27'h29100 + 27'(rounds), (rounds * 5 + 9) % 100), 2), 8'hFF,
                    "miss on another line");
        wait_accepted(miss);
        env.wait_cycles(offset);
        push_store_and_hit(latency_hits[rounds % 8], rounds, first, hit);
        env.wait_quiet();
        check_store_no_wait(first, rounds);
        count_store_round(first, hit, rounds);
        rounds++;
      end
      report_store_rounds("Fill of another line", rounds);
      env.final_readback();
    endtask

    // latency_store_snoop: a peer's ReadShared snoops a line that the cache holds right behind
    // the pair
    //
    // The snooped line is in E in even rounds and in M in odd rounds, where the snoop reads the
    // line out in a burst. The peer's request is moved a cycle at a time behind the pair.
    task latency_store_snoop();
      int unsigned rounds;
      bring_up();
      latency_warm();
      store_hits_behind = 0;
      store_hits_landed = 0;
      rounds = 0;
      for (int lead = 0; lead < 6; lead++) begin
        for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
          line_addr_t snooped;
          core_access first;
          core_access hit;

          // Take the snooped line in E or M
          snooped = line_at(27'h29200 + 27'(rounds), (rounds * 3 + 11) % 100);
          if (rounds % 2 == 0) void'(load(addr_at(snooped, 0), 8'hFF, "take in E"));
          else void'(store(addr_at(snooped, 0), 8'hFF, "take in M"));
          env.wait_quiet();
          drain_stores();

          // Send the pair and let a peer read the line behind it
          push_store_and_hit(latency_hits[rounds % 8], rounds, first, hit);
          env.wait_cycles(lead);
          env.peers[1].request(snooped, REQ_READ_SHARED, 1'b0, env.now);
          env.wait_quiet();
          check_store_no_wait(first, rounds);
          count_store_round(first, hit, rounds);
          rounds++;
        end
      end
      report_store_rounds("snoop of a held line", rounds);
      env.final_readback();
    endtask

    // latency_store_full_buffer: the store takes the last free entry of the store buffer, or
    // finds all 8 taken
    //
    // Stores to other lines are sent back to back ahead of the pair, so that no entry drains in a
    // slot left by the core, and their number is moved from 3 to 10. A store behind 8 or more of
    // them can wait for a free entry and keeps the hit behind it exempt. The test requires a hit
    // right behind a store into the last free entry and one right behind a store that found the
    // entries taken.
    task latency_store_full_buffer();
      int unsigned rounds;
      int unsigned last_entry;
      int unsigned entries_taken;
      int unsigned late_taken;
      bring_up();
      latency_warm();
      store_hits_behind = 0;
      store_hits_landed = 0;
      rounds = 0;
      last_entry = 0;
      entries_taken = 0;
      late_taken = 0;
      for (int count = 3; count <= 10; count++) begin
        for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
          line_addr_t line;
          core_access first;
          core_access hit;
          drain_stores();
          line = latency_hits[rounds % 8];
          for (int i = 0; i < count; i++)
            void'(store(addr_at(latency_hits[(rounds + 1 + i / 8) % 8], i % 8), 8'hFF, "filling store"));
          push_store_and_hit(line, rounds, first, hit);
          env.wait_quiet();
          count_store_round(first, hit, rounds);
          tb_log::check(first.may_wait == (count >= 8), $sformatf(
                        "round %0d: store behind %0d others taken as %s", rounds, count,
                        either(first.may_wait, "possibly waiting", "not waiting")));
          if (accepted_behind(first, hit)) begin
            if (count == 7) last_entry++;
            if (count >= 8) entries_taken++;
            if (count >= 8 && latency_of(hit) > 3) late_taken++;
          end
          rounds++;
        end
      end
      tb_log::info($sformatf("full store buffer: hit accepted right behind the store in %0d of %0d rounds, with ready low after it in %0d",
                   store_hits_behind, rounds, store_hits_landed));
      tb_log::info($sformatf("hit right behind a store into the last free entry in %0d rounds, behind a store that found the entries taken in %0d, later than 3 cycles in %0d",
                   last_entry, entries_taken, late_taken));
      tb_log::check(last_entry != 0, "no hit was accepted right behind a store into the last free entry");
      tb_log::check(entries_taken != 0, "no hit was accepted right behind a store that found the entries taken");
      env.final_readback();
    endtask
