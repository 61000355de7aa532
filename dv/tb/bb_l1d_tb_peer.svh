// Peer cache model

class peer_response;
  longint unsigned due;
  bit [33:0]       line;
  snp_msg_e        sent;
  srsp_msg_e       msg;
  bit [511:0]      data;
  home_txn         txn;
endclass

class peer_ack_due;
  longint unsigned due;
  bit [33:0]       line;
endclass

class peer_cache;
  int               agent;
  tb_config         cfg;
  tb_rng            rng;
  home_node         home;
  coherence_checker coherence;

  moesi_e           state[bit [33:0]];
  bit [511:0]       data[bit [33:0]];
  req_msg_e         waiting[bit [33:0]];
  bit               store_intent[bit [33:0]];
  peer_response     responses[$];
  peer_ack_due      acks[$];
  line_addr_t       pool[$];
  bit               enabled;
  int unsigned      rate_percent;
  int unsigned      loads;
  int unsigned      stores;
  int unsigned      snoops;

  // LR/SC increment loop on one dword, with the ACK of an LR fill held until the SC
  bit               lrsc_enabled;
  bit [33:0]        lrsc_line;
  int unsigned      lrsc_dword;
  int unsigned      lrsc_target;
  int unsigned      lrsc_done;
  int unsigned      lrsc_failures;
  int unsigned      lrsc_gap;
  bit               lrsc_reserved;
  bit               lrsc_ack_held;
  bit [63:0]        lrsc_value;
  longint unsigned  lrsc_sc_at;
  longint unsigned  lrsc_finish;

  function new(int agent, tb_config cfg, tb_rng rng, home_node home, coherence_checker coherence);
    this.agent = agent;
    this.cfg = cfg;
    this.rng = rng;
    this.home = home;
    this.coherence = coherence;
  endfunction

  function moesi_e line_state(bit [33:0] line);
    return state.exists(line) ? state[line] : ST_I;
  endfunction

  function bit idle();
    return waiting.size() == 0 && responses.size() == 0 && acks.size() == 0 &&
           !(lrsc_enabled && (lrsc_done < lrsc_target || lrsc_reserved || lrsc_ack_held));
  endfunction

  function int unsigned held_lines();
    int unsigned count;
    count = 0;
    foreach (state[line]) if (state[line] != ST_I) count++;
    return count;
  endfunction

  function void step(longint unsigned now);
    // Send snoop responses and ACKs that are due
    for (int i = 0; i < responses.size(); i++) begin
      if (responses[i].due <= now) begin
        peer_response response;
        response = responses[i];
        responses.delete(i);
        i--;
        home.peer_snoop_response(agent, response.line, response.msg, response.data, response.sent,
                                 response.txn);
      end
    end
    for (int i = 0; i < acks.size(); i++) begin
      if (acks[i].due <= now) begin
        bit [33:0] line;
        line = acks[i].line;
        acks.delete(i);
        i--;
        home.peer_ack(agent, line);
      end
    end
    if (lrsc_enabled) lrsc_step(now);
    // Act on a line now and then
    if (enabled && pool.size() != 0 && rng.chance(rate_percent)) act(now);
  endfunction

  // One random action on a line of the pool
  function void act(longint unsigned now);
    bit [33:0] line;
    moesi_e    current;
    bit        shadow;
    line = pool[rng.below(pool.size())];
    if (waiting.exists(line)) return;
    current = line_state(line);
    shadow = coherence.shadow_lines.exists(line);

    if (current != ST_I && rng.chance(cfg.peer_evict_percent)) begin
      evict(line);
      return;
    end
    if (current == ST_I && held_lines() >= cfg.peer_max_lines) begin
      evict_any();
      return;
    end

    if (rng.chance(50)) begin
      if (current == ST_I) request(line, REQ_READ_SHARED, 1'b0, now);
      else load(line);
    end else begin
      case (current)
        ST_I: request(line, REQ_READ_UNIQUE, 1'b1, now);
        ST_S, ST_O: request(line, REQ_UPGRADE, 1'b1, now);
        default: if (!shadow) store(line);
      endcase
    end
  endfunction

  function void request(bit [33:0] line, req_msg_e kind, bit for_store, longint unsigned now,
                        bit first = 1'b0);
    waiting[line] = kind;
    store_intent[line] = for_store;
    home.peer_request(agent, line, kind, now, first);
  endfunction

  // Start an LR/SC loop that adds 1 to a dword count times
  function void start_lrsc(bit [33:0] line, int unsigned dword, int unsigned count, int unsigned gap);
    lrsc_enabled = 1'b1;
    lrsc_line = line;
    lrsc_dword = dword;
    lrsc_target = count;
    lrsc_done = 0;
    lrsc_failures = 0;
    lrsc_gap = gap;
    lrsc_reserved = 1'b0;
    lrsc_ack_held = 1'b0;
  endfunction

  function void lrsc_load(longint unsigned now);
    lrsc_value = data[lrsc_line][lrsc_dword*64+:64];
    lrsc_reserved = 1'b1;
    lrsc_sc_at = now + rng.range(1, lrsc_gap);
  endfunction

  function void lrsc_step(longint unsigned now);
    moesi_e current;
    current = line_state(lrsc_line);
    if (lrsc_reserved) begin
      if (now < lrsc_sc_at) return;
      lrsc_reserved = 1'b0;
      if (current == ST_M || current == ST_E) begin
        data[lrsc_line][lrsc_dword*64+:64] = lrsc_value + 64'd1;
        state[lrsc_line] = ST_M;
        lrsc_done++;
        if (lrsc_done == lrsc_target) lrsc_finish = now;
      end else begin
        lrsc_failures++;
      end
      if (lrsc_ack_held) begin
        lrsc_ack_held = 1'b0;
        schedule_ack(lrsc_line, now);
      end
      return;
    end
    if (lrsc_done >= lrsc_target || waiting.exists(lrsc_line)) return;
    case (current)
      ST_M, ST_E: lrsc_load(now);
      ST_S, ST_O: request(lrsc_line, REQ_UPGRADE, 1'b0, now);
      default: request(lrsc_line, REQ_READ_UNIQUE, 1'b0, now);
    endcase
  endfunction

  function void evict(bit [33:0] line);
    moesi_e current;
    current = line_state(line);
    home.peer_eviction(agent, line, current == ST_M || current == ST_O, data[line]);
    state[line] = ST_I;
  endfunction

  function void evict_any();
    foreach (state[line]) begin
      if (state[line] != ST_I && !waiting.exists(line)) begin
        evict(line);
        return;
      end
    end
  endfunction

  // Loads and stores on a held line
  function void load(bit [33:0] line);
    int unsigned dword;
    bit [7:0]    strb;
    if (coherence.shadow_lines.exists(line)) return;
    dword = rng.below(8);
    strb = 8'(rng.range(1, 255));
    for (int i = 0; i < 8; i++) begin
      bit [39:0] addr;
      if (!strb[i]) continue;
      addr = {line, 3'(dword), 3'(i)};
      coherence.load(agent, addr, data[line][(dword*8+i)*8+:8], -1, "peer load");
    end
    loads++;
  endfunction

  function void store(bit [33:0] line);
    int unsigned dword;
    bit [7:0]    strb;
    if (coherence.shadow_lines.exists(line)) return;
    dword = rng.below(8);
    strb = 8'(rng.range(1, 255));
    for (int i = 0; i < 8; i++) begin
      bit [39:0] addr;
      int        name;
      if (!strb[i]) continue;
      addr = {line, 3'(dword), 3'(i)};
      name = coherence.allocate(addr);
      if (name < 0) continue;
      coherence.peer_write(agent, addr, data[line][(dword*8+i)*8+:8], name);
      data[line][(dword*8+i)*8+:8] = value_names::value(addr, name);
    end
    state[line] = ST_M;
    stores++;
  endfunction

  // Snoops from the home, answered from the line state after a short delay
  function void snoop(bit [33:0] line, snp_msg_e msg, home_txn transaction, longint unsigned now);
    peer_response response;
    moesi_e       current;
    current = line_state(line);
    response = new();
    response.txn = transaction;
    response.due = now + rng.range(1, 4);
    response.line = line;
    response.sent = msg;
    response.data = data.exists(line) ? data[line] : '0;
    if (msg == SNP_SHARED) begin
      case (current)
        ST_M, ST_O: begin
          response.msg = SRSP_OWNED_DATA;
          state[line] = ST_O;
        end
        ST_E, ST_S: begin
          response.msg = SRSP_SHARED;
          state[line] = ST_S;
        end
        default: response.msg = SRSP_INVALID;
      endcase
    end else begin
      response.msg = current == ST_M || current == ST_O ? SRSP_INVALID_DATA : SRSP_INVALID;
      state[line] = ST_I;
    end
    if (lrsc_enabled && line == lrsc_line) lrsc_reserved = 1'b0;
    responses.push_back(response);
    snoops++;
  endfunction

  function void fill(bit [33:0] line, moesi_e grant, bit [511:0] value, longint unsigned now);
    tb_log::check(waiting.exists(line), $sformatf("home model: fill of %h to %s, which did not ask",
                  line, agent_name(agent)));
    state[line] = grant;
    data[line] = value;
    if (waiting.exists(line) && waiting[line] == REQ_READ_SHARED) load(line);
    else if (store_intent[line] && (grant == ST_M || grant == ST_E)) store(line);
    waiting.delete(line);
    if (lrsc_granted(line, now)) return;
    schedule_ack(line, now);
  endfunction

  // An LR that caused the fill is performed at once, and its ACK waits for the SC
  function bit lrsc_granted(bit [33:0] line, longint unsigned now);
    if (!lrsc_enabled || line != lrsc_line || lrsc_done >= lrsc_target) return 1'b0;
    lrsc_load(now);
    lrsc_ack_held = 1'b1;
    return 1'b1;
  endfunction

  function void grant(bit [33:0] line, longint unsigned now);
    tb_log::check(waiting.exists(line) && line_state(line) != ST_I, $sformatf(
                  "home model: UpgradeGrant of %h to %s without a held line", line, agent_name(agent)));
    state[line] = ST_M;
    if (store_intent[line]) store(line);
    waiting.delete(line);
    if (lrsc_granted(line, now)) return;
    schedule_ack(line, now);
  endfunction

  function void schedule_ack(bit [33:0] line, longint unsigned now);
    peer_ack_due ack;
    ack = new();
    ack.due = now + rng.range(1, 4);
    ack.line = line;
    acks.push_back(ack);
  endfunction
endclass
