// DetachAck and late read error tests

  // Cache 1 holds the line clean and evicts it, behind none or three evictions of its own, while
  // cache 3's ReadUnique of the line arrives. Cache 1 then detaches. The arrival of the request
  // and the gap from the last EvictAck to the Detach are swept cycle by cycle, so that in some
  // rounds the lookup still finds cache 1 and its SnpInvalid leaves as the Detach takes effect.
  task detach_ack_snoop_race();
    int unsigned rounds;
    int unsigned snooped;
    int unsigned crossed;
    rounds = 0;
    snooped = 0;
    crossed = 0;
    for (int ahead = 0; ahead <= 3; ahead += 3)
      for (int gap = 0; gap <= 4; gap++)
        for (int offset = -6; offset <= 8; offset++) begin
          line_addr_t      line;
          line_addr_t      others[$];
          cache_op         victim;
          cache_op         taker;
          cache_op         power;
          snoop_record     record;
          longint unsigned start;
          string           what;
          what = $sformatf("%0d evictions ahead, Detach %0d cycles after the EvictAck, ReadUnique at %0d",
                           ahead, gap, offset);

          // Give cache 1 the line and the lines it evicts first
          line = fresh_line();
          load(1, line, ST_E);
          repeat (ahead) begin
            others.push_back(fresh_line());
            load(1, others[$], ST_E);
          end
          env.wait_quiet();

          // Time the evictions, the ReadUnique and the Detach
          start = env.now + 10;
          foreach (others[i]) begin
            victim = op(1, OP_EVICT, others[i]);
            victim.start_at = start;
          end
          victim = op(1, OP_EVICT, line);
          victim.start_at = start;
          taker = op(3, OP_STORE, line, 2);
          taker.start_at = longint'(start) + ahead + offset;
          env.caches[1].detach_gap = gap;
          power = op(1, OP_DETACH, '0);
          env.wait_op(taker);
          env.wait_op(power);
          rounds++;

          // Check the snoop that crossed, the DetachAck and the ReadUnique
          record = snoop_since(1, line, start);
          if (record != null) begin
            snooped++;
            if (record.arrival > env.caches[1].detach_sent_at) crossed++;
            tb_log::check(record.msg == SNP_INVALID && record.answer == SRSP_INVALID, $sformatf(
                          "%s: cache 1 saw %s answered %s, expected SnpInvalid answered Invalid", what,
                          record.msg.name(), record.answer.name()));
            tb_log::check(record.last_flit != 0 && env.caches[1].detach_ack_at > record.last_flit, $sformatf(
                          "%s: snoop in cycle %0d answered in cycle %0d, Detach in cycle %0d, DetachAck in cycle %0d",
                          what, record.arrival, record.last_flit, env.caches[1].detach_sent_at,
                          env.caches[1].detach_ack_at));
          end
          tb_log::check(env.caches[1].detached, $sformatf("%s: cache 1 got no DetachAck", what));
          tb_log::check(taker.msg == REQ_READ_UNIQUE && !taker.err && taker.granted == ST_E, $sformatf(
                        "%s: %s of cache 3 err %0d, granted %s", what, taker.msg.name(), taker.err,
                        state_name(taker.granted)));

          // Attach cache 1 again and write the line back
          env.caches[1].detach_gap = 0;
          power = op(1, OP_ATTACH, '0);
          env.wait_op(power);
          evict(3, line);
          if (rounds % 30 == 0)
            tb_log::info($sformatf("%0d rounds, %0d snoops to cache 1, %0d after its Detach", rounds, snooped,
                         crossed));
        end
    tb_log::info($sformatf("%0d rounds, %0d snoops to cache 1, %0d after its Detach", rounds, snooped, crossed));
    tb_log::check(crossed != 0, "the sweep sent no snoop to cache 1 after its Detach");
    check_error_register("detach_ack_snoop_race");
    env.drain_and_check();
  endtask

  // Check the Fill of a burst whose first failed R beat arrived in cycle N. A flit that leaves by
  // cycle N carries the data of memory without err, and one that leaves from cycle N+2 on has err
  // and zero data. The flit that leaves in cycle N+1 is launched by the edge that takes the failed
  // beat, so it may go either way, but only with err or with the data of memory. Returns the
  // number of flits without err.
  function int unsigned check_late_error_fill(int cache, int from, line_addr_t line, string what);
    txn_id_t         txn;
    longint unsigned failed_at;
    bit [511:0]      image;
    bit [7:0]        beats;
    int unsigned     count;
    int unsigned     good;
    if (!env.memory.first_error_at.exists(line)) begin
      tb_log::fail($sformatf("%s: no R beat of %h failed", what, line));
      return 0;
    end
    failed_at = env.memory.first_error_at[line];
    txn = env.caches[cache].requests[$].txn;
    image = env.memory.read_line(line);
    beats = '0;
    count = 0;
    good = 0;
    for (int i = from; i < env.caches[cache].dat_log.size(); i++) begin
      dat_flit_t       flit;
      longint unsigned cycle;
      flit = env.caches[cache].dat_log[i];
      cycle = env.caches[cache].dat_cycles[i];
      if (flit.msg != DAT_FILL || flit.txn != txn) continue;
      count++;
      beats[flit.beat] = 1'b1;
      if (!flit.err) good++;
      if (cycle <= failed_at)
        tb_log::check(!flit.err, $sformatf("%s: beat %0d in cycle %0d, before the failed R beat in cycle %0d, has err",
                      what, flit.beat, cycle, failed_at));
      if (cycle >= failed_at + 2)
        tb_log::check(flit.err, $sformatf("%s: beat %0d in cycle %0d, after the failed R beat in cycle %0d, without err",
                      what, flit.beat, cycle, failed_at));
      if (flit.err)
        tb_log::check(flit.data == 0, $sformatf("%s: beat %0d with err and data %h", what, flit.beat, flit.data));
      else
        tb_log::check(flit.data == image[flit.beat*64+:64], $sformatf(
                      "%s: beat %0d in cycle %0d without err carries %h, memory holds %h", what, flit.beat,
                      cycle, flit.data, image[flit.beat*64+:64]));
    end
    tb_log::check(count == DWORDS && beats == 8'hFF && good < DWORDS, $sformatf(
                  "%s: %0d Fill flits, beats %b, %0d without err", what, count, beats, good));
    return good;
  endfunction

  // A line held by no cache is read for a ReadShared or a ReadUnique. Memory answers beats 0 to
  // k-1 OKAY and beat k with SLVERR or DECERR, with the beats after it good or failed too, and
  // in half the rounds it idles before beat k so that the flits of the good beats leave first.
  // The requester holds its ACK, and another cache's ReadUnique of the line must wait for it,
  // send no snoop to the requester and be answered from memory.
  task read_error_late_streamed();
    int unsigned good_flits;
    good_flits = 0;
    for (int k = 1; k < DWORDS; k++)
      for (int gap = 0; gap <= 6; gap += 6) begin
        line_addr_t      line;
        cache_op         result;
        cache_op         taker;
        longint unsigned start;
        int unsigned     reads;
        int              from;
        int              requester;
        int              other;
        bit [1:0]        resp;
        bit [7:0]        failed;
        string           what;
        requester = (k + gap) % CACHES;
        other = (requester + 1 + k % 2) % CACHES;
        resp = k % 2 != 0 ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
        failed = (k + gap / 6) % 2 != 0 ? 8'hFF << k : 8'h01 << k;
        what = $sformatf("%s on beats %b, %0d idle cycles before beat %0d, cache %0d", resp == AXI_RESP_SLVERR ?
                         "SLVERR" : "DECERR", failed, gap, k, requester);
        tb_log::info(what);

        // Read the line with the burst failing from beat k, the ACK held
        line = fresh_line();
        env.memory.add_read_error_beats(line, failed, resp, gap);
        env.caches[requester].hold_acks = 1'b1;
        from = env.caches[requester].dat_log.size();
        do_op(requester, gap == 0 ? OP_LOAD : OP_STORE, line, result);
        tb_log::check(result.err && env.caches[requester].line_state(line) == ST_I, $sformatf(
                      "%s: err %0d, requester holds %s", what, result.err,
                      state_name(env.caches[requester].line_state(line))));
        good_flits += check_late_error_fill(requester, from, line, what);
        env.memory.read_errors.delete();

        // Check that the next request waits for the ACK, finds no copy and reads memory
        reads = reads_of(line);
        start = env.now;
        taker = op(other, OP_STORE, line, 1);
        env.wait_cycles(40);
        tb_log::check(!taker.done, $sformatf("%s: ReadUnique of cache %0d answered before the ACK of the error Fill",
                      what, other));
        env.caches[requester].hold_acks = 1'b0;
        env.wait_op(taker);
        tb_log::check(taker.msg == REQ_READ_UNIQUE && !taker.err && taker.granted == ST_E &&
                      all_snoops(line, start) == 0 && reads_of(line) == reads + 1, $sformatf(
                      "%s: next ReadUnique err %0d, granted %s, %0d snoops (%0d to the requester), %0d memory reads",
                      what, taker.err, state_name(taker.granted), all_snoops(line, start),
                      snoops_of(requester, line, start), reads_of(line) - reads));
        expect_mem_read_error(what);
      end
    tb_log::info($sformatf("%0d Fill flits left without err ahead of a failed beat", good_flits));
    tb_log::check(good_flits != 0, "no Fill flit left ahead of its failed beat");
    check_error_register("read_error_late_streamed");
    env.drain_and_check();
  endtask
