// Clock gate cell model for Verilator

// The Liberty describes this cell with a state table, which Yosys cannot read, so Verilator
// builds use this model in place of the PDK's UDP model.
module sg13g2_lgcp_1 (
    output wire GCLK,
    input  wire CLK,
    input  wire GATE
);

  reg gate_latch;

  // Latch the enable while the clock is low
  always @(CLK or GATE) begin
    if (!CLK) gate_latch = GATE;
  end

  assign GCLK = CLK & gate_latch;

endmodule
