// Register, counter, error and power sequence tests

    localparam bit [31:0] CTRL_FIELDS = 32'h0000_1F01;
    localparam bit [31:0] ERROR_FIELDS = 32'h0000_001F;
    localparam bit [31:0] STATUS_IDLE = STATUS_ATTACHED;
    localparam bit [31:0] STATUS_ATTACH_WAIT = STATUS_ATTACHING | STATUS_BUSY;
    localparam bit [31:0] STATUS_FLUSH_RUN = STATUS_ATTACHED | STATUS_FLUSHING | STATUS_BUSY;
    localparam bit [31:0] STATUS_DETACH_WAIT = STATUS_DETACHING | STATUS_BUSY;
    localparam int unsigned COUNTERS = 13;

    // Port figures that the counters are compared with
    typedef enum int unsigned {
      PORT_LOADS,
      PORT_STORES,
      PORT_REQUESTS,
      PORT_WRITEBACKS,
      PORT_CLEANS,
      PORT_FILL_FLITS,
      PORT_SNOOPS,
      PORT_DATA_RESPONSES,
      PORT_BANK_READS,
      PORT_UPGRADES,
      PORT_FIGURES
    } port_figure_e;

    bit [31:0]       count_expected[COUNTERS];
    bit              irq_high_seen;
    bit [31:0]       status_previous;
    longint          status_previous_edge;
    bit              ready_history[longint];
    bit              power_ready_history[longint];

    // Falling edges counted from time zero, the same in every process that samples at one edge
    function longint falling_edge();
      return longint'(($realtime - 12.5) / 12.5);
    endfunction

    // Record the outputs that STATUS reads are checked against, once per cycle
    task watch_outputs();
      forever begin
        @(negedge vif.clk);
        ready_history[falling_edge()] = vif.core_req_ready;
        power_ready_history[falling_edge()] = vif.pwr_down_ready;
        if (vif.irq) irq_high_seen = 1'b1;
      end
    endtask

    function void clear_seen();
      irq_high_seen = 1'b0;
    endfunction

    // APB access with a random PPROT and its wait states checked
    task reg_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                    output bit error, input bit [3:0] strb = 4'hF);
      int unsigned waits;
      env.apb_transfer(write, addr, wdata, strb, 3'(rng.below(8)), rdata, error, waits);
      tb_log::check(waits == 1, $sformatf("APB %s of %h took %0d wait states, expected 1",
                    write ? "write" : "read", addr, waits));
    endtask

    task reg_read(bit [11:0] addr, output bit [31:0] data, input bit expect_error = 1'b0);
      bit error;
      reg_access(1'b0, addr, '0, data, error);
      tb_log::check(error == expect_error, $sformatf("APB read of %h: PSLVERR %0b, expected %0b",
                    addr, error, expect_error));
      if (addr == REG_STATUS) check_status_fields(data);
    endtask

    task reg_write(bit [11:0] addr, bit [31:0] data, bit expect_error = 1'b0, bit [3:0] strb = 4'hF);
      bit [31:0] unused;
      bit        error;
      reg_access(1'b1, addr, data, unused, error, strb);
      tb_log::check(error == expect_error, $sformatf(
                    "APB write of %h to %h with strobes %b: PSLVERR %0b, expected %0b", data, addr,
                    strb, error, expect_error));
    endtask

    task reg_expect(bit [11:0] addr, bit [31:0] expected, string what);
      bit [31:0] data;
      reg_read(addr, data);
      tb_log::check(data == expected, $sformatf("%s: register %h reads %h, expected %h", what, addr,
                    data, expected));
    endtask

    // Check the rules that hold for every STATUS value
    function void check_status_fields(bit [31:0] data);
      int unsigned states;
      states = data[0] + data[1] + data[3] + data[4];
      tb_log::check(states == 1, $sformatf("STATUS %h: %0d of ATTACHING, ATTACHED, DETACHING, DETACHED set",
                    data, states));
      tb_log::check(!data[2] || data[1], $sformatf("STATUS %h: FLUSHING without ATTACHED", data));
      tb_log::check(data[5] == (data[0] | data[2] | data[3]), $sformatf(
                    "STATUS %h: BUSY differs from ATTACHING, FLUSHING or DETACHING", data));
      tb_log::check(data[31:6] == 0, $sformatf("STATUS %h: reserved bits set", data));
    endfunction

    // Read STATUS and check the outputs between this read and the one before, when both agree.
    // The window leaves out one cycle at each end, so that a skew of one cycle between the
    // register and an output is allowed.
    task status_step(output bit [31:0] data, input bit after_power_down);
      longint sample_edge;
      reg_read(REG_STATUS, data);
      sample_edge = falling_edge() - 1;
      if (data == status_previous) begin
        for (longint edge_index = status_previous_edge + 1; edge_index <= sample_edge - 2; edge_index++) begin
          if (!ready_history.exists(edge_index)) begin
            tb_log::fail($sformatf("no output sample at falling edge %0d", edge_index));
            break;
          end
          if (data != STATUS_IDLE)
            tb_log::check(!ready_history[edge_index], $sformatf("core port ready while STATUS read %h", data));
          if (data == STATUS_DETACHED && after_power_down)
            tb_log::check(power_ready_history[edge_index], "power-down-ready low while STATUS read DETACHED");
          else
            tb_log::check(!power_ready_history[edge_index], $sformatf(
                          "power-down-ready high while STATUS read %h", data));
        end
      end
      status_previous = data;
      status_previous_edge = sample_edge;
      for (longint edge_index = sample_edge; ready_history.exists(edge_index); edge_index--) begin
        ready_history.delete(edge_index);
        power_ready_history.delete(edge_index);
      end
    endtask

    // Poll STATUS until it reads a value, each reading one of an ordered list of phases
    task follow_phases(bit [31:0] phases[$], int unsigned limit, string what, bit after_power_down,
                       output bit [31:0] seen);
      bit [31:0]       data;
      int              phase;
      longint unsigned start;
      start = env.now;
      phase = 0;
      seen = '0;
      status_previous = '1;
      clear_seen();
      forever begin
        int found;
        status_step(data, after_power_down);
        seen |= data;
        found = -1;
        for (int i = phase; i < phases.size(); i++) if (phases[i] == data) found = i;
        if (found < 0) begin
          tb_log::fail($sformatf("%s: STATUS read %h, outside or behind the expected phases", what, data));
          break;
        end
        phase = found;
        if (phase == phases.size() - 1) break;
        if (env.now - start > limit) begin
          tb_log::fail($sformatf("%s: STATUS still reads %h after %0d cycles", what, data, limit));
          break;
        end
      end
    endtask

    function bit command_legal(bit [31:0] command, bit [31:0] status);
      if (command == CMD_FLUSH || command == CMD_POWER_DOWN) return status == STATUS_IDLE;
      if (command == CMD_ATTACH) return status == STATUS_DETACHED;
      return 1'b0;
    endfunction

    // Write an illegal command between two STATUS reads. It must be rejected when both reads agree.
    task reject_in_phase(bit [31:0] command, string what);
      bit [31:0] status_first;
      bit [31:0] status_second;
      bit [31:0] unused;
      bit        error;
      reg_read(REG_STATUS, status_first);
      reg_access(1'b1, REG_CMD, command, unused, error);
      reg_read(REG_STATUS, status_second);
      if (status_first != status_second) begin
        tb_log::info($sformatf("%s: STATUS moved from %h to %h around CMD %h, not checked", what,
                     status_first, status_second, command));
        return;
      end
      tb_log::check(!command_legal(command, status_first), $sformatf("%s: STATUS %h already allows CMD %h",
                    what, status_first, command));
      tb_log::check(error, $sformatf("%s: CMD %h accepted while STATUS read %h", what, command, status_first));
    endtask

    task reject_all_commands(string what);
      reject_in_phase(CMD_FLUSH, what);
      reject_in_phase(CMD_POWER_DOWN, what);
      reject_in_phase(CMD_ATTACH, what);
      reject_in_phase(CMD_FLUSH | CMD_ATTACH, what);
    endtask

    // Counters and the port figures they are compared with
    function void port_figures(output longint unsigned figures[PORT_FIGURES]);
      figures[PORT_LOADS] = env.core.accepted[OP_LOAD];
      figures[PORT_STORES] = env.core.accepted[OP_STORE];
      figures[PORT_REQUESTS] = env.home.requests[REQ_READ_SHARED] + env.home.requests[REQ_READ_UNIQUE] +
                               env.home.requests[REQ_UPGRADE] + env.home.requests[REQ_ATOMIC_UNCACHED];
      figures[PORT_WRITEBACKS] = env.home.requests[REQ_WRITEBACK_DIRTY];
      figures[PORT_CLEANS] = env.home.requests[REQ_EVICT_CLEAN];
      figures[PORT_FILL_FLITS] = env.home.fill_flits_sent;
      figures[PORT_SNOOPS] = env.monitor.snoops;
      figures[PORT_DATA_RESPONSES] = 0;
      for (int snoop = 0; snoop < 2; snoop++)
        figures[PORT_DATA_RESPONSES] += env.home.core_responses[snoop][SRSP_INVALID_DATA] +
                                        env.home.core_responses[snoop][SRSP_OWNED_DATA];
      figures[PORT_BANK_READS] = vif.data_read_count;
      figures[PORT_UPGRADES] = env.home.requests[REQ_UPGRADE];
    endfunction

    function bit [31:0] upgrades(longint unsigned start_figures[PORT_FIGURES]);
      return 32'(env.home.requests[REQ_UPGRADE] - start_figures[PORT_UPGRADES]);
    endfunction

    // Add what the ports saw since a snapshot to the expected counts
    function void add_port_counts(longint unsigned start_figures[PORT_FIGURES]);
      longint unsigned now_figures[PORT_FIGURES];
      port_figures(now_figures);
      count_expected[COUNT_LOAD] += 32'(now_figures[PORT_LOADS] - start_figures[PORT_LOADS]);
      count_expected[COUNT_STORE] += 32'(now_figures[PORT_STORES] - start_figures[PORT_STORES]);
      count_expected[COUNT_MISS] += 32'(now_figures[PORT_REQUESTS] - start_figures[PORT_REQUESTS]);
      count_expected[COUNT_WRITEBACK] += 32'(now_figures[PORT_WRITEBACKS] - start_figures[PORT_WRITEBACKS]);
      count_expected[COUNT_EVICT_CLEAN] += 32'(now_figures[PORT_CLEANS] - start_figures[PORT_CLEANS]);
      count_expected[COUNT_FILL_FLIT] += 32'(now_figures[PORT_FILL_FLITS] - start_figures[PORT_FILL_FLITS]);
      count_expected[COUNT_SNOOP] += 32'(now_figures[PORT_SNOOPS] - start_figures[PORT_SNOOPS]);
      count_expected[COUNT_SNOOP_DATA] += 32'(now_figures[PORT_DATA_RESPONSES] - start_figures[PORT_DATA_RESPONSES]);
      count_expected[COUNT_LOAD_BANK_READ] += 32'(now_figures[PORT_BANK_READS] - start_figures[PORT_BANK_READS]);
    endfunction

    task read_all_counters(output bit [31:0] values[COUNTERS]);
      for (int i = 0; i < COUNTERS; i++) reg_read(REG_COUNT + 12'(4 * i), values[i]);
    endtask

    // Compare every counter with its expected count, then continue from what was read
    task compare_counters(string phase, bit skip_bank_reads = 1'b0);
      bit [31:0] values[COUNTERS];
      read_all_counters(values);
      for (int i = 0; i < COUNTERS; i++) begin
        counter_e counter;
        counter = counter_e'(i);
        if (skip_bank_reads && counter == COUNT_LOAD_BANK_READ) continue;
        tb_log::check(values[i] == count_expected[i], $sformatf("%s: %s reads %0d, expected %0d", phase,
                      counter.name(), values[i], count_expected[i]));
      end
      tb_log::info($sformatf("%s: LOAD %0d STORE %0d LOAD_HIT %0d MISS %0d PHASED %0d BANK_READ %0d SNOOP %0d FILTERED %0d DATA %0d WB %0d CLEAN %0d FLITS %0d MSHR_FULL %0d",
                   phase, values[0], values[1], values[2], values[3], values[4], values[5], values[6],
                   values[7], values[8], values[9], values[10], values[11], values[12]));
      count_expected = values;
    endtask

    // Inject a DAT flit that matches no waiting transaction
    function void stray_dat(dat_msg_e msg, txn_id_t txn);
      dat_flit_t flit;
      flit = '0;
      flit.msg = msg;
      flit.txn = txn;
      env.home.inject_dat(flit, env.now);
    endfunction

    // regs_reset_values: reset values before the home link rises and after a warm reset, a
    // transfer during reset, and illegal commands while attaching
    task regs_reset_values();
      bit [31:0] values[COUNTERS];
      bit        pready_seen;
      cfg.link_up_delay = 300;
      env.wait_cycles(8);

      check_reset_values("after the first reset");
      tb_log::info("commands while attaching");
      reject_all_commands("attaching after reset");
      bring_up();
      reg_expect(REG_STATUS, STATUS_IDLE, "STATUS once attached");
      tb_log::check(!vif.pwr_down_ready, "power-down-ready high while attached");

      // Leave every register away from its reset value
      tb_log::info("registers away from their reset values");
      reg_write(REG_CTRL, CTRL_FIELDS);
      begin
        core_access access;
        access = new(OP_STORE, addr_at(line_at(27'h3C00, 5), 0), 8'h00, 64'h1);
        access.expect_err = 1'b1;
        env.core.push(access);
      end
      stray_dat(DAT_EVICT_ACK, 4'd9);
      for (int i = 0; i < 12; i++) begin
        line_addr_t line;
        line = line_at(27'h3C10 + i, 6 + i % 2);
        void'(load(addr_at(line, i % 8), 8'hFF, "count"));
        void'(store(addr_at(line, (i + 1) % 8), 8'hFF, "count"));
      end
      env.wait_quiet();
      reg_expect(REG_ERROR, (32'h1 << ERROR_STORE_STROBE) | (32'h1 << ERROR_DAT_UNEXPECTED),
                 "ERROR before the warm reset");
      env.wait_cycles(2);
      tb_log::check(vif.irq, "interrupt low with two enabled errors set");
      read_all_counters(values);
      tb_log::check(values[COUNT_LOAD] != 0 && values[COUNT_STORE] != 0, "no loads or stores counted");

      // Warm reset with dirty lines in the cache, and a CTRL write held through it
      tb_log::info("warm reset with a CTRL write held");
      env.assert_reset(8);
      env.coherence.forget_all();
      pready_seen = 1'b0;
      @(negedge vif.clk);
      vif.psel = 1'b1;
      vif.pwrite = 1'b1;
      vif.paddr = REG_CTRL;
      vif.pwdata = '1;
      vif.pstrb = 4'hF;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      repeat (4) begin
        @(negedge vif.clk);
        if (vif.pready) pready_seen = 1'b1;
        tb_log::check(!vif.irq && !vif.pwr_down_ready, "interrupt or power-down-ready high in reset");
      end
      tb_log::check(!vif.rst_n, "reset released before the held transfer was dropped");
      tb_log::check(!pready_seen, "PREADY high while in reset");
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      wait (vif.rst_n);
      env.wait_cycles(4);
      check_reset_values("after a warm reset");
      bring_up();

      // Reset while detached after POWER_DOWN
      tb_log::info("reset while detached");
      reg_write(REG_CMD, CMD_POWER_DOWN);
      wait_status(STATUS_DETACHED, 10000, "power-down");
      env.wait_cycles(2);
      tb_log::check(vif.pwr_down_ready, "power-down-ready low when detached");
      env.assert_reset(2);
      @(negedge vif.clk);
      tb_log::check(!vif.pwr_down_ready, "power-down-ready high in reset");
      wait (vif.rst_n);
      env.wait_cycles(4);
      check_reset_values("after a reset while detached");
      bring_up();
      reg_expect(REG_STATUS, STATUS_IDLE, "STATUS once attached again");
      env.wait_quiet();
      env.final_readback();
    endtask

    // Every register at its reset value, before the home link is up
    task check_reset_values(string when);
      bit [31:0] data;
      tb_log::check(!vif.home_link_up, $sformatf("%s: home link already up, the checks need it down", when));
      reg_expect(REG_ID, 32'hBB1D_0100, $sformatf("ID %s", when));
      reg_expect(REG_CTRL, 32'h0, $sformatf("CTRL %s", when));
      reg_read(REG_STATUS, data);
      tb_log::check(data == STATUS_ATTACH_WAIT, $sformatf(
                    "STATUS %s reads %h, the reset values of its fields give %h", when, data, STATUS_ATTACH_WAIT));
      reg_expect(REG_CMD, 32'h0, $sformatf("CMD %s", when));
      reg_expect(REG_ERROR, 32'h0, $sformatf("ERROR %s", when));
      reg_expect(REG_COUNT_CLEAR, 32'h0, $sformatf("COUNT_CLEAR %s", when));
      for (int i = 0; i < COUNTERS; i++) begin
        counter_e counter;
        counter = counter_e'(i);
        reg_expect(REG_COUNT + 12'(4 * i), 32'h0, $sformatf("%s %s", counter.name(), when));
      end
      tb_log::check(!vif.irq, $sformatf("interrupt high %s", when));
      tb_log::check(!vif.pwr_down_ready, $sformatf("power-down-ready high %s", when));
    endtask

    // regs_access: access types, reserved bits, byte strobes, wait states and PSLVERR over the map
    task regs_access();
      bit [31:0]   data;
      bit [31:0]   control;
      bit          error;
      int unsigned unmapped;
      line_addr_t  dirty_line;
      bring_up();

      // Every mapped offset reads without an error
      tb_log::info("mapped offsets");
      reg_expect(REG_ID, 32'hBB1D_0100, "ID");
      reg_expect(REG_CTRL, 32'h0, "CTRL");
      reg_expect(REG_STATUS, STATUS_IDLE, "STATUS");
      reg_expect(REG_CMD, 32'h0, "CMD");
      reg_expect(REG_ERROR, 32'h0, "ERROR");
      reg_expect(REG_COUNT_CLEAR, 32'h0, "COUNT_CLEAR");
      for (int i = 0; i < COUNTERS; i++) reg_read(REG_COUNT + 12'(4 * i), data);

      // Every other word offset, read and written
      tb_log::info("unmapped word offsets");
      unmapped = 0;
      for (int offset = 0; offset < 4096; offset += 4) begin
        if (offset <= 32'h014 || (offset >= 32'h100 && offset <= 32'h130)) continue;
        reg_read(12'(offset), data, 1'b1);
        reg_write(12'(offset), '1, 1'b1);
        unmapped++;
      end
      tb_log::info($sformatf("%0d unmapped word offsets read and written", unmapped));
      reg_expect(REG_CTRL, 32'h0, "CTRL after writes to unmapped offsets");
      reg_expect(REG_STATUS, STATUS_IDLE, "STATUS after writes to unmapped offsets");
      reg_expect(REG_ERROR, 32'h0, "ERROR after writes to unmapped offsets");

      // Unaligned offsets of every mapped register, with no effect on a write
      tb_log::info("unaligned offsets");
      dirty_line = line_at(27'h3D00, 9);
      void'(store(addr_at(dirty_line, 0), 8'hFF, "dirty"));
      begin
        core_access access;
        access = new(OP_STORE, addr_at(line_at(27'h3D01, 9), 1), 8'h00, 64'h1);
        access.expect_err = 1'b1;
        env.core.push(access);
      end
      env.wait_quiet();
      reg_expect(REG_ERROR, 32'h1 << ERROR_STORE_STROBE, "ERROR before unaligned writes");
      begin
        bit [11:0] mapped[$];
        mapped = '{REG_ID, REG_CTRL, REG_STATUS, REG_CMD, REG_ERROR, REG_COUNT_CLEAR};
        for (int i = 0; i < COUNTERS; i++) mapped.push_back(REG_COUNT + 12'(4 * i));
        foreach (mapped[i]) begin
          for (int low = 1; low < 4; low++) begin
            reg_read(mapped[i] + 12'(low), data, 1'b1);
            reg_write(mapped[i] + 12'(low), mapped[i] == REG_CMD ? CMD_FLUSH << (8 * low) : '1, 1'b1);
          end
        end
      end
      reg_expect(REG_CTRL, 32'h0, "CTRL after unaligned writes");
      reg_expect(REG_ERROR, 32'h1 << ERROR_STORE_STROBE, "ERROR after unaligned writes");
      reg_expect(REG_STATUS, STATUS_IDLE, "STATUS after unaligned writes");
      tb_log::check(env.home.requests[REQ_WRITEBACK_DIRTY] == 0, "an unaligned CMD write started a flush");

      // Read-only and write-only registers
      tb_log::info("read-only and write-only registers");
      reg_write(REG_ID, 32'h0);
      reg_expect(REG_ID, 32'hBB1D_0100, "ID after a write");
      reg_write(REG_STATUS, '1);
      reg_expect(REG_STATUS, STATUS_IDLE, "STATUS after a write");
      for (int i = 0; i < COUNTERS; i++) begin
        bit [31:0] original;
        reg_read(REG_COUNT + 12'(4 * i), original);
        reg_write(REG_COUNT + 12'(4 * i), ~original);
        reg_expect(REG_COUNT + 12'(4 * i), original, $sformatf("counter %0d after a write", i));
      end
      reg_write(REG_COUNT_CLEAR, 32'hFFFF_E000);
      reg_expect(REG_COUNT_CLEAR, 32'h0, "COUNT_CLEAR after a write");
      reg_write(REG_CMD, 32'h0);
      reg_expect(REG_CMD, 32'h0, "CMD after a write of zero");
      reg_expect(REG_STATUS, STATUS_IDLE, "STATUS after a CMD write of zero");

      // CTRL under every byte-strobe pattern
      tb_log::info("CTRL byte strobes");
      control = 32'h0;
      for (int round = 0; round < 48; round++) begin
        bit [31:0] value;
        bit [3:0]  strb;
        value = 32'(rng.next());
        strb = 4'(round % 16);
        reg_write(REG_CTRL, value, 1'b0, strb);
        for (int lane = 0; lane < 4; lane++) if (strb[lane]) control[lane*8+:8] = value[lane*8+:8];
        control &= CTRL_FIELDS;
        reg_expect(REG_CTRL, control, $sformatf("CTRL after %h with strobes %b", value, strb));
      end
      reg_write(REG_CTRL, 32'h0);

      // ERROR is cleared only by ones in enabled lanes
      tb_log::info("ERROR write-one-to-clear");
      reg_write(REG_ERROR, 32'h0);
      reg_expect(REG_ERROR, 32'h1 << ERROR_STORE_STROBE, "ERROR after a write of zero");
      reg_write(REG_ERROR, ERROR_FIELDS & ~(32'h1 << ERROR_STORE_STROBE));
      reg_expect(REG_ERROR, 32'h1 << ERROR_STORE_STROBE, "ERROR after clearing the other bits");
      reg_write(REG_ERROR, 32'hFFFF_FFFF, 1'b0, 4'b1110);
      reg_expect(REG_ERROR, 32'h1 << ERROR_STORE_STROBE, "ERROR after a write without lane 0");
      reg_write(REG_ERROR, 32'h1 << ERROR_STORE_STROBE, 1'b0, 4'b0001);
      reg_expect(REG_ERROR, 32'h0, "ERROR after its clear");

      // CMD obeys the strobes and rejects more than one command bit
      tb_log::info("CMD strobes and multiple bits");
      reg_write(REG_CMD, CMD_FLUSH, 1'b0, 4'b1110);
      env.wait_cycles(20);
      reg_expect(REG_STATUS, STATUS_IDLE, "STATUS after a FLUSH without lane 0");
      for (int command = 3; command < 8; command++) begin
        if (command == 4) continue;
        reg_write(REG_CMD, 32'(command), 1'b1);
        reg_expect(REG_STATUS, STATUS_IDLE, $sformatf("STATUS after CMD %h", command));
      end
      reg_write(REG_CMD, CMD_ATTACH, 1'b1);
      env.wait_cycles(40);
      tb_log::check(env.home.requests[REQ_WRITEBACK_DIRTY] == 0 && env.home.requests[REQ_DETACH] == 0 &&
                    env.home.core_attached, "a rejected or masked command took effect");

      // Bits outside the command field, reported only, because the specification names no outcome
      reg_access(1'b1, REG_CMD, 32'h8, data, error);
      tb_log::info($sformatf("CMD write of 0x8 (no command bit): PSLVERR %0b", error));
      reg_expect(REG_STATUS, STATUS_IDLE, "STATUS after CMD 0x8");

      // A legal flush still works, and empties the dirty line
      reg_write(REG_CMD, CMD_FLUSH);
      wait_status(STATUS_IDLE, 10000, "flush");
      tb_log::check(env.home.requests[REQ_WRITEBACK_DIRTY] == 1, "the flush wrote back no dirty line");
      env.final_readback();
    endtask

    // regs_errors: every sticky error source, its interrupt enable and its clear
    task regs_errors();
      bring_up();
      fork
        watch_outputs();
      join_none
      reg_write(REG_CTRL, 32'h0);

      error_round(ERROR_STORE_STROBE, "store without strobes", 0);
      error_round(ERROR_DAT_UNEXPECTED, "EvictAck with no victim entry", 0);
      error_round(ERROR_DAT_UNEXPECTED, "UpgradeGrant to an idle MSHR", 1);
      error_round(ERROR_DAT_UNEXPECTED, "Fill flit to an idle MSHR", 2);
      error_round(ERROR_EVICT_ACK_ERROR, "EvictAck with error", 0);
      error_round(ERROR_FILL_ERROR, "error fill", 0);
      if (!cfg.amo_en) error_round(ERROR_FILL_ERROR, "AtomicData with error", 1);
      error_round(ERROR_SNOOP_DETACHED, "snoop while detached", 0);

      // Two errors at once, cleared one at a time
      tb_log::info("two errors, cleared one at a time");
      provoke_error(ERROR_STORE_STROBE, 0);
      provoke_error(ERROR_DAT_UNEXPECTED, 0);
      reg_expect(REG_ERROR, (32'h1 << ERROR_STORE_STROBE) | (32'h1 << ERROR_DAT_UNEXPECTED), "ERROR with two causes");
      reg_write(REG_CTRL, 32'h1 << (8 + ERROR_DAT_UNEXPECTED));
      reg_write(REG_ERROR, 32'h1 << ERROR_STORE_STROBE);
      env.wait_cycles(2);
      tb_log::check(vif.irq, "interrupt low with DAT_UNEXPECTED set and enabled");
      reg_expect(REG_ERROR, 32'h1 << ERROR_DAT_UNEXPECTED, "ERROR after the first clear");

      // Sticky through a flush, a power-down and an attach
      tb_log::info("errors through flush and power-down");
      reg_write(REG_CMD, CMD_FLUSH);
      wait_status(STATUS_IDLE, 10000, "flush");
      reg_write(REG_CMD, CMD_POWER_DOWN);
      wait_status(STATUS_DETACHED, 10000, "power-down");
      reg_write(REG_CMD, CMD_ATTACH);
      wait_status(STATUS_IDLE, 2000, "attach");
      reg_expect(REG_ERROR, 32'h1 << ERROR_DAT_UNEXPECTED, "ERROR after flush, power-down and attach");
      reg_expect(REG_CTRL, 32'h1 << (8 + ERROR_DAT_UNEXPECTED), "CTRL after flush, power-down and attach");
      tb_log::check(vif.irq, "interrupt low after flush, power-down and attach");
      reg_write(REG_ERROR, ERROR_FIELDS);
      reg_write(REG_CTRL, 32'h0);

      error_clear_sweep();
      env.wait_quiet();
      env.final_readback();
    endtask

    // Cause one error
    task provoke_error(int unsigned cause, int unsigned variant);
      line_addr_t line;
      core_access access;
      case (cause)
        ERROR_STORE_STROBE: begin
          access = new(OP_STORE, addr_at(line_at(27'h3E00, 3), 1), 8'h00, 64'h5);
          access.expect_err = 1'b1;
          env.core.push(access);
          env.wait_quiet();
        end
        ERROR_DAT_UNEXPECTED: begin
          case (variant)
            0: stray_dat(DAT_EVICT_ACK, 4'd11);
            1: stray_dat(DAT_UPGRADE_GRANT, 4'd5);
            default: stray_dat(DAT_FILL, 4'd6);
          endcase
          env.wait_quiet();
        end
        ERROR_EVICT_ACK_ERROR: begin
          cfg.evict_ack_error_percent = 100;
          for (int i = 0; i < 6; i++) void'(store(addr_at(line_at(27'h3E10 + i, 4), 0), 8'hFF, "evict"));
          env.wait_quiet();
          cfg.evict_ack_error_percent = 0;
        end
        ERROR_FILL_ERROR: begin
          if (variant == 0) begin
            cfg.error_fill_percent = 100;
            access = load(addr_at(line_at(27'h3E20, 5), 2), 8'hFF, "error fill");
            access.expect_err = 1'b1;
            env.wait_quiet();
            cfg.error_fill_percent = 0;
          end else begin
            atomic_data_error(line_at(27'h3E30, 6));
          end
        end
        ERROR_SNOOP_DETACHED: begin
          reg_write(REG_CMD, CMD_POWER_DOWN);
          wait_status(STATUS_DETACHED, 10000, "power-down");
          env.home.snoop_detached_allowed = 1'b1;
          probe(line_at(27'h3E40, 7), SNP_SHARED);
          env.home.snoop_detached_allowed = 1'b0;
        end
        default: tb_log::fail($sformatf("no way to cause error %0d", cause));
      endcase
    endtask

    // An AtomicUncached answered with an error: the home holds the request and the test answers it
    task atomic_data_error(line_addr_t line);
      core_access access;
      int unsigned requests_seen;
      home_line entry;
      home_txn request;
      requests_seen = env.home.requests[REQ_ATOMIC_UNCACHED];
      env.home.parked[line] = 1'b1;
      env.coherence.add_shadow_line(line);
      access = atomic(OP_AMO, addr_at(line, 1), 8'hFF, 64'h3, AMO_ADD, "amo with error");
      access.expect_err = 1'b1;
      while (env.home.requests[REQ_ATOMIC_UNCACHED] == requests_seen) @(negedge vif.clk);
      @(negedge vif.clk);
      entry = env.home.lines[line];
      request = entry.queue.pop_front();
      env.home.parked.delete(line);
      env.home.busy_lines.delete(line);
      env.home.txn_open[request.txn] = 1'b0;
      begin
        dat_flit_t flit;
        flit = '0;
        flit.msg = DAT_ATOMIC_DATA;
        flit.txn = request.txn;
        flit.err = 1'b1;
        flit.data = 64'h0;
        env.home.inject_dat(flit, env.now);
      end
      wait_done(access);
      env.wait_quiet();
    endtask

    // Set one cause, check it against every enable pattern and clear it
    task error_round(int unsigned cause, string what, int unsigned variant);
      bit [31:0] bit_mask;
      bit [31:0] enable;
      bit_mask = 32'h1 << cause;
      enable = bit_mask << 8;
      tb_log::info($sformatf("error %0d: %s", cause, what));
      reg_expect(REG_ERROR, 32'h0, $sformatf("ERROR before %s", what));
      clear_seen();
      provoke_error(cause, variant);
      reg_expect(REG_ERROR, bit_mask, $sformatf("ERROR after %s", what));
      tb_log::check(!irq_high_seen, $sformatf("interrupt high without an enable after %s", what));

      reg_write(REG_CTRL, (ERROR_FIELDS << 8) & ~enable);
      env.wait_cycles(3);
      tb_log::check(!vif.irq, $sformatf("%s: interrupt high with every other bit enabled", what));
      reg_write(REG_CTRL, enable);
      env.wait_cycles(3);
      tb_log::check(vif.irq, $sformatf("%s: interrupt low with its bit enabled", what));
      reg_write(REG_ERROR, ERROR_FIELDS & ~bit_mask);
      reg_write(REG_ERROR, 32'h0);
      reg_write(REG_ERROR, bit_mask, 1'b0, 4'b0000);
      reg_expect(REG_ERROR, bit_mask, $sformatf("%s: ERROR after writes that must not clear it", what));
      tb_log::check(vif.irq, $sformatf("%s: interrupt low after writes that must not clear it", what));
      reg_write(REG_CTRL, 32'h0);
      env.wait_cycles(3);
      tb_log::check(!vif.irq, $sformatf("%s: interrupt high after the enable was cleared", what));
      reg_write(REG_CTRL, enable | 32'h1);
      env.wait_cycles(3);
      tb_log::check(vif.irq, $sformatf("%s: interrupt low after the enable was set again", what));
      reg_write(REG_ERROR, bit_mask);
      env.wait_cycles(3);
      tb_log::check(!vif.irq, $sformatf("%s: interrupt high after the clear", what));
      reg_expect(REG_ERROR, 32'h0, $sformatf("ERROR after clearing %s", what));
      reg_write(REG_CTRL, 32'h0);

      // Wake a detached block again
      if (cause == ERROR_SNOOP_DETACHED) begin
        reg_write(REG_CMD, CMD_ATTACH);
        wait_status(STATUS_IDLE, 2000, "attach");
        reg_expect(REG_ERROR, 32'h0, "ERROR after attach");
      end
    endtask

    // Move a stray DAT flit across the clear of its error bit. A cause in the cycle of the clear
    // must survive it, so the interrupt must rise at every offset, and the bit that remains must
    // match the interrupt.
    task error_clear_sweep();
      int unsigned kept;
      int unsigned cleared;
      bit          kept_before;
      tb_log::info("DAT_UNEXPECTED moved across its clear");
      reg_write(REG_CTRL, 32'h1 << (8 + ERROR_DAT_UNEXPECTED));
      kept = 0;
      cleared = 0;
      kept_before = 1'b0;
      for (int offset = 0; offset < 16; offset++) begin
        bit [31:0] data;
        bit        error;
        bit        seen;
        seen = 1'b0;
        fork
          begin
            env.wait_cycles(8);
            reg_access(1'b1, REG_ERROR, 32'h1 << ERROR_DAT_UNEXPECTED, data, error);
          end
          begin
            env.wait_cycles(offset);
            stray_dat(DAT_EVICT_ACK, 4'd8);
          end
          repeat (40) begin
            @(negedge vif.clk);
            if (vif.irq) seen = 1'b1;
          end
        join
        env.wait_quiet();
        reg_read(REG_ERROR, data);
        tb_log::check(seen, $sformatf("offset %0d: the stray DAT flit never raised the interrupt", offset));
        tb_log::check(vif.irq == data[ERROR_DAT_UNEXPECTED], $sformatf(
                      "offset %0d: interrupt %0b with DAT_UNEXPECTED %0b", offset, vif.irq,
                      data[ERROR_DAT_UNEXPECTED]));
        tb_log::check(!kept_before || data[ERROR_DAT_UNEXPECTED], $sformatf(
                      "offset %0d: DAT_UNEXPECTED cleared although a cause at an earlier offset survived", offset));
        if (data[ERROR_DAT_UNEXPECTED]) begin
          kept++;
          kept_before = 1'b1;
          reg_write(REG_ERROR, 32'h1 << ERROR_DAT_UNEXPECTED);
        end else begin
          cleared++;
        end
      end
      tb_log::info($sformatf("%0d offsets cleared, %0d kept", cleared, kept));
      tb_log::check(kept != 0 && cleared != 0, "the sweep did not cross the clear");
      reg_write(REG_CTRL, 32'h0);
    endtask

    // regs_counters: every event counter against counts taken at the ports, phase by phase
    task regs_counters();
      longint unsigned start_figures[PORT_FIGURES];
      line_addr_t      lines[$];
      bit [31:0]       values[COUNTERS];
      bring_up();
      tb_log::check(vif.probes_connected, "array probes not connected, LOAD_BANK_READ cannot be compared");
      foreach (count_expected[i]) count_expected[i] = 0;
      compare_counters("after attach");

      // Load misses, one at a time
      tb_log::info("load misses");
      port_figures(start_figures);
      // Sets 40 and 41 hold four tags with one utag, so that their loads are phased
      for (int i = 0; i < 12; i++) begin
        int unsigned alias_bits[4];
        int unsigned way;
        alias_bits = '{0, 32'h21, 32'h42, 32'h84};
        way = i / 3;
        lines.push_back(line_at(i % 3 == 2 ? 32'h3A00 + way : 32'h3A00 ^ alias_bits[way], 40 + i % 3));
      end
      foreach (lines[i]) begin
        core_access access;
        access = load(addr_at(lines[i], i % 8), 8'hFF, "miss");
        wait_done(access);
      end
      env.wait_quiet();
      add_port_counts(start_figures);
      compare_counters("load misses");

      // Load hits, one at a time, phased when they answer in 3 cycles
      tb_log::info("load hits");
      port_figures(start_figures);
      for (int i = 0; i < 64; i++) begin
        core_access  access;
        int unsigned latency;
        access = load(addr_at(lines[rng.below(12)], rng.below(8)), env.core.random_strobes(), "hit");
        wait_done(access);
        latency = int'(access.rsp_cycle - access.accept_cycle);
        tb_log::check(latency == 2 || latency == 3, $sformatf("hit answered after %0d cycles", latency));
        count_expected[COUNT_LOAD_HIT]++;
        if (latency == 3) count_expected[COUNT_PHASED_LOAD]++;
      end
      env.wait_quiet();
      add_port_counts(start_figures);
      tb_log::check(count_expected[COUNT_PHASED_LOAD] != 0, "no phased load in the hits");
      compare_counters("load hits");

      // Stores to lines held in E, then store misses, then a store to a line in O
      tb_log::info("stores");
      port_figures(start_figures);
      for (int i = 0; i < 6; i++) begin
        void'(store(addr_at(lines[i], 7), 8'hFF, "store to E"));
        env.wait_quiet();
      end
      for (int i = 0; i < 4; i++) begin
        void'(store(addr_at(line_at(27'h3A40 + i, 45), i), 8'hFF, "store miss"));
        env.wait_quiet();
      end
      peer_take(1, lines[0], REQ_READ_SHARED);
      void'(store(addr_at(lines[0], 6), 8'hFF, "store to O"));
      env.wait_quiet();
      add_port_counts(start_figures);
      compare_counters("stores");

      // Snoops that miss, that hit clean lines and that return data
      tb_log::info("snoops");
      port_figures(start_figures);
      for (int i = 0; i < 6; i++) probe(line_at(27'h3A80 + i, 50 + i), i % 2 == 0 ? SNP_SHARED : SNP_INVALID);
      if (cfg.snoop_filter_en) count_expected[COUNT_SNOOP_FILTERED] += 6;
      peer_take(2, lines[8], REQ_READ_UNIQUE);
      peer_take(3, lines[1], REQ_READ_SHARED);
      peer_take(2, lines[2], REQ_READ_UNIQUE);
      env.wait_quiet();
      add_port_counts(start_figures);
      compare_counters("snoops");

      // Evictions of clean and dirty lines
      tb_log::info("evictions");
      port_figures(start_figures);
      for (int i = 0; i < 9; i++) begin
        core_access access;
        access = load(addr_at(line_at(27'h3AC0 + i, 40 + i % 3), 0), 8'hFF, "evict");
        wait_done(access);
      end
      env.wait_quiet();
      add_port_counts(start_figures);
      compare_counters("evictions");

      // Flush
      tb_log::info("flush");
      port_figures(start_figures);
      reg_write(REG_CMD, CMD_FLUSH);
      wait_status(STATUS_IDLE, 10000, "flush");
      env.wait_quiet();
      add_port_counts(start_figures);
      compare_counters("flush");
      tb_log::check(count_expected[COUNT_MSHR_FULL] == 0, "MSHR_FULL counted with at most one miss at a time");

      mshr_full_window();
      counter_clears();
      counters_under_traffic();
      atomics_reported();
      env.final_readback();
    endtask

    // Eight misses held by the home: MSHR_FULL must cover the cycles between the eighth
    // request and the first completed fill
    task mshr_full_window();
      longint unsigned start_figures[PORT_FIGURES];
      longint unsigned eighth;
      longint unsigned first_last_flit;
      longint unsigned first_ack;
      core_access      accesses[$];
      int unsigned     requests_before;
      int unsigned     low;
      int unsigned     high;
      bit [31:0]       value;
      tb_log::info("MSHR_FULL with eight held misses");
      port_figures(start_figures);
      cfg.fill_latency = 300;
      requests_before = env.home.requests[REQ_READ_SHARED];
      for (int i = 0; i < 8; i++) accesses.push_back(load(addr_at(line_at(27'h3B40 + i, 60 + i), 0), 8'hFF, "held miss"));
      eighth = 0;
      first_last_flit = 0;
      first_ack = 0;
      while (first_ack == 0) begin
        @(negedge vif.clk);
        if (eighth == 0 && env.home.requests[REQ_READ_SHARED] - requests_before == 8) eighth = env.now;
        if (first_last_flit == 0 && env.home.fill_flits_sent - start_figures[PORT_FILL_FLITS] >= 8) first_last_flit = env.now;
        if (vif.ack_valid) first_ack = env.now;
      end
      env.wait_quiet();
      cfg.fill_latency = 40;
      add_port_counts(start_figures);
      reg_read(REG_COUNT + 12'(4 * COUNT_MSHR_FULL), value);
      low = int'(first_last_flit - eighth);
      high = int'(first_ack - eighth + 8);
      tb_log::info($sformatf("MSHR_FULL %0d, eighth request at %0d, first fill complete at %0d, first ACK at %0d",
                   value - count_expected[COUNT_MSHR_FULL], eighth, first_last_flit, first_ack));
      tb_log::check(eighth != 0, "the eighth ReadShared was not seen");
      tb_log::check(value - count_expected[COUNT_MSHR_FULL] >= low && value - count_expected[COUNT_MSHR_FULL] <= high,
                    $sformatf("MSHR_FULL grew by %0d, expected %0d to %0d", value - count_expected[COUNT_MSHR_FULL],
                    low, high));
      count_expected[COUNT_MSHR_FULL] = value;
      compare_counters("eight held misses");
    endtask

    // Clears by strobe, by single bit and of all counters
    task counter_clears();
      tb_log::info("counter clears");
      foreach (count_expected[i])
        tb_log::check(count_expected[i] != 0 || i == COUNT_SNOOP_FILTERED && !cfg.snoop_filter_en,
                      $sformatf("counter %0d is zero before the clears", i));
      reg_write(REG_COUNT_CLEAR, 32'h1FFF, 1'b0, 4'b0000);
      compare_counters("clear without strobes");
      reg_write(REG_COUNT_CLEAR, 32'h1FFF, 1'b0, 4'b0010);
      for (int i = 8; i < COUNTERS; i++) count_expected[i] = 0;
      compare_counters("clear of lane 1");
      for (int i = 0; i < 8; i++) begin
        reg_write(REG_COUNT_CLEAR, 32'h1 << i);
        count_expected[i] = 0;
        compare_counters($sformatf("clear of counter %0d", i));
      end
    endtask

    // Random traffic with peers and no atomics, counters read while it runs
    task counters_under_traffic();
      longint unsigned start_figures[PORT_FIGURES];
      bit [31:0]       previous[COUNTERS];
      bit [31:0]       values[COUNTERS];
      tb_log::info("counters under random traffic");
      reg_write(REG_COUNT_CLEAR, 32'h1FFF);
      foreach (count_expected[i]) count_expected[i] = 0;
      foreach (previous[i]) previous[i] = 0;
      cfg.mix_fence = 0;
      cfg.peer_percent = 10;
      cfg.shuffle_beats = 1'b1;
      cfg.interleave_percent = 30;
      port_figures(start_figures);
      make_pools(16, 24, 0, 27'h3F00);
      env.core.stream_remaining = 2500;
      while (env.core.stream_remaining != 0) begin
        read_all_counters(values);
        foreach (values[i])
          tb_log::check(values[i] >= previous[i], $sformatf("counter %0d went from %0d down to %0d under traffic",
                        i, previous[i], values[i]));
        previous = values;
      end
      env.stop_peers();
      env.wait_quiet();
      add_port_counts(start_figures);
      read_all_counters(values);
      // A miss can send ReadShared and then Upgrade for stores merged into a Shared fill
      tb_log::check(values[COUNT_MISS] <= count_expected[COUNT_MISS] &&
                    values[COUNT_MISS] >= count_expected[COUNT_MISS] - upgrades(start_figures), $sformatf(
                    "random traffic: MISS reads %0d, expected %0d requests less up to %0d Upgrades",
                    values[COUNT_MISS], count_expected[COUNT_MISS], upgrades(start_figures)));
      foreach (values[i]) begin
        counter_e counter;
        counter = counter_e'(i);
        if (counter inside {COUNT_LOAD_HIT, COUNT_PHASED_LOAD, COUNT_SNOOP_FILTERED, COUNT_MSHR_FULL, COUNT_MISS}) continue;
        tb_log::check(values[i] == count_expected[i], $sformatf("random traffic: %s reads %0d, expected %0d",
                      counter.name(), values[i], count_expected[i]));
      end
      tb_log::check(values[COUNT_LOAD_HIT] <= values[COUNT_LOAD] && values[COUNT_PHASED_LOAD] <= values[COUNT_LOAD_HIT],
                    "random traffic: LOAD_HIT above LOAD or PHASED_LOAD above LOAD_HIT");
      if (!cfg.snoop_filter_en) tb_log::check(values[COUNT_SNOOP_FILTERED] == 0, "SNOOP_FILTERED counted without the filter");
      tb_log::info($sformatf("random traffic: LOAD %0d LOAD_HIT %0d MISS %0d PHASED %0d SNOOP %0d FILTERED %0d MSHR_FULL %0d",
                   values[COUNT_LOAD], values[COUNT_LOAD_HIT], values[COUNT_MISS], values[COUNT_PHASED_LOAD],
                   values[COUNT_SNOOP], values[COUNT_SNOOP_FILTERED], values[COUNT_MSHR_FULL]));
      tb_log::info($sformatf("random traffic: %0d requests to the home, %0d of them Upgrades",
                   count_expected[COUNT_MISS], upgrades(start_figures)));
      count_expected = values;
    endtask

    // Atomics are not named by the counter table, so their counts are reported only
    task atomics_reported();
      bit [31:0]  values[COUNTERS];
      line_addr_t line;
      core_access access;
      line = line_at(27'h3F80, 100);
      env.coherence.add_shadow_line(line);
      for (int kind = 0; kind < 4; kind++) begin
        string name;
        read_all_counters(count_expected);
        case (kind)
          0: begin
            name = "LR and SC on a missing line";
            void'(atomic(OP_LR, addr_at(line, 0), 8'hFF, '0, AMO_SWAP, "lr"));
            access = atomic(OP_SC, addr_at(line, 0), 8'hFF, 64'h7, AMO_SWAP, "sc");
          end
          1: begin
            name = "AMO on a line in M";
            access = atomic(OP_AMO, addr_at(line, 1), 8'hFF, 64'h9, AMO_ADD, "amo");
          end
          2: begin
            name = "AMO on a missing line";
            env.coherence.add_shadow_line(line + 34'h8);
            access = atomic(OP_AMO, addr_at(line + 34'h8, 1), 8'hFF, 64'h9, AMO_ADD, "amo");
          end
          default: begin
            name = "FENCE";
            access = atomic(OP_FENCE, '0, 8'hFF, '0, AMO_SWAP, "fence");
          end
        endcase
        wait_done(access);
        env.wait_quiet();
        read_all_counters(values);
        tb_log::info($sformatf("%s: LOAD +%0d STORE +%0d LOAD_HIT +%0d MISS +%0d BANK_READ +%0d (reported, no rule)",
                     name, values[COUNT_LOAD] - count_expected[COUNT_LOAD],
                     values[COUNT_STORE] - count_expected[COUNT_STORE],
                     values[COUNT_LOAD_HIT] - count_expected[COUNT_LOAD_HIT],
                     values[COUNT_MISS] - count_expected[COUNT_MISS],
                     values[COUNT_LOAD_BANK_READ] - count_expected[COUNT_LOAD_BANK_READ]));
      end
    endtask

    // regs_power_sequences: commands in every phase of flush, power-down and attach, STATUS and
    // the outputs in each phase, and register reads while the sequences run
    task regs_power_sequences();
      bit [31:0] seen;
      bit [31:0] phases[$];
      cfg.attach_latency = 60;
      cfg.evict_ack_latency = 24;
      bring_up();
      fork
        watch_outputs();
      join_none
      reg_write(REG_CTRL, CTRL_FIELDS & ~32'h1);
      cfg.peer_percent = 10;

      for (int round = 0; round < 2; round++) begin
        // Dirty lines, then a flush with traffic in flight
        tb_log::info($sformatf("round %0d: FLUSH with traffic in flight", round));
        for (int i = 0; i < 64; i++) void'(store(addr_at(line_at(27'h3800 + round * 64 + i, 20 + i % 16), i % 8), 8'hFF, "dirty"));
        env.wait_quiet();
        make_pools(16, 24, 2, 27'h3900 + round * 27'h80);
        env.core.stream_remaining = 100000;
        env.wait_cycles(rng.range(200, 500));
        reg_write(REG_CMD, CMD_FLUSH);
        env.core.paused = 1'b1;
        env.core.stream_remaining = 0;
        reg_expect(REG_STATUS, STATUS_FLUSH_RUN, "STATUS after FLUSH");
        reject_all_commands("flushing");
        read_map_once("flushing");
        phases = '{STATUS_FLUSH_RUN, STATUS_IDLE};
        follow_phases(phases, 10000, "flush", 1'b0, seen);
        tb_log::check(env.home.core_attached && !vif.pwr_down_ready, "the flush detached the block");
        env.core.paused = 1'b0;

        // A flush right after a flush
        tb_log::info("FLUSH twice in a row");
        reg_write(REG_CMD, CMD_FLUSH);
        reject_in_phase(CMD_FLUSH, "second FLUSH");
        follow_phases(phases, 10000, "flush after flush", 1'b0, seen);
        env.stop_peers();
        env.wait_quiet();

        // Power-down with traffic in flight
        tb_log::info($sformatf("round %0d: POWER_DOWN with traffic in flight", round));
        for (int i = 0; i < 48; i++) void'(store(addr_at(line_at(27'h3880 + round * 64 + i, 30 + i % 12), i % 8), 8'hFF, "dirty"));
        env.wait_quiet();
        make_pools(16, 24, 2, 27'h3A00 + round * 27'h80);
        env.core.stream_remaining = 100000;
        env.wait_cycles(rng.range(200, 500));
        reg_write(REG_CMD, CMD_POWER_DOWN);
        env.core.paused = 1'b1;
        env.core.stream_remaining = 0;
        reject_all_commands("power-down, flush part");
        read_map_once("power-down");
        phases = '{STATUS_FLUSH_RUN, STATUS_DETACH_WAIT};
        follow_phases(phases, 10000, "power-down to DETACHING", 1'b1, seen);
        reject_all_commands("detaching");
        phases = '{STATUS_DETACH_WAIT, STATUS_DETACHED};
        follow_phases(phases, 10000, "power-down to DETACHED", 1'b1, seen);
        env.stop_peers();
        env.wait_fabric_quiet();
        env.wait_cycles(3);
        tb_log::check(vif.pwr_down_ready, "power-down-ready low when detached");
        tb_log::check(!env.home.core_attached, "the home saw no Detach");

        // Detached: only ATTACH is legal
        tb_log::info("commands while detached");
        reject_in_phase(CMD_FLUSH, "detached");
        reject_in_phase(CMD_POWER_DOWN, "detached");
        reject_in_phase(CMD_ATTACH | CMD_POWER_DOWN, "detached");
        reg_expect(REG_STATUS, STATUS_DETACHED, "STATUS after rejected commands while detached");
        tb_log::check(vif.pwr_down_ready, "power-down-ready low after rejected commands while detached");

        // Rejoin, then power down again at once, then rejoin and flush at once
        tb_log::info("ATTACH, then POWER_DOWN as soon as attached");
        reg_write(REG_CMD, CMD_ATTACH);
        reject_all_commands("attaching");
        phases = '{STATUS_ATTACH_WAIT, STATUS_IDLE};
        follow_phases(phases, 2000, "attach", 1'b0, seen);
        tb_log::check((seen & STATUS_ATTACHING) != 0, "STATUS never read ATTACHING after ATTACH");
        reg_write(REG_CMD, CMD_POWER_DOWN);
        phases = '{STATUS_FLUSH_RUN, STATUS_DETACH_WAIT, STATUS_DETACHED};
        follow_phases(phases, 2000, "power-down after attach", 1'b1, seen);
        reg_write(REG_CMD, CMD_ATTACH);
        phases = '{STATUS_ATTACH_WAIT, STATUS_IDLE};
        follow_phases(phases, 2000, "second attach", 1'b0, seen);
        reg_write(REG_CMD, CMD_FLUSH);
        phases = '{STATUS_FLUSH_RUN, STATUS_IDLE};
        follow_phases(phases, 2000, "flush after attach", 1'b0, seen);
        env.core.paused = 1'b0;
        env.wait_quiet();
        reg_expect(REG_ERROR, 32'h0, $sformatf("ERROR after round %0d", round));
        reg_expect(REG_CTRL, CTRL_FIELDS & ~32'h1, $sformatf("CTRL after round %0d", round));
        tb_log::check(!vif.irq, "interrupt high after the sequences");
      end
      env.final_readback();
    endtask

    // Read every mapped register once while a sequence runs
    task read_map_once(string what);
      bit [31:0] data;
      reg_expect(REG_ID, 32'hBB1D_0100, $sformatf("ID while %s", what));
      reg_read(REG_CTRL, data);
      reg_read(REG_STATUS, data);
      reg_expect(REG_CMD, 32'h0, $sformatf("CMD while %s", what));
      reg_read(REG_ERROR, data);
      reg_expect(REG_COUNT_CLEAR, 32'h0, $sformatf("COUNT_CLEAR while %s", what));
      for (int i = 0; i < COUNTERS; i++) reg_read(REG_COUNT + 12'(4 * i), data);
    endtask
