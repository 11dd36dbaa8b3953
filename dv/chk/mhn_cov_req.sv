// ============================================================================
// mhn_cov_req.sv : Intake cover points
// ============================================================================

module mhn_cov_req
  import mhn_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int GRANTED_W = 2
) (
    input logic clk,
    input logic rst_n,

    input req_op_e            opcode,
    input node_id_t           source,
    input logic               source_is_core,
    input logic               source_is_io,
    input req_err_e           error_kind,
    input logic               accept_fire,
    input logic               retry_fire,
    input logic               error_fire,
    input logic               consume_fire,
    input logic               consume_counted,
    input logic               tracker_spare,
    input logic               any_owed,
    input logic               grant_fire,
    input logic [REQ_IDX_W-1:0] grant_index,
    input logic [REQ_IDX_W-1:0] grant_candidate,
    input logic               grant_candidate_valid,
    input logic [  NUM_REQ-1:0] grant_eligible,
    input logic               cleanup_fire,
    input logic [GRANTED_W-1:0] cleanup_granted,
    input logic               rsp_head_valid,
    input logic               grant_head_valid,
    input logic               trk_req_rsp_ready
);

  // ==========================================================================
  // Accepted opcodes
  // ==========================================================================

  logic accepted_core;
  logic accepted_io;

  assign accepted_core = accept_fire && source_is_core;
  assign accepted_io   = accept_fire && source_is_io;

`define MHN_COV_ACCEPT(label, who, op) \
  label : cover property (@(posedge clk) disable iff (rst_n !== 1'b1) who && (opcode == op));

  `MHN_COV_ACCEPT(c_op_read_shared, accepted_core, REQ_READ_SHARED)
  `MHN_COV_ACCEPT(c_op_read_unique, accepted_core, REQ_READ_UNIQUE)
  `MHN_COV_ACCEPT(c_op_clean_unique, accepted_core, REQ_CLEAN_UNIQUE)
  `MHN_COV_ACCEPT(c_op_make_unique, accepted_core, REQ_MAKE_UNIQUE)
  `MHN_COV_ACCEPT(c_op_evict, accepted_core, REQ_EVICT)
  `MHN_COV_ACCEPT(c_op_write_back_full, accepted_core, REQ_WRITE_BACK_FULL)
  `MHN_COV_ACCEPT(c_op_read_once, accepted_io, REQ_READ_ONCE)
  `MHN_COV_ACCEPT(c_op_write_unique_full, accepted_io, REQ_WRITE_UNIQUE_FULL)
  `MHN_COV_ACCEPT(c_op_write_unique_ptl, accepted_io, REQ_WRITE_UNIQUE_PTL)
  `MHN_COV_ACCEPT(c_op_atomic_store_core, accepted_core, REQ_ATOMIC_STORE)
  `MHN_COV_ACCEPT(c_op_atomic_load_core, accepted_core, REQ_ATOMIC_LOAD)
  `MHN_COV_ACCEPT(c_op_atomic_swap_core, accepted_core, REQ_ATOMIC_SWAP)
  `MHN_COV_ACCEPT(c_op_atomic_compare_core, accepted_core, REQ_ATOMIC_COMPARE)
  `MHN_COV_ACCEPT(c_op_atomic_store_io, accepted_io, REQ_ATOMIC_STORE)
  `MHN_COV_ACCEPT(c_op_atomic_load_io, accepted_io, REQ_ATOMIC_LOAD)
  `MHN_COV_ACCEPT(c_op_atomic_swap_io, accepted_io, REQ_ATOMIC_SWAP)
  `MHN_COV_ACCEPT(c_op_atomic_compare_io, accepted_io, REQ_ATOMIC_COMPARE)
  `MHN_COV_ACCEPT(c_op_write_unique_full_stash, accepted_io, REQ_WRITE_UNIQUE_FULL_STASH)
  `MHN_COV_ACCEPT(c_op_write_unique_ptl_stash, accepted_io, REQ_WRITE_UNIQUE_PTL_STASH)
  `MHN_COV_ACCEPT(c_op_stash_once_unique_core, accepted_core, REQ_STASH_ONCE_UNIQUE)
  `MHN_COV_ACCEPT(c_op_stash_once_shared_core, accepted_core, REQ_STASH_ONCE_SHARED)
  `MHN_COV_ACCEPT(c_op_stash_once_unique_io, accepted_io, REQ_STASH_ONCE_UNIQUE)
  `MHN_COV_ACCEPT(c_op_stash_once_shared_io, accepted_io, REQ_STASH_ONCE_SHARED)

`undef MHN_COV_ACCEPT

  // ==========================================================================
  // Field checks
  // ==========================================================================

`define MHN_COV_ERROR(label, kind) \
  label : cover property (@(posedge clk) disable iff (rst_n !== 1'b1) \
      error_fire && (error_kind == kind));

  `MHN_COV_ERROR(c_err_opcode, REQERR_OPCODE)
  `MHN_COV_ERROR(c_err_source, REQERR_SOURCE)
  `MHN_COV_ERROR(c_err_class, REQERR_CLASS)
  `MHN_COV_ERROR(c_err_offline, REQERR_OFFLINE)
  `MHN_COV_ERROR(c_err_address, REQERR_ADDRESS)
  `MHN_COV_ERROR(c_err_atomic, REQERR_ATOMIC)
  `MHN_COV_ERROR(c_err_credit, REQERR_CREDIT)

`undef MHN_COV_ERROR

  // A write stash from a core
  c_err_class_write_stash :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      error_fire && (error_kind == REQERR_CLASS) && source_is_core &&
      (opcode inside {REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH}));

  // ==========================================================================
  // RetryAck paths
  // ==========================================================================

  // No unreserved tracker free
  c_retry_no_tracker :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) retry_fire && !tracker_spare);
  // A tracker is free, but credits are owed to earlier requesters
  c_retry_owed :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      retry_fire && tracker_spare && any_owed);
  c_retry_core :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) retry_fire && source_is_core);
  c_retry_io :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) retry_fire && source_is_io);
  c_retry_and_grant_same_requester :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      retry_fire && grant_fire && (grant_index == REQ_IDX_W'(source)));

  // ==========================================================================
  // CreditGrant paths
  // ==========================================================================

  c_grant_core :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      grant_fire && (grant_index < REQ_IDX_W'(NUM_CORES)));
  c_grant_io :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      grant_fire && (grant_index >= REQ_IDX_W'(NUM_CORES)));
  c_grant_wrap :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      grant_fire && (grant_index == REQ_IDX_W'(NUM_REQ - 1)));
  // The pick waits for a tracker that no one has reserved
  c_grant_wait_tracker :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      grant_candidate_valid && grant_eligible[grant_candidate] && !tracker_spare);
  // The pick was made a cycle early and is no longer eligible
  c_grant_pick_stale :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      grant_candidate_valid && !grant_eligible[grant_candidate]);
  c_credited_accept :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) accept_fire && consume_fire);
  // A credited request that fails a field check returns its reservation
  c_credited_refused :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) error_fire && consume_fire);
  c_cleanup_granted :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      cleanup_fire && (cleanup_granted != '0));
  c_cleanup_owed_only :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      cleanup_fire && (cleanup_granted == '0));
  c_cleanup_meets_consume :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) consume_fire && !consume_counted);
  c_rsp_both_queues :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rsp_head_valid && grant_head_valid && trk_req_rsp_ready);

endmodule

bind mhn_req_in mhn_cov_req #(.GRANTED_W(GrantedWidth)) u_mhn_cov_req (.*);
