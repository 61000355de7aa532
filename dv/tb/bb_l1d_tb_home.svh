// Directory home node with memory

typedef class peer_cache;
typedef class channel_monitor;

class home_txn;
  int              requester;
  req_msg_e        kind;
  txn_id_t         txn;
  line_addr_t      line;
  longint unsigned arrival;
  longint unsigned ready_at;
  bit              probe;
  snp_msg_e        probe_msg;
  paddr_t          addr;
  bit [63:0]       operand;
  bit [7:0]        strb;
  amo_fn_e         fn;
  bit              pending[AGENTS];
  bit              data_valid;
  bit              data_kept;
  bit [511:0]      data;
  bit              aborted;
endclass

class home_line;
  int              owner;
  bit              owner_dirty;
  bit              sharer[AGENTS];
  home_txn         active;
  bit              held;
  home_txn         queue[$];
  longint unsigned core_victim_until;
  bit              core_victim_dirty;
  bit              core_victim_unseen;
  bit [511:0]      core_victim_data;

  function new();
    owner = -1;
  endfunction
endclass

// A snoop to the cache and what the home knew when it sent it
class snoop_to_core;
  line_addr_t      line;
  snp_msg_e        msg;
  home_txn         txn;
  bit              holder;
  bit              victim_window;
  longint unsigned arrival;
endclass

class dat_entry;
  dat_flit_t       flit;
  longint unsigned ready_at;
  longint unsigned deadline;
  bit              evict_ack;
endclass

// A directed snoop sent a number of cycles after a home event
typedef enum int {
  AFTER_WRITEBACK,
  AFTER_EVICT_ACK,
  AFTER_DETACH
} snoop_trigger_e;

class timed_snoop;
  snoop_trigger_e  trigger;
  int unsigned     offset;
  line_addr_t      line;
  snp_msg_e        msg;
  bit              scheduled;
  longint unsigned due;
  bit              sent;
endclass

// Beat order, errors and spacing of one planned Fill
class fill_plan;
  int unsigned order[8];
  bit          err[8];
  int unsigned gap[8];
endclass

class fill_record;
  line_addr_t      line;
  longint unsigned request;
  longint unsigned first_flit;
  longint unsigned last_flit;
  int unsigned     flits;
endclass

