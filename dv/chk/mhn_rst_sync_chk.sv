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

  localparam int CountW = $clog2(STAGES + 1);

  logic [CountW-1:0] edges_high;

  // Rising edges with rst_n high since it was last asserted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_high <= '0;
    end else if (edges_high < CountW'(STAGES)) begin
      edges_high <= edges_high + 1'b1;
    end
  end

  // Assert follows the input at once, release waits for the stages
  a_assert_now :
  assert property (@(posedge clk) !rst_n |-> !sync_rst_n);
  a_release_late :
  assert property (@(posedge clk) $rose(sync_rst_n) |-> $past(rst_n, STAGES));

  // Release at exactly the last stage's edge, so that a checker that counts
  // cycles from sync_rst_n counts them as from the port
  a_release_on_time :
  assert property (@(posedge clk) disable iff ($isunknown(edges_high))
      sync_rst_n == (edges_high == CountW'(STAGES)));

endmodule

bind mhn_rst_sync mhn_rst_sync_chk #(.STAGES(STAGES)) u_mhn_rst_sync_chk (.*);
