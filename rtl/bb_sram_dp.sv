// Two-port SRAM wrapper, one write port and one read port

module bb_sram_dp #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              wr_req_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [WIDTH-1:0]  wr_data_i,
  input  logic              rd_req_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [WIDTH-1:0]  rd_data_o
);

`ifdef SYNTHESIS

  localparam int unsigned HALF_W = 32;

  // Two 32-bit macros side by side
  if (DEPTH == 64 && WIDTH == 2 * HALF_W) begin : g_64x64
    for (genvar half = 0; half < 2; half++) begin : g_half
      RM_IHPSG13_2P_64x32_c2 u_macro (
        .A_CLK (clk_i),
        .A_MEN (wr_req_i),
        .A_WEN (wr_req_i),
        .A_REN (1'b0),
        .A_ADDR(wr_addr_i),
        .A_DIN (wr_data_i[half*HALF_W+:HALF_W]),
        .A_DLY (1'b1),
        .A_DOUT(),
        .B_CLK (clk_i),
        .B_MEN (rd_req_i),
        .B_WEN (1'b0),
        .B_REN (rd_req_i),
        .B_ADDR(rd_addr_i),
        .B_DIN ('0),
        .B_DLY (1'b1),
        .B_DOUT(rd_data_o[half*HALF_W+:HALF_W])
      );
    end
  end else if (DEPTH == 512 && WIDTH == HALF_W) begin : g_512x32
    RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
      .A_CLK      (clk_i),
      .A_MEN      (wr_req_i),
      .A_WEN      (wr_req_i),
      .A_REN      (1'b0),
      .A_ADDR     (wr_addr_i),
      .A_DIN      (wr_data_i),
      .A_DLY      (1'b1),
      .A_DOUT     (),
      .A_BM       ('1),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0),
      .B_CLK      (clk_i),
      .B_MEN      (rd_req_i),
      .B_WEN      (1'b0),
      .B_REN      (rd_req_i),
      .B_ADDR     (rd_addr_i),
      .B_DIN      ('0),
      .B_DLY      (1'b1),
      .B_DOUT     (rd_data_o),
      .B_BM       ('0),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR('0),
      .B_BIST_DIN ('0),
      .B_BIST_BM  ('0)
    );
  end else begin : g_unsupported
    $error("bb_sram_dp: no macro for this size");
  end

`else

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  // Write port
  always_ff @(posedge clk_i) begin
    if (wr_req_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  // Read port; a read of the row written in the same cycle returns the old data
  always_ff @(posedge clk_i) begin
    if (rd_req_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

`endif

endmodule