class home_node;
  virtual bb_l1d_tb_if vif;
  tb_config            cfg;
  tb_rng               rng;
  coherence_checker    coherence;
  channel_monitor      monitor;
  peer_cache           peers[AGENTS];

  bit [511:0]          memory[bit [33:0]];
  home_line            lines[bit [33:0]];
  bit                  busy_lines[bit [33:0]];
  line_addr_t          probe_lines[$];

  // Endpoint of the cache
  bit                  link_up;
  longint unsigned     link_up_at;
  bit                  credits_granted;
  bit                  core_attached;
  bit                  attach_pending;
  credit_return        req_return;
  credit_return        srsp_return;
  credit_return        ack_return;
  credit_count         snp_credits;
  credit_count         dat_credits;
  snoop_to_core        snp_queue[$];
  snoop_to_core        snp_out[$];
  dat_entry            dat_queue[$];
  bit                  txn_open[16];
  fill_record          fill_by_txn[8];
  fill_record          fills[$];
  longint unsigned     fill_flit_cycles[$];
  bit                  record_fills;
  bit                  snoop_detached_allowed;
  int unsigned         fill_flits_sent;

  // Directed-test hooks
  int unsigned         request_delay[bit [33:0]];
  bit                  parked[bit [33:0]];
  int unsigned         txn_grants[8];
  int unsigned         txn_reuses;
  int unsigned         core_grants[bit [33:0]];
  int unsigned         core_writebacks[bit [33:0]];
  bit                  snoop_core_lines[bit [33:0]];
  int unsigned         req_credits_let_through;
  timed_snoop          timed_snoops[$];
  fill_plan            fill_plans[bit [33:0]];
  longint unsigned     detach_cycle;
  longint unsigned     evict_ack_cycle;

  // Stray DAT flits, one per cycle ahead of the queue, until a REQ of stray_until leaves. The
  // flit in that REQ's own cycle takes the REQ's txn. With stray_after_fill set, they start in
  // the cycle after the last Fill flit of that txn.
  bit                  stray_armed;
  bit                  stray_rotate;
  int                  stray_after_fill;
  int unsigned         stray_fill_flits;
  dat_flit_t           stray_flits[$];
  req_msg_e            stray_until;
  bit                  stray_req_now;
  txn_id_t             stray_req_txn;
  longint unsigned     stray_req_cycle;
  int unsigned         stray_sent;
  int unsigned         stray_skipped;
  dat_flit_t           strays_sent[$];
  longint unsigned     stray_cycles[$];

  // Flit assembly
  bit                  writeback_active;
  req_flit_t           writeback_header;
  bit [511:0]          writeback_data;
  bit                  srsp_active;
  srsp_msg_e           srsp_msg;
  bit [511:0]          srsp_data;

  // Statistics
  int unsigned         requests[req_msg_e];
  int unsigned         core_responses[2][4];
  int unsigned         stale_evictions;
  int unsigned         upgrade_fills;
  int unsigned         error_fills;
  int unsigned         probes;

  function new(virtual bb_l1d_tb_if vif, tb_config cfg, tb_rng rng, coherence_checker coherence);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
    this.coherence = coherence;
    req_return = new();
    srsp_return = new();
    ack_return = new();
    snp_credits = new();
    dat_credits = new();
    stray_after_fill = -1;
  endfunction

  // Memory and directory
  function bit [511:0] initial_line(bit [33:0] line);
    bit [511:0] data;
    for (int i = 0; i < 64; i++) data[i*8+:8] = coherence.initial_value({line, 6'(i)});
    return data;
  endfunction

  function bit [511:0] read_memory(bit [33:0] line);
    return memory.exists(line) ? memory[line] : initial_line(line);
  endfunction

  function home_line get_line(bit [33:0] line);
    if (!lines.exists(line)) lines[line] = new();
    return lines[line];
  endfunction

  function bit holder(home_line entry, int agent);
    if (agent == AGENT_CORE && !core_attached) return 1'b0;
    return entry.owner == agent || entry.sharer[agent];
  endfunction

  function bit other_holder(home_line entry, int agent);
    for (int other = 0; other < AGENTS; other++)
      if (other != agent && holder(entry, other)) return 1'b1;
    return 1'b0;
  endfunction

  function void remove_holder(home_line entry, int agent);
    if (entry.owner == agent) begin
      entry.owner = -1;
      entry.owner_dirty = 1'b0;
    end
    entry.sharer[agent] = 1'b0;
  endfunction

  function void set_only_owner(home_line entry, int agent);
    foreach (entry.sharer[i]) entry.sharer[i] = 1'b0;
    entry.owner = agent;
  endfunction

  function bit core_holds_any();
    foreach (lines[line]) if (lines[line].owner == AGENT_CORE || lines[line].sharer[AGENT_CORE])
      return 1'b1;
    return 1'b0;
  endfunction

  function bit idle();
    return busy_lines.size() == 0 && snp_queue.size() == 0 && snp_out.size() == 0 &&
           dat_queue.size() == 0 && !writeback_active && !srsp_active;
  endfunction

  // Reset of the endpoint, together with the cache
  function void reset_endpoint(longint unsigned now);
    link_up = 1'b0;
    link_up_at = now + cfg.link_up_delay;
    credits_granted = 1'b0;
    core_attached = 1'b0;
    attach_pending = 1'b0;
    req_return.clear();
    srsp_return.clear();
    ack_return.clear();
    snp_credits.clear();
    dat_credits.clear();
    dat_queue.delete();
    writeback_active = 1'b0;
    srsp_active = 1'b0;
    forget_core();
  endfunction

  // Forget every line and transaction of the cache
  function void forget_core();
    bit [33:0] keys[$];
    home_txn   kept[$];
    foreach (lines[line]) keys.push_back(line);
    foreach (keys[i]) begin
      home_line entry;
      entry = lines[keys[i]];
      remove_holder(entry, AGENT_CORE);
      entry.core_victim_dirty = 1'b0;
      entry.core_victim_unseen = 1'b0;
      kept.delete();
      foreach (entry.queue[j]) if (entry.queue[j].requester != AGENT_CORE) kept.push_back(entry.queue[j]);
      entry.queue = kept;
      if (entry.active != null) begin
        if (entry.active.requester == AGENT_CORE || entry.active.probe) begin
          entry.active.aborted = 1'b1;
          if (entry.active.data_valid && !entry.active.data_kept) memory[keys[i]] = entry.active.data;
          entry.active = null;
          entry.held = 1'b0;
        end else begin
          entry.active.pending[AGENT_CORE] = 1'b0;
        end
      end
      if (entry.active == null && entry.queue.size() == 0) busy_lines.delete(keys[i]);
    end
    snp_queue.delete();
    snp_out.delete();
    foreach (txn_open[i]) txn_open[i] = 1'b0;
    foreach (txn_grants[i]) txn_grants[i] = 0;
    core_grants.delete();
  endfunction

  // Per-cycle work, after the monitor has sampled the same edge
  function void step(longint unsigned now);
    if (!vif.rst_n) begin
      drive_idle();
      if (cfg.home_up_in_reset && now >= link_up_at) link_up = 1'b1;
      vif.home_link_up = link_up;
      return;
    end
    // Raise the link and count returned credits
    if (!link_up && now >= link_up_at) link_up = 1'b1;
    snp_credits.update(now);
    dat_credits.update(now);

    if (link_up) begin
      if (vif.l1d_link_up && !credits_granted) begin
        credits_granted = 1'b1;
        repeat (cfg.req_credits) req_return.schedule(now);
        repeat (cfg.srsp_credits) srsp_return.schedule(now);
        repeat (cfg.ack_credits) ack_return.schedule(now);
      end
      if (vif.snp_credit) snp_credits.returned(now + rng.below(cfg.snp_credit_delay + 1));
      if (vif.dat_credit) dat_credits.returned(now + rng.below(cfg.dat_credit_delay + 1));
      // Take the flits of this cycle
      if (vif.req_valid) receive_req(vif.req, now);
      if (vif.srsp_valid) receive_srsp(vif.srsp, now);
      if (vif.ack_valid) receive_ack(vif.ack, now);
    end

    // Start the directed snoops that are due
    start_timed_snoops(now);

    // Move transactions on and drive the channels
    advance(now);
    if (cfg.probe_percent != 0) maybe_probe(now);
    drive(now);
  endfunction

  function void drive_idle();
    vif.home_link_up = 1'b0;
    vif.snp_valid = 1'b0;
    vif.snp = '0;
    vif.dat_valid = 1'b0;
    vif.dat = '0;
    vif.req_credit = 1'b0;
    vif.srsp_credit = 1'b0;
    vif.ack_credit = 1'b0;
  endfunction

  // REQ from the cache
  function void receive_req(req_flit_t flit, longint unsigned now);
    req_return.schedule(now + 1 + rng.below(cfg.req_credit_delay + 1));
    if (writeback_active) begin
      if (flit.data_flit) begin
        writeback_data[flit.beat*64+:64] = flit.data;
        if (flit.last) begin
          writeback_active = 1'b0;
          core_eviction(writeback_header, 1'b1, writeback_data, now);
        end
        return;
      end
      writeback_active = 1'b0;
    end
    if (flit.data_flit) begin
      tb_log::fail($sformatf("REQ data flit outside a WriteBackDirty (txn %0d)", flit.txn));
      return;
    end
    requests[flit.msg]++;
    if (stray_armed && flit.msg == stray_until) begin
      stray_req_now = 1'b1;
      stray_req_txn = flit.txn;
      stray_req_cycle = now;
    end
    case (flit.msg)
      REQ_WRITEBACK_DIRTY: begin
        writeback_active = 1'b1;
        writeback_header = flit;
        writeback_data = '0;
      end
      REQ_EVICT_CLEAN: core_eviction(flit, 1'b0, '0, now);
      REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_ATOMIC_UNCACHED: core_request(flit, now);
      REQ_ATTACH: receive_attach(flit, now);
      REQ_DETACH: receive_detach(flit, now);
      default: tb_log::fail($sformatf("REQ with unknown message %0d", flit.msg));
    endcase
  endfunction

  function void core_request(req_flit_t flit, longint unsigned now);
    home_txn transaction;
    bit      atomic;
    atomic = flit.msg == REQ_ATOMIC_UNCACHED;
    tb_log::check(core_attached, $sformatf("%s from a detached cache", flit.msg.name()));
    // An MSHR may be reused while the ACKs of two earlier grants wait, one for an ACK credit and
    // one held for an LR, so two answered and unacknowledged grants per ID are allowed
    tb_log::check(flit.txn < 8 && !txn_open[flit.txn] && txn_grants[flit.txn[2:0]] <= 2, $sformatf(
                  "%s uses txn %0d, which is not a free MSHR id", flit.msg.name(), flit.txn));
    if (flit.txn < 8 && txn_grants[flit.txn[2:0]] != 0) txn_reuses++;
    tb_log::check(atomic ? 1'b1 : flit.addr[5:0] == 0, $sformatf(
                  "%s address %h is not a line address", flit.msg.name(), flit.addr));
    tb_log::check(!atomic || !cfg.amo_en, "AtomicUncached from a build with AMO execution");
    if (flit.txn < 8) txn_open[flit.txn] = 1'b1;
    transaction = new();
    transaction.requester = AGENT_CORE;
    transaction.kind = flit.msg;
    transaction.txn = flit.txn;
    transaction.line = flit.addr[39:6];
    transaction.arrival = now;
    transaction.addr = flit.addr;
    transaction.operand = flit.data;
    transaction.strb = flit.strb;
    transaction.fn = flit.amo_fn;
    enqueue(transaction);
    if (record_fills && flit.msg != REQ_UPGRADE) begin
      fill_record record;
      record = new();
      record.line = transaction.line;
      record.request = now;
      fill_by_txn[flit.txn[2:0]] = record;
      fills.push_back(record);
    end
  endfunction

  function void enqueue(home_txn transaction);
    get_line(transaction.line).queue.push_back(transaction);
    busy_lines[transaction.line] = 1'b1;
  endfunction

  // Evictions are processed at once, whatever the line is waiting for
  function void core_eviction(req_flit_t header, bit dirty, bit [511:0] data, longint unsigned now);
    home_line entry;
    dat_entry ack;
    tb_log::check(header.txn >= 8 && header.txn <= 11 && !txn_open[header.txn], $sformatf(
                  "%s uses txn %0d, which is not a free victim id", header.msg.name(), header.txn));
    txn_open[header.txn] = 1'b1;
    if (dirty) core_writebacks[header.addr[39:6]]++;
    entry = get_line(header.addr[39:6]);

    // Check a stale writeback against the data its entry already answered
    if (dirty && entry.core_victim_unseen)
      tb_log::check(data == entry.core_victim_data, $sformatf(
                    "WriteBackDirty of %h differs from the InvalidData its victim entry answered",
                    header.addr[39:6]));
    evict_common(AGENT_CORE, entry, header.addr[39:6], dirty, data);
    if (dirty) trigger_snoops(AFTER_WRITEBACK, now);
    entry.core_victim_dirty = dirty;
    entry.core_victim_unseen = 1'b0;
    entry.core_victim_data = data;
    entry.core_victim_until = now + cfg.evict_ack_latency + 64;
    ack = new();
    ack.flit = '0;
    ack.flit.msg = DAT_EVICT_ACK;
    ack.flit.txn = header.txn;
    ack.flit.err = rng.chance(cfg.evict_ack_error_percent);
    ack.ready_at = now + cfg.evict_ack_latency;
    ack.deadline = now + (cfg.evict_ack_latency > 24 ? cfg.evict_ack_latency : 24);
    ack.evict_ack = 1'b1;
    dat_queue.push_back(ack);

    // Snoop the victim entry while it waits for its EvictAck
    if (core_attached && rng.chance(cfg.probe_after_evict_percent) && entry.active == null &&
        entry.queue.size() == 0 && !holder(entry, AGENT_CORE))
      start_probe(header.addr[39:6], rng.chance(50) ? SNP_SHARED : SNP_INVALID, now);
  endfunction

  function void evict_common(int agent, home_line entry, bit [33:0] line, bit dirty, bit [511:0] data);
    if (dirty) begin
      if (entry.owner == agent) begin
        if (agent == AGENT_CORE) coherence.owner_data(line, data, "WriteBackDirty");
        memory[line] = data;
        entry.owner = -1;
        entry.owner_dirty = 1'b0;
      end else if (entry.sharer[agent]) begin
        tb_log::fail($sformatf("WriteBackDirty of %h from %s, recorded as a sharer", line,
                     agent_name(agent)));
        entry.sharer[agent] = 1'b0;
      end else begin
        stale_evictions++;
      end
    end else begin
      if (entry.owner == agent) begin
        tb_log::check(!entry.owner_dirty, $sformatf("EvictClean of %h from %s, which holds it dirty",
                      line, agent_name(agent)));
        entry.owner = -1;
        entry.owner_dirty = 1'b0;
      end else if (entry.sharer[agent]) begin
        entry.sharer[agent] = 1'b0;
      end else begin
        stale_evictions++;
      end
    end
  endfunction

  function void receive_attach(req_flit_t flit, longint unsigned now);
    dat_entry ack;
    tb_log::check(flit.txn == TXN_PWR, $sformatf("Attach with txn %0d", flit.txn));
    tb_log::check(!core_attached && !attach_pending, "Attach from an attached cache");
    forget_core();
    attach_pending = 1'b1;
    ack = new();
    ack.flit = '0;
    ack.flit.msg = DAT_ATTACH_ACK;
    ack.flit.txn = TXN_PWR;
    ack.ready_at = now + cfg.attach_latency;
    ack.deadline = '1;
    dat_queue.push_back(ack);
  endfunction

  function void receive_detach(req_flit_t flit, longint unsigned now);
    dat_entry     ack;
    snoop_to_core answering[$];
    tb_log::check(flit.txn == TXN_PWR, $sformatf("Detach with txn %0d", flit.txn));
    tb_log::check(core_attached, "Detach from a detached cache");
    tb_log::check(!core_holds_any(), "Detach while the directory still records lines of the cache");
    for (int id = 0; id < 12; id++)
      tb_log::check(!txn_open[id], $sformatf("Detach while txn %0d of the cache is open", id));
    tb_log::check(core_grants.size() == 0, "Detach while a grant waits for its ACK");

    // Keep the snoops already sent. The cache was attached when they arrived and still answers them.
    answering = snp_out;
    forget_core();
    snp_out = answering;
    core_attached = 1'b0;
    detach_cycle = now;
    trigger_snoops(AFTER_DETACH, now);
    ack = new();
    ack.flit = '0;
    ack.flit.msg = DAT_DETACH_ACK;
    ack.flit.txn = TXN_PWR;
    ack.ready_at = now + cfg.attach_latency;
    ack.deadline = '1;
    dat_queue.push_back(ack);
  endfunction

  // SRSP from the cache
  function void receive_srsp(srsp_flit_t flit, longint unsigned now);
    snoop_to_core snoop;
    srsp_return.schedule(now + 1 + rng.below(cfg.srsp_credit_delay + 1));
    if (!srsp_active) begin
      srsp_active = 1'b1;
      srsp_msg = flit.msg;
      srsp_data = '0;
    end
    srsp_data[flit.beat*64+:64] = flit.data;
    if (!flit.last) return;
    srsp_active = 1'b0;
    if (snp_out.size() == 0) begin
      tb_log::fail($sformatf("SRSP %s for %h without a snoop", flit.msg.name(), flit.line));
      return;
    end
    snoop = snp_out.pop_front();
    core_responses[snoop.msg][srsp_msg]++;
    if (snoop.txn.probe) probe_response(snoop, srsp_msg, srsp_data, now);
    else handle_response(AGENT_CORE, snoop.line, srsp_msg, srsp_data, snoop.txn, snoop.msg,
                         snoop.victim_window || get_line(snoop.line).core_victim_until >= now);
  endfunction

  // Apply one snoop response to the transaction that sent the snoop
  function void handle_response(int agent, bit [33:0] line, srsp_msg_e msg, bit [511:0] data,
                                home_txn transaction, snp_msg_e sent, bit victim_window = 1'b0);
    home_line entry;
    string    what;
    entry = get_line(line);
    if (transaction != null && transaction.aborted && agent != AGENT_CORE) begin
      aborted_response(entry, line, agent, msg, data);
      return;
    end
    if (entry.active != transaction || transaction == null || !transaction.pending[agent]) begin
      tb_log::fail($sformatf("%s answered a snoop of %h that is no longer open", agent_name(agent), line));
      return;
    end
    transaction.pending[agent] = 1'b0;
    what = $sformatf("%s to %s for %h", sent.name(), agent_name(agent), line);
    if (msg == SRSP_OWNED_DATA || msg == SRSP_SHARED)
      tb_log::check(sent == SNP_SHARED, $sformatf("%s answered %s", what, msg.name()));
    if (msg == SRSP_OWNED_DATA || msg == SRSP_INVALID_DATA) begin
      if (agent == AGENT_CORE && entry.owner != AGENT_CORE) begin
        if (entry.sharer[AGENT_CORE]) begin
          tb_log::fail($sformatf("%s: dirty data from a cache recorded as sharer", what));
        end else begin
          victim_response(entry, what, msg, data, victim_window);
          return;
        end
      end
      if (agent == AGENT_CORE && entry.owner == AGENT_CORE) begin
        coherence.owner_data(line, data, $sformatf("%s data", what));

        // Record the data that a dirty victim entry may answer with until its EvictAck
        if (msg == SRSP_INVALID_DATA) begin
          entry.core_victim_dirty = 1'b1;
          entry.core_victim_unseen = 1'b1;
          entry.core_victim_data = data;
        end
      end
      transaction.data_valid = 1'b1;
      transaction.data = data;
    end
    if (agent == AGENT_CORE && msg == SRSP_INVALID) entry.core_victim_unseen = 1'b0;
    case (msg)
      SRSP_OWNED_DATA: begin
        transaction.data_kept = entry.owner == agent;
        if (transaction.data_kept) entry.owner_dirty = 1'b1;
      end
      SRSP_SHARED: begin
        if (entry.owner == agent) begin
          tb_log::check(!entry.owner_dirty, $sformatf("%s: dirty owner answered without data", what));
          entry.owner = -1;
          entry.sharer[agent] = 1'b1;
        end
      end
      SRSP_INVALID_DATA: begin
        transaction.data_kept = 1'b0;
        remove_holder(entry, agent);
      end
      default: begin
        if (entry.owner == agent)
          tb_log::check(!entry.owner_dirty, $sformatf("%s: dirty owner answered without data", what));
        remove_holder(entry, agent);
      end
    endcase
  endfunction

  // Check and drop data from a cache that the directory does not record. Such data can only come
  // from a dirty victim entry, and the home has already taken it from the first snoop or the writeback.
  function void victim_response(home_line entry, string what, srsp_msg_e msg, bit [511:0] data,
                                bit victim_window);
    tb_log::check(msg == SRSP_INVALID_DATA, $sformatf("%s, a line the cache does not hold, answered %s",
                  what, msg.name()));
    if (!entry.core_victim_dirty || !(entry.core_victim_unseen || victim_window)) begin
      tb_log::fail($sformatf("%s, a line the cache does not hold, returned data", what));
      return;
    end
    tb_log::check(data == entry.core_victim_data, $sformatf(
                  "%s: victim data differs from the line's last data from the cache", what));
  endfunction

  // A peer answers a snoop of a transaction that a reset of the cache has dropped
  function void aborted_response(home_line entry, bit [33:0] line, int agent, srsp_msg_e msg,
                                 bit [511:0] data);
    if (msg == SRSP_INVALID_DATA || msg == SRSP_OWNED_DATA) begin
      if (entry.owner == agent || msg == SRSP_INVALID_DATA) memory[line] = data;
    end
    if (msg == SRSP_INVALID_DATA || msg == SRSP_INVALID) remove_holder(entry, agent);
    if (msg == SRSP_SHARED && entry.owner == agent) begin
      entry.owner = -1;
      entry.sharer[agent] = 1'b1;
    end
  endfunction

  function void probe_response(snoop_to_core snoop, srsp_msg_e msg, bit [511:0] data,
                               longint unsigned now);
    home_line entry;
    entry = get_line(snoop.line);
    if (msg == SRSP_INVALID_DATA || msg == SRSP_OWNED_DATA)
      victim_response(entry, $sformatf("%s of %h", snoop.msg.name(), snoop.line), msg, data,
                      snoop.victim_window || entry.core_victim_until >= now);
    else
      tb_log::check(msg == SRSP_INVALID, $sformatf("%s of %h, a line the cache does not hold, answered %s",
                    snoop.msg.name(), snoop.line, msg.name()));
    if (msg == SRSP_INVALID) entry.core_victim_unseen = 1'b0;
    if (entry.active == snoop.txn) release_line(entry, snoop.line);
  endfunction

  // ACK from the cache
  function void receive_ack(ack_flit_t flit, longint unsigned now);
    home_line entry;
    ack_return.schedule(now + 1 + rng.below(cfg.ack_credit_delay + 1));
    entry = lines.exists(flit.line) ? lines[flit.line] : null;
    if (entry == null || entry.active == null || !entry.held || entry.active.requester != AGENT_CORE) begin
      tb_log::fail($sformatf("ACK for %h (txn %0d), which the home does not hold for the cache",
                   flit.line, flit.txn));
      return;
    end
    tb_log::check(flit.txn == entry.active.txn, $sformatf("ACK for %h with txn %0d, request used txn %0d",
                  flit.line, flit.txn, entry.active.txn));
    if (txn_grants[entry.active.txn[2:0]] != 0) txn_grants[entry.active.txn[2:0]]--;
    if (core_grants.exists(flit.line)) begin
      core_grants[flit.line]--;
      if (core_grants[flit.line] == 0) core_grants.delete(flit.line);
    end else begin
      tb_log::fail($sformatf("ACK for %h, which has no grant waiting for its ACK", flit.line));
    end
    release_line(entry, flit.line);
  endfunction

  function void release_line(home_line entry, bit [33:0] line);
    entry.active = null;
    entry.held = 1'b0;
    if (entry.queue.size() == 0) busy_lines.delete(line);
  endfunction

  // Peers reach the home through calls
  function void peer_request(int agent, bit [33:0] line, req_msg_e kind, longint unsigned now,
                            bit first = 1'b0);
    home_txn transaction;
    transaction = new();
    transaction.requester = agent;
    transaction.kind = kind;
    transaction.line = line;
    transaction.arrival = now;
    if (first) begin
      get_line(line).queue.push_front(transaction);
      busy_lines[line] = 1'b1;
    end else begin
      enqueue(transaction);
    end
  endfunction

  function void peer_eviction(int agent, bit [33:0] line, bit dirty, bit [511:0] data);
    evict_common(agent, get_line(line), line, dirty, data);
  endfunction

  function void peer_snoop_response(int agent, bit [33:0] line, srsp_msg_e msg, bit [511:0] data,
                                    snp_msg_e sent, home_txn transaction);
    handle_response(agent, line, msg, data, transaction, sent);
  endfunction

  function void peer_ack(int agent, bit [33:0] line);
    home_line entry;
    entry = get_line(line);
    if (entry.active == null || !entry.held || entry.active.requester != agent) begin
      tb_log::fail($sformatf("home model: %s acknowledged %h without a hold", agent_name(agent), line));
      return;
    end
    release_line(entry, line);
  endfunction

  // Start and answer transactions
  function void advance(longint unsigned now);
    bit [33:0] keys[$];
    foreach (busy_lines[line]) keys.push_back(line);
    foreach (keys[i]) begin
      home_line entry;
      entry = lines[keys[i]];
      if (entry.active == null && entry.queue.size() != 0 && !parked.exists(keys[i]))
        start(entry, keys[i], now);
      if (entry.active != null && !entry.held && !entry.active.probe && responses_done(entry.active) &&
          now >= entry.active.ready_at)
        answer(entry, keys[i], now);
    end
  endfunction

  function bit responses_done(home_txn transaction);
    foreach (transaction.pending[i]) if (transaction.pending[i]) return 1'b0;
    return 1'b1;
  endfunction

  function void start(home_line entry, bit [33:0] line, longint unsigned now);
    home_txn     transaction;
    snp_msg_e    msg;
    int unsigned latency;
    transaction = entry.queue.pop_front();
    entry.active = transaction;
    if ((transaction.kind == REQ_READ_SHARED || transaction.kind == REQ_READ_UNIQUE) &&
        holder(entry, transaction.requester))
      tb_log::fail($sformatf("%s of %h from %s, recorded as holder", transaction.kind.name(), line,
                   agent_name(transaction.requester)));
    msg = transaction.kind == REQ_READ_SHARED ? SNP_SHARED : SNP_INVALID;
    for (int agent = 0; agent < AGENTS; agent++) begin
      if (agent == transaction.requester && transaction.kind != REQ_ATOMIC_UNCACHED) continue;
      // Snoop the cache on a marked line even when it is not recorded, as an inexact directory would
      if (!holder(entry, agent) && !(agent == AGENT_CORE && core_attached && snoop_core_lines.exists(line)))
        continue;
      transaction.pending[agent] = 1'b1;
      send_snoop(agent, line, msg, transaction, now);
    end
    if (transaction.kind == REQ_UPGRADE && holder(entry, transaction.requester))
      latency = cfg.grant_latency;
    else if (transaction.requester == AGENT_CORE) latency = cfg.fill_latency;
    else latency = cfg.peer_latency;
    if (transaction.requester == AGENT_CORE && request_delay.exists(line)) latency += request_delay[line];
    transaction.ready_at = transaction.arrival + latency;
    if (transaction.ready_at <= now) transaction.ready_at = now + 1;
  endfunction

  function void send_snoop(int agent, bit [33:0] line, snp_msg_e msg, home_txn transaction,
                           longint unsigned now);
    snoop_to_core snoop;
    if (agent != AGENT_CORE) begin
      peers[agent].snoop(line, msg, transaction, now);
      return;
    end
    snoop = new();
    snoop.line = line;
    snoop.msg = msg;
    snoop.txn = transaction;
    snoop.holder = !transaction.probe;
    snoop.victim_window = get_line(line).core_victim_until >= now;
    snp_queue.push_back(snoop);
  endfunction

  function void answer(home_line entry, bit [33:0] line, longint unsigned now);
    home_txn    transaction;
    int         agent;
    bit [511:0] value;
    bit         handoff;
    bit         failed;
    moesi_e     grant;
    fill_plan   plan;
    transaction = entry.active;
    agent = transaction.requester;
    value = transaction.data_valid ? transaction.data : read_memory(line);
    handoff = transaction.data_valid && !transaction.data_kept;

    // Atomics are performed here and need no ACK
    if (transaction.kind == REQ_ATOMIC_UNCACHED) begin
      bit [63:0] old_value;
      int        dword;
      if (handoff) memory[line] = value;
      dword = transaction.addr[5:3];
      old_value = value[dword*64+:64];
      value[dword*64+:64] = amo_reference::apply(transaction.fn, old_value, transaction.operand,
                                                 transaction.strb);
      memory[line] = value;
      send_single(DAT_ATOMIC_DATA, transaction.txn, ST_I, old_value, now);
      release_line(entry, line);
      return;
    end

    if (transaction.kind == REQ_UPGRADE && holder(entry, agent)) begin
      set_only_owner(entry, agent);
      entry.owner_dirty = 1'b1;
      entry.held = 1'b1;
      if (agent == AGENT_CORE) begin
        send_single(DAT_UPGRADE_GRANT, transaction.txn, ST_M, '0, now);
        core_granted(transaction, line);
      end
      else peers[agent].grant(line, now);
      return;
    end
    if (transaction.kind == REQ_UPGRADE) upgrade_fills++;

    // Pick the grant and record the new holder. A planned Fill with err on some flits keeps its
    // grant state on every flit but records no copy.
    plan = agent == AGENT_CORE && fill_plans.exists(line) ? fill_plans[line] : null;
    failed = agent == AGENT_CORE && rng.chance(cfg.error_fill_percent);
    if (plan != null) begin
      failed = 1'b0;
      foreach (plan.err[i]) if (plan.err[i]) failed = 1'b1;
    end
    if (failed && plan == null) grant = ST_S;
    else if (transaction.kind == REQ_READ_SHARED)
      grant = cfg.grant_exclusive && !other_holder(entry, agent) ? ST_E : ST_S;
    else grant = rng.chance(cfg.grant_modified_percent) ? ST_M : ST_E;
    if (handoff && (failed || grant != ST_M)) memory[line] = value;
    if (!failed) begin
      if (grant == ST_S) begin
        entry.sharer[agent] = 1'b1;
      end else if (transaction.kind == REQ_READ_SHARED) begin
        entry.owner = agent;
        entry.owner_dirty = 1'b0;
      end else begin
        set_only_owner(entry, agent);
        entry.owner_dirty = grant == ST_M;
      end
    end
    entry.held = 1'b1;
    if (agent == AGENT_CORE && plan != null) begin
      send_planned_fill(transaction.txn, grant, plan, value, now);
      fill_plans.delete(line);
      core_granted(transaction, line);
    end else if (agent == AGENT_CORE) begin
      send_fill(transaction.txn, grant, failed, value, now);
      core_granted(transaction, line);
    end else begin
      peers[agent].fill(line, grant, value, now);
    end
  endfunction

  // The request is answered, so its MSHR may be reused before the ACK
  function void core_granted(home_txn transaction, bit [33:0] line);
    home_line entry;

    // Drop the victim record of the line. A miss waits for the EvictAck of its line, and a
    // snoop may have taken the line from the cache while its Upgrade waited here.
    entry = get_line(line);
    entry.core_victim_dirty = 1'b0;
    entry.core_victim_unseen = 1'b0;

    txn_open[transaction.txn] = 1'b0;
    txn_grants[transaction.txn[2:0]]++;
    core_grants[line]++;
  endfunction

  // Put a DAT flit on the channel that no transaction asked for
  function void inject_dat(dat_flit_t flit, longint unsigned now);
    dat_entry entry;
    entry = new();
    entry.flit = flit;
    entry.ready_at = now;
    entry.deadline = '1;
    dat_queue.push_back(entry);
  endfunction

  function void send_single(dat_msg_e msg, txn_id_t txn, moesi_e state, bit [63:0] data,
                            longint unsigned now);
    dat_entry flit;
    flit = new();
    flit.flit = '0;
    flit.flit.msg = msg;
    flit.flit.txn = txn;
    flit.flit.state = state;
    flit.flit.data = data;
    flit.ready_at = now;
    flit.deadline = '1;
    dat_queue.push_back(flit);
  endfunction

  function void send_fill(txn_id_t txn, moesi_e grant, bit failed, bit [511:0] value,
                          longint unsigned now);
    int unsigned order[8];
    foreach (order[i]) order[i] = i;
    if (cfg.shuffle_beats) begin
      for (int i = 7; i > 0; i--) begin
        int unsigned j;
        int unsigned swap;
        j = rng.below(i + 1);
        swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
    end
    if (failed) error_fills++;
    foreach (order[i]) begin
      dat_entry flit;
      flit = new();
      flit.flit = '0;
      flit.flit.msg = DAT_FILL;
      flit.flit.txn = txn;
      flit.flit.beat = 3'(order[i]);
      flit.flit.state = grant;
      flit.flit.err = failed;
      flit.flit.data = value[order[i]*64+:64];
      flit.ready_at = now;
      flit.deadline = '1;
      dat_queue.push_back(flit);
    end
  endfunction

  // Send the flits in plan order, each at least its gap after the one before. A flit with err
  // carries zero data.
  function void send_planned_fill(txn_id_t txn, moesi_e grant, fill_plan plan, bit [511:0] value,
                                  longint unsigned now);
    longint unsigned ready;
    bit              failed;
    ready = now;
    failed = 1'b0;
    foreach (plan.order[i]) begin
      dat_entry flit;
      int unsigned beat;
      beat = plan.order[i];
      ready += plan.gap[i];
      flit = new();
      flit.flit = '0;
      flit.flit.msg = DAT_FILL;
      flit.flit.txn = txn;
      flit.flit.beat = 3'(beat);
      flit.flit.state = grant;
      flit.flit.err = plan.err[beat];
      flit.flit.data = plan.err[beat] ? 64'h0 : value[beat*64+:64];
      flit.ready_at = ready;
      flit.deadline = '1;
      dat_queue.push_back(flit);
      if (plan.err[beat]) failed = 1'b1;
    end
    if (failed) error_fills++;
  endfunction

  // Directed snoops
  function void trigger_snoops(snoop_trigger_e trigger, longint unsigned now);
    foreach (timed_snoops[i]) begin
      if (timed_snoops[i].scheduled || timed_snoops[i].trigger != trigger) continue;
      timed_snoops[i].scheduled = 1'b1;
      timed_snoops[i].due = now + timed_snoops[i].offset;
    end
  endfunction

  function void start_timed_snoops(longint unsigned now);
    foreach (timed_snoops[i]) begin
      timed_snoop snoop;
      home_line   entry;
      snoop = timed_snoops[i];
      if (!snoop.scheduled || snoop.sent || snoop.due != now) continue;
      snoop.sent = 1'b1;
      entry = get_line(snoop.line);
      if (entry.active != null || entry.queue.size() != 0 || holder(entry, AGENT_CORE)) begin
        tb_log::fail($sformatf("directed snoop of %h, which is busy or held", snoop.line));
        continue;
      end
      if (snp_credits.available == 0 || snp_queue.size() != 0)
        tb_log::info($sformatf("directed snoop of %h waits for the SNP channel", snoop.line));
      start_probe(snoop.line, snoop.msg, now);
    end
  endfunction

  // Stray snoops to lines the cache does not hold
  function void maybe_probe(longint unsigned now);
    home_line  entry;
    bit [33:0] line;
    if (!core_attached || snp_queue.size() != 0 || snp_out.size() != 0 || probe_lines.size() == 0) return;
    if (!rng.chance(cfg.probe_percent)) return;
    line = probe_lines[rng.below(probe_lines.size())];
    entry = get_line(line);
    if (entry.active != null || entry.queue.size() != 0 || holder(entry, AGENT_CORE)) return;
    start_probe(line, rng.chance(50) ? SNP_SHARED : SNP_INVALID, now);
  endfunction

  function void probe(bit [33:0] line, snp_msg_e msg, longint unsigned now);
    home_line entry;
    entry = get_line(line);
    if (entry.active != null || entry.queue.size() != 0 || holder(entry, AGENT_CORE)) begin
      tb_log::fail($sformatf("directed stray snoop of %h, which is busy or held", line));
      return;
    end
    start_probe(line, msg, now);
  endfunction

  function void start_probe(bit [33:0] line, snp_msg_e msg, longint unsigned now);
    home_txn transaction;
    transaction = new();
    transaction.requester = -1;
    transaction.probe = 1'b1;
    transaction.line = line;
    transaction.arrival = now;
    transaction.probe_msg = msg;
    get_line(line).active = transaction;
    busy_lines[line] = 1'b1;
    probes++;
    send_snoop(AGENT_CORE, line, msg, transaction, now);
  endfunction

  // Drive SNP, DAT and the credit returns for this cycle
  function void drive(longint unsigned now);
    bit urgent;
    vif.home_link_up = link_up;
    vif.req_credit = req_return.pulse(now, cfg.hold_req_credits && req_credits_let_through == 0);
    if (vif.req_credit && cfg.hold_req_credits) req_credits_let_through--;
    vif.srsp_credit = srsp_return.pulse(now, cfg.hold_srsp_credits);
    vif.ack_credit = ack_return.pulse(now, cfg.hold_ack_credits);

    // Send one snoop
    vif.snp_valid = 1'b0;
    vif.snp = '0;
    if (snp_credits.available != 0 && snp_queue.size() != 0 && !rng.chance(cfg.snp_idle_percent)) begin
      snoop_to_core snoop;
      snoop = snp_queue.pop_front();
      tb_log::check(core_attached || snoop_detached_allowed, "home model would snoop a detached cache");
      tb_log::check(!core_grants.exists(snoop.line), $sformatf(
                    "home model would snoop %h before the cache acknowledged its grant", snoop.line));
      snoop.arrival = now;
      snp_credits.available--;
      snp_out.push_back(snoop);
      vif.snp_valid = 1'b1;
      vif.snp.msg = snoop.msg;
      vif.snp.line = snoop.line;
      monitor_snoop_sent(snoop);
    end

    // Send one DAT flit, a stray one first
    vif.dat_valid = 1'b0;
    vif.dat = '0;
    if (send_stray(now)) begin
      stray_req_now = 1'b0;
      return;
    end
    stray_req_now = 1'b0;
    urgent = evict_ack_due(now);
    if (urgent) dat_credits.update('1);
    if (dat_credits.available != 0 && dat_queue.size() != 0 &&
        (!rng.chance(cfg.dat_idle_percent) || urgent)) begin
      int pick;
      pick = pick_dat(now);
      if (pick >= 0) begin
        dat_entry flit;
        flit = dat_queue[pick];
        dat_queue.delete(pick);
        dat_credits.available--;
        vif.dat_valid = 1'b1;
        vif.dat = flit.flit;
        dat_sent(flit, now);
      end
    end
  endfunction

  // Stop the random DAT idle and the credit delay once the EvictAcks still queued need every
  // cycle left before the nearest deadline. The delayed credits have already come back from the cache.
  function bit send_stray(longint unsigned now);
    dat_flit_t flit;
    if (!stray_armed || stray_flits.size() == 0) return 1'b0;
    if (dat_credits.available == 0) begin
      stray_skipped++;
      if (stray_req_now) stray_armed = 1'b0;
      return 1'b0;
    end
    flit = stray_flits[stray_sent % stray_flits.size()];
    if (stray_rotate) flit.txn = 4'(stray_sent % 8);
    if (stray_req_now) begin
      flit.txn = stray_req_txn;
      stray_armed = 1'b0;
    end
    dat_credits.available--;
    vif.dat_valid = 1'b1;
    vif.dat = flit;
    stray_sent++;
    strays_sent.push_back(flit);
    stray_cycles.push_back(now);
    return 1'b1;
  endfunction

  function bit evict_ack_due(longint unsigned now);
    longint unsigned waiting;
    waiting = 0;
    foreach (dat_queue[i]) if (dat_queue[i].evict_ack) waiting++;
    foreach (dat_queue[i])
      if (dat_queue[i].evict_ack && dat_queue[i].ready_at <= now && dat_queue[i].deadline < now + waiting + 2)
        return 1'b1;
    return 1'b0;
  endfunction

  function int pick_dat(longint unsigned now);
    int ready[$];
    foreach (dat_queue[i]) begin
      if (dat_queue[i].ready_at > now) continue;
      if (dat_queue[i].evict_ack) return i;
      ready.push_back(i);
    end
    if (ready.size() == 0) return -1;
    if (cfg.interleave_percent != 0 && rng.chance(cfg.interleave_percent))
      return ready[rng.below(ready.size())];
    return ready[0];
  endfunction

  function void dat_sent(dat_entry flit, longint unsigned now);
    case (flit.flit.msg)
      DAT_EVICT_ACK: begin
        tb_log::check(now <= flit.deadline, $sformatf(
                      "home model sent EvictAck txn %0d late", flit.flit.txn));
        txn_open[flit.flit.txn] = 1'b0;
        evict_ack_cycle = now;
        trigger_snoops(AFTER_EVICT_ACK, now);
      end
      DAT_ATTACH_ACK: begin
        attach_pending = 1'b0;
        core_attached = 1'b1;
      end
      DAT_ATOMIC_DATA: txn_open[flit.flit.txn] = 1'b0;
      DAT_FILL: begin
        fill_record record;
        fill_flits_sent++;
        if (stray_after_fill >= 0 && int'(flit.flit.txn) == stray_after_fill) begin
          stray_fill_flits++;
          if (stray_fill_flits == 8) begin
            stray_armed = 1'b1;
            stray_after_fill = -1;
          end
        end
        record = fill_by_txn[flit.flit.txn[2:0]];
        if (record_fills) fill_flit_cycles.push_back(now);
        if (record_fills && record != null) begin
          if (record.flits == 0) record.first_flit = now;
          record.last_flit = now;
          record.flits++;
        end
      end
      default: ;
    endcase
  endfunction

  // Implemented after the monitor class is known
  extern function void monitor_snoop_sent(snoop_to_core snoop);
endclass
