// ============================================================================
// mhn_req_in_chk.sv : Assertions bound to mhn_req_in
// ============================================================================

module mhn_req_in_chk
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int COUNT_WIDTH   = TRK_W + 1,
    parameter int OWED_WIDTH    = 4,
    parameter int GRANTED_WIDTH = 2
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               req_in_valid,
    input logic                               req_in_ready,
    input logic                               intake_open,
    input logic                               intake_valid,
    input logic           [      NUM_TRK-1:0] trk_req_free,
    input req_trk_alloc_t                     req_trk_alloc,
    input logic                               req_trk_rsp_valid,
    input req_rsp_t                           req_trk_rsp,
    input logic                               trk_req_rsp_ready,
    input logic                               req_csr_accept,
    input logic                               req_csr_retry,
    input logic                               req_csr_err_valid,
    input logic                               intake_fire,
    input logic           [  COUNT_WIDTH-1:0] free_estimate,
    input logic           [  COUNT_WIDTH-1:0] reserved_count,
    input logic           [   OWED_WIDTH-1:0] owed_count       [NUM_REQ],
    input logic           [GRANTED_WIDTH-1:0] granted_count    [NUM_REQ],
    input logic           [      NUM_REQ-1:0] grant_eligible,
    input logic                               grant_fire,
    input logic           [    REQ_IDX_W-1:0] grant_index,
    input logic                               retry_fire,
    input logic           [    REQ_IDX_W-1:0] requester,
    input logic                               any_owed,
    input logic                               tracker_spare
);

  logic [COUNT_WIDTH+GRANTED_WIDTH:0] granted_total;

  always_comb begin
    granted_total = '0;
    for (int index = 0; index < NUM_REQ; index++) begin
      granted_total = granted_total + (COUNT_WIDTH + GRANTED_WIDTH + 1)'(granted_count[index]);
    end
  end

  // Reset and opening
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req_in_ready && !req_trk_rsp_valid);
  a_closed_until_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !intake_open |-> !req_in_ready);

  // One outcome per request, in I1 only
  a_one_outcome :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(
      {req_csr_accept, req_csr_retry, req_csr_err_valid}
  ));
  a_outcome_fires :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (req_csr_accept || req_csr_retry || req_csr_err_valid) == intake_fire);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      req_trk_alloc.valid |-> trk_req_free[req_trk_alloc.trk]);
  a_write_stash_io_only :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      req_trk_alloc.valid && op_is_stash_write(
      req_trk_alloc.opcode
  ) |-> req_trk_alloc.src_id >= node_id_t'(NUM_CORES));

  // Reservations
  a_reserved_covered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) reserved_count <= free_estimate);
  a_reserved_sum :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      granted_total == (COUNT_WIDTH + GRANTED_WIDTH + 1)'(reserved_count));
  a_grant_eligible :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      grant_fire |-> grant_eligible[grant_index] && tracker_spare);
  a_uncredited_waits :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      req_csr_accept && any_owed |-> req_trk_alloc.valid && granted_count[requester] != '0);
  // More than 15 owed credits breaks a requester rule
  a_owed_limit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) retry_fire |-> owed_count[requester] != '1);

  // RSP out handshake
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      req_trk_rsp_valid && !trk_req_rsp_ready |=> req_trk_rsp_valid && $stable(
      req_trk_rsp
  ));
  a_req_hold_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      intake_valid && !intake_fire |-> !req_in_ready);

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {
        req_in_ready,
        req_trk_rsp_valid,
        req_trk_alloc.valid,
        req_csr_accept,
        req_csr_retry,
        req_csr_err_valid
      }
  ));

endmodule

bind mhn_req_in mhn_req_in_chk u_mhn_req_in_chk (.*);
