// Bushbaby home node top-level testbench

module bb_home_tb;
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
  import bb_home_tb_pkg::*;

  logic clk;

  // Run the 80 MHz clock
  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  bb_home_tb_if bus (.clk(clk));

  bb_home dut (
    .clk_i                 (clk),
    .rst_ni                (bus.rst_n),
    .l1d_home_link_up_i    (bus.l1d_link_up),
    .home_l1d_link_up_o    (bus.home_link_up),
    .l1d_home_req_valid_i  (bus.req_valid),
    .l1d_home_req_i        (bus.req),
    .home_l1d_req_credit_o (bus.req_credit),
    .home_l1d_snp_valid_o  (bus.snp_valid),
    .home_l1d_snp_o        (bus.snp),
    .l1d_home_snp_credit_i (bus.snp_credit),
    .l1d_home_srsp_valid_i (bus.srsp_valid),
    .l1d_home_srsp_i       (bus.srsp),
    .home_l1d_srsp_credit_o(bus.srsp_credit),
    .home_l1d_dat_valid_o  (bus.dat_valid),
    .home_l1d_dat_o        (bus.dat),
    .l1d_home_dat_credit_i (bus.dat_credit),
    .l1d_home_ack_valid_i  (bus.ack_valid),
    .l1d_home_ack_i        (bus.ack),
    .home_l1d_ack_credit_o (bus.ack_credit),
    .io_home_link_up_i     (bus.io_link_up),
    .home_io_link_up_o     (bus.home_io_link_up),
    .io_home_req_valid_i   (bus.io_req_valid),
    .io_home_req_i         (bus.io_req),
    .home_io_req_credit_o  (bus.io_req_credit),
    .home_io_rsp_valid_o   (bus.io_rsp_valid),
    .home_io_rsp_o         (bus.io_rsp),
    .io_home_rsp_credit_i  (bus.io_rsp_credit),
    .home_mem_ar_valid_o   (bus.ar_valid),
    .home_mem_ar_o         (bus.ar),
    .mem_home_ar_ready_i   (bus.ar_ready),
    .mem_home_r_valid_i    (bus.r_valid),
    .mem_home_r_i          (bus.r),
    .home_mem_r_ready_o    (bus.r_ready),
    .home_mem_aw_valid_o   (bus.aw_valid),
    .home_mem_aw_o         (bus.aw),
    .mem_home_aw_ready_i   (bus.aw_ready),
    .home_mem_w_valid_o    (bus.w_valid),
    .home_mem_w_o          (bus.w),
    .mem_home_w_ready_i    (bus.w_ready),
    .mem_home_b_valid_i    (bus.b_valid),
    .mem_home_b_i          (bus.b),
    .home_mem_b_ready_o    (bus.b_ready),
    .apb_home_psel_i       (bus.psel),
    .apb_home_penable_i    (bus.penable),
    .apb_home_pwrite_i     (bus.pwrite),
    .apb_home_paddr_i      (bus.paddr),
    .apb_home_pwdata_i     (bus.pwdata),
    .apb_home_pstrb_i      (bus.pstrb),
    .apb_home_pprot_i      (bus.pprot),
    .home_apb_pready_o     (bus.pready),
    .home_apb_prdata_o     (bus.prdata),
    .home_apb_pslverr_o    (bus.pslverr),
    .home_irq_o            (bus.irq)
  );

  // Select the test and its seed
  initial begin
    string       name;
    int unsigned seed;
    test_runner  runner;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    runner = new(bus, seed);
    runner.run(name);
  end

endmodule
