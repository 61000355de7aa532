// Array enable probes

// Builds against a stand-in top define BB_L1D_TB_NO_PROBES, which leaves the probes unconnected
`ifndef BB_L1D_TB_NO_PROBES
`include "bb_l1d_tb_paths.svh"
`endif

module bb_l1d_tb_probes (
  input  logic        clk,
  input  logic        rst_n,
  output logic        probes_connected,
  output logic [63:0] data_read_count,
  output logic [63:0] tag_enable_count,
  output logic        tag_enable_q
);

  logic [3:0] data_read;
  logic [3:0] tag_enable;

`ifdef BB_L1D_TB_DATA_READ_0
  assign probes_connected = 1'b1;
  assign data_read[0] = `BB_L1D_TB_DATA_READ_0;
  assign data_read[1] = `BB_L1D_TB_DATA_READ_1;
  assign data_read[2] = `BB_L1D_TB_DATA_READ_2;
  assign data_read[3] = `BB_L1D_TB_DATA_READ_3;
  assign tag_enable[0] = `BB_L1D_TB_TAG_ENABLE_0;
  assign tag_enable[1] = `BB_L1D_TB_TAG_ENABLE_1;
  assign tag_enable[2] = `BB_L1D_TB_TAG_ENABLE_2;
  assign tag_enable[3] = `BB_L1D_TB_TAG_ENABLE_3;
`else
  assign probes_connected = 1'b0;
  assign data_read = '0;
  assign tag_enable = '0;
`endif

  // Count at the rising edge, where the macros sample their enables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_read_count <= '0;
      tag_enable_count <= '0;
      tag_enable_q <= 1'b0;
    end else begin
      data_read_count <= data_read_count + 64'($countones(data_read));
      tag_enable_count <= tag_enable_count + 64'($countones(tag_enable));
      tag_enable_q <= |tag_enable;
    end
  end

endmodule
