// Testbench environment

class home_env;
  virtual bb_home_tb_if vif;
  home_tb_config        cfg;
  tb_rng                rng;
  ref_model             model;
  axi_memory            memory;
  cache_agent           caches[CACHES];
  io_agent              io;
  longint unsigned      now;
  int unsigned          reset_cycles_left;
  longint unsigned      released_at;
  longint unsigned      link_up_at[PORTS];
  bit                   stopped;
  bit                   reset_window;
  longint unsigned      reset_at;
  int unsigned          resets;
  int unsigned          quiet_cycles_checked;
  int unsigned          still_lost;

  function new(virtual bb_home_tb_if vif, home_tb_config cfg, bit [63:0] seed);
    this.vif = vif;
    this.cfg = cfg;
    rng = new(seed);
    model = new();
    memory = new(vif, cfg, rng, model);
    foreach (caches[i]) caches[i] = new(i, vif, cfg, rng, model);
    io = new(vif, cfg, rng, model);
  endfunction

  // Assert reset shortly after time zero, so that the asynchronous reset sees an edge
  task start();
    vif.rst_n = 1'b1;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
    memory.drive_idle();
    foreach (caches[i]) caches[i].drive_idle();
    io.drive_idle();
    reset_cycles_left = 4;
    reset_window = 1'b1;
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
    now++;
    tb_log::cycle = now;
    check_reset_outputs();

    // Release reset at a falling edge, the agents raising their link-up a few cycles later
    if (reset_cycles_left != 0) begin
      reset_cycles_left--;
      if (reset_cycles_left == 0) begin
        vif.rst_n = 1'b1;
        released_at = now;
        foreach (caches[i]) caches[i].reset(now, rng.range(1, 6));
        io.reset(now, rng.range(1, 6));
        foreach (link_up_at[i]) link_up_at[i] = 0;
        tb_log::progress();
      end
      return;
    end

    // Sample every port, then drive every port
    memory.sample(now);
    foreach (caches[i]) caches[i].sample(now);
    io.sample(now);
    foreach (caches[i])
      if (vif.snp_valid[i] && vif.home_link_up[i]) foreach (caches[j]) caches[j].note_snoop(vif.snp[i].line);
    for (int i = 0; i < PORTS; i++) begin
      bit up;
      up = i < CACHES ? vif.home_link_up[i] === 1'b1 : vif.home_io_link_up === 1'b1;
      tb_log::check(up || link_up_at[i] == 0, $sformatf("home link-up of port %0d fell while the home runs", i));
      if (up && link_up_at[i] == 0) begin
        link_up_at[i] = now;
        tb_log::check(now - released_at > DIR_SETS, $sformatf(
                      "home link-up of port %0d rose %0d cycles after reset, before the clear walk of %0d sets",
                      i, now - released_at, DIR_SETS));
      end
    end
    memory.drive(now);
    foreach (caches[i]) caches[i].drive(now);
    io.drive(now);
    watchdog();
  endfunction

  // Reset the home in mid-traffic, asynchronously between two edges. Every cache is reset with
  // it, as the L1D must be when the home's link-up falls, and memory drops its open bursts.
  task reset_home(int unsigned hold);
    @(posedge vif.clk);
    #3;
    vif.rst_n = 1'b0;
    reset_at = now;
    resets++;
    reset_window = 1'b1;
    foreach (caches[i]) caches[i].clear_for_reset();
    io.clear_for_reset();
    memory.clear_for_reset();
    foreach (model.lines[line]) model.rebase(line, memory.read_line(line));
    reset_cycles_left = hold;
    tb_log::info($sformatf("home reset asserted for %0d cycles", hold));
  endtask

  // Nothing leaves the home and no port is ready while it is in reset, and no valid or credit
  // return leaves it before its link-up outputs rise
  function void check_reset_outputs();
    if (vif.rst_n === 1'b0)
      tb_log::check(vif.r_ready === 1'b0 && vif.b_ready === 1'b0 && vif.pready === 1'b0 &&
                    vif.home_link_up === '0 && vif.home_io_link_up === 1'b0, $sformatf(
                    "ready or link-up high in reset: RREADY %b BREADY %b PREADY %b link-up %b I/O %b",
                    vif.r_ready, vif.b_ready, vif.pready, vif.home_link_up, vif.home_io_link_up));
    if (!reset_window) return;
    if (vif.home_link_up !== '0 || vif.home_io_link_up !== 1'b0) begin
      reset_window = 1'b0;
      return;
    end
    quiet_cycles_checked++;
    tb_log::check(vif.snp_valid === '0 && vif.dat_valid === '0 && vif.req_credit === '0 &&
                  vif.srsp_credit === '0 && vif.ack_credit === '0 && vif.io_req_credit === 1'b0 &&
                  vif.io_rsp_valid === 1'b0 && vif.ar_valid === 1'b0 && vif.aw_valid === 1'b0 &&
                  vif.w_valid === 1'b0, $sformatf(
                  "output active in reset or before link-up: SNP %b DAT %b credits REQ %b SRSP %b ACK %b IOREQ %b IORSP %b AR %b AW %b W %b",
                  vif.snp_valid, vif.dat_valid, vif.req_credit, vif.srsp_credit, vif.ack_credit,
                  vif.io_req_credit, vif.io_rsp_valid, vif.ar_valid, vif.aw_valid, vif.w_valid));
  endfunction

  function bit busy();
    foreach (caches[i]) if (!caches[i].idle()) return 1'b1;
    return !io.idle() || !memory.idle();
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
    foreach (caches[c]) begin
      cache_agent agent;
      agent = caches[c];
      tb_log::info($sformatf("cache %0d: attached %0d, %0d lines, %0d ops, %0d REQ queued, %0d ACKs due, snoop %0d, credits REQ %0d SRSP %0d ACK %0d",
                   c, agent.attached, agent.valid_lines(), agent.ops.size(), agent.req_queue.size(),
                   agent.acks.size(), agent.snoop_active, agent.req_credits, agent.srsp_credits,
                   agent.ack_credits));
      foreach (agent.mshrs[i]) if (agent.mshrs[i].busy)
        tb_log::info($sformatf("  txn %0d %s %h beats %b", i, agent.mshrs[i].msg.name(),
                     agent.mshrs[i].line, agent.mshrs[i].beats));
      foreach (agent.victims[i]) if (agent.victims[i].busy)
        tb_log::info($sformatf("  victim %0d %h dirty %0d sent %0d", i, agent.victims[i].line,
                     agent.victims[i].dirty, agent.victims[i].sent));
    end
    foreach (io.open[i]) if (io.open[i] != null)
      tb_log::info($sformatf("I/O txn %0d %s %h beats %0d", i, io.open[i].write ? "WriteUnique" : "ReadOnce",
                   io.open[i].line, io.open[i].beats));
    tb_log::info($sformatf("memory: %0d reads, %0d writes, %0d B waiting", memory.reads.size(),
                 memory.writes.size(), memory.responses.size()));
  endfunction

  // Waiting
  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(negedge vif.clk);
  endtask

  task wait_ready();
    bit ready;
    ready = 1'b0;
    while (!ready) begin
      @(negedge vif.clk);
      ready = io.initial_returned && io.req_credits == cfg.ioreq_credits;
      foreach (caches[i]) if (!caches[i].attached) ready = 1'b0;
    end
  endtask

  task wait_op(cache_op op);
    while (!op.done) @(negedge vif.clk);
  endtask

  // Other traffic can keep the progress watchdog quiet, so an answer that never comes fails here
  task wait_io(io_request request);
    longint unsigned since;
    since = now;
    while (!request.done) begin
      @(negedge vif.clk);
      if (now - since > cfg.stall_limit) begin
        tb_log::fail($sformatf("I/O txn %0d not answered within %0d cycles", request.txn,
                               cfg.stall_limit));
        stop_on_hang();
        since = now;
      end
    end
  endtask

  // Wait until every agent and the memory have nothing in flight
  task wait_quiet();
    int unsigned calm;
    calm = 0;
    while (calm < 16) begin
      @(negedge vif.clk);
      calm = busy() ? 0 : calm + 1;
    end
  endtask

  function void stop_random();
    foreach (caches[i]) begin
      caches[i].random_enabled = 1'b0;
      caches[i].stream_enabled = 1'b0;
    end
    io.random_enabled = 1'b0;
  endfunction

  // Wait for quiet, evicting every line from time to time so that a request waiting for a way
  // of a full snoop-filter set gets one once the random evictions have stopped
  task settle();
    int unsigned calm;
    int unsigned stuck;
    calm = 0;
    stuck = 0;
    while (calm < 16) begin
      @(negedge vif.clk);
      calm = busy() ? 0 : calm + 1;
      stuck = calm == 0 ? stuck + 1 : 0;
      if (stuck % 400 == 399) foreach (caches[i]) if (caches[i].ops.size() == 0) caches[i].flush();
    end
  endtask

  // Write every line back, then compare the memory image with the newest value of every line
  task drain_and_check();
    int unsigned compared;
    stop_random();
    settle();
    foreach (caches[i]) caches[i].flush();
    wait_quiet();
    compared = 0;
    still_lost = 0;
    foreach (model.lines[line]) begin
      line_record record;
      bit [511:0] image;
      record = model.lines[line];
      if (record.lost) continue;
      compared++;
      image = memory.read_line(line);

      // A line lost by a reset and never read since may hold any value it had since its last write
      if (record.reset_lost) begin
        still_lost++;
        tb_log::check(model.find(line, image, record.lost_floor, '1, 1'b0) >= 0, $sformatf(
                      "memory image of lost %h is no version since %0d", line, record.lost_floor));
      end else if (image != record.current() && record.ops.size() != 0) begin
        tb_log::check(model.find(line, image, record.versions.size() - 1) >= 0, $sformatf(
                      "memory image of %h differs from its newest value (version %0d) and its open operations",
                      line, record.versions.size() - 1));
      end else begin
        tb_log::check(image == record.current(), $sformatf(
                      "memory image of %h differs from its newest value (version %0d)", line,
                      record.versions.size() - 1));
      end
      tb_log::check(model.only_orphans(line), $sformatf("line %h has operations left", line));
    end
    tb_log::info($sformatf("final memory image compared for %0d lines, %0d of them lost and not read since",
                 compared, still_lost));
    check_credits();
  endtask

  // Reset one port's device alone: cache 0 to 3, or the I/O port
  function void endpoint_reset(int port, int unsigned hold);
    if (port < CACHES) caches[port].request_reset(hold);
    else io.request_reset(hold);
  endfunction


  // Every credit is back once the traffic has stopped
  function void check_credits();
    foreach (caches[i])
      tb_log::check(caches[i].req_credits == cfg.req_credits && caches[i].srsp_credits == cfg.srsp_credits &&
                    caches[i].ack_credits == cfg.ack_credits && caches[i].home_snp_credits == SNP_CREDITS_MAX &&
                    caches[i].home_dat_credits == DAT_CREDITS_MAX, $sformatf(
                    "cache %0d credits at rest: REQ %0d SRSP %0d ACK %0d SNP %0d DAT %0d", i,
                    caches[i].req_credits, caches[i].srsp_credits, caches[i].ack_credits,
                    caches[i].home_snp_credits, caches[i].home_dat_credits));
    tb_log::check(io.req_credits == cfg.ioreq_credits, $sformatf("I/O agent holds %0d IOREQ credits at rest",
                  io.req_credits));
  endfunction

  // APB4 transfers, driven at the falling edge
  task apb_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                  output bit error);
    int unsigned waits;
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    vif.pstrb = write ? 4'hF : 4'h0;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    waits = 0;
    while (vif.pready !== 1'b1) begin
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
  endtask

  task apb_read(bit [11:0] addr, output bit [31:0] data, output bit error);
    apb_access(1'b0, addr, '0, data, error);
  endtask

  task apb_write(bit [11:0] addr, bit [31:0] data, output bit error);
    bit [31:0] ignored;
    apb_access(1'b1, addr, data, ignored, error);
  endtask
endclass
