// ============================================================================
// mhn_rst_sync_chk.sv : Assertions bound to every mhn_rst_sync
// ============================================================================

module mhn_rst_sync_chk #(
    parameter int STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic sync_rst_n
);

  // Assert follows the input at once, release waits for the stages
  a_assert_now :
  assert property (@(posedge clk) !rst_n |-> !sync_rst_n);
  a_release_late :
  assert property (@(posedge clk) $rose(sync_rst_n) |-> $past(rst_n, STAGES));

endmodule

bind mhn_rst_sync mhn_rst_sync_chk #(.STAGES(STAGES)) u_mhn_rst_sync_chk (.*);
