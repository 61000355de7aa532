// AXI4 memory model and AXI rule checks

class read_burst;
  axi_id_t         id;
  line_addr_t      line;
  bit [511:0]      data;
  bit [1:0]        resp;
  bit [7:0]        error_beats;
  int unsigned     error_gap;
  bit              gap_taken;
  bit              error_sent;
  longint unsigned ready_at;
  longint unsigned accepted;
  int unsigned     beat;
endclass

class write_burst;
  line_addr_t      line;
  bit              have_address;
  bit              have_data;
  bit [511:0]      data;
  int unsigned     beats;
  bit [1:0]        resp;
  longint unsigned ready_at;
endclass

class error_range;
  line_addr_t first;
  line_addr_t last;
  bit [1:0]   resp;
  bit [7:0]   beats = 8'hFF;
  int unsigned gap;
endclass

class axi_memory;
  virtual bb_home_tb_if vif;
  home_tb_config        cfg;
  tb_rng                rng;
  ref_model             model;

  bit [511:0]           memory[line_addr_t];
  read_burst            reads[$];
  write_burst           writes[$];
  write_burst           responses[$];
  read_burst            r_current;
  error_range           read_errors[$];
  error_range           write_errors[$];

  // Statistics and per-line counts for directed checks
  int unsigned          ar_count[line_addr_t];
  int unsigned          aw_count[line_addr_t];
  longint unsigned      ar_cycles[$];
  line_addr_t           ar_lines[$];
  longint unsigned      r_beat_cycles[$];
  axi_id_t              r_beat_ids[$];
  dword_t               r_beat_index[$];
  int unsigned          read_bursts;
  int unsigned          write_bursts;
  int unsigned          read_error_bursts;
  int unsigned          write_error_bursts;
  longint unsigned      write_cycles[$];
  line_addr_t           write_lines[$];
  longint unsigned      ar_valid_since;
  longint unsigned      first_error_at[line_addr_t];

  // Directed-test hooks
  bit                   w_hold;

  bit                   home_up;

  function new(virtual bb_home_tb_if vif, home_tb_config cfg, tb_rng rng, ref_model model);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
    this.model = model;
  endfunction

  function bit [511:0] read_line(line_addr_t line);
    return memory.exists(line) ? memory[line] : line_values::initial_line(line);
  endfunction

  function void add_read_error(line_addr_t first, line_addr_t last, bit [1:0] resp);
    error_range range;
    range = new();
    range.first = first;
    range.last = last;
    range.resp = resp;
    read_errors.push_back(range);
  endfunction

  // Fail only the R beats whose bits are set in the mask, and idle for gap cycles before the first
  function void add_read_error_beats(line_addr_t line, bit [7:0] beats, bit [1:0] resp, int unsigned gap = 0);
    add_read_error(line, line, resp);
    read_errors[$].beats = beats;
    read_errors[$].gap = gap;
  endfunction

  function void add_write_error(line_addr_t first, line_addr_t last, bit [1:0] resp);
    error_range range;
    range = new();
    range.first = first;
    range.last = last;
    range.resp = resp;
    write_errors.push_back(range);
  endfunction

  function bit [1:0] response(error_range ranges[$], line_addr_t line);
    foreach (ranges[i]) if (line >= ranges[i].first && line <= ranges[i].last) return ranges[i].resp;
    return AXI_RESP_OKAY;
  endfunction

  function bit [7:0] error_beats(error_range ranges[$], line_addr_t line);
    foreach (ranges[i]) if (line >= ranges[i].first && line <= ranges[i].last) return ranges[i].beats;
    return 8'h00;
  endfunction

  function int unsigned error_gap(error_range ranges[$], line_addr_t line);
    foreach (ranges[i]) if (line >= ranges[i].first && line <= ranges[i].last) return ranges[i].gap;
    return 0;
  endfunction

  // Value driven on a failed R beat
  static function bit [63:0] error_data(int unsigned beat);
    return 64'hDEAD_0000_0000_0000 | 64'(beat);
  endfunction

  // Drop every burst in flight when the home is reset. Writes whose address and data were
  // both taken before the reset are already in the memory image.
  function void clear_for_reset();
    reads.delete();
    writes.delete();
    responses.delete();
    r_current = null;
    ar_valid_since = 0;
    w_hold = 1'b0;
    home_up = 1'b0;
    drive_idle();
  endfunction

  function bit idle();
    return reads.size() == 0 && writes.size() == 0 && responses.size() == 0 && r_current == null;
  endfunction

  function bit write_outstanding(line_addr_t line);
    foreach (writes[i]) if (writes[i].have_address && writes[i].line == line) return 1'b1;
    foreach (responses[i]) if (responses[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  function void drive_idle();
    vif.ar_ready = 1'b0;
    vif.aw_ready = 1'b0;
    vif.w_ready = 1'b0;
    vif.r_valid = 1'b0;
    vif.r = '0;
    vif.b_valid = 1'b0;
    vif.b = '0;
  endfunction

  function void check_attributes(axi_ax_t ax, string channel);
    tb_log::check(ax.len == AXI_LEN_LINE && ax.size == AXI_SIZE_DWORD && ax.burst == AXI_BURST_INCR &&
                  ax.lock == 1'b0 && ax.cache == AXI_CACHE_NORMAL && ax.prot == 3'b000 &&
                  ax.addr[5:0] == 0, $sformatf(
                  "%s for %h: len %0d size %0d burst %0d lock %0d cache %b prot %0d", channel,
                  ax.addr, ax.len, ax.size, ax.burst, ax.lock, ax.cache, ax.prot));
  endfunction

  // Sample the handshakes of this cycle
  function void sample(longint unsigned now);
    // Check the ready levels once the home's own reset is over
    if (vif.home_io_link_up === 1'b1 || vif.home_link_up != 0) home_up = 1'b1;
    if (home_up && !(vif.r_ready === 1'b1 && vif.b_ready === 1'b1)) tb_log::fail("RREADY or BREADY is low");

    // R, accepted because RREADY is always high
    if (vif.r_valid && r_current != null) begin
      r_current.beat++;
      if (r_current.beat == DWORDS) begin
        foreach (reads[i]) if (reads[i] == r_current) begin
          reads.delete(i);
          break;
        end
        r_current = null;
      end else if (rng.chance(cfg.r_switch_percent)) begin
        r_current = null;
      end
      tb_log::progress();
    end

    // B, accepted because BREADY is always high
    if (vif.b_valid) begin
      void'(responses.pop_front());
      tb_log::progress();
    end
  endfunction

  // Handshakes of this cycle on the channels whose ready the memory drives
  function void accept(longint unsigned now);
    // AR, timed from the first cycle in which it is valid
    if (vif.ar_valid && ar_valid_since == 0) ar_valid_since = now;
    if (vif.ar_valid && vif.ar_ready) begin
      read_burst  burst;
      line_addr_t line;
      line = vif.ar.addr[PADDR_W-1:OFFSET_W];
      check_attributes(vif.ar, "AR");
      tb_log::check(vif.ar.id < SLOTS, $sformatf("AR for %h with id %0d", vif.ar.addr, vif.ar.id));
      foreach (reads[i]) tb_log::check(reads[i].id != vif.ar.id, $sformatf(
                                       "AR id %0d reused while its burst for %h is open",
                                       vif.ar.id, reads[i].line));
      tb_log::check(!write_outstanding(line), $sformatf(
                    "AR for %h while a write of the line waits for its B", line));
      burst = new();
      burst.id = vif.ar.id;
      burst.line = line;
      burst.data = read_line(line);
      burst.resp = response(read_errors, line);
      burst.error_beats = burst.resp == AXI_RESP_OKAY ? 8'h00 : error_beats(read_errors, line);
      burst.error_gap = error_gap(read_errors, line);
      burst.accepted = now;
      burst.ready_at = now + rng.range(cfg.read_latency_min, cfg.read_latency_max);
      reads.push_back(burst);
      if (!ar_count.exists(line)) ar_count[line] = 0;
      ar_count[line]++;
      ar_cycles.push_back(ar_valid_since);
      ar_lines.push_back(line);
      ar_valid_since = 0;
      read_bursts++;
      if (burst.resp != AXI_RESP_OKAY) read_error_bursts++;
      tb_log::trace($sformatf("AR id %0d line %h", burst.id, line));
      tb_log::progress();
    end

    // AW
    if (vif.aw_valid && vif.aw_ready) begin
      write_burst burst;
      line_addr_t line;
      line = vif.aw.addr[PADDR_W-1:OFFSET_W];
      check_attributes(vif.aw, "AW");
      tb_log::check(vif.aw.id == AXI_WRITE_ID, $sformatf("AW for %h with id %0d", vif.aw.addr, vif.aw.id));
      burst = null;
      foreach (writes[i]) if (!writes[i].have_address) begin
        burst = writes[i];
        break;
      end
      if (burst == null) begin
        burst = new();
        writes.push_back(burst);
      end
      burst.line = line;
      burst.have_address = 1'b1;
      if (!aw_count.exists(line)) aw_count[line] = 0;
      aw_count[line]++;
      write_bursts++;
      tb_log::trace($sformatf("AW line %h", line));
      tb_log::progress();
      if (burst.have_data) write_done(burst, now);
    end

    // W
    if (vif.w_valid && vif.w_ready) begin
      write_burst burst;
      burst = null;
      foreach (writes[i]) if (!writes[i].have_data) begin
        burst = writes[i];
        break;
      end
      if (burst == null) begin
        burst = new();
        writes.push_back(burst);
      end
      tb_log::check(vif.w.strb == 8'hFF, $sformatf("W beat with strobes %h", vif.w.strb));
      tb_log::check(vif.w.last == (burst.beats == DWORDS - 1), $sformatf(
                    "W beat %0d with last %0d", burst.beats, vif.w.last));
      burst.data[burst.beats*64+:64] = vif.w.data;
      burst.beats++;
      tb_log::progress();
      if (burst.beats == DWORDS) begin
        burst.have_data = 1'b1;
        if (burst.have_address) write_done(burst, now);
      end
    end

  endfunction

  // Commit a write whose address and data are both in
  function void write_done(write_burst burst, longint unsigned now);
    foreach (writes[i]) if (writes[i] == burst) begin
      writes.delete(i);
      break;
    end
    burst.resp = response(write_errors, burst.line);
    write_cycles.push_back(now);
    write_lines.push_back(burst.line);
    tb_log::trace($sformatf("write of %h taken", burst.line));
    if (burst.resp == AXI_RESP_OKAY) begin
      model.memory_write(burst.line, burst.data);
      memory[burst.line] = burst.data;
    end else begin
      write_error_bursts++;
      model.get(burst.line).lost = 1'b1;
    end
    burst.ready_at = now + rng.range(cfg.write_latency_min, cfg.write_latency_max);
    responses.push_back(burst);
  endfunction

  // Drive the channels for the next edge
  function void drive(longint unsigned now);
    // The ready levels driven now meet the valid levels of this cycle at the next edge
    vif.ar_ready = !rng.chance(cfg.ar_stall_percent);
    vif.aw_ready = !rng.chance(cfg.aw_stall_percent);
    vif.w_ready = !rng.chance(cfg.w_stall_percent) && !w_hold;
    accept(now);

    // Pick a burst whose data is ready, oldest first within one ID
    vif.r_valid = 1'b0;
    vif.r = '0;
    if (r_current == null && !rng.chance(cfg.r_idle_percent)) begin
      read_burst ready[$];
      foreach (reads[i]) begin
        bit older;
        older = 1'b0;
        for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older = 1'b1;
        if (!older && reads[i].ready_at <= now) ready.push_back(reads[i]);
      end
      if (ready.size() != 0) r_current = ready[rng.below(ready.size())];
    end

    // Hold the burst before its first failed beat, so that the flits of earlier beats leave first
    if (r_current != null && r_current.error_beats[r_current.beat] && !r_current.gap_taken &&
        r_current.error_gap != 0) begin
      r_current.gap_taken = 1'b1;
      r_current.ready_at = now + r_current.error_gap;
    end
    if (r_current != null && now >= r_current.ready_at &&
        !(r_current.beat != 0 && rng.chance(cfg.r_idle_percent))) begin
      if (r_current.error_beats[r_current.beat] && !r_current.error_sent) begin
        r_current.error_sent = 1'b1;
        first_error_at[r_current.line] = now;
      end
      r_beat_cycles.push_back(now);
      r_beat_ids.push_back(r_current.id);
      r_beat_index.push_back(dword_t'(r_current.beat));
      vif.r_valid = 1'b1;
      vif.r.id = r_current.id;
      vif.r.data = r_current.error_beats[r_current.beat] ? error_data(r_current.beat) :
                   r_current.data[r_current.beat*64+:64];
      vif.r.resp = r_current.error_beats[r_current.beat] ? r_current.resp : AXI_RESP_OKAY;
      vif.r.last = r_current.beat == DWORDS - 1;
    end

    vif.b_valid = 1'b0;
    vif.b = '0;
    if (responses.size() != 0 && responses[0].ready_at <= now) begin
      vif.b_valid = 1'b1;
      vif.b.id = AXI_WRITE_ID;
      vif.b.resp = responses[0].resp;
    end
  endfunction
endclass
