// Coherence checker

// Writes to one byte, in coherence order where it is known
//
// Writes of the core are placed in the order only once a peer or the home has seen them,
// because a store can sit in the store buffer or an MSHR while peers keep writing. Until then
// they are pending, after every placed write and in program order, so the order between two
// writes never changes once both exist.
class byte_history;
  int unsigned co[$];
  int          co_index[int unsigned];
  int unsigned pending[$];
  longint      core_seq[int unsigned];
  bit          dead[int unsigned];
  int unsigned next_name;
  int unsigned floor[AGENTS];

  function new();
    co.push_back(0);
    co_index[0] = 0;
    next_name = 1;
    foreach (floor[i]) floor[i] = 0;
  endfunction

  function int rank(int unsigned name);
    if (co_index.exists(name)) return co_index[name];
    foreach (pending[i]) if (pending[i] == name) return co.size() + i;
    return -1;
  endfunction

  function bit is_pending(int unsigned name);
    foreach (pending[i]) if (pending[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  // Place the pending writes up to and including name
  function void place_through(int unsigned name);
    int unsigned placed;
    while (pending.size() != 0) begin
      placed = pending.pop_front();
      co_index[placed] = co.size();
      co.push_back(placed);
      if (placed == name) break;
    end
  endfunction

  function int unsigned newest();
    return pending.size() != 0 ? pending[$] : co[$];
  endfunction
endclass

class coherence_checker;
  byte_history      bytes[bit [39:0]];
  bit [7:0]         preload[bit [39:0]];
  bit               shadow_lines[bit [33:0]];
  bit               ignored[bit [33:0]];
  bit [63:0]        shadow[bit [36:0]];
  bit [63:0]        shadow_history[bit [36:0]][$];
  int unsigned      shadow_floor[bit [36:0]];
  int unsigned      loads_checked;
  int unsigned      writes_placed;

  // Names and bookkeeping
  function byte_history history(bit [39:0] addr);
    if (!bytes.exists(addr)) bytes[addr] = new();
    return bytes[addr];
  endfunction

  function int allocate(bit [39:0] addr);
    byte_history history_of_byte;
    if (preload.exists(addr) || is_shadow(addr) || ignored.exists(addr[39:6])) return -1;
    history_of_byte = history(addr);
    if (history_of_byte.next_name > 255) return -1;
    return int'(history_of_byte.next_name++);
  endfunction

  function bit [7:0] initial_value(bit [39:0] addr);
    return preload.exists(addr) ? preload[addr] : value_names::value(addr, 0);
  endfunction

  function bit is_shadow(bit [39:0] addr);
    return shadow_lines.exists(addr[39:6]);
  endfunction

  function void add_shadow_line(bit [33:0] line);
    shadow_lines[line] = 1'b1;
  endfunction

  function void add_preload(bit [39:0] addr, bit [7:0] value);
    preload[addr] = value;
  endfunction

  // Core stores enter the order as pending at acceptance
  function void core_write_accepted(bit [39:0] addr, int unsigned name, longint seq);
    byte_history history_of_byte;
    history_of_byte = history(addr);
    history_of_byte.pending.push_back(name);
    history_of_byte.core_seq[name] = seq;
  endfunction

  // A core store also raises what later core loads may see, in program order
  function void core_write_retired(bit [39:0] addr, int unsigned name);
    byte_history history_of_byte;
    history_of_byte = history(addr);
    if (history_of_byte.rank(int'(name)) > history_of_byte.rank(history_of_byte.floor[AGENT_CORE]))
      history_of_byte.floor[AGENT_CORE] = name;
  endfunction

  function void name_dropped(bit [39:0] addr, int unsigned name);
    history(addr).dead[name] = 1'b1;
  endfunction

  // A store that the cache dropped, after an error fill, never enters the order
  function void core_write_dropped(bit [39:0] addr, int unsigned name);
    byte_history history_of_byte;
    history_of_byte = history(addr);
    foreach (history_of_byte.pending[i]) begin
      if (history_of_byte.pending[i] == name) begin
        history_of_byte.pending.delete(i);
        break;
      end
    end
    history_of_byte.dead[name] = 1'b1;
    if (history_of_byte.floor[AGENT_CORE] == name) history_of_byte.floor[AGENT_CORE] = history_of_byte.co[$];
  endfunction

  // Forget every line, after a reset has lost what the cache held. Traffic still in flight
  // on those lines is no longer checked.
  function void forget_all();
    foreach (bytes[addr]) ignored[addr[39:6]] = 1'b1;
    foreach (shadow_lines[line]) ignored[line] = 1'b1;
    bytes.delete();
    shadow.delete();
    shadow_history.delete();
    shadow_floor.delete();
    shadow_lines.delete();
  endfunction

  // Check one byte that an agent loaded
  function void load(int agent, bit [39:0] addr, bit [7:0] value, longint seq, string what);
    byte_history history_of_byte;
    int unsigned name;
    int          rank_seen;
    int          rank_floor;
    if (ignored.exists(addr[39:6])) return;
    loads_checked++;
    if (preload.exists(addr)) begin
      tb_log::check(value == preload[addr], $sformatf("%s: %s read %02h at %h, preloaded %02h",
                    what, agent_name(agent), value, addr, preload[addr]));
      return;
    end
    name = value_names::name(addr, value);
    if (!bytes.exists(addr)) begin
      tb_log::check(name == 0, $sformatf("%s: %s read %02h at %h, never written, initial %02h",
                    what, agent_name(agent), value, addr, value_names::value(addr, 0)));
      return;
    end
    history_of_byte = bytes[addr];
    rank_seen = history_of_byte.rank(name);
    if (name >= history_of_byte.next_name || history_of_byte.dead.exists(name) || rank_seen < 0) begin
      tb_log::fail($sformatf("%s: %s read %02h at %h, which names no performed write", what,
                   agent_name(agent), value, addr));
      return;
    end
    if (agent == AGENT_CORE && history_of_byte.core_seq.exists(name) &&
        history_of_byte.core_seq[name] > seq) begin
      tb_log::fail($sformatf("%s: core load %0d at %h returned the younger store %0d", what, seq,
                   addr, history_of_byte.core_seq[name]));
      return;
    end
    if (agent != AGENT_CORE && history_of_byte.is_pending(name)) begin
      history_of_byte.place_through(name);
      rank_seen = history_of_byte.rank(name);
    end
    rank_floor = history_of_byte.rank(history_of_byte.floor[agent]);
    tb_log::check(rank_seen >= rank_floor, $sformatf(
                  "%s: %s read write %0d at %h, older than write %0d it had already seen or made",
                  what, agent_name(agent), name, addr, history_of_byte.floor[agent]));
    if (rank_seen > rank_floor) history_of_byte.floor[agent] = name;
  endfunction

  // A peer in M or E writes a byte over the copy it holds
  function void peer_write(int agent, bit [39:0] addr, bit [7:0] old_value, int unsigned name);
    byte_history history_of_byte;
    int unsigned old_name;
    history_of_byte = history(addr);
    old_name = value_names::name(addr, old_value);
    if (history_of_byte.is_pending(old_name)) history_of_byte.place_through(old_name);
    tb_log::check(history_of_byte.co[$] == old_name, $sformatf(
                  "%s wrote %h over write %0d, but write %0d is newer (a write was lost)",
                  agent_name(agent), addr, old_name, history_of_byte.co[$]));
    history_of_byte.co_index[name] = history_of_byte.co.size();
    history_of_byte.co.push_back(name);
    history_of_byte.floor[agent] = name;
    writes_placed++;
  endfunction

  // Line data that the core hands over as the owner must hold the newest write of every byte
  function void owner_data(bit [33:0] line, bit [511:0] data, string what);
    bit [39:0] addr;
    bit [7:0]  value;
    byte_history history_of_byte;
    int unsigned name;
    int unsigned errors;
    errors = 0;
    if (ignored.exists(line)) return;
    if (shadow_lines.exists(line)) begin
      owner_shadow_data(line, data, what);
      return;
    end
    for (int i = 0; i < 64; i++) begin
      addr = {line, 6'(i)};
      value = data[i*8+:8];
      if (!bytes.exists(addr)) begin
        if (value != initial_value(addr)) errors++;
        continue;
      end
      history_of_byte = bytes[addr];
      name = value_names::name(addr, value);
      if (history_of_byte.is_pending(name)) history_of_byte.place_through(name);
      if (history_of_byte.co[$] != name) begin
        errors++;
        if (errors == 1) tb_log::info($sformatf("%s: byte %h holds write %0d, newest is %0d", what,
                                       addr, name, history_of_byte.co[$]));
      end
    end
    tb_log::check(errors == 0, $sformatf("%s: %0d bytes of line %h are not the newest write", what,
                  errors, line));
  endfunction

  // Each dword must hold a value that the core's writes produced, no older than the last one seen
  function void owner_shadow_data(bit [33:0] line, bit [511:0] data, string what);
    bit [36:0]   dword;
    int unsigned errors;
    errors = 0;
    for (int i = 0; i < 8; i++) begin
      int found;
      dword = {line, 3'(i)};
      history_start(dword);
      found = -1;
      for (int j = shadow_floor[dword]; j < shadow_history[dword].size(); j++)
        if (shadow_history[dword][j] == data[i*64+:64]) found = j;
      if (found < 0) errors++;
      else shadow_floor[dword] = found;
    end
    tb_log::check(errors == 0, $sformatf("%s: %0d dwords of atomic line %h hold no value the core wrote",
                  what, errors, line));
  endfunction

  function void history_start(bit [36:0] dword);
    if (!shadow_history.exists(dword)) begin
      shadow_history[dword].push_back(shadow_value(dword));
      shadow_floor[dword] = 0;
    end
  endfunction

  // Stores add to the history at acceptance, AMOs and SCs when they answer
  function void shadow_issued(bit [39:0] addr, bit [63:0] data, bit [7:0] strb);
    history_start(addr[39:3]);
    shadow_history[addr[39:3]].push_back(merge_lanes(shadow_history[addr[39:3]][$], data, strb));
  endfunction

  // After the traffic has drained, a core load must see the newest write of each byte
  function void final_value(bit [39:0] addr, bit [7:0] value);
    bit [7:0] expected;
    if (bytes.exists(addr)) expected = value_names::value(addr, bytes[addr].newest());
    else expected = initial_value(addr);
    tb_log::check(value == expected, $sformatf(
                  "final read of %h gave %02h (write %0d), newest write is %02h (write %0d)", addr,
                  value, value_names::name(addr, value), expected, value_names::name(addr, expected)));
  endfunction

  // Atomic lines: only the core writes them, so a reference copy gives exact values
  function bit [63:0] shadow_value(bit [36:0] dword);
    bit [63:0] value;
    if (shadow.exists(dword)) return shadow[dword];
    for (int i = 0; i < 8; i++) value[i*8+:8] = initial_value({dword, 3'(i)});
    return value;
  endfunction

  function void shadow_store(bit [39:0] addr, bit [63:0] data, bit [7:0] strb);
    shadow[addr[39:3]] = merge_lanes(shadow_value(addr[39:3]), data, strb);
  endfunction

  function void shadow_load(bit [39:0] addr, bit [63:0] data, bit [7:0] strb, string what);
    bit [63:0] mask;
    bit [63:0] expected;
    mask = strobe_mask(strb);
    expected = shadow_value(addr[39:3]);
    loads_checked++;
    tb_log::check((data & mask) == (expected & mask), $sformatf(
                  "%s: load of atomic dword %h gave %h, expected %h (strobes %02h)", what, addr,
                  data & mask, expected & mask, strb));
  endfunction

  function void shadow_amo(bit [39:0] addr, bb_fabric_pkg::amo_fn_e fn, bit [63:0] operand,
                           bit [7:0] strb, bit [63:0] returned, string what);
    bit [63:0] mask;
    bit [63:0] old_value;
    mask = strobe_mask(strb);
    old_value = shadow_value(addr[39:3]);
    tb_log::check((returned & mask) == (old_value & mask), $sformatf(
                  "%s: %s at %h returned %h, expected old value %h (strobes %02h)", what, fn.name(),
                  addr, returned & mask, old_value & mask, strb));
    shadow[addr[39:3]] = amo_reference::apply(fn, old_value, operand, strb);
    history_start(addr[39:3]);
    shadow_history[addr[39:3]].push_back(shadow[addr[39:3]]);
  endfunction
endclass
