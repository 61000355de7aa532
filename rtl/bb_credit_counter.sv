// Credit counter

module bb_credit_counter #(
    parameter int unsigned WIDTH = 5
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             credit_i,
    input  logic             debit_i,
    output logic [WIDTH-1:0] count_o
);

  logic [WIDTH-1:0] count_q;
  logic [WIDTH-1:0] count_d;
  logic             count_en;

  // Apply the net change of one cycle
  always_comb begin
    count_d = count_q;
    if (clear_i) begin
      count_d = '0;
    end else if (credit_i && !debit_i) begin
      count_d = count_q + 1'b1;
    end else if (debit_i && !credit_i) begin
      count_d = count_q - 1'b1;
    end
  end

  assign count_en = clear_i || (credit_i != debit_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

endmodule
