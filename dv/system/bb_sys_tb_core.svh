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
  bit              accepted;
  bit              done;
  data_t           rsp_data;
  bit              rsp_err;
  bit              err_allowed;
  bit              err_required;
  int              names[8];
  bit              named;
  string           label;

  function new(core_op_e op = OP_LOAD, paddr_t addr = '0, strb_t strb = 8'hFF, data_t data = '0);
    this.op = op;
    this.addr = addr;
    this.strb = strb;
    this.data = data;
    this.fn = AMO_SWAP;
    seq = -1;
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
  int                    index;
  virtual bb_sys_core_if vif;
  sys_config             cfg;
  tb_rng                 rng;
  sys_checker            coherence;

  core_access            to_issue[$];
  core_access            presented;
  core_access            outstanding[64];
  int unsigned           outstanding_count;
  core_access            inflight[$];
  longint                next_seq;
  core_access            last_lr;

  // Random stream
  int unsigned           stream_remaining;
  bit                    paused;
  line_addr_t            shared_lines[$];
  line_addr_t            private_lines[$];
  line_addr_t            atomic_lines[$];

  // Statistics
  int unsigned           accepted[8];
  int unsigned           responses;
  int unsigned           sc_success;
  int unsigned           sc_failure;
  int unsigned           dropped;
  int unsigned           errors_expected;

  function new(int index, virtual bb_sys_core_if vif, sys_config cfg, tb_rng rng, sys_checker coherence);
    this.index = index;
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

  // Drop every access after a reset of the cache. Stores it had taken may or may not have
  // been performed, so only the names of the one it had not taken yet die.
  function void reset();
    dropped += inflight.size();
    if (presented != null) drop_names(presented);
    to_issue.delete();
    presented = null;
    foreach (outstanding[i]) outstanding[i] = null;
    outstanding_count = 0;
    inflight.delete();
    stream_remaining = 0;
    last_lr = null;
  endfunction

  // Age of the oldest access still waiting for its answer
  function longint unsigned oldest_age(longint unsigned now);
    foreach (inflight[i]) if (!inflight[i].done) return now - inflight[i].accept_cycle;
    return 0;
  endfunction

  function void step(longint unsigned now);
    if (!vif.rst_n) begin
      drive_idle();
      return;
    end

    // Take the response and check what completed
    if (vif.core_rsp_valid) receive(vif.core_rsp, now);
    retire();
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
    if (to_issue.size() == 0 || paused) return null;
    access = to_issue[0];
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
    if (access.op != OP_FENCE) coherence.touch(index, access.addr[39:6]);
    if ((access.op == OP_STORE || access.op == OP_SC) && !access.named &&
        !coherence.is_atomic(access.addr)) begin
      if (!name_values(access)) begin
        drop_names(access);
        return null;
      end
    end
    return access;
  endfunction

  function bit name_values(core_access access);
    for (int i = 0; i < 8; i++) begin
      int        name;
      bit [39:0] addr;
      if (!access.strb[i]) continue;
      addr = {access.addr[39:3], 3'(i)};
      name = coherence.allocate(index, addr);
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
    access.accepted = 1'b1;
    access.seq = next_seq++;
    access.accept_cycle = now;
    accepted[access.op]++;
    tb_log::progress();
    tb_log::trace($sformatf("core %0d takes %s", index, access.describe()));
    for (int i = 0; i < 8; i++)
      if (access.names[i] >= 0)
        coherence.write_accepted({access.addr[39:3], 3'(i)}, access.names[i], access.seq);
    if (access.op == OP_STORE) begin
      access.done = 1'b1;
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
      tb_log::fail($sformatf("core %0d: response with ID %0d, which has no access outstanding", index,
                   rsp.id));
      return;
    end
    outstanding[rsp.id] = null;
    outstanding_count--;
    access.done = 1'b1;
    access.rsp_data = rsp.data;
    access.rsp_err = rsp.err;
    responses++;
  endfunction

  // Check completed accesses in program order
  function void retire();
    while (inflight.size() != 0 && inflight[0].done) process(inflight.pop_front());
  endfunction

  function string where(core_access access);
    return $sformatf("core %0d %s", index, access.describe());
  endfunction

  function void process(core_access access);
    bit atomic;
    atomic = coherence.is_atomic(access.addr);
    if (access.has_response() && access.rsp_err) begin
      if (access.err_allowed) errors_expected++;
      else tb_log::fail($sformatf("%s: unexpected error response", where(access)));
      if (access.op == OP_SC) drop_names(access);
      return;
    end
    tb_log::check(!access.err_required, $sformatf("%s: answered %h without err, expected an error response",
                  where(access), access.rsp_data));
    if (access.err_required) return;
    case (access.op)
      OP_STORE:
        for (int i = 0; i < 8; i++)
          if (access.names[i] >= 0)
            coherence.write_retired(index, {access.addr[39:3], 3'(i)}, access.names[i], where(access));
      OP_LOAD: check_load(access, atomic);
      OP_LR: begin
        check_load(access, atomic);
        last_lr = access;
      end
      OP_SC: process_sc(access, atomic);
      OP_AMO: begin
        tb_log::check(atomic, $sformatf("%s: AMO outside the atomic lines", where(access)));
        coherence.atomic_write(access.addr, access.rsp_data,
                             amo_reference::apply(access.fn, access.rsp_data, access.data, access.strb),
                             access.strb);
      end
      OP_FENCE: tb_log::check(access.rsp_data == 0, $sformatf("%s: answered %h", where(access),
                              access.rsp_data));
      default: ;
    endcase
  endfunction

  function void check_load(core_access access, bit atomic);
    if (atomic) begin
      coherence.atomic_read(access.addr, access.rsp_data, access.strb);
      return;
    end
    for (int i = 0; i < 8; i++) begin
      if (!access.strb[i]) continue;
      coherence.load(index, {access.addr[39:3], 3'(i)}, access.rsp_data[i*8+:8], access.seq,
                   where(access));
    end
  endfunction

  // SC answers 0 on success and 1 on failure. A successful SC replaces the value its LR read,
  // because the stream never puts another access between the two.
  function void process_sc(core_access access, bit atomic);
    bit success;
    success = access.rsp_data == 0;
    tb_log::check(success || access.rsp_data == 64'h1, $sformatf("%s: SC answered %h", where(access),
                  access.rsp_data));
    if (!success) begin
      sc_failure++;
      drop_names(access);
      last_lr = null;
      return;
    end
    sc_success++;
    if (atomic) begin
      if (last_lr == null || last_lr.addr[39:3] != access.addr[39:3])
        tb_log::fail($sformatf("%s: SC succeeded without its LR", where(access)));
      else coherence.atomic_write(access.addr, last_lr.rsp_data, access.data, access.strb);
    end else begin
      for (int i = 0; i < 8; i++)
        if (access.names[i] >= 0)
          coherence.write_retired(index, {access.addr[39:3], 3'(i)}, access.names[i], where(access));
    end
    last_lr = null;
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

  function line_addr_t pick_line(bit atomic, bit allow_atomic);
    if (atomic_lines.size() != 0 && (atomic || (allow_atomic && rng.chance(cfg.mix_atomic_line))))
      return atomic_lines[rng.below(atomic_lines.size())];
    if (private_lines.size() != 0 && (shared_lines.size() == 0 || rng.chance(cfg.mix_private)))
      return private_lines[rng.below(private_lines.size())];
    if (shared_lines.size() != 0) return shared_lines[rng.below(shared_lines.size())];
    return atomic_lines[rng.below(atomic_lines.size())];
  endfunction

  function paddr_t pick_addr(bit atomic, bit allow_atomic);
    return {pick_line(atomic, allow_atomic), 3'(rng.below(8)), 3'b000};
  endfunction

  // Atomic lines take loads, AMOs and LR/SC only, so that every write to them is a
  // read-modify-write
  function void random_access();
    int unsigned total;
    int unsigned roll;
    core_access  access;
    paddr_t      addr;
    total = cfg.mix_load + cfg.mix_store + cfg.mix_fence;
    if (atomic_lines.size() != 0) total += cfg.mix_amo + cfg.mix_lrsc;
    roll = rng.below(total);
    if (roll < cfg.mix_load) begin
      addr = pick_addr(0, 1);
      access = new(OP_LOAD, addr, coherence.is_atomic(addr) ? atomic_strobes() : random_strobes());
      push(access);
      return;
    end
    roll -= cfg.mix_load;
    if (roll < cfg.mix_store) begin
      if (shared_lines.size() == 0 && private_lines.size() == 0) return;
      access = new(OP_STORE, pick_addr(0, 0), random_strobes(), rng.next());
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
      access = new(OP_AMO, pick_addr(1, 1), atomic_strobes(), operand());
      access.fn = amo_fn_e'(rng.below(9));
      access.aq = rng.chance(50);
      access.rl = rng.chance(50);
      push(access);
      return;
    end
    addr = pick_addr(rng.chance(50), 0);
    access = new(OP_LR, addr, atomic_strobes());
    access.aq = rng.chance(50);
    push(access);
    access = new(OP_SC, addr, access.strb, rng.next());
    access.rl = rng.chance(50);
    push(access);
  endfunction
endclass
