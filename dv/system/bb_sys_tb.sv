// Four-cache system testbench

module bb_sys_tb;
  import bb_fabric_pkg::*;
  import bb_sys_tb_pkg::*;

  parameter bit AMO_EN = 1'b1;
  parameter bit SNOOP_FILTER_EN = 1'b1;

  localparam int unsigned N = bb_home_pkg::CACHES;

  logic clk;

  // Run the 80 MHz clock
  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  bb_sys_core_if core_bus[N] (.clk(clk));
  bb_sys_home_if home_bus (.clk(clk));

  // Home side of the four links
  logic       [N-1:0] l1d_link_up;
  logic       [N-1:0] home_link_up;
  logic       [N-1:0] req_valid;
  req_flit_t  [N-1:0] req;
  logic       [N-1:0] req_credit;
  logic       [N-1:0] snp_valid;
  snp_flit_t  [N-1:0] snp;
  logic       [N-1:0] snp_credit;
  logic       [N-1:0] srsp_valid;
  srsp_flit_t [N-1:0] srsp;
  logic       [N-1:0] srsp_credit;
  logic       [N-1:0] dat_valid;
  dat_flit_t  [N-1:0] dat;
  logic       [N-1:0] dat_credit;
  logic       [N-1:0] ack_valid;
  ack_flit_t  [N-1:0] ack;
  logic       [N-1:0] ack_credit;

  for (genvar i = 0; i < N; i++) begin : g_cache
    bb_l1d #(
      .AMO_EN         (AMO_EN),
      .SNOOP_FILTER_EN(SNOOP_FILTER_EN)
    ) l1d (
      .clk_i                 (clk),
      .rst_ni                (core_bus[i].rst_n),
      .core_l1d_req_valid_i  (core_bus[i].core_req_valid),
      .l1d_core_req_ready_o  (core_bus[i].core_req_ready),
      .core_l1d_req_i        (core_bus[i].core_req),
      .l1d_core_rsp_valid_o  (core_bus[i].core_rsp_valid),
      .l1d_core_rsp_o        (core_bus[i].core_rsp),
      .l1d_home_link_up_o    (l1d_link_up[i]),
      .home_l1d_link_up_i    (home_link_up[i]),
      .l1d_home_req_valid_o  (req_valid[i]),
      .l1d_home_req_o        (req[i]),
      .home_l1d_req_credit_i (req_credit[i]),
      .home_l1d_snp_valid_i  (snp_valid[i]),
      .home_l1d_snp_i        (snp[i]),
      .l1d_home_snp_credit_o (snp_credit[i]),
      .l1d_home_srsp_valid_o (srsp_valid[i]),
      .l1d_home_srsp_o       (srsp[i]),
      .home_l1d_srsp_credit_i(srsp_credit[i]),
      .home_l1d_dat_valid_i  (dat_valid[i]),
      .home_l1d_dat_i        (dat[i]),
      .l1d_home_dat_credit_o (dat_credit[i]),
      .l1d_home_ack_valid_o  (ack_valid[i]),
      .l1d_home_ack_o        (ack[i]),
      .home_l1d_ack_credit_i (ack_credit[i]),
      .apb_l1d_psel_i        (core_bus[i].psel),
      .apb_l1d_penable_i     (core_bus[i].penable),
      .apb_l1d_pwrite_i      (core_bus[i].pwrite),
      .apb_l1d_paddr_i       (core_bus[i].paddr),
      .apb_l1d_pwdata_i      (core_bus[i].pwdata),
      .apb_l1d_pstrb_i       (core_bus[i].pstrb),
      .apb_l1d_pprot_i       (core_bus[i].pprot),
      .l1d_apb_pready_o      (core_bus[i].pready),
      .l1d_apb_prdata_o      (core_bus[i].prdata),
      .l1d_apb_pslverr_o     (core_bus[i].pslverr),
      .l1d_irq_o             (core_bus[i].irq),
      .l1d_pwr_down_ready_o  (core_bus[i].pwr_down_ready)
    );

    // Mirror the link in the core's interface for the monitors
    assign core_bus[i].l1d_link_up = l1d_link_up[i];
    assign core_bus[i].home_link_up = home_link_up[i];
    assign core_bus[i].req_valid = req_valid[i];
    assign core_bus[i].req = req[i];
    assign core_bus[i].req_credit = req_credit[i];
    assign core_bus[i].snp_valid = snp_valid[i];
    assign core_bus[i].snp = snp[i];
    assign core_bus[i].snp_credit = snp_credit[i];
    assign core_bus[i].srsp_valid = srsp_valid[i];
    assign core_bus[i].srsp = srsp[i];
    assign core_bus[i].srsp_credit = srsp_credit[i];
    assign core_bus[i].dat_valid = dat_valid[i];
    assign core_bus[i].dat = dat[i];
    assign core_bus[i].dat_credit = dat_credit[i];
    assign core_bus[i].ack_valid = ack_valid[i];
    assign core_bus[i].ack = ack[i];
    assign core_bus[i].ack_credit = ack_credit[i];
  end

  bb_home home (
    .clk_i                 (clk),
    .rst_ni                (home_bus.rst_n),
    .l1d_home_link_up_i    (l1d_link_up),
    .home_l1d_link_up_o    (home_link_up),
    .l1d_home_req_valid_i  (req_valid),
    .l1d_home_req_i        (req),
    .home_l1d_req_credit_o (req_credit),
    .home_l1d_snp_valid_o  (snp_valid),
    .home_l1d_snp_o        (snp),
    .l1d_home_snp_credit_i (snp_credit),
    .l1d_home_srsp_valid_i (srsp_valid),
    .l1d_home_srsp_i       (srsp),
    .home_l1d_srsp_credit_o(srsp_credit),
    .home_l1d_dat_valid_o  (dat_valid),
    .home_l1d_dat_o        (dat),
    .l1d_home_dat_credit_i (dat_credit),
    .l1d_home_ack_valid_i  (ack_valid),
    .l1d_home_ack_i        (ack),
    .home_l1d_ack_credit_o (ack_credit),
    .io_home_link_up_i     (home_bus.io_link_up),
    .home_io_link_up_o     (home_bus.home_io_link_up),
    .io_home_req_valid_i   (home_bus.io_req_valid),
    .io_home_req_i         (home_bus.io_req),
    .home_io_req_credit_o  (home_bus.io_req_credit),
    .home_io_rsp_valid_o   (home_bus.io_rsp_valid),
    .home_io_rsp_o         (home_bus.io_rsp),
    .io_home_rsp_credit_i  (home_bus.io_rsp_credit),
    .home_mem_ar_valid_o   (home_bus.ar_valid),
    .home_mem_ar_o         (home_bus.ar),
    .mem_home_ar_ready_i   (home_bus.ar_ready),
    .mem_home_r_valid_i    (home_bus.r_valid),
    .mem_home_r_i          (home_bus.r),
    .home_mem_r_ready_o    (home_bus.r_ready),
    .home_mem_aw_valid_o   (home_bus.aw_valid),
    .home_mem_aw_o         (home_bus.aw),
    .mem_home_aw_ready_i   (home_bus.aw_ready),
    .home_mem_w_valid_o    (home_bus.w_valid),
    .home_mem_w_o          (home_bus.w),
    .mem_home_w_ready_i    (home_bus.w_ready),
    .mem_home_b_valid_i    (home_bus.b_valid),
    .mem_home_b_i          (home_bus.b),
    .home_mem_b_ready_o    (home_bus.b_ready),
    .apb_home_psel_i       (home_bus.psel),
    .apb_home_penable_i    (home_bus.penable),
    .apb_home_pwrite_i     (home_bus.pwrite),
    .apb_home_paddr_i      (home_bus.paddr),
    .apb_home_pwdata_i     (home_bus.pwdata),
    .apb_home_pstrb_i      (home_bus.pstrb),
    .apb_home_pprot_i      (home_bus.pprot),
    .home_apb_pready_o     (home_bus.pready),
    .home_apb_prdata_o     (home_bus.prdata),
    .home_apb_pslverr_o    (home_bus.pslverr),
    .home_irq_o            (home_bus.irq)
  );

  // Select the test and its seed
  initial begin
    string                 name;
    int unsigned           seed;
    virtual bb_sys_core_if cores[N];
    sys_test_runner        runner;
    cores[0] = core_bus[0];
    cores[1] = core_bus[1];
    cores[2] = core_bus[2];
    cores[3] = core_bus[3];
    if (!$value$plusargs("test=%s", name)) name = "sys_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    runner = new(cores, home_bus, AMO_EN, SNOOP_FILTER_EN, seed);
    runner.run(name);
  end

endmodule
