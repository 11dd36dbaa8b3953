// ============================================================================
// mhn_trk_pkg.sv : Types private to the trackers
// ============================================================================

package mhn_trk_pkg;

  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;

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
    PH_WAIT_SLOT     = 4'h9,
    PH_STASH         = 4'hA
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
  } trk_prog_t;

  // Operand of an atomic, kept from allocation
  typedef struct packed {
    logic [LINE_OFS_W-1:0] offset;
    amo_size_t             size;
    amo_op_e               amo_op;
  } trk_amo_t;

  // Progress that only an atomic makes
  typedef struct packed {
    logic                operand_need;
    logic                operand_held;
    logic [DATBUF_W-1:0] operand_line;
    logic                operand_in;
    logic                amo_sent;
    logic                amo_done;
  } trk_amo_prog_t;

  // An atomic writes INV and holds no lock, so it never re-installs. The
  // register that keeps the state written holds its operand and progress.
  localparam int AMO_STATE_PAD_W = $bits(state_t) - $bits(trk_amo_prog_t) - $bits(trk_amo_t);

  typedef struct packed {
    logic [AMO_STATE_PAD_W-1:0] pad;
    trk_amo_prog_t              prog;
    trk_amo_t                   amo;
  } trk_amo_state_t;

  // Kept flow of a tracker: the opcode with one of four variants
  typedef enum logic [1:0] {
    FV_PLAIN  = 2'h0,
    FV_FWD    = 2'h1,
    FV_SHARED = 2'h2,
    FV_OWNER  = 2'h3
  } trk_flow_var_e;

  localparam trk_flow_var_e FV_STASH_ACCEPTED = FV_FWD;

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

  // The kept fields of every flow of flow_decode follow from the opcode and
  // these four variants. A CleanUnique whose pointer lists the requester, an
  // Evict and a MakeUnique answer with a plain Comp and share FV_OWNER.
  // verilator lint_off UNUSEDSIGNAL
  function automatic trk_flow_var_e trk_flow_pack(trk_flow_t flow);
    if (flow.first_rsp == RSP1_FWD) begin
      return FV_FWD;
    end else if ((flow.mem_read == MRD_BUFFERED) || (flow.grant == ST_SC)) begin
      return FV_SHARED;
    end else if (flow.snp_owner_data || (flow.first_rsp == RSP1_COMP)) begin
      return FV_OWNER;
    end
    return FV_PLAIN;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic trk_flow_t trk_flow_unpack(req_op_e opcode, trk_flow_var_e variant);
    trk_flow_t flow;
    flow = trk_flow_refused();
    unique case (opcode)
      REQ_READ_SHARED: begin
        flow.wait_comp_ack = 1'b1;
        flow.first_rsp     = RSP1_COMP_DATA;
        flow.mem_read      = MRD_DIRECT;
        flow.grant         = ST_UC;
        if (variant == FV_FWD) begin
          flow.snp_owner_data = 1'b1;
          flow.mem_read       = MRD_IF_NODATA;
          flow.grant          = ST_SC;
          flow.first_rsp      = RSP1_FWD;
        end else if (variant == FV_SHARED) begin
          flow.grant = ST_SC;
        end
      end

      REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE: begin
        flow.wait_comp_ack = 1'b1;
        flow.grant         = ST_UC;
        unique case (variant)
          FV_FWD: begin
            flow.mem_read  = MRD_IF_NODATA;
            flow.first_rsp = RSP1_FWD;
          end
          FV_SHARED: begin
            flow.mem_read  = MRD_BUFFERED;
            flow.first_rsp = RSP1_COMP_DATA;
          end
          FV_OWNER: begin
            flow.mem_read  = MRD_NONE;
            flow.first_rsp = RSP1_COMP;
          end
          default: begin
            flow.mem_read  = MRD_DIRECT;
            flow.first_rsp = RSP1_COMP_DATA;
          end
        endcase
      end

      REQ_MAKE_UNIQUE: begin
        flow.wait_comp_ack = 1'b1;
        flow.grant         = ST_UC;
      end

      REQ_EVICT: ;

      REQ_WRITE_BACK_FULL: begin
        flow.first_rsp     = RSP1_COMP_DBID;
        flow.data_from_req = 1'b1;
      end

      REQ_READ_ONCE: begin
        flow.first_rsp = RSP1_COMP_DATA;
        flow.mem_read  = MRD_DIRECT;
        if (variant == FV_OWNER) begin
          flow.snp_owner_data = 1'b1;
          flow.mem_read       = MRD_IF_NODATA;
        end
      end

      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL: begin
        flow.first_rsp      = RSP1_DBID;
        flow.data_from_req  = 1'b1;
        flow.snp_owner_data = (variant == FV_OWNER);
      end

      // A write stash is the write until it is accepted, and then the read by
      // its target. The lookup never yields FV_FWD for a write, so that
      // variant marks the accept.
      REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH: begin
        if (variant == FV_STASH_ACCEPTED) begin
          flow.wait_comp_ack = 1'b1;
          flow.first_rsp     = RSP1_COMP_DATA;
          if (opcode == REQ_WRITE_UNIQUE_FULL_STASH) begin
            flow.grant    = ST_UD;
            flow.mem_read = MRD_BUFFERED;
          end else begin
            flow.grant    = ST_UC;
            flow.mem_read = MRD_DIRECT;
          end
        end else begin
          flow.first_rsp      = RSP1_DBID;
          flow.data_from_req  = 1'b1;
          flow.snp_owner_data = (variant == FV_OWNER);
        end
      end

      REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE: begin
        flow.first_rsp      = RSP1_DBID;
        flow.data_from_req  = 1'b1;
        flow.mem_read       = MRD_IF_NODATA;
        flow.snp_owner_data = (variant == FV_OWNER);
      end

      default: ;
    endcase
    return flow;
  endfunction

endpackage
