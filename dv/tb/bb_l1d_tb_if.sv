// Bushbaby-L1D testbench interface

interface bb_l1d_tb_if
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
  input logic clk
);

  logic rst_n;

  // Core port
  logic      core_req_valid;
  logic      core_req_ready;
  core_req_t core_req;
  logic      core_rsp_valid;
  core_rsp_t core_rsp;

  // Link state
  logic l1d_link_up;
  logic home_link_up;

  // REQ
  logic      req_valid;
  req_flit_t req;
  logic      req_credit;

  // SNP
  logic      snp_valid;
  snp_flit_t snp;
  logic      snp_credit;

  // SRSP
  logic       srsp_valid;
  srsp_flit_t srsp;
  logic       srsp_credit;

  // DAT
  logic      dat_valid;
  dat_flit_t dat;
  logic      dat_credit;

  // ACK
  logic      ack_valid;
  ack_flit_t ack;
  logic      ack_credit;

  // APB
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;

  // Interrupt and power
  logic irq;
  logic pwr_down_ready;

  // Array probes, registered so that a sample at the falling edge shows the previous cycle
  logic        probes_connected;
  logic [63:0] data_read_count;
  logic [63:0] tag_enable_count;
  logic        tag_enable_q;

endinterface
