// Testbench environment

class sys_env;
  virtual bb_sys_core_if core_vif[CORES];
  virtual bb_sys_home_if home_vif;
  sys_config             cfg;
  tb_rng                 rng;
  sys_checker            coherence;
  core_model             cores[CORES];
  link_monitor           links[CORES];
  axi_memory             memory;
  io_agent               io;
  longint unsigned       now;
  int unsigned           home_reset_left;
  int unsigned           core_reset_left[CORES];
  bit                    stopped;
  int unsigned           owned_at_reset;
  int unsigned           acknowledged_at_reset;

  function new(virtual bb_sys_core_if core_vif[CORES], virtual bb_sys_home_if home_vif, sys_config cfg,
               bit [63:0] seed);
    this.core_vif = core_vif;
    this.home_vif = home_vif;
    this.cfg = cfg;
    rng = new(seed);
    coherence = new();
    memory = new(home_vif, cfg, rng);
    io = new(home_vif, cfg, rng, coherence);
    foreach (cores[i]) begin
      cores[i] = new(i, core_vif[i], cfg, rng, coherence);
      links[i] = new(i, core_vif[i]);
    end
  endfunction

  // Assert every reset shortly after time zero, so that the asynchronous resets see an edge
  task start();
    home_vif.rst_n = 1'b1;
    apb_idle_home();
    memory.drive_idle();
    io.drive_idle();
    foreach (cores[i]) begin
      core_vif[i].rst_n = 1'b1;
      apb_idle_core(i);
      cores[i].drive_idle();
      core_reset_left[i] = 4;
    end
    home_reset_left = 4;
    fork
      begin
        #1;
        home_vif.rst_n = 1'b0;
        foreach (core_vif[i]) core_vif[i].rst_n = 1'b0;
      end
      run();
    join_none
  endtask

  task run();
    forever begin
      @(negedge home_vif.clk);
      step();
    end
  endtask

  function void step();
    now++;
    tb_log::cycle = now;

    // Release the resets at a falling edge
    if (home_reset_left != 0 && --home_reset_left == 0) begin
      home_vif.rst_n = 1'b1;
      io.reset(now, rng.range(1, 6));
      tb_log::progress();
    end
    foreach (cores[i]) begin
      if (core_reset_left[i] != 0 && --core_reset_left[i] == 0) begin
        core_vif[i].rst_n = 1'b1;
        tb_log::progress();
      end
    end

    // Sample every port, then drive every port
    memory.sample(now);
    io.sample(now);
    foreach (links[i]) links[i].sample(now);
    memory.drive(now);
    io.drive(now);
    foreach (cores[i]) cores[i].step(now);
    watchdog();
  endfunction

  // Reset one L1D in mid-traffic, between two edges as an asynchronous source would. Assert it
  // before the falling edge, where the monitors sample, because a flit that the reset cuts off
  // in mid-cycle never reaches the home.
  task reset_core(int core, int unsigned cycles);
    @(posedge home_vif.clk);
    #3;
    owned_at_reset = links[core].owned_lines(1'b0);
    acknowledged_at_reset = links[core].owned_lines(1'b1);
    core_vif[core].rst_n = 1'b0;
    cores[core].reset();
    coherence.unsettle(core);
    core_reset_left[core] = cycles + 1;
    tb_log::info($sformatf("core %0d: L1D reset asserted for %0d cycles, owning %0d lines (%0d acknowledged)",
                 core, cycles, owned_at_reset, acknowledged_at_reset));
    foreach (links[core].owned[line]) begin
      string note;
      note = links[core].open_grants.exists(line) ? ", grant open" : "";
      tb_log::info($sformatf("  owned %h%s", line, note));
    end
  endtask

  function bit busy();
    foreach (cores[i]) if (!cores[i].idle() || !links[i].idle()) return 1'b1;
    return !io.idle() || !memory.idle();
  endfunction

  function void watchdog();
    longint unsigned age;
    if (stopped) return;
    if (now >= cfg.cycle_limit) begin
      tb_log::fail($sformatf("test ran past its limit of %0d cycles", cfg.cycle_limit));
      stop_on_hang();
    end
    if (now - tb_log::last_progress > cfg.stall_limit) begin
      tb_log::fail($sformatf("no progress for %0d cycles", cfg.stall_limit));
      stop_on_hang();
    end

    // Other agents can keep the progress watchdog quiet, so each access has its own limit
    foreach (cores[i]) begin
      age = cores[i].oldest_age(now);
      if (age > cfg.access_limit) begin
        tb_log::fail($sformatf("core %0d: an access has waited %0d cycles", i, age));
        stop_on_hang();
      end
    end
    age = io.oldest_age(now);
    if (age > cfg.access_limit) begin
      tb_log::fail($sformatf("I/O agent: a request has waited %0d cycles", age));
      stop_on_hang();
    end
  endfunction

  function void stop_on_hang();
    if (stopped) return;
    stopped = 1'b1;
    dump();
    tb_log::finish();
  endfunction

  function void dump();
    foreach (cores[i]) begin
      core_model core;
      core = cores[i];
      tb_log::info($sformatf("core %0d: %0d to issue, %0d in flight, %0d outstanding, presented %s, ready %0b, attached %0b",
                   i, core.to_issue.size(), core.inflight.size(), core.outstanding_count,
                   core.presented == null ? "none" : core.presented.describe(), core_vif[i].core_req_ready,
                   links[i].attached));
      foreach (core.inflight[j])
        if (!core.inflight[j].done)
          tb_log::info($sformatf("  waiting since %0d: %s", core.inflight[j].accept_cycle,
                       core.inflight[j].describe()));
      tb_log::info($sformatf("  link: credits REQ %0d SRSP %0d ACK %0d SNP %0d DAT %0d, %0d grants open",
                   links[i].credits[0], links[i].credits[1], links[i].credits[2], links[i].credits[3],
                   links[i].credits[4], links[i].open_grants.size()));
      foreach (links[i].open_grants[line]) tb_log::info($sformatf("  grant open for %h", line));
    end
    foreach (io.inflight[i])
      if (!io.inflight[i].done)
        tb_log::info($sformatf("I/O: waiting since %0d: %s", io.inflight[i].sent_at, io.inflight[i].describe()));
    tb_log::info($sformatf("memory: %0d reads, %0d writes, %0d B waiting", memory.reads.size(),
                 memory.writes.size(), memory.responses.size()));
  endfunction

  // Waiting
  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(negedge home_vif.clk);
  endtask

  function bit core_ready(int core);
    return links[core].attached && core_vif[core].core_req_ready;
  endfunction

  task wait_attached(int core);
    while (!core_ready(core)) @(negedge home_vif.clk);
  endtask

  task wait_all_attached();
    foreach (cores[i]) wait_attached(i);
    while (!(io.initial_returned && io.req_credits == IOREQ_CREDITS)) @(negedge home_vif.clk);
  endtask

  // Wait until every agent, link and the memory have nothing in flight
  task wait_quiet(int unsigned cycles = 16);
    int unsigned calm;
    calm = 0;
    while (calm < cycles) begin
      @(negedge home_vif.clk);
      calm = busy() ? 0 : calm + 1;
    end
  endtask

  function void stop_traffic();
    foreach (cores[i]) cores[i].stream_remaining = 0;
    io.random_enabled = 1'b0;
  endfunction

  // APB4 transfers, driven at the falling edge, to a core's L1D or to the home
  function void apb_idle_core(int core);
    core_vif[core].psel = 1'b0;
    core_vif[core].penable = 1'b0;
    core_vif[core].pwrite = 1'b0;
    core_vif[core].paddr = '0;
    core_vif[core].pwdata = '0;
    core_vif[core].pstrb = '0;
    core_vif[core].pprot = '0;
  endfunction

  function void apb_idle_home();
    home_vif.psel = 1'b0;
    home_vif.penable = 1'b0;
    home_vif.pwrite = 1'b0;
    home_vif.paddr = '0;
    home_vif.pwdata = '0;
    home_vif.pstrb = '0;
    home_vif.pprot = '0;
  endfunction

  task l1d_access(int core, bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                  output bit error);
    int unsigned waits;
    @(negedge home_vif.clk);
    core_vif[core].psel = 1'b1;
    core_vif[core].penable = 1'b0;
    core_vif[core].pwrite = write;
    core_vif[core].paddr = addr;
    core_vif[core].pwdata = wdata;
    core_vif[core].pstrb = write ? 4'hF : 4'h0;
    @(negedge home_vif.clk);
    core_vif[core].penable = 1'b1;
    waits = 0;
    while (core_vif[core].pready !== 1'b1) begin
      if (++waits == 64) begin
        tb_log::fail($sformatf("core %0d: APB access to %h: PREADY low for 64 cycles", core, addr));
        stop_on_hang();
      end
      @(negedge home_vif.clk);
    end
    rdata = core_vif[core].prdata;
    error = core_vif[core].pslverr;
    @(negedge home_vif.clk);
    apb_idle_core(core);
  endtask

  task home_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                   output bit error);
    int unsigned waits;
    @(negedge home_vif.clk);
    home_vif.psel = 1'b1;
    home_vif.penable = 1'b0;
    home_vif.pwrite = write;
    home_vif.paddr = addr;
    home_vif.pwdata = wdata;
    home_vif.pstrb = write ? 4'hF : 4'h0;
    @(negedge home_vif.clk);
    home_vif.penable = 1'b1;
    waits = 0;
    while (home_vif.pready !== 1'b1) begin
      if (++waits == 64) begin
        tb_log::fail($sformatf("home: APB access to %h: PREADY low for 64 cycles", addr));
        stop_on_hang();
      end
      @(negedge home_vif.clk);
    end
    rdata = home_vif.prdata;
    error = home_vif.pslverr;
    @(negedge home_vif.clk);
    apb_idle_home();
  endtask
endclass
