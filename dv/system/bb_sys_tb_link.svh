// Fabric link monitor

// One Fill as seen on the DAT channel
class fill_record;
  longint unsigned first_flit;
  longint unsigned last_flit;
  int unsigned     flits;
endclass

// Credits on each channel of one L1D link, the home's snoop rules, and the fill figures
class link_monitor;
  int                    index;
  virtual bb_sys_core_if vif;

  // Credits that each sender holds, by channel
  typedef enum int {CH_REQ, CH_SRSP, CH_ACK, CH_SNP, CH_DAT} channel_e;
  int                    credits[5];
  int                    limits[5];
  string                 channels[5];
  bit                    up;

  // Link state seen on the wires
  bit                    attached;
  bit                    detached;
  line_addr_t            txn_line[16];
  bit                    open_grants[line_addr_t];
  bit                    owned[line_addr_t];
  line_addr_t            writeback_line;
  int unsigned           snoops;
  int unsigned           answers[4];
  int unsigned           fills;
  int unsigned           upgrades;
  int unsigned           evictions;
  int unsigned           atomics;
  int unsigned           line_reads[line_addr_t];

  // Fill figures
  bit                    record_fills;
  fill_record            fill_list[$];
  fill_record            fill_by_txn[16];
  longint unsigned       fill_flit_cycles[$];

  function new(int index, virtual bb_sys_core_if vif);
    this.index = index;
    this.vif = vif;
    limits = '{REQ_CREDITS, SRSP_CREDITS, ACK_CREDITS, SNP_CREDITS_MAX, DAT_CREDITS_MAX};
    channels = '{"REQ", "SRSP", "ACK", "SNP", "DAT"};
  endfunction

  function void clear();
    foreach (credits[i]) credits[i] = 0;
    foreach (fill_by_txn[i]) fill_by_txn[i] = null;
    open_grants.delete();
    owned.delete();
    attached = 1'b0;
    detached = 1'b0;
  endfunction

  function bit idle();
    return open_grants.size() == 0;
  endfunction

  function string name();
    return $sformatf("link %0d", index);
  endfunction

  // A flit uses a credit held before this cycle, and a credit returned now counts from the next
  function void count(channel_e channel, bit flit, bit credit);
    if (flit) begin
      credits[channel]--;
      tb_log::check(credits[channel] >= 0, $sformatf("%s: %s flit without a credit", name(),
                    channels[channel]));
    end
    if (credit) begin
      credits[channel]++;
      tb_log::check(credits[channel] <= limits[channel], $sformatf(
                    "%s: %0d %s credits held, at most %0d granted", name(), credits[channel],
                    channels[channel], limits[channel]));
    end
  endfunction

  function void sample(longint unsigned now);
    // Nothing crosses the link while either end is down. A reset in mid-cycle leaves the home's
    // outputs of that cycle as they were, so the check starts one cycle later.
    if (!(vif.rst_n && vif.l1d_link_up === 1'b1 && vif.home_link_up === 1'b1)) begin
      if (up) begin
        clear();
        up = 1'b0;
        return;
      end
      tb_log::check(!(vif.snp_valid || vif.dat_valid || vif.req_credit || vif.srsp_credit || vif.ack_credit),
                    $sformatf("%s: the home drives a flit or a credit while a link-up is low", name()));
      tb_log::check(!(vif.req_valid || vif.srsp_valid || vif.ack_valid || vif.snp_credit || vif.dat_credit),
                    $sformatf("%s: the cache drives a flit or a credit while a link-up is low", name()));
      return;
    end
    up = 1'b1;

    count(CH_REQ, vif.req_valid, vif.req_credit);
    count(CH_SRSP, vif.srsp_valid, vif.srsp_credit);
    count(CH_ACK, vif.ack_valid, vif.ack_credit);
    count(CH_SNP, vif.snp_valid, vif.snp_credit);
    count(CH_DAT, vif.dat_valid, vif.dat_credit);

    if (tb_log::trace_on) trace_flits();

    // A reset drops a WriteBackDirty cut short, so the line leaves only with its last flit
    if (vif.req_valid && vif.req.data_flit && vif.req.last) owned.delete(writeback_line);

    // Requests name the line of each transaction
    if (vif.req_valid && !vif.req.data_flit) begin
      tb_log::check(vif.req.txn <= 12, $sformatf("%s: REQ %s with txn %0d", name(), vif.req.msg.name(),
                    vif.req.txn));
      case (vif.req.msg)
        REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE: begin
          txn_line[vif.req.txn] = vif.req.addr[39:6];
          if (!line_reads.exists(vif.req.addr[39:6])) line_reads[vif.req.addr[39:6]] = 0;
          line_reads[vif.req.addr[39:6]]++;
        end
        REQ_WRITEBACK_DIRTY: begin
          evictions++;
          writeback_line = vif.req.addr[39:6];
        end
        REQ_EVICT_CLEAN: begin
          evictions++;
          owned.delete(vif.req.addr[39:6]);
        end
        REQ_ATOMIC_UNCACHED: atomics++;
        default: ;
      endcase
    end

    // The home sends no snoop for a line between its grant and the ACK, nor to a detached cache
    if (vif.dat_valid) dat_seen(now);
    if (vif.ack_valid) begin
      tb_log::check(open_grants.exists(vif.ack.line), $sformatf("%s: ACK for %h without a grant",
                    name(), vif.ack.line));
      open_grants.delete(vif.ack.line);
    end
    if (vif.srsp_valid && vif.srsp.last) answers[vif.srsp.msg]++;
    if (vif.srsp_valid && vif.srsp.last && vif.srsp.msg != SRSP_OWNED_DATA) owned.delete(vif.srsp.line);
    if (vif.snp_valid) begin
      snoops++;
      tb_log::check(!open_grants.exists(vif.snp.line), $sformatf(
                    "%s: %s for %h between its grant and the ACK", name(), vif.snp.msg.name(), vif.snp.line));
      tb_log::check(!detached, $sformatf("%s: %s for %h to a detached cache", name(), vif.snp.msg.name(),
                    vif.snp.line));
    end
  endfunction

  function void trace_flits();
    if (vif.req_valid && !vif.req.data_flit)
      tb_log::trace($sformatf("%s REQ %s txn %0d %h", name(), vif.req.msg.name(), vif.req.txn, vif.req.addr));
    if (vif.snp_valid) tb_log::trace($sformatf("%s SNP %s %h", name(), vif.snp.msg.name(), vif.snp.line));
    if (vif.srsp_valid && vif.srsp.last)
      tb_log::trace($sformatf("%s SRSP %s %h", name(), vif.srsp.msg.name(), vif.srsp.line));
    if (vif.dat_valid)
      tb_log::trace($sformatf("%s DAT %s txn %0d beat %0d state %0d", name(), vif.dat.msg.name(), vif.dat.txn,
                    vif.dat.beat, vif.dat.state));
    if (vif.ack_valid) tb_log::trace($sformatf("%s ACK txn %0d %h", name(), vif.ack.txn, vif.ack.line));
  endfunction

  function void dat_seen(longint unsigned now);
    dat_flit_t flit;
    flit = vif.dat;
    case (flit.msg)
      DAT_FILL: begin
        fill_record record;
        if (fill_by_txn[flit.txn] == null) begin
          fills++;
          open_grants[txn_line[flit.txn]] = 1'b1;
          if (flit.state == ST_E || flit.state == ST_M) owned[txn_line[flit.txn]] = 1'b1;
          record = new();
          record.first_flit = now;
          fill_by_txn[flit.txn] = record;
          if (record_fills) fill_list.push_back(record);
        end
        record = fill_by_txn[flit.txn];
        record.last_flit = now;
        record.flits++;
        if (record.flits == DWORDS) fill_by_txn[flit.txn] = null;
        if (record_fills) fill_flit_cycles.push_back(now);
      end
      DAT_UPGRADE_GRANT: begin
        upgrades++;
        open_grants[txn_line[flit.txn]] = 1'b1;
        owned[txn_line[flit.txn]] = 1'b1;
      end
      DAT_ATTACH_ACK: begin
        attached = 1'b1;
        detached = 1'b0;
      end
      DAT_DETACH_ACK: begin
        attached = 1'b0;
        detached = 1'b1;
      end
      default: ;
    endcase
  endfunction

  // Lines this cache owns, all of them or only those whose grant it has acknowledged
  function int unsigned owned_lines(bit acknowledged);
    int unsigned count;
    count = 0;
    foreach (owned[line]) if (!acknowledged || !open_grants.exists(line)) count++;
    return count;
  endfunction

  // Every credit is back once the link is quiet
  function void check_at_rest();
    tb_log::check(credits[CH_REQ] == limits[CH_REQ] && credits[CH_SRSP] == limits[CH_SRSP] &&
                  credits[CH_ACK] == limits[CH_ACK] && credits[CH_SNP] == limits[CH_SNP] &&
                  credits[CH_DAT] == limits[CH_DAT], $sformatf(
                  "%s: credits at rest REQ %0d SRSP %0d ACK %0d SNP %0d DAT %0d", name(), credits[CH_REQ],
                  credits[CH_SRSP], credits[CH_ACK], credits[CH_SNP], credits[CH_DAT]));
    tb_log::check(open_grants.size() == 0, $sformatf("%s: %0d grants without an ACK at rest", name(),
                  open_grants.size()));
  endfunction
endclass
