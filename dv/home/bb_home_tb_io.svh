// I/O agent

class io_request;
  io_txn_t         txn;
  bit              write;
  line_addr_t      line;
  bit [511:0]      data;
  bit [63:0]       strb;
  int unsigned     floor;
  int unsigned     io_seq;
  int unsigned     order;
  pending_op       op;
  longint unsigned sent_at;
  longint unsigned first_rsp;
  bit              responded;
  bit [511:0]      rdata;
  int unsigned     beats;
  bit              err;
  bit              dropped;
  bit              done;
  longint unsigned finished_at;
endclass

class io_agent;
  virtual bb_home_tb_if vif;
  home_tb_config        cfg;
  tb_rng                rng;
  ref_model             model;

  bit                   link_up;
  longint unsigned      link_up_at;
  bit                   initial_returned;
  int unsigned          req_credits;
  bit                   credit_arriving;
  int unsigned          max_req_credits;
  int unsigned          home_rsp_credits;
  longint unsigned      rsp_returns[$];

  io_request            open[IO_TXNS];
  longint unsigned      freed_at[IO_TXNS];
  int                   forced_txn = -1;
  longint unsigned      first_credit_at;
  io_request            to_send[$];
  io_req_flit_t         flits[$];
  int unsigned          order;

  bit                   random_enabled;
  line_addr_t           pool[$];
  int unsigned          reads_done;
  int unsigned          writes_done;
  int unsigned          error_responses;
  longint unsigned      rsp_cycles[$];

  // Directed-test hook: no IORSP credit is returned before this cycle
  longint unsigned      rsp_hold_until;

  // Endpoint reset
  int unsigned          reset_countdown;
  int unsigned          reset_hold;
  bit                   credits_pending;

  function new(virtual bb_home_tb_if vif, home_tb_config cfg, tb_rng rng, ref_model model);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
    this.model = model;
  endfunction

  function void reset(longint unsigned now, int unsigned delay);
    link_up = 1'b0;
    link_up_at = now + delay;
    initial_returned = 1'b0;
    req_credits = 0;
    home_rsp_credits = 0;
    rsp_returns.delete();
    first_credit_at = 0;
    rsp_hold_until = 0;
  endfunction

  // Lose every request with the home's reset
  function void clear_for_reset();
    forget_all();
    random_enabled = 1'b0;
    reset(0, 0);
    link_up_at = '1;
    drive_idle();
  endfunction

  function void forget_all();
    foreach (to_send[i]) begin
      to_send[i].err = 1'b1;
      to_send[i].dropped = 1'b1;
      to_send[i].done = 1'b1;
    end
    to_send.delete();
    foreach (open[i]) begin
      if (open[i] != null) begin
        open[i].err = 1'b1;
        open[i].dropped = 1'b1;
        open[i].done = 1'b1;
      end
      open[i] = null;
      freed_at[i] = 0;
    end
    flits.delete();
  endfunction

  // Reset of the I/O agent alone. A WriteUnique in progress may or may not be performed.
  function void endpoint_down(longint unsigned now, int unsigned hold);
    int unsigned count;
    count = 0;
    foreach (open[i]) if (open[i] != null) begin
      count++;
      if (open[i].write) model.orphan_op(open[i].op);
    end
    tb_log::info($sformatf("I/O port reset for %0d cycles with %0d requests open", hold, count));
    forget_all();
    reset(now, hold);
    credits_pending = 1'b1;
    drive_idle();
  endfunction

  function void request_reset(int unsigned hold, int unsigned delay = 1);
    reset_countdown = delay;
    reset_hold = hold;
  endfunction

  function bit idle();
    foreach (open[i]) if (open[i] != null) return 1'b0;
    return to_send.size() == 0 && flits.size() == 0;
  endfunction

  function void drive_idle();
    vif.io_link_up = 1'b0;
    vif.io_req_valid = 1'b0;
    vif.io_req = '0;
    vif.io_rsp_credit = 1'b0;
  endfunction

  // An ID is reused at the earliest in the cycle after its answer
  function bit reusable(int index, longint unsigned now);
    return open[index] == null && (freed_at[index] < now || cfg.early_reuse);
  endfunction

  function int free_txn(longint unsigned now);
    int free[$];
    if (forced_txn >= 0) return reusable(forced_txn, now) ? forced_txn : -1;
    foreach (open[i]) if (reusable(i, now)) free.push_back(i);
    if (free.size() == 0) return -1;
    return free[rng.below(free.size())];
  endfunction

  // Requests for tests
  function io_request read_once(line_addr_t line);
    io_request request;
    request = new();
    request.line = line;
    to_send.push_back(request);
    return request;
  endfunction

  function io_request write_unique(line_addr_t line, bit [511:0] data, bit [63:0] strb);
    io_request request;
    request = new();
    request.write = 1'b1;
    request.line = line;
    request.data = data;
    request.strb = strb;
    to_send.push_back(request);
    return request;
  endfunction

  function bit [63:0] random_strobes();
    bit [63:0] strb;
    strb = {rng.next()};
    if (rng.chance(30)) strb = strb & {rng.next()};
    return strb == 0 ? 64'h1 : strb;
  endfunction

  function void sample(longint unsigned now);
    bit home_up;
    home_up = vif.home_io_link_up === 1'b1;
    if (!link_up)
      tb_log::check(!vif.io_req_credit, "IOREQ credit return while the I/O link-up is low");
    if (!(home_up && link_up)) begin
      req_credits = 0;
      credit_arriving = 1'b0;
      tb_log::check(!vif.io_rsp_valid, "IORSP flit while a link-up is low");
      return;
    end
    req_credits += credit_arriving;
    if (req_credits != 0 && first_credit_at == 0) first_credit_at = now;
    if (req_credits != 0 && credits_pending) begin
      credits_pending = 1'b0;
      model.end_orphans(IO_PORT);
    end
    credit_arriving = vif.io_req_credit;
    if (req_credits > max_req_credits) max_req_credits = req_credits;
    tb_log::check(req_credits <= cfg.ioreq_credits, $sformatf("I/O agent holds %0d IOREQ credits", req_credits));
    if (vif.io_rsp_valid) receive(vif.io_rsp, now);
  endfunction

  function void receive(io_rsp_flit_t flit, longint unsigned now);
    io_request request;
    tb_log::progress();
    tb_log::trace($sformatf("IORSP %s txn %0d beat %0d err %0d", flit.msg.name(), flit.txn, flit.beat, flit.err));
    tb_log::check(home_rsp_credits != 0, "IORSP flit without a credit");
    rsp_cycles.push_back(now);
    if (home_rsp_credits != 0) home_rsp_credits--;
    rsp_returns.push_back(now + 1 + rng.below(cfg.iorsp_credit_delay + 1));
    request = open[flit.txn];
    if (request == null) begin
      tb_log::fail($sformatf("IORSP for txn %0d, which is not open", flit.txn));
      return;
    end
    if (!request.responded) begin
      request.responded = 1'b1;
      request.first_rsp = now;
      request.err = flit.err;
      foreach (open[i])
        if (open[i] != null && open[i] != request && open[i].line == request.line &&
            open[i].order < request.order && !open[i].responded)
          tb_log::fail($sformatf("I/O txn %0d to %h answered before the older txn %0d to the same line",
                       request.txn, request.line, open[i].txn));
    end
    tb_log::check(flit.err == request.err && (!flit.err || flit.data == 0), $sformatf(
                  "IORSP txn %0d: err differs between flits or error flit with data", flit.txn));
    if (request.write) begin
      tb_log::trace($sformatf("IORSP Comp of %h txn %0d", request.line, flit.txn));
      tb_log::check(flit.msg == IORSP_COMP && flit.last, $sformatf(
                    "WriteUnique txn %0d answered with %s last %0d", flit.txn, flit.msg.name(), flit.last));
      if (flit.err) begin
        error_responses++;
        model.drop_op(request.op, request.line);
      end else begin
        model.complete_write_unique(request.op, request.line);
      end
      writes_done++;
      finish(request, now);
      return;
    end
    tb_log::check(flit.msg == IORSP_READ_DATA && flit.beat == request.beats &&
                  flit.last == (request.beats == DWORDS - 1), $sformatf(
                  "ReadOnce txn %0d: %s beat %0d last %0d, expected beat %0d", flit.txn,
                  flit.msg.name(), flit.beat, flit.last, request.beats));
    request.rdata[flit.beat*64+:64] = flit.data;
    request.beats++;
    if (request.beats == DWORDS) begin
      if (request.err) error_responses++;
      else model.check_read_data(request.line, request.rdata, request.floor, request.io_seq);
      reads_done++;
      finish(request, now);
    end
  endfunction

  function void finish(io_request request, longint unsigned now);
    request.done = 1'b1;
    request.finished_at = now;
    open[request.txn] = null;
    freed_at[request.txn] = now;
  endfunction

  function void random_step(longint unsigned now);
    line_addr_t line;
    if (pool.size() == 0 || to_send.size() != 0 || !rng.chance(cfg.io_rate_percent)) return;
    line = pool[rng.below(pool.size())];
    if (rng.chance(50)) begin
      void'(read_once(line));
    end else if (!model.op_pending(line)) begin
      bit [511:0] data;
      for (int i = 0; i < 8; i++) data[i*64+:64] = line_values::fresh();
      void'(write_unique(line, data, rng.chance(cfg.io_partial_percent) ? random_strobes() : '1));
    end
  endfunction

  // Turn the next request into flits once it has an ID and the credits
  function void issue(longint unsigned now);
    io_request    request;
    io_req_flit_t flit;
    int           txn;
    if (flits.size() != 0 || to_send.size() == 0) return;
    request = to_send[0];
    if (req_credits < (request.write ? 1 + DWORDS : 1)) return;
    txn = free_txn(now);
    if (txn < 0) return;
    void'(to_send.pop_front());
    request.txn = io_txn_t'(txn);
    request.order = order++;
    request.floor = model.version(request.line);
    request.io_seq = model.op_seq;
    request.sent_at = now;
    open[txn] = request;
    tb_log::trace($sformatf("IOREQ %s txn %0d line %h", request.write ? "WriteUnique" : "ReadOnce", txn,
                  request.line));
    flit = '0;
    flit.msg = request.write ? IOREQ_WRITE_UNIQUE : IOREQ_READ_ONCE;
    flit.txn = request.txn;
    flit.addr = {request.line, 6'b0};
    flit.last = !request.write;
    flits.push_back(flit);
    if (request.write) begin
      pending_op op;
      op = new();
      op.port = IO_PORT;
      op.write_unique = 1'b1;
      op.data = request.data;
      op.strb = request.strb;
      model.add_op(op, request.line);
      request.op = op;
      for (int beat = 0; beat < DWORDS; beat++) begin
        flit.data_flit = 1'b1;
        flit.beat = dword_t'(beat);
        flit.last = beat == DWORDS - 1;
        flit.data = request.data[beat*64+:64];
        flit.strb = request.strb[beat*8+:8];
        flits.push_back(flit);
      end
    end
  endfunction

  function void drive(longint unsigned now);
    bit home_up;
    drive_idle();
    if (reset_countdown != 0) begin
      reset_countdown--;
      if (reset_countdown == 0) endpoint_down(now, reset_hold);
    end
    if (!link_up && now >= link_up_at) link_up = 1'b1;
    vif.io_link_up = link_up;
    home_up = vif.home_io_link_up === 1'b1;
    if (!(link_up && home_up)) return;
    if (!initial_returned) begin
      initial_returned = 1'b1;
      repeat (cfg.iorsp_credits) rsp_returns.push_back(now);
    end
    if (now >= rsp_hold_until) foreach (rsp_returns[i]) if (rsp_returns[i] <= now) begin
      rsp_returns.delete(i);
      vif.io_rsp_credit = 1'b1;
      home_rsp_credits++;
      break;
    end
    if (random_enabled) random_step(now);
    issue(now);
    if (flits.size() != 0) begin
      vif.io_req_valid = 1'b1;
      vif.io_req = flits.pop_front();
      req_credits--;
      tb_log::progress();
    end
  endfunction
endclass
