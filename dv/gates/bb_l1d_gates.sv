// Gate-level stand-in for the bb_l1d top

// The testbench instantiates bb_l1d with build options and typed ports, so this shell takes them
// and passes the flat ports on to the netlist, which is renamed bb_l1d_netlist when it is prepared.
module bb_l1d
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
#(
    parameter bit AMO_EN = 1'b1,
    parameter bit SNOOP_FILTER_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Core request and response
    input  logic      core_l1d_req_valid_i,
    output logic      l1d_core_req_ready_o,
    input  core_req_t core_l1d_req_i,
    output logic      l1d_core_rsp_valid_o,
    output core_rsp_t l1d_core_rsp_o,

    // Link state
    output logic l1d_home_link_up_o,
    input  logic home_l1d_link_up_i,

    // REQ
    output logic      l1d_home_req_valid_o,
    output req_flit_t l1d_home_req_o,
    input  logic      home_l1d_req_credit_i,

    // SNP
    input  logic      home_l1d_snp_valid_i,
    input  snp_flit_t home_l1d_snp_i,
    output logic      l1d_home_snp_credit_o,

    // SRSP
    output logic       l1d_home_srsp_valid_o,
    output srsp_flit_t l1d_home_srsp_o,
    input  logic       home_l1d_srsp_credit_i,

    // DAT
    input  logic      home_l1d_dat_valid_i,
    input  dat_flit_t home_l1d_dat_i,
    output logic      l1d_home_dat_credit_o,

    // ACK
    output logic      l1d_home_ack_valid_o,
    output ack_flit_t l1d_home_ack_o,
    input  logic      home_l1d_ack_credit_i,

    // APB4 slave
    input  logic                  apb_l1d_psel_i,
    input  logic                  apb_l1d_penable_i,
    input  logic                  apb_l1d_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_l1d_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_l1d_pwdata_i,
    input  logic [           3:0] apb_l1d_pstrb_i,
    input  logic [           2:0] apb_l1d_pprot_i,
    output logic                  l1d_apb_pready_o,
    output logic [APB_DATA_W-1:0] l1d_apb_prdata_o,
    output logic                  l1d_apb_pslverr_o,

    // Interrupt and power
    output logic l1d_irq_o,
    output logic l1d_pwr_down_ready_o
);

  // Reject builds the netlist was not synthesized for
  if (!AMO_EN || !SNOOP_FILTER_EN) begin : g_build_check
    $error("bb_l1d: the netlist is synthesized with AMO_EN=1 and SNOOP_FILTER_EN=1 only");
  end

  bb_l1d_netlist u_netlist (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .core_l1d_req_valid_i  (core_l1d_req_valid_i),
      .l1d_core_req_ready_o  (l1d_core_req_ready_o),
      .core_l1d_req_i        (core_l1d_req_i),
      .l1d_core_rsp_valid_o  (l1d_core_rsp_valid_o),
      .l1d_core_rsp_o        (l1d_core_rsp_o),
      .l1d_home_link_up_o    (l1d_home_link_up_o),
      .home_l1d_link_up_i    (home_l1d_link_up_i),
      .l1d_home_req_valid_o  (l1d_home_req_valid_o),
      .l1d_home_req_o        (l1d_home_req_o),
      .home_l1d_req_credit_i (home_l1d_req_credit_i),
      .home_l1d_snp_valid_i  (home_l1d_snp_valid_i),
      .home_l1d_snp_i        (home_l1d_snp_i),
      .l1d_home_snp_credit_o (l1d_home_snp_credit_o),
      .l1d_home_srsp_valid_o (l1d_home_srsp_valid_o),
      .l1d_home_srsp_o       (l1d_home_srsp_o),
      .home_l1d_srsp_credit_i(home_l1d_srsp_credit_i),
      .home_l1d_dat_valid_i  (home_l1d_dat_valid_i),
      .home_l1d_dat_i        (home_l1d_dat_i),
      .l1d_home_dat_credit_o (l1d_home_dat_credit_o),
      .l1d_home_ack_valid_o  (l1d_home_ack_valid_o),
      .l1d_home_ack_o        (l1d_home_ack_o),
      .home_l1d_ack_credit_i (home_l1d_ack_credit_i),
      .apb_l1d_psel_i        (apb_l1d_psel_i),
      .apb_l1d_penable_i     (apb_l1d_penable_i),
      .apb_l1d_pwrite_i      (apb_l1d_pwrite_i),
      .apb_l1d_paddr_i       (apb_l1d_paddr_i),
      .apb_l1d_pwdata_i      (apb_l1d_pwdata_i),
      .apb_l1d_pstrb_i       (apb_l1d_pstrb_i),
      .apb_l1d_pprot_i       (apb_l1d_pprot_i),
      .l1d_apb_pready_o      (l1d_apb_pready_o),
      .l1d_apb_prdata_o      (l1d_apb_prdata_o),
      .l1d_apb_pslverr_o     (l1d_apb_pslverr_o),
      .l1d_irq_o             (l1d_irq_o),
      .l1d_pwr_down_ready_o  (l1d_pwr_down_ready_o)
  );

endmodule
