// Fabric port unit testbench

module bb_fabric_port_tb;
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;

  localparam int unsigned SEED = 32'h1d5e_ed01;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned REQ_SOURCES = 3;
  localparam int unsigned SOURCE_MSHR = 0;
  localparam int unsigned SOURCE_VB = 1;
  localparam int unsigned SOURCE_PWR = 2;
  localparam int unsigned WRITEBACK_FLITS = DWORDS + 1;
  localparam int unsigned CREDIT_MAX = (1 << CREDIT_W) - 1;

  // Connect the DUT
  logic       clk;
  logic       rst_n;
  logic       fab_home_link_up;
  logic       home_fab_link_up;
  logic       fab_home_req_valid;
  req_flit_t  fab_home_req;
  logic       home_fab_req_credit;
  logic       home_fab_snp_valid;
  snp_flit_t  home_fab_snp;
  logic       fab_home_snp_credit;
  logic       fab_home_srsp_valid;
  srsp_flit_t fab_home_srsp;
  logic       home_fab_srsp_credit;
  logic       home_fab_dat_valid;
  dat_flit_t  home_fab_dat;
  logic       fab_home_dat_credit;
  logic       fab_home_ack_valid;
  ack_flit_t  fab_home_ack;
  logic       home_fab_ack_credit;
  logic       mshr_fab_req_valid;
  req_flit_t  mshr_fab_req;
  logic       fab_mshr_req_ready;
  logic       fab_mshr_req_sent;
  mshr_id_t   fab_mshr_req_sent_id;
  logic       vb_fab_req_valid;
  req_flit_t  vb_fab_req;
  logic       fab_vb_req_ready;
  logic       pwr_fab_req_valid;
  req_flit_t  pwr_fab_req;
  logic       fab_pwr_req_ready;
  logic       mshr_fab_ack_valid;
  ack_flit_t  mshr_fab_ack;
  logic       fab_mshr_ack_ready;
  logic       fab_mshr_dat_valid;
  logic       fab_vb_dat_valid;
  logic       fab_pwr_dat_valid;
  dat_flit_t  fab_unit_dat;
  logic       fab_snp_valid;
  snp_flit_t  fab_snp;
  logic       snp_fab_credit;
  logic       snp_fab_srsp_valid;
  srsp_flit_t snp_fab_srsp;
  logic       fab_snp_srsp_ready;
  logic       fab_snp_srsp_credits_ok;
  logic       fab_pwr_link_ready;
  errors_t    fab_pwr_errors;

  bb_fabric_port u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .fab_home_link_up_o       (fab_home_link_up),
      .home_fab_link_up_i       (home_fab_link_up),
      .fab_home_req_valid_o     (fab_home_req_valid),
      .fab_home_req_o           (fab_home_req),
      .home_fab_req_credit_i    (home_fab_req_credit),
      .home_fab_snp_valid_i     (home_fab_snp_valid),
      .home_fab_snp_i           (home_fab_snp),
      .fab_home_snp_credit_o    (fab_home_snp_credit),
      .fab_home_srsp_valid_o    (fab_home_srsp_valid),
      .fab_home_srsp_o          (fab_home_srsp),
      .home_fab_srsp_credit_i   (home_fab_srsp_credit),
      .home_fab_dat_valid_i     (home_fab_dat_valid),
      .home_fab_dat_i           (home_fab_dat),
      .fab_home_dat_credit_o    (fab_home_dat_credit),
      .fab_home_ack_valid_o     (fab_home_ack_valid),
      .fab_home_ack_o           (fab_home_ack),
      .home_fab_ack_credit_i    (home_fab_ack_credit),
      .mshr_fab_req_valid_i     (mshr_fab_req_valid),
      .mshr_fab_req_i           (mshr_fab_req),
      .fab_mshr_req_ready_o     (fab_mshr_req_ready),
      .fab_mshr_req_sent_o      (fab_mshr_req_sent),
      .fab_mshr_req_sent_id_o   (fab_mshr_req_sent_id),
      .vb_fab_req_valid_i       (vb_fab_req_valid),
      .vb_fab_req_i             (vb_fab_req),
      .fab_vb_req_ready_o       (fab_vb_req_ready),
      .pwr_fab_req_valid_i      (pwr_fab_req_valid),
      .pwr_fab_req_i            (pwr_fab_req),
      .fab_pwr_req_ready_o      (fab_pwr_req_ready),
      .mshr_fab_ack_valid_i     (mshr_fab_ack_valid),
      .mshr_fab_ack_i           (mshr_fab_ack),
      .fab_mshr_ack_ready_o     (fab_mshr_ack_ready),
      .fab_mshr_dat_valid_o     (fab_mshr_dat_valid),
      .fab_vb_dat_valid_o       (fab_vb_dat_valid),
      .fab_pwr_dat_valid_o      (fab_pwr_dat_valid),
      .fab_unit_dat_o           (fab_unit_dat),
      .fab_snp_valid_o          (fab_snp_valid),
      .fab_snp_o                (fab_snp),
      .snp_fab_credit_i         (snp_fab_credit),
      .snp_fab_srsp_valid_i     (snp_fab_srsp_valid),
      .snp_fab_srsp_i           (snp_fab_srsp),
      .fab_snp_srsp_ready_o     (fab_snp_srsp_ready),
      .fab_snp_srsp_credits_ok_o(fab_snp_srsp_credits_ok),
      .fab_pwr_link_ready_o     (fab_pwr_link_ready),
      .fab_pwr_errors_o         (fab_pwr_errors)
  );

  // Run the clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Draw random numbers from a fixed seed
  int unsigned rng_state = SEED;

  function automatic int unsigned rand_below(int unsigned limit);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  function automatic logic [63:0] rand_word();
    return {rand_below(32'hffff_ffff), rand_below(32'hffff_ffff)};
  endfunction

  // Traffic knobs
  int unsigned                   p_mshr;
  int unsigned                   p_vb;
  int unsigned                   p_vb_dirty;
  int unsigned                   p_pwr;
  int unsigned                   p_srsp;
  int unsigned                   p_ack;
  int unsigned                   p_dat;
  int unsigned                   p_snp;
  int unsigned                   p_home_return;
  int unsigned                   home_req_initial;
  int unsigned                   home_srsp_initial;
  int unsigned                   home_ack_initial;
  bit                            home_link_level;
  bit                            home_manual;
  bit                            manual_req_credit;
  bit                            manual_srsp_credit;
  bit                            manual_ack_credit;

  // Results
  int unsigned                   tests_passed;
  int unsigned                   tests_failed;
  int unsigned                   mismatches;
  int unsigned                   cycle;

  // Coverage of the corners
  int unsigned                   cover_req_credit_with_flit;
  int unsigned                   cover_srsp_credit_with_flit;
  int unsigned                   cover_ack_credit_with_flit;
  int unsigned                   cover_writeback;
  int unsigned                   cover_writeback_blocked;
  int unsigned                   cover_writeback_contended;
  int unsigned                   cover_dat_unexpected;
  int unsigned                   cover_dat_credit_with_initial;
  int unsigned                   cover_rr_all_three;

  // Reference model state
  bit                            m_link_up;
  bit                            m_link_ready;
  int unsigned                   m_req_credits;
  int unsigned                   m_srsp_credits;
  int unsigned                   m_ack_credits;
  int unsigned                   m_rr_last;
  bit                            m_lock;
  int unsigned                   m_snp_initial;
  int unsigned                   m_dat_initial;
  bit                            m_req_valid;
  bit                            m_req_sent;
  req_flit_t                     m_req_flit;
  bit                            m_srsp_valid;
  srsp_flit_t                    m_srsp_flit;
  bit                            m_ack_valid;
  ack_flit_t                     m_ack_flit;
  bit                            m_snp_credit;
  bit                            m_dat_credit;
  bit                            m_dat_unexpected;
  bit          [REQ_SOURCES-1:0] m_grant;

  // Home state
  int unsigned                   home_req_owed;
  int unsigned                   home_srsp_owed;
  int unsigned                   home_ack_owed;
  int                            home_req_held;
  int                            home_srsp_held;
  int                            home_ack_held;
  int unsigned                   home_dat_credits;
  int unsigned                   home_snp_credits;
  int unsigned                   home_dat_in_flight;
  int unsigned                   home_snp_in_flight;
  bit                            home_saw_link;
  int unsigned                   home_writeback_beat;
  bit                            home_writeback_active;
  txn_id_t                       home_writeback_txn;

  // Source state
  bit                            mshr_accepted;
  bit                            pwr_accepted;
  bit                            vb_accepted;
  bit                            srsp_accepted;
  bit                            ack_accepted;
  bit                            snoop_seen;
  int unsigned                   vb_flit_index;
  bit                            vb_dirty;
  txn_id_t                       vb_txn;
  paddr_t                        vb_addr;
  int unsigned                   snp_return_delay              [$];

  task automatic fail(string what);
    mismatches++;
    if (mismatches <= 20) begin
      $display("  cycle %0d: MISMATCH %s", cycle, what);
    end
  endtask

  // Clear every model, home and source
  task automatic clear_state();
    m_link_up = 1'b0;
    m_link_ready = 1'b0;
    m_req_credits = 0;
    m_srsp_credits = 0;
    m_ack_credits = 0;
    m_rr_last = SOURCE_PWR;
    m_lock = 1'b0;
    m_snp_initial = SNP_CREDITS;
    m_dat_initial = DAT_CREDITS;
    m_req_valid = 1'b0;
    m_req_sent = 1'b0;
    m_srsp_valid = 1'b0;
    m_ack_valid = 1'b0;
    m_snp_credit = 1'b0;
    m_dat_credit = 1'b0;
    m_dat_unexpected = 1'b0;
    home_req_owed = 0;
    home_srsp_owed = 0;
    home_ack_owed = 0;
    home_req_held = 0;
    home_srsp_held = 0;
    home_ack_held = 0;
    home_dat_credits = 0;
    home_snp_credits = 0;
    home_dat_in_flight = 0;
    home_snp_in_flight = 0;
    home_saw_link = 1'b0;
    home_writeback_active = 1'b0;
    home_writeback_beat = 0;
    vb_flit_index = 0;
    snp_return_delay.delete();
    mshr_accepted = 1'b0;
    pwr_accepted = 1'b0;
    vb_accepted = 1'b0;
    srsp_accepted = 1'b0;
    ack_accepted = 1'b0;
    snoop_seen = 1'b0;
    mshr_fab_req_valid = 1'b0;
    vb_fab_req_valid = 1'b0;
    pwr_fab_req_valid = 1'b0;
    snp_fab_srsp_valid = 1'b0;
    mshr_fab_ack_valid = 1'b0;
    snp_fab_credit = 1'b0;
    home_fab_req_credit = 1'b0;
    home_fab_srsp_credit = 1'b0;
    home_fab_ack_credit = 1'b0;
    home_fab_dat_valid = 1'b0;
    home_fab_snp_valid = 1'b0;
    mshr_fab_req = '0;
    vb_fab_req = '0;
    pwr_fab_req = '0;
    snp_fab_srsp = '0;
    mshr_fab_ack = '0;
    home_fab_dat = '0;
    home_fab_snp = '0;
  endtask

  // Check the registered outputs against the model
  task automatic check_registered();
    errors_t expected_errors;
    if (fab_home_link_up !== m_link_up) fail("link up");
    if (fab_pwr_link_ready !== m_link_ready) fail("link ready");
    if (fab_home_req_valid !== m_req_valid) fail("REQ valid");
    if (m_req_valid && (fab_home_req !== m_req_flit)) fail("REQ flit");
    if (fab_mshr_req_sent !== m_req_sent) fail("MSHR REQ sent");
    if (m_req_sent && (fab_mshr_req_sent_id !== mshr_id_t'(m_req_flit.txn))) begin
      fail("MSHR REQ sent id");
    end
    if (fab_home_srsp_valid !== m_srsp_valid) fail("SRSP valid");
    if (m_srsp_valid && (fab_home_srsp !== m_srsp_flit)) fail("SRSP flit");
    if (fab_home_ack_valid !== m_ack_valid) fail("ACK valid");
    if (m_ack_valid && (fab_home_ack !== m_ack_flit)) fail("ACK flit");
    if (fab_home_snp_credit !== m_snp_credit) fail("SNP credit return");
    if (fab_home_dat_credit !== m_dat_credit) fail("DAT credit return");
    expected_errors = '0;
    expected_errors.dat_unexpected = m_dat_unexpected;
    if (fab_pwr_errors !== expected_errors) fail("error pulses");
  endtask

  // Take the output flits at the home and check them against its credits
  task automatic home_receive();
    if (fab_home_req_valid) begin
      home_req_held--;
      if (!home_manual) home_req_owed++;
      if (home_req_held < 0) fail("REQ flit without a home credit");
      if (home_writeback_active) begin
        if (!fab_home_req.data_flit || (fab_home_req.txn != home_writeback_txn)
            || (int'(fab_home_req.beat) != home_writeback_beat)
            || (fab_home_req.last != (home_writeback_beat == DWORDS - 1))) begin
          fail("WriteBackDirty data flit out of order");
        end
        home_writeback_beat++;
        if (fab_home_req.last) home_writeback_active = 1'b0;
      end else if (fab_home_req.msg == REQ_WRITEBACK_DIRTY) begin
        if (fab_home_req.data_flit) fail("WriteBackDirty data flit without header");
        home_writeback_active = 1'b1;
        home_writeback_beat = 0;
        home_writeback_txn = fab_home_req.txn;
        cover_writeback++;
      end
    end else if (home_writeback_active) begin
      fail("WriteBackDirty interrupted");
    end
    if (fab_home_srsp_valid) begin
      home_srsp_held--;
      if (!home_manual) home_srsp_owed++;
      if (home_srsp_held < 0) fail("SRSP flit without a home credit");
    end
    if (fab_home_ack_valid) begin
      home_ack_held--;
      if (!home_manual) home_ack_owed++;
      if (home_ack_held < 0) fail("ACK flit without a home credit");
    end
    if (fab_home_dat_credit) begin
      if (home_dat_in_flight == 0) fail("DAT credit without a flit or initial credit");
      else home_dat_in_flight--;
    end
    if (fab_home_snp_credit) begin
      if (home_snp_in_flight == 0) fail("SNP credit without a snoop or initial credit");
      else home_snp_in_flight--;
    end
  endtask

  // Drive the home link, credits, SNP and DAT for this cycle
  task automatic home_drive();
    home_fab_link_up = home_link_level;
    home_fab_req_credit = 1'b0;
    home_fab_srsp_credit = 1'b0;
    home_fab_ack_credit = 1'b0;
    home_fab_dat_valid = 1'b0;
    home_fab_snp_valid = 1'b0;

    // Forget every credit while the home's end is down
    if (!home_link_level) begin
      if (home_saw_link) begin
        home_saw_link = 1'b0;
        home_req_owed = 0;
        home_srsp_owed = 0;
        home_ack_owed = 0;
        home_req_held = 0;
        home_srsp_held = 0;
        home_ack_held = 0;
        home_dat_credits = 0;
        home_snp_credits = 0;
        home_dat_in_flight = 0;
        home_snp_in_flight = 0;
      end
      return;
    end
    if (fab_home_link_up && !home_saw_link) begin
      home_saw_link = 1'b1;
      home_dat_in_flight = DAT_CREDITS;
      home_snp_in_flight = SNP_CREDITS;
      if (!home_manual) begin
        home_req_owed  = home_req_initial;
        home_srsp_owed = home_srsp_initial;
        home_ack_owed  = home_ack_initial;
      end
    end
    if (home_manual) begin
      home_fab_req_credit  = manual_req_credit;
      home_fab_srsp_credit = manual_srsp_credit;
      home_fab_ack_credit  = manual_ack_credit;
    end else begin
      if ((home_req_owed != 0) && chance(p_home_return)) begin
        home_fab_req_credit = 1'b1;
        home_req_owed--;
      end
      if ((home_srsp_owed != 0) && chance(p_home_return)) begin
        home_fab_srsp_credit = 1'b1;
        home_srsp_owed--;
      end
      if ((home_ack_owed != 0) && chance(p_home_return)) begin
        home_fab_ack_credit = 1'b1;
        home_ack_owed--;
      end
    end
    home_req_held += int'(home_fab_req_credit);
    home_srsp_held += int'(home_fab_srsp_credit);
    home_ack_held += int'(home_fab_ack_credit);
    if ((home_dat_credits != 0) && chance(p_dat)) begin
      home_fab_dat_valid = 1'b1;
      home_fab_dat.msg   = dat_msg_e'(rand_below(6));
      home_fab_dat.txn   = txn_id_t'(rand_below(16));
      home_fab_dat.beat  = dword_t'(rand_below(8));
      home_fab_dat.state = moesi_e'(rand_below(5));
      home_fab_dat.err   = chance(5);
      home_fab_dat.data  = rand_word();
      home_dat_credits--;
      home_dat_in_flight++;
    end
    if ((home_snp_credits != 0) && chance(p_snp)) begin
      home_fab_snp_valid = 1'b1;
      home_fab_snp.msg   = snp_msg_e'(rand_below(2));
      home_fab_snp.line  = line_addr_t'({rand_below(32'hffff_ffff), rand_below(4)});
      home_snp_credits--;
      home_snp_in_flight++;
    end
  endtask

  // Present new unit flits, holding each until accepted
  task automatic units_drive();
    if (!mshr_fab_req_valid && chance(p_mshr)) begin
      mshr_fab_req_valid = 1'b1;
      mshr_fab_req = '0;
      mshr_fab_req.msg = req_msg_e'(rand_below(3));
      mshr_fab_req.txn = txn_id_t'(rand_below(MSHRS));
      mshr_fab_req.addr = paddr_t'({rand_word(), 6'b0});
      mshr_fab_req.last = 1'b1;
    end
    if (!pwr_fab_req_valid && chance(p_pwr)) begin
      pwr_fab_req_valid = 1'b1;
      pwr_fab_req = '0;
      pwr_fab_req.msg = chance(50) ? REQ_ATTACH : REQ_DETACH;
      pwr_fab_req.txn = TXN_PWR;
      pwr_fab_req.last = 1'b1;
    end
    if (!vb_fab_req_valid && chance(p_vb)) begin
      vb_fab_req_valid = 1'b1;
      vb_flit_index = 0;
      vb_dirty = chance(p_vb_dirty);
      vb_txn = TXN_VB_BASE + txn_id_t'(rand_below(VB_ENTRIES));
      vb_addr = paddr_t'({rand_word(), 6'b0});
    end
    if (vb_fab_req_valid) begin
      vb_fab_req = '0;
      vb_fab_req.msg = vb_dirty ? REQ_WRITEBACK_DIRTY : REQ_EVICT_CLEAN;
      vb_fab_req.txn = vb_txn;
      vb_fab_req.addr = vb_addr;
      vb_fab_req.data_flit = vb_flit_index != 0;
      vb_fab_req.beat = dword_t'((vb_flit_index == 0) ? 0 : vb_flit_index - 1);
      vb_fab_req.last = !vb_dirty || (vb_flit_index == DWORDS);
      vb_fab_req.data = (vb_flit_index == 0) ? '0 : rand_word();
    end
    if (!snp_fab_srsp_valid && chance(p_srsp)) begin
      snp_fab_srsp_valid = 1'b1;
      snp_fab_srsp.msg   = srsp_msg_e'(rand_below(4));
      snp_fab_srsp.line  = line_addr_t'({rand_below(32'hffff_ffff), rand_below(4)});
      snp_fab_srsp.beat  = dword_t'(rand_below(8));
      snp_fab_srsp.last  = chance(50);
      snp_fab_srsp.data  = rand_word();
    end
    if (!mshr_fab_ack_valid && chance(p_ack)) begin
      mshr_fab_ack_valid = 1'b1;
      mshr_fab_ack.txn   = txn_id_t'(rand_below(MSHRS));
      mshr_fab_ack.line  = line_addr_t'({rand_below(32'hffff_ffff), rand_below(4)});
    end
    snp_fab_credit = 1'b0;
    if ((snp_return_delay.size() != 0) && (snp_return_delay[0] == 0)) begin
      void'(snp_return_delay.pop_front());
      snp_fab_credit = 1'b1;
    end
    foreach (snp_return_delay[i]) begin
      if (snp_return_delay[i] != 0) snp_return_delay[i]--;
    end
  endtask

  // Model the combinational outputs of this cycle, then the next state
  task automatic model_cycle();
    bit        [REQ_SOURCES-1:0] valid;
    bit        [REQ_SOURCES-1:0] eligible;
    bit                          writeback_start;
    bit                          both_up;
    bit                          dat_in;
    bit                          to_mshr;
    bit                          to_vb;
    bit                          to_pwr;
    bit                          srsp_accept;
    bit                          ack_accept;
    logic      [            1:0] source;
    req_flit_t                   flits           [REQ_SOURCES];

    valid = {pwr_fab_req_valid, vb_fab_req_valid, mshr_fab_req_valid};
    flits[SOURCE_MSHR] = mshr_fab_req;
    flits[SOURCE_VB] = vb_fab_req;
    flits[SOURCE_PWR] = pwr_fab_req;
    writeback_start = (vb_fab_req.msg == REQ_WRITEBACK_DIRTY) && !vb_fab_req.data_flit;

    // Qualify the sources and grant round robin
    eligible = '0;
    for (int unsigned s = 0; s < REQ_SOURCES; s++) begin
      int unsigned need;
      need = ((s == SOURCE_VB) && writeback_start && !m_lock) ? WRITEBACK_FLITS : 1;
      eligible[s] = valid[s] && (m_req_credits >= need) && (!m_lock || (s == SOURCE_VB));
    end
    if (valid[SOURCE_VB] && writeback_start && !m_lock && (m_req_credits < WRITEBACK_FLITS)
        && (m_req_credits != 0)) begin
      cover_writeback_blocked++;
    end
    if (&valid) cover_rr_all_three++;
    if (m_lock && (valid[SOURCE_MSHR] || valid[SOURCE_PWR])) cover_writeback_contended++;
    m_grant = '0;
    for (int unsigned k = 1; k <= REQ_SOURCES; k++) begin
      source = 2'((m_rr_last + k) % REQ_SOURCES);
      if (eligible[source] && (m_grant == '0)) m_grant[source] = 1'b1;
    end

    // Check the ready outputs
    if (fab_mshr_req_ready !== m_grant[SOURCE_MSHR]) fail("MSHR REQ ready");
    if (fab_vb_req_ready !== m_grant[SOURCE_VB]) fail("VB REQ ready");
    if (fab_pwr_req_ready !== m_grant[SOURCE_PWR]) fail("PWR REQ ready");
    if (fab_snp_srsp_ready !== (m_srsp_credits != 0)) fail("SRSP ready");
    if (fab_mshr_ack_ready !== (m_ack_credits != 0)) fail("ACK ready");
    if (fab_snp_srsp_credits_ok !== (m_srsp_credits >= SRSP_MIN_CREDITS)) fail("SRSP credits ok");

    // Check SNP and DAT pass-through
    dat_in = home_fab_dat_valid && m_link_up;
    to_mshr = int'(home_fab_dat.txn) < MSHRS;
    to_vb = (int'(home_fab_dat.txn) >= int'(TXN_VB_BASE))
        && (int'(home_fab_dat.txn) < int'(TXN_VB_BASE) + VB_ENTRIES);
    to_pwr = home_fab_dat.txn == TXN_PWR;
    if (fab_mshr_dat_valid !== (dat_in && to_mshr)) fail("DAT to MSHR");
    if (fab_vb_dat_valid !== (dat_in && to_vb)) fail("DAT to VB");
    if (fab_pwr_dat_valid !== (dat_in && to_pwr)) fail("DAT to PWR");
    if (dat_in && (fab_unit_dat !== home_fab_dat)) fail("DAT flit");
    if (fab_snp_valid !== (home_fab_snp_valid && m_link_up)) fail("SNP valid");
    if (home_fab_snp_valid && (fab_snp !== home_fab_snp)) fail("SNP flit");

    // Count credits meeting flits
    srsp_accept = snp_fab_srsp_valid && (m_srsp_credits != 0);
    ack_accept  = mshr_fab_ack_valid && (m_ack_credits != 0);
    if (home_fab_req_credit && (m_grant != '0)) cover_req_credit_with_flit++;
    if (home_fab_srsp_credit && srsp_accept) cover_srsp_credit_with_flit++;
    if (home_fab_ack_credit && ack_accept) cover_ack_credit_with_flit++;
    if (dat_in && !to_mshr && !to_vb && !to_pwr) cover_dat_unexpected++;
    both_up = m_link_up && home_fab_link_up;
    if (both_up && dat_in && (m_dat_initial != 0)) cover_dat_credit_with_initial++;

    // Compute the registered outputs
    m_req_valid = m_grant != '0;
    m_req_sent = m_grant[SOURCE_MSHR];
    for (int unsigned s = 0; s < REQ_SOURCES; s++) begin
      if (m_grant[s]) begin
        m_req_flit = flits[s];
        m_rr_last  = s;
      end
    end
    if (m_grant[SOURCE_VB]) m_lock = !vb_fab_req.last;
    m_srsp_valid = srsp_accept;
    if (srsp_accept) m_srsp_flit = snp_fab_srsp;
    m_ack_valid = ack_accept;
    if (ack_accept) m_ack_flit = mshr_fab_ack;
    m_dat_unexpected = dat_in && !to_mshr && !to_vb && !to_pwr;

    // Update the credit counters
    if (!home_fab_link_up) begin
      m_req_credits  = 0;
      m_srsp_credits = 0;
      m_ack_credits  = 0;
    end else begin
      m_req_credits  = m_req_credits + int'(home_fab_req_credit) - int'(m_grant != '0);
      m_srsp_credits = m_srsp_credits + int'(home_fab_srsp_credit) - int'(srsp_accept);
      m_ack_credits  = m_ack_credits + int'(home_fab_ack_credit) - int'(ack_accept);
      if ((m_req_credits > CREDIT_MAX) || (m_srsp_credits > CREDIT_MAX)
          || (m_ack_credits > CREDIT_MAX)) begin
        fail("testbench home gave too many credits");
      end
    end

    // Update the credit returns
    m_dat_credit = both_up && (dat_in || (m_dat_initial != 0));
    m_snp_credit = both_up && (snp_fab_credit || (m_snp_initial != 0));
    if (!both_up) begin
      m_dat_initial = DAT_CREDITS;
      m_snp_initial = SNP_CREDITS;
    end else begin
      if (!dat_in && (m_dat_initial != 0)) m_dat_initial--;
      if (!snp_fab_credit && (m_snp_initial != 0)) m_snp_initial--;
    end
    m_link_ready = both_up;
    m_link_up = 1'b1;

    // Record the handshakes for the units after the clock edge
    mshr_accepted = fab_mshr_req_ready;
    pwr_accepted = fab_pwr_req_ready;
    vb_accepted = fab_vb_req_ready;
    srsp_accepted = fab_snp_srsp_ready && snp_fab_srsp_valid;
    ack_accepted = fab_mshr_ack_ready && mshr_fab_ack_valid;
    snoop_seen = fab_snp_valid;
  endtask

  // Show the units the handshakes of the last cycle
  task automatic units_update();
    if (mshr_accepted) mshr_fab_req_valid = 1'b0;
    if (pwr_accepted) pwr_fab_req_valid = 1'b0;
    if (vb_accepted) begin
      if (vb_fab_req.last) vb_fab_req_valid = 1'b0;
      else vb_flit_index++;
    end
    if (srsp_accepted) snp_fab_srsp_valid = 1'b0;
    if (ack_accepted) mshr_fab_ack_valid = 1'b0;
    if (snoop_seen) snp_return_delay.push_back(1 + rand_below(6));
    mshr_accepted = 1'b0;
    pwr_accepted = 1'b0;
    vb_accepted = 1'b0;
    srsp_accepted = 1'b0;
    ack_accepted = 1'b0;
    snoop_seen = 1'b0;
  endtask

  // Drive and model the inputs that the next clock edge samples
  task automatic drive_and_model();
    home_drive();
    units_drive();
    #1;
    model_cycle();
    if (fab_home_dat_credit) home_dat_credits++;
    if (fab_home_snp_credit) home_snp_credits++;
  endtask

  // Advance one clock cycle
  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
    check_registered();
    home_receive();
    units_update();
    drive_and_model();
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  // Reset the DUT and every model, dropping the home link too
  task automatic reset_all(int unsigned hold);
    rst_n = 1'b0;
    home_link_level = 1'b0;
    home_fab_link_up = 1'b0;
    clear_state();
    repeat (hold) begin
      @(posedge clk);
      #1;
      if (fab_home_link_up || fab_home_req_valid || fab_home_srsp_valid || fab_home_ack_valid
          || fab_home_snp_credit || fab_home_dat_credit || fab_pwr_link_ready
          || fab_mshr_req_ready || fab_vb_req_ready || fab_pwr_req_ready
          || fab_snp_srsp_ready || fab_mshr_ack_ready) begin
        fail("output active in reset");
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    drive_and_model();
  endtask

  // Quiet every source until the flits in flight drain
  task automatic drain();
    p_mshr = 0;
    p_vb = 0;
    p_pwr = 0;
    p_srsp = 0;
    p_ack = 0;
    p_dat = 0;
    p_snp = 0;
    home_manual = 1'b0;
    p_home_return = 100;
    run(40);
  endtask

  task automatic default_knobs();
    p_mshr = 30;
    p_vb = 20;
    p_vb_dirty = 50;
    p_pwr = 5;
    p_srsp = 30;
    p_ack = 20;
    p_dat = 40;
    p_snp = 20;
    p_home_return = 60;
    home_req_initial = 12;
    home_srsp_initial = 10;
    home_ack_initial = 2;
    home_manual = 1'b0;
  endtask

  // Close a test with its own condition
  task automatic finish_test(string name, bit condition);
    if ((mismatches == 0) && condition) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d mismatches)", name, mismatches);
    end
    mismatches = 0;
  endtask

  // Check that the idle home holds its initial SNP and DAT credits
  function automatic bit initial_credits_settled();
    return (home_dat_credits == DAT_CREDITS) && (home_snp_credits == SNP_CREDITS)
        && (home_dat_in_flight == 0) && (home_snp_in_flight == 0);
  endfunction

  initial begin
    bit condition;
    int unsigned first_credit_cycle;

    tests_passed = 0;
    tests_failed = 0;
    mismatches = 0;
    cycle = 0;
    rst_n = 1'b0;
    default_knobs();
    clear_state();
    $display("bb_fabric_port_tb seed 0x%08h", SEED);

    // Bring the link up with the home already up
    $display("test link_home_first");
    reset_all(4);
    home_link_level = 1'b1;
    p_dat = 0;
    p_snp = 0;
    condition = 1'b1;
    step();
    if (!fab_home_link_up) condition = 1'b0;
    run(10);
    condition &= initial_credits_settled();
    drain();
    finish_test("link_home_first", condition);

    // Bring the home up several cycles after this end
    $display("test link_home_later");
    default_knobs();
    reset_all(3);
    p_dat = 0;
    p_snp = 0;
    first_credit_cycle = 0;
    condition = 1'b1;
    for (int unsigned i = 0; i < 20; i++) begin
      if (i == 7) home_link_level = 1'b1;
      step();
      if ((fab_home_dat_credit || fab_home_snp_credit) && (first_credit_cycle == 0)) begin
        first_credit_cycle = i;
      end
    end
    if (first_credit_cycle <= 7) condition = 1'b0;
    condition &= initial_credits_settled();
    drain();
    finish_test("link_home_later", condition);

    // Drop the home's link after traffic and bring it back
    $display("test link_drop");
    default_knobs();
    reset_all(2);
    home_link_level = 1'b1;
    run(300);
    drain();
    home_link_level = 1'b0;
    run(6);
    home_link_level = 1'b1;
    run(20);
    condition = initial_credits_settled();
    drain();
    finish_test("link_drop", condition);

    // Send credits in the same cycle as flits leave
    $display("test credit_with_flit");
    default_knobs();
    reset_all(2);
    home_link_level = 1'b1;
    home_manual = 1'b1;
    manual_req_credit = 1'b1;
    manual_srsp_credit = 1'b1;
    manual_ack_credit = 1'b1;
    p_vb = 0;
    p_pwr = 0;
    p_mshr = 100;
    p_srsp = 100;
    p_ack = 100;
    step();
    step();
    manual_req_credit  = 1'b0;
    manual_srsp_credit = 1'b0;
    manual_ack_credit  = 1'b0;
    run(4);
    cover_req_credit_with_flit = 0;
    cover_srsp_credit_with_flit = 0;
    cover_ack_credit_with_flit = 0;
    manual_req_credit = 1'b1;
    manual_srsp_credit = 1'b1;
    manual_ack_credit = 1'b1;
    run(30);
    condition = (cover_req_credit_with_flit >= 25) && (cover_srsp_credit_with_flit >= 25)
        && (cover_ack_credit_with_flit >= 25) && (u_dut.req_credit_count == 1);
    drain();
    finish_test("credit_with_flit", condition);

    // Hold a WriteBackDirty for 9 credits, then keep REQ for it
    $display("test writeback_whole");
    default_knobs();
    reset_all(2);
    home_link_level = 1'b1;
    home_manual = 1'b1;
    manual_req_credit = 1'b0;
    manual_srsp_credit = 1'b0;
    manual_ack_credit = 1'b0;
    p_mshr = 0;
    p_pwr = 0;
    p_vb = 100;
    p_vb_dirty = 100;
    p_dat = 0;
    p_snp = 0;
    run(3);
    cover_writeback_blocked = 0;
    cover_writeback = 0;
    cover_writeback_contended = 0;
    manual_req_credit = 1'b1;
    run(8);
    manual_req_credit = 1'b0;
    run(6);
    condition = (cover_writeback == 0) && (cover_writeback_blocked != 0);
    manual_req_credit = 1'b1;
    step();
    manual_req_credit = 1'b0;
    for (int unsigned i = 0; i < 20; i++) begin
      if ((cover_writeback == 1) && (p_mshr == 0)) begin
        p_mshr = 100;
        p_pwr = 100;
        manual_req_credit = 1'b1;
      end
      step();
    end
    condition &= (cover_writeback != 0) && (cover_writeback_contended >= 6);
    drain();
    finish_test("writeback_whole", condition);

    // Route DAT over every transaction ID
    $display("test dat_routing");
    default_knobs();
    reset_all(2);
    home_link_level = 1'b1;
    p_dat = 100;
    p_snp = 50;
    cover_dat_unexpected = 0;
    run(400);
    condition = cover_dat_unexpected != 0;
    drain();
    condition &= initial_credits_settled();
    finish_test("dat_routing", condition);

    // Reset in the middle of traffic, the two ends coming up in different cycles
    $display("test reset_mid_traffic");
    default_knobs();
    reset_all(2);
    home_link_level = 1'b1;
    run(200);
    #3;
    reset_all(3);
    run(2);
    default_knobs();
    home_link_level = 1'b1;
    run(200);
    #7;
    reset_all(1);
    default_knobs();
    run(5);
    home_link_level = 1'b1;
    run(200);
    drain();
    finish_test("reset_mid_traffic", initial_credits_settled());

    // Run random traffic
    $display("test random (%0d cycles)", RANDOM_CYCLES);
    default_knobs();
    reset_all(2);
    home_link_level = 1'b1;
    cover_rr_all_three = 0;
    cover_dat_credit_with_initial = 0;
    for (int unsigned i = 0; i < RANDOM_CYCLES; i++) begin
      if ((i % 2000) == 0) begin
        p_mshr = 10 + rand_below(80);
        p_vb = 10 + rand_below(60);
        p_pwr = rand_below(30);
        p_dat = 10 + rand_below(90);
        p_snp = 10 + rand_below(90);
        p_home_return = 10 + rand_below(90);
        $display("  cycle %0d of %0d", i, RANDOM_CYCLES);
      end
      step();
    end
    drain();
    finish_test("random", initial_credits_settled() && (cover_rr_all_three != 0));

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "bb_fabric_port_tb failed");
    $finish;
  end

endmodule
