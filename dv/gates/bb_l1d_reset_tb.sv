// Gate-level reset check

`timescale 1ns / 1ps

module bb_l1d_reset_tb;
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;

  localparam integer CONTROLS = 12;
  localparam integer HANDSHAKES = 8;
  localparam integer PHASES = 3;
  localparam integer RESET_CYCLES = 8;
  localparam integer LINK_DOWN_CYCLES = 32;
  localparam integer LINK_UP_CYCLES = 64;
  localparam integer HOME_CREDITS = 4;

  reg                          clk;
  reg                          rst_n;
  reg                          home_link_up;
  reg                          req_credit;
  reg                          srsp_credit;
  reg                          ack_credit;

  wire                         core_req_ready;
  wire                         core_rsp_valid;
  core_rsp_t                   core_rsp;
  wire                         l1d_link_up;
  wire                         req_valid;
  req_flit_t                   req;
  wire                         snp_credit;
  wire                         srsp_valid;
  srsp_flit_t                  srsp;
  wire                         dat_credit;
  wire                         ack_valid;
  ack_flit_t                   ack;
  wire                         pready;
  wire        [APB_DATA_W-1:0] prdata;
  wire                         pslverr;
  wire                         irq;
  wire                         pwr_down_ready;

  wire        [  CONTROLS-1:0] controls;
  reg         [  CONTROLS-1:0] failed         [PHASES];
  reg         [HANDSHAKES-1:0] high_in_reset;
  integer                      phase;
  integer                      cycle;
  integer                      index;
  integer                      req_flits;
  integer                      snp_credits;
  integer                      dat_credits;
  integer                      passed_count;
  integer                      failed_count;

  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  bb_l1d dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .core_l1d_req_valid_i  (1'b0),
      .l1d_core_req_ready_o  (core_req_ready),
      .core_l1d_req_i        ('0),
      .l1d_core_rsp_valid_o  (core_rsp_valid),
      .l1d_core_rsp_o        (core_rsp),
      .l1d_home_link_up_o    (l1d_link_up),
      .home_l1d_link_up_i    (home_link_up),
      .l1d_home_req_valid_o  (req_valid),
      .l1d_home_req_o        (req),
      .home_l1d_req_credit_i (req_credit),
      .home_l1d_snp_valid_i  (1'b0),
      .home_l1d_snp_i        ('0),
      .l1d_home_snp_credit_o (snp_credit),
      .l1d_home_srsp_valid_o (srsp_valid),
      .l1d_home_srsp_o       (srsp),
      .home_l1d_srsp_credit_i(srsp_credit),
      .home_l1d_dat_valid_i  (1'b0),
      .home_l1d_dat_i        ('0),
      .l1d_home_dat_credit_o (dat_credit),
      .l1d_home_ack_valid_o  (ack_valid),
      .l1d_home_ack_o        (ack),
      .home_l1d_ack_credit_i (ack_credit),
      .apb_l1d_psel_i        (1'b0),
      .apb_l1d_penable_i     (1'b0),
      .apb_l1d_pwrite_i      (1'b0),
      .apb_l1d_paddr_i       ('0),
      .apb_l1d_pwdata_i      ('0),
      .apb_l1d_pstrb_i       ('0),
      .apb_l1d_pprot_i       ('0),
      .l1d_apb_pready_o      (pready),
      .l1d_apb_prdata_o      (prdata),
      .l1d_apb_pslverr_o     (pslverr),
      .l1d_irq_o             (irq),
      .l1d_pwr_down_ready_o  (pwr_down_ready)
  );

  // Control outputs, handshakes and link-up in the low positions
  assign controls = {
    pwr_down_ready,
    irq,
    pslverr,
    pready,
    ack_valid,
    dat_credit,
    srsp_valid,
    snp_credit,
    req_valid,
    l1d_link_up,
    core_rsp_valid,
    core_req_ready
  };

  function automatic string control_name(input integer position);
    case (position)
      0: control_name = "l1d_core_req_ready_o";
      1: control_name = "l1d_core_rsp_valid_o";
      2: control_name = "l1d_home_link_up_o";
      3: control_name = "l1d_home_req_valid_o";
      4: control_name = "l1d_home_snp_credit_o";
      5: control_name = "l1d_home_srsp_valid_o";
      6: control_name = "l1d_home_dat_credit_o";
      7: control_name = "l1d_home_ack_valid_o";
      8: control_name = "l1d_apb_pready_o";
      9: control_name = "l1d_apb_pslverr_o";
      10: control_name = "l1d_irq_o";
      default: control_name = "l1d_pwr_down_ready_o";
    endcase
  endfunction

  function automatic string phase_name(input integer position);
    case (position)
      0: phase_name = "in reset";
      1: phase_name = "out of reset, home link down";
      default: phase_name = "out of reset, home link up";
    endcase
  endfunction

  // Sample every control output at the falling edge
  task automatic sample_cycles(input integer cycles);
    repeat (cycles) begin
      @(negedge clk);
      for (index = 0; index < CONTROLS; index = index + 1) begin
        if (controls[index] !== 1'b0 && controls[index] !== 1'b1 && !failed[phase][index]) begin
          $display("reset check: FAIL %s is %b %s, cycle %0d", control_name(index),
                   controls[index], phase_name(phase), cycle);
          failed[phase][index] = 1'b1;
        end
        if (phase == 0 && index < HANDSHAKES && controls[index] === 1'b1
            && !high_in_reset[index]) begin
          $display("reset check: FAIL %s is high in reset, cycle %0d", control_name(index), cycle);
          high_in_reset[index] = 1'b1;
        end
      end
      req_flits = req_flits + (req_valid === 1'b1);
      snp_credits = snp_credits + (snp_credit === 1'b1);
      dat_credits = dat_credits + (dat_credit === 1'b1);
      cycle = cycle + 1;
    end
  endtask

  // Return the home's initial credits once the cache's link-up is seen
  initial begin
    req_credit  = 1'b0;
    srsp_credit = 1'b0;
    ack_credit  = 1'b0;
    wait (home_link_up === 1'b1 && l1d_link_up === 1'b1);
    repeat (HOME_CREDITS) begin
      @(posedge clk);
      #1;
      req_credit  = 1'b1;
      srsp_credit = 1'b1;
      ack_credit  = 1'b1;
    end
    @(posedge clk);
    #1;
    req_credit  = 1'b0;
    srsp_credit = 1'b0;
    ack_credit  = 1'b0;
  end

  // Reset from X, release, then raise the home's link-up
  initial begin
    for (phase = 0; phase < PHASES; phase = phase + 1) failed[phase] = '0;
    high_in_reset = '0;
    cycle = 0;
    req_flits = 0;
    snp_credits = 0;
    dat_credits = 0;
    rst_n = 1'b0;
    home_link_up = 1'b0;

    phase = 0;
    $display("reset check: reset asserted from X for %0d cycles", RESET_CYCLES);
    sample_cycles(RESET_CYCLES);

    phase = 1;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    $display("reset check: reset released, home link down for %0d cycles", LINK_DOWN_CYCLES);
    sample_cycles(LINK_DOWN_CYCLES);

    phase = 2;
    @(posedge clk);
    #1;
    home_link_up = 1'b1;
    $display("reset check: home link up for %0d cycles", LINK_UP_CYCLES);
    sample_cycles(LINK_UP_CYCLES);

    // Count one check per output and phase, and one per handshake output held low in reset
    passed_count = 0;
    failed_count = 0;
    for (phase = 0; phase < PHASES; phase = phase + 1) begin
      for (index = 0; index < CONTROLS; index = index + 1) begin
        if (failed[phase][index]) failed_count = failed_count + 1;
        else passed_count = passed_count + 1;
      end
    end
    for (index = 0; index < HANDSHAKES; index = index + 1) begin
      if (high_in_reset[index]) failed_count = failed_count + 1;
      else passed_count = passed_count + 1;
    end
    $display("reset check: %0d REQ flits, %0d SNP and %0d DAT credits sent in %0d cycles",
             req_flits, snp_credits, dat_credits, cycle);
    $display("%0d passed, %0d failed", passed_count, failed_count);
    if (failed_count != 0) $fatal(1, "reset check failed");
    $finish;
  end

endmodule
