// ============================================================================
// mhn_rr_arb_chk.sv : Assertions bound to every mhn_rr_arb
// ============================================================================

module mhn_rr_arb_chk #(
    parameter int N           = 4,
    parameter int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [          N-1:0] request,
    input logic                   advance,
    input logic                   grant_valid,
    input logic [          N-1:0] grant,
    input logic [INDEX_WIDTH-1:0] grant_index
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(grant));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (grant & ~request) == '0);
  a_valid_any :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) grant_valid == (|request));
  a_index_matches :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) grant_valid |-> grant[grant_index]);


endmodule

bind mhn_rr_arb mhn_rr_arb_chk #(
    .N          (N),
    .INDEX_WIDTH(INDEX_WIDTH)
) u_mhn_rr_arb_chk (.*);
