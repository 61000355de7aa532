// Bushbaby-L1D top-level tests

package bb_l1d_tb_tests_pkg;
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
  import bb_l1d_tb_pkg::*;

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CTRL = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_CMD = 12'h00C;
  localparam bit [11:0] REG_ERROR = 12'h010;
  localparam bit [11:0] REG_COUNT_CLEAR = 12'h014;
  localparam bit [11:0] REG_COUNT = 12'h100;

  localparam bit [31:0] STATUS_ATTACHING = 32'h01;
  localparam bit [31:0] STATUS_ATTACHED = 32'h02;
  localparam bit [31:0] STATUS_FLUSHING = 32'h04;
  localparam bit [31:0] STATUS_DETACHING = 32'h08;
  localparam bit [31:0] STATUS_DETACHED = 32'h10;
  localparam bit [31:0] STATUS_BUSY = 32'h20;

  localparam bit [31:0] CMD_FLUSH = 32'h1;
  localparam bit [31:0] CMD_POWER_DOWN = 32'h2;
  localparam bit [31:0] CMD_ATTACH = 32'h4;

  localparam int unsigned ERROR_STORE_STROBE = 0;
  localparam int unsigned ERROR_SNOOP_DETACHED = 1;
  localparam int unsigned ERROR_DAT_UNEXPECTED = 2;
  localparam int unsigned ERROR_EVICT_ACK_ERROR = 3;
  localparam int unsigned ERROR_FILL_ERROR = 4;

  typedef enum int unsigned {
    COUNT_LOAD = 0,
    COUNT_STORE = 1,
    COUNT_LOAD_HIT = 2,
    COUNT_MISS = 3,
    COUNT_PHASED_LOAD = 4,
    COUNT_LOAD_BANK_READ = 5,
    COUNT_SNOOP = 6,
    COUNT_SNOOP_FILTERED = 7,
    COUNT_SNOOP_DATA = 8,
    COUNT_WRITEBACK = 9,
    COUNT_EVICT_CLEAN = 10,
    COUNT_FILL_FLIT = 11,
    COUNT_MSHR_FULL = 12
  } counter_e;

  class test_runner;
    virtual bb_l1d_tb_if vif;
    tb_config            cfg;
    tb_env               env;
    int unsigned         seed;
    tb_rng               rng;
    bit                  credit_holds;

    function new(virtual bb_l1d_tb_if vif, bit amo_en, bit snoop_filter_en, int unsigned seed);
      this.vif = vif;
      this.seed = seed;
      cfg = new();
      cfg.amo_en = amo_en;
      cfg.snoop_filter_en = snoop_filter_en;
      rng = new(64'(seed) * 64'd7919 + 64'd17);
    endfunction

    task run(string name);
      cfg.apply_plusargs();
      tb_log::trace_setup();
      env = new(vif, cfg, 64'(seed));
      tb_log::info($sformatf("test %s, seed %0d, AMO_EN %0d, SNOOP_FILTER_EN %0d", name, seed,
                   cfg.amo_en, cfg.snoop_filter_en));
      env.start();
      case (name)
        "smoke": smoke();
        "hits_misses": hits_misses();
        "store_buffer": store_buffer();
        "evictions": evictions();
        "snoop_states": snoop_states();
        "snoop_victim": snoop_victim();
        "amo": amo();
        "lrsc": lrsc();
        "fence": fence();
        "peers": peers();
        "random": random_traffic();
        "peers_long": begin
          long_stream = 1'b1;
          peers();
        end
        "random_long": begin
          long_stream = 1'b1;
          random_traffic();
        end
        "bank_enables": bank_enables();
        "stream_bandwidth": stream_bandwidth();
        "snoop_measure": snoop_measure();
        "errors": errors();
        "reset": reset_traffic();
        "review_cases": review_cases();
        "registers": registers();
        "counters": counters();
        "flush": flush();
        "power_down": power_down();
        "review_upgrade_way_reserved": review_upgrade_way_reserved();
        "review_lr_ack_reuse": review_lr_ack_reuse();
        "review_snoop_victim_copy_end": review_snoop_victim_copy_end();
        "review_error_fill_ack": review_error_fill_ack();
        "review_req_credits_writeback": review_req_credits_writeback();
        "review_link_up_skew": review_link_up_skew();
        "review_flush_with_misses": review_flush_with_misses();
        "review_reset_first_cycle": review_reset_first_cycle();
        "race_snoop_own_read_unique": race_snoop_own_read_unique();
        "race_snoop_upgrade": race_snoop_upgrade();
        "race_snoop_victim_ready": race_snoop_victim_ready();
        "race_snoop_victim_copying": race_snoop_victim_copying();
        "race_lr_snoop_sc": race_lr_snoop_sc();
        "review_lr_sc_contention": review_lr_sc_contention();
        "race_shared_fill_stores": race_shared_fill_stores();
        "race_shared_fill_stores_lost": race_shared_fill_stores_lost();
        "race_snoop_atomic": race_snoop_atomic();
        "review_writeback_crossing": review_writeback_crossing();
        "review_snoop_after_drain": review_snoop_after_drain();
        "review_error_fill_dirty_victim": review_error_fill_dirty_victim();
        "review_late_answer_bound": review_late_answer_bound();
        "review_drains_behind_burst": review_drains_behind_burst();
        "review_model_late_register_overwrite": review_model_late_register_overwrite();
        "clock_gating": clock_gating();
        "flush_closing_cycle": flush_closing_cycle();
        "review_partial_overlap_snoop": review_partial_overlap_snoop();
        "review_requeue_order": review_requeue_order();
        "review_store_before_merge": review_store_before_merge();
        "review_follow_other_line": review_follow_other_line();
        "latency_merge_full": latency_merge_full();
        "latency_partial_overlap": latency_partial_overlap();
        "latency_store_wait": latency_store_wait();
        "latency_no_wait": latency_no_wait();
        "latency_rewait_evict": latency_rewait_evict();
        "latency_rewait_no_mshr": latency_rewait_no_mshr();
        "regs_reset_values": regs_reset_values();
        "regs_access": regs_access();
        "regs_errors": regs_errors();
        "regs_counters": regs_counters();
        "regs_power_sequences": regs_power_sequences();
        "latency_store_phased": latency_store_phased();
        "latency_store_fill": latency_store_fill();
        "latency_store_snoop": latency_store_snoop();
        "latency_store_full_buffer": latency_store_full_buffer();
        "release_flush_storm": release_flush_storm();
        "release_flush_starve": release_flush_starve();
        "release_snoop_held_srsp": release_snoop_held_srsp();
        "release_snoop_lifecycle": release_snoop_lifecycle();
        "release_atomic_evict": release_atomic_evict();
        "release_starve_req": release_credit_starve(0);
        "release_starve_srsp": release_credit_starve(1);
        "release_starve_ack": release_credit_starve(2);
        "release_mshr_fence": release_mshr_fence();
        "release_dirty_conflicts": release_dirty_conflicts();
        "power_down_snoop_crossing": power_down_snoop_crossing();
        "dat_before_request": dat_before_request();
        "fill_error_partial": fill_error_partial();
        default: tb_log::fail($sformatf("unknown test %s", name));
      endcase
      env.monitor.report();
      tb_log::info($sformatf("home: %0d ReadShared, %0d ReadUnique, %0d Upgrade, %0d WriteBackDirty, %0d EvictClean, %0d AtomicUncached, %0d stale evictions, %0d Upgrades answered with a Fill, %0d stray snoops",
                   env.home.requests[REQ_READ_SHARED], env.home.requests[REQ_READ_UNIQUE],
                   env.home.requests[REQ_UPGRADE], env.home.requests[REQ_WRITEBACK_DIRTY],
                   env.home.requests[REQ_EVICT_CLEAN], env.home.requests[REQ_ATOMIC_UNCACHED],
                   env.home.stale_evictions, env.home.upgrade_fills, env.home.probes));
      tb_log::info($sformatf("snoop answers: SnpShared %0d/%0d/%0d/%0d, SnpInvalid %0d/%0d/%0d/%0d (Invalid/Shared/InvalidData/OwnedData)",
                   responses(SNP_SHARED, SRSP_INVALID), responses(SNP_SHARED, SRSP_SHARED),
                   responses(SNP_SHARED, SRSP_INVALID_DATA), responses(SNP_SHARED, SRSP_OWNED_DATA),
                   responses(SNP_INVALID, SRSP_INVALID), responses(SNP_INVALID, SRSP_SHARED),
                   responses(SNP_INVALID, SRSP_INVALID_DATA), responses(SNP_INVALID, SRSP_OWNED_DATA)));
      tb_log::check(env.monitor.idle(), "a snoop or writeback was still open at the end");
      tb_log::info($sformatf("core: %0d loads, %0d stores, %0d responses, %0d loads checked by byte",
                   env.core.accepted[OP_LOAD], env.core.accepted[OP_STORE], env.core.responses,
                   env.coherence.loads_checked));
      tb_log::finish();
    endtask

    // Addresses
    function line_addr_t line_at(int unsigned tag, int unsigned set);
      return {27'(tag), 7'(set)};
    endfunction

    function paddr_t addr_at(line_addr_t line, int unsigned dword);
      return {line, 3'(dword), 3'b000};
    endfunction

    // Core accesses
    function core_access load(paddr_t addr, bit [7:0] strb = 8'hFF, string label = "");
      core_access access;
      access = new(OP_LOAD, addr, strb);
      access.label = label;
      env.core.push(access);
      return access;
    endfunction

    function core_access store(paddr_t addr, bit [7:0] strb = 8'hFF, string label = "");
      core_access access;
      access = new(OP_STORE, addr, strb, rng.next());
      access.label = label;
      env.core.push(access);
      return access;
    endfunction

    function core_access atomic(core_op_e op, paddr_t addr, bit [7:0] strb, bit [63:0] data = '0,
                                amo_fn_e fn = AMO_SWAP, string label = "");
      core_access access;
      access = new(op, addr, strb, data);
      access.fn = fn;
      access.label = label;
      env.core.push(access);
      return access;
    endfunction

    task wait_done(core_access access);
      while (!access.done) @(negedge vif.clk);
    endtask

    task bring_up();
      env.wait_attached();
      tb_log::info("cache attached");
    endtask

    // Let a peer take a line and wait until the home has finished with it
    task peer_take(int agent, line_addr_t line, req_msg_e kind);
      env.peers[agent].request(line, kind, kind != REQ_READ_SHARED, env.now);
      while (env.peers[agent].waiting.exists(line) || env.home.busy_lines.exists(line))
        @(negedge vif.clk);
    endtask

    task probe(line_addr_t line, snp_msg_e msg);
      env.home.probe(line, msg, env.now);
      while (env.home.busy_lines.exists(line)) @(negedge vif.clk);
    endtask

    function int unsigned responses(snp_msg_e snoop, srsp_msg_e response);
      return env.home.core_responses[snoop][response];
    endfunction

    // Expect exactly one core response of a kind between two counts
    function void expect_response(int unsigned count_before, snp_msg_e snoop, srsp_msg_e response,
                                  string what);
      tb_log::check(responses(snoop, response) == count_before + 1, $sformatf(
                    "%s: expected one %s answer to %s", what, response.name(), snoop.name()));
    endfunction

    // smoke: attach, one load miss, one store, one load hit
    task smoke();
      line_addr_t line;
      core_access access;
      bring_up();
      line = line_at(27'h123, 5);
      access = load(addr_at(line, 1), 8'hFF, "load miss");
      wait_done(access);
      tb_log::check(env.home.requests[REQ_READ_SHARED] == 1, "load miss sent one ReadShared");
      void'(store(addr_at(line, 1), 8'h0F, "store"));
      env.wait_quiet();
      access = load(addr_at(line, 1), 8'hFF, "load hit");
      access.max_latency = 3;
      env.wait_quiet();
      tb_log::check(env.home.requests[REQ_READ_SHARED] + env.home.requests[REQ_READ_UNIQUE] +
                    env.home.requests[REQ_UPGRADE] <= 2, "the load hit went to the home");
      env.final_readback();
    endtask

    // hits_misses: misses across sets, then hits at 2 or 3 cycles, then conflict misses
    task hits_misses();
      line_addr_t lines[$];
      bring_up();
      for (int set = 0; set < 3; set++)
        for (int way = 0; way < 4; way++) lines.push_back(line_at(27'h200 + way * 27'h11 + set, 40 + set));
      foreach (lines[i]) void'(load(addr_at(lines[i], rng.below(8)), env.core.random_strobes(), "miss"));
      env.wait_quiet();
      tb_log::info("hits after the misses");
      repeat (4) begin
        foreach (lines[i]) begin
          core_access access;
          access = load(addr_at(lines[i], rng.below(8)), env.core.random_strobes(), "hit");
          access.max_latency = 3;
        end
        env.wait_quiet();
      end
      tb_log::info("conflict misses in one set");
      for (int round = 0; round < 6; round++)
        for (int way = 0; way < 6; way++)
          void'(load(addr_at(line_at(27'h400 + way, 90), rng.below(8)), 8'hFF, "conflict"));
      env.wait_quiet();
      tb_log::info("miss under miss with secondary merges");
      for (int i = 0; i < 40; i++) begin
        line_addr_t line;
        line = line_at(27'h800 + i / 4, 10 + i / 4);
        void'(load(addr_at(line, i % 8), 8'hFF, "merge"));
      end
      env.wait_quiet();
      env.final_readback();
    endtask

    // store_buffer: coalescing, forwarding, partial overlap and a full buffer
    task store_buffer();
      line_addr_t line;
      core_access access;
      bring_up();
      line = line_at(27'h31, 17);
      void'(store(addr_at(line, 0), 8'hFF, "own the line"));
      env.wait_quiet();

      tb_log::info("coalescing byte stores into one dword");
      for (int i = 0; i < 8; i++) void'(store(addr_at(line, 2), 8'h01 << i, "coalesce"));
      void'(load(addr_at(line, 2), 8'hFF, "forward coalesced"));
      env.wait_quiet();

      tb_log::info("forwarding and partial overlap");
      for (int i = 0; i < 20; i++) begin
        int unsigned dword;
        dword = rng.below(4);
        void'(store(addr_at(line, dword), env.core.random_strobes(), "store"));
        void'(load(addr_at(line, dword), env.core.random_strobes(), "forward"));
        void'(load(addr_at(line, rng.below(8)), 8'hFF, "overlap"));
      end
      env.wait_quiet();

      tb_log::info("more stores than entries, on missing lines");
      for (int i = 0; i < 24; i++)
        void'(store(addr_at(line_at(27'h600 + i % 6, 60 + i % 6), i % 8), env.core.random_strobes(), "fill"));
      for (int i = 0; i < 24; i++)
        void'(load(addr_at(line_at(27'h600 + i % 6, 60 + i % 6), i % 8), 8'hFF, "after fill"));
      env.wait_quiet();

      tb_log::info("stores to shared lines upgrade");
      for (int i = 0; i < 4; i++) begin
        line_addr_t shared_line;
        shared_line = line_at(27'h700 + i, 70 + i);
        peer_take(1, shared_line, REQ_READ_SHARED);
        void'(load(addr_at(shared_line, 0), 8'hFF, "share"));
        env.wait_quiet();
        void'(store(addr_at(shared_line, i), 8'hFF, "upgrade"));
        void'(load(addr_at(shared_line, i), 8'hFF, "after upgrade"));
        env.wait_quiet();
      end
      tb_log::check(env.home.requests[REQ_UPGRADE] >= 4, "stores to shared lines sent Upgrade");

      tb_log::info("store merged into a shared fill");
      cfg.grant_exclusive = 1'b0;
      for (int i = 0; i < 4; i++) begin
        line_addr_t shared_line;
        shared_line = line_at(27'h740 + i, 80 + i);
        void'(load(addr_at(shared_line, 0), 8'hFF, "miss"));
        void'(store(addr_at(shared_line, 1), 8'hFF, "merged store"));
        void'(load(addr_at(shared_line, 1), 8'hFF, "merged load"));
      end
      env.wait_quiet();
      cfg.grant_exclusive = 1'b1;
      env.final_readback();
    endtask

    // evictions: clean and dirty victims through the victim buffer
    task evictions();
      int unsigned writebacks;
      int unsigned cleans;
      bring_up();
      for (int round = 0; round < 4; round++) begin
        for (int way = 0; way < 8; way++) begin
          line_addr_t line;
          line = line_at(27'h1000 + way, 33 + round % 2);
          if (way % 2 == 0) void'(store(addr_at(line, rng.below(8)), env.core.random_strobes(), "dirty"));
          else void'(load(addr_at(line, rng.below(8)), 8'hFF, "clean"));
        end
        env.wait_quiet();
      end
      cfg.evict_ack_latency = 24;
      for (int i = 0; i < 200; i++) begin
        line_addr_t line;
        line = line_at(27'h1100 + rng.below(12), 20 + rng.below(2));
        if (rng.chance(50)) void'(store(addr_at(line, rng.below(8)), env.core.random_strobes(), "dirty"));
        else void'(load(addr_at(line, rng.below(8)), 8'hFF, "clean"));
      end
      env.wait_quiet();
      writebacks = env.home.requests[REQ_WRITEBACK_DIRTY];
      cleans = env.home.requests[REQ_EVICT_CLEAN];
      tb_log::info($sformatf("%0d WriteBackDirty, %0d EvictClean", writebacks, cleans));
      tb_log::check(writebacks >= 8, "dirty victims were written back");
      tb_log::check(cleans >= 8, "clean victims were evicted");
      env.final_readback();
    endtask

    // snoop_states: SnpShared and SnpInvalid on M, O, E, S and I
    task snoop_states();
      line_addr_t line;
      int unsigned count_before;
      bring_up();

      tb_log::info("M, then O");
      line = line_at(27'h2000, 3);
      void'(store(addr_at(line, 0), 8'hFF, "make M"));
      env.wait_quiet();
      count_before = responses(SNP_SHARED, SRSP_OWNED_DATA);
      peer_take(1, line, REQ_READ_SHARED);
      expect_response(count_before, SNP_SHARED, SRSP_OWNED_DATA, "SnpShared on M");
      count_before = responses(SNP_SHARED, SRSP_OWNED_DATA);
      peer_take(2, line, REQ_READ_SHARED);
      expect_response(count_before, SNP_SHARED, SRSP_OWNED_DATA, "SnpShared on O");
      void'(load(addr_at(line, 0), 8'hFF, "load O"));
      env.wait_quiet();
      count_before = responses(SNP_INVALID, SRSP_INVALID_DATA);
      peer_take(3, line, REQ_READ_UNIQUE);
      expect_response(count_before, SNP_INVALID, SRSP_INVALID_DATA, "SnpInvalid on O");

      line = line_at(27'h2001, 3);
      void'(store(addr_at(line, 3), 8'h3C, "make M"));
      env.wait_quiet();
      count_before = responses(SNP_INVALID, SRSP_INVALID_DATA);
      peer_take(1, line, REQ_READ_UNIQUE);
      expect_response(count_before, SNP_INVALID, SRSP_INVALID_DATA, "SnpInvalid on M");

      tb_log::info("E, then S");
      cfg.grant_exclusive = 1'b1;
      line = line_at(27'h2002, 4);
      void'(load(addr_at(line, 0), 8'hFF, "make E"));
      env.wait_quiet();
      count_before = responses(SNP_SHARED, SRSP_SHARED);
      peer_take(1, line, REQ_READ_SHARED);
      expect_response(count_before, SNP_SHARED, SRSP_SHARED, "SnpShared on E");
      count_before = responses(SNP_SHARED, SRSP_SHARED);
      peer_take(2, line, REQ_READ_SHARED);
      expect_response(count_before, SNP_SHARED, SRSP_SHARED, "SnpShared on S");
      void'(load(addr_at(line, 5), 8'hFF, "load S"));
      env.wait_quiet();
      count_before = responses(SNP_INVALID, SRSP_INVALID);
      peer_take(3, line, REQ_READ_UNIQUE);
      expect_response(count_before, SNP_INVALID, SRSP_INVALID, "SnpInvalid on S");

      line = line_at(27'h2003, 4);
      void'(load(addr_at(line, 0), 8'hFF, "make E"));
      env.wait_quiet();
      count_before = responses(SNP_INVALID, SRSP_INVALID);
      peer_take(1, line, REQ_READ_UNIQUE);
      expect_response(count_before, SNP_INVALID, SRSP_INVALID, "SnpInvalid on E");

      tb_log::info("E written to M without a request");
      line = line_at(27'h2004, 4);
      void'(load(addr_at(line, 0), 8'hFF, "make E"));
      env.wait_quiet();
      void'(store(addr_at(line, 2), 8'hFF, "E to M"));
      env.wait_quiet();
      tb_log::check(!env.home.busy_lines.exists(line), "home busy after a store to E");
      count_before = responses(SNP_SHARED, SRSP_OWNED_DATA);
      peer_take(2, line, REQ_READ_SHARED);
      expect_response(count_before, SNP_SHARED, SRSP_OWNED_DATA, "SnpShared on M from E");

      tb_log::info("I");
      for (int i = 0; i < 4; i++) begin
        line = line_at(27'h2100 + i, 8 + i);
        count_before = responses(SNP_SHARED, SRSP_INVALID);
        probe(line, SNP_SHARED);
        expect_response(count_before, SNP_SHARED, SRSP_INVALID, "SnpShared on I");
        count_before = responses(SNP_INVALID, SRSP_INVALID);
        probe(line, SNP_INVALID);
        expect_response(count_before, SNP_INVALID, SRSP_INVALID, "SnpInvalid on I");
      end

      tb_log::info("invalidated line loaded again");
      line = line_at(27'h2001, 3);
      void'(load(addr_at(line, 3), 8'hFF, "after SnpInvalid"));
      env.wait_quiet();
      env.final_readback();
    endtask

    // snoop_victim: snoops that find lines in the victim buffer
    //
    // REQ credits are held back so that the evictions stay in the victim buffer. The victim
    // way is the PLRU choice, so all four lines of the set are snooped and exactly one of them
    // must answer from the victim buffer.
    task snoop_victim();
      bring_up();
      victim_round(1'b1, SNP_SHARED, 27'h3000, 50);
      victim_round(1'b0, SNP_SHARED, 27'h3010, 51);
      victim_round(1'b1, SNP_INVALID, 27'h3020, 52);
      victim_round(1'b0, SNP_INVALID, 27'h3030, 53);
      env.final_readback();
    endtask

    task victim_round(bit dirty, snp_msg_e msg, int unsigned tag, int unsigned set);
      line_addr_t lines[4];
      int unsigned count_before[4];
      int unsigned answers_from_victim;
      tb_log::info($sformatf("%s of %s victims", msg.name(), dirty ? "dirty" : "clean"));
      foreach (lines[i]) begin
        lines[i] = line_at(tag + i, set);
        if (dirty) void'(store(addr_at(lines[i], i), 8'hFF, "fill way"));
        else void'(load(addr_at(lines[i], i), 8'hFF, "fill way"));
      end
      env.wait_quiet();

      // Use up the REQ credits with misses elsewhere, then miss in the set
      cfg.hold_req_credits = 1'b1;
      for (int i = 0; i < int'(cfg.req_credits); i++) begin
        core_access access;
        access = load(addr_at(line_at(tag + 8'h40 + i, set + 20 + i), 0), 8'hFF, "use credit");
        wait_done(access);
      end
      void'(load(addr_at(line_at(tag + 8, set), 0), 8'hFF, "evict"));
      env.wait_cycles(60);

      foreach (lines[i]) begin
        count_before[0] = responses(msg, SRSP_INVALID);
        count_before[1] = responses(msg, SRSP_INVALID_DATA);
        count_before[2] = responses(msg, SRSP_SHARED);
        count_before[3] = responses(msg, SRSP_OWNED_DATA);
        env.peers[1 + i % 3].request(lines[i], msg == SNP_SHARED ? REQ_READ_SHARED : REQ_READ_UNIQUE,
                                     msg != SNP_SHARED, env.now);
        while (env.peers[1 + i % 3].waiting.exists(lines[i])) @(negedge vif.clk);
        if (msg == SNP_SHARED) begin
          if (dirty && responses(msg, SRSP_INVALID_DATA) != count_before[1]) answers_from_victim++;
          if (!dirty && responses(msg, SRSP_INVALID) != count_before[0]) answers_from_victim++;
        end
      end
      if (msg == SNP_SHARED)
        tb_log::check(answers_from_victim == 1, $sformatf(
                      "%0d of the four lines answered as victims, expected 1", answers_from_victim));
      cfg.hold_req_credits = 1'b0;
      env.wait_quiet();
    endtask

    // amo: the nine functions at 32 and 64 bits, on lines in I, S, E and M
    task amo();
      amo_fn_e functions[9];
      bit [7:0] widths[3];
      int unsigned tag;
      bring_up();
      foreach (functions[i]) functions[i] = amo_fn_e'(i);
      widths[0] = 8'h0F;
      widths[1] = 8'hF0;
      widths[2] = 8'hFF;
      tag = 27'h4000;
      for (int start_state = 0; start_state < 4; start_state++) begin
        tb_log::info($sformatf("AMOs on lines in %s", start_state == 0 ? "I" :
                     start_state == 1 ? "S" : start_state == 2 ? "E" : "M"));
        foreach (functions[f]) begin
          foreach (widths[w]) begin
            line_addr_t line;
            paddr_t     addr;
            line = line_at(tag++, 100 + f);
            env.coherence.add_shadow_line(line);
            addr = addr_at(line, rng.below(8));
            case (start_state)
              1: begin
                peer_take(1, line, REQ_READ_SHARED);
                void'(load(addr, 8'hFF, "make S"));
              end
              2: begin
                cfg.grant_exclusive = 1'b1;
                void'(load(addr, 8'hFF, "make E"));
              end
              3: begin
                core_access access;
                access = new(OP_STORE, addr, 8'hFF, env.core.operand());
                access.label = "make M";
                env.core.push(access);
              end
              default: ;
            endcase
            env.wait_quiet();
            void'(atomic(OP_AMO, addr, widths[w], env.core.operand(), functions[f], "amo"));
            void'(atomic(OP_AMO, addr, widths[w], env.core.operand(), functions[f], "amo again"));
            void'(load(addr, 8'hFF, "after amo"));
          end
        end
        env.wait_quiet();
      end

      tb_log::info("AMOs with illegal strobes");
      begin
        core_access access;
        line_addr_t line;
        line = line_at(tag++, 120);
        env.coherence.add_shadow_line(line);
        foreach (widths[w]) begin
          access = atomic(OP_AMO, addr_at(line, 0), w == 0 ? 8'h03 : w == 1 ? 8'h3C : 8'h00, 64'h5,
                          AMO_ADD, "illegal strobes");
          access.expect_err = 1'b1;
        end
        void'(load(addr_at(line, 0), 8'hFF, "unchanged"));
      end
      env.wait_quiet();
      if (!cfg.amo_en)
        tb_log::check(env.home.requests[REQ_ATOMIC_UNCACHED] >= 200, "AMOs were sent as AtomicUncached");
      env.final_readback();
    endtask

    // lrsc: success, failure after a snoop, and the held ACK
    task lrsc();
      line_addr_t line;
      core_access access;
      bring_up();

      tb_log::info("LR miss then SC");
      line = line_at(27'h5000, 7);
      void'(atomic(OP_LR, addr_at(line, 1), 8'hFF, '0, AMO_SWAP, "lr"));
      access = atomic(OP_SC, addr_at(line, 1), 8'hFF, '0, AMO_SWAP, "sc");
      access.expect_sc = 0;
      void'(load(addr_at(line, 1), 8'hFF, "after sc"));
      env.wait_quiet();

      tb_log::info("LR hit then SC, 32 bits");
      void'(atomic(OP_LR, addr_at(line, 2), 8'hF0, '0, AMO_SWAP, "lr"));
      access = atomic(OP_SC, addr_at(line, 2), 8'hF0, '0, AMO_SWAP, "sc");
      access.expect_sc = 0;
      env.wait_quiet();

      tb_log::info("SnpInvalid between LR and SC");
      line = line_at(27'h5001, 7);
      void'(store(addr_at(line, 0), 8'hFF, "make M"));
      env.wait_quiet();
      access = atomic(OP_LR, addr_at(line, 0), 8'hFF, '0, AMO_SWAP, "lr");
      wait_done(access);
      env.wait_cycles(40);
      peer_take(1, line, REQ_READ_UNIQUE);
      access = atomic(OP_SC, addr_at(line, 0), 8'hFF, '0, AMO_SWAP, "sc after SnpInvalid");
      access.expect_sc = 1;
      void'(load(addr_at(line, 0), 8'hFF, "after failed sc"));
      env.wait_quiet();

      tb_log::info("SnpShared between LR and SC");
      line = line_at(27'h5002, 7);
      void'(store(addr_at(line, 0), 8'hFF, "make M"));
      env.wait_quiet();
      access = atomic(OP_LR, addr_at(line, 0), 8'hFF, '0, AMO_SWAP, "lr");
      wait_done(access);
      env.wait_cycles(40);
      peer_take(2, line, REQ_READ_SHARED);
      access = atomic(OP_SC, addr_at(line, 0), 8'hFF, '0, AMO_SWAP, "sc after SnpShared");
      access.expect_sc = 1;
      env.wait_quiet();

      tb_log::info("peer waits behind the held ACK of an LR fill");
      line = line_at(27'h5003, 9);
      access = atomic(OP_LR, addr_at(line, 4), 8'hFF, '0, AMO_SWAP, "lr miss");
      wait_done(access);
      env.peers[3].request(line, REQ_READ_UNIQUE, 1'b1, env.now);
      env.wait_cycles(4);
      access = atomic(OP_SC, addr_at(line, 4), 8'hFF, '0, AMO_SWAP, "sc under held ACK");
      access.expect_sc = 0;
      env.wait_quiet();

      tb_log::info("held ACK released after its timeout");
      line = line_at(27'h5004, 9);
      access = atomic(OP_LR, addr_at(line, 4), 8'hFF, '0, AMO_SWAP, "lr miss");
      wait_done(access);
      env.peers[3].request(line, REQ_READ_UNIQUE, 1'b1, env.now);
      env.wait_cycles(120);
      access = atomic(OP_SC, addr_at(line, 4), 8'hFF, '0, AMO_SWAP, "sc after timeout");
      access.expect_sc = 1;
      env.wait_quiet();

      tb_log::info("SC without a reservation");
      line = line_at(27'h5005, 11);
      access = atomic(OP_SC, addr_at(line, 0), 8'hFF, '0, AMO_SWAP, "sc alone");
      access.expect_sc = 1;
      void'(atomic(OP_LR, addr_at(line, 0), 8'hFF, '0, AMO_SWAP, "lr"));
      access = atomic(OP_SC, addr_at(line_at(27'h5006, 11), 0), 8'hFF, '0, AMO_SWAP, "sc elsewhere");
      access.expect_sc = 1;
      void'(atomic(OP_LR, addr_at(line, 0), 8'hFF, '0, AMO_SWAP, "lr"));
      void'(atomic(OP_LR, addr_at(line_at(27'h5007, 12), 1), 8'hFF, '0, AMO_SWAP, "lr elsewhere"));
      access = atomic(OP_SC, addr_at(line, 0), 8'hFF, '0, AMO_SWAP, "sc after lr elsewhere");
      access.expect_sc = 1;
      env.wait_quiet();
      env.final_readback();
    endtask

    // fence: stores in flight, FENCE, then peers must see every store
    task fence();
      line_addr_t lines[8];
      core_access stores[8];
      core_access barrier;
      bring_up();
      foreach (lines[i]) begin
        lines[i] = line_at(27'h6000 + i, 30 + i);
        if (i % 2 == 1) void'(load(addr_at(lines[i], 0), 8'hFF, "warm"));
      end
      env.wait_quiet();
      foreach (lines[i]) stores[i] = store(addr_at(lines[i], i), 8'hFF, "before fence");
      barrier = atomic(OP_FENCE, '0, 8'hFF, '0, AMO_SWAP, "fence");
      wait_done(barrier);
      tb_log::check(!barrier.rsp_err, "FENCE answered with an error");
      foreach (lines[i]) begin
        peer_take(1 + i % 3, lines[i], REQ_READ_SHARED);
        tb_log::check(env.peers[1 + i % 3].data[lines[i]][i*64+:64] == stores[i].data, $sformatf(
                      "peer read of %h after FENCE misses the store before it", lines[i]));
      end
      env.wait_quiet();
      env.final_readback();
    endtask

    // errors: error fills, illegal strobes, unexpected DAT flits and EvictAck errors
    task errors();
      line_addr_t line;
      core_access access;
      core_access dropped;
      dat_flit_t  flit;
      bring_up();

      tb_log::info("error fills with merged loads");
      cfg.error_fill_percent = 100;
      cfg.shuffle_beats = 1'b1;
      for (int round = 0; round < 2; round++) begin
        line = line_at(27'hD000 + round * 27'h20, 14);
        for (int i = 0; i < 3; i++) begin
          access = load(addr_at(line, i), 8'hFF, "load on error fill");
          access.expect_err = 1'b1;
        end
        env.wait_quiet();
        tb_log::check(env.home.error_fills == round + 1, "one error fill sent");
        tb_log::check(!env.home.holder(env.home.get_line(line), AGENT_CORE),
                      "home records a copy after an error fill");
      end

      tb_log::info("store dropped by an error fill");
      line = line_at(27'hD001, 14);
      dropped = store(addr_at(line, 2), 8'hFF, "store on error fill");
      env.wait_quiet();
      for (int i = 0; i < 8; i++)
        if (dropped.names[i] >= 0) env.coherence.core_write_dropped({line, 3'd2, 3'(i)}, dropped.names[i]);
      cfg.error_fill_percent = 0;
      void'(load(addr_at(line, 2), 8'hFF, "after error fill"));
      void'(load(addr_at(line_at(27'hD000, 14), 0), 8'hFF, "after error fill"));
      env.wait_quiet();

      tb_log::info("illegal strobes");
      line = line_at(27'hD002, 15);
      access = load(addr_at(line, 0), 8'h00, "load without strobes");
      access.expect_err = 1'b1;
      access = atomic(OP_LR, addr_at(line, 0), 8'h33, '0, AMO_SWAP, "lr with bad strobes");
      access.expect_err = 1'b1;
      access = atomic(OP_SC, addr_at(line, 0), 8'h01, '0, AMO_SWAP, "sc with bad strobes");
      access.expect_err = 1'b1;
      access = atomic(OP_LR, addr_at(line, 0), 8'h00, '0, AMO_SWAP, "lr without strobes");
      access.expect_err = 1'b1;
      access = new(OP_STORE, addr_at(line, 1), 8'h00, 64'hDEAD);
      access.expect_err = 1'b1;
      access.label = "store without strobes";
      env.core.push(access);
      void'(load(addr_at(line, 1), 8'hFF, "after dropped store"));
      env.wait_quiet();
      tb_log::check(env.home.requests[REQ_READ_UNIQUE] == 1, "an illegal access reached the home");

      tb_log::info("DAT flits that match no transaction");
      flit = '0;
      flit.msg = DAT_FILL;
      flit.txn = 4'd5;
      flit.state = ST_E;
      env.home.inject_dat(flit, env.now);
      flit.msg = DAT_EVICT_ACK;
      flit.txn = 4'd9;
      env.home.inject_dat(flit, env.now);
      flit.msg = DAT_UPGRADE_GRANT;
      flit.txn = 4'd13;
      env.home.inject_dat(flit, env.now);
      flit.msg = DAT_ATTACH_ACK;
      flit.txn = TXN_PWR;
      env.home.inject_dat(flit, env.now);
      env.wait_quiet();
      for (int i = 0; i < 16; i++) void'(load(addr_at(line_at(27'hD010 + i, 16), i % 8), 8'hFF, "after stray DAT"));
      env.wait_quiet();

      tb_log::info("EvictAck with error");
      cfg.evict_ack_error_percent = 100;
      for (int round = 0; round < 3; round++)
        for (int i = 0; i < 6; i++) void'(store(addr_at(line_at(27'hD100 + i, 18), 0), 8'hFF, "evict"));
      env.wait_quiet();
      cfg.evict_ack_error_percent = 0;
      for (int i = 0; i < 12; i++) void'(load(addr_at(line_at(27'hD200 + i, 18), 0), 8'hFF, "after error ack"));
      env.wait_quiet();
      env.final_readback();
    endtask

    // reset: resets in mid-traffic, each followed by an access in the first cycle after it
    task reset_traffic();
      bring_up();
      cfg.peer_percent = 10;
      for (int round = 0; round < 3; round++) begin
        tb_log::info($sformatf("traffic before reset %0d", round));
        make_pools(12, 12, 2, 27'hF000 + round * 27'h100);
        env.core.stream_remaining = 100000;
        env.wait_cycles(rng.range(300, 1500));
        env.stop_peers();
        env.assert_reset(rng.range(1, 6));
        env.coherence.forget_all();
        env.core.shared_lines.delete();
        env.core.private_lines.delete();
        env.core.atomic_lines.delete();
        void'(load(addr_at(line_at(27'hF800 + round, 3), 0), 8'hFF, "first access after reset"));
        void'(store(addr_at(line_at(27'hF800 + round, 3), 1), 8'hFF, "first store after reset"));
        wait (vif.rst_n);
        tb_log::info($sformatf("reset %0d released", round));
        bring_up();
        env.wait_quiet();
      end
      tb_log::info("traffic after the last reset");
      make_pools(12, 12, 2, 27'hF400);
      run_stream(1500);
      env.stop_peers();
      env.wait_quiet();
      env.final_readback();
    endtask

    // review_cases: directed cases for races that the design review found
    task review_cases();
      line_addr_t line;
      core_access access;
      bring_up();

      tb_log::info("store miss with merged loads, peer ReadUnique queued behind it");
      for (int i = 0; i < 4; i++) begin
        line = line_at(27'hE100 + i, 20 + i);
        void'(store(addr_at(line, 0), 8'hFF, "store miss"));
        void'(load(addr_at(line, 0), 8'hFF, "merged load"));
        void'(load(addr_at(line, 1), 8'hFF, "merged load"));
        env.wait_cycles(6 + i);
        env.peers[1 + i % 3].request(line, REQ_READ_UNIQUE, 1'b1, env.now);
        env.wait_quiet();
      end

      tb_log::info("line in O with a pending Upgrade, peer ReadUnique queued behind it");
      for (int i = 0; i < 4; i++) begin
        line = line_at(27'hE110 + i, 24 + i);
        void'(store(addr_at(line, 0), 8'hFF, "make M"));
        env.wait_quiet();
        peer_take(1, line, REQ_READ_SHARED);
        void'(store(addr_at(line, 2), 8'hFF, "upgrade"));
        void'(load(addr_at(line, 2), 8'hFF, "merged load"));
        env.wait_cycles(4 + i * 3);
        env.peers[2].request(line, REQ_READ_UNIQUE, 1'b1, env.now);
        env.wait_quiet();
      end

      tb_log::info("all MSHRs busy, then load and store to one dword");
      for (int i = 0; i < 8; i++) void'(load(addr_at(line_at(27'hE200 + i, 30 + i), 0), 8'hFF, "fill MSHRs"));
      line = line_at(27'hE210, 40);
      void'(load(addr_at(line, 3), 8'hFF, "load"));
      void'(store(addr_at(line, 3), 8'hFF, "younger store"));
      void'(load(addr_at(line, 3), 8'hFF, "load after store"));
      env.wait_quiet();

      tb_log::info("store, load, store to one dword of a missing line");
      for (int gap = 0; gap < 6; gap++) begin
        line = line_at(27'hE300 + gap, 44 + gap);
        void'(store(addr_at(line, 5), 8'h0F, "first store"));
        void'(load(addr_at(line, 5), 8'hFF, "load between"));
        cfg.core_gap_percent = gap * 15;
        void'(store(addr_at(line, 5), 8'hFF, "second store"));
        void'(load(addr_at(line, 5), 8'hFF, "load after"));
        env.wait_quiet();
      end
      cfg.core_gap_percent = 0;

      tb_log::info("SnpInvalid while the cache's own ReadUnique is held in the cache");
      line = line_at(27'hE400, 50);
      cfg.hold_req_credits = 1'b1;
      for (int i = 0; i < int'(cfg.req_credits); i++) begin
        access = load(addr_at(line_at(27'hE410 + i, 51 + i % 8), 0), 8'hFF, "use credit");
        wait_done(access);
      end
      void'(store(addr_at(line, 0), 8'hFF, "store miss"));
      env.wait_cycles(20);
      begin
        int unsigned count_before;
        count_before = responses(SNP_INVALID, SRSP_INVALID);
        probe(line, SNP_INVALID);
        expect_response(count_before, SNP_INVALID, SRSP_INVALID, "SnpInvalid during own ReadUnique");
      end
      cfg.hold_req_credits = 1'b0;
      env.wait_quiet();

      tb_log::info("victim buffer full, store to the line in a reserved victim way");
      for (int set = 0; set < 5; set++)
        for (int way = 0; way < 4; way++) void'(store(addr_at(line_at(27'hE500 + way, 60 + set), 0), 8'hFF, "fill set"));
      env.wait_quiet();
      cfg.hold_req_credits = 1'b1;
      for (int i = 0; i < int'(cfg.req_credits); i++) begin
        access = load(addr_at(line_at(27'hE600 + i, 70 + i % 8), 0), 8'hFF, "use credit");
        wait_done(access);
      end
      for (int set = 0; set < 5; set++) void'(load(addr_at(line_at(27'hE510, 60 + set), 0), 8'hFF, "evict"));
      env.wait_cycles(40);
      for (int way = 0; way < 4; way++) void'(store(addr_at(line_at(27'hE500 + way, 64), 1), 8'hFF, "store to way"));
      env.wait_cycles(40);
      cfg.hold_req_credits = 1'b0;
      env.wait_quiet();
      env.final_readback();
    endtask

    // Register access helpers
    task write_reg(bit [11:0] addr, bit [31:0] data, bit expect_error = 1'b0);
      bit error;
      env.apb_write(addr, data, error);
      tb_log::check(error == expect_error, $sformatf("APB write of %h to %h: PSLVERR %0b, expected %0b",
                    data, addr, error, expect_error));
    endtask

    task read_reg(bit [11:0] addr, output bit [31:0] data, input bit expect_error = 1'b0);
      bit error;
      env.apb_read(addr, data, error);
      tb_log::check(error == expect_error, $sformatf("APB read of %h: PSLVERR %0b, expected %0b", addr,
                    error, expect_error));
    endtask

    task expect_reg(bit [11:0] addr, bit [31:0] mask, bit [31:0] expected, string what);
      bit [31:0] data;
      read_reg(addr, data);
      tb_log::check((data & mask) == expected, $sformatf("%s: register %h reads %h, expected %h under mask %h",
                    what, addr, data, expected, mask));
    endtask

    // Poll STATUS until it reads a value, within a number of cycles
    task wait_status(bit [31:0] expected, int unsigned limit, string what);
      bit [31:0]       data;
      longint unsigned start;
      start = env.now;
      forever begin
        read_reg(REG_STATUS, data);
        if (data == expected) break;
        if (env.now - start > limit) begin
          tb_log::fail($sformatf("%s: STATUS still reads %h after %0d cycles, expected %h", what, data,
                       limit, expected));
          break;
        end
        env.wait_cycles(10);
      end
    endtask

    // Poll STATUS back to back until it reads a value, and collect every bit it showed
    task watch_status(bit [31:0] expected, int unsigned limit, string what, output bit [31:0] seen);
      bit [31:0]       data;
      longint unsigned start;
      start = env.now;
      seen = '0;
      forever begin
        read_reg(REG_STATUS, data);
        seen |= data;
        if (data == expected) break;
        if (env.now - start > limit) begin
          tb_log::fail($sformatf("%s: STATUS still reads %h after %0d cycles, expected %h", what, data,
                       limit, expected));
          break;
        end
      end
    endtask

    // registers: map, access errors, commands and sticky errors
    task registers();
      bit [31:0] data;
      line_addr_t line;
      core_access access;
      dat_flit_t flit;
      while (!vif.l1d_link_up) @(negedge vif.clk);
      expect_reg(REG_STATUS, '1, STATUS_ATTACHING | STATUS_BUSY, "STATUS before AttachAck");
      bring_up();
      expect_reg(REG_ID, '1, 32'hBB1D_0100, "ID");
      expect_reg(REG_STATUS, '1, STATUS_ATTACHED, "STATUS when attached");
      expect_reg(REG_CTRL, '1, 32'h0, "CTRL after reset");
      expect_reg(REG_ERROR, '1, 32'h0, "ERROR after reset");

      tb_log::info("CTRL fields and byte strobes");
      write_reg(REG_CTRL, 32'hFFFF_FFFF);
      expect_reg(REG_CTRL, '1, 32'h0000_1F01, "CTRL reserved bits");
      begin
        bit error;
        env.apb_write(REG_CTRL, 32'h0, error, 4'b0001);
        tb_log::check(!error, "CTRL write with one strobe");
      end
      expect_reg(REG_CTRL, '1, 32'h0000_1F00, "CTRL after a write of byte 0");
      write_reg(REG_CTRL, 32'h0);

      tb_log::info("access errors");
      read_reg(12'h018, data, 1'b1);
      write_reg(12'h018, 32'h1, 1'b1);
      read_reg(12'h002, data, 1'b1);
      read_reg(12'h134, data, 1'b1);
      read_reg(12'hFFC, data, 1'b1);
      write_reg(REG_ID, 32'h1234);
      expect_reg(REG_ID, '1, 32'hBB1D_0100, "ID after a write");
      read_reg(REG_CMD, data);
      tb_log::check(data == 0, "CMD reads zero");
      write_reg(REG_CMD, CMD_ATTACH, 1'b1);
      write_reg(REG_CMD, CMD_FLUSH | CMD_POWER_DOWN, 1'b1);
      write_reg(REG_CMD, 32'h0);
      expect_reg(REG_STATUS, '1, STATUS_ATTACHED, "STATUS after rejected commands");

      tb_log::info("sticky errors and the interrupt");
      access = new(OP_STORE, addr_at(line_at(27'hA800, 3), 0), 8'h00, 64'h1);
      access.expect_err = 1'b1;
      env.core.push(access);
      env.wait_quiet();
      expect_reg(REG_ERROR, '1, 32'h1 << ERROR_STORE_STROBE, "ERROR after a store without strobes");
      tb_log::check(!vif.irq, "interrupt without an enable");
      write_reg(REG_CTRL, 32'h1 << (8 + ERROR_STORE_STROBE));
      env.wait_cycles(2);
      tb_log::check(vif.irq, "interrupt with STORE_STROBE enabled");
      write_reg(REG_ERROR, 32'h1 << ERROR_STORE_STROBE);
      env.wait_cycles(2);
      tb_log::check(!vif.irq, "interrupt after the clear");
      expect_reg(REG_ERROR, '1, 32'h0, "ERROR after the clear");

      flit = '0;
      flit.msg = DAT_EVICT_ACK;
      flit.txn = 4'd10;
      env.home.inject_dat(flit, env.now);
      env.wait_quiet();
      expect_reg(REG_ERROR, '1, 32'h1 << ERROR_DAT_UNEXPECTED, "ERROR after an unexpected DAT flit");
      write_reg(REG_ERROR, '1);

      cfg.error_fill_percent = 100;
      line = line_at(27'hA801, 4);
      access = load(addr_at(line, 0), 8'hFF, "error fill");
      access.expect_err = 1'b1;
      env.wait_quiet();
      cfg.error_fill_percent = 0;
      expect_reg(REG_ERROR, '1, 32'h1 << ERROR_FILL_ERROR, "ERROR after an error fill");
      write_reg(REG_CTRL, 32'h1 << (8 + ERROR_FILL_ERROR));
      env.wait_cycles(2);
      tb_log::check(vif.irq, "interrupt with FILL_ERROR enabled");
      write_reg(REG_ERROR, '1);
      write_reg(REG_CTRL, 32'h0);

      cfg.evict_ack_error_percent = 100;
      for (int i = 0; i < 6; i++) void'(store(addr_at(line_at(27'hA810 + i, 5), 0), 8'hFF, "evict"));
      env.wait_quiet();
      cfg.evict_ack_error_percent = 0;
      expect_reg(REG_ERROR, 32'h1 << ERROR_EVICT_ACK_ERROR, 32'h1 << ERROR_EVICT_ACK_ERROR,
                 "ERROR after an EvictAck with error");
      write_reg(REG_ERROR, '1);
      expect_reg(REG_ERROR, '1, 32'h0, "ERROR after clearing all");
      env.final_readback();
    endtask

    // Event counters against the testbench's own counts
    task read_counters(output bit [31:0] values[13]);
      for (int i = 0; i < 13; i++) read_reg(REG_COUNT + 12'(4 * i), values[i]);
    endtask

    task counters();
      bit [31:0]   values[13];
      int unsigned loads_before;
      int unsigned stores_before;
      int unsigned snoops_before;
      int unsigned data_before;
      int unsigned writebacks_before;
      int unsigned cleans_before;
      int unsigned flits_before;
      bring_up();
      void'(load(addr_at(line_at(27'hA900, 1), 0), 8'hFF, "warm"));
      env.wait_quiet();
      write_reg(REG_COUNT_CLEAR, 32'h1FFF);
      read_counters(values);
      foreach (values[i]) tb_log::check(values[i] == 0, $sformatf("counter %0d reads %0d after the clear", i, values[i]));

      loads_before = env.core.accepted[OP_LOAD];
      stores_before = env.core.accepted[OP_STORE];
      snoops_before = env.monitor.snoops;
      data_before = env.monitor.data_snoops;
      writebacks_before = env.home.requests[REQ_WRITEBACK_DIRTY];
      cleans_before = env.home.requests[REQ_EVICT_CLEAN];
      flits_before = env.home.fill_flits_sent;
      for (int i = 0; i < 200; i++) begin
        line_addr_t line;
        line = line_at(27'hA900 + rng.below(10), 1 + rng.below(2));
        if (rng.chance(60)) void'(load(addr_at(line, rng.below(8)), 8'hFF, "count"));
        else void'(store(addr_at(line, rng.below(8)), 8'hFF, "count"));
      end
      env.wait_quiet();
      for (int i = 0; i < 6; i++) peer_take(1 + i % 3, line_at(27'hA900 + i, 1), i % 2 == 0 ? REQ_READ_SHARED : REQ_READ_UNIQUE);
      env.wait_quiet();
      read_counters(values);
      tb_log::check(values[COUNT_LOAD] == env.core.accepted[OP_LOAD] - loads_before, $sformatf(
                    "LOAD counter %0d, loads accepted %0d", values[COUNT_LOAD], env.core.accepted[OP_LOAD] - loads_before));
      tb_log::check(values[COUNT_STORE] == env.core.accepted[OP_STORE] - stores_before, $sformatf(
                    "STORE counter %0d, stores accepted %0d", values[COUNT_STORE], env.core.accepted[OP_STORE] - stores_before));
      tb_log::check(values[COUNT_SNOOP] == env.monitor.snoops - snoops_before, $sformatf(
                    "SNOOP counter %0d, snoops sent %0d", values[COUNT_SNOOP], env.monitor.snoops - snoops_before));
      tb_log::check(values[COUNT_SNOOP_DATA] == env.monitor.data_snoops - data_before, $sformatf(
                    "SNOOP_DATA counter %0d, data responses %0d", values[COUNT_SNOOP_DATA], env.monitor.data_snoops - data_before));
      tb_log::check(values[COUNT_WRITEBACK] == env.home.requests[REQ_WRITEBACK_DIRTY] - writebacks_before, $sformatf(
                    "WRITEBACK counter %0d, WriteBackDirty received %0d", values[COUNT_WRITEBACK],
                    env.home.requests[REQ_WRITEBACK_DIRTY] - writebacks_before));
      tb_log::check(values[COUNT_EVICT_CLEAN] == env.home.requests[REQ_EVICT_CLEAN] - cleans_before, $sformatf(
                    "EVICT_CLEAN counter %0d, EvictClean received %0d", values[COUNT_EVICT_CLEAN],
                    env.home.requests[REQ_EVICT_CLEAN] - cleans_before));
      tb_log::check(values[COUNT_FILL_FLIT] == env.home.fill_flits_sent - flits_before, $sformatf(
                    "FILL_FLIT counter %0d, fill flits sent %0d", values[COUNT_FILL_FLIT], env.home.fill_flits_sent - flits_before));
      tb_log::check(values[COUNT_LOAD_HIT] <= values[COUNT_LOAD], "LOAD_HIT counter above LOAD");
      tb_log::check(values[COUNT_PHASED_LOAD] <= values[COUNT_LOAD_HIT], "PHASED_LOAD counter above LOAD_HIT");
      tb_log::info($sformatf("counters: LOAD %0d LOAD_HIT %0d MISS %0d PHASED %0d BANK_READ %0d MSHR_FULL %0d",
                   values[COUNT_LOAD], values[COUNT_LOAD_HIT], values[COUNT_MISS], values[COUNT_PHASED_LOAD],
                   values[COUNT_LOAD_BANK_READ], values[COUNT_MSHR_FULL]));
      env.final_readback();
    endtask

    // flush: FLUSH with misses in flight and snoops arriving
    task flush();
      bring_up();
      cfg.peer_percent = 10;
      for (int round = 0; round < 3; round++) begin
        make_pools(16, 24, 2, 27'hA000 + round * 27'h80);
        env.core.stream_remaining = 100000;
        env.wait_cycles(rng.range(400, 1200));
        tb_log::info($sformatf("FLUSH %0d with traffic in flight", round));
        write_reg(REG_CMD, CMD_FLUSH);
        env.core.paused = 1'b1;
        env.core.stream_remaining = 0;
        expect_reg(REG_STATUS, STATUS_FLUSHING, STATUS_FLUSHING, "STATUS during the flush");
        wait_status(STATUS_ATTACHED, 10000, "end of flush");
        tb_log::check(!env.home.core_holds_any(), "the home still records lines of the cache after the flush");
        write_reg(REG_CMD, CMD_FLUSH);
        wait_status(STATUS_ATTACHED, 10000, "second flush");
        env.core.paused = 1'b0;
        env.stop_peers();
        env.wait_quiet();
      end
      env.final_readback();
    endtask

    // power_down: POWER_DOWN in mid-traffic, a snoop while detached, then ATTACH, and last a
    // POWER_DOWN followed by a reset and wake
    task power_down();
      core_access access;
      int unsigned responses_before;
      bit [31:0] seen;
      bring_up();
      cfg.peer_percent = 10;
      for (int round = 0; round < 2; round++) begin
        make_pools(16, 24, 2, 27'hA400 + round * 27'h80);
        env.core.stream_remaining = 100000;
        env.wait_cycles(rng.range(400, 1200));
        tb_log::info($sformatf("POWER_DOWN %0d with traffic in flight", round));
        write_reg(REG_CMD, CMD_POWER_DOWN);
        env.core.paused = 1'b1;
        env.core.stream_remaining = 0;
        watch_status(STATUS_DETACHED, 10000, "power-down", seen);
        tb_log::check((seen & STATUS_FLUSHING) != 0, "STATUS never read FLUSHING during power-down");
        tb_log::check((seen & STATUS_DETACHING) != 0, "STATUS never read DETACHING during power-down");
        tb_log::check(vif.pwr_down_ready, "power-down-ready low after DetachAck");
        tb_log::check(!env.home.core_attached, "home did not see Detach");
        env.stop_peers();
        env.wait_fabric_quiet();

        tb_log::info("snoop while detached");
        env.home.snoop_detached_allowed = 1'b1;
        responses_before = responses(SNP_INVALID, SRSP_INVALID);
        probe(line_at(27'hA4F0, 9), SNP_INVALID);
        expect_response(responses_before, SNP_INVALID, SRSP_INVALID, "SnpInvalid while detached");
        env.home.snoop_detached_allowed = 1'b0;
        expect_reg(REG_ERROR, 32'h1 << ERROR_SNOOP_DETACHED, 32'h1 << ERROR_SNOOP_DETACHED,
                   "ERROR after a snoop while detached");
        write_reg(REG_ERROR, '1);

        access = load(addr_at(line_at(27'hA4F1, 9), 0), 8'hFF, "load while detached");
        env.core.paused = 1'b0;
        env.wait_cycles(50);
        tb_log::check(!access.accepted, "core port accepted a load while detached");
        write_reg(REG_CMD, CMD_FLUSH, 1'b1);
        write_reg(REG_CMD, CMD_ATTACH);
        wait_status(STATUS_ATTACHED, 1000, "attach");
        tb_log::check(!vif.pwr_down_ready, "power-down-ready high after ATTACH");
        wait_done(access);
        env.wait_quiet();
      end

      // Power down, then reset and wake; the home holds every line, so nothing is forgotten
      tb_log::info("POWER_DOWN, then reset and wake");
      make_pools(16, 24, 2, 27'hA600);
      env.core.stream_remaining = 100000;
      env.wait_cycles(rng.range(400, 1200));
      write_reg(REG_CMD, CMD_POWER_DOWN);
      env.core.paused = 1'b1;
      env.core.stream_remaining = 0;
      wait_status(STATUS_DETACHED, 10000, "power-down before reset");
      env.stop_peers();
      env.wait_fabric_quiet();
      env.assert_reset(rng.range(1, 6));
      wait (vif.rst_n);
      env.core.paused = 1'b0;
      bring_up();
      env.wait_quiet();
      env.final_readback();
    endtask

    // Pools for the random tests
    function void make_pools(int unsigned shared_count, int unsigned private_count,
                             int unsigned atomic_count, int unsigned tag_base);
      line_addr_t  pool[$];
      int unsigned sets;

      // Spread shared and private lines over a few sets, about six lines a set, so that shared
      // lines are evicted too
      sets = (shared_count + private_count) / 6;
      if (sets < 2) sets = 2;
      for (int i = 0; i < int'(shared_count); i++)
        env.core.shared_lines.push_back(line_at(tag_base + i, 12 + i % sets));
      for (int i = 0; i < int'(private_count); i++)
        env.core.private_lines.push_back(line_at(tag_base + 64 + i, 12 + (i + 1) % sets));
      for (int i = 0; i < int'(atomic_count); i++) begin
        line_addr_t line;
        line = line_at(tag_base + 32 + i, 90 + i);
        env.core.atomic_lines.push_back(line);
        env.coherence.add_shadow_line(line);
      end
      pool = env.core.shared_lines;
      foreach (env.core.atomic_lines[i]) pool.push_back(env.core.atomic_lines[i]);
      env.set_peers(cfg.peer_percent, pool);
    endfunction

    // Run the soak length, so that a soak failure can be repeated from the test list
    bit long_stream = 1'b0;
    localparam int unsigned LONG_STREAM_LENGTH = 20000;

    task run_stream(int unsigned count);
      int unsigned rounds;
      if (long_stream) count = LONG_STREAM_LENGTH;
      // Let +stream_length set the length of every stream, for the soak runs
      void'($value$plusargs("stream_length=%d", count));
      env.core.stream_remaining = count;
      rounds = 0;
      while (env.core.stream_remaining != 0) begin
        env.wait_cycles(500);
        tb_log::info($sformatf("%0d accesses left, %0d loads checked", env.core.stream_remaining,
                     env.coherence.loads_checked));
        if (++rounds % 4 == 0) env.spot_check(16);
      end
    endtask

    // peers: contention on a few shared lines
    task peers();
      cfg.srsp_credits = 12;
      bring_up();
      cfg.peer_percent = 25;
      cfg.shuffle_beats = 1'b1;
      make_pools(8, 8, 2, 27'h7000);
      credit_holds = 1'b1;
      fork
        hold_credits_now_and_then();
      join_none
      run_stream(3000);
      credit_holds = 1'b0;
      cfg.hold_req_credits = 1'b0;
      env.stop_peers();
      env.wait_quiet();
      tb_log::info($sformatf("peers: %0d loads, %0d stores, %0d snoops; home: %0d stale evictions, %0d Upgrades answered with a Fill",
                   env.peers[1].loads + env.peers[2].loads + env.peers[3].loads,
                   env.peers[1].stores + env.peers[2].stores + env.peers[3].stores,
                   env.peers[1].snoops + env.peers[2].snoops + env.peers[3].snoops,
                   env.home.stale_evictions, env.home.upgrade_fills));
      env.final_readback();
    endtask

    // Hold the REQ credits for a while now and then, so that evictions wait in the victim buffer
    // while peers snoop their lines
    task hold_credits_now_and_then();
      while (credit_holds) begin
        env.wait_cycles(rng.range(500, 1500));
        cfg.hold_req_credits = credit_holds;
        env.wait_cycles(rng.range(50, 200));
        cfg.hold_req_credits = 1'b0;
      end
    endtask

    // random: mixed traffic with backpressure on every channel
    task random_traffic();
      bring_up();
      cfg.backpressure(6, 20);
      cfg.core_gap_percent = 20;
      cfg.shuffle_beats = 1'b1;
      cfg.interleave_percent = 30;
      cfg.grant_modified_percent = 30;
      cfg.peer_percent = 8;
      cfg.probe_percent = 2;
      cfg.probe_after_evict_percent = 30;
      make_pools(24, 32, 4, 27'h7100);
      for (int i = 0; i < 64; i++) env.home.probe_lines.push_back(line_at(27'h7200 + i, i));
      foreach (env.core.shared_lines[i]) env.home.probe_lines.push_back(env.core.shared_lines[i]);
      credit_holds = 1'b1;
      fork
        hold_credits_now_and_then();
      join_none
      run_stream(6000);
      credit_holds = 1'b0;
      cfg.hold_req_credits = 1'b0;
      cfg.probe_percent = 0;
      cfg.probe_after_evict_percent = 0;
      env.stop_peers();
      env.wait_quiet();
      env.final_readback();
    endtask

    // Programs for the bank-enable figure
    task pointer_chase(line_addr_t base, int unsigned nodes, int unsigned steps);
      int unsigned order[$];
      paddr_t      node_addr[$];
      core_access  access;
      for (int i = 0; i < int'(nodes); i++) order.push_back(i);
      for (int i = int'(nodes) - 1; i > 0; i--) begin
        int unsigned j;
        int unsigned swap;
        j = rng.below(i + 1);
        swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
      for (int i = 0; i < int'(nodes); i++)
        node_addr.push_back(addr_at(base + order[i], rng.below(8)));
      for (int i = 0; i < int'(nodes); i++) begin
        paddr_t next;
        next = node_addr[(i + 1) % nodes];
        for (int b = 0; b < 8; b++) env.coherence.add_preload(node_addr[i] + b, next[b*8+:8]);
      end
      access = load(node_addr[0], 8'hFF, "chase");
      for (int i = 1; i < int'(steps); i++) begin
        access = new(OP_LOAD, '0, 8'hFF);
        access.chase = 1'b1;
        access.label = "chase";
        env.core.push(access);
      end
      env.wait_quiet();
    endtask

    task stack_program(line_addr_t base, int unsigned calls);
      paddr_t      top;
      paddr_t      sp;
      int unsigned frames[$];
      top = addr_at(base + 32, 0);
      sp = top;
      for (int call = 0; call < int'(calls); call++) begin
        if (frames.size() < 6 && (frames.size() == 0 || rng.chance(55))) begin
          int unsigned size;
          size = rng.range(4, 12);
          sp -= size * 8;
          frames.push_back(size);
          for (int i = 0; i < int'(size); i++) void'(store(sp + i * 8, 8'hFF, "push"));
          repeat (rng.range(2, 8)) begin
            paddr_t local_addr;
            local_addr = sp + rng.below(size) * 8;
            if (rng.chance(70)) void'(load(local_addr, env.core.random_strobes(), "local"));
            else void'(store(local_addr, env.core.random_strobes(), "local"));
          end
        end else begin
          int unsigned size;
          size = frames.pop_back();
          for (int i = 0; i < int'(size); i++) void'(load(sp + i * 8, 8'hFF, "pop"));
          sp += size * 8;
        end
        if (env.core.to_issue.size() > 64) env.wait_core_done();
      end
      env.wait_quiet();
    endtask

    task streaming_program(line_addr_t base, int unsigned lines);
      for (int i = 0; i < int'(lines); i++) begin
        for (int d = 0; d < 8; d += 2) void'(load(addr_at(base + i, d), 8'hFF, "stream"));
        if (env.core.to_issue.size() > 256) @(negedge vif.clk);
      end
      env.wait_quiet();
    endtask

    // Bank read enables per load over one program
    function real enables_per_load(longint unsigned reads, int unsigned loads);
      return loads == 0 ? 0.0 : real'(reads) / real'(loads);
    endfunction

    task bank_enables();
      real         figures[3];
      string       names[3];
      longint unsigned reads_before;
      int unsigned loads_before;
      bring_up();
      tb_log::check(vif.probes_connected, "array probes are not connected (bb_l1d_tb_paths.svh)");
      names[0] = "pointer-chase";
      names[1] = "stack-heavy";
      names[2] = "streaming";
      for (int program_index = 0; program_index < 3; program_index++) begin
        if (program_index == 2) begin
          tb_log::info("clearing the cache of dirty lines before streaming");
          streaming_program(line_at(27'h9000, 0), 640);
        end
        env.wait_quiet();
        reads_before = vif.data_read_count;
        loads_before = env.core.accepted[OP_LOAD];
        tb_log::info($sformatf("running the %s program", names[program_index]));
        case (program_index)
          0: pointer_chase(line_at(27'h8000, 0), 512, 2048);
          1: stack_program(line_at(27'h8800, 0), 1500);
          default: streaming_program(line_at(27'hA000, 0), 1024);
        endcase
        figures[program_index] = enables_per_load(vif.data_read_count - reads_before,
                                                  env.core.accepted[OP_LOAD] - loads_before);
        tb_log::figure($sformatf("%s bank read enables per load", names[program_index]),
                       figures[program_index], "", "report", 0.0, vif.probes_connected);
      end
      tb_log::figure("average bank read enables per load", (figures[0] + figures[1] + figures[2]) / 3.0,
                     "", "<=", 1.15, vif.probes_connected);
    endtask

    // Fill-link utilization while streaming 4 loads per line
    task stream_bandwidth();
      real utilization;
      bring_up();
      cfg.fill_latency = 40;
      cfg.evict_ack_latency = 16;
      stream_utilization(line_at(27'hC000, 0), 2048, utilization);
      tb_log::figure("fill link utilization, 16-cycle eviction ack", utilization * 100.0, "%", ">=", 85.0);
      cfg.evict_ack_latency = 40;
      stream_utilization(line_at(27'hE000, 0), 2048, utilization);
      tb_log::figure("fill link utilization, 40-cycle eviction ack", utilization * 100.0, "%", "report", 0.0);
    endtask

    // Fill data flits per cycle between the middle 80% of the line fills
    task automatic stream_utilization(line_addr_t base, int unsigned lines, output real utilization);
      int unsigned     low;
      int unsigned     high;
      longint unsigned first;
      longint unsigned last;
      int unsigned     flits;
      env.wait_quiet();
      env.home.fills.delete();
      env.home.fill_flit_cycles.delete();
      env.home.record_fills = 1'b1;
      tb_log::info($sformatf("streaming %0d KiB, fill latency %0d, eviction ack %0d", lines / 16,
                   cfg.fill_latency, cfg.evict_ack_latency));
      streaming_program(base, lines);
      env.home.record_fills = 1'b0;
      utilization = 0.0;
      if (env.home.fills.size() < 20) begin
        tb_log::fail($sformatf("only %0d fills recorded while streaming", env.home.fills.size()));
        return;
      end
      low = env.home.fills.size() / 10;
      high = env.home.fills.size() - 1 - env.home.fills.size() / 10;
      first = env.home.fills[low].first_flit;
      last = env.home.fills[high].last_flit;
      flits = 0;
      foreach (env.home.fill_flit_cycles[i])
        if (env.home.fill_flit_cycles[i] >= first && env.home.fill_flit_cycles[i] <= last) flits++;
      utilization = last > first ? real'(flits) / real'(last - first + 1) : 0.0;
      tb_log::info($sformatf("%0d fill flits in cycles %0d to %0d", flits, first, last));
    endtask

    // Snoop-filter share and snoop latencies
    task snoop_measure();
      real share;
      cfg.srsp_credits = 16;
      bring_up();
      tb_log::check(vif.probes_connected, "array probes are not connected (bb_l1d_tb_paths.svh)");
      tb_log::info("snoops that return data");
      for (int i = 0; i < 32; i++) begin
        line_addr_t line;
        line = line_at(27'hB000 + i, i);
        void'(store(addr_at(line, i % 8), 8'hFF, "make M"));
        env.wait_quiet();
        peer_take(1 + i % 3, line, i % 2 == 0 ? REQ_READ_SHARED : REQ_READ_UNIQUE);
      end
      tb_log::info("snoops that hit lines in E or S");
      for (int i = 0; i < 16; i++) begin
        line_addr_t line;
        line = line_at(27'hB040 + i, i);
        void'(load(addr_at(line, 0), 8'hFF, "make E"));
        env.wait_quiet();
        peer_take(1 + i % 3, line, REQ_READ_SHARED);
        peer_take(1 + (i + 1) % 3, line, REQ_READ_UNIQUE);
      end
      tb_log::info("snoops of lines the cache does not hold, core idle");
      env.wait_quiet();
      env.monitor.miss_snoops = 0;
      env.monitor.miss_filtered = 0;
      for (int i = 0; i < 256; i++) env.home.probe_lines.push_back(line_at(27'hB100 + i, i % 128));
      cfg.probe_percent = 30;
      while (env.monitor.miss_snoops < 500) env.wait_cycles(100);
      cfg.probe_percent = 0;
      env.wait_quiet();
      share = env.monitor.miss_snoops == 0 ? 0.0 :
              100.0 * real'(env.monitor.miss_filtered) / real'(env.monitor.miss_snoops);
      if (cfg.snoop_filter_en)
        tb_log::figure("missing snoops with no main tag access", share, "%", ">=", 95.0,
                       vif.probes_connected);
      else
        tb_log::figure("missing snoops with no main tag access (no snoop filter)", share, "%", "report",
                       0.0, vif.probes_connected);
      tb_log::figure("maximum snoop latency on a miss", real'(env.monitor.max_miss_latency), "cycles",
                     "<=", 4.0);
      tb_log::figure("maximum snoop latency with data", real'(env.monitor.max_data_latency), "cycles",
                     "<=", 14.0);
      tb_log::figure("maximum snoop latency on a hit without data", real'(env.monitor.max_hit_latency),
                     "cycles", "<=", 6.0);
      env.final_readback();
    endtask

    // clock_gating: fixed traffic for comparing the port trace of the clock-gating builds, with
    // CTRL.CLOCK_OVERRIDE set after every attach under +clock_override
    task clock_gating();
      bit [31:0] control;
      control = $test$plusargs("clock_override") ? 32'h1 : 32'h0;
      tb_log::info($sformatf("CTRL.CLOCK_OVERRIDE %0d", control[0]));
      bring_up();
      write_reg(REG_CTRL, control);
      cfg.peer_percent = 10;

      // Run a random mix
      tb_log::info("random mix");
      make_pools(16, 24, 2, 27'hC000);
      run_stream(2000);
      env.stop_peers();
      env.wait_quiet();

      // Flush with traffic in flight
      tb_log::info("FLUSH with traffic in flight");
      make_pools(16, 24, 2, 27'hC100);
      env.core.stream_remaining = 100000;
      env.wait_cycles(600);
      write_reg(REG_CMD, CMD_FLUSH);
      env.core.paused = 1'b1;
      env.core.stream_remaining = 0;
      wait_status(STATUS_ATTACHED, 10000, "end of flush");
      env.core.paused = 1'b0;
      env.stop_peers();
      env.wait_quiet();

      // Power down with traffic in flight, then wake
      tb_log::info("POWER_DOWN with traffic in flight, then ATTACH");
      make_pools(16, 24, 2, 27'hC200);
      env.core.stream_remaining = 100000;
      env.wait_cycles(700);
      write_reg(REG_CMD, CMD_POWER_DOWN);
      env.core.paused = 1'b1;
      env.core.stream_remaining = 0;
      wait_status(STATUS_DETACHED, 10000, "power-down");
      env.stop_peers();
      env.wait_fabric_quiet();
      env.wait_cycles(40);
      write_reg(REG_CMD, CMD_ATTACH);
      wait_status(STATUS_ATTACHED, 1000, "attach after power-down");
      env.core.paused = 1'b0;
      env.wait_quiet();

      // Reset in mid-traffic
      tb_log::info("reset in mid-traffic");
      make_pools(16, 24, 2, 27'hC300);
      env.core.stream_remaining = 100000;
      env.wait_cycles(800);
      env.stop_peers();
      env.assert_reset(3);
      env.coherence.forget_all();
      env.core.shared_lines.delete();
      env.core.private_lines.delete();
      env.core.atomic_lines.delete();
      wait (vif.rst_n);
      bring_up();
      write_reg(REG_CTRL, control);
      env.wait_quiet();

      // Run a random mix after the reset
      tb_log::info("random mix after the reset");
      make_pools(16, 24, 2, 27'hC400);
      run_stream(1500);
      env.stop_peers();
      env.wait_quiet();
      env.final_readback();
    endtask

    // flush_closing_cycle: misses to the first sets presented at every offset around a
    // POWER_DOWN, so that one is accepted in the last cycle the port is ready. The walk must
    // leave no line behind when the block detaches.
    task flush_closing_cycle();
      int unsigned closing_accepts;
      bring_up();
      closing_accepts = 0;
      for (int offset = 0; offset < 5; offset++) begin
        core_access      accesses[$];
        longint unsigned last_ready;
        bit              detached;
        tb_log::info($sformatf("POWER_DOWN with misses presented %0d cycles after the write starts", offset));

        // Start the command and the misses together, and note the last cycle with the port
        // ready, read after the core has stepped
        detached = 1'b0;
        last_ready = 0;
        fork
          begin
            write_reg(REG_CMD, CMD_POWER_DOWN);
            wait_status(STATUS_DETACHED, 10000, "power-down");
            detached = 1'b1;
          end
          begin
            env.wait_cycles(offset);
            accesses.push_back(load(addr_at(line_at(27'hD000 + offset, 0), 1), 8'hFF, "load miss"));
            accesses.push_back(store(addr_at(line_at(27'hD100 + offset, 0), 2), 8'hFF, "store miss"));
            accesses.push_back(load(addr_at(line_at(27'hD200 + offset, 1), 3), 8'hFF, "load miss"));
          end
          while (!detached) begin
            @(negedge vif.clk);
            #1;
            if (vif.core_req_ready) last_ready = env.now;
          end
        join

        // Check the detached cache, then wake it
        tb_log::check(!env.home.core_holds_any(), $sformatf(
                      "offset %0d: the home still records lines of the cache after DetachAck", offset));
        foreach (accesses[i]) begin
          if (accesses[i].accepted && accesses[i].accept_cycle == last_ready) begin
            tb_log::info($sformatf("%s accepted in the last ready cycle", accesses[i].label));
            closing_accepts++;
          end
        end
        write_reg(REG_CMD, CMD_ATTACH);
        wait_status(STATUS_ATTACHED, 1000, "attach");
        env.wait_quiet();
        foreach (accesses[i]) tb_log::check(accesses[i].done, $sformatf("offset %0d: %s not done", offset,
                                                                     accesses[i].describe()));
      end
      tb_log::info($sformatf("%0d accesses accepted in the last ready cycle", closing_accepts));
      tb_log::check(closing_accepts != 0, "no access was accepted in the last ready cycle");
      env.final_readback();
    endtask

    `include "bb_l1d_tb_review.svh"
    `include "bb_l1d_tb_review3.svh"
    `include "bb_l1d_tb_review4.svh"
    `include "bb_l1d_tb_races.svh"
    `include "bb_l1d_tb_latency.svh"
    `include "bb_l1d_tb_regs.svh"
    `include "bb_l1d_tb_release.svh"
    `include "bb_l1d_tb_repairs.svh"
  endclass
endpackage
