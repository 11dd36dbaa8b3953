// ============================================================================
// mhn_if_pkg.sv : Interfaces between the units of the slice
// ============================================================================

package mhn_if_pkg;
  import mhn_pkg::*;
  import mhn_flow_pkg::*;

  // ==========================================================================
  // Unit interfaces
  // ==========================================================================

  // Intake to trackers, valid in I1
  typedef struct packed {
    logic                  valid;
    trk_idx_t              trk;
    req_op_e               opcode;
    node_id_t              src_id;
    txn_id_t               txn_id;
    line_t                 line;
    logic [LINE_OFS_W-1:0] offset;
    logic [2:0]            size;
    amo_op_e               amo_op;
  } req_trk_alloc_t;

  // Intake response (RetryAck, CreditGrant, error Comp)
  typedef struct packed {
    node_id_t  tgt_id;
    txn_id_t   txn_id;
    rsp_op_e   opcode;
    resp_err_e err;
  } req_rsp_t;

  // Directory operation kinds
  typedef enum logic [1:0] {
    DIR_OP_LOOKUP    = 2'h0,
    DIR_OP_REINSTALL = 2'h1,
    DIR_OP_CLEAR     = 2'h2,
    DIR_OP_PURGE     = 2'h3
  } dir_op_e;

  // Tracker to directory port. A clear names the slot that completed, the
  // location it frees and the parked tracker that the location is kept for.
  typedef struct packed {
    dir_op_e   op;
    trk_idx_t  trk;
    req_op_e   opcode;
    node_id_t  src_id;
    line_t     line;
    binv_idx_t slot;
    loc_t      loc;
    logic      owner_valid;
    state_t    state;
    logic      client_ack;
  } trk_dir_req_t;

  // Directory decision of one operation, valid in D3
  typedef enum logic [2:0] {
    DIR_RES_DONE    = 3'h0,
    DIR_RES_PARK    = 3'h1,
    DIR_RES_WAIT    = 3'h2,
    DIR_RES_CLEARED = 3'h3,
    DIR_RES_REPLAY  = 3'h4
  } dir_res_e;

  typedef struct packed {
    trk_idx_t  trk;
    dir_res_e  result;
    logic      hit;
    loc_t      loc;
    state_t    prior;
    flow_t     flow;
    logic      vic_hit;
    binv_idx_t slot;
    logic      binv_owner;
    logic      owner_valid;
    logic      client_ack;
  } dir_trk_rsp_t;

  // Back-invalidation started by the directory in D3
  typedef struct packed {
    binv_idx_t slot;
    logic      in_place;
    loc_t      loc;
    line_t     line;
    state_t    state;
    logic      owner_valid;
    trk_idx_t  owner;
    logic      owner_ack;
  } dir_binv_start_t;

  // Line held by a back-invalidation slot, pinned for lookups
  typedef struct packed {
    logic     valid;
    loc_t     loc;
    set_idx_t set;
  } binv_pin_t;

  // Snoop job, one per agent at most
  typedef struct packed {
    agent_t   agent;
    snp_op_e  snp_op;
    snp_tgt_e snp_tgt;
    state_t   prior;
    node_id_t req_id;
    txn_id_t  req_txn;
    line_t    line;
  } trk_snp_job_t;

  // Merged snoop result of one agent
  typedef struct packed {
    agent_t   agent;
    logic     any_fwded;
    logic     any_data;
    logic     any_dirty;
    cstate_e  owner_final;
  } snp_trk_done_t;

  // Stash offer of a tracker, sent to its target alone
  typedef struct packed {
    trk_idx_t trk;
    core_id_t tgt;
    line_t    line;
  } trk_snp_offer_t;

  // Answer to an offer. An offer that was not sent is answered as declined.
  typedef struct packed {
    trk_idx_t trk;
    logic     accept;
    txn_id_t  txn;
  } snp_trk_answer_t;

  // What a buffer line is reserved to take from DAT in. Memory data needs no
  // bit, because R beats find their line through the tracker.
  typedef struct packed {
    logic write;
    logic snoop;
  } buf_kind_t;

  // Data buffer event
  typedef enum logic [1:0] {
    DEV_WRITE_DATA = 2'h0,
    DEV_SNOOP_DATA = 2'h1,
    DEV_MEM_DATA   = 2'h2
  } dat_evt_e;

  typedef struct packed {
    agent_t    agent;
    dat_evt_e  kind;
    cstate_e   resp;
    logic      pass_dirty;
    logic      fwded;
    resp_err_e err;
  } dat_trk_evt_t;

  // Buffer line sent on DAT out
  typedef struct packed {
    logic [DATBUF_W-1:0] line;
    node_id_t            tgt_id;
    txn_id_t             txn_id;
    dbid_t               dbid;
    cstate_e             resp;
    resp_err_e           err;
    logic                free_line;
  } trk_dat_send_t;

  // Header of memory read data streamed to DAT out, looked up by ARID
  typedef struct packed {
    logic                to_buffer;
    logic [DATBUF_W-1:0] line;
    node_id_t            tgt_id;
    txn_id_t             txn_id;
    cstate_e             resp;
  } trk_dat_rhdr_t;

  // Memory read and write requests
  typedef struct packed {
    trk_idx_t trk;
    line_t    line;
  } trk_axi_ar_t;

  typedef struct packed {
    agent_t              agent;
    line_t               line;
    logic [DATBUF_W-1:0] buf_line;
    logic                want_bresp;
  } trk_axi_aw_t;

  typedef struct packed {
    agent_t    agent;
    resp_err_e err;
  } axi_trk_b_t;

  // Location and set of each tracker, for the way locks
  typedef struct packed {
    loc_t     loc;
    set_idx_t set;
  } trk_lock_t;

  // Uncorrectable directory entry
  typedef struct packed {
    set_idx_t         set;
    logic [WAY_W-1:0] way;
  } dir_ecc_log_t;

  // One bit per retire table entry
  typedef logic [NUM_RETIRE-1:0] retire_mask_t;

  // Error events logged by the registers
  typedef enum logic [2:0] {
    REQERR_OPCODE  = 3'h0,
    REQERR_CLASS   = 3'h1,
    REQERR_SOURCE  = 3'h2,
    REQERR_ADDRESS = 3'h3,
    REQERR_ATOMIC  = 3'h4,
    REQERR_CREDIT  = 3'h5,
    REQERR_OFFLINE = 3'h6
  } req_err_e;

  typedef struct packed {
    req_err_e kind;
    node_id_t src_id;
    req_op_e  opcode;
    pa_t      addr;
  } req_err_log_t;

  typedef struct packed {
    logic       is_dat;
    node_id_t   src_id;
    txn_id_t    txn_id;
    logic [3:0] opcode;
  } unexp_log_t;

endpackage
