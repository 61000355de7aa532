// Tag, state and data arrays

module bb_arrays
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Tag macros
  input  logic            lsu_arr_tag_rd_s0_i,
  input  logic            lsu_arr_tag_wr_s0_i,
  input  set_t            lsu_arr_tag_set_s0_i,
  input  way_t            lsu_arr_tag_wr_way_s0_i,
  input  tag_t            lsu_arr_tag_wr_tag_s0_i,
  output tag_t [WAYS-1:0] arr_lsu_tag_s1_o,

  // Way prediction lookup
  input  set_t      lsu_arr_pred_set_s0_i,
  input  utag_t     lsu_arr_pred_utag_s0_i,
  output way_mask_t arr_lsu_pred_match_s0_o,

  // State and PLRU read
  input  set_t                lsu_arr_state_set_s1_i,
  output moesi_e [  WAYS-1:0] arr_lsu_state_s1_o,
  output logic   [PLRU_W-1:0] arr_lsu_plru_s1_o,

  // State, utag and PLRU updates
  input logic   lsu_arr_state_wr_s2_i,
  input set_t   lsu_arr_state_wr_set_s2_i,
  input way_t   lsu_arr_state_wr_way_s2_i,
  input moesi_e lsu_arr_state_wr_state_s2_i,
  input logic   lsu_arr_utag_wr_s2_i,
  input utag_t  lsu_arr_utag_wr_utag_s2_i,
  input logic   lsu_arr_plru_touch_s2_i,
  input set_t   lsu_arr_plru_touch_set_s2_i,
  input way_t   lsu_arr_plru_touch_way_s2_i,

  // Pipeline bank access
  input  way_mask_t lsu_arr_bank_pred_rd_s0_i,
  input  logic      lsu_arr_bank_phased_rd_s1_i,
  // verilator lint_off UNUSEDSIGNAL
  // The load flag is only probed by the testbench for its bank-enable count.
  input  logic      lsu_arr_bank_rd_load_i,
  // verilator lint_on UNUSEDSIGNAL
  input  bank_rd_t  lsu_arr_bank_rd_i,
  output data_t     arr_lsu_bank_rdata_o,
  input  logic      lsu_arr_bank_wr_valid_i,
  input  bank_wr_t  lsu_arr_bank_wr_i,
  output logic      arr_lsu_bank_wr_ready_o,

  // Snoop burst
  input  logic       lsu_arr_snp_burst_valid_s1_i,
  input  burst_req_t lsu_arr_snp_burst_s1_i,
  output logic       arr_lsu_snp_burst_busy_o,
  input  logic       lsu_arr_snoop_hold_i,

  // Install write queue
  input  logic          mshr_arr_inst_valid_i,
  input  install_beat_t mshr_arr_inst_i,
  output logic          arr_mshr_inst_done_valid_o,
  output install_done_t arr_mshr_inst_done_o,

  // Victim copy
  input  logic        vb_arr_copy_valid_i,
  input  burst_req_t  vb_arr_copy_i,
  output logic        arr_vb_copy_ready_o,
  output logic        arr_vb_beat_valid_o,
  output burst_beat_t arr_vb_beat_o,

  // Snoop controller
  output logic                   arr_snp_beat_valid_o,
  output burst_beat_t            arr_snp_beat_o,
  input  set_t                   snp_arr_state_set_i,
  output moesi_e      [WAYS-1:0] arr_snp_state_o
);

  localparam int unsigned BANK_ROWS = SETS * DWORDS;
  localparam int unsigned TAG_ROWS = 256;
  localparam int unsigned TAG_ROW_W = $clog2(TAG_ROWS);
  localparam int unsigned TAG_MACRO_W = 32;
  localparam dword_t LAST_DWORD = dword_t'(DWORDS - 1);

  // Tree-PLRU bits
  localparam int unsigned PLRU_ROOT = 0;
  localparam int unsigned PLRU_LOW_PAIR = 1;
  localparam int unsigned PLRU_HIGH_PAIR = 2;

  typedef moesi_e [WAYS-1:0] way_states_t;
  typedef utag_t [WAYS-1:0] way_utags_t;
  typedef logic [PLRU_W-1:0] plru_t;

  function automatic data_t strb_to_mask(strb_t strb);
    data_t mask;
    for (int unsigned i = 0; i < STRB_W; i++) begin
      mask[i*8+:8] = {8{strb[i]}};
    end
    return mask;
  endfunction

  // Point every bit on the path of the touched way away from it
  function automatic plru_t plru_touch(plru_t bits, way_t way);
    plru_t touched;
    touched = bits;
    touched[PLRU_ROOT] = ~way[1];
    if (way[1]) begin
      touched[PLRU_HIGH_PAIR] = ~way[0];
    end else begin
      touched[PLRU_LOW_PAIR] = ~way[0];
    end
    return touched;
  endfunction

  function automatic way_states_t state_bypass(way_states_t stored, logic hit, way_t way,
                                               moesi_e state);
    way_states_t states;
    states = stored;
    if (hit) begin
      states[way] = state;
    end
    return states;
  endfunction

  // State, utag and PLRU flops

  way_states_t [SETS-1:0] state_q;
  way_utags_t  [SETS-1:0] utag_q;
  plru_t       [SETS-1:0] plru_q;

  logic                   pred_state_hit_s0;
  logic                   pred_utag_hit_s0;
  way_mask_t [SETS-1:0]   pred_valid_all_s0;
  way_mask_t              pred_valid_s0;
  way_utags_t             pred_utags_s0;
  logic                   pred_wr_valid_s0;
  logic                   lsu_state_hit_s1;
  logic                   snp_state_hit;
  logic                   plru_hit_s1;
  plru_t                  plru_stored_s1;

  // Write the state of one way
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: '{default: ST_I}};
    end else if (lsu_arr_state_wr_s2_i) begin
      state_q[lsu_arr_state_wr_set_s2_i][lsu_arr_state_wr_way_s2_i] <= lsu_arr_state_wr_state_s2_i;
    end
  end

  // Write the utag of an installed way
  always_ff @(posedge clk_i) begin
    if (lsu_arr_utag_wr_s2_i) begin
      utag_q[lsu_arr_state_wr_set_s2_i][lsu_arr_state_wr_way_s2_i] <= lsu_arr_utag_wr_utag_s2_i;
    end
  end

  // Touch the PLRU tree of one set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plru_q <= '0;
    end else if (lsu_arr_plru_touch_s2_i) begin
      plru_q[lsu_arr_plru_touch_set_s2_i] <=
        plru_touch(plru_q[lsu_arr_plru_touch_set_s2_i], lsu_arr_plru_touch_way_s2_i);
    end
  end

  // Match this cycle's writes against every read set
  assign pred_state_hit_s0 = lsu_arr_state_wr_s2_i &&
      (lsu_arr_state_wr_set_s2_i == lsu_arr_pred_set_s0_i);
  assign pred_utag_hit_s0 = lsu_arr_utag_wr_s2_i &&
      (lsu_arr_state_wr_set_s2_i == lsu_arr_pred_set_s0_i);
  assign lsu_state_hit_s1 = lsu_arr_state_wr_s2_i &&
      (lsu_arr_state_wr_set_s2_i == lsu_arr_state_set_s1_i);
  assign snp_state_hit = lsu_arr_state_wr_s2_i &&
      (lsu_arr_state_wr_set_s2_i == snp_arr_state_set_i);
  assign plru_hit_s1 = lsu_arr_plru_touch_s2_i &&
      (lsu_arr_plru_touch_set_s2_i == lsu_arr_state_set_s1_i);

  // Decode the valid bit of every set and way ahead of the select
  // The prediction set and utag arrive late from a core input. The state decode runs from flops
  // before the 128:1 select, so only the utag compare follows it, and the utag fold runs beside
  // the select. Comparing every set before the select was measured deeper, because the fold then
  // sits in series with the compare.
  for (genvar set = 0; set < SETS; set++) begin : g_pred_set
    for (genvar way = 0; way < WAYS; way++) begin : g_pred_way
      assign pred_valid_all_s0[set][way] = state_valid(state_q[set][way]);
    end
  end

  assign pred_valid_s0 = pred_valid_all_s0[lsu_arr_pred_set_s0_i];
  assign pred_utags_s0 = utag_q[lsu_arr_pred_set_s0_i];
  assign pred_wr_valid_s0 = state_valid(lsu_arr_state_wr_state_s2_i);

  // Apply this cycle's write per way after the select, then compare
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      logic  written;
      logic  valid;
      utag_t utag;
      written = lsu_arr_state_wr_way_s2_i == way_t'(w);
      valid   = (pred_state_hit_s0 && written) ? pred_wr_valid_s0 : pred_valid_s0[w];
      utag    = (pred_utag_hit_s0 && written) ? lsu_arr_utag_wr_utag_s2_i : pred_utags_s0[w];
      arr_lsu_pred_match_s0_o[w] = valid && (utag == lsu_arr_pred_utag_s0_i);
    end
  end

  // Read with this cycle's write applied
  assign arr_lsu_state_s1_o = state_bypass(
    state_q[lsu_arr_state_set_s1_i],
    lsu_state_hit_s1,
    lsu_arr_state_wr_way_s2_i,
    lsu_arr_state_wr_state_s2_i
  );
  assign arr_snp_state_o = state_bypass(
    state_q[snp_arr_state_set_i],
    snp_state_hit,
    lsu_arr_state_wr_way_s2_i,
    lsu_arr_state_wr_state_s2_i
  );
  assign plru_stored_s1 = plru_q[lsu_arr_state_set_s1_i];

  always_comb begin
    if (plru_hit_s1) begin
      arr_lsu_plru_s1_o = plru_touch(plru_stored_s1, lsu_arr_plru_touch_way_s2_i);
    end else begin
      arr_lsu_plru_s1_o = plru_stored_s1;
    end
  end

  // Tag macros

  logic [  TAG_ROW_W-1:0] tag_row_s0;
  logic [TAG_MACRO_W-1:0] tag_wdata_s0;

  assign tag_row_s0   = TAG_ROW_W'(lsu_arr_tag_set_s0_i);
  assign tag_wdata_s0 = TAG_MACRO_W'(lsu_arr_tag_wr_tag_s0_i);

  for (genvar way = 0; way < WAYS; way++) begin : g_tag
    logic tag_req_s0;
    // verilator lint_off UNUSEDSIGNAL
    // Bits above the tag are written as zero and never read.
    logic [TAG_MACRO_W-1:0] tag_rdata_s1;
    // verilator lint_on UNUSEDSIGNAL

    assign tag_req_s0 = lsu_arr_tag_rd_s0_i ||
        (lsu_arr_tag_wr_s0_i && (lsu_arr_tag_wr_way_s0_i == way_t'(way)));

    bb_sram_sp #(
      .DEPTH(TAG_ROWS),
      .WIDTH(TAG_MACRO_W)
    ) u_tag (
      .clk_i  (clk_i),
      .req_i  (tag_req_s0),
      .we_i   (lsu_arr_tag_wr_s0_i),
      .addr_i (tag_row_s0),
      .wdata_i(tag_wdata_s0),
      .wmask_i('1),
      .rdata_o(tag_rdata_s1)
    );

    assign arr_lsu_tag_s1_o[way] = tag_rdata_s1[TAG_W-1:0];
  end

  // Snoop burst reader

  logic      snp_active_q;
  set_t      snp_set_q;
  way_t      snp_way_q;
  dword_t    snp_dword_q;
  logic      snp_start;
  logic      snp_rd_valid;
  way_t      snp_rd_way;
  dword_t    snp_rd_dword;
  bank_row_t snp_rd_row;
  logic      snp_beat_valid_q;
  way_t      snp_beat_way_q;
  dword_t    snp_beat_dword_q;

  assign snp_start = lsu_arr_snp_burst_valid_s1_i && !snp_active_q;

  // Issue dword 0 in the start cycle, then one dword per cycle
  always_comb begin
    snp_rd_valid = snp_active_q || lsu_arr_snp_burst_valid_s1_i;
    if (snp_active_q) begin
      snp_rd_way   = snp_way_q;
      snp_rd_dword = snp_dword_q;
      snp_rd_row   = {snp_set_q, snp_dword_q};
    end else begin
      snp_rd_way   = lsu_arr_snp_burst_s1_i.way;
      snp_rd_dword = '0;
      snp_rd_row   = {lsu_arr_snp_burst_s1_i.set, dword_t'(0)};
    end
  end

  // Count the burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_active_q <= 1'b0;
      snp_dword_q  <= '0;
    end else if (snp_rd_valid) begin
      snp_active_q <= snp_rd_dword != LAST_DWORD;
      snp_dword_q  <= snp_rd_dword + dword_t'(1);
    end
  end

  // Capture the line at the start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_set_q <= '0;
      snp_way_q <= '0;
    end else if (snp_start) begin
      snp_set_q <= lsu_arr_snp_burst_s1_i.set;
      snp_way_q <= lsu_arr_snp_burst_s1_i.way;
    end
  end

  // Mark the beat read this cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_beat_valid_q <= 1'b0;
    end else begin
      snp_beat_valid_q <= snp_rd_valid;
    end
  end

  // Keep the bank and dword of the beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_beat_way_q   <= '0;
      snp_beat_dword_q <= '0;
    end else if (snp_rd_valid) begin
      snp_beat_way_q   <= snp_rd_way;
      snp_beat_dword_q <= snp_rd_dword;
    end
  end

  assign arr_lsu_snp_burst_busy_o = snp_active_q;

  // Victim copy reader

  logic      copy_active_q;
  set_t      copy_set_q;
  way_t      copy_way_q;
  dword_t    copy_dword_q;
  logic      copy_rd_grant;
  logic      copy_rd_last;
  logic      copy_accept;
  bank_row_t copy_rd_row;
  logic      copy_beat_valid_q;
  way_t      copy_beat_way_q;
  dword_t    copy_beat_dword_q;

  assign copy_rd_row  = {copy_set_q, copy_dword_q};
  assign copy_rd_last = copy_dword_q == LAST_DWORD;

  // Take a copy only while idle
  assign arr_vb_copy_ready_o = !copy_active_q;
  assign copy_accept = vb_arr_copy_valid_i && !copy_active_q;

  // Advance on every granted read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_active_q <= 1'b0;
      copy_dword_q  <= '0;
    end else if (copy_accept) begin
      copy_active_q <= 1'b1;
      copy_dword_q  <= '0;
    end else if (copy_rd_grant) begin
      copy_active_q <= !copy_rd_last;
      copy_dword_q  <= copy_dword_q + dword_t'(1);
    end
  end

  // Capture the line on accept
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_set_q <= '0;
      copy_way_q <= '0;
    end else if (copy_accept) begin
      copy_set_q <= vb_arr_copy_i.set;
      copy_way_q <= vb_arr_copy_i.way;
    end
  end

  // Mark the beat read this cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_beat_valid_q <= 1'b0;
    end else begin
      copy_beat_valid_q <= copy_rd_grant;
    end
  end

  // Keep the bank and dword of the beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_beat_way_q   <= '0;
      copy_beat_dword_q <= '0;
    end else if (copy_rd_grant) begin
      copy_beat_way_q   <= copy_way_q;
      copy_beat_dword_q <= copy_dword_q;
    end
  end

  // Install write queue

  localparam int unsigned INSTALL_COUNT_W = INSTALL_SLOT_W + 1;

  typedef logic [INSTALL_SLOT_W-1:0] install_slot_t;
  typedef logic [INSTALL_COUNT_W-1:0] install_count_t;

  install_beat_t [INSTALL_SLOTS-1:0] install_slot_q;
  install_slot_t                     install_head_q;
  install_slot_t                     install_tail_q;
  install_count_t                    install_count_q;
  install_beat_t                     install_head;
  logic                              install_open;
  logic                              install_pop;
  logic                              install_done_valid_q;
  install_done_t                     install_done_q;

  assign install_head = install_slot_q[install_head_q];

  // Hold the head while a snoop op may still read the old line of a way
  // The pipeline hold already covers S1 of a snoop op, so the burst start input stays out of
  // this term and only the reader's own active flop is added.
  assign install_open = !lsu_arr_snoop_hold_i && !snp_active_q && (install_count_q != '0);

  // Write the pushed beat at the tail
  always_ff @(posedge clk_i) begin
    if (mshr_arr_inst_valid_i) begin
      install_slot_q[install_tail_q] <= mshr_arr_inst_i;
    end
  end

  // Move the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_head_q  <= '0;
      install_tail_q  <= '0;
      install_count_q <= '0;
    end else begin
      if (mshr_arr_inst_valid_i) begin
        install_tail_q <= install_tail_q + install_slot_t'(1);
      end
      if (install_pop) begin
        install_head_q <= install_head_q + install_slot_t'(1);
      end
      if (mshr_arr_inst_valid_i != install_pop) begin
        install_count_q <= mshr_arr_inst_valid_i ? install_count_q + install_count_t'(1) :
                                                   install_count_q - install_count_t'(1);
      end
    end
  end

  // Report each bank write in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_done_valid_q <= 1'b0;
    end else begin
      install_done_valid_q <= install_pop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_done_q <= '0;
    end else if (install_pop) begin
      install_done_q.id   <= install_head.id;
      install_done_q.last <= install_head.last;
    end
  end

  assign arr_mshr_inst_done_valid_o = install_done_valid_q;
  assign arr_mshr_inst_done_o       = install_done_q;

  // Bank arbitration

  way_mask_t bank_snp_rd_req;
  way_mask_t bank_phased_rd_sel;
  way_mask_t bank_pipe_rd_sel;
  way_mask_t bank_pipe_wr_req;
  way_mask_t bank_fore_req;
  way_mask_t bank_inst_req;
  way_mask_t bank_copy_req;
  way_mask_t bank_pipe_wr_sel;
  way_mask_t bank_inst_sel;
  way_mask_t bank_copy_sel;
  // Synthesis keeps these nets, so that the predicted read stays in the last gate of each
  // macro control and is not merged back into the deeper logic in front of it.
  (* keep *) way_mask_t bank_pred_rd_sel;
  (* keep *) way_mask_t bank_early_req;
  (* keep *) way_mask_t bank_early_we;

  // Decode the users of each bank
  for (genvar way = 0; way < WAYS; way++) begin : g_bank_req
    assign bank_snp_rd_req[way] = snp_rd_valid && (snp_rd_way == way_t'(way));
    assign bank_phased_rd_sel[way] = lsu_arr_bank_phased_rd_s1_i &&
        (lsu_arr_bank_rd_i.way == way_t'(way));
    assign bank_pipe_wr_req[way] = lsu_arr_bank_wr_valid_i &&
        (lsu_arr_bank_wr_i.way == way_t'(way));
    assign bank_inst_req[way] = install_open && (install_head.way == way_t'(way));
    assign bank_copy_req[way] = copy_active_q && (copy_way_q == way_t'(way));
  end

  // The predicted read is already one-hot per bank from S0. The pipeline never reads the bank
  // of a snoop burst, so this read takes the bank without a qualifier.
  assign bank_pred_rd_sel = lsu_arr_bank_pred_rd_s0_i;
  assign bank_pipe_rd_sel = bank_phased_rd_sel | bank_pred_rd_sel;

  // Grant by fixed priority
  assign bank_fore_req = bank_snp_rd_req | bank_pipe_rd_sel | bank_pipe_wr_req;
  assign bank_pipe_wr_sel = bank_pipe_wr_req & ~bank_snp_rd_req & ~bank_pipe_rd_sel;
  assign bank_inst_sel = bank_inst_req & ~bank_fore_req;
  assign bank_copy_sel = bank_copy_req & ~bank_inst_req & ~bank_fore_req;

  assign arr_lsu_bank_wr_ready_o = !bank_snp_rd_req[lsu_arr_bank_wr_i.way] &&
      !bank_pipe_rd_sel[lsu_arr_bank_wr_i.way];

  // Advance the background users
  assign install_pop   = |bank_inst_sel;
  assign copy_rd_grant = |bank_copy_sel;

  // Build each macro control without the predicted read
  // The predicted read enters the enable, write enable and row in the last gate of each, so
  // that the core request sees one gate between the prediction and the macro pins.
  assign bank_early_req = bank_snp_rd_req | bank_phased_rd_sel | bank_pipe_wr_req |
      bank_inst_req | bank_copy_req;
  assign bank_early_we = (bank_pipe_wr_req | bank_inst_req) & ~bank_snp_rd_req &
      ~bank_phased_rd_sel;

  // Data banks

  data_t [WAYS-1:0] bank_rdata;
  way_t             pipe_rd_way_q;
  way_t             pipe_rd_way;
  logic             pipe_rd_valid;

  for (genvar way = 0; way < WAYS; way++) begin : g_bank
    logic      bank_req;
    logic      bank_we;
    bank_row_t bank_row;
    (* keep *) bank_row_t bank_early_row;
    bank_row_t bank_back_row;
    data_t     bank_wdata;
    data_t     bank_wmask;

    assign bank_req = bank_pred_rd_sel[way] || bank_early_req[way];
    assign bank_we  = bank_early_we[way] && !bank_pred_rd_sel[way];

    // Select the row of the background user from flops
    assign bank_back_row = bank_inst_req[way] ? install_head.row : copy_rd_row;

    // Select the row of the other users
    always_comb begin
      if (bank_phased_rd_sel[way]) begin
        bank_early_row = lsu_arr_bank_rd_i.row;
      end else if (bank_snp_rd_req[way]) begin
        bank_early_row = snp_rd_row;
      end else if (bank_pipe_wr_req[way]) begin
        bank_early_row = lsu_arr_bank_wr_i.row;
      end else begin
        bank_early_row = bank_back_row;
      end
    end

    // Give the predicted read the last level
    assign bank_row = bank_pred_rd_sel[way] ? lsu_arr_bank_rd_i.row : bank_early_row;

    // Select the write data, an install with every byte
    always_comb begin
      if (bank_pipe_wr_req[way]) begin
        bank_wdata = lsu_arr_bank_wr_i.data;
        bank_wmask = strb_to_mask(lsu_arr_bank_wr_i.strb);
      end else begin
        bank_wdata = install_head.data;
        bank_wmask = '1;
      end
    end

    bb_sram_sp #(
      .DEPTH(BANK_ROWS),
      .WIDTH(DATA_W)
    ) u_bank (
      .clk_i  (clk_i),
      .req_i  (bank_req),
      .we_i   (bank_we),
      .addr_i (bank_row),
      .wdata_i(bank_wdata),
      .wmask_i(bank_wmask),
      .rdata_o(bank_rdata[way])
    );
  end

  // Remember the way of the pipeline read
  assign pipe_rd_valid = |bank_pipe_rd_sel;

  // Encode the one-hot read
  always_comb begin
    pipe_rd_way = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (bank_pipe_rd_sel[w]) begin
        pipe_rd_way = pipe_rd_way | way_t'(w);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_rd_way_q <= '0;
    end else if (pipe_rd_valid) begin
      pipe_rd_way_q <= pipe_rd_way;
    end
  end

  // Select the bank of each reader
  assign arr_lsu_bank_rdata_o = bank_rdata[pipe_rd_way_q];

  assign arr_snp_beat_valid_o = snp_beat_valid_q;
  assign arr_snp_beat_o.beat  = snp_beat_dword_q;
  assign arr_snp_beat_o.data  = bank_rdata[snp_beat_way_q];

  assign arr_vb_beat_valid_o  = copy_beat_valid_q;
  assign arr_vb_beat_o.beat   = copy_beat_dword_q;
  assign arr_vb_beat_o.data   = bank_rdata[copy_beat_way_q];

endmodule
