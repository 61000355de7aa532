// Testbench environment

class tb_env;
  virtual bb_l1d_tb_if vif;
  tb_config            cfg;
  tb_rng               rng;
  coherence_checker    coherence;
  home_node            home;
  peer_cache           peers[AGENTS];
  core_model           core;
  channel_monitor      monitor;
  longint unsigned     now;
  int unsigned         reset_cycles_left;
  bit                  stopped;

  function new(virtual bb_l1d_tb_if vif, tb_config cfg, bit [63:0] seed);
    this.vif = vif;
    this.cfg = cfg;
    rng = new(seed);
    coherence = new();
    home = new(vif, cfg, rng, coherence);
    monitor = new(vif, cfg);
    home.monitor = monitor;
    core = new(vif, cfg, rng, coherence);
    for (int agent = 1; agent < AGENTS; agent++) begin
      peers[agent] = new(agent, cfg, rng, home, coherence);
      home.peers[agent] = peers[agent];
    end
    monitor.reset();
    monitor.clear_figures();
  endfunction

  // Drop reset shortly after time zero, so that the asynchronous reset sees an edge before
  // the first clock edge
  task start();
    vif.rst_n = 1'b1;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
    home.drive_idle();
    core.drive_idle();
    reset_cycles_left = 4;
    fork
      begin
        #1;
        vif.rst_n = 1'b0;
      end
      run();
    join_none
  endtask

  task run();
    forever begin
      @(negedge vif.clk);
      step();
    end
  endtask

  function void step();
    bit released;
    now++;
    tb_log::cycle = now;

    // Release reset at a falling edge. The inputs of the cycle before were driven while reset
    // was asserted, so the monitor starts afresh instead of sampling them.
    released = 1'b0;
    if (reset_cycles_left != 0) begin
      reset_cycles_left--;
      if (reset_cycles_left == 0) begin
        vif.rst_n = 1'b1;
        // Keep a home link that already rose during the reset
        if (!(cfg.home_up_in_reset && home.link_up)) home.reset_endpoint(now);
        tb_log::progress();
        released = 1'b1;
      end
    end
    if (released) monitor.reset();
    else monitor.sample(now);
    home.step(now);
    for (int agent = 1; agent < AGENTS; agent++) peers[agent].step(now);
    core.step(now);
    watchdog();
  endfunction

  // Assert reset between clock edges, as an asynchronous source would, and return at once
  task assert_reset(int unsigned cycles);
    @(negedge vif.clk);
    #3.1;
    vif.rst_n = 1'b0;
    core.reset();
    home.reset_endpoint(now);
    monitor.reset();
    reset_cycles_left = cycles;
  endtask

  task reset(int unsigned cycles);
    assert_reset(cycles);
    wait (vif.rst_n);
  endtask

  function bit busy();
    if (!core.idle() || !home.idle() || !monitor.idle()) return 1'b1;
    for (int agent = 1; agent < AGENTS; agent++) if (!peers[agent].idle()) return 1'b1;
    return 1'b0;
  endfunction

  function void watchdog();
    if (stopped) return;
    if (now >= cfg.cycle_limit) begin
      tb_log::fail($sformatf("test ran past its limit of %0d cycles", cfg.cycle_limit));
      stop_on_hang();
    end
    if (now - tb_log::last_progress > cfg.stall_limit) begin
      tb_log::fail($sformatf("no progress for %0d cycles", cfg.stall_limit));
      stop_on_hang();
    end
  endfunction

  function void stop_on_hang();
    stopped = 1'b1;
    dump();
    tb_log::finish();
  endfunction

  function void dump();
    tb_log::info($sformatf("core: %0d to issue, %0d in flight, %0d outstanding, presented %s",
                 core.to_issue.size(), core.inflight.size(), core.outstanding_count,
                 core.presented == null ? "none" : core.presented.describe()));
    if (core.inflight.size() != 0) tb_log::info($sformatf("oldest in flight: %s accepted at %0d",
                                                core.inflight[0].describe(), core.inflight[0].accept_cycle));
    tb_log::info($sformatf("home: %0d busy lines, %0d snoops queued, %0d open, %0d DAT flits queued, attached %0b",
                 home.busy_lines.size(), home.snp_queue.size(), home.snp_out.size(),
                 home.dat_queue.size(), home.core_attached));
    foreach (home.busy_lines[line]) begin
      home_line entry;
      entry = home.lines[line];
      if (entry.active != null)
        tb_log::info($sformatf("line %h: %s from %s, held %0b, waiting on %0b%0b%0b%0b, %0d queued",
                     line, entry.active.probe ? "probe" : entry.active.kind.name(),
                     agent_name(entry.active.requester), entry.held, entry.active.pending[3],
                     entry.active.pending[2], entry.active.pending[1], entry.active.pending[0],
                     entry.queue.size()));
    end
  endfunction

  // Waiting
  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(negedge vif.clk);
  endtask

  task wait_attached();
    while (!(home.core_attached && vif.core_req_ready)) @(negedge vif.clk);
  endtask

  task wait_core_done();
    while (!core.idle()) @(negedge vif.clk);
  endtask

  // Wait until the core, peers, home and channels have nothing left in flight
  task wait_quiet();
    int unsigned calm;
    calm = 0;
    while (calm < 8) begin
      @(negedge vif.clk);
      calm = busy() ? 0 : calm + 1;
    end
  endtask

  // Wait until the home, the peers and the channels are idle, whatever the core has pending
  task wait_fabric_quiet();
    int unsigned calm;
    calm = 0;
    while (calm < 8) begin
      bit fabric_busy;
      @(negedge vif.clk);
      fabric_busy = !home.idle() || !monitor.idle();
      for (int agent = 1; agent < AGENTS; agent++) if (!peers[agent].idle()) fabric_busy = 1'b1;
      calm = fabric_busy ? 0 : calm + 1;
    end
  endtask

  function void set_peers(int unsigned percent, line_addr_t pool[$]);
    for (int agent = 1; agent < AGENTS; agent++) begin
      peers[agent].pool = pool;
      peers[agent].rate_percent = percent;
      peers[agent].enabled = percent != 0;
    end
  endfunction

  // APB4 transfers, one at a time, driven at the falling edge
  task apb_wait_ready(bit [11:0] addr);
    int unsigned cycles;
    cycles = 0;
    while (!vif.pready) begin
      cycles++;
      if (cycles == 64) begin
        tb_log::fail($sformatf("APB access to %h: PREADY low for 64 cycles", addr));
        stop_on_hang();
      end
      @(negedge vif.clk);
    end
  endtask

  task apb_write(bit [11:0] addr, bit [31:0] data, output bit error, input bit [3:0] strb = 4'hF);
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = 1'b1;
    vif.paddr = addr;
    vif.pwdata = data;
    vif.pstrb = strb;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    apb_wait_ready(addr);
    error = vif.pslverr;
    @(posedge vif.clk);
    @(negedge vif.clk);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
  endtask

  task apb_read(bit [11:0] addr, output bit [31:0] data, output bit error);
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = addr;
    vif.pstrb = 4'h0;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    apb_wait_ready(addr);
    data = vif.prdata;
    error = vif.pslverr;
    @(posedge vif.clk);
    @(negedge vif.clk);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
  endtask

  // One APB4 transfer with its wait states counted, for checking the access timing
  task apb_transfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, bit [2:0] prot,
                    output bit [31:0] rdata, output bit error, output int unsigned waits);
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : '0;
    vif.pstrb = write ? strb : 4'h0;
    vif.pprot = prot;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    waits = 0;
    while (!vif.pready) begin
      waits++;
      if (waits == 64) begin
        tb_log::fail($sformatf("APB access to %h: PREADY low for 64 cycles", addr));
        stop_on_hang();
      end
      @(negedge vif.clk);
    end
    rdata = vif.prdata;
    error = vif.pslverr;
    @(negedge vif.clk);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.pprot = '0;
  endtask

  function void stop_peers();
    for (int agent = 1; agent < AGENTS; agent++) peers[agent].enabled = 1'b0;
  endfunction

  // Pause the traffic, then read a few written dwords, which must hold the newest writes
  task spot_check(int unsigned count);
    bit [36:0]   written[$];
    bit          enabled[AGENTS];
    int unsigned remaining;
    remaining = core.stream_remaining;
    core.stream_remaining = 0;
    for (int agent = 1; agent < AGENTS; agent++) begin
      enabled[agent] = peers[agent].enabled;
      peers[agent].enabled = 1'b0;
    end
    wait_quiet();
    foreach (coherence.bytes[addr]) if (addr[2:0] == 0 || written.size() == 0 || written[$] != addr[39:3])
      written.push_back(addr[39:3]);
    repeat (count) begin
      core_access access;
      if (written.size() == 0) break;
      access = new(OP_LOAD, {written[rng.below(written.size())], 3'b000}, 8'hFF);
      access.final_check = 1'b1;
      access.label = "spot check";
      core.push(access);
    end
    wait_quiet();
    for (int agent = 1; agent < AGENTS; agent++) peers[agent].enabled = enabled[agent];
    core.stream_remaining = remaining;
  endtask

  // Read back every byte that was written, through the core, and compare with the newest write
  task final_readback();
    bit dwords[bit [36:0]];
    stop_peers();
    wait_quiet();
    foreach (coherence.bytes[addr]) dwords[addr[39:3]] = 1'b1;
    foreach (coherence.shadow[dword]) dwords[dword] = 1'b1;
    foreach (dwords[dword]) begin
      core_access access;
      access = new(OP_LOAD, {dword, 3'b000}, 8'hFF);
      access.final_check = 1'b1;
      access.label = "readback";
      core.push(access);
    end
    wait_quiet();
    tb_log::info($sformatf("read back %0d dwords", dwords.size()));
  endtask
endclass
