// Port trace writer

module bb_l1d_tb_port_trace
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Core port
    input logic      core_l1d_req_valid_i,
    input logic      l1d_core_req_ready_o,
    input core_req_t core_l1d_req_i,
    input logic      l1d_core_rsp_valid_o,
    input core_rsp_t l1d_core_rsp_o,

    // Link state
    input logic l1d_home_link_up_o,
    input logic home_l1d_link_up_i,

    // Fabric channels
    input logic       l1d_home_req_valid_o,
    input req_flit_t  l1d_home_req_o,
    input logic       home_l1d_req_credit_i,
    input logic       home_l1d_snp_valid_i,
    input snp_flit_t  home_l1d_snp_i,
    input logic       l1d_home_snp_credit_o,
    input logic       l1d_home_srsp_valid_o,
    input srsp_flit_t l1d_home_srsp_o,
    input logic       home_l1d_srsp_credit_i,
    input logic       home_l1d_dat_valid_i,
    input dat_flit_t  home_l1d_dat_i,
    input logic       l1d_home_dat_credit_o,
    input logic       l1d_home_ack_valid_o,
    input ack_flit_t  l1d_home_ack_o,
    input logic       home_l1d_ack_credit_i,

    // APB
    input logic                  apb_l1d_psel_i,
    input logic                  apb_l1d_penable_i,
    input logic                  apb_l1d_pwrite_i,
    input logic [APB_ADDR_W-1:0] apb_l1d_paddr_i,
    input logic [APB_DATA_W-1:0] apb_l1d_pwdata_i,
    input logic [           3:0] apb_l1d_pstrb_i,
    input logic                  l1d_apb_pready_o,
    input logic [APB_DATA_W-1:0] l1d_apb_prdata_o,
    input logic                  l1d_apb_pslverr_o,

    // Interrupt and power
    input logic l1d_irq_o,
    input logic l1d_pwr_down_ready_o
);

  localparam logic [APB_ADDR_W-1:0] CTRL_ADDRESS = APB_ADDR_W'(12'h004);

  typedef struct packed {
    logic rst_n;
    logic core_ready;
    logic link_up;
    logic home_link_up;
    logic irq;
    logic pwr_down_ready;
  } levels_t;

  int                               file;
  longint unsigned                  cycle = 0;
  levels_t                          levels;
  levels_t                          levels_q;
  logic                             levels_known = 1'b0;
  logic            [APB_DATA_W-1:0] write_data;

  // Open the trace named by +port_trace
  initial begin
    string path;
    file = 0;
    if ($value$plusargs("port_trace=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "port trace: cannot open %s", path);
    end
  end

  assign levels = '{
          rst_n: rst_ni,
          core_ready: l1d_core_req_ready_o,
          link_up: l1d_home_link_up_o,
          home_link_up: home_l1d_link_up_i,
          irq: l1d_irq_o,
          pwr_down_ready: l1d_pwr_down_ready_o
      };

  // Leave CTRL.CLOCK_OVERRIDE out of the written data, because it is the one input that differs
  // between the runs that are compared.
  assign write_data = apb_l1d_paddr_i == CTRL_ADDRESS ? apb_l1d_pwdata_i & ~APB_DATA_W'(1)
                                                      : apb_l1d_pwdata_i;

  // Write every handshake, flit, credit and level change seen at a rising edge
  always @(posedge clk_i) begin
    if (file != 0) begin
      if (!levels_known || levels != levels_q) begin
        $fwrite(
            file,
            "%0d levels reset_n %b ready %b link_up %b home_link_up %b irq %b pwr_down_ready %b\n",
            cycle, levels.rst_n, levels.core_ready, levels.link_up, levels.home_link_up,
            levels.irq, levels.pwr_down_ready);
      end
      if (core_l1d_req_valid_i && l1d_core_req_ready_o)
        $fwrite(file, "%0d core req %h\n", cycle, core_l1d_req_i);
      if (l1d_core_rsp_valid_o) $fwrite(file, "%0d core rsp %h\n", cycle, l1d_core_rsp_o);
      if (l1d_home_req_valid_o) $fwrite(file, "%0d REQ %h\n", cycle, l1d_home_req_o);
      if (home_l1d_req_credit_i) $fwrite(file, "%0d REQ credit\n", cycle);
      if (home_l1d_snp_valid_i) $fwrite(file, "%0d SNP %h\n", cycle, home_l1d_snp_i);
      if (l1d_home_snp_credit_o) $fwrite(file, "%0d SNP credit\n", cycle);
      if (l1d_home_srsp_valid_o) $fwrite(file, "%0d SRSP %h\n", cycle, l1d_home_srsp_o);
      if (home_l1d_srsp_credit_i) $fwrite(file, "%0d SRSP credit\n", cycle);
      if (home_l1d_dat_valid_i) $fwrite(file, "%0d DAT %h\n", cycle, home_l1d_dat_i);
      if (l1d_home_dat_credit_o) $fwrite(file, "%0d DAT credit\n", cycle);
      if (l1d_home_ack_valid_o) $fwrite(file, "%0d ACK %h\n", cycle, l1d_home_ack_o);
      if (home_l1d_ack_credit_i) $fwrite(file, "%0d ACK credit\n", cycle);
      if (apb_l1d_psel_i && apb_l1d_penable_i && l1d_apb_pready_o) begin
        if (apb_l1d_pwrite_i)
          $fwrite(
              file,
              "%0d APB write %h %h strobe %h error %b\n",
              cycle,
              apb_l1d_paddr_i,
              write_data,
              apb_l1d_pstrb_i,
              l1d_apb_pslverr_o
          );
        else
          $fwrite(
              file,
              "%0d APB read %h %h error %b\n",
              cycle,
              apb_l1d_paddr_i,
              l1d_apb_prdata_o,
              l1d_apb_pslverr_o
          );
      end
    end
    levels_q <= levels;
    levels_known <= 1'b1;
    cycle <= cycle + 1;
  end

  final begin
    if (file != 0) $fclose(file);
  end

endmodule

bind bb_l1d bb_l1d_tb_port_trace u_port_trace (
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
    .l1d_apb_pready_o      (l1d_apb_pready_o),
    .l1d_apb_prdata_o      (l1d_apb_prdata_o),
    .l1d_apb_pslverr_o     (l1d_apb_pslverr_o),
    .l1d_irq_o             (l1d_irq_o),
    .l1d_pwr_down_ready_o  (l1d_pwr_down_ready_o)
);
