// MSHR file unit testbench

module bb_mshr_file_tb #(
    parameter bit AMO_EN = 1'b1
);

  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;

  // Helpers take whole flits and accesses and read only some fields
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned SEED = 32'h3d5a_0b17;
  localparam int unsigned RANDOM_TRANSACTIONS = 4000;
  localparam int unsigned POOL_SETS = 3;
  localparam int unsigned POOL_TAGS = 16;
  localparam int unsigned PRINT_LIMIT = 60;
  localparam int unsigned CORE_IDS = 1 << CORE_ID_W;
  localparam int unsigned RETIRE_LIMIT = 300;
  localparam int unsigned ACK_LIMIT = 100;
  localparam int unsigned STALL_LIMIT = 3000;
  localparam int unsigned HOLD_MIN = LR_ACK_HOLD_CYCLES - 2;

  typedef enum int {
    SLOT_PENDING,
    SLOT_ANSWERED,
    SLOT_REPLAYING,
    SLOT_REPLAYED,
    SLOT_OVERLAID,
    SLOT_DROPPED
  } slot_status_e;

  typedef enum int {
    VICTIM_NONE,
    VICTIM_NEEDED,
    VICTIM_EVICTING,
    VICTIM_COPYING,
    VICTIM_OUT
  } victim_e;

  typedef enum int {
    HOLD_NO,
    HOLD_YES,
    HOLD_EITHER
  } hold_e;

  typedef enum int {
    TRI_ZERO,
    TRI_ONE,
    TRI_ANY
  } tri_e;

  typedef struct {
    txn_id_t    txn;
    line_addr_t line;
    int         ready_cycle;
    hold_e      hold;
    int         release_cycle;
    int         ready_cycles_waited;
    bit         first_of_upgrade;
    bit         reported;
  } ack_expect_t;

  typedef struct {
    int   cycle;
    set_t set;
    way_t way;
  } copy_done_t;

  typedef struct {
    access_t access;
    int      serial;
  } core_op_t;

  /* verilator lint_off DECLFILENAME */

  // Model of one MSHR, built from the specification only
  class MshrModel;
    bit           active;
    bit           retiring;
    int           alloc_cycle;
    int           done_cycle;
    int           retired_cycle;
    line_addr_t   line;
    req_msg_e     msg;
    way_t         way;
    bit           way_valid;
    moesi_e       line_state;
    bit           lr_primary;
    access_t      slot          [MSHR_SLOTS];
    slot_status_e status        [MSHR_SLOTS];
    int           merge_cycle   [MSHR_SLOTS];
    int           answer_cycle  [MSHR_SLOTS];
    int           slot_count;
    bit           req_expected;
    int           req_earliest;
    bit           req_sent;
    int           req_cycle;
    victim_e      victim;
    bit           waiting_response;
    bit           line_lost;
    bit           fill_seen;
    bit [7:0]     beats;
    int           beat_cycle    [DWORDS];
    moesi_e       grant_state;
    bit           err_seen;
    int           first_err_cycle;
    int           last_flit_cycle;
    data_t        history       [DWORDS][$];
    bit           grant_seen;
    bit           atomic_seen;
    data_t        atomic_data;
    bit           atomic_err;
    bit [7:0]     pushed;
    bit [7:0]     written;
    bit           install_reported;
    int           install_start;
    bit [MSHR_SLOTS:0] boundary;
    bit           installed_once;
    bit           install_op_done;
    int           install_op_cycle;
    bit           grant_op_done;
    bit           replay_started;
    int           last_replay;
    bit           shared_upgrade;
    bit           first_ack_expected;
    bit           fill_error_pulsed;
    bit           reported_stall;
    bit           early_ack;

    function void clear();
      active             = 1'b0;
      retiring           = 1'b0;
      slot_count         = 0;
      req_expected       = 1'b0;
      req_sent           = 1'b0;
      victim             = VICTIM_NONE;
      waiting_response   = 1'b0;
      line_lost          = 1'b0;
      installed_once     = 1'b0;
      shared_upgrade     = 1'b0;
      first_ack_expected = 1'b0;
      replay_started     = 1'b0;
      last_replay        = -1;
      grant_op_done      = 1'b0;
      reported_stall     = 1'b0;
      early_ack          = 1'b0;
      for (int d = 0; d < DWORDS; d++) begin
        history[d].delete();
      end
      clear_response();
    endfunction

    function void clear_response();
      fill_seen         = 1'b0;
      beats             = '0;
      err_seen          = 1'b0;
      grant_seen        = 1'b0;
      atomic_seen       = 1'b0;
      pushed            = '0;
      written           = '0;
      install_reported  = 1'b0;
      install_op_done   = 1'b0;
      boundary          = '0;
      fill_error_pulsed = 1'b0;
    endfunction
  endclass

  // Home response for one request
  class HomeJob;
    bit       active;
    bit       held;
    bit       started;
    int       start_cycle;
    dat_msg_e msg;
    moesi_e   state;
    bit [7:0] err_mask;
    bit       force_state;
    moesi_e   forced_state;
    bit       force_err;
    bit [7:0] forced_err_mask;
    dword_t   order         [$];
    data_t    data          [DWORDS];
    int       flits_allowed;
  endclass

  /* verilator lint_on DECLFILENAME */

  // Design ports
  logic          clk;
  logic          rst_n;
  line_addr_t    lookup_line;
  logic          lookup_hit;
  mshr_id_t      lookup_id;
  logic          lookup_merge_ok;
  way_mask_t     reserved_ways;
  logic          mshr_free;
  logic          alloc_valid;
  mshr_alloc_t   alloc;
  logic          merge_valid;
  mshr_id_t      merge_id;
  access_t       merge_access;
  logic          op_valid;
  mshr_op_t      op;
  logic          op_ready;
  logic          evict_done;
  mshr_id_t      evict_id;
  evict_result_e evict_result;
  logic          replay_done;
  mshr_id_t      replay_id;
  logic          line_lost;
  mshr_id_t      line_lost_id;
  logic          rsp_valid;
  core_rsp_t     rsp;
  logic          rsp_ready;
  logic          rsp_pending;
  logic          core_busy;
  logic          lsu_empty;
  logic          sc_done;
  logic          atomic_accept;
  logic          inst_valid;
  install_beat_t inst;
  logic          inst_done_valid;
  install_done_t inst_done;
  logic          copy_done_valid;
  burst_req_t    copy_done;
  logic          req_valid;
  req_flit_t     req;
  logic          req_ready;
  logic          req_sent;
  mshr_id_t      req_sent_id;
  logic          ack_valid;
  ack_flit_t     ack;
  logic          ack_ready;
  logic          dat_valid;
  dat_flit_t     dat;
  logic          pwr_empty;
  logic          pwr_busy;
  events_t       events;
  errors_t       errors;

  bb_mshr_file #(
      .AMO_EN(AMO_EN)
  ) u_dut (
      .clk_i                        (clk),
      .rst_ni                       (rst_n),
      .lsu_mshr_lookup_line_s1_i    (lookup_line),
      .mshr_lsu_lookup_hit_s1_o     (lookup_hit),
      .mshr_lsu_lookup_id_s1_o      (lookup_id),
      .mshr_lsu_lookup_merge_ok_s1_o(lookup_merge_ok),
      .mshr_lsu_reserved_ways_s1_o  (reserved_ways),
      .mshr_lsu_free_o              (mshr_free),
      .lsu_mshr_alloc_valid_s1_i    (alloc_valid),
      .lsu_mshr_alloc_s1_i          (alloc),
      .lsu_mshr_merge_valid_s1_i    (merge_valid),
      .lsu_mshr_merge_id_s1_i       (merge_id),
      .lsu_mshr_access_valid_s1_i   (1'b1),
      .lsu_mshr_access_s1_i         (alloc_valid ? alloc.access : merge_access),
      .mshr_lsu_op_valid_o          (op_valid),
      .mshr_lsu_op_o                (op),
      .lsu_mshr_op_ready_i          (op_ready),
      .lsu_mshr_evict_done_s1_i     (evict_done),
      .lsu_mshr_evict_id_s1_i       (evict_id),
      .lsu_mshr_evict_result_s1_i   (evict_result),
      .lsu_mshr_replay_done_s1_i    (replay_done),
      .lsu_mshr_replay_id_s1_i      (replay_id),
      .lsu_mshr_line_lost_s1_i      (line_lost),
      .lsu_mshr_line_lost_id_s1_i   (line_lost_id),
      .mshr_lsu_rsp_valid_o         (rsp_valid),
      .mshr_lsu_rsp_o               (rsp),
      .lsu_mshr_rsp_ready_i         (rsp_ready),
      .mshr_lsu_rsp_pending_o       (rsp_pending),
      .mshr_lsu_core_busy_o         (core_busy),
      .mshr_lsu_empty_o             (lsu_empty),
      .lsu_mshr_sc_done_s2_i        (sc_done),
      .lsu_mshr_atomic_accept_i     (atomic_accept),
      .mshr_arr_inst_valid_o        (inst_valid),
      .mshr_arr_inst_o              (inst),
      .arr_mshr_inst_done_valid_i   (inst_done_valid),
      .arr_mshr_inst_done_i         (inst_done),
      .vb_mshr_copy_done_valid_i    (copy_done_valid),
      .vb_mshr_copy_done_i          (copy_done),
      .mshr_fab_req_valid_o         (req_valid),
      .mshr_fab_req_o               (req),
      .fab_mshr_req_ready_i         (req_ready),
      .fab_mshr_req_sent_i          (req_sent),
      .fab_mshr_req_sent_id_i       (req_sent_id),
      .mshr_fab_ack_valid_o         (ack_valid),
      .mshr_fab_ack_o               (ack),
      .fab_mshr_ack_ready_i         (ack_ready),
      .fab_mshr_dat_valid_i         (dat_valid),
      .fab_mshr_dat_i               (dat),
      .mshr_pwr_empty_o             (pwr_empty),
      .mshr_pwr_busy_o              (pwr_busy),
      .mshr_pwr_events_o            (events),
      .mshr_pwr_errors_o            (errors)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model the REQ output register of the fabric port, which holds a taken request for one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_sent    <= 1'b0;
      req_sent_id <= '0;
    end else begin
      req_sent    <= req_valid && req_ready;
      req_sent_id <= req.txn[MSHR_ID_W-1:0];
    end
  end

  // Results
  int unsigned    passed;
  int unsigned    failed;
  int unsigned    printed;
  int unsigned    seed;
  string          test_name;
  int             cycle;

  // Model state
  MshrModel       mshr            [MSHRS];
  HomeJob         job             [MSHRS];
  ack_expect_t    ack_expect      [$];
  copy_done_t     copy_queue      [$];
  core_op_t       core_queue      [$];
  dat_flit_t      forced_dat      [$];
  dat_flit_t      recent_dat      [$];
  install_beat_t  install_queue   [$];
  bit             install_write;
  install_beat_t  install_write_beat;
  bit             install_done_next;
  install_done_t  install_done_beat;
  int             install_queue_before;
  int             install_stall;
  int             seen_queue_full;
  tag_t           array_tag       [SETS][WAYS];
  moesi_e         array_state     [SETS][WAYS];
  bit             id_busy         [CORE_IDS];
  int             serial;

  // Pipeline stage registers of the testbench
  bit             s1_op_valid;
  mshr_op_t       s1_op;
  bit             last_grant_replay;
  mshr_id_t       last_grant_id;
  int             atomic_id;
  bit             atomic_accepted;
  int             sc_countdown;
  int             lost_request;

  // Knobs
  int             op_ready_pct;
  int             req_ready_pct;
  int             ack_ready_pct;
  int             arr_ready_pct;
  int             rsp_ready_pct;
  int             dat_pct;
  int             retry_pct;
  int             lost_pct;
  int             err_pct;
  int             unexpected_pct;
  int             fill_latency_max;
  int             copy_latency_max;
  bit             home_auto;

  // Error and event windows
  int             fill_error_windows[$];
  int             unexpected_windows[$];
  int             full_cycles_seen;
  int             full_pulses;
  int             fill_flits_sent;
  int             dat_flits_sent;
  int             fill_flit_pulses;
  int             last_progress;

  // Probe state
  bit             probing;
  bit             agents_on;
  bit             verbose;
  bit             partial_error_fills;
  bit             probe_request;
  line_addr_t     probe_line;
  way_mask_t      probe_expected;
  int             previous_possible_busy;
  tri_e           previous_free;
  tri_e           previous_empty;
  tri_e           previous_busy;

  // Coverage counters
  int             seen_flit_answers;
  int             seen_late_answers;
  int             seen_replays;
  int             seen_merges;
  int             seen_allocs;
  int             seen_shared_upgrades;
  int             seen_lost;
  int             seen_error_fills;
  int             seen_held_acks;
  int             seen_retries;
  int             seen_dirty;
  int             seen_overlays;
  int             seen_full;

  // Reporting
  function automatic void fail(string what, string stimulus, string expected, string seen);
    failed++;
    if (printed < PRINT_LIMIT) begin
      printed++;
      $display("FAIL cycle %0d [%s] %s", cycle, test_name, what);
      $display("  stimulus: %s", stimulus);
      $display("  expected: %s", expected);
      $display("  seen:     %s", seen);
    end
  endfunction

  function automatic void pass();
    passed++;
  endfunction

  function automatic void check(string what, string stimulus, logic [127:0] seen,
                                logic [127:0] expected);
    if (seen === expected) begin
      pass();
    end else begin
      fail(what, stimulus, $sformatf("%0h", expected), $sformatf("%0h", seen));
    end
  endfunction

  function automatic void check_tri(string what, string stimulus, logic seen, tri_e now,
                                    tri_e earlier);
    if (now == TRI_ANY || earlier == TRI_ANY) begin
      return;
    end
    if (seen === (now == TRI_ONE) || seen === (earlier == TRI_ONE)) begin
      pass();
    end else begin
      fail(what, stimulus, $sformatf("%0d", now == TRI_ONE), $sformatf("%0b", seen));
    end
  endfunction

  function automatic string access_text(access_t access);
    return $sformatf("%s id %0d addr %h dword %0d strb %h data %h", access.op.name(), access.id,
                     access.addr, addr_dword(access.addr), access.strb, access.data);
  endfunction

  function automatic string describe(int k);
    string text;
    MshrModel m = mshr[k];
    text = $sformatf("mshr %0d line %h %s way %0d%s %s grant %s beats %h err %0b lost %0b", k,
                     m.line, m.msg.name(), m.way, m.way_valid ? "" : "(none)", m.victim.name(),
                     m.grant_state.name(), m.beats, m.err_seen, m.line_lost);
    for (int i = 0; i < m.slot_count; i++) begin
      text = {text, $sformatf(" | slot %0d %s [%s]", i, access_text(m.slot[i]),
                                    m.status[i].name())};
    end
    return text;
  endfunction

  // Byte helpers
  function automatic data_t byte_mask(strb_t strb);
    data_t mask;
    for (int b = 0; b < STRB_W; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  function automatic line_addr_t pool_line(int set_index, int tag_index);
    set_t set;
    tag_t tag;
    set = set_t'(3 + 37 * set_index);
    tag = tag_t'(27'h0_51a0 + 27'(tag_index * 27'h1_3301));
    return {tag, set};
  endfunction

  function automatic bit is_store(access_t access);
    return access.op == OP_STORE;
  endfunction

  function automatic bit is_read(access_t access);
    return access.op == OP_LOAD || access.op == OP_LR;
  endfunction

  // A load is covered when an older store of its MSHR writes one of its bytes
  function automatic bit covered(MshrModel m, int index);
    for (int j = 0; j < index; j++) begin
      if (is_store(m.slot[j]) && addr_dword(m.slot[j].addr) == addr_dword(m.slot[index].addr)
          && (m.slot[j].strb & m.slot[index].strb) != '0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit same_dword_store_before(MshrModel m, int index);
    for (int j = 0; j < index; j++) begin
      if (is_store(m.slot[j]) && addr_dword(m.slot[j].addr) == addr_dword(m.slot[index].addr))
      begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int first_store(MshrModel m);
    for (int j = 0; j < m.slot_count; j++) begin
      if (is_store(m.slot[j])) begin
        return j;
      end
    end
    return m.slot_count;
  endfunction

  // Line data installed with the stores of slots below the boundary
  function automatic data_t install_data(MshrModel m, int dword, int limit);
    data_t value;
    value = m.history[dword][$];
    for (int j = 0; j < limit && j < m.slot_count; j++) begin
      if (is_store(m.slot[j]) && m.merge_cycle[j] < m.install_start &&
          addr_dword(m.slot[j].addr) == dword_t'(dword)) begin
        value = (value & ~byte_mask(m.slot[j].strb)) | (m.slot[j].data & byte_mask(m.slot[j].strb));
      end
    end
    return value;
  endfunction

  function automatic bit [MSHR_SLOTS:0] boundary_below(int limit);
    bit [MSHR_SLOTS:0] mask = '0;
    for (int b = 0; b < limit && b <= MSHR_SLOTS; b++) begin
      mask[b] = 1'b1;
    end
    return mask;
  endfunction

  function automatic int lowest_bit(bit [MSHR_SLOTS:0] mask);
    for (int b = 0; b <= MSHR_SLOTS; b++) begin
      if (mask[b]) begin
        return b;
      end
    end
    return MSHR_SLOTS + 1;
  endfunction

  function automatic int highest_bit(bit [MSHR_SLOTS:0] mask);
    for (int b = MSHR_SLOTS; b >= 0; b--) begin
      if (mask[b]) begin
        return b;
      end
    end
    return -1;
  endfunction

  // Model occupancy
  function automatic int lowest_free();
    for (int k = 0; k < MSHRS; k++) begin
      if (!mshr[k].active) begin
        return k;
      end
    end
    return -1;
  endfunction

  function automatic int count_active(bit with_retiring);
    int count = 0;
    for (int k = 0; k < MSHRS; k++) begin
      if (mshr[k].active && (with_retiring || !mshr[k].retiring)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit held_ack_pending();
    foreach (ack_expect[i]) begin
      if (ack_expect[i].hold == HOLD_YES && ack_expect[i].release_cycle < 0 &&
          cycle < ack_expect[i].ready_cycle + HOLD_MIN) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int find_by_way(set_t set, way_t way);
    for (int k = 0; k < MSHRS; k++) begin
      if (mshr[k].active && mshr[k].way_valid && mshr[k].way == way && line_set(mshr[k].line) == set)
      begin
        return k;
      end
    end
    return -1;
  endfunction

  // Core id pool
  function automatic core_id_t take_id();
    int start = $urandom_range(CORE_IDS - 1);
    for (int i = 0; i < CORE_IDS; i++) begin
      if (!id_busy[(start+i)%CORE_IDS]) begin
        id_busy[(start+i)%CORE_IDS] = 1'b1;
        return core_id_t'((start + i) % CORE_IDS);
      end
    end
    $fatal(1, "core id pool empty");
    return '0;
  endfunction

  function automatic access_t make_access(core_op_e kind, line_addr_t line, dword_t dword,
                                          strb_t strb, data_t data);
    access_t access;
    access.op     = kind;
    access.amo_fn = kind == OP_AMO ? amo_fn_e'($urandom_range(8)) : AMO_SWAP;
    access.addr   = {line, dword, 3'($urandom_range(7))};
    access.strb   = strb;
    access.data   = data;
    access.id     = take_id();
    return access;
  endfunction

  function automatic strb_t random_strb(core_op_e kind);
    strb_t strb;
    if (kind == OP_LR || kind == OP_AMO) begin
      case ($urandom_range(2))
        0: return 8'h0F;
        1: return 8'hF0;
        default: return 8'hFF;
      endcase
    end
    case ($urandom_range(3))
      0: return 8'hFF;
      1: return 8'h0F;
      2: return 8'hF0;
      default: begin
        strb = strb_t'($urandom);
        return strb == '0 ? 8'h01 : strb;
      end
    endcase
  endfunction

  function automatic void push_core(access_t access);
    core_queue.push_back('{access: access, serial: serial});
    serial++;
  endfunction

  // Expected lookup answers
  function automatic tri_e merge_expect(int k);
    MshrModel m = mshr[k];
    if (m.retiring || m.msg == REQ_ATOMIC_UNCACHED) begin
      return TRI_ANY;
    end
    if (m.slot_count == MSHR_SLOTS || m.installed_once || m.pushed != '0 || m.install_op_done ||
        m.grant_op_done || m.replay_started) begin
      return TRI_ZERO;
    end
    if (inst_valid && inst.id == mshr_id_t'(k)) begin
      return TRI_ZERO;
    end
    if (m.err_seen || m.beats == '1 || m.grant_seen) begin
      return TRI_ANY;
    end
    return TRI_ONE;
  endfunction

  function automatic string cam_stimulus();
    string text = $sformatf("lookup line %h (set %0d)", lookup_line, line_set(lookup_line));
    for (int k = 0; k < MSHRS; k++) begin
      if (mshr[k].active) begin
        text = {text, $sformatf("; mshr %0d line %h way %0d%s%s", k, mshr[k].line, mshr[k].way,
                                mshr[k].way_valid ? "" : "(none)", mshr[k].retiring ? " retiring" : "")};
      end
    end
    return text;
  endfunction

  // Check the lookup outputs for this cycle's line
  function automatic void check_cam();
    int        owner = -1;
    bit        owner_certain = 1'b0;
    way_mask_t must_set = '0;
    way_mask_t may_set = '0;
    tri_e      merge;

    // Retire whatever the design no longer shows
    if (!lookup_hit) begin
      for (int k = 0; k < MSHRS; k++) begin
        if (mshr[k].active && mshr[k].retiring && mshr[k].line == lookup_line) begin
          retire(k);
        end
      end
    end

    for (int k = 0; k < MSHRS; k++) begin
      if (!mshr[k].active) begin
        continue;
      end
      if (mshr[k].line == lookup_line) begin
        owner         = k;
        owner_certain = !mshr[k].retiring;
      end
      if (mshr[k].way_valid && line_set(mshr[k].line) == line_set(lookup_line)) begin
        may_set[mshr[k].way] = 1'b1;
        if (!mshr[k].retiring) begin
          must_set[mshr[k].way] = 1'b1;
        end
      end
    end

    if (owner < 0) begin
      check("lookup hit", cam_stimulus(), 128'(lookup_hit), 128'(0));
    end else if (owner_certain) begin
      check("lookup hit", cam_stimulus(), 128'(lookup_hit), 128'(1));
    end
    if (owner >= 0 && lookup_hit === 1'b1) begin
      check("lookup id", cam_stimulus(), 128'(lookup_id), 128'(owner));
      merge = merge_expect(owner);
      if (merge != TRI_ANY) begin
        check("merge_ok", {cam_stimulus(), " :: ", describe(owner)}, 128'(lookup_merge_ok),
              128'(merge == TRI_ONE));
      end
    end
    if ((reserved_ways & must_set) != must_set || (reserved_ways & ~may_set) != '0) begin
      fail("reserved ways", cam_stimulus(), $sformatf("%b (may also show %b)", must_set, may_set),
           $sformatf("%b", reserved_ways));
    end else begin
      pass();
    end
  endfunction

  // Retirement and completion
  function automatic void retire(int k);
    mshr[k].active        = 1'b0;
    mshr[k].retiring      = 1'b0;
    mshr[k].retired_cycle = cycle;
    last_progress         = cycle;
  endfunction

  function automatic void release_ids(int k);
    for (int i = 0; i < mshr[k].slot_count; i++) begin
      id_busy[mshr[k].slot[i].id] = 1'b0;
    end
  endfunction

  function automatic void mark_done(int k, bit send_ack, hold_e hold);
    MshrModel m = mshr[k];
    m.retiring   = 1'b1;
    m.done_cycle = cycle;
    release_ids(k);
    if (atomic_id >= 0 && atomic_id == k) begin
      atomic_id = -1;
    end
    if (send_ack && !m.early_ack) begin
      ack_expect.push_back('{txn: txn_id_t'(k), line: m.line, ready_cycle: cycle, hold: hold,
                             release_cycle: -1, ready_cycles_waited: 0, first_of_upgrade: 1'b0,
                             reported: 1'b0});
    end
  endfunction

  // A store is overlaid when every remaining boundary lies above it
  function automatic bit store_overlaid(MshrModel m, int index);
    if (!m.install_op_done || m.merge_cycle[index] >= m.install_start || m.boundary == '0) begin
      return 1'b0;
    end
    return lowest_bit(m.boundary) > index;
  endfunction

  function automatic bit store_may_skip(MshrModel m, int index);
    if (!m.install_op_done || m.merge_cycle[index] >= m.install_start) begin
      return 1'b0;
    end
    return highest_bit(m.boundary) > index;
  endfunction

  // A pending load can still be answered from the fill buffer
  function automatic bit may_answer(MshrModel m, int index);
    if (!is_read(m.slot[index])) begin
      return 1'b0;
    end
    return m.history[addr_dword(m.slot[index].addr)].size() != 0 && !covered(m, index);
  endfunction

  function automatic bit work_left(MshrModel m);
    for (int i = 0; i < m.slot_count; i++) begin
      case (m.status[i])
        SLOT_PENDING: begin
          if (!is_store(m.slot[i]) || !store_may_skip(m, i)) begin
            return 1'b1;
          end
        end
        SLOT_REPLAYING: return 1'b1;
        default: ;
      endcase
    end
    return 1'b0;
  endfunction

  function automatic void progress(int k);
    MshrModel m = mshr[k];
    int       store_index;
    bit       ready;
    if (!m.active || m.retiring) begin
      return;
    end

    // Uncached atomic
    if (m.msg == REQ_ATOMIC_UNCACHED) begin
      if (m.status[0] == SLOT_ANSWERED) begin
        mark_done(k, 1'b0, HOLD_NO);
      end
      return;
    end

    // Error fill
    if (m.fill_seen && m.beats == '1 && m.err_seen) begin
      ready = 1'b1;
      for (int i = 0; i < m.slot_count; i++) begin
        if (is_store(m.slot[i])) begin
          m.status[i] = SLOT_DROPPED;
        end else if (m.status[i] != SLOT_ANSWERED) begin
          ready = 1'b0;
        end
      end
      if (m.victim == VICTIM_EVICTING || m.victim == VICTIM_COPYING) begin
        ready = 1'b0;
      end
      if (ready) begin
        mark_done(k, 1'b1, m.lr_primary ? HOLD_EITHER : HOLD_NO);
      end
      return;
    end

    // Shared install with stores, first ACK
    if (m.shared_upgrade) begin
      if (!m.first_ack_expected && m.install_op_done && cycle > m.install_op_cycle) begin
        store_index = first_store(m);
        ready = 1'b1;
        for (int i = 0; i < store_index; i++) begin
          if (m.status[i] != SLOT_ANSWERED) begin
            ready = 1'b0;
          end
        end
        if (ready) begin
          m.first_ack_expected = 1'b1;
          ack_expect.push_back('{txn: txn_id_t'(k), line: m.line, ready_cycle: cycle,
                                 hold: HOLD_NO, release_cycle: -1, ready_cycles_waited: 0,
                                 first_of_upgrade: 1'b1, reported: 1'b0});
        end
      end
      return;
    end

    if ((m.install_op_done && cycle > m.install_op_cycle || m.grant_op_done) && !work_left(m)) begin
      for (int i = 0; i < m.slot_count; i++) begin
        if (m.status[i] == SLOT_PENDING) begin
          m.status[i] = SLOT_OVERLAID;
        end
      end
      if (m.lr_primary) begin
        mark_done(k, 1'b1, m.install_op_done ? HOLD_YES : HOLD_EITHER);
      end else begin
        mark_done(k, 1'b1, HOLD_NO);
      end
    end
  endfunction

  // Input events of this cycle, applied before the transfers are checked
  function automatic void apply_alloc(int k);
    MshrModel m = mshr[k];
    m.clear();
    m.active           = 1'b1;
    m.alloc_cycle      = cycle;
    m.line             = addr_line(alloc.access.addr);
    m.msg              = alloc.msg;
    m.way              = alloc.way;
    m.way_valid        = alloc.way_valid;
    m.line_state       = alloc.line_state;
    m.lr_primary       = alloc.access.op == OP_LR;
    m.slot[0]          = alloc.access;
    m.status[0]        = SLOT_PENDING;
    m.merge_cycle[0]   = cycle;
    m.slot_count       = 1;
    m.req_expected     = 1'b1;
    m.req_earliest     = cycle;
    m.waiting_response = 1'b1;
    m.victim           = (alloc.msg == REQ_READ_SHARED || alloc.msg == REQ_READ_UNIQUE) ?
        VICTIM_NEEDED : VICTIM_NONE;
    seen_allocs++;
    last_progress = cycle;
    if (last_grant_id == mshr_id_t'(k)) begin
      last_grant_replay = 1'b0;
    end
  endfunction

  function automatic void apply_merge(int k);
    MshrModel m = mshr[k];
    m.slot[m.slot_count]        = merge_access;
    m.status[m.slot_count]      = SLOT_PENDING;
    m.merge_cycle[m.slot_count] = cycle;
    m.slot_count++;
    seen_merges++;
    last_progress = cycle;
  endfunction

  function automatic void apply_evict_done();
    MshrModel m;
    string    stimulus;
    if (!evict_done) begin
      return;
    end
    m = mshr[evict_id];
    stimulus = $sformatf("evict result %s for mshr %0d", evict_result.name(), evict_id);
    if (!m.active || m.victim != VICTIM_EVICTING) begin
      fail("evict result without evict op", stimulus, "an evicting mshr", describe(int'(evict_id)));
      return;
    end
    case (evict_result)
      EVICT_EMPTY, EVICT_CLEAN: m.victim = VICTIM_OUT;
      EVICT_DIRTY: begin
        m.victim = VICTIM_COPYING;
        copy_queue.push_back('{cycle: cycle + 2 + $urandom_range(copy_latency_max),
                               set: line_set(m.line), way: m.way});
        seen_dirty++;
      end
      default: begin
        m.victim = VICTIM_NEEDED;
        seen_retries++;
      end
    endcase
    if (evict_result != EVICT_RETRY) begin
      array_state[line_set(m.line)][m.way] = ST_I;
    end
  endfunction

  function automatic void apply_copy_done();
    int k;
    if (!copy_done_valid) begin
      return;
    end
    k = find_by_way(copy_done.set, copy_done.way);
    if (k < 0 || mshr[k].victim != VICTIM_COPYING) begin
      fail("copy done without a copying victim", $sformatf("copy done set %0d way %0d",
           copy_done.set, copy_done.way), "a copying mshr", "none");
      return;
    end
    mshr[k].victim = VICTIM_OUT;
  endfunction

  function automatic void apply_replay_done();
    MshrModel m;
    int       index = -1;
    if (!replay_done) begin
      return;
    end
    m = mshr[replay_id];
    for (int i = 0; i < m.slot_count; i++) begin
      if (m.status[i] == SLOT_REPLAYING) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      fail("replay done without replay", $sformatf("replay done id %0d", replay_id),
           "a replaying slot", describe(int'(replay_id)));
      return;
    end
    m.status[index] = SLOT_REPLAYED;
    if (is_store(m.slot[index]) || m.slot[index].op == OP_AMO || m.slot[index].op == OP_LR) begin
      if (array_state[line_set(m.line)][m.way] == ST_E) begin
        array_state[line_set(m.line)][m.way] = ST_M;
      end
    end
  endfunction

  function automatic void apply_line_lost();
    MshrModel m;
    if (!line_lost) begin
      return;
    end
    m = mshr[line_lost_id];
    m.line_lost = 1'b1;
    array_state[line_set(m.line)][m.way] = ST_I;
    seen_lost++;
  endfunction

  function automatic void apply_release();
    if (!sc_done && !atomic_accept) begin
      return;
    end
    foreach (ack_expect[i]) begin
      if (ack_expect[i].hold != HOLD_NO && ack_expect[i].release_cycle < 0) begin
        ack_expect[i].release_cycle = cycle;
      end
    end
  endfunction

  // Late loads block the strict check of answers from a flit
  function automatic bit late_load_pending();
    for (int k = 0; k < MSHRS; k++) begin
      MshrModel m = mshr[k];
      if (!m.active || m.err_seen) begin
        continue;
      end
      for (int i = 0; i < m.slot_count; i++) begin
        if (m.status[i] == SLOT_PENDING && may_answer(m, i)) begin
          return 1'b1;
        end
      end
    end

    // Answers owed by error fills and uncached atomics use the same port
    for (int k = 0; k < MSHRS; k++) begin
      MshrModel m = mshr[k];
      if (m.active && m.msg == REQ_ATOMIC_UNCACHED && m.atomic_seen &&
          m.status[0] == SLOT_PENDING) begin
        return 1'b1;
      end
      if (m.active && m.err_seen) begin
        for (int i = 0; i < m.slot_count; i++) begin
          if (m.status[i] == SLOT_PENDING && !is_store(m.slot[i])) begin
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void apply_dat(output bit strict_answer, output int strict_mshr,
                                    output dword_t strict_dword);
    MshrModel m;
    int       k;
    strict_answer = 1'b0;
    strict_mshr   = -1;
    strict_dword  = '0;
    if (!dat_valid) begin
      return;
    end
    dat_flits_sent++;
    recent_dat.push_back(dat);
    if (recent_dat.size() > 2) begin
      void'(recent_dat.pop_front());
    end
    if (dat.txn >= TXN_ID_W'(MSHRS)) begin
      unexpected_windows.push_back(cycle);
      return;
    end
    k = int'(dat.txn);
    m = mshr[k];
    if (!m.active || m.retiring || !m.waiting_response || !m.req_sent ||
        cycle < m.req_cycle + 2) begin
      unexpected_windows.push_back(cycle);
      return;
    end
    last_progress = cycle;
    case (dat.msg)
      DAT_FILL: begin
        fill_flits_sent++;
        if (!late_load_pending() && !dat.err && !m.err_seen && rsp_ready) begin
          for (int i = 0; i < m.slot_count; i++) begin
            if (m.status[i] == SLOT_PENDING && m.slot[i].op == OP_LOAD && m.merge_cycle[i] < cycle &&
                addr_dword(m.slot[i].addr) == dat.beat && !same_dword_store_before(m, i) &&
                m.history[dat.beat].size() == 0) begin
              strict_answer = 1'b1;
              strict_mshr   = k;
              strict_dword  = dat.beat;
            end
          end
        end
        m.fill_seen   = 1'b1;
        m.grant_state = dat.state;
        m.beats[dat.beat] = 1'b1;
        m.beat_cycle[dat.beat] = cycle;
        m.history[dat.beat].push_back(dat.data);
        m.last_flit_cycle = cycle;
        if (dat.err && !m.err_seen) begin
          m.err_seen        = 1'b1;
          m.first_err_cycle = cycle;
          seen_error_fills++;
        end
        if (m.beats == '1) begin
          m.waiting_response = 1'b0;
          if (m.err_seen) begin
            fill_error_windows.push_back(m.first_err_cycle);
          end
        end
      end
      DAT_UPGRADE_GRANT: begin
        m.grant_seen       = 1'b1;
        m.waiting_response = 1'b0;
      end
      default: begin
        // An AtomicData with err answers with err and zero data and sets FILL_ERROR
        m.atomic_seen      = 1'b1;
        m.atomic_data      = dat.err ? '0 : dat.data;
        m.atomic_err       = dat.err;
        m.waiting_response = 1'b0;
        if (dat.err) begin
          fill_error_windows.push_back(cycle);
        end
      end
    endcase
  endfunction

  // Transfer checks
  function automatic void check_rsp(bit strict_answer, int strict_mshr, dword_t strict_dword);
    int       owner = -1;
    int       index = -1;
    MshrModel m;
    dword_t   dword;
    data_t    mask;
    bit       matched;
    string    stimulus;

    if (rsp_pending === 1'b1 && rsp_valid !== 1'b1) begin
      fail("late answer pending without a response", "rsp pending", "rsp valid", "no rsp valid");
    end
    if (!(rsp_valid && rsp_ready)) begin
      if (strict_answer) begin
        fail("load not answered from its DAT flit", {$sformatf("fill flit beat %0d, rsp ready :: ",
             strict_dword), describe(strict_mshr)}, "a response in the flit cycle", "none");
      end
      return;
    end
    for (int k = 0; k < MSHRS && owner < 0; k++) begin
      for (int i = 0; i < mshr[k].slot_count; i++) begin
        if (mshr[k].status[i] == SLOT_PENDING && mshr[k].slot[i].id == rsp.id) begin
          owner = k;
          index = i;
          break;
        end
      end
    end
    stimulus = $sformatf("response id %0d data %h err %0b", rsp.id, rsp.data, rsp.err);
    if (owner < 0) begin
      fail("response for no pending access", stimulus, "a pending load of an mshr", "none");
      return;
    end
    m = mshr[owner];
    stimulus = {stimulus, " :: ", describe(owner)};
    if (strict_answer && !(owner == strict_mshr &&
                           addr_dword(m.slot[index].addr) == strict_dword)) begin
      fail("load not answered from its DAT flit", stimulus,
           $sformatf("answer for mshr %0d dword %0d", strict_mshr, strict_dword),
           $sformatf("answer for mshr %0d slot %0d", owner, index));
    end
    dword = addr_dword(m.slot[index].addr);
    mask  = byte_mask(m.slot[index].strb);
    last_progress = cycle;

    if (m.msg == REQ_ATOMIC_UNCACHED) begin
      if (!m.atomic_seen) begin
        fail("atomic answered before AtomicData", stimulus, "AtomicData first", "response");
      end else begin
        check("atomic response data", stimulus, 128'(rsp.data), 128'(m.atomic_data));
        check("atomic response err", stimulus, 128'(rsp.err), 128'(m.atomic_err));
      end
    end else if (m.err_seen) begin
      check("error fill response err", stimulus, 128'(rsp.err), 128'(1));
      check("error fill response data", stimulus, 128'(rsp.data), 128'(0));
    end else begin
      if (!is_read(m.slot[index])) begin
        fail("non-load answered by the mshr", stimulus, "a replay", "a response");
      end else if (!m.beats[dword] && m.history[dword].size() == 0) begin
        fail("load answered before its dword arrived", stimulus, "dword present", "absent");
      end else if (covered(m, index)) begin
        fail("load answered past an older merged store", stimulus, "a replay after the store",
             "a response with fill data");
      end else begin
        matched = 1'b0;
        for (int j = 0; j < m.history[dword].size(); j++) begin
          if ((m.history[dword][j] & mask) == (rsp.data & mask)) begin
            matched = 1'b1;
          end
        end
        if (matched && !rsp.err) begin
          pass();
        end else begin
          fail("load response data", stimulus, $sformatf("err 0 data %h under mask %h",
               m.history[dword][$] & mask, mask), $sformatf("err %0b data %h", rsp.err,
               rsp.data & mask));
        end
      end
    end
    m.status[index]       = SLOT_ANSWERED;
    m.answer_cycle[index] = cycle;
    if (m.early_ack) begin
      id_busy[m.slot[index].id] = 1'b0;
    end
    if (m.beat_cycle[dword] == cycle && dat_valid) begin
      seen_flit_answers++;
    end else begin
      seen_late_answers++;
    end
  endfunction

  function automatic void check_bank_write();
    int       k;
    MshrModel m;
    dword_t   dword;
    string    stimulus;
    bit [MSHR_SLOTS:0] spec;
    bit [MSHR_SLOTS:0] fits;
    int       barrier_before;
    int       barrier_after;
    install_beat_t beat;
    if (!install_write) begin
      return;
    end
    beat     = install_write_beat;
    dword    = beat.row[DWORD_W-1:0];
    stimulus = $sformatf("bank write mshr %0d last %0b way %0d set %0d dword %0d data %h", beat.id,
                         beat.last, beat.way, beat.row[BANK_ROW_W-1-:SET_W], dword, beat.data);
    k = find_by_way(beat.row[BANK_ROW_W-1-:SET_W], beat.way);
    if (k < 0) begin
      fail("bank write to a way no mshr reserves", stimulus, "no write", "write");
      return;
    end
    check("install beat mshr", stimulus, 128'(beat.id), 128'(k));
    m = mshr[k];
    stimulus = {stimulus, " :: ", describe(k)};
    last_progress = cycle;
    if (m.beats != '1 || m.err_seen) begin
      fail("install before a complete good fill", stimulus, "8 good beats first",
           $sformatf("beats %h err %0b", m.beats, m.err_seen));
      return;
    end
    if (!(m.victim == VICTIM_OUT || m.victim == VICTIM_NONE)) begin
      fail("install before the victim is out", stimulus, "victim out first", m.victim.name());
    end
    if (m.written[dword]) begin
      fail("dword installed twice", stimulus, "one write per dword", "second write");
    end
    check("install last flag", stimulus, 128'(beat.last),
          128'((m.written | (8'b1 << dword)) == '1));

    // Work out which stores the install may overlay
    if (m.written == '0) begin
      m.install_start = cycle;
      barrier_before  = m.slot_count;
      barrier_after   = m.slot_count;
      for (int i = m.slot_count - 1; i >= 0; i--) begin
        if (m.merge_cycle[i] >= cycle || is_store(m.slot[i])) begin
          continue;
        end
        if (!(m.status[i] == SLOT_ANSWERED && m.answer_cycle[i] < cycle)) begin
          barrier_before = i;
        end
        if (m.status[i] != SLOT_ANSWERED) begin
          barrier_after = i;
        end
      end
      spec = '0;
      if (m.grant_state == ST_S) begin
        spec[0] = 1'b1;
      end else begin
        spec[barrier_before] = 1'b1;
        spec[barrier_after]  = 1'b1;
      end
      m.boundary = spec;
    end
    fits = '0;
    for (int b = 0; b <= MSHR_SLOTS; b++) begin
      if (m.boundary[b] && install_data(m, int'(dword), b) == beat.data) begin
        fits[b] = 1'b1;
      end
    end
    if (fits == '0) begin
      fail("install data", stimulus, $sformatf("%h (fill with stores of slots below %0d)",
           install_data(m, int'(dword), lowest_bit(m.boundary)), lowest_bit(m.boundary)),
           $sformatf("%h", beat.data));
    end else begin
      pass();
      m.boundary = fits;
    end
    m.written[dword] = 1'b1;
  endfunction

  function automatic string op_text(mshr_op_t value);
    return $sformatf("op %s id %0d set %0d way %0d tag %h state %s access [%s]", value.kind.name(),
                     value.id, value.set, value.way, value.tag, value.state.name(),
                     access_text(value.access));
  endfunction

  function automatic void check_replay(MshrModel m, string stimulus);
    int index = -1;
    if (!(m.install_op_done && !m.shared_upgrade) && !m.grant_op_done) begin
      fail("replay before install or grant op", stimulus, "install or grant op first", "replay");
      return;
    end
    for (int i = 0; i < m.slot_count; i++) begin
      if (m.slot[i] == op.access && m.status[i] == SLOT_PENDING) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      fail("replay of no pending access", stimulus, "a pending slot", "none");
      return;
    end
    if (index <= m.last_replay) begin
      fail("replays out of slot order", stimulus, $sformatf("a slot above %0d", m.last_replay),
           $sformatf("slot %0d", index));
    end

    // Every skipped slot must be done otherwise
    for (int j = m.last_replay + 1; j < index; j++) begin
      if (m.status[j] != SLOT_PENDING) begin
        continue;
      end
      if (is_store(m.slot[j])) begin
        if (!store_may_skip(m, j)) begin
          fail("store skipped by the replays", stimulus, $sformatf("replay of slot %0d first", j),
               $sformatf("replay of slot %0d", index));
        end else begin
          m.boundary &= ~boundary_below(j + 1);
          m.status[j] = SLOT_OVERLAID;
        end
      end else if (!may_answer(m, j)) begin
        fail("access skipped by the replays", stimulus, $sformatf("replay of slot %0d first", j),
             $sformatf("replay of slot %0d", index));
      end
    end
    if (is_store(m.slot[index]) && m.install_op_done && m.merge_cycle[index] < m.install_start) begin
      if (lowest_bit(m.boundary) > index) begin
        fail("overlaid store replayed", stimulus, "no replay of an overlaid store", "replay");
      end
      m.boundary &= boundary_below(index + 1);
    end
    m.status[index]  = SLOT_REPLAYING;
    m.last_replay    = index;
    m.replay_started = 1'b1;
    seen_replays++;
  endfunction

  function automatic void check_op();
    MshrModel m;
    string    stimulus;
    moesi_e   expected_state;
    bit       any_overlay;
    if (!(op_valid && op_ready)) begin
      s1_op_valid = 1'b0;
      return;
    end
    stimulus = op_text(op);
    s1_op_valid = 1'b1;
    s1_op       = op;
    last_progress = cycle;

    if (last_grant_replay && mshr[last_grant_id].active && !mshr[last_grant_id].retiring &&
        work_left(mshr[last_grant_id]) && !(op.kind == MOP_REPLAY && op.id == last_grant_id)) begin
      fail("replays not back to back", {stimulus, " :: ", describe(int'(last_grant_id))},
           $sformatf("next replay of mshr %0d", last_grant_id), op.kind.name());
    end
    last_grant_replay = op.kind == MOP_REPLAY;
    last_grant_id     = op.id;

    m = mshr[op.id];
    stimulus = {stimulus, " :: ", describe(int'(op.id))};
    if (!m.active) begin
      fail("op from a free mshr", stimulus, "no op", "op");
      return;
    end
    if (m.retiring) begin
      // A store kept for a boundary the data could not tell apart
      m.retiring = 1'b0;
      foreach (ack_expect[i]) begin
        if (ack_expect[i].txn == txn_id_t'(op.id) && ack_expect[i].line == m.line &&
            !ack_expect[i].first_of_upgrade) begin
          ack_expect.delete(i);
          break;
        end
      end
      for (int i = 0; i < m.slot_count; i++) begin
        if (m.status[i] == SLOT_OVERLAID && is_store(m.slot[i])) begin
          m.status[i] = SLOT_PENDING;
        end
      end
    end

    case (op.kind)
      MOP_EVICT: begin
        if (m.victim != VICTIM_NEEDED) begin
          fail("evict op not expected", stimulus, "no evict", $sformatf("evict, victim %s",
               m.victim.name()));
        end
        check("evict set", stimulus, 128'(op.set), 128'(line_set(m.line)));
        check("evict way", stimulus, 128'(op.way), 128'(m.way));
        m.victim = VICTIM_EVICTING;
      end
      MOP_INSTALL: begin
        if (m.written != '1 || !m.install_reported || m.install_op_done) begin
          fail("install op not expected", stimulus,
               "after 8 bank writes and the done pulse of the last, once",
               $sformatf("written %h, last done %0b", m.written, m.install_reported));
          return;
        end
        any_overlay = 1'b0;
        for (int i = 0; i < lowest_bit(m.boundary) && i < m.slot_count; i++) begin
          if (is_store(m.slot[i]) && m.merge_cycle[i] < m.install_start) begin
            any_overlay = 1'b1;
          end
        end
        expected_state = m.grant_state;
        if (m.grant_state == ST_E && any_overlay) begin
          expected_state = ST_M;
        end
        check("install set", stimulus, 128'(op.set), 128'(line_set(m.line)));
        check("install way", stimulus, 128'(op.way), 128'(m.way));
        check("install tag", stimulus, 128'(op.tag), 128'(line_tag(m.line)));
        if (!(op.state == expected_state || (m.grant_state == ST_E && op.state == ST_M &&
                                             highest_bit(m.boundary) > first_store(m)))) begin
          fail("install state", stimulus, expected_state.name(), op.state.name());
        end else begin
          pass();
        end
        if (any_overlay) begin
          seen_overlays++;
        end
        m.install_op_done  = 1'b1;
        m.install_op_cycle = cycle;
        m.installed_once   = 1'b1;
        m.shared_upgrade   = m.grant_state == ST_S && first_store(m) < m.slot_count;
        if (m.shared_upgrade) begin
          seen_shared_upgrades++;
        end
        array_tag[line_set(m.line)][m.way]   = line_tag(m.line);
        array_state[line_set(m.line)][m.way] = op.state;
      end
      MOP_GRANT: begin
        if (!m.grant_seen || m.grant_op_done) begin
          fail("grant op not expected", stimulus, "once after UpgradeGrant", "grant op");
        end
        check("grant set", stimulus, 128'(op.set), 128'(line_set(m.line)));
        check("grant way", stimulus, 128'(op.way), 128'(m.way));
        check("grant state", stimulus, 128'(op.state), 128'(ST_M));
        m.grant_op_done = 1'b1;
        array_state[line_set(m.line)][m.way] = ST_M;
      end
      default: check_replay(m, stimulus);
    endcase
  endfunction

  function automatic void check_req();
    MshrModel m;
    string    stimulus;
    int       k;
    if (!(req_valid && req_ready)) begin
      return;
    end
    k = int'(req.txn);
    stimulus = $sformatf("REQ %s txn %0d addr %h data_flit %0b last %0b", req.msg.name(),
                         req.txn, req.addr, req.data_flit, req.last);
    if (req.txn >= TXN_ID_W'(MSHRS)) begin
      fail("REQ with a txn outside the mshrs", stimulus, "txn 0 to 7", "other");
      return;
    end
    m = mshr[k];
    stimulus = {stimulus, " :: ", describe(k)};

    // Keep the model going after an Upgrade that overtakes its ACK
    if (m.active && m.shared_upgrade && m.first_ack_expected && req.msg == REQ_UPGRADE) begin
      fail("Upgrade before the ACK of the shared fill", stimulus, "ACK accepted first",
           "Upgrade with the ACK still owed");
      foreach (ack_expect[i]) begin
        if (ack_expect[i].first_of_upgrade && ack_expect[i].txn == req.txn) begin
          ack_expect[i].first_of_upgrade = 1'b0;
        end
      end
      start_upgrade(k);
    end
    if (!m.active || !m.req_expected || m.req_sent) begin
      fail("REQ not expected", stimulus, "no REQ", "REQ");
      return;
    end
    if (cycle < m.req_earliest) begin
      fail("Upgrade before the first ACK", stimulus, $sformatf("cycle %0d or later",
           m.req_earliest), $sformatf("cycle %0d", cycle));
    end
    last_progress = cycle;
    check("REQ msg", stimulus, 128'(req.msg), 128'(m.msg));
    check("REQ last", stimulus, 128'(req.last), 128'(1));
    check("REQ data_flit", stimulus, 128'(req.data_flit), 128'(0));
    if (m.msg == REQ_ATOMIC_UNCACHED) begin
      check("REQ dword address", stimulus, 128'(req.addr[PADDR_W-1:3]),
            128'(m.slot[0].addr[PADDR_W-1:3]));
      check("REQ strb", stimulus, 128'(req.strb), 128'(m.slot[0].strb));
      check("REQ data", stimulus, 128'(req.data), 128'(m.slot[0].data));
      check("REQ amo_fn", stimulus, 128'(req.amo_fn), 128'(m.slot[0].amo_fn));
    end else begin
      check("REQ line address", stimulus, 128'(req.addr), 128'({m.line, 6'b0}));
    end
    m.req_sent  = 1'b1;
    m.req_cycle = cycle;
    home_accept(k);
  endfunction

  // Shared install done, the same mshr now asks for ownership
  function automatic void start_upgrade(int k);
    mshr[k].msg              = REQ_UPGRADE;
    mshr[k].req_expected     = 1'b1;
    mshr[k].req_earliest     = cycle;
    mshr[k].req_sent         = 1'b0;
    mshr[k].shared_upgrade   = 1'b0;
    mshr[k].waiting_response = 1'b1;
    mshr[k].line_lost        = 1'b0;
    mshr[k].clear_response();
  endfunction

  function automatic void check_ack();
    int    index = -1;
    string stimulus;
    int    k;
    if (!(ack_valid && ack_ready)) begin
      return;
    end
    stimulus = $sformatf("ACK txn %0d line %h", ack.txn, ack.line);
    foreach (ack_expect[i]) begin
      if (ack_expect[i].txn == ack.txn && ack_expect[i].line == ack.line) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      if (ack.txn < TXN_ID_W'(MSHRS)) begin
        stimulus = {stimulus, " :: ", describe(int'(ack.txn))};
      end
      fail("ACK not expected", stimulus, "no ACK before retirement", "ACK");
      // Follow the design into retirement so one early ACK does not cascade
      k = int'(ack.txn);
      if (ack.txn < TXN_ID_W'(MSHRS) && mshr[k].active && mshr[k].line == ack.line &&
          !mshr[k].retiring) begin
        mshr[k].early_ack  = 1'b1;
        mshr[k].retiring   = 1'b1;
        mshr[k].done_cycle = cycle;
        if (atomic_id == k) begin
          atomic_id = -1;
        end
      end
      return;
    end
    last_progress = cycle;
    if (ack_expect[index].hold == HOLD_YES) begin
      seen_held_acks++;
      if (ack_expect[index].release_cycle < 0 && cycle < ack_expect[index].ready_cycle + HOLD_MIN)
      begin
        fail("held LR ACK sent early", stimulus,
             $sformatf("held until SC done, atomic accept or %0d cycles after cycle %0d",
                       LR_ACK_HOLD_CYCLES, ack_expect[index].ready_cycle),
             $sformatf("sent at cycle %0d", cycle));
      end else begin
        pass();
      end
    end else begin
      pass();
    end
    if (ack_expect[index].first_of_upgrade) begin
      k = int'(ack.txn);
      start_upgrade(k);
    end
    ack_expect.delete(index);
  endfunction

  // Timeouts on ACKs and retirement
  function automatic void check_deadlines();
    for (int i = 0; i < ack_expect.size(); i++) begin
      if (ack_ready) begin
        ack_expect[i].ready_cycles_waited++;
      end
      if (ack_expect[i].reported) begin
        continue;
      end
      if (ack_expect[i].hold == HOLD_NO && ack_expect[i].ready_cycles_waited > ACK_LIMIT ||
          ack_expect[i].hold != HOLD_NO &&
          ack_expect[i].ready_cycles_waited > ACK_LIMIT + LR_ACK_HOLD_CYCLES) begin
        fail("ACK missing", $sformatf("txn %0d line %h ready since cycle %0d", ack_expect[i].txn,
             ack_expect[i].line, ack_expect[i].ready_cycle), "ACK", "none");
        ack_expect[i].reported = 1'b1;
      end
    end
    for (int k = 0; k < MSHRS; k++) begin
      if (mshr[k].active && mshr[k].retiring && cycle - mshr[k].done_cycle > RETIRE_LIMIT) begin
        fail("mshr did not retire", describe(k), $sformatf("lookup miss within %0d cycles",
             RETIRE_LIMIT), "still hits");
        retire(k);
      end
    end
  endfunction

  // Error and event outputs
  function automatic void check_events();
    bit in_window;
    string stimulus = $sformatf("events %b errors %b", events, errors);
    if (events.mshr_full) begin
      full_pulses++;
      if (previous_possible_busy < MSHRS && count_active(1'b1) < MSHRS) begin
        fail("mshr_full without 8 busy mshrs", stimulus, "no pulse",
             $sformatf("pulse with %0d busy", count_active(1'b1)));
      end
    end
    if (events.fill_flit) begin
      fill_flit_pulses++;
    end
    if (events.load || events.store || events.load_hit || events.phased_load ||
        events.load_bank_read || events.snoop || events.snoop_filtered || events.snoop_data ||
        events.writeback || events.evict_clean) begin
      fail("event of another unit", stimulus, "only fill_flit, mshr_full or miss", "other event");
    end
    if (errors.evict_ack_error || errors.snoop_detached || errors.store_strobe) begin
      fail("error of another unit", stimulus, "only fill_error or dat_unexpected", "other error");
    end

    // Each pulse must fall in a window opened by its cause
    if (errors.fill_error) begin
      in_window = 1'b0;
      foreach (fill_error_windows[i]) begin
        if (cycle >= fill_error_windows[i] && cycle <= fill_error_windows[i] + 16) begin
          in_window = 1'b1;
        end
      end
      for (int k = 0; k < MSHRS; k++) begin
        if (mshr[k].err_seen && (mshr[k].active || cycle - mshr[k].retired_cycle < 16)) begin
          in_window = 1'b1;
          mshr[k].fill_error_pulsed = 1'b1;
        end
      end
      if (!in_window) begin
        fail("fill_error without an error fill", stimulus, "no pulse", "pulse");
      end
    end
    if (errors.dat_unexpected) begin
      in_window = 1'b0;
      foreach (unexpected_windows[i]) begin
        if (cycle >= unexpected_windows[i] && cycle <= unexpected_windows[i] + 2) begin
          in_window = 1'b1;
          unexpected_windows.delete(i);
          break;
        end
      end
      if (!in_window) begin
        foreach (recent_dat[i]) begin
          stimulus = {stimulus, $sformatf(" | flit %s txn %0d beat %0d :: %s",
                                          recent_dat[i].msg.name(), recent_dat[i].txn,
                                          recent_dat[i].beat,
                                          recent_dat[i].txn < TXN_ID_W'(MSHRS) ?
                                          describe(int'(recent_dat[i].txn)) : "")};
        end
        fail("dat_unexpected without an unexpected flit", stimulus, "no pulse", "pulse");
      end else begin
        pass();
      end
    end
    foreach (unexpected_windows[i]) begin
      if (cycle > unexpected_windows[i] + 2) begin
        fail("unexpected DAT flit not flagged", $sformatf("flit at cycle %0d",
             unexpected_windows[i]), "dat_unexpected within 2 cycles", "none");
        unexpected_windows.delete(i);
        break;
      end
    end
    while (fill_error_windows.size() != 0 && cycle > fill_error_windows[0] + 64) begin
      void'(fill_error_windows.pop_front());
    end
  endfunction

  // Flop outputs against the state before this cycle's events
  function automatic void check_flops();
    int   sure = count_active(1'b0);
    int   possible = count_active(1'b1);
    tri_e free_now;
    tri_e empty_now;
    tri_e busy_now;
    string stimulus = $sformatf("%0d mshrs busy, %0d retiring, %0d ACKs owed", sure,
                                possible - sure, ack_expect.size());

    free_now = sure == MSHRS ? TRI_ZERO : possible < MSHRS ? TRI_ONE : TRI_ANY;
    if (free_now == TRI_ZERO) begin
      check("free with 8 busy mshrs", stimulus, 128'(mshr_free), 128'(0));
    end else begin
      check_tri("free", stimulus, mshr_free, free_now, previous_free);
    end

    busy_now = sure != 0 ? TRI_ONE : possible == 0 ? TRI_ZERO : TRI_ANY;
    check_tri("core busy", stimulus, core_busy, busy_now, previous_busy);

    if (sure != 0 || held_ack_pending()) begin
      empty_now = TRI_ZERO;
    end else if (possible == 0 && ack_expect.size() == 0) begin
      empty_now = TRI_ONE;
    end else begin
      empty_now = TRI_ANY;
    end
    check_tri("lsu empty", stimulus, lsu_empty, empty_now, previous_empty);
    check_tri("pwr empty", stimulus, pwr_empty, empty_now, previous_empty);
    check("empty outputs agree", stimulus, 128'(lsu_empty), 128'(pwr_empty));

    // The clock gate must stay open while work or a held ACK remains
    if (previous_empty == TRI_ZERO && empty_now == TRI_ZERO) begin
      check("pwr busy", stimulus, 128'(pwr_busy), 128'(1));
    end

    previous_free  = free_now;
    previous_busy  = busy_now;
    previous_empty = empty_now;
    if (possible == MSHRS) begin
      full_cycles_seen++;
    end
  endfunction

  // Home agent
  function automatic void home_accept(int k);
    HomeJob   j = job[k];
    MshrModel m = mshr[k];
    j.active      = 1'b1;
    j.started     = 1'b0;
    j.held        = !home_auto;
    j.start_cycle = cycle + 2 + $urandom_range(fill_latency_max);
    j.force_state = 1'b0;
    j.force_err   = 1'b0;
    j.flits_allowed = DWORDS;
    j.order.delete();
    if (m.msg == REQ_ATOMIC_UNCACHED) begin
      j.msg = DAT_ATOMIC_DATA;
    end
  endfunction

  function automatic void home_start(int k);
    HomeJob   j = job[k];
    MshrModel m = mshr[k];
    dword_t   beat;
    j.started = 1'b1;
    for (int d = 0; d < DWORDS; d++) begin
      j.data[d] = {$urandom, $urandom};
    end
    case (m.msg)
      REQ_ATOMIC_UNCACHED: begin
        j.msg      = DAT_ATOMIC_DATA;
        j.err_mask = ($urandom_range(99) < err_pct) ? 8'h01 : 8'h00;
        j.order.push_back(3'd0);
        j.state = ST_I;
      end
      REQ_UPGRADE: begin
        if (m.line_lost || (line_lost && int'(line_lost_id) == k)) begin
          j.msg   = DAT_FILL;
          j.state = $urandom_range(1) != 0 ? ST_M : ST_E;
        end else begin
          j.msg   = DAT_UPGRADE_GRANT;
          j.state = ST_M;
          j.order.push_back(3'd0);
        end
        j.err_mask = '0;
      end
      REQ_READ_SHARED: begin
        j.msg   = DAT_FILL;
        j.state = $urandom_range(1) != 0 ? ST_S : ST_E;
      end
      default: begin
        j.msg   = DAT_FILL;
        j.state = $urandom_range(1) != 0 ? ST_M : ST_E;
      end
    endcase
    if (j.msg == DAT_FILL) begin
      j.err_mask = '0;
      if ($urandom_range(99) < err_pct) begin
        j.err_mask = !partial_error_fills || ($urandom_range(1) != 0) ? 8'hFF : 8'($urandom_range(255));
        if (j.err_mask == '0) begin
          j.err_mask = 8'h80;
        end
      end
      // Shuffle the beats
      for (int d = 0; d < DWORDS; d++) begin
        j.order.push_back(dword_t'(d));
      end
      for (int d = DWORDS - 1; d > 0; d--) begin
        int other = $urandom_range(d);
        beat = j.order[d];
        j.order[d] = j.order[other];
        j.order[other] = beat;
      end
    end
    if (j.force_state) begin
      j.state = j.forced_state;
    end
    if (j.force_err) begin
      j.err_mask = j.forced_err_mask;
    end
  endfunction

  function automatic void drive_dat();
    int candidates[$];
    int k;
    int free_ids[$];
    int lowest;
    HomeJob j;
    dword_t beat;
    dat_valid = 1'b0;
    dat       = '0;
    if (forced_dat.size() != 0) begin
      dat_valid = 1'b1;
      dat       = forced_dat.pop_front();
      return;
    end
    for (int i = 0; i < MSHRS; i++) begin
      j = job[i];
      if (!j.active || j.held || cycle < j.start_cycle) begin
        continue;
      end
      if (!j.started) begin
        home_start(i);
      end
      if (j.flits_allowed > 0 && j.order.size() != 0) begin
        candidates.push_back(i);
      end
    end
    if (candidates.size() != 0 && $urandom_range(99) < dat_pct) begin
      k = candidates[$urandom_range(candidates.size() - 1)];
      j = job[k];
      beat = j.order.pop_front();
      j.flits_allowed--;
      dat_valid = 1'b1;
      dat.msg   = j.msg;
      dat.txn   = txn_id_t'(k);
      dat.beat  = beat;
      dat.state = j.state;
      dat.err   = j.err_mask[beat];
      dat.data  = j.data[beat];
      if (j.order.size() == 0) begin
        j.active = 1'b0;
      end
      return;
    end

    // Stray flit for a free mshr other than the next one to allocate, or for a busy one whose
    // REQ flit has not left the fabric port yet
    if ($urandom_range(999) < unexpected_pct) begin
      lowest = lowest_free();
      for (int i = 0; i < MSHRS; i++) begin
        if (!mshr[i].active && i != lowest && !job[i].active) begin
          free_ids.push_back(i);
        end
        if (mshr[i].active && !mshr[i].retiring && mshr[i].req_expected && !job[i].active &&
            (!mshr[i].req_sent || cycle < mshr[i].req_cycle + 2)) begin
          free_ids.push_back(i);
        end
      end
      if (free_ids.size() != 0) begin
        dat_valid = 1'b1;
        dat.msg   = $urandom_range(1) != 0 ? DAT_FILL : DAT_UPGRADE_GRANT;
        if (!AMO_EN && $urandom_range(2) == 0) begin
          dat.msg = DAT_ATOMIC_DATA;
        end
        dat.txn   = txn_id_t'(free_ids[$urandom_range(free_ids.size() - 1)]);
        dat.beat  = dword_t'($urandom_range(7));
        dat.state = ST_E;
        dat.data  = {$urandom, $urandom};
      end
    end
  endfunction

  // Arrays agent
  // The install write queue takes every push, writes its head into the bank when the bank is
  // free (a random stall otherwise) and reports each write with a done pulse in the next cycle.
  function automatic void drive_install_done();
    if (install_done_next) begin
      inst_done_valid = 1'b1;
      inst_done       = install_done_beat;
      if (install_done_beat.last) begin
        mshr[install_done_beat.id].install_reported = 1'b1;
      end
    end
  endfunction

  function automatic void write_install_queue();
    install_queue_before = install_queue.size();
    if (install_queue_before >= INSTALL_SLOTS) begin
      seen_queue_full++;
    end

    // Stall the bank now and then for a few cycles, so that the queue fills up
    if (install_stall > 0) begin
      install_stall--;
    end else if (arr_ready_pct < 100 && percent(2)) begin
      install_stall = $urandom_range(12, 1);
    end
    install_write = install_queue.size() != 0 && install_stall == 0 && percent(arr_ready_pct);
    install_done_next    = install_write;
    if (install_write) begin
      install_write_beat     = install_queue.pop_front();
      install_done_beat.id   = install_write_beat.id;
      install_done_beat.last = install_write_beat.last;
    end
  endfunction

  function automatic void push_install_queue();
    string stimulus;
    if (!inst_valid) begin
      return;
    end
    stimulus = $sformatf("install push mshr %0d last %0b way %0d set %0d dword %0d", inst.id,
                         inst.last, inst.way, inst.row[BANK_ROW_W-1-:SET_W],
                         inst.row[DWORD_W-1:0]);
    if (install_queue_before >= INSTALL_SLOTS) begin
      fail("push into a full install write queue", stimulus,
           $sformatf("at most %0d beats queued", INSTALL_SLOTS),
           $sformatf("%0d queued", install_queue_before));
    end else begin
      pass();
    end
    if (mshr[inst.id].active) begin
      mshr[inst.id].pushed[inst.row[DWORD_W-1:0]] = 1'b1;
    end
    install_queue.push_back(inst);
    last_progress = cycle;
  endfunction

  // Pipeline agent
  function automatic void drive_s1_result();
    MshrModel m;
    moesi_e   state;
    if (!s1_op_valid) begin
      return;
    end
    m = mshr[s1_op.id];
    case (s1_op.kind)
      MOP_EVICT: begin
        evict_done = 1'b1;
        evict_id   = s1_op.id;
        state      = array_state[s1_op.set][s1_op.way];
        if ($urandom_range(99) < retry_pct) begin
          evict_result = EVICT_RETRY;
        end else if (state == ST_I) begin
          evict_result = EVICT_EMPTY;
        end else if (state_dirty(state)) begin
          evict_result = EVICT_DIRTY;
        end else begin
          evict_result = EVICT_CLEAN;
        end
        lookup_line = {array_tag[s1_op.set][s1_op.way], s1_op.set};
      end
      MOP_REPLAY: begin
        replay_done = 1'b1;
        replay_id   = s1_op.id;
        lookup_line = addr_line(s1_op.access.addr);
      end
      default: lookup_line = m.line;
    endcase
  endfunction

  function automatic void drive_copy_done();
    if (copy_queue.size() != 0 && copy_queue[0].cycle <= cycle) begin
      copy_done_valid = 1'b1;
      copy_done.set   = copy_queue[0].set;
      copy_done.way   = copy_queue[0].way;
      void'(copy_queue.pop_front());
    end
  endfunction

  // The home holds a granted line until its ACK, so only an Upgrade waiting for its answer loses it
  function automatic int lost_candidate();
    int list[$];
    for (int k = 0; k < MSHRS; k++) begin
      if (mshr[k].active && !mshr[k].retiring && mshr[k].msg == REQ_UPGRADE && !mshr[k].line_lost
          && mshr[k].waiting_response && !(job[k].active && job[k].started) &&
          !(mshr[k].req_sent && !job[k].active)) begin
        list.push_back(k);
      end
    end
    if (list.size() == 0) begin
      return -1;
    end
    return list[$urandom_range(list.size() - 1)];
  endfunction

  function automatic int retiring_candidate();
    int list[$];
    for (int k = 0; k < MSHRS; k++) begin
      if (mshr[k].active && mshr[k].retiring) begin
        list.push_back(k);
      end
    end
    if (list.size() == 0) begin
      return -1;
    end
    return list[$urandom_range(list.size() - 1)];
  endfunction

  function automatic bit blocked_by_retiring(int candidate);
    for (int k = 0; k < candidate; k++) begin
      if (mshr[k].active && mshr[k].retiring) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int array_lookup(line_addr_t line);
    for (int w = 0; w < WAYS; w++) begin
      if (array_state[line_set(line)][w] != ST_I && array_tag[line_set(line)][w] == line_tag(line))
      begin
        return w;
      end
    end
    return -1;
  endfunction

  // Decide what the S1 op does with the lookup answer
  function automatic void decide_core_op();
    access_t access;
    line_addr_t line;
    int      hit_way;
    int      candidate;
    int      free_ways[$];
    way_t    victim;
    bit      reserved_hit;
    if (probing || core_queue.size() == 0) begin
      return;
    end
    access = core_queue[0].access;
    line   = addr_line(access.addr);

    if (lookup_hit) begin
      // Stay away from the first install write, where merge_ok may still be high
      if (lookup_merge_ok && (access.op == OP_LOAD || access.op == OP_STORE) &&
          merge_expect(int'(lookup_id)) == TRI_ONE) begin
        merge_valid  = 1'b1;
        merge_id     = lookup_id;
        merge_access = access;
        void'(core_queue.pop_front());
      end
      return;
    end

    hit_way = array_lookup(line);
    reserved_hit = hit_way >= 0 && reserved_ways[hit_way];
    if (access.op == OP_AMO && !AMO_EN) begin
      hit_way = -1;
    end else if (hit_way >= 0) begin
      if (access.op == OP_LOAD) begin
        id_busy[access.id] = 1'b0;
        void'(core_queue.pop_front());
        return;
      end
      if (reserved_hit) begin
        return;
      end
      if (state_unique(array_state[line_set(line)][hit_way])) begin
        array_state[line_set(line)][hit_way] = ST_M;
        id_busy[access.id] = 1'b0;
        void'(core_queue.pop_front());
        return;
      end
    end

    candidate = lowest_free();
    if (!mshr_free || candidate < 0 || blocked_by_retiring(candidate)) begin
      return;
    end
    alloc.access     = access;
    alloc.line_state = ST_I;
    alloc.way_valid  = 1'b1;
    alloc.way        = '0;
    if (access.op == OP_AMO && !AMO_EN) begin
      alloc.msg       = REQ_ATOMIC_UNCACHED;
      alloc.way_valid = 1'b0;
    end else if (hit_way >= 0) begin
      alloc.msg        = REQ_UPGRADE;
      alloc.way        = way_t'(hit_way);
      alloc.line_state = array_state[line_set(line)][hit_way];
    end else begin
      alloc.msg = access.op == OP_LOAD ? REQ_READ_SHARED : REQ_READ_UNIQUE;
      for (int w = 0; w < WAYS; w++) begin
        if (!reserved_ways[w]) begin
          free_ways.push_back(w);
        end
      end
      if (free_ways.size() == 0) begin
        return;
      end
      victim    = way_t'(free_ways[$urandom_range(free_ways.size() - 1)]);
      alloc.way = victim;
    end
    alloc_valid = 1'b1;
    void'(core_queue.pop_front());
  endfunction

  task automatic clear_inputs();
    alloc_valid     = 1'b0;
    alloc           = '0;
    merge_valid     = 1'b0;
    merge_id        = '0;
    merge_access    = '0;
    evict_done      = 1'b0;
    evict_id        = '0;
    evict_result    = EVICT_EMPTY;
    replay_done     = 1'b0;
    replay_id       = '0;
    line_lost       = 1'b0;
    line_lost_id    = '0;
    sc_done         = 1'b0;
    atomic_accept   = 1'b0;
    copy_done_valid = 1'b0;
    copy_done       = '0;
    dat_valid       = 1'b0;
    dat             = '0;
    inst_done_valid = 1'b0;
    inst_done       = '0;
  endtask

  function automatic bit percent(int value);
    return $urandom_range(99) < value;
  endfunction

  // One clock of every agent and every check
  task automatic run_cycle();
    bit     strict_answer;
    int     strict_mshr;
    dword_t strict_dword;
    int     candidate;
    int     alloc_id;
    bit     s1_busy;
    bit     head_atomic;
    bit     presented;
    int     head_serial;

    clear_inputs();
    lookup_line = pool_line($urandom_range(POOL_SETS - 1), $urandom_range(POOL_TAGS - 1));
    probing     = 1'b0;

    // S1 results of the op granted last cycle
    s1_busy = s1_op_valid;
    drive_s1_result();
    drive_copy_done();
    drive_install_done();

    // Snoop op that takes the line of an Upgrade
    if (!s1_busy) begin
      candidate = lost_request >= 0 ? lost_request : (percent(lost_pct) ? lost_candidate() : -1);
      if (candidate >= 0 && mshr[candidate].active && !mshr[candidate].retiring) begin
        line_lost    = 1'b1;
        line_lost_id = mshr_id_t'(candidate);
        lookup_line  = mshr[candidate].line;
        s1_busy      = 1'b1;
        lost_request = -1;
      end
    end

    // Atomics wait for an idle mshr file
    if (sc_countdown > 0) begin
      sc_countdown--;
      if (sc_countdown == 0) begin
        sc_done = 1'b1;
      end
    end
    head_atomic = core_queue.size() != 0 && core_queue[0].access.op inside {OP_LR, OP_AMO, OP_SC};
    if (head_atomic && !atomic_accepted && atomic_id < 0 && core_busy === 1'b0 &&
        count_active(1'b1) == 0 && sc_countdown == 0) begin
      atomic_accept   = 1'b1;
      atomic_accepted = 1'b1;
    end else if (head_atomic && core_queue[0].access.op == OP_SC && atomic_accepted) begin
      sc_countdown    = 2;
      atomic_accepted = 1'b0;
      id_busy[core_queue[0].access.id] = 1'b0;
      void'(core_queue.pop_front());
      head_atomic = 1'b0;
    end

    drive_dat();

    op_ready     = percent(op_ready_pct);
    req_ready    = percent(req_ready_pct);
    ack_ready    = percent(ack_ready_pct);
    write_install_queue();
    rsp_ready    = percent(rsp_ready_pct);

    // Probe a retiring mshr or present the next core op
    presented = 1'b0;
    if (!s1_busy) begin
      candidate = retiring_candidate();
      if (probe_request) begin
        probing     = 1'b1;
        lookup_line = probe_line;
      end else if (candidate >= 0 && (core_queue.size() == 0 || percent(40) ||
                                      blocked_by_retiring(lowest_free()))) begin
        probing     = 1'b1;
        lookup_line = mshr[candidate].line;
      end else if (core_queue.size() != 0 && atomic_id < 0 && core_queue[0].access.op != OP_SC &&
                   (!head_atomic || atomic_accepted)) begin
        presented   = 1'b1;
        lookup_line = addr_line(core_queue[0].access.addr);
      end else begin
        probing = 1'b1;
      end
    end else begin
      probing = 1'b1;
    end

    #1;
    check_cam();
    if (probe_request && probing && !s1_busy) begin
      check("reserved ways", $sformatf("probe of line %h :: %s", probe_line, cam_stimulus()),
            128'(reserved_ways), 128'(probe_expected));
      probe_request = 1'b0;
    end
    if (presented) begin
      head_serial = core_queue[0].serial;
      decide_core_op();
      if (head_atomic && (alloc_valid || core_queue.size() == 0 ||
                          core_queue[0].serial != head_serial)) begin
        atomic_accepted = 1'b0;
        if (alloc_valid) begin
          atomic_id = lowest_free();
        end
      end
    end
    #1;

    // Flops first, then this cycle's events, then the transfers
    check_flops();
    alloc_id = -1;
    if (alloc_valid) begin
      alloc_id = lowest_free();
      apply_alloc(alloc_id);
    end
    if (merge_valid) begin
      apply_merge(int'(merge_id));
    end
    apply_evict_done();
    apply_copy_done();
    apply_replay_done();
    apply_line_lost();
    apply_release();
    apply_dat(strict_answer, strict_mshr, strict_dword);
    check_rsp(strict_answer, strict_mshr, strict_dword);
    check_bank_write();
    push_install_queue();
    check_op();
    check_ack();
    check_req();
    check_events();
    for (int k = 0; k < MSHRS; k++) begin
      progress(k);
    end
    check_deadlines();
    previous_possible_busy = count_active(1'b1);
    if (verbose) begin
      $display("cycle %0d lookup %h alloc %0b merge %0b op %0b/%0b %s dat %0b %s beat %0d txn %0d rsp %0b/%0b wr %0b/%0b req %0b/%0b ack %0b/%0b",
               cycle, lookup_line, alloc_valid, merge_valid, op_valid, op_ready, op.kind.name(),
               dat_valid, dat.msg.name(), dat.beat, dat.txn, rsp_valid, rsp_ready, inst_valid,
               install_write, req_valid, req_ready, ack_valid, ack_ready);
    end
    cycle++;
  endtask

  // The agents run once per clock in their own process, so the tests only wait
  initial begin
    agents_on = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      if (agents_on) begin
        run_cycle();
      end
    end
  end

  task automatic tick();
    @(negedge clk);
  endtask

  task automatic run_until_idle(int limit);
    int start = cycle;
    while (cycle - start < limit) begin
      if (core_queue.size() == 0 && count_active(1'b1) == 0 && ack_expect.size() == 0 &&
          copy_queue.size() == 0 && forced_dat.size() == 0 && sc_countdown == 0) begin
        break;
      end
      tick();
    end
    if (cycle - start >= limit) begin
      fail("work did not finish", $sformatf("%0d ops queued, %0d ACKs owed", core_queue.size(),
           ack_expect.size()), "idle", "busy");
      for (int k = 0; k < MSHRS; k++) begin
        if (mshr[k].active) begin
          $display("  %s", describe(k));
        end
      end
    end
    repeat (3) tick();
    check("idle empty", "all work done", 128'(lsu_empty), 128'(1));
    check("idle free", "all work done", 128'(mshr_free), 128'(1));
    check("idle core busy", "all work done", 128'(core_busy), 128'(0));
  endtask

  task automatic run_cycles(int count);
    repeat (count) tick();
  endtask

  task automatic wait_req(int k, int limit);
    int start = cycle;
    while (!(mshr[k].active && mshr[k].req_sent) && cycle - start < limit) begin
      tick();
    end
    if (!(mshr[k].active && mshr[k].req_sent)) begin
      fail("REQ missing", describe(k), "REQ", "none");
    end
  endtask

  // Release a held home response, optionally with a given state and error mask
  task automatic release_job(int k, moesi_e state, bit [7:0] err_mask, int flits);
    int start = cycle;
    while (!job[k].active && cycle - start < 100) begin
      tick();
    end
    if (!job[k].active) begin
      fail("home never saw the request", describe(k), "REQ accepted", "none");
      return;
    end
    if (state != ST_I) begin
      job[k].force_state  = 1'b1;
      job[k].forced_state = state;
    end
    job[k].force_err       = 1'b1;
    job[k].forced_err_mask = err_mask;
    job[k].flits_allowed   = flits;
    job[k].held            = 1'b0;
    job[k].start_cycle     = cycle > mshr[k].req_cycle + 2 ? cycle : mshr[k].req_cycle + 2;
  endtask

  task automatic allow_flits(int k, int flits);
    job[k].flits_allowed += flits;
  endtask

  task automatic set_knobs_directed();
    op_ready_pct     = 100;
    req_ready_pct    = 100;
    ack_ready_pct    = 100;
    arr_ready_pct    = 100;
    rsp_ready_pct    = 100;
    dat_pct          = 100;
    retry_pct        = 0;
    lost_pct         = 0;
    err_pct          = 0;
    unexpected_pct   = 0;
    fill_latency_max = 4;
    copy_latency_max = 12;
    home_auto        = 1'b0;
  endtask

  task automatic do_reset();
    clear_inputs();
    op_ready     = 1'b0;
    req_ready    = 1'b0;
    ack_ready    = 1'b0;
    install_write     = 1'b0;
    install_done_next = 1'b0;
    install_stall     = 0;
    rsp_ready    = 1'b0;
    lookup_line  = '0;
    @(negedge clk);
    agents_on    = 1'b0;
    clear_inputs();
    rst_n        = 1'b0;
    for (int k = 0; k < MSHRS; k++) begin
      mshr[k].clear();
      job[k].active = 1'b0;
    end
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        array_state[s][w] = ST_I;
        array_tag[s][w]   = '0;
      end
    end
    for (int i = 0; i < CORE_IDS; i++) begin
      id_busy[i] = 1'b0;
    end
    ack_expect.delete();
    install_queue.delete();
    copy_queue.delete();
    core_queue.delete();
    forced_dat.delete();
    fill_error_windows.delete();
    unexpected_windows.delete();
    s1_op_valid       = 1'b0;
    last_grant_replay = 1'b0;
    atomic_id         = -1;
    atomic_accepted   = 1'b0;
    sc_countdown      = 0;
    lost_request      = -1;
    probe_request     = 1'b0;
    previous_free     = TRI_ONE;
    previous_empty    = TRI_ONE;
    previous_busy     = TRI_ZERO;
    previous_possible_busy = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    last_progress = cycle;
    agents_on     = 1'b1;
    check("reset free", "after reset", 128'(mshr_free), 128'(1));
    check("reset empty", "after reset", 128'(lsu_empty), 128'(1));
    check("reset op valid", "after reset", 128'(op_valid), 128'(0));
    check("reset REQ valid", "after reset", 128'(req_valid), 128'(0));
    check("reset ACK valid", "after reset", 128'(ack_valid), 128'(0));
    check("reset install push valid", "after reset", 128'(inst_valid), 128'(0));
    check("reset rsp pending", "after reset", 128'(rsp_pending), 128'(0));
    @(negedge clk);
  endtask

  function automatic void preload(line_addr_t line, int way, moesi_e state);
    array_tag[line_set(line)][way]   = line_tag(line);
    array_state[line_set(line)][way] = state;
  endfunction

  // Directed cases
  task automatic test_load_miss();
    line_addr_t line = pool_line(0, 0);
    test_name = "one load miss";
    $display("test %s", test_name);
    do_reset();
    set_knobs_directed();
    push_core(make_access(OP_LOAD, line, 3'd5, 8'hFF, '0));
    wait_req(0, 20);
    check("load miss msg", describe(0), 128'(mshr[0].msg), 128'(REQ_READ_SHARED));
    release_job(0, ST_E, 8'h00, DWORDS);
    run_until_idle(400);
    check("load answered from its flit", "one load miss", 128'(seen_flit_answers != 0), 128'(1));
  endtask

  task automatic test_merged_order();
    line_addr_t line = pool_line(0, 1);
    test_name = "merged load, store, load";
    $display("test %s", test_name);
    do_reset();
    set_knobs_directed();
    push_core(make_access(OP_LOAD, line, 3'd0, 8'hFF, '0));
    push_core(make_access(OP_LOAD, line, 3'd1, 8'h0F, '0));
    push_core(make_access(OP_STORE, line, 3'd2, 8'hFF, 64'h1111_2222_3333_4444));
    push_core(make_access(OP_LOAD, line, 3'd2, 8'hFF, '0));
    wait_req(0, 20);
    run_cycles(4);
    check("four slots merged", describe(0), 128'(mshr[0].slot_count), 128'(4));
    release_job(0, ST_E, 8'h00, DWORDS);
    run_until_idle(400);

    // Store, load, store to one dword behind a load of another dword
    test_name = "store load store to one dword";
    $display("test %s", test_name);
    line = pool_line(0, 2);
    push_core(make_access(OP_LOAD, line, 3'd3, 8'hFF, '0));
    push_core(make_access(OP_STORE, line, 3'd6, 8'h0F, 64'h0000_0000_AAAA_AAAA));
    push_core(make_access(OP_LOAD, line, 3'd6, 8'hFF, '0));
    push_core(make_access(OP_STORE, line, 3'd6, 8'hFF, 64'hBBBB_BBBB_BBBB_BBBB));
    wait_req(0, 20);
    run_cycles(5);
    check("four slots merged", describe(0), 128'(mshr[0].slot_count), 128'(4));
    release_job(0, ST_M, 8'h00, DWORDS);
    run_until_idle(400);
    check("overlay of the older store seen", "store load store", 128'(seen_overlays != 0),
          128'(1));
  endtask

  task automatic test_shared_upgrade(bit lose);
    line_addr_t line = pool_line(1, 0);
    int         start;
    test_name = lose ? "shared fill, line lost before grant" : "shared fill with merged store";
    $display("test %s", test_name);
    do_reset();
    set_knobs_directed();
    push_core(make_access(OP_LOAD, line, 3'd0, 8'hFF, '0));
    push_core(make_access(OP_STORE, line, 3'd1, 8'hF0, 64'hCAFE_F00D_0000_0000));
    push_core(make_access(OP_LOAD, line, 3'd1, 8'hFF, '0));
    push_core(make_access(OP_LOAD, line, 3'd4, 8'hFF, '0));
    wait_req(0, 20);
    run_cycles(5);
    release_job(0, ST_S, 8'h00, DWORDS);

    // Wait for the Upgrade
    start = cycle;
    while (!(mshr[0].msg == REQ_UPGRADE && mshr[0].req_sent) && cycle - start < 300) begin
      tick();
    end
    check("Upgrade after the shared fill", describe(0), 128'(mshr[0].msg == REQ_UPGRADE &&
          mshr[0].req_sent), 128'(1));
    if (lose) begin
      run_cycles(2);
      lost_request = 0;
      run_cycles(2);
      check("line lost seen", describe(0), 128'(mshr[0].line_lost), 128'(1));
      release_job(0, ST_M, 8'h00, DWORDS);
    end else begin
      release_job(0, ST_M, 8'h00, 1);
    end
    run_until_idle(600);
  endtask

  task automatic test_upgrade_lost();
    line_addr_t line = pool_line(2, 0);
    line_addr_t other = pool_line(2, 1);
    test_name = "upgrade loses its line";
    $display("test %s", test_name);
    do_reset();
    set_knobs_directed();
    preload(line, 2, ST_S);
    push_core(make_access(OP_STORE, line, 3'd3, 8'hFF, 64'h0123_4567_89AB_CDEF));
    wait_req(0, 20);
    check("store to S line sends Upgrade", describe(0), 128'(mshr[0].msg), 128'(REQ_UPGRADE));
    lost_request = 0;
    run_cycles(3);

    // The way stays reserved after the loss
    lookup_probe(other, 4'b0100);
    push_core(make_access(OP_LOAD, line, 3'd3, 8'hFF, '0));
    run_cycles(3);
    release_job(0, ST_E, 8'h00, DWORDS);
    run_until_idle(400);
    lookup_probe(other, 4'b0000);
  endtask

  // Check the reserved ways seen for a line in the next free S1 cycle
  task automatic lookup_probe(line_addr_t line, way_mask_t expected);
    int start = cycle;
    probe_request  = 1'b1;
    probe_line     = line;
    probe_expected = expected;
    while (probe_request && cycle - start < 20) begin
      tick();
    end
    if (probe_request) begin
      fail("probe never ran", $sformatf("line %h", line), "a free S1 cycle", "none");
      probe_request = 1'b0;
    end
  endtask

  task automatic test_error_fill();
    line_addr_t line = pool_line(0, 3);
    line_addr_t other = pool_line(0, 4);
    int         errors_before;
    test_name = "error fill";
    $display("test %s", test_name);
    do_reset();
    set_knobs_directed();
    preload(pool_line(0, 5), 1, ST_M);
    push_core(make_access(OP_LOAD, line, 3'd2, 8'hFF, '0));
    push_core(make_access(OP_STORE, line, 3'd2, 8'hFF, 64'h5555));
    push_core(make_access(OP_LOAD, line, 3'd2, 8'hFF, '0));
    push_core(make_access(OP_LOAD, line, 3'd7, 8'h0F, '0));
    wait_req(0, 20);
    run_cycles(5);
    errors_before = failed;
    release_job(0, ST_E, 8'hFF, DWORDS);
    run_until_idle(400);
    check("error fill counted", "error fill", 128'(seen_error_fills != 0), 128'(1));
    check("fill_error pulsed", "error fill", 128'(mshr[0].fill_error_pulsed), 128'(1));
    lookup_probe(other, 4'b0000);

    // Partial error mask, err on one late beat
    if (partial_error_fills) begin
      test_name = "error fill, one bad beat";
      $display("test %s", test_name);
      push_core(make_access(OP_LOAD, line, 3'd1, 8'hFF, '0));
      push_core(make_access(OP_LOAD, line, 3'd6, 8'hFF, '0));
      wait_req(0, 20);
      run_cycles(3);
      release_job(0, ST_E, 8'h40, DWORDS);
      run_until_idle(400);
    end
    lookup_probe(other, 4'b0000);
    if (failed == errors_before) begin
      $display("  error fills clean");
    end
  endtask

  task automatic test_lr_hold();
    line_addr_t line = pool_line(1, 1);
    line_addr_t next = pool_line(1, 2);
    line_addr_t second = pool_line(1, 4);
    line_addr_t third = pool_line(1, 5);
    int         start;
    test_name = "LR fill with held ACK";
    $display("test %s", test_name);
    do_reset();
    set_knobs_directed();
    push_core(make_access(OP_LR, line, 3'd2, 8'hFF, '0));
    wait_req(0, 20);
    check("LR miss sends ReadUnique", describe(0), 128'(mshr[0].msg), 128'(REQ_READ_UNIQUE));
    release_job(0, ST_E, 8'h00, DWORDS);
    start = cycle;
    while (mshr[0].active && cycle - start < 300) begin
      tick();
    end

    // Reuse the mshr while its ACK is held
    push_core(make_access(OP_LOAD, next, 3'd0, 8'hFF, '0));
    wait_req(0, 20);
    check("mshr 0 reused while the ACK is held", describe(0), 128'(mshr[0].line), 128'(next));
    check("held ACK still owed", "LR fill then load miss", 128'(held_ack_pending()), 128'(1));
    check("not empty while the ACK is held", "LR fill", 128'(lsu_empty), 128'(0));
    release_job(0, ST_S, 8'h00, DWORDS);
    run_until_idle(400);

    // Release by SC done
    test_name = "LR fill released by SC done";
    $display("test %s", test_name);
    push_core(make_access(OP_LR, second, 3'd4, 8'h0F, '0));
    wait_req(0, 40);
    release_job(0, ST_M, 8'h00, DWORDS);
    start = cycle;
    while (mshr[0].active && cycle - start < 300) begin
      tick();
    end
    run_cycles(4);
    check("ACK held before SC", "LR fill", 128'(held_ack_pending()), 128'(1));
    sc_countdown = 1;
    run_until_idle(100);

    // Release by atomic accept
    test_name = "LR fill released by atomic accept";
    $display("test %s", test_name);
    push_core(make_access(OP_LR, third, 3'd4, 8'hF0, '0));
    wait_req(0, 40);
    release_job(0, ST_E, 8'h00, DWORDS);
    start = cycle;
    while (mshr[0].active && cycle - start < 300) begin
      tick();
    end
    run_cycles(3);
    check("ACK held before the next atomic", "LR fill", 128'(held_ack_pending()), 128'(1));
    push_core(make_access(OP_SC, third, 3'd4, 8'hF0, '0));
    run_until_idle(100);
  endtask

  task automatic test_all_busy();
    int start;
    test_name = "8 mshrs busy";
    $display("test %s", test_name);
    do_reset();
    set_knobs_directed();
    for (int i = 0; i < MSHRS + 1; i++) begin
      push_core(make_access(OP_LOAD, pool_line(i % POOL_SETS, 10 + i), dword_t'(i), 8'hFF, '0));
    end
    start = cycle;
    while (count_active(1'b1) < MSHRS && cycle - start < 100) begin
      tick();
    end
    run_cycles(6);
    check("8 mshrs allocated", "9 load misses", 128'(count_active(1'b1)), 128'(MSHRS));
    check("free low", "9 load misses", 128'(mshr_free), 128'(0));
    check("mshr_full event", "9 load misses", 128'(full_pulses != 0), 128'(1));
    check("ninth miss waits", "9 load misses", 128'(core_queue.size()), 128'(1));
    seen_full++;
    home_auto = 1'b1;
    for (int k = 0; k < MSHRS; k++) begin
      release_job(k, ST_I, 8'h00, DWORDS);
    end
    run_until_idle(1500);
  endtask

  task automatic test_unexpected();
    dat_flit_t flit;
    test_name = "unexpected DAT flits";
    $display("test %s", test_name);
    do_reset();
    set_knobs_directed();
    flit       = '0;
    flit.msg   = DAT_FILL;
    flit.txn   = 4'd5;
    flit.state = ST_E;
    forced_dat.push_back(flit);
    flit.msg = DAT_UPGRADE_GRANT;
    flit.txn = 4'd2;
    forced_dat.push_back(flit);
    if (AMO_EN) begin
      flit.msg = DAT_ATOMIC_DATA;
      flit.txn = 4'd7;
      forced_dat.push_back(flit);
    end
    run_cycles(8);
    check("unexpected flits flagged", "stray DAT flits", 128'(unexpected_windows.size()), 128'(0));
    run_until_idle(50);
  endtask

  // Send one stray flit for mshr 0 while its request waits in the file register, and one in the
  // cycle in which its REQ flit leaves the fabric port. Both must be dropped as unexpected.
  task automatic stray_around_req(dat_msg_e msg, dword_t beat);
    dat_flit_t flit;
    flit       = '0;
    flit.msg   = msg;
    flit.txn   = 4'd0;
    flit.beat  = beat;
    flit.state = msg == DAT_FILL ? ST_E : (msg == DAT_UPGRADE_GRANT ? ST_M : ST_I);
    flit.data  = 64'hBAD0_BAD0_BAD0_BAD0;
    req_ready_pct = 0;
    run_cycles(4);
    $display("  stray %s while the request waits", msg.name());
    forced_dat.push_back(flit);
    run_cycles(3);
    req_ready_pct = 100;
    wait_req(0, 20);
    $display("  stray %s with the REQ flit at the port output", msg.name());
    forced_dat.push_back(flit);
    run_cycles(4);
    check("stray flits around the REQ flagged", describe(0), 128'(unexpected_windows.size()),
          128'(0));
  endtask

  task automatic test_dat_before_req();
    line_addr_t line = pool_line(2, 3);
    line_addr_t shared = pool_line(2, 4);
    test_name = "DAT before the REQ flit";
    $display("test %s", test_name);
    do_reset();
    set_knobs_directed();

    // Load miss, the stray Fill flit carries the dword of the load
    push_core(make_access(OP_LOAD, line, 3'd5, 8'hFF, '0));
    stray_around_req(DAT_FILL, 3'd5);
    release_job(0, ST_E, 8'h00, DWORDS);
    run_until_idle(400);

    // Upgrade of a shared line, stray UpgradeGrant and Fill
    preload(shared, 1, ST_S);
    push_core(make_access(OP_STORE, shared, 3'd2, 8'hFF, 64'h1234_5678));
    stray_around_req(DAT_UPGRADE_GRANT, 3'd0);
    check("store to S line sends Upgrade", describe(0), 128'(mshr[0].msg), 128'(REQ_UPGRADE));
    release_job(0, ST_M, 8'h00, 1);
    run_until_idle(400);
    preload(pool_line(2, 5), 2, ST_S);
    push_core(make_access(OP_STORE, pool_line(2, 5), 3'd6, 8'hFF, 64'h9ABC_DEF0));
    stray_around_req(DAT_FILL, 3'd6);
    release_job(0, ST_M, 8'h00, 1);
    run_until_idle(400);

    // AtomicUncached
    if (!AMO_EN) begin
      push_core(make_access(OP_AMO, pool_line(2, 6), 3'd1, 8'hFF, 64'h5));
      stray_around_req(DAT_ATOMIC_DATA, 3'd0);
      release_job(0, ST_I, 8'h00, 1);
      run_until_idle(400);
    end
  endtask

  task automatic test_atomic_uncached();
    line_addr_t line = pool_line(1, 3);
    test_name = "AtomicUncached";
    $display("test %s", test_name);
    do_reset();
    set_knobs_directed();
    home_auto = 1'b1;
    push_core(make_access(OP_AMO, line, 3'd5, 8'hFF, 64'h42));
    wait_req(0, 20);
    check("AMO sends AtomicUncached", describe(0), 128'(mshr[0].msg), 128'(REQ_ATOMIC_UNCACHED));
    run_until_idle(200);
    preload(line, 1, ST_S);
    push_core(make_access(OP_AMO, line, 3'd2, 8'h0F, 64'h7));
    run_until_idle(200);
  endtask

  // Random traffic
  task automatic test_random();
    int      issued = 0;
    int      start;
    core_op_e kind;
    line_addr_t line;
    int      roll;
    test_name = "random";
    $display("test %s, %0d transactions", test_name, RANDOM_TRANSACTIONS);
    do_reset();
    op_ready_pct     = 70;
    req_ready_pct    = 70;
    ack_ready_pct    = 70;
    arr_ready_pct    = 75;
    rsp_ready_pct    = 75;
    dat_pct          = 60;
    retry_pct        = 12;
    lost_pct         = 4;
    err_pct          = 5;
    unexpected_pct   = 8;
    fill_latency_max = 40;
    copy_latency_max = 25;
    home_auto        = 1'b1;

    // Some lines start valid in the array
    for (int s = 0; s < POOL_SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (percent(60)) begin
          preload(pool_line(s, w), w, moesi_e'($urandom_range(1) != 0 ? ST_S :
                                             ($urandom_range(2) == 0 ? ST_O :
                                              ($urandom_range(1) != 0 ? ST_E : ST_M))));
        end
      end
    end

    start = cycle;
    while (issued < RANDOM_TRANSACTIONS) begin
      if (core_queue.size() < 3 && percent(45)) begin
        roll = $urandom_range(99);
        kind = roll < 52 ? OP_LOAD : roll < 90 ? OP_STORE : roll < 95 ? OP_LR : roll < 98 ? OP_AMO :
            OP_SC;
        line = pool_line($urandom_range(POOL_SETS - 1), $urandom_range(POOL_TAGS - 1));
        push_core(make_access(kind, line, dword_t'($urandom_range(percent(50) ? 3 : 7)),
                              random_strb(kind), {$urandom, $urandom}));
        issued++;
        if (issued % 500 == 0) begin
          $display("  %0d transactions, cycle %0d, %0d passed, %0d failed", issued, cycle,
                   passed, failed);
        end
      end
      tick();
      if (cycle - last_progress > STALL_LIMIT) begin
        fail("random run stalled", $sformatf("%0d ops queued", core_queue.size()), "progress",
             "none");
        for (int k = 0; k < MSHRS; k++) begin
          if (mshr[k].active) begin
            $display("  %s", describe(k));
          end
        end
        break;
      end
    end
    run_until_idle(6000);
    $display("  %0d cycles, allocs %0d merges %0d flit answers %0d late answers %0d replays %0d",
             cycle - start, seen_allocs, seen_merges, seen_flit_answers, seen_late_answers,
             seen_replays);
    $display("  shared upgrades %0d lost lines %0d error fills %0d held ACKs %0d retries %0d",
             seen_shared_upgrades, seen_lost, seen_error_fills, seen_held_acks, seen_retries);
    $display("  dirty victims %0d overlays %0d full cycles %0d fill flits %0d fill_flit pulses %0d",
             seen_dirty, seen_overlays, full_cycles_seen, fill_flits_sent, fill_flit_pulses);
    $display("  cycles with a full install write queue %0d", seen_queue_full);
  endtask

  initial begin
    // Hold the unit in reset from time zero, because random initial values may start rst_n high
    rst_n   = 1'b0;
    passed  = 0;
    failed  = 0;
    printed = 0;
    cycle   = 0;
    serial  = 0;
    seed    = SEED;
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d from the command line", seed);
    end
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");
    // An error fill sets err on every flit; +partial_error_fills probes fills outside the
    // specification whose flits disagree.
    partial_error_fills = $test$plusargs("partial_error_fills");
    $display("bb_mshr_file_tb AMO_EN=%0d seed %0d", AMO_EN, seed);
    for (int k = 0; k < MSHRS; k++) begin
      mshr[k] = new();
      job[k]  = new();
    end

    test_load_miss();
    test_merged_order();
    test_shared_upgrade(1'b0);
    test_shared_upgrade(1'b1);
    test_upgrade_lost();
    test_error_fill();
    test_lr_hold();
    test_all_busy();
    test_unexpected();
    test_dat_before_req();
    if (!AMO_EN) begin
      test_atomic_uncached();
    end
    test_random();

    // Every fill flit raises at most one fill_flit pulse
    test_name = "event counts";
    if (fill_flit_pulses < fill_flits_sent || fill_flit_pulses > dat_flits_sent) begin
      fail("fill_flit event count", "whole run", $sformatf("%0d to %0d", fill_flits_sent,
           dat_flits_sent), $sformatf("%0d", fill_flit_pulses));
    end else begin
      pass();
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bb_mshr_file_tb failed");
    end
    $finish;
  end

endmodule
