// Coherence checker

// Writes to one byte and what the agents have seen of them
//
// Every write has a name, and a value encodes the name of the write that produced it. The
// coherence order of a byte is not seen directly, so the checker keeps the orderings that the
// agents have shown (each agent's writes and reads in program order) as a graph and fails when
// they form a cycle. Name 0 is the initial value and comes before every write.
class byte_history;
  int unsigned next_name;
  int          writer[int unsigned];
  longint      write_seq[int unsigned];
  bit          dead[int unsigned];
  int unsigned floor[AGENTS];
  int unsigned successors[int unsigned][$];
  bit          edges[int unsigned];
  bit          settled;

  function new();
    next_name = 1;
    settled = 1'b1;
    foreach (floor[i]) floor[i] = 0;
  endfunction

  function bit reaches(int unsigned from, int unsigned to);
    bit          visited[256];
    int unsigned stack[$];
    stack.push_back(from);
    visited[from[7:0]] = 1'b1;
    while (stack.size() != 0) begin
      int unsigned node;
      node = stack.pop_back();
      if (node == to) return 1'b1;
      if (!successors.exists(node)) continue;
      foreach (successors[node][i]) begin
        int unsigned next;
        next = successors[node][i];
        if (!visited[next[7:0]]) begin
          visited[next[7:0]] = 1'b1;
          stack.push_back(next);
        end
      end
    end
    return 1'b0;
  endfunction

  // Put one write ahead of another in the order, and return 0 when that closes a cycle
  function bit order(int unsigned earlier, int unsigned later);
    int unsigned key;
    if (earlier == later) return 1'b1;
    key = earlier * 256 + later;
    if (edges.exists(key)) return 1'b1;
    if (reaches(later, earlier)) return 1'b0;
    edges[key] = 1'b1;
    successors[earlier].push_back(later);
    return 1'b1;
  endfunction

  // Start afresh from one surviving write, after a reset has lost some of the writes
  function void rebase(int unsigned base);
    successors.delete();
    edges.delete();
    for (int unsigned name = 0; name < next_name; name++) if (name != base) dead[name] = 1'b1;
    foreach (floor[i]) floor[i] = base;
    settled = 1'b1;
  endfunction
endclass

// Values of one 32-bit word of an atomic line
//
// Only AMOs and SCs write these words, and each of them replaces the value it read, so the
// history of a word is one path through its values that uses every read-modify-write once. The
// path exists only if every value is left as often as it is entered, apart from its two ends,
// and every write is connected to the initial value.
class word_history;
  bit [31:0] first;
  int        balance[bit [31:0]];
  bit [31:0] parent[bit [31:0]];
  bit        seen[bit [31:0]];
  int unsigned writes;
  bit        settled;

  function new(bit [31:0] first);
    this.first = first;
    settled = 1'b1;
    seen[first] = 1'b1;
  endfunction

  function bit [31:0] root(bit [31:0] value);
    if (!parent.exists(value)) parent[value] = value;
    while (parent[value] != value) value = parent[value];
    return value;
  endfunction

  function void write(bit [31:0] old_value, bit [31:0] new_value);
    seen[old_value] = 1'b1;
    seen[new_value] = 1'b1;
    if (old_value == new_value) return;
    writes++;
    if (!balance.exists(old_value)) balance[old_value] = 0;
    if (!balance.exists(new_value)) balance[new_value] = 0;
    balance[old_value]++;
    balance[new_value]--;
    parent[root(old_value)] = root(new_value);
  endfunction
endclass

