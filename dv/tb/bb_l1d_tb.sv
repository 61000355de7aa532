// Bushbaby-L1D top-level testbench

module bb_l1d_tb;
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
  import bb_l1d_tb_pkg::*;
  import bb_l1d_tb_tests_pkg::*;

  parameter bit AMO_EN = 1'b1;
  parameter bit SNOOP_FILTER_EN = 1'b1;

  logic clk;

  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  bb_l1d_tb_if bus (.clk(clk));

  bb_l1d #(
    .AMO_EN         (AMO_EN),
    .SNOOP_FILTER_EN(SNOOP_FILTER_EN)
  ) dut (
    .clk_i                (clk),
    .rst_ni               (bus.rst_n),
    .core_l1d_req_valid_i (bus.core_req_valid),
    .l1d_core_req_ready_o (bus.core_req_ready),
    .core_l1d_req_i       (bus.core_req),
    .l1d_core_rsp_valid_o (bus.core_rsp_valid),
    .l1d_core_rsp_o       (bus.core_rsp),
    .l1d_home_link_up_o   (bus.l1d_link_up),
    .home_l1d_link_up_i   (bus.home_link_up),
    .l1d_home_req_valid_o (bus.req_valid),
    .l1d_home_req_o       (bus.req),
    .home_l1d_req_credit_i(bus.req_credit),
    .home_l1d_snp_valid_i (bus.snp_valid),
    .home_l1d_snp_i       (bus.snp),
    .l1d_home_snp_credit_o(bus.snp_credit),
    .l1d_home_srsp_valid_o(bus.srsp_valid),
    .l1d_home_srsp_o      (bus.srsp),
    .home_l1d_srsp_credit_i(bus.srsp_credit),
    .home_l1d_dat_valid_i (bus.dat_valid),
    .home_l1d_dat_i       (bus.dat),
    .l1d_home_dat_credit_o(bus.dat_credit),
    .l1d_home_ack_valid_o (bus.ack_valid),
    .l1d_home_ack_o       (bus.ack),
    .home_l1d_ack_credit_i(bus.ack_credit),
    .apb_l1d_psel_i       (bus.psel),
    .apb_l1d_penable_i    (bus.penable),
    .apb_l1d_pwrite_i     (bus.pwrite),
    .apb_l1d_paddr_i      (bus.paddr),
    .apb_l1d_pwdata_i     (bus.pwdata),
    .apb_l1d_pstrb_i      (bus.pstrb),
    .apb_l1d_pprot_i      (bus.pprot),
    .l1d_apb_pready_o     (bus.pready),
    .l1d_apb_prdata_o     (bus.prdata),
    .l1d_apb_pslverr_o    (bus.pslverr),
    .l1d_irq_o            (bus.irq),
    .l1d_pwr_down_ready_o (bus.pwr_down_ready)
  );

  bb_l1d_tb_probes probes (
    .clk             (clk),
    .rst_n           (bus.rst_n),
    .probes_connected(bus.probes_connected),
    .data_read_count (bus.data_read_count),
    .tag_enable_count(bus.tag_enable_count),
    .tag_enable_q    (bus.tag_enable_q)
  );

  // Select the test and its seed
  initial begin
    string       name;
    int unsigned seed;
    test_runner  runner;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    runner = new(bus, AMO_EN, SNOOP_FILTER_EN, seed);
    runner.run(name);
  end

endmodule
