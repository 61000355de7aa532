// Reference model of the coherent lines

// An operation performed at the home: an AtomicUncached or an I/O WriteUnique
class pending_op;
  int          port;
  int unsigned seq;
  bit          write_unique;
  bit [511:0]  data;
  bit [63:0]   strb;
  int unsigned dword;
  amo_fn_e     fn;
  bit [63:0]   operand;
  bit [7:0]    amo_strb;
  bit          applied;
  bit [63:0]   old_value;
  bit          orphan;
  bit          ended;

  function bit [511:0] apply(bit [511:0] value);
    bit [511:0] mask;
    if (write_unique) begin
      mask = byte_mask(strb);
      return (value & ~mask) | (data & mask);
    end
    value[dword*64+:64] = amo_reference::apply(fn, value[dword*64+:64], operand, amo_strb);
    return value;
  endfunction
endclass

class line_record;
  bit [511:0]  versions[$];
  moesi_e      state[CACHES];
  pending_op   ops[$];
  int          memory_version;
  bit          lost;
  bit          reset_lost;
  int          lost_floor;

  function new(line_addr_t line);
    versions.push_back(line_values::initial_line(line));
    foreach (state[i]) state[i] = ST_I;
  endfunction

  function bit [511:0] current();
    return versions[versions.size()-1];
  endfunction
endclass

