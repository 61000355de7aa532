// Bushbaby home node testbench interface

interface bb_home_tb_if
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
  input logic clk
);

  logic rst_n;

  // Cache ports
  logic       [CACHES-1:0] l1d_link_up;
  logic       [CACHES-1:0] home_link_up;
  logic       [CACHES-1:0] req_valid;
  req_flit_t  [CACHES-1:0] req;
  logic       [CACHES-1:0] req_credit;
  logic       [CACHES-1:0] snp_valid;
  snp_flit_t  [CACHES-1:0] snp;
  logic       [CACHES-1:0] snp_credit;
  logic       [CACHES-1:0] srsp_valid;
  srsp_flit_t [CACHES-1:0] srsp;
  logic       [CACHES-1:0] srsp_credit;
  logic       [CACHES-1:0] dat_valid;
  dat_flit_t  [CACHES-1:0] dat;
  logic       [CACHES-1:0] dat_credit;
  logic       [CACHES-1:0] ack_valid;
  ack_flit_t  [CACHES-1:0] ack;
  logic       [CACHES-1:0] ack_credit;

  // I/O port
  logic         io_link_up;
  logic         home_io_link_up;
  logic         io_req_valid;
  io_req_flit_t io_req;
  logic         io_req_credit;
  logic         io_rsp_valid;
  io_rsp_flit_t io_rsp;
  logic         io_rsp_credit;

  // AXI4
  logic    ar_valid;
  axi_ax_t ar;
  logic    ar_ready;
  logic    r_valid;
  axi_r_t  r;
  logic    r_ready;
  logic    aw_valid;
  axi_ax_t aw;
  logic    aw_ready;
  logic    w_valid;
  axi_w_t  w;
  logic    w_ready;
  logic    b_valid;
  axi_b_t  b;
  logic    b_ready;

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

  logic irq;

endinterface
