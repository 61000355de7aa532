// AXI4 memory model

class read_burst;
  axi_id_t         id;
  line_addr_t      line;
  bit [511:0]      data;
  bit [7:0]        error_beats;
  bit [1:0]        error_resp;
  bit              gap_taken;
  longint unsigned ready_at;
  int unsigned     beat;
endclass

class write_burst;
  line_addr_t      line;
  bit              have_address;
  bit              have_data;
  bit [511:0]      data;
  int unsigned     beats;
  longint unsigned ready_at;
endclass

class axi_memory;
  virtual bb_sys_home_if vif;
  sys_config             cfg;
  tb_rng                 rng;

  bit [511:0]            memory[line_addr_t];
  read_burst             reads[$];
  write_burst            writes[$];
  write_burst            responses[$];
  read_burst             r_current;
  bit                    home_up;

  // Directed-test hooks: R beats that fail, and idle cycles before the first of them
  bit [7:0]              error_beats[line_addr_t];
  bit [1:0]              error_resp[line_addr_t];
  int unsigned           error_gap;

  // Statistics
  int unsigned           read_bursts;
  int unsigned           read_error_bursts;
  int unsigned           write_bursts;
  longint unsigned       r_beats;

  function new(virtual bb_sys_home_if vif, sys_config cfg, tb_rng rng);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
  endfunction

  function bit [511:0] read_line(line_addr_t line);
    return memory.exists(line) ? memory[line] : value_names::initial_line(line);
  endfunction

  // Fail the R beats of a line whose bits are set in the mask
  function void add_read_error(line_addr_t line, bit [7:0] beats, bit [1:0] resp);
    error_beats[line] = beats;
    error_resp[line] = resp;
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

  // Sample the handshakes of this cycle on the channels the home makes ready
  function void sample(longint unsigned now);
    if (vif.home_io_link_up === 1'b1) home_up = 1'b1;
    if (home_up && !(vif.r_ready === 1'b1 && vif.b_ready === 1'b1)) tb_log::fail("RREADY or BREADY is low");

    // Take R and B, which are always ready
    if (vif.r_valid && r_current != null) begin
      r_current.beat++;
      r_beats++;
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
    if (vif.b_valid) begin
      void'(responses.pop_front());
      tb_log::progress();
    end
  endfunction

  // Handshakes of this cycle on the channels whose ready the memory drives
  function void accept(longint unsigned now);
    // Take AR
    if (vif.ar_valid && vif.ar_ready) begin
      read_burst  burst;
      line_addr_t line;
      line = vif.ar.addr[PADDR_W-1:OFFSET_W];
      check_attributes(vif.ar, "AR");
      foreach (reads[i]) tb_log::check(reads[i].id != vif.ar.id, $sformatf(
                                       "AR id %0d reused while its burst for %h is open",
                                       vif.ar.id, reads[i].line));
      tb_log::check(!write_outstanding(line), $sformatf(
                    "AR for %h while a write of the line waits for its B", line));
      burst = new();
      burst.id = vif.ar.id;
      burst.line = line;
      burst.data = read_line(line);
      burst.ready_at = now + rng.range(cfg.read_latency_min, cfg.read_latency_max);
      if (error_beats.exists(line)) begin
        burst.error_beats = error_beats[line];
        burst.error_resp = error_resp[line];
        read_error_bursts++;
      end
      reads.push_back(burst);
      read_bursts++;
      tb_log::trace($sformatf("AR id %0d line %h", burst.id, line));
      tb_log::progress();
    end

    // Take AW
    if (vif.aw_valid && vif.aw_ready) begin
      write_burst burst;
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
      burst.line = vif.aw.addr[PADDR_W-1:OFFSET_W];
      burst.have_address = 1'b1;
      write_bursts++;
      tb_log::progress();
      if (burst.have_data) write_done(burst, now);
    end

    // Take W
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
    tb_log::trace($sformatf("write of %h taken", burst.line));
    memory[burst.line] = burst.data;
    burst.ready_at = now + rng.range(cfg.write_latency_min, cfg.write_latency_max);
    responses.push_back(burst);
  endfunction

  // Drive the channels for the next edge
  function void drive(longint unsigned now);
    // The ready levels driven now meet the valid levels of this cycle at the next edge
    vif.ar_ready = !rng.chance(cfg.ar_stall_percent);
    vif.aw_ready = !rng.chance(cfg.aw_stall_percent);
    vif.w_ready = !rng.chance(cfg.w_stall_percent);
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

    // Hold the burst before its first failed beat, so that the earlier beats reach the cache first
    if (r_current != null && r_current.error_beats[r_current.beat] && !r_current.gap_taken) begin
      r_current.gap_taken = 1'b1;
      r_current.ready_at = now + error_gap;
    end
    if (r_current != null && now >= r_current.ready_at &&
        !(r_current.beat != 0 && rng.chance(cfg.r_idle_percent))) begin
      bit failed;
      failed = r_current.error_beats[r_current.beat];
      vif.r_valid = 1'b1;
      vif.r.id = r_current.id;
      vif.r.data = failed ? 64'hDEAD_0000_0000_0000 | 64'(r_current.beat) : r_current.data[r_current.beat*64+:64];
      vif.r.resp = failed ? r_current.error_resp : AXI_RESP_OKAY;
      vif.r.last = r_current.beat == DWORDS - 1;
    end

    vif.b_valid = 1'b0;
    vif.b = '0;
    if (responses.size() != 0 && responses[0].ready_at <= now) begin
      vif.b_valid = 1'b1;
      vif.b.id = AXI_WRITE_ID;
      vif.b.resp = AXI_RESP_OKAY;
    end
  endfunction
endclass
