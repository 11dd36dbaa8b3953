// ============================================================================
// mhn_trk_pkg.sv : Types private to the trackers
// ============================================================================

package mhn_trk_pkg;

  import mhn_pkg::*;

  // ==========================================================================
  // Tracker phase
  // ==========================================================================

  typedef enum logic [3:0] {
    PH_IDLE          = 4'h0,
    PH_CHAINED       = 4'h1,
    PH_LOOKUP_NEW    = 4'h2,
    PH_LOOKUP_WOKEN  = 4'h3,
    PH_LOOKUP_REPLAY = 4'h4,
    PH_PARK_RETRY    = 4'h5,
    PH_DIR           = 4'h6,
    PH_FLOW          = 4'h7,
    PH_PARK_OWNER    = 4'h8,
    PH_WAIT_SLOT     = 4'h9
  } trk_phase_e;

  // Re-install of a lost entry, beside the flow
  typedef enum logic [2:0] {
    RI_IDLE  = 3'h0,
    RI_WANT  = 3'h1,
    RI_DIR   = 3'h2,
    RI_OWNER = 3'h3,
    RI_RETRY = 3'h4,
    RI_SLOT  = 3'h5
  } trk_reinstall_e;

  // ==========================================================================
  // Flow fields kept per tracker
  // ==========================================================================

  typedef struct packed {
    cstate_e    grant;
    first_rsp_e first_rsp;
    mem_read_e  mem_read;
    logic       wait_comp_ack;
    logic       data_from_req;
    logic       snp_owner_data;
  } trk_flow_t;

  // Progress of one flow
  typedef struct packed {
    logic                job_wait;
    logic                snp_wait;
    logic                snp_fwded;
    logic                snp_data;
    logic                buf_need;
    logic                buf_held;
    logic [DATBUF_W-1:0] buf_line;
    logic                data_in;
    logic                dirty;
    logic                ar_need;
    logic                aw_done;
    logic                rsp1_done;
    logic                comp2_done;
    logic                bresp_got;
    logic                comp_ack;
    resp_err_e           err;
    logic                operand_need;
    logic                operand_held;
    logic [DATBUF_W-1:0] operand_line;
    logic                operand_in;
    logic                amo_sent;
    logic                amo_done;
  } trk_prog_t;

  // Operand of an atomic, kept from allocation
  typedef struct packed {
    logic [LINE_OFS_W-1:0] offset;
    amo_size_t             size;
    amo_op_e               amo_op;
  } trk_amo_t;

  // Snoop job waiting for the snoop engine
  typedef struct packed {
    trk_idx_t trk;
    snp_op_e  snp_op;
    snp_tgt_e snp_tgt;
    state_t   prior;
  } trk_job_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // verilator lint_off UNUSEDSIGNAL
  // Only part of each flow is kept or tested
  function automatic trk_flow_t trk_flow_keep(flow_t flow);
    trk_flow_t kept;
    kept.grant          = flow.grant;
    kept.first_rsp      = flow.first_rsp;
    kept.mem_read       = flow.mem_read;
    kept.wait_comp_ack  = flow.wait_comp_ack;
    kept.data_from_req  = flow.data_from_req;
    kept.snp_owner_data = flow.snp_owner_data;
    return kept;
  endfunction

  // A read with no CompAck to close it lands in a buffer line, because only
  // the send from the buffer tells the tracker that its data has left.
  function automatic logic trk_flow_to_buffer(trk_flow_t flow);
    return (flow.mem_read == MRD_BUFFERED) ||
        ((flow.first_rsp == RSP1_COMP_DATA) && !flow.wait_comp_ack);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Flow of a request that takes no lookup: a Comp with a non-data error
  function automatic trk_flow_t trk_flow_refused();
    trk_flow_t flow;
    flow.grant          = ST_I;
    flow.first_rsp      = RSP1_COMP;
    flow.mem_read       = MRD_NONE;
    flow.wait_comp_ack  = 1'b0;
    flow.data_from_req  = 1'b0;
    flow.snp_owner_data = 1'b0;
    return flow;
  endfunction

endpackage
