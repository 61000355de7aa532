// Power controller checker

module bb_power_ctrl_checker
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       apb_pwr_psel_i,
    input logic                       apb_pwr_penable_i,
    input logic                       apb_pwr_pwrite_i,
    input logic      [APB_ADDR_W-1:0] apb_pwr_paddr_i,
    input logic      [APB_DATA_W-1:0] apb_pwr_pwdata_i,
    input logic      [           3:0] apb_pwr_pstrb_i,
    input logic                       pwr_apb_pready_o,
    input logic                       pwr_apb_pslverr_o,
    input logic                       pwr_down_ready_o,
    input logic                       pwr_lsu_port_close_o,
    input logic                       pwr_lsu_flush_active_o,
    input logic                       pwr_lsu_flush_valid_o,
    input set_t                       pwr_lsu_flush_set_o,
    input logic                       lsu_pwr_flush_ready_i,
    input logic                       mshr_pwr_empty_i,
    input logic                       vb_pwr_empty_i,
    input logic                       pwr_snp_detached_o,
    input logic                       snp_pwr_idle_i,
    input logic                       fab_pwr_snp_valid_i,
    input logic                       fab_pwr_srsp_valid_i,
    input logic                       pwr_fab_req_valid_o,
    input req_flit_t                  pwr_fab_req_o,
    input logic                       fab_pwr_req_ready_i,
    input logic                       cmd_flush,
    input logic                       cmd_power_down,
    input logic                       cmd_attach,
    input logic                       status_attached,
    input logic                       status_flushing,
    input logic                       status_detached,
    input logic                       in_attached
);

  default clocking @(posedge clk_i);
  endclocking

  logic active_q;

  // Check from the first cycle after reset; the reset itself is only used asynchronously
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  default disable iff (!rst_ni || !active_q);

  // APB protocol on the requester side
  a_apb_enable :
  assert property (apb_pwr_penable_i |-> apb_pwr_psel_i);
  a_apb_access :
  assert property (apb_pwr_psel_i && !apb_pwr_penable_i |=> apb_pwr_psel_i && apb_pwr_penable_i);
  a_apb_stable :
  assert property (apb_pwr_psel_i && apb_pwr_penable_i |-> $stable(
      apb_pwr_paddr_i
  ) && $stable(
      apb_pwr_pwrite_i
  ) && $stable(
      apb_pwr_pwdata_i
  ) && $stable(
      apb_pwr_pstrb_i
  ));
  a_apb_end :
  assert property (apb_pwr_psel_i && apb_pwr_penable_i && pwr_apb_pready_o |=> !apb_pwr_penable_i);

  // APB protocol on the completer side
  a_apb_ready :
  assert property (pwr_apb_pready_o |-> apb_pwr_psel_i && apb_pwr_penable_i);
  a_apb_error :
  assert property (pwr_apb_pslverr_o |-> apb_pwr_psel_i && apb_pwr_penable_i);

  // Commands are taken only where they are legal
  a_cmd_flush :
  assert property (cmd_flush || cmd_power_down |-> status_attached && !status_flushing);
  a_cmd_attach :
  assert property (cmd_attach |-> status_detached);
  a_cmd_one :
  assert property ($onehot0({cmd_flush, cmd_power_down, cmd_attach}));

  // The core port is open only while attached and idle
  a_port_closed :
  assert property (pwr_lsu_port_close_o == !in_attached);
  a_down_ready :
  assert property (
    pwr_down_ready_o |-> pwr_lsu_port_close_o && pwr_snp_detached_o && status_detached
  );

  // Power-down ready waits for the answer of a snoop that crossed the Detach
  a_down_ready_snoop_open :
  assert property (pwr_down_ready_o |-> snp_pwr_idle_i && !fab_pwr_srsp_valid_i);
  a_down_ready_snoop_arrival :
  assert property (fab_pwr_snp_valid_i |=> !pwr_down_ready_o);

  // Flush ops run only during the walk and hold until accepted
  a_flush_active :
  assert property (pwr_lsu_flush_valid_o |-> pwr_lsu_flush_active_o);
  a_flush_hold :
  assert property (
    pwr_lsu_flush_valid_o && !lsu_pwr_flush_ready_i
    |=> pwr_lsu_flush_valid_o && $stable(
      pwr_lsu_flush_set_o
  ));
  a_flush_closed :
  assert property (pwr_lsu_flush_active_o |-> pwr_lsu_port_close_o);

  // Attach and Detach requests
  a_req_hold :
  assert property (pwr_fab_req_valid_o && !fab_pwr_req_ready_i |=> pwr_fab_req_valid_o && $stable(
      pwr_fab_req_o
  ));
  a_req_txn :
  assert property (
    pwr_fab_req_valid_o
    |-> (pwr_fab_req_o.txn == TXN_PWR)
        && pwr_fab_req_o.last
        && ((pwr_fab_req_o.msg == REQ_ATTACH) || (pwr_fab_req_o.msg == REQ_DETACH))
  );
  a_detach_empty :
  assert property (pwr_fab_req_valid_o && !$past(
      pwr_fab_req_valid_o
  ) && (pwr_fab_req_o.msg == REQ_DETACH) |-> $past(
      vb_pwr_empty_i && mshr_pwr_empty_i
  ));

endmodule

bind bb_power_ctrl bb_power_ctrl_checker u_power_ctrl_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .apb_pwr_psel_i        (apb_pwr_psel_i),
    .apb_pwr_penable_i     (apb_pwr_penable_i),
    .apb_pwr_pwrite_i      (apb_pwr_pwrite_i),
    .apb_pwr_paddr_i       (apb_pwr_paddr_i),
    .apb_pwr_pwdata_i      (apb_pwr_pwdata_i),
    .apb_pwr_pstrb_i       (apb_pwr_pstrb_i),
    .pwr_apb_pready_o      (pwr_apb_pready_o),
    .pwr_apb_pslverr_o     (pwr_apb_pslverr_o),
    .pwr_down_ready_o      (pwr_down_ready_o),
    .pwr_lsu_port_close_o  (pwr_lsu_port_close_o),
    .pwr_lsu_flush_active_o(pwr_lsu_flush_active_o),
    .pwr_lsu_flush_valid_o (pwr_lsu_flush_valid_o),
    .pwr_lsu_flush_set_o   (pwr_lsu_flush_set_o),
    .lsu_pwr_flush_ready_i (lsu_pwr_flush_ready_i),
    .mshr_pwr_empty_i      (mshr_pwr_empty_i),
    .vb_pwr_empty_i        (vb_pwr_empty_i),
    .pwr_snp_detached_o    (pwr_snp_detached_o),
    .snp_pwr_idle_i        (snp_pwr_idle_i),
    .fab_pwr_snp_valid_i   (fab_pwr_snp_valid_i),
    .fab_pwr_srsp_valid_i  (fab_pwr_srsp_valid_i),
    .pwr_fab_req_valid_o   (pwr_fab_req_valid_o),
    .pwr_fab_req_o         (pwr_fab_req_o),
    .fab_pwr_req_ready_i   (fab_pwr_req_ready_i),
    .cmd_flush             (cmd_flush),
    .cmd_power_down        (cmd_power_down),
    .cmd_attach            (cmd_attach),
    .status_attached       (status_attached),
    .status_flushing       (status_flushing),
    .status_detached       (status_detached),
    .in_attached           (state_q == PWR_ATTACHED)
);
