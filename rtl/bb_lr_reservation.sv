// LR reservation register

module bb_lr_reservation
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LR completing in S2
    input logic       set_i,
    input line_addr_t set_line_i,

    // Clears: SC and flush drop it, a snoop hit or an eviction of its line drops it
    input logic       clear_all_i,
    input logic       clear_line_valid_i,
    input line_addr_t clear_line_i,

    output logic       valid_o,
    output line_addr_t line_o
);

  logic       valid_q;
  logic       valid_d;
  line_addr_t line_q;
  line_addr_t line_d;

  // Set first so that a clear in the same cycle wins
  always_comb begin
    valid_d = valid_q;
    line_d  = line_q;
    if (set_i) begin
      valid_d = 1'b1;
      line_d  = set_line_i;
    end
    if (clear_all_i || (clear_line_valid_i && (clear_line_i == line_d))) begin
      valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      line_q  <= '0;
    end else begin
      valid_q <= valid_d;
      if (set_i) begin
        line_q <= line_d;
      end
    end
  end

  assign valid_o = valid_q;
  assign line_o  = line_q;

endmodule
