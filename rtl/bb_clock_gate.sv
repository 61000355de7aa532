// Clock gate wrapper

module bb_clock_gate (
  input  logic clk_i,
  input  logic en_i,
  input  logic test_en_i,
  output logic clk_o
);

`ifdef SYNTHESIS

  sg13g2_lgcp_1 u_cell (
    .CLK (clk_i),
    .GATE(en_i || test_en_i),
    .GCLK(clk_o)
  );

`else

  logic en_latch;

  // Latch the enable while the clock is low
  always_latch begin
    if (!clk_i) begin
      en_latch = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latch;

`endif

endmodule
