// ============================================================================
// mhn_rst_sync.sv : Reset synchronizer wrapper
// ============================================================================

module mhn_rst_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic sync_rst_n
);

  // The last stage drives the asynchronous reset of the logic behind it and is
  // also shifted here, which is what a synchronizer is.
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] stage_q;
  /* verilator lint_on SYNCASYNCNET */

  if (STAGES < 2) begin : gen_bad_stages
    $error("mhn_rst_sync: STAGES %0d is below 2", STAGES);
  end

  // Asynchronous assert, synchronous release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign sync_rst_n = stage_q[STAGES-1];

endmodule
