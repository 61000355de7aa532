// Snoop controller unit testbench

// Integers index small model arrays here, so their upper bits are never read
/* verilator lint_off UNUSEDSIGNAL */

module bb_snoop_ctrl_tb
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
#(
    parameter bit SNOOP_FILTER_EN = 1'b1,
    parameter int unsigned RANDOM_SNOOPS = 3000
);

  import "DPI-C" function void exit(input int status);

  localparam real HALF_PERIOD_NS = 6.25;
  localparam int unsigned DATA_BOUND = 14;
  localparam int unsigned DATA_NOMINAL = 12;
  localparam int unsigned MISS_NOMINAL = SNOOP_FILTER_EN ? 2 : 3;
  localparam int unsigned SRSP_CREDIT_LIMIT = 16;

  typedef enum int {
    KIND_MISS,
    KIND_STALE,
    KIND_HIT,
    KIND_VB_READY,
    KIND_VB_BUSY,
    KIND_DETACHED
  } kind_e;

  // DUT connections
  logic                     clk;
  logic                     rst_n;
  logic                     fab_snp_valid;
  snp_flit_t                fab_snp;
  logic                     snp_fab_credit;
  logic                     snp_fab_srsp_valid;
  srsp_flit_t               snp_fab_srsp;
  logic                     fab_snp_srsp_ready;
  logic                     fab_snp_srsp_credits_ok;
  logic                     snp_lsu_op_valid;
  snoop_op_t                snp_lsu_op;
  logic                     lsu_snp_op_ready;
  logic                     lsu_snp_result_valid_s1;
  snoop_result_t            lsu_snp_result_s1;
  logic                     lsu_snp_dtag_wr_valid;
  dtag_wr_t                 lsu_snp_dtag_wr;
  set_t                     snp_arr_state_set;
  moesi_e        [WAYS-1:0] arr_snp_state;
  logic                     arr_snp_beat_valid;
  burst_beat_t              arr_snp_beat;
  line_addr_t               snp_vb_lookup_line;
  vb_lookup_t               vb_snp_lookup;
  logic                     snp_vb_lock_valid;
  vb_id_t                   snp_vb_lock_id;
  dword_t                   snp_vb_rd_beat;
  data_t                    vb_snp_rd_data;
  logic                     pwr_snp_detached;
  logic                     snp_pwr_idle;
  events_t                  snp_pwr_events;
  errors_t                  snp_pwr_errors;

  bb_snoop_ctrl #(
      .SNOOP_FILTER_EN(SNOOP_FILTER_EN)
  ) u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .fab_snp_valid_i          (fab_snp_valid),
      .fab_snp_i                (fab_snp),
      .snp_fab_credit_o         (snp_fab_credit),
      .snp_fab_srsp_valid_o     (snp_fab_srsp_valid),
      .snp_fab_srsp_o           (snp_fab_srsp),
      .fab_snp_srsp_ready_i     (fab_snp_srsp_ready),
      .fab_snp_srsp_credits_ok_i(fab_snp_srsp_credits_ok),
      .snp_lsu_op_valid_o       (snp_lsu_op_valid),
      .snp_lsu_op_o             (snp_lsu_op),
      .lsu_snp_op_ready_i       (lsu_snp_op_ready),
      .lsu_snp_result_valid_s1_i(lsu_snp_result_valid_s1),
      .lsu_snp_result_s1_i      (lsu_snp_result_s1),
      .lsu_snp_dtag_wr_valid_i  (lsu_snp_dtag_wr_valid),
      .lsu_snp_dtag_wr_i        (lsu_snp_dtag_wr),
      .snp_arr_state_set_o      (snp_arr_state_set),
      .arr_snp_state_i          (arr_snp_state),
      .arr_snp_beat_valid_i     (arr_snp_beat_valid),
      .arr_snp_beat_i           (arr_snp_beat),
      .snp_vb_lookup_line_o     (snp_vb_lookup_line),
      .vb_snp_lookup_i          (vb_snp_lookup),
      .snp_vb_lock_valid_o      (snp_vb_lock_valid),
      .snp_vb_lock_id_o         (snp_vb_lock_id),
      .snp_vb_rd_beat_o         (snp_vb_rd_beat),
      .vb_snp_rd_data_i         (vb_snp_rd_data),
      .pwr_snp_detached_i       (pwr_snp_detached),
      .snp_pwr_idle_o           (snp_pwr_idle),
      .snp_pwr_events_o         (snp_pwr_events),
      .snp_pwr_errors_o         (snp_pwr_errors)
  );

  // Array and victim buffer model
  moesi_e      state_model        [      SETS] [  WAYS];
  tag_t        tag_model          [      SETS] [  WAYS];
  data_t       bank_model         [      SETS] [  WAYS] [DWORDS];
  logic        vb_valid           [VB_ENTRIES];
  line_addr_t  vb_line            [VB_ENTRIES];
  logic        vb_dirty           [VB_ENTRIES];
  logic        vb_ready           [VB_ENTRIES];
  way_t        vb_way             [VB_ENTRIES];
  data_t       vb_data            [VB_ENTRIES] [DWORDS];
  logic        vb_free_request    [VB_ENTRIES];

  // Fabric and pipeline stand-ins
  int unsigned srsp_credits;
  int unsigned credit_due         [         $];
  int unsigned credit_delay_min;
  int unsigned credit_delay_max;
  int unsigned op_ready_percent;
  int unsigned burst_left;
  set_t        burst_set;
  way_t        burst_way;
  dword_t      burst_beat;

  // Stimulus for the next cycle
  logic        next_snp_valid;
  snp_flit_t   next_snp;
  logic        next_dtag_valid;
  dtag_wr_t    next_dtag;

  // Scoreboard
  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  logic        snoop_open;
  int unsigned arrival_cycle;
  int unsigned stall_cycles;
  int unsigned flit_count;
  int unsigned credit_count;
  kind_e       expect_kind;
  snp_msg_e    expect_snp_msg;
  line_addr_t  expect_line;
  srsp_msg_e   expect_msg;
  logic        expect_data;
  data_t       expect_beats       [    DWORDS];
  moesi_e      expect_state;
  int          expect_way;
  int          expect_vb;
  logic        expect_exact;
  int unsigned expect_latency;
  logic        arrival_write;
  logic        free_during_stream;
  int unsigned count_snoop;
  int unsigned count_filtered;
  int unsigned count_data;
  int unsigned count_detached;
  int unsigned seen_snoop;
  int unsigned seen_filtered;
  int unsigned seen_data;
  int unsigned seen_detached;
  int unsigned max_miss_latency;
  int unsigned kind_count         [         6];
  int unsigned source_count       [         3];
  int unsigned write_count;
  int unsigned wait_count;
  int unsigned max_data_latency;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_NS) clk = ~clk;
  end

  // Answer the array and victim buffer lookups
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      arr_snp_state[way] = state_model[snp_arr_state_set][way];
    end
  end

  always_comb begin
    vb_snp_lookup = '0;
    for (int entry = 0; entry < VB_ENTRIES; entry++) begin
      if (vb_valid[entry] && (vb_line[entry] == snp_vb_lookup_line)) begin
        vb_snp_lookup.hit        = 1'b1;
        vb_snp_lookup.id         = vb_id_t'(entry);
        vb_snp_lookup.dirty      = vb_dirty[entry];
        vb_snp_lookup.data_ready = vb_ready[entry];
        vb_snp_lookup.way        = vb_way[entry];
      end
    end
  end

  assign vb_snp_rd_data = vb_data[snp_vb_lock_id][snp_vb_rd_beat];
  assign fab_snp_srsp_ready = srsp_credits > 0;
  assign fab_snp_srsp_credits_ok = srsp_credits >= SRSP_MIN_CREDITS;

  // Record one check
  function automatic void check(logic condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, what);
    end
  endfunction

  function automatic data_t random_data();
    return {$urandom(), $urandom()};
  endfunction

  function automatic line_addr_t make_line(tag_t tag, set_t set);
    return {tag, set};
  endfunction

  function automatic int vb_find(line_addr_t line);
    for (int entry = 0; entry < VB_ENTRIES; entry++) begin
      if (vb_valid[entry] && (vb_line[entry] == line)) begin
        return entry;
      end
    end
    return -1;
  endfunction

  function automatic int array_find(line_addr_t line);
    set_t set = line_set(line);
    for (int way = 0; way < WAYS; way++) begin
      if (state_valid(state_model[set][way]) && (tag_model[set][way] == line_tag(line))) begin
        return way;
      end
    end
    return -1;
  endfunction

  // A way waiting for its victim copy is reserved and takes no install
  function automatic logic way_reserved(set_t set, way_t way);
    for (int entry = 0; entry < VB_ENTRIES; entry++) begin
      if (vb_valid[entry] && !vb_ready[entry] && (line_set(
              vb_line[entry]
          ) == set) && (vb_way[entry] == way)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Apply the snoop transition table
  function automatic void snoop_transition(snp_msg_e msg, moesi_e state, output srsp_msg_e rsp,
                                           output logic data, output moesi_e next);
    data = state_dirty(state);
    if (msg == SNP_SHARED) begin
      rsp  = data ? SRSP_OWNED_DATA : SRSP_SHARED;
      next = data ? ST_O : ST_S;
    end else begin
      rsp  = data ? SRSP_INVALID_DATA : SRSP_INVALID;
      next = ST_I;
    end
  endfunction

  // Pipeline stand-in: the S1 decision of a snoop op
  function automatic void pipeline_result(snoop_op_t op, output snoop_result_t result,
                                          output logic burst, output way_t way);
    set_t   set = line_set(op.line);
    int     hit_way = -1;
    int     entry;
    moesi_e next;
    logic   data;

    result = '0;
    burst  = 1'b0;
    way    = op.way;
    if (op.way_known) begin
      if (state_valid(state_model[set][op.way])) begin
        check(tag_model[set][op.way] == line_tag(op.line), "snoop op names the way of its line");
        hit_way = int'(op.way);
      end
    end else begin
      hit_way = array_find(op.line);
    end

    if (hit_way >= 0) begin
      way = way_t'(hit_way);
      snoop_transition(op.msg, state_model[set][way], result.msg, data, next);
      state_model[set][way] = next;
      result.data_src = data ? SNOOP_DATA_BANK : SNOOP_DATA_NONE;
      burst = data;
      return;
    end

    entry = vb_find(op.line);
    if (entry >= 0 && vb_ready[entry]) begin
      result.msg      = vb_dirty[entry] ? SRSP_INVALID_DATA : SRSP_INVALID;
      result.data_src = SNOOP_DATA_VB;
      result.vb_id    = vb_id_t'(entry);
    end else if (entry >= 0) begin
      result.msg      = SRSP_INVALID_DATA;
      result.data_src = SNOOP_DATA_BANK;
      way             = vb_way[entry];
      burst           = 1'b1;
    end else begin
      result.msg      = SRSP_INVALID;
      result.data_src = SNOOP_DATA_NONE;
    end
  endfunction

  // Reference answer of a snoop, taken at its arrival
  function automatic void reference(snp_msg_e msg, line_addr_t line, logic detached);
    set_t set = line_set(line);
    int   way = array_find(line);
    int   entry = vb_find(line);

    expect_snp_msg = msg;
    expect_line    = line;
    expect_way     = way;
    expect_vb      = entry;
    expect_data    = 1'b0;
    expect_msg     = SRSP_INVALID;
    expect_state   = ST_I;
    if (detached) begin
      expect_kind = KIND_DETACHED;
    end else if (way >= 0) begin
      expect_kind = KIND_HIT;
      snoop_transition(msg, state_model[set][way], expect_msg, expect_data, expect_state);
      for (int beat = 0; beat < DWORDS; beat++) begin
        expect_beats[beat] = bank_model[set][way][beat];
      end
    end else if (entry >= 0) begin
      expect_kind = vb_ready[entry] ? KIND_VB_READY : KIND_VB_BUSY;
      expect_data = vb_dirty[entry];
      expect_msg  = vb_dirty[entry] ? SRSP_INVALID_DATA : SRSP_INVALID;
      for (int beat = 0; beat < DWORDS; beat++) begin
        expect_beats[beat] = vb_data[entry][beat];
      end
    end else begin
      expect_kind = (line_tag(line) == tag_model[set][0] || line_tag(line) == tag_model[set][1] ||
                     line_tag(line) == tag_model[set][2] || line_tag(line) == tag_model[set][3]) ?
          KIND_STALE : KIND_MISS;
    end
  endfunction

  // Sample cycle outputs at the falling edge, then drive the next cycle after the rising edge
  task automatic step();
    logic          fire;
    logic          grant;
    snoop_op_t     granted_op;
    snoop_result_t result_value;
    logic          burst_start;
    way_t          burst_start_way;

    @(negedge clk);
    fire  = snp_fab_srsp_valid && fab_snp_srsp_ready;
    grant = snp_lsu_op_valid && lsu_snp_op_ready;

    // Count events and errors
    seen_snoop += int'(snp_pwr_events.snoop);
    seen_filtered += int'(snp_pwr_events.snoop_filtered);
    seen_data += int'(snp_pwr_events.snoop_data);
    seen_detached += int'(snp_pwr_errors.snoop_detached);

    // Count stalls that stretch the latency
    if (snoop_open) begin
      if ((snp_lsu_op_valid && !lsu_snp_op_ready) || !fab_snp_srsp_credits_ok
          || (lsu_snp_dtag_wr_valid && cycle != arrival_cycle) || !fab_snp_srsp_ready) begin
        stall_cycles++;
      end
    end

    // Check each response flit
    if (fire) begin
      check(snoop_open, "response belongs to an open snoop");
      check(snp_fab_srsp.line == expect_line, "response line");
      check(snp_fab_srsp.msg == expect_msg, $sformatf(
            "response msg %s, expected %s (kind %s)",
            snp_fab_srsp.msg.name(),
            expect_msg.name(),
            expect_kind.name()
            ));
      if (expect_data) begin
        check(snp_fab_srsp.beat == dword_t'(flit_count), "data beat in order");
        check(snp_fab_srsp.last == (flit_count == DWORDS - 1), "last on beat 7");
        check(snp_fab_srsp.data == expect_beats[flit_count%DWORDS], $sformatf(
              "data of beat %0d", flit_count));
        if ((flit_count == 0) && (expect_kind == KIND_VB_READY) && free_during_stream) begin
          vb_free_request[expect_vb] = 1'b1;
        end
      end else begin
        check(snp_fab_srsp.last, "dataless response is one flit");
      end
      if (snp_vb_lock_valid && expect_data && (expect_kind == KIND_VB_READY)) begin
        check(snp_vb_lock_id == vb_id_t'(expect_vb), "lock names the streamed entry");
      end
      flit_count++;
      credit_due.push_back(
          cycle + credit_delay_min + ($urandom() % (credit_delay_max - credit_delay_min + 1)));
    end

    // Check the SNP credit and the latency at the last flit
    if (snp_fab_credit) begin
      int unsigned latency;
      int unsigned bound;

      credit_count++;
      check(fire && snp_fab_srsp.last, "SNP credit comes with the last flit");
      check(flit_count == (expect_data ? DWORDS : 1), "flit count of the response");
      latency = cycle + 1 - arrival_cycle;
      if (expect_exact) begin
        check(latency == expect_latency, $sformatf(
              "latency %0d, expected %0d (kind %s)", latency, expect_latency, expect_kind.name()));
      end
      if (expect_kind inside {KIND_MISS, KIND_STALE}) begin
        bound = MISS_NOMINAL + int'(arrival_write && SNOOP_FILTER_EN) + stall_cycles;
        if (latency > max_miss_latency && stall_cycles == 0) begin
          max_miss_latency = latency;
        end
      end else begin
        bound = DATA_BOUND + stall_cycles;
        if (expect_data && latency > max_data_latency && stall_cycles == 0) begin
          max_data_latency = latency;
        end
      end
      check(latency <= bound, $sformatf("latency %0d within %0d", latency, bound));
      wait_count += int'(stall_cycles > 0);
      if (expect_kind == KIND_HIT) begin
        check(state_model[line_set(expect_line)][expect_way] == expect_state, "line state after");
      end
      snoop_open = 1'b0;
    end

    // Check the op and the victim lock
    if (snp_lsu_op_valid) begin
      check(snoop_open && (snp_lsu_op.line == expect_line) && (snp_lsu_op.msg == expect_snp_msg),
            "op carries the snoop");
      check(expect_kind != KIND_DETACHED, "detached snoop needs no op");
      check(!(expect_kind inside {KIND_MISS, KIND_STALE}) || !SNOOP_FILTER_EN,
            "filtered snoop needs no op");
    end

    granted_op = snp_lsu_op;

    @(posedge clk);
    #1;
    cycle++;

    // Take the credit of the flit sent and return SRSP credits
    if (fire) begin
      srsp_credits--;
    end
    while (credit_due.size() > 0 && credit_due[0] <= cycle) begin
      void'(credit_due.pop_front());
      srsp_credits++;
    end

    // Free victim entries after their acknowledgement unless locked
    for (int entry = 0; entry < VB_ENTRIES; entry++) begin
      if (vb_free_request[entry] && !(snp_vb_lock_valid && (snp_vb_lock_id == vb_id_t'(entry)))) begin
        vb_free_request[entry] = 1'b0;
        vb_valid[entry] = 1'b0;
        for (int beat = 0; beat < DWORDS; beat++) begin
          vb_data[entry][beat] = random_data();
        end
      end
    end

    // Drive the burst beat read in the previous cycle
    if (burst_left > 0) begin
      arr_snp_beat_valid = 1'b1;
      arr_snp_beat.beat  = burst_beat;
      arr_snp_beat.data  = bank_model[burst_set][burst_way][burst_beat];
      burst_beat++;
      burst_left--;
    end else begin
      arr_snp_beat_valid = 1'b0;
    end

    // Pipeline stand-in: S1 of the op granted in the previous cycle starts the burst
    result_value = '0;
    burst_start = 1'b0;
    burst_start_way = '0;
    if (grant) begin
      pipeline_result(granted_op, result_value, burst_start, burst_start_way);
      source_count[result_value.data_src]++;
    end
    lsu_snp_result_valid_s1 = grant;
    lsu_snp_result_s1 = result_value;
    if (burst_start) begin
      burst_left = DWORDS;
      burst_set  = line_set(granted_op.line);
      burst_way  = burst_start_way;
      burst_beat = '0;
    end
    lsu_snp_op_ready = ($urandom() % 100) < op_ready_percent;

    // Drive the SNP flit and the dup tag write
    fab_snp_valid = next_snp_valid;
    fab_snp = next_snp;
    lsu_snp_dtag_wr_valid = next_dtag_valid;
    lsu_snp_dtag_wr = next_dtag;
    next_snp_valid = 1'b0;
    next_dtag_valid = 1'b0;
  endtask

  // Install a line through the dup tag port and the model
  task automatic install(line_addr_t line, moesi_e state, int way);
    set_t set = line_set(line);
    next_dtag_valid = 1'b1;
    next_dtag.set = set;
    next_dtag.way = way_t'(way);
    next_dtag.tag = line_tag(line);
    tag_model[set][way] = line_tag(line);
    state_model[set][way] = state;
    for (int beat = 0; beat < DWORDS; beat++) begin
      bank_model[set][way][beat] = random_data();
    end
  endtask

  // Pick a free way of a set, or -1
  function automatic int free_way(set_t set);
    for (int tries = 0; tries < 8; tries++) begin
      int way = int'($urandom() % WAYS);
      if (!state_valid(state_model[set][way]) && !way_reserved(set, way_t'(way))) begin
        return way;
      end
    end
    return -1;
  endfunction

  // Pick a line that is neither in the array nor in the victim buffer
  function automatic line_addr_t fresh_line(set_t set);
    line_addr_t line;
    do begin
      line = make_line(tag_t'({$urandom(), $urandom()}), set);
    end while (array_find(
        line
    ) >= 0 || vb_find(
        line
    ) >= 0);
    return line;
  endfunction

  // Move a valid way into a free victim entry
  task automatic evict(set_t set, int way);
    int entry = -1;
    for (int index = 0; index < VB_ENTRIES; index++) begin
      if (!vb_valid[index] && !vb_free_request[index] && entry < 0) begin
        entry = index;
      end
    end
    if (entry < 0 || !state_valid(state_model[set][way])) begin
      return;
    end
    vb_valid[entry] = 1'b1;
    vb_line[entry]  = make_line(tag_model[set][way], set);
    vb_dirty[entry] = state_dirty(state_model[set][way]);
    vb_ready[entry] = !state_dirty(state_model[set][way]);
    vb_way[entry]   = way_t'(way);
    for (int beat = 0; beat < DWORDS; beat++) begin
      vb_data[entry][beat] = bank_model[set][way][beat];
    end
    state_model[set][way] = ST_I;
  endtask

  // Send one snoop and wait for its credit
  task automatic snoop(snp_msg_e msg, line_addr_t line, logic with_write, logic exact);
    int unsigned guard;

    reference(msg, line, pwr_snp_detached);
    arrival_write  = with_write;
    expect_exact   = exact;
    expect_latency = 0;
    if (expect_kind inside {KIND_MISS, KIND_STALE}) begin
      expect_latency = MISS_NOMINAL + int'(with_write && SNOOP_FILTER_EN);
      count_filtered += int'(SNOOP_FILTER_EN);
    end else if (expect_kind == KIND_HIT && expect_data) begin
      expect_latency = DATA_NOMINAL + int'(with_write && SNOOP_FILTER_EN);
      expect_exact   = exact && SNOOP_FILTER_EN;
    end else begin
      expect_exact = 1'b0;
    end
    if (expect_kind == KIND_DETACHED) begin
      count_detached++;
    end
    if (expect_data) begin
      count_data++;
    end
    count_snoop++;
    kind_count[expect_kind]++;
    write_count += int'(with_write);

    // Pick an install in the arrival cycle that leaves the snooped line alone
    if (with_write) begin
      set_t set = line_set(line);
      int   way = free_way(set);
      if (way < 0) begin
        set = set_t'(set + 1'b1);
        way = free_way(set);
      end
      if (way >= 0) begin
        install(fresh_line(set), ST_E, way);
      end else begin
        next_dtag_valid = 1'b1;
        next_dtag.set   = set;
        next_dtag.way   = '0;
        next_dtag.tag   = tag_model[set][0];
      end
    end

    next_snp_valid = 1'b1;
    next_snp.msg   = msg;
    next_snp.line  = line;
    step();
    snoop_open = 1'b1;
    arrival_cycle = cycle;
    stall_cycles = 0;
    flit_count = 0;
    credit_count = 0;

    guard = 0;
    while (snoop_open && guard < 500) begin
      background_during_snoop();
      step();
      guard++;
    end
    check(!snoop_open, "snoop completes");
    step();
    check(snp_pwr_idle, "idle after the credit");
    check(credit_count == 1, "one SNP credit per snoop");
    snoop_open = 1'b0;
  endtask

  // Random activity that leaves the snooped line alone
  logic background_enable;

  task automatic background_during_snoop();
    if (!background_enable) begin
      return;
    end

    // Stay out of the snooped set, because the model makes an install valid at once
    if ($urandom() % 100 < 15) begin
      set_t set = set_t'($urandom() % SETS);
      int   way = free_way(set);
      if (way >= 0 && set != line_set(expect_line)) begin
        install(fresh_line(set), moesi_e'(1 + $urandom() % 4), way);
      end
    end
    for (int entry = 0; entry < VB_ENTRIES; entry++) begin
      if (vb_valid[entry] && !vb_ready[entry] && ($urandom() % 100 < 10)) begin
        vb_ready[entry] = 1'b1;
      end
    end
  endtask

  // Random activity between snoops
  task automatic background_between();
    set_t set = set_t'($urandom() % SETS);
    int   way = free_way(set);
    int   pick = int'($urandom() % 100);

    if (pick < 40 && way >= 0) begin
      install(fresh_line(set), moesi_e'(1 + $urandom() % 4), way);
    end else if (pick < 65) begin
      way = int'($urandom() % WAYS);
      if (state_valid(state_model[set][way])) begin
        evict(set, way);
      end
    end else if (pick < 85) begin
      int entry = int'($urandom() % VB_ENTRIES);
      if (vb_valid[entry] && vb_ready[entry]) begin
        vb_free_request[entry] = 1'b1;
      end
    end
    for (int entry = 0; entry < VB_ENTRIES; entry++) begin
      if (vb_valid[entry] && !vb_ready[entry] && ($urandom() % 100 < 20)) begin
        vb_ready[entry] = 1'b1;
      end
    end
    step();
  endtask

  // Pick a snoop target of the given kind
  function automatic line_addr_t pick_line(kind_e kind);
    for (int tries = 0; tries < 4000; tries++) begin
      set_t set = set_t'($urandom() % SETS);
      int   way = int'($urandom() % WAYS);
      int   entry = int'($urandom() % VB_ENTRIES);
      unique case (kind)
        KIND_HIT: begin
          if (state_valid(state_model[set][way])) begin
            return make_line(tag_model[set][way], set);
          end
        end
        KIND_STALE: begin
          line_addr_t line = make_line(tag_model[set][way], set);
          if (!state_valid(
                  state_model[set][way]
              ) && vb_find(
                  line
              ) < 0 && array_find(
                  line
              ) < 0) begin
            return line;
          end
        end
        KIND_VB_READY, KIND_VB_BUSY: begin
          if (vb_valid[entry] && !vb_free_request[entry]
              && (vb_ready[entry] == (kind == KIND_VB_READY))) begin
            return vb_line[entry];
          end
        end
        KIND_MISS, KIND_DETACHED: begin
          return fresh_line(set);
        end
      endcase
    end
    return fresh_line('0);
  endfunction

  // Put a line of a given state into a fresh way
  task automatic place(set_t set, moesi_e state, output line_addr_t line);
    int way = free_way(set);
    while (way < 0) begin
      set = set_t'(set + 1'b1);
      way = free_way(set);
    end
    line = fresh_line(set);
    install(line, state, way);
    step();
  endtask

  // Wait for all credits to come back
  task automatic settle();
    while (credit_due.size() > 0 || lsu_snp_result_valid_s1 || burst_left > 0) begin
      step();
    end
    step();
  endtask

  initial begin
    int unsigned seed;
    line_addr_t  line;
    moesi_e      states[4];

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 32'd20240611;
    end
    void'($urandom(seed));
    states = '{ST_M, ST_O, ST_E, ST_S};
    $display("bb_snoop_ctrl_tb: SNOOP_FILTER_EN=%0d seed=%0d", SNOOP_FILTER_EN, seed);

    // Reset
    passed = 0;
    failed = 0;
    cycle = 0;
    snoop_open = 1'b0;
    srsp_credits = SRSP_CREDIT_LIMIT;
    credit_delay_min = 1;
    credit_delay_max = 1;
    op_ready_percent = 100;
    burst_left = 0;
    background_enable = 1'b0;
    free_during_stream = 1'b0;
    next_snp_valid = 1'b0;
    next_dtag_valid = 1'b0;
    next_snp = '0;
    next_dtag = '0;
    fab_snp_valid = 1'b0;
    fab_snp = '0;
    lsu_snp_op_ready = 1'b1;
    lsu_snp_result_valid_s1 = 1'b0;
    lsu_snp_result_s1 = '0;
    lsu_snp_dtag_wr_valid = 1'b0;
    lsu_snp_dtag_wr = '0;
    arr_snp_beat_valid = 1'b0;
    arr_snp_beat = '0;
    pwr_snp_detached = 1'b0;
    count_snoop = 0;
    count_filtered = 0;
    count_data = 0;
    count_detached = 0;
    seen_snoop = 0;
    seen_filtered = 0;
    seen_data = 0;
    seen_detached = 0;
    max_miss_latency = 0;
    max_data_latency = 0;
    kind_count = '{default: 0};
    source_count = '{default: 0};
    write_count = 0;
    wait_count = 0;
    for (int entry = 0; entry < VB_ENTRIES; entry++) begin
      vb_valid[entry] = 1'b0;
      vb_free_request[entry] = 1'b0;
      vb_line[entry] = '0;
      vb_dirty[entry] = 1'b0;
      vb_ready[entry] = 1'b0;
      vb_way[entry] = '0;
      for (int beat = 0; beat < DWORDS; beat++) begin
        vb_data[entry][beat] = '0;
      end
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Clear every dup tag
    $display("phase: clear dup tags");
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        next_dtag_valid = 1'b1;
        next_dtag.set = set_t'(set);
        next_dtag.way = way_t'(way);
        next_dtag.tag = tag_t'({$urandom(), $urandom()});
        tag_model[set][way] = next_dtag.tag;
        state_model[set][way] = ST_I;
        step();
      end
    end
    settle();

    // Misses, with and without a dup tag write in the arrival cycle
    $display("phase: misses");
    for (int index = 0; index < 8; index++) begin
      snoop(snp_msg_e'(index % 2), pick_line(KIND_MISS), index >= 4, 1'b1);
      settle();
    end

    // Array hits in every state with both snoop kinds
    $display("phase: array hits");
    for (int index = 0; index < 16; index++) begin
      place(set_t'($urandom() % SETS), states[index%4], line);
      settle();
      snoop(snp_msg_e'((index / 4) % 2), line, index >= 8, 1'b1);
      settle();
    end

    // Stale dup tags after an eviction left the line
    $display("phase: stale dup tags");
    for (int index = 0; index < 4; index++) begin
      place(set_t'($urandom() % SETS), ST_E, line);
      evict(line_set(line), array_find(line));
      vb_free_request[vb_find(line)] = 1'b1;
      step();
      settle();
      snoop(SNP_INVALID, line, 1'b0, 1'b1);
      settle();
    end

    // Victim entries with data ready, clean and dirty
    $display("phase: victim entries ready");
    for (int index = 0; index < 8; index++) begin
      place(set_t'($urandom() % SETS), states[index%4], line);
      evict(line_set(line), array_find(line));
      vb_ready[vb_find(line)] = 1'b1;
      step();
      settle();
      snoop(snp_msg_e'(index % 2), line, 1'b0, 1'b1);
      vb_free_request[vb_find(line)] = 1'b1;
      settle();
    end

    // Victim entries whose copy still runs, some finishing while the op waits
    $display("phase: victim entries busy");
    for (int index = 0; index < 8; index++) begin
      place(set_t'($urandom() % SETS), (index % 2 == 1) ? ST_M : ST_O, line);
      evict(line_set(line), array_find(line));
      step();
      settle();
      op_ready_percent  = (index >= 4) ? 30 : 100;
      background_enable = index >= 4;
      snoop(snp_msg_e'(index % 2), line, 1'b0, index < 4);
      background_enable = 1'b0;
      op_ready_percent = 100;
      vb_ready[vb_find(line)] = 1'b1;
      vb_free_request[vb_find(line)] = 1'b1;
      settle();
    end

    // Acknowledgement of a victim entry while it streams
    $display("phase: victim freed while streaming");
    for (int index = 0; index < 2; index++) begin
      place(set_t'($urandom() % SETS), ST_M, line);
      evict(line_set(line), array_find(line));
      vb_ready[vb_find(line)] = 1'b1;
      step();
      settle();
      free_during_stream = 1'b1;
      snoop(SNP_SHARED, line, 1'b0, 1'b0);
      free_during_stream = 1'b0;
      settle();
      check(vb_find(line) < 0, "entry freed once the lock drops");
    end

    // Credit waits ahead of data responses
    $display("phase: credit waits");
    for (int index = 0; index < 4; index++) begin
      place(set_t'($urandom() % SETS), ST_M, line);
      settle();
      srsp_credits = 3;
      credit_delay_min = 6;
      credit_delay_max = 6;
      credit_due.push_back(cycle + 4);
      credit_due.push_back(cycle + 9);
      credit_due.push_back(cycle + 12);
      credit_due.push_back(cycle + 15);
      credit_due.push_back(cycle + 20);
      snoop(SNP_INVALID, line, 1'b0, 1'b0);
      settle();
      credit_delay_min = 1;
      credit_delay_max = 1;
      srsp_credits = SRSP_CREDIT_LIMIT;
      credit_due.delete();
    end

    // Snoops while detached
    $display("phase: detached");
    pwr_snp_detached = 1'b1;
    for (int index = 0; index < 4; index++) begin
      place(set_t'($urandom() % SETS), ST_M, line);
      settle();
      snoop(snp_msg_e'(index % 2), (index < 2) ? line : pick_line(KIND_MISS), 1'b0, 1'b0);
      settle();
    end
    pwr_snp_detached = 1'b0;

    // Random snoops on a fixed seed
    $display("phase: random, %0d snoops", RANDOM_SNOOPS);
    srsp_credits = SRSP_MIN_CREDITS;
    credit_delay_min = 2;
    credit_delay_max = 30;
    for (int index = 0; index < RANDOM_SNOOPS; index++) begin
      int    pick;
      kind_e kind;

      pick = int'($urandom() % 100);
      repeat ($urandom() % 4) background_between();
      if (pick < 30) begin
        kind = KIND_MISS;
      end else if (pick < 40) begin
        kind = KIND_STALE;
      end else if (pick < 75) begin
        kind = KIND_HIT;
      end else if (pick < 88) begin
        kind = KIND_VB_READY;
      end else begin
        kind = KIND_VB_BUSY;
      end
      op_ready_percent  = 50 + $urandom() % 51;
      background_enable = 1'b1;
      pwr_snp_detached  = ($urandom() % 100) < 3;
      snoop(snp_msg_e'($urandom() % 2), pick_line(kind), ($urandom() % 100) < 20, 1'b0);
      pwr_snp_detached  = 1'b0;
      background_enable = 1'b0;
      if (index % 500 == 499) begin
        $display("  %0d snoops, %0d passed, %0d failed", index + 1, passed, failed);
      end
    end
    op_ready_percent = 100;
    settle();
    repeat (4) step();

    // Compare the event and error counts
    $display("phase: events");
    check(seen_snoop == count_snoop, $sformatf(
          "snoop events %0d, expected %0d", seen_snoop, count_snoop));
    check(seen_filtered == count_filtered, $sformatf(
          "snoop_filtered events %0d, expected %0d", seen_filtered, count_filtered));
    check(seen_data == count_data, $sformatf(
          "snoop_data events %0d, expected %0d", seen_data, count_data));
    check(seen_detached == count_detached, $sformatf(
          "snoop_detached errors %0d, expected %0d", seen_detached, count_detached));
    $display(
        "snoops: %0d miss, %0d stale, %0d hit, %0d victim ready, %0d victim busy, %0d detached",
        kind_count[KIND_MISS], kind_count[KIND_STALE], kind_count[KIND_HIT],
        kind_count[KIND_VB_READY], kind_count[KIND_VB_BUSY], kind_count[KIND_DETACHED]);
    $display("results: %0d none, %0d bank, %0d victim; %0d arrival writes, %0d stalled",
             source_count[SNOOP_DATA_NONE], source_count[SNOOP_DATA_BANK],
             source_count[SNOOP_DATA_VB], write_count, wait_count);
    $display("worst latency without stalls: miss %0d, data %0d", max_miss_latency,
             max_data_latency);

    $display("%0d passed, %0d failed", passed, failed);
    $fflush();
    exit((failed == 0) ? 0 : 1);
  end

endmodule
