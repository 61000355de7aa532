// Power-down, stray DAT and error fill tests

    // A snoop seen at the ports during a power-down
    typedef struct {
      longint unsigned arrival;
      line_addr_t      line;
      bit              covered;
      bit              answered;
      bit              reported;
      int unsigned     flits;
      srsp_msg_e       msg;
      longint unsigned last_flit;
    } crossing_snoop_t;

    localparam int unsigned READY_BOUND = 32;

    crossing_snoop_t crossing_snoops[$];
    longint unsigned crossing_detach;
    longint unsigned crossing_detach_ack;
    longint unsigned crossing_ready;
    bit              crossing_watching;
    bit              crossing_late;
    bit              crossing_fell;

    // ACK flits seen at the port
    typedef struct {
      longint unsigned cycle;
      txn_id_t         txn;
      line_addr_t      line;
    } ack_record_t;

    ack_record_t ack_log[$];
    bit          ack_watching;

    task ack_watch();
      forever begin
        @(negedge vif.clk);
        #1;
        if (vif.rst_n && vif.ack_valid) begin
          ack_record_t entry;
          entry.cycle = env.now;
          entry.txn = vif.ack.txn;
          entry.line = vif.ack.line;
          ack_log.push_back(entry);
        end
      end
    endtask

    task ack_watch_start();
      if (ack_watching) return;
      ack_watching = 1'b1;
      fork
        ack_watch();
      join_none
    endtask

    function int unsigned acks_for(line_addr_t line, longint unsigned from);
      int unsigned count;
      count = 0;
      foreach (ack_log[i]) if (ack_log[i].cycle >= from && ack_log[i].line == line) count++;
      return count;
    endfunction

    function bit crossing_pending();
      foreach (crossing_snoops[i]) if (!crossing_snoops[i].answered) return 1'b1;
      return 1'b0;
    endfunction

    // Last SRSP flit of the snoops that arrived up to the DetachAck, or the DetachAck itself. A
    // snoop in the DetachAck's own cycle may hold power-down-ready back as well.
    function longint unsigned crossing_settled();
      longint unsigned settled;
      settled = crossing_detach_ack;
      foreach (crossing_snoops[i])
        if (crossing_snoops[i].arrival <= crossing_detach_ack && crossing_snoops[i].last_flit > settled)
          settled = crossing_snoops[i].last_flit;
      return settled;
    endfunction

    // Sample each cycle after the falling edge, when the inputs of the cycle are driven and the
    // outputs of the last edge are settled. Ready is checked before the SRSP flit of the same
    // cycle counts as sent, because a flit that is still valid has not left.
    task crossing_watch();
      while (crossing_watching) begin
        longint unsigned cycle;
        @(negedge vif.clk);
        #1;
        if (!vif.rst_n) continue;
        cycle = env.now;

        // Check power-down-ready
        if (vif.pwr_down_ready) begin
          if (crossing_ready == 0) crossing_ready = cycle;
          if (crossing_detach_ack == 0 || cycle <= crossing_detach_ack)
            tb_log::fail("power-down-ready high before the DetachAck was taken");
          foreach (crossing_snoops[i]) begin
            if (!crossing_snoops[i].covered || crossing_snoops[i].answered || crossing_snoops[i].reported)
              continue;
            crossing_snoops[i].reported = 1'b1;
            tb_log::fail($sformatf("power-down-ready high in cycle %0d while the snoop of %h from cycle %0d, before the DetachAck of cycle %0d, has %s",
                         cycle, crossing_snoops[i].line, crossing_snoops[i].arrival, crossing_detach_ack,
                         either(crossing_snoops[i].flits == 0, "no SRSP flit sent", "its last SRSP flit still valid")));
          end
        end else if (crossing_ready != 0 && !crossing_fell) begin
          crossing_fell = 1'b1;
          tb_log::fail($sformatf("power-down-ready fell in cycle %0d while detached", cycle));
        end

        // Follow the snoop answers in arrival order
        if (vif.srsp_valid) begin
          int open_index;
          open_index = -1;
          foreach (crossing_snoops[i]) if (open_index < 0 && !crossing_snoops[i].answered) open_index = i;
          if (open_index >= 0) begin
            crossing_snoops[open_index].flits++;
            crossing_snoops[open_index].msg = vif.srsp.msg;
            tb_log::check(vif.srsp.line == crossing_snoops[open_index].line, $sformatf(
                          "SRSP for %h answers the snoop of %h", vif.srsp.line, crossing_snoops[open_index].line));
            if (vif.srsp.last) begin
              crossing_snoops[open_index].answered = 1'b1;
              crossing_snoops[open_index].last_flit = cycle;
              if (crossing_detach != 0)
                tb_log::check(vif.srsp.msg == SRSP_INVALID && crossing_snoops[open_index].flits == 1,
                              $sformatf("snoop of %h from cycle %0d answered %s in %0d flits after the Detach, expected Invalid",
                              crossing_snoops[open_index].line, crossing_snoops[open_index].arrival,
                              vif.srsp.msg.name(), crossing_snoops[open_index].flits));
            end
          end
        end

        // Note the Detach, the DetachAck and new snoops
        if (vif.req_valid && !vif.req.data_flit && vif.req.msg == REQ_DETACH) crossing_detach = cycle;
        if (vif.dat_valid && vif.dat.msg == DAT_DETACH_ACK) crossing_detach_ack = cycle;
        if (vif.snp_valid) begin
          crossing_snoop_t snoop;
          snoop = '{default: 0, msg: SRSP_INVALID};
          snoop.arrival = cycle;
          snoop.line = vif.snp.line;
          snoop.covered = crossing_detach_ack == 0;
          crossing_snoops.push_back(snoop);
        end

        // Bound the rise of power-down-ready
        if (crossing_detach_ack != 0 && crossing_ready == 0 && !crossing_late && !crossing_pending() &&
            cycle > crossing_settled() + READY_BOUND) begin
          crossing_late = 1'b1;
          tb_log::fail($sformatf("power-down-ready still low %0d cycles after the DetachAck of cycle %0d and the last answer of cycle %0d",
                       READY_BOUND, crossing_detach_ack, crossing_settled()));
        end
      end
    endtask

    // One POWER_DOWN with a snoop timed against the flush's EvictAck (mode 0) or the Detach
    // (mode 1), or with none (mode -1). With held set, the home keeps the SRSP credits of an
    // OwnedData answer until well after the DetachAck. Otherwise an InvalidData answer of the
    // victim entry comes just before the EvictAck and its credits return late.
    task crossing_round(bit held, int mode, int unsigned offset, int unsigned index,
                        output longint unsigned detach_delay, output bit crossed_early, output bit crossed);
      line_addr_t      dirty;
      line_addr_t      stray;
      timed_snoop      snoop;
      longint unsigned start;
      int unsigned     ack_latency;
      dirty = line_at(32'h48000 + index * 4, 40);
      stray = line_at(32'h48000 + index * 4 + 1, 41);
      ack_latency = 300;
      tb_log::info($sformatf("round %0d: %s SRSP credits, snoop %s", index, either(held, "held", "late"),
                   mode < 0 ? "none" : $sformatf("%0d cycles after the %s", offset,
                   either(mode == 0, "EvictAck", "Detach"))));

      // Make one dirty line
      void'(store(addr_at(dirty, index % 8), 8'hFF, "make M"));
      env.wait_quiet();

      // Use up the SRSP credits
      env.home.timed_snoops.delete();
      if (held) begin
        cfg.hold_srsp_credits = 1'b1;
        peer_take(1, dirty, REQ_READ_SHARED);
      end else begin
        cfg.srsp_credit_delay = rng.range(20, 50);
        snoop = new();
        snoop.trigger = AFTER_WRITEBACK;
        snoop.offset = ack_latency - rng.range(18, 26);
        snoop.line = dirty;
        snoop.msg = rng.chance(50) ? SNP_INVALID : SNP_SHARED;
        env.home.timed_snoops.push_back(snoop);
      end

      // Time a snoop of a line the cache never held
      if (mode >= 0) begin
        snoop = new();
        snoop.trigger = mode == 0 ? AFTER_EVICT_ACK : AFTER_DETACH;
        snoop.offset = offset;
        snoop.line = stray;
        snoop.msg = rng.chance(70) ? SNP_INVALID : SNP_SHARED;
        env.home.timed_snoops.push_back(snoop);
      end

      // Power down and watch every cycle
      cfg.evict_ack_latency = ack_latency;
      env.home.snoop_detached_allowed = 1'b1;
      crossing_snoops.delete();
      crossing_detach = 0;
      crossing_detach_ack = 0;
      crossing_ready = 0;
      crossing_late = 1'b0;
      crossing_fell = 1'b0;
      crossing_watching = 1'b1;
      fork
        crossing_watch();
      join_none
      write_reg(REG_CMD, CMD_POWER_DOWN);
      start = env.now;

      // Release the held credits a few hundred cycles after the DetachAck. A snoop that arrives
      // before the Detach is decided holds the Detach back until then, so they are released
      // after 1000 cycles without a DetachAck as well.
      if (held) begin
        while (crossing_detach_ack == 0 && env.now - start < 1000) @(negedge vif.clk);
        if (crossing_detach_ack != 0) env.wait_cycles(rng.range(200, 400));
        cfg.hold_srsp_credits = 1'b0;
      end
      while (crossing_detach_ack == 0 && env.now - start < 5000) @(negedge vif.clk);
      tb_log::check(crossing_detach_ack != 0, "no DetachAck within 5000 cycles of POWER_DOWN");
      start = env.now;
      while ((crossing_pending() || crossing_ready == 0) && !crossing_late && env.now - start < 2000)
        @(negedge vif.clk);
      tb_log::check(!crossing_pending(), "a snoop of the power-down was never answered");
      env.wait_cycles(4);
      crossing_watching = 1'b0;
      env.wait_cycles(2);

      // Note how the snoop met the Detach
      detach_delay = crossing_detach - env.home.evict_ack_cycle;
      crossed_early = 1'b0;
      crossed = 1'b0;
      foreach (crossing_snoops[i]) begin
        if (crossing_snoops[i].line != stray) continue;
        tb_log::info($sformatf("snoop of cycle %0d, Detach %0d, DetachAck %0d, answer %0d, power-down-ready %0d",
                     crossing_snoops[i].arrival, crossing_detach, crossing_detach_ack,
                     crossing_snoops[i].last_flit, crossing_ready));
        if (crossing_snoops[i].covered && crossing_snoops[i].last_flit > crossing_detach) crossed = 1'b1;
        if (crossing_snoops[i].arrival < crossing_detach && crossing_snoops[i].last_flit > crossing_detach)
          crossed_early = 1'b1;
      end

      // Rejoin for the next round
      cfg.srsp_credit_delay = 0;
      cfg.evict_ack_latency = 16;
      env.wait_fabric_quiet();
      env.home.snoop_detached_allowed = 1'b0;
      env.home.timed_snoops.delete();
      expect_reg(REG_STATUS, '1, STATUS_DETACHED, "STATUS after the power-down");
      write_reg(REG_ERROR, '1);
      write_reg(REG_CMD, CMD_ATTACH);
      wait_status(STATUS_ATTACHED, 1000, "attach");
      env.wait_quiet();
    endtask

    // power_down_snoop_crossing: snoops that cross the Detach, with a DetachAck in the cycle after
    // the Detach, must be answered Invalid before power-down-ready rises
    task power_down_snoop_crossing();
      int unsigned index;
      int unsigned early;
      int unsigned crossings;
      cfg.attach_latency = 1;
      bring_up();
      index = 0;
      early = 0;
      crossings = 0;
      for (int held = 1; held >= 0; held--) begin
        longint unsigned delay;
        longint unsigned measured;
        bit              crossed_early;
        bit              crossed;

        // Measure the cycles from the EvictAck to the Detach, then sweep the snoop across them
        crossing_round(held, -1, 0, index++, measured, crossed_early, crossed);
        tb_log::info($sformatf("Detach %0d cycles after the EvictAck", measured));
        for (int offset = int'(measured) - 5; offset <= int'(measured) + 1; offset++) begin
          if (offset < 1) continue;
          crossing_round(held, 0, offset, index++, delay, crossed_early, crossed);
          early += crossed_early;
          crossings += crossed;
        end
        for (int offset = 0; offset <= 1; offset++) begin
          crossing_round(held, 1, offset, index++, delay, crossed_early, crossed);
          early += crossed_early;
          crossings += crossed;
        end
      end
      tb_log::info($sformatf("%0d snoops answered after the Detach, %0d of them arrived before it", crossings,
                   early));
      tb_log::check(crossings != 0, "no snoop that arrived before the DetachAck was answered after the Detach");
      tb_log::check(early != 0, "no snoop arrived before the Detach and was answered after it");
      env.final_readback();
    endtask

    // Stray DAT rounds
    typedef enum int {
      STRAY_LOAD,
      STRAY_UPGRADE,
      STRAY_SHARED_UPGRADE,
      STRAY_ATOMIC
    } stray_kind_e;

    int unsigned stray_txn_guess[4];
    int unsigned stray_before;
    int unsigned stray_same;

    // Data that differs from the expected dword in every byte
    function bit [63:0] wrong_dword(bit [63:0] value);
      return ~value;
    endfunction

    function dat_flit_t stray_flit(dat_msg_e msg, int unsigned beat, moesi_e state, bit [63:0] data);
      dat_flit_t flit;
      flit = '0;
      flit.msg = msg;
      flit.beat = 3'(beat);
      flit.state = state;
      flit.data = data;
      return flit;
    endfunction

    task stray_round(stray_kind_e kind, bit held, int unsigned index);
      line_addr_t  line;
      core_access  access;
      core_access  check;
      int unsigned dword;
      int unsigned other;
      int          request;
      int          from;
      bit [31:0]   error;
      bit [31:0]   fill_flits;
      bit [31:0]   counted;
      longint unsigned start;
      longint unsigned error_read;
      longint unsigned round_start;
      txn_id_t     txn;
      req_msg_e    awaited;
      line = line_at(32'h4C000 + index, (index * 5 + 2) % 128);
      dword = rng.below(8);
      other = (dword + 1 + rng.below(7)) % 8;
      tb_log::info($sformatf("round %0d: %s, REQ credits %s", index, kind.name(), either(held, "held", "free")));

      // Bring the line to its starting state in an empty cache
      flush_and_wait("flush before the round");
      round_start = env.now;
      if (kind == STRAY_UPGRADE) begin
        cfg.grant_exclusive = 1'b0;
        void'(load(addr_at(line, other), 8'hFF, "make S"));
        env.wait_quiet();
        cfg.grant_exclusive = 1'b1;
      end
      if (kind == STRAY_SHARED_UPGRADE) cfg.grant_exclusive = 1'b0;
      if (kind == STRAY_ATOMIC) env.coherence.add_shadow_line(line);
      write_reg(REG_ERROR, '1);
      expect_reg(REG_ERROR, 32'h1 << ERROR_DAT_UNEXPECTED, 0, "ERROR before the stray flits");
      if (held) begin
        use_req_credits(32'h4E000 + index * 16, (index * 5 + 2) % 128);
        env.wait_quiet();

        // Let the ReadShared out, so that the Upgrade after its Fill is the request that waits
        if (kind == STRAY_SHARED_UPGRADE) env.home.req_credits_let_through = 1;
      end
      read_reg(REG_COUNT + 12'(4 * COUNT_FILL_FLIT), fill_flits);

      // Pick the stray flits
      env.home.stray_flits.delete();
      env.home.stray_sent = 0;
      env.home.strays_sent.delete();
      env.home.stray_cycles.delete();
      env.home.stray_rotate = held;
      case (kind)
        STRAY_LOAD: begin
          awaited = REQ_READ_SHARED;
          env.home.stray_flits.push_back(stray_flit(DAT_FILL, dword, ST_E, wrong_dword(newest_dword(line, dword))));
          if (held) env.home.stray_flits.push_back(stray_flit(DAT_FILL, other, ST_E, wrong_dword(newest_dword(line, other))));
        end
        STRAY_ATOMIC: begin
          awaited = REQ_ATOMIC_UNCACHED;
          env.home.stray_flits.push_back(stray_flit(DAT_ATOMIC_DATA, 0, ST_I,
                                         wrong_dword(env.coherence.shadow_value({line, 3'(dword)}))));
        end
        default: begin
          awaited = REQ_UPGRADE;
          env.home.stray_flits.push_back(stray_flit(DAT_UPGRADE_GRANT, 0, ST_M, '0));
          env.home.stray_flits.push_back(stray_flit(DAT_FILL, dword, ST_M, wrong_dword(newest_dword(line, dword))));
        end
      endcase
      foreach (env.home.stray_flits[i]) env.home.stray_flits[i].txn = 4'(stray_txn_guess[kind]);
      env.home.stray_until = awaited;
      from = port_log.size();

      // Send the access and the strays from its acceptance until its request leaves
      case (kind)
        STRAY_LOAD: access = load(addr_at(line, dword), 8'hFF, "load behind a stray Fill");
        STRAY_UPGRADE: access = store(addr_at(line, dword), 8'hFF, "store behind a stray grant");
        STRAY_SHARED_UPGRADE: begin
          access = load(addr_at(line, other), 8'hFF, "load before a Shared fill");
          void'(store(addr_at(line, dword), 8'hFF, "merged store"));
        end
        default: access = atomic(OP_AMO, addr_at(line, dword), 8'hFF, env.core.operand(),
                                 amo_fn_e'(rng.below(9)), "amo behind a stray AtomicData");
      endcase
      wait_accepted(access);
      if (kind == STRAY_SHARED_UPGRADE) begin
        start = env.now;
        while (port_find(PORT_REQ, REQ_READ_SHARED, line, -1, from) < 0 && env.now - start < 2000) @(negedge vif.clk);
        request = port_find(PORT_REQ, REQ_READ_SHARED, line, -1, from);
        tb_log::check(request >= 0, "no ReadShared for the line");
        if (request >= 0) begin
          env.home.stray_fill_flits = 0;
          env.home.stray_after_fill = port_log[request].txn;
        end
      end else begin
        env.home.stray_armed = 1'b1;
      end
      if (held) begin
        start = env.now;
        while (env.home.stray_sent == 0 && env.now - start < 2000) @(negedge vif.clk);
        env.wait_cycles(rng.range(30, 120));
        cfg.hold_req_credits = 1'b0;
        env.home.req_credits_let_through = 0;
      end

      // Read ERROR once the request has left and before its answer
      start = env.now;
      while ((env.home.stray_armed || env.home.stray_after_fill >= 0) && env.now - start < 3000) @(negedge vif.clk);
      tb_log::check(!env.home.stray_armed, $sformatf("no %s left while the strays were sent", awaited.name()));
      env.home.stray_armed = 1'b0;
      env.home.stray_after_fill = -1;
      read_reg(REG_ERROR, error);
      error_read = env.now;
      env.wait_quiet();

      // Find the request and the first answer for it
      txn = env.home.stray_req_txn;
      request = port_find(PORT_REQ, awaited, line, int'(txn), from);
      tb_log::check(request >= 0, $sformatf("no %s of txn %0d for %h at the port", awaited.name(), txn, line));
      if (request >= 0) begin
        int answer;
        answer = -1;
        for (int i = request; i < port_log.size() && answer < 0; i++)
          if (port_log[i].kind == PORT_DAT && port_log[i].txn == int'(txn) && port_log[i].cycle > port_log[request].cycle)
            answer = i;
        if (answer >= 0 && port_log[answer].cycle > error_read)
          tb_log::check(error[ERROR_DAT_UNEXPECTED], $sformatf(
                        "%s: ERROR reads %h after stray DAT flits and before the answer, DAT_UNEXPECTED clear",
                        kind.name(), error));
        else
          tb_log::fail($sformatf("%s: the answer came before ERROR could be read", kind.name()));

        // Count the strays that carried the request's own txn
        foreach (env.home.strays_sent[i]) begin
          if (env.home.strays_sent[i].txn != txn) continue;
          if (env.home.stray_cycles[i] < port_log[request].cycle) stray_before++;
          if (env.home.stray_cycles[i] == port_log[request].cycle) stray_same++;
        end
        tb_log::info($sformatf("%0d stray flits, %0d skipped, %s txn %0d in cycle %0d", env.home.stray_sent,
                     env.home.stray_skipped, awaited.name(), txn, port_log[request].cycle));

        // A load answers after the flit of its own Fill
        if (kind == STRAY_LOAD) begin
          int beat;
          beat = port_find_beat(int'(txn), dword, request);
          tb_log::check(beat >= 0 && access.done && access.rsp_cycle > port_log[beat].cycle, $sformatf(
                        "load of %h answered in cycle %0d, before the Fill flit of its dword", access.addr,
                        access.rsp_cycle));
          tb_log::check(access.rsp_data == newest_dword(line, dword), $sformatf(
                        "load of %h gave %h, line holds %h", access.addr, access.rsp_data, newest_dword(line, dword)));
        end
      end
      stray_txn_guess[kind] = txn;
      tb_log::check(acks_for(line, round_start) == (kind == STRAY_LOAD ? 1 : kind == STRAY_ATOMIC ? 0 : 2),
                    $sformatf("%0d ACKs for %h", acks_for(line, round_start), line));

      // Count only the flits of the real Fill
      read_reg(REG_COUNT + 12'(4 * COUNT_FILL_FLIT), counted);
      tb_log::check(counted - fill_flits == (kind == STRAY_LOAD || kind == STRAY_SHARED_UPGRADE ? 8 : 0), $sformatf(
                    "FILL_FLIT counted %0d flits in a round with one %s", counted - fill_flits,
                    either(kind == STRAY_LOAD || kind == STRAY_SHARED_UPGRADE, "Fill", "answer without a Fill")));

      // Read every dword back
      for (int i = 0; i < 8; i++) begin
        check = load(addr_at(line, i), 8'hFF, "read back");
        check.final_check = 1'b1;
      end
      env.wait_quiet();
      cfg.grant_exclusive = 1'b1;
      env.home.stray_flits.delete();
      write_reg(REG_ERROR, '1);
    endtask

    // dat_before_request: DAT flits for a transaction before and in the cycle of its REQ flit are
    // dropped as unexpected, and the access is answered from its own answer
    task dat_before_request();
      stray_kind_e kinds[$];
      int unsigned index;
      int unsigned only;
      bring_up();
      port_watch_start();
      ack_watch_start();
      cfg.fill_latency = 60;
      cfg.grant_latency = 60;
      kinds = '{STRAY_LOAD, STRAY_UPGRADE, STRAY_SHARED_UPGRADE};
      if (!cfg.amo_en) kinds.push_back(STRAY_ATOMIC);
      index = 0;

      // Run a single kind with +stray_kind=N
      if ($value$plusargs("stray_kind=%d", only)) begin
        kinds.delete();
        kinds.push_back(stray_kind_e'(only));
      end
      for (int pass = 0; pass < 3; pass++)
        foreach (kinds[i]) begin
          stray_round(kinds[i], 1'b0, index++);
          stray_round(kinds[i], 1'b1, index++);
        end
      tb_log::info($sformatf("%0d strays with the request's txn before its REQ flit, %0d in its cycle",
                   stray_before, stray_same));
      tb_log::check(stray_before != 0, "no stray flit carried the request's txn before its REQ flit");
      tb_log::check(stray_same != 0, "no stray flit came in the cycle of the REQ flit");
      env.final_readback();
    endtask

    // First ReadShared or ReadUnique of a line at or after from
    function int first_read(line_addr_t line, int from);
      int shared_index;
      int unique_index;
      shared_index = port_find(PORT_REQ, REQ_READ_SHARED, line, -1, from);
      unique_index = port_find(PORT_REQ, REQ_READ_UNIQUE, line, -1, from);
      if (shared_index < 0) return unique_index;
      if (unique_index < 0) return shared_index;
      return shared_index < unique_index ? shared_index : unique_index;
    endfunction

    // fill_error_partial: a Fill whose later flits carry err installs nothing, answers what it
    // answered before the first such flit, and fails everything else
    task fill_error_partial();
      int unsigned good_answers;
      int unsigned error_answers;
      bring_up();
      port_watch_start();
      ack_watch_start();
      cfg.fill_latency = 50;
      good_answers = 0;
      error_answers = 0;
      for (int round = 0; round < 24; round++) begin
        line_addr_t      line;
        line_addr_t      other_line;
        fill_plan        plan;
        core_access      accesses[$];
        core_access      primary;
        core_access      dropped;
        core_access      later;
        core_access      sc;
        int unsigned     good;
        int unsigned     dwords[$];
        int unsigned     variant;
        int              request;
        int              after;
        int              flits[8];
        longint unsigned failed_at;
        longint unsigned first_flit;
        longint unsigned start_cycle;
        int              from;
        bit [31:0]       error;
        variant = round % 4;
        line = line_at(32'h50000 + round, (round * 9 + 3) % 128);
        other_line = line_at(32'h51000 + round, (round * 9 + 4) % 128);
        good = rng.range(1, 7);

        // Plan the Fill: beats below good are sent with data, the rest with err
        plan = new();
        foreach (plan.order[i]) plan.order[i] = i;
        if (rng.chance(50)) begin
          for (int i = 7; i > 0; i--) begin
            int unsigned j;
            int unsigned swap;
            j = rng.below(i + 1);
            swap = plan.order[i];
            plan.order[i] = plan.order[j];
            plan.order[j] = swap;
          end
        end
        foreach (plan.err[i]) plan.err[i] = i >= int'(good);
        foreach (plan.gap[i]) plan.gap[i] = i == 0 ? 0 : rng.below(4);
        foreach (plan.order[i]) begin
          if (plan.err[plan.order[i]]) begin
            plan.gap[i] += rng.below(9);
            break;
          end
        end
        env.home.fill_plans[line] = plan;
        write_reg(REG_ERROR, '1);
        from = port_log.size();
        start_cycle = env.now;
        tb_log::info($sformatf("round %0d: %s, beats 0 to %0d good, order %0d%0d%0d%0d%0d%0d%0d%0d", round,
                     variant == 2 ? "store miss" : variant == 3 ? "LR miss" : "load miss", good - 1,
                     plan.order[0], plan.order[1], plan.order[2], plan.order[3], plan.order[4],
                     plan.order[5], plan.order[6], plan.order[7]));

        // Send the primary access and loads merged on other dwords
        dwords.delete();
        for (int i = 0; i < 8; i++) dwords.push_back((round + i * 3) % 8);
        dwords.shuffle();
        dropped = null;
        cfg.interleave_percent = variant == 1 ? 50 : 0;
        if (variant == 1) void'(load(addr_at(other_line, rng.below(8)), 8'hFF, "other miss"));
        case (variant)
          2: begin
            dropped = store(addr_at(line, dwords[0]), 8'hFF, "store on a failing fill");
            primary = null;
            while (first_read(line, from) < 0) @(negedge vif.clk);
          end
          3: begin
            primary = atomic(OP_LR, addr_at(line, dwords[0]), 8'hFF, '0, AMO_SWAP, "lr on a failing fill");
            primary.allow_err = 1'b1;
            accesses.push_back(primary);
          end
          default: begin
            primary = load(addr_at(line, dwords[0]), 8'hFF, "load on a failing fill");
            primary.allow_err = 1'b1;
            accesses.push_back(primary);
          end
        endcase
        if (variant != 3) begin
          for (int i = 1; i < 4; i++) begin
            core_access access;
            access = load(addr_at(line, dwords[i]), 8'hFF, "merged load");
            access.allow_err = 1'b1;
            accesses.push_back(access);
          end
        end
        env.wait_quiet();

        // Find the request, the flit of each beat and the first flit with err
        request = first_read(line, from);
        tb_log::check(request >= 0, $sformatf("no request for %h", line));
        if (request < 0) continue;
        foreach (flits[i]) flits[i] = port_find_beat(port_log[request].txn, i, request);
        failed_at = '1;
        first_flit = '1;
        after = -1;
        foreach (flits[i]) begin
          tb_log::check(flits[i] >= 0, $sformatf("beat %0d of the Fill of %h not seen", i, line));
          if (flits[i] < 0) continue;
          tb_log::check(port_log[flits[i]].err == plan.err[i], $sformatf("beat %0d sent with err %0b", i,
                        port_log[flits[i]].err));
          if (port_log[flits[i]].err && port_log[flits[i]].cycle < failed_at) failed_at = port_log[flits[i]].cycle;
          if (port_log[flits[i]].cycle < first_flit) first_flit = port_log[flits[i]].cycle;
          if (flits[i] > after) after = flits[i];
        end

        // Check each answer against the cycle in which the Fill failed
        foreach (accesses[i]) begin
          core_access access;
          int         beat;
          int         again;
          access = accesses[i];
          beat = flits[access.addr[5:3]];
          again = first_read(line, after + 1);
          tb_log::check(access.done, $sformatf("%s never answered", access.describe()));
          if (!access.done || beat < 0) continue;
          tb_log::check(access.accept_cycle < first_flit, $sformatf("%s accepted only after the Fill had started",
                        access.describe()));
          if (access.rsp_err) begin
            error_answers++;
            tb_log::check(access.rsp_cycle > failed_at, $sformatf(
                          "%s answered with err in cycle %0d, before the first flit with err in cycle %0d",
                          access.describe(), access.rsp_cycle, failed_at));
          end else if (again >= 0 && port_log[again].cycle < access.rsp_cycle) begin
            tb_log::info($sformatf("%s answered after a new request for the line", access.describe()));
          end else begin
            good_answers++;
            tb_log::check(!port_log[beat].err && access.rsp_cycle > port_log[beat].cycle &&
                          access.rsp_cycle <= failed_at, $sformatf(
                          "%s answered without err in cycle %0d, its flit came in cycle %0d with err %0b, the Fill failed in cycle %0d",
                          access.describe(), access.rsp_cycle, port_log[beat].cycle, port_log[beat].err, failed_at));
            tb_log::check(access.rsp_data == newest_dword(line, access.addr[5:3]), $sformatf(
                          "%s gave %h, line holds %h", access.describe(), access.rsp_data,
                          newest_dword(line, access.addr[5:3])));
          end
        end

        // Check the sticky error and the one ACK
        read_reg(REG_ERROR, error);
        tb_log::check(error[ERROR_FILL_ERROR], $sformatf("ERROR reads %h after a failed Fill, FILL_ERROR clear", error));
        tb_log::check(acks_for(line, start_cycle) == 1, $sformatf("%0d ACKs for the failed Fill of %h",
                      acks_for(line, start_cycle), line));
        tb_log::check(!env.home.holder(env.home.get_line(line), AGENT_CORE), "home records a copy after a failed Fill");
        if (dropped != null)
          for (int i = 0; i < 8; i++)
            if (dropped.names[i] >= 0)
              env.coherence.core_write_dropped({line, 3'(dwords[0]), 3'(i)}, dropped.names[i]);

        // A later access misses again, and an SC after the failed LR fails
        from = port_log.size();
        later = load(addr_at(line, dwords[4]), 8'hFF, "after the failed Fill");
        if (variant == 3) begin
          sc = atomic(OP_SC, addr_at(line, dwords[0]), 8'hFF, rng.next(), AMO_SWAP, "sc after a failed LR");
          sc.expect_sc = 1;
        end
        env.wait_quiet();
        tb_log::check(first_read(line, from) >= 0, $sformatf(
                      "a load of %h after the failed Fill hit, the line was installed", line));
        tb_log::check(!later.rsp_err, "the load after the failed Fill answered with err");
        accesses.delete();
        cfg.interleave_percent = 0;
        write_reg(REG_ERROR, '1);
      end
      tb_log::info($sformatf("%0d answers without err before the Fill failed, %0d with err", good_answers,
                   error_answers));
      tb_log::check(good_answers != 0, "no access was answered from a good flit before the Fill failed");
      tb_log::check(error_answers != 0, "no access was answered with err");
      env.final_readback();
    endtask
