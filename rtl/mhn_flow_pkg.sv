// ============================================================================
// mhn_flow_pkg.sv : Flow table of the trackers and the directory
// ============================================================================

package mhn_flow_pkg;
  import mhn_pkg::*;

  // ==========================================================================
  // Flow table
  // ==========================================================================

  // Which cores a snoop job reaches
  typedef enum logic [1:0] {
    TGT_NONE      = 2'h0,
    TGT_OWNER     = 2'h1,
    TGT_ALL_BUT_R = 2'h2,
    TGT_ALL       = 2'h3
  } snp_tgt_e;

  // Memory read of a flow
  typedef enum logic [1:0] {
    MRD_NONE      = 2'h0,
    MRD_DIRECT    = 2'h1,
    MRD_BUFFERED  = 2'h2,
    MRD_IF_NODATA = 2'h3
  } mem_read_e;

  // First response to the requester
  typedef enum logic [2:0] {
    RSP1_COMP_DATA = 3'h0,
    RSP1_COMP      = 3'h1,
    RSP1_COMP_DBID = 3'h2,
    RSP1_DBID      = 3'h3,
    RSP1_FWD       = 3'h4
  } first_rsp_e;

  typedef struct packed {
    state_t     next;
    snp_op_e    snp_op;
    snp_tgt_e   snp_tgt;
    logic       snp_owner_data;
    mem_read_e  mem_read;
    cstate_e    grant;
    first_rsp_e first_rsp;
    logic       wait_comp_ack;
    logic       data_from_req;
    logic       mem_write;
  } flow_t;

  function automatic logic op_is_atomic(req_op_e opcode);
    return (opcode == REQ_ATOMIC_STORE) || (opcode == REQ_ATOMIC_LOAD) ||
        (opcode == REQ_ATOMIC_SWAP) || (opcode == REQ_ATOMIC_COMPARE);
  endfunction

  // Atomics are allowed from both classes
  function automatic logic op_is_io(req_op_e opcode);
    return (opcode == REQ_READ_ONCE) || (opcode == REQ_WRITE_UNIQUE_FULL) ||
        (opcode == REQ_WRITE_UNIQUE_PTL);
  endfunction

  function automatic logic op_is_stash_write(req_op_e opcode);
    return (opcode == REQ_WRITE_UNIQUE_FULL_STASH) || (opcode == REQ_WRITE_UNIQUE_PTL_STASH);
  endfunction

  function automatic logic op_is_stash_once(req_op_e opcode);
    return (opcode == REQ_STASH_ONCE_UNIQUE) || (opcode == REQ_STASH_ONCE_SHARED);
  endfunction

  // The write stash without its stash, and the read that an accepted
  // StashOnce becomes
  function automatic req_op_e op_stash_plain(req_op_e opcode);
    unique case (opcode)
      REQ_WRITE_UNIQUE_FULL_STASH: return REQ_WRITE_UNIQUE_FULL;
      REQ_WRITE_UNIQUE_PTL_STASH:  return REQ_WRITE_UNIQUE_PTL;
      REQ_STASH_ONCE_UNIQUE:       return REQ_READ_UNIQUE;
      REQ_STASH_ONCE_SHARED:       return REQ_READ_SHARED;
      default:                     return opcode;
    endcase
  endfunction

  function automatic logic op_is_core(req_op_e opcode);
    return (opcode == REQ_READ_SHARED) || (opcode == REQ_READ_UNIQUE) ||
        (opcode == REQ_CLEAN_UNIQUE) || (opcode == REQ_MAKE_UNIQUE) || (opcode == REQ_EVICT) ||
        (opcode == REQ_WRITE_BACK_FULL);
  endfunction

  // The directory pipeline and the trackers both take their decisions from here.
  // Only cores cache, so the top bit of the requester ID is not read. A write
  // stash that goes ahead is looked up with its target in place of the
  // requester, and its second operation is an Evict of the target.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic flow_t flow_decode(req_op_e opcode, state_t prior, node_id_t requester);
    flow_t    flow;
    core_id_t core;
    logic     present;
    logic     own_ex;
    logic     other_ex;
    logic     shared;

    core                = requester[CORE_W-1:0];
    present             = (prior.fmt != FMT_INV);
    own_ex              = (prior.fmt == FMT_EX) && (shr_ptr(prior.sharers, 0) == core);
    other_ex            = (prior.fmt == FMT_EX) && !own_ex;
    shared              = present && (prior.fmt != FMT_EX);

    flow.next           = prior;
    flow.snp_op         = SNP_NONE;
    flow.snp_tgt        = TGT_NONE;
    flow.snp_owner_data = 1'b0;
    flow.mem_read       = MRD_NONE;
    flow.grant          = ST_I;
    flow.first_rsp      = RSP1_COMP;
    flow.wait_comp_ack  = 1'b0;
    flow.data_from_req  = 1'b0;
    flow.mem_write      = 1'b0;

    unique case (opcode)
      REQ_READ_SHARED: begin
        flow.wait_comp_ack = 1'b1;
        if (other_ex) begin
          flow.snp_op         = SNP_SHARED_FWD;
          flow.snp_tgt        = TGT_OWNER;
          flow.snp_owner_data = 1'b1;
          flow.mem_read       = MRD_IF_NODATA;
          flow.grant          = ST_SC;
          flow.first_rsp      = RSP1_FWD;
          flow.next           = shr_add(state_t'{fmt: FMT_SH1, sharers: prior.sharers}, core);
        end else if (shared) begin
          flow.mem_read  = MRD_DIRECT;
          flow.grant     = ST_SC;
          flow.first_rsp = RSP1_COMP_DATA;
          flow.next      = shr_add(prior, core);
        end else begin
          flow.mem_read  = MRD_DIRECT;
          flow.grant     = ST_UC;
          flow.first_rsp = RSP1_COMP_DATA;
          flow.next      = st_ex(core);
        end
      end

      REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE: begin
        flow.wait_comp_ack = 1'b1;
        flow.grant         = ST_UC;
        flow.next          = st_ex(core);
        if (opcode == REQ_CLEAN_UNIQUE && shr_lists_ptr(prior, core)) begin
          // Only a pointer match may skip the data; a COARSE group bit proves nothing
          flow.first_rsp = RSP1_COMP;
          if (!own_ex) begin
            flow.snp_op  = SNP_INVALIDATE;
            flow.snp_tgt = TGT_ALL_BUT_R;
          end
        end else if (other_ex) begin
          flow.snp_op         = SNP_UNIQUE_FWD;
          flow.snp_tgt        = TGT_OWNER;
          flow.snp_owner_data = 1'b0;
          flow.mem_read       = MRD_IF_NODATA;
          flow.first_rsp      = RSP1_FWD;
        end else if (shared) begin
          flow.snp_op    = SNP_INVALIDATE;
          flow.snp_tgt   = TGT_ALL_BUT_R;
          flow.mem_read  = MRD_BUFFERED;
          flow.first_rsp = RSP1_COMP_DATA;
        end else begin
          flow.mem_read  = MRD_DIRECT;
          flow.first_rsp = RSP1_COMP_DATA;
        end
      end

      REQ_MAKE_UNIQUE: begin
        flow.wait_comp_ack = 1'b1;
        flow.grant         = ST_UC;
        flow.first_rsp     = RSP1_COMP;
        flow.next          = st_ex(core);
        if (present && !own_ex) begin
          flow.snp_op  = SNP_INVALIDATE;
          flow.snp_tgt = TGT_ALL_BUT_R;
        end
      end

      REQ_EVICT: begin
        flow.first_rsp = RSP1_COMP;
        flow.next      = shr_remove(prior, core);
      end

      REQ_WRITE_BACK_FULL: begin
        flow.first_rsp     = RSP1_COMP_DBID;
        flow.data_from_req = 1'b1;
        flow.mem_write     = 1'b1;
        flow.next          = shr_remove(prior, core);
      end

      REQ_READ_ONCE: begin
        flow.grant     = ST_I;
        flow.first_rsp = RSP1_COMP_DATA;
        if (prior.fmt == FMT_EX) begin
          flow.snp_op         = SNP_ONCE;
          flow.snp_tgt        = TGT_OWNER;
          flow.snp_owner_data = 1'b1;
          flow.mem_read       = MRD_IF_NODATA;
        end else begin
          flow.mem_read = MRD_DIRECT;
        end
      end

      REQ_WRITE_UNIQUE_FULL: begin
        flow.first_rsp     = RSP1_DBID;
        flow.data_from_req = 1'b1;
        flow.mem_write     = 1'b1;
        flow.next          = state_t'{fmt: FMT_INV, sharers: '0};
        if (present) begin
          flow.snp_op  = SNP_INVALIDATE;
          flow.snp_tgt = TGT_ALL;
        end
      end

      REQ_WRITE_UNIQUE_FULL_STASH: begin
        flow.first_rsp     = RSP1_DBID;
        flow.data_from_req = 1'b1;
        flow.mem_write     = 1'b1;
        flow.next          = st_ex(core);
        if (present) begin
          flow.snp_op  = SNP_INVALIDATE;
          flow.snp_tgt = TGT_ALL;
        end
      end

      REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_PTL_STASH: begin
        flow.first_rsp     = RSP1_DBID;
        flow.data_from_req = 1'b1;
        flow.mem_write     = 1'b1;
        flow.next          = (opcode == REQ_WRITE_UNIQUE_PTL_STASH) ? st_ex(core) :
            state_t'{fmt: FMT_INV, sharers: '0};
        if (prior.fmt == FMT_EX) begin
          flow.snp_op         = SNP_UNIQUE;
          flow.snp_tgt        = TGT_OWNER;
          flow.snp_owner_data = 1'b1;
        end else if (present) begin
          flow.snp_op  = SNP_INVALIDATE;
          flow.snp_tgt = TGT_ALL;
        end
      end

      REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE: begin
        flow.first_rsp     = RSP1_DBID;
        flow.data_from_req = 1'b1;
        flow.mem_write     = 1'b1;
        flow.mem_read      = MRD_IF_NODATA;
        flow.next          = state_t'{fmt: FMT_INV, sharers: '0};
        if (prior.fmt == FMT_EX) begin
          flow.snp_op         = SNP_UNIQUE;
          flow.snp_tgt        = TGT_OWNER;
          flow.snp_owner_data = 1'b1;
        end else if (present) begin
          flow.snp_op  = SNP_INVALIDATE;
          flow.snp_tgt = TGT_ALL;
        end
      end

      default: flow.first_rsp = RSP1_COMP;
    endcase
    return flow;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
