// ============================================================================
// mhn_skid_chk.sv : Assertions bound to every mhn_skid
// ============================================================================

module mhn_skid_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  // Output held until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // Ready drops only with both registers full, and returns after one drain
  a_full_when_not_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(rst_n) && !in_ready |-> out_valid);
  a_not_ready_after_reset :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$past(rst_n) |-> !in_ready);
  a_ready_after_drain :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !in_ready && out_ready |=> in_ready);
  a_not_ready_needs_input :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && $past(
      in_ready
  ) && !in_ready |-> $past(
      in_valid && out_valid && !out_ready
  ));

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown({in_ready, out_valid}));

endmodule

bind mhn_skid mhn_skid_chk #(.WIDTH(WIDTH)) u_mhn_skid_chk (.*);
