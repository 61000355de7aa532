// Directed tests for the third design review

    typedef enum int {
      PORT_SNP,
      PORT_SRSP,
      PORT_REQ,
      PORT_WRITEBACK,
      PORT_DAT,
      PORT_RSP,
      PORT_STALL
    } port_kind_e;

    // One message seen at the ports. A data response or a writeback keeps its whole line, and
    // a core response keeps its ID in txn.
    typedef struct {
      longint unsigned cycle;
      port_kind_e      kind;
      int              msg;
      int              txn;
      int              beat;
      bit              err;
      line_addr_t      line;
      bit [511:0]      data;
    } port_record_t;

    port_record_t port_log[$];
    bit           port_watching;
    int unsigned  queued_loads;

    function void port_note(port_kind_e kind, int msg, int txn, int beat, bit err, line_addr_t line);
      port_record_t entry;
      entry.cycle = env.now;
      entry.kind = kind;
      entry.msg = msg;
      entry.txn = txn;
      entry.beat = beat;
      entry.err = err;
      entry.line = line;
      entry.data = '0;
      port_log.push_back(entry);
    endfunction

    // Sample just after the falling edge, when the inputs for the coming edge are driven and the
    // outputs of the last edge are settled, so both belong to one cycle
    task port_watch();
      port_record_t response;
      port_record_t writeback;
      bit           response_open;
      bit           writeback_open;
      response_open = 1'b0;
      writeback_open = 1'b0;
      forever begin
        @(negedge vif.clk);
        #1;
        if (!vif.rst_n) begin
          response_open = 1'b0;
          writeback_open = 1'b0;
          continue;
        end
        if (vif.snp_valid) port_note(PORT_SNP, int'(vif.snp.msg), 0, 0, 1'b0, vif.snp.line);

        // Collect data responses and writebacks flit by flit
        if (vif.srsp_valid) begin
          if (!response_open) begin
            response.kind = PORT_SRSP;
            response.msg = int'(vif.srsp.msg);
            response.txn = 0;
            response.beat = 0;
            response.err = 1'b0;
            response.line = vif.srsp.line;
            response.data = '0;
            response_open = 1'b1;
          end
          response.data[int'(vif.srsp.beat)*64+:64] = vif.srsp.data;
          if (vif.srsp.last) begin
            response.cycle = env.now;
            port_log.push_back(response);
            response_open = 1'b0;
          end
        end
        if (vif.req_valid && vif.req.data_flit && writeback_open) begin
          writeback.data[int'(vif.req.beat)*64+:64] = vif.req.data;
          if (vif.req.last) begin
            writeback.cycle = env.now;
            port_log.push_back(writeback);
            writeback_open = 1'b0;
          end
        end
        if (vif.req_valid && !vif.req.data_flit) begin
          port_note(PORT_REQ, int'(vif.req.msg), int'(vif.req.txn), 0, 1'b0, vif.req.addr[39:6]);
          if (vif.req.msg == REQ_WRITEBACK_DIRTY) begin
            writeback.kind = PORT_WRITEBACK;
            writeback.msg = int'(vif.req.msg);
            writeback.txn = int'(vif.req.txn);
            writeback.beat = 0;
            writeback.err = 1'b0;
            writeback.line = vif.req.addr[39:6];
            writeback.data = '0;
            writeback_open = 1'b1;
          end
        end

        if (vif.dat_valid)
          port_note(PORT_DAT, int'(vif.dat.msg), int'(vif.dat.txn), int'(vif.dat.beat), vif.dat.err, '0);
        if (vif.core_rsp_valid) port_note(PORT_RSP, 0, int'(vif.core_rsp.id), 0, vif.core_rsp.err, '0);
        if (vif.core_req_valid && !vif.core_req_ready)
          port_note(PORT_STALL, int'(vif.core_req.op), 0, 0, 1'b0, vif.core_req.addr[39:6]);
      end
    endtask

    task port_watch_start();
      if (port_watching) return;
      port_watching = 1'b1;
      fork
        port_watch();
      join_none
    endtask

    // Index of the first matching record at or after from, or -1. A msg or txn below 0 matches
    // any, and the line is compared only for SNP, SRSP, REQ and writebacks.
    function int port_find(port_kind_e kind, int msg, line_addr_t line, int txn, int from);
      for (int i = from; i < port_log.size(); i++) begin
        if (port_log[i].kind != kind) continue;
        if (msg >= 0 && port_log[i].msg != msg) continue;
        if (txn >= 0 && port_log[i].txn != txn) continue;
        if ((kind == PORT_SNP || kind == PORT_SRSP || kind == PORT_REQ || kind == PORT_WRITEBACK) &&
            port_log[i].line != line) continue;
        return i;
      end
      return -1;
    endfunction

    // First ReadUnique or Upgrade of the cache for a line at or after from
    function int port_find_ownership(line_addr_t line, int from);
      int unique_index;
      int upgrade_index;
      unique_index = port_find(PORT_REQ, REQ_READ_UNIQUE, line, -1, from);
      upgrade_index = port_find(PORT_REQ, REQ_UPGRADE, line, -1, from);
      if (unique_index < 0) return upgrade_index;
      if (upgrade_index < 0) return unique_index;
      return unique_index < upgrade_index ? unique_index : upgrade_index;
    endfunction

    // Fill flit of one beat of a transaction at or after from
    function int port_find_beat(int txn, int beat, int from);
      for (int i = from; i < port_log.size(); i++)
        if (port_log[i].kind == PORT_DAT && port_log[i].msg == DAT_FILL && port_log[i].txn == txn &&
            port_log[i].beat == beat) return i;
      return -1;
    endfunction

    function bit port_response_in(longint unsigned cycle, int id, int from);
      for (int i = from; i < port_log.size(); i++)
        if (port_log[i].kind == PORT_RSP && port_log[i].cycle == cycle && port_log[i].txn != id) return 1'b1;
      return 1'b0;
    endfunction

    // Newest value of a whole line in the coherence order
    function bit [511:0] newest_line(line_addr_t line);
      bit [511:0] value;
      for (int dword = 0; dword < 8; dword++) value[dword*64+:64] = newest_dword(line, dword);
      return value;
    endfunction

    // Pick a string without the padding that a conditional of two literals gets
    function string either(bit condition, string when_true, string when_false);
      return condition ? when_true : when_false;
    endfunction

    function int unsigned dwords_differing(bit [511:0] seen, bit [511:0] expected);
      int unsigned count;
      count = 0;
      for (int dword = 0; dword < 8; dword++) if (seen[dword*64+:64] != expected[dword*64+:64]) count++;
      return count;
    endfunction

    // Keep a few loads waiting in the core so that it sends one in every cycle that ready allows
    function void keep_loads_queued(line_addr_t lines[$], string label);
      while (env.core.to_issue.size() < 4) begin
        core_access access;
        access = load(addr_at(lines[queued_loads % lines.size()], (queued_loads / lines.size()) % 8), 8'hFF,
                      label);
        access.max_latency = 3;
        queued_loads++;
      end
    endfunction

    // review_snoop_after_drain: a bank write of the pipeline meets a snoop of its line
    //
    // The peer's request moves a cycle at a time against the writer, so that one offset puts the
    // snoop op one cycle behind the write. A writer that goes first must be in the data response.
    // A writer that goes second needs a request of its own, or fails when it is an SC. In the last
    // group a load of the same line reads the bank when the drain wants it, so the drain waits in
    // the bank write register when the snoop comes.
    task review_snoop_after_drain();
      string       writer_names[5];
      int unsigned first[5][2];
      int unsigned second[5][2];
      int unsigned index;
      writer_names[0] = "store drain on E";
      writer_names[1] = "store drain on M";
      writer_names[2] = "SC on M";
      writer_names[3] = "AMO on E or M";
      writer_names[4] = "store drain on M behind a load";
      cfg.srsp_credits = 16;
      bring_up();
      port_watch_start();
      index = 0;
      for (int writer = 0; writer < 5; writer++) begin
        if (writer == 3 && !cfg.amo_en) begin
          tb_log::info("AMO rounds left out, this build performs AMOs at the home");
          continue;
        end
        for (int kind = 0; kind < 2; kind++) begin
          snp_msg_e msg;
          msg = kind == 0 ? SNP_INVALID : SNP_SHARED;
          tb_log::info($sformatf("%s meets %s", writer_names[writer], msg.name()));
          first[writer][kind] = 0;
          second[writer][kind] = 0;
          for (int load_delay = 0; load_delay <= (writer == 4 ? 3 : 0); load_delay++) begin
            if (writer == 4 && load_delay == 0) continue;
            for (int offset = -6; offset <= 8; offset++) begin
              bit went_first;
              writer_snoop_round(writer, msg, offset, load_delay, index, went_first);
              if (went_first) first[writer][kind]++;
              else second[writer][kind]++;
              index++;
            end
          end
          tb_log::info($sformatf("%s and %s: the writer went first %0d times, the snoop %0d times",
                       writer_names[writer], msg.name(), first[writer][kind], second[writer][kind]));
          tb_log::check(first[writer][kind] != 0 && second[writer][kind] != 0, $sformatf(
                        "%s and %s: the offsets did not cross from one order to the other",
                        writer_names[writer], msg.name()));
        end
      end
      env.final_readback();
    endtask

    task writer_snoop_round(int writer, snp_msg_e msg, int offset, int load_delay, int unsigned index,
                            output bit went_first);
      line_addr_t  line;
      paddr_t      addr;
      core_access  access;
      core_access  check_load;
      int          agent;
      int          mark;
      int          snoop_index;
      int          answer_index;
      int          request_index;
      int unsigned dword;
      bit [63:0]   old_value;
      bit [63:0]   expected;
      bit [63:0]   mask;
      bit [63:0]   seen;
      bit          performed;
      bit          with_data;
      srsp_msg_e   answer;
      line = line_at(27'h20000 + index, index % 128);
      dword = index % 8;
      addr = addr_at(line, dword);
      agent = 1 + int'(index % 3);
      went_first = 1'b0;
      if (writer == 3) env.coherence.add_shadow_line(line);

      // Bring the line to E or M and take the value of the dword before the writer
      if (writer == 0 || (writer == 3 && index % 2 == 0)) begin
        cfg.grant_exclusive = 1'b1;
        void'(load(addr_at(line, (dword + 1) % 8), 8'hFF, "make E"));
      end else begin
        void'(store(addr_at(line, (dword + 1) % 8), 8'hFF, "make M"));
      end
      env.wait_quiet();
      tb_log::check(env.home.get_line(line).owner == AGENT_CORE, $sformatf("%h is not held in E or M", line));
      if (writer == 2) begin
        access = atomic(OP_LR, addr, 8'hFF, '0, AMO_SWAP, "lr");
        wait_done(access);
      end
      old_value = writer == 3 ? env.coherence.shadow_value({line, 3'(dword)}) : newest_dword(line, dword);

      // Start the writer and the peer's request an offset apart
      mark = port_log.size();
      if (offset < 0) begin
        env.peers[agent].request(line, msg == SNP_INVALID ? REQ_READ_UNIQUE : REQ_READ_SHARED, 1'b0, env.now);
        env.wait_cycles(-offset);
      end
      case (writer)
        2: access = atomic(OP_SC, addr, 8'hFF, rng.next(), AMO_SWAP, "sc");
        3: access = atomic(OP_AMO, addr, 8'hFF, 64'(index + 1), AMO_ADD, "amo");
        default: access = store(addr, index % 3 == 0 ? 8'h3C : 8'hFF, "store");
      endcase
      if (offset >= 0 || load_delay != 0) begin
        wait_accepted(access);
        for (int cycle = 0; cycle <= (offset > load_delay ? offset : load_delay); cycle++) begin
          if (load_delay != 0 && cycle == load_delay)
            void'(load(addr_at(line, (dword + 1) % 8), 8'hFF, "load on the drain's bank"));
          if (cycle == offset)
            env.peers[agent].request(line, msg == SNP_INVALID ? REQ_READ_UNIQUE : REQ_READ_SHARED, 1'b0, env.now);
          env.wait_cycles(1);
        end
      end
      env.wait_quiet();

      // Decide the order from the ports
      mask = strobe_mask(access.strb);
      expected = writer == 3 ? env.coherence.shadow_value({line, 3'(dword)}) : newest_dword(line, dword);
      performed = writer != 2 || (access.rsp_data == 0 && !access.rsp_err);
      snoop_index = port_find(PORT_SNP, -1, line, -1, mark);
      answer_index = port_find(PORT_SRSP, -1, line, -1, mark);
      request_index = port_find_ownership(line, mark);
      if (answer_index < 0) begin
        tb_log::fail($sformatf("%s of %h: no answer from the cache", msg.name(), line));
        return;
      end
      answer = srsp_msg_e'(port_log[answer_index].msg);
      with_data = answer == SRSP_INVALID_DATA || answer == SRSP_OWNED_DATA;
      went_first = performed && request_index < 0;
      seen = port_log[answer_index].data[dword*64+:64];
      if (went_first) begin
        tb_log::check(with_data && (seen & mask) == (expected & mask), $sformatf(
                      "offset %0d: %s of %h answered %s with %h at dword %0d after the write of %h",
                      offset, msg.name(), line, answer.name(), seen & mask, dword, expected & mask));
      end else begin
        if (with_data)
          tb_log::check(seen == old_value, $sformatf("offset %0d: %s of %h went first but carries %h, expected %h",
                        offset, msg.name(), line, seen, old_value));
        // The request may leave while the data response still streams, but not before the snoop
        if (performed)
          tb_log::check(request_index >= 0 && snoop_index >= 0 &&
                        port_log[request_index].cycle > port_log[snoop_index].cycle, $sformatf(
                        "offset %0d: the writer to %h asked for the line before the snoop arrived", offset, line));
      end

      // Every copy that a peer still holds must carry the write
      for (int other = 1; other < AGENTS; other++) begin
        if (env.peers[other].line_state(line) == ST_I) continue;
        tb_log::check((env.peers[other].data[line][dword*64+:64] & mask) == (expected & mask), $sformatf(
                      "offset %0d: %s holds %h at %h beside the cache, expected %h", offset,
                      agent_name(other), env.peers[other].data[line][dword*64+:64] & mask, addr, expected & mask));
      end

      // The core must read the write back
      check_load = load(addr, 8'hFF, "read back");
      wait_done(check_load);
      tb_log::check((check_load.rsp_data & mask) == (expected & mask), $sformatf(
                    "offset %0d: core read %h at %h, expected %h", offset, check_load.rsp_data & mask, addr,
                    expected & mask));
      env.wait_quiet();
    endtask

    // review_error_fill_dirty_victim: an error fill while the copy of its dirty victim is held off
    // its bank by loads, and a second miss into the same set at once
    //
    // Every set is filled in the same order, so the first line of each sits in the same way. The
    // loads hit the first lines of other sets and keep the victim's bank busy in every cycle. The
    // first miss is a load in some rounds and a store in the others. A store miss has no answer
    // to wait for, so its MSHR can retire while the loads still run.
    task review_error_fill_dirty_victim();
      line_addr_t  hammer[$];
      int unsigned held;
      int unsigned other_way;
      bring_up();
      port_watch_start();
      held = 0;
      other_way = 0;

      // Fill the sets that the loads hit
      for (int i = 0; i < 4; i++) begin
        for (int set = 0; set < 8; set++)
          void'(store(addr_at(line_at(27'h21000 + i, 96 + set), i), 8'hFF, "fill way"));
        env.wait_quiet();
      end
      for (int set = 0; set < 8; set++) hammer.push_back(line_at(27'h21000, 96 + set));

      for (int round = 0; round < 12; round++) begin
        line_addr_t      lines[4];
        line_addr_t      victim;
        line_addr_t      first_miss;
        line_addr_t      second_miss;
        core_access      miss;
        core_access      second;
        bit              store_miss;
        int unsigned     set;
        int unsigned     tag;
        int unsigned     errors_before;
        int unsigned     flits_before;
        int unsigned     delay;
        int              mark;
        int              writeback_index;
        int              answer_index;
        int              error_index;
        longint unsigned start;
        longint unsigned stop_at;
        bit              snooped;
        bit              evicted_other;
        bit [511:0]      expected;
        set = 20 + round * 3;
        tag = 27'h21100 + round * 16;
        store_miss = round >= 4;
        delay = store_miss ? round - 4 : round;
        snooped = round % 2 == 1;
        tb_log::info($sformatf("round %0d: %s miss with an error fill and a dirty victim, second miss %0d cycles after its last flit%s",
                     round, either(store_miss, "store", "load"), delay, either(snooped, ", then a snoop of the victim", "")));

        // Fill the set with dirty lines in the same order, the first one least recently used
        foreach (lines[i]) begin
          lines[i] = line_at(tag + i, set);
          void'(store(addr_at(lines[i], i), 8'hFF, "dirty way"));
          void'(store(addr_at(lines[i], 7 - i), 8'h3C, "dirty way"));
          env.wait_quiet();
        end
        for (int i = 1; i < 4; i++) void'(load(addr_at(lines[i], 0), 8'hFF, "touch"));
        env.wait_quiet();
        victim = lines[0];
        first_miss = line_at(tag + 4, set);
        second_miss = line_at(tag + 5, set);

        // Miss with an error fill while loads keep the victim's bank busy
        mark = port_log.size();
        cfg.error_fill_percent = 100;
        errors_before = env.home.error_fills;
        flits_before = env.home.fill_flits_sent;
        if (store_miss) begin
          // Let the store drain into an idle slot, and start the loads once its ReadUnique is out
          miss = store(addr_at(first_miss, 2), 8'hFF, "store miss with an error fill");
          start = env.now;
          while (port_find(PORT_REQ, REQ_READ_UNIQUE, first_miss, -1, mark) < 0 && env.now - start < 200)
            @(negedge vif.clk);
        end else begin
          miss = load(addr_at(first_miss, 2), 8'hFF, "load miss with an error fill");
          miss.expect_err = 1'b1;
        end
        second = null;
        start = env.now;
        stop_at = '1;
        while (env.now < stop_at) begin
          keep_loads_queued(hammer, "hit in the victim's way");
          @(negedge vif.clk);
          if (cfg.error_fill_percent != 0 && env.home.error_fills != errors_before) cfg.error_fill_percent = 0;
          if (second == null && env.home.fill_flits_sent >= flits_before + 8) begin
            if (delay == 0) begin
              second = new(OP_LOAD, addr_at(second_miss, 1), 8'hFF);
              second.label = "second miss";
              env.core.to_issue.push_front(second);
            end else begin
              delay--;
            end
          end
          // Let the loads go on until the second Fill is in, so its install waits for the bank
          if (second != null && second.accepted && stop_at == '1 && env.home.fill_flits_sent >= flits_before + 16)
            stop_at = env.now + 4;
          if (env.now - start > 1000) begin
            tb_log::fail("the second Fill did not come within 1000 cycles");
            break;
          end
        end
        cfg.error_fill_percent = 0;
        if (snooped)
          env.peers[1 + round % 3].request(victim, round % 4 == 1 ? REQ_READ_SHARED : REQ_READ_UNIQUE, 1'b0, env.now);
        env.wait_quiet();

        // The writeback and any data response of the victim carry its own line
        expected = newest_line(victim);
        writeback_index = port_find(PORT_WRITEBACK, -1, victim, -1, mark);
        answer_index = port_find(PORT_SRSP, -1, victim, -1, mark);
        error_index = -1;
        for (int i = mark; i < port_log.size(); i++)
          if (port_log[i].kind == PORT_DAT && port_log[i].msg == DAT_FILL && port_log[i].err) error_index = i;
        if (store_miss) begin
          for (int i = 0; i < 8; i++)
            if (miss.names[i] >= 0) env.coherence.core_write_dropped({first_miss, 3'd2, 3'(i)}, miss.names[i]);
        end else begin
          tb_log::check(miss.done && miss.rsp_err, "the miss was not answered with an error");
        end
        evicted_other = 1'b0;
        for (int i = mark; i < port_log.size(); i++)
          if (port_log[i].kind == PORT_REQ && (port_log[i].msg == REQ_WRITEBACK_DIRTY || port_log[i].msg == REQ_EVICT_CLEAN) &&
              port_log[i].line != victim && port_log[i].line[6:0] == 7'(set)) evicted_other = 1'b1;
        if (evicted_other) other_way++;
        tb_log::check(error_index >= 0, "no error fill was sent");
        tb_log::check(writeback_index >= 0, $sformatf("no WriteBackDirty of the victim %h", victim));
        if (writeback_index >= 0) begin
          tb_log::check(port_log[writeback_index].data == expected, $sformatf(
                        "WriteBackDirty of %h: %0d dwords are not its own", victim,
                        dwords_differing(port_log[writeback_index].data, expected)));
          if (error_index >= 0) begin
            if (port_log[writeback_index].cycle > port_log[error_index].cycle) held++;
            tb_log::info($sformatf("error fill done at %0d, second miss accepted at %0d, victim written back at %0d, second miss %s",
                         port_log[error_index].cycle, second == null ? 0 : second.accept_cycle,
                         port_log[writeback_index].cycle, either(evicted_other, "evicted another way", "took the free way")));
          end
        end
        if (snooped) begin
          tb_log::check(answer_index >= 0, $sformatf("no answer to the snoop of the victim %h", victim));
          if (answer_index >= 0 && (port_log[answer_index].msg == SRSP_INVALID_DATA ||
                                    port_log[answer_index].msg == SRSP_OWNED_DATA))
            tb_log::check(port_log[answer_index].data == expected, $sformatf(
                          "data response for the victim %h: %0d dwords are not its own", victim,
                          dwords_differing(port_log[answer_index].data, expected)));
        end

        // Read every line of the set back
        for (int i = 0; i < 4; i++) void'(load(addr_at(lines[i], i), 8'hFF, "read back way"));
        void'(load(addr_at(first_miss, 2), 8'hFF, "read back first miss"));
        void'(load(addr_at(second_miss, 1), 8'hFF, "read back second miss"));
        env.wait_quiet();
      end
      tb_log::info($sformatf("%0d of 12 victims were written back only after their error fill, %0d second misses evicted another way",
                   held, other_way));
      tb_log::check(held >= 6, "fewer than half of the victim copies were still held at the error fill");
      write_reg(REG_ERROR, '1);
      flush_and_wait("flush after the error fill rounds");
      check_memory_image("after the error fill rounds");
      env.final_readback();
    endtask

    // review_late_answer_bound: a merged load answered late while the core sends a hit in every
    // cycle that ready allows
    //
    // In flit cycle F the pipeline loads the response register, so the load is answered late. Its
    // port B read is made in F+1, and the answer is in the late answer register in F+2. Ready is
    // low from F+3 while that register is full, so the last load that can take the response
    // register is a phased hit accepted in F+2, which takes it in F+4. The answer then takes the
    // response register in F+5 and is at the core in F+6.
    task review_late_answer_bound();
      localparam int unsigned LATE_BOUND = 6;
      line_addr_t  hits[$];
      int unsigned late_rounds;
      int unsigned worst;
      bring_up();
      port_watch_start();
      late_rounds = 0;
      worst = 0;

      // Lines that every load hits, one in a set, so that each is a predicted hit
      for (int i = 0; i < 8; i++) begin
        hits.push_back(line_at(27'h22000 + i, 110 + i));
        void'(load(addr_at(hits[i], 0), 8'hFF, "warm"));
      end
      env.wait_quiet();

      for (int round = 0; round < 16; round++) begin
        line_addr_t      line;
        core_access      merged;
        int unsigned     load_dword;
        int unsigned     store_dword;
        int              mark;
        int              request_index;
        int              flit_index;
        int              txn;
        longint unsigned start;
        longint unsigned flit_cycle;
        bit              late;
        line = line_at(27'h22100 + round, 40 + round);
        load_dword = round % 8;
        store_dword = (round + 4) % 8;

        // A store miss, then a load that merges into its MSHR
        mark = port_log.size();
        void'(store(addr_at(line, store_dword), 8'hFF, "store miss"));
        start = env.now;
        request_index = -1;
        while (request_index < 0 && env.now - start < 200) begin
          @(negedge vif.clk);
          request_index = port_find(PORT_REQ, REQ_READ_UNIQUE, line, -1, mark);
        end
        if (request_index < 0) begin
          tb_log::fail($sformatf("round %0d: the store miss sent no ReadUnique", round));
          env.wait_quiet();
          continue;
        end
        txn = port_log[request_index].txn;
        merged = load(addr_at(line, load_dword), 8'hFF, "merged load");
        wait_accepted(merged);
        env.wait_cycles(2);

        // Send hits back to back until well past the bound after the merged load's flit
        flit_index = -1;
        flit_cycle = '1;
        start = env.now;
        while (!(merged.done && env.now > merged.rsp_cycle + 4)) begin
          keep_loads_queued(hits, "hit");
          @(negedge vif.clk);
          if (flit_index < 0) begin
            flit_index = port_find_beat(txn, int'(load_dword), request_index);
            if (flit_index >= 0) flit_cycle = port_log[flit_index].cycle;
          end
          if (flit_index >= 0 && env.now > flit_cycle + 64) break;
          if (env.now - start > 400) break;
        end
        env.wait_quiet();

        // Check the answer against the flit
        if (flit_index < 0) begin
          tb_log::fail($sformatf("round %0d: no Fill flit for dword %0d of %h", round, load_dword, line));
          continue;
        end
        late = port_response_in(flit_cycle + 1, int'(merged.id), flit_index);
        if (late) late_rounds++;
        tb_log::check(merged.done && merged.rsp_cycle > flit_cycle, $sformatf(
                      "round %0d: %s answered before its flit", round, merged.describe()));
        if (merged.done) begin
          if (merged.rsp_cycle - flit_cycle > worst) worst = int'(merged.rsp_cycle - flit_cycle);
          tb_log::info($sformatf("round %0d: flit of dword %0d in %0d, %s, answered %0d cycles after it", round,
                       load_dword, flit_cycle, either(late, "response register taken in that cycle",
                       "response register free"), merged.rsp_cycle - flit_cycle));
          tb_log::check(merged.rsp_cycle - flit_cycle <= LATE_BOUND, $sformatf(
                        "round %0d: %s reached the core %0d cycles after its flit, bound %0d", round,
                        merged.describe(), merged.rsp_cycle - flit_cycle, LATE_BOUND));
        end
      end
      tb_log::info($sformatf("%0d of 16 rounds answered late, worst %0d cycles after the flit", late_rounds, worst));
      tb_log::check(late_rounds >= 8, "fewer than half of the merged loads met a response register load");
      env.final_readback();
    endtask

    // review_drains_behind_burst: forced drains to two lines of one way while a snoop burst
    // reads the bank of that way
    task review_drains_behind_burst();
      int unsigned index;
      int unsigned during;
      cfg.srsp_credits = 16;
      bring_up();
      port_watch_start();
      index = 0;
      during = 0;
      for (int kind = 0; kind < 2; kind++) begin
        for (int offset = -4; offset <= 14; offset++) begin
          bit overlapped;
          drains_burst_round(kind == 0 ? SNP_SHARED : SNP_INVALID, offset, index, overlapped);
          if (overlapped) during++;
          index++;
        end
      end
      tb_log::info($sformatf("%0d of %0d snoops arrived while the core waited on a full store buffer",
                   during, index));
      tb_log::check(during != 0, "no snoop arrived while the store buffer was full");
      env.final_readback();
    endtask

    task drains_burst_round(snp_msg_e msg, int offset, int unsigned index, output bit overlapped);
      line_addr_t  near_line;
      line_addr_t  snooped;
      line_addr_t  far_line;
      core_access  first;
      int unsigned tag;
      int unsigned near_set;
      int unsigned far_set;
      int unsigned near_dword;
      int unsigned far_dword;
      int          agent;
      int          mark;
      int          snoop_index;
      int          answer_index;
      tag = 27'h23000 + index * 8;
      near_set = (index * 3) % 128;
      far_set = (index * 3 + 2) % 128;
      near_dword = index % 8;
      far_dword = (index + 3) % 8;
      agent = 1 + int'(index % 3);
      overlapped = 1'b0;

      // Three sets filled in the same order, so their first lines share a way
      for (int i = 0; i < 4; i++) begin
        for (int set = 0; set < 3; set++) void'(store(addr_at(line_at(tag + i, (index * 3 + set) % 128), i), 8'hFF, "fill way"));
        env.wait_quiet();
      end
      near_line = line_at(tag, near_set);
      snooped = line_at(tag, (index * 3 + 1) % 128);
      far_line = line_at(tag, far_set);

      // Fill the store buffer, the two drains of the shared way first, and read them back behind it
      mark = port_log.size();
      if (offset < 0) begin
        env.peers[agent].request(snooped, msg == SNP_INVALID ? REQ_READ_UNIQUE : REQ_READ_SHARED, 1'b0, env.now);
        env.wait_cycles(-offset);
      end
      first = store(addr_at(near_line, near_dword), 8'hFF, "drain to the first line");
      void'(store(addr_at(far_line, far_dword), index % 2 == 0 ? 8'h3C : 8'hFF, "drain to the second line"));
      for (int i = 1; i < 4; i++) begin
        void'(store(addr_at(line_at(tag + i, near_set), (near_dword + i) % 8), 8'hFF, "fill buffer"));
        void'(store(addr_at(line_at(tag + i, far_set), (far_dword + i) % 8), 8'hFF, "fill buffer"));
      end
      void'(store(addr_at(near_line, (near_dword + 4) % 8), 8'hFF, "keep buffer full"));
      void'(store(addr_at(far_line, (far_dword + 4) % 8), 8'hFF, "keep buffer full"));
      void'(load(addr_at(near_line, near_dword), 8'hFF, "load behind the drain"));
      void'(load(addr_at(far_line, far_dword), 8'hFF, "load behind the drain"));
      void'(store(addr_at(near_line, near_dword), 8'hF0, "store again"));
      void'(load(addr_at(near_line, near_dword), 8'hFF, "load after the second store"));
      if (offset >= 0) begin
        wait_accepted(first);
        env.wait_cycles(offset);
        env.peers[agent].request(snooped, msg == SNP_INVALID ? REQ_READ_UNIQUE : REQ_READ_SHARED, 1'b0, env.now);
      end
      env.wait_quiet();

      // Check the snoop answer, and whether the core already waited on the full buffer before
      // the snoop op could lower ready itself
      snoop_index = port_find(PORT_SNP, -1, snooped, -1, mark);
      answer_index = port_find(PORT_SRSP, -1, snooped, -1, mark);
      tb_log::check(answer_index >= 0 && (port_log[answer_index].msg == SRSP_INVALID_DATA ||
                    port_log[answer_index].msg == SRSP_OWNED_DATA), $sformatf(
                    "%s of %h in M did not return data", msg.name(), snooped));
      if (answer_index >= 0)
        tb_log::check(port_log[answer_index].data == newest_line(snooped), $sformatf(
                      "%s of %h: %0d dwords of the data response are not the newest", msg.name(), snooped,
                      dwords_differing(port_log[answer_index].data, newest_line(snooped))));
      if (snoop_index >= 0) begin
        for (int i = mark; i < port_log.size(); i++)
          if (port_log[i].kind == PORT_STALL && port_log[i].cycle >= first.accept_cycle &&
              port_log[i].cycle + 3 >= port_log[snoop_index].cycle && port_log[i].cycle <= port_log[snoop_index].cycle + 1)
            overlapped = 1'b1;
        tb_log::info($sformatf("offset %0d: %s %0d cycles after the first store, %s", offset, msg.name(),
                     longint'(port_log[snoop_index].cycle) - longint'(first.accept_cycle),
                     either(overlapped, "core already held by the full buffer", "core not held before it")));
      end

      // Both lines must hold their stores, at the core and at a peer that reads them
      void'(load(addr_at(near_line, near_dword), 8'hFF, "read back"));
      void'(load(addr_at(far_line, far_dword), 8'hFF, "read back"));
      env.wait_quiet();
      peer_take(1 + int'((index + 1) % 3), near_line, REQ_READ_SHARED);
      peer_take(1 + int'((index + 2) % 3), far_line, REQ_READ_SHARED);
      tb_log::check(env.peers[1 + int'((index + 1) % 3)].data[near_line] == newest_line(near_line), $sformatf(
                    "peer read of %h misses a store", near_line));
      tb_log::check(env.peers[1 + int'((index + 2) % 3)].data[far_line] == newest_line(far_line), $sformatf(
                    "peer read of %h misses a store", far_line));
    endtask

    // review_model_late_register_overwrite: two late answers read port B in consecutive cycles
    // while the core sends a hit in every cycle that ready allows
    //
    // The primary load of the missing line asks for its last dword, so that when the last flit
    // meets a response register load every other dword is present. A second load to one of those
    // dwords is moved a cycle at a time around that flit, so that in one round it merges in the
    // cycle after the flit and is late as well. Both loads must be answered once, each with its
    // own dword.
    task review_model_late_register_overwrite();
      line_addr_t  hits[$];
      int unsigned both_late;
      int unsigned round;
      bring_up();
      port_watch_start();
      both_late = 0;
      round = 0;
      for (int i = 0; i < 8; i++) begin
        hits.push_back(line_at(27'h24000 + i, 110 + i));
        void'(load(addr_at(hits[i], 0), 8'hFF, "warm"));
      end
      env.wait_quiet();

      for (int pass = 0; pass < 2; pass++) begin
        for (int delta = -4; delta <= 4; delta++) begin
          line_addr_t      line;
          core_access      primary;
          core_access      second;
          int unsigned     second_dword;
          int              mark;
          int              request_index;
          int              first_flit;
          int              last_flit;
          int              txn;
          int              wait_left;
          longint unsigned start;
          longint unsigned stop_at;
          bit              primary_late;
          line = line_at(27'h24100 + round, 30 + round);
          second_dword = pass == 0 ? round % 7 : 6 - round % 7;

          // Miss on the last dword, then send hits back to back
          mark = port_log.size();
          primary = load(addr_at(line, 7), 8'hFF, "primary load");
          wait_accepted(primary);
          second = null;
          first_flit = -1;
          wait_left = -1;
          start = env.now;
          stop_at = '1;
          while (env.now < stop_at) begin
            keep_loads_queued(hits, "hit");
            @(negedge vif.clk);
            request_index = port_find(PORT_REQ, REQ_READ_SHARED, line, -1, mark);
            if (request_index >= 0 && first_flit < 0) begin
              txn = port_log[request_index].txn;
              first_flit = port_find_beat(txn, 0, request_index);
              // The first flit is seen a cycle late, and the last one follows it by 7 cycles
              if (first_flit >= 0) wait_left = 6 + delta;
            end
            if (second == null && wait_left == 0) begin
              second = new(OP_LOAD, addr_at(line, second_dword), 8'hFF);
              second.label = "second load";
              env.core.to_issue.push_front(second);
            end
            if (wait_left > 0) wait_left--;
            if (second != null && second.accepted && stop_at == '1) stop_at = env.now + 30;
            if (env.now - start > 600) begin
              tb_log::fail($sformatf("round %0d: the Fill for %h did not come within 600 cycles", round, line));
              break;
            end
          end

          // Both loads must be answered once the hits stop
          start = env.now;
          while (!(primary.done && (second == null || second.done)) && env.now - start < 300) @(negedge vif.clk);
          tb_log::check(primary.done, $sformatf("round %0d: %s was never answered", round, primary.describe()));
          tb_log::check(second != null && second.done, $sformatf("round %0d: the second load was never answered",
                        round));
          env.wait_quiet();
          last_flit = first_flit < 0 ? -1 : port_find_beat(txn, 7, first_flit);
          if (last_flit >= 0 && second != null) begin
            primary_late = port_response_in(port_log[last_flit].cycle + 1, int'(primary.id), last_flit);
            if (primary_late && second.accept_cycle == port_log[last_flit].cycle) both_late++;
            tb_log::info($sformatf("round %0d: last flit in %0d, primary %s, second load accepted %0d cycles after it, answers after %0d and %0d cycles",
                         round, port_log[last_flit].cycle, either(primary_late, "late", "answered from the flit"),
                         longint'(second.accept_cycle) - longint'(port_log[last_flit].cycle),
                         primary.rsp_cycle - port_log[last_flit].cycle,
                         longint'(second.rsp_cycle) - longint'(port_log[last_flit].cycle)));
          end
          round++;
        end
      end
      tb_log::info($sformatf("%0d rounds had the second load accepted in the cycle of a late last flit", both_late));
      tb_log::check(both_late != 0, "no round had the second load accepted in the cycle of a late last flit");
      env.final_readback();
    endtask