class ref_model;
  line_record  lines[line_addr_t];
  int unsigned op_seq;

  // Statistics
  int unsigned fills_checked;
  int unsigned read_data_checked;
  int unsigned atomics_checked;
  int unsigned memory_writes_checked;
  int unsigned stores;
  int unsigned lines_lost;
  int unsigned lost_resolved;
  int unsigned lost_to_older;

  function line_record get(line_addr_t line);
    if (!lines.exists(line)) lines[line] = new(line);
    return lines[line];
  endfunction

  function bit [511:0] current(line_addr_t line);
    return get(line).current();
  endfunction

  // Start a line afresh from the memory image, once a reset of the home has lost every copy
  function void rebase(line_addr_t line, bit [511:0] value);
    lines[line] = new(line);
    lines[line].versions[0] = value;
  endfunction

  function int unsigned version(line_addr_t line);
    return get(line).versions.size() - 1;
  endfunction

  function bit op_pending(line_addr_t line);
    if (!lines.exists(line)) return 1'b0;
    foreach (lines[line].ops[i]) if (!lines[line].ops[i].ended) return 1'b1;
    return 1'b0;
  endfunction

  // A line whose owner was reset may hold any value it had since memory was last written. The
  // next access that makes it durable decides which, and the line is checked exactly from then on.
  function void lose_line(line_addr_t line);
    line_record record;
    record = get(line);
    if (record.reset_lost) return;
    record.reset_lost = 1'b1;
    record.lost_floor = record.memory_version;
    lines_lost++;
    tb_log::trace($sformatf("line %h lost, versions %0d to %0d accepted", line, record.lost_floor,
                  record.versions.size() - 1));
  endfunction

  function bit is_lost(line_addr_t line);
    return lines.exists(line) && lines[line].reset_lost;
  endfunction

  // Take the observed version as the newest one
  function void settle_lost(line_record record, int found);
    if (!record.reset_lost) return;
    record.reset_lost = 1'b0;
    lost_resolved++;
    if (found >= 0 && found != record.versions.size() - 1) begin
      record.versions.push_back(record.versions[found]);
      lost_to_older++;
    end
  endfunction

  // An operation of a port in reset may or may not be performed
  function void orphan_op(pending_op op);
    if (op != null) op.orphan = 1'b1;
  endfunction

  // Every request of the port from before its reset has ended once its credits come back
  function void end_orphans(int port);
    foreach (lines[line]) begin
      foreach (lines[line].ops[i]) if (lines[line].ops[i].orphan && lines[line].ops[i].port == port)
        lines[line].ops[i].ended = 1'b1;
      for (int i = lines[line].ops.size() - 1; i >= 0; i--)
        if (lines[line].ops[i].ended && lines[line].ops[i].applied) lines[line].ops.delete(i);
    end
  endfunction

  // Drop the ended orphans once an observation has shown whether they were performed
  function void retire_orphans(line_record record);
    for (int i = record.ops.size() - 1; i >= 0; i--)
      if (record.ops[i].ended) record.ops.delete(i);
  endfunction

  function bit only_orphans(line_addr_t line);
    if (!lines.exists(line)) return 1'b1;
    foreach (lines[line].ops[i]) if (!lines[line].ops[i].orphan) return 1'b0;
    return 1'b1;
  endfunction

  function moesi_e state(int agent, line_addr_t line);
    return lines.exists(line) ? lines[line].state[agent] : ST_I;
  endfunction

  function bit other_holder(int agent, line_addr_t line);
    if (!lines.exists(line)) return 1'b0;
    foreach (lines[line].state[i]) if (i != agent && lines[line].state[i] != ST_I) return 1'b1;
    return 1'b0;
  endfunction

  // Single writer, or any number of readers with at most one owner
  function void set_state(int agent, line_addr_t line, moesi_e value, string what);
    line_record  record;
    int unsigned exclusive;
    int unsigned owned;
    int unsigned valid;
    record = get(line);
    record.state[agent] = value;
    exclusive = 0;
    owned = 0;
    valid = 0;
    foreach (record.state[i]) begin
      if (record.state[i] != ST_I) valid++;
      if (record.state[i] == ST_E || record.state[i] == ST_M) exclusive++;
      if (record.state[i] == ST_O) owned++;
    end
    tb_log::check(!(exclusive != 0 && valid > 1) && owned <= 1, $sformatf(
                  "line %h after %s: cache states %s %s %s %s break single writer", line, what,
                  state_name(record.state[0]), state_name(record.state[1]),
                  state_name(record.state[2]), state_name(record.state[3])));
  endfunction

  // A store of a cache that holds the line in E or M
  function void store(int agent, line_addr_t line, bit [511:0] value);
    line_record record;
    record = get(line);
    tb_log::check(record.state[agent] == ST_E || record.state[agent] == ST_M, $sformatf("cache %0d stored to %h in %s", agent, line,
                  state_name(record.state[agent])));
    record.versions.push_back(value);
    if (record.reset_lost) begin
      record.reset_lost = 1'b0;
      lost_resolved++;
    end
    stores++;
    set_state(agent, line, ST_M, "store");
  endfunction

  function void add_op(pending_op op, line_addr_t line);
    op.seq = op_seq++;
    get(line).ops.push_back(op);
  endfunction

  // Explain a value by operations the home may have performed that no one has seen yet. An I/O
  // operation follows the I/O operations issued before it, and an observer from the I/O port
  // never sees I/O operations issued after its own request.
  function bit search(line_record record, bit [511:0] base, bit [511:0] value, pending_op target,
                      bit [63:0] old_value, int unsigned io_limit, int depth, ref pending_op chain[$]);
    foreach (record.ops[i]) begin
      pending_op op;
      bit        blocked;
      bit        used;
      bit [511:0] next;
      op = record.ops[i];
      if (op.applied) continue;
      used = 1'b0;
      foreach (chain[j]) if (chain[j] == op) used = 1'b1;
      if (used) continue;
      if (op.port == IO_PORT && op.seq >= io_limit) continue;
      blocked = 1'b0;
      if (op.port == IO_PORT)
        foreach (record.ops[j])
          if (record.ops[j].port == IO_PORT && !record.ops[j].applied && !record.ops[j].orphan &&
              record.ops[j].seq < op.seq) begin
            used = 1'b0;
            foreach (chain[k]) if (chain[k] == record.ops[j]) used = 1'b1;
            if (!used) blocked = 1'b1;
          end
      if (blocked) continue;
      next = op.apply(base);
      chain.push_back(op);
      if (target != null) begin
        if (op == target && base[op.dword*64+:64] == old_value) return 1'b1;
      end else if (next == value) begin
        return 1'b1;
      end
      if (depth > 1 && op != target &&
          search(record, next, value, target, old_value, io_limit, depth - 1, chain))
        return 1'b1;
      void'(chain.pop_back());
    end
    return 1'b0;
  endfunction

  // Try the shortest explanation first. A WriteUnique with every strobe set hides any operation
  // before it, so a longer chain would claim operations that the home has not yet performed. A
  // lost line starts the search from each version it may hold, memory's own first, because the
  // home reads memory for a lost line.
  function bit shortest(line_record record, bit [511:0] value, pending_op target, bit [63:0] old_value,
                        int unsigned io_limit, ref pending_op chain[$], output int base);
    int bases[$];
    if (record.reset_lost) begin
      if (record.memory_version >= record.lost_floor) bases.push_back(record.memory_version);
      for (int b = record.versions.size() - 1; b >= record.lost_floor; b--)
        if (b != record.memory_version) bases.push_back(b);
    end else begin
      bases.push_back(record.versions.size() - 1);
    end
    for (int depth = 1; depth <= 3; depth++)
      foreach (bases[i]) begin
        chain.delete();
        base = bases[i];
        if (search(record, record.versions[base], value, target, old_value, io_limit, depth, chain)) return 1'b1;
      end
    chain.delete();
    base = record.versions.size() - 1;
    return 1'b0;
  endfunction

  function void apply_chain(line_record record, pending_op chain[$], int base = -1);
    if (base >= 0 && base != record.versions.size() - 1) begin
      record.versions.push_back(record.versions[base]);
      if (record.reset_lost) lost_to_older++;
    end
    if (record.reset_lost) begin
      record.reset_lost = 1'b0;
      lost_resolved++;
    end
    foreach (chain[i]) begin
      bit [511:0] value;
      value = record.current();
      chain[i].old_value = value[chain[i].dword*64+:64];
      chain[i].applied = 1'b1;
      record.versions.push_back(chain[i].apply(value));
    end
  endfunction

  // Find the version a value shows, at or after the given one; -1 when none explains it
  function int find(line_addr_t line, bit [511:0] value, int unsigned floor,
                    int unsigned io_limit = '1, bit settle = 1'b1);
    line_record record;
    pending_op  chain[$];
    int         base;
    record = get(line);
    if (record.reset_lost && record.lost_floor < int'(floor)) floor = record.lost_floor;
    for (int i = record.versions.size() - 1; i >= int'(floor); i--)
      if (record.versions[i] == value) begin
        if (settle) begin
          settle_lost(record, i);
          retire_orphans(record);
        end
        return settle ? record.versions.size() - 1 : i;
      end
    if (shortest(record, value, null, '0, io_limit, chain, base)) begin
      apply_chain(record, chain, base);
      retire_orphans(record);
      return record.versions.size() - 1;
    end
    return -1;
  endfunction

  // A Fill must carry the newest value of its line. On a lost line only a Fill that makes its
  // requester the owner settles the value, because a sharer's copy is dropped with the line.
  function void check_fill(int agent, line_addr_t line, bit [511:0] value, string what, bit owner = 1'b1);
    int found;
    found = find(line, value, version(line), '1, owner);
    fills_checked++;
    if (found < 0)
      tb_log::fail($sformatf("cache %0d %s of %h carries a stale or unknown value (newest is version %0d)%s",
                   agent, what, line, version(line), origin(line, value)));
  endfunction

  // A ReadOnce sees a version at least as new as the line was when it was sent
  function void check_read_data(line_addr_t line, bit [511:0] value, int unsigned floor,
                                int unsigned io_seq);
    int found;
    found = find(line, value, floor, io_seq, !is_lost(line));
    read_data_checked++;
    tb_log::check(found >= 0, $sformatf("ReadData of %h shows no version since %0d (newest %0d)",
                  line, floor, version(line)));
  endfunction

  function void check_atomic(pending_op op, line_addr_t line, bit [63:0] old_value);
    line_record record;
    pending_op  chain[$];
    int         base;
    record = get(line);
    atomics_checked++;
    if (!op.applied) begin
      if (shortest(record, '0, op, old_value, '1, chain, base)) apply_chain(record, chain, base);
      else tb_log::fail($sformatf("AtomicData of %h dword %0d: old value %h, expected %h", line,
                        op.dword, old_value, record.current() >> (op.dword * 64)));
    end else begin
      tb_log::check(op.old_value == old_value, $sformatf(
                    "AtomicData of %h dword %0d: old value %h, expected %h", line, op.dword,
                    old_value, op.old_value));
    end
    retire(op, line);
  endfunction

  // Comp of a WriteUnique: performed now unless a reader has shown it already
  function void complete_write_unique(pending_op op, line_addr_t line);
    line_record record;
    pending_op  chain[$];
    int         base;
    record = get(line);
    if (!op.applied) begin
      if (!shortest(record, op.apply(record.current()), null, '0, op.seq + 1, chain, base)) begin
        chain.delete();
        chain.push_back(op);
        base = -1;
      end
      apply_chain(record, chain, base);
    end
    retire(op, line);
  endfunction

  function void retire(pending_op op, line_addr_t line);
    line_record record;
    record = get(line);
    foreach (record.ops[i]) if (record.ops[i] == op) begin
      record.ops.delete(i);
      break;
    end
  endfunction

  // Error answers leave the line as it was
  function void drop_op(pending_op op, line_addr_t line);
    retire(op, line);
  endfunction

  // Name another line whose value or pending WriteUnique data an unexplained value shows
  function string origin(line_addr_t line, bit [511:0] value);
    foreach (lines[other]) begin
      if (other == line) continue;
      foreach (lines[other].versions[i])
        if (lines[other].versions[i] == value) return $sformatf(", the value of %h (version %0d)", other, i);
      foreach (lines[other].ops[i])
        if (lines[other].ops[i].write_unique &&
            ((value ^ lines[other].ops[i].data) & byte_mask(lines[other].ops[i].strb)) == 0)
          return $sformatf(", the pending WriteUnique data of %h", other);
    end
    return "";
  endfunction

  // Memory writes of one line come in coherence order
  function void memory_write(line_addr_t line, bit [511:0] value);
    line_record record;
    int         found;
    record = get(line);
    found = find(line, value, record.memory_version, '1, 1'b0);
    memory_writes_checked++;
    if (found < 0)
      tb_log::fail($sformatf("memory write of %h with a value older than version %0d or never held%s",
                   line, record.memory_version, origin(line, value)));
    else record.memory_version = found;
  endfunction
endclass