class sys_checker;
  byte_history  bytes[bit [39:0]];
  word_history  words[bit [37:0]];
  bit           atomic_lines[bit [33:0]];
  bit           touched[CORES][bit [33:0]];
  bit           unsettled_lines[bit [33:0]];
  int unsigned  loads_checked;
  int unsigned  writes_named;
  int unsigned  atomic_writes;

  function byte_history history(bit [39:0] addr);
    if (!bytes.exists(addr)) bytes[addr] = new();
    return bytes[addr];
  endfunction

  function bit [31:0] initial_word(bit [37:0] word);
    bit [31:0] value;
    for (int i = 0; i < 4; i++) value[i*8+:8] = value_names::value({word, 2'(i)}, 0);
    return value;
  endfunction

  function word_history word_at(bit [37:0] word);
    if (!words.exists(word)) words[word] = new(initial_word(word));
    return words[word];
  endfunction

  function void add_atomic_line(bit [33:0] line);
    atomic_lines[line] = 1'b1;
  endfunction

  function bit is_atomic(bit [39:0] addr);
    return atomic_lines.exists(addr[39:6]);
  endfunction

  function void touch(int core, bit [33:0] line);
    touched[core][line] = 1'b1;
  endfunction

  // Names
  function int allocate(int agent, bit [39:0] addr);
    byte_history history_of_byte;
    if (is_atomic(addr)) return -1;
    history_of_byte = history(addr);
    if (history_of_byte.next_name > 255) return -1;
    history_of_byte.writer[history_of_byte.next_name] = agent;
    writes_named++;
    return int'(history_of_byte.next_name++);
  endfunction

  function void write_accepted(bit [39:0] addr, int unsigned name, longint seq);
    history(addr).write_seq[name] = seq;
  endfunction

  function void name_dropped(bit [39:0] addr, int unsigned name);
    history(addr).dead[name] = 1'b1;
  endfunction

  // A write is ordered after everything its agent wrote or read before it
  function void write_retired(int agent, bit [39:0] addr, int unsigned name, string what);
    byte_history history_of_byte;
    history_of_byte = history(addr);
    if (!history_of_byte.settled) return;
    tb_log::check(history_of_byte.order(history_of_byte.floor[agent], name), $sformatf(
                  "%s: %s wrote %h as write %0d after write %0d, but write %0d is already ordered after it",
                  what, agent_name(agent), addr, name, history_of_byte.floor[agent], name));
    history_of_byte.floor[agent] = name;
  endfunction

  // Check one byte that an agent read
  function void load(int agent, bit [39:0] addr, bit [7:0] value, longint seq, string what);
    byte_history history_of_byte;
    int unsigned name;
    int unsigned floor;
    loads_checked++;
    name = value_names::name(addr, value);
    if (!bytes.exists(addr)) begin
      tb_log::check(name == 0, $sformatf("%s: %s read %02h at %h, never written, initial %02h",
                    what, agent_name(agent), value, addr, value_names::value(addr, 0)));
      return;
    end
    history_of_byte = bytes[addr];
    if (name >= history_of_byte.next_name || history_of_byte.dead.exists(name)) begin
      tb_log::fail($sformatf("%s: %s read %02h at %h, which names no performed write", what,
                   agent_name(agent), value, addr));
      return;
    end
    if (history_of_byte.writer.exists(name) && history_of_byte.writer[name] == agent &&
        history_of_byte.write_seq.exists(name) && history_of_byte.write_seq[name] > seq) begin
      tb_log::fail($sformatf("%s: %s read its own younger write %0d at %h", what,
                   agent_name(agent), name, addr));
      return;
    end
    if (!history_of_byte.settled) return;
    floor = history_of_byte.floor[agent];
    tb_log::check(history_of_byte.order(floor, name), $sformatf(
                  "%s: %s read write %0d (%s) at %h after write %0d, which is ordered after it",
                  what, agent_name(agent), name,
                  name == 0 ? "initial" : agent_name(history_of_byte.writer[name]), addr, floor));
    history_of_byte.floor[agent] = name;
  endfunction

  // Atomic lines, one 32-bit word at a time
  function void atomic_read(bit [39:0] addr, bit [63:0] data, bit [7:0] strb);
    for (int half = 0; half < 2; half++) begin
      if (strb[half*4+:4] != 4'hF) continue;
      word_at({addr[39:3], 1'(half)}).seen[data[half*32+:32]] = 1'b1;
    end
  endfunction

  function void atomic_write(bit [39:0] addr, bit [63:0] old_value, bit [63:0] new_value,
                             bit [7:0] strb);
    for (int half = 0; half < 2; half++) begin
      if (strb[half*4+:4] != 4'hF) continue;
      word_at({addr[39:3], 1'(half)}).write(old_value[half*32+:32], new_value[half*32+:32]);
    end
    atomic_writes++;
  endfunction

  // Check a word's history against the value it ends with
  function void check_word(bit [37:0] word, bit [31:0] last_value, string what);
    word_history history_of_word;
    int          errors;
    bit [31:0]   start_root;
    history_of_word = word_at(word);
    errors = 0;
    if (!history_of_word.settled) begin
      tb_log::check(history_of_word.seen.exists(last_value), $sformatf(
                    "%s: atomic word %h holds %h, which it never held", what, {word, 2'b00}, last_value));
      return;
    end
    foreach (history_of_word.balance[value]) begin
      int expected;
      expected = (value == history_of_word.first ? 1 : 0) - (value == last_value ? 1 : 0);
      if (history_of_word.balance[value] != expected) begin
        errors++;
        if (errors == 1)
          tb_log::info($sformatf("%s: word %h: value %h is left %0d more times than it is entered, expected %0d",
                       what, {word, 2'b00}, value, history_of_word.balance[value], expected));
      end
    end
    if (history_of_word.writes == 0) begin
      if (last_value != history_of_word.first) errors++;
    end else begin
      if (!history_of_word.balance.exists(last_value) || !history_of_word.balance.exists(history_of_word.first))
        errors++;
      start_root = history_of_word.root(history_of_word.first);
      foreach (history_of_word.balance[value])
        if (history_of_word.root(value) != start_root) errors++;
    end
    if (errors == 0)
      foreach (history_of_word.seen[value])
        if (!history_of_word.balance.exists(value) && value != history_of_word.first) errors++;
    tb_log::check(errors == 0, $sformatf(
                  "%s: atomic word %h ends at %h, which no single order of its %0d writes from %h explains",
                  what, {word, 2'b00}, last_value, history_of_word.writes, history_of_word.first));
  endfunction

  // Final contents: each byte holds a write that may be last in its order
  function void final_byte(bit [39:0] addr, bit [7:0] value, string what);
    byte_history history_of_byte;
    int unsigned name;
    name = value_names::name(addr, value);
    if (!bytes.exists(addr)) begin
      tb_log::check(name == 0, $sformatf("%s: byte %h holds %02h, never written, initial %02h", what,
                    addr, value, value_names::value(addr, 0)));
      return;
    end
    history_of_byte = bytes[addr];
    if (name >= history_of_byte.next_name || history_of_byte.dead.exists(name)) begin
      tb_log::fail($sformatf("%s: byte %h holds %02h, which names no performed write", what, addr, value));
      return;
    end
    if (!history_of_byte.settled) return;
    for (int unsigned other = 0; other < history_of_byte.next_name; other++) begin
      if (other == name || history_of_byte.dead.exists(other)) continue;
      if (history_of_byte.reaches(name, other)) begin
        tb_log::fail($sformatf("%s: byte %h holds write %0d, but write %0d (%s) is ordered after it",
                     what, addr, name, other,
                     other == 0 ? "initial" : agent_name(history_of_byte.writer[other])));
        return;
      end
    end
  endfunction

  // A reset cache loses the lines it owned, so the lines it may have held keep only the checks
  // that need no order, until they are read again from memory
  function void unsettle(int core);
    foreach (touched[core][line]) begin
      unsettled_lines[line] = 1'b1;
      for (int i = 0; i < 64; i++)
        if (bytes.exists({line, 6'(i)})) bytes[{line, 6'(i)}].settled = 1'b0;
      for (int i = 0; i < 16; i++)
        if (words.exists({line, 4'(i)})) words[{line, 4'(i)}].settled = 1'b0;
    end
    touched[core].delete();
  endfunction

  // Take an unsettled line from memory: each byte must hold a write it had, the last or an
  // older one, and its history starts again from there
  function void resettle(bit [33:0] line, bit [511:0] data);
    for (int i = 0; i < 64 && !atomic_lines.exists(line); i++) begin
      bit [39:0] addr;
      addr = {line, 6'(i)};
      if (!bytes.exists(addr)) begin
        tb_log::check(data[i*8+:8] == value_names::value(addr, 0), $sformatf(
                      "lost line %h: byte %h holds %02h, never written", line, addr, data[i*8+:8]));
        continue;
      end
      begin
        byte_history history_of_byte;
        int unsigned name;
        history_of_byte = bytes[addr];
        name = value_names::name(addr, data[i*8+:8]);
        if (history_of_byte.settled) final_byte(addr, data[i*8+:8], "settled line");
        if (name >= history_of_byte.next_name || history_of_byte.dead.exists(name)) begin
          tb_log::fail($sformatf("lost line %h: byte %h holds %02h, which names no write", line, addr,
                       data[i*8+:8]));
          name = 0;
        end
        history_of_byte.rebase(name);
      end
    end
    for (int i = 0; i < 16; i++) begin
      bit [37:0] word;
      bit [31:0] value;
      word = {line, 4'(i)};
      value = data[i*32+:32];
      if (!words.exists(word)) continue;
      check_word(word, value, "lost line");
      words[word] = new(value);
    end
    unsettled_lines.delete(line);
  endfunction
endclass
