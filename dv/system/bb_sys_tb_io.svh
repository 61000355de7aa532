// I/O agent

class io_request;
  io_txn_t         txn;
  bit              write;
  line_addr_t      line;
  bit [511:0]      data;
  bit [63:0]       strb;
  int              names[64];
  longint          seq;
  longint unsigned sent_at;
  bit              responded;
  bit [511:0]      rdata;
  int unsigned     beats;
  bit              err;
  bit              done;

  function string describe();
    return $sformatf("I/O %s txn %0d %h", write ? "WriteUnique" : "ReadOnce", txn, line);
  endfunction
endclass

class io_agent;
  virtual bb_sys_home_if vif;
  sys_config             cfg;
  tb_rng                 rng;
  sys_checker            coherence;

  bit                    link_up;
  longint unsigned       link_up_at;
  bit                    initial_returned;
  int unsigned           req_credits;
  bit                    credit_arriving;
  int unsigned           home_rsp_credits;
  longint unsigned       rsp_returns[$];

  io_request             open[IO_TXNS];
  longint unsigned       freed_at[IO_TXNS];
  io_request             to_send[$];
  io_request             inflight[$];
  io_req_flit_t          flits[$];
  longint                next_seq;

  bit                    random_enabled;
  line_addr_t            pool[$];
  int unsigned           reads_done;
  int unsigned           writes_done;
  int unsigned           partial_writes;

  function new(virtual bb_sys_home_if vif, sys_config cfg, tb_rng rng, sys_checker coherence);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
    this.coherence = coherence;
  endfunction

  function void reset(longint unsigned now, int unsigned delay);
    link_up = 1'b0;
    link_up_at = now + delay;
    initial_returned = 1'b0;
    req_credits = 0;
    home_rsp_credits = 0;
    rsp_returns.delete();
  endfunction

  function bit idle();
    return inflight.size() == 0 && to_send.size() == 0 && flits.size() == 0;
  endfunction

  function longint unsigned oldest_age(longint unsigned now);
    foreach (inflight[i]) if (!inflight[i].done) return now - inflight[i].sent_at;
    return 0;
  endfunction

  function void drive_idle();
    vif.io_link_up = 1'b0;
    vif.io_req_valid = 1'b0;
    vif.io_req = '0;
    vif.io_rsp_credit = 1'b0;
  endfunction

  // An ID is reused at the earliest in the cycle after its answer
  function int free_txn(longint unsigned now);
    int free[$];
    foreach (open[i]) if (open[i] == null && freed_at[i] < now) free.push_back(i);
    if (free.size() == 0) return -1;
    return free[rng.below(free.size())];
  endfunction

  function void read_once(line_addr_t line);
    io_request request;
    request = new();
    request.line = line;
    to_send.push_back(request);
  endfunction

  // Name every written byte, and leave out the bytes that have run out of names
  function void write_unique(line_addr_t line, bit [63:0] strb);
    io_request request;
    request = new();
    request.write = 1'b1;
    request.line = line;
    for (int i = 0; i < 64; i++) begin
      bit [39:0] addr;
      request.names[i] = -1;
      addr = {line, 6'(i)};
      request.data[i*8+:8] = 8'(rng.below(256));
      if (!strb[i]) continue;
      request.names[i] = coherence.allocate(AGENT_IO, addr);
      if (request.names[i] < 0) strb[i] = 1'b0;
      else request.data[i*8+:8] = value_names::value(addr, request.names[i]);
    end
    request.strb = strb;
    if (strb == 0) return;
    if (strb != '1) partial_writes++;
    to_send.push_back(request);
  endfunction

  function bit [63:0] partial_strobes();
    bit [63:0] strb;
    case (rng.below(4))
      0: strb = 64'hFF << (8 * rng.below(8));
      1: strb = 64'(1) << rng.below(64);
      default: strb = rng.next() & rng.next();
    endcase
    return strb == 0 ? 64'h1 : strb;
  endfunction

  // Random DMA over the pool: ReadOnce anywhere, WriteUnique outside the atomic lines
  function void random_step();
    line_addr_t line;
    if (pool.size() == 0 || to_send.size() != 0 || !rng.chance(cfg.io_rate_percent)) return;
    line = pool[rng.below(pool.size())];
    if (rng.chance(cfg.io_read_percent) || coherence.is_atomic({line, 6'b0})) read_once(line);
    else write_unique(line, rng.chance(cfg.io_partial_percent) ? partial_strobes() : '1);
  endfunction

  function void sample(longint unsigned now);
    if (!(vif.home_io_link_up === 1'b1 && link_up)) begin
      req_credits = 0;
      credit_arriving = 1'b0;
      tb_log::check(!vif.io_rsp_valid, "IORSP flit while a link-up is low");
      return;
    end
    req_credits += credit_arriving;
    credit_arriving = vif.io_req_credit;
    tb_log::check(req_credits <= IOREQ_CREDITS, $sformatf("I/O agent holds %0d IOREQ credits", req_credits));
    if (vif.io_rsp_valid) receive(vif.io_rsp, now);
    retire();
  endfunction

  function void receive(io_rsp_flit_t flit, longint unsigned now);
    io_request request;
    tb_log::progress();
    tb_log::check(home_rsp_credits != 0, "IORSP flit without a credit");
    if (home_rsp_credits != 0) home_rsp_credits--;
    rsp_returns.push_back(now + 1 + rng.below(cfg.iorsp_credit_delay + 1));
    request = open[flit.txn];
    if (request == null) begin
      tb_log::fail($sformatf("IORSP for txn %0d, which is not open", flit.txn));
      return;
    end
    if (!request.responded) begin
      request.responded = 1'b1;
      foreach (inflight[i])
        if (inflight[i].line == request.line && inflight[i].seq < request.seq && !inflight[i].responded)
          tb_log::fail($sformatf("%s answered before the older %s", request.describe(),
                       inflight[i].describe()));
    end
    tb_log::check(!flit.err, $sformatf("%s answered with an error", request.describe()));
    request.err |= flit.err;
    if (request.write) begin
      tb_log::check(flit.msg == IORSP_COMP && flit.last, $sformatf("%s answered with %s last %0d",
                    request.describe(), flit.msg.name(), flit.last));
      writes_done++;
      finish(request, now);
      return;
    end
    tb_log::check(flit.msg == IORSP_READ_DATA && flit.beat == request.beats &&
                  flit.last == (request.beats == DWORDS - 1), $sformatf(
                  "%s: %s beat %0d last %0d, expected beat %0d", request.describe(), flit.msg.name(),
                  flit.beat, flit.last, request.beats));
    request.rdata[flit.beat*64+:64] = flit.data;
    request.beats++;
    if (request.beats == DWORDS) begin
      reads_done++;
      finish(request, now);
    end
  endfunction

  function void finish(io_request request, longint unsigned now);
    request.done = 1'b1;
    open[request.txn] = null;
    freed_at[request.txn] = now;
  endfunction

  // Check finished requests in the order they were sent
  function void retire();
    while (inflight.size() != 0 && inflight[0].done) begin
      io_request request;
      request = inflight.pop_front();
      if (request.err) continue;
      if (request.write) begin
        for (int i = 0; i < 64; i++)
          if (request.names[i] >= 0)
            coherence.write_retired(AGENT_IO, {request.line, 6'(i)}, request.names[i], request.describe());
      end else if (coherence.is_atomic({request.line, 6'b0})) begin
        for (int i = 0; i < 8; i++)
          coherence.atomic_read({request.line, 3'(i), 3'b0}, request.rdata[i*64+:64], 8'hFF);
      end else begin
        for (int i = 0; i < 64; i++)
          coherence.load(AGENT_IO, {request.line, 6'(i)}, request.rdata[i*8+:8], request.seq,
                       request.describe());
      end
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
    request.seq = next_seq++;
    request.sent_at = now;
    open[txn] = request;
    inflight.push_back(request);
    if (request.write)
      for (int i = 0; i < 64; i++)
        if (request.names[i] >= 0) coherence.write_accepted({request.line, 6'(i)}, request.names[i], request.seq);
    tb_log::trace(request.describe());
    flit = '0;
    flit.msg = request.write ? IOREQ_WRITE_UNIQUE : IOREQ_READ_ONCE;
    flit.txn = request.txn;
    flit.addr = {request.line, 6'b0};
    flit.last = !request.write;
    flits.push_back(flit);
    if (request.write) begin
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
    drive_idle();
    if (!link_up && now >= link_up_at) link_up = 1'b1;
    vif.io_link_up = link_up;
    if (!(link_up && vif.home_io_link_up === 1'b1)) return;
    if (!initial_returned) begin
      initial_returned = 1'b1;
      repeat (cfg.iorsp_credits) rsp_returns.push_back(now);
    end

    // Return one IORSP credit a cycle
    foreach (rsp_returns[i]) if (rsp_returns[i] <= now) begin
      rsp_returns.delete(i);
      vif.io_rsp_credit = 1'b1;
      home_rsp_credits++;
      break;
    end

    if (random_enabled) random_step();
    issue(now);
    if (flits.size() != 0) begin
      vif.io_req_valid = 1'b1;
      vif.io_req = flits.pop_front();
      req_credits--;
      tb_log::progress();
    end
  endfunction
endclass
