// Directed tests for the fourth design review

    // Longest run of consecutive offsets in a set of seen offsets
    function int unsigned longest_run(bit seen[64]);
      int unsigned length;
      int unsigned best;
      length = 0;
      best = 0;
      for (int i = 0; i < 64; i++) begin
        length = seen[i] ? length + 1 : 0;
        if (length > best) best = length;
      end
      return best;
    endfunction

    // Cycle of the last Fill flit of the first ReadShared for a line at or after from, or -1
    function longint last_fill_cycle(line_addr_t line, int from);
      int request_index;
      int txn;
      longint last;
      request_index = port_find(PORT_REQ, REQ_READ_SHARED, line, -1, from);
      if (request_index < 0) return -1;
      txn = port_log[request_index].txn;
      last = -1;
      for (int beat = 0; beat < 8; beat++) begin
        int flit_index;
        flit_index = port_find_beat(txn, beat, request_index);
        if (flit_index < 0) return -1;
        if (longint'(port_log[flit_index].cycle) > last) last = longint'(port_log[flit_index].cycle);
      end
      return last;
    endfunction

    // review_requeue_order: a load and a younger store to one dword wait behind a dirty victim
    // entry while an MSHR op or a snoop op takes S0 between the passes of the load
    //
    // The load re-enters S0 from the replay queue on every pass, and the store stays queued
    // behind it. Neither pass is visible at the ports, so the install of another miss or a snoop
    // of another line is moved one cycle at a time through the wait. The sweep must land the op
    // in a run of consecutive cycles of the wait that is longer than one pass of the load.
    task review_requeue_order();
      localparam int unsigned MIN_RUN = 8;
      string       kind_names[2];
      bit          seen[2][64];
      int unsigned index;
      kind_names[0] = "install of another miss";
      kind_names[1] = "snoop of another line";
      cfg.evict_ack_latency = 60;
      cfg.srsp_credits = 16;
      bring_up();
      port_watch_start();
      index = 0;
      for (int kind = 0; kind < 2; kind++) begin
        for (int i = 0; i < 64; i++) seen[kind][i] = 1'b0;
        for (int offset = 0; offset < 20; offset++) begin
          int seen_offset;
          requeue_round(kind, offset, index, seen_offset);
          if (seen_offset >= 0 && seen_offset < 64) seen[kind][seen_offset] = 1'b1;
          index++;
        end
        tb_log::info($sformatf("%s: landed in %0d consecutive cycles of the wait", kind_names[kind],
                     longest_run(seen[kind])));
        tb_log::check(longest_run(seen[kind]) >= MIN_RUN, $sformatf(
                      "%s: the sweep covered fewer than %0d consecutive cycles of the wait",
                      kind_names[kind], MIN_RUN));
      end
      env.final_readback();
    endtask

    task requeue_round(int kind, int offset, int unsigned index, output int seen_offset);
      line_addr_t  lines[4];
      line_addr_t  victim;
      line_addr_t  other;
      core_access  evicting;
      core_access  first_load;
      core_access  younger_store;
      core_access  check_load;
      int unsigned tag;
      int unsigned set;
      int unsigned dword;
      int          mark;
      int          writeback_index;
      int          ack_index;
      longint      event_cycle;
      longint      ack_cycle;
      bit [63:0]   old_value;
      tag = 27'h25000 + index * 8;
      set = (index * 5) % 128;
      dword = index % 8;
      other = line_at(27'h25800 + index, (set + 64) % 128);
      seen_offset = -1;

      // Fill the set in order, so that the first line is the PLRU victim
      foreach (lines[i]) begin
        lines[i] = line_at(tag + i, set);
        void'(store(addr_at(lines[i], i), 8'hFF, "fill way"));
        env.wait_quiet();
      end
      victim = lines[0];
      if (kind == 1) begin
        void'(store(addr_at(other, 0), 8'hFF, "make M"));
        env.wait_quiet();
      end
      old_value = newest_dword(victim, dword);
      mark = port_log.size();

      // Start the other miss an offset ahead, then evict and queue the load and the store
      if (kind == 0) begin
        void'(load(addr_at(other, 1), 8'hFF, "miss on another line"));
        env.wait_cycles(offset + 1);
      end
      evicting = load(addr_at(line_at(tag + 4, set), 0), 8'hFF, "evicting miss");
      wait_accepted(evicting);
      env.wait_cycles(4);
      first_load = load(addr_at(victim, dword), 8'hFF, "load A");
      younger_store = store(addr_at(victim, dword), 8'hFF, "store B");
      wait_accepted(younger_store);
      if (kind == 1) begin
        env.wait_cycles(offset);
        env.peers[1 + int'(index % 3)].request(other, REQ_READ_SHARED, 1'b0, env.now);
      end
      env.wait_quiet();

      // Find the wait at the ports and where the other op landed in it
      writeback_index = port_find(PORT_REQ, REQ_WRITEBACK_DIRTY, victim, -1, mark);
      if (writeback_index < 0) begin
        tb_log::fail($sformatf("round %0d: %h was not written back", index, victim));
        return;
      end
      ack_index = port_find(PORT_DAT, DAT_EVICT_ACK, '0, port_log[writeback_index].txn, writeback_index);
      ack_cycle = ack_index < 0 ? -1 : longint'(port_log[ack_index].cycle);
      if (kind == 0) begin
        event_cycle = last_fill_cycle(other, mark);
      end else begin
        int snoop_index;
        snoop_index = port_find(PORT_SNP, -1, other, -1, mark);
        event_cycle = snoop_index < 0 ? -1 : longint'(port_log[snoop_index].cycle);
      end
      tb_log::check(ack_cycle >= 0 && first_load.done && longint'(first_load.rsp_cycle) > ack_cycle,
                    $sformatf("round %0d: %s did not wait for the EvictAck of %h", index,
                              first_load.describe(), victim));
      if (event_cycle > longint'(younger_store.accept_cycle) && event_cycle < ack_cycle)
        seen_offset = int'(event_cycle - longint'(younger_store.accept_cycle));
      tb_log::info($sformatf("round %0d: %s %0d cycles after store B, EvictAck %0d cycles after it, %s",
                   index, either(kind == 0, "last Fill flit of the other miss", "snoop of the other line"),
                   event_cycle - longint'(younger_store.accept_cycle),
                   ack_cycle - longint'(younger_store.accept_cycle),
                   either(seen_offset >= 0, "inside the wait", "outside the wait")));

      // Check that the load returns the value before the store and that the store stays
      tb_log::check(first_load.rsp_data == old_value, $sformatf(
                    "round %0d: %s returned %h, value before store B is %h, store B wrote %h", index,
                    first_load.describe(), first_load.rsp_data, old_value, younger_store.data));
      check_load = load(addr_at(victim, dword), 8'hFF, "read back");
      wait_done(check_load);
      tb_log::check(check_load.rsp_data == younger_store.data, $sformatf(
                    "round %0d: read back %h at %h, store B wrote %h", index, check_load.rsp_data,
                    addr_at(victim, dword), younger_store.data));
      env.wait_quiet();
    endtask

    // review_store_before_merge: a store buffer entry to dword 3 of a missing line, then a load
    // that allocates the MSHR and a load or store to dword 3 behind it
    //
    // The entry must be older than the MSHR, so the first request for the line must be a
    // ReadShared of the load. A round where the store drained first is counted but proves
    // nothing. Older stores to other missing lines are placed ahead of the store in some rounds
    // to hold it in the buffer longer.
    task review_store_before_merge();
      string       variant_names[3];
      int unsigned index;
      int unsigned held[3];
      variant_names[0] = "load covered by the entry";
      variant_names[1] = "load partly overlapping the entry";
      variant_names[2] = "second store";
      bring_up();
      port_watch_start();
      index = 0;
      for (int variant = 0; variant < 3; variant++) begin
        held[variant] = 0;
        for (int older = 0; older < 3; older++) begin
          for (int gap = 0; gap < 3; gap++) begin
            bit entry_held;
            store_merge_round(variant, older, gap, index, entry_held);
            if (entry_held) held[variant]++;
            index++;
          end
        end
        tb_log::info($sformatf("%s: the entry was older than the MSHR in %0d of 9 rounds",
                     variant_names[variant], held[variant]));
        tb_log::check(held[variant] != 0, $sformatf("%s: the store drained before the MSHR in every round",
                      variant_names[variant]));
      end
      env.final_readback();
    endtask

    task store_merge_round(int variant, int older, int gap, int unsigned index, output bit entry_held);
      line_addr_t  line;
      core_access  first_store;
      core_access  allocating;
      core_access  second;
      core_access  check_load;
      int          mark;
      int          request_index;
      bit [63:0]   mask;
      bit [7:0]    first_strobes;
      req_msg_e    first_request;
      line = line_at(27'h26000 + index, (index * 3) % 128);
      first_strobes = variant == 1 ? 8'h0F : 8'hFF;
      entry_held = 1'b0;
      mark = port_log.size();

      // Send older stores to other missing lines, then the three ops
      for (int i = 0; i < older; i++)
        void'(store(addr_at(line_at(27'h26800 + index * 4 + i, (index * 3 + 1 + i) % 128), 3), 8'hFF,
                    "older store"));
      first_store = store(addr_at(line, 3), first_strobes, "store S");
      allocating = load(addr_at(line, 0), 8'hFF, "load A");
      wait_accepted(allocating);
      env.wait_cycles(gap);
      if (variant == 2) second = store(addr_at(line, 3), 8'hFF, "store S2");
      else second = load(addr_at(line, 3), 8'hFF, "load C");
      env.wait_quiet();

      // Classify the round by the first request for the line
      request_index = -1;
      for (int i = mark; i < port_log.size(); i++)
        if (port_log[i].kind == PORT_REQ && port_log[i].line == line) begin
          request_index = i;
          break;
        end
      entry_held = request_index >= 0 && port_log[request_index].msg == REQ_READ_SHARED;
      if (request_index >= 0) first_request = req_msg_e'(port_log[request_index].msg);
      tb_log::info($sformatf("round %0d: %0d older stores, accepted %0d and %0d cycles apart, first request %s",
                   index, older, allocating.accept_cycle - first_store.accept_cycle,
                   second.accept_cycle - allocating.accept_cycle,
                   either(request_index < 0, "none", first_request.name())));

      // Check the value of dword 3
      mask = strobe_mask(first_store.strb);
      if (variant != 2)
        tb_log::check(second.done && (second.rsp_data & mask) == (first_store.data & mask), $sformatf(
                      "round %0d: %s returned %h, store S wrote %h", index, second.describe(),
                      second.rsp_data & mask, first_store.data & mask));
      check_load = load(addr_at(line, 3), 8'hFF, "read back");
      wait_done(check_load);
      if (variant == 2)
        tb_log::check(check_load.rsp_data == second.data, $sformatf(
                      "round %0d: dword 3 of %h is %h, store S2 wrote %h", index, line,
                      check_load.rsp_data, second.data));
      else
        tb_log::check(check_load.rsp_data == newest_dword(line, 3), $sformatf(
                      "round %0d: dword 3 of %h is %h, expected %h", index, line, check_load.rsp_data,
                      newest_dword(line, 3)));
      env.wait_quiet();
    endtask

    // review_follow_other_line: accesses to other lines behind a load that waits
    //
    // The waiting load either finds its miss's MSHR full or partly overlaps a store buffer entry.
    // A hit on another line accepted in the next cycle must keep its fixed latency, which the
    // core model checks with a limit of 3 cycles. An AMO or a FENCE behind the waiting load must
    // be answered after it. In the last group a hit on the line of the waiting load is accepted
    // once ready is high again, and it is held to the same limit, because only a load accepted in
    // the cycle after the waiting access may lose its latency.
    task review_follow_other_line();
      string       behind_names[5];
      line_addr_t  hits[$];
      int unsigned index;
      int unsigned next_cycle[2];
      bring_up();
      port_watch_start();
      behind_names[0] = "hit on another line";
      behind_names[1] = "store and load on another line";
      behind_names[2] = "AMO";
      behind_names[3] = "FENCE";
      behind_names[4] = "hit on its line once ready is high again";

      // Warm lines that every load hits, one in a set
      for (int i = 0; i < 8; i++) begin
        hits.push_back(line_at(27'h27000 + i, 90 + i));
        void'(load(addr_at(hits[i], 0), 8'hFF, "warm"));
      end
      env.wait_quiet();

      index = 0;
      for (int cause = 0; cause < 2; cause++) begin
        next_cycle[cause] = 0;
        for (int behind = 0; behind < (cause == 0 ? 4 : 5); behind++) begin
          for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
            bit accepted_next;
            follow_round(cause, behind, hits, index, accepted_next);
            if (accepted_next) next_cycle[cause]++;
            index++;
          end
          tb_log::info($sformatf("%s behind a load that %s: done", behind_names[behind],
                       either(cause == 0, "finds its MSHR full", "partly overlaps a store")));
        end
        tb_log::check(next_cycle[cause] != 0, $sformatf(
                      "no access was accepted in the cycle after the load that %s",
                      either(cause == 0, "finds its MSHR full", "partly overlaps a store")));
      end
      env.final_readback();
    endtask

    task follow_round(int cause, int behind, line_addr_t hits[$], int unsigned index, output bit accepted_next);
      line_addr_t  line;
      line_addr_t  other;
      core_access  waiting;
      core_access  next;
      core_access  tail;
      int unsigned dword;
      bit          shadow;
      shadow = behind == 2;
      line = line_at(27'h27100 + index, (index * 7) % 128);
      other = hits[index % hits.size()];
      dword = index % 4;
      accepted_next = 1'b0;
      if (shadow) env.coherence.add_shadow_line(line);

      // Make the load wait
      if (cause == 0) begin
        void'(load(addr_at(line, 7), 8'hFF, "primary miss"));
        for (int i = 0; i < 4; i++) void'(load(addr_at(line, 4 + i % 3), 8'hFF, "merged load"));
        waiting = load(addr_at(line, dword), 8'hFF, "load past the merges");
      end else begin
        void'(store(addr_at(line, (dword + 1) % 8), 8'hFF, "make M"));
        env.wait_quiet();
        void'(store(addr_at(line, dword), 8'h0F, "partial store"));
        waiting = load(addr_at(line, dword), 8'hFF, "load over the partial store");
      end

      // Put the access behind it
      case (behind)
        0: begin
          next = load(addr_at(other, 1 + index % 7), 8'hFF, "hit");
          next.max_latency = 3;
          tail = load(addr_at(hits[(index + 1) % hits.size()], 2), 8'hFF, "hit");
          tail.max_latency = 3;
        end
        1: begin
          next = store(addr_at(other, 3), 8'hFF, "store on another line");
          tail = load(addr_at(other, 3), 8'hFF, "load of that store");
          void'(load(addr_at(other, 4), 8'hFF, "hit"));
        end
        2: begin
          next = atomic(OP_AMO, addr_at(line, dword), 8'hFF, 64'(index + 1), AMO_ADD, "amo");
          tail = load(addr_at(line, dword), 8'hFF, "load after the AMO");
        end
        3: begin
          next = atomic(OP_FENCE, '0, 8'hFF, '0, AMO_SWAP, "fence");
          tail = load(addr_at(other, 5), 8'hFF, "load after the FENCE");
        end
        default: begin
          next = load(addr_at(other, 6), 8'hFF, "hit");
          next.max_latency = 3;
          tail = load(addr_at(line, (dword + 2) % 8), 8'hFF, "hit on the line of the waiting load");
          tail.max_latency = 3;
        end
      endcase
      env.wait_quiet();

      // Check what the ports show
      accepted_next = waiting.accepted && next.accepted && next.accept_cycle == waiting.accept_cycle + 1;
      tb_log::check(waiting.done && tail.done, $sformatf("round %0d: an access was never answered", index));
      if (behind == 4)
        tb_log::info($sformatf("round %0d: %s accepted %0d cycles after the waiting load, answered after %0d cycles",
                     index, tail.describe(), longint'(tail.accept_cycle) - longint'(waiting.accept_cycle),
                     longint'(tail.rsp_cycle) - longint'(tail.accept_cycle)));
      if (behind == 2 || behind == 3)
        tb_log::check(waiting.done && next.done && next.rsp_cycle > waiting.rsp_cycle, $sformatf(
                      "round %0d: %s answered in %0d, before %s in %0d", index, next.describe(), next.rsp_cycle,
                      waiting.describe(), waiting.rsp_cycle));
      if (behind == 1)
        tb_log::check((tail.rsp_data & strobe_mask(next.strb)) == (next.data & strobe_mask(next.strb)),
                      $sformatf("round %0d: %s returned %h, the store before it wrote %h", index,
                                tail.describe(), tail.rsp_data, next.data));
      tb_log::info($sformatf("round %0d: %s accepted %0d cycles after the waiting load, answered after %0d cycles",
                   index, next.describe(), longint'(next.accept_cycle) - longint'(waiting.accept_cycle),
                   next.has_response() ? longint'(next.rsp_cycle) - longint'(next.accept_cycle) : 0));
    endtask
