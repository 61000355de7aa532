// Reset synchronizer

module bb_reset_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no,
  output logic rst_out_no
);

  // The last stage drives the asynchronous resets of the block while the earlier stages feed it
  // as data, which is what a reset synchronizer does.
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  // Assert at once, release after STAGES edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // Follow rst_ni at once for the output gates
  // The synchronized reset reaches thousands of flops through a deep buffer tree, too late for an
  // output that a running partner samples in the same cycle. The release still waits for the
  // synchronizer.
  assign rst_out_no = rst_ni && sync_q[STAGES-1];

endmodule
