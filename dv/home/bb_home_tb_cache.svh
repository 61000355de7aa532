// Cache agent that follows the L1D side of the fabric port

typedef enum int {
  OP_LOAD,
  OP_STORE,
  OP_ATOMIC,
  OP_EVICT,
  OP_DETACH,
  OP_ATTACH
} cache_op_e;

localparam int unsigned TXN_VICTIM = 8;
localparam int unsigned VICTIMS = 4;
localparam txn_id_t TXN_POWER = 4'd12;

// A Detach takes effect when it reaches the head of its port's header queue, so a snoop can
// still arrive this many cycles after the Detach flit
localparam int unsigned DETACH_SNOOP_CYCLES = 3;

class cache_op;
  cache_op_e       kind;
  line_addr_t      line;
  int unsigned     dword;
  amo_fn_e         fn;
  bit [63:0]       operand;
  bit [7:0]        strb;
  bit              hold_writeback;
  bit              started;
  bit              done;
  req_msg_e        msg;
  bit              sent_request;
  moesi_e          granted;
  bit              err;
  bit              upgrade_lost;
  bit [63:0]       old_value;
  bit [511:0]      fill_data;
  longint unsigned start_at;
  longint unsigned sent_at;
  longint unsigned finished_at;
endclass

class mshr_entry;
  bit              busy;
  req_msg_e        msg;
  line_addr_t      line;
  cache_op         op;
  bit [7:0]        beats;
  bit [511:0]      data;
  moesi_e          state;
  bit              err;
  bit              lost;
  pending_op       atomic;
  longint unsigned freed_at;
endclass

class victim_entry;
  bit              busy;
  line_addr_t      line;
  bit              dirty;
  bit [511:0]      data;
  bit              queued;
  bit              sent;
  cache_op         op;
  longint unsigned last_flit;
endclass

class ack_due;
  line_addr_t      line;
  txn_id_t         txn;
  longint unsigned due;
endclass

class req_message;
  req_flit_t flits[$];
  victim_entry victim;
  mshr_entry   mshr;
endclass

// One REQ with what the home did for it, for the latency and snoop figures
class request_record;
  req_msg_e        msg;
  txn_id_t         txn;
  line_addr_t      line;
  longint unsigned sent_at;
  longint unsigned first_dat;
  bit              answered;
  bit              private_line;
  int unsigned     snoops_seen;
endclass

class snoop_record;
  int              cache;
  snp_msg_e        msg;
  line_addr_t      line;
  longint unsigned arrival;
  srsp_msg_e       answer;
  longint unsigned last_flit;
endclass

