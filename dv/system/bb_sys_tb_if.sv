// System testbench interfaces

// One core and its L1D, with the fabric link to the home
interface bb_sys_core_if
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

  // Fabric link
  logic       l1d_link_up;
  logic       home_link_up;
  logic       req_valid;
  req_flit_t  req;
  logic       req_credit;
  logic       snp_valid;
  snp_flit_t  snp;
  logic       snp_credit;
  logic       srsp_valid;
  srsp_flit_t srsp;
  logic       srsp_credit;
  logic       dat_valid;
  dat_flit_t  dat;
  logic       dat_credit;
  logic       ack_valid;
  ack_flit_t  ack;
  logic       ack_credit;

  // APB
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  logic irq;
  logic pwr_down_ready;

endinterface

// The home's own ports: I/O, memory and registers
interface bb_sys_home_if
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
  input logic clk
);

  logic rst_n;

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
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  logic irq;

endinterface
