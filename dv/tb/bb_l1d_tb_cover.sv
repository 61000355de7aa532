// Test plan cover points

module bb_l1d_tb_cover
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
  import bb_lsu_pkg::*;
#(
  parameter bit AMO_EN = 1'b1,
  parameter bit SNOOP_FILTER_EN = 1'b1
) ();

  logic          clk;
  logic          rst_n;
  logic          s1_snoop;
  logic          s1_hit;
  moesi_e        s1_state;
  snp_msg_e      s1_msg;
  vb_lookup_t    s1_vb;
  logic          s1_core;
  core_op_e      s1_op;
  logic          lookup;
  logic          lookup_miss;
  logic          lookup_vb_clean;
  logic          lookup_vb_data;
  logic          lookup_victim;
  snp_msg_e      lookup_msg;
  logic          req_valid;
  req_msg_e      req_msg;
  logic          dat_valid;
  dat_flit_t     dat;

  // Tap the design
  assign clk             = dut.clk_i;
  assign rst_n           = dut.rst_ni;
  assign s1_snoop        = dut.u_lsu.u_s1.s1_valid_i && (dut.u_lsu.u_s1.s1_op_i.src == SRC_SNOOP);
  assign s1_hit          = dut.u_lsu.u_s1.snp_hit;
  assign s1_state        = dut.u_lsu.u_s1.snp_state;
  assign s1_msg          = dut.u_lsu.u_s1.s1_op_i.snp_msg;
  assign s1_vb           = dut.u_lsu.u_s1.vb_lookup_s1_i;
  assign s1_core         = dut.u_lsu.u_s1.s1_valid_i && dut.u_lsu.u_s1.s1_op_i.bad_strb;
  assign s1_op           = dut.u_lsu.u_s1.s1_op_i.access.op;
  assign lookup          = dut.u_snoop_ctrl.state_q == 4'd2;
  assign lookup_miss     = lookup && (dut.u_snoop_ctrl.lookup_kind == 3'd0);
  assign lookup_vb_data  = lookup && (dut.u_snoop_ctrl.lookup_kind == 3'd2);
  assign lookup_vb_clean = lookup && (dut.u_snoop_ctrl.lookup_kind == 3'd3);
  assign lookup_victim   = lookup && (dut.u_snoop_ctrl.lookup_kind == 3'd4);
  assign lookup_msg      = dut.u_snoop_ctrl.op_q.msg;
  assign req_valid       = dut.l1d_home_req_valid_o;
  assign req_msg         = dut.l1d_home_req_o.msg;
  assign dat_valid       = dut.home_l1d_dat_valid_i;
  assign dat             = dut.home_l1d_dat_i;

  // Snoop table, array rows
  snp_shared_m : cover property (@(posedge clk) disable iff (!rst_n)
    s1_snoop && s1_hit && s1_msg == SNP_SHARED && s1_state == ST_M);
  snp_shared_o : cover property (@(posedge clk) disable iff (!rst_n)
    s1_snoop && s1_hit && s1_msg == SNP_SHARED && s1_state == ST_O);
  snp_shared_e : cover property (@(posedge clk) disable iff (!rst_n)
    s1_snoop && s1_hit && s1_msg == SNP_SHARED && s1_state == ST_E);
  snp_shared_s : cover property (@(posedge clk) disable iff (!rst_n)
    s1_snoop && s1_hit && s1_msg == SNP_SHARED && s1_state == ST_S);
  snp_invalid_m : cover property (@(posedge clk) disable iff (!rst_n)
    s1_snoop && s1_hit && s1_msg == SNP_INVALID && s1_state == ST_M);
  snp_invalid_o : cover property (@(posedge clk) disable iff (!rst_n)
    s1_snoop && s1_hit && s1_msg == SNP_INVALID && s1_state == ST_O);
  snp_invalid_e : cover property (@(posedge clk) disable iff (!rst_n)
    s1_snoop && s1_hit && s1_msg == SNP_INVALID && s1_state == ST_E);
  snp_invalid_s : cover property (@(posedge clk) disable iff (!rst_n)
    s1_snoop && s1_hit && s1_msg == SNP_INVALID && s1_state == ST_S);

  // Snoop table, line not valid
  snp_shared_i : cover property (@(posedge clk) disable iff (!rst_n)
    (s1_snoop && !s1_hit && !s1_vb.hit && s1_msg == SNP_SHARED)
    || (lookup_miss && lookup_msg == SNP_SHARED));
  snp_invalid_i : cover property (@(posedge clk) disable iff (!rst_n)
    (s1_snoop && !s1_hit && !s1_vb.hit && s1_msg == SNP_INVALID)
    || (lookup_miss && lookup_msg == SNP_INVALID));
  snp_filtered_miss : cover property (@(posedge clk) disable iff (!rst_n) lookup_miss);

  // Snoop table, victim entry rows
  snp_vb_dirty_ready : cover property (@(posedge clk) disable iff (!rst_n)
    (s1_snoop && !s1_hit && s1_vb.hit && s1_vb.dirty && s1_vb.data_ready) || lookup_vb_data);
  snp_vb_dirty_copying : cover property (@(posedge clk) disable iff (!rst_n)
    (s1_snoop && !s1_hit && s1_vb.hit && !s1_vb.data_ready) || lookup_victim);
  snp_vb_clean : cover property (@(posedge clk) disable iff (!rst_n)
    (s1_snoop && !s1_hit && s1_vb.hit && !s1_vb.dirty && s1_vb.data_ready) || lookup_vb_clean);

  // Error table
  err_fill : cover property (@(posedge clk) disable iff (!rst_n)
    dut.u_mshr_file.errors_d.fill_error);
  err_evict_ack : cover property (@(posedge clk) disable iff (!rst_n)
    dut.u_victim_buffer.errors_d.evict_ack_error);
  err_dat_unexpected : cover property (@(posedge clk) disable iff (!rst_n)
    dut.u_mshr_file.errors_d.dat_unexpected || dut.u_victim_buffer.errors_d.dat_unexpected);
  err_snoop_detached : cover property (@(posedge clk) disable iff (!rst_n)
    dut.u_snoop_ctrl.errors_d.snoop_detached);
  err_strobe_load : cover property (@(posedge clk) disable iff (!rst_n) s1_core && s1_op == OP_LOAD);
  err_strobe_store : cover property (@(posedge clk) disable iff (!rst_n) s1_core && s1_op == OP_STORE);
  err_strobe_lr : cover property (@(posedge clk) disable iff (!rst_n) s1_core && s1_op == OP_LR);
  err_strobe_sc : cover property (@(posedge clk) disable iff (!rst_n) s1_core && s1_op == OP_SC);
  err_strobe_amo : cover property (@(posedge clk) disable iff (!rst_n) s1_core && s1_op == OP_AMO);
  err_apb_slverr : cover property (@(posedge clk) disable iff (!rst_n)
    dut.l1d_apb_pready_o && dut.l1d_apb_pslverr_o);

  // Races against the MSHRs and the victim buffer
  race_upgrade_line_lost : cover property (@(posedge clk) disable iff (!rst_n)
    dut.u_lsu.u_s1.line_lost_s1_o);
  race_evict_retry : cover property (@(posedge clk) disable iff (!rst_n)
    dut.u_lsu.u_s1.evict_result_s1_o == EVICT_RETRY);
  req_upgrade : cover property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_msg == REQ_UPGRADE);

  // Build options
  if (!AMO_EN) begin : g_no_amo
    build_amo_uncached : cover property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_msg == REQ_ATOMIC_UNCACHED);
    build_atomic_data : cover property (@(posedge clk) disable iff (!rst_n)
      dat_valid && dat.msg == DAT_ATOMIC_DATA);
  end else begin : g_amo
    build_amo_in_cache : cover property (@(posedge clk) disable iff (!rst_n)
      s1_snoop == 1'b0 && dut.u_lsu.u_s1.s1_valid_i && s1_op == OP_AMO
      && dut.u_lsu.u_s1.s1_op_i.src == SRC_CORE);
  end
  if (!SNOOP_FILTER_EN) begin : g_no_filter
    build_snoop_miss_in_s1 : cover property (@(posedge clk) disable iff (!rst_n)
      s1_snoop && !s1_hit && !s1_vb.hit);
  end else begin : g_filter
    build_snoop_filtered : cover property (@(posedge clk) disable iff (!rst_n) lookup_miss);
  end

endmodule

bind bb_l1d_tb bb_l1d_tb_cover #(
  .AMO_EN         (AMO_EN),
  .SNOOP_FILTER_EN(SNOOP_FILTER_EN)
) u_cover ();
