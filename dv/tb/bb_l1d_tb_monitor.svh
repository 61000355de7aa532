// Channel protocol monitor

class snoop_record;
  snoop_to_core    snoop;
  longint unsigned arrival;
  bit              tag_enabled;
  int              credits_at_arrival;
  int unsigned     beats;
  srsp_msg_e       msg;
  longint unsigned last_beat_cycle;
endclass

class channel_monitor;
  virtual bb_l1d_tb_if vif;
  tb_config            cfg;

  // Credits held by the cache for REQ, SRSP and ACK, and by the home for SNP and DAT
  int                  req_credits;
  int                  srsp_credits;
  int                  ack_credits;
  int                  snp_credits;
  int                  dat_credits;
  bit                  home_up_seen;
  bit                  attach_ack_seen;
  int unsigned         initial_dat_credits;
  int unsigned         initial_snp_credits;
  longint unsigned     home_up_cycle;

  bit                  in_writeback;
  int unsigned         writeback_beat;
  txn_id_t             writeback_txn;
  snoop_to_core        sent[$];
  snoop_record         open[$];

  // Snoop figures
  int unsigned         snoops;
  int unsigned         data_snoops;
  int unsigned         miss_snoops;
  int unsigned         miss_filtered;
  int unsigned         hit_dataless;
  int unsigned         max_miss_latency;
  int unsigned         max_data_latency;
  int unsigned         max_hit_latency;
  int unsigned         unchecked_snoops;

  function new(virtual bb_l1d_tb_if vif, tb_config cfg);
    this.vif = vif;
    this.cfg = cfg;
  endfunction

  function void reset();
    req_credits = 0;
    srsp_credits = 0;
    ack_credits = 0;
    snp_credits = 0;
    dat_credits = 0;
    home_up_seen = 1'b0;
    attach_ack_seen = 1'b0;
    initial_dat_credits = 0;
    initial_snp_credits = 0;
    in_writeback = 1'b0;
    sent.delete();
    open.delete();
  endfunction

  function void clear_figures();
    snoops = 0;
    data_snoops = 0;
    miss_snoops = 0;
    miss_filtered = 0;
    hit_dataless = 0;
    max_miss_latency = 0;
    max_data_latency = 0;
    max_hit_latency = 0;
    unchecked_snoops = 0;
  endfunction

  function bit idle();
    return open.size() == 0 && sent.size() == 0 && !in_writeback;
  endfunction

  function void snoop_sent(snoop_to_core snoop);
    sent.push_back(snoop);
  endfunction

  // Inputs seen here were driven for the previous cycle, outputs belong to this cycle
  function void sample(longint unsigned now);
    if (!vif.rst_n) begin
      check_reset_outputs();
      return;
    end

    // Count credits and inputs
    if (vif.home_link_up && !home_up_seen) begin
      home_up_seen = 1'b1;
      home_up_cycle = now - 1;
    end
    if (vif.req_credit) req_credits++;
    if (vif.srsp_credit) srsp_credits++;
    if (vif.ack_credit) ack_credits++;
    if (vif.snp_valid) snp_arrived(now - 1);
    if (vif.dat_valid && vif.dat.msg == DAT_ATTACH_ACK) attach_ack_seen = 1'b1;
    if (vif.dat_valid && vif.dat.msg == DAT_DETACH_ACK) attach_ack_seen = 1'b0;
    if (vif.core_req_ready)
      tb_log::check(attach_ack_seen, "core port ready while the cache is not attached");
    if (vif.dat_valid) begin
      dat_credits--;
      tb_log::check(dat_credits >= 0, "home sent a DAT flit without a credit");
    end
    if (vif.tag_enable_q) foreach (open[i]) open[i].tag_enabled = 1'b1;

    if (vif.snp_credit || vif.dat_credit)
      tb_log::check(home_up_seen && home_up_cycle < now, "cache returned a credit before the home link was up");
    // The DAT credit follows each flit by one cycle, the SNP credit comes with the last SRSP flit
    if (vif.dat_valid) tb_log::check(vif.dat_credit, "no DAT credit in the cycle after a DAT flit");
    if (vif.dat_credit && !vif.dat_valid) begin
      initial_dat_credits++;
      tb_log::check(initial_dat_credits <= DAT_CREDITS, "DAT credit returned without a DAT flit");
    end
    if (vif.snp_credit && !(vif.srsp_valid && vif.srsp.last)) begin
      initial_snp_credits++;
      tb_log::check(initial_snp_credits <= SNP_CREDITS, "SNP credit returned without a last SRSP flit");
    end
    if (vif.srsp_valid && vif.srsp.last)
      tb_log::check(vif.snp_credit, "last SRSP flit without the SNP credit");
    if (vif.snp_credit) begin
      snp_credits++;
      tb_log::check(snp_credits <= SNP_CREDITS, $sformatf("cache granted %0d SNP credits", snp_credits));
    end
    if (vif.dat_credit) begin
      dat_credits++;
      tb_log::check(dat_credits <= DAT_CREDITS, $sformatf("cache granted %0d DAT credits", dat_credits));
    end

    if (vif.req_valid || vif.srsp_valid || vif.ack_valid) tb_log::progress();
    if (tb_log::trace_on) trace_channels();
    // Check the outputs
    check_req(now);
    check_srsp(now);
    if (vif.ack_valid) begin
      ack_credits--;
      tb_log::check(ack_credits >= 0, "ACK flit without a credit");
    end
  endfunction

  // Inputs are printed against the cycle they were driven for
  function void trace_channels();
    if (vif.snp_valid)
      tb_log::trace($sformatf("  in  %0d SNP %s %h", tb_log::cycle - 1, vif.snp.msg.name(), vif.snp.line));
    if (vif.dat_valid)
      tb_log::trace($sformatf("  in  %0d DAT %s txn %0d beat %0d state %0d err %0b", tb_log::cycle - 1,
                    vif.dat.msg.name(), vif.dat.txn, vif.dat.beat, vif.dat.state, vif.dat.err));
    if (vif.req_valid)
      tb_log::trace($sformatf("  out REQ %s txn %0d addr %h beat %0d last %0b", vif.req.msg.name(),
                    vif.req.txn, vif.req.addr, vif.req.beat, vif.req.last));
    if (vif.srsp_valid)
      tb_log::trace($sformatf("  out SRSP %s %h beat %0d last %0b", vif.srsp.msg.name(), vif.srsp.line,
                    vif.srsp.beat, vif.srsp.last));
    if (vif.ack_valid) tb_log::trace($sformatf("  out ACK txn %0d %h", vif.ack.txn, vif.ack.line));
    if (vif.core_rsp_valid)
      tb_log::trace($sformatf("  out RSP id %0d data %h err %0b", vif.core_rsp.id, vif.core_rsp.data,
                    vif.core_rsp.err));
  endfunction

  function void check_reset_outputs();
    tb_log::check(!vif.core_req_ready && !vif.req_valid && !vif.srsp_valid && !vif.ack_valid &&
                  !vif.core_rsp_valid && !vif.snp_credit && !vif.dat_credit && !vif.l1d_link_up,
                  "cache output active during reset");
  endfunction

  function void snp_arrived(longint unsigned arrival);
    snoop_record record;
    snp_credits--;
    tb_log::check(snp_credits >= 0, "home sent a SNP flit without a credit");
    record = new();
    record.arrival = arrival;
    record.credits_at_arrival = srsp_credits;
    if (sent.size() == 0) begin
      tb_log::fail("SNP flit that the home model did not record");
      return;
    end
    record.snoop = sent.pop_front();
    tb_log::check(record.snoop.line == vif.snp.line && record.snoop.msg == vif.snp.msg,
                  "SNP flit differs from the home model's record");
    open.push_back(record);
    snoops++;
  endfunction

  function void check_req(longint unsigned now);
    req_flit_t flit;
    if (!vif.req_valid) begin
      if (in_writeback) begin
        tb_log::fail($sformatf("WriteBackDirty txn %0d paused after %0d data flits", writeback_txn,
                     writeback_beat));
        in_writeback = 1'b0;
      end
      return;
    end
    flit = vif.req;
    req_credits--;
    tb_log::check(req_credits >= 0, $sformatf("REQ %s flit without a credit", flit.msg.name()));
    if (in_writeback) begin
      tb_log::check(flit.data_flit && flit.beat == writeback_beat && flit.txn == writeback_txn &&
                    flit.last == (writeback_beat == 7), $sformatf(
                    "WriteBackDirty txn %0d data flit %0d malformed (data %0b beat %0d txn %0d last %0b)",
                    writeback_txn, writeback_beat, flit.data_flit, flit.beat, flit.txn, flit.last));
      writeback_beat++;
      if (writeback_beat == 8) in_writeback = 1'b0;
      return;
    end
    tb_log::check(!flit.data_flit, "REQ data flit without a WriteBackDirty header");
    if (flit.msg == REQ_WRITEBACK_DIRTY) begin
      tb_log::check(!flit.last, "WriteBackDirty header marked last");
      tb_log::check(req_credits >= 8, "WriteBackDirty header sent with fewer than 9 credits");
      in_writeback = 1'b1;
      writeback_beat = 0;
      writeback_txn = flit.txn;
    end else begin
      tb_log::check(flit.last, $sformatf("single-flit %s not marked last", flit.msg.name()));
    end
  endfunction

  function void check_srsp(longint unsigned now);
    srsp_flit_t  flit;
    snoop_record record;
    bit          with_data;
    if (!vif.srsp_valid) begin
      if (open.size() != 0 && open[0].beats != 0)
        tb_log::fail($sformatf("SRSP data for %h paused after %0d flits", open[0].snoop.line,
                     open[0].beats));
      return;
    end
    flit = vif.srsp;
    srsp_credits--;
    tb_log::check(srsp_credits >= 0, "SRSP flit without a credit");
    if (open.size() == 0) begin
      tb_log::fail($sformatf("SRSP %s for %h with no snoop open", flit.msg.name(), flit.line));
      return;
    end
    record = open[0];
    tb_log::check(flit.line == record.snoop.line, $sformatf("SRSP for %h answers the snoop of %h",
                  flit.line, record.snoop.line));
    if (record.beats == 0) record.msg = flit.msg;
    with_data = record.msg == SRSP_INVALID_DATA || record.msg == SRSP_OWNED_DATA;
    tb_log::check(flit.msg == record.msg, "SRSP message changed within one response");
    tb_log::check(flit.beat == (with_data ? record.beats : 0), $sformatf(
                  "SRSP flit %0d carries beat %0d", record.beats, flit.beat));
    tb_log::check(flit.last == (with_data ? record.beats == 7 : 1'b1), $sformatf(
                  "SRSP flit %0d of %s has last=%0b", record.beats, record.msg.name(), flit.last));
    record.beats++;
    if (!flit.last) return;
    void'(open.pop_front());
    snoop_done(record, now, with_data);
  endfunction

  // Latency runs from the SNP flit's cycle to the last SRSP flit's cycle. The bounds hold only
  // while the cache holds at least 8 SRSP credits, so snoops that arrive with fewer are not checked.
  // A snoop of a line that the home records for the cache, or that may still sit in a victim
  // entry, can hit E, S or a clean victim entry and gets the longer dataless bound.
  function void snoop_done(snoop_record record, longint unsigned now, bit with_data);
    int unsigned latency;
    int unsigned limit;
    latency = int'(now - record.arrival);
    if (with_data) limit = 14;
    else if (record.snoop.holder || record.snoop.victim_window) limit = 6;
    else limit = 4;
    if (with_data) data_snoops++;
    else if (!record.snoop.holder && !record.snoop.victim_window) begin
      miss_snoops++;
      if (!record.tag_enabled) miss_filtered++;
    end else hit_dataless++;
    if (record.credits_at_arrival < int'(SRSP_MIN_CREDITS)) begin
      unchecked_snoops++;
      return;
    end
    if (with_data && latency > max_data_latency) max_data_latency = latency;
    if (!with_data && limit == 4 && latency > max_miss_latency) max_miss_latency = latency;
    if (!with_data && limit == 6 && latency > max_hit_latency) max_hit_latency = latency;
    tb_log::check(latency <= limit, $sformatf("%s of %h answered %s after %0d cycles, limit %0d",
                  record.snoop.msg.name(), record.snoop.line, record.msg.name(), latency, limit));
  endfunction

  function void report();
    tb_log::info($sformatf("snoops %0d: %0d with data (max %0d cycles), %0d misses (max %0d cycles), %0d dataless hits (max %0d cycles), %0d arrived with fewer than 8 SRSP credits",
                 snoops, data_snoops, max_data_latency, miss_snoops, max_miss_latency, hit_dataless,
                 max_hit_latency, unchecked_snoops));
  endfunction
endclass

function void home_node::monitor_snoop_sent(snoop_to_core snoop);
  monitor.snoop_sent(snoop);
endfunction