class cache_agent;
  int                   port;
  virtual bb_home_tb_if vif;
  home_tb_config        cfg;
  tb_rng                rng;
  ref_model             model;

  // Line contents
  moesi_e               state[line_addr_t];
  bit [511:0]           data[line_addr_t];

  // Link and credits
  bit                   link_up;
  longint unsigned      link_up_at;
  bit                   initial_returned;
  int unsigned          snp_returns;
  int unsigned          dat_returns;
  int unsigned          dat_returns_later;
  int unsigned          req_credits;
  int unsigned          srsp_credits;
  int unsigned          ack_credits;
  int unsigned          home_snp_credits;
  int unsigned          home_dat_credits;
  bit [2:0]             credits_arriving;
  longint unsigned      first_req_credit_at;
  int unsigned          max_req_credits;
  int unsigned          max_srsp_credits;
  int unsigned          max_ack_credits;

  // Power state
  bit                   attached;
  bit                   detached;
  bit                   power_busy;
  cache_op              power_op;
  longint unsigned      detach_sent_at;
  longint unsigned      detach_ack_at;
  int unsigned          snoops_crossing_detach;
  longint unsigned      last_snoop_at;
  longint unsigned      last_evict_ack_at;

  // Transactions
  mshr_entry            mshrs[CACHE_TXNS];
  int unsigned          grants_open[CACHE_TXNS];
  victim_entry          victims[VICTIMS];
  ack_due               acks[$];
  int unsigned          open_grants[line_addr_t];
  req_message           req_queue[$];
  req_message           req_current;
  cache_op              ops[$];

  // Snoop in progress
  bit                   snoop_active;
  snoop_record          snoop;
  longint unsigned      snoop_answer_at;
  bit                   srsp_sending;
  srsp_msg_e            srsp_msg;
  bit [511:0]           srsp_data;
  int unsigned          srsp_beat;

  // Directed-test hooks
  bit                   evict_on_snoop[line_addr_t];
  bit                   hold_on_snoop[line_addr_t];
  bit [511:0]           expected_fill[line_addr_t];
  int unsigned          snoop_delay_fixed;
  bit                   hold_acks;
  int                   forced_txn = -1;
  int                   preferred_txns[$];
  longint unsigned      ack_held_until;
  bit                   hold_snoops;
  int unsigned          detach_gap;

  // Endpoint reset: requested by a test, or due once a WriteBackDirty has sent cut_flits flits
  int unsigned          reset_countdown;
  int unsigned          reset_hold;
  int                   cut_flits = -1;
  int unsigned          cut_hold;
  int unsigned          cut_delay = 1;
  bit                   credits_pending;
  longint unsigned      attach_ack_at;
  int unsigned          owned_at_reset;
  int unsigned          touched_at_reset;

  // Random traffic
  bit                   random_enabled;
  line_addr_t           pool[$];
  bit                   stream_enabled;
  line_addr_t           stream_next;
  int unsigned          stream_left;

  // Records
  request_record        requests[$];
  request_record        by_txn[16];
  snoop_record          snoops[$];
  longint unsigned      evict_ack_worst;
  int unsigned          evict_acks;
  int unsigned          fills;
  int unsigned          error_fills;
  int unsigned          upgrade_grants;
  int unsigned          upgrade_fills;
  int unsigned          answers[2][4];
  dat_flit_t            dat_log[$];
  longint unsigned      dat_cycles[$];

  function new(int port, virtual bb_home_tb_if vif, home_tb_config cfg, tb_rng rng, ref_model model);
    this.port = port;
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
    this.model = model;
    foreach (mshrs[i]) mshrs[i] = new();
    foreach (victims[i]) victims[i] = new();
  endfunction

  function moesi_e line_state(line_addr_t line);
    return state.exists(line) ? state[line] : ST_I;
  endfunction

  function void set_line(line_addr_t line, moesi_e value, string what);
    if (value == ST_I) begin
      state.delete(line);
      data.delete(line);
    end else begin
      state[line] = value;
    end
    model.set_state(port, line, value, $sformatf("cache %0d %s", port, what));
  endfunction

  function int unsigned valid_lines();
    return state.size();
  endfunction

  function bit line_busy(line_addr_t line);
    foreach (mshrs[i]) if (mshrs[i].busy && mshrs[i].line == line) return 1'b1;
    foreach (victims[i]) if (victims[i].busy && victims[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  function bit ack_pending(line_addr_t line);
    return open_grants.exists(line);
  endfunction

  function bit idle();
    foreach (mshrs[i]) if (mshrs[i].busy) return 1'b0;
    foreach (victims[i]) if (victims[i].busy) return 1'b0;
    return acks.size() == 0 && req_queue.size() == 0 && req_current == null && !snoop_active &&
           ops.size() == 0 && !power_busy && !(stream_enabled && stream_left != 0);
  endfunction

  // Reset of the agent together with the home
  function void reset(longint unsigned now, int unsigned delay);
    link_up = 1'b0;
    link_up_at = now + delay;
    initial_returned = 1'b0;
    snp_returns = 0;
    dat_returns = 0;
    dat_returns_later = 0;
    req_credits = 0;
    srsp_credits = 0;
    ack_credits = 0;
    credits_arriving = '0;
    first_req_credit_at = 0;
    home_snp_credits = 0;
    home_dat_credits = 0;
    attached = 1'b0;
    detached = 1'b0;
    power_busy = 1'b0;
  endfunction

  // Lose every line and transaction when the home's reset takes the cache down with it
  function void clear_for_reset();
    forget_all();
    random_enabled = 1'b0;
    stream_enabled = 1'b0;
    stream_left = 0;
    reset(0, 0);
    link_up_at = '1;
    drive_idle();
  endfunction

  function void forget_all();
    foreach (mshrs[i]) begin
      if (mshrs[i].busy && mshrs[i].op != null) begin
        mshrs[i].op.err = 1'b1;
        finish_op(mshrs[i].op, 0);
      end
      mshrs[i].busy = 1'b0;
      mshrs[i].freed_at = 0;
      grants_open[i] = 0;
      by_txn[i] = null;
    end
    foreach (victims[i]) begin
      if (victims[i].busy && victims[i].op != null) finish_op(victims[i].op, 0);
      victims[i].busy = 1'b0;
    end
    foreach (ops[i]) begin
      ops[i].err = 1'b1;
      finish_op(ops[i], 0);
    end
    if (power_busy && power_op != null) finish_op(power_op, 0);
    ops.delete();
    acks.delete();
    open_grants.delete();
    req_queue.delete();
    req_current = null;
    snoop_active = 1'b0;
    srsp_sending = 1'b0;
    state.delete();
    data.delete();
    evict_on_snoop.delete();
    hold_on_snoop.delete();
    expected_fill.delete();
    ack_held_until = 0;
    hold_snoops = 1'b0;
  endfunction

  // Reset of this cache alone. Its dirty lines, the data of a snoop answer cut short and its
  // dirty victims not yet acknowledged may be lost, and its atomics in progress may or may not
  // be done. A WriteBackDirty sent in full is written only if it entered the home's eviction
  // queue before the link fell, which the cache cannot see.
  function void endpoint_down(longint unsigned now, int unsigned hold);
    bit owned[line_addr_t];
    bit touched[line_addr_t];

    // Mark the lines that may be lost and bound the count of owned lines
    foreach (state[line]) begin
      if (state[line] == ST_M || state[line] == ST_O) model.lose_line(line);
      if (state[line] != ST_S) begin
        if (!line_busy(line) && !ack_pending(line) && !(snoop_active && snoop.line == line)) owned[line] = 1'b1;
        touched[line] = 1'b1;
      end
    end
    foreach (victims[i]) if (victims[i].busy) begin
      if (victims[i].dirty) model.lose_line(victims[i].line);
      touched[victims[i].line] = 1'b1;
    end
    foreach (mshrs[i]) if (mshrs[i].busy) begin
      if (mshrs[i].atomic != null) model.orphan_op(mshrs[i].atomic);
      else touched[mshrs[i].line] = 1'b1;
    end
    foreach (open_grants[line]) touched[line] = 1'b1;
    if (snoop_active) begin
      if (srsp_sending && (srsp_msg == SRSP_INVALID_DATA || srsp_msg == SRSP_OWNED_DATA)) model.lose_line(snoop.line);
      touched[snoop.line] = 1'b1;
    end
    owned_at_reset = owned.size();
    touched_at_reset = touched.size();

    // Forget every line and transaction and drop the link-up
    foreach (state[line]) model.set_state(port, line, ST_I, $sformatf("cache %0d endpoint reset", port));
    tb_log::info($sformatf("cache %0d reset for %0d cycles: %0d lines, %0d owned at rest, %0d owned or in flight",
                 port, hold, state.size(), owned_at_reset, touched_at_reset));
    forget_all();
    reset(now, hold);
    credits_pending = 1'b1;
    drive_idle();
  endfunction

  // Go down at the given drive from now on, 1 being the next
  function void request_reset(int unsigned hold, int unsigned delay = 1);
    reset_countdown = delay;
    reset_hold = hold;
  endfunction

  function void drive_idle();
    vif.l1d_link_up[port] = 1'b0;
    vif.req_valid[port] = 1'b0;
    vif.req[port] = '0;
    vif.snp_credit[port] = 1'b0;
    vif.srsp_valid[port] = 1'b0;
    vif.srsp[port] = '0;
    vif.dat_credit[port] = 1'b0;
    vif.ack_valid[port] = 1'b0;
    vif.ack[port] = '0;
  endfunction

  // Sample the home's outputs of this cycle
  function void sample(longint unsigned now);
    bit home_up;
    dat_returns += dat_returns_later;
    dat_returns_later = 0;
    home_up = vif.home_link_up[port] === 1'b1;
    if (!link_up)
      tb_log::check(!(vif.req_credit[port] || vif.srsp_credit[port] || vif.ack_credit[port]), $sformatf(
                    "cache %0d: credit return while its link-up is low (REQ %b SRSP %b ACK %b)", port,
                    vif.req_credit[port], vif.srsp_credit[port], vif.ack_credit[port]));
    if (!(home_up && link_up)) begin
      req_credits = 0;
      srsp_credits = 0;
      ack_credits = 0;
      credits_arriving = '0;
      tb_log::check(!(vif.snp_valid[port] || vif.dat_valid[port]), $sformatf(
                    "cache %0d: SNP or DAT flit while a link-up is low", port));
      return;
    end
    // A credit pulse seen in this cycle can be used from the next cycle on
    req_credits += credits_arriving[0];
    if (req_credits != 0 && first_req_credit_at == 0) first_req_credit_at = now;
    if (req_credits != 0 && credits_pending) begin
      credits_pending = 1'b0;
      model.end_orphans(port);
    end
    srsp_credits += credits_arriving[1];
    ack_credits += credits_arriving[2];
    credits_arriving = {vif.ack_credit[port], vif.srsp_credit[port], vif.req_credit[port]};
    tb_log::check(req_credits <= cfg.req_credits && srsp_credits <= cfg.srsp_credits &&
                  ack_credits <= cfg.ack_credits, $sformatf(
                  "cache %0d holds more credits than the home grants: REQ %0d SRSP %0d ACK %0d", port,
                  req_credits, srsp_credits, ack_credits));
    if (req_credits > max_req_credits) max_req_credits = req_credits;
    if (srsp_credits > max_srsp_credits) max_srsp_credits = srsp_credits;
    if (ack_credits > max_ack_credits) max_ack_credits = ack_credits;
    if (vif.snp_valid[port]) receive_snoop(vif.snp[port], now);
    if (vif.dat_valid[port]) receive_dat(vif.dat[port], now);
  endfunction

  // SNP
  function void receive_snoop(snp_flit_t flit, longint unsigned now);
    snoop_record record;
    tb_log::progress();
    tb_log::trace($sformatf("cache %0d SNP %s %h", port, flit.msg.name(), flit.line));
    tb_log::check(home_snp_credits != 0, $sformatf("cache %0d: SNP without an SNP credit", port));
    if (home_snp_credits != 0) home_snp_credits--;
    tb_log::check(!snoop_active, $sformatf("cache %0d: second snoop before the answer to the first", port));
    tb_log::check(!open_grants.exists(flit.line), $sformatf(
                  "cache %0d: snoop of %h between its grant and the ACK", port, flit.line));
    tb_log::check(!detached, $sformatf("cache %0d: snoop of %h after DetachAck", port, flit.line));
    if (power_busy && power_op != null && power_op.kind == OP_DETACH && power_op.sent_request) begin
      snoops_crossing_detach++;
      tb_log::check(now <= detach_sent_at + DETACH_SNOOP_CYCLES, $sformatf(
                    "cache %0d: snoop of %h %0d cycles after its Detach", port, flit.line, now - detach_sent_at));
    end
    record = new();
    record.cache = port;
    record.msg = flit.msg;
    record.line = flit.line;
    record.arrival = now;
    snoops.push_back(record);
    last_snoop_at = now;
    if (snoop_active) return;
    snoop = record;
    snoop_active = 1'b1;
    snoop_answer_at = now + (snoop_delay_fixed != 0 ? snoop_delay_fixed :
                             rng.range(cfg.snoop_delay_min, cfg.snoop_delay_max));
    if (evict_on_snoop.exists(flit.line) && line_state(flit.line) != ST_I) begin
      cache_op op;
      evict_on_snoop.delete(flit.line);
      op = new();
      op.kind = OP_EVICT;
      op.line = flit.line;
      op.hold_writeback = hold_on_snoop.exists(flit.line);
      void'(start_evict(op, now));
    end
  endfunction

  // Answer the snoop from the line or a victim entry, per the snoop response table
  function srsp_msg_e answer_for(snp_msg_e msg, line_addr_t line, output bit [511:0] value);
    moesi_e current;
    value = '0;
    foreach (victims[i]) if (victims[i].busy && victims[i].line == line) begin
      value = victims[i].data;
      return victims[i].dirty ? SRSP_INVALID_DATA : SRSP_INVALID;
    end
    current = line_state(line);
    if (detached || current == ST_I) return SRSP_INVALID;
    value = data[line];
    if (msg == SNP_SHARED) return current == ST_M || current == ST_O ? SRSP_OWNED_DATA : SRSP_SHARED;
    return current == ST_M || current == ST_O ? SRSP_INVALID_DATA : SRSP_INVALID;
  endfunction

  function void start_answer(longint unsigned now);
    bit [511:0] value;
    srsp_msg_e  msg;
    moesi_e     current;
    msg = answer_for(snoop.msg, snoop.line, value);
    if (srsp_credits < (msg == SRSP_OWNED_DATA || msg == SRSP_INVALID_DATA ? DWORDS : 1)) return;
    current = line_state(snoop.line);
    if (current != ST_I && !victim_holds(snoop.line)) begin
      if (snoop.msg == SNP_SHARED) set_line(snoop.line, current == ST_M || current == ST_O ? ST_O : ST_S, "SnpShared");
      else begin
        set_line(snoop.line, ST_I, "SnpInvalid");
        foreach (mshrs[i])
          if (mshrs[i].busy && mshrs[i].line == snoop.line && mshrs[i].msg == REQ_UPGRADE) mshrs[i].lost = 1'b1;
      end
    end
    snoop.answer = msg;
    answers[snoop.msg][msg]++;
    srsp_sending = 1'b1;
    srsp_msg = msg;
    srsp_data = value;
    srsp_beat = 0;
  endfunction

  function bit victim_holds(line_addr_t line);
    foreach (victims[i]) if (victims[i].busy && victims[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  // DAT
  function void receive_dat(dat_flit_t flit, longint unsigned now);
    tb_log::progress();
    tb_log::trace($sformatf("cache %0d DAT %s txn %0d beat %0d state %0d err %0d", port,
                  flit.msg.name(), flit.txn, flit.beat, flit.state, flit.err));
    tb_log::check(home_dat_credits != 0, $sformatf("cache %0d: DAT flit without a DAT credit", port));
    if (home_dat_credits != 0) home_dat_credits--;
    dat_returns_later++;
    dat_log.push_back(flit);
    dat_cycles.push_back(now);
    if (by_txn[flit.txn] != null && !by_txn[flit.txn].answered && flit.msg != DAT_EVICT_ACK) begin
      by_txn[flit.txn].answered = 1'b1;
      by_txn[flit.txn].first_dat = now;
    end
    case (flit.msg)
      DAT_FILL: receive_fill(flit, now);
      DAT_UPGRADE_GRANT: receive_upgrade_grant(flit, now);
      DAT_EVICT_ACK: receive_evict_ack(flit, now);
      DAT_ATOMIC_DATA: receive_atomic_data(flit, now);
      DAT_DETACH_ACK, DAT_ATTACH_ACK: receive_power_ack(flit, now);
      default: tb_log::fail($sformatf("cache %0d: DAT flit with message %0d", port, flit.msg));
    endcase
  endfunction

  function mshr_entry waiting_mshr(txn_id_t txn, string what);
    if (txn >= CACHE_TXNS || !mshrs[txn].busy) begin
      tb_log::fail($sformatf("cache %0d: %s for txn %0d, which waits for nothing", port, what, txn));
      return null;
    end
    return mshrs[txn];
  endfunction

  function void receive_fill(dat_flit_t flit, longint unsigned now);
    mshr_entry entry;
    entry = waiting_mshr(flit.txn, "Fill");
    if (entry == null) return;
    if (entry.msg == REQ_ATOMIC_UNCACHED) begin
      tb_log::fail($sformatf("cache %0d: Fill for the AtomicUncached txn %0d", port, flit.txn));
      return;
    end
    if (entry.beats == 0) begin
      tb_log::check(entry.msg != REQ_UPGRADE || entry.lost, $sformatf(
                    "cache %0d: Fill for an Upgrade of %h whose line no snoop invalidated", port, entry.line));
      entry.state = flit.state;
      entry.err = 1'b0;
      if (!open_grants.exists(entry.line)) open_grants[entry.line] = 0;
      open_grants[entry.line]++;
    end
    tb_log::check(!entry.beats[flit.beat], $sformatf("cache %0d: Fill txn %0d beat %0d twice", port,
                  flit.txn, flit.beat));
    tb_log::check(flit.state == entry.state, $sformatf("cache %0d: Fill txn %0d flits disagree on state", port,
                  flit.txn));

    // A flit with err shows that the read failed before it left, so every later flit has err too
    tb_log::check(flit.err || !entry.err, $sformatf("cache %0d: Fill txn %0d beat %0d without err after a flit with err",
                  port, flit.txn, flit.beat));
    entry.err |= flit.err;
    tb_log::check(!flit.err || flit.data == 0, $sformatf("cache %0d: error Fill txn %0d with data", port,
                  flit.txn));
    entry.beats[flit.beat] = 1'b1;
    entry.data[flit.beat*64+:64] = flit.data;
    if (entry.beats == 8'hFF) finish_fill(entry, flit.txn, now);
  endfunction

  function void finish_fill(mshr_entry entry, txn_id_t txn, longint unsigned now);
    cache_op op;
    op = entry.op;
    fills++;
    tb_log::trace($sformatf("cache %0d Fill of %h done, txn %0d state %s err %0d", port, entry.line, txn,
                  state_name(entry.state), entry.err));
    if (entry.msg == REQ_UPGRADE) upgrade_fills++;
    op.granted = entry.state;
    op.err = entry.err;
    op.fill_data = entry.data;
    op.upgrade_lost = entry.lost;
    if (entry.err) begin
      error_fills++;
    end else begin
      if (entry.msg == REQ_READ_SHARED)
        tb_log::check(entry.state == ST_S || entry.state == ST_E, $sformatf(
                      "cache %0d: ReadShared of %h granted %s", port, entry.line, state_name(entry.state)));
      else
        tb_log::check(entry.state == ST_E || entry.state == ST_M, $sformatf(
                      "cache %0d: %s of %h granted %s", port, entry.msg.name(), entry.line,
                      state_name(entry.state)));
      // A Fill whose memory read failed on a later beat carries the data as read
      if (expected_fill.exists(entry.line)) begin
        tb_log::check(entry.data == expected_fill[entry.line], $sformatf(
                      "cache %0d: Fill of %h does not carry the data as read", port, entry.line));
        expected_fill.delete(entry.line);
      end else begin
        model.check_fill(port, entry.line, entry.data, "Fill", entry.state != ST_S);
      end
      data[entry.line] = entry.data;
      set_line(entry.line, entry.state == ST_S ? ST_S : entry.state == ST_M ? ST_M : ST_E, "Fill");
      if (op.kind == OP_STORE) do_store(entry.line, op.dword);
    end
    schedule_ack(entry.line, txn, now);
    entry.busy = 1'b0;
    entry.freed_at = now;
    finish_op(op, now);
  endfunction

  function void receive_upgrade_grant(dat_flit_t flit, longint unsigned now);
    mshr_entry entry;
    entry = waiting_mshr(flit.txn, "UpgradeGrant");
    if (entry == null) return;
    upgrade_grants++;
    tb_log::trace($sformatf("cache %0d UpgradeGrant of %h, txn %0d lost %0d", port, entry.line, flit.txn,
                  entry.lost));
    tb_log::check(entry.msg == REQ_UPGRADE && !entry.lost, $sformatf(
                  "cache %0d: UpgradeGrant for %s of %h after a snoop invalidated it", port,
                  entry.msg.name(), entry.line));
    tb_log::check(flit.state == ST_M && !flit.err, $sformatf(
                  "cache %0d: UpgradeGrant with state %0d err %0d", port, flit.state, flit.err));
    if (!open_grants.exists(entry.line)) open_grants[entry.line] = 0;
    open_grants[entry.line]++;
    entry.op.granted = ST_M;
    if (!entry.lost && line_state(entry.line) != ST_I) begin
      set_line(entry.line, ST_M, "UpgradeGrant");
      if (entry.op.kind == OP_STORE) do_store(entry.line, entry.op.dword);
    end
    schedule_ack(entry.line, flit.txn, now);
    entry.busy = 1'b0;
    entry.freed_at = now;
    finish_op(entry.op, now);
  endfunction

  function void receive_atomic_data(dat_flit_t flit, longint unsigned now);
    mshr_entry entry;
    entry = waiting_mshr(flit.txn, "AtomicData");
    if (entry == null) return;
    if (entry.msg != REQ_ATOMIC_UNCACHED) begin
      tb_log::fail($sformatf("cache %0d: AtomicData for %s txn %0d", port, entry.msg.name(), flit.txn));
      return;
    end
    entry.op.err = flit.err;
    entry.op.old_value = flit.data;
    tb_log::trace($sformatf("cache %0d AtomicData of %h, txn %0d old %h", port, entry.line, flit.txn,
                  flit.data));
    if (flit.err) begin
      tb_log::check(flit.data == 0, $sformatf("cache %0d: AtomicData with err and data", port));
      model.drop_op(entry.atomic, entry.line);
    end else begin
      model.check_atomic(entry.atomic, entry.line, flit.data);
    end
    entry.busy = 1'b0;
    entry.freed_at = now;
    finish_op(entry.op, now);
  endfunction

  function void receive_evict_ack(dat_flit_t flit, longint unsigned now);
    victim_entry victim;
    longint unsigned latency;
    if (flit.txn < TXN_VICTIM || flit.txn >= TXN_VICTIM + VICTIMS || !victims[flit.txn-TXN_VICTIM].busy ||
        !victims[flit.txn-TXN_VICTIM].sent) begin
      tb_log::fail($sformatf("cache %0d: EvictAck txn %0d before its eviction's last flit or without one",
                   port, flit.txn));
      return;
    end
    victim = victims[flit.txn-TXN_VICTIM];
    latency = now - victim.last_flit;
    tb_log::check(!flit.err, $sformatf("cache %0d: EvictAck with err", port));
    tb_log::check(latency >= 1 && latency <= 24, $sformatf(
                  "cache %0d: EvictAck of %h %0d cycles after the last flit", port, victim.line, latency));
    if (latency > evict_ack_worst) evict_ack_worst = latency;
    evict_acks++;
    last_evict_ack_at = now;
    victim.busy = 1'b0;
    if (victim.op != null) finish_op(victim.op, now);
  endfunction

  function void receive_power_ack(dat_flit_t flit, longint unsigned now);
    bit detach;
    detach = flit.msg == DAT_DETACH_ACK;
    if (!power_busy || flit.txn != TXN_POWER || !power_op.sent_request ||
        (power_op.kind == OP_DETACH) != detach) begin
      tb_log::fail($sformatf("cache %0d: unexpected %s txn %0d", port, flit.msg.name(), flit.txn));
      return;
    end
    tb_log::check(!(detach && last_snoop_at == now && snoops.size() != 0), $sformatf(
                  "cache %0d: DetachAck in the cycle of the SNP of %h", port, snoops.size() != 0 ? snoops[$].line : '0));
    tb_log::check(!(detach && snoop_active), $sformatf(
                  "cache %0d: DetachAck while the snoop of %h is unanswered", port, snoop_active ? snoop.line : '0));
    power_busy = 1'b0;
    if (detach) begin
      detached = 1'b1;
      attached = 1'b0;
      detach_ack_at = now;
    end else begin
      attached = 1'b1;
      detached = 1'b0;
      attach_ack_at = now;
    end
    finish_op(power_op, now);
  endfunction

  function void finish_op(cache_op op, longint unsigned now);
    if (op == null) return;
    op.done = 1'b1;
    op.finished_at = now;
  endfunction

  // A store writes one dword with a value no store wrote before
  function void do_store(line_addr_t line, int unsigned dword);
    bit [511:0] value;
    value = data[line];
    value[dword*64+:64] = line_values::fresh();
    data[line] = value;
    state[line] = ST_M;
    model.store(port, line, value);
  endfunction

  function void schedule_ack(line_addr_t line, txn_id_t txn, longint unsigned now);
    ack_due entry;
    entry = new();
    entry.line = line;
    entry.txn = txn;
    entry.due = now + 1 + rng.below(cfg.ack_delay_max + 1);

    // Hold one ACK at a time for the full LR limit, as the L1D does after an LR fill
    if (now >= ack_held_until && rng.chance(cfg.ack_hold_percent)) begin
      entry.due = now + cfg.ack_hold_cycles;
      ack_held_until = entry.due;
    end
    acks.push_back(entry);
    grants_open[txn]++;
  endfunction

  // Pick a free MSHR. Its ID may still wait for the ACKs of two earlier grants. A cache registers
  // the answer before it can send again, so the ID goes out at the earliest in the next cycle
  // (+early_reuse sends it in the answer's own cycle, which no cache can do).
  function bit reusable(int index, longint unsigned now);
    return !mshrs[index].busy && grants_open[index] <= 2 &&
           (mshrs[index].freed_at < now || cfg.early_reuse);
  endfunction

  function int free_mshr(longint unsigned now);
    int          free[$];
    int unsigned most;
    if (forced_txn >= 0) return reusable(forced_txn, now) ? forced_txn : -1;
    if (preferred_txns.size() != 0) begin
      if (!reusable(preferred_txns[0], now)) return -1;
      return preferred_txns.pop_front();
    end
    foreach (mshrs[i]) if (reusable(i, now)) free.push_back(i);
    if (free.size() == 0) return -1;

    // Prefer the IDs with the most grants still open
    if (cfg.reuse_open_ids) begin
      most = 0;
      foreach (free[i]) if (grants_open[free[i]] > most) most = grants_open[free[i]];
      for (int i = free.size() - 1; i >= 0; i--) if (grants_open[free[i]] != most) free.delete(i);
    end
    return free[rng.below(free.size())];
  endfunction

  function int free_victim();
    foreach (victims[i]) if (!victims[i].busy) return i;
    return -1;
  endfunction

  // Start an operation; 0 when it has to wait
  function bit start_op(cache_op op, longint unsigned now);
    moesi_e current;
    if (now < op.start_at) return 1'b0;
    if (op.kind == OP_DETACH || op.kind == OP_ATTACH) return start_power(op, now);
    if (!attached || line_busy(op.line)) return 1'b0;
    current = line_state(op.line);
    case (op.kind)
      OP_LOAD: begin
        if (current != ST_I) begin
          finish_op(op, now);
          return 1'b1;
        end
        return send_request(op, REQ_READ_SHARED, now);
      end
      OP_STORE: begin
        if (current == ST_E || current == ST_M) begin
          do_store(op.line, op.dword);
          finish_op(op, now);
          return 1'b1;
        end
        if (ack_pending(op.line)) return 1'b0;
        return send_request(op, current == ST_I ? REQ_READ_UNIQUE : REQ_UPGRADE, now);
      end
      OP_ATOMIC: return send_request(op, REQ_ATOMIC_UNCACHED, now);
      OP_EVICT: begin
        if (current == ST_I) begin
          finish_op(op, now);
          return 1'b1;
        end
        if (ack_pending(op.line)) return 1'b0;
        return start_evict(op, now);
      end
      default: return 1'b1;
    endcase
  endfunction

  function bit send_request(cache_op op, req_msg_e msg, longint unsigned now);
    int            index;
    mshr_entry     entry;
    req_message    message;
    req_flit_t     flit;
    request_record record;
    index = free_mshr(now);
    if (index < 0) return 1'b0;
    entry = mshrs[index];
    entry.busy = 1'b1;
    entry.msg = msg;
    entry.line = op.line;
    entry.op = op;
    entry.beats = '0;
    entry.data = '0;
    entry.lost = 1'b0;
    entry.atomic = null;
    flit = '0;
    flit.msg = msg;
    flit.txn = txn_id_t'(index);
    flit.addr = {op.line, 6'b0};
    flit.last = 1'b1;
    if (msg == REQ_ATOMIC_UNCACHED) begin
      pending_op atomic;
      atomic = new();
      atomic.port = port;
      atomic.dword = op.dword;
      atomic.fn = op.fn;
      atomic.operand = op.operand;
      atomic.amo_strb = op.strb;
      model.add_op(atomic, op.line);
      entry.atomic = atomic;
      flit.addr = {op.line, 3'(op.dword), 3'b0};
      flit.data = op.operand;
      flit.strb = op.strb;
      flit.amo_fn = op.fn;
    end
    op.msg = msg;
    op.started = 1'b1;
    message = new();
    message.flits.push_back(flit);
    message.mshr = entry;
    req_queue.push_back(message);
    record = new();
    record.msg = msg;
    record.txn = flit.txn;
    record.line = op.line;
    record.private_line = !model.other_holder(port, op.line);
    requests.push_back(record);
    by_txn[index] = record;
    return 1'b1;
  endfunction

  function bit start_evict(cache_op op, longint unsigned now);
    int          index;
    victim_entry victim;
    moesi_e      current;
    index = free_victim();
    if (index < 0) return 1'b0;
    current = line_state(op.line);
    victim = victims[index];
    victim.busy = 1'b1;
    victim.line = op.line;
    victim.dirty = current == ST_M || current == ST_O;
    victim.data = data[op.line];
    victim.sent = 1'b0;
    victim.queued = 1'b0;
    victim.op = op;
    op.started = 1'b1;
    op.msg = victim.dirty ? REQ_WRITEBACK_DIRTY : REQ_EVICT_CLEAN;
    set_line(op.line, ST_I, "eviction");
    if (!op.hold_writeback) queue_victim(victim);
    return 1'b1;
  endfunction

  // Queue the REQ of a victim entry, a header and for a dirty line 8 data flits
  function void queue_victim(victim_entry victim);
    req_message message;
    req_flit_t  flit;
    int         index;
    foreach (victims[i]) if (victims[i] == victim) index = i;
    message = new();
    flit = '0;
    flit.msg = victim.dirty ? REQ_WRITEBACK_DIRTY : REQ_EVICT_CLEAN;
    flit.txn = txn_id_t'(TXN_VICTIM + index);
    flit.addr = {victim.line, 6'b0};
    flit.last = !victim.dirty;
    message.flits.push_back(flit);
    if (victim.dirty)
      for (int beat = 0; beat < DWORDS; beat++) begin
        flit.data_flit = 1'b1;
        flit.beat = dword_t'(beat);
        flit.last = beat == DWORDS - 1;
        flit.data = victim.data[beat*64+:64];
        message.flits.push_back(flit);
      end
    message.victim = victim;
    victim.queued = 1'b1;
    req_queue.push_back(message);
  endfunction

  function void release_writebacks();
    foreach (victims[i]) if (victims[i].busy && !victims[i].queued) queue_victim(victims[i]);
  endfunction

  function bit start_power(cache_op op, longint unsigned now);
    req_message message;
    req_flit_t  flit;
    if (power_busy) return 1'b0;
    if (op.kind == OP_DETACH) begin
      if (evict_acks != 0 && now < last_evict_ack_at + detach_gap) return 1'b0;
      foreach (mshrs[i]) if (mshrs[i].busy) return 1'b0;
      foreach (victims[i]) if (victims[i].busy) return 1'b0;
      if (acks.size() != 0 || valid_lines() != 0 || req_queue.size() != 0 || req_current != null)
        return 1'b0;
    end
    flit = '0;
    flit.msg = op.kind == OP_DETACH ? REQ_DETACH : REQ_ATTACH;
    flit.txn = TXN_POWER;
    flit.last = 1'b1;
    message = new();
    message.flits.push_back(flit);
    req_queue.push_back(message);
    power_busy = 1'b1;
    power_op = op;
    op.started = 1'b1;
    if (op.kind == OP_DETACH) attached = 1'b0;
    return 1'b1;
  endfunction

  // Random traffic on the pool
  function void random_step(longint unsigned now);
    cache_op    op;
    line_addr_t line;
    int unsigned pick;
    if (!attached || pool.size() == 0 || ops.size() != 0 || !rng.chance(cfg.rate_percent)) return;
    line = pool[rng.below(pool.size())];
    if (line_busy(line)) return;
    op = new();
    op.line = line;
    op.dword = rng.below(DWORDS);
    pick = rng.below(cfg.mix_load + cfg.mix_store + cfg.mix_evict + cfg.mix_atomic);
    if (pick < cfg.mix_load) op.kind = OP_LOAD;
    else if (pick < cfg.mix_load + cfg.mix_store) op.kind = OP_STORE;
    else if (pick < cfg.mix_load + cfg.mix_store + cfg.mix_evict) op.kind = OP_EVICT;
    else op.kind = OP_ATOMIC;
    if (op.kind == OP_ATOMIC) begin
      if (model.op_pending(line)) return;
      op.fn = amo_fn_e'(rng.below(9));
      op.operand = line_values::fresh();
      op.strb = rng.chance(50) ? 8'hFF : rng.chance(50) ? 8'h0F : 8'hF0;
    end

    // Make room for a miss
    if ((op.kind == OP_LOAD || op.kind == OP_STORE) && line_state(line) == ST_I &&
        valid_lines() >= cfg.max_lines) begin
      line_addr_t held[$];
      foreach (state[l]) if (!line_busy(l) && !ack_pending(l)) held.push_back(l);
      if (held.size() == 0) return;
      op.kind = OP_EVICT;
      op.line = held[rng.below(held.size())];
    end
    void'(start_op(op, now));
  endfunction

  // Streaming reads of distinct lines, for the bandwidth figure
  function void stream_step(longint unsigned now);
    cache_op op;
    if (!attached || stream_left == 0) return;
    op = new();
    op.kind = OP_LOAD;
    op.line = stream_next;
    if (start_op(op, now)) begin
      stream_next++;
      stream_left--;
    end
  endfunction

  // Drive the cache's outputs for the next edge
  function void drive(longint unsigned now);
    bit home_up;
    drive_idle();
    if (reset_countdown != 0) begin
      reset_countdown--;
      if (reset_countdown == 0) endpoint_down(now, reset_hold);
    end
    if (!link_up && now >= link_up_at) link_up = 1'b1;
    vif.l1d_link_up[port] = link_up;
    home_up = vif.home_link_up[port] === 1'b1;
    if (!link_up) return;

    // Return the initial SNP and DAT credits once the home is up
    if (home_up && !initial_returned) begin
      initial_returned = 1'b1;
      snp_returns += SNP_CREDITS_MAX;
      dat_returns += DAT_CREDITS_MAX;
    end
    if (home_up && snp_returns != 0) begin
      vif.snp_credit[port] = 1'b1;
      snp_returns--;
      home_snp_credits++;
    end
    if (home_up && dat_returns != 0) begin
      vif.dat_credit[port] = 1'b1;
      dat_returns--;
      home_dat_credits++;
    end
    if (!home_up) return;

    // Attach after reset
    if (!attached && !detached && !power_busy) begin
      cache_op op;
      op = new();
      op.kind = OP_ATTACH;
      void'(start_power(op, now));
    end

    // Operations of the test, in order
    while (ops.size() != 0) begin
      if (!start_op(ops[0], now)) break;
      void'(ops.pop_front());
    end
    if (random_enabled) random_step(now);
    if (stream_enabled) stream_step(now);

    drive_req(now);
    drive_srsp(now);
    drive_ack(now);
  endfunction

  function void drive_req(longint unsigned now);
    req_flit_t flit;
    if (req_current == null && req_queue.size() != 0 && req_credits >= req_queue[0].flits.size() &&
        !rng.chance(cfg.gap_percent))
      req_current = req_queue.pop_front();
    if (req_current == null) return;
    flit = req_current.flits.pop_front();
    vif.req_valid[port] = 1'b1;
    vif.req[port] = flit;
    req_credits--;
    tb_log::progress();
    tb_log::trace($sformatf("cache %0d REQ %s txn %0d addr %h data_flit %0d beat %0d", port,
                  flit.msg.name(), flit.txn, flit.addr, flit.data_flit, flit.beat));
    if (cut_flits >= 0 && req_current.victim != null && req_current.victim.dirty &&
        DWORDS + 1 - req_current.flits.size() == cut_flits) begin
      cut_flits = -1;
      request_reset(cut_hold, cut_delay);
    end
    if (!flit.data_flit) begin
      if (req_current.mshr != null && by_txn[flit.txn] != null) by_txn[flit.txn].sent_at = now;
      if (req_current.mshr != null) begin
        req_current.mshr.op.sent_request = 1'b1;
        req_current.mshr.op.sent_at = now;
      end
      if (power_busy && flit.txn == TXN_POWER) begin
        power_op.sent_request = 1'b1;
        power_op.sent_at = now;
        if (flit.msg == REQ_DETACH) detach_sent_at = now;
      end
    end
    if (req_current.flits.size() == 0) begin
      if (req_current.victim != null) begin
        req_current.victim.sent = 1'b1;
        req_current.victim.last_flit = now;
      end
      req_current = null;
    end
  endfunction

  function void drive_srsp(longint unsigned now);
    srsp_flit_t flit;
    if (snoop_active && !srsp_sending && now >= snoop_answer_at && !hold_snoops) start_answer(now);
    if (!srsp_sending) return;
    flit = '0;
    flit.msg = srsp_msg;
    flit.line = snoop.line;
    flit.beat = dword_t'(srsp_beat);
    if (srsp_msg == SRSP_OWNED_DATA || srsp_msg == SRSP_INVALID_DATA) begin
      flit.data = srsp_data[srsp_beat*64+:64];
      flit.last = srsp_beat == DWORDS - 1;
    end else begin
      flit.last = 1'b1;
    end
    vif.srsp_valid[port] = 1'b1;
    vif.srsp[port] = flit;
    srsp_credits--;
    srsp_beat++;
    tb_log::progress();
    if (flit.last) begin
      vif.snp_credit[port] = 1'b1;
      home_snp_credits++;
      snoop.last_flit = now;
      srsp_sending = 1'b0;
      snoop_active = 1'b0;
      tb_log::trace($sformatf("cache %0d SRSP %s %h", port, srsp_msg.name(), snoop.line));
    end
  endfunction

  function void drive_ack(longint unsigned now);
    if (ack_credits == 0 || hold_acks) return;
    foreach (acks[i]) if (acks[i].due <= now) begin
      ack_due entry;
      entry = acks[i];
      acks.delete(i);
      vif.ack_valid[port] = 1'b1;
      vif.ack[port].txn = entry.txn;
      vif.ack[port].line = entry.line;
      tb_log::trace($sformatf("cache %0d ACK %h txn %0d", port, entry.line, entry.txn));
      ack_credits--;
      grants_open[entry.txn]--;
      open_grants[entry.line]--;
      if (open_grants[entry.line] == 0) open_grants.delete(entry.line);
      tb_log::progress();
      return;
    end
  endfunction

  // A snoop to any cache counts against the open requests of its line
  function void note_snoop(line_addr_t line);
    foreach (requests[i]) if (requests[i].line == line && !requests[i].answered) requests[i].snoops_seen++;
  endfunction

  // Operations for directed tests
  function cache_op push(cache_op_e kind, line_addr_t line, int unsigned dword = 0);
    cache_op op;
    op = new();
    op.kind = kind;
    op.line = line;
    op.dword = dword;
    ops.push_back(op);
    return op;
  endfunction

  function cache_op push_atomic(line_addr_t line, int unsigned dword, amo_fn_e fn, bit [63:0] operand,
                                bit [7:0] strb);
    cache_op op;
    op = push(OP_ATOMIC, line, dword);
    op.fn = fn;
    op.operand = operand;
    op.strb = strb;
    return op;
  endfunction

  // Evict every line, for a flush or before a Detach
  function void flush();
    foreach (state[line]) void'(push(OP_EVICT, line));
  endfunction
endclass
