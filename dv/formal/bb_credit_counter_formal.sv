// Credit counter formal harness

module bb_credit_counter_formal (
    input logic       clk_i,
    input logic       link_up_i,
    input logic       credit_i,
    input logic       debit_i,
    input logic [4:0] budget_i
);

  localparam int unsigned WIDTH = 5;

  typedef logic [WIDTH-1:0] credit_t;

  logic    init_q = 1'b1;
  logic    rst_ni;
  credit_t count_o;
  credit_t pool_q;
  logic    flit_q;
  logic    link_up_q;
  logic    link_up_2q;

  // Reset in the first cycle only
  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  bb_credit_counter #(
      .WIDTH(WIDTH)
  ) u_credit_counter (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (!link_up_i),
      .credit_i(credit_i),
      .debit_i (debit_i),
      .count_o (count_o)
  );

  // Hold any budget the counter can represent
  m_budget :
  assume property (@(posedge clk_i) (budget_i != '0)
      && (!rst_ni || (budget_i == $past(budget_i))));

  // Keep a link drop at least two cycles long
  always_ff @(posedge clk_i) begin
    link_up_q  <= rst_ni && link_up_i;
    link_up_2q <= link_up_q;
  end

  m_drop_length :
  assume property (@(posedge clk_i) !rst_ni || !link_up_i || link_up_q || !link_up_2q);

  // Send only with a credit, which the home sees a cycle later
  m_debit_needs_credit :
  assume property (@(posedge clk_i) !debit_i || (count_o != '0));

  // Model a home that grants only credits it holds
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !link_up_i) begin
      pool_q <= budget_i;
    end else begin
      pool_q <= pool_q - credit_t'(credit_i) + credit_t'(flit_q);
    end
    flit_q <= rst_ni && debit_i;
  end

  m_credit_from_pool :
  assume property (@(posedge clk_i) !credit_i || (link_up_i && (pool_q != '0)));

  // Count exactly what the home granted
  f_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !link_up_i || ((6'(count_o) + 6'(pool_q) + 6'(flit_q)) == 6'(budget_i)));

  f_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= budget_i);

  f_cleared_while_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_up_q || (count_o == '0)
      || !$past(rst_ni));

  // Reach the full count
  c_full :
  cover property (@(posedge clk_i) rst_ni && (count_o == '1));

endmodule
