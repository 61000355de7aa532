// Core model

class core_access;
  core_op_e        op;
  amo_fn_e         fn;
  paddr_t          addr;
  strb_t           strb;
  data_t           data;
  bit              aq;
  bit              rl;
  core_id_t        id;
  longint          seq;
  longint unsigned accept_cycle;
  longint unsigned rsp_cycle;
  bit              accepted;
  bit              done;
  data_t           rsp_data;
  bit              rsp_err;
  int              names[8];
  bit              named;
  bit              expect_err;
  bit              allow_err;
  int              expect_sc;
  bit              chase;
  bit              after_older;
  bit              final_check;
  int              max_latency;
  core_access      behind;
  bit              ready_after;
  bit              may_wait;
  string           label;

  function new(core_op_e op = OP_LOAD, paddr_t addr = '0, strb_t strb = 8'hFF, data_t data = '0);
    this.op = op;
    this.addr = addr;
    this.strb = strb;
    this.data = data;
    this.fn = AMO_SWAP;
    seq = -1;
    expect_sc = -1;
    max_latency = -1;
    foreach (names[i]) names[i] = -1;
  endfunction

  function bit has_response();
    return op != OP_STORE;
  endfunction

  function string describe();
    return $sformatf("%s%s %s %h/%02h id %0d", label, label.len() != 0 ? ":" : "", op.name(), addr,
                     strb, id);
  endfunction
endclass

class core_model;
  virtual bb_l1d_tb_if vif;
  tb_config            cfg;
  tb_rng               rng;
  coherence_checker    coherence;

  core_access          to_issue[$];
  core_access          presented;
  core_access          outstanding[64];
  int unsigned         outstanding_count;
  core_access          inflight[$];
  longint              next_seq;
  core_access          last_accepted;
  bit [63:0]           last_load_data;
  bit                  stored_dwords[bit [36:0]];

  // Random stream
  int unsigned         stream_remaining;
  bit                  paused;
  line_addr_t          shared_lines[$];
  line_addr_t          private_lines[$];
  line_addr_t          atomic_lines[$];

  // Statistics
  int unsigned         accepted[8];
  int unsigned         responses;
  int unsigned         error_responses;
  int unsigned         sc_success;
  int unsigned         sc_failure;
  int unsigned         max_latency_seen;

  function new(virtual bb_l1d_tb_if vif, tb_config cfg, tb_rng rng, coherence_checker coherence);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
    this.coherence = coherence;
  endfunction

  function bit idle();
    return to_issue.size() == 0 && presented == null && inflight.size() == 0 && stream_remaining == 0;
  endfunction

  function void push(core_access access);
    to_issue.push_back(access);
  endfunction

  // Forget every access after a reset of the cache
  function void reset();
    to_issue.delete();
    presented = null;
    foreach (outstanding[i]) outstanding[i] = null;
    outstanding_count = 0;
    inflight.delete();
    stream_remaining = 0;
    stored_dwords.delete();
  endfunction

  function void step(longint unsigned now);
    if (!vif.rst_n) begin
      drive_idle();
      return;
    end
    // Take the response and check what completed
    if (vif.core_rsp_valid) receive(vif.core_rsp, now);
    retire();
    // Note ready in the cycle after each acceptance
    if (last_accepted != null && last_accepted.accept_cycle + 1 == now)
      last_accepted.ready_after = vif.core_req_ready;
    while (stream_remaining != 0 && to_issue.size() < 4) begin
      stream_remaining--;
      random_access();
    end
    // Present a request and see whether it is taken
    if (presented == null) presented = next_to_present();
    if (presented == null) begin
      drive_idle();
      return;
    end
    vif.core_req_valid = 1'b1;
    vif.core_req.op = presented.op;
    vif.core_req.amo_fn = presented.fn;
    vif.core_req.addr = presented.addr;
    vif.core_req.strb = presented.strb;
    vif.core_req.data = presented.data;
    vif.core_req.aq = presented.aq;
    vif.core_req.rl = presented.rl;
    vif.core_req.id = presented.id;
    if (vif.core_req_ready) begin
      accept(presented, now);
      presented = null;
    end
  endfunction

  function void drive_idle();
    vif.core_req_valid = 1'b0;
    vif.core_req = '0;
  endfunction

  // Take the next access, give it an ID and name the values it writes
  function core_access next_to_present();
    core_access access;
    int         id;
    if (to_issue.size() == 0) return null;
    if (paused) return null;
    access = to_issue[0];
    if ((access.chase || access.after_older) && inflight.size() != 0) return null;
    if (cfg.core_gap_percent != 0 && rng.chance(cfg.core_gap_percent)) return null;
    id = -1;
    if (access.has_response()) begin
      if (outstanding_count >= cfg.core_max_outstanding) return null;
      for (int i = 0; i < 64; i++) begin
        int candidate;
        candidate = (i + int'(rng.below(64))) % 64;
        if (outstanding[candidate] == null) begin
          id = candidate;
          break;
        end
      end
      if (id < 0) return null;
    end
    void'(to_issue.pop_front());
    access.id = id < 0 ? core_id_t'(rng.below(64)) : core_id_t'(id);
    if (access.chase) access.addr = {last_load_data[39:3], 3'b000};
    if ((access.op == OP_STORE || access.op == OP_SC) && !access.named && !access.expect_err &&
        !coherence.is_shadow(access.addr)) begin
      if (!name_values(access)) return null;
    end
    return access;
  endfunction

  function bit name_values(core_access access);
    for (int i = 0; i < 8; i++) begin
      int        name;
      bit [39:0] addr;
      if (!access.strb[i]) continue;
      addr = {access.addr[39:3], 3'(i)};
      name = coherence.allocate(addr);
      if (name < 0) begin
        if (access.op == OP_SC) return 1'b0;
        access.strb[i] = 1'b0;
        continue;
      end
      access.names[i] = name;
      access.data[i*8+:8] = value_names::value(addr, name);
    end
    access.named = 1'b1;
    return access.strb != 0;
  endfunction

  function void accept(core_access access, longint unsigned now);
    if (last_accepted != null && last_accepted.accept_cycle + 1 == now) access.behind = last_accepted;
    last_accepted = access;
    access.accepted = 1'b1;
    access.seq = next_seq++;
    access.accept_cycle = now;
    accepted[access.op]++;
    tb_log::progress();
    tb_log::trace($sformatf("  in  %0d CORE %s", now, access.describe()));
    if (access.op == OP_STORE) begin
      access.may_wait = stored_dwords.exists(access.addr[39:3]) || stored_dwords.size() >= 8;
      stored_dwords[access.addr[39:3]] = 1'b1;
      access.done = 1'b1;
      if (coherence.is_shadow(access.addr) && access.strb != 0)
        coherence.shadow_issued(access.addr, access.data, access.strb);
      if (access.named) begin
        for (int i = 0; i < 8; i++)
          if (access.names[i] >= 0)
            coherence.core_write_accepted({access.addr[39:3], 3'(i)}, access.names[i], access.seq);
      end
    end else begin
      outstanding[access.id] = access;
      outstanding_count++;
    end
    inflight.push_back(access);
  endfunction

  function void receive(core_rsp_t rsp, longint unsigned now);
    core_access access;
    access = outstanding[rsp.id];
    tb_log::progress();
    if (access == null) begin
      tb_log::fail($sformatf("core response with ID %0d, which has no access outstanding", rsp.id));
      return;
    end
    outstanding[rsp.id] = null;
    outstanding_count--;
    access.done = 1'b1;
    access.rsp_data = rsp.data;
    access.rsp_err = rsp.err;
    access.rsp_cycle = now;
    responses++;
    if (rsp.err) error_responses++;
    if (now - access.accept_cycle > max_latency_seen) max_latency_seen = int'(now - access.accept_cycle);
    if (access.max_latency >= 0 && !waited_behind(access, now))
      tb_log::check(now - access.accept_cycle <= access.max_latency, $sformatf(
                    "%s answered after %0d cycles, limit %0d", access.describe(),
                    now - access.accept_cycle, access.max_latency));
    access.behind = null;

    // Forget the stores that have drained
    if (access.op != OP_LOAD && !rsp.err) stored_dwords.delete();
  endfunction

  // Exempt a hit from its latency limit only behind a load or store of its line, accepted in the
  // cycle before it, that can have waited (Bushbaby-L1D interface specification, Latency). A
  // waiting access enters the replay queue, which keeps ready low in the cycle after the hit, so
  // ready must have been low then. A waiting load answers ahead of the hit and after more than
  // 3 cycles.
  //
  // A store waits while the entry of its dword drains or while the 8 entries are taken, and
  // neither is seen at the ports. The store is therefore taken to have waited when an older
  // store to its dword, or older stores to 8 other dwords, can still be buffered. Every store
  // counts as buffered until a FENCE, LR, SC or AMO answers without an error, because each of
  // them is performed with the store buffer empty and the port stays closed until its answer.
  function bit waited_behind(core_access access, longint unsigned now);
    core_access older;
    older = access.behind;
    if (older == null || older.addr[39:6] != access.addr[39:6]) return 1'b0;
    if (older.op != OP_LOAD && older.op != OP_STORE) return 1'b0;
    if (access.ready_after) return 1'b0;
    if (older.op == OP_STORE) return older.may_wait;
    return older.done && older.rsp_cycle < now && older.rsp_cycle - older.accept_cycle > 3;
  endfunction

  // Check completed accesses in program order
  function void retire();
    while (inflight.size() != 0 && inflight[0].done) process(inflight.pop_front());
  endfunction

  function void process(core_access access);
    bit shadow;
    shadow = coherence.is_shadow(access.addr);
    if (access.has_response()) begin
      if (access.rsp_err)
        tb_log::check(access.rsp_data == 0, $sformatf("%s: error response with data %h",
                      access.describe(), access.rsp_data));
      if (access.expect_err) begin
        tb_log::check(access.rsp_err, $sformatf("%s: error response expected", access.describe()));
        return;
      end
      if (access.rsp_err) begin
        tb_log::check(access.allow_err, $sformatf("%s: unexpected error response", access.describe()));
        if (access.op == OP_SC) drop_names(access);
        return;
      end
    end

    case (access.op)
      OP_STORE: begin
        if (access.expect_err) return;
        if (shadow) coherence.shadow_store(access.addr, access.data, access.strb);
        else
          for (int i = 0; i < 8; i++)
            if (access.names[i] >= 0)
              coherence.core_write_retired({access.addr[39:3], 3'(i)}, access.names[i]);
      end
      OP_LOAD, OP_LR: check_load(access, shadow);
      OP_SC: process_sc(access, shadow);
      OP_AMO: begin
        tb_log::check(shadow, $sformatf("%s: AMO outside the atomic lines", access.describe()));
        coherence.shadow_amo(access.addr, access.fn, access.data, access.strb, access.rsp_data,
                           access.describe());
      end
      OP_FENCE: tb_log::check(access.rsp_data == 0, $sformatf("%s: answered %h", access.describe(),
                              access.rsp_data));
      default: ;
    endcase
  endfunction

  function void check_load(core_access access, bit shadow);
    last_load_data = access.rsp_data;
    if (shadow) begin
      coherence.shadow_load(access.addr, access.rsp_data, access.strb, access.describe());
      return;
    end
    for (int i = 0; i < 8; i++) begin
      bit [39:0] addr;
      if (!access.strb[i]) continue;
      addr = {access.addr[39:3], 3'(i)};
      coherence.load(AGENT_CORE, addr, access.rsp_data[i*8+:8], access.seq, access.describe());
      if (access.final_check) coherence.final_value(addr, access.rsp_data[i*8+:8]);
    end
  endfunction

  // SC answers 0 on success and 1 on failure
  function void process_sc(core_access access, bit shadow);
    bit success;
    success = access.rsp_data == 0;
    tb_log::check(success || access.rsp_data == 64'h1, $sformatf(
                  "%s: SC answered %h", access.describe(), access.rsp_data));
    if (access.expect_sc >= 0)
      tb_log::check(success == (access.expect_sc == 0), $sformatf("%s: SC %s, expected %s",
                    access.describe(), success ? "succeeded" : "failed",
                    access.expect_sc == 0 ? "success" : "failure"));
    if (success) begin
      sc_success++;
      if (shadow) begin
        coherence.shadow_issued(access.addr, access.data, access.strb);
        coherence.shadow_store(access.addr, access.data, access.strb);
      end else begin
        for (int i = 0; i < 8; i++) begin
          if (access.names[i] < 0) continue;
          coherence.core_write_accepted({access.addr[39:3], 3'(i)}, access.names[i], access.seq);
          coherence.core_write_retired({access.addr[39:3], 3'(i)}, access.names[i]);
        end
      end
    end else begin
      sc_failure++;
      drop_names(access);
    end
  endfunction

  function void drop_names(core_access access);
    for (int i = 0; i < 8; i++)
      if (access.names[i] >= 0) coherence.name_dropped({access.addr[39:3], 3'(i)}, access.names[i]);
  endfunction

  // Random RVWMO-legal stream over the line pools
  function bit [7:0] random_strobes();
    int unsigned size;
    int unsigned offset;
    if (rng.chance(10)) return 8'(rng.range(1, 255));
    size = 1 << rng.below(4);
    offset = rng.below(8 / size) * size;
    return 8'(((1 << size) - 1) << offset);
  endfunction

  function bit [7:0] atomic_strobes();
    case (rng.below(3))
      0: return 8'h0F;
      1: return 8'hF0;
      default: return 8'hFF;
    endcase
  endfunction

  function bit [63:0] operand();
    case (rng.below(6))
      0: return 64'h0;
      1: return '1;
      2: return 64'h8000_0000_8000_0000;
      3: return 64'h7FFF_FFFF_7FFF_FFFF;
      4: return 64'(rng.below(16));
      default: return rng.next();
    endcase
  endfunction

  function line_addr_t pick_line(bit atomic);
    if (atomic || (atomic_lines.size() != 0 && rng.chance(cfg.mix_atomic_line)))
      return atomic_lines.size() != 0 ? atomic_lines[rng.below(atomic_lines.size())] : '0;
    if (private_lines.size() != 0 && (shared_lines.size() == 0 || rng.chance(cfg.mix_private)))
      return private_lines[rng.below(private_lines.size())];
    return shared_lines[rng.below(shared_lines.size())];
  endfunction

  function paddr_t pick_addr(bit atomic);
    return {pick_line(atomic), 3'(rng.below(8)), 3'b000};
  endfunction

  function void random_access();
    int unsigned total;
    int unsigned roll;
    core_access  access;
    paddr_t      addr;
    total = cfg.mix_load + cfg.mix_store + cfg.mix_fence;
    if (atomic_lines.size() != 0) total += cfg.mix_amo + cfg.mix_lrsc;
    roll = rng.below(total);
    if (roll < cfg.mix_load) begin
      access = new(OP_LOAD, pick_addr(0), random_strobes());
      push(access);
      return;
    end
    roll -= cfg.mix_load;
    if (roll < cfg.mix_store) begin
      access = new(OP_STORE, pick_addr(0), random_strobes(), rng.next());
      push(access);
      return;
    end
    roll -= cfg.mix_store;
    if (roll < cfg.mix_fence) begin
      access = new(OP_FENCE);
      push(access);
      return;
    end
    roll -= cfg.mix_fence;
    if (roll < cfg.mix_amo) begin
      access = new(OP_AMO, pick_addr(1), atomic_strobes(), operand());
      access.fn = amo_fn_e'(rng.below(9));
      access.aq = rng.chance(50);
      access.rl = rng.chance(50);
      push(access);
      return;
    end
    addr = pick_addr(rng.chance(50));
    access = new(OP_LR, addr, atomic_strobes());
    access.aq = rng.chance(50);
    push(access);
    access = new(OP_SC, addr, access.strb, rng.next());
    access.rl = rng.chance(50);
    push(access);
  endfunction
endclass
